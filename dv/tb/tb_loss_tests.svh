// Reference loss, slow Sync and alignment step tests

  localparam longint LOSS_EPOCH = 64'd1 << DDMTD_LOG2N;
  localparam longint LOSS_EPOCH_FS = LOSS_EPOCH * T_FS;
  localparam longint LOSS_FFW_LIMIT = 64'h0D1B_7176 * 64'd256;
  localparam longint LOSS_FFW_TOL = 16;
  localparam int LOSS_IRQ_SLACK = 8;
  localparam int LOSS_PULL_PPM = 1500;
  localparam int LOSS_LOCK_CNT = 8;
  localparam longint LOSS_JUMP_FS = 64'd300_000_000;

  bit loss_mon_on = 0;

  // Per-epoch records
  longint ep_cycle[$];
  bit ep_phok[$];
  longint ep_ffw[$];
  longint ep_tod60_ns[$];
  longint ep_tod60_frac[$];
  longint ep_tod96_ns[$];
  longint ep_tod96_frac[$];

  // Status polls
  longint poll_cycle[$];
  bit [31:0] poll_sts[$];
  bit poll_has_trim[$];
  longint poll_trim[$];
  real poll_res_ps[$];

  // Port events in core cycles
  longint irq_rise_cycles[$];
  longint ph_sample_cycles[$];
  longint ofs_cycles[$];
  longint range_fall_cycles[$];
  longint stop_rise_cycles[$];

  int loss_hold_irqs = 0;
  int loss_rx_read = 0;
  int loss_tx_read = 0;
  int loss_unknown = 0;
  int loss_coarse = 0;
  err_stats loss_rx_stats;
  err_stats loss_tx_stats;

  function automatic bit loss_test_selected(string name);
    return name.substr(0, 4) == "loss_" || name == "lock_slow_sync" || name == "align_step";
  endfunction

  function automatic longint tod_ns_now();
    return longint'(m_tod_sec) * 64'd1_000_000_000 + longint'(m_tod_ns);
  endfunction

  // Record epochs and port events
  initial begin
    bit irq_prev, range_prev, stop_prev;
    longint since;
    irq_prev = 0;
    range_prev = 0;
    stop_prev = 0;
    wait (loss_mon_on);
    forever begin
      @(negedge clk);
      if (dut.epoch) begin
        ep_cycle.push_back(cycles);
        ep_phok.push_back(dut.ph_ok[0]);
      end
      if (ep_cycle.size() > 0) begin
        since = cycles - ep_cycle[$];
        if (since == 60) begin
          ep_tod60_ns.push_back(tod_ns_now());
          ep_tod60_frac.push_back(longint'(m_tod_frac));
        end
        if (since == 96) begin
          ep_tod96_ns.push_back(tod_ns_now());
          ep_tod96_frac.push_back(longint'(m_tod_frac));
        end
        if (since == 256) ep_ffw.push_back(longint'(signed'(m_ffw_data)));
      end
      if (irq && !irq_prev) irq_rise_cycles.push_back(cycles);
      if (!dut.in_range[0] && range_prev) range_fall_cycles.push_back(cycles);
      if (dut.stopped[0] && !stop_prev) stop_rise_cycles.push_back(cycles);
      if (dut.ph_sample[0]) ph_sample_cycles.push_back(cycles);
      if (dut.ofs_valid) ofs_cycles.push_back(cycles);
      irq_prev = irq;
      range_prev = dut.in_range[0];
      stop_prev = dut.stopped[0];
    end
  end

  // Log SERVO_STS from the other service loops
  function automatic void loss_poll_note(bit [31:0] sts);
    if (!loss_mon_on) return;
    poll_cycle.push_back(cycles);
    poll_sts.push_back(sts);
    poll_has_trim.push_back(0);
    poll_trim.push_back(0);
    poll_res_ps.push_back(0.0);
  endfunction

  // Cycles since the last update result
  function automatic longint after_result(longint c);
    longint d;
    d = (c - ep_cycle[$] - 66) % LOSS_EPOCH;
    return d < 0 ? d + LOSS_EPOCH : d;
  endfunction

  // Score one record against the plant
  function automatic void loss_take_record(bit is_tx, bit [31:0] w[4]);
    logic [93:0] ts;
    int seq;
    longint true_fs;
    real err;

    ts = {w[1][15:0], w[2], w[3][29:0], w[1][31:16]};
    seq = int'(w[0][31:16]);
    if (is_tx) loss_tx_read++;
    else loss_rx_read++;
    if (is_tx ? !truth.dreq_departure.exists(seq) : !truth.sync_arrival.exists(seq)) begin
      loss_unknown++;
      return;
    end
    true_fs = is_tx ? truth.dreq_departure[seq] : truth.sync_arrival[seq];
    if (!in_score(true_fs - cfg.master_t0_fs)) return;
    err = ts_err_ps(ts, true_fs);
    if (is_tx) loss_tx_stats.add(err);
    else loss_rx_stats.add(err);
    if (!is_tx && w[0][2]) loss_coarse++;
    if (err > 50.0 || err < -50.0)
      note($sformatf("%s seq %0d error %.1f ps", is_tx ? "TX" : "RX", seq, err));
  endfunction

  // Drain FIFOs, poll servo, take holdover irq
  task automatic loss_service_body();
    bit [31:0] lvl, sts, hi, lo, res, status;
    bit [31:0] w[4];
    longint sts_cycle;

    for (int dir = 0; dir < 2; dir++) begin
      rd(dir ? A_TXLVL0 : A_RXLVL0, lvl);
      repeat (int'(lvl[6:0])) begin
        for (int k = 0; k < 4; k++) rd((dir ? A_TXREC0 : A_RXREC0) + 12'(4 * k), w[k]);
        loss_take_record(dir == 1, w);
      end
    end

    // Read status and trim
    rd(A_SERVO_STS, sts);
    sts_cycle = cycles;
    rd(A_TRIM_HI, hi);
    rd(A_TRIM_LO, lo);
    rd(A_RESIDUE, res);
    poll_cycle.push_back(sts_cycle);
    poll_sts.push_back(sts);
    poll_has_trim.push_back(ep_cycle.size() > 0 && after_result(cycles) >= after_result(sts_cycle));
    poll_trim.push_back(longint'({{24{hi[7]}}, hi[7:0], lo}));
    poll_res_ps.push_back(real'(signed'(res)) * 2560.0 / 4294967296.0);

    if (irq) begin
      rd(A_IRQ_STATUS, status);
      if (status[IRQ_HOLDOVER]) begin
        loss_hold_irqs++;
        note($sformatf("holdover interrupt taken (IRQ_STATUS 0x%08x)", status));
      end
      wr(A_IRQ_STATUS, 32'd1 << IRQ_HOLDOVER);
    end
  endtask

  task automatic loss_serve(longint fs);
    longint stop_fs;
    stop_fs = $time + fs;
    while ($time < stop_fs) begin
      work(WORK_LOSS_SERVICE);
      if ($time >= next_report_fs) begin
        report_status();
        next_report_fs = $time + 100 * US_FS;
      end
      idle(150);
    end
  endtask

  // Wait for a cycle after the latest epoch
  task automatic wait_epoch_phase(int at);
    do @(negedge clk); while (ep_cycle.size() == 0 || cycles - ep_cycle[$] != at);
  endtask

  function automatic int first_epoch_from(longint c);
    foreach (ep_cycle[i]) if (ep_cycle[i] >= c) return i;
    return ep_cycle.size();
  endfunction

  function automatic longint last_before(const ref longint q[$], input longint c);
    longint r;
    r = -1;
    foreach (q[i]) if (q[i] < c) r = q[i];
    return r;
  endfunction

  // Status after the update of epoch i
  function automatic bit ep_status(int i, output bit [31:0] sts, output int at);
    longint lo, hi;
    lo = ep_cycle[i] + 64 + 6;
    hi = ep_cycle[i] + LOSS_EPOCH + 64;
    foreach (poll_cycle[k]) begin
      if (poll_cycle[k] >= lo && poll_cycle[k] < hi) begin
        sts = poll_sts[k];
        at = k;
        return 1;
      end
    end
    return 0;
  endfunction

  // Plant residue against the 2.56 ns grid
  function automatic real plant_residue_ps(int i);
    real x;
    x = real'(ep_tod96_ns[i] % 256) * 1000.0 + real'(ep_tod96_frac[i]) * 1000.0 / 4294967296.0;
    x = x - 2560.0 * $floor(x / 2560.0);
    return x >= 1280.0 ? x - 2560.0 : x;
  endfunction

  function automatic longint rsh4(longint x);
    return (x + 8) >>> 4;
  endfunction

  function automatic longint clamp_to(longint x, longint a);
    return x > a ? a : (x < -a ? -a : x);
  endfunction

  // Holdover FFW error for one lock onset
  function automatic longint hold_ffw_error(int onset, int hold_at, int hold_end,
                                            output longint avg_out);
    longint avg, f, worst, e;
    bit [31:0] sts;
    bit locked, known;
    int at;

    avg = ep_ffw[onset-1];
    locked = 1;
    for (int i = onset; i < hold_at; i++) begin
      known = ep_status(i, sts, at);
      if (known) locked = sts[4];
      if (known && sts[2:0] != `MTO_ST_PLL) continue;
      if (!ep_phok[i]) continue;
      if (locked) avg = avg + rsh4(ep_ffw[i] - avg);
      else avg = ep_ffw[i];
    end
    avg_out = avg;

    f = ep_ffw[hold_at-1];
    worst = 0;
    for (int i = hold_at; i < hold_end; i++) begin
      f = f + clamp_to(clamp_to(avg, LOSS_FFW_LIMIT) - f, longint'(FAULT_FFW_DMAX));
      e = ep_ffw[i] - f;
      if (e < 0) e = -e;
      if (e > worst) worst = e;
    end
    return worst;
  endfunction

  // Judge one holdover
  task automatic loss_judge_hold(string what, longint cause_cycle, int want_at, string rule);
    longint hold_irq, avg, best_avg, worst, best, trim_hold, dev, adv, span, bound;
    longint dns;
    real nominal, worst_dev;
    int hold_at, hold_end, unknown, onset_lo, onset_hi, candidates, at, last_locked, trims;
    int trim_changes;
    bit [31:0] sts;
    bit got_trim;

    // Find the entry epoch from irq
    hold_irq = -1;
    foreach (irq_rise_cycles[i]) begin
      if (irq_rise_cycles[i] > cause_cycle) begin
        hold_irq = irq_rise_cycles[i];
        break;
      end
    end
    if (hold_irq < 0) begin
      check(0, $sformatf("%s: holdover interrupt raised", what));
      return;
    end
    hold_at = 0;
    foreach (ep_cycle[i]) if (ep_cycle[i] + 64 <= hold_irq) hold_at = i;
    check(hold_irq - (ep_cycle[hold_at] + 64) <= LOSS_IRQ_SLACK, $sformatf(
          "%s: holdover interrupt %0d cycles after the result of epoch %0d", what,
          hold_irq - (ep_cycle[hold_at] + 64), hold_at));
    check(hold_at == want_at, $sformatf(
          "%s: holdover entered at epoch %0d (number %0d counted from the cause), rule (%s) gives epoch %0d",
          what, hold_at, hold_at - first_epoch_from(cause_cycle) + 1, rule, want_at));

    // Count holdover epochs
    hold_end = hold_at + 1;
    unknown = 0;
    while (hold_end < ep_cycle.size() - 1) begin
      if (ep_status(hold_end, sts, at)) begin
        if (sts[2:0] != `MTO_ST_HOLD) break;
      end else unknown++;
      hold_end++;
    end
    note($sformatf("%s: %0d epochs in holdover (%0d without a poll)", what, hold_end - hold_at,
                   unknown));

    // Find the lock onset
    last_locked = -1;
    for (int i = hold_at - 1; i >= 0; i--) begin
      if (ep_status(i, sts, at) && sts[4]) begin
        last_locked = i;
        break;
      end
    end
    onset_lo = -1;
    onset_hi = last_locked;
    for (int i = last_locked; i >= 1; i--) begin
      if (ep_status(i, sts, at)) begin
        if (sts[4]) onset_hi = i;
        else begin
          onset_lo = i + 1;
          break;
        end
      end
    end
    if (last_locked < 0 || onset_lo < 1) begin
      check(0, $sformatf("%s: lock onset before the loss found in the polls", what));
      return;
    end

    // The polls can leave the onset open by an epoch, so every onset they allow is tried
    best = 64'h7FFF_FFFF_FFFF_FFFF;
    best_avg = 0;
    candidates = 0;
    for (int o = onset_lo; o <= onset_hi; o++) begin
      worst = hold_ffw_error(o, hold_at, hold_end, avg);
      candidates++;
      if (worst < best) begin
        best = worst;
        best_avg = avg;
      end
    end
    check(best <= LOSS_FFW_TOL, $sformatf(
          "%s: FFW in holdover %.4f ppm, %0d LSB from the average of %0d locked epochs (%.4f ppm), %0d allowed, %0d onsets tried",
          what, real'(ep_ffw[hold_at]) * 2.0 ** (-48) * 1.0e6, best, hold_at - onset_hi,
          real'(best_avg) * 2.0 ** (-48) * 1.0e6, LOSS_FFW_TOL, candidates));
    note($sformatf(
         "%s: FFW %.4f ppm before the loss, %.4f ppm at entry, %.4f ppm at the last held epoch, %0d LSB from the average",
         what, real'(ep_ffw[hold_at-1]) * 2.0 ** (-48) * 1.0e6,
         real'(ep_ffw[hold_at]) * 2.0 ** (-48) * 1.0e6,
         real'(ep_ffw[hold_end-1]) * 2.0 ** (-48) * 1.0e6, ep_ffw[hold_end-1] - best_avg));
    if (hold_end < ep_ffw.size())
      check(ep_ffw[hold_end] == ep_ffw[hold_end-1], $sformatf(
            "%s: FFW unchanged by the exit (%0d LSB)", what, ep_ffw[hold_end] - ep_ffw[hold_end-1]));

    // Check the frozen trim
    got_trim = 0;
    trim_hold = 0;
    trims = 0;
    trim_changes = 0;
    foreach (poll_cycle[k]) begin
      if (!poll_has_trim[k] || poll_sts[k][2:0] != `MTO_ST_HOLD) continue;
      if (poll_cycle[k] < ep_cycle[hold_at] + 70) continue;
      if (got_trim && poll_trim[k] != trim_hold) trim_changes++;
      if (!got_trim) trim_hold = poll_trim[k];
      got_trim = 1;
      trims++;
    end
    if (!got_trim) begin
      foreach (poll_cycle[k]) if (poll_has_trim[k] && poll_cycle[k] < ep_cycle[hold_at]) trim_hold = poll_trim[k];
      note($sformatf("%s: no trim read while held, the last one before is used", what));
    end
    check(trim_changes == 0, $sformatf("%s: trim frozen at %0d over %0d readings in holdover", what,
                                       trim_hold, trims));

    // Check TOD advance while held
    nominal = 2.56 * 4294967296.0;
    bound = longint'(FAULT_SLEW_MAX) * 64'd65536 + 4;
    worst_dev = 0.0;
    for (int i = hold_at; i < hold_end && i + 1 < ep_tod60_ns.size(); i++) begin
      span = LOSS_EPOCH - 36;
      dns = ep_tod60_ns[i+1] - ep_tod96_ns[i];
      adv = dns * 64'd4294967296 + ep_tod60_frac[i+1] - ep_tod96_frac[i];
      dev = longint'(real'(adv) - real'(span) * nominal - real'(span) * real'(trim_hold) / 65536.0);
      if ((dev < 0 ? -dev : dev) > (worst_dev < 0.0 ? -worst_dev : worst_dev)) worst_dev = real'(dev);
    end
    check((worst_dev < 0.0 ? -worst_dev : worst_dev) <= real'(bound), $sformatf(
          "%s: TOD in holdover within %.1f ps of nominal plus trim per epoch (worst %.2f ps)", what,
          real'(bound) * 1000.0 / 4294967296.0, worst_dev * 1000.0 / 4294967296.0));
  endtask

  // Wait for lock and alignment
  task automatic loss_recover(string what, longint end_fs, longint limit_fs,
                              output longint aligned_at);
    longint exit_at, locked_at;
    bit [31:0] sts;
    int n;
    exit_at = 0;
    locked_at = 0;
    aligned_at = 0;
    while ($time < end_fs + limit_fs && aligned_at == 0) begin
      loss_serve(2 * US_FS);
      n = poll_sts.size() - 1;
      sts = poll_sts[n];
      if (exit_at == 0 && sts[2:0] != `MTO_ST_HOLD) exit_at = $time;
      if (locked_at == 0 && sts[2:0] == `MTO_ST_PLL && sts[4]) locked_at = $time;
      if (sts[2:0] == `MTO_ST_PLL && sts[4] && sts[5] && sts[7]) aligned_at = $time;
    end
    if (aligned_at == 0) begin
      check(0, $sformatf("%s: locked and aligned within %0d us of the end of the cause", what,
                         limit_fs / US_FS));
      return;
    end
    check(1, $sformatf(
          "%s: out of holdover %.1f us, locked %.1f us, aligned %.1f us after the cause ended",
          what, fs_to_us(exit_at - end_fs), fs_to_us(locked_at - end_fs),
          fs_to_us(aligned_at - end_fs)));
  endtask

  // Judge records and end state
  task automatic loss_final(string what, int min_rx, int min_tx);
    bit [31:0] sts, status;
    real tod_err;
    note(loss_rx_stats.show());
    note(loss_tx_stats.show());
    check(loss_rx_stats.n >= min_rx && loss_rx_stats.over_50 <= loss_rx_stats.n / 1000 &&
              loss_rx_stats.over_200 == 0, $sformatf(
          "RX timestamps before the cause and after recovery: %0d of %0d beyond 50 ps, %0d beyond 200 ps",
          loss_rx_stats.over_50, loss_rx_stats.n, loss_rx_stats.over_200));
    check(loss_tx_stats.n >= min_tx && loss_tx_stats.over_50 <= loss_tx_stats.n / 1000 &&
              loss_tx_stats.over_200 == 0, $sformatf(
          "TX timestamps before the cause and after recovery: %0d of %0d beyond 50 ps, %0d beyond 200 ps",
          loss_tx_stats.over_50, loss_tx_stats.n, loss_tx_stats.over_200));
    check(loss_coarse == 0 && loss_unknown == 0, $sformatf(
          "%0d coarse records scored, %0d records unknown to the plant", loss_coarse, loss_unknown));
    rd(A_SERVO_STS, sts);
    check(sts[2:0] == `MTO_ST_PLL && sts[4] && sts[5], $sformatf(
          "%s: servo locked and aligned at the end (SERVO_STS 0x%08x)", what, sts));
    tod_error(tod_err);
    check(abs_real(tod_err) < 100.0, $sformatf("TOD error at the end %.1f ps", tod_err));
  endtask

  // Check fault-watch limits
  function automatic void loss_limits(string what);
    check(tod_windows > 0 && tod_violations == 0, $sformatf(
          "%s: no TOD step, every 2^N cycles within SLEW_MAX, trim and alignment (%0d of %0d windows beyond, worst %.2f of the limit)",
          what, tod_violations, tod_windows, tod_worst_ratio));
    check(ffw_checked > 0 && ffw_violations == 0, $sformatf(
          "%s: every FFW transfer within FFW_DMAX per epoch (%0d checked, %0d beyond, worst %.2f of the limit)",
          what, ffw_checked, ffw_violations, ffw_worst_ratio));
    note($sformatf("%s: TOD error against master time peaked at %.1f ps", what, tod_err_peak_ps));
  endfunction

  // Lose the reference and recover
  task automatic loss_run(string cause);
    bit [31:0] x[XCNT_N];
    bit [31:0] status;
    longint c0, end_fs, aligned_at, hold_fs, s, c_ir, beat;
    int want_at;
    string rule;

    loss_rx_stats = new("RX timestamps scored");
    loss_tx_stats = new("TX timestamps scored");
    loss_mon_on = 1;
    fault_mon_on = 1;
    fault_bring_up(x);

    // Score locked operation first
    wr(A_IRQ_STATUS, (32'd1 << IRQ_HOLDOVER) | (32'd1 << IRQ_HOLDOVER_EXIT));
    wr(A_IRQ_ENABLE, 32'd1 << IRQ_HOLDOVER);
    score_from.push_back($time);
    score_to.push_back(64'h7FFF_FFFF_FFFF_FFFF);
    loss_serve(60 * US_FS);
    hold_fs = 30 * US_FS;

    // Apply the cause mid-epoch
    case (cause)
      "link": begin
        wait_epoch_phase(500);
        c0 = cycles;
        want_at = ep_cycle.size();
        link_up[0] = 0;
        close_scoring();
        note("link of port 0 down");
        loss_serve(hold_fs);
        link_up[0] = 1;
        end_fs = $time;
        note("link of port 0 up");
        rule = "first epoch at or after the link change";
      end
      "rx_clock": begin
        wait_epoch_phase(500);
        @(negedge rx_clk0);
        rx_clk_run = 0;
        c0 = cycles;
        close_scoring();
        note("RX clock of port 0 stopped");
        loss_serve(hold_fs);
        @(negedge rx_clk0);
        rx_clk_run = 1;
        end_fs = $time;
        note("RX clock of port 0 running again");
        rule = "first epoch at or after stopped rises";
      end
      "rx_range": begin
        wait_epoch_phase(300);
        u_master.pull_fs_per_edge = T_FS * LOSS_PULL_PPM / 1_000_000;
        u_master.pull_from_edge = u_master.rx_edge + 4;
        u_master.pull_to_edge = u_master.pull_from_edge + hold_fs / T_FS;
        while (u_master.rx_edge < u_master.pull_from_edge) @(posedge rx_clk0);
        c0 = cycles;
        close_scoring();
        note($sformatf("RX clock of port 0 pulled by +%0d ppm", LOSS_PULL_PPM));
        while (u_master.rx_edge < u_master.pull_to_edge) loss_serve(US_FS);
        end_fs = $time;
        note("RX clock of port 0 back on the master frequency");
        rule = "first epoch at or after in_range falls";
      end
      "phase": begin
        wait_epoch_phase(300);
        @(posedge hclk);
        hrst <= 1;
        c0 = cycles;
        close_scoring();
        note("helper reset held, no phase samples");
        loss_serve(12 * LOSS_EPOCH_FS);
        @(posedge hclk);
        hrst <= 0;
        end_fs = $time;
        note("helper reset released");
        rule = "eighth PLL epoch without a phase sample";
      end
      default: begin
        wait_epoch_phase(300);
        c0 = cycles;
        u_master.lose_syncs_until_fs = $time - cfg.fiber_ms_fs - cfg.rx_phy_fs +
            (FAULT_TIMEOUT + 6) * LOSS_EPOCH_FS;
        close_scoring();
        note($sformatf("Syncs lost for %0d epochs, EXCH_TIMEOUT %0d", FAULT_TIMEOUT + 6,
                       FAULT_TIMEOUT));
        while ($time < u_master.lose_syncs_until_fs + cfg.fiber_ms_fs + cfg.rx_phy_fs)
          loss_serve(US_FS);
        end_fs = $time;
        note("Syncs resumed");
        rule = "epoch EXCH_TIMEOUT after the last one with an offset";
      end
    endcase

    // Recover and score after alignment
    loss_recover(cause, end_fs, 500 * US_FS, aligned_at);
    if (aligned_at > 0) begin
      score_from.push_back(aligned_at);
      score_to.push_back(64'h7FFF_FFFF_FFFF_FFFF);
    end
    loss_serve(150 * US_FS);

    // Work out the rule's epoch
    case (cause)
      "link": ;
      "rx_clock": begin
        s = -1;
        foreach (stop_rise_cycles[i]) if (stop_rise_cycles[i] > c0 && s < 0) s = stop_rise_cycles[i];
        check(s > 0 && s - c0 >= 64 && s - c0 <= 70, $sformatf(
              "rx_clock: stopped rose %0d core cycles after the last RX edge", s - c0));
        want_at = first_epoch_from(s);
      end
      "rx_range": begin
        c_ir = -1;
        foreach (range_fall_cycles[i])
        if (range_fall_cycles[i] >= c0 && c_ir < 0) c_ir = range_fall_cycles[i];
        beat = longint'(real'(LOSS_EPOCH) / (1.0 + real'(LOSS_PULL_PPM) * 1.0e-6 * real'(LOSS_EPOCH)));
        check(c_ir > 0 && c_ir - c0 <= 4 * beat + 128, $sformatf(
              "rx_range: in_range fell %0d core cycles after the frequency moved, within four beats (%0d)",
              c_ir - c0, 4 * beat + 128));
        want_at = first_epoch_from(c_ir);
      end
      "phase": begin
        s = last_before(ph_sample_cycles, c0 + 200);
        note($sformatf("phase: last phase sample %0d cycles after the helper reset", s - c0));
        want_at = first_epoch_from(s) + 8;
      end
      default: begin
        s = last_before(ofs_cycles, c0 + 4 * LOSS_EPOCH);
        note($sformatf("exch_timeout: last offset %0d cycles after the first lost Sync", s - c0));
        want_at = first_epoch_from(s) + FAULT_TIMEOUT;
      end
    endcase
    loss_judge_hold(cause, c0, want_at, rule);
    check(loss_hold_irqs >= 1, $sformatf("%s: holdover seen in IRQ_STATUS with irq high %0d times",
                                         cause, loss_hold_irqs));
    rd(A_IRQ_STATUS, status);
    check(status[IRQ_HOLDOVER_EXIT], $sformatf("%s: holdover_exit raised (IRQ_STATUS 0x%08x)", cause,
                                               status));
    wr(A_IRQ_ENABLE, 0);
    fault_watch = 0;
    loss_limits(cause);
    traffic_on = 0;
    note("traffic off, draining");
    loss_serve(30 * US_FS);
    loss_final(cause, 20, 10);
  endtask

  // Lock at a slow Sync rate
  task automatic slow_sync_run();
    longint deadline, end_fs;
    int meas_us;
    meas_us = 800;
    void'($value$plusargs("MEAS_US=%d", meas_us));
    note($sformatf("Sync every %0d cycles", cfg.sync_cycles));
    configure(DDMTD_LOG2N);
    commit(0);
    servo_on_fs = $time;
    traffic_on  = 1;
    note("servo on, traffic on");
    acquire_time();
    start_time_loop();
    deadline = $time + 1200 * US_FS;
    while (aligned_fs == 0 && $time < deadline) serve_for(5 * US_FS);
    end_fs = $time + longint'(meas_us) * US_FS;
    while ($time < end_fs) serve_for(5 * US_FS);
    traffic_on = 0;
    note("traffic off, draining");
    serve_for(30 * US_FS);

    check(locked_fs > 0 && aligned_fs > 0, aligned_fs > 0 ? $sformatf(
          "locked %.1f us and aligned %.1f us after servo enable",
          fs_to_us(locked_fs - servo_on_fs), fs_to_us(aligned_fs - servo_on_fs)) :
          "aligned within 1.2 ms of the time loop start");
    check(lock_losses == 0 && align_losses == 0, $sformatf(
          "no loss of lock (%0d) or alignment (%0d) after acquisition", lock_losses, align_losses));
    note(per_stats.show());
    check(per_stats.n >= 10 && per_stats.mean() <= 100.0 && per_stats.mean() >= -100.0, $sformatf(
          "periodic output mean %.2f ps within 100 ps over %0d edges", per_stats.mean(), per_stats.n
          ));
    check(per_stats.n >= 10 && per_stats.peak() <= 400.0 && per_stats.peak() >= -400.0, $sformatf(
          "periodic output peak %.2f ps within 400 ps", per_stats.peak()));
    note(rx_stats.show());
    note(tx_stats.show());
    check(rx_stats.n >= 15 && rx_stats.over_50 <= rx_stats.n / 1000 && rx_stats.over_200 == 0,
          $sformatf("RX timestamps: %0d of %0d beyond 50 ps, %0d beyond 200 ps", rx_stats.over_50,
                    rx_stats.n, rx_stats.over_200));
    check(tx_stats.n >= 50 && tx_stats.over_50 <= tx_stats.n / 1000 && tx_stats.over_200 == 0,
          $sformatf("TX timestamps: %0d of %0d beyond 50 ps, %0d beyond 200 ps", tx_stats.over_50,
                    tx_stats.n, tx_stats.over_200));
    check(rx_coarse_aligned == 0 && rx_unknown == 0 && rx_dup == 0 && tx_unknown == 0 && tx_dup == 0,
          $sformatf("records: %0d coarse, %0d and %0d unknown, %0d and %0d duplicated",
                    rx_coarse_aligned, rx_unknown, tx_unknown, rx_dup, tx_dup));
  endtask

  // Step the master time while aligned
  task automatic align_step_run();
    longint deadline, jump_fs, unlocked_at, relocked_at, realigned_at;
    real kp, slew_ns, lock_ofs_ns, sync_epochs, dreq_epochs, relock_bound, align_bound;
    real r_lock, e_lock, side, over, peak, worst_res, r;
    int k_sync, n_slew, n_filter, align_losses_after, polls_after, first, jump_at, lock_at, align_at;
    bit [31:0] sts;
    string line;

    loss_rx_stats = new("RX timestamps after re-alignment");
    loss_tx_stats = new("TX timestamps after re-alignment");
    configure(DDMTD_LOG2N);
    commit(0);
    servo_on_fs = $time;
    traffic_on  = 1;
    note("servo on, traffic on");
    acquire_time();
    start_time_loop();
    deadline = $time + 1200 * US_FS;
    while (aligned_fs == 0 && $time < deadline) serve_for(5 * US_FS);
    check(aligned_fs > 0, "aligned before the master time jump");
    serve_for(20 * US_FS);
    loss_mon_on = 1;
    loss_serve(20 * US_FS);

    // Jump master time, keep its clock
    cfg.master_t0_fs += LOSS_JUMP_FS;
    jump_fs = $time;
    jump_at = ep_cycle.size();
    note($sformatf("master time jumped by %.3f ns", real'(LOSS_JUMP_FS) * 1.0e-6));

    unlocked_at = 0;
    relocked_at = 0;
    realigned_at = 0;
    lock_at = 0;
    align_at = 0;
    e_lock = 0.0;
    while ($time < jump_fs + 900 * US_FS && realigned_at == 0) begin
      loss_serve(2 * US_FS);
      sts = poll_sts[$];
      if (unlocked_at == 0 && !sts[4]) unlocked_at = $time;
      if (unlocked_at > 0 && relocked_at == 0 && sts[4]) begin
        relocked_at = $time;
        lock_at = ep_tod96_ns.size() - 1;
        tod_error(e_lock);
      end
      if (relocked_at > 0 && sts[4] && sts[5]) begin
        realigned_at = $time;
        align_at = ep_tod96_ns.size() - 1;
      end
    end

    // Exchanges across the jump or the slew pull the filtered delay by up to half the jump,
    // so the re-lock bound includes its decay below LOCK_OFS_THR.
    kp = mto_model_pkg::gain_real(23'(gain_reg(1, 2)));
    slew_ns = real'(32'h0010_0000) / 65536.0;
    lock_ofs_ns = real'(32'h0001_0000) / 65536.0;
    sync_epochs = real'(cfg.sync_cycles + 64) / real'(LOSS_EPOCH);
    dreq_epochs = real'(cfg.dreq_cycles + 256) / real'(LOSS_EPOCH);
    n_slew = int'($ceil(real'(LOSS_JUMP_FS) * 1.0e-6 / slew_ns));
    n_filter = int'($ceil($ln(real'(LOSS_JUMP_FS) * 0.5e-6 / lock_ofs_ns) / -$ln(1.0 - 2.0 ** (-3))));
    k_sync = int'($ceil($ln(real'(LOSS_JUMP_FS) * 1.0e-6 / lock_ofs_ns) / -$ln(1.0 - kp)));
    relock_bound = real'(n_slew) + real'(n_filter) * dreq_epochs + real'(k_sync) * sync_epochs +
        real'(LOSS_LOCK_CNT) + 2.0;
    check(unlocked_at > 0, $sformatf("lock lost %.1f us after the jump", fs_to_us(unlocked_at - jump_fs)));
    check(relocked_at > 0 && real'(relocked_at - jump_fs) <= relock_bound * real'(LOSS_EPOCH_FS),
          $sformatf(
          "locked again %.1f us after the jump, bound %.1f us (%0d epochs of slew, %0d delay samples, %0d Syncs, LOCK_CNT)",
          fs_to_us(relocked_at - jump_fs), relock_bound * fs_to_us(LOSS_EPOCH_FS), n_slew, n_filter,
          k_sync));

    // The time loop still moves the TOD after re-lock, so the re-align bound covers the
    // plant's residue and TOD error at re-lock at ALIGN_MAX per epoch, plus the ALIGN_GAIN tail.
    if (relocked_at > 0) begin
      r_lock = plant_residue_ps(lock_at);
      align_bound = (abs_real(r_lock) + abs_real(e_lock)) / (2560.0 / 512.0) +
          $ceil($ln(4.0) / -$ln(1.0 - 2.0 ** (-3))) + real'(LOSS_LOCK_CNT) + 2.0;
      check(realigned_at > 0 && real'(realigned_at - relocked_at) <= align_bound * real'(LOSS_EPOCH_FS),
            $sformatf(
            "aligned again %.1f us after the jump, %.1f us after re-lock, bound %.1f us (residue %.1f ps and TOD error %.1f ps at re-lock, 5 ps per epoch)",
            fs_to_us(realigned_at - jump_fs), fs_to_us(realigned_at - relocked_at),
            align_bound * fs_to_us(LOSS_EPOCH_FS), r_lock, e_lock));
    end

    // Hold alignment afterwards. The residue may pass zero on the far side, because the
    // phase loop lags the setpoint ramp, but never by enough to leave alignment.
    if (realigned_at > 0) begin
      score_from.push_back(realigned_at);
      score_to.push_back(64'h7FFF_FFFF_FFFF_FFFF);
    end
    first = poll_sts.size();
    loss_serve(150 * US_FS);
    align_losses_after = 0;
    polls_after = 0;
    worst_res = 0.0;
    for (int k = first; k < poll_sts.size(); k++) begin
      if (!poll_has_trim[k]) continue;
      polls_after++;
      if (!poll_sts[k][5]) align_losses_after++;
      if (abs_real(poll_res_ps[k]) > abs_real(worst_res)) worst_res = poll_res_ps[k];
    end
    line = "plant residue every 4 epochs from the jump (ps):";
    for (int i = jump_at; i < ep_tod96_ns.size(); i += 4)
      line = {line, $sformatf(" %.1f", plant_residue_ps(i))};
    note(line);
    if (realigned_at > 0) begin
      side = 0.0;
      for (int i = lock_at; i < align_at; i++) side += plant_residue_ps(i);
      side = side < 0.0 ? -1.0 : 1.0;
      over = 0.0;
      peak = 0.0;
      for (int i = align_at; i < ep_tod96_ns.size(); i++) begin
        r = plant_residue_ps(i);
        if (-side * r > over) over = -side * r;
        if (abs_real(r) > abs_real(peak)) peak = r;
      end
      check(over <= 40.0, $sformatf(
            "after re-alignment the residue overshoots past zero by %.2f ps (ALIGN_THR 10 ps), within UNALIGN_THR 40 ps",
            over));
      check(polls_after > 0 && align_losses_after == 0 && abs_real(peak) <= 40.0, $sformatf(
            "after re-alignment: %0d of %0d polls not aligned, residue peak %.2f ps (plant) and %.2f ps (RESIDUE), UNALIGN_THR 40 ps",
            align_losses_after, polls_after, peak, worst_res));
    end
    traffic_on = 0;
    note("traffic off, draining");
    loss_serve(30 * US_FS);
    loss_final("align_step", 20, 8);
  endtask

  task automatic loss_test_run();
    case (cfg.test)
      "lock_slow_sync":    slow_sync_run();
      "align_step":        align_step_run();
      "loss_link":         loss_run("link");
      "loss_rx_clock":     loss_run("rx_clock");
      "loss_rx_range":     loss_run("rx_range");
      "loss_phase":        loss_run("phase");
      default:             loss_run("exch_timeout");
    endcase
    note($sformatf("simulated %.1f us, %0d core cycles", now_us(), cycles));
    $display("%s: %0d passed, %0d failed", cfg.test, n_pass, n_fail);
    if (n_fail > 0) $fatal(1, "%s failed", cfg.test);
    $finish;
  endtask
