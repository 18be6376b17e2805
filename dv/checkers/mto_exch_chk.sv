// Marettimo-PTP exchange channel checker

module mto_exch_chk (
    input logic        clk,
    input logic        rst,
    input logic        clear,
    input logic        s_rx_valid,
    input logic        s_tx_valid,
    input logic        pair_valid,
    input logic [ 2:0] filtered_left,
    input logic        gate_in_valid,
    input logic        gate_st0_valid,
    input logic        gate_st1_valid,
    input logic        gate_st2_valid,
    input logic        dly_restart,
    input logic        ofs_restart,
    input logic        dly_outlier,
    input logic        ofs_outlier,
    input logic        ofs_valid,
    input logic [63:0] ofs,
    input logic [63:0] sts_ofs,
    input logic [ 7:0] cnt_inc
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // Record streams
  a_rx_valid_known :
  assert property (!$isunknown(s_rx_valid));
  a_tx_valid_known :
  assert property (!$isunknown(s_tx_valid));

  // Completing records keep the filter and gates hazard free
  a_pair_spacing :
  assert property (disable iff (rst || clear)
    pair_valid |=> !pair_valid ##1 !pair_valid ##1 !pair_valid)
  else $error("mto_exch: completing records less than 4 cycles apart");

  // Gate stages never hold two samples that share state
  a_gate_spacing :
  assert property (gate_in_valid |-> !(gate_st0_valid || gate_st1_valid || gate_st2_valid));

  // No filtered increment is lost
  a_backlog :
  assert property (filtered_left <= 3'd3);

  // Increments from the two gates never collide
  a_restart_once :
  assert property (!(dly_restart && ofs_restart));
  a_outlier_once :
  assert property (!(dly_outlier && ofs_outlier));

  // Offsets to the servo
  a_ofs_counted :
  assert property (ofs_valid == cnt_inc[7]);
  a_ofs_status :
  assert property (ofs_valid |-> (sts_ofs == ofs));
  a_ofs_known :
  assert property (ofs_valid |-> !$isunknown(ofs));
  a_cnt_known :
  assert property (!$isunknown(cnt_inc) && !$isunknown(ofs_valid));

endmodule

bind mto_exch_chan mto_exch_chk u_exch_chk (
    .clk           (clk),
    .rst           (rst),
    .clear         (clear),
    .s_rx_valid    (s_rx_valid),
    .s_tx_valid    (s_tx_valid),
    .pair_valid    (pair_valid_reg),
    .filtered_left (filtered_left),
    .gate_in_valid (u_gate.pre2_valid_reg),
    .gate_st0_valid(u_gate.e0_valid_reg),
    .gate_st1_valid(u_gate.e1_valid_reg),
    .gate_st2_valid(u_gate.e2_valid_reg),
    .dly_restart   (u_gate.dly_restart_reg),
    .ofs_restart   (u_gate.ofs_restart_reg),
    .dly_outlier   (dly_outlier),
    .ofs_outlier   (ofs_outlier),
    .ofs_valid     (ofs_valid),
    .ofs           (ofs),
    .sts_ofs       (sts_ofs),
    .cnt_inc       (cnt_inc)
);
