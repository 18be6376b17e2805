// Marettimo-PTP exchange channel

`include "mto_defs.vh"

module mto_exch_chan (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  clear,
    input  wire                  step,
    input  wire                  reseed,
    input  wire [`MTO_GEN_W-1:0] cfg_gen,
    input  wire [           7:0] cfg_domain,
    input  wire [          79:0] cfg_master_id,
    input  wire [          79:0] cfg_own_id,
    input  wire [          31:0] cfg_asym,
    input  wire [          31:0] cfg_rx_lat,
    input  wire [          31:0] cfg_tx_lat,
    input  wire [          31:0] cfg_dly_gate,
    input  wire [          31:0] cfg_ofs_gate,
    input  wire [           7:0] cfg_reseed_cnt,
    input  wire [           3:0] cfg_dly_filt,
    input  wire [          15:0] cfg_exch_timeout,
    input  wire                  epoch,
    input  wire                  s_rx_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`MTO_RXR_W-1:0] s_rx_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  s_tx_valid,
    input  wire [`MTO_TXR_W-1:0] s_tx_rec,
    output wire                  m_ofs_valid,
    output wire [`MTO_OFS_W-1:0] m_ofs,
    output wire [          63:0] sts_ofs,
    output wire [          31:0] sts_mpd,
    output wire                  sts_ofs_big,
    output wire [          31:0] sts_big_sec,
    output wire [          31:0] sts_big_ns,
    output wire                  sts_valid,
    output wire [           9:0] cnt_inc
);

  localparam TS_W = `MTO_TS_W;
  localparam WTS_W = `MTO_WTS_W;
  localparam PSTEP_W = `MTO_PSTEP_W;
  // Pair operand {sec 48, ns 32, frac 16}
  localparam OPD_W = 96;
  localparam KIND_SYNC = 1'b0;
  localparam KIND_DELAY = 1'b1;
  localparam BACKLOG_MAX = 2'd3;
  // Cycles from a generation change to its effect on each stage
  localparam STEP_RETIRE = 1;
  localparam STEP_SUM = 2;
  localparam STEP_MS_DROP = 7;
  localparam STEP_SHIFT = 13;

  // Extract record fields
  wire [3:0] rx_type = s_rx_rec[`MTO_PR_MSG_TYPE];
  wire [7:0] rx_domain = s_rx_rec[`MTO_PR_DOMAIN];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] rx_flags = s_rx_rec[`MTO_PR_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [79:0] rx_src_id = s_rx_rec[`MTO_PR_SRC_ID];
  wire [79:0] rx_req_id = s_rx_rec[`MTO_PR_REQ_ID];
  wire [`MTO_GEN_W-1:0] rx_gen = s_rx_rec[`MTO_RXR_GEN];
  wire [`MTO_GEN_W-1:0] rx_cfg_gen = s_rx_rec[`MTO_RXR_CFG_GEN];
  wire [3:0] tx_type = s_tx_rec[`MTO_TXR_MSG_TYPE];
  wire [7:0] tx_domain = s_tx_rec[`MTO_TXR_DOMAIN];
  wire [`MTO_GEN_W-1:0] tx_gen = s_tx_rec[`MTO_TXR_GEN];
  wire [`MTO_GEN_W-1:0] tx_cfg_gen = s_tx_rec[`MTO_TXR_CFG_GEN];

  // Filter the reference port's records
  wire rx_is_sync = (rx_type == `MTO_MSG_SYNC);
  wire rx_is_fup = (rx_type == `MTO_MSG_FOLLOW_UP);
  wire rx_is_dresp = (rx_type == `MTO_MSG_DELAY_RESP);
  wire rx_used = s_rx_valid && (rx_is_sync || rx_is_fup || rx_is_dresp);
  wire rx_pass = (rx_domain == cfg_domain) && (rx_gen == cfg_gen) && (rx_cfg_gen == cfg_gen) &&
                 (rx_src_id == cfg_master_id) && (!rx_is_dresp || (rx_req_id == cfg_own_id));
  wire tx_used = s_tx_valid && (tx_type == `MTO_MSG_DELAY_REQ);
  wire tx_pass = (tx_domain == cfg_domain) && (tx_gen == cfg_gen) && (tx_cfg_gen == cfg_gen);

  reg rx_keep_reg;
  reg rx_sync_reg;
  reg rx_fup_reg;
  reg rx_dresp_reg;
  reg rx_two_step_reg;
  reg [15:0] rx_seq_reg;
  reg [63:0] rx_corr_reg;
  reg [WTS_W-1:0] rx_body_reg;
  reg [TS_W-1:0] rx_ts_reg;
  reg [PSTEP_W-1:0] rx_pstep_reg;
  reg tx_keep_reg;
  reg [15:0] tx_seq_reg;
  reg [TS_W-1:0] tx_ts_reg;
  reg [PSTEP_W-1:0] tx_pstep_reg;
  reg epoch_reg;

  reg [1:0] backlog_reg;
  reg [1:0] backlog_next;
  reg filtered_reg;
  reg filtered_next;
  reg [2:0] filtered_sum;
  reg [2:0] filtered_left;

  always @(posedge clk) begin
    if (rst || clear) begin
      rx_keep_reg <= 1'b0;
      tx_keep_reg <= 1'b0;
      epoch_reg   <= 1'b0;
    end else begin
      rx_keep_reg <= rx_used && rx_pass;
      tx_keep_reg <= tx_used && tx_pass;
      epoch_reg   <= epoch;
    end
    if (rx_used) begin
      rx_sync_reg     <= rx_is_sync;
      rx_fup_reg      <= rx_is_fup;
      rx_dresp_reg    <= rx_is_dresp;
      rx_two_step_reg <= rx_flags[`MTO_FLAG_TWO_STEP];
      rx_seq_reg      <= s_rx_rec[`MTO_PR_SEQ_ID];
      rx_corr_reg     <= s_rx_rec[`MTO_PR_CORR];
      rx_body_reg     <= s_rx_rec[`MTO_PR_BODY_TS];
      rx_ts_reg       <= s_rx_rec[`MTO_RXR_TS];
      rx_pstep_reg    <= s_rx_rec[`MTO_RXR_PSTEP];
    end
    if (tx_used) begin
      tx_seq_reg   <= s_tx_rec[`MTO_TXR_SEQ_ID];
      tx_ts_reg    <= s_tx_rec[`MTO_TXR_TS];
      tx_pstep_reg <= s_tx_rec[`MTO_TXR_PSTEP];
    end
  end

  // Count filtered records, one increment per cycle
  always @* begin
    filtered_sum  = {1'b0, backlog_reg} + {2'd0, rx_used && !rx_pass} + {2'd0, tx_used && !tx_pass};
    filtered_next = (filtered_sum != 3'd0);
    filtered_left = filtered_sum - {2'd0, filtered_next};
    backlog_next  = (filtered_left > {1'b0, BACKLOG_MAX}) ? BACKLOG_MAX : filtered_left[1:0];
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
  reg [32:0] lat_half_reg;

  wire [32:0] rx_lat_fall = {1'b0, rx_lat_prev_reg} - {1'b0, cfg_rx_lat};
  wire [32:0] tx_lat_fall = {1'b0, tx_lat_prev_reg} - {1'b0, cfg_tx_lat};
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [        33:0] lat_fall_sum = {rx_lat_fall_reg[32], rx_lat_fall_reg} +
                                            {tx_lat_fall_reg[32], tx_lat_fall_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    rx_lat_prev_reg <= cfg_rx_lat;
    tx_lat_prev_reg <= cfg_tx_lat;
    if (step_reg[STEP_RETIRE]) begin
      rx_lat_fall_reg <= rx_lat_fall;
      tx_lat_fall_reg <= tx_lat_fall;
    end
    // Halve the falling sum by dropping its low bit, which rounds down
    if (step_reg[STEP_SUM]) begin
      lat_half_reg <= lat_fall_sum[33:1];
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
  reg stale_fup_reg;
  reg stale_dresp_reg;
  reg gap_reg;

  wire sync_in = rx_keep_reg && rx_sync_reg;
  wire fup_in = rx_keep_reg && rx_fup_reg;
  wire dresp_in = rx_keep_reg && rx_dresp_reg;
  wire gap = sync_in && last_seq_valid_reg && (rx_seq_reg != last_seq_reg + 16'd1);
  wire one_step = sync_in && !rx_two_step_reg;
  wire fup_hit = fup_in && held_sync_valid_reg && (rx_seq_reg == held_sync_seq_reg);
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
      .retire          (step_reg[STEP_RETIRE]),
      .cfg_exch_timeout(cfg_exch_timeout),
      .epoch           (epoch_reg),
      .s_req_valid     (tx_keep_reg),
      .s_req_seq       (tx_seq_reg),
      .s_req_ts        (tx_ts_reg),
      .s_req_pstep     (tx_pstep_reg),
      .s_resp_valid    (dresp_in),
      .s_resp_seq      (rx_seq_reg),
      .m_hit           (dresp_hit),
      .m_match         (dresp_match),
      .m_ts            (dreq_ts),
      .m_pstep         (dreq_pstep),
      .evict_inc       (dreq_evict),
      .expire_inc      (dreq_expire)
  );

  // Widen timestamps to the pair operand
  wire [OPD_W-1:0] rx_ts_opd = {
    rx_ts_reg[`MTO_TS_SEC], 2'b00, rx_ts_reg[`MTO_TS_NS], rx_ts_reg[`MTO_TS_FRAC]
  };
  wire [OPD_W-1:0] rx_body_opd = {rx_body_reg, 16'd0};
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
    pair_c1_next         = rx_corr_reg;
    pair_c2_next         = 64'd0;
    pair_p_next          = rx_pstep_reg;

    // Hold a two-step Sync, drop any older one
    if (sync_in) begin
      held_sync_valid_next = rx_two_step_reg;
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
      pair_c2_next = rx_corr_reg;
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
    if (step_reg[STEP_RETIRE]) begin
      held_sync_old_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      held_sync_valid_reg <= 1'b0;
      held_sync_old_reg   <= 1'b0;
      last_seq_valid_reg  <= 1'b0;
      pair_valid_reg      <= 1'b0;
      stale_fup_reg       <= 1'b0;
      stale_dresp_reg     <= 1'b0;
      gap_reg             <= 1'b0;
    end else begin
      held_sync_valid_reg <= held_sync_valid_next;
      held_sync_old_reg   <= held_sync_old_next;
      last_seq_valid_reg  <= last_seq_valid_next;
      pair_valid_reg      <= pair_valid_next;
      stale_fup_reg       <= fup_in && !fup_hit;
      stale_dresp_reg     <= dresp_in && !dresp_hit;
      gap_reg             <= gap;
    end
    if (sync_in) begin
      held_sync_seq_reg   <= rx_seq_reg;
      held_sync_ts_reg    <= rx_ts_reg;
      held_sync_corr_reg  <= rx_corr_reg;
      held_sync_pstep_reg <= rx_pstep_reg;
      last_seq_reg        <= rx_seq_reg;
    end
    if (pair_valid_next) begin
      pair_kind_reg <= pair_kind_next;
      pair_a_reg    <= pair_a_next;
      pair_b_reg    <= pair_b_next;
      pair_c1_reg   <= pair_c1_next;
      pair_c2_reg   <= pair_c2_next;
      pair_p_reg    <= pair_p_next;
    end
  end

  // Form timestamp differences
  wire        diff_valid;
  wire        diff_kind;
  wire        diff_big;
  wire [63:0] diff_x;
  wire [31:0] diff_big_sec;
  wire [31:0] diff_big_ns;

  mto_exch_diff u_diff (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .s_valid  (pair_valid_reg),
      .s_kind   (pair_kind_reg),
      .s_a      (pair_a_reg),
      .s_b      (pair_b_reg),
      .s_c1     (pair_c1_reg),
      .s_c2     (pair_c2_reg),
      .s_p      (pair_p_reg),
      .m_valid  (diff_valid),
      .m_kind   (diff_kind),
      .m_big    (diff_big),
      .m_x      (diff_x),
      .m_big_sec(diff_big_sec),
      .m_big_ns (diff_big_ns)
  );

  // Filter the delay and gate outliers
  wire dly_outlier;
  wire ofs_outlier;
  wire gate_reseed;
  wire offset_sent;

  mto_exch_gate u_gate (
      .clk             (clk),
      .rst             (rst),
      .clear           (clear),
      .reseed          (reseed),
      .ms_drop         (step_reg[STEP_MS_DROP]),
      .shift_valid     (step_reg[STEP_SHIFT]),
      .shift_value     (shift_value),
      .cfg_asym        (cfg_asym),
      .cfg_dly_gate    (cfg_dly_gate),
      .cfg_ofs_gate    (cfg_ofs_gate),
      .cfg_reseed_cnt  (cfg_reseed_cnt),
      .cfg_dly_filt    (cfg_dly_filt),
      .cfg_exch_timeout(cfg_exch_timeout),
      .epoch           (epoch),
      .s_valid         (diff_valid),
      .s_kind          (diff_kind),
      .s_big           (diff_big),
      .s_x             (diff_x),
      .s_big_sec       (diff_big_sec),
      .s_big_ns        (diff_big_ns),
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
    gap_reg,
    stale_dresp_reg,
    stale_fup_reg,
    filtered_reg
  };

endmodule
