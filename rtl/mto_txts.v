// Marettimo-PTP transmit path

`include "mto_defs.vh"

module mto_txts #(
    parameter TS_FIFO_DEPTH = 16
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [            63:0] s_tx_data,
    input  wire [             7:0] s_tx_ctrl,
    output wire [            63:0] m_tx_data,
    output wire [             7:0] m_tx_ctrl,
    input  wire [   `MTO_TS_W-1:0] tod_la,
    input  wire [  `MTO_GEN_W-1:0] tod_la_gen,
    input  wire [`MTO_PSTEP_W-1:0] tod_la_pstep,
    input  wire [            31:0] cfg_tx_lat,
    input  wire [  `MTO_GEN_W-1:0] cfg_gen,
    input  wire                    cfg_one_step_en,
    input  wire                    cfg_one_step_norec,
    output wire                    m_rec_valid,
    output wire [  `MTO_TXR_W-1:0] m_rec,
    input  wire                    fifo_pop,
    output wire [ `MTO_HREC_W-1:0] fifo_data,
    output wire [`MTO_LEVEL_W-1:0] fifo_level,
    output wire [             3:0] cnt_inc
);

  localparam NSF_W = `MTO_NS_W + `MTO_TFRAC_W;
  localparam OFS_W = 33;
  localparam [NSF_W:0] SECOND = 47'd1_000_000_000 << `MTO_TFRAC_W;
  localparam [OFS_W-1:0] LANE4_OFS = {{(OFS_W - 17) {1'b0}}, `MTO_LANE4_OFS};
  localparam SLOTS = 2;
  localparam [1:0] SLOTS_FULL = 2'd2;
  localparam NUM_W = 2;
  localparam NUMS = 1 << NUM_W;

  // Parse the input word
  wire                   sof;
  wire [            2:0] sof_lane;
  wire                   eof;
  wire [ `MTO_PST_W-1:0] status;
  wire                   event_msg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the header fields of the bundle reach the TX record
  wire [  `MTO_PR_W-1:0] msg;
  wire                   ptp;
  wire                   fcs_ok;
  wire [`MTO_HOFF_W-1:0] hdr_off;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   one_step;
  wire [`MTO_HOFF_W-1:0] one_step_off;

  mto_ptp_parser u_parser (
      .clk           (clk),
      .rst           (rst),
      .s_data        (s_tx_data),
      .s_ctrl        (s_tx_ctrl),
      .m_sof         (sof),
      .m_sof_lane    (sof_lane),
      .m_eof         (eof),
      .m_status      (status),
      .m_ptp         (ptp),
      .m_event       (event_msg),
      .m_msg         (msg),
      .m_fcs_ok      (fcs_ok),
      .m_hdr_off     (hdr_off),
      .m_one_step    (one_step),
      .m_one_step_off(one_step_off)
  );

  // Number the open frames and give a frame a slot at SOF if one is free.
  // Up to three frames can be open, and a frame that finds both slots held
  // gets none, so that no slot is taken from a frame that has not ended.
  reg  [NUM_W-1:0] sof_num_reg;
  reg  [NUM_W-1:0] eof_num_reg;
  reg  [ NUMS-1:0] held_reg;
  reg  [      0:0] slot_wr_reg;
  reg  [      0:0] slot_rd_reg;
  reg  [      1:0] slot_cnt_reg;

  wire             open_any = (sof_num_reg != eof_num_reg);
  wire             eof_held = held_reg[eof_num_reg];
  wire             release_slot = eof && open_any && eof_held;
  wire             grant = sof && ((slot_cnt_reg != SLOTS_FULL) || release_slot);

  always @(posedge clk) begin
    if (rst) begin
      sof_num_reg  <= {NUM_W{1'b0}};
      eof_num_reg  <= {NUM_W{1'b0}};
      held_reg     <= {NUMS{1'b0}};
      slot_wr_reg  <= 1'b0;
      slot_rd_reg  <= 1'b0;
      slot_cnt_reg <= 2'd0;
    end else begin
      if (sof) begin
        sof_num_reg           <= sof_num_reg + 1'b1;
        held_reg[sof_num_reg] <= grant;
      end
      if (eof && open_any) begin
        eof_num_reg <= eof_num_reg + 1'b1;
      end
      slot_wr_reg  <= slot_wr_reg + grant;
      slot_rd_reg  <= slot_rd_reg + release_slot;
      slot_cnt_reg <= slot_cnt_reg + {1'b0, grant} - {1'b0, release_slot};
    end
  end

  // Capture the lookahead TOD at SOF, which is the TOD of the launch edge
  reg cap_valid_reg;
  reg [0:0] cap_slot_reg;
  reg [`MTO_TS_W-1:0] cap_ts_reg;
  reg [`MTO_GEN_W-1:0] cap_gen_reg;
  reg [`MTO_PSTEP_W-1:0] cap_pstep_reg;
  reg [`MTO_GEN_W-1:0] cap_cfg_gen_reg;
  reg [OFS_W-1:0] cap_ofs_reg;
  wire [OFS_W-1:0] cap_ofs_next = {1'b0, cfg_tx_lat} +
      ((sof_lane == 3'd4) ? LANE4_OFS : {OFS_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      cap_valid_reg <= 1'b0;
    end else begin
      cap_valid_reg <= grant;
    end
    cap_slot_reg    <= slot_wr_reg;
    cap_ts_reg      <= tod_la;
    cap_gen_reg     <= tod_la_gen;
    cap_pstep_reg   <= tod_la_pstep;
    cap_cfg_gen_reg <= cfg_gen;
    cap_ofs_reg     <= cap_ofs_next;
  end

  // Add the offset below the second
  reg sum_valid_reg;
  reg [0:0] sum_slot_reg;
  reg [`MTO_SEC_W-1:0] sum_sec_reg;
  reg [`MTO_SEC_W-1:0] sum_sec_inc_reg;
  reg [NSF_W:0] sum_nsf_reg;
  reg [`MTO_GEN_W-1:0] sum_gen_reg;
  reg [`MTO_PSTEP_W-1:0] sum_pstep_reg;
  reg [`MTO_GEN_W-1:0] sum_cfg_gen_reg;
  wire [NSF_W:0] sum_nsf_next = {1'b0, cap_ts_reg[`MTO_TS_NS], cap_ts_reg[`MTO_TS_FRAC]} +
      {{(NSF_W + 1 - OFS_W) {1'b0}}, cap_ofs_reg};

  always @(posedge clk) begin
    if (rst) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= cap_valid_reg;
    end
    sum_slot_reg    <= cap_slot_reg;
    sum_sec_reg     <= cap_ts_reg[`MTO_TS_SEC];
    sum_sec_inc_reg <= cap_ts_reg[`MTO_TS_SEC] + 1'b1;
    sum_nsf_reg     <= sum_nsf_next;
    sum_gen_reg     <= cap_gen_reg;
    sum_pstep_reg   <= cap_pstep_reg;
    sum_cfg_gen_reg <= cap_cfg_gen_reg;
  end

  // Wrap nanoseconds into the second and fill the slot
  wire [NSF_W:0] wrap_nsf = sum_nsf_reg - SECOND;
  wire wrap = !wrap_nsf[NSF_W];
  wire [`MTO_TS_W-1:0] wrap_ts = wrap ? {sum_sec_inc_reg, wrap_nsf[NSF_W-1:0]} :
      {sum_sec_reg, sum_nsf_reg[NSF_W-1:0]};

  reg [`MTO_TS_W-1:0] slot_ts_reg[0:SLOTS-1];
  reg [`MTO_GEN_W-1:0] slot_gen_reg[0:SLOTS-1];
  reg [`MTO_PSTEP_W-1:0] slot_pstep_reg[0:SLOTS-1];
  reg [`MTO_GEN_W-1:0] slot_cfg_gen_reg[0:SLOTS-1];

  always @(posedge clk) begin
    if (sum_valid_reg) begin
      slot_ts_reg[sum_slot_reg]      <= wrap_ts;
      slot_gen_reg[sum_slot_reg]     <= sum_gen_reg;
      slot_pstep_reg[sum_slot_reg]   <= sum_pstep_reg;
      slot_cfg_gen_reg[sum_slot_reg] <= sum_cfg_gen_reg;
    end
  end

  // Delay every word by MTO_TX_LAT cycles and edit one-step Syncs on the way
  wire commit;

  mto_txts_edit u_edit (
      .clk            (clk),
      .rst            (rst),
      .s_data         (s_tx_data),
      .s_ctrl         (s_tx_ctrl),
      .s_sof          (sof),
      .s_sof_lane4    (sof_lane == 3'd4),
      .s_one_step     (one_step),
      .s_one_step_off (one_step_off),
      .s_one_step_corr(msg[`MTO_PR_CORR]),
      .s_ts           (slot_ts_reg[slot_wr_reg-1'b1]),
      .cfg_one_step_en(cfg_one_step_en && grant),
      .m_data         (m_tx_data),
      .m_ctrl         (m_tx_ctrl),
      .m_commit       (commit)
  );

  // Mark the slot of an edited frame whose record is suppressed
  reg             norec_reg;
  reg [SLOTS-1:0] slot_quiet_reg;

  always @(posedge clk) begin
    if (rst) begin
      norec_reg <= 1'b0;
    end else if (sof) begin
      norec_reg <= cfg_one_step_norec;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_quiet_reg <= {SLOTS{1'b0}};
    end else begin
      if (grant) begin
        slot_quiet_reg[slot_wr_reg] <= 1'b0;
      end
      if (commit) begin
        slot_quiet_reg[slot_wr_reg-1'b1] <= norec_reg;
      end
    end
  end

  // Emit the record of an OK event message at its end
  reg rec_valid_reg;
  reg [`MTO_TXR_W-1:0] rec_reg;
  reg bad_reg;
  wire rec_valid_next = release_slot && (status == `MTO_PST_OK) && event_msg &&
      !slot_quiet_reg[slot_rd_reg];
  wire bad_next = eof && ((status == `MTO_PST_BAD_FCS) || (status == `MTO_PST_ABORT) ||
      (status == `MTO_PST_RUNT) || (status == `MTO_PST_MALFORMED) || (open_any && !eof_held));

  always @(posedge clk) begin
    if (rst) begin
      rec_valid_reg <= 1'b0;
      bad_reg       <= 1'b0;
    end else begin
      rec_valid_reg <= rec_valid_next;
      bad_reg       <= bad_next;
    end
    if (rec_valid_next) begin
      rec_reg[`MTO_TXR_MSG_TYPE] <= msg[`MTO_PR_MSG_TYPE];
      rec_reg[`MTO_TXR_DOMAIN]   <= msg[`MTO_PR_DOMAIN];
      rec_reg[`MTO_TXR_SEQ_ID]   <= msg[`MTO_PR_SEQ_ID];
      rec_reg[`MTO_TXR_TS]       <= slot_ts_reg[slot_rd_reg];
      rec_reg[`MTO_TXR_GEN]      <= slot_gen_reg[slot_rd_reg];
      rec_reg[`MTO_TXR_CFG_GEN]  <= slot_cfg_gen_reg[slot_rd_reg];
      rec_reg[`MTO_TXR_PSTEP]    <= slot_pstep_reg[slot_rd_reg];
    end
  end

  assign m_rec_valid = rec_valid_reg;
  assign m_rec       = rec_reg;

  // Push the host record
  wire [`MTO_HREC_W-1:0] hrec;
  wire seen_inc;
  wire drop_inc;
  wire read_inc;

  assign hrec[`MTO_HREC_TS]       = rec_reg[`MTO_TXR_TS];
  assign hrec[`MTO_HREC_COARSE]   = 1'b0;
  assign hrec[`MTO_HREC_MSG_TYPE] = rec_reg[`MTO_TXR_MSG_TYPE];
  assign hrec[`MTO_HREC_DOMAIN]   = rec_reg[`MTO_TXR_DOMAIN];
  assign hrec[`MTO_HREC_SEQ_ID]   = rec_reg[`MTO_TXR_SEQ_ID];

  mto_rec_fifo #(
      .WIDTH(`MTO_HREC_W),
      .DEPTH(TS_FIFO_DEPTH)
  ) u_rec_fifo (
      .clk     (clk),
      .rst     (rst),
      .s_valid (rec_valid_reg),
      .s_data  (hrec),
      .pop     (fifo_pop),
      .m_data  (fifo_data),
      .level   (fifo_level),
      .seen_inc(seen_inc),
      .drop_inc(drop_inc),
      .read_inc(read_inc)
  );

  assign cnt_inc = {bad_reg, read_inc, drop_inc, seen_inc};

endmodule
