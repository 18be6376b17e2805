// Marettimo-PTP receive path checker

`include "mto_defs.vh"

module mto_rxts_chk (
    input logic                    rx_clk,
    input logic                    rx_rst,
    input logic [            63:0] m_rx_data,
    input logic [             7:0] m_rx_ctrl,
    input logic [             1:0] pend_reg,
    input logic                    sof,
    input logic                    eof,
    input logic                    item_valid_reg,
    input logic                    sfd_s_ready,
    input logic                    sfd_s_flush,
    input logic                    res_in_valid_reg,
    input logic                    res_s_ready,
    input logic                    res_s_flush,
    input logic                    sts_in_valid_reg,
    input logic                    sts_s_ready,
    input logic                    clk,
    input logic                    rst,
    input logic                    s_mts_valid,
    input logic [   `MTO_TS_W-1:0] s_mts_ts,
    input logic [             2:0] merge_cnt_reg,
    input logic [             2:0] stale_cnt_reg,
    input logic [             2:0] q_cnt_reg,
    input logic                    q_push,
    input logic [   `MTO_TS_W-1:0] wrap_ts,
    input logic                    head_orphan,
    input logic                    res_orphan,
    input logic                    q_evict,
    input logic                    res_valid_reg,
    input logic                    res_done,
    input logic                    m_rec_valid,
    input logic [  `MTO_RXR_W-1:0] m_rec,
    input logic [  `MTO_PST_W-1:0] status,
    input logic [  `MTO_TAG_W-1:0] item_frame,
    input logic [  `MTO_TAG_W-1:0] res_in_frame,
    input logic                    res_m_valid,
    input logic                    res_m_ready,
    input logic                    res_m_flush,
    input logic [  `MTO_PST_W-1:0] res_m_status,
    input logic                    res_m_event,
    input logic                    res_paired,
    input logic [             2:0] rec_inc,
    input logic [`MTO_LEVEL_W-1:0] fifo_level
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

  // Follow the open frames in order, oldest in entry 0, each with whether it
  // was taken, whether it kept the spacing and its frame number
  localparam int OPEN_MAX = 3;

  logic        [           1:0] list_cnt;
  logic                         list_taken [OPEN_MAX];
  logic        [`MTO_TAG_W-1:0] list_num   [OPEN_MAX];
  logic                         kept_taken [OPEN_MAX];
  logic        [`MTO_TAG_W-1:0] kept_num   [OPEN_MAX];
  logic        [`MTO_TAG_W-1:0] next_num;
  int unsigned                  since;
  logic                         list_ends;
  logic        [           1:0] kept_cnt;
  logic                         take;
  logic        [           1:0] open_taken;

  always_comb begin
    list_ends = eof && list_cnt != 0;
    kept_cnt  = list_cnt - 2'(list_ends);
    take      = sof && !sfd_s_flush && !res_s_flush && since >= SOF_GAP;
    for (int k = 0; k < OPEN_MAX; k++) begin
      kept_taken[k] = list_ends ? (k + 1 < OPEN_MAX ? list_taken[k+1] : 1'b0) : list_taken[k];
      kept_num[k]   = list_ends ? (k + 1 < OPEN_MAX ? list_num[k+1] : '0) : list_num[k];
    end
    open_taken = '0;
    for (int k = 0; k < OPEN_MAX; k++) if (k < list_cnt && list_taken[k]) open_taken++;
  end

  // Count taken frames and the writes of their items and results into the
  // crossings, accepted or refused
  logic                         exp_item;
  logic        [`MTO_TAG_W-1:0] exp_item_frame;
  logic                         exp_res;
  logic        [`MTO_TAG_W-1:0] exp_res_frame;
  int unsigned                  taken_cnt;
  int unsigned                  item_push_cnt;
  int unsigned                  item_flush_cnt;
  int unsigned                  item_full_cnt;
  int unsigned                  res_push_cnt;
  int unsigned                  res_flush_cnt;
  int unsigned                  res_full_cnt;

  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      list_cnt       <= '0;
      next_num       <= '0;
      since          <= SOF_GAP;
      exp_item       <= 1'b0;
      exp_res        <= 1'b0;
      taken_cnt      <= 0;
      item_push_cnt  <= 0;
      item_flush_cnt <= 0;
      item_full_cnt  <= 0;
      res_push_cnt   <= 0;
      res_flush_cnt  <= 0;
      res_full_cnt   <= 0;
      for (int k = 0; k < OPEN_MAX; k++) begin
        list_taken[k] <= 1'b0;
        list_num[k]   <= '0;
      end
    end else begin
      for (int k = 0; k < OPEN_MAX; k++) begin
        list_taken[k] <= kept_taken[k];
        list_num[k]   <= kept_num[k];
      end
      if (sof) begin
        list_taken[kept_cnt] <= take;
        list_num[kept_cnt]   <= next_num;
      end
      list_cnt       <= kept_cnt + 2'(sof);
      next_num       <= next_num + `MTO_TAG_W'(take);
      since          <= take ? 1 : (since < SOF_GAP ? since + 1 : since);
      exp_item       <= take;
      exp_item_frame <= next_num;
      exp_res        <= list_ends && list_taken[0];
      exp_res_frame  <= list_num[0];
      taken_cnt      <= taken_cnt + 32'(take);
      item_push_cnt  <= item_push_cnt + 32'(item_valid_reg && sfd_s_ready);
      item_flush_cnt <= item_flush_cnt + 32'(item_valid_reg && !sfd_s_ready && sfd_s_flush);
      item_full_cnt  <= item_full_cnt + 32'(item_valid_reg && !sfd_s_ready && !sfd_s_flush);
      res_push_cnt   <= res_push_cnt + 32'(res_in_valid_reg && res_s_ready);
      res_flush_cnt  <= res_flush_cnt + 32'(res_in_valid_reg && !res_s_ready && res_s_flush);
      res_full_cnt   <= res_full_cnt + 32'(res_in_valid_reg && !res_s_ready && !res_s_flush);
    end
  end

  // Every taken SOF gives one item write, and one result write once its
  // frame has ended, each with the frame number of the SOF
  a_items :
  assert property (@(posedge rx_clk) disable iff (rx_rst)
      taken_cnt == item_push_cnt + item_flush_cnt + item_full_cnt + 32'(exp_item))
  else
    $error(
        "RX items: %0d taken, %0d written, %0d refused in a flush, %0d refused",
        taken_cnt,
        item_push_cnt,
        item_flush_cnt,
        item_full_cnt
    );

  a_results :
  assert property (@(posedge rx_clk) disable iff (rx_rst)
      taken_cnt == res_push_cnt + res_flush_cnt + res_full_cnt + 32'(exp_res) + 32'(open_taken))
  else
    $error(
        "RX results: %0d taken, %0d written, %0d refused in a flush, %0d refused, %0d open",
        taken_cnt,
        res_push_cnt,
        res_flush_cnt,
        res_full_cnt,
        open_taken
    );

  a_item_frame :
  assert property (@(posedge rx_clk) disable iff (rx_rst)
      item_valid_reg == exp_item && (!exp_item || item_frame == exp_item_frame));

  a_result_frame :
  assert property (@(posedge rx_clk) disable iff (rx_rst)
      res_in_valid_reg == exp_res && (!exp_res || res_in_frame == exp_res_frame));

  // Follow the result held for pairing and the record behind it
  logic        waiting;
  logic        in_flight;
  logic        res_due;
  logic        lost;
  logic        orphaned;
  int unsigned due_cnt;
  int unsigned seen_cnt;
  int unsigned read_cnt;
  int unsigned drop_cnt;
  int unsigned orphan_cnt;
  int unsigned lost_cnt;

  assign res_due = res_m_valid && res_m_ready && !res_m_flush && res_m_status == `MTO_PST_OK &&
      res_m_event;
  assign lost = waiting && res_m_flush && !res_done;
  assign orphaned = waiting && res_orphan;

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting    <= 1'b0;
      in_flight  <= 1'b0;
      due_cnt    <= 0;
      seen_cnt   <= 0;
      read_cnt   <= 0;
      drop_cnt   <= 0;
      orphan_cnt <= 0;
      lost_cnt   <= 0;
    end else begin
      if (res_m_flush) waiting <= 1'b0;
      else if (res_m_ready) waiting <= res_due;
      in_flight  <= waiting && res_paired;
      due_cnt    <= due_cnt + 32'(res_due);
      seen_cnt   <= seen_cnt + 32'(rec_inc[0]);
      drop_cnt   <= drop_cnt + 32'(rec_inc[1]);
      read_cnt   <= read_cnt + 32'(rec_inc[2]);
      orphan_cnt <= orphan_cnt + 32'(orphaned);
      lost_cnt   <= lost_cnt + 32'(lost);
    end
  end

  // Results due a record equal records read, dropped, held and in flight,
  // plus results waiting, orphaned or cut by a flush
  a_conserve :
  assert property (@(posedge clk) disable iff (rst)
      due_cnt == read_cnt + drop_cnt + orphan_cnt + lost_cnt + 32'(fifo_level) + 32'(in_flight) +
      32'(waiting))
  else
    $error(
        "RX records: %0d due, %0d read, %0d dropped, %0d orphaned, %0d cut, %0d held",
        due_cnt,
        read_cnt,
        drop_cnt,
        orphan_cnt,
        lost_cnt,
        fifo_level
    );

  a_offered :
  assert property (@(posedge clk) disable iff (rst)
      due_cnt == seen_cnt + orphan_cnt + lost_cnt + 32'(in_flight) + 32'(waiting))
  else
    $error(
        "RX records: %0d due, %0d seen, %0d orphaned, %0d cut",
        due_cnt,
        seen_cnt,
        orphan_cnt,
        lost_cnt
    );

  a_in_flight :
  assert property (@(posedge clk) disable iff (rst) in_flight == (m_rec_valid && m_rec[`MTO_RXR_EVENT]));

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
    .m_rec           (m_rec),
    .status          (status),
    .item_frame      (item_frame_reg),
    .res_in_frame    (res_in_reg[RES_FRAME_LSB+:`MTO_TAG_W]),
    .res_m_valid     (res_m_valid),
    .res_m_ready     (res_m_ready),
    .res_m_flush     (res_m_flush),
    .res_m_status    (res_m_data[RES_STATUS_LSB+:`MTO_PST_W]),
    .res_m_event     (res_m_data[RES_EVENT]),
    .res_paired      (res_paired),
    .rec_inc         (cnt_inc[2:0]),
    .fifo_level      (fifo_level)
);
