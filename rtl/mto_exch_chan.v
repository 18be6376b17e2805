// Marettimo-PTP exchange channel

`include "mto_defs.vh"

module mto_exch_chan #(
    parameter PAIR_HOLD = 0
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    clear,
    input  wire                    step,
    input  wire                    reseed,
    input  wire                    cfg_port_ok,
    input  wire [            31:0] cfg_asym,
    input  wire [            31:0] cfg_rx_lat,
    input  wire [            31:0] cfg_tx_lat,
    input  wire [            31:0] cfg_dly_gate,
    input  wire [            31:0] cfg_ofs_gate,
    input  wire [             7:0] cfg_reseed_cnt,
    input  wire [             3:0] cfg_dly_filt,
    input  wire [            15:0] cfg_exch_timeout,
    input  wire                    epoch,
    input  wire                    s_rx_used,
    input  wire                    s_rx_pass,
    input  wire                    s_rx_sync,
    input  wire                    s_rx_fup,
    input  wire                    s_rx_dresp,
    input  wire                    s_rx_two_step,
    input  wire [            15:0] s_rx_seq,
    input  wire [            63:0] s_rx_corr,
    input  wire [  `MTO_WTS_W-1:0] s_rx_body,
    input  wire [   `MTO_TS_W-1:0] s_rx_ts,
    input  wire [`MTO_PSTEP_W-1:0] s_rx_pstep,
    input  wire                    s_tx_used,
    input  wire                    s_tx_pass,
    input  wire [            15:0] s_tx_seq,
    input  wire [   `MTO_TS_W-1:0] s_tx_ts,
    input  wire [`MTO_PSTEP_W-1:0] s_tx_pstep,
    output wire                    m_pair_valid,
    output wire                    m_pair_kind,
    output wire [            95:0] m_pair_a,
    output wire [            95:0] m_pair_b,
    output wire [            63:0] m_pair_c1,
    output wire [            63:0] m_pair_c2,
    output wire [`MTO_PSTEP_W-1:0] m_pair_p,
    input  wire                    s_diff_valid,
    input  wire                    s_diff_late,
    input  wire                    s_diff_kind,
    input  wire                    s_diff_big,
    input  wire [            63:0] s_diff_x,
    output wire                    m_ofs_valid,
    output wire [  `MTO_OFS_W-1:0] m_ofs,
    output wire [  `MTO_OFS_W-1:0] sts_ofs,
    output wire [            31:0] sts_mpd,
    output wire                    sts_ofs_big,
    output wire [            31:0] sts_big_sec,
    output wire [            31:0] sts_big_ns,
    output wire                    sts_valid,
    output wire [ `MTO_XCNT_W-1:0] cnt_inc
);

  localparam TS_W = `MTO_TS_W;
  localparam PSTEP_W = `MTO_PSTEP_W;
  // Pair operand {sec 48, ns 32, frac 16}
  localparam OPD_W = 96;
  localparam KIND_SYNC = 1'b0;
  localparam KIND_DELAY = 1'b1;
  localparam BACKLOG_MAX = 2'd3;
  // Cycles from a generation change to its effect on each stage
  localparam STEP_SUM = 1;
  localparam STEP_MS_DROP = 7;
  localparam STEP_SHIFT = 13;

  // Keep the records that pass the filter
  wire rx_keep = s_rx_used && s_rx_pass;
  wire tx_keep = s_tx_used && s_tx_pass;

  reg [1:0] backlog_reg;
  reg [1:0] backlog_next;
  reg filtered_reg;
  reg filtered_next;
  reg [2:0] filtered_sum;
  reg [2:0] filtered_left;

  // Count filtered records, one increment per cycle
  always @* begin
    filtered_sum = {1'b0, backlog_reg} + {2'd0, s_rx_used && !s_rx_pass} +
        {2'd0, s_tx_used && !s_tx_pass};
    filtered_next = (filtered_sum != 3'd0);
    filtered_left = filtered_sum - {2'd0, filtered_next};
    backlog_next = (filtered_left > {1'b0, BACKLOG_MAX}) ? BACKLOG_MAX : filtered_left[1:0];
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      backlog_reg  <= 2'd0;
      filtered_reg <= 1'b0;
    end else begin
      backlog_reg  <= backlog_next;
      filtered_reg <= filtered_next;
    end
  end

  // Delay a generation change to each stage it acts on. These registers
  // ignore a restart, because a restart after the change must not lose the
  // shift of mpd_f that the change has already made.
  reg [STEP_SHIFT:1] step_reg;

  always @(posedge clk) begin
    if (rst) begin
      step_reg <= {STEP_SHIFT{1'b0}};
    end else begin
      step_reg <= {step_reg[STEP_SHIFT-1:1], step};
    end
  end

  // Take the latency changes of the channel's port
  reg [31:0] rx_lat_prev_reg;
  reg [31:0] tx_lat_prev_reg;
  reg [32:0] rx_lat_fall_reg;
  reg [32:0] tx_lat_fall_reg;
  reg lat_port_ok_reg;
  reg [32:0] lat_half_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire        [        33:0] lat_fall_sum = {rx_lat_fall_reg[32], rx_lat_fall_reg} +
                                            {tx_lat_fall_reg[32], tx_lat_fall_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    rx_lat_prev_reg <= cfg_rx_lat;
    tx_lat_prev_reg <= cfg_tx_lat;
    rx_lat_fall_reg <= {1'b0, rx_lat_prev_reg} - {1'b0, cfg_rx_lat};
    tx_lat_fall_reg <= {1'b0, tx_lat_prev_reg} - {1'b0, cfg_tx_lat};
    lat_port_ok_reg <= cfg_port_ok;
    // Halve the falling sum by dropping its low bit, which rounds down
    if (step_reg[STEP_SUM]) begin
      lat_half_reg <= lat_port_ok_reg ? lat_fall_sum[33:1] : 33'd0;
    end
  end

  // Hold the shift until its slot in the filter. Generation changes are at
  // least 14 cycles apart, so the halved sum stays in place until the slot
  // comes.
  wire [63:0] shift_value = {{31{lat_half_reg[32]}}, lat_half_reg};

  // Pair messages
  reg held_sync_valid_reg;
  reg held_sync_valid_next;
  reg held_sync_old_reg;
  reg held_sync_old_next;
  reg [15:0] held_sync_seq_reg;
  reg [TS_W-1:0] held_sync_ts_reg;
  reg [63:0] held_sync_corr_reg;
  reg [PSTEP_W-1:0] held_sync_pstep_reg;
  reg last_seq_valid_reg;
  reg last_seq_valid_next;
  reg [15:0] last_seq_reg;

  reg pair_valid_reg;
  reg pair_valid_next;
  reg pair_kind_reg;
  reg pair_kind_next;
  reg [OPD_W-1:0] pair_a_reg;
  reg [OPD_W-1:0] pair_a_next;
  reg [OPD_W-1:0] pair_b_reg;
  reg [OPD_W-1:0] pair_b_next;
  reg [63:0] pair_c1_reg;
  reg [63:0] pair_c1_next;
  reg [63:0] pair_c2_reg;
  reg [63:0] pair_c2_next;
  reg [PSTEP_W-1:0] pair_p_reg;
  reg [PSTEP_W-1:0] pair_p_next;
  reg [2:0] pair_cnt_reg;
  reg [2:0] pair_cnt_out_reg;

  wire sync_in = rx_keep && s_rx_sync;
  wire fup_in = rx_keep && s_rx_fup;
  wire dresp_in = rx_keep && s_rx_dresp;
  wire gap = sync_in && last_seq_valid_reg && (s_rx_seq != last_seq_reg + 16'd1);
  wire one_step = sync_in && !s_rx_two_step;
  wire fup_hit = fup_in && held_sync_valid_reg && (s_rx_seq == held_sync_seq_reg);
  wire fup_match = fup_hit && !held_sync_old_reg;

  // Match Delay_Resps against the Delay_Req table
  wire dresp_hit;
  wire dresp_match;
  wire [TS_W-1:0] dreq_ts;
  wire [PSTEP_W-1:0] dreq_pstep;
  wire dreq_evict;
  wire dreq_expire;

  mto_exch_dreq u_dreq (
      .clk             (clk),
      .rst             (rst),
      .clear           (clear),
      .retire          (step),
      .cfg_exch_timeout(cfg_exch_timeout),
      .epoch           (epoch),
      .s_req_valid     (tx_keep),
      .s_req_seq       (s_tx_seq),
      .s_req_ts        (s_tx_ts),
      .s_req_pstep     (s_tx_pstep),
      .s_resp_valid    (dresp_in),
      .s_resp_seq      (s_rx_seq),
      .m_hit           (dresp_hit),
      .m_match         (dresp_match),
      .m_ts            (dreq_ts),
      .m_pstep         (dreq_pstep),
      .evict_inc       (dreq_evict),
      .expire_inc      (dreq_expire)
  );

  // Widen timestamps to the pair operand
  wire [OPD_W-1:0] rx_ts_opd = {
    s_rx_ts[`MTO_TS_SEC], 2'b00, s_rx_ts[`MTO_TS_NS], s_rx_ts[`MTO_TS_FRAC]
  };
  wire [OPD_W-1:0] rx_body_opd = {s_rx_body, 16'd0};
  wire [OPD_W-1:0] held_sync_opd = {
    held_sync_ts_reg[`MTO_TS_SEC],
    2'b00,
    held_sync_ts_reg[`MTO_TS_NS],
    held_sync_ts_reg[`MTO_TS_FRAC]
  };
  wire [OPD_W-1:0] dreq_opd = {
    dreq_ts[`MTO_TS_SEC], 2'b00, dreq_ts[`MTO_TS_NS], dreq_ts[`MTO_TS_FRAC]
  };

  always @* begin
    held_sync_valid_next = held_sync_valid_reg;
    held_sync_old_next   = held_sync_old_reg;
    last_seq_valid_next  = last_seq_valid_reg;
    pair_valid_next      = one_step || fup_match || dresp_match;
    pair_kind_next       = KIND_SYNC;
    pair_a_next          = rx_ts_opd;
    pair_b_next          = rx_body_opd;
    pair_c1_next         = s_rx_corr;
    pair_c2_next         = 64'd0;
    pair_p_next          = s_rx_pstep;

    // Hold a two-step Sync, drop any older one
    if (sync_in) begin
      held_sync_valid_next = s_rx_two_step;
      held_sync_old_next   = 1'b0;
      last_seq_valid_next  = 1'b1;
    end

    // Release the held Sync, complete a pair only in its own generation
    if (fup_hit) begin
      held_sync_valid_next = 1'b0;
    end
    if (fup_match) begin
      pair_a_next  = held_sync_opd;
      pair_c1_next = held_sync_corr_reg;
      pair_c2_next = s_rx_corr;
      pair_p_next  = held_sync_pstep_reg;
    end

    // Complete a delay pair from the table entry
    if (dresp_match) begin
      pair_kind_next = KIND_DELAY;
      pair_a_next    = rx_body_opd;
      pair_b_next    = dreq_opd;
      pair_p_next    = dreq_pstep;
    end

    // Retire the held Sync after the last records of the old generation
    if (step) begin
      held_sync_old_next = 1'b1;
    end
  end

  // Register the pairing state, and send its counts one cycle later to keep their cycles
  always @(posedge clk) begin
    if (rst || clear) begin
      held_sync_valid_reg <= 1'b0;
      held_sync_old_reg   <= 1'b0;
      last_seq_valid_reg  <= 1'b0;
      pair_valid_reg      <= 1'b0;
      pair_cnt_reg        <= 3'd0;
      pair_cnt_out_reg    <= 3'd0;
    end else begin
      held_sync_valid_reg <= held_sync_valid_next;
      held_sync_old_reg   <= held_sync_old_next;
      last_seq_valid_reg  <= last_seq_valid_next;
      pair_valid_reg      <= pair_valid_next;
      pair_cnt_reg        <= {gap, dresp_in && !dresp_hit, fup_in && !fup_hit};
      pair_cnt_out_reg    <= pair_cnt_reg;
    end
    if (sync_in) begin
      held_sync_seq_reg   <= s_rx_seq;
      held_sync_ts_reg    <= s_rx_ts;
      held_sync_corr_reg  <= s_rx_corr;
      held_sync_pstep_reg <= s_rx_pstep;
      last_seq_reg        <= s_rx_seq;
    end
    if (pair_valid_next || !PAIR_HOLD) begin
      pair_kind_reg <= pair_kind_next;
      pair_a_reg    <= pair_a_next;
      pair_b_reg    <= pair_b_next;
      pair_c1_reg   <= pair_c1_next;
      pair_c2_reg   <= pair_c2_next;
      pair_p_reg    <= pair_p_next;
    end
  end

  assign m_pair_valid = pair_valid_reg;
  assign m_pair_kind  = pair_kind_reg;
  assign m_pair_a     = pair_a_reg;
  assign m_pair_b     = pair_b_reg;
  assign m_pair_c1    = pair_c1_reg;
  assign m_pair_c2    = pair_c2_reg;
  assign m_pair_p     = pair_p_reg;

  // Line up the shared difference with the gate
  //
  // A difference that waited a cycle for the shared pipeline goes straight
  // to the gate, every other one waits here for a cycle.
  wire        late_valid = s_diff_valid && s_diff_late;

  reg         diff_valid_reg;
  reg         diff_kind_reg;
  reg         diff_big_reg;
  reg  [63:0] diff_x_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      diff_valid_reg <= 1'b0;
    end else begin
      diff_valid_reg <= s_diff_valid && !s_diff_late;
    end
    diff_kind_reg <= s_diff_kind;
    diff_big_reg  <= s_diff_big;
    diff_x_reg    <= s_diff_x;
  end

  wire        gate_valid = diff_valid_reg || late_valid;
  wire        gate_kind = late_valid ? s_diff_kind : diff_kind_reg;
  wire        gate_big = late_valid ? s_diff_big : diff_big_reg;
  wire [63:0] gate_x = late_valid ? s_diff_x : diff_x_reg;

  // Filter the delay and gate outliers
  wire        dly_outlier;
  wire        ofs_outlier;
  wire        gate_reseed;
  wire        offset_sent;

  mto_exch_gate u_gate (
      .clk             (clk),
      .rst             (rst),
      .clear           (clear),
      .reseed          (reseed),
      .ms_drop         (step_reg[STEP_MS_DROP]),
      .s_shift_valid   (step_reg[STEP_SHIFT]),
      .s_shift_value   (shift_value),
      .cfg_asym        (cfg_asym),
      .cfg_dly_gate    (cfg_dly_gate),
      .cfg_ofs_gate    (cfg_ofs_gate),
      .cfg_reseed_cnt  (cfg_reseed_cnt),
      .cfg_dly_filt    (cfg_dly_filt),
      .cfg_exch_timeout(cfg_exch_timeout),
      .epoch           (epoch),
      .s_valid         (gate_valid),
      .s_kind          (gate_kind),
      .s_big           (gate_big),
      .s_x             (gate_x),
      .s_big_sec       (gate_x[63:32]),
      .s_big_ns        (gate_x[31:0]),
      .m_ofs_valid     (m_ofs_valid),
      .m_ofs           (m_ofs),
      .sts_ofs         (sts_ofs),
      .sts_mpd         (sts_mpd),
      .sts_ofs_big     (sts_ofs_big),
      .sts_big_sec     (sts_big_sec),
      .sts_big_ns      (sts_big_ns),
      .sts_valid       (sts_valid),
      .dly_outlier     (dly_outlier),
      .ofs_outlier     (ofs_outlier),
      .reseed_inc      (gate_reseed),
      .offset_inc      (offset_sent)
  );

  assign cnt_inc = {
    dreq_expire,
    dreq_evict,
    offset_sent,
    gate_reseed,
    ofs_outlier,
    dly_outlier,
    pair_cnt_out_reg,
    filtered_reg
  };

endmodule
