// DDMTD checkers

module mto_ddmtd_chk #(
    parameter NUM_PORTS = 4
) (
    input logic                 clk,
    input logic                 rst,
    input logic [          5:0] gray_rise,
    input logic [          5:0] gray_fall,
    input logic [NUM_PORTS-1:0] ph_ok,
    input logic [NUM_PORTS-1:0] in_range,
    input logic [NUM_PORTS-1:0] stopped,
    input logic [NUM_PORTS-1:0] fdet_valid,
    input logic [NUM_PORTS-1:0] m_mts_valid
);

  logic       past_run;
  logic [5:0] rise_prev;
  logic [5:0] fall_prev;
  logic [5:0] rise_step;
  logic [5:0] fall_step;

  always_ff @(posedge clk) begin
    past_run  <= !rst;
    rise_prev <= gray_rise;
    fall_prev <= gray_fall;
  end

  assign rise_step = gray_rise ^ rise_prev;
  assign fall_step = gray_fall ^ fall_prev;

  // Gray copies step by exactly one bit per cycle
  a_gray_rise_step :
  assert property (@(posedge clk) disable iff (rst) past_run |-> $onehot(rise_step))
  else $error("gray_rise changed by other than one bit");

  a_gray_fall_step :
  assert property (@(posedge clk) disable iff (rst) past_run |-> $onehot(fall_step))
  else $error("gray_fall changed by other than one bit");

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      // A valid phase needs a port in range and running
      a_ph_ok :
      assert property (@(posedge clk) disable iff (rst) ph_ok[p] |-> in_range[p] && !stopped[p])
      else $error("port %0d: ph_ok without in_range", p);

      // Detector results and merged timestamps are single-cycle pulses
      a_fdet_pulse :
      assert property (@(posedge clk) disable iff (rst) fdet_valid[p] |=> !fdet_valid[p])
      else $error("port %0d: fdet_valid longer than one cycle", p);

      a_mts_pulse :
      assert property (@(posedge clk) disable iff (rst) m_mts_valid[p] |=> !m_mts_valid[p])
      else $error("port %0d: m_mts_valid longer than one cycle", p);
    end
  endgenerate

endmodule

// Frequency detector checker

module mto_ddmtd_fdet_chk (
    input logic clk,
    input logic rst,
    input logic side_ok,
    input logic side_fwd,
    input logic count_out,
    input logic hold_one,
    input logic fdet_valid,
    input logic in_range
);

  // A count value comes only when a verdict is applied
  a_count_slot :
  assert property (@(posedge clk) disable iff (rst) count_out |-> $past(hold_one))
  else $error("fdet count value outside a verdict");

  // A beat value needs a port known to run ahead of the helper
  a_beat_side :
  assert property (@(posedge clk) disable iff (rst) fdet_valid && !$past(
      count_out
  ) |-> $past(
      side_ok && side_fwd
  ))
  else $error("fdet beat value without a confirmed side");

  // The range needs a port known to run ahead
  a_range_side :
  assert property (@(posedge clk) disable iff (rst) in_range |-> $past(side_ok && side_fwd))
  else $error("in_range without a confirmed side");

endmodule

bind mto_ddmtd mto_ddmtd_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_ddmtd_chk (
    .clk        (clk),
    .rst        (rst),
    .gray_rise  (gray_rise),
    .gray_fall  (gray_fall),
    .ph_ok      (ph_ok),
    .in_range   (in_range),
    .stopped    (stopped),
    .fdet_valid (m_fdet_valid),
    .m_mts_valid(m_mts_valid)
);

bind mto_ddmtd_merge mto_ddmtd_merge_chk u_merge_chk (
    .clk       (clk),
    .rst       (rst),
    .count     (count),
    .sfd_valid (s_sfd_valid),
    .arr_late  (arr_late),
    .push      (s_sfd_valid && !arr_late),
    .free_index(free_index),
    .slot_valid(slot_valid_reg),
    .slot_hit  (slot_hit),
    .slot_base0(slot_base_reg[0]),
    .slot_base1(slot_base_reg[1])
);

bind mto_ddmtd_phase mto_ddmtd_phase_chk u_phase_chk (
    .hclk       (hclk),
    .hrst       (hrst),
    .stage_valid(stage_valid_reg),
    .m_valid    (m_valid),
    .m_ready    (m_ready)
);

bind mto_ddmtd_fdet mto_ddmtd_fdet_chk u_fdet_chk (
    .clk       (clk),
    .rst       (rst),
    .side_ok   (side_ok_reg),
    .side_fwd  (side_fwd_reg),
    .count_out (count_out_reg),
    .hold_one  (hold_reg == 8'd1 && !stopped),
    .fdet_valid(fdet_valid_reg),
    .in_range  (in_range_reg)
);
