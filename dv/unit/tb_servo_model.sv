// Servo model directed cases

`include "mto_defs.vh"

module tb_servo_model;
  import mto_model_pkg::*;

  localparam logic [31:0] SP = 32'h0001_0000;

  int passed = 0;
  int failed = 0;

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("tb_servo_model: FAIL %s", what);
    end
  endtask

  // Loop gains 1/16 and 1/256, alignment 1/4 up to 100, no limits, lock never judged inside
  function automatic servo_cfg_t base_cfg();
    servo_cfg_t c;
    c = '{default: 0};
    c.servo_en = 1;
    c.align_en = 1;
    c.fll_gain = mk_gain(1, 0);
    c.freq_kp = mk_gain(1, 4);
    c.freq_ki = mk_gain(1, 8);
    c.align_gain = mk_gain(1, 2);
    c.align_max = 100;
    c.ffw_max = 32'h7FFF_FFFF;
    c.ffw_dmax = 32'hFFFF_FFFF;
    c.trim_max = 32'h7FFF_FFFF;
    c.lock_ph_thr = 0;
    c.unlock_ph_thr = 32'hFFFF_FFFF;
    c.lock_cnt = 8;
    c.align_thr = 0;
    c.unalign_thr = 32'hFFFF_FFFF;
    return c;
  endfunction

  // Every port usable at phase ph, reference port 0, residue r
  function automatic servo_in_t make_in(logic [31:0] ph, logic signed [31:0] r);
    servo_in_t in;
    in = '{default: 0};
    foreach (in.port[p]) begin
      in.port[p].ph = ph;
      in.port[p].ph_ok = 1;
      in.port[p].link = 1;
      in.port[p].in_range = 1;
      in.port[p].ph_sample = 1;
    end
    in.res = r;
    return in;
  endfunction

  // Model in PLL after an update at the present gain
  function automatic servo_model make_pll(int n, longint ffw, longint i_f, servo_cfg_t c);
    servo_model m;
    m = new(n);
    m.state = ST_PLL;
    m.ffw = 40'(ffw);
    m.i_f = i_f;
    m.sp = SP;
    m.kp_p = c.freq_kp;
    return m;
  endfunction

  task automatic expect_pll(string name, servo_model m, servo_out_t o, longint ffw, longint i_f,
                            logic [31:0] sp, int a, longint f, longint ffw_avg);
    string got;
    got = $sformatf("ffw %0d I_f %0d sp 0x%08x f %0d ffw_avg %0d align_valid %0b move %0d",
                    o.ffw, m.i_f, m.sp, m.align_ffw, m.ffw_avg, o.align_valid, o.align_move);
    check(m.did_pll && o.ffw == 40'(ffw) && m.i_f == i_f && m.sp == sp && m.align_ffw == f &&
          m.ffw_avg == 40'(ffw_avg) && o.align_valid == (a != 0) &&
          (a == 0 || o.align_move == a), $sformatf(
          "%s: %s, expected ffw %0d I_f %0d sp 0x%08x a %0d f %0d ffw_avg %0d",
          name, got, ffw, i_f, sp, a, f, ffw_avg));
    $display("tb_servo_model: %s: %s", name, got);
  endtask

  // Phase-locked updates with e = 4096, so p_f = 256 and k_f = 16
  task automatic t_pll();
    servo_model m;
    servo_cfg_t c;
    servo_out_t o;

    // Add f = 100 x 2^6 ahead of the limits and leave it out of the average
    c = base_cfg();
    m = make_pll(10, 0, 1000, c);
    o = m.step(make_in(SP - 4096, 1024), c);
    expect_pll("N = 10, a = 100", m, o, 7672, 1016, SP + 100, 100, 6400, 1272);

    // Take a negative move from a negative residue
    m = make_pll(10, 0, 1000, c);
    o = m.step(make_in(SP - 4096, -1024), c);
    expect_pll("N = 10, a = -100", m, o, -5128, 1016, SP - 100, -100, -6400, 1272);

    // Scale f by 2^(16-N)
    m = make_pll(16, 0, 1000, c);
    o = m.step(make_in(SP - 4096, 1024), c);
    expect_pll("N = 16, a = 100", m, o, 1372, 1016, SP + 100, 100, 100, 1272);

    // Add nothing with the alignment off
    c.align_en = 0;
    m = make_pll(10, 0, 1000, c);
    o = m.step(make_in(SP - 4096, 1024), c);
    expect_pll("align_en clear", m, o, 1272, 1016, SP, 0, 0, 1272);

    // Hold I_f when f pushes the sum past the rate limit
    c = base_cfg();
    c.ffw_dmax = 2000;
    m = make_pll(10, 1000, 1000, c);
    o = m.step(make_in(SP - 4096, 1024), c);
    expect_pll("FFW_DMAX 2000", m, o, 3000, 1000, SP + 100, 100, 6400, -3400);

    // Clamp the average to the range after removing f
    c = base_cfg();
    c.ffw_max = 10;
    m = make_pll(10, 1000, 1000, c);
    o = m.step(make_in(SP - 4096, 1024), c);
    expect_pll("FFW_MAX 10", m, o, 2560, 1000, SP + 100, 100, 6400, -2560);

    // Move the average by a sixteenth of ffw - f when locked
    c = base_cfg();
    c.lock_ph_thr = 32'h0001_0000;
    c.lock_cnt = 1;
    m = make_pll(10, 0, 1000, c);
    m.ffw_avg = 100;
    o = m.step(make_in(SP - 4096, 1024), c);
    check(m.locked, "locked on the first update inside");
    expect_pll("locked average", m, o, 7672, 1016, SP + 100, 100, 6400, 173);

    // Keep a 20 ppm FFW in the average, 5629499534 - 6400
    c = base_cfg();
    m = make_pll(10, 64'd5629499000, 64'd5629499534 - 256 - 16 - 6400, c);
    o = m.step(make_in(SP - 4096, 1024), c);
    expect_pll("20 ppm", m, o, 64'd5629499534, 64'd5629499534 - 256 - 6400, SP + 100, 100, 6400,
               64'd5629499534 - 6400);

    // Saturate p_f + f before adding i_try
    c = base_cfg();
    c.freq_kp = mk_gain(65535, -32);
    c.freq_ki = mk_gain(0, 0);
    m = make_pll(10, 0, -(64'sh7FFF_FFFF_FFFF_FFFF - 999), c);
    o = m.step(make_in(SP - (32'd1 << 30), 1024), c);
    expect_pll("nested sat64", m, o, 999, -(64'sh7FFF_FFFF_FFFF_FFFF - 999), SP + 100, 100,
               6400, -5401);
  endtask

  // The FFW returns to the loop value through FFW_DMAX once the alignment stops
  task automatic t_stop();
    servo_model m;
    servo_cfg_t c;
    servo_out_t o;
    c = base_cfg();
    m = make_pll(10, 0, 1000, c);
    o = m.step(make_in(SP - 4096, 1024), c);
    expect_pll("moving", m, o, 7672, 1016, SP + 100, 100, 6400, 1272);
    c.align_en = 0;
    c.ffw_dmax = 2000;
    o = m.step(make_in(SP + 100 - 4096, 1024), c);
    expect_pll("stopped, rate limited", m, o, 5672, 1032, SP + 100, 0, 0, 5672);
    check(m.hit_ffw_dmax && !m.held_i_f, "rate limit reached and I_f integrates");
  endtask

  // A FREQ_KP commit moves the FFW by k_f and the change of f
  task automatic t_kp_change();
    servo_model m;
    servo_cfg_t c;
    servo_out_t o;
    c = base_cfg();
    m = make_pll(10, 0, 1000, c);
    o = m.step(make_in(SP - 4096, 1024), c);
    expect_pll("before the commit", m, o, 7672, 1016, SP + 100, 100, 6400, 1272);
    c.freq_kp = mk_gain(1, 3);
    o = m.step(make_in(SP + 100 - 4096, 200), c);
    check(m.moved_i_f, "proportional difference moved");
    check(o.ffw == 4488 && m.i_f == 776 && m.align_ffw == 3200 && o.align_move == 50, $sformatf(
          "commit epoch: ffw %0d I_f %0d f %0d, expected 7672 + 16 - 3200 = 4488, 776 and 3200",
          o.ffw, m.i_f, m.align_ffw));
  endtask

  // Updates other than phase-locked ones carry no f
  task automatic t_other();
    servo_model m;
    servo_cfg_t c;
    servo_in_t in;
    servo_out_t o;
    c = base_cfg();

    // Enter holdover towards the average, without f
    m = make_pll(10, 7672, 1016, c);
    m.ffw_avg = 1272;
    in = make_in(SP - 4096, 1024);
    in.port[0].link = 0;
    o = m.step(in, c);
    check(m.did_hold_enter && o.ffw == 1272 && m.align_ffw == 0 && !o.align_valid && m.sp == SP,
          $sformatf("holdover entry: ffw %0d f %0d sp 0x%08x", o.ffw, m.align_ffw, m.sp));

    // Hand over from FLL, without f
    m = new(10);
    m.state = ST_FLL;
    m.ffw = 5000;
    in = make_in(SP, 1024);
    in.port[0].fdet_new = 1;
    in.port[0].fdet = 10;
    o = m.step(in, c);
    check(m.did_handover && o.ffw == 5000 && m.align_ffw == 0 && !o.align_valid && m.sp == SP,
          $sformatf("handover: ffw %0d f %0d sp 0x%08x", o.ffw, m.align_ffw, m.sp));

    // Frequency-locked update, without f
    m = new(10);
    m.state = ST_FLL;
    m.ffw = 5000;
    in.port[0].ph_ok = 0;
    in.port[0].fdet = 32'h0100_0000;
    o = m.step(in, c);
    check(m.did_fll && o.ffw == 5000 + 32'h0100_0000 && m.align_ffw == 0 && !o.align_valid,
          $sformatf("FLL update: ffw %0d f %0d", o.ffw, m.align_ffw));

    // Frequency-locked update past 2^32, from 4222124544 by 5497558 x 128
    m = new(10);
    m.state = ST_FLL;
    m.ffw = 40'd4222124544;
    c.fll_gain = mk_gain(1, -7);
    in.port[0].fdet = 5497558;
    o = m.step(in, c);
    check(m.did_fll && o.ffw == 40'd4925811968, $sformatf(
          "FLL update past 2^32: ffw %0d, expected 4925811968", o.ffw));
    c = base_cfg();

    // Hold without ph_ok, without f
    m = make_pll(10, 7672, 1016, c);
    in = make_in(SP - 4096, 1024);
    in.port[0].ph_ok = 0;
    o = m.step(in, c);
    check(!m.did_pll && o.ffw == 7672 && m.align_ffw == 0 && !o.align_valid, $sformatf(
          "hold without ph_ok: ffw %0d f %0d", o.ffw, m.align_ffw));
  endtask

  // A switchover update adds a to the rebased sp and f to the FFW
  task automatic t_switchover();
    servo_model m;
    servo_cfg_t c;
    servo_in_t in;
    servo_out_t o;
    c = base_cfg();
    m = make_pll(10, 0, 1000, c);
    in = make_in(SP - 4096, 1024);
    in.port[1].ph = 32'h4000_0000;
    in.ref_new = 1;
    in.handover = 1;
    o = m.step(in, c);
    check(o.switchover && m.did_switchover, "switchover taken");
    expect_pll("switchover", m, o, 7672, 1016, 32'h4000_0000 + 4096 + 100, 100, 6400,
               1272);
  endtask

  initial begin
    $display("tb_servo_model: phase-locked updates");
    t_pll();
    $display("tb_servo_model: end of the alignment");
    t_stop();
    $display("tb_servo_model: FREQ_KP change");
    t_kp_change();
    $display("tb_servo_model: updates without the alignment");
    t_other();
    $display("tb_servo_model: switchover");
    t_switchover();
    $display("tb_servo_model: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_servo_model: %0d checks failed", failed);
    $finish;
  end
endmodule
