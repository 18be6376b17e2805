// TOD checker

module mto_tod_chk #(
    parameter int DDMTD_LOG2N = 14
) (
    input logic        clk,
    input logic        rst,
    input logic [31:0] cfg_slew_max,
    input logic        slew_valid,
    input logic        step_valid,
    input logic [63:0] slew_rem,
    input logic [47:0] tod_sec,
    input logic [29:0] tod_ns,
    input logic [31:0] tod_frac,
    input logic [93:0] tod_la,
    input logic [ 7:0] tod_la_gen,
    input logic [93:0] hist_tod,
    input logic [ 7:0] hist_gen,
    input logic [29:0] lead_ns,
    input logic        pps,
    input logic        per_out
);

  localparam int LEAD = 12;
  localparam int HIST = 16;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // Count cycles since reset so the delay line checks start once it is full
  int unsigned since_reset;
  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < 64) since_reset <= since_reset + 1;
  end

  // Nanoseconds stay below one second
  a_ns_range :
  assert property (tod_ns < 30'd1000000000);
  a_lead_ns_range :
  assert property (lead_ns < 30'd1000000000);

  // The current TOD and the history are delayed copies of the leading TOD
  a_current_delayed :
  assert property (since_reset >= LEAD |-> {tod_sec, tod_ns, tod_frac[31:16]} == $past(
      tod_la, LEAD
  ));
  a_hist_delayed :
  assert property (since_reset >= LEAD + HIST |-> hist_tod == $past(tod_la, LEAD + HIST));
  a_hist_gen_delayed :
  assert property (since_reset >= LEAD + HIST |-> hist_gen == $past(tod_la_gen, LEAD + HIST));

  // The slew remainder drains by at most one share per cycle
  logic signed [64:0] rem_step;
  assign rem_step = $signed(
      {$past(slew_rem[63]), $past(slew_rem)}
  ) - $signed(
      {slew_rem[63], slew_rem}
  );
  a_slew_share :
  assert property (since_reset > 0 && !$past(
      slew_valid
  ) && !$past(
      step_valid
  ) |-> (rem_step <= ($signed(
      {33'd0, $past(cfg_slew_max)}
  ) <<< (32 - DDMTD_LOG2N))) && (rem_step >= -($signed(
      {33'd0, $past(cfg_slew_max)}
  ) <<< (32 - DDMTD_LOG2N))));
  a_slew_toward_zero :
  assert property (
    !slew_valid && !step_valid && slew_rem != 64'd0 |=>
      (slew_rem == 64'd0) || (slew_rem[63] == $past(
      slew_rem[63]
  )));
  a_step_clears :
  assert property (step_valid |=> slew_rem == 64'd0);

  // Outputs known
  a_known :
  assert property (!$isunknown({pps, per_out, tod_la, tod_la_gen}));

endmodule

bind mto_tod mto_tod_chk #(
    .DDMTD_LOG2N(DDMTD_LOG2N)
) u_tod_chk (
    .clk         (clk),
    .rst         (rst),
    .cfg_slew_max(cfg_slew_max),
    .slew_valid  (slew_valid),
    .step_valid  (step_valid),
    .slew_rem    (slew_rem),
    .tod_sec     (tod_sec),
    .tod_ns      (tod_ns),
    .tod_frac    (tod_frac),
    .tod_la      (tod_la),
    .tod_la_gen  (tod_la_gen),
    .hist_tod    (hist_tod),
    .hist_gen    (hist_gen),
    .lead_ns     (ns_reg),
    .pps         (pps),
    .per_out     (per_out)
);
