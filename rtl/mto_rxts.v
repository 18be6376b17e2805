// Marettimo-PTP receive path

`include "mto_defs.vh"

module mto_rxts #(
    parameter TS_FIFO_DEPTH = 16
) (
    input  wire                    rx_clk,
    input  wire                    rx_rst,
    input  wire [            63:0] s_rx_data,
    input  wire [             7:0] s_rx_ctrl,
    output wire [            63:0] m_rx_data,
    output wire [             7:0] m_rx_ctrl,
    input  wire [ `MTO_CCNT_W-1:0] rx_gray_rise,
    input  wire [ `MTO_CCNT_W-1:0] rx_gray_fall,
    input  wire                    clk,
    input  wire                    rst,
    output wire                    m_sfd_valid,
    output wire [ `MTO_CCNT_W-1:0] m_sfd_cnt_rise,
    output wire [ `MTO_CCNT_W-1:0] m_sfd_cnt_fall,
    output wire [  `MTO_TAG_W-1:0] m_sfd_tag,
    input  wire                    s_mts_valid,
    input  wire [   `MTO_TS_W-1:0] s_mts_ts,
    input  wire [  `MTO_GEN_W-1:0] s_mts_gen,
    input  wire [`MTO_PSTEP_W-1:0] s_mts_pstep,
    input  wire                    s_mts_coarse,
    input  wire [  `MTO_TAG_W-1:0] s_mts_tag,
    output wire                    m_rec_valid,
    output wire [  `MTO_RXR_W-1:0] m_rec,
    input  wire [            31:0] cfg_rx_lat,
    input  wire [  `MTO_GEN_W-1:0] cfg_gen,
    input  wire                    fifo_pop,
    output wire [ `MTO_HREC_W-1:0] fifo_data,
    output wire [`MTO_LEVEL_W-1:0] fifo_level,
    output wire [             8:0] cnt_inc
);

  localparam WORD_W = 72;
  localparam [WORD_W-1:0] IDLE_WORD = {8'hFF, {8{`MTO_XGMII_IDLE}}};
  localparam CNT_W = `MTO_CCNT_W;
  localparam TAG_W = `MTO_TAG_W;
  localparam TAGS = 1 << TAG_W;

  // SFD item {frame, cnt_rise, cnt_fall, lane4}
  localparam ITEM_W = TAG_W + 2 * CNT_W + 1;
  localparam ITEM_FRAME_LSB = 2 * CNT_W + 1;
  localparam ITEM_RISE_LSB = CNT_W + 1;
  localparam ITEM_FALL_LSB = 1;

  // Kept message fields {req_id, body_ts, seq_id, src_id, corr, two_step, domain, type}
  localparam MSG_DOMAIN_LSB = `MTO_MSG_TYPE_W;
  localparam MSG_TWO_STEP = MSG_DOMAIN_LSB + `MTO_DOMAIN_W;
  localparam MSG_CORR_LSB = MSG_TWO_STEP + 1;
  localparam MSG_SRC_LSB = MSG_CORR_LSB + `MTO_CORR_W;
  localparam MSG_SEQ_LSB = MSG_SRC_LSB + `MTO_PID_W;
  localparam MSG_BODY_LSB = MSG_SEQ_LSB + `MTO_SEQ_ID_W;
  localparam MSG_REQ_LSB = MSG_BODY_LSB + `MTO_WTS_W;
  localparam MSG_W = MSG_REQ_LSB + `MTO_PID_W;

  // Result of a taken frame {frame, status, event, message fields}
  localparam RES_W = TAG_W + `MTO_PST_W + 1 + MSG_W;
  localparam RES_FRAME_LSB = RES_W - TAG_W;
  localparam RES_STATUS_LSB = RES_FRAME_LSB - `MTO_PST_W;
  localparam RES_EVENT = RES_STATUS_LSB - 1;

  // Status of a frame that was not taken {orphan, status}
  localparam STS_W = 1 + `MTO_PST_W;

  // Size both crossings for two entries at the minimum frame spacing
  localparam SFD_DEPTH_LOG2 = 2;
  localparam RES_DEPTH_LOG2 = 2;
  localparam STS_DEPTH_LOG2 = 4;

  // SOFs of frames of at least 64 octets are 9 words apart or more
  localparam GAP_W = 4;
  localparam [GAP_W-1:0] SOF_GAP = 4'd9;

  localparam OPEN_W = 2;
  localparam OPEN_MAX = 3;

  localparam QPTR_W = 2;
  localparam [QPTR_W:0] QDEPTH = 3'd4;
  localparam FLIGHT_W = 3;

  localparam NSF_W = `MTO_NS_W + `MTO_TFRAC_W;
  localparam SUM_W = NSF_W + 2;
  localparam DELTA_W = 33;
  localparam [SUM_W-1:0] SECOND = 48'd1_000_000_000 << `MTO_TFRAC_W;
  localparam [DELTA_W-1:0] LANE4_OFS = {{(DELTA_W - 17) {1'b0}}, `MTO_LANE4_OFS};

  function [CNT_W-1:0] gray_to_bin;
    input [CNT_W-1:0] gray;
    integer k;
    begin
      for (k = 0; k < CNT_W; k = k + 1) begin
        gray_to_bin[k] = ^(gray >> k);
      end
    end
  endfunction

  // Pass the MII through with two cycles of latency
  reg [WORD_W-1:0] pass_d1_reg;
  reg [WORD_W-1:0] pass_d2_reg;

  always @(posedge rx_clk) begin
    if (rx_rst) begin
      pass_d1_reg <= IDLE_WORD;
      pass_d2_reg <= IDLE_WORD;
    end else begin
      pass_d1_reg <= {s_rx_ctrl, s_rx_data};
      pass_d2_reg <= pass_d1_reg;
    end
  end

  assign m_rx_data = pass_d2_reg[63:0];
  assign m_rx_ctrl = pass_d2_reg[71:64];

  // Parse the input word
  wire                   sof;
  wire [            2:0] sof_lane;
  wire                   eof;
  wire [ `MTO_PST_W-1:0] status;
  wire                   event_msg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  `MTO_PR_W-1:0] msg;

  // Outputs the RX path does not need
  wire                   ptp;
  wire                   fcs_ok;
  wire [`MTO_HOFF_W-1:0] hdr_off;
  wire                   one_step;
  wire [`MTO_HOFF_W-1:0] one_step_off;
  /* verilator lint_on UNUSEDSIGNAL */

  mto_ptp_parser u_parser (
      .clk           (rx_clk),
      .rst           (rx_rst),
      .s_data        (s_rx_data),
      .s_ctrl        (s_rx_ctrl),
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

  // Take an SOF only when both crossings accept writes. A frame that starts
  // in the flush after an RX reset would otherwise lose its item but keep its
  // result, which the core side then counts as an orphan.
  /* verilator lint_off UNUSEDSIGNAL */
  wire sfd_s_ready;
  wire res_s_ready;
  wire sts_s_ready;
  wire sts_s_flush;
  /* verilator lint_on UNUSEDSIGNAL */
  wire sfd_s_flush;
  wire res_s_flush;

  // Take an SOF also only SOF_GAP cycles or more after the last taken one,
  // because the item, result and merge queues are sized for the minimum
  // frame spacing. Only a frame behind a runt can start sooner.
  reg [GAP_W-1:0] gap_reg;
  wire gap_ok = (gap_reg == SOF_GAP);
  wire sof_taken = sof && !sfd_s_flush && !res_s_flush && gap_ok;

  always @(posedge rx_clk) begin
    if (rx_rst) begin
      gap_reg <= SOF_GAP;
    end else if (sof_taken) begin
      gap_reg <= {{(GAP_W - 1) {1'b0}}, 1'b1};
    end else if (!gap_ok) begin
      gap_reg <= gap_reg + 1'b1;
    end
  end

  // Number the taken frames and track up to three open frames, newest in
  // bit 0. A frame that was not taken stays open, so that its end is not
  // given to the frame after it.
  reg [TAG_W-1:0] frame_reg;
  reg [OPEN_W-1:0] pend_reg;
  reg [OPEN_W-1:0] pend_next;
  reg [OPEN_MAX-1:0] taken_reg;
  reg [OPEN_MAX-1:0] spaced_reg;
  reg [OPEN_MAX-1:0] open_mask;
  reg oldest_taken;
  reg oldest_spaced;
  reg [OPEN_W-1:0] taken_open;
  wire pend_any = (pend_reg != {OPEN_W{1'b0}});
  wire [TAG_W-1:0] eof_frame = frame_reg - {{(TAG_W - OPEN_W) {1'b0}}, taken_open};
  integer k;

  always @* begin
    open_mask    = ~({OPEN_MAX{1'b1}} << pend_reg);
    oldest_taken = pend_any && taken_reg[pend_reg-1'b1];
    oldest_spaced = pend_any && spaced_reg[pend_reg-1'b1];
    taken_open   = {OPEN_W{1'b0}};
    for (k = 0; k < OPEN_MAX; k = k + 1) begin
      taken_open = taken_open + {{(OPEN_W - 1) {1'b0}}, taken_reg[k] && open_mask[k]};
    end

    pend_next = pend_reg;
    if (sof && !(eof && pend_any)) begin
      pend_next = pend_reg + 1'b1;
    end else if (!sof && eof && pend_any) begin
      pend_next = pend_reg - 1'b1;
    end
  end

  always @(posedge rx_clk) begin
    if (rx_rst) begin
      frame_reg  <= {TAG_W{1'b0}};
      pend_reg   <= {OPEN_W{1'b0}};
      taken_reg  <= {OPEN_MAX{1'b0}};
      spaced_reg <= {OPEN_MAX{1'b1}};
    end else begin
      frame_reg <= frame_reg + {{(TAG_W - 1) {1'b0}}, sof_taken};
      pend_reg  <= pend_next;
      if (sof) begin
        taken_reg  <= {taken_reg[OPEN_MAX-2:0], sof_taken};
        spaced_reg <= {spaced_reg[OPEN_MAX-2:0], gap_ok};
      end
    end
  end

  // Write the SFD item one cycle after m_sof. The synchronizer output then
  // holds the counters as sampled by the edge that received the SOF word.
  reg item_valid_reg;
  reg [TAG_W-1:0] item_frame_reg;
  reg item_lane4_reg;
  wire [ITEM_W-1:0] item_data = {
    item_frame_reg, gray_to_bin(rx_gray_rise), gray_to_bin(rx_gray_fall), item_lane4_reg
  };

  always @(posedge rx_clk) begin
    if (rx_rst) begin
      item_valid_reg <= 1'b0;
    end else begin
      item_valid_reg <= sof_taken;
    end
    item_frame_reg <= frame_reg;
    item_lane4_reg <= (sof_lane == 3'd4);
  end

  // Write the result of a taken frame one cycle after m_eof, never ahead of
  // its own item. A frame that was not taken sends only its status, and an
  // OK frame that came too soon counts as an orphan.
  reg res_in_valid_reg;
  reg [RES_W-1:0] res_in_reg;
  reg sts_in_valid_reg;
  reg [STS_W-1:0] sts_in_reg;
  wire sts_orphan = !oldest_spaced && (status == `MTO_PST_OK);
  wire sts_bad = (status != `MTO_PST_OK) && (status != `MTO_PST_NOT_PTP);

  // Carry only the message fields that the exchange and the host records
  // read. The encapsulation and every flag but two-step stay behind.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] msg_flags = msg[`MTO_PR_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MSG_W-1:0] msg_kept = {
    msg[`MTO_PR_REQ_ID],
    msg[`MTO_PR_BODY_TS],
    msg[`MTO_PR_SEQ_ID],
    msg[`MTO_PR_SRC_ID],
    msg[`MTO_PR_CORR],
    msg_flags[`MTO_FLAG_TWO_STEP],
    msg[`MTO_PR_DOMAIN],
    msg[`MTO_PR_MSG_TYPE]
  };

  always @(posedge rx_clk) begin
    if (rx_rst) begin
      res_in_valid_reg <= 1'b0;
      sts_in_valid_reg <= 1'b0;
    end else begin
      res_in_valid_reg <= eof && oldest_taken;
      sts_in_valid_reg <= eof && !oldest_taken && (sts_orphan || sts_bad);
    end
    if (eof) begin
      res_in_reg <= {eof_frame, status, event_msg, msg_kept};
      sts_in_reg <= {sts_orphan, status};
    end
  end

  // Cross items and results into the core domain. A write is dropped while
  // its FIFO is not ready, which can happen only during a flush.
  wire              sfd_m_valid;
  wire [ITEM_W-1:0] sfd_m_data;
  wire              sfd_m_flush;

  mto_async_fifo #(
      .WIDTH     (ITEM_W),
      .DEPTH_LOG2(SFD_DEPTH_LOG2)
  ) u_sfd_fifo (
      .s_clk  (rx_clk),
      .s_rst  (rx_rst),
      .s_valid(item_valid_reg),
      .s_ready(sfd_s_ready),
      .s_data (item_data),
      .m_clk  (clk),
      .m_rst  (rst),
      .m_valid(sfd_m_valid),
      .m_ready(1'b1),
      .m_data (sfd_m_data),
      .s_flush(sfd_s_flush),
      .m_flush(sfd_m_flush)
  );

  wire             res_m_valid;
  wire             res_m_ready;
  wire [RES_W-1:0] res_m_data;
  wire             res_m_flush;

  mto_async_fifo #(
      .WIDTH     (RES_W),
      .DEPTH_LOG2(RES_DEPTH_LOG2)
  ) u_res_fifo (
      .s_clk  (rx_clk),
      .s_rst  (rx_rst),
      .s_valid(res_in_valid_reg),
      .s_ready(res_s_ready),
      .s_data (res_in_reg),
      .m_clk  (clk),
      .m_rst  (rst),
      .m_valid(res_m_valid),
      .m_ready(res_m_ready),
      .m_data (res_m_data),
      .s_flush(res_s_flush),
      .m_flush(res_m_flush)
  );

  // Statuses are lost only when frames shorter than the minimum spacing keep
  // coming for longer than this crossing can hold
  wire             sts_m_valid;
  wire             sts_m_ready;
  wire [STS_W-1:0] sts_m_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire             sts_m_flush;
  /* verilator lint_on UNUSEDSIGNAL */

  mto_async_fifo #(
      .WIDTH     (STS_W),
      .DEPTH_LOG2(STS_DEPTH_LOG2)
  ) u_sts_fifo (
      .s_clk  (rx_clk),
      .s_rst  (rx_rst),
      .s_valid(sts_in_valid_reg),
      .s_ready(sts_s_ready),
      .s_data (sts_in_reg),
      .m_clk  (clk),
      .m_rst  (rst),
      .m_valid(sts_m_valid),
      .m_ready(sts_m_ready),
      .m_data (sts_m_data),
      .s_flush(sts_s_flush),
      .m_flush(sts_m_flush)
  );

  // Pass each SFD item to the merge and remember its lane by frame number
  reg             sfd_valid_reg;
  reg [CNT_W-1:0] sfd_cnt_rise_reg;
  reg [CNT_W-1:0] sfd_cnt_fall_reg;
  reg [TAG_W-1:0] sfd_tag_reg;
  reg [ TAGS-1:0] lane4_reg;

  always @(posedge clk) begin
    if (rst) begin
      sfd_valid_reg <= 1'b0;
    end else begin
      sfd_valid_reg <= sfd_m_valid;
    end
    sfd_cnt_rise_reg <= sfd_m_data[ITEM_RISE_LSB+:CNT_W];
    sfd_cnt_fall_reg <= sfd_m_data[ITEM_FALL_LSB+:CNT_W];
    sfd_tag_reg      <= sfd_m_data[ITEM_FRAME_LSB+:TAG_W];
    if (sfd_m_valid) begin
      lane4_reg[sfd_m_data[ITEM_FRAME_LSB+:TAG_W]] <= sfd_m_data[0];
    end
  end

  assign m_sfd_valid    = sfd_valid_reg;
  assign m_sfd_cnt_rise = sfd_cnt_rise_reg;
  assign m_sfd_cnt_fall = sfd_cnt_fall_reg;
  assign m_sfd_tag      = sfd_tag_reg;

  // Count items inside the merge. Those sent before a flush come back stale
  // and are discarded in order, because the merge has a fixed latency.
  reg [FLIGHT_W-1:0] merge_cnt_reg;
  reg [FLIGHT_W-1:0] stale_cnt_reg;
  wire stale_any = (stale_cnt_reg != {FLIGHT_W{1'b0}});
  wire [FLIGHT_W-1:0] merge_cnt_next = merge_cnt_reg + {{(FLIGHT_W - 1) {1'b0}}, sfd_valid_reg} -
      {{(FLIGHT_W - 1) {1'b0}}, s_mts_valid};
  wire [FLIGHT_W-1:0] stale_cnt_next = sfd_m_flush ? merge_cnt_next :
      stale_cnt_reg - {{(FLIGHT_W - 1) {1'b0}}, s_mts_valid && stale_any};
  wire mts_take = s_mts_valid && !stale_any && !sfd_m_flush;

  always @(posedge clk) begin
    if (rst) begin
      merge_cnt_reg <= {FLIGHT_W{1'b0}};
      stale_cnt_reg <= {FLIGHT_W{1'b0}};
    end else begin
      merge_cnt_reg <= merge_cnt_next;
      stale_cnt_reg <= stale_cnt_next;
    end
  end

  // Prepare the latency term for both SOF lanes, with its generation
  reg [   DELTA_W-1:0] delta0_reg;
  reg [   DELTA_W-1:0] delta4_reg;
  reg [`MTO_GEN_W-1:0] lat_gen_reg;

  always @(posedge clk) begin
    delta0_reg  <= {DELTA_W{1'b0}} - {1'b0, cfg_rx_lat};
    delta4_reg  <= LANE4_OFS - {1'b0, cfg_rx_lat};
    lat_gen_reg <= cfg_gen;
  end

  // Select the latency term of the merged timestamp
  reg                    adj1_valid_reg;
  reg [       TAG_W-1:0] adj1_tag_reg;
  reg [  `MTO_SEC_W-1:0] adj1_sec_reg;
  reg [       NSF_W-1:0] adj1_nsf_reg;
  reg [     DELTA_W-1:0] adj1_delta_reg;
  reg [  `MTO_GEN_W-1:0] adj1_gen_reg;
  reg [`MTO_PSTEP_W-1:0] adj1_pstep_reg;
  reg                    adj1_coarse_reg;
  reg [  `MTO_GEN_W-1:0] adj1_cfg_gen_reg;

  always @(posedge clk) begin
    if (rst || sfd_m_flush) begin
      adj1_valid_reg <= 1'b0;
    end else begin
      adj1_valid_reg <= mts_take;
    end
    adj1_tag_reg     <= s_mts_tag;
    adj1_sec_reg     <= s_mts_ts[`MTO_TS_SEC];
    adj1_nsf_reg     <= {s_mts_ts[`MTO_TS_NS], s_mts_ts[`MTO_TS_FRAC]};
    adj1_delta_reg   <= lane4_reg[s_mts_tag] ? delta4_reg : delta0_reg;
    adj1_gen_reg     <= s_mts_gen;
    adj1_pstep_reg   <= s_mts_pstep;
    adj1_coarse_reg  <= s_mts_coarse;
    adj1_cfg_gen_reg <= lat_gen_reg;
  end

  // Add the term below the second
  reg                    adj2_valid_reg;
  reg [       TAG_W-1:0] adj2_tag_reg;
  reg [  `MTO_SEC_W-1:0] adj2_sec_reg;
  reg [  `MTO_SEC_W-1:0] adj2_sec_inc_reg;
  reg [  `MTO_SEC_W-1:0] adj2_sec_dec_reg;
  reg [       SUM_W-1:0] adj2_sum_reg;
  reg [  `MTO_GEN_W-1:0] adj2_gen_reg;
  reg [`MTO_PSTEP_W-1:0] adj2_pstep_reg;
  reg                    adj2_coarse_reg;
  reg [  `MTO_GEN_W-1:0] adj2_cfg_gen_reg;

  always @(posedge clk) begin
    if (rst || sfd_m_flush) begin
      adj2_valid_reg <= 1'b0;
    end else begin
      adj2_valid_reg <= adj1_valid_reg;
    end
    adj2_tag_reg <= adj1_tag_reg;
    adj2_sec_reg <= adj1_sec_reg;
    adj2_sec_inc_reg <= adj1_sec_reg + 1'b1;
    adj2_sec_dec_reg <= adj1_sec_reg - 1'b1;
    adj2_sum_reg     <= {2'b00, adj1_nsf_reg} +
        {{(SUM_W - DELTA_W) {adj1_delta_reg[DELTA_W-1]}}, adj1_delta_reg};
    adj2_gen_reg <= adj1_gen_reg;
    adj2_pstep_reg <= adj1_pstep_reg;
    adj2_coarse_reg <= adj1_coarse_reg;
    adj2_cfg_gen_reg <= adj1_cfg_gen_reg;
  end

  // Wrap nanoseconds into the second with a carry or borrow
  wire [    SUM_W-1:0] wrap_up = adj2_sum_reg - SECOND;
  wire [    NSF_W-1:0] wrap_down = adj2_sum_reg[NSF_W-1:0] + SECOND[NSF_W-1:0];
  reg  [`MTO_TS_W-1:0] wrap_ts;

  always @* begin
    if (adj2_sum_reg[SUM_W-1]) begin
      wrap_ts = {adj2_sec_dec_reg, wrap_down[NSF_W-1:0]};
    end else if (!wrap_up[SUM_W-1]) begin
      wrap_ts = {adj2_sec_inc_reg, wrap_up[NSF_W-1:0]};
    end else begin
      wrap_ts = {adj2_sec_reg, adj2_sum_reg[NSF_W-1:0]};
    end
  end

  // Queue the final timestamps
  reg  [       TAG_W-1:0] q_tag_reg                                        [0:QDEPTH-1];
  reg  [   `MTO_TS_W-1:0] q_ts_reg                                         [0:QDEPTH-1];
  reg  [  `MTO_GEN_W-1:0] q_gen_reg                                        [0:QDEPTH-1];
  reg  [`MTO_PSTEP_W-1:0] q_pstep_reg                                      [0:QDEPTH-1];
  reg                     q_coarse_reg                                     [0:QDEPTH-1];
  reg  [  `MTO_GEN_W-1:0] q_cfg_gen_reg                                    [0:QDEPTH-1];
  reg  [      QPTR_W-1:0] q_rd_reg;
  reg  [      QPTR_W-1:0] q_wr_reg;
  reg  [        QPTR_W:0] q_cnt_reg;
  wire                    q_any = (q_cnt_reg != {(QPTR_W + 1) {1'b0}});
  wire                    q_full = (q_cnt_reg == QDEPTH);
  wire                    q_push = adj2_valid_reg;

  // Hold one result and pair it with the queue head by frame number
  reg                     res_valid_reg;
  reg  [       RES_W-1:0] res_reg;
  wire [       TAG_W-1:0] res_frame = res_reg[RES_FRAME_LSB+:TAG_W];
  wire [  `MTO_PST_W-1:0] res_status = res_reg[RES_STATUS_LSB+:`MTO_PST_W];
  wire                    res_event = res_reg[RES_EVENT];

  // Restore the message layout, with zeros in the fields not carried
  reg  [   `MTO_PR_W-1:0] res_msg;

  always @(*) begin
    res_msg = {`MTO_PR_W{1'b0}};
    res_msg[`MTO_PR_MSG_TYPE] = res_reg[0+:`MTO_MSG_TYPE_W];
    res_msg[`MTO_PR_DOMAIN] = res_reg[MSG_DOMAIN_LSB+:`MTO_DOMAIN_W];
    res_msg[`MTO_PR_CORR] = res_reg[MSG_CORR_LSB+:`MTO_CORR_W];
    res_msg[`MTO_PR_SRC_ID] = res_reg[MSG_SRC_LSB+:`MTO_PID_W];
    res_msg[`MTO_PR_SEQ_ID] = res_reg[MSG_SEQ_LSB+:`MTO_SEQ_ID_W];
    res_msg[`MTO_PR_BODY_TS] = res_reg[MSG_BODY_LSB+:`MTO_WTS_W];
    res_msg[`MTO_PR_REQ_ID] = res_reg[MSG_REQ_LSB+:`MTO_PID_W];
    res_msg[`MTO_PR_FLAGS] = {
      {(15 - `MTO_FLAG_TWO_STEP) {1'b0}}, res_reg[MSG_TWO_STEP], {`MTO_FLAG_TWO_STEP{1'b0}}
    };
  end
  wire [TAG_W-1:0] tag_diff = res_frame - q_tag_reg[q_rd_reg];
  wire item_pending = sfd_m_valid || sfd_valid_reg || (merge_cnt_reg != stale_cnt_reg) ||
      adj1_valid_reg || adj2_valid_reg;

  wire res_paired = res_valid_reg && q_any && (tag_diff == {TAG_W{1'b0}});
  wire head_orphan = res_valid_reg && q_any && !tag_diff[TAG_W-1] && (tag_diff != {TAG_W{1'b0}});
  wire res_alone = res_valid_reg && (q_any ? tag_diff[TAG_W-1] : !item_pending);

  // Evict the oldest entry when a push meets a full queue. A lone result
  // waits a cycle then, so that at most one orphan is counted per cycle.
  wire q_evict = q_push && q_full && !res_paired && !head_orphan;
  wire res_orphan = res_alone && !q_evict;
  wire res_done = res_valid_reg && (res_paired || res_orphan);
  wire q_pop = res_paired || head_orphan || q_evict;

  assign res_m_ready = !res_valid_reg || res_done;

  always @(posedge clk) begin
    if (rst || res_m_flush) begin
      res_valid_reg <= 1'b0;
    end else if (res_m_ready) begin
      res_valid_reg <= res_m_valid;
    end
    if (res_m_ready && res_m_valid) begin
      res_reg <= res_m_data;
    end
  end

  always @(posedge clk) begin
    if (rst || sfd_m_flush) begin
      q_rd_reg  <= {QPTR_W{1'b0}};
      q_wr_reg  <= {QPTR_W{1'b0}};
      q_cnt_reg <= {(QPTR_W + 1) {1'b0}};
    end else begin
      q_rd_reg  <= q_rd_reg + {{(QPTR_W - 1) {1'b0}}, q_pop};
      q_wr_reg  <= q_wr_reg + {{(QPTR_W - 1) {1'b0}}, q_push};
      q_cnt_reg <= q_cnt_reg + {{QPTR_W{1'b0}}, q_push} - {{QPTR_W{1'b0}}, q_pop};
    end
    if (q_push) begin
      q_tag_reg[q_wr_reg]     <= adj2_tag_reg;
      q_ts_reg[q_wr_reg]      <= wrap_ts;
      q_gen_reg[q_wr_reg]     <= adj2_gen_reg;
      q_pstep_reg[q_wr_reg]   <= adj2_pstep_reg;
      q_coarse_reg[q_wr_reg]  <= adj2_coarse_reg;
      q_cfg_gen_reg[q_wr_reg] <= adj2_cfg_gen_reg;
    end
  end

  // Send a paired OK message to the exchange
  reg                   rec_valid_reg;
  reg  [`MTO_RXR_W-1:0] rec_reg;
  wire                  rec_valid_next = res_paired && (res_status == `MTO_PST_OK);

  always @(posedge clk) begin
    if (rst) begin
      rec_valid_reg <= 1'b0;
    end else begin
      rec_valid_reg <= rec_valid_next;
    end
    if (rec_valid_next) begin
      rec_reg[`MTO_RXR_PR]      <= res_msg;
      rec_reg[`MTO_RXR_TS]      <= q_ts_reg[q_rd_reg];
      rec_reg[`MTO_RXR_GEN]     <= q_gen_reg[q_rd_reg];
      rec_reg[`MTO_RXR_PSTEP]   <= q_pstep_reg[q_rd_reg];
      rec_reg[`MTO_RXR_CFG_GEN] <= q_cfg_gen_reg[q_rd_reg];
      rec_reg[`MTO_RXR_COARSE]  <= q_coarse_reg[q_rd_reg];
      rec_reg[`MTO_RXR_EVENT]   <= res_event;
    end
  end

  assign m_rec_valid = rec_valid_reg;
  assign m_rec       = rec_reg;

  // Push event records into the host record FIFO
  wire [`MTO_HREC_W-1:0] hrec;
  wire                   seen_inc;
  wire                   drop_inc;
  wire                   read_inc;

  assign hrec[`MTO_HREC_TS]       = rec_reg[`MTO_RXR_TS];
  assign hrec[`MTO_HREC_COARSE]   = rec_reg[`MTO_RXR_COARSE];
  assign hrec[`MTO_HREC_MSG_TYPE] = rec_reg[`MTO_PR_MSG_TYPE];
  assign hrec[`MTO_HREC_DOMAIN]   = rec_reg[`MTO_PR_DOMAIN];
  assign hrec[`MTO_HREC_SEQ_ID]   = rec_reg[`MTO_PR_SEQ_ID];

  mto_rec_fifo #(
      .WIDTH(`MTO_HREC_W),
      .DEPTH(TS_FIFO_DEPTH)
  ) u_rec_fifo (
      .clk     (clk),
      .rst     (rst),
      .s_valid (rec_valid_reg && rec_reg[`MTO_RXR_EVENT]),
      .s_data  (hrec),
      .pop     (fifo_pop),
      .m_data  (fifo_data),
      .level   (fifo_level),
      .seen_inc(seen_inc),
      .drop_inc(drop_inc),
      .read_inc(read_inc)
  );

  // Count the status of a frame that was not taken in a cycle where no
  // result is done, so that no counter takes two pulses at once
  wire                  sts_orphan_out = sts_m_data[`MTO_PST_W];
  wire [`MTO_PST_W-1:0] sts_status = sts_m_data[`MTO_PST_W-1:0];
  wire                  sts_done = sts_m_valid && sts_m_ready;

  assign sts_m_ready = !res_done && !head_orphan && !q_evict;

  // Register the counter pulses
  reg bad_fcs_reg;
  reg abort_reg;
  reg runt_reg;
  reg malformed_reg;
  reg general_reg;
  reg orphan_reg;

  always @(posedge clk) begin
    if (rst) begin
      bad_fcs_reg   <= 1'b0;
      abort_reg     <= 1'b0;
      runt_reg      <= 1'b0;
      malformed_reg <= 1'b0;
      general_reg   <= 1'b0;
      orphan_reg    <= 1'b0;
    end else begin
      bad_fcs_reg <= (res_done && (res_status == `MTO_PST_BAD_FCS)) ||
          (sts_done && (sts_status == `MTO_PST_BAD_FCS));
      abort_reg <= (res_done && (res_status == `MTO_PST_ABORT)) ||
          (sts_done && (sts_status == `MTO_PST_ABORT));
      runt_reg <= (res_done && (res_status == `MTO_PST_RUNT)) ||
          (sts_done && (sts_status == `MTO_PST_RUNT));
      malformed_reg <= (res_done && (res_status == `MTO_PST_MALFORMED)) ||
          (sts_done && (sts_status == `MTO_PST_MALFORMED));
      general_reg <= rec_valid_next && !res_event;
      orphan_reg <= head_orphan || res_orphan || q_evict || (sts_done && sts_orphan_out);
    end
  end

  assign cnt_inc = {
    orphan_reg,
    general_reg,
    malformed_reg,
    runt_reg,
    abort_reg,
    bad_fcs_reg,
    read_inc,
    drop_inc,
    seen_inc
  };

endmodule
