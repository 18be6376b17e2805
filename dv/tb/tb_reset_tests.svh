// Reset and step tests

  localparam bit [11:0] A_OFS_GATE = 12'h0AC;
  localparam longint EDGE_GUARD_FS = 64'd40_000;
  localparam longint US_FS = 64'd1_000_000_000;
  localparam longint STEP_UNITS = 64'd1000 * 64'd65536;

  typedef enum int {
    DIST_CORE,
    DIST_PORT,
    DIST_HELPER,
    DIST_STOP
  } dist_kind_e;

  typedef struct {
    dist_kind_e kind;
    longint on_fs;
    longint off_fs;
    longint poll_fs;
  } dist_window_t;

  // Time of the last RX FIFO level read
  longint rx_poll_fs = 0;

  // Slave TOD error at the RX edge that takes a Sync's SOF word, in fs
  typedef struct {
    longint edge_fs;
    longint lane_fs;
    longint tod_whole[2];
    real tod_sub[2];
    bit either;
  } sync_view_t;

  bit reset_test_on = 0;
  bit master_scoring = 1;
  bit offsets_checked = 0;
  int commits_applied = 0;
  longint lat_from[$];
  longint lat_to[$];
  longint lat_value[$];
  bit recovery_wait = 0;
  bit recovery_aligned = 1;
  longint recovered_fs = 0;
  longint score_from[$];
  longint score_to[$];
  dist_window_t dist_windows[$];
  sync_view_t sync_view[int];
  longint sync_edge[int];
  int sync_seen_count = 0;
  int sync_records[int];
  int dreq_records[int];
  int since_rx_read = 0;
  int since_tx_read = 0;
  int record_unknown = 0;
  int record_bad_fields = 0;
  int own_checked = 0;
  int own_bad = 0;
  int coarse_scored = 0;
  int offsets_seen = 0;
  int offsets_bad = 0;
  longint offset_fs[$];
  real offset_ps[$];
  err_stats scored_rx;
  err_stats scored_tx;
  err_stats own_rx;

  // Core reset watch
  bit core_watch = 0;
  int core_cycles = 0;
  int core_pready_bad = 0;
  int core_ffw_bad = 0;
  int core_tx_bad = 0;

  // RX reset watch
  bit port_watch = 0;
  bit port_post_watch = 0;
  int port_cycles = 0;
  int port_idle_bad = 0;
  int port_pass_checked = 0;
  int port_pass_bad = 0;
  int port_posted = 0;

  function automatic bit reset_test_selected(string name);
    return name == "reset_core" || name == "reset_rx" || name == "reset_helper" ||
        name == "rx_clock_stop" || name == "step_epoch";
  endfunction

  function automatic bit is_start_word(logic [63:0] data, logic [7:0] ctrl);
    return (ctrl[0] && data[7:0] == 8'hFB) || (ctrl[4] && data[39:32] == 8'hFB);
  endfunction

  function automatic real abs_real(real x);
    return x < 0.0 ? -x : x;
  endfunction

  // Read the TOD bus as an error against master time at the latest core edge
  task automatic tod_sample(output longint whole, output real sub, output longint edge_fs);
    edge_fs = longint'(clk_rise_fs);
    whole = longint'(m_tod_sec) * FS_PER_SEC + longint'(m_tod_ns) * FS_PER_NS - edge_fs -
        cfg.master_t0_fs;
    sub = real'(m_tod_frac) * 1.0e6 / 4294967296.0;
  endtask

  // Sample the TOD on both sides of a Sync's SOF edge
  task automatic sample_sync(int seq);
    sync_view_t v;
    longint from_grid, index, wait_fs, edge0, edge1;
    from_grid = truth.sync_arrival[seq] - cfg.master_t0_fs - cfg.fiber_ms_fs - cfg.master_phase_fs;
    index = from_grid / T_FS;
    v.lane_fs = from_grid - index * T_FS;
    v.edge_fs = cfg.master_phase_fs + index * T_FS + cfg.fiber_ms_fs + cfg.rx_phy_fs;
    sync_edge[seq] = v.edge_fs;
    wait_fs = v.edge_fs - EDGE_GUARD_FS - $time;
    if (wait_fs > 0) #(wait_fs);
    tod_sample(v.tod_whole[0], v.tod_sub[0], edge0);
    #(2 * EDGE_GUARD_FS);
    tod_sample(v.tod_whole[1], v.tod_sub[1], edge1);

    // A core edge this close to the RX edge may take either cycle
    v.either = edge0 != edge1;
    sync_view[seq] = v;
  endtask

  // Follow the master's Syncs as they are scheduled, two RX edges ahead of their SOF
  initial begin
    wait (reset_test_on);
    forever begin
      @(posedge rx_clk0);
      while (truth.sync_sent > sync_seen_count) begin
        automatic int seq = sync_seen_count;
        fork
          sample_sync(seq);
        join_none
        sync_seen_count++;
      end
    end
  end

  // Expected offset of a Sync pair in ps, from the plant
  function automatic real sync_tod_error_ps(int seq, int side);
    return (real'(sync_view[seq].tod_whole[side]) + sync_view[seq].tod_sub[side]) / 1000.0;
  endfunction

  function automatic int latest_sync(longint before_fs);
    for (int seq = sync_seen_count - 1; seq >= 0; seq--)
    if (sync_view.exists(seq) && sync_view[seq].edge_fs <= before_fs) return seq;
    return -1;
  endfunction

  // Check every offset the exchange passes to the servo against the plant
  initial begin
    int seq;
    real got_ps, want_ps, err_ps, alt_ps;
    wait (reset_test_on);
    forever begin
      @(posedge dut.ofs_valid);
      @(negedge clk);
      got_ps = real'(longint'(dut.ofs)) * 1000.0 / 65536.0;
      offset_fs.push_back($time);
      offset_ps.push_back(got_ps);
      if (!offsets_checked) continue;

      // Take the latest Sync that reached the exchange
      seq = latest_sync($time - 20 * T_FS);
      if (seq < 0) continue;
      offsets_seen++;
      want_ps = sync_tod_error_ps(seq, 1);
      err_ps  = got_ps - want_ps;
      if (sync_view[seq].either) begin
        alt_ps = got_ps - sync_tod_error_ps(seq, 0);
        if (abs_real(alt_ps) < abs_real(err_ps)) err_ps = alt_ps;
      end
      if (abs_real(err_ps) > 100.0) begin
        offsets_bad++;
        note($sformatf(
             "offset %.1f ps after Sync %0d, plant TOD error %.1f ps", got_ps, seq, want_ps));
      end
    end
  end

  // Watch the outputs while the core reset is applied
  initial begin
    bit sampled;
    wait (reset_test_on);
    forever begin
      wait (core_watch);
      sampled = 0;
      while (core_watch) begin
        @(negedge clk);
        if (!rst) begin
          sampled = 0;
          continue;
        end
        core_cycles++;
        if (pready) core_pready_bad++;

        // Registered outputs follow from the first edge that takes the reset
        if (sampled) begin
          if (m_ffw_valid) core_ffw_bad++;
          for (int p = 0; p < P; p++)
          if ({m_tx_data[64*p+:64], m_tx_ctrl[8*p+:8]} != XIDLE) core_tx_bad++;
        end
        sampled = 1;
      end
    end
  end

  // Watch port 0 towards its MAC around an RX reset
  initial begin
    xword_t hist[$];
    bit held[$];
    wait (reset_test_on);
    forever begin
      wait (port_watch);
      hist.delete();
      held.delete();
      while (port_watch) begin
        @(negedge rx_clk[0]);
        hist.push_back({s_rx0_data, s_rx0_ctrl});
        held.push_back(rx_rst[0]);
        if (hist.size() > 3) begin
          void'(hist.pop_front());
          void'(held.pop_front());
        end
        if (hist.size() < 3) continue;
        if (held[1] && held[2]) begin
          port_cycles++;
          if ({m_rx_data[63:0], m_rx_ctrl[7:0]} != XIDLE) port_idle_bad++;
        end else if (!held[0] && !held[1] && !held[2]) begin
          port_pass_checked++;
          if ({m_rx_data[63:0], m_rx_ctrl[7:0]} != hist[0]) port_pass_bad++;
        end
      end
    end
  end

  // Report every orphan of port 0 as it is counted
  initial begin
    wait (reset_test_on);
    forever begin
      @(posedge dut.cnt_inc_port[8]);
      note("RX_ORPHAN of port 0 counted");
    end
  end

  // Count records posted by port 0 while its RX reset is seen by the core side
  initial begin
    wait (reset_test_on);
    forever begin
      wait (port_post_watch);
      while (port_post_watch) begin
        @(negedge clk);
        if (dut.cnt_inc_port[0]) port_posted++;
      end
    end
  end

  // Record a change of the active RX latency, applied somewhere in a window
  function automatic void lat_change(longint from_fs, longint to_fs, longint value);
    lat_from.push_back(from_fs);
    lat_to.push_back(to_fs);
    lat_value.push_back(value);
  endfunction

  // Find the RX latency a record was formed with, or both candidates near a change
  function automatic void lat_at(longint edge_fs, output longint old_fs, output longint new_fs);
    old_fs = 0;
    new_fs = 0;
    foreach (lat_value[k]) begin
      if (edge_fs >= lat_to[k]) begin
        old_fs = lat_value[k];
        new_fs = lat_value[k];
      end else if (edge_fs >= lat_from[k]) begin
        new_fs = lat_value[k];
      end
    end
  endfunction

  function automatic bit in_score(longint real_fs);
    foreach (score_from[i]) if (real_fs > score_from[i] && real_fs <= score_to[i]) return 1;
    return 0;
  endfunction

  // Check one record against the plant
  function automatic void check_record(bit is_tx, bit [31:0] w[4]);
    logic [93:0] ts;
    int seq;
    bit coarse;
    longint true_fs, ts_whole, own_whole, lat[2];
    real err, own, best, ts_sub;
    sync_view_t v;

    ts = {w[1][15:0], w[2], w[3][29:0], w[1][31:16]};
    seq = int'(w[0][31:16]);
    coarse = w[0][2];
    if (!w[0][3] || w[0][15:8] != cfg.domain || w[0][7:4] != (is_tx ? MSG_DELAY_REQ : MSG_SYNC))
    begin
      record_bad_fields++;
      note($sformatf("%s record with word 0 0x%08x", is_tx ? "TX" : "RX", w[0]));
      return;
    end

    if (is_tx) begin
      since_tx_read++;
      if (!truth.dreq_departure.exists(seq)) begin
        record_unknown++;
        return;
      end
      dreq_records[seq] = dreq_records.exists(seq) ? dreq_records[seq] + 1 : 1;
      true_fs = truth.dreq_departure[seq];
      err = ts_err_ps(ts, true_fs);
      if (master_scoring && in_score(true_fs - cfg.master_t0_fs)) begin
        scored_tx.add(err);
        if (abs_real(err) > 50.0) note($sformatf("TX seq %0d error %.1f ps", seq, err));
      end
      return;
    end

    since_rx_read++;
    if (!truth.sync_arrival.exists(seq)) begin
      record_unknown++;
      return;
    end
    sync_records[seq] = sync_records.exists(seq) ? sync_records[seq] + 1 : 1;
    true_fs = truth.sync_arrival[seq];
    err = ts_err_ps(ts, true_fs);
    if (master_scoring && in_score(true_fs - cfg.master_t0_fs)) begin
      scored_rx.add(err);
      if (coarse) coarse_scored++;
      if (abs_real(err) > 50.0) note($sformatf("RX seq %0d error %.1f ps", seq, err));
    end

    // Compare with the slave's own TOD at the SOF edge, in whole fs first
    if (!sync_view.exists(seq)) return;
    v = sync_view[seq];
    ts_whole = longint'(ts[93:46]) * FS_PER_SEC + longint'(ts[45:16]) * FS_PER_NS;
    ts_sub = real'(ts[15:0]) * 1.0e6 / 65536.0;
    lat_at(v.edge_fs, lat[0], lat[1]);
    best = 1.0e30;
    for (int side = 0; side < 2; side++) begin
      if (side == 0 && !v.either) continue;
      for (int k = 0; k < 2; k++) begin
        own_whole = ts_whole - (v.tod_whole[side] + v.edge_fs + cfg.master_t0_fs) + lat[k] -
            v.lane_fs;
        own = (real'(own_whole) + ts_sub - v.tod_sub[side]) / 1000.0;
        if (abs_real(own) < abs_real(best)) best = own;
      end
    end
    own_checked++;
    own_rx.add(best);

    // A coarse record may be off by up to one and a half cycles
    if (coarse && abs_real(best) > 4000.0) begin
      own_bad++;
      note($sformatf("RX seq %0d (coarse) is %.1f ps from the slave TOD at its SOF edge", seq, best
           ));
    end else if (!coarse && abs_real(best) > 200.0) begin
      own_bad++;
      note($sformatf("RX seq %0d is %.1f ps from the slave TOD at its SOF edge", seq, best));
    end
  endfunction

  // Drain both record FIFOs of port 0 and follow the servo
  task automatic drain_and_poll();
    bit [31:0] lvl, sts, port;
    bit [31:0] w[4];
    for (int dir = 0; dir < 2; dir++) begin
      if (dir == 0) rx_poll_fs = $time;
      rd(dir ? A_TXLVL0 : A_RXLVL0, lvl);
      repeat (int'(lvl[6:0])) begin
        for (int k = 0; k < 4; k++) rd((dir ? A_TXREC0 : A_RXREC0) + 12'(4 * k), w[k]);
        check_record(dir == 1, w);
      end
    end
    rd(A_SERVO_STS, sts);
    rd(A_PORT_STS0, port);
    if (recovery_wait && sts[2:0] == `MTO_ST_PLL && sts[4] && sts[7] &&
        (sts[5] || !recovery_aligned) && port[1] && !port[3]) begin
      recovery_wait = 0;
      recovered_fs  = $time;
      score_from.push_back($time);
      score_to.push_back(64'h7FFF_FFFF_FFFF_FFFF);
    end
  endtask

  task automatic serve_while(longint fs);
    longint stop_fs;
    stop_fs = $time + fs;
    while ($time < stop_fs) begin
      drain_and_poll();
      if ($time >= next_report_fs) begin
        report_status();
        next_report_fs = $time + 100 * US_FS;
      end
      idle(200);
    end
  endtask

  // Stop scoring at the start of a disturbance
  task automatic close_scoring();
    if (score_to.size() > 0 && score_to[$] > $time) score_to[$] = $time;
  endtask

  // Wait until the servo is locked with a valid phase, and score from then on
  task automatic wait_recovery(string what, longint limit_fs, bit need_aligned);
    longint start_fs;
    start_fs = $time;
    recovery_aligned = need_aligned;
    recovery_wait = 1;
    while (recovery_wait && $time < start_fs + limit_fs) serve_while(2 * US_FS);

    // Stay armed after a miss, so a late recovery still starts the scoring
    if (recovery_wait)
      check(0, $sformatf("%s: locked and aligned within %0d us", what, limit_fs / US_FS));
    else if (need_aligned)
      check(1, $sformatf(
            "%s: locked and aligned with a valid phase after %.1f us",
            what,
            real'(recovered_fs - start_fs) * 1.0e-9
            ));
    else
      check(1, $sformatf(
            "%s: locked with a valid phase after %.1f us",
            what,
            real'(recovered_fs - start_fs) * 1.0e-9
            ));
  endtask

  // Commit and keep track of the generation and the RX latency in use
  task automatic commit_tracked(bit with_step, longint lat_fs);
    longint from_fs;
    from_fs = $time - 2 * US_FS;
    commit(with_step);
    if (lat_fs >= 0) lat_change(from_fs, $time + US_FS, lat_fs);
    commits_applied++;
  endtask

  // Step the TOD out from the offsets the block reports, as the firmware does
  task automatic acquire_tracked();
    bit [31:0] sts, count, base, hi, lo;
    longint ofs, settle_fs, deadline, amount;
    int steps;

    steps = 0;
    settle_fs = $time + 20 * US_FS;
    deadline = $time + 1500 * US_FS;
    rd(A_XCNT + 12'd28, base);
    forever begin
      serve_while(4 * US_FS);
      if ($time > deadline) begin
        check(0, "TOD acquired from reported offsets within 1.5 ms");
        return;
      end
      if ($time < settle_fs) continue;
      rd(A_SERVO_STS, sts);
      rd(A_XCNT + 12'd28, count);
      if (count > base + 1) begin
        rd(A_OFFSET_HI, hi);
        rd(A_OFFSET_LO, lo);
        ofs = longint'({hi, lo});
        note($sformatf("offset %.3f ns", real'(ofs) / 65536.0));
        if (ofs < STEP_THR_UNITS && ofs > -STEP_THR_UNITS) break;
        amount = -ofs;
      end else if (sts[6]) begin
        rd(A_BIG_OFS_SEC, hi);
        rd(A_BIG_OFS_NS, lo);
        note($sformatf("big offset %0d s %0d ns", signed'(hi), signed'(lo)));
        amount = -(longint'(signed'(hi)) * 64'd1_000_000_000 + longint'(signed'(lo))) * 65536;
      end else begin
        continue;
      end
      stage_step(amount);
      commit_tracked(1, -1);
      steps++;
      rd(A_XCNT + 12'd28, base);
      settle_fs = $time + 20 * US_FS;
    end
    check(steps > 0 && steps <= 3, $sformatf("TOD acquired with %0d steps", steps));
  endtask

  // Write the step registers for a signed amount in 2^-16 ns
  task automatic stage_step(longint amount);
    localparam longint UNITS_PER_SEC = 64'd1_000_000_000 * 64'd65536;
    longint sec, rem;
    sec = amount / UNITS_PER_SEC;
    rem = amount % UNITS_PER_SEC;
    if (rem < 0) begin
      rem += UNITS_PER_SEC;
      sec -= 1;
    end
    note($sformatf("stage a TOD step of %.3f ns", real'(amount) / 65536.0));
    wr(A_STEP_SEC_HI, 32'(sec >>> 32) & 32'hFFFF);
    wr(A_STEP_SEC_LO, 32'(sec));
    wr(A_STEP_NS, 32'(rem / 65536));
    wr(A_STEP_FRAC, 32'(rem % 65536));
  endtask

  // Bring the block up as the firmware does and wait for lock and alignment
  task automatic bring_up(string what);
    configure(DDMTD_LOG2N);
    commit_tracked(0, cfg.rx_phy_fs);
    servo_on_fs = $time;
    traffic_on  = 1;
    acquire_tracked();
    start_time_loop();
    commits_applied++;
    wait_recovery(what, 900 * US_FS, 1);
  endtask

  // Return at the RX edge that takes the SOF word of the next Sync
  task automatic wait_sync_sof(output int seq);
    int first;
    first = sync_seen_count;
    while (!sync_edge.exists(first)) @(posedge rx_clk0);
    seq = first;
    @(posedge rx_clk0);
    while ($time < sync_edge[seq] - T_FS / 2) @(posedge rx_clk0);
  endtask

  // Run one APB read with its setup phase in the current cycle
  task automatic read_now(input bit [11:0] addr, output bit [31:0] data, output bit ready,
                          output bit err);
    psel <= 1;
    penable <= 0;
    pwrite <= 0;
    paddr <= addr;
    @(posedge clk);
    penable <= 1;
    @(negedge clk);
    data  = prdata;
    ready = pready;
    err   = pslverr;
    @(posedge clk);
    psel <= 0;
    penable <= 0;
  endtask

  // Access the registers right after a reset ends
  task automatic access_after(string what, bit core);
    bit [31:0] id, gen, sts, back;
    bit ready, err;
    read_now(A_ID, id, ready, err);
    check(
        ready && !err && id == 32'h4D54_5031, $sformatf(
        "%s: ID read in the first cycle returns 0x%08x, ready %0d, error %0d", what, id, ready, err
        ));
    if (core) begin
      rd(A_SERVO_STS, sts);
      check(sts == 0, $sformatf("%s: SERVO_STS reads 0x%08x", what, sts));
    end
    rd(A_GEN, gen);
    check(gen == 32'(core ? 0 : commits_applied), $sformatf(
          "%s: GEN reads %0d, %0d commits applied", what, gen, core ? 0 : commits_applied));
    rd(A_COMMIT_STS, sts);
    check(core ? sts == 0 : sts[2:0] == 3'b100, $sformatf("%s: COMMIT_STS reads 0x%08x", what, sts
          ));
    wr(A_OFS_GATE, 32'h0001_2345);
    rd(A_OFS_GATE, back);
    check(back == 32'h0001_2345, $sformatf("%s: OFS_GATE shadow write reads back 0x%08x", what, back
          ));
    wr(A_OFS_GATE, 0);
  endtask

  // Apply the core reset in the middle of a Sync and bring the block up again
  task automatic disturb_core();
    int seq;
    dist_window_t win;

    wait_sync_sof(seq);
    repeat (3) @(posedge rx_clk0);
    @(posedge clk);
    note($sformatf("core reset in Sync %0d", seq));
    close_scoring();
    rst <= 1;
    win.kind    = DIST_CORE;
    win.on_fs   = $time;
    win.poll_fs = rx_poll_fs;
    core_watch = 1;
    repeat (32) @(posedge clk);

    // Release the reset with the first register access in the same cycle
    rst <= 0;
    win.off_fs = $time;
    dist_windows.push_back(win);
    commits_applied = 0;
    since_rx_read   = 0;
    since_tx_read   = 0;
    lat_change(win.on_fs - 2 * US_FS, $time + US_FS, 0);
    access_after("core reset", 1);
    core_watch = 0;
    check(core_cycles >= 32 && core_pready_bad == 0 && core_ffw_bad == 0 && core_tx_bad == 0,
          $sformatf(
          "core reset: over %0d cycles, PREADY high %0d, m_ffw_valid high %0d, TX not Idle %0d",
          core_cycles,
          core_pready_bad,
          core_ffw_bad,
          core_tx_bad
          ));

    // Reconfigure and lock again
    bring_up("after the core reset");
  endtask

  // Apply the RX reset of port 0 for a number of RX cycles
  task automatic pulse_port_reset(string what, int hold);
    dist_window_t win;
    port_watch = 1;
    @(posedge rx_clk0);
    rx_rst[0] <= 1;
    @(posedge rx_clk0);
    win.kind  = DIST_PORT;
    win.on_fs = $time;
    fork
      begin
        repeat (8) @(posedge clk);
        port_post_watch = 1;
      end
    join_none
    repeat (hold - 1) @(posedge rx_clk0);
    rx_rst[0] <= 0;
    @(posedge rx_clk0);
    win.off_fs = $time;
    port_post_watch = 0;
    dist_windows.push_back(win);
    @(posedge clk);
    access_after(what, 0);
    repeat (200) @(posedge rx_clk0);
    port_watch = 0;
  endtask

  // Reset port 0 in the middle of a long frame with a Sync right behind it, then in a Sync
  task automatic disturb_port();
    int seq;

    do
      @(posedge rx_clk0);
    while (!(is_start_word(
        s_rx0_data, s_rx0_ctrl
    ) && u_master.word_q.size() >= 24));
    note($sformatf("RX reset in a frame of %0d more words", u_master.word_q.size()));
    close_scoring();

    // Make the master send a Sync as soon as the frame ends
    u_master.next_sync_fs = 0;
    repeat (6) @(posedge rx_clk0);
    pulse_port_reset("RX reset in a long frame", 10);
    serve_while(40 * US_FS);

    wait_sync_sof(seq);
    repeat (3) @(posedge rx_clk0);
    note($sformatf("RX reset in Sync %0d", seq));
    pulse_port_reset("RX reset in a Sync", 6);
    check(port_cycles > 0 && port_idle_bad == 0, $sformatf(
          "RX reset: %0d of %0d words towards the MAC not Idle", port_idle_bad, port_cycles));
    check(port_pass_checked > 0 && port_pass_bad == 0, $sformatf(
          "RX reset: %0d of %0d pass-through words differ", port_pass_bad, port_pass_checked));
    check(port_posted == 0, $sformatf("RX reset: %0d records posted by port 0 in reset", port_posted
          ));
  endtask

  // Hold the helper reset long enough for the phase to be lost
  task automatic disturb_helper();
    int seq, during;
    longint on_fs, drop_fs, back_fs, valid_fs;
    dist_window_t win;

    wait_sync_sof(seq);
    @(posedge hclk);
    note($sformatf("helper reset after Sync %0d", seq));
    close_scoring();
    hrst <= 1;
    on_fs   = $time;
    during  = 0;
    drop_fs = 0;
    while ($time < on_fs + 12 * US_FS) begin
      @(negedge clk);
      if ($time > on_fs + US_FS && dut.ph_sample[0]) during++;
      if (drop_fs == 0 && !dut.ph_ok[0]) drop_fs = $time;
    end
    @(posedge hclk);
    hrst <= 0;
    win.kind   = DIST_HELPER;
    win.on_fs  = on_fs;
    win.off_fs = $time;
    dist_windows.push_back(win);
    @(posedge clk);
    access_after("helper reset", 0);
    check(during == 0, $sformatf("helper reset: %0d phase samples while held", during));
    if (drop_fs == 0) check(0, "helper reset: phase marked invalid while held");
    else
      check(drop_fs - on_fs < 8 * US_FS, $sformatf(
            "helper reset: phase marked invalid %.2f us after the reset",
            real'(drop_fs - on_fs) * 1.0e-9
            ));

    // Follow the phase as the samples come back
    back_fs  = 0;
    valid_fs = 0;
    while ($time < win.off_fs + 40 * US_FS && valid_fs == 0) begin
      @(negedge clk);
      if (back_fs == 0 && dut.ph_sample[0]) back_fs = $time;
      if (valid_fs == 0 && dut.ph_ok[0]) valid_fs = $time;
    end
    if (back_fs == 0) check(0, "helper reset: phase samples resume within 40 us of release");
    else
      check(back_fs - win.off_fs < 8 * US_FS, $sformatf(
            "helper reset: first phase sample %.2f us after release",
            real'(back_fs - win.off_fs) * 1.0e-9
            ));
    if (valid_fs == 0) note("phase not valid 40 us after release");
    else
      note($sformatf(
           "phase valid again %.2f us after release", real'(valid_fs - win.off_fs) * 1.0e-9));
  endtask

  // Stop the RX clock in the middle of a Sync for some microseconds
  task automatic disturb_clock();
    int seq, cycles_to_stop;
    longint last_fs, last_count;
    dist_window_t win;
    bit [31:0] port;
    bit seen;

    wait_sync_sof(seq);
    repeat (3) @(posedge rx_clk0);
    last_fs = $time;
    last_count = u_osc.clk_rise_count;
    @(negedge rx_clk0);
    rx_clk_run = 0;
    note($sformatf("RX clock stopped in Sync %0d", seq));
    close_scoring();

    // The port must report the stop 66 to 69 core cycles after its last edge
    seen = 0;
    cycles_to_stop = 0;
    repeat (200) begin
      @(negedge clk);
      if (!seen && dut.stopped[0]) begin
        seen = 1;
        cycles_to_stop = int'(u_osc.clk_rise_count - last_count);
      end
    end
    check(seen && cycles_to_stop >= 66 && cycles_to_stop <= 69, $sformatf(
          "RX clock stop reported after %0d core cycles", cycles_to_stop));
    rd(A_PORT_STS0, port);
    check(port[3] && !port[1], $sformatf("PORT_STS reads 0x%08x while stopped", port));

    while ($time < last_fs + 4 * US_FS) @(negedge rx_clk0);
    rx_clk_run = 1;
    @(posedge rx_clk0);
    win.kind   = DIST_STOP;
    win.on_fs  = last_fs;
    win.off_fs = $time;
    dist_windows.push_back(win);
    note("RX clock running again");
    @(posedge clk);
    access_after("RX clock restart", 0);
  endtask

  // Step the TOD at epochs chosen so that a Sync SOF falls at a set cycle around the step
  task automatic step_epochs();
    int targets[6] = '{-3, 1, 16, 17, 18, 19};
    longint epoch_cycle, epoch_fs, period_fs, epoch_target, target_fs, index, amount, commit_fs;
    longint step_cycle, last_epoch, edge_fs, before_ps_fs;
    int seq, achieved, first_after;
    real before_ps, after_ps;
    bit [31:0] sts;

    // Turn the time loop and the alignment off so that every step stays in the TOD
    wr(A_CTRL, 32'h1);
    commit_tracked(0, -1);
    master_scoring = 0;
    close_scoring();
    serve_while(40 * US_FS);
    offsets_checked = 1;
    serve_while(30 * US_FS);

    for (int i = 0; i < 6; i++) begin
      amount = (i % 2 == 0) ? STEP_UNITS : -STEP_UNITS;
      stage_step(amount);

      // Measure the epoch grid over one epoch
      do @(negedge clk); while (!dut.epoch);
      epoch_cycle = cycles;
      epoch_fs = longint'(clk_rise_fs);
      do @(negedge clk); while (!dut.epoch);
      check(cycles - epoch_cycle == (64'd1 << DDMTD_LOG2N), $sformatf(
            "epochs %0d cycles apart", cycles - epoch_cycle));
      period_fs = (longint'(clk_rise_fs) - epoch_fs) >>> DDMTD_LOG2N;
      epoch_cycle = cycles;
      epoch_fs = longint'(clk_rise_fs);

      // Aim the SOF edge of a Sync at cycle E + target of the epoch E that applies the step
      epoch_target = epoch_cycle + 2 * (64'd1 << DDMTD_LOG2N);
      target_fs = epoch_fs + (epoch_target - epoch_cycle + targets[i]) * period_fs;
      index = (target_fs - cfg.master_phase_fs - cfg.fiber_ms_fs - cfg.rx_phy_fs + T_FS - 1) / T_FS;
      u_master.next_sync_fs = cfg.master_phase_fs + (index - 1) * T_FS;

      // Request the step within the epoch before it
      commit_fs = epoch_fs + (epoch_target - epoch_cycle) * period_fs - US_FS;
      while ($time < commit_fs) @(negedge clk);
      wr(A_COMMIT, 32'h3);
      rd(A_COMMIT_STS, sts);
      check(sts[0], $sformatf("step %0d: commit pending (COMMIT_STS 0x%08x)", i, sts));

      // Find the epoch and the cycle of the step
      last_epoch = 0;
      step_cycle = 0;
      while (step_cycle == 0 && $time < commit_fs + 10 * US_FS) begin
        @(negedge clk);
        if (dut.epoch) last_epoch = cycles;
        if (dut.step_valid) step_cycle = cycles;
      end
      check(last_epoch == epoch_target && step_cycle == last_epoch + 2, $sformatf(
            "step %0d: step_valid in cycle %0d, epoch %0d, target epoch %0d",
            i,
            step_cycle,
            last_epoch,
            epoch_target
            ));
      commits_applied++;

      // Report where the Sync landed against the step once it has been scheduled
      idle(200);
      seq = sync_seen_count - 1;
      achieved = 0;
      if (seq >= 0) begin
        edge_fs  = sync_view.exists(seq) ? sync_view[seq].edge_fs : 0;
        achieved = int'((edge_fs - epoch_fs) / period_fs - (epoch_target - epoch_cycle));
      end
      note($sformatf(
           "step %0d of %.0f ns: Sync %0d SOF in cycle E + %0d, aimed at E + %0d",
           i,
           real'(amount) / 65536.0,
           seq,
           achieved,
           targets[i]
           ));
      if (seq >= 0 && sync_view.exists(seq) && sync_view[seq].either)
        note("that SOF edge is within 40 ps of a core edge, so either cycle is accepted");

      // Compare the offsets either side of the step
      before_ps = 0.0;
      before_ps_fs = 0;
      foreach (offset_fs[k])
      if (offset_fs[k] < $time) begin
        before_ps = offset_ps[k];
        before_ps_fs = offset_fs[k];
      end
      first_after = offset_fs.size();
      serve_while(45 * US_FS);
      check(offset_fs.size() > first_after && before_ps_fs > 0, $sformatf(
            "step %0d: offsets before and after the step", i));
      if (offset_fs.size() > first_after) begin
        after_ps = offset_ps[first_after];
        check(abs_real(after_ps - before_ps - real'(amount) * 1000.0 / 65536.0) < 100.0, $sformatf(
              "step %0d: first offset after the step %.1f ps, last before %.1f ps",
              i,
              after_ps,
              before_ps
              ));
      end
    end
  endtask

  // Judge the records of every Sync and Delay_Req against the disturbances
  task automatic check_sync_records();
    int got, missing, extra, lost_ok, kept_ok, want;
    longint edge_fs, end_fs, depart_fs, cut_fs;

    missing = 0;
    extra   = 0;
    lost_ok = 0;
    kept_ok = 0;
    for (int s = 0; s < truth.sync_sent; s++) begin
      if (!sync_view.exists(s)) begin
        missing++;
        continue;
      end
      edge_fs = sync_view[s].edge_fs;
      end_fs = edge_fs + 8 * T_FS;

      // 1 needs one record, 0 none, and -1 allows either
      want = 1;
      foreach (dist_windows[k]) begin
        dist_window_t w;
        w = dist_windows[k];
        case (w.kind)
          // A core reset flushes the records that arrived after the last FIFO poll
          DIST_CORE: begin
            if (edge_fs > (w.poll_fs < w.on_fs ? w.poll_fs : w.on_fs) - 3 * US_FS &&
                edge_fs < w.off_fs + US_FS)
              want = -1;
          end
          DIST_PORT, DIST_STOP: begin
            // A stop keeps the word of its last edge, a reset loses the word of its first edge
            cut_fs = w.kind == DIST_STOP ? w.on_fs + T_FS / 2 : w.on_fs - T_FS / 2;
            if (edge_fs > cut_fs && edge_fs < w.off_fs - T_FS / 2) want = 0;
            else if (edge_fs <= cut_fs && end_fs > cut_fs) want = 0;
            else if (end_fs <= cut_fs && end_fs > cut_fs - 200 * 64'd1_000_000 && want == 1)
              want = -1;
          end
          default:   ;
        endcase
      end
      got = sync_records.exists(s) ? sync_records[s] : 0;
      if (want == 1 && got != 1) begin
        note($sformatf("Sync %0d has %0d records, expected one", s, got));
        if (got == 0) missing++;
        else extra++;
      end else if (want == 0 && got != 0) begin
        note($sformatf("Sync %0d has %0d records, expected none", s, got));
        extra++;
      end else if (want == -1 && got > 1) begin
        extra++;
      end else if (want == 0 || (want == -1 && got == 0)) begin
        note($sformatf("Sync %0d has no record, as its disturbance allows", s));
        lost_ok++;
      end else if (want == -1) begin
        note($sformatf("Sync %0d has its record, as its disturbance allows", s));
        kept_ok++;
      end
    end
    check(missing == 0 && extra == 0, $sformatf(
          "RX records: %0d Syncs, %0d missing, %0d extra, %0d lost and %0d kept as the resets allow",
          truth.sync_sent,
          missing,
          extra,
          lost_ok,
          kept_ok
          ));

    missing = 0;
    extra   = 0;
    foreach (truth.dreq_departure[s]) begin
      depart_fs = truth.dreq_departure[s] - cfg.master_t0_fs;
      want = 1;
      foreach (dist_windows[k])
      if (dist_windows[k].kind == DIST_CORE && depart_fs > dist_windows[k].on_fs - 3 * US_FS &&
          depart_fs < dist_windows[k].off_fs + US_FS)
        want = -1;
      got = dreq_records.exists(s) ? dreq_records[s] : 0;
      if (want == 1 && got == 0) missing++;
      if (got > 1) extra++;
    end
    check(missing == 0 && extra == 0 && record_unknown == 0 && record_bad_fields == 0, $sformatf(
          "TX records: %0d Delay_Req at the MDI, %0d missing, %0d extra; %0d unknown and %0d malformed records",
          truth.dreq_seen,
          missing,
          extra,
          record_unknown,
          record_bad_fields
          ));
  endtask

  // Check the counters of port 0 against the records read since the last core reset
  task automatic check_port_counters(int bad_frames);
    bit [31:0] c[13];
    bit [31:0] x[ 8];
    bit [31:0] rx_lvl, tx_lvl;
    string s;

    for (int k = 0; k < 13; k++) rd(A_CNT0 + 12'(4 * k), c[k]);
    for (int k = 0; k < 8; k++) rd(A_XCNT + 12'(4 * k), x[k]);
    rd(A_RXLVL0, rx_lvl);
    rd(A_TXLVL0, tx_lvl);
    s = "counters port 0:";
    foreach (c[k]) s = {s, $sformatf(" %0d", c[k])};
    note(s);
    s = "exchange counters:";
    foreach (x[k]) s = {s, $sformatf(" %0d", x[k])};
    note(s);
    check(
        c[0] == c[2] + rx_lvl + c[1] && c[1] == 0, $sformatf(
        "RX seen %0d = read %0d + waiting %0d + dropped %0d, none dropped", c[0], c[2], rx_lvl, c[1]
        ));
    check(c[2] == since_rx_read, $sformatf(
          "RX_READ %0d equals records read since the core reset %0d", c[2], since_rx_read));
    check(c[9] == c[11] + tx_lvl + c[10] && c[10] == 0, $sformatf(
          "TX seen %0d = read %0d + waiting %0d + dropped %0d, none dropped",
          c[9],
          c[11],
          tx_lvl,
          c[10]
          ));
    check(c[11] == since_tx_read, $sformatf(
          "TX_READ %0d equals records read since the core reset %0d", c[11], since_tx_read));
    check(c[5] == 0 && c[6] == 0 && c[12] == 0, $sformatf(
          "no runt (%0d), malformed (%0d) or bad TX (%0d) frames", c[5], c[6], c[12]));
    if (bad_frames >= 0)
      check(c[3] + c[4] == 32'(bad_frames) && c[8] == 0, $sformatf(
            "RX bad FCS %0d + abort %0d equals %0d broken frames, orphans %0d",
            c[3],
            c[4],
            bad_frames,
            c[8]
            ));
    else
      check(c[3] == 0 && c[4] == 0 && c[8] <= 1, $sformatf(
            "RX bad FCS %0d, abort %0d, orphans %0d (one frame may straddle the flush)",
            c[3],
            c[4],
            c[8]
            ));
  endtask

  // Run the reset or step test named by +TEST
  task automatic reset_test_run();
    real tod_err;
    bit [31:0] sts;
    bit is_step;
    int min_rx, min_tx;

    scored_rx = new("RX timestamps while locked");
    scored_tx = new("TX timestamps while locked");
    own_rx = new("RX timestamps against the slave's own TOD");
    reset_test_on = 1;
    is_step = cfg.test == "step_epoch";
    bring_up("first lock");
    serve_while(30 * US_FS);

    case (cfg.test)
      "reset_core":    disturb_core();
      "reset_rx":      disturb_port();
      "reset_helper":  disturb_helper();
      "rx_clock_stop": disturb_clock();
      default:         step_epochs();
    endcase

    // Recover without further commands, except after a core reset
    if (!is_step && cfg.test != "reset_core")
      wait_recovery("after the disturbance", 400 * US_FS, 1);
    serve_while(120 * US_FS);
    rd(A_SERVO_STS, sts);
    if (is_step)
      check(sts[2:0] == `MTO_ST_PLL && sts[4], $sformatf(
            "servo in phase lock at the end (SERVO_STS 0x%08x)", sts));
    else
      check(sts[2:0] == `MTO_ST_PLL && sts[4] && sts[5], $sformatf(
            "servo in phase lock and aligned at the end (SERVO_STS 0x%08x)", sts));
    tod_error(tod_err);
    check(abs_real(tod_err) < 400.0, $sformatf("TOD error at the end %.1f ps", tod_err));

    traffic_on = 0;
    note("traffic off, draining");
    serve_while(30 * US_FS);

    // Judge the timestamps and the records, where the step test scores only before its steps
    min_rx = is_step ? 5 : 20;
    min_tx = is_step ? 1 : 5;
    note(scored_rx.show());
    note(scored_tx.show());
    note(own_rx.show());
    check(
        scored_rx.n >= min_rx && scored_rx.over_50 <= scored_rx.n / 1000 && scored_rx.over_200 == 0,
        $sformatf(
        "RX timestamps while locked: %0d of %0d beyond 50 ps, %0d beyond 200 ps",
        scored_rx.over_50,
        scored_rx.n,
        scored_rx.over_200
        ));
    check(
        scored_tx.n >= min_tx && scored_tx.over_50 <= scored_tx.n / 1000 && scored_tx.over_200 == 0,
        $sformatf(
        "TX timestamps while locked: %0d of %0d beyond 50 ps, %0d beyond 200 ps",
        scored_tx.over_50,
        scored_tx.n,
        scored_tx.over_200
        ));
    check(coarse_scored == 0, $sformatf("%0d coarse RX records while locked", coarse_scored));
    check(own_checked >= 50 && own_bad == 0, $sformatf(
          "%0d of %0d RX records off the slave TOD at their SOF edge", own_bad, own_checked));
    if (is_step)
      check(offsets_seen >= 10 && offsets_bad == 0, $sformatf(
            "%0d of %0d offsets differ from the plant's TOD error by more than 100 ps",
            offsets_bad,
            offsets_seen
            ));
    check_sync_records();
    case (cfg.test)
      "reset_core":    check_port_counters(-1);
      "rx_clock_stop": check_port_counters(1);
      default:         check_port_counters(0);
    endcase

    note($sformatf("simulated %.1f us, %0d core cycles", now_us(), cycles));
    $display("%s: %0d passed, %0d failed", cfg.test, n_pass, n_fail);
    if (n_fail > 0) $fatal(1, "%s failed", cfg.test);
    $finish;
  endtask
