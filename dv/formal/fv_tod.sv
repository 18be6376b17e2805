// Time of day proof harness

`include "mto_defs.vh"

module fv_tod #(
    parameter int DDMTD_LOG2N = 10,
    parameter int CHECK = 0
) (
    input logic                    clk,
    input logic                    rst,
    input logic [            31:0] cfg_slew_max,
    input logic                    slew_valid,
    input logic [            63:0] slew_add,
    input logic                    align_valid,
    input logic [            31:0] align_move,
    input logic                    trim_valid,
    input logic [ `MTO_TRIM_W-1:0] trim,
    input logic                    step_valid,
    input logic [  `MTO_SEC_W-1:0] step_sec,
    input logic [   `MTO_NS_W-1:0] step_ns,
    input logic [`MTO_TFRAC_W-1:0] step_frac,
    input logic                    pstep_valid,
    input logic [            63:0] pstep_add
);

  // Property groups, one per proof
  localparam int ADVANCE = 0;
  localparam int DELAY = 1;
  localparam int SLEW = 2;

  localparam int SEC_W = `MTO_SEC_W;
  localparam int NS_W = `MTO_NS_W;
  localparam int DELTA_W = 57;
  localparam int LEAD_D = `MTO_TX_LA;
  localparam int TOD_W = SEC_W + NS_W + 48;
  localparam int GEN_W = `MTO_GEN_W;
  localparam logic signed [DELTA_W-1:0] T_NOM = {7'd0, 2'b10, `MTO_T_FRAC48};
  localparam logic signed [33:0] NS_PER_SEC = 34'sd1000000000;
  localparam logic signed [31:0] SECOND = 32'sd1000000000;

  logic [SEC_W-1:0] tod_sec;
  logic [ NS_W-1:0] tod_ns;
  logic [     31:0] tod_frac;

  mto_tod #(
      .DDMTD_LOG2N(DDMTD_LOG2N)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .cfg_slew_max     (cfg_slew_max),
      .cfg_gen          (8'd0),
      .cfg_pps_width    (24'd4),
      .cfg_per_en       (1'b0),
      .cfg_per_start_sec('0),
      .cfg_per_start_ns ('0),
      .cfg_per_period   ('0),
      .cfg_per_width    (16'd0),
      .s_slew_valid     (slew_valid),
      .s_slew_add       (slew_add),
      .s_align_valid    (align_valid),
      .s_align_move     (align_move),
      .s_trim_valid     (trim_valid),
      .s_trim           (trim),
      .s_step_valid     (step_valid),
      .s_step_sec       (step_sec),
      .s_step_ns        (step_ns),
      .s_step_frac      (step_frac),
      .s_pstep_valid    (pstep_valid),
      .s_pstep_add      (pstep_add),
      .tod_sec          (tod_sec),
      .tod_ns           (tod_ns),
      .tod_frac         (tod_frac),
      .tod_la           (),
      .tod_la_gen       (),
      .hist_tod         (),
      .hist_gen         (),
      .tod_res          (),
      .slew_rem         (),
      .pstep_rem        (),
      .tod_la_pstep     (),
      .hist_pstep       (),
      .pps              (),
      .per_out          ()
  );

  // Start in reset, and take only the step amounts and SLEW_MAX values
  // that the range checks let through
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb begin
    if (first) assume (rst);
    assume (step_ns < 30'd1000000000);
    assume (cfg_slew_max != 32'd0);
  end

  // Count cycles out of reset, up to the pipeline depth
  logic [4:0] run;
  always_ff @(posedge clk) begin
    if (rst) run <= '0;
    else if (run != 5'd31) run <= run + 1'b1;
  end

  // Leading TOD with the whole fraction
  logic [47:0] frac_d1;
  logic [47:0] frac_d2;

  always_ff @(posedge clk) begin
    frac_d1 <= dut.frac_reg;
    frac_d2 <= frac_d1;
  end

  wire [TOD_W-1:0] lead = {dut.sec_reg, dut.ns_d1_reg, frac_d2};

  // Keep the leading TOD for the current TOD output
  logic [TOD_W-1:0] lead_line[1:LEAD_D];
  always_ff @(posedge clk) begin
    lead_line[1] <= lead;
    for (int k = 2; k <= LEAD_D; k++) lead_line[k] <= lead_line[k-1];
  end

  // Slew limit of a SLEW_MAX value in 2^-48 ns
  function automatic logic [63:0] slew_cap(input logic [31:0] slew_max);
    return 64'(slew_max) << (32 - DDMTD_LOG2N);
  endfunction

  wire signed [55:0] share = dut.share;
  wire [63:0] share_wide = 64'(share);
  wire [63:0] share_mag = share[55] ? -share_wide : share_wide;

  logic [31:0] slew_max_d1;
  logic [31:0] slew_max_d2;
  always_ff @(posedge clk) begin
    slew_max_d1 <= cfg_slew_max;
    slew_max_d2 <= slew_max_d1;
  end

  // Take the scaled alignment move only four cycles after a command. Its
  // value is the design's own product, so the multiply is checked by the
  // unit test, not here.
  logic [3:0] align_line;

  always_ff @(posedge clk) begin
    if (rst) align_line <= '0;
    else align_line <= {align_line[2:0], align_valid};
  end

  wire signed [DELTA_W-1:0] move = DELTA_W'($signed(dut.move_reg));

  // Build the expected increment as the design's packet moves
  logic [`MTO_TRIM_W-1:0] trim_last;
  logic signed [DELTA_W-1:0] exp1;
  logic signed [DELTA_W-1:0] exp2;
  logic signed [DELTA_W-1:0] exp_delta[3:7];
  logic exp_jump[3:7];
  logic [SEC_W-1:0] exp_sec[3:7];
  logic [NS_W-1:0] exp_ns[3:7];
  logic [47:0] exp_frac[3:7];

  always_ff @(posedge clk) begin
    if (rst) trim_last <= '0;
    else if (trim_valid) trim_last <= trim;

    exp1 <= dut.inc_reg + DELTA_W'(share);
    exp2 <= exp1 + (align_line[3] ? move : '0);
    exp_delta[3] <= exp2;
    exp_jump[3] <= step_valid;
    exp_sec[3] <= step_valid ? step_sec : '0;
    exp_ns[3] <= step_valid ? step_ns : '0;
    exp_frac[3] <= step_valid ? {step_frac, 32'd0} : '0;
    for (int k = 4; k <= 7; k++) begin
      exp_delta[k] <= exp_delta[k-1];
      exp_jump[k] <= exp_jump[k-1];
      exp_sec[k] <= exp_sec[k-1];
      exp_ns[k] <= exp_ns[k-1];
      exp_frac[k] <= exp_frac[k-1];
    end
  end

  // Split each expected packet into a fraction with its carry, and ns and
  // seconds brought below one second
  logic [48:0] packet_frac[3:7];
  logic signed [31:0] packet_ns_raw[3:7];
  logic signed [31:0] packet_ns[4:7];
  logic [SEC_W-1:0] packet_sec[4:7];

  always_comb begin
    for (int k = 3; k <= 7; k++) begin
      packet_frac[k] = 49'(exp_delta[k][47:0]) + 49'(exp_frac[k]);
      packet_ns_raw[k] = 32'($signed(exp_delta[k][DELTA_W-1:48])) + 32'(exp_ns[k]);
    end
    for (int k = 4; k <= 7; k++) begin
      packet_ns[k]  = packet_ns_raw[k] + $signed({31'd0, packet_frac[k][48]});
      packet_sec[k] = exp_sec[k];
      if (packet_ns[k] >= SECOND) begin
        packet_ns[k]  = packet_ns[k] - SECOND;
        packet_sec[k] = exp_sec[k] + 1'b1;
      end
    end
  end

  // Add the expected increment to the previous leading TOD
  logic [TOD_W-1:0] lead_prev;
  always_ff @(posedge clk) lead_prev <= lead;

  wire [SEC_W-1:0] prev_sec = lead_prev[TOD_W-1-:SEC_W];
  wire [NS_W-1:0] prev_ns = lead_prev[48+:NS_W];
  wire [47:0] prev_frac = lead_prev[47:0];
  wire [48:0] frac_sum = 49'(prev_frac) + 49'(packet_frac[7][47:0]);
  wire signed [33:0] ns_sum = 34'(prev_ns) + 34'(packet_ns[7]) + 34'(frac_sum[48]);
  logic signed [33:0] ns_norm;
  logic [SEC_W-1:0] sec_carry;

  always_comb begin
    if (ns_sum >= NS_PER_SEC) begin
      ns_norm = ns_sum - NS_PER_SEC;
      sec_carry = SEC_W'(1);
    end else if (ns_sum < 0) begin
      ns_norm = ns_sum + NS_PER_SEC;
      sec_carry = '1;
    end else begin
      ns_norm = ns_sum;
      sec_carry = '0;
    end
  end

  wire [TOD_W-1:0] lead_exp = {
    prev_sec + (packet_sec[7] + sec_carry), ns_norm[NS_W-1:0], frac_sum[47:0]
  };

  // Advance of the leading TOD
  if (CHECK == ADVANCE) begin : g_advance
    always_ff @(posedge clk) begin
      if (!rst) begin
        // Nanoseconds stay below one second, here and along the delay line
        a_lead_ns : assert (dut.ns_reg < 30'd1000000000);
        a_tod_ns : assert (tod_ns < 30'd1000000000);

        // The increment is the nominal period plus the last trim
        if (run >= 2) a_trim : assert (dut.inc_reg == T_NOM + DELTA_W'($signed(trim_last)));

        // Each cycle advances by the increment, the move and the step
        if (run >= 7) a_advance : assert (lead == lead_exp);
      end
    end

    // Hold the expected packets against the design's own, as induction
    // strengthening
    always_ff @(posedge clk) begin
      if (!rst) begin
        a_align_line :
        assert (align_line == {
          dut.move_valid_reg, dut.move_valid3_reg, dut.move_valid2_reg, dut.move_valid1_reg
        });
        if (run >= 1) a_packet1 : assert (dut.p1_delta_reg == exp1);
        if (run >= 2) a_packet2 : assert (dut.p2_delta_reg == exp2);
        if (run >= 3)
          a_packet3 :
          assert ({dut.p3_carry_reg, dut.p3_frac_reg} == packet_frac[3] &&
                  dut.p3_ns_reg == packet_ns_raw[3] && dut.p3_sec_reg == exp_sec[3] &&
                  dut.p3_jump_reg == exp_jump[3]);
        if (run >= 4)
          a_packet4 :
          assert (dut.p4_frac_reg == packet_frac[4][47:0] && dut.p4_ns_reg == packet_ns[4] &&
                  dut.p4_sec_reg == packet_sec[4] && dut.p4_jump_reg == exp_jump[4]);
        if (run >= 5)
          a_packet5 :
          assert (dut.p5_ns_reg == packet_ns[5] && dut.p5_ns_down_reg == packet_ns[5] - SECOND &&
                  dut.p5_ns_up_reg == packet_ns[5] + SECOND && dut.p5_sec_reg == packet_sec[5] &&
                  dut.p5_jump_reg == exp_jump[5]);
        if (run >= 6)
          a_packet6 :
          assert (dut.p6_sec_reg == packet_sec[6] && dut.p6_sec_down_reg == packet_sec[6] - 1'b1 &&
                  dut.p6_sec_up_reg == packet_sec[6] + 1'b1 && dut.p6_jump_reg == exp_jump[6]);
      end
    end

    for (genvar k = 1; k <= LEAD_D; k++) begin : g_line
      always_ff @(posedge clk) begin
        if (!rst) a_line_ns : assert (dut.near_reg[k][GEN_W+32+NS_W:GEN_W+33] < 30'd1000000000);
      end
    end
  end

  // Delay to the current TOD
  if (CHECK == DELAY) begin : g_delay
    always_ff @(posedge clk) begin
      if (!rst && run >= LEAD_D + 2)
        a_current : assert ({tod_sec, tod_ns, tod_frac} == lead_line[LEAD_D][TOD_W-1:16]);
    end
  end

  // Slew share within the limit of the last two cycles
  if (CHECK == SLEW) begin : g_slew
    always_ff @(posedge clk) begin
      if (!rst && run >= 3)
        a_share : assert (share_mag <= slew_cap(slew_max_d1) || share_mag <= slew_cap(slew_max_d2));
    end
  end

  // Reach a second wrap with a slew running, and a step
  if (CHECK != SLEW) begin : g_cover_advance
    always_ff @(posedge clk) begin
      if (!rst && run >= 9) begin
        c_wrap_slew : cover (lead[TOD_W-1-:SEC_W] != prev_sec && share != 0 && !exp_jump[7]);
        c_step : cover (exp_jump[7] && exp_sec[7] != 0);
        c_back : cover (ns_sum < 0);
      end
    end
  end

  // Reach the limit, and a loop share on top of a pending share
  if (CHECK == SLEW) begin : g_cover_slew
    always_ff @(posedge clk) begin
      if (!rst && run >= 3) begin
        c_share_limit : cover (share_mag == slew_cap(slew_max_d1));
        c_share_mixed : cover (dut.u_slew.pshare_reg != 0 && dut.u_slew.rem_reg != 0 && share != 0);
      end
    end
  end

endmodule
