// Marettimo-PTP exchange Delay_Req table

`include "mto_defs.vh"

module mto_exch_dreq (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    clear,
    input  wire                    retire,
    input  wire [            15:0] cfg_exch_timeout,
    input  wire                    epoch,
    input  wire                    s_req_valid,
    input  wire [            15:0] s_req_seq,
    input  wire [   `MTO_TS_W-1:0] s_req_ts,
    input  wire [`MTO_PSTEP_W-1:0] s_req_pstep,
    input  wire                    s_resp_valid,
    input  wire [            15:0] s_resp_seq,
    output wire                    m_hit,
    output wire                    m_match,
    output wire [   `MTO_TS_W-1:0] m_ts,
    output wire [`MTO_PSTEP_W-1:0] m_pstep,
    output wire                    evict_inc,
    output wire                    expire_inc
);

  localparam ENTRIES = 4;
  localparam SEQ_W = 16;
  localparam AGE_W = 16;
  localparam TS_W = `MTO_TS_W;
  localparam PSTEP_W = `MTO_PSTEP_W;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam BACKLOG_W = 2;
  localparam SUM_W = 3;

  integer                       i;
  integer                       j;

  // Entries and their write order
  reg     [        ENTRIES-1:0] valid_reg;
  reg     [        ENTRIES-1:0] old_reg;
  reg     [  SEQ_W*ENTRIES-1:0] seq_reg;
  reg     [   TS_W*ENTRIES-1:0] ts_reg;
  reg     [PSTEP_W*ENTRIES-1:0] pstep_reg;
  reg     [  AGE_W*ENTRIES-1:0] age_reg;
  // older_reg[ENTRIES*i+j] is set when entry i was written before entry j
  reg     [ENTRIES*ENTRIES-1:0] older_reg;
  reg     [ENTRIES*ENTRIES-1:0] older_next;

  reg     [        ENTRIES-1:0] resp_hit;
  reg     [        ENTRIES-1:0] req_hit;
  reg     [        ENTRIES-1:0] expire;
  reg     [        ENTRIES-1:0] free;
  reg     [        ENTRIES-1:0] first_free;
  reg     [        ENTRIES-1:0] oldest;
  reg     [        ENTRIES-1:0] write;
  reg                           evict;
  reg     [  AGE_W*ENTRIES-1:0] age_inc;
  reg     [           TS_W-1:0] match_ts;
  reg     [        PSTEP_W-1:0] match_pstep;
  reg     [          SUM_W-1:0] expire_count;

  // Match both records against the table as it was before this cycle
  always @* begin
    match_ts     = {TS_W{1'b0}};
    match_pstep  = {PSTEP_W{1'b0}};
    expire_count = {SUM_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      resp_hit[i] = s_resp_valid && valid_reg[i] && (seq_reg[SEQ_W*i+:SEQ_W] == s_resp_seq);
      req_hit[i] = s_req_valid && valid_reg[i] && (seq_reg[SEQ_W*i+:SEQ_W] == s_req_seq);
      age_inc[AGE_W*i+:AGE_W] = age_reg[AGE_W*i+:AGE_W] +
                                {{(AGE_W - 1) {1'b0}}, (age_reg[AGE_W*i+:AGE_W] != AGE_MAX)};

      // Expire only what the Delay_Resp leaves
      expire[i] = epoch && valid_reg[i] && !resp_hit[i] && (cfg_exch_timeout != 16'd0) &&
                  (age_inc[AGE_W*i+:AGE_W] >= cfg_exch_timeout);
      free[i] = !valid_reg[i] || resp_hit[i] || expire[i];
      expire_count = expire_count + {{(SUM_W - 1) {1'b0}}, expire[i]};
      if (resp_hit[i]) begin
        match_ts    = match_ts | ts_reg[TS_W*i+:TS_W];
        match_pstep = match_pstep | pstep_reg[PSTEP_W*i+:PSTEP_W];
      end
    end
  end

  // Pick the entry for a Delay_Req
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      oldest[i]     = 1'b1;
      first_free[i] = free[i];
      for (j = 0; j < ENTRIES; j = j + 1) begin
        if (j != i) begin
          oldest[i] = oldest[i] && older_reg[ENTRIES*i+j];
        end
        if (j < i) begin
          first_free[i] = first_free[i] && !free[j];
        end
      end
    end
    write = {ENTRIES{1'b0}};
    evict = 1'b0;
    if (s_req_valid) begin
      if (|req_hit) begin
        write = req_hit;
      end else if (|free) begin
        write = first_free;
      end else begin
        write = oldest;
        evict = 1'b1;
      end
    end
  end

  // Make the written entry the newest
  always @* begin
    older_next = older_reg;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (write[i]) begin
        for (j = 0; j < ENTRIES; j = j + 1) begin
          if (j != i) begin
            older_next[ENTRIES*i+j] = 1'b0;
            older_next[ENTRIES*j+i] = 1'b1;
          end
        end
      end
    end
  end

  // Write, release and age the entries, retire them all at a generation change
  always @(posedge clk) begin
    if (rst || clear) begin
      valid_reg <= {ENTRIES{1'b0}};
      old_reg   <= {ENTRIES{1'b0}};
    end else begin
      valid_reg <= write | (valid_reg & ~resp_hit & ~expire);
      if (retire) begin
        old_reg <= {ENTRIES{1'b1}};
      end else begin
        old_reg <= old_reg & ~write;
      end
    end
    if (rst) begin
      older_reg <= {ENTRIES * ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        for (j = i + 1; j < ENTRIES; j = j + 1) begin
          older_reg[ENTRIES*i+j] <= 1'b1;
        end
      end
    end else begin
      older_reg <= older_next;
    end
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (write[i]) begin
        seq_reg[SEQ_W*i+:SEQ_W]       <= s_req_seq;
        ts_reg[TS_W*i+:TS_W]          <= s_req_ts;
        pstep_reg[PSTEP_W*i+:PSTEP_W] <= s_req_pstep;
        age_reg[AGE_W*i+:AGE_W]       <= {AGE_W{1'b0}};
      end else if (epoch && valid_reg[i]) begin
        age_reg[AGE_W*i+:AGE_W] <= age_inc[AGE_W*i+:AGE_W];
      end
    end
  end

  // Count evictions and expiries, one expiry per cycle
  reg [BACKLOG_W-1:0] expire_backlog_reg;
  reg [BACKLOG_W-1:0] expire_backlog_next;
  reg [    SUM_W-1:0] expire_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [    SUM_W-1:0] expire_left;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                 expire_next;
  reg                 evict_reg;
  reg                 expire_reg;
  reg                 evict_out_reg;
  reg                 expire_out_reg;

  always @* begin
    expire_sum          = {{(SUM_W - BACKLOG_W) {1'b0}}, expire_backlog_reg} + expire_count;
    expire_next         = (expire_sum != {SUM_W{1'b0}});
    expire_left         = expire_sum - {{(SUM_W - 1) {1'b0}}, expire_next};
    expire_backlog_next = expire_left[BACKLOG_W-1:0];
  end

  // Send the increments one cycle later, as the other pairing counts
  always @(posedge clk) begin
    if (rst || clear) begin
      evict_reg          <= 1'b0;
      expire_reg         <= 1'b0;
      expire_backlog_reg <= {BACKLOG_W{1'b0}};
      evict_out_reg      <= 1'b0;
      expire_out_reg     <= 1'b0;
    end else begin
      evict_reg          <= evict;
      expire_reg         <= expire_next;
      expire_backlog_reg <= expire_backlog_next;
      evict_out_reg      <= evict_reg;
      expire_out_reg     <= expire_reg;
    end
  end

  assign m_hit      = |resp_hit;
  assign m_match    = |(resp_hit & ~old_reg);
  assign m_ts       = match_ts;
  assign m_pstep    = match_pstep;
  assign evict_inc  = evict_out_reg;
  assign expire_inc = expire_out_reg;

endmodule
