// TOD unit testbench

`timescale 1ns / 1ps

`include "mto_defs.vh"

module tb_tod;

  localparam int LOG2N = 10;
  localparam int EPOCH = 1 << LOG2N;
  localparam longint MAX_CYCLES = 400_000;
  localparam int HBUF = 64;

  // Model time unit is 2^-48 ns
  localparam logic signed [127:0] NS_UNIT = 128'sd1 <<< 48;
  localparam logic signed [127:0] SEC_UNIT = 128'sd1000000000 * NS_UNIT;
  localparam logic signed [127:0] TOD_WRAP = SEC_UNIT <<< 48;
  localparam logic signed [127:0] PERIOD = (128'sd2 <<< 48) + 128'sd157625986957967;
  localparam logic [63:0] HALF32 = (64'd1 << 32) + 64'h47AE147A;

  // Command latencies to the leading TOD
  localparam int LAT_TRIM = 8;
  localparam int LAT_SHARE = 7;
  localparam int LAT_PSHARE = 8;
  localparam int LAT_PSTEP = 4;
  localparam int LAT_MOVE = 10;
  localparam int LAT_STEP = 5;
  localparam int LAT_GEN = 6;
  localparam int START = 3;

  logic clk = 0;
  logic rst = 1;

  logic [31:0] cfg_slew_max;
  logic [7:0] cfg_gen;
  logic [23:0] cfg_pps_width;
  logic cfg_per_en;
  logic [47:0] cfg_per_start_sec;
  logic [29:0] cfg_per_start_ns;
  logic [29:0] cfg_per_period;
  logic [15:0] cfg_per_width;
  logic slew_valid;
  logic [63:0] slew_add;
  logic align_valid;
  logic [31:0] align_move;
  logic trim_valid;
  logic [39:0] trim;
  logic step_valid;
  logic [47:0] step_sec;
  logic [29:0] step_ns;
  logic [15:0] step_frac;
  logic pstep_valid;
  logic [63:0] pstep_add;

  wire [47:0] tod_sec;
  wire [29:0] tod_ns;
  wire [31:0] tod_frac;
  wire [93:0] tod_la;
  wire [7:0] tod_la_gen;
  wire [93:0] hist_tod;
  wire [7:0] hist_gen;
  wire [31:0] tod_res;
  wire [63:0] slew_rem;
  wire [63:0] pstep_rem;
  wire [47:0] tod_la_pstep;
  wire [47:0] hist_pstep;
  wire pps;
  wire per_out;

  mto_tod #(
      .DDMTD_LOG2N(LOG2N)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .cfg_slew_max     (cfg_slew_max),
      .cfg_gen          (cfg_gen),
      .cfg_pps_width    (cfg_pps_width),
      .cfg_per_en       (cfg_per_en),
      .cfg_per_start_sec(cfg_per_start_sec),
      .cfg_per_start_ns (cfg_per_start_ns),
      .cfg_per_period   (cfg_per_period),
      .cfg_per_width    (cfg_per_width),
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
      .tod_la           (tod_la),
      .tod_la_gen       (tod_la_gen),
      .hist_tod         (hist_tod),
      .hist_gen         (hist_gen),
      .tod_res          (tod_res),
      .slew_rem         (slew_rem),
      .pstep_rem        (pstep_rem),
      .tod_la_pstep     (tod_la_pstep),
      .hist_pstep       (hist_pstep),
      .pps              (pps),
      .per_out          (per_out)
  );

  always #1.28 clk = ~clk;

  // Watchdog on the clock itself
  longint watchdog = 0;
  always @(posedge clk) begin
    watchdog++;
    if (watchdog > MAX_CYCLES + 100) $fatal(1, "tb_tod: watchdog expired");
  end

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("tb_tod: FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // ------------------------------------------------------------------
  // Reference model

  logic signed [127:0] lead_hist[HBUF];
  logic [7:0] gen_hist[HBUF];
  bit gen_ahead = 0;
  bit cancel_pend = 0;
  bit jump_hist[HBUF];
  logic signed [127:0] lead;
  logic signed [127:0] trim_active;
  logic signed [63:0] rem;
  logic signed [63:0] share_hist[HBUF];
  logic signed [127:0] move_sched[HBUF];
  logic signed [127:0] step_sched[HBUF];
  logic signed [127:0] trim_sched[HBUF];
  bit trim_sched_v[HBUF];
  bit step_sched_v[HBUF];

  // Pending step model, pshare in 2^-32 ns
  logic signed [63:0] pend;
  logic signed [63:0] pend_hist[HBUF];
  logic signed [63:0] pshare_hist[HBUF];
  logic [47:0] pstep_exp_hist[HBUF];
  logic signed [127:0] inc_free_hist[HBUF];
  logic [31:0] slew_max_hist[HBUF];

  // Window of DUT slew movement for the per-epoch bound
  logic signed [63:0] share_win[EPOCH];
  logic [31:0] share_win_max[EPOCH];
  logic signed [127:0] share_win_sum;
  logic signed [63:0] rem_dut_prev;
  logic signed [63:0] pend_dut_prev;
  logic signed [63:0] pshare_dut_prev;
  bit rem_cmd_prev;
  bit pend_cmd_prev;
  int slew_windows;
  int pend_windows;

  // Exports of the previous cycle
  logic [93:0] tod_la_prev;
  logic [47:0] tod_la_pstep_prev;

  // Coverage of the pending step
  int drain_at_cap;
  int loop_limited_up;
  int loop_limited_down;
  int cap_short;
  int both_commands;
  int export_saturated;
  int rollover_drains;
  int export_checks;

  // Pulse model state
  logic [47:0] pps_due;
  logic [47:0] per_due_sec;
  logic [29:0] per_due_ns;
  bit per_armed;
  bit per_next_ok;
  bit per_en_prev;
  bit per_en_seen;
  int pps_left;
  int per_left;
  int pps_fires;
  int per_fires;

  // Inputs of the previous cycle for decisions made one cycle ahead
  logic per_en_q;
  logic [47:0] per_start_sec_q;
  logic [29:0] per_start_ns_q;
  logic [29:0] per_period_q;

  function automatic logic signed [127:0] wrap_tod(input logic signed [127:0] t);
    logic signed [127:0] r;
    r = t % TOD_WRAP;
    if (r < 0) r = r + TOD_WRAP;
    return r;
  endfunction

  function automatic logic [47:0] t_sec(input logic signed [127:0] t);
    return 48'(t / SEC_UNIT);
  endfunction

  function automatic logic [29:0] t_ns(input logic signed [127:0] t);
    return 30'((t % SEC_UNIT) / NS_UNIT);
  endfunction

  function automatic logic [47:0] t_frac(input logic signed [127:0] t);
    return 48'(t % NS_UNIT);
  endfunction

  function automatic logic [93:0] t_stamp(input logic signed [127:0] t);
    logic [47:0] f;
    f = t_frac(t);
    return {t_sec(t), t_ns(t), f[47:32]};
  endfunction

  function automatic logic signed [127:0] hist_at(input longint k);
    if (k < 0) return 0;
    return lead_hist[k%HBUF];
  endfunction

  function automatic logic signed [127:0] sext64(input logic [63:0] v);
    return {{64{v[63]}}, v};
  endfunction

  function automatic logic signed [127:0] sext48(input logic [47:0] v);
    return {{80{v[47]}}, v};
  endfunction

  function automatic logic signed [127:0] abs128(input logic signed [127:0] v);
    return (v < 0) ? -v : v;
  endfunction

  function automatic logic signed [63:0] pshare_at(input longint k);
    if (k < 0) return 0;
    return pshare_hist[k%HBUF];
  endfunction

  function automatic logic signed [63:0] pend_at(input longint k);
    if (k < 0) return 0;
    return pend_hist[k%HBUF];
  endfunction

  function automatic logic [31:0] slew_max_at(input longint k);
    if (k < 0) return 32'h0001_0000;
    return slew_max_hist[k%HBUF];
  endfunction

  // Per-cycle pending cap max(1, floor(SLEW_MAX x 2^(15-N)))
  function automatic logic signed [127:0] pend_cap_of(input logic [31:0] m);
    logic signed [127:0] c;
    if (LOG2N <= 15) c = 128'(m) <<< (15 - LOG2N);
    else c = 128'(m) >>> (LOG2N - 15);
    return (c < 1) ? 128'sd1 : c;
  endfunction

  // Movement still to come after L(k): pstep_rem(k - 4) and the four shares
  // formed up to then that join L(k + 1) and later, floored to 2^-16 ns
  function automatic logic [47:0] pstep_expect(input longint k);
    logic signed [127:0] p;
    p = sext64(pend_at(k - LAT_PSTEP));
    for (longint j = k - LAT_PSHARE + 1; j <= k - LAT_PSTEP; j++) p = p + sext64(pshare_at(j));
    p = p >>> 16;
    if (p > 128'sh7FFF_FFFF_FFFF) return 48'h7FFF_FFFF_FFFF;
    if (p < -(128'sd1 <<< 47)) return 48'h8000_0000_0000;
    return 48'(p);
  endfunction

  // Timestamp value in 2^-16 ns
  function automatic logic signed [127:0] stamp_units(input logic [93:0] t);
    return 128'(t[93:46]) * 128'sd1000000000 * 128'sd65536 + 128'(t[45:16]) * 128'sd65536 +
        128'(t[15:0]);
  endfunction

  // Seconds a before b, modulo 2^48
  function automatic bit sec_behind(input logic [47:0] a, input logic [47:0] b);
    logic [47:0] d;
    d = a - b;
    return d[47];
  endfunction

  // Alignment move floor(-a x T / 2^32) with T the nominal period
  function automatic logic signed [127:0] move_of(input logic [31:0] a);
    logic signed [127:0] p;
    p = -({{96{a[31]}}, a} * PERIOD);
    return p >>> 32;
  endfunction

  // TOD + T/2 on the bus value, in (sec, ns)
  function automatic void half_ahead(input logic signed [127:0] t, output logic [47:0] s,
                                     output logic [29:0] n);
    logic [63:0] sub;
    logic [47:0] f;
    f   = t_frac(t);
    sub = ({34'd0, t_ns(t)} << 32) + {32'd0, f[47:16]} + HALF32;
    s   = t_sec(t);
    if (sub >= (64'd1000000000 << 32)) begin
      sub = sub - (64'd1000000000 << 32);
      s   = s + 1;
    end
    n = 30'(sub >> 32);
  endfunction

  // Width changes while a pulse is high
  typedef struct {
    string name;
    int run;
    int rise_width;
    int change_at;
    int new_width;
    int want;
    int want_next;
    int stage;
    int done;
  } probe_t;

  probe_t pps_probe = '{name: "PPS", default: 0};
  probe_t per_probe = '{name: "periodic", default: 0};

  task automatic probe_arm(inout probe_t pr, input int change_at, input int new_width);
    check(pr.stage == 0, $sformatf("%s width probe armed while the last one runs", pr.name));
    pr.change_at = change_at;
    pr.new_width = new_width;
  endtask

  // Measure each pulse and judge the one with the change and the one after it
  task automatic probe_observe(inout probe_t pr, input bit level, input int width);
    if (level) begin
      if (pr.run == 0) pr.rise_width = width;
      pr.run++;
    end else if (pr.run > 0) begin
      if (pr.stage == 1) begin
        check(pr.run == pr.want, $sformatf(
              "%s pulse with its width changed to %0d in high cycle %0d lasted %0d, expected %0d",
              pr.name, pr.want_next, pr.change_at, pr.run, pr.want));
        pr.stage = 2;
      end else if (pr.stage == 2) begin
        check(pr.run == pr.want_next, $sformatf(
              "%s pulse after the width change lasted %0d, expected %0d", pr.name, pr.run,
              pr.want_next));
        $display("tb_tod: cycle %0d %s width change mid-pulse: %0d then %0d cycles", cycle,
                 pr.name, pr.want, pr.run);
        pr.stage = 0;
        pr.change_at = 0;
        pr.done++;
      end
      pr.run = 0;
    end
  endtask

  // Take the new width when the armed high cycle comes
  function automatic bit probe_fire(inout probe_t pr, input bit level);
    if (!level || pr.stage != 0 || pr.change_at == 0 || pr.run != pr.change_at) return 0;
    pr.want = pr.rise_width;
    pr.want_next = pr.new_width;
    pr.stage = 1;
    return 1;
  endfunction

  // ------------------------------------------------------------------
  // Stimulus state

  int trim_gap;
  int slew_gap;
  int align_gap;
  int phase;
  longint next_step;
  logic signed [127:0] step_amount;
  longint next_pstep;
  logic [63:0] pstep_amount;

  task automatic idle_inputs();
    slew_valid  = 0;
    align_valid = 0;
    trim_valid  = 0;
    step_valid  = 0;
    pstep_valid = 0;
  endtask

  // Commit a pending step, with or without a step in the same commit
  task automatic request_pstep(input logic [63:0] amount);
    pstep_valid = 1;
    pstep_add   = amount;
  endtask

  // Set up a step by a signed amount in 2^-48 ns, in the register format
  task automatic request_step(input logic signed [127:0] amount);
    logic signed [127:0] s;
    logic signed [127:0] sub;
    s   = amount / SEC_UNIT;
    sub = amount % SEC_UNIT;
    if (sub < 0) begin
      sub = sub + SEC_UNIT;
      s   = s - 1;
    end
    step_valid = 1;
    step_sec = 48'(s);
    step_ns = 30'(sub / NS_UNIT);
    step_frac = 16'((sub % NS_UNIT) >> 32);
  endtask

  function automatic logic signed [127:0] step_value();
    return {{80{step_sec[47]}}, step_sec} * SEC_UNIT + 128'(step_ns) * NS_UNIT +
        (128'(step_frac) <<< 32);
  endfunction

  // ------------------------------------------------------------------
  // Per-cycle check, stimulus and model update at the falling edge

  initial begin
    logic signed [127:0] tod_now;
    logic signed [127:0] tod_hist;
    logic signed [127:0] inc;
    logic signed [127:0] cap;
    logic signed [63:0] share;
    logic signed [63:0] pshare;
    logic signed [127:0] total;
    logic signed [127:0] pcap;
    logic signed [127:0] drift;
    logic [31:0] lim_max;
    logic [47:0] pexp;
    logic [47:0] hexp;
    logic [47:0] xs;
    logic [29:0] xn;
    logic [37:0] sub38;
    logic [63:0] res64;
    logic [47:0] f48;
    real cyc;
    real res_real;
    bit jump;
    bit reached;
    bit load;
    bit advance;
    bit en;
    int k;

    cfg_slew_max = 32'h0001_0000;
    cfg_gen = 8'd0;
    cfg_pps_width = 24'd20;
    cfg_per_en = 0;
    cfg_per_start_sec = 0;
    cfg_per_start_ns = 0;
    cfg_per_period = 30'd1000;
    cfg_per_width = 16'd5;
    slew_add = 0;
    align_move = 0;
    trim = 0;
    step_sec = 0;
    step_ns = 0;
    step_frac = 0;
    pstep_add = 0;
    idle_inputs();

    for (k = 0; k < HBUF; k++) begin
      lead_hist[k] = 0;
      gen_hist[k] = 0;
      jump_hist[k] = 0;
      share_hist[k] = 0;
      move_sched[k] = 0;
      step_sched[k] = 0;
      step_sched_v[k] = 0;
      trim_sched[k] = 0;
      trim_sched_v[k] = 0;
      pend_hist[k] = 0;
      pshare_hist[k] = 0;
      pstep_exp_hist[k] = 0;
      inc_free_hist[k] = 0;
      slew_max_hist[k] = 32'h0001_0000;
    end
    for (k = 0; k < EPOCH; k++) begin
      share_win[k] = 0;
      share_win_max[k] = 32'h0001_0000;
    end
    share_win_sum = 0;
    pend = 0;
    pend_dut_prev = 0;
    pshare_dut_prev = 0;
    pend_cmd_prev = 0;
    pend_windows = 0;
    tod_la_prev = 0;
    tod_la_pstep_prev = 0;
    drain_at_cap = 0;
    loop_limited_up = 0;
    loop_limited_down = 0;
    cap_short = 0;
    both_commands = 0;
    export_saturated = 0;
    rollover_drains = 0;
    export_checks = 0;
    lead = 0;
    trim_active = 0;
    rem = 0;
    rem_dut_prev = 0;
    rem_cmd_prev = 0;
    slew_windows = 0;
    pps_due = 48'd1;
    per_due_sec = 0;
    per_due_ns = 0;
    per_armed = 0;
    per_next_ok = 0;
    per_en_prev = 0;
    per_en_seen = 0;
    pps_left = 0;
    per_left = 0;
    pps_fires = 0;
    per_fires = 0;
    per_en_q = 0;
    per_start_sec_q = 0;
    per_start_ns_q = 0;
    per_period_q = 30'd1000;
    trim_gap = 300;
    slew_gap = 500;
    align_gap = 700;
    phase = 0;
    next_step = -1;
    next_pstep = -1;

    $display("tb_tod: reset");
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 0;
    $display("tb_tod: start, DDMTD_LOG2N %0d", LOG2N);

    forever begin
      // ---------------- checks of cycle `cycle`
      tod_now = hist_at(cycle - 12);
      tod_hist = hist_at(cycle - 28);
      f48 = t_frac(tod_now);

      check(tod_la == t_stamp(lead), $sformatf("tod_la %h expected %h", tod_la, t_stamp(lead)));
      check(tod_la_gen == ((cycle >= LAT_GEN) ? gen_hist[(cycle-LAT_GEN)%HBUF] : 8'd0), $sformatf(
            "tod_la_gen %0d", tod_la_gen));
      check({tod_sec, tod_ns, tod_frac} == {t_sec(tod_now), t_ns(tod_now), f48[47:16]}, $sformatf(
            "tod %0d.%09d+%h expected %0d.%09d+%h",
            tod_sec,
            tod_ns,
            tod_frac,
            t_sec(
                tod_now
            ),
            t_ns(
                tod_now
            ),
            f48[47:16]
            ));
      check(hist_tod == t_stamp(tod_hist), $sformatf(
            "hist_tod %h expected %h", hist_tod, t_stamp(tod_hist)));
      check(hist_gen == ((cycle >= 28 + LAT_GEN) ? gen_hist[(cycle-28-LAT_GEN)%HBUF] : 8'd0),
            $sformatf("hist_gen %0d", hist_gen));
      check(slew_rem == rem, $sformatf("slew_rem %0d expected %0d", $signed(slew_rem), rem));

      // Pending step and the exports that go with the leading and history values
      pend_hist[cycle%HBUF] = pend;
      pexp = pstep_expect(cycle);
      pstep_exp_hist[cycle%HBUF] = pexp;
      check(pstep_rem == pend, $sformatf("pstep_rem %0d expected %0d", $signed(pstep_rem), pend));
      check(tod_la_pstep == pexp, $sformatf(
            "tod_la_pstep %0d expected %0d", $signed(tod_la_pstep), $signed(pexp)));
      hexp = (cycle >= 28) ? pstep_exp_hist[(cycle-28)%HBUF] : 48'd0;
      check(hist_pstep == hexp, $sformatf(
            "hist_pstep %0d expected %0d", $signed(hist_pstep), $signed(hexp)));
      if (pexp == 48'h7FFF_FFFF_FFFF || pexp == 48'h8000_0000_0000) export_saturated++;

      // The lookahead plus its pending step moves by the increment without the
      // pending share, to the two flooring errors, within one generation
      if (cycle > 40 && gen_hist[(cycle-LAT_GEN)%HBUF] == gen_hist[(cycle-LAT_GEN-1)%HBUF] &&
          pexp != 48'h7FFF_FFFF_FFFF && pexp != 48'h8000_0000_0000 &&
          tod_la_pstep_prev != 48'h7FFF_FFFF_FFFF && tod_la_pstep_prev != 48'h8000_0000_0000) begin
        drift = stamp_units(tod_la) - stamp_units(tod_la_prev);
        if (drift > (TOD_WRAP >>> 33)) drift = drift - (TOD_WRAP >>> 32);
        if (drift < -(TOD_WRAP >>> 33)) drift = drift + (TOD_WRAP >>> 32);
        drift = ((drift + sext48(tod_la_pstep) - sext48(tod_la_pstep_prev)) <<< 32) -
            inc_free_hist[cycle%HBUF];
        check(drift < (128'sd2 <<< 32) && drift > -(128'sd2 <<< 32), $sformatf(
              "lookahead with its pending step moved %0d off the free increment", drift));
        export_checks++;
      end
      tod_la_prev = tod_la;
      tod_la_pstep_prev = tod_la_pstep;

      // Residue exactly, and against a real-valued computation
      sub38 = 38'(({34'd0, t_ns(tod_now)} << 32) + {32'd0, f48[47:16]});
      res64 = {26'd0, sub38} * 64'd25;
      check(tod_res == res64[37:6], $sformatf("tod_res %h expected %h", tod_res, res64[37:6]));
      cyc = (real'(t_ns(tod_now)) + real'(f48[47:16]) / 4294967296.0) / 2.56;
      cyc = cyc - $floor(cyc);
      if (cyc >= 0.5) cyc = cyc - 1.0;
      res_real = real'($signed(tod_res)) / 4294967296.0;
      check(
          (res_real - cyc < 1e-6) && (cyc - res_real < 1e-6) ||
                (res_real - cyc > 0.999999) || (cyc - res_real > 0.999999),
          $sformatf("tod_res %f real %f", res_real, cyc));

      // Slew bound from the DUT's own remainders over every epoch-long window.
      // The loop share of this cycle and the pending share of the cycle
      // before join the same leading value.
      if (cycle > 0 && !rem_cmd_prev) share = rem_dut_prev - $signed(slew_rem);
      else share = 0;
      total = sext64(share) + (sext64(pshare_dut_prev) <<< 16);
      if (cycle > 0 && !pend_cmd_prev) pshare_dut_prev = pend_dut_prev - $signed(pstep_rem);
      else pshare_dut_prev = 0;
      lim_max = slew_max_at(cycle - 1);
      if (slew_max_at(cycle - 2) > lim_max) lim_max = slew_max_at(cycle - 2);
      cap = 128'(lim_max) <<< (32 - LOG2N);
      check(total <= cap && total >= -cap, $sformatf(
            "slew of %0d in one cycle exceeds %0d", total, cap));
      share_win_sum = share_win_sum - sext64(share_win[cycle%EPOCH]) + total;
      share_win[cycle%EPOCH] = 64'(total);
      share_win_max[cycle%EPOCH] = lim_max;
      cap = 128'(cfg_slew_max) <<< 32;
      if (share_win_sum > cap || share_win_sum < -cap) begin
        // Across a change of SLEW_MAX the largest limit in the window applies
        for (k = 0; k < EPOCH; k++) if (share_win_max[k] > lim_max) lim_max = share_win_max[k];
        cap = 128'(lim_max) <<< 32;
        check(share_win_sum <= cap && share_win_sum >= -cap, $sformatf(
              "slew of %0d in one epoch exceeds %0d", share_win_sum, cap));
      end
      if (share_win_sum > cap - (cap >>> LOG2N) || share_win_sum < (cap >>> LOG2N) - cap) begin
        slew_windows++;
        if (pend != 0) pend_windows++;
      end
      rem_dut_prev  = slew_rem;
      pend_dut_prev = pstep_rem;

      // PPS and periodic output for TOD(cycle)
      half_ahead(tod_now, xs, xn);
      jump = (cycle >= 12) ? jump_hist[(cycle-12)%HBUF] : 0;
      if (jump) begin
        pps_due = xs + 1;
      end else if (!sec_behind(xs, pps_due)) begin
        pps_due  = pps_due + 1;
        pps_left = int'(cfg_pps_width);
        pps_fires++;
        $display("tb_tod: cycle %0d PPS at TOD %0d.%09d", cycle, t_sec(tod_now), t_ns(tod_now));
      end
      en = per_en_q;
      load = en && !per_en_prev;
      reached = (xs == per_due_sec) ? (xn >= per_due_ns) : !sec_behind(xs, per_due_sec);
      advance = en && !load && !jump && reached && per_next_ok;
      if (advance && per_armed) begin
        per_left = int'(cfg_per_width);
        per_fires++;
      end
      if (!en || load || jump) per_armed = 0;
      else if (!reached) per_armed = 1;
      per_next_ok = !load && !advance;
      if (load) begin
        per_due_sec = per_start_sec_q;
        per_due_ns  = per_start_ns_q;
      end else if (advance) begin
        if (32'(per_due_ns) + 32'(per_period_q) >= 32'd1000000000) begin
          per_due_ns  = 30'(32'(per_due_ns) + 32'(per_period_q) - 32'd1000000000);
          per_due_sec = per_due_sec + 1;
        end else begin
          per_due_ns = per_due_ns + per_period_q;
        end
      end
      per_en_prev = en;
      check(pps == (pps_left > 0), $sformatf("pps %0d expected %0d", pps, pps_left > 0));
      check(per_out == (per_left > 0), $sformatf("per_out %0d expected %0d", per_out, per_left > 0
            ));
      if (pps_left > 0) pps_left--;
      if (per_left > 0) per_left--;
      probe_observe(pps_probe, pps, int'(cfg_pps_width));
      probe_observe(per_probe, per_out, int'(cfg_per_width));

      if (failed > 20) $fatal(1, "tb_tod: too many failures");

      // ---------------- stimulus for this cycle
      idle_inputs();
      per_en_q = cfg_per_en;
      per_start_sec_q = cfg_per_start_sec;
      per_start_ns_q = cfg_per_start_ns;
      per_period_q = cfg_per_period;

      if (phase >= 1) begin
        if (--trim_gap == 0) begin
          trim_gap   = 200 + $urandom_range(0, 400);
          trim_valid = 1;
          case ($urandom_range(
              0, 3
          ))
            0: trim = 40'h7F_FFFF_FFFF;
            1: trim = 40'h80_0000_0000;
            default: trim = 40'($signed($urandom_range(0, 32'hFFFF_FFFF)) <<< $urandom_range(0, 8));
          endcase
        end
        if (--slew_gap == 0) begin
          slew_gap   = 300 + $urandom_range(0, 1500);
          slew_valid = 1;
          case ($urandom_range(
              0, 5
          ))
            0: slew_add = 64'h7FFF_FFFF_FFFF_FFFF;
            1: slew_add = 64'h8000_0000_0000_0000;
            2: slew_add = -(64'($urandom_range(1, 32'hFFFF)) << 32);
            default: slew_add = {{32{1'b0}}, $urandom()} << $urandom_range(0, 30);
          endcase
          if ($urandom_range(0, 1)) slew_add = -slew_add;
        end
        if (--align_gap == 0) begin
          align_gap   = 100 + $urandom_range(0, 900);
          align_valid = 1;
          case ($urandom_range(
              0, 4
          ))
            0: align_move = 32'h8000_0000;
            1: align_move = 32'h7FFF_FFFF;
            default: align_move = $urandom() >>> $urandom_range(0, 8);
          endcase
        end
      end

      // Scenario schedule
      case (cycle)
        100: begin
          $display("tb_tod: step to just before 1 s");
          next_step   = 101;
          step_amount = SEC_UNIT - 128'sd1000 * NS_UNIT - lead - 128'sd7 * PERIOD;
        end
        2000: begin
          $display("tb_tod: trims, slews and alignment moves");
          phase = 1;
        end
        3000: begin
          $display("tb_tod: pending step of 3 ns, SLEW_MAX lowered and raised while it drains");
          next_pstep   = 3000;
          pstep_amount = 64'd3 << 32;
        end
        4000: cfg_slew_max = 32'h0000_0100;
        9000: cfg_slew_max = 32'hFFFF_FFFF;
        10000: begin
          $display("tb_tod: pending step of -100 us, kept across the next step");
          next_pstep   = 10000;
          pstep_amount = -(64'd100000 << 32);
        end
        11000: begin
          $display("tb_tod: step to 5 s, cancelling the pending step in the same commit");
          next_step   = 11001;
          step_amount = 128'sd5 * SEC_UNIT - lead - 128'sd6 * PERIOD;
          next_pstep  = 11001;
          cancel_pend = 1;
        end
        12000: begin
          $display("tb_tod: step back across a second boundary");
          next_step = 12001;
          step_amount = -(lead % SEC_UNIT) - 128'sd300 * NS_UNIT + 128'sd123;
          next_pstep = 12001;
          pstep_amount = 64'd7 << 32;
        end
        14000: cfg_slew_max = 32'h0000_3000;
        16000: begin
          $display("tb_tod: step forward by many seconds to just before a boundary");
          next_step = 16001;
          step_amount = 128'sd1234567 * SEC_UNIT + (SEC_UNIT - (lead % SEC_UNIT)) -
              128'sd500 * NS_UNIT;
          $display("tb_tod: with a pending step of -0.2 ns that drains across the second");
          next_pstep   = 16001;
          pstep_amount = -64'd858993459;
        end
        20000: begin
          $display("tb_tod: pending steps that saturate high");
          next_pstep   = 20000;
          pstep_amount = 64'h7FFF_FFFF_FFFF_FFFF;
        end
        20500: begin
          next_pstep   = 20500;
          pstep_amount = 64'h4000_0000_0000_0000;
        end
        32000: begin
          $display("tb_tod: pending steps that saturate low");
          next_pstep   = 32000;
          pstep_amount = 64'h8000_0000_0000_0000;
        end
        32500: begin
          next_pstep   = 32500;
          pstep_amount = 64'hC000_0000_0000_0000;
        end
        33000: begin
          $display("tb_tod: pending step that saturates low with negative shares in flight");
          next_pstep   = 33000;
          pstep_amount = 64'h8000_0000_0000_0000;
        end
        40000: begin
          $display("tb_tod: pending step of 0.3 ns");
          next_pstep   = 40000;
          pstep_amount = 64'd1288490189;
        end
        18000: begin
          $display("tb_tod: periodic output with its start in the past");
          cfg_per_start_sec = t_sec(lead);
          cfg_per_start_ns = 30'd0;
          cfg_per_period = 30'd9999;
          cfg_per_width = 16'd7;
          cfg_per_en = 1;
        end
        30000: begin
          $display("tb_tod: step forward over periodic due times");
          next_step   = 30001;
          step_amount = 128'sd55555 * NS_UNIT + 128'sd77;
        end
        36000: begin
          $display("tb_tod: step back by 2 s through zero");
          next_step   = 36001;
          step_amount = -(lead + 128'sd2 * SEC_UNIT);
        end
        38000: begin
          cfg_per_en = 0;
          cfg_pps_width = 24'd3;
        end
        39000: begin
          $display("tb_tod: periodic output with its start ahead");
          cfg_per_start_sec = t_sec(hist_at(cycle - 12));
          cfg_per_start_ns  = 30'(t_ns(hist_at(cycle - 12)) + 30'd2000);
          if (t_ns(hist_at(cycle - 12)) > 30'd999000000) cfg_per_start_ns = 30'd0;
          cfg_per_period = 30'd2560;
          cfg_per_width = 16'd1;
          cfg_per_en = 1;
        end
        44000: begin
          $display("tb_tod: step to just before a second with the slew running");
          next_step   = 44001;
          step_amount = SEC_UNIT - (lead % SEC_UNIT) - 128'sd200 * NS_UNIT;
        end
        46000: begin
          $display("tb_tod: step back by 1 ns, whose ns field with the increment passes one second");
          next_step   = 46001;
          step_amount = -NS_UNIT;
        end
        default: ;
      endcase
      // Change the widths while a pulse is high
      if (cycle == 200) probe_arm(pps_probe, 5, 2);
      if (cycle == 12000) probe_arm(pps_probe, 1, 30);
      if (cycle == 18100) probe_arm(per_probe, 3, 12);
      if (cycle == 39100) probe_arm(per_probe, 1, 4);
      if (probe_fire(pps_probe, pps)) cfg_pps_width = 24'(pps_probe.new_width);
      if (probe_fire(per_probe, per_out)) cfg_per_width = 16'(per_probe.new_width);

      // Raise the generation one cycle ahead of its step, as the commit does
      if ((cycle == next_step || cycle == next_pstep) && !gen_ahead) begin
        if (cycle == next_step) next_step++;
        if (cycle == next_pstep) next_pstep++;
        cfg_gen   = cfg_gen + 1;
        gen_ahead = 1;
      end else begin
        if (cycle == next_step) request_step(step_amount);
        if (cycle == next_pstep) request_pstep(cancel_pend ? -pend : pstep_amount);
        if (cycle == next_pstep) cancel_pend = 0;
        if (cycle == next_step || cycle == next_pstep) gen_ahead = 0;
        if (!gen_ahead && (cycle + 1 == next_step || cycle + 1 == next_pstep)) begin
          cfg_gen   = cfg_gen + 1;
          gen_ahead = 1;
        end
      end

      // ---------------- model update to the next cycle
      if (trim_valid) begin
        trim_sched[(cycle+LAT_TRIM)%HBUF]   = {{88{trim[39]}}, trim};
        trim_sched_v[(cycle+LAT_TRIM)%HBUF] = 1;
      end
      if (align_valid) move_sched[(cycle+LAT_MOVE)%HBUF] = move_of(align_move);
      if (step_valid) begin
        step_sched[(cycle+LAT_STEP)%HBUF]   = step_value();
        step_sched_v[(cycle+LAT_STEP)%HBUF] = 1;
      end
      gen_hist[cycle%HBUF] = cfg_gen;

      // Loop share for the next cycle, limited by the pending share of this one
      slew_max_hist[cycle%HBUF] = cfg_slew_max;
      cap = (128'(cfg_slew_max) <<< (32 - LOG2N)) - (abs128(sext64(pshare_at(cycle))) <<< 16);
      if (cap < 0) begin
        cap = 0;
        cap_short++;
      end
      if (step_valid) begin
        rem = 0;
        share_hist[(cycle+1)%HBUF] = 0;
      end else if (slew_valid) begin
        tod_now = sext64(rem) + sext64(slew_add);
        if (tod_now > 128'sh7FFF_FFFF_FFFF_FFFF) rem = 64'sh7FFF_FFFF_FFFF_FFFF;
        else if (tod_now < -(128'sd1 <<< 63)) rem = 64'sh8000_0000_0000_0000;
        else rem = 64'(tod_now);
        share_hist[(cycle+1)%HBUF] = 0;
      end else begin
        if (sext64(rem) > cap) share = 64'(cap);
        else if (sext64(rem) < -cap) share = 64'(-cap);
        else share = rem;
        rem = rem - share;
        share_hist[(cycle+1)%HBUF] = share;
        if (share != 0 && pshare_at(cycle) != 0) begin
          if (sext64(share) == cap) loop_limited_up++;
          if (sext64(share) == -cap) loop_limited_down++;
        end
      end
      rem_cmd_prev = slew_valid || step_valid;

      // Pending share for the next cycle
      pcap = pend_cap_of(cfg_slew_max);
      if (step_valid && !pstep_valid) begin
        pshare_hist[(cycle+1)%HBUF] = 0;
      end else if (pstep_valid) begin
        if (step_valid) both_commands++;
        tod_now = sext64(pend) + sext64(pstep_add);
        if (tod_now > 128'sh7FFF_FFFF_FFFF_FFFF) pend = 64'sh7FFF_FFFF_FFFF_FFFF;
        else if (tod_now < -(128'sd1 <<< 63)) pend = 64'sh8000_0000_0000_0000;
        else pend = 64'(tod_now);
        pshare_hist[(cycle+1)%HBUF] = 0;
      end else begin
        if (sext64(pend) > pcap) pshare = 64'(pcap);
        else if (sext64(pend) < -pcap) pshare = 64'(-pcap);
        else pshare = pend;
        if (abs128(sext64(pshare)) == pcap) drain_at_cap++;
        pend = pend - pshare;
        pshare_hist[(cycle+1)%HBUF] = pshare;
      end
      pend_cmd_prev = step_valid || pstep_valid;

      // Leading TOD of the next cycle
      cycle++;
      lead_hist[(cycle-1)%HBUF] = lead;
      if (trim_sched_v[cycle%HBUF]) trim_active = trim_sched[cycle%HBUF];
      trim_sched_v[cycle%HBUF]  = 0;
      inc_free_hist[cycle%HBUF] = 0;
      if (cycle >= START) begin
        inc = PERIOD + trim_active + move_sched[cycle%HBUF];
        if (cycle - LAT_SHARE >= 0) inc = inc + sext64(share_hist[(cycle-LAT_SHARE)%HBUF]);
        if (step_sched_v[cycle%HBUF]) inc = inc + step_sched[cycle%HBUF];
        inc_free_hist[cycle%HBUF] = inc;
        inc = inc + (sext64(pshare_at(cycle - LAT_PSHARE)) <<< 16);
        if (pend != 0 && t_sec(wrap_tod(lead + inc)) != t_sec(lead)) rollover_drains++;
        lead = wrap_tod(lead + inc);
      end
      jump_hist[cycle%HBUF] = step_sched_v[cycle%HBUF];
      move_sched[cycle%HBUF] = 0;
      step_sched_v[cycle%HBUF] = 0;
      lead_hist[cycle%HBUF] = lead;

      if (cycle % 5000 == 0) begin
        $display("tb_tod: cycle %0d TOD %0d.%09d, %0d passed, %0d failed, PPS %0d, periodic %0d",
                 cycle, tod_sec, tod_ns, passed, failed, pps_fires, per_fires);
      end
      if (cycle == 48000) break;
      @(negedge clk);
    end

    // Coverage of the scenario
    check(pps_fires >= 4, $sformatf("PPS fired %0d times", pps_fires));
    check(pps_probe.done == 2 && per_probe.done == 2, $sformatf(
          "width changes judged on %0d PPS and %0d periodic pulses, expected 2 each",
          pps_probe.done, per_probe.done));
    check(per_fires >= 8, $sformatf("periodic output fired %0d times", per_fires));
    check(slew_windows > 0, "no epoch came within one share of the slew bound");
    check(pend_windows > 0, "no epoch at the slew bound while a pending step drained");
    check(drain_at_cap > 1000, $sformatf("pending step drained at Cp in %0d cycles", drain_at_cap));
    check(loop_limited_up > 100 && loop_limited_down > 100, $sformatf(
          "loop share limited in %0d cycles up and %0d down", loop_limited_up, loop_limited_down));
    check(cap_short > 0, "no cycle with the pending share above a lowered SLEW_MAX");
    check(both_commands > 0, "no step and pending step in one commit");
    check(export_saturated > 0, "no saturated pending step export");
    check(rollover_drains > 0, "no seconds rollover while a pending step drained");
    check(export_checks > 40000, $sformatf(
          "pending step exports checked in %0d cycles", export_checks));
    $display("tb_tod: PPS %0d, periodic %0d, epochs at the slew bound %0d (%0d while draining)",
             pps_fires, per_fires, slew_windows, pend_windows);
    $display("tb_tod: drained at Cp %0d, loop limited %0d up and %0d down, %0d below zero",
             drain_at_cap, loop_limited_up, loop_limited_down, cap_short);
    $display("tb_tod: step with pending step %0d, saturated exports %0d, rollovers in a drain %0d",
             both_commands, export_saturated, rollover_drains);
    $display("tb_tod: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_tod: failures");
    $finish;
  end

endmodule
