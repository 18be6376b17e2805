// Marettimo-PTP shared building block checkers

`include "mto_defs.vh"

module mto_sync_word_chk #(
    parameter int WIDTH = 32
) (
    input logic             s_clk,
    input logic             s_rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             req_reg,
    input logic             m_clk,
    input logic             m_rst,
    input logic             m_valid,
    input logic [WIDTH-1:0] m_data
);

  // Source side
  a_no_take_while_busy :
  assert property (@(posedge s_clk) disable iff (s_rst) req_reg |-> !s_ready);

  a_take_raises_request :
  assert property (@(posedge s_clk) disable iff (s_rst) (s_valid && s_ready) |=> req_reg);

  // Destination side
  a_valid_is_pulse :
  assert property (@(posedge m_clk) disable iff (m_rst) m_valid |=> !m_valid);

  a_data_holds :
  assert property (@(posedge m_clk) disable iff (m_rst) !m_valid |-> $stable(m_data));

  // A delivered word is the last word taken. A word cancelled by a source
  // reset may still be delivered once, so the count of deliveries is left to
  // the formal proof, which runs without resets in traffic.
  logic [WIDTH-1:0] last_word;

  always_ff @(posedge s_clk) begin
    if (s_valid && s_ready) last_word <= s_data;
  end

  a_given_word :
  assert property (@(posedge m_clk) disable iff (s_rst || m_rst) m_valid |-> m_data == last_word);

endmodule

module mto_async_fifo_chk #(
    parameter int WIDTH      = 32,
    parameter int DEPTH_LOG2 = 3
) (
    input logic                s_clk,
    input logic                s_rst,
    input logic                s_valid,
    input logic                s_ready,
    input logic                s_flush,
    input logic                w_full,
    input logic [DEPTH_LOG2:0] wbin_reg,
    input logic [DEPTH_LOG2:0] wgray_reg,
    input logic                m_clk,
    input logic                m_rst,
    input logic                m_valid,
    input logic                m_ready,
    input logic [   WIDTH-1:0] m_data,
    input logic                m_flush,
    input logic                r_empty,
    input logic [DEPTH_LOG2:0] rbin_reg,
    input logic [DEPTH_LOG2:0] rgray_reg
);

  localparam int DEPTH = 1 << DEPTH_LOG2;

  // Nothing moves while a side is flushed
  a_s_flush_blocks :
  assert property (@(posedge s_clk) s_flush |-> !s_ready);

  a_m_flush_blocks :
  assert property (@(posedge m_clk) m_flush |-> !m_valid);

  a_s_reset_flushes :
  assert property (@(posedge s_clk) s_rst |-> s_flush);

  a_m_reset_flushes :
  assert property (@(posedge m_clk) m_rst |-> m_flush);

  // No push when full and no pop when empty
  a_no_push_full :
  assert property (@(posedge s_clk) disable iff (s_rst) (s_valid && s_ready) |-> !w_full);

  a_no_pop_empty :
  assert property (@(posedge m_clk) disable iff (m_rst) (m_valid && m_ready) |-> !r_empty);

  // Both pointers are zero whenever a side leaves its flush
  a_s_leaves_flush_clean :
  assert property (@(posedge s_clk) disable iff (s_rst) $fell(
      s_flush
  ) |-> (wbin_reg == '0) && (rbin_reg == '0));

  a_m_leaves_flush_clean :
  assert property (@(posedge m_clk) disable iff (m_rst) $fell(m_flush) |-> (rbin_reg == '0));

  // Occupancy never exceeds the depth while both sides run
  a_occupancy :
  assert property (@(posedge m_clk) disable iff (m_rst || m_flush || s_flush)
      ((wbin_reg - rbin_reg) & {(DEPTH_LOG2 + 1) {1'b1}}) <= DEPTH);

  // Gray pointers move one bit at a time outside a flush
  a_wgray_step :
  assert property (@(posedge s_clk) disable iff (s_rst) (!s_flush && !$past(
      s_flush
  )) |-> $onehot0(
      wgray_reg ^ $past(wgray_reg)
  ));

  a_rgray_step :
  assert property (@(posedge m_clk) disable iff (m_rst) (!m_flush && !$past(
      m_flush
  )) |-> $onehot0(
      rgray_reg ^ $past(rgray_reg)
  ));

  // The head holds until it is taken or flushed
  a_head_holds :
  assert property (@(posedge m_clk) disable iff (m_rst)
      (m_valid && !m_ready) |=> (m_flush || (m_valid && $stable(
      m_data
  ))));

endmodule

module mto_sync_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [      WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH):0] level,
    input logic                   stage_valid_reg,
    input logic [$clog2(DEPTH):0] ram_level_reg
);

  a_level_range :
  assert property (@(posedge clk) disable iff (rst) level <= DEPTH);

  a_no_push_full :
  assert property (@(posedge clk) disable iff (rst) (s_valid && s_ready) |-> (level < DEPTH));

  // Head and stage fill before the RAM, so the head is never late
  a_head_valid :
  assert property (@(posedge clk) disable iff (rst) m_valid == (level != '0));

  a_stage_valid :
  assert property (@(posedge clk) disable iff (rst) stage_valid_reg == (level > 1));

  a_ram_level :
  assert property (@(posedge clk) disable iff (rst)
      ram_level_reg == ((level > 2) ? level - 2 : '0));

  a_head_holds :
  assert property (@(posedge clk) disable iff (rst) (m_valid && !m_ready) |=> (m_valid && $stable(
      m_data
  )));

endmodule

module mto_rec_fifo_chk #(
    parameter int WIDTH = 123,
    parameter int DEPTH = 16
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             pop,
    input logic [WIDTH-1:0] m_data,
    input logic [      6:0] level,
    input logic             seen_inc,
    input logic             drop_inc,
    input logic             read_inc
);

  a_empty_reads_zero :
  assert property (@(posedge clk) disable iff (rst) (level == '0) |-> (m_data == '0));

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (rst) drop_inc |-> (level == DEPTH) && seen_inc);

  a_read_only_filled :
  assert property (@(posedge clk) disable iff (rst) read_inc |-> pop && (level != '0));

  // Records seen equal records read, dropped and held
  int unsigned seen_cnt;
  int unsigned read_cnt;
  int unsigned drop_cnt;

  always_ff @(posedge clk) begin
    if (rst) begin
      seen_cnt <= 0;
      read_cnt <= 0;
      drop_cnt <= 0;
    end else begin
      seen_cnt <= seen_cnt + 32'(seen_inc);
      read_cnt <= read_cnt + 32'(read_inc);
      drop_cnt <= drop_cnt + 32'(drop_inc);
    end
  end

  a_conserve :
  assert property (@(posedge clk) disable iff (rst) seen_cnt == read_cnt + drop_cnt + 32'(level));

  // Records leave unchanged and in order
  logic [WIDTH-1:0] held[$];
  logic             head_ok;

  always_ff @(posedge clk) begin
    if (rst) begin
      held.delete();
    end else begin
      if (read_inc && held.size() != 0) void'(held.pop_front());
      if (s_valid && !drop_inc) held.push_back(s_data);
    end
  end

  always_comb head_ok = (held.size() != 0) && (m_data == held[0]);

  a_read_order :
  assert property (@(posedge clk) disable iff (rst) read_inc |-> head_ok);

  // Level follows the pulses exactly
  a_level_tracks :
  assert property (@(posedge clk) disable iff (rst) ##1 level == $past(
      level
  ) + ($past(
      seen_inc
  ) && !$past(
      drop_inc
  )) - $past(
      read_inc
  ));

endmodule

module mto_ptp_parser_chk (
    input logic                  clk,
    input logic                  rst,
    input logic                  m_sof,
    input logic [           2:0] m_sof_lane,
    input logic                  m_eof,
    input logic [`MTO_PST_W-1:0] m_status,
    input logic                  m_ptp,
    input logic                  m_event,
    input logic                  m_fcs_ok
);

  // Frames started and not yet ended
  logic [2:0] open_cnt;

  always_ff @(posedge clk) begin
    if (rst) open_cnt <= '0;
    else open_cnt <= open_cnt + 3'(m_sof) - 3'(m_eof);
  end

  a_sof_lane :
  assert property (@(posedge clk) disable iff (rst) m_sof |-> (m_sof_lane == 3'd0 || m_sof_lane == 3'd4));

  a_eof_after_sof :
  assert property (@(posedge clk) disable iff (rst) m_eof |-> (open_cnt != '0));

  a_open_bound :
  assert property (@(posedge clk) disable iff (rst) open_cnt <= 3'd3);

  a_status_code :
  assert property (@(posedge clk) disable iff (rst) m_eof |-> (m_status <= `MTO_PST_MALFORMED));

  a_ok_is_ptp :
  assert property (@(posedge clk) disable iff (rst)
      (m_eof && (m_status == `MTO_PST_OK)) |-> (m_ptp && m_fcs_ok));

  a_event_is_ptp :
  assert property (@(posedge clk) disable iff (rst) (m_eof && m_event) |-> m_ptp);

  a_fcs_status :
  assert property (@(posedge clk) disable iff (rst)
      (m_eof && !m_fcs_ok) |-> (m_status == `MTO_PST_BAD_FCS || m_status == `MTO_PST_ABORT));

endmodule

bind mto_sync_word mto_sync_word_chk #(
    .WIDTH(WIDTH)
) u_sync_word_chk (
    .s_clk  (s_clk),
    .s_rst  (s_rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .req_reg(req_reg),
    .m_clk  (m_clk),
    .m_rst  (m_rst),
    .m_valid(m_valid),
    .m_data (m_data)
);

bind mto_async_fifo mto_async_fifo_chk #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_async_fifo_chk (
    .s_clk    (s_clk),
    .s_rst    (s_rst),
    .s_valid  (s_valid),
    .s_ready  (s_ready),
    .s_flush  (s_flush),
    .w_full   (w_full),
    .wbin_reg (wbin_reg),
    .wgray_reg(wgray_reg),
    .m_clk    (m_clk),
    .m_rst    (m_rst),
    .m_valid  (m_valid),
    .m_ready  (m_ready),
    .m_data   (m_data),
    .m_flush  (m_flush),
    .r_empty  (r_empty),
    .rbin_reg (rbin_reg),
    .rgray_reg(rgray_reg)
);

bind mto_sync_fifo mto_sync_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sync_fifo_chk (
    .clk            (clk),
    .rst            (rst),
    .s_valid        (s_valid),
    .s_ready        (s_ready),
    .m_valid        (m_valid),
    .m_ready        (m_ready),
    .m_data         (m_data),
    .level          (level),
    .stage_valid_reg(stage_valid_reg),
    .ram_level_reg  (ram_level_reg)
);

bind mto_rec_fifo mto_rec_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_rec_fifo_chk (
    .clk     (clk),
    .rst     (rst),
    .s_valid (s_valid),
    .s_data  (s_data),
    .pop     (pop),
    .m_data  (m_data),
    .level   (level),
    .seen_inc(seen_inc),
    .drop_inc(drop_inc),
    .read_inc(read_inc)
);

bind mto_ptp_parser mto_ptp_parser_chk u_ptp_parser_chk (
    .clk       (clk),
    .rst       (rst),
    .m_sof     (m_sof),
    .m_sof_lane(m_sof_lane),
    .m_eof     (m_eof),
    .m_status  (m_status),
    .m_ptp     (m_ptp),
    .m_event   (m_event),
    .m_fcs_ok  (m_fcs_ok)
);
