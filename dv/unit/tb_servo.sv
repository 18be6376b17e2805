// Servo unit testbench

`include "mto_defs.vh"

module tb_servo;
  import mto_model_pkg::*;

  localparam int P = 4;
  localparam int N = 10;
  localparam int EPOCH = 1 << N;
  localparam longint MAX_CYCLES = 5_000_000;

  logic clk = 0;
  logic rst = 1;

  // Active configuration
  logic cfg_servo_en;
  logic cfg_time_en;
  logic cfg_align_en;
  logic [2:0] cfg_ref_port;
  logic [`MTO_GAIN_W-1:0] cfg_fll_gain;
  logic [`MTO_GAIN_W-1:0] cfg_freq_kp;
  logic [`MTO_GAIN_W-1:0] cfg_freq_ki;
  logic [`MTO_GAIN_W-1:0] cfg_time_kp;
  logic [`MTO_GAIN_W-1:0] cfg_time_ki;
  logic [`MTO_GAIN_W-1:0] cfg_align_gain;
  logic [31:0] cfg_ffw_max;
  logic [31:0] cfg_ffw_dmax;
  logic [31:0] cfg_align_max;
  logic [31:0] cfg_trim_max;
  logic [31:0] cfg_lock_ph_thr;
  logic [31:0] cfg_unlock_ph_thr;
  logic [31:0] cfg_lock_ofs_thr;
  logic [31:0] cfg_unlock_ofs_thr;
  logic [7:0] cfg_lock_cnt;
  logic [31:0] cfg_align_thr;
  logic [31:0] cfg_unalign_thr;
  logic [15:0] cfg_exch_timeout;
  logic commit_applied;
  logic commit_handover;

  // Port and loop inputs
  logic [32*P-1:0] ph;
  logic [P-1:0] ph_ok;
  logic [P-1:0] ph_sample;
  logic [32*P-1:0] fdet;
  logic [P-1:0] fdet_valid;
  logic [P-1:0] in_range;
  logic [P-1:0] stopped;
  logic [P-1:0] link;
  logic [31:0] tod_res;
  logic ofs_valid;
  logic [63:0] ofs;
  logic m_ffw_ready;

  // Results
  wire epoch;
  wire slew_valid;
  wire [63:0] slew_add;
  wire align_valid;
  wire [31:0] align_move;
  wire trim_valid;
  wire [39:0] trim;
  wire exch_reseed;
  wire m_ffw_valid;
  wire [39:0] m_ffw_data;
  wire [2:0] sts_servo_state;
  wire sts_locked;
  wire sts_aligned;
  wire sts_ref_ok;
  wire [39:0] sts_ffw;
  wire [39:0] sts_trim;
  wire [31:0] sts_phase_err;
  wire [31:0] sts_residue;
  wire sts_switchover;

  mto_servo #(
      .NUM_PORTS  (P),
      .DDMTD_LOG2N(N)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .cfg_servo_en      (cfg_servo_en),
      .cfg_time_en       (cfg_time_en),
      .cfg_align_en      (cfg_align_en),
      .cfg_ref_port      (cfg_ref_port),
      .cfg_fll_gain      (cfg_fll_gain),
      .cfg_freq_kp       (cfg_freq_kp),
      .cfg_freq_ki       (cfg_freq_ki),
      .cfg_time_kp       (cfg_time_kp),
      .cfg_time_ki       (cfg_time_ki),
      .cfg_align_gain    (cfg_align_gain),
      .cfg_ffw_max       (cfg_ffw_max),
      .cfg_ffw_dmax      (cfg_ffw_dmax),
      .cfg_align_max     (cfg_align_max),
      .cfg_trim_max      (cfg_trim_max),
      .cfg_lock_ph_thr   (cfg_lock_ph_thr),
      .cfg_unlock_ph_thr (cfg_unlock_ph_thr),
      .cfg_lock_ofs_thr  (cfg_lock_ofs_thr),
      .cfg_unlock_ofs_thr(cfg_unlock_ofs_thr),
      .cfg_lock_cnt      (cfg_lock_cnt),
      .cfg_align_thr     (cfg_align_thr),
      .cfg_unalign_thr   (cfg_unalign_thr),
      .cfg_exch_timeout  (cfg_exch_timeout),
      .commit_applied    (commit_applied),
      .commit_handover   (commit_handover),
      .epoch             (epoch),
      .ph                (ph),
      .ph_ok             (ph_ok),
      .ph_sample         (ph_sample),
      .s_fdet            (fdet),
      .s_fdet_valid      (fdet_valid),
      .in_range          (in_range),
      .stopped           (stopped),
      .link              (link),
      .tod_res           (tod_res),
      .s_ofs_valid       (ofs_valid),
      .s_ofs             (ofs),
      .m_slew_valid      (slew_valid),
      .m_slew_add        (slew_add),
      .m_align_valid     (align_valid),
      .m_align_move      (align_move),
      .m_trim_valid      (trim_valid),
      .m_trim            (trim),
      .exch_reseed       (exch_reseed),
      .m_ffw_valid       (m_ffw_valid),
      .m_ffw_ready       (m_ffw_ready),
      .m_ffw_data        (m_ffw_data),
      .sts_servo_state   (sts_servo_state),
      .sts_locked        (sts_locked),
      .sts_aligned       (sts_aligned),
      .sts_ref_ok        (sts_ref_ok),
      .sts_ffw           (sts_ffw),
      .sts_trim          (sts_trim),
      .sts_phase_err     (sts_phase_err),
      .sts_residue       (sts_residue),
      .sts_switchover    (sts_switchover)
  );

  always #1 clk = ~clk;

  // Models
  servo_model model;
  ffw_port_model ffw_port;
  loop_float flt;

  int passed = 0;
  int failed = 0;
  int mismatches = 0;
  int epoch_errors = 0;
  longint cyc = 0;
  longint reset_end = 0;
  bit compare_on = 0;

  // Expected outputs of the current cycle
  servo_out_t exp_now;
  logic exp_ffw_valid;
  logic [39:0] exp_ffw_data;

  // Updates waiting for their result cycle
  typedef struct {
    longint     due;
    servo_out_t out;
  } pending_t;
  pending_t pending[$];

  // Inputs captured at the epoch
  servo_in_t captured;
  bit step_next = 0;
  logic [31:0] win_fdet[P];
  bit win_fdet_new[P];
  bit win_ph_sample[P];
  logic [63:0] win_ofs;
  bit win_ofs_new;
  int n_epochs = 0;

  // Plant: reference phase in 2^-48 cycles and frequency in 2^-48
  logic signed [63:0] plant_ph48;
  logic signed [63:0] plant_d48;
  logic signed [39:0] ffw_applied;
  bit plant_on = 0;
  logic [P-1:0] plant_ports = '0;
  logic [31:0] plant_skew[P];
  logic signed [31:0] plant_res;
  bit res_plant_on = 0;
  int fdet_period = 400;
  int fdet_timer = 0;
  real ofs_plant;
  bit ofs_plant_on = 0;
  int ofs_prob = 90;
  bit beat_on = 1;
  int beat_timer = 0;
  longint last_ph_sample = 0;
  int hold_entries = 0;
  int switchovers = 0;
  int pll_commits = 0;
  int restarts = 0;
  int hold_exits = 0;
  longint last_ofs = 0;

  // Records for the float comparison
  typedef struct {
    logic [31:0] ph;
    bit          pll;
    logic [39:0] ffw;
  } epoch_rec_t;
  epoch_rec_t epoch_log[$];

  function automatic servo_cfg_t model_cfg();
    servo_cfg_t c;
    c.servo_en = cfg_servo_en;
    c.time_en = cfg_time_en;
    c.align_en = cfg_align_en;
    c.fll_gain = cfg_fll_gain;
    c.freq_kp = cfg_freq_kp;
    c.freq_ki = cfg_freq_ki;
    c.time_kp = cfg_time_kp;
    c.time_ki = cfg_time_ki;
    c.align_gain = cfg_align_gain;
    c.ffw_max = cfg_ffw_max;
    c.ffw_dmax = cfg_ffw_dmax;
    c.align_max = cfg_align_max;
    c.trim_max = cfg_trim_max;
    c.lock_ph_thr = cfg_lock_ph_thr;
    c.unlock_ph_thr = cfg_unlock_ph_thr;
    c.lock_ofs_thr = cfg_lock_ofs_thr;
    c.unlock_ofs_thr = cfg_unlock_ofs_thr;
    c.lock_cnt = cfg_lock_cnt;
    c.align_thr = cfg_align_thr;
    c.unalign_thr = cfg_unalign_thr;
    c.exch_timeout = cfg_exch_timeout;
    return c;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("tb_servo: FAIL %s", what);
    end
  endtask

  // Compare every output of this cycle
  task automatic compare();
    string diff;
    servo_out_t e;
    e = exp_now;
    diff = "";
    if (sts_servo_state !== e.state)
      diff = {diff, $sformatf(" state %0d/%0d", sts_servo_state, e.state)};
    if (sts_locked !== e.locked) diff = {diff, $sformatf(" locked %0b/%0b", sts_locked, e.locked)};
    if (sts_aligned !== e.aligned)
      diff = {diff, $sformatf(" aligned %0b/%0b", sts_aligned, e.aligned)};
    if (sts_ref_ok !== e.ref_ok) diff = {diff, $sformatf(" ref_ok %0b/%0b", sts_ref_ok, e.ref_ok)};
    if (sts_ffw !== e.ffw) diff = {diff, $sformatf(" sts_ffw %0d/%0d", $signed(sts_ffw), e.ffw)};
    if (sts_trim !== e.trim)
      diff = {diff, $sformatf(" sts_trim %0d/%0d", $signed(sts_trim), e.trim)};
    if (sts_phase_err !== e.phase_err)
      diff = {diff, $sformatf(" phase_err %0d/%0d", $signed(sts_phase_err), $signed(e.phase_err))};
    if (sts_residue !== e.residue)
      diff = {diff, $sformatf(" residue %0d/%0d", $signed(sts_residue), $signed(e.residue))};
    if (slew_valid !== e.slew_valid)
      diff = {diff, $sformatf(" slew_valid %0b/%0b", slew_valid, e.slew_valid)};
    else if (e.slew_valid && slew_add !== e.slew_add)
      diff = {diff, $sformatf(" slew_add %0d/%0d", $signed(slew_add), e.slew_add)};
    if (align_valid !== e.align_valid)
      diff = {diff, $sformatf(" align_valid %0b/%0b", align_valid, e.align_valid)};
    else if (e.align_valid && align_move !== e.align_move)
      diff = {diff, $sformatf(" align_move %0d/%0d", $signed(align_move), e.align_move)};
    if (trim_valid !== e.trim_valid)
      diff = {diff, $sformatf(" trim_valid %0b/%0b", trim_valid, e.trim_valid)};
    else if (e.trim_valid && trim !== e.trim)
      diff = {diff, $sformatf(" trim %0d/%0d", $signed(trim), e.trim)};
    if (exch_reseed !== e.exch_reseed)
      diff = {diff, $sformatf(" exch_reseed %0b/%0b", exch_reseed, e.exch_reseed)};
    if (sts_switchover !== e.switchover)
      diff = {diff, $sformatf(" sts_switchover %0b/%0b", sts_switchover, e.switchover)};
    if (m_ffw_valid !== exp_ffw_valid)
      diff = {diff, $sformatf(" m_ffw_valid %0b/%0b", m_ffw_valid, exp_ffw_valid)};
    if (m_ffw_data !== exp_ffw_data)
      diff = {diff, $sformatf(" m_ffw_data %0d/%0d", $signed(m_ffw_data), $signed(exp_ffw_data))};
    if (diff != "") begin
      mismatches++;
      if (mismatches <= 20) $display("tb_servo: cycle %0d mismatch (seen/expected):%s", cyc, diff);
    end
  endtask

  // Advance one cycle
  task automatic step();
    bit expect_epoch;
    if (compare_on && !rst) compare();

    // Check the epoch timer against the reset
    expect_epoch = !rst && compare_on && cyc > reset_end && ((cyc - reset_end) % EPOCH == 0);
    if (compare_on && !rst && epoch !== expect_epoch) begin
      epoch_errors++;
      if (epoch_errors <= 5)
        $display("tb_servo: cycle %0d epoch %0b expected %0b", cyc, epoch, expect_epoch);
    end

    if (rst) begin
      model.reset();
      ffw_port = new();
      pending.delete();
      exp_now = model.status();
      exp_ffw_valid = 0;
      exp_ffw_data = 0;
      step_next = 0;
      foreach (win_fdet_new[p]) win_fdet_new[p] = 0;
      foreach (win_ph_sample[p]) win_ph_sample[p] = 0;
      win_ofs_new = 0;
      reset_end   = cyc + 1;
    end else begin
      // Run the update with the bank and the handover of the cycle after the epoch
      if (step_next) begin
        captured.ref_new  = int'(cfg_ref_port);
        captured.handover = commit_handover;
        pending.push_back('{cyc - 1 + SERVO_LATENCY, model.step(captured, model_cfg())});
        epoch_log.push_back('{captured.port[model.port_used].ph, model.did_pll, model.ffw});
        hold_entries += model.did_hold_enter;
        switchovers += model.did_switchover;
        restarts += model.did_restart;
        hold_exits += model.did_hold_exit;
        step_next = 0;
      end

      // Collect the newest fdet and offset of the window
      for (int p = 0; p < P; p++)
      if (fdet_valid[p]) begin
        win_fdet[p] = fdet[32*p+:32];
        win_fdet_new[p] = 1;
      end
      for (int p = 0; p < P; p++) if (ph_sample[p]) win_ph_sample[p] = 1;
      if (ofs_valid) begin
        win_ofs = ofs;
        win_ofs_new = 1;
      end

      // Capture the epoch inputs from the DUT's epoch pulse
      if (epoch) begin
        captured = '{default: 0};
        for (int p = 0; p < P; p++) begin
          captured.port[p].ph = ph[32*p+:32];
          captured.port[p].ph_ok = ph_ok[p];
          captured.port[p].link = link[p];
          captured.port[p].stopped = stopped[p];
          captured.port[p].in_range = in_range[p];
          captured.port[p].fdet_new = win_fdet_new[p];
          captured.port[p].fdet = win_fdet[p];
          captured.port[p].ph_sample = win_ph_sample[p];
        end
        captured.ref_old = int'(cfg_ref_port);
        captured.res = tod_res;
        captured.ofs_new = win_ofs_new;
        captured.ofs = win_ofs;
        foreach (win_fdet_new[p]) win_fdet_new[p] = 0;
        foreach (win_ph_sample[p]) win_ph_sample[p] = 0;
        win_ofs_new = 0;
        step_next   = 1;
        n_epochs++;
      end

      // Expected outputs of the next cycle
      ffw_port.tick(m_ffw_ready, exp_now.ffw);
      exp_ffw_valid = ffw_port.valid;
      exp_ffw_data = ffw_port.data;
      exp_now.slew_valid = 0;
      exp_now.align_valid = 0;
      exp_now.trim_valid = 0;
      exp_now.exch_reseed = 0;
      exp_now.switchover = 0;
      if (pending.size() > 0 && pending[0].due == cyc + 1) exp_now = pending.pop_front().out;
    end

    // Note the PLL's frequency and the TOD move of this cycle
    if (m_ffw_valid && m_ffw_ready) ffw_applied = m_ffw_data;
    if (res_plant_on && align_valid) plant_res = plant_res - $signed(align_move);

    compare_on = 1;
    @(negedge clk);
    cyc++;

    // Advance the plants into the new cycle
    if (plant_on) begin
      plant_ph48 = plant_ph48 + 64'(ffw_applied) - plant_d48;
      for (int p = 0; p < P; p++)
      if (p == cfg_ref_port || plant_ports[p]) ph[32*p+:32] = plant_ph48[47:16] + plant_skew[p];
    end
    if (res_plant_on) tod_res = plant_res;
    if (cyc > MAX_CYCLES) $fatal(1, "tb_servo: watchdog at cycle %0d", cyc);
    fdet_valid = '0;
    ofs_valid = 0;
    commit_applied = 0;
    commit_handover = 0;
    ph_sample = '0;
    drive_background();
  endtask

  // Per-cycle stimulus: fdet from the plant, offsets and other ports
  task automatic drive_background();
    int rp;
    rp = int'(cfg_ref_port);
    fdet_timer++;
    if (fdet_timer >= fdet_period) begin
      fdet_timer = $urandom_range(0, fdet_period / 4);
      if (plant_on) begin
        fdet[32*rp+:32] = 32'(sat((wide_t'(plant_d48) - wide_t'(ffw_applied)) >>> 8, 32));
        fdet_valid[rp]  = 1;
      end
    end
    beat_timer++;
    if (beat_on && beat_timer >= EPOCH - 20) begin
      beat_timer = $urandom_range(0, 40);
      ph_sample[rp] = 1;
    end
    if (ofs_plant_on && (cyc % EPOCH) == 500 && $urandom_range(0, 99) < ofs_prob) begin
      ofs = 64'(longint'(ofs_plant));
      ofs_valid = 1;
    end
    for (int p = 0; p < P; p++)
      if (p != rp) begin
        if ($urandom_range(0, 199) == 0) begin
          fdet[32*p+:32] = $urandom();
          fdet_valid[p]  = 1;
        end
        if ($urandom_range(0, 99) == 0 && !plant_ports[p]) ph[32*p+:32] = $urandom();
        ph_sample[p] = ($urandom_range(0, 99) == 0);
      end
    if (ph_sample[rp]) last_ph_sample = cyc;
    if (ofs_valid) last_ofs = cyc;
  endtask

  task automatic run_cycles(int n);
    repeat (n) step();
  endtask

  // Run to the cycle after the next epoch's results
  task automatic run_epochs(int n);
    repeat (n) begin
      step();
      while (!epoch) step();
    end
    run_cycles(SERVO_LATENCY + 2);
  endtask

  task automatic end_test(string name);
    run_cycles(8);
    check(mismatches == 0, $sformatf("%s: %0d cycles differ from the model", name, mismatches));
    if (mismatches == 0)
      $display("tb_servo: %s matches the model (%0d epochs so far)", name, n_epochs);
    mismatches = 0;
  endtask

  task automatic base_config();
    cfg_servo_en = 0;
    cfg_time_en = 0;
    cfg_align_en = 0;
    cfg_ref_port = 3'd2;
    cfg_fll_gain = mk_gain(1, -7);
    cfg_freq_kp = mk_gain(1, -4);
    cfg_freq_ki = mk_gain(1, 0);
    cfg_time_kp = mk_gain(1, 2);
    cfg_time_ki = mk_gain(1, 4);
    cfg_align_gain = mk_gain(1, 2);
    cfg_ffw_max = 32'h7FFF_FFFF;
    cfg_ffw_dmax = 32'hFFFF_FFFF;
    cfg_align_max = 32'h0010_0000;
    cfg_trim_max = 32'h7FFF_FFFF;
    cfg_lock_ph_thr = 32'h0040_0000;
    cfg_unlock_ph_thr = 32'h0100_0000;
    cfg_lock_ofs_thr = 32'h0001_0000;
    cfg_unlock_ofs_thr = 32'h0010_0000;
    cfg_lock_cnt = 8;
    cfg_align_thr = 32'h0040_0000;
    cfg_unalign_thr = 32'h0100_0000;
    cfg_exch_timeout = 0;
  endtask

  task automatic port_defaults();
    ph = '0;
    ph_ok = '1;
    ph_sample = '0;
    fdet = '0;
    fdet_valid = '0;
    in_range = '1;
    stopped = '0;
    link = '1;
    tod_res = 0;
    ofs_valid = 0;
    ofs = 0;
    m_ffw_ready = 1;
    commit_applied = 0;
    commit_handover = 0;
    plant_ports = '0;
    foreach (plant_skew[p]) plant_skew[p] = 0;
  endtask

  task automatic do_reset();
    rst = 1;
    run_cycles(4);
    rst = 0;
    plant_on = 0;
    res_plant_on = 0;
    ofs_plant_on = 0;
    ffw_applied = 0;
  endtask

  // Wait for the cycle after an epoch, where a commit takes effect
  task automatic to_commit();
    while (!epoch) step();
    step();
    commit_applied = 1;
  endtask

  // Start the plant at a frequency offset in ppm
  task automatic start_plant(real ppm);
    plant_d48 = longint'(ppm * 1.0e-6 * (2.0 ** 48));
    plant_ph48 = longint'($urandom()) <<< 16;
    ffw_applied = 0;
    plant_on = 1;
  endtask

  // Offset plant of the time loop, stepped every cycle
  real ofs_drift = 0.0;
  real trim_now = 0.0;
  always @(negedge clk)
    if (ofs_plant_on) begin
      if (slew_valid) ofs_plant = ofs_plant + real'($signed(slew_add)) / (2.0 ** 32);
      if (trim_valid) trim_now = real'($signed(trim));
      ofs_plant = ofs_plant + ofs_drift + trim_now / (2.0 ** 32);
    end

  task automatic t_free();
    $display("tb_servo: test free running after reset");
    base_config();
    port_defaults();
    do_reset();
    run_epochs(3);
    check(sts_servo_state == ST_FREE && sts_ffw == 0 && sts_trim == 0, "free state holds zero");
    end_test("free");
  endtask

  // Acquire from a frequency offset; ph_ok is held low for the first epochs
  task automatic t_acquire(real ppm, int ok_delay, int epochs);
    logic signed [39:0] target;
    $display("tb_servo: test acquisition from %0.1f ppm", ppm);
    base_config();
    port_defaults();
    do_reset();
    start_plant(ppm);
    ph_ok[cfg_ref_port] = (ok_delay == 0);
    cfg_servo_en = 1;
    run_epochs(ok_delay);
    check(ok_delay == 0 || sts_servo_state == ST_FLL, $sformatf(
          "FLL before ph_ok (state %0d)", sts_servo_state));
    ph_ok[cfg_ref_port] = 1;
    run_epochs(epochs);
    target = 40'(plant_d48);
    check(sts_servo_state == ST_PLL, $sformatf("phase lock state %0d", sts_servo_state));
    check(sts_locked == 1, "locked after acquisition");
    check(abs_w(wide_t'($signed(sts_ffw)) - wide_t'(target)) < abs_w(wide_t'(target)) / 1000 + 64,
          $sformatf("FFW %0d near the reference offset %0d", $signed(sts_ffw), target));
    end_test($sformatf("acquisition %0.1f ppm", ppm));
  endtask

  // Phase step or ramp compared with the floating-point loop
  task automatic t_float(bit ramp);
    int first, k;
    real bound, worst;
    bit clamped;
    $display("tb_servo: test phase %s against the floating-point loop", ramp ? "ramp" : "step");
    to_commit();
    cfg_freq_kp = mk_gain(33, 1);
    cfg_freq_ki = mk_gain(3, 2);
    run_epochs(1);
    flt.set_gains(cfg_fll_gain, cfg_freq_kp, cfg_freq_ki, cfg_time_kp, cfg_time_ki);
    flt.sp  = real'(model.sp);
    flt.i_f = real'(model.i_f);
    flt.ffw = real'(model.ffw);
    first   = epoch_log.size();
    if (ramp) plant_d48 = plant_d48 + longint'(2.0e-6 * (2.0 ** 48));
    else plant_ph48 = plant_ph48 + (64'sd1 <<< 43);
    clamped = 0;
    worst = 0.0;
    k = 0;
    repeat (100) begin
      run_epochs(1);
      clamped |= model.hit_ffw_max | model.hit_ffw_dmax;
    end
    for (int i = first; i < epoch_log.size(); i++) begin
      real d;
      if (!epoch_log[i].pll) continue;
      k++;
      void'(flt.pll_step(real'(epoch_log[i].ph)));
      d = real'($signed(epoch_log[i].ffw)) - flt.ffw;
      if (k <= 2)
        $display(
            "tb_servo: float %0d ph %0d sp %0.1f i_f %0.1f ffw %0.1f fixed %0d",
            k,
            epoch_log[i].ph,
            flt.sp,
            flt.i_f,
            flt.ffw,
            $signed(
                epoch_log[i].ffw
            )
        );
      bound = 0.5 * (k + 1);
      if (d < 0) d = -d;
      if (d > worst) worst = d;
      if (d > bound) begin
        check(0, $sformatf(
              "float %s epoch %0d: FFW %0d float %0.3f bound %0.1f",
              ramp ? "ramp" : "step",
              k,
              $signed(
                  epoch_log[i].ffw
              ),
              flt.ffw,
              bound
              ));
        break;
      end
    end
    $display("tb_servo: float %s over %0d epochs, worst difference %0.3f LSB",
             ramp ? "ramp" : "step", k, worst);
    check(k >= 95 && !clamped, $sformatf(
          "float %s ran %0d unclamped updates", ramp ? "ramp" : "step", k));
    check(sts_locked == 1, $sformatf("locked again after the %s", ramp ? "ramp" : "step"));
    end_test(ramp ? "phase ramp" : "phase step");
  endtask

  // Lock hysteresis with phase disturbances
  task automatic t_hysteresis();
    $display("tb_servo: test lock hysteresis");
    check(sts_locked == 1, "locked before the disturbances");
    plant_ph48 = plant_ph48 - (64'sd3 <<< 38);
    run_epochs(1);
    check(sts_locked == 1, $sformatf(
          "still locked between the thresholds (e %0d)", $signed(sts_phase_err)));
    plant_ph48 = plant_ph48 - (64'sd5 <<< 40);
    run_epochs(1);
    check(sts_locked == 0, $sformatf(
          "unlocked beyond the unlock threshold (e %0d)", $signed(sts_phase_err)));
    run_epochs(80);
    check(sts_locked == 1, "locked again");
    end_test("hysteresis");
  endtask

  // FFW held while the PLL does not take it
  task automatic t_ready_low();
    $display("tb_servo: test m_ffw_ready held low");
    m_ffw_ready = 0;
    plant_d48   = plant_d48 + longint'(1.0e-6 * (2.0 ** 48));
    run_epochs(6);
    check(m_ffw_valid == 1, "transfer waiting while ready is low");
    m_ffw_ready = 1;
    run_epochs(20);
    end_test("ready low");
  endtask

  // Reference loss, ph_ok loss and servo disable
  task automatic t_ref_loss();
    $display("tb_servo: test reference loss and hold");
    link[cfg_ref_port] = 0;
    run_epochs(2);
    check(sts_ref_ok == 0 && sts_locked == 0 && sts_servo_state == ST_HOLD,
          "holdover without link");
    link[cfg_ref_port] = 1;
    stopped[cfg_ref_port] = 1;
    run_epochs(1);
    stopped[cfg_ref_port]  = 0;
    in_range[cfg_ref_port] = 0;
    run_epochs(1);
    in_range[cfg_ref_port] = 1;
    ph_ok[cfg_ref_port] = 0;
    run_epochs(2);
    ph_ok[cfg_ref_port] = 1;
    run_epochs(30);
    check(sts_locked == 1, "locked after the reference returns");
    end_test("reference loss");
  endtask

  // First epoch cycle at or after cycle c
  function automatic longint epoch_at_or_after(longint c);
    longint k;
    k = (c - reset_end + EPOCH - 1) / EPOCH;
    if (k < 1) k = 1;
    return reset_end + k * EPOCH;
  endfunction

  // Step until the state reads s, and return the first cycle that shows it
  task automatic wait_state(logic [2:0] s, int max_epochs, output longint at);
    longint limit;
    limit = cyc + longint'(max_epochs) * EPOCH;
    while (sts_servo_state !== s && cyc < limit) step();
    at = (sts_servo_state === s) ? cyc : -1;
  endtask

  // Holdover from one loss cause, then exit and lock again
  typedef enum {
    LOSS_LINK,
    LOSS_STOPPED,
    LOSS_RANGE,
    LOSS_PH_SAMPLE,
    LOSS_EXCH
  } loss_t;

  int hold_dmax_hits = 0;

  task automatic t_holdover(loss_t cause);
    longint c, at, expect_at;
    logic signed [39:0] prev_ffw, avg, dmax, entry_ffw;
    bit step_ok, reseed_seen;
    int epochs;
    $display("tb_servo: test holdover on %s", cause.name());
    for (epochs = 0; epochs < 200 && !(sts_servo_state == ST_PLL && sts_locked); epochs++)
      run_epochs(1);
    check(sts_servo_state == ST_PLL && sts_locked == 1, $sformatf(
          "%s: locked before the loss, after %0d epochs", cause.name(), epochs));
    ofs_prob  = 100;

    // Pull the FFW away from its average with a small frequency step
    plant_d48 = plant_d48 + longint'(0.2e-6 * (2.0 ** 48));
    run_epochs(3);
    dmax = 40'(abs_w(wide_t'(model.ffw) - wide_t'(model.ffw_avg)) / 4 + 1);
    check(sts_locked == 1 && dmax > 16, $sformatf(
          "%s: locked with FFW %0d away from the average %0d",
          cause.name(),
          $signed(
              sts_ffw
          ),
          model.ffw_avg
          ));

    // Tight rate limit and the exchange timeout
    to_commit();
    cfg_ffw_dmax = 32'(dmax);
    if (cause == LOSS_EXCH) cfg_exch_timeout = 3;
    run_cycles(300);

    // Apply the cause mid-epoch
    c = cyc;
    case (cause)
      LOSS_LINK: link[cfg_ref_port] = 0;
      LOSS_STOPPED: stopped[cfg_ref_port] = 1;
      LOSS_RANGE: in_range[cfg_ref_port] = 0;
      LOSS_PH_SAMPLE: beat_on = 0;
      LOSS_EXCH: ofs_plant_on = 0;
      default: ;
    endcase
    case (cause)
      LOSS_PH_SAMPLE: expect_at = epoch_at_or_after(last_ph_sample) + 8 * EPOCH + SERVO_LATENCY;
      LOSS_EXCH: expect_at = epoch_at_or_after(last_ofs) + 3 * EPOCH + SERVO_LATENCY;
      default: expect_at = epoch_at_or_after(c) + SERVO_LATENCY;
    endcase

    // Drop ph_ok as the tracker does after two beat periods without a sample
    if (cause == LOSS_PH_SAMPLE) begin
      run_epochs(3);
      ph_ok[cfg_ref_port] = 0;
      check(sts_servo_state == ST_PLL, "PLL holds while the samples are missing");
    end

    // Measure the entry and its FFW step
    prev_ffw = $signed(sts_ffw);
    while (sts_servo_state != ST_HOLD && cyc < expect_at + 12 * EPOCH) begin
      prev_ffw = $signed(sts_ffw);
      step();
    end
    at = cyc;
    entry_ffw = $signed(sts_ffw);
    avg = model.ffw_avg;
    check(sts_servo_state == ST_HOLD && at == expect_at, $sformatf(
          "%s: holdover in cycle %0d, %0d cycles after the loss, expected %0d",
          cause.name(),
          at,
          at - c,
          expect_at
          ));
    check(sts_locked == 0 && sts_aligned == 0, $sformatf("%s: lock clear in holdover", cause.name()
          ));
    check(abs_w(wide_t'(entry_ffw) - wide_t'(prev_ffw)) <= wide_t'(dmax), $sformatf(
          "%s: entry moves the FFW from %0d to %0d within FFW_DMAX %0d",
          cause.name(),
          prev_ffw,
          entry_ffw,
          dmax
          ));
    if (model.hit_ffw_dmax) hold_dmax_hits++;
    check(sts_trim == model.trim_avg, $sformatf(
          "%s: trim %0d frozen at its average %0d", cause.name(), $signed(sts_trim), model.trim_avg
          ));

    if (cause == LOSS_EXCH) begin
      // The reference stays usable, so the first epoch in holdover leaves it
      ofs_plant_on = 1;
      expect_at = at + EPOCH;
    end else begin
      // FFW moves to the average within FFW_DMAX per epoch
      step_ok = 1;
      for (epochs = 1; epochs < 8 && $signed(sts_ffw) != avg; epochs++) begin
        prev_ffw = $signed(sts_ffw);
        run_epochs(1);
        if (model.hit_ffw_dmax) hold_dmax_hits++;
        if (abs_w(wide_t'($signed(sts_ffw)) - wide_t'(prev_ffw)) > wide_t'(dmax)) step_ok = 0;
        if (sts_servo_state != ST_HOLD || sts_locked) step_ok = 0;
      end
      check(step_ok && $signed(sts_ffw) == avg, $sformatf(
            "%s: FFW reached the average %0d from %0d in %0d epochs within FFW_DMAX %0d (now %0d)",
            cause.name(),
            avg,
            prev_ffw,
            epochs,
            dmax,
            $signed(
                sts_ffw
            )
            ));
      $display("tb_servo: %s FFW %0d to the average %0d in %0d epochs", cause.name(), prev_ffw,
               avg, epochs);
      run_epochs(2);
      check(sts_servo_state == ST_HOLD && $signed(sts_ffw) == avg, $sformatf(
            "%s: FFW holds the average", cause.name()));

      // Restore the reference
      run_cycles(200);
      c = cyc;
      case (cause)
        LOSS_LINK: link[cfg_ref_port] = 1;
        LOSS_STOPPED: stopped[cfg_ref_port] = 0;
        LOSS_RANGE: in_range[cfg_ref_port] = 1;
        LOSS_PH_SAMPLE: begin
          beat_on = 1;
          ph_ok[cfg_ref_port] = 1;
        end
        default: ;
      endcase
      expect_at = epoch_at_or_after(c) + SERVO_LATENCY;
    end

    // Exit to FLL with a re-seed pulse
    reseed_seen = 0;
    while (sts_servo_state == ST_HOLD && cyc < expect_at + 4) begin
      step();
      reseed_seen |= exch_reseed;
    end
    check(sts_servo_state == ST_FLL && cyc == expect_at && reseed_seen, $sformatf(
          "%s: exit to state %0d in cycle %0d, expected FLL in %0d, reseed %0b",
          cause.name(),
          sts_servo_state,
          cyc,
          expect_at,
          reseed_seen
          ));
    to_commit();
    cfg_ffw_dmax = 32'hFFFF_FFFF;
    cfg_exch_timeout = 0;
    run_epochs(40);
    check(sts_servo_state == ST_PLL && sts_locked == 1, $sformatf(
          "%s: locked again after holdover", cause.name()));
    plant_d48 = plant_d48 - longint'(0.2e-6 * (2.0 ** 48));
    ofs_prob  = 90;
    run_epochs(30);
    end_test($sformatf("holdover %s", cause.name()));
  endtask

  // Alignment of the TOD grid
  task automatic t_align();
    $display("tb_servo: test alignment");
    plant_res = 32'sh0100_0000;
    res_plant_on = 1;
    to_commit();
    cfg_align_en = 1;
    run_epochs(60);
    check(sts_aligned == 1, $sformatf("aligned (residue %0d)", $signed(sts_residue)));
    plant_res = plant_res + 32'sh0200_0000;
    run_epochs(1);
    check(sts_aligned == 0, "unaligned after a residue jump");
    run_epochs(40);
    check(sts_aligned == 1, "aligned again");
    end_test("alignment");
  endtask

  // Time loop on offsets with the trim clamp
  task automatic t_time_loop();
    bit hit, held;
    $display("tb_servo: test time loop, trim clamp and conditional integration");
    to_commit();
    cfg_time_en = 1;
    cfg_time_kp = mk_gain(3, 3);
    cfg_time_ki = mk_gain(1, -16);
    ofs_plant = 5.0e6;
    ofs_drift = 0.25;
    ofs_plant_on = 1;
    run_epochs(80);
    check(sts_locked == 1, $sformatf("locked with the time loop (offset %0.1f)", ofs_plant));
    to_commit();
    cfg_trim_max = 32'h0000_0100;
    ofs_drift = 4.0;
    hit = 0;
    held = 0;
    repeat (30) begin
      run_epochs(1);
      hit |= model.hit_trim_max;
      held |= model.held_i_t;
    end
    check(hit && held, $sformatf("trim clamp %0b and held integrator %0b reached", hit, held));
    to_commit();
    cfg_trim_max = 32'h7FFF_FFFF;
    ofs_drift = 0.25;
    run_epochs(60);
    end_test("time loop");
  endtask

  // FFW range and rate limits
  task automatic t_ffw_limits();
    bit hit_max, hit_dmax, held;
    $display("tb_servo: test FFW range and rate limits");
    to_commit();
    cfg_ffw_max = 32'(longint'(15.0e-6 * (2.0 ** 40)));
    hit_max = 0;
    held = 0;
    repeat (20) begin
      run_epochs(1);
      hit_max |= model.hit_ffw_max;
      held |= model.held_i_f;
    end
    check(hit_max && held, $sformatf("FFW clamp %0b and held integrator %0b reached", hit_max, held
          ));
    check($signed(sts_ffw) == (plant_d48 > 0 ? 1 : -1) * (longint'(cfg_ffw_max) <<< 8), $sformatf(
          "FFW at the clamp %0d", $signed(sts_ffw)));
    to_commit();
    cfg_ffw_max = 32'h7FFF_FFFF;
    cfg_ffw_dmax = 32'd4096;
    hit_dmax = 0;
    repeat (20) begin
      run_epochs(1);
      hit_dmax |= model.hit_ffw_dmax;
    end
    check(hit_dmax, "FFW rate limit reached");
    to_commit();
    cfg_ffw_dmax = 32'hFFFF_FFFF;
    run_epochs(60);
    end_test("FFW limits");
  endtask

  task automatic t_disable();
    $display("tb_servo: test servo disable");
    to_commit();
    cfg_servo_en = 0;
    run_epochs(1);
    check(sts_servo_state == ST_FREE && sts_ffw == 0 && sts_trim == 0, "disable clears the loops");
    run_cycles(4);
    check(m_ffw_data == 0, "zero FFW offered after disable");
    end_test("disable");
  endtask

  // Step to the cycle after the next epoch, as to_commit does without the pulse
  task automatic to_next_epoch();
    while (!epoch) step();
    step();
  endtask

  // Lock from a fresh start, then hold the phase input at a constant error
  task automatic lock_and_freeze(logic signed [31:0] err);
    int rp;
    base_config();
    port_defaults();
    do_reset();
    start_plant(20.0);
    cfg_servo_en = 1;
    run_epochs(80);
    check(sts_servo_state == ST_PLL && sts_locked == 1, "locked before the gain change");
    rp = int'(cfg_ref_port);
    plant_on = 0;
    ph[32*rp+:32] = model.sp - err;
    run_epochs(2);
  endtask

  // FREQ_KP change while locked with a constant phase error
  task automatic t_kp_change();
    localparam logic signed [31:0] ERR = 32'sh0020_0000;
    logic signed [39:0] ffw_before, ffw_after, ffw_prev;
    wide_t step_before, step_after, k_f, p_old, p_new;
    $display("tb_servo: test FREQ_KP change while locked, constant error %0d", ERR);
    lock_and_freeze(ERR);

    // Stop the integration, then check the FFW holds
    to_commit();
    cfg_freq_ki = mk_gain(0, 0);
    run_epochs(2);
    check($signed(sts_phase_err) == ERR && sts_locked == 1, $sformatf(
          "error held at %0d while locked", $signed(sts_phase_err)));
    to_next_epoch();
    ffw_prev = sts_ffw;
    to_commit();
    ffw_before = sts_ffw;
    check(ffw_before == ffw_prev, "FFW steady before the change without integration");

    // Raise FREQ_KP three times and look at the commit epoch
    p_old = gain(cfg_freq_kp, wide_t'(ERR));
    cfg_freq_kp = mk_gain(3, -4);
    p_new = gain(cfg_freq_kp, wide_t'(ERR));
    check(abs_w(p_new - p_old) > 1000, $sformatf(
          "proportional terms differ, %0d against %0d", p_new, p_old));
    run_cycles(SERVO_LATENCY);
    ffw_after = sts_ffw;
    check(model.moved_i_f, "commit epoch moves the proportional difference");
    check(abs_w(wide_t'(ffw_after) - wide_t'(ffw_before)) <= 1, $sformatf(
          "FFW holds at the commit epoch, %0d then %0d", ffw_before, ffw_after));
    to_next_epoch();
    run_cycles(SERVO_LATENCY);
    check(sts_ffw == ffw_after && !model.moved_i_f, "FFW stays after the commit epoch");

    // With integration, the step across the commit is the integral step only
    to_commit();
    cfg_freq_ki = mk_gain(1, 0);
    k_f = gain(cfg_freq_ki, wide_t'(ERR));
    run_epochs(2);
    to_next_epoch();
    ffw_prev = sts_ffw;
    to_commit();
    ffw_before  = sts_ffw;
    step_before = wide_t'(ffw_before) - wide_t'(ffw_prev);
    cfg_freq_kp = mk_gain(1, -3);
    run_cycles(SERVO_LATENCY);
    ffw_after  = sts_ffw;
    step_after = wide_t'(ffw_after) - wide_t'(ffw_before);
    check(step_before == k_f && abs_w(step_after - step_before) <= 1, $sformatf(
          "FFW step %0d across the commit, %0d before, k_f %0d", step_after, step_before, k_f));
    run_epochs(2);
    end_test("FREQ_KP change while locked");
  endtask

  // FREQ_KP change in FLL and in holdover
  task automatic t_kp_change_idle();
    bit moved;
    $display("tb_servo: test FREQ_KP change in FLL and in holdover");
    base_config();
    port_defaults();
    do_reset();
    start_plant(20.0);
    ph_ok[cfg_ref_port] = 0;
    cfg_servo_en = 1;
    run_epochs(4);
    check(sts_servo_state == ST_FLL, $sformatf("FLL at the commit (state %0d)", sts_servo_state));
    to_commit();
    cfg_freq_kp = mk_gain(5, -3);
    run_cycles(SERVO_LATENCY);
    check(sts_servo_state == ST_FLL && model.e_p == 0, "commit in FLL leaves no error to move");
    ph_ok[cfg_ref_port] = 1;
    moved = 0;
    repeat (80) begin
      run_epochs(1);
      moved |= model.moved_i_f;
    end
    check(sts_servo_state == ST_PLL && sts_locked == 1 && !moved, $sformatf(
          "locked after the FLL commit with no transfer (state %0d, moved %0b)",
          sts_servo_state,
          moved
          ));
    end_test("FREQ_KP change in FLL");

    // Holdover
    link[cfg_ref_port] = 0;
    run_epochs(2);
    check(sts_servo_state == ST_HOLD, "holdover before the commit");
    to_commit();
    cfg_freq_kp = mk_gain(1, -4);
    run_cycles(SERVO_LATENCY);
    check(sts_servo_state == ST_HOLD && !model.moved_i_f, "commit in holdover moves nothing");
    link[cfg_ref_port] = 1;
    moved = 0;
    repeat (80) begin
      run_epochs(1);
      moved |= model.moved_i_f;
    end
    check(sts_servo_state == ST_PLL && sts_locked == 1 && !moved, $sformatf(
          "locked after the holdover commit with no transfer (state %0d, moved %0b)",
          sts_servo_state,
          moved
          ));
    end_test("FREQ_KP change in holdover");
  endtask

  // TIME_KP and TIME_KI change, in an epoch without a new offset
  task automatic t_time_gain_change();
    logic signed [39:0] trim_before;
    logic signed [63:0] i_t_before;
    $display("tb_servo: test time loop gain change");
    base_config();
    port_defaults();
    do_reset();
    start_plant(20.0);
    cfg_servo_en = 1;
    cfg_time_en = 1;
    cfg_time_kp = mk_gain(3, 3);
    cfg_time_ki = mk_gain(1, -16);
    ofs_plant = 5.0e5;
    ofs_drift = 0.25;
    ofs_prob = 100;
    ofs_plant_on = 1;
    run_epochs(120);
    check(sts_locked == 1, $sformatf("locked with the time loop (offset %0.1f)", ofs_plant));

    // Stop the offsets, then commit new time gains
    ofs_prob = 0;
    run_epochs(1);
    to_commit();
    trim_before = sts_trim;
    i_t_before  = model.i_t;
    cfg_time_kp = mk_gain(1, 1);
    cfg_time_ki = mk_gain(3, -15);
    run_cycles(SERVO_LATENCY);
    check(sts_trim == trim_before && model.i_t == i_t_before && !slew_valid, $sformatf(
          "trim holds at the commit epoch, %0d then %0d", trim_before, $signed(sts_trim)));
    check(!model.moved_i_f, "time gains move nothing into the frequency loop");

    // The next offset uses the new gains
    ofs_prob = 100;
    run_epochs(40);
    check(sts_locked == 1, "locked with the new time gains");
    ofs_plant_on = 0;
    ofs_drift = 0.0;
    ofs_prob = 90;
    end_test("time loop gain change");
  endtask

  // Lock on port 2 with every port following the plant at its own phase
  task automatic lock_two_ports(logic [31:0] skew);
    base_config();
    port_defaults();
    do_reset();
    plant_ports   = '1;
    plant_skew[1] = skew;
    start_plant(20.0);
    cfg_servo_en = 1;
    run_epochs(80);
    check(sts_servo_state == ST_PLL && sts_locked == 1, "locked on port 2 before the change");
  endtask

  // Stop in the cycle after the next epoch, where a commit is seen
  task automatic to_commit_cycle(output longint e);
    while (!epoch) step();
    e = cyc;
    step();
  endtask

  task automatic run_to(longint c);
    while (cyc < c) step();
  endtask

  // Qualified switchover from port 2 to port 1
  task automatic t_switchover();
    localparam logic [31:0] SKEW = 32'h3000_0000;
    servo_model alt;
    servo_in_t  same;
    servo_out_t alt_out;
    logic [31:0] sp_before, e_expected;
    longint e;
    int reseeds;
    $display("tb_servo: test switchover to port 1, phase %0d cycles ahead of port 2", SKEW);
    lock_two_ports(SKEW);

    // Commit the new port with the handover and keep the model state of the old port
    to_commit_cycle(e);
    sp_before = model.sp;
    e_expected = sp_before - captured.port[2].ph;
    alt = new model;
    commit_applied = 1;
    commit_handover = 1;
    cfg_ref_port = 3'd1;
    step();
    same = captured;
    same.handover = 0;
    same.ref_new = same.ref_old;
    alt_out = alt.step(same, model_cfg());
    check(model.sp == sp_before + SKEW && model.did_switchover && model.state == ST_PLL, $sformatf(
          "model rebases sp by the skew, %0d to %0d", sp_before, model.sp));
    check(model.phase_err == e_expected && alt_out.phase_err == e_expected, $sformatf(
          "model phase error %0d carries over, expected %0d",
          $signed(
              model.phase_err
          ),
          $signed(
              e_expected
          )
          ));
    check(model.ffw == alt.ffw && model.i_f == alt.i_f && model.locked == alt.locked, $sformatf(
          "model FFW %0d as on the old port %0d", model.ffw, alt.ffw));

    // Results in cycle E + 64
    run_to(e + SERVO_LATENCY - 1);
    check(sts_switchover == 0, "no switchover pulse before E + 64");
    run_to(e + SERVO_LATENCY);
    check(sts_switchover == 1 && exch_reseed == 0 && sts_servo_state == ST_PLL && sts_locked == 1,
          $sformatf(
          "switchover pulse %0b, reseed %0b, state %0d, locked %0b in E + 64",
          sts_switchover,
          exch_reseed,
          sts_servo_state,
          sts_locked
          ));
    check($signed(sts_phase_err) == $signed(e_expected) && sts_ffw == alt.ffw, $sformatf(
          "phase error %0d and FFW %0d hold", $signed(sts_phase_err), $signed(sts_ffw)));
    run_cycles(1);
    check(sts_switchover == 0, "switchover pulse lasts one cycle");

    // Lock holds on the new port without a re-seed
    reseeds = 0;
    repeat (30 * EPOCH) begin
      step();
      reseeds += exch_reseed;
    end
    check(sts_servo_state == ST_PLL && sts_locked == 1 && reseeds == 0, $sformatf(
          "locked on port 1 after the switchover, %0d re-seeds", reseeds));
    end_test("switchover");
  endtask

  // Switchover from port 0 to port 1, with or without a valid phase on port 0
  task automatic t_rebase(bit old_ok);
    localparam logic [31:0] SKEW = 32'h2000_0000;
    localparam logic [31:0] NUDGE = 32'h0008_0000;
    localparam logic [31:0] LOST = 32'h4000_0000;
    logic [31:0] sp_before, e_p_before, ph_old, ph_new;
    logic [31:0] sp_valid, sp_invalid, sp_expected, sp_other;
    logic [31:0] e_expected, e_other;
    longint e;
    int reseeds;
    string name;
    name = old_ok ? "rebase with port 0 valid" : "rebase with port 0 invalid";
    $display("tb_servo: test switchover to port 1 with ph_ok of port 0 %0s", old_ok ? "high" : "low");

    // Lock on port 0 with port 1 ahead by the skew
    base_config();
    port_defaults();
    cfg_ref_port = 3'd0;
    do_reset();
    plant_ports   = '1;
    plant_skew[1] = SKEW;
    start_plant(20.0);
    cfg_servo_en = 1;
    run_epochs(80);
    check(sts_servo_state == ST_PLL && sts_locked == 1, $sformatf("%s: locked on port 0", name));

    // Move port 0 after the last update on it, so that the two rules disagree
    to_next_epoch();
    if (old_ok) plant_skew[0] = NUDGE;
    else begin
      plant_skew[0] = LOST;
      ph_ok[0] = 0;
    end
    run_cycles(300);

    // Commit port 1 with the handover and form both rules from the spec
    to_commit_cycle(e);
    sp_before = model.sp;
    e_p_before = model.e_p;
    ph_old = captured.port[0].ph;
    ph_new = captured.port[1].ph;
    check(captured.port[0].ph_ok == old_ok && captured.port[1].ph_ok == 1, $sformatf(
          "%s: ph_ok %0b on port 0 and %0b on port 1 in cycle E",
          name,
          captured.port[0].ph_ok,
          captured.port[1].ph_ok
          ));
    sp_valid = sp_before + ph_new - ph_old;
    sp_invalid = ph_new + e_p_before;
    sp_expected = old_ok ? sp_valid : sp_invalid;
    sp_other = old_ok ? sp_invalid : sp_valid;
    e_expected = sp_expected - ph_new;
    e_other = sp_other - ph_new;
    check(sp_expected != sp_other && e_expected != e_other, $sformatf(
          "%s: rules differ, sp %0d against %0d", name, sp_expected, sp_other));
    commit_applied = 1;
    commit_handover = 1;
    cfg_ref_port = 3'd1;
    step();
    check(model.did_switchover && model.sp == sp_expected && model.phase_err == e_expected,
          $sformatf(
          "%s: model sp %0d and e %0d, expected %0d and %0d",
          name,
          model.sp,
          $signed(
              model.phase_err
          ),
          sp_expected,
          $signed(
              e_expected
          )
          ));

    // Check the switchover update in cycle E + 64
    run_to(e + SERVO_LATENCY);
    check($signed(sts_phase_err) == $signed(e_expected), $sformatf(
          "%s: phase error %0d in E + 64, expected %0d, the other rule gives %0d",
          name,
          $signed(
              sts_phase_err
          ),
          $signed(
              e_expected
          ),
          $signed(
              e_other
          )
          ));
    check(sts_switchover == 1 && exch_reseed == 0 && sts_servo_state == ST_PLL && sts_locked == 1,
          $sformatf(
          "%s: switchover %0b, reseed %0b, state %0d, locked %0b in E + 64",
          name,
          sts_switchover,
          exch_reseed,
          sts_servo_state,
          sts_locked
          ));

    // Follow the later updates on port 1 from the rebased setpoint
    reseeds = 0;
    for (int k = 1; k <= 6; k++) begin
      to_commit_cycle(e);
      ph_new = captured.port[1].ph;
      e_expected = sp_expected - ph_new;
      while (cyc < e + SERVO_LATENCY) begin
        step();
        reseeds += exch_reseed;
      end
      check($signed(sts_phase_err) == $signed(e_expected) && model.sp == sp_expected, $sformatf(
            "%s: update %0d, phase error %0d, expected %0d from sp %0d",
            name,
            k,
            $signed(
                sts_phase_err
            ),
            $signed(
                e_expected
            ),
            sp_expected
            ));
      check(sts_servo_state == ST_PLL && sts_locked == 1 && sts_switchover == 0, $sformatf(
            "%s: update %0d in state %0d, locked %0b", name, k, sts_servo_state, sts_locked));
    end
    check(reseeds == 0, $sformatf("%s: %0d re-seeds after the switchover", name, reseeds));
    end_test(name);
  endtask

  // REF_PORT change without a switchover restarts acquisition from PLL or holdover
  task automatic t_ref_change(bit hold, bit handover = 0);
    servo_model alt;
    servo_in_t  same;
    logic signed [39:0] ffw_before, dmax;
    logic signed [63:0] i_f_before, i_t_before;
    longint e;
    bit ok;
    string where;
    where = {hold ? "holdover" : "PLL", handover ? " with commit_handover" : ""};
    $display("tb_servo: test REF_PORT change without a switchover in %s", where);
    lock_two_ports(32'h5000_0000);
    if (hold) begin
      // Move the average away, then lose the link with a tight FFW_DMAX
      plant_d48 = plant_d48 + longint'(0.2e-6 * (2.0 ** 48));
      run_epochs(3);
      dmax = 40'(abs_w(wide_t'(model.ffw) - wide_t'(model.ffw_avg)) / 4 + 1);
      to_commit();
      cfg_ffw_dmax = 32'(dmax);
      link[2] = 0;
      run_epochs(1);
      check(sts_servo_state == ST_HOLD, $sformatf(
            "holdover before the change (state %0d)", sts_servo_state));
    end

    // Commit port 1 and keep the model state of the old port
    to_commit_cycle(e);
    ffw_before = model.ffw;
    i_f_before = model.i_f;
    i_t_before = model.i_t;
    alt = new model;
    commit_applied = 1;
    commit_handover = handover;
    cfg_ref_port = 3'd1;
    step();
    same = captured;
    same.ref_new = same.ref_old;
    same.handover = 0;
    void'(alt.step(same, model_cfg()));
    ok = model.state == ST_FLL && model.did_restart && !model.did_switchover;
    ok &= model.ffw == ffw_before && model.i_f == i_f_before && model.i_t == i_t_before;
    check(ok, $sformatf("%s: model to FLL with the loops unchanged", where));
    check(alt.state == (hold ? ST_HOLD : ST_PLL) && alt.ffw != ffw_before, $sformatf(
          "%s: without the change the FFW would move from %0d to %0d", where, ffw_before, alt.ffw));

    // Results in cycle E + 64
    run_to(e + SERVO_LATENCY);
    ok = sts_servo_state == ST_FLL && exch_reseed == 1 && sts_locked == 0 && sts_switchover == 0;
    check(ok, $sformatf(
          "%s: state %0d, reseed %0b, locked %0b, switchover %0b in E + 64",
          where,
          sts_servo_state,
          exch_reseed,
          sts_locked,
          sts_switchover
          ));
    check($signed(sts_ffw) == ffw_before, $sformatf(
          "%s: FFW %0d, was %0d", where, $signed(sts_ffw), ffw_before));

    // Acquire on the new port
    to_commit();
    cfg_ffw_dmax = 32'hFFFF_FFFF;
    run_epochs(60);
    check(sts_servo_state == ST_PLL && sts_locked == 1, $sformatf(
          "%s: locked on port 1 after the change", where));
    end_test($sformatf("REF_PORT change in %s", where));
  endtask

  // Compare the status of one update with the model's result for it
  task automatic check_update(string name, servo_out_t e);
    string diff;
    diff = "";
    if (sts_servo_state !== e.state)
      diff = {diff, $sformatf(" state %0d/%0d", sts_servo_state, e.state)};
    if (sts_locked !== e.locked) diff = {diff, $sformatf(" locked %0b/%0b", sts_locked, e.locked)};
    if (sts_aligned !== e.aligned)
      diff = {diff, $sformatf(" aligned %0b/%0b", sts_aligned, e.aligned)};
    if (sts_ref_ok !== e.ref_ok) diff = {diff, $sformatf(" ref_ok %0b/%0b", sts_ref_ok, e.ref_ok)};
    if (sts_ffw !== e.ffw) diff = {diff, $sformatf(" ffw %0d/%0d", $signed(sts_ffw), e.ffw)};
    if (sts_trim !== e.trim) diff = {diff, $sformatf(" trim %0d/%0d", $signed(sts_trim), e.trim)};
    if (sts_phase_err !== e.phase_err)
      diff = {diff, $sformatf(" phase_err %0d/%0d", $signed(sts_phase_err), $signed(e.phase_err))};
    if (sts_residue !== e.residue)
      diff = {diff, $sformatf(" residue %0d/%0d", $signed(sts_residue), $signed(e.residue))};
    if (sts_switchover !== e.switchover)
      diff = {diff, $sformatf(" switchover %0b/%0b", sts_switchover, e.switchover)};
    if (exch_reseed !== e.exch_reseed)
      diff = {diff, $sformatf(" exch_reseed %0b/%0b", exch_reseed, e.exch_reseed)};
    check(diff == "", $sformatf("%s: differs from the model (seen/expected):%s", name, diff));
    if (diff == "")
      $display("tb_servo: %s: state %0d, ref_ok %0b, ffw %0d, switchover %0b as the model", name,
               sts_servo_state, sts_ref_ok, $signed(sts_ffw), sts_switchover);
  endtask

  // Commit that clears servo_en and hands over from port 2 to port 1 in PLL
  task automatic t_disable_handover();
    servo_out_t exp_update;
    longint e;
    bit ok;
    $display("tb_servo: test servo disable with a handover from port 2 to port 1 in PLL");
    lock_two_ports(32'h3000_0000);

    // Take port 2 out of range before the next epoch and keep port 1 usable
    in_range[2] = 0;

    // Clear servo_en and commit port 1 with the handover in one bank
    to_commit_cycle(e);
    ok = !captured.port[2].in_range && captured.port[2].link && !captured.port[2].stopped;
    ok &= captured.port[1].in_range && captured.port[1].link && !captured.port[1].stopped;
    check(ok, "disable with a handover: port 2 out of range and port 1 usable in cycle E");
    commit_applied = 1;
    commit_handover = 1;
    cfg_servo_en = 0;
    cfg_ref_port = 3'd1;
    step();
    exp_update = pending[$].out;
    ok = !model.did_switchover && model.port_used == 2 && exp_update.ref_ok == 0;
    ok &= exp_update.state == ST_FREE && exp_update.switchover == 0;
    check(ok, $sformatf(
          "disable with a handover: model judges port %0d, ref_ok %0b, switchover %0b",
          model.port_used,
          exp_update.ref_ok,
          model.did_switchover
          ));

    // Check the disabling update in cycle E + 64
    run_to(e + SERVO_LATENCY);
    check_update("disable with a handover, commit epoch", exp_update);

    // Check the next update, which judges port 1
    to_commit_cycle(e);
    step();
    exp_update = pending[$].out;
    ok = model.port_used == 1 && exp_update.ref_ok == 1 && exp_update.state == ST_FREE;
    check(ok, $sformatf(
          "disable with a handover: next update judges port %0d, ref_ok %0b",
          model.port_used,
          exp_update.ref_ok
          ));
    run_to(e + SERVO_LATENCY);
    check_update("disable with a handover, next epoch", exp_update);

    in_range[2] = 1;
    end_test("disable with a handover");
  endtask

  // Collect the saturated sums of the model, by name and side
  bit sat_seen[string];

  task automatic run_sat_epoch();
    run_epochs(1);
    foreach (model.sat_hi[name]) sat_seen[{name, " high"}] = 1;
    foreach (model.sat_lo[name]) sat_seen[{name, " low"}] = 1;
  endtask

  task automatic pulse_fdet(logic [31:0] value);
    fdet[32*int'(cfg_ref_port)+:32] = value;
    fdet_valid[cfg_ref_port] = 1;
    step();
  endtask

  task automatic pulse_ofs(logic [63:0] value);
    ofs = value;
    ofs_valid = 1;
    step();
  endtask

  // Push every 64-bit sum of the loops past one end of its range
  task automatic t_saturation(int sign);
    localparam logic [31:0] ERR = 32'h4000_0000;
    localparam logic [63:0] OFS_BIG = 64'h100_0000_0000;
    localparam logic [63:0] OFS_SMALL = 64'd100;
    logic [`MTO_GAIN_W-1:0] big;
    logic signed [39:0] edge_value;
    string side;
    int rp;
    side = (sign > 0) ? "high" : "low";
    $display("tb_servo: test saturated sums, %s side", side);
    base_config();
    port_defaults();
    do_reset();
    rp = int'(cfg_ref_port);

    // Set A_f and A_t to 256, so that every saturated sum ends on a clamp
    big = mk_gain(65535, -32);
    edge_value = (sign > 0) ? 40'sd256 : -40'sd256;
    cfg_servo_en = 1;
    cfg_fll_gain = big;
    cfg_ffw_max = 1;
    cfg_trim_max = 1;
    run_epochs(1);
    check(sts_servo_state == ST_FLL, $sformatf("%s: FLL after the enable", side));

    // Run two frequency-locked updates, the second from the clamp
    repeat (2) begin
      pulse_fdet((sign > 0) ? ERR : -ERR);
      run_sat_epoch();
    end
    check($signed(sts_ffw) == edge_value, $sformatf(
          "%s: FFW %0d at the clamp after FLL", side, $signed(sts_ffw)));

    // Hand over with I_f at the clamp
    pulse_fdet(0);
    run_sat_epoch();
    check(sts_servo_state == ST_PLL, $sformatf("%s: handover to PLL", side));

    // Move I_t off zero with a small offset
    cfg_time_en = 1;
    cfg_time_kp = mk_gain(1, 0);
    cfg_time_ki = mk_gain(1, 0);
    ph[32*rp+:32] = model.sp;
    pulse_ofs((sign > 0) ? -OFS_SMALL : OFS_SMALL);
    run_sat_epoch();
    check($signed(sts_trim) == sign * 100, $sformatf(
          "%s: trim %0d after the small offset", side, $signed(sts_trim)));

    // Apply a large phase error and offset with the largest gains
    cfg_freq_kp = big;
    cfg_freq_ki = big;
    cfg_time_ki = big;
    ph[32*rp+:32] = model.sp - ((sign > 0) ? ERR : -ERR);
    pulse_ofs((sign > 0) ? -OFS_BIG : OFS_BIG);
    run_sat_epoch();
    check($signed(sts_ffw) == edge_value && $signed(sts_trim) == edge_value, $sformatf(
          "%s: FFW %0d and trim %0d at the clamps", side, $signed(sts_ffw), $signed(sts_trim)));

    // Drop both gains, so the proportional term moves into I_f
    cfg_freq_kp = mk_gain(0, 0);
    cfg_freq_ki = mk_gain(0, 0);
    run_sat_epoch();
    check(model.moved_i_f && $signed(sts_ffw) == edge_value, $sformatf(
          "%s: FFW %0d at the clamp after the transfer", side, $signed(sts_ffw)));
    end_test($sformatf("saturation %s", side));
  endtask

  task automatic check_saturation();
    string names[] = '{"fll", "i_f", "i_try", "ffw_raw", "t_try", "slew"};
    foreach (names[i]) begin
      check(sat_seen.exists({names[i], " high"}) && sat_seen.exists({names[i], " low"}),
            $sformatf("%s saturated high and low", names[i]));
    end
  endtask

  // Random inputs and configurations
  function automatic logic [`MTO_GAIN_W-1:0] random_gain();
    int s;
    case ($urandom_range(
        0, 3
    ))
      0: s = $urandom_range(0, 95) - 32;
      1: s = $urandom_range(0, 8) - 4;
      default: s = $urandom_range(0, 20) - 10;
    endcase
    return mk_gain($urandom_range(0, 65535), s);
  endfunction

  function automatic logic [31:0] random_limit();
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom();
      1: return $urandom_range(0, 1 << 16);
      2: return 32'hFFFF_FFFF;
      default: return $urandom_range(0, 1 << 26);
    endcase
  endfunction

  task automatic random_commit();
    logic [2:0] ref_old;
    cfg_servo_en = ($urandom_range(0, 9) != 0);
    cfg_time_en = $urandom_range(0, 1);
    cfg_align_en = $urandom_range(0, 1);
    ref_old = cfg_ref_port;
    if (model.state == ST_PLL) begin
      pll_commits++;
      cfg_ref_port = 3'((ref_old + $urandom_range(1, P - 1)) % P);
      commit_handover = ($urandom_range(0, 3) != 0);
    end else if ($urandom_range(0, 3) == 0) begin
      cfg_ref_port = $urandom_range(0, P - 1);
      commit_handover = (cfg_ref_port != ref_old) && ($urandom_range(0, 1) != 0);
    end
    cfg_fll_gain = random_gain();
    cfg_freq_kp = random_gain();
    cfg_freq_ki = random_gain();
    cfg_time_kp = random_gain();
    cfg_time_ki = random_gain();
    cfg_align_gain = random_gain();
    cfg_ffw_max = random_limit();
    cfg_ffw_dmax = random_limit();
    cfg_align_max = $urandom_range(0, 32'h1000_0000);
    cfg_trim_max = random_limit();
    cfg_lock_ph_thr = random_limit();
    cfg_unlock_ph_thr = random_limit();
    cfg_lock_ofs_thr = random_limit();
    cfg_unlock_ofs_thr = random_limit();
    cfg_lock_cnt = $urandom_range(0, 12);
    cfg_align_thr = random_limit();
    cfg_unalign_thr = random_limit();
    cfg_exch_timeout = ($urandom_range(0, 1) != 0) ? 16'd0 : 16'($urandom_range(1, 6));
  endtask

  task automatic t_random(int epochs, int seed);
    int rp;
    $display("tb_servo: random inputs, seed %0d, %0d epochs", seed, epochs);
    void'($urandom(seed));
    base_config();
    port_defaults();
    do_reset();
    beat_on = 0;
    cfg_servo_en = 1;
    for (int e = 0; e < epochs; e++) begin
      if ($urandom_range(0, 7) == 0) begin
        to_commit();
        random_commit();
      end
      for (int c = 0; c < EPOCH; c++) begin
        rp = int'(cfg_ref_port);
        if ($urandom_range(0, 199) == 0) ph[32*rp+:32] = $urandom();
        else if ($urandom_range(0, 19) == 0)
          ph[32*rp+:32] = ph[32*rp+:32] + 32'($urandom_range(0, 1 << 24)) - 32'(1 << 23);
        if ($urandom_range(0, 499) == 0) ph_ok[rp] = ~ph_ok[rp];
        ph_sample[rp] = ($urandom_range(0, 1499) == 0);
        if ($urandom_range(0, 1999) == 0) link[rp] = ~link[rp];
        if ($urandom_range(0, 1999) == 0) stopped[rp] = ~stopped[rp];
        if ($urandom_range(0, 1999) == 0) in_range[rp] = ~in_range[rp];
        if ($urandom_range(0, 399) == 0) begin
          fdet[32*rp+:32] = ($urandom_range(0, 1) != 0) ? $urandom() :
              32'($urandom_range(0, 1 << 28)) - 32'(1 << 27);
          fdet_valid[rp] = 1;
        end
        if ($urandom_range(0, 599) == 0) begin
          ofs = ($urandom_range(0, 3) == 0) ? {$urandom(), $urandom()} :
              64'($urandom_range(0, 1 << 22)) - 64'(1 << 21);
          ofs_valid = 1;
        end
        if ($urandom_range(0, 99) == 0)
          tod_res = ($urandom_range(
              0, 3
          ) == 0) ? $urandom() : $urandom_range(
              0, 1 << 23
          ) - (1 << 22);
        if ($urandom_range(0, 49) == 0) m_ffw_ready = ($urandom_range(0, 3) != 0);
        step();
      end
      if (e % 100 == 99)
        $display(
            "tb_servo: random epoch %0d, state %0d, mismatching cycles %0d",
            e + 1,
            sts_servo_state,
            mismatches
        );
    end
    m_ffw_ready = 1;
    beat_on = 1;
    end_test($sformatf("random seed %0d", seed));
  endtask

  task automatic run_all();
    t_free();
    t_acquire(20.0, 5, 80);
    t_float(0);
    t_float(1);
    t_hysteresis();
    t_ready_low();
    t_ref_loss();
    t_align();
    t_time_loop();
    t_ffw_limits();
    t_holdover(LOSS_LINK);
    t_holdover(LOSS_STOPPED);
    t_holdover(LOSS_RANGE);
    t_holdover(LOSS_PH_SAMPLE);
    t_holdover(LOSS_EXCH);
    check(hold_dmax_hits > 0, $sformatf("FFW_DMAX limited %0d holdover moves", hold_dmax_hits));
    t_disable();
    t_acquire(-20.0, 5, 80);
    t_acquire(20.0, 0, 80);
    t_kp_change();
    t_kp_change_idle();
    t_time_gain_change();
    t_switchover();
    t_rebase(1);
    t_rebase(0);
    t_ref_change(0);
    t_ref_change(1);
    t_ref_change(1, 1);
    hold_entries = 0;
    hold_exits   = 0;
    switchovers  = 0;
    restarts     = 0;
    for (int s = 1; s <= 3; s++) t_random(300, s);
    $display("tb_servo: random runs entered holdover %0d times and left it %0d times",
             hold_entries, hold_exits);
    check(hold_entries > 0 && hold_exits > 0, "random runs enter and leave holdover");
    $display("tb_servo: random runs switched over %0d times and restarted on a new port %0d times",
             switchovers, restarts);
    $display("tb_servo: random runs committed %0d times in PLL", pll_commits);
    check(switchovers > 0 && restarts > 0, "random runs switch over and restart");
    t_saturation(1);
    t_saturation(-1);
    check_saturation();
    t_disable_handover();
    check(epoch_errors == 0, $sformatf("epoch pulse off schedule %0d times", epoch_errors));
  endtask

  initial begin
    model = new(N);
    ffw_port = new();
    flt = new();
    base_config();
    port_defaults();
    plant_d48   = 0;
    plant_ph48  = 0;
    ffw_applied = 0;
    @(negedge clk);
    run_all();
    $display("tb_servo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_servo: %0d checks failed", failed);
    $finish;
  end
endmodule
