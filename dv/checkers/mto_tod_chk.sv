// TOD checker

`include "mto_defs.vh"

module mto_tod_chk #(
    parameter int DDMTD_LOG2N = 14
) (
    input logic        clk,
    input logic        rst,
    input logic [31:0] cfg_slew_max,
    input logic        slew_valid,
    input logic        step_valid,
    input logic        pstep_valid,
    input logic [63:0] slew_rem,
    input logic [63:0] pstep_rem,
    input logic [47:0] tod_la_pstep,
    input logic [47:0] hist_pstep,
    input logic [47:0] tod_sec,
    input logic [29:0] tod_ns,
    input logic [31:0] tod_frac,
    input logic [93:0] tod_la,
    input logic [ 7:0] tod_la_gen,
    input logic [93:0] hist_tod,
    input logic [ 7:0] hist_gen,
    input logic [29:0] lead_ns,
    input logic        pps,
    input logic        per_out,
    input logic        align_valid,
    input logic        trim_valid,
    input logic [39:0] trim,
    input logic [47:0] step_sec,
    input logic [29:0] step_ns,
    input logic [15:0] step_frac,
    input logic [56:0] inc_reg,
    input logic [55:0] share,
    input logic [51:0] move_reg,
    input logic [47:0] lead_sec,
    input logic [29:0] lead_ns_d1,
    input logic [47:0] lead_frac,
    input logic [ 3:0] move_valid_line,
    input logic [56:0] p1_delta,
    input logic [56:0] p2_delta,
    input logic [47:0] p3_frac,
    input logic        p3_carry,
    input logic [31:0] p3_ns,
    input logic [47:0] p3_sec,
    input logic        p3_jump,
    input logic [47:0] p4_frac,
    input logic [31:0] p4_ns,
    input logic [47:0] p4_sec,
    input logic        p4_jump,
    input logic [31:0] p5_ns,
    input logic [31:0] p5_ns_down,
    input logic [31:0] p5_ns_up,
    input logic [47:0] p5_sec,
    input logic        p5_jump,
    input logic [47:0] p6_sec,
    input logic [47:0] p6_sec_down,
    input logic [47:0] p6_sec_up,
    input logic        p6_jump,
    input logic [118:0] near_line [1:12]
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
  a_hist_pstep_delayed :
  assert property (since_reset >= LEAD + HIST |-> hist_pstep == $past(tod_la_pstep, LEAD + HIST));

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
  a_step_keeps_pstep :
  assert property (step_valid && !pstep_valid |=> pstep_rem == $past(pstep_rem));

  // Each cycle the leading TOD advances by the nominal period, the last trim,
  // the slew share, any alignment move and any step, and by nothing else
  localparam logic [56:0] T_NOM = {7'd0, 2'b10, `MTO_T_FRAC48};
  localparam logic signed [33:0] NS_PER_SEC = 34'sd1000000000;

  logic [ 39:0] trim_last;
  logic [  3:0] align_line;
  logic [ 56:0] exp1;
  logic [ 56:0] exp2;
  logic [ 56:0] exp_delta  [3:7];
  logic         exp_jump   [3:7];
  logic [ 47:0] exp_sec    [3:7];
  logic [ 29:0] exp_ns     [3:7];
  logic [ 47:0] exp_frac   [3:7];
  logic [ 47:0] frac_d1;
  logic [ 47:0] frac_d2;
  logic [125:0] lead_prev;

  always_ff @(posedge clk) begin
    if (rst) begin
      trim_last  <= '0;
      align_line <= '0;
    end else begin
      if (trim_valid) trim_last <= trim;
      align_line <= {align_line[2:0], align_valid};
    end
    exp1 <= inc_reg + 57'($signed(share));
    exp2 <= exp1 + (align_line[3] ? 57'($signed(move_reg)) : 57'd0);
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
    frac_d1   <= lead_frac;
    frac_d2   <= frac_d1;
    lead_prev <= {lead_sec, lead_ns_d1, frac_d2};
  end

  // Split each expected packet into a fraction with its carry, and ns and
  // seconds brought below one second
  logic        [ 48:0] packet_frac   [3:7];
  logic signed [ 31:0] packet_ns_raw [3:7];
  logic signed [ 31:0] packet_ns     [4:7];
  logic        [ 47:0] packet_sec    [4:7];

  always_comb begin
    for (int k = 3; k <= 7; k++) begin
      packet_frac[k]   = 49'(exp_delta[k][47:0]) + 49'(exp_frac[k]);
      packet_ns_raw[k] = 32'($signed(exp_delta[k][56:48])) + 32'(exp_ns[k]);
    end
    for (int k = 4; k <= 7; k++) begin
      packet_ns[k]  = packet_ns_raw[k] + $signed({31'd0, packet_frac[k][48]});
      packet_sec[k] = exp_sec[k];
      if (packet_ns[k] >= 32'sd1000000000) begin
        packet_ns[k]  = packet_ns[k] - 32'sd1000000000;
        packet_sec[k] = exp_sec[k] + 1'b1;
      end
    end
  end

  logic        [ 48:0] frac_sum;
  logic signed [ 33:0] ns_sum;
  logic signed [ 33:0] ns_norm;
  logic        [ 47:0] sec_carry;
  logic        [125:0] lead_exp;

  always_comb begin
    frac_sum = 49'(lead_prev[47:0]) + 49'(packet_frac[7][47:0]);
    ns_sum = 34'(lead_prev[77:48]) + 34'(packet_ns[7]) + 34'(frac_sum[48]);
    if (ns_sum >= NS_PER_SEC) begin
      ns_norm   = ns_sum - NS_PER_SEC;
      sec_carry = 48'd1;
    end else if (ns_sum < 0) begin
      ns_norm   = ns_sum + NS_PER_SEC;
      sec_carry = '1;
    end else begin
      ns_norm   = ns_sum;
      sec_carry = '0;
    end
    lead_exp = {lead_prev[125:78] + (packet_sec[7] + sec_carry), ns_norm[29:0], frac_sum[47:0]};
  end

  a_trim :
  assert property (since_reset >= 2 |-> inc_reg == T_NOM + 57'($signed(trim_last)));

  a_advance :
  assert property (since_reset >= 7 |-> {lead_sec, lead_ns_d1, frac_d2} == lead_exp);

  // Each packet of the increment pipeline matches the expected one
  a_align_line :
  assert property (move_valid_line == align_line);
  a_packet1 :
  assert property (since_reset >= 1 |-> p1_delta == exp1);
  a_packet2 :
  assert property (since_reset >= 2 |-> p2_delta == exp2);
  a_packet3 :
  assert property (since_reset >= 3 |-> {p3_carry, p3_frac} == packet_frac[3] &&
                   $signed(p3_ns) == packet_ns_raw[3] && p3_sec == exp_sec[3] &&
                   p3_jump == exp_jump[3]);
  a_packet4 :
  assert property (since_reset >= 4 |-> p4_frac == packet_frac[4][47:0] &&
                   $signed(p4_ns) == packet_ns[4] && p4_sec == packet_sec[4] &&
                   p4_jump == exp_jump[4]);
  a_packet5 :
  assert property (since_reset >= 5 |-> $signed(p5_ns) == packet_ns[5] &&
                   $signed(p5_ns_down) == packet_ns[5] - 32'sd1000000000 &&
                   $signed(p5_ns_up) == packet_ns[5] + 32'sd1000000000 &&
                   p5_sec == packet_sec[5] && p5_jump == exp_jump[5]);
  a_packet6 :
  assert property (since_reset >= 6 |-> p6_sec == packet_sec[6] &&
                   p6_sec_down == packet_sec[6] - 1'b1 && p6_sec_up == packet_sec[6] + 1'b1 &&
                   p6_jump == exp_jump[6]);

  // Every TOD on its way to the current output is below one second
  for (genvar k = 1; k <= LEAD; k++) begin : g_line
    a_line_ns :
    assert property (near_line[k][70:41] < 30'd1000000000);
  end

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
    .slew_valid  (s_slew_valid),
    .step_valid  (s_step_valid),
    .pstep_valid (s_pstep_valid),
    .slew_rem    (slew_rem),
    .pstep_rem   (pstep_rem),
    .tod_la_pstep(tod_la_pstep),
    .hist_pstep  (hist_pstep),
    .tod_sec     (tod_sec),
    .tod_ns      (tod_ns),
    .tod_frac    (tod_frac),
    .tod_la      (tod_la),
    .tod_la_gen  (tod_la_gen),
    .hist_tod    (hist_tod),
    .hist_gen    (hist_gen),
    .lead_ns     (ns_reg),
    .pps         (pps),
    .per_out     (per_out),
    .align_valid (s_align_valid),
    .trim_valid  (s_trim_valid),
    .trim        (s_trim),
    .step_sec    (s_step_sec),
    .step_ns     (s_step_ns),
    .step_frac   (s_step_frac),
    .inc_reg     (inc_reg),
    .share       (share),
    .move_reg    (move_reg),
    .lead_sec    (sec_reg),
    .lead_ns_d1  (ns_d1_reg),
    .lead_frac   (frac_reg),
    .move_valid_line({move_valid_reg, move_valid3_reg, move_valid2_reg, move_valid1_reg}),
    .p1_delta    (p1_delta_reg),
    .p2_delta    (p2_delta_reg),
    .p3_frac     (p3_frac_reg),
    .p3_carry    (p3_carry_reg),
    .p3_ns       (p3_ns_reg),
    .p3_sec      (p3_sec_reg),
    .p3_jump     (p3_jump_reg),
    .p4_frac     (p4_frac_reg),
    .p4_ns       (p4_ns_reg),
    .p4_sec      (p4_sec_reg),
    .p4_jump     (p4_jump_reg),
    .p5_ns       (p5_ns_reg),
    .p5_ns_down  (p5_ns_down_reg),
    .p5_ns_up    (p5_ns_up_reg),
    .p5_sec      (p5_sec_reg),
    .p5_jump     (p5_jump_reg),
    .p6_sec      (p6_sec_reg),
    .p6_sec_down (p6_sec_down_reg),
    .p6_sec_up   (p6_sec_up_reg),
    .p6_jump     (p6_jump_reg),
    .near_line   (near_reg)
);

module mto_tod_slew_chk #(
    parameter int DDMTD_LOG2N = 14
) (
    input logic        clk,
    input logic        rst,
    input logic [31:0] cfg_slew_max,
    input logic        slew_valid,
    input logic        step_valid,
    input logic        pstep_valid,
    input logic [63:0] pstep_rem,
    input logic [39:0] pshare,
    input logic [39:0] pmag,
    input logic [55:0] share
);

  localparam int WINDOW = 1 << DDMTD_LOG2N;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // Per-cycle limits of a SLEW_MAX value, both in 2^-48 ns
  function automatic logic signed [127:0] loop_cap(input logic [31:0] m);
    return 128'(m) <<< (32 - DDMTD_LOG2N);
  endfunction

  function automatic logic signed [127:0] pend_cap(input logic [31:0] m);
    logic signed [127:0] c;
    if (DDMTD_LOG2N <= 15) c = 128'(m) <<< (15 - DDMTD_LOG2N);
    else c = 128'(m) >>> (DDMTD_LOG2N - 15);
    return ((c < 1) ? 128'sd1 : c) <<< 16;
  endfunction

  logic signed [127:0] share_now;
  logic signed [127:0] pshare_now;
  logic signed [127:0] pshare_prev;
  logic signed [127:0] loop_now;
  logic signed [127:0] pend_now;
  logic signed [127:0] pend_prev;
  logic signed [127:0] loop_room;

  assign share_now  = {{72{share[55]}}, share};
  assign pshare_now = {{72{pshare[39]}}, pshare, 16'd0};
  assign pend_now   = {{64{pstep_rem[63]}}, pstep_rem};

  always_ff @(posedge clk) begin
    pshare_prev <= pshare_now;
    pend_prev   <= pend_now;
  end

  // Loop part of the share that reaches the TOD together with the pending one
  assign loop_now = share_now - pshare_prev;
  assign loop_room = loop_cap($past(cfg_slew_max)) - (pshare_prev < 0 ? -pshare_prev : pshare_prev);

  int unsigned since_reset;
  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < 3) since_reset <= since_reset + 1;
  end

  // The pending share stays within Cp and drains the remainder towards zero
  a_pshare_cap :
  assert property (since_reset > 1 |-> (pshare_now < 0 ? -pshare_now : pshare_now) <= pend_cap(
      $past(cfg_slew_max)
  ));
  a_pmag :
  assert property (pmag == (pshare[39] ? -pshare : pshare));
  a_pend_drain :
  assert property (since_reset > 1 && !$past(
      step_valid
  ) && !$past(
      pstep_valid
  ) |-> (pend_now <<< 16) == (pend_prev <<< 16) - pshare_now &&
      (pend_now == 0 || pend_now[127] == pend_prev[127]));
  a_pend_command :
  assert property (step_valid || pstep_valid |=> pshare == 40'd0);

  // The loop keeps to what the pending share leaves of C
  a_loop_room :
  assert property (since_reset > 2 |-> (loop_room <= 0 && loop_now == 0) ||
                   (loop_now <= loop_room && loop_now >= -loop_room));
  a_share_cap :
  assert property (since_reset > 2 |-> (share_now < 0 ? -share_now : share_now) <= ((loop_cap(
      $past(cfg_slew_max)
  ) > loop_cap(
      $past(cfg_slew_max, 2)
  )) ? loop_cap(
      $past(cfg_slew_max)
  ) : loop_cap(
      $past(cfg_slew_max, 2)
  )));

  // Movement over every window of 2^N cycles, against the largest SLEW_MAX
  // in force within the window and the two cycles before it
  logic signed [127:0] window_sum;
  logic signed [ 63:0] window_mem    [WINDOW];
  int unsigned         window_pos;
  int unsigned         window_fill;
  logic        [ 31:0] slew_max_prev;
  logic        [ 31:0] slew_max_old;
  int unsigned         change_age;
  logic        [ 31:0] window_max;
  logic signed [127:0] window_cap;

  always_comb begin
    window_max = cfg_slew_max;
    if (slew_max_prev > window_max) window_max = slew_max_prev;
    if (change_age <= WINDOW + 4 && slew_max_old > window_max) window_max = slew_max_old;
  end
  assign window_cap = $signed({96'd0, window_max}) <<< 32;

  always_ff @(posedge clk) begin
    if (rst) begin
      window_sum    <= 0;
      window_pos    <= 0;
      window_fill   <= 0;
      slew_max_prev <= cfg_slew_max;
      slew_max_old  <= cfg_slew_max;
      change_age    <= WINDOW + 5;
    end else begin
      window_sum <= window_sum + share_now -
          ((window_fill == WINDOW) ? {{64{window_mem[window_pos][63]}}, window_mem[window_pos]} : 0);
      window_mem[window_pos] <= 64'(share_now);
      window_pos <= (window_pos == WINDOW - 1) ? 0 : window_pos + 1;
      if (window_fill < WINDOW) window_fill <= window_fill + 1;
      slew_max_prev <= cfg_slew_max;
      if (cfg_slew_max != slew_max_prev) begin
        slew_max_old <= (change_age <= WINDOW + 4 && slew_max_old > slew_max_prev) ? slew_max_old :
            slew_max_prev;
        change_age <= 0;
      end else if (change_age <= WINDOW + 4) begin
        change_age <= change_age + 1;
      end
    end
  end

  a_slew_window :
  assert property (window_sum <= window_cap && window_sum >= -window_cap);

endmodule

bind mto_tod_slew mto_tod_slew_chk #(
    .DDMTD_LOG2N(DDMTD_LOG2N)
) u_tod_slew_chk (
    .clk         (clk),
    .rst         (rst),
    .cfg_slew_max(cfg_slew_max),
    .slew_valid  (s_slew_valid),
    .step_valid  (s_step_valid),
    .pstep_valid (s_pstep_valid),
    .pstep_rem   (pend_reg),
    .pshare      (pshare_reg),
    .pmag        (pmag_reg),
    .share       (share_reg)
);
