// Marettimo-PTP receive path checker

`include "mto_defs.vh"

module mto_rxts_chk (
    input logic                  rx_clk,
    input logic                  rx_rst,
    input logic [          63:0] m_rx_data,
    input logic [           7:0] m_rx_ctrl,
    input logic [           1:0] pend_reg,
    input logic                  sof,
    input logic                  eof,
    input logic                  item_valid_reg,
    input logic                  sfd_s_ready,
    input logic                  sfd_s_flush,
    input logic                  res_in_valid_reg,
    input logic                  res_s_ready,
    input logic                  res_s_flush,
    input logic                  sts_in_valid_reg,
    input logic                  sts_s_ready,
    input logic                  clk,
    input logic                  rst,
    input logic                  s_mts_valid,
    input logic [ `MTO_TS_W-1:0] s_mts_ts,
    input logic [           2:0] merge_cnt_reg,
    input logic [           2:0] stale_cnt_reg,
    input logic [           2:0] q_cnt_reg,
    input logic                  q_push,
    input logic [ `MTO_TS_W-1:0] wrap_ts,
    input logic                  head_orphan,
    input logic                  res_orphan,
    input logic                  q_evict,
    input logic                  res_valid_reg,
    input logic                  res_done,
    input logic                  m_rec_valid,
    input logic [`MTO_RXR_W-1:0] m_rec
);

  localparam logic [71:0] IDLE_WORD = {8'hFF, {8{`MTO_XGMII_IDLE}}};
  localparam int MAX_WAIT = 64;

  // RX domain
  a_idle_in_reset :
  assert property (@(posedge rx_clk) rx_rst |=> ({m_rx_ctrl, m_rx_data} == IDLE_WORD));

  // The parser ends every frame at its first control character, so at most
  // three frames are open and every end belongs to an open frame
  a_pend_range :
  assert property (@(posedge rx_clk) disable iff (rx_rst) !(sof && !eof && pend_reg == 2'd3))
  else $error("fourth frame opened");

  a_eof_open :
  assert property (@(posedge rx_clk) disable iff (rx_rst) eof |-> (pend_reg != 2'd0))
  else $error("frame end with no open frame");

  // Neither crossing overflows outside a flush
  a_sfd_no_overflow :
  assert property (@(posedge rx_clk) disable iff (rx_rst)
      (item_valid_reg && !sfd_s_flush) |-> sfd_s_ready);

  // Items are at least the minimum frame spacing apart
  localparam int SOF_GAP = 9;
  int unsigned item_gap;

  always_ff @(posedge rx_clk) begin
    if (rx_rst) item_gap <= SOF_GAP;
    else if (item_valid_reg) item_gap <= 1;
    else if (item_gap < SOF_GAP) item_gap <= item_gap + 1;
  end

  a_item_spacing :
  assert property (@(posedge rx_clk) disable iff (rx_rst) item_valid_reg |-> item_gap >= SOF_GAP)
  else $error("SFD items %0d cycles apart", item_gap);

  // Statuses of frames without an item are lost only in a long run of
  // frames shorter than the minimum spacing
  c_status_lost :
  cover property (@(posedge rx_clk) disable iff (rx_rst) sts_in_valid_reg && !sts_s_ready);

  // Frames are numbered only outside a flush of either crossing
  a_item_outside_flush :
  assert property (@(posedge rx_clk) disable iff (rx_rst) item_valid_reg |-> $past(
      !sfd_s_flush && !res_s_flush
  ));

  a_res_no_overflow :
  assert property (@(posedge rx_clk) disable iff (rx_rst)
      (res_in_valid_reg && !res_s_flush) |-> res_s_ready);

  // Merge bookkeeping
  a_merge_no_underflow :
  assert property (@(posedge clk) disable iff (rst) s_mts_valid |-> (merge_cnt_reg != 3'd0));

  a_merge_no_overflow :
  assert property (@(posedge clk) disable iff (rst) merge_cnt_reg != 3'd7);

  a_stale_range :
  assert property (@(posedge clk) disable iff (rst) stale_cnt_reg <= merge_cnt_reg);

  a_mts_ns :
  assert property (@(posedge clk) disable iff (rst)
      s_mts_valid |-> (s_mts_ts[`MTO_TS_NS] < 30'd1_000_000_000));

  // Queue and pairing
  a_queue_range :
  assert property (@(posedge clk) disable iff (rst) q_cnt_reg <= 3'd4);

  a_queue_ns :
  assert property (@(posedge clk) disable iff (rst)
      q_push |-> (wrap_ts[`MTO_TS_NS] < 30'd1_000_000_000));

  a_one_orphan :
  assert property (@(posedge clk) disable iff (rst) $onehot0({head_orphan, res_orphan, q_evict}));

  // A held result is decided within a bounded time
  int unsigned wait_cnt;

  always_ff @(posedge clk) begin
    if (rst || !res_valid_reg || res_done) wait_cnt <= 0;
    else wait_cnt <= wait_cnt + 1;
  end

  a_result_wait :
  assert property (@(posedge clk) disable iff (rst) wait_cnt < MAX_WAIT);

  logic [`MTO_TS_W-1:0] rec_ts;
  assign rec_ts = m_rec[`MTO_RXR_TS];

  a_rec_ns :
  assert property (@(posedge clk) disable iff (rst)
      m_rec_valid |-> (rec_ts[`MTO_TS_NS] < 30'd1_000_000_000));

endmodule

bind mto_rxts mto_rxts_chk u_rxts_chk (
    .rx_clk          (rx_clk),
    .rx_rst          (rx_rst),
    .m_rx_data       (m_rx_data),
    .m_rx_ctrl       (m_rx_ctrl),
    .pend_reg        (pend_reg),
    .sof             (sof),
    .eof             (eof),
    .item_valid_reg  (item_valid_reg),
    .sfd_s_ready     (sfd_s_ready),
    .sfd_s_flush     (sfd_s_flush),
    .res_in_valid_reg(res_in_valid_reg),
    .res_s_ready     (res_s_ready),
    .res_s_flush     (res_s_flush),
    .sts_in_valid_reg(sts_in_valid_reg),
    .sts_s_ready     (sts_s_ready),
    .clk             (clk),
    .rst             (rst),
    .s_mts_valid     (s_mts_valid),
    .s_mts_ts        (s_mts_ts),
    .merge_cnt_reg   (merge_cnt_reg),
    .stale_cnt_reg   (stale_cnt_reg),
    .q_cnt_reg       (q_cnt_reg),
    .q_push          (q_push),
    .wrap_ts         (wrap_ts),
    .head_orphan     (head_orphan),
    .res_orphan      (res_orphan),
    .q_evict         (q_evict),
    .res_valid_reg   (res_valid_reg),
    .res_done        (res_done),
    .m_rec_valid     (m_rec_valid),
    .m_rec           (m_rec)
);
