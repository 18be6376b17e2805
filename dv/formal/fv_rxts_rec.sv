// RX record conservation harness, core side

`include "mto_defs.vh"

module fv_rxts_rec #(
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

  logic [`MTO_LEVEL_W-1:0] level;
  logic [             8:0] cnt_inc;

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
      .fifo_level    (level),
      .cnt_inc       (cnt_inc)
  );

  // Results leaving the crossing, and the pairing stage
  wire res_take = dut.res_m_valid && dut.res_m_ready && !dut.res_m_flush;
  wire [`MTO_PST_W-1:0] res_in_status = dut.res_m_data[dut.RES_STATUS_LSB+:`MTO_PST_W];
  wire res_in_event = dut.res_m_data[dut.RES_EVENT];
  wire res_due = res_in_status == `MTO_PST_OK && res_in_event;

  wire seen_inc = cnt_inc[0];
  wire drop_inc = cnt_inc[1];
  wire read_inc = cnt_inc[2];

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (rst);

  // Follow the held result and the record behind it
  logic waiting;
  logic in_flight;
  wire  lost = waiting && dut.res_m_flush && !dut.res_done;
  wire  orphaned = waiting && dut.res_orphan;
  wire  paired = waiting && dut.res_paired;

  logic [CNT_W-1:0] due_cnt;
  logic [CNT_W-1:0] seen_cnt;
  logic [CNT_W-1:0] read_cnt;
  logic [CNT_W-1:0] drop_cnt;
  logic [CNT_W-1:0] orphan_cnt;
  logic [CNT_W-1:0] lost_cnt;

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting    <= 1'b0;
      in_flight  <= 1'b0;
      due_cnt    <= '0;
      seen_cnt   <= '0;
      read_cnt   <= '0;
      drop_cnt   <= '0;
      orphan_cnt <= '0;
      lost_cnt   <= '0;
    end else begin
      if (dut.res_m_flush) waiting <= 1'b0;
      else if (dut.res_m_ready) waiting <= res_take && res_due;
      in_flight  <= paired;
      due_cnt    <= due_cnt + CNT_W'(res_take && res_due);
      seen_cnt   <= seen_cnt + CNT_W'(seen_inc);
      read_cnt   <= read_cnt + CNT_W'(read_inc);
      drop_cnt   <= drop_cnt + CNT_W'(drop_inc);
      orphan_cnt <= orphan_cnt + CNT_W'(orphaned);
      lost_cnt   <= lost_cnt + CNT_W'(lost);
    end
  end

  // Internal FIFO state
  wire       push = dut.u_rec_fifo.u_fifo.push;
  wire       fpop = dut.u_rec_fifo.u_fifo.pop;
  wire [3:0] ram_level = 4'(dut.u_rec_fifo.u_fifo.ram_level_reg);
  wire [2:0] wr_ptr = dut.u_rec_fifo.u_fifo.wr_ptr_reg;
  wire [2:0] rd_ptr = dut.u_rec_fifo.u_fifo.rd_ptr_reg;

  wire [CNT_W-1:0] held_cnt = CNT_W'(level) + CNT_W'(in_flight) + CNT_W'(waiting);

  always_ff @(posedge clk) begin
    if (!rst && !first) begin
      // Results due a record equal records read, dropped, held and in flight,
      // plus results orphaned or cut by a flush
      a_conserve : assert (due_cnt == read_cnt + drop_cnt + orphan_cnt + lost_cnt + held_cnt);
      a_offered : assert (due_cnt == seen_cnt + orphan_cnt + lost_cnt + CNT_W'(in_flight) +
                          CNT_W'(waiting));

      // No pop from an empty FIFO and no write to a full one
      a_pop_filled : assert (!fpop || level != 0);
      a_push_room : assert (!push || level < DEPTH);
      a_drop_full : assert (!drop_inc || level == DEPTH);
      a_level_range : assert (level <= DEPTH);

      // Keep the held result and the record in step with the unit
      a_waiting : assert (waiting == (dut.res_valid_reg && dut.res_status == `MTO_PST_OK &&
                                      dut.res_event));
      a_in_flight : assert (in_flight == (dut.rec_valid_reg && dut.rec_reg[`MTO_RXR_EVENT]));

      // Keep the FIFO's head, stage and RAM in step with its level
      a_head_valid : assert (dut.u_rec_fifo.u_fifo.head_valid_reg == (level != 0));
      a_stage_valid : assert (dut.u_rec_fifo.u_fifo.stage_valid_reg == (level > 1));
      a_ram_level : assert (ram_level == ((level > 2) ? level - 2 : 0));
      a_ram_ptrs : assert (3'(wr_ptr - rd_ptr) == 3'(ram_level) || ram_level == DEPTH);
    end
  end

  // Reach a record, a drop at a full FIFO, an orphaned and a flushed result
  always_ff @(posedge clk) begin
    if (!rst && !first) begin
      c_record : cover (read_inc);
      c_drop : cover (drop_inc);
      c_orphan : cover (orphaned);
      c_lost : cover (lost);
    end
  end

endmodule
