// Reconfiguration tests

  localparam int RC_EPOCH_I = 1 << DDMTD_LOG2N;
  localparam longint RC_EPOCH = 64'd1 << DDMTD_LOG2N;
  localparam real RC_T32 = 2.56 * 4294967296.0;
  localparam int RC_POST_PHASE = 100;
  localparam int RC_PRE_PHASE = RC_EPOCH_I - 40;
  localparam longint RC_NS_UNITS = 64'd65536;
  localparam longint RC_CONT_UNITS = 64'd65536;
  localparam longint RC_US = 64'd1_000_000_000;

  // Second master link on port 1, traceable to the same grandmaster
  localparam longint RC_FIBER1_MS_FS = 64'd3_300_000_000;
  localparam longint RC_FIBER1_SM_FS = 64'd3_303_000_000;
  localparam longint RC_RX_PHY1_FS = 64'd38_250_000;
  localparam longint RC_TX_PHY1_FS = 64'd31_125_000;
  localparam bit [63:0] RC_MASTER1_ID = 64'h0011_22FF_FE77_8899;
  localparam bit [15:0] RC_MASTER1_PORT = 16'd3;
  localparam int RC_L1 = P > 1 ? 1 : 0;

  typedef struct {
    longint slew_max;
    longint trim_max;
    longint align_max;
    longint ffw_dmax;
  } rc_limits_t;

  typedef struct {
    bit [31:0] freq_kp;
    bit [31:0] freq_ki;
    bit [31:0] time_kp;
    bit [31:0] time_ki;
  } rc_gains_t;

  // One epoch as the firmware reads it, before the epoch and after its update
  typedef struct {
    bit pre_ok;
    bit post_ok;
    longint post_fs;
    bit [31:0] sts;
    bit [31:0] gen;
    bit [31:0] irq_status;
    longint phase_err;
    longint ffw;
    longint trim;
    bit pstep_ok;
    longint pstep;
    longint residue;
    bit [31:0] xcnt_pre;
    bit [31:0] xcnt_post;
    longint ofs_pre;
    longint ofs_post;
    bit [31:0] cand_sts;
    bit [31:0] cxcnt_pre;
    longint cofs_pre;
  } rc_epoch_t;

  bit rc_on = 0;
  bit rc_tod_armed = 0;
  bit rc_ffw_armed = 0;
  bit rc_score = 0;
  bit rc_read_pstep = 0;
  bit rc_link1 = 0;
  bit rc_watch_lock = 0;
  bit rc_watch_align = 0;
  bit rc_trace = 0;
  longint rc_e0 = -1;
  int rc_off_grid = 0;
  rc_limits_t rc_lim;
  rc_limits_t rc_lim_prev;
  longint rc_lim_prev_until = 0;
  rc_gains_t rc_active;
  rc_gains_t rc_pending;
  bit rc_commit_pending = 0;
  longint rc_applied_epoch = -1;
  rc_epoch_t rc_ep[longint];
  longint rc_next_report_fs = 0;

  // Monitor results
  longint rc_cyc_checked = 0;
  longint rc_win_checked = 0;
  int rc_cyc_bad = 0;
  int rc_win_bad = 0;
  int rc_tod_jumps = 0;
  real rc_worst_cyc = 0.0;
  real rc_worst_win = 0.0;
  real rc_worst_win_slew = 0.0;
  real rc_worst_err_move = 0.0;
  real rc_worst_err_bound = 0.0;
  int rc_err_move_bad = 0;
  longint rc_err_fs = 0;
  longint rc_err_out_fs = 0;
  longint rc_settle_fs = 100_000;
  longint rc_ffw_worst_change = 0;
  longint rc_change_fs = 0;
  bit rc_changing = 0;
  int rc_ffw_epochs = 0;
  int rc_ffw_bad = 0;
  longint rc_ffw_worst = 0;
  int rc_ffw_hold_bad = 0;
  longint rc_ffw_last = 0;

  // Model checks of the loops from the firmware's reads
  int rc_ffw_model_ok = 0;
  int rc_ffw_model_bad = 0;
  int rc_trim_model_ok = 0;
  int rc_trim_model_bad = 0;
  int rc_lock_drops = 0;
  int rc_align_drops = 0;
  int rc_pstep_unreadable = 0;
  int rc_pstep_rate_bad = 0;
  longint rc_pstep_rate_worst = 0;

  // Servo model fed with the reported phase errors
  mto_model_pkg::servo_model rc_model;
  mto_model_pkg::servo_cfg_t rc_model_cfg;
  mto_model_pkg::servo_cfg_t rc_model_next;
  bit rc_model_want = 0;
  bit rc_model_on = 0;
  int rc_model_lost = 0;
  longint rc_model_hits[$];
  int rc_step_checked = 0;
  int rc_step_bad = 0;
  longint rc_step_worst = 0;

  // Offsets as the firmware sees them
  longint rc_ofs_fs[$];
  longint rc_ofs_val[$];

  // Records
  err_stats rc_rx[2];
  err_stats rc_tx[2];
  err_stats rc_per;
  int rc_rec_read = 0;
  int rc_rec_unknown = 0;
  int rc_rec_coarse = 0;
  longint rc_pps_fs[$];

  // Second link truth
  longint rc_l1_arrival[int];
  longint rc_l1_departure[int];
  int rc_l1_sync_sent = 0;
  int rc_l1_resp_sent = 0;
  int rc_l1_dreq_sent = 0;
  int rc_l1_dreq_seen = 0;

  function automatic bit reconfig_test_selected(string name);
    return name.len() > 8 && name.substr(0, 8) == "reconfig_";
  endfunction

  function automatic longint rc_abs(longint x);
    return x < 0 ? -x : x;
  endfunction

  function automatic real rc_absr(real x);
    return x < 0.0 ? -x : x;
  endfunction

  function automatic longint rc_max(longint a, longint b);
    return a > b ? a : b;
  endfunction

  // Limits in force for the monitor, the looser of old and new just after a change
  function automatic rc_limits_t rc_limits_now();
    rc_limits_t l;
    l = rc_lim;
    if (cycles < rc_lim_prev_until) begin
      l.slew_max  = rc_max(l.slew_max, rc_lim_prev.slew_max);
      l.trim_max  = rc_max(l.trim_max, rc_lim_prev.trim_max);
      l.align_max = rc_max(l.align_max, rc_lim_prev.align_max);
      l.ffw_dmax  = rc_max(l.ffw_dmax, rc_lim_prev.ffw_dmax);
    end
    return l;
  endfunction

  function automatic void rc_set_limits(rc_limits_t l);
    rc_lim_prev = rc_lim;
    rc_lim = l;
    rc_lim_prev_until = cycles + 3 * RC_EPOCH;
  endfunction

  // Difference of two TOD bus values in 2^-32 ns, refused beyond one second
  function automatic bit rc_tod_diff(longint s1, longint n1, longint f1, longint s0, longint n0,
                                     longint f0, output longint d);
    longint ds;
    ds = s1 - s0;
    d  = 0;
    if (ds > 1 || ds < -1) return 0;
    d = ((ds * 64'd1_000_000_000 + n1 - n0) <<< 32) + f1 - f0;
    return 1;
  endfunction

  function automatic longint rc_epoch_of(longint cycle);
    return (cycle - rc_e0) / RC_EPOCH;
  endfunction

  function automatic longint rc_epoch_cycle(longint index);
    return rc_e0 + index * RC_EPOCH;
  endfunction

  // Follow the frequency loop with the servo model
  function automatic void rc_model_judge(longint k);
    rc_epoch_t e, p;
    mto_model_pkg::servo_cfg_t c;
    mto_model_pkg::servo_port_t port;
    mto_model_pkg::servo_in_t in;
    mto_model_pkg::servo_out_t o;
    bit locked, prev_ok, prev_locked;
    longint step;

    e = rc_ep[k];
    p = '{default: 0};
    locked = e.sts[2:0] == 3'd2 && e.sts[4];
    prev_ok = rc_ep.exists(k - 1) && rc_ep[k-1].post_ok;
    if (prev_ok) p = rc_ep[k-1];
    prev_locked = prev_ok && p.sts[2:0] == 3'd2 && p.sts[4];
    c = rc_model_cfg;
    c.freq_kp = 23'(rc_active.freq_kp);
    c.freq_ki = 23'(rc_active.freq_ki);

    // Seed only from an update that neither limit touched, because only then is I_f the FFW less
    // the proportional term
    if (!rc_model_on) begin
      if (!locked || !prev_locked || rc_abs(e.ffw - p.ffw) >= longint'(c.ffw_dmax) ||
          rc_abs(e.ffw) >= longint'(c.ffw_max) * 256)
        return;
      rc_model = new(DDMTD_LOG2N);
      rc_model.state = mto_model_pkg::ST_PLL;
      rc_model.ffw = 40'(e.ffw);
      rc_model.i_f = 64'(e.ffw - longint'(mto_model_pkg::gain(c.freq_kp, e.phase_err)));
      rc_model.e_p = 32'(e.phase_err);
      rc_model.kp_p = c.freq_kp;
      rc_model_on = 1;
      note($sformatf("epoch %0d: servo model seeded with FFW %0d and I_f %0d", k, e.ffw,
                     rc_model.i_f));
      return;
    end

    // Stop at the first epoch the model cannot follow
    if (!locked || !prev_ok) begin
      rc_model_lost++;
      rc_model_on = 0;
      note($sformatf("epoch %0d: servo model stopped, %s (SERVO_STS 0x%08x)", k,
                     prev_ok ? "no phase-locked update" : "epoch before not read", e.sts));
      return;
    end

    // Give the model the phase that yields the reported e, since the firmware cannot see ph
    port.ph = rc_model.sp - 32'(e.phase_err);
    port.ph_ok = 1;
    port.link = 1;
    port.stopped = 0;
    port.in_range = 1;
    port.fdet_new = 0;
    port.fdet = 0;
    port.ph_sample = 1;
    foreach (in.port[i]) in.port[i] = port;
    in.ref_old = 0;
    in.ref_new = 0;
    in.handover = 0;
    in.res = 0;
    in.ofs_new = 0;
    in.ofs = 0;
    o = rc_model.step(in, c);

    // Compare the FFW and its step
    step = e.ffw - p.ffw;
    if (longint'(o.ffw) == e.ffw) begin
      rc_ffw_model_ok++;
    end else begin
      rc_ffw_model_bad++;
      if (rc_ffw_model_bad <= 5)
        note($sformatf("epoch %0d: FFW %0d, model %0d from e %0d (FFW_DMAX %0d, clamp %0d)", k,
                       e.ffw, o.ffw, e.phase_err, c.ffw_dmax, rc_model.hit_ffw_dmax));
    end
    rc_step_checked++;
    if (rc_abs(step) > rc_step_worst) rc_step_worst = rc_abs(step);
    if (rc_abs(step) > longint'(c.ffw_dmax)) begin
      rc_step_bad++;
      if (rc_step_bad <= 5)
        note($sformatf("epoch %0d: FFW step %0d LSB beyond FFW_DMAX %0d", k, step, c.ffw_dmax));
    end
    if (rc_model.hit_ffw_dmax) begin
      rc_model_hits.push_back(k);
      note($sformatf("epoch %0d: FFW step %0d LSB held at FFW_DMAX, phase error %.2f ps%s", k, step,
                     real'(e.phase_err) * 2560.0 / 4294967296.0,
                     rc_model.held_i_f ? ", I_f held" : ""));
    end
  endfunction

  // Pending step drained per cycle, in 2^-32 ns
  function automatic longint rc_cp(longint slew_max);
    longint cp;
    cp = (slew_max << 15) >> DDMTD_LOG2N;
    return cp < 1 ? 1 : cp;
  endfunction

  // Watch the TOD bus and the FFW port in every cycle
  initial begin
    longint ring_sec[RC_EPOCH_I];
    longint ring_ns[RC_EPOCH_I];
    longint ring_frac[RC_EPOCH_I];
    longint ring_edge[RC_EPOCH_I];
    longint sec, ns, frac, edge_fs, psec, pns, pfrac, d, ffw, ffw_prev_epoch, data_prev;
    longint pos, fill, phase, bound_ffw;
    real excess, bound, slew_c, trim_c, align_c, slew_w, trim_w, move_fs, drift_fs;
    bit have_ffw, prev_valid, prev_wait;
    rc_limits_t l;

    wait (rc_on);
    pos = 0;
    fill = 0;
    have_ffw = 0;
    prev_valid = 0;
    prev_wait = 0;
    data_prev = 0;
    forever begin
      @(negedge clk);

      // Find the epoch grid from the FFW offers, which rise in cycle E + 65
      if (m_ffw_valid && !prev_valid) begin
        phase = longint'(cycles) - 65;
        if (rc_e0 < 0) begin
          rc_e0 = phase;
          note($sformatf("epoch grid: FFW offered in cycle %0d, epochs in cycles %0d + k x %0d",
                         cycles, rc_e0 % RC_EPOCH, RC_EPOCH));
        end else if ((phase - rc_e0) % RC_EPOCH != 0) begin
          rc_off_grid++;
        end
      end
      if (prev_wait && longint'($signed(m_ffw_data)) != data_prev) rc_ffw_hold_bad++;
      prev_wait = m_ffw_valid && !m_ffw_ready;
      prev_valid = m_ffw_valid;
      data_prev = longint'($signed(m_ffw_data));
      l = rc_limits_now();

      // Compare the FFW offered in the middle of each epoch with the one before
      if (!rc_ffw_armed) have_ffw = 0;
      if (rc_ffw_armed && rc_e0 >= 0 && (cycles - rc_e0) % RC_EPOCH == RC_EPOCH / 2) begin
        ffw = longint'($signed(m_ffw_data));
        if (have_ffw) begin
          d = rc_abs(ffw - ffw_prev_epoch);
          bound_ffw = l.ffw_dmax;
          rc_ffw_epochs++;
          if (d > rc_ffw_worst) rc_ffw_worst = d;
          if (rc_changing && d > rc_ffw_worst_change) rc_ffw_worst_change = d;
          if (d > bound_ffw) begin
            rc_ffw_bad++;
            if (rc_ffw_bad <= 5)
              note($sformatf("FFW moved by %0d LSB in one epoch, FFW_DMAX %0d", d, bound_ffw));
          end
        end
        ffw_prev_epoch = ffw;
        rc_ffw_last = ffw;
        have_ffw = 1;
      end

      if (!rc_tod_armed) begin
        fill = 0;
        continue;
      end
      sec = longint'(m_tod_sec);
      ns = longint'(m_tod_ns);
      frac = longint'(m_tod_frac);
      edge_fs = longint'(clk_rise_fs);
      slew_c = real'(l.slew_max) * 2.0 ** (16 - DDMTD_LOG2N);
      trim_c = real'(l.trim_max) / 256.0;
      align_c = real'(l.align_max) * 2.56;

      // Track the TOD error against the plant for the settle time
      rc_err_fs = sec * FS_PER_SEC + ns * FS_PER_NS + ((frac * 64'd1_000_000) >>> 32) - edge_fs -
          cfg.master_t0_fs;
      if (rc_abs(rc_err_fs) > rc_settle_fs) rc_err_out_fs = $time;

      // Check the increment of one cycle
      if (fill > 0) begin
        rc_cyc_checked++;
        if (!rc_tod_diff(sec, ns, frac, psec, pns, pfrac, d) || ns >= 1_000_000_000) begin
          rc_tod_jumps++;
          if (rc_tod_jumps <= 5)
            note($sformatf("TOD bus jumped from %0d s %0d ns to %0d s %0d ns", psec, pns, sec, ns));
        end else begin
          excess = rc_absr(real'(d) - RC_T32);
          bound  = slew_c + trim_c + align_c + 2.0;
          if (excess > rc_worst_cyc) rc_worst_cyc = excess;
          if (excess > bound) begin
            rc_cyc_bad++;
            if (rc_cyc_bad <= 5)
              note($sformatf("TOD advanced %.3f ps beyond one period in one cycle, bound %.3f ps",
                             excess * 1.0e3 / 4294967296.0, bound * 1.0e3 / 4294967296.0));
          end
        end
      end

      // Check the advance over the last 2^N cycles
      if (fill >= RC_EPOCH) begin
        rc_win_checked++;
        if (rc_tod_diff(sec, ns, frac, ring_sec[pos], ring_ns[pos], ring_frac[pos], d)) begin
          slew_w = real'(l.slew_max) * 65536.0;
          trim_w = real'(RC_EPOCH) * trim_c;
          excess = rc_absr(real'(d) - real'(RC_EPOCH) * RC_T32);
          bound  = slew_w + trim_w + align_c + 4.0;
          if (excess > rc_worst_win) rc_worst_win = excess;
          if ((excess - trim_w - align_c) / slew_w > rc_worst_win_slew)
            rc_worst_win_slew = (excess - trim_w - align_c) / slew_w;

          // Against the plant the same bound holds once the clock's own drift is added
          move_fs = rc_absr(real'(d) * 1.0e6 / 4294967296.0 - real'(edge_fs - ring_edge[pos]));
          drift_fs = rc_absr(real'(edge_fs - ring_edge[pos]) - real'(RC_EPOCH) * real'(T_FS));
          if (move_fs > rc_worst_err_move) begin
            rc_worst_err_move = move_fs;
            rc_worst_err_bound = bound * 1.0e6 / 4294967296.0 + drift_fs;
          end
          if (move_fs > bound * 1.0e6 / 4294967296.0 + drift_fs + 1.0) begin
            rc_err_move_bad++;
            if (rc_err_move_bad <= 5)
              note($sformatf("TOD error moved %.3f ns in 2^N cycles, bound %.3f ns", move_fs * 1.0e-6,
                             (bound * 1.0e6 / 4294967296.0 + drift_fs) * 1.0e-6));
          end
          if (excess > bound) begin
            rc_win_bad++;
            if (rc_win_bad <= 5)
              note($sformatf("TOD advanced %.3f ns beyond 2^N periods, bound %.3f ns",
                             excess / 4294967296.0, bound / 4294967296.0));
          end
        end
      end
      ring_sec[pos] = sec;
      ring_ns[pos] = ns;
      ring_frac[pos] = frac;
      ring_edge[pos] = edge_fs;
      pos = (pos + 1) % RC_EPOCH;
      if (fill < RC_EPOCH) fill++;
      psec  = sec;
      pns   = ns;
      pfrac = frac;
    end
  end

  // Score the periodic output against the master's due times
  initial begin
    longint m_fs, k, err_fs;
    wait (rc_on);
    forever begin
      @(posedge per_out);
      if (rc_score && per_start_fs > 0) begin
        m_fs = $time + cfg.master_t0_fs;
        k = (m_fs - per_start_fs + PER_PERIOD_NS * FS_PER_NS / 2) / (PER_PERIOD_NS * FS_PER_NS);
        err_fs = m_fs - per_start_fs - k * PER_PERIOD_NS * FS_PER_NS;
        rc_per.add(real'(err_fs) / 1000.0);
      end
    end
  end

  initial begin
    wait (rc_on);
    forever begin
      @(posedge pps);
      rc_pps_fs.push_back($time);
    end
  end

  // Second master link: Sync, Follow_Up and Delay_Resp into port 1, Delay_Req out of it
  typedef struct {
    longint due_fs;
    bit [15:0] seq_id;
    bit [79:0] req_id;
    longint t4_fs;
  } rc_resp_t;

  rc_resp_t rc_l1_resp_q[$];

  initial begin
    xword_t q[$];
    xword_t w;
    ptp_msg_t m;
    ptp_msg_t fup;
    rc_resp_t r;
    bit fup_pending;
    longint next_sync_fs, edge_fs, t1_fs, sec, ns, sub;
    bit [15:0] seq;
    int lane;
    tb_rng lrng;

    wait (rc_link1);
    lrng = new(longint'(cfg.seed) * 64'd41 + 64'd17);
    fup_pending = 0;
    next_sync_fs = 0;
    seq = 0;
    port_rx_on[RC_L1] = 1;
    forever begin
      @(posedge rx_clk[RC_L1]);
      edge_fs = own_edge_fs[RC_L1];
      if (q.size() == 0) begin
        lane = lrng.below(2) * 4;
        m = '{default: 0};
        m.domain = cfg.domain;
        m.src_id = {RC_MASTER1_ID, RC_MASTER1_PORT};
        if (fup_pending) begin
          fup_pending = 0;
          xgmii_encode(eth_frame(PTP_MCAST, {8'h02, RC_MASTER1_ID[39:0]}, 16'h88F7, ptp_bytes(fup)
                       ), lane, 2 + lrng.below(3), q);
        end else if (rc_l1_resp_q.size() > 0 && rc_l1_resp_q[0].due_fs <= edge_fs) begin
          r = rc_l1_resp_q.pop_front();
          fs_split(r.t4_fs, sec, ns, sub);
          m.msg_type = MSG_DELAY_RESP;
          m.seq_id = r.seq_id;
          m.ts_sec = 48'(sec);
          m.ts_ns = 32'(ns);
          m.corr = -fs_to_units(sub);
          m.req_id = r.req_id;
          xgmii_encode(eth_frame(PTP_MCAST, {8'h02, RC_MASTER1_ID[39:0]}, 16'h88F7, ptp_bytes(m)),
                       lane, 2 + lrng.below(3), q);
          rc_l1_resp_sent++;
        end else if (traffic_on && edge_fs >= next_sync_fs) begin
          // The start word is taken at the next edge and the SOF word at the one after
          next_sync_fs = edge_fs + T_FS * (cfg.sync_cycles + lrng.below(64));
          t1_fs = edge_fs + 2 * T_FS - RC_RX_PHY1_FS - RC_FIBER1_MS_FS + LANE_FS * lane +
              cfg.master_t0_fs;
          fs_split(t1_fs, sec, ns, sub);
          m.msg_type = MSG_SYNC;
          m.seq_id = seq;
          m.ts_sec = 48'(sec);
          m.ts_ns = 32'(ns);
          if (cfg.two_step) begin
            m.flags[9] = 1'b1;
            fup = m;
            fup.msg_type = MSG_FOLLOW_UP;
            fup.flags = 0;
            fup.corr = fs_to_units(sub);
            fup_pending = 1;
          end else begin
            m.corr = fs_to_units(sub);
          end
          xgmii_encode(eth_frame(PTP_MCAST, {8'h02, RC_MASTER1_ID[39:0]}, 16'h88F7, ptp_bytes(m)),
                       lane, 2 + lrng.below(3), q);
          rc_l1_arrival[int'(seq)] = t1_fs + RC_FIBER1_MS_FS;
          rc_l1_sync_sent++;
          seq++;
        end
      end
      w = q.size() > 0 ? q.pop_front() : XIDLE;
      port_rx_word[RC_L1] <= w;
    end
  end

  // Send Delay_Req through the MAC of port 1
  initial begin
    xword_t q[$];
    xword_t w;
    ptp_msg_t m;
    longint next_cycle;
    bit [15:0] seq;
    tb_rng lrng;

    wait (rc_link1);
    lrng = new(longint'(cfg.seed) * 64'd43 + 64'd19);
    next_cycle = 0;
    seq = 0;
    port_tx_on[RC_L1] = 1;
    forever begin
      @(posedge clk);
      if (q.size() == 0 && traffic_on && cycles >= next_cycle) begin
        next_cycle = cycles + cfg.dreq_cycles + lrng.below(256);
        m = '{default: 0};
        m.msg_type = MSG_DELAY_REQ;
        m.domain = cfg.domain;
        m.src_id = {cfg.own_id, 16'd2};
        m.seq_id = seq++;
        xgmii_encode(eth_frame(PTP_MCAST, {8'h02, cfg.own_id[39:0]}, 16'h88F7, ptp_bytes(m)),
                     lrng.below(2) * 4, 2, q);
        rc_l1_dreq_sent++;
      end
      w = q.size() > 0 ? q.pop_front() : XIDLE;
      port_tx_word[RC_L1] <= w;
    end
  end

  // Take Delay_Req at the MDI of port 1 and queue the answer
  initial begin
    xgmii_rx mon;
    bit sof, done;
    bit [2:0] lane;
    longint sof_fs, depart_fs;
    int sof_lane;
    ptp_msg_t m;
    rc_resp_t r;

    wait (rc_link1);
    mon = new();
    sof_fs = 0;
    sof_lane = 0;
    forever begin
      @(negedge clk);
      done = mon.push({m_tx_data[64*RC_L1+:64], m_tx_ctrl[8*RC_L1+:8]}, sof, lane);
      if (sof) begin
        sof_fs   = longint'(clk_rise_fs);
        sof_lane = int'(lane);
      end
      if (done && ptp_parse(mon.frame, m) && m.msg_type == MSG_DELAY_REQ) begin
        depart_fs = sof_fs + RC_TX_PHY1_FS + LANE_FS * sof_lane;
        rc_l1_departure[int'(m.seq_id)] = depart_fs + cfg.master_t0_fs;
        rc_l1_dreq_seen++;
        r.due_fs = depart_fs + RC_FIBER1_SM_FS + 64'd1_000_000_000;
        r.seq_id = m.seq_id;
        r.req_id = m.src_id;
        r.t4_fs = depart_fs + RC_FIBER1_SM_FS + cfg.master_t0_fs;
        rc_l1_resp_q.push_back(r);
      end
    end
  end

  // Set up the plant before reset for the tests that need it
  initial begin
    tb_config c;
    c = get_config();
    // Start the master 400 us before a second, half a cycle off the grid as in the lock tests,
    // so that the alignment starts from the same small residue
    if (c.test == "reconfig_rollover") c.master_t0_fs = 64'd999_999_600_001_280_000;
    if (c.test == "reconfig_switchover" && P > 1) begin
      port_clk_own[RC_L1] = 1;
      rc_link1 = 1;
    end
  end

  task automatic rc_wait_cycle(longint cycle);
    do @(negedge clk); while (cycles < cycle);
  endtask

  // Judge the loops of epoch k against the model and the firmware's bookkeeping
  function automatic void rc_judge(longint k);
    rc_epoch_t e, p;
    longint pred, o, n_ofs, cp, drop;
    bit locked, prev_locked;
    e = rc_ep[k];
    if (!e.post_ok) return;
    locked = e.sts[2:0] == `MTO_ST_PLL && e.sts[4];

    // A commit applied since the last read is used by the update of its epoch
    for (longint j = k - 1; j >= k - 4; j--) begin
      if (rc_ep.exists(j) && rc_ep[j].post_ok) begin
        if (e.gen == rc_ep[j].gen + 1 && rc_commit_pending) begin
          rc_active = rc_pending;
          rc_model_cfg = rc_model_next;
          rc_commit_pending = 0;
          rc_applied_epoch = j == k - 1 ? k : -2;
        end
        break;
      end
    end

    // Note the offsets that arrived since the last read
    if (rc_ep.exists(k - 1) && rc_ep[k-1].post_ok) begin
      p = rc_ep[k-1];
      if (e.pre_ok && e.xcnt_pre != p.xcnt_post) begin
        rc_ofs_fs.push_back(e.post_fs - 140 * T_FS);
        rc_ofs_val.push_back(e.ofs_pre);
      end
      if (e.xcnt_post != (e.pre_ok ? e.xcnt_pre : p.xcnt_post)) begin
        rc_ofs_fs.push_back(e.post_fs);
        rc_ofs_val.push_back(e.ofs_post);
      end
      prev_locked = p.sts[2:0] == `MTO_ST_PLL && p.sts[4];

      // FFW of two phase-locked updates in a row
      if (locked && prev_locked) begin
        pred = p.ffw + longint'(mto_model_pkg::gain(23'(rc_active.freq_kp), e.phase_err)) -
            longint'(mto_model_pkg::gain(23'(rc_active.freq_kp), p.phase_err)) +
            longint'(mto_model_pkg::gain(23'(rc_active.freq_ki), e.phase_err));
        if (!rc_model_on && rc_abs(pred - p.ffw) < rc_lim.ffw_dmax) begin
          if (pred == e.ffw) begin
            rc_ffw_model_ok++;
          end else begin
            rc_ffw_model_bad++;
            if (rc_ffw_model_bad <= 5)
              note($sformatf(
                   "epoch %0d: FFW %0d, expected %0d from e %0d and %0d with FREQ_KP 0x%06x FREQ_KI 0x%06x",
                   k,
                   e.ffw,
                   pred,
                   e.phase_err,
                   p.phase_err,
                   rc_active.freq_kp,
                   rc_active.freq_ki
                   ));
          end
        end

        // Trim, when the offsets of the epoch are known
        if (e.pre_ok && p.pre_ok && p.xcnt_post == p.xcnt_pre && e.xcnt_post == e.xcnt_pre &&
            rc_abs(p.trim) < rc_lim.trim_max * 256) begin
          n_ofs = longint'(e.xcnt_pre) - longint'(p.xcnt_post);
          o = e.ofs_pre;
          pred = n_ofs > 0 ? p.trim - longint'(mto_model_pkg::gain(23'(rc_active.time_ki), o)) :
              p.trim;
          if (rc_abs(pred) < rc_lim.trim_max * 256) begin
            if (pred == e.trim) begin
              rc_trim_model_ok++;
            end else begin
              rc_trim_model_bad++;
              if (rc_trim_model_bad <= 5)
                note($sformatf(
                     "epoch %0d: trim %0d, expected %0d from %0d offsets, the last %0d, TIME_KI 0x%06x",
                     k,
                     e.trim,
                     pred,
                     n_ofs,
                     o,
                     rc_active.time_ki
                     ));
            end
          end
        end
      end

      // Pending step drained at no more than Cp per cycle
      if (e.pstep_ok && p.pstep_ok && rc_applied_epoch != k) begin
        cp = rc_cp(rc_lim.slew_max);
        drop = rc_abs(p.pstep) - rc_abs(e.pstep);
        if (rc_abs(p.pstep - e.pstep) > rc_pstep_rate_worst)
          rc_pstep_rate_worst = rc_abs(p.pstep - e.pstep);
        if (rc_abs(p.pstep - e.pstep) > rc_lim.slew_max * RC_NS_UNITS ||
            rc_abs(p.pstep - e.pstep) > cp * (RC_EPOCH + 16) || drop < 0 ||
            (p.pstep > 0 && e.pstep < 0) || (p.pstep < 0 && e.pstep > 0)) begin
          rc_pstep_rate_bad++;
          if (rc_pstep_rate_bad <= 5)
            note($sformatf("epoch %0d: pending step %0d after %0d (2^-32 ns), Cp %0d", k, e.pstep,
                           p.pstep, cp));
        end
      end
    end

    if (rc_model_want) rc_model_judge(k);

    if (rc_watch_lock && !locked) begin
      rc_lock_drops++;
      if (rc_lock_drops <= 3) note($sformatf("epoch %0d: lock lost (SERVO_STS 0x%08x)", k, e.sts));
    end
    if (rc_watch_align && !e.sts[5]) begin
      rc_align_drops++;
      if (rc_align_drops <= 3)
        note($sformatf("epoch %0d: alignment lost (SERVO_STS 0x%08x)", k, e.sts));
    end
  endfunction

  // Score one record against the plant
  function automatic void rc_take_record(int port, bit is_tx, bit [31:0] w[4]);
    logic [93:0] ts;
    int seq;
    longint true_fs;
    bit known;
    real err;
    ts = {w[1][15:0], w[2], w[3][29:0], w[1][31:16]};
    seq = int'(w[0][31:16]);
    rc_rec_read++;
    known = 0;
    true_fs = 0;
    if (!w[0][3] || w[0][15:8] != cfg.domain || w[0][7:4] != (is_tx ? MSG_DELAY_REQ : MSG_SYNC)) begin
      rc_rec_unknown++;
      return;
    end
    if (port == 0 && is_tx && truth.dreq_departure.exists(seq)) begin
      true_fs = truth.dreq_departure[seq];
      known   = 1;
    end
    if (port == 0 && !is_tx && truth.sync_arrival.exists(seq)) begin
      true_fs = truth.sync_arrival[seq];
      known   = 1;
    end
    if (port == 1 && is_tx && rc_l1_departure.exists(seq)) begin
      true_fs = rc_l1_departure[seq];
      known   = 1;
    end
    if (port == 1 && !is_tx && rc_l1_arrival.exists(seq)) begin
      true_fs = rc_l1_arrival[seq];
      known   = 1;
    end
    if (!known) begin
      rc_rec_unknown++;
      return;
    end
    if (!rc_score) return;
    err = ts_err_ps(ts, true_fs);
    if (is_tx) rc_tx[port].add(err);
    else rc_rx[port].add(err);
    if (!is_tx && w[0][2]) rc_rec_coarse++;
    if (rc_absr(err) > 50.0)
      note($sformatf("port %0d %s seq %0d error %.1f ps", port, is_tx ? "TX" : "RX", seq, err));
  endfunction

  // Register requests from the test sequence to the firmware process
  typedef struct {
    bit write;
    bit [11:0] addr;
    bit [31:0] wdata;
    longint at_cycle;
  } rc_req_t;

  typedef enum int {
    RC_JOB_NONE,
    RC_JOB_PRE,
    RC_JOB_POST,
    RC_JOB_RECORDS,
    RC_JOB_REQ
  } rc_job_e;

  rc_req_t rc_req_q[$];
  int rc_req_issued = 0;
  int rc_req_done = 0;
  int rc_req_late = 0;
  bit [31:0] rc_req_rdata;
  bit rc_req_err;
  bit rc_server_on = 0;
  longint rc_epochs_done = 0;
  longint rc_last_k = -1;

  // Accesses of the job in hand, run from one place so the bus task is expanded once
  bit rc_job_write[$];
  bit [11:0] rc_job_addr[$];
  bit [31:0] rc_job_wdata[$];
  bit [31:0] rc_job_rdata[$];
  bit rc_job_err[$];
  int rc_rec_port[$];
  bit rc_rec_tx[$];
  longint rc_pre_done = -1;
  longint rc_post_done = -1;
  longint rc_job_k = 0;

  function automatic void rc_job_add(bit write, bit [11:0] addr, bit [31:0] wdata);
    rc_job_write.push_back(write);
    rc_job_addr.push_back(addr);
    rc_job_wdata.push_back(wdata);
  endfunction

  function automatic void rc_job_read(bit [11:0] addr);
    rc_job_add(0, addr, 0);
  endfunction

  // Reads after each epoch, in the order the results are taken
  localparam bit [11:0] RC_POST_ADDRS[12] = '{
      A_SERVO_STS,
      A_GEN,
      A_IRQ_STATUS,
      A_PHASE_ERR,
      A_FFW_HI,
      A_FFW_LO,
      A_TRIM_HI,
      A_TRIM_LO,
      A_XCNT + 12'd28,
      A_OFFSET_HI,
      A_OFFSET_LO,
      A_RESIDUE
  };

  // Pick the next job: reads before and after each epoch, the records, then the test's requests
  function automatic rc_job_e rc_job_pick();
    longint k, ph;
    rc_job_write.delete();
    rc_job_addr.delete();
    rc_job_wdata.delete();
    ph = (cycles - rc_e0) % RC_EPOCH;
    k  = rc_epoch_of(cycles);
    if (ph >= RC_PRE_PHASE && rc_pre_done < k + 1) begin
      rc_job_k = k + 1;
      rc_job_read(A_XCNT + 12'd28);
      rc_job_read(A_OFFSET_HI);
      rc_job_read(A_OFFSET_LO);
      if (rc_link1) begin
        rc_job_read(A_CXCNT + 12'd28);
        rc_job_read(A_CAND_OFS_HI);
        rc_job_read(A_CAND_OFS_LO);
      end
      return RC_JOB_PRE;
    end
    if (ph >= RC_POST_PHASE && ph < RC_PRE_PHASE && rc_post_done < k) begin
      rc_job_k = k;
      foreach (RC_POST_ADDRS[i]) rc_job_read(RC_POST_ADDRS[i]);
      if (rc_read_pstep) begin
        rc_job_read(A_PSTEP_HI);
        rc_job_read(A_PSTEP_LO);
      end
      rc_job_read(A_CAND_STS);
      for (int port = 0; port < (rc_link1 ? 2 : 1); port++) begin
        rc_job_read(A_RXLVL0 + 12'(64 * port));
        rc_job_read(A_TXLVL0 + 12'(64 * port));
      end
      return RC_JOB_POST;
    end
    if (rc_rec_port.size() > 0) begin
      foreach (rc_rec_port[i])
      for (int w = 0; w < 4; w++)
      rc_job_read(12'(64 * rc_rec_port[i]) + (rc_rec_tx[i] ? A_TXREC0 : A_RXREC0) + 12'(4 * w));
      return RC_JOB_RECORDS;
    end
    if (rc_req_q.size() > 0 && (rc_req_q[0].at_cycle > 0 ? cycles >= rc_req_q[0].at_cycle - 2 :
                                ph > RC_POST_PHASE && ph < RC_PRE_PHASE - 24)) begin
      if (rc_req_q[0].at_cycle > 0 && cycles > rc_req_q[0].at_cycle - 2) rc_req_late++;
      rc_job_add(rc_req_q[0].write, rc_req_q[0].addr, rc_req_q[0].wdata);
      return RC_JOB_REQ;
    end
    return RC_JOB_NONE;
  endfunction

  // Print the loop state from the reads of the epoch, next to the plant's view
  function automatic void rc_report(rc_epoch_t e);
    note($sformatf(
         "epoch %0d state %0d locked %0d aligned %0d ffw %.4f ppm phase error %.2f ps residue %.2f ps offset %.1f ps pending step %.3f ns | plant: frequency %.4f ppm, TOD error %.1f ps",
         rc_job_k,
         e.sts[2:0],
         e.sts[4],
         e.sts[5],
         real'(e.ffw) * 2.0 ** (-48) * 1.0e6,
         real'(e.phase_err) * 2560.0 / 4294967296.0,
         real'(e.residue) * 2560.0 / 4294967296.0,
         real'(e.ofs_post) * 1000.0 / 65536.0,
         real'(e.pstep) / 4294967296.0,
         u_osc.frac_freq() * 1.0e6,
         tod_error_at($time)
         ));
  endfunction

  // Take the results of a job
  function automatic void rc_job_done(rc_job_e job);
    rc_epoch_t e;
    int n, lvl;
    bit [31:0] w[4];
    if (job == RC_JOB_PRE) begin
      e = '{default: 0};
      if (rc_ep.exists(rc_job_k)) e = rc_ep[rc_job_k];
      e.xcnt_pre = rc_job_rdata[0];
      e.ofs_pre = longint'({rc_job_rdata[1], rc_job_rdata[2]});
      if (rc_link1) begin
        e.cxcnt_pre = rc_job_rdata[3];
        e.cofs_pre  = longint'({rc_job_rdata[4], rc_job_rdata[5]});
      end
      e.pre_ok = rc_epoch_of(cycles) == rc_job_k - 1;
      rc_ep[rc_job_k] = e;
      rc_pre_done = rc_job_k;
    end else if (job == RC_JOB_POST) begin
      e = '{default: 0};
      if (rc_ep.exists(rc_job_k)) e = rc_ep[rc_job_k];
      e.post_fs = $time;
      e.sts = rc_job_rdata[0];
      e.gen = rc_job_rdata[1];
      e.irq_status = rc_job_rdata[2];
      e.phase_err = longint'($signed(rc_job_rdata[3]));
      e.ffw = longint'($signed({rc_job_rdata[4][7:0], rc_job_rdata[5]}));
      e.trim = longint'($signed({rc_job_rdata[6][7:0], rc_job_rdata[7]}));
      e.xcnt_post = rc_job_rdata[8];
      e.ofs_post = longint'({rc_job_rdata[9], rc_job_rdata[10]});
      e.residue = longint'($signed(rc_job_rdata[11]));
      n = 12;
      if (rc_read_pstep) begin
        e.pstep = longint'({rc_job_rdata[n], rc_job_rdata[n+1]});
        e.pstep_ok = !rc_job_err[n] && !rc_job_err[n+1];
        if (!e.pstep_ok) rc_pstep_unreadable++;
        n += 2;
      end
      e.cand_sts = rc_job_err[n] ? 0 : rc_job_rdata[n];
      n++;
      e.post_ok = rc_epoch_of(cycles) == rc_job_k;
      rc_ep[rc_job_k] = e;
      rc_post_done = rc_job_k;
      rc_judge(rc_job_k);
      rc_last_k = rc_job_k;

      // Queue the records waiting in each FIFO
      for (int port = 0; port < (rc_link1 ? 2 : 1); port++) begin
        for (int dir = 0; dir < 2; dir++) begin
          lvl = int'(rc_job_rdata[n][6:0]);
          n++;
          repeat (lvl) begin
            rc_rec_port.push_back(port);
            rc_rec_tx.push_back(dir == 1);
          end
        end
      end
      if ($time >= rc_next_report_fs || rc_trace) begin
        rc_report(e);
        rc_next_report_fs = $time + 100 * RC_US;
      end
      if (rc_rec_port.size() == 0) rc_epochs_done++;
    end else if (job == RC_JOB_RECORDS) begin
      foreach (rc_rec_port[i]) begin
        for (int k = 0; k < 4; k++) w[k] = rc_job_rdata[4*i+k];
        rc_take_record(rc_rec_port[i], rc_rec_tx[i], w);
      end
      rc_rec_port.delete();
      rc_rec_tx.delete();
      rc_epochs_done++;
    end else if (job == RC_JOB_REQ) begin
      void'(rc_req_q.pop_front());
      rc_req_rdata = rc_job_rdata[0];
      rc_req_err = rc_job_err[0];
      rc_req_done++;
    end
  endfunction

  // Run the firmware once the block is locked: read around every epoch, drain the FIFOs and
  // serve the test's requests. Every access goes through the single apb() call below, because
  // each expanded copy of it adds delayed assignments that the simulator commits at every edge.
  initial begin
    rc_job_e job;
    bit [31:0] data;
    bit err;

    wait (rc_server_on);
    forever begin
      @(negedge clk);
      job = rc_job_pick();
      if (job == RC_JOB_NONE) continue;
      rc_job_rdata.delete();
      rc_job_err.delete();
      foreach (rc_job_addr[i]) begin
        apb(rc_job_write[i], rc_job_addr[i], rc_job_wdata[i], data, err);
        rc_job_rdata.push_back(data);
        rc_job_err.push_back(err);
      end
      rc_job_done(job);
    end
  end

  // Pass one access to the firmware process and wait for it
  task automatic rq(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                    input longint at_cycle, output bit [31:0] rdata, output bit err);
    rc_req_t r;
    int id;
    r.write = write;
    r.addr = addr;
    r.wdata = wdata;
    r.at_cycle = at_cycle;
    rc_req_q.push_back(r);
    id = ++rc_req_issued;
    wait (rc_req_done >= id);
    rdata = rc_req_rdata;
    err   = rc_req_err;
  endtask

  task automatic rq_wr(input bit [11:0] addr, input bit [31:0] data);
    bit [31:0] unused;
    bit err;
    rq(1, addr, data, 0, unused, err);
    if (err) check(0, $sformatf("write 0x%03x = 0x%08x accepted without PSLVERR", addr, data));
  endtask

  task automatic rq_rd(input bit [11:0] addr, output bit [31:0] data);
    bit err;
    rq(0, addr, 0, 0, data, err);
    if (err) check(0, $sformatf("read 0x%03x accepted without PSLVERR", addr));
  endtask

  task automatic rq_rd64(input bit [11:0] addr, output longint v);
    bit [31:0] hi, lo;
    rq_rd(addr, hi);
    rq_rd(addr + 12'd4, lo);
    v = longint'({hi, lo});
  endtask

  task automatic rc_epochs(int n);
    longint target;
    target = rc_epochs_done + n;
    wait (rc_epochs_done >= target);
  endtask

  function automatic rc_epoch_t rc_last();
    if (rc_ep.exists(rc_last_k)) return rc_ep[rc_last_k];
    return '{default: 0};
  endfunction

  function automatic bit rc_aligned_now();
    rc_epoch_t e;
    e = rc_last();
    return e.sts[2:0] == `MTO_ST_PLL && e.sts[4] && e.sts[5];
  endfunction

  function automatic rc_gains_t rc_base_gains();
    rc_gains_t g;
    g.freq_kp = gain_reg(1, DDMTD_LOG2N - 13);
    g.freq_ki = gain_reg(1, DDMTD_LOG2N - 9);
    g.time_kp = gain_reg(1, 2);
    g.time_ki = gain_reg(1, DDMTD_LOG2N - 25);
    return g;
  endfunction

  // Request a commit and follow it to the epoch that applies it
  task automatic rc_commit(bit with_step, rc_gains_t bank, output longint applied);
    bit [31:0] sts;
    longint n0;
    rc_pending = bank;
    rc_commit_pending = 1;
    rc_applied_epoch = -1;
    rc_change_fs = $time;
    rq_wr(A_COMMIT, {30'd0, with_step, 1'b1});
    rq_rd(A_COMMIT_STS, sts);
    applied = -1;
    if (sts[1]) begin
      rc_commit_pending = 0;
      check(0, $sformatf("commit accepted (COMMIT_STS 0x%08x)", sts));
      return;
    end
    n0 = rc_epochs_done;
    wait (!rc_commit_pending || rc_epochs_done >= n0 + 4);
    applied = rc_applied_epoch;
    if (rc_commit_pending) begin
      rc_commit_pending = 0;
      check(0, "commit applied at the next epoch");
      return;
    end
    rq_rd(A_COMMIT_STS, sts);
    check(applied >= 0 && sts[2:0] == 3'b100, $sformatf(
          "commit applied at epoch %0d, read without a gap (COMMIT_STS 0x%08x)", applied, sts));
  endtask

  // Wait until locked and aligned again
  task automatic rc_wait_aligned(string what, longint limit_fs);
    longint start_fs;
    start_fs = $time;
    while (!rc_aligned_now() && $time < start_fs + limit_fs) rc_epochs(1);
    check(rc_aligned_now(), $sformatf(
          "%s: locked and aligned after %.1f us", what, real'($time - start_fs) * 1.0e-9));
  endtask

  // Offsets around a commit applied at a given time
  function automatic void rc_judge_offsets(string what, longint at_fs, longint span_fs,
                                           longint shift_units);
    longint ofs_before, ofs_after, worst;
    bit have_before, have_after;
    int n;
    have_before = 0;
    have_after = 0;
    worst = 0;
    n = 0;
    ofs_before = 0;
    ofs_after = 0;
    foreach (rc_ofs_fs[i]) begin
      if (rc_ofs_fs[i] < at_fs) begin
        ofs_before = rc_ofs_val[i];
        have_before = 1;
      end else if (rc_ofs_fs[i] < at_fs + span_fs) begin
        if (!have_after) ofs_after = rc_ofs_val[i];
        have_after = 1;
        n++;
        if (rc_abs(rc_ofs_val[i]) > worst) worst = rc_abs(rc_ofs_val[i]);
      end
    end
    check(have_before && have_after && rc_abs(ofs_after - ofs_before) < RC_CONT_UNITS, $sformatf(
          "%s: first offset after the commit %.3f ns, last before %.3f ns (the change alone would move it by %.3f ns)",
          what,
          real'(ofs_after) / 65536.0,
          real'(ofs_before) / 65536.0,
          real'(shift_units) / 65536.0
          ));
    check(n >= 3 && worst < RC_CONT_UNITS, $sformatf(
          "%s: %0d offsets within %0d us of the commit, largest %.3f ns", what, n, span_fs / RC_US,
          real'(worst) / 65536.0));
  endfunction

  // Follow a pending step from its commit until it has drained
  task automatic rc_follow_pstep(string what, longint applied, longint expect_add);
    rc_epoch_t e;
    longint cp, limit, first;
    int epochs;
    bit zero;
    cp = rc_cp(rc_lim.slew_max);
    if (applied < 0 || !rc_ep.exists(applied) || !rc_ep[applied].pstep_ok) begin
      check(0, $sformatf("%s: PSTEP read at the commit epoch", what));
      return;
    end
    first = rc_ep[applied].pstep;

    // The read comes 100 to 200 cycles after the first drained cycle
    check((expect_add == 0 && first == 0) || (expect_add > 0 && first <= expect_add &&
          first >= expect_add - 250 * cp) || (expect_add < 0 && first >= expect_add &&
          first <= expect_add + 250 * cp), $sformatf(
          "%s: PSTEP %.4f ns after the commit, pending step formed %.4f ns",
          what,
          real'(first) / 4294967296.0,
          real'(expect_add) / 4294967296.0
          ));
    limit = rc_abs(expect_add) / (cp * RC_EPOCH) + 3;
    epochs = 0;
    zero = first == 0;
    while (!zero && epochs < limit) begin
      rc_epochs(1);
      epochs++;
      e = rc_last();
      zero = e.pstep_ok && e.pstep == 0;
    end
    check(zero, $sformatf("%s: PSTEP drained to zero %0d epochs after the commit, limit %0d", what,
                          epochs, limit));
  endtask

  // Score the timestamps and the periodic output for a while
  task automatic rc_measure(string what, int epochs);
    real tod_err;
    longint start_fs, settle_fs;

    // Start once the periodic output has begun, which is 300 us after the time loop
    while ($time + cfg.master_t0_fs < per_start_fs + 10 * RC_US) rc_epochs(1);
    foreach (rc_rx[p]) rc_rx[p] = new($sformatf("port %0d RX timestamps", p));
    foreach (rc_tx[p]) rc_tx[p] = new($sformatf("port %0d TX timestamps", p));
    rc_per = new("periodic output");
    rc_rec_coarse = 0;
    rc_score = 1;
    start_fs = $time;
    rc_epochs(epochs);
    rc_score = 0;

    // Settle time from the last commit into the band around the plant's time
    settle_fs = rc_err_out_fs > rc_change_fs ? rc_err_out_fs - rc_change_fs : 0;
    check(rc_err_out_fs < start_fs, $sformatf(
          "%s: TOD within %.0f ps of the plant %.1f us after the last commit and over the %0d epochs measured, now %.1f ps",
          what, real'(rc_settle_fs) / 1000.0, real'(settle_fs) * 1.0e-9, epochs,
          real'(rc_err_fs) / 1000.0));
    for (int p = 0; p < (rc_link1 ? 2 : 1); p++) begin
      note(rc_rx[p].show());
      note(rc_tx[p].show());
      check(rc_rx[p].n >= 15 && rc_rx[p].over_50 <= rc_rx[p].n / 1000 && rc_rx[p].over_200 == 0,
            $sformatf("%s: port %0d RX timestamps, %0d of %0d beyond 50 ps, %0d beyond 200 ps", what,
                      p, rc_rx[p].over_50, rc_rx[p].n, rc_rx[p].over_200));
      check(rc_tx[p].n >= 4 && rc_tx[p].over_50 <= rc_tx[p].n / 1000 && rc_tx[p].over_200 == 0,
            $sformatf("%s: port %0d TX timestamps, %0d of %0d beyond 50 ps, %0d beyond 200 ps", what,
                      p, rc_tx[p].over_50, rc_tx[p].n, rc_tx[p].over_200));
    end
    note(rc_per.show());
    check(rc_per.n >= 10 && rc_absr(rc_per.mean()) <= 100.0 && rc_absr(rc_per.peak()) <= 400.0,
          $sformatf("%s: periodic output mean %.2f ps, peak %.2f ps over %0d edges", what,
                    rc_per.mean(), rc_per.peak(), rc_per.n));
    check(rc_rec_coarse == 0, $sformatf("%s: %0d coarse RX records", what, rc_rec_coarse));
    tod_error(tod_err);
    check(rc_absr(tod_err) < 400.0, $sformatf("%s: TOD error %.1f ps", what, tod_err));
  endtask

  task automatic rc_expect_irq(string what, bit [31:0] want_set, bit [31:0] want_clear);
    bit [31:0] status;
    rq_rd(A_IRQ_STATUS, status);
    check((status & want_set) == want_set && (status & want_clear) == 0, $sformatf(
          "%s: IRQ_STATUS 0x%08x, expected set 0x%08x and clear 0x%08x",
          what,
          status,
          want_set,
          want_clear
          ));
  endtask

  localparam bit [31:0] RC_IRQ_UNLOCK = 32'h0000_0002;
  localparam bit [31:0] RC_IRQ_UNALIGN = 32'h0000_0008;
  localparam bit [31:0] RC_IRQ_HOLDOVER = 32'h0000_0010;
  localparam bit [31:0] RC_IRQ_SWITCHOVER = 32'h0000_0040;
  localparam bit [31:0] RC_IRQ_APPLIED = 32'h0000_0080;
  localparam bit [31:0] RC_IRQ_REFUSED = 32'h0000_0100;

  // Registers of the plant's PHYs and fiber, in 2^-16 ns
  function automatic longint rc_rx_lat0();
    return cfg.rx_phy_fs * 65536 / FS_PER_NS;
  endfunction

  function automatic longint rc_tx_lat0();
    return cfg.tx_phy_fs * 65536 / FS_PER_NS;
  endfunction

  function automatic longint rc_asym0();
    return (cfg.fiber_ms_fs - cfg.fiber_sm_fs) * 32768 / FS_PER_NS;
  endfunction

  // Pending step that a change of latency and asymmetry forms, in 2^-32 ns
  function automatic longint rc_pstep_of(longint d_rx, longint d_tx, longint d_asym);
    longint s;
    s = ((d_tx - d_rx) >>> 1) - d_asym;
    return -s * 65536;
  endfunction

  // Registers that a test sets differently before the first lock
  bit [11:0] rc_setup_addr[$];
  bit [31:0] rc_setup_data[$];

  function automatic void rc_setup(bit [11:0] addr, longint data);
    rc_setup_addr.push_back(addr);
    rc_setup_data.push_back(32'(data));
  endfunction

  // Commit one corrected field while locked and follow the pending step it forms
  task automatic rc_retrim(string what, bit [11:0] addr, longint value, longint expect_add,
                           longint shift_units);
    longint applied, start_fs;
    rq_wr(A_IRQ_STATUS, 32'h0000_FFFF);
    rc_watch_lock = 1;
    rq_wr(addr, 32'(value));
    start_fs = $time;
    rc_commit(0, rc_active, applied);
    rc_follow_pstep(what, applied, expect_add);
    rc_epochs(20);
    rc_judge_offsets(what, start_fs, 60 * RC_US, shift_units);
    rc_wait_aligned({"after the ", what}, 400 * RC_US);
    rc_measure({"after the ", what}, 40);
    rc_expect_irq(what, RC_IRQ_APPLIED, RC_IRQ_UNLOCK);
  endtask

  // Check the TOD error against the one a mis-set register gives
  task automatic rc_expect_tod_error(string what, real want_ps, real tol_ps);
    real tod_err;
    tod_error(tod_err);
    check(rc_absr(tod_err - want_ps) < tol_ps, $sformatf("TOD error %.1f ps %s, expected %.1f ps",
                                                         tod_err, what, want_ps));
  endtask

  // Gain change while locked
  task automatic rc_test_gain();
    rc_gains_t base, fast, g, old;
    longint applied, bump;
    rc_epoch_t e, p;
    int ok0;

    rq_wr(A_IRQ_STATUS, 32'h0000_FFFF);
    rc_watch_lock = 1;
    rc_watch_align = 1;
    rc_epochs(12);

    // Proportional 3/16, integral 1/256, time loop halved, then back
    base = rc_base_gains();
    fast.freq_kp = gain_reg(3, DDMTD_LOG2N - 12);
    fast.freq_ki = gain_reg(1, DDMTD_LOG2N - 8);
    fast.time_kp = gain_reg(1, 3);
    fast.time_ki = gain_reg(1, DDMTD_LOG2N - 24);
    for (int round = 0; round < 2; round++) begin
      g   = round == 0 ? fast : base;
      old = round == 0 ? base : fast;
      note($sformatf("gain change %0d: FREQ_KP 0x%06x FREQ_KI 0x%06x TIME_KP 0x%06x TIME_KI 0x%06x",
                     round, g.freq_kp, g.freq_ki, g.time_kp, g.time_ki));
      rq_wr(A_FREQ_KP, g.freq_kp);
      rq_wr(A_FREQ_KI, g.freq_ki);
      rq_wr(A_TIME_KP, g.time_kp);
      rq_wr(A_TIME_KI, g.time_ki);
      ok0 = rc_ffw_model_ok;
      rc_commit(0, g, applied);
      if (applied > 0 && rc_ep.exists(applied - 1)) begin
        e = rc_ep[applied];
        p = rc_ep[applied - 1];
        bump = longint'(mto_model_pkg::gain(23'(g.freq_kp), p.phase_err)) -
            longint'(mto_model_pkg::gain(23'(old.freq_kp), p.phase_err));
        check(rc_ffw_model_ok > ok0, $sformatf(
              "gain change %0d: FFW at the commit epoch %0d follows the model, step %0d LSB (the new proportional term alone would step %0d LSB)",
              round,
              applied,
              e.ffw - p.ffw,
              bump
              ));
      end
      rc_epochs(40);
    end
    rc_measure("after the gain changes", 40);
    rc_expect_irq("gain changes", RC_IRQ_APPLIED, RC_IRQ_UNLOCK | RC_IRQ_UNALIGN);
  endtask

  // delayAsymmetry corrected while locked
  task automatic rc_test_asym();
    longint wrong;
    wrong = rc_asym0() + 64 * RC_NS_UNITS;
    rc_epochs(20);
    rc_expect_tod_error("with ASYM 64 ns above the fiber's asymmetry", 64000.0, 1000.0);
    rc_retrim("ASYM change", A_ASYM0, rc_asym0(), rc_pstep_of(0, 0, rc_asym0() - wrong),
              wrong - rc_asym0());
  endtask

  // RX latency re-trim that corrects a register set 20 ns short of the PHY
  task automatic rc_test_rx_lat();
    longint rx_wrong;
    rx_wrong = rc_rx_lat0() - 20 * RC_NS_UNITS;
    rc_epochs(20);
    rc_expect_tod_error("with RX_LAT 20 ns below the PHY", -10000.0, 1000.0);
    rc_retrim("RX re-trim", A_RX_LAT0, rc_rx_lat0(), rc_pstep_of(rc_rx_lat0() - rx_wrong, 0, 0),
              (rx_wrong - rc_rx_lat0()) / 2);
  endtask

  // TX PHY 5.12 ns slower, absorbed by the time loop, then TX_LAT set to the PHY's new value
  task automatic rc_test_tx_lat();
    longint tx_old, tx_new, start_fs;
    bit [31:0] status;
    int sent;

    // Change the PHY after a Delay_Req has left, so that no frame is in flight
    rc_epochs(10);
    rq_wr(A_IRQ_STATUS, 32'h0000_FFFF);
    sent = dreq_sent;
    wait (dreq_sent != sent);
    idle(100);
    tx_old = rc_tx_lat0();
    cfg.tx_phy_fs = cfg.tx_phy_fs + 64'd5_120_000;
    tx_new = rc_tx_lat0();
    note("TX PHY latency of the plant now 33.745 ns");

    // Wait for the delay filter and the time loop to take the slave 2.56 ns ahead
    start_fs = $time;
    rc_epochs(100);
    rc_wait_aligned("with the slower TX PHY", 500 * RC_US);
    rc_expect_tod_error("with TX_LAT 5.12 ns below the PHY", 2560.0, 300.0);
    rq_rd(A_IRQ_STATUS, status);
    note($sformatf("while the time loop took up the PHY change: IRQ_STATUS 0x%08x (%s)", status,
                   status[1] ? "lock lost on the way" : "lock held"));
    rc_retrim("TX change", A_TX_LAT0, tx_new, rc_pstep_of(0, tx_new - tx_old, 0), (tx_new - tx_old)
              / 2);
  endtask

  // Switchover to a second master on port 1
  task automatic rc_test_switchover();
    longint applied, expect_add, start_fs, deadline, o_c, o_r, cofs;
    bit [31:0] cx[10];
    int ppm;
    rc_epoch_t e;

    if (P < 2) begin
      check(0, "switchover needs a build with two ports or more");
      return;
    end
    ppm = 25;
    void'($value$plusargs("PORT_PPM=%d", ppm));
    check(ppm == 0, $sformatf("port 1 clock at the grandmaster frequency (+PORT_PPM=%0d)", ppm));
    rc_epochs(10);
    rc_expect_tod_error("with ASYM[0] 64 ns above the fiber's asymmetry", 64000.0, 1000.0);

    // Qualify port 1 on the candidate channel
    rq_wr(A_CAND_CTRL, 32'h11);
    rq_wr(A_CAND_MASTER_ID_HI, RC_MASTER1_ID[63:32]);
    rq_wr(A_CAND_MASTER_ID_LO, RC_MASTER1_ID[31:0]);
    rq_wr(A_CAND_MASTER_PORT, 32'(RC_MASTER1_PORT));
    rc_commit(0, rc_active, applied);
    deadline = $time + 200 * RC_US;
    do begin
      rc_epochs(1);
      e = rc_last();
    end while (!(e.cand_sts[0] && e.cand_sts[15:8] >= 8) && $time < deadline);
    check(e.cand_sts[0] && e.cand_sts[15:8] >= 8, $sformatf(
          "candidate on port 1 valid with %0d offsets (CAND_STS 0x%08x)", e.cand_sts[15:8],
          e.cand_sts));
    rq_rd64(A_CAND_OFS_HI, cofs);
    check(rc_abs(cofs - 64 * RC_NS_UNITS) < RC_NS_UNITS, $sformatf(
          "candidate offset %.3f ns, the TOD error seen through port 1", real'(cofs) / 65536.0));
    rq_wr(A_IRQ_STATUS, 32'h0000_FFFF);
    rc_watch_lock = 1;

    // Commit the new reference and master together, with port 0 as the next candidate
    rq_wr(A_REF_PORT, 1);
    rq_wr(A_MASTER_ID_HI, RC_MASTER1_ID[63:32]);
    rq_wr(A_MASTER_ID_LO, RC_MASTER1_ID[31:0]);
    rq_wr(A_MASTER_PORT, 32'(RC_MASTER1_PORT));
    rq_wr(A_CAND_CTRL, 32'h01);
    rq_wr(A_CAND_MASTER_ID_HI, cfg.master_id[63:32]);
    rq_wr(A_CAND_MASTER_ID_LO, cfg.master_id[31:0]);
    rq_wr(A_CAND_MASTER_PORT, 32'(cfg.master_port));
    start_fs = $time;
    rc_commit(0, rc_active, applied);
    if (applied < 0) return;
    e = rc_ep[applied];
    o_c = e.cofs_pre;
    o_r = e.ofs_pre;
    expect_add = -(o_c - o_r) * 65536;
    note($sformatf("switchover at epoch %0d: candidate offset %.3f ns, reference offset %.3f ns",
                   applied, real'(o_c) / 65536.0, real'(o_r) / 65536.0));
    check((e.irq_status & RC_IRQ_SWITCHOVER) != 0, $sformatf(
          "IRQ_STATUS.switchover set at the commit epoch (0x%08x)", e.irq_status));
    check(e.sts[2:0] == `MTO_ST_PLL && e.sts[4], $sformatf(
          "phase lock and lock kept at the switchover (SERVO_STS 0x%08x)", e.sts));
    rc_follow_pstep("switchover", applied, expect_add);
    rc_epochs(20);
    rc_judge_offsets("switchover", start_fs, 60 * RC_US, o_c - o_r);
    rc_wait_aligned("after the switchover", 400 * RC_US);
    rc_measure("after the switchover", 50);
    rc_expect_irq("switchover", RC_IRQ_APPLIED | RC_IRQ_SWITCHOVER, RC_IRQ_UNLOCK);

    // Port 0 now qualifies as the candidate and shows its asymmetry error
    deadline = $time + 100 * RC_US;
    do begin
      rc_epochs(1);
      e = rc_last();
    end while (!(e.cand_sts[0] && e.cand_sts[15:8] >= 4) && $time < deadline);
    rq_rd64(A_CAND_OFS_HI, cofs);
    check(e.cand_sts[0] && rc_abs(cofs + 64 * RC_NS_UNITS) < RC_NS_UNITS, $sformatf(
          "port 0 as candidate: CAND_STS 0x%08x, offset %.3f ns", e.cand_sts, real'(cofs) / 65536.0
          ));
    for (int k = 0; k < 10; k++) rq_rd(A_CXCNT + 12'(4 * k), cx[k]);
    note($sformatf("candidate counters: %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cx[0], cx[1], cx[2],
                   cx[3], cx[4], cx[5], cx[6], cx[7], cx[8], cx[9]));
    check(rc_l1_dreq_seen > 10 && rc_l1_resp_sent > 10, $sformatf(
          "port 1: %0d Delay_Req at the MDI, %0d Delay_Resp sent, %0d Syncs", rc_l1_dreq_seen,
          rc_l1_resp_sent, rc_l1_sync_sent));
  endtask

  // Out-of-range commits refused
  task automatic rc_test_refused();
    bit [31:0] sts, gen0, gen1, back, status;
    rc_epoch_t e;
    longint ok0, applied;
    bit [31:0] field;
    bit [31:0] slew;
    bit [31:0] ref_port;

    rc_epochs(8);
    rq_wr(A_IRQ_STATUS, 32'h0000_FFFF);
    rc_watch_lock = 1;
    rc_watch_align = 1;

    // Stage a gain change, a latency change and a step behind each bad field
    rq_wr(A_FREQ_KP, gain_reg(3, DDMTD_LOG2N - 12));
    rq_wr(A_RX_LAT0, 32'(rc_rx_lat0() + 10 * RC_NS_UNITS));
    rq_wr(A_STEP_SEC_HI, 0);
    rq_wr(A_STEP_SEC_LO, 0);
    rq_wr(A_STEP_NS, 1000);
    rq_wr(A_STEP_FRAC, 0);
    for (int i = 0; i < 3; i++) begin
      ref_port = i == 1 ? 0 : 32'(P);
      slew = i == 0 ? 32'h0010_0000 : 0;
      field = 32'(i == 1 ? A_SLEW_MAX >> 2 : A_REF_PORT >> 2);
      rq_wr(A_REF_PORT, ref_port);
      rq_wr(A_SLEW_MAX, slew);
      rq_rd(A_GEN, gen0);
      ok0 = rc_ffw_model_ok;
      rq_wr(A_COMMIT, 32'h3);
      rq_rd(A_COMMIT_STS, sts);
      check(sts[1] && !sts[0] && sts[15:8] == field[7:0], $sformatf(
            "commit %0d with REF_PORT %0d and SLEW_MAX 0x%08x refused, field 0x%02x (COMMIT_STS 0x%08x)",
            i,
            ref_port,
            slew,
            field,
            sts
            ));
      rq_rd(A_IRQ_STATUS, status);
      check(status[8] && !status[7] && !status[1], $sformatf(
            "refusal %0d: IRQ_STATUS 0x%08x has commit_refused alone", i, status));
      rq_wr(A_IRQ_STATUS, RC_IRQ_REFUSED);
      rq_rd(A_REF_PORT, back);
      check(back == ref_port, $sformatf("shadow REF_PORT keeps %0d after the refusal", back));
      rc_epochs(6);
      rq_rd(A_GEN, gen1);
      rq_rd(A_COMMIT_STS, sts);
      e = rc_last();
      check(gen1 == gen0 && sts[1:0] == 2'b10 && e.pstep_ok && e.pstep == 0, $sformatf(
            "refusal %0d: GEN %0d stays %0d, COMMIT_STS 0x%08x, PSTEP %0d", i, gen1, gen0, sts,
            e.pstep));
      check(rc_ffw_model_ok >= ok0 + 4 && rc_ffw_model_bad == 0, $sformatf(
            "refusal %0d: FFW follows the old gains over %0d epochs", i, rc_ffw_model_ok - ok0));
    end

    // Restore the bank and commit without the step
    rq_wr(A_REF_PORT, 0);
    rq_wr(A_SLEW_MAX, 32'h0010_0000);
    rq_wr(A_FREQ_KP, rc_active.freq_kp);
    rq_wr(A_RX_LAT0, 32'(rc_rx_lat0()));
    rq_rd(A_GEN, gen0);
    rc_commit(0, rc_active, applied);
    rq_rd(A_GEN, gen1);
    check(gen1 == gen0 + 1, $sformatf("restored bank committed, GEN %0d", gen1));
    rc_epochs(10);
    rc_measure("after the refusals", 40);
    rc_expect_irq("refusals", RC_IRQ_APPLIED, RC_IRQ_UNLOCK | RC_IRQ_UNALIGN);
  endtask

  // Commit applied at the epoch that finds the reference lost
  task automatic rc_test_commit_loss();
    rc_limits_t l;
    rc_epoch_t e, p;
    longint target, applied;
    bit [31:0] data;
    bit err;

    rc_epochs(8);
    rq_wr(A_IRQ_STATUS, 32'h0000_FFFF);

    // Link loss seen at epoch E, with a commit of FFW_DMAX = 1 applied at the same E
    rq_wr(A_FFW_DMAX, 1);
    rc_epochs(1);
    target = rc_last_k + 2;
    l = rc_lim;
    l.ffw_dmax = 1;
    rc_wait_cycle(rc_epoch_cycle(target) - 200);
    force dut.link_up = ~P'(1);
    note($sformatf("link_up of port 0 low in cycle %0d, epoch in cycle %0d", cycles,
                   rc_epoch_cycle(target)));

    // Place the access phase of the commit in the last cycle before the epoch
    rc_set_limits(l);
    rc_pending = rc_active;
    rc_commit_pending = 1;
    rc_applied_epoch = -1;
    rq(1, A_COMMIT, 32'h1, rc_epoch_cycle(target) - 1, data, err);
    check(!err, "commit in the cycle before the epoch accepted without PSLVERR");
    rc_epochs(1);
    e = rc_ep[target];
    p = rc_ep[target - 1];
    check(rc_applied_epoch == target && e.gen == p.gen + 1, $sformatf(
          "commit applied at the epoch of the loss (GEN %0d after %0d, applied at epoch %0d, target %0d)",
          e.gen, p.gen, rc_applied_epoch, target));
    check(e.sts[2:0] == `MTO_ST_HOLD && !e.sts[4] && !e.sts[7], $sformatf(
          "holdover from the epoch of the loss (SERVO_STS 0x%08x)", e.sts));
    check(rc_abs(e.ffw - p.ffw) <= 1, $sformatf(
          "holdover move within the new FFW_DMAX of 1: FFW %0d after %0d", e.ffw, p.ffw));
    rc_expect_irq("loss with commit", RC_IRQ_HOLDOVER | RC_IRQ_APPLIED, 0);
    for (int i = 0; i < 3; i++) begin
      rc_epochs(1);
      e = rc_last();
      p = rc_ep[rc_last_k - 1];
      check(e.sts[2:0] == `MTO_ST_HOLD && rc_abs(e.ffw - p.ffw) <= 1, $sformatf(
            "still in holdover (SERVO_STS 0x%08x), FFW %0d after %0d", e.sts, e.ffw, p.ffw));
    end

    // Restore the limit and the link
    l.ffw_dmax = 64'h8000_0000;
    rc_set_limits(l);
    rq_wr(A_FFW_DMAX, 32'h8000_0000);
    rc_commit(0, rc_active, applied);
    release dut.link_up;
    rc_wait_aligned("after the link returns", 600 * RC_US);

    // Pause the Syncs so that no offset comes, then commit EXCH_TIMEOUT = 3
    rc_epochs(4);
    u_master.next_sync_fs = cfg.master_phase_fs + u_master.rx_edge * T_FS + 30 * RC_US;
    rc_epochs(5);
    e = rc_last();
    check(e.sts[2:0] == `MTO_ST_PLL && e.sts[4], $sformatf(
          "phase lock kept without offsets while EXCH_TIMEOUT is 0 (SERVO_STS 0x%08x)", e.sts));
    rq_wr(A_IRQ_STATUS, 32'h0000_FFFF);
    rq_wr(A_EXCH_TIMEOUT, 3);
    rc_commit(0, rc_active, applied);
    if (applied < 3) return;
    e = rc_ep[applied];
    p = rc_ep[applied - 3];
    check(p.pre_ok && e.xcnt_post == p.xcnt_pre, $sformatf(
          "no offset in the three epochs up to the commit epoch (OFFSETS %0d, then %0d)", p.xcnt_pre,
          e.xcnt_post));
    check(e.sts[2:0] == `MTO_ST_HOLD, $sformatf(
          "reference judged lost by the new EXCH_TIMEOUT at the commit epoch (SERVO_STS 0x%08x)", e.sts
          ));
    rc_epochs(1);
    e = rc_last();
    check(e.sts[2:0] == `MTO_ST_FLL, $sformatf(
          "holdover left at the next epoch with the port usable (SERVO_STS 0x%08x)", e.sts));
    rq_wr(A_EXCH_TIMEOUT, 0);
    rc_commit(0, rc_active, applied);
    rc_wait_aligned("after the exchange timeout", 600 * RC_US);
    rc_measure("after the losses", 40);
  endtask

  // Latency re-trim whose drain crosses a second boundary
  task automatic rc_test_rollover();
    longint rx_wrong, boundary_fs, second_fs, k_commit, applied, start_fs, now_fs;
    real tod_err, pps_err;
    int n_pps;

    rx_wrong = rc_rx_lat0() + 13421773;
    rc_epochs(10);
    rc_expect_tod_error("with RX_LAT 204.8 ns above the PHY", 102400.0, 1000.0);

    // Apply the re-trim at an epoch about 10 us before the slave's second boundary
    second_fs = (cfg.master_t0_fs / FS_PER_SEC + 1) * FS_PER_SEC - cfg.master_t0_fs;
    boundary_fs = second_fs - 64'd102_400_000;
    now_fs = $time;
    k_commit = rc_last_k + (boundary_fs - 10 * RC_US - now_fs) / (RC_EPOCH * T_FS);
    check(k_commit > rc_last_k + 2, $sformatf(
          "lock reached %.1f us before the second boundary", real'(boundary_fs - now_fs) * 1.0e-9));
    if (k_commit <= rc_last_k + 2) return;
    while (rc_last_k < k_commit - 2) rc_epochs(1);
    n_pps = rc_pps_fs.size();
    rq_wr(A_IRQ_STATUS, 32'h0000_FFFF);
    rc_watch_lock = 1;
    rq_wr(A_RX_LAT0, 32'(rc_rx_lat0()));
    start_fs = $time;
    rc_commit(0, rc_active, applied);
    now_fs = $time;
    note($sformatf("re-trim applied %.2f us before the slave's second boundary",
                   real'(boundary_fs - now_fs) * 1.0e-9));
    rc_follow_pstep("re-trim across the second", applied, rc_pstep_of(rc_rx_lat0() - rx_wrong, 0, 0
                    ));
    rc_epochs(20);
    rc_judge_offsets("re-trim across the second", start_fs, 60 * RC_US, (rx_wrong - rc_rx_lat0()) / 2
                     );
    check(rc_pps_fs.size() == n_pps + 1, $sformatf("%0d PPS pulses across the boundary",
                                                   rc_pps_fs.size() - n_pps));
    if (rc_pps_fs.size() > n_pps) begin
      pps_err = real'(rc_pps_fs[n_pps] - second_fs) / 1000.0;
      tod_err = tod_error_at(rc_pps_fs[n_pps]);
      check(rc_absr(pps_err + tod_err) < 2000.0, $sformatf(
            "PPS %.1f ps from the master's second, slave TOD error there %.1f ps", pps_err, tod_err));
    end
    rc_wait_aligned("after the re-trim", 400 * RC_US);
    rc_measure("after the re-trim", 40);
    rc_expect_irq("re-trim across the second", RC_IRQ_APPLIED, RC_IRQ_UNLOCK);
  endtask

  // Tight FFW_DMAX while the alignment ramps the frequency after an ASYM change
  localparam longint RC_LIMIT_DMAX = 64'h0300_0000;
  localparam longint RC_LIMIT_ASYM = 64'h4000;
  localparam int RC_LIMIT_WINDOW = 30;
  localparam int RC_LIMIT_MIN_HITS = 5;

  task automatic rc_test_ffw_limit();
    rc_limits_t l;
    longint applied, start_fs, n_quiet, worst_e, ffw_low, ffw_high;
    int hits;
    rc_epoch_t e;

    rc_epochs(4);
    rc_expect_tod_error("with ASYM 0.25 ns above the fiber's asymmetry", 250.0, 100.0);
    rq_wr(A_IRQ_STATUS, 32'h0000_FFFF);
    rc_watch_lock = 1;

    // Seed the model from the loop as it runs now
    rc_model_want = 1;
    rc_epochs(4);
    check(rc_model_on, "servo model seeded from an epoch without a limit");
    if (!rc_model_on) return;

    // Commit the tight limit alone
    note($sformatf("FFW_DMAX to 0x%08x (%.4f ppm per epoch)", RC_LIMIT_DMAX,
                   real'(RC_LIMIT_DMAX) * 2.0 ** (-48) * 1.0e6));
    l = rc_lim;
    l.ffw_dmax = RC_LIMIT_DMAX;
    rc_set_limits(l);
    rc_model_next.ffw_dmax = 32'(RC_LIMIT_DMAX);
    rq_wr(A_FFW_DMAX, 32'(RC_LIMIT_DMAX));
    rc_commit(0, rc_active, applied);
    n_quiet = rc_model_hits.size();
    rc_epochs(10);
    note($sformatf("%0d epochs held at FFW_DMAX in the 10 epochs before the ASYM change",
                   rc_model_hits.size() - n_quiet));

    // Correct ASYM, which leaves the TOD 0.25 ns off the grid for the alignment to ramp away
    rq_wr(A_IRQ_STATUS, 32'h0000_FFFF);
    rq_wr(A_ASYM0, 32'(rc_asym0()));
    start_fs = $time;
    rc_commit(0, rc_active, applied);
    if (applied < 0) return;
    rc_follow_pstep("ASYM change", applied, rc_pstep_of(0, 0, -RC_LIMIT_ASYM));
    while (rc_last_k < applied + RC_LIMIT_WINDOW) rc_epochs(1);

    // Count the epochs held at the limit and look at the ramp
    hits = 0;
    foreach (rc_model_hits[i])
      if (rc_model_hits[i] >= applied && rc_model_hits[i] < applied + RC_LIMIT_WINDOW) hits++;
    worst_e = 0;
    ffw_low = rc_ep[applied].ffw;
    ffw_high = ffw_low;
    for (longint k = applied; k < applied + RC_LIMIT_WINDOW; k++) begin
      if (!rc_ep.exists(k) || !rc_ep[k].post_ok) continue;
      e = rc_ep[k];
      worst_e = rc_max(worst_e, rc_abs(e.phase_err));
      if (e.ffw < ffw_low) ffw_low = e.ffw;
      if (e.ffw > ffw_high) ffw_high = e.ffw;
    end
    note($sformatf("ramp: FFW from %.4f to %.4f ppm, phase error up to %.2f ps",
                   real'(ffw_low) * 2.0 ** (-48) * 1.0e6, real'(ffw_high) * 2.0 ** (-48) * 1.0e6,
                   real'(worst_e) * 2560.0 / 4294967296.0));
    check(hits >= RC_LIMIT_MIN_HITS, $sformatf(
          "model held the FFW at FFW_DMAX in %0d of the %0d epochs from the ASYM change, at least %0d needed",
          hits, RC_LIMIT_WINDOW, RC_LIMIT_MIN_HITS));

    rc_judge_offsets("ASYM change", start_fs, 60 * RC_US, RC_LIMIT_ASYM);
    rc_wait_aligned("after the ASYM change", 400 * RC_US);
    rc_measure("after the ASYM change", 40);
    rc_expect_irq("ASYM change", RC_IRQ_APPLIED, RC_IRQ_UNLOCK);

    // Judge the loop under the limit
    check(rc_model_on && rc_model_lost == 0, $sformatf(
          "servo model followed every epoch from the seed to the end (%0d stops)", rc_model_lost));
    check(rc_step_checked > 100 && rc_step_bad == 0, $sformatf(
          "FFW read back moved by at most FFW_DMAX in each of %0d epochs (worst %0d LSB, %0d beyond)",
          rc_step_checked, rc_step_worst, rc_step_bad));
    note($sformatf("%0d epochs held at FFW_DMAX in the whole run", rc_model_hits.size()));
  endtask

  // Set the registers that a test starts from and the reads it needs
  function automatic void rc_plan();
    case (cfg.test)
      "reconfig_asym": begin
        rc_setup(A_ASYM0, rc_asym0() + 64 * RC_NS_UNITS);
        rc_read_pstep = 1;
      end
      "reconfig_rx_lat": begin
        rc_setup(A_RX_LAT0, rc_rx_lat0() - 20 * RC_NS_UNITS);
        rc_read_pstep = 1;
      end
      "reconfig_tx_lat": rc_read_pstep = 1;
      "reconfig_switchover": begin
        rc_setup(A_ASYM0, rc_asym0() + 64 * RC_NS_UNITS);
        rc_setup(A_RX_LAT0 + 12'h10, RC_RX_PHY1_FS * 65536 / FS_PER_NS);
        rc_setup(A_TX_LAT0 + 12'h10, RC_TX_PHY1_FS * 65536 / FS_PER_NS);
        rc_setup(A_ASYM0 + 12'h10, (RC_FIBER1_MS_FS - RC_FIBER1_SM_FS) * 32768 / FS_PER_NS);
        rc_read_pstep = 1;
      end
      "reconfig_refused": rc_read_pstep = 1;
      "reconfig_rollover": begin
        rc_setup(A_RX_LAT0, rc_rx_lat0() + 13421773);
        rc_read_pstep = 1;
      end
      "reconfig_ffw_limit": begin
        rc_setup(A_ASYM0, rc_asym0() + RC_LIMIT_ASYM);
        rc_read_pstep = 1;
      end
      default: ;
    endcase
  endfunction

  // Set up the monitors and the registers a test starts from, before the first commit
  task automatic reconfig_setup();
    foreach (rc_rx[p]) rc_rx[p] = new($sformatf("port %0d RX timestamps", p));
    foreach (rc_tx[p]) rc_tx[p] = new($sformatf("port %0d TX timestamps", p));
    rc_per = new("periodic output");
    rc_on = 1;
    rc_active = rc_base_gains();
    rc_lim.slew_max = 64'h0010_0000;
    rc_lim.trim_max = 64'h002A_0000;
    rc_lim.align_max = 64'h0080_0000;
    rc_lim.ffw_dmax = 64'h8000_0000;
    rc_lim_prev = rc_lim;
    rc_model_cfg = '{default: 0};
    rc_model_cfg.servo_en = 1;
    rc_model_cfg.ffw_max = 32'h0D1B_7176;
    rc_model_cfg.ffw_dmax = 32'(rc_lim.ffw_dmax);
    rc_model_next = rc_model_cfg;
    rc_plan();
    rc_trace = $test$plusargs("RC_TRACE");
    foreach (rc_setup_addr[i]) wr(rc_setup_addr[i], rc_setup_data[i]);
    rc_ffw_armed = 1;
  endtask

  bit rc_go = 0;
  bit rc_started = 0;
  bit rc_test_done = 0;

  // Bring the block up as the lock tests do, then hand over to the test named by +TEST. The
  // tests run in processes of their own, which keeps each one small enough to compile.
  task automatic reconfig_group_run();
    configure(DDMTD_LOG2N);
    reconfig_setup();
    commit(0);
    servo_on_fs = $time;
    traffic_on  = 1;
    note("servo on, traffic on");
    if (cfg.preset) preset_time();
    else acquire_time();
    start_time_loop();
    rc_go = 1;
    wait (rc_test_done);
  endtask

  initial begin
    longint deadline;
    wait (rc_go);
    rc_tod_armed = 1;
    note("TOD monitor armed");
    wait (rc_e0 >= 0);
    rc_server_on = 1;
    deadline = $time + 1500 * RC_US;
    while (!rc_aligned_now() && $time < deadline) rc_epochs(1);
    check(rc_aligned_now(), $sformatf("locked and aligned %.1f us after the servo enable",
                                      real'($time - servo_on_fs) * 1.0e-9));
    case (cfg.test)
      "reconfig_gain", "reconfig_asym", "reconfig_rx_lat", "reconfig_tx_lat", "reconfig_switchover",
          "reconfig_refused", "reconfig_commit_loss", "reconfig_rollover", "reconfig_ffw_limit":
      begin
        rc_changing = 1;
        rc_started  = 1;
      end
      default: begin
        check(0, {"unknown test ", cfg.test});
        rc_test_done = 1;
      end
    endcase
  end

  initial begin
    wait (rc_started);
    if (cfg.test == "reconfig_gain") begin
      rc_test_gain();
      rc_test_done = 1;
    end
  end

  initial begin
    wait (rc_started);
    if (cfg.test == "reconfig_asym") begin
      rc_test_asym();
      rc_test_done = 1;
    end
  end

  initial begin
    wait (rc_started);
    if (cfg.test == "reconfig_rx_lat") begin
      rc_test_rx_lat();
      rc_test_done = 1;
    end
  end

  initial begin
    wait (rc_started);
    if (cfg.test == "reconfig_tx_lat") begin
      rc_test_tx_lat();
      rc_test_done = 1;
    end
  end

  initial begin
    wait (rc_started);
    if (cfg.test == "reconfig_switchover") begin
      rc_test_switchover();
      rc_test_done = 1;
    end
  end

  initial begin
    wait (rc_started);
    if (cfg.test == "reconfig_refused") begin
      rc_test_refused();
      rc_test_done = 1;
    end
  end

  initial begin
    wait (rc_started);
    if (cfg.test == "reconfig_commit_loss") begin
      rc_test_commit_loss();
      rc_test_done = 1;
    end
  end

  initial begin
    wait (rc_started);
    if (cfg.test == "reconfig_rollover") begin
      rc_test_rollover();
      rc_test_done = 1;
    end
  end

  initial begin
    wait (rc_started);
    if (cfg.test == "reconfig_ffw_limit") begin
      rc_test_ffw_limit();
      rc_test_done = 1;
    end
  end

  // Judge the run once the test is over
  initial begin
    wait (rc_test_done);
    // Judge the monitor over the whole run
    note($sformatf(
         "TOD monitor: %0d cycles and %0d windows of 2^N cycles, worst excess %.3f ps per cycle and %.3f ns per window, %.3f of SLEW_MAX used, TOD error moved up to %.3f ns per window",
         rc_cyc_checked,
         rc_win_checked,
         rc_worst_cyc * 1.0e3 / 4294967296.0,
         rc_worst_win / 4294967296.0,
         rc_worst_win_slew,
         rc_worst_err_move * 1.0e-6
         ));
    check(rc_err_move_bad == 0, $sformatf(
          "TOD error against the plant moved at most %.3f ns in 2^N cycles, bound there %.3f ns (%0d windows beyond)",
          rc_worst_err_move * 1.0e-6, rc_worst_err_bound * 1.0e-6, rc_err_move_bad));
    note($sformatf("FFW moved by at most %0d LSB (%.4f ppm) per epoch while the test ran",
                   rc_ffw_worst_change, real'(rc_ffw_worst_change) * 2.0 ** (-48) * 1.0e6));
    check(rc_win_checked > 100 && rc_cyc_bad == 0 && rc_win_bad == 0 && rc_tod_jumps == 0, $sformatf(
          "TOD never stepped and stayed within the slew, trim and alignment limits (%0d cycles, %0d windows beyond)",
          rc_cyc_bad,
          rc_win_bad
          ));
    check(rc_ffw_epochs > 50 && rc_ffw_bad == 0 && rc_ffw_hold_bad == 0 && rc_off_grid == 0,
          $sformatf(
          "FFW moved by at most FFW_DMAX in each of %0d epochs (worst %0d LSB), held while waiting, offered in cycle E + 65 (%0d off the grid)",
          rc_ffw_epochs,
          rc_ffw_worst,
          rc_off_grid
          ));
    check(rc_ffw_model_ok > 20 && rc_ffw_model_bad == 0, $sformatf(
          "FFW of %0d phase-locked epochs equals the model from the reported phase errors, %0d differ",
          rc_ffw_model_ok,
          rc_ffw_model_bad
          ));
    check(rc_trim_model_ok > 10 && rc_trim_model_bad == 0, $sformatf(
          "trim of %0d epochs equals the model from the reported offsets, %0d differ",
          rc_trim_model_ok,
          rc_trim_model_bad
          ));
    check(rc_lock_drops == 0 && rc_align_drops == 0, $sformatf(
          "lock held in every watched epoch (%0d epochs without lock, %0d without alignment)",
          rc_lock_drops,
          rc_align_drops
          ));
    if (rc_read_pstep)
      check(rc_pstep_unreadable == 0 && rc_pstep_rate_bad == 0, $sformatf(
            "PSTEP readable (%0d failed reads) and drained at no more than Cp per cycle (%0d epochs beyond, worst %.4f ns per epoch)",
            rc_pstep_unreadable,
            rc_pstep_rate_bad,
            real'(rc_pstep_rate_worst) / 4294967296.0
            ));
    check(rc_rec_unknown == 0 && rc_req_late == 0, $sformatf(
          "%0d of %0d records unknown or malformed, %0d timed requests late", rc_rec_unknown,
          rc_rec_read, rc_req_late));

    note($sformatf("simulated %.1f us, %0d core cycles", now_us(), cycles));
    $display("%s: %0d passed, %0d failed", cfg.test, n_pass, n_fail);
    if (n_fail > 0) $fatal(1, "%s failed", cfg.test);
    $finish;
  end
