// RX frame conservation harness, RX side

`include "mto_defs.vh"

module fv_rxts_sof #(
    parameter int DEPTH = 8
) (
    input logic                    rx_clk,
    input logic                    rx_rst,
    input logic [            63:0] s_rx_data,
    input logic [             7:0] s_rx_ctrl,
    input logic [ `MTO_CCNT_W-1:0] rx_gray_rise,
    input logic [ `MTO_CCNT_W-1:0] rx_gray_fall,
    input logic                    clk,
    input logic                    rst,
    input logic                    s_mts_valid,
    input logic [   `MTO_TS_W-1:0] s_mts_ts,
    input logic [  `MTO_GEN_W-1:0] s_mts_gen,
    input logic [`MTO_PSTEP_W-1:0] s_mts_pstep,
    input logic                    s_mts_coarse,
    input logic [  `MTO_TAG_W-1:0] s_mts_tag,
    input logic [            31:0] cfg_rx_lat,
    input logic [  `MTO_GEN_W-1:0] cfg_gen,
    input logic                    fifo_pop
);

  localparam int CNT_W = 6;
  localparam int OPEN_MAX = 3;
  localparam int TAG_W = `MTO_TAG_W;
  localparam int SOF_GAP = 9;

  mto_rxts #(
      .TS_FIFO_DEPTH(DEPTH)
  ) dut (
      .rx_clk        (rx_clk),
      .rx_rst        (rx_rst),
      .s_rx_data     (s_rx_data),
      .s_rx_ctrl     (s_rx_ctrl),
      .m_rx_data     (),
      .m_rx_ctrl     (),
      .rx_gray_rise  (rx_gray_rise),
      .rx_gray_fall  (rx_gray_fall),
      .clk           (clk),
      .rst           (rst),
      .m_sfd_valid   (),
      .m_sfd_cnt_rise(),
      .m_sfd_cnt_fall(),
      .m_sfd_tag     (),
      .s_mts_valid   (s_mts_valid),
      .s_mts_ts      (s_mts_ts),
      .s_mts_gen     (s_mts_gen),
      .s_mts_pstep   (s_mts_pstep),
      .s_mts_coarse  (s_mts_coarse),
      .s_mts_tag     (s_mts_tag),
      .m_rec_valid   (),
      .m_rec         (),
      .cfg_rx_lat    (cfg_rx_lat),
      .cfg_gen       (cfg_gen),
      .fifo_pop      (fifo_pop),
      .fifo_data     (),
      .fifo_level    (),
      .cnt_inc       ()
  );

  // Parser outputs and the write side of the crossings, seen inside the path
  wire                  sof = dut.sof;
  wire                  sof_lane4 = dut.sof_lane == 3'd4;
  wire                  eof = dut.eof;
  wire [`MTO_PST_W-1:0] status = dut.status;
  wire                  event_msg = dut.event_msg;
  wire                  sfd_flush = dut.sfd_s_flush;
  wire                  res_flush = dut.res_s_flush;
  wire                  sfd_ready = dut.sfd_s_ready;
  wire                  res_ready = dut.res_s_ready;

  wire                  item_valid = dut.item_valid_reg;
  wire [     TAG_W-1:0] item_frame = dut.item_frame_reg;
  wire                  res_valid = dut.res_in_valid_reg;
  wire [     TAG_W-1:0] res_frame = dut.res_in_reg[dut.RES_FRAME_LSB+:TAG_W];
  wire [`MTO_PST_W-1:0] res_status = dut.res_in_reg[dut.RES_STATUS_LSB+:`MTO_PST_W];
  wire                  res_event = dut.res_in_reg[dut.RES_EVENT];

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge rx_clk) first <= 1'b0;

  // Follow the open frames in order, oldest in entry 0, each with whether it
  // was taken, whether it kept the spacing and its frame number
  logic [      1:0] open_cnt;
  logic             taken      [OPEN_MAX];
  logic             spaced     [OPEN_MAX];
  logic [TAG_W-1:0] num        [OPEN_MAX];
  logic [TAG_W-1:0] next_num;
  logic [      3:0] since;

  wire              ends = eof && open_cnt != 0;
  wire  [      1:0] kept_cnt = open_cnt - 2'(ends);
  wire              spaced_now = since >= SOF_GAP;
  wire              take = sof && !sfd_flush && !res_flush && spaced_now;

  logic             kept_taken [OPEN_MAX];
  logic             kept_spaced[OPEN_MAX];
  logic [TAG_W-1:0] kept_num   [OPEN_MAX];

  always_comb begin
    for (int k = 0; k < OPEN_MAX; k++) begin
      kept_taken[k]  = ends ? (k + 1 < OPEN_MAX ? taken[k+1] : 1'b0) : taken[k];
      kept_spaced[k] = ends ? (k + 1 < OPEN_MAX ? spaced[k+1] : 1'b0) : spaced[k];
      kept_num[k]    = ends ? (k + 1 < OPEN_MAX ? num[k+1] : '0) : num[k];
    end
  end

  // Take the parser's contract: an end only for an open frame and at most
  // three frames open
  always_comb begin
    if (first) assume (rx_rst);
    if (!rx_rst) assume (kept_cnt + 2'(sof) <= OPEN_MAX && !(eof && open_cnt == 0));
  end

  // Expect the item, the result or the status of each frame one cycle later
  wire ok = status == `MTO_PST_OK;
  wire bad = !ok && status != `MTO_PST_NOT_PTP;
  wire orphan_now = ends && !taken[0] && ok && !spaced[0];

  logic                  exp_item;
  logic [     TAG_W-1:0] exp_item_frame;
  logic                  exp_item_lane4;
  logic                  exp_res;
  logic [     TAG_W-1:0] exp_res_frame;
  logic [`MTO_PST_W-1:0] exp_res_status;
  logic                  exp_res_event;
  logic                  exp_sts;
  logic [`MTO_PST_W:0]   exp_sts_data;

  // Count taken frames, and the writes of their items and results into the
  // crossings, accepted or refused
  logic [CNT_W-1:0] taken_cnt;
  logic [CNT_W-1:0] item_push_cnt;
  logic [CNT_W-1:0] item_flush_cnt;
  logic [CNT_W-1:0] item_full_cnt;
  logic [CNT_W-1:0] res_push_cnt;
  logic [CNT_W-1:0] res_flush_cnt;
  logic [CNT_W-1:0] res_full_cnt;

  always_ff @(posedge rx_clk) begin
    if (rx_rst) begin
      open_cnt       <= '0;
      next_num       <= '0;
      since          <= 4'(SOF_GAP);
      exp_item       <= 1'b0;
      exp_res        <= 1'b0;
      exp_sts        <= 1'b0;
      taken_cnt      <= '0;
      item_push_cnt  <= '0;
      item_flush_cnt <= '0;
      item_full_cnt  <= '0;
      res_push_cnt   <= '0;
      res_flush_cnt  <= '0;
      res_full_cnt   <= '0;
      for (int k = 0; k < OPEN_MAX; k++) begin
        taken[k]  <= 1'b0;
        spaced[k] <= 1'b0;
        num[k]    <= '0;
      end
    end else begin
      for (int k = 0; k < OPEN_MAX; k++) begin
        taken[k]  <= kept_taken[k];
        spaced[k] <= kept_spaced[k];
        num[k]    <= kept_num[k];
      end

      // Open a frame at its SOF
      if (sof) begin
        taken[kept_cnt]  <= take;
        spaced[kept_cnt] <= spaced_now;
        num[kept_cnt]    <= next_num;
      end
      open_cnt <= kept_cnt + 2'(sof);
      next_num <= next_num + TAG_W'(take);
      if (take) since <= 4'd1;
      else if (since != 4'd15) since <= since + 4'd1;

      exp_item       <= take;
      exp_item_frame <= next_num;
      exp_item_lane4 <= sof_lane4;
      exp_res        <= ends && taken[0];
      exp_res_frame  <= num[0];
      exp_res_status <= status;
      exp_res_event  <= event_msg;
      exp_sts        <= ends && !taken[0] && (bad || orphan_now);
      exp_sts_data   <= {orphan_now, status};

      taken_cnt      <= taken_cnt + CNT_W'(take);
      item_push_cnt  <= item_push_cnt + CNT_W'(item_valid && sfd_ready);
      item_flush_cnt <= item_flush_cnt + CNT_W'(item_valid && !sfd_ready && sfd_flush);
      item_full_cnt  <= item_full_cnt + CNT_W'(item_valid && !sfd_ready && !sfd_flush);
      res_push_cnt   <= res_push_cnt + CNT_W'(res_valid && res_ready);
      res_flush_cnt  <= res_flush_cnt + CNT_W'(res_valid && !res_ready && res_flush);
      res_full_cnt   <= res_full_cnt + CNT_W'(res_valid && !res_ready && !res_flush);
    end
  end

  // Count the taken frames still open, and number them back from the newest
  logic [      1:0] open_taken;
  logic [OPEN_MAX-1:0] num_differs;
  logic [OPEN_MAX-1:0] bits_differ;
  logic [TAG_W-1:0] back;

  always_comb begin
    open_taken = '0;
    for (int k = 0; k < OPEN_MAX; k++) if (k < open_cnt && taken[k]) open_taken++;

    back = next_num;
    num_differs = '0;
    bits_differ = '0;
    for (int k = OPEN_MAX - 1; k >= 0; k--) begin
      if (k < open_cnt) begin
        if (taken[k]) begin
          back = back - 1'b1;
          num_differs[k] = num[k] != back;
        end
        bits_differ[k] = dut.taken_reg[open_cnt-1-k] != taken[k] ||
            dut.spaced_reg[open_cnt-1-k] != spaced[k];
      end
    end
  end

  always_ff @(posedge rx_clk) begin
    if (!rx_rst && !first) begin
      // Every taken SOF gives one item write, accepted or refused
      a_items : assert (taken_cnt == item_push_cnt + item_flush_cnt + item_full_cnt +
                        CNT_W'(exp_item));

      // Every taken SOF gives one result write unless its frame is still open
      a_results : assert (taken_cnt == res_push_cnt + res_flush_cnt + res_full_cnt +
                          CNT_W'(exp_res) + CNT_W'(open_taken));

      // Write the item one cycle after the SOF, with the frame number and lane
      a_item : assert (item_valid == exp_item);
      if (exp_item) a_item_frame : assert (item_frame == exp_item_frame &&
                                           dut.item_lane4_reg == exp_item_lane4);

      // Write the result one cycle after the end, with the item's frame number
      a_result : assert (res_valid == exp_res);
      if (exp_res) a_result_frame : assert (res_frame == exp_res_frame &&
                                            res_status == exp_res_status &&
                                            res_event == exp_res_event);

      // Send the status of a frame that was not taken only when it counts
      a_status : assert (dut.sts_in_valid_reg == exp_sts);
      if (exp_sts) a_status_data : assert (dut.sts_in_reg == exp_sts_data);

      // Keep the open frame list and the frame numbers in step with the unit
      a_open : assert (dut.pend_reg == open_cnt);
      a_open_bits : assert (bits_differ == '0);
      a_open_nums : assert (num_differs == '0);
      a_next_num : assert (dut.frame_reg == next_num);
      a_gap : assert (dut.gap_reg == (spaced_now ? 4'(SOF_GAP) : since));
    end
  end

  // Reach a result behind a newer taken frame, three open frames, an orphan
  // status and writes refused in a flush
  always_ff @(posedge rx_clk) begin
    if (!rx_rst && !first) begin
      c_older : cover (res_valid && open_taken != 0);
      c_three : cover (ends && taken[0] && open_cnt == 3);
      c_orphan : cover (dut.sts_in_valid_reg && exp_sts_data[`MTO_PST_W]);
      c_item_flush : cover (item_valid && !sfd_ready && sfd_flush);
      c_res_flush : cover (res_valid && !res_ready && res_flush);
    end
  end

endmodule
