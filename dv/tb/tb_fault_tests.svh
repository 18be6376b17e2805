// Exchange fault and Delay_Req rate tests

  localparam int XCNT_N = 10;
  localparam int XK_FILTERED = 0;
  localparam int XK_STALE_FUP = 1;
  localparam int XK_STALE_DRESP = 2;
  localparam int XK_GAP = 3;
  localparam int XK_DLY_OUTLIER = 4;
  localparam int XK_OFS_OUTLIER = 5;
  localparam int XK_RESEED = 6;
  localparam int XK_OFFSETS = 7;
  localparam int XK_DREQ_EVICT = 8;
  localparam int XK_DREQ_EXPIRE = 9;
  localparam int IRQ_FFW_WAIT = 14;
  localparam bit [31:0] IRQ_EXCH_MASK = 32'h0000_7E00;
  localparam bit [31:0] FAULT_GATE = 32'h0014_0000;
  localparam bit [31:0] FAULT_SLEW_MAX = 32'h0000_2000;
  localparam bit [31:0] FAULT_FFW_DMAX = 32'h0400_0000;
  localparam bit [31:0] FAULT_ALIGN_MAX = 32'h0080_0000;
  localparam bit [31:0] FAULT_TRIM_MAX = 32'h002A_0000;
  localparam int FAULT_TIMEOUT = 16;
  localparam longint QUIET_FS = 64'd2_000_000_000;

  localparam string XCNT_NAMES[XCNT_N] = '{
      "FILTERED",
      "STALE_FUP",
      "STALE_DRESP",
      "GAP",
      "DLY_OUTLIER",
      "OFS_OUTLIER",
      "RESEED",
      "OFFSETS",
      "DREQ_EVICT",
      "DREQ_EXPIRE"
  };

  // Expected exchange counts from the messages on the wire, by the pairing rules
  class exch_expect;
    bit [7:0] domain;
    bit [79:0] master_id;
    bit [79:0] own_port_id;
    real dly_gate_ns;
    real ofs_gate_ns;
    int reseed_cnt;
    int dly_filt;
    real asym_ns;
    int timeout;

    bit last_v;
    bit [15:0] last_seq;
    bit held_v;
    bit held_old;
    bit [15:0] held_seq;
    longint held_t2_fs;
    longint held_corr;
    bit entry_v[4];
    bit entry_old[4];
    bit [15:0] entry_seq[4];
    longint entry_t3_fs[4];
    int entry_age[4];
    longint entry_order[4];
    longint writes;
    bit ms_v;
    real ms_ns;
    bit mpd_seeded;
    real mpd_f_ns;
    real ofs_pred_ns;
    bit dly_seed;
    bit ofs_seed;
    int dly_rej;
    int ofs_rej;
    int cnt[XCNT_N];
    longint last_offset_fs;
    longint offset_fs[$];
    real least_outlier_ns;
    int delay_samples;

    function new();
      foreach (cnt[k]) cnt[k] = 0;
      mpd_f_ns = 0.0;
      ofs_pred_ns = 0.0;
      last_offset_fs = 0;
      least_outlier_ns = 1.0e30;
      delay_samples = 0;
      restart();
    endfunction

    // Clear the channel as a restart does
    function void restart();
      last_v = 0;
      held_v = 0;
      foreach (entry_v[i]) entry_v[i] = 0;
      ms_v = 0;
      mpd_seeded = 0;
      reseed();
    endfunction

    // Keep the channel running across a generation change, with the held Sync, the table and
    // the latest ms left to the old generation
    function void gen_change();
      held_old = 1;
      foreach (entry_old[i]) entry_old[i] = 1;
      ms_v = 0;
    endfunction

    function void reseed();
      dly_seed = 1;
      ofs_seed = 1;
      dly_rej  = 0;
      ofs_rej  = 0;
    endfunction

    // Judge a sample at a gate: 0 seed, 1 accepted, 2 outlier
    function int gate(bit ofs_gate, real x_ns);
      real g;
      g = ofs_gate ? ofs_gate_ns : dly_gate_ns;
      if (ofs_gate ? ofs_seed : dly_seed) begin
        if (ofs_gate) begin
          ofs_seed = 0;
          ofs_rej  = 0;
        end else begin
          dly_seed = 0;
          dly_rej  = 0;
        end
        return 0;
      end
      if (g != 0.0 && (x_ns > g || x_ns < -g)) begin
        cnt[ofs_gate ? XK_OFS_OUTLIER : XK_DLY_OUTLIER]++;
        if (x_ns < least_outlier_ns && x_ns > -least_outlier_ns)
          least_outlier_ns = x_ns < 0.0 ? -x_ns : x_ns;
        if (ofs_gate) ofs_rej++;
        else dly_rej++;
        if ((ofs_gate ? ofs_rej : dly_rej) >= (reseed_cnt == 0 ? 1 : reseed_cnt)) begin
          cnt[XK_RESEED]++;
          if (ofs_gate) begin
            ofs_seed = 1;
            ofs_rej  = 0;
          end else begin
            dly_seed = 1;
            dly_rej  = 0;
          end
        end
        return 2;
      end
      if (ofs_gate) ofs_rej = 0;
      else dly_rej = 0;
      return 1;
    endfunction

    // Complete a Sync pair, t1 and the correction from the message fields
    function void sync_pair(longint t2_fs, ptp_msg_t t1_msg, longint corr, longint at_fs);
      real ofs_ns;
      ms_ns = real'(t2_fs - longint'(t1_msg.ts_sec) * FS_PER_SEC - longint'(t1_msg.ts_ns) * FS_PER_NS)
          / 1.0e6 - real'(corr) / 65536.0;
      ms_v = 1;
      if (!mpd_seeded) return;
      ofs_ns = ms_ns - mpd_f_ns - asym_ns;
      if (gate(1, ofs_ns - ofs_pred_ns) != 2) begin
        ofs_pred_ns = ofs_ns;
        cnt[XK_OFFSETS]++;
        last_offset_fs = at_fs;
        offset_fs.push_back(at_fs);
      end
    endfunction

    // Take one message the slave received
    function void rx(wire_msg_t w);
      ptp_msg_t m;
      int hit;
      m = w.msg;
      if (m.msg_type != MSG_SYNC && m.msg_type != MSG_FOLLOW_UP && m.msg_type != MSG_DELAY_RESP)
        return;
      if (m.domain != domain || m.src_id != master_id ||
          (m.msg_type == MSG_DELAY_RESP && m.req_id != own_port_id)) begin
        cnt[XK_FILTERED]++;
        return;
      end
      case (m.msg_type)
        MSG_SYNC: begin
          if (last_v && m.seq_id != last_seq + 16'd1) cnt[XK_GAP]++;
          held_v   = 0;
          last_v   = 1;
          last_seq = m.seq_id;
          if (m.flags[9]) begin
            held_v = 1;
            held_old = 0;
            held_seq = m.seq_id;
            held_t2_fs = w.at_fs;
            held_corr = m.corr;
          end else begin
            sync_pair(w.at_fs, m, m.corr, w.at_fs);
          end
        end
        MSG_FOLLOW_UP: begin
          if (held_v && held_seq == m.seq_id) begin
            held_v = 0;
            if (!held_old) sync_pair(held_t2_fs, m, held_corr + m.corr, w.at_fs);
          end else begin
            cnt[XK_STALE_FUP]++;
          end
        end
        default: begin
          hit = -1;
          foreach (entry_v[i]) if (entry_v[i] && entry_seq[i] == m.seq_id) hit = i;
          if (hit < 0) begin
            cnt[XK_STALE_DRESP]++;
          end else if (entry_old[hit]) begin
            entry_v[hit] = 0;
          end else begin
            real sm_ns, mpd_ns, d_ns;
            int verdict;
            entry_v[hit] = 0;
            sm_ns = real'(longint'(m.ts_sec) * FS_PER_SEC + longint'(m.ts_ns) * FS_PER_NS -
                          entry_t3_fs[hit]) / 1.0e6 - real'(m.corr) / 65536.0;
            if (ms_v) begin
              mpd_ns = (ms_ns + sm_ns) / 2.0;
              d_ns = mpd_ns - mpd_f_ns;
              verdict = gate(0, d_ns);
              if (verdict == 0) mpd_f_ns = mpd_ns;
              if (verdict == 1) mpd_f_ns += d_ns / real'(1 << dly_filt);
              if (verdict != 2) mpd_seeded = 1;
              delay_samples++;
            end
          end
        end
      endcase
    endfunction

    // Take one Delay_Req the slave sent
    function void tx(wire_msg_t w);
      int slot;
      longint oldest;
      if (w.msg.msg_type != MSG_DELAY_REQ) return;
      if (w.msg.domain != domain) begin
        cnt[XK_FILTERED]++;
        return;
      end
      slot = -1;
      foreach (entry_v[i]) if (entry_v[i] && entry_seq[i] == w.msg.seq_id) slot = i;
      if (slot < 0) foreach (entry_v[i]) if (!entry_v[i] && slot < 0) slot = i;
      if (slot < 0) begin
        oldest = 64'h7FFF_FFFF_FFFF_FFFF;
        foreach (entry_v[i])
        if (entry_order[i] < oldest) begin
          oldest = entry_order[i];
          slot   = i;
        end
        cnt[XK_DREQ_EVICT]++;
      end
      entry_v[slot] = 1;
      entry_old[slot] = 0;
      entry_seq[slot] = w.msg.seq_id;
      entry_t3_fs[slot] = w.at_fs;
      entry_age[slot] = 0;
      entry_order[slot] = writes++;
    endfunction

    // Age the Delay_Req entries at an epoch
    function void epoch();
      foreach (entry_v[i]) begin
        if (!entry_v[i]) continue;
        entry_age[i]++;
        if (timeout != 0 && entry_age[i] >= timeout) begin
          entry_v[i] = 0;
          cnt[XK_DREQ_EXPIRE]++;
        end
      end
    endfunction

    function int outstanding();
      int n;
      n = 0;
      foreach (entry_v[i]) n += entry_v[i];
      return n;
    endfunction
  endclass

  // One event for the expectation, in master time
  typedef struct {
    longint at_fs;
    int kind;
    int index;
  } fx_event_t;

  localparam int FX_WIRE = 0;
  localparam int FX_EPOCH = 1;
  localparam int FX_GEN = 2;
  localparam int FX_RESEED = 3;

  exch_expect fx;
  bit fx_on = 0;
  int fx_wire_done = 0;
  bit fx_wire_taken[int];
  longint fx_epoch_fs[$];
  int fx_epoch_done = 0;
  fx_event_t fx_ctrl[$];
  int fx_ctrl_done = 0;
  int fx_counts_base[XCNT_N];
  bit [31:0] fx_dut_base[XCNT_N];
  int fx_count_errors = 0;

  // Plant-side watches of the limits and the loop
  bit fault_watch = 0;
  int tod_windows = 0;
  int tod_violations = 0;
  real tod_worst_ratio = 0.0;
  real tod_worst_ps = 0.0;
  real tod_err_peak_ps = 0.0;
  int ffw_checked = 0;
  int ffw_violations = 0;
  int ffw_unstable = 0;
  real ffw_worst_ratio = 0.0;
  int ffw_at_limit = 0;
  bit ffw_wait_due = 0;
  int ffw_wait_epochs = 0;
  longint hold_rise_fs[$];
  longint irq_rise_fs = 0;
  int fault_losses = 0;
  int fault_rx_read = 0;
  int fault_tx_read = 0;
  int fault_rx_unknown = 0;
  int fault_tx_unknown = 0;
  int fault_tx_dup = 0;
  int fault_bad_fields = 0;
  int fault_coarse = 0;
  bit [2:0] fault_state = 0;
  bit fault_locked = 0;
  bit fault_aligned = 0;
  longint state_change_fs[$];
  bit [2:0] state_change_to[$];
  err_stats fault_rx_stats;
  err_stats fault_tx_stats;

  function automatic bit fault_test_selected(string name);
    return name.substr(0, 10) == "exch_faults" || name.substr(0, 11) == "exch_timeout" ||
        name.substr(0, 8) == "dreq_rate";
  endfunction

  function automatic real fs_to_us(longint fs);
    return real'(fs) * 1.0e-9;
  endfunction

  // Feed the expectation with everything before a cut, in time order
  function automatic void fx_advance(longint cut_fs);
    fx_event_t ev[$];
    fx_event_t e;
    int at;

    for (int i = fx_wire_done; i < truth.wire_log.size(); i++) begin
      if (fx_wire_taken.exists(i)) continue;
      if (truth.wire_log[i].at_fs >= cut_fs) continue;
      fx_wire_taken[i] = 1;
      ev.push_back('{truth.wire_log[i].at_fs, FX_WIRE, i});
    end
    while (fx_wire_taken.exists(fx_wire_done)) begin
      fx_wire_taken.delete(fx_wire_done);
      fx_wire_done++;
    end
    while (fx_epoch_done < fx_epoch_fs.size() && fx_epoch_fs[fx_epoch_done] < cut_fs) begin
      ev.push_back('{fx_epoch_fs[fx_epoch_done], FX_EPOCH, 0});
      fx_epoch_done++;
    end
    while (fx_ctrl_done < fx_ctrl.size() && fx_ctrl[fx_ctrl_done].at_fs < cut_fs) begin
      ev.push_back(fx_ctrl[fx_ctrl_done]);
      fx_ctrl_done++;
    end

    // Sort by time, keeping the order of equal times
    for (int i = 1; i < ev.size(); i++) begin
      e  = ev[i];
      at = i;
      while (at > 0 && ev[at-1].at_fs > e.at_fs) begin
        ev[at] = ev[at-1];
        at--;
      end
      ev[at] = e;
    end

    foreach (ev[i]) begin
      case (ev[i].kind)
        FX_WIRE: begin
          if (truth.wire_log[ev[i].index].tx) fx.tx(truth.wire_log[ev[i].index]);
          else fx.rx(truth.wire_log[ev[i].index]);
        end
        FX_EPOCH: fx.epoch();
        FX_GEN: fx.gen_change();
        default: fx.reseed();
      endcase
    end
  endfunction

  // Set up the expectation from the values the firmware programs
  function automatic void fx_start();
    fx = new();
    fx.domain = cfg.domain;
    fx.master_id = {cfg.master_id, cfg.master_port};
    fx.own_port_id = {cfg.own_id, 16'd1};
    fx.dly_gate_ns = real'(FAULT_GATE) / 65536.0;
    fx.ofs_gate_ns = real'(FAULT_GATE) / 65536.0;
    fx.reseed_cnt = 4;
    fx.dly_filt = 3;
    fx.asym_ns = real'(longint'(signed'(32'((cfg.fiber_ms_fs - cfg.fiber_sm_fs) * 32768 / FS_PER_NS
                                             )))) / 65536.0;
    fx.timeout = FAULT_TIMEOUT;
    fx_wire_done = truth.wire_log.size();
    fx_on = 1;
  endfunction

  localparam int TOD_STEP = 16;
  localparam int TOD_SPAN = (1 << DDMTD_LOG2N) / TOD_STEP;

  bit fault_mon_on = 0;
  longint tod_sec_q[$];
  longint tod_ns_q[$];
  longint tod_frac_q[$];
  longint ffw_offer_cycle = 0;
  longint ffw_prev_offer = 0;
  longint ffw_prev_value = 0;
  bit ffw_prev_valid = 0;
  bit ffw_prev_ready = 0;
  bit ffw_have_prev = 0;
  logic [39:0] ffw_prev_data;

  // Check the TOD advance over the last 2^N cycles against the slew, trim and alignment limits
  function automatic void tod_watch();
    longint dns, adv;
    real nominal, dev, bound, ratio;
    if (!fault_watch || rst) begin
      tod_sec_q.delete();
      tod_ns_q.delete();
      tod_frac_q.delete();
      return;
    end
    tod_sec_q.push_back(longint'(m_tod_sec));
    tod_ns_q.push_back(longint'(m_tod_ns));
    tod_frac_q.push_back(longint'(m_tod_frac));
    if (tod_sec_q.size() <= TOD_SPAN) return;
    nominal = real'(longint'(1) << DDMTD_LOG2N) * 2.56 * 4294967296.0;
    bound = real'(FAULT_SLEW_MAX) * 65536.0 + real'(longint'(1) << DDMTD_LOG2N) *
        real'(FAULT_TRIM_MAX) / 256.0 + real'(FAULT_ALIGN_MAX) * 2.56 + 4.0;
    dns = (tod_sec_q[TOD_SPAN] - tod_sec_q[0]) * 64'd1_000_000_000 + tod_ns_q[TOD_SPAN] -
        tod_ns_q[0];
    adv = dns * 64'd4294967296 + tod_frac_q[TOD_SPAN] - tod_frac_q[0];
    dev = real'(adv) - nominal;
    ratio = (dev < 0.0 ? -dev : dev) / bound;
    tod_windows++;
    if (ratio > tod_worst_ratio) begin
      tod_worst_ratio = ratio;
      tod_worst_ps = dev * 1000.0 / 4294967296.0;
    end
    if (ratio > 1.0) begin
      tod_violations++;
      if (tod_violations <= 5)
        note($sformatf(
             "TOD moved %.1f ps beyond the nominal advance in 2^N cycles, limit %.1f ps",
             dev * 1000.0 / 4294967296.0,
             bound * 1000.0 / 4294967296.0
             ));
    end
    void'(tod_sec_q.pop_front());
    void'(tod_ns_q.pop_front());
    void'(tod_frac_q.pop_front());
  endfunction

  // Follow the TOD error against master time
  function automatic void tod_err_watch();
    longint tod_fs;
    real err;
    if (!fault_watch) return;
    tod_fs = longint'(m_tod_sec) * FS_PER_SEC + longint'(m_tod_ns) * FS_PER_NS;
    err = (real'(tod_fs - longint'(clk_rise_fs) - cfg.master_t0_fs) +
           real'(m_tod_frac) * 1.0e6 / 4294967296.0) / 1000.0;
    if ((err < 0.0 ? -err : err) > (tod_err_peak_ps < 0.0 ? -tod_err_peak_ps : tod_err_peak_ps))
      tod_err_peak_ps = err;
  endfunction

  // Check every FFW transfer against FFW_DMAX per epoch since the previous one
  function automatic void ffw_watch();
    longint value, delta, k;
    real ratio;
    if (rst) begin
      ffw_prev_valid = 0;
      ffw_have_prev  = 0;
      return;
    end
    if (dut.epoch && m_ffw_valid && !m_ffw_ready && fault_watch) begin
      ffw_wait_due = 1;
      ffw_wait_epochs++;
    end
    if (m_ffw_valid && !(ffw_prev_valid && !ffw_prev_ready)) ffw_offer_cycle = cycles;
    if (fault_watch && ffw_prev_valid && !ffw_prev_ready && m_ffw_valid &&
        m_ffw_data != ffw_prev_data)
      ffw_unstable++;
    if (m_ffw_valid && m_ffw_ready) begin
      value = longint'(signed'(m_ffw_data));
      if (ffw_have_prev && fault_watch) begin
        delta = value - ffw_prev_value;
        if (delta < 0) delta = -delta;
        k = (cycles - ffw_prev_offer + 1) / (64'd1 << DDMTD_LOG2N) + 1;
        ratio = real'(delta) / (real'(k) * real'(FAULT_FFW_DMAX));
        ffw_checked++;
        if (ratio > ffw_worst_ratio) ffw_worst_ratio = ratio;
        if (delta > (k - 1) * longint'(FAULT_FFW_DMAX)) ffw_at_limit++;
        if (ratio > 1.0) begin
          ffw_violations++;
          if (ffw_violations <= 5)
            note($sformatf(
                 "FFW moved by %0d LSB over %0d epochs, limit %0d per epoch",
                 delta,
                 k,
                 FAULT_FFW_DMAX
                 ));
        end
      end
      ffw_have_prev  = 1;
      ffw_prev_value = value;
      ffw_prev_offer = ffw_offer_cycle;
    end
    ffw_prev_valid = m_ffw_valid;
    ffw_prev_ready = m_ffw_ready;
    ffw_prev_data  = m_ffw_data;
  endfunction

  // Watch the epochs, irq, the FFW and the TOD in every cycle of these tests only
  initial begin
    bit irq_prev;
    longint n;
    irq_prev = 0;
    n = 0;
    wait (fault_mon_on);
    forever begin
      @(negedge clk);
      n++;
      if (dut.epoch && fx_on) fx_epoch_fs.push_back(longint'(clk_rise_fs) + cfg.master_t0_fs);
      if (irq && !irq_prev) irq_rise_fs = $time;
      irq_prev = irq;
      ffw_watch();
      if (n % TOD_STEP == 0) tod_watch();
      if (n % 64 == 0) tod_err_watch();
    end
  end

  // Check one record read from a FIFO against the wire
  function automatic void fault_take_record(bit is_tx, bit [31:0] w[4]);
    logic [93:0] ts;
    int seq;
    longint true_fs;
    real err;

    ts = {w[1][15:0], w[2], w[3][29:0], w[1][31:16]};
    seq = int'(w[0][31:16]);
    if (!w[0][3] || w[0][15:8] != cfg.domain || w[0][7:4] != (is_tx ? MSG_DELAY_REQ : MSG_SYNC))
    begin
      fault_bad_fields++;
      note($sformatf("%s record with word 0 0x%08x", is_tx ? "TX" : "RX", w[0]));
      return;
    end
    if (is_tx) begin
      fault_tx_read++;
      if (!truth.dreq_departure.exists(seq)) begin
        fault_tx_unknown++;
        return;
      end
      if (tx_seen_seq.exists(seq)) fault_tx_dup++;
      tx_seen_seq[seq] = 1;
      true_fs = truth.dreq_departure[seq];
    end else begin
      fault_rx_read++;
      if (!truth.take_sync_copy(seq, true_fs)) begin
        fault_rx_unknown++;
        note($sformatf("RX record of Sync %0d that the slave did not receive", seq));
        return;
      end
    end
    if (aligned_fs == 0 || true_fs - cfg.master_t0_fs <= aligned_fs) return;
    err = ts_err_ps(ts, true_fs);
    if (is_tx) fault_tx_stats.add(err);
    else fault_rx_stats.add(err);
    if (!is_tx && w[0][2]) fault_coarse++;
    if (err > 50.0 || err < -50.0)
      note($sformatf("%s seq 0x%04x error %.1f ps", is_tx ? "TX" : "RX", seq, err));
  endfunction

  // Drain both FIFOs of port 0 and follow the servo state
  task automatic fault_service_body();
    bit [31:0] lvl, sts;
    bit [31:0] w[4];
    for (int dir = 0; dir < 2; dir++) begin
      rd(dir ? A_TXLVL0 : A_RXLVL0, lvl);
      repeat (int'(lvl[6:0])) begin
        for (int k = 0; k < 4; k++) rd((dir ? A_TXREC0 : A_RXREC0) + 12'(4 * k), w[k]);
        fault_take_record(dir == 1, w);
      end
    end
    rd(A_SERVO_STS, sts);
    loss_poll_note(sts);
    if (sts[2:0] != fault_state) begin
      state_change_fs.push_back($time);
      state_change_to.push_back(sts[2:0]);
      if (fx_on && (sts[2:0] == `MTO_ST_PLL ||
                    (fault_state == `MTO_ST_HOLD && sts[2:0] == `MTO_ST_FLL)))
        fx_ctrl.push_back('{$time + cfg.master_t0_fs, FX_RESEED, 0});
    end
    if (sts[4] && locked_fs == 0) locked_fs = $time;
    if (sts[5] && aligned_fs == 0 && time_on_fs > 0) aligned_fs = $time;
    if (fault_watch && ((fault_locked && !sts[4]) || (fault_aligned && !sts[5]))) fault_losses++;
    fault_state   = sts[2:0];
    fault_locked  = sts[4];
    fault_aligned = sts[5];
  endtask

  task automatic fault_service();
    work(WORK_FAULT_SERVICE);
  endtask

  task automatic fault_serve(longint fs);
    longint stop_fs;
    stop_fs = $time + fs;
    while ($time < stop_fs) begin
      fault_service();
      if ($time >= next_report_fs) begin
        report_status();
        next_report_fs = $time + 100 * US_FS;
      end
      idle(200);
    end
  endtask

  // Read the exchange counters and the interrupt status where no message can be in flight.
  // The raised exchange sources are taken to the pin and cleared inside the same quiet window.
  task automatic fault_snapshot(output bit [31:0] x[XCNT_N], output bit [31:0] irq_bits);
    longint start_fs, end_fs, at;
    bit [31:0] status, enable;
    bit clean;
    int tries;
    irq_bits = 0;
    tries = 0;
    do begin
      if (dreq_mode) service();
      else fault_service();
      idle(50);
      start_fs = $time;
      for (int k = 0; k < XCNT_N; k++) rd(A_XCNT + 12'(4 * k), x[k]);
      rd(A_IRQ_STATUS, status);
      irq_bits |= status;
      if ((status & IRQ_EXCH_MASK) != 0) begin
        rd(A_IRQ_ENABLE, enable);
        wr(A_IRQ_ENABLE, status & IRQ_EXCH_MASK);
        irq_expect(1, $sformatf("with the raised exchange sources 0x%04x enabled", status &
                                                                                  IRQ_EXCH_MASK));
        wr(A_IRQ_STATUS, status & IRQ_EXCH_MASK);
        irq_expect(0, "after they are cleared");
        wr(A_IRQ_ENABLE, enable);
      end
      end_fs = $time;
      idle(200);

      // Accept the reading when no message and no epoch came near it
      clean = 1;
      for (int i = truth.wire_log.size() - 1; i >= 0 && i >= truth.wire_log.size() - 16; i--) begin
        at = truth.wire_log[i].at_fs - cfg.master_t0_fs;
        if (at > start_fs - QUIET_FS && at < end_fs + 64'd500_000_000) clean = 0;
      end
      for (int i = fx_epoch_fs.size() - 1; i >= 0; i--) begin
        at = fx_epoch_fs[i] - cfg.master_t0_fs;
        if (at < start_fs - 64'd100_000_000) break;
        if (at < end_fs) clean = 0;
      end
      tries++;
    end while (!clean && tries < 200);
    if (!clean) check(0, "found a quiet moment to read the exchange counters");
    fx_advance(start_fs + cfg.master_t0_fs);
  endtask

  // Take the counters and status as the base of the next comparison
  function automatic void fault_base(bit [31:0] x[XCNT_N]);
    for (int k = 0; k < XCNT_N; k++) begin
      fx_counts_base[k] = fx.cnt[k];
      fx_dut_base[k] = x[k];
    end
    ffw_wait_due = 0;
  endfunction

  // Compare the counter changes since the last reading with the expectation
  function automatic void fault_judge(string what, bit [31:0] x[XCNT_N], bit [31:0] irq_bits);
    string s;
    bit ok;
    int want, got;
    bit [31:0] want_irq;
    ok = 1;
    want_irq = 0;
    s = "";
    for (int k = 0; k < XCNT_N; k++) begin
      want = fx.cnt[k] - fx_counts_base[k];
      got  = int'(x[k] - fx_dut_base[k]);
      if (want != got) ok = 0;
      if (want != 0 || got != 0) s = {s, $sformatf(" %s %0d/%0d", XCNT_NAMES[k], got, want)};
      if (k >= XK_STALE_FUP && k <= XK_OFS_OUTLIER && want > 0) want_irq[8+k] = 1;
    end
    if (ffw_wait_due) want_irq[IRQ_FFW_WAIT] = 1;
    if (!ok) fx_count_errors++;
    check(ok, $sformatf("%s: exchange counts seen/expected%s", what, s));
    check((irq_bits & IRQ_EXCH_MASK) == want_irq, $sformatf(
          "%s: IRQ_STATUS exchange and ffw_wait bits 0x%04x, expected 0x%04x",
          what,
          irq_bits & IRQ_EXCH_MASK,
          want_irq
          ));
    fault_base(x);
  endfunction

  // Commit the gates, timeout and limits the fault tests run with
  task automatic fault_limits();
    longint req_fs;
    wr(A_DLY_GATE, FAULT_GATE);
    wr(A_OFS_GATE, FAULT_GATE);
    wr(A_RESEED_CNT, 4);
    wr(A_EXCH_TIMEOUT, FAULT_TIMEOUT);
    wr(A_SLEW_MAX, FAULT_SLEW_MAX);
    wr(A_FFW_DMAX, FAULT_FFW_DMAX);
    wr(A_ALIGN_MAX, FAULT_ALIGN_MAX);
    wr(A_TRIM_MAX, FAULT_TRIM_MAX);
    note($sformatf(
         "gates %.1f ns, EXCH_TIMEOUT %0d epochs, SLEW_MAX %.1f ps, FFW_DMAX %.4f ppm per epoch",
         real'(FAULT_GATE) / 65536.0,
         FAULT_TIMEOUT,
         real'(FAULT_SLEW_MAX) * 1000.0 / 65536.0,
         real'(FAULT_FFW_DMAX) * 2.0 ** (-48) * 1.0e6
         ));
    req_fs = $time;
    fx_start();
    commit(0);

    // Change the expectation's generation at the epoch that applied the commit
    foreach (fx_epoch_fs[i]) begin
      if (fx_epoch_fs[i] - cfg.master_t0_fs > req_fs) begin
        fx_ctrl.push_back('{fx_epoch_fs[i], FX_GEN, 0});
        break;
      end
    end
    if (fx_ctrl.size() == 0) fx_ctrl.push_back('{req_fs + cfg.master_t0_fs, FX_GEN, 0});
  endtask
  // Bring the block to lock and alignment as the lock tests do, then arm the expectation
  task automatic fault_bring_up(output bit [31:0] x[XCNT_N]);
    bit [31:0] irq_bits;
    longint deadline;

    fault_rx_stats = new("RX timestamps");
    fault_tx_stats = new("TX timestamps");
    configure(DDMTD_LOG2N);
    commit(0);
    servo_on_fs = $time;
    traffic_on  = 1;
    note("servo on, traffic on");
    if (cfg.preset) preset_time();
    else acquire_time();
    start_time_loop();
    deadline = $time + 1500 * US_FS;
    while (aligned_fs == 0 && $time < deadline) serve_for(5 * US_FS);
    check(locked_fs > 0 && aligned_fs > 0, aligned_fs > 0 ? $sformatf(
          "locked %.1f us and aligned %.1f us after servo enable",
          fs_to_us(locked_fs - servo_on_fs),
          fs_to_us(aligned_fs - servo_on_fs)
          ) : "aligned within 1.5 ms of the servo enable");

    // Score from here with the records of every Sync copy on the wire
    serve_for(10 * US_FS);
    foreach (rx_seen_seq[seq]) begin
      longint unused;
      void'(truth.take_sync_copy(seq, unused));
    end
    fault_state   = `MTO_ST_PLL;
    fault_locked  = 1;
    fault_aligned = 1;

    // Commit the fault settings and let the exchange settle on them
    fault_limits();
    fault_serve(2 * (64'd1 << DDMTD_LOG2N) * T_FS + 40 * US_FS);
    fault_watch = 1;
    fault_serve(10 * US_FS);
    fault_snapshot(x, irq_bits);
    fault_base(x);
    check(fx.last_v && fx.ms_v && fx.mpd_seeded && !fx.dly_seed && !fx.ofs_seed, $sformatf(
          "expectation warmed up after the commit (%0d delay samples, mpd %.3f ns)",
          fx.delay_samples,
          fx.mpd_f_ns
          ));
    note($sformatf("fault settings applied, state %0d locked %0d aligned %0d", fault_state,
                   fault_locked, fault_aligned));
  endtask

  // Arm one fault on the master's next Sync or Delay_Resp and judge what it did
  task automatic fault_case(string what, fault_e f, bit on_resp);
    bit [31:0] x[XCNT_N];
    bit [31:0] irq_bits;
    int applied0;
    longint limit_fs;
    applied0 = u_master.faults_applied;
    if (on_resp) u_master.resp_fault = f;
    else u_master.sync_fault = f;
    limit_fs = $time + 60 * US_FS;
    while (u_master.faults_applied == applied0 && $time < limit_fs) fault_serve(US_FS);
    check(u_master.faults_applied > applied0, $sformatf("%s: fault applied by the master", what));
    note($sformatf("%s applied", what));
    fault_serve(14 * US_FS);
    fault_snapshot(x, irq_bits);
    fault_judge(what, x, irq_bits);
  endtask

  // Let a second master send on the link for a while
  task automatic fault_rogue(longint span_fs);
    bit [31:0] x[XCNT_N];
    bit [31:0] irq_bits;
    int sent;
    sent = u_master.rogue_sent;
    u_master.rogue_next_fs = 0;
    u_master.rogue_on = 1;
    note("second master on");
    fault_serve(span_fs);
    u_master.rogue_on = 0;
    note($sformatf("second master off after %0d Syncs", u_master.rogue_sent - sent));
    fault_serve(14 * US_FS);
    fault_snapshot(x, irq_bits);
    fault_judge("second master", x, irq_bits);
  endtask

  // Hold the PLL's ready low for some epochs
  task automatic fault_ffw_stall(int epochs);
    bit [31:0] x[XCNT_N];
    bit [31:0] irq_bits;
    int waited0;
    waited0 = ffw_wait_epochs;
    note($sformatf("m_ffw_ready held low for %0d epochs", epochs));
    force u_osc.m_ffw_ready = 1'b0;
    fault_serve(longint'(epochs) * (64'd1 << DDMTD_LOG2N) * T_FS);
    release u_osc.m_ffw_ready;
    fault_serve(10 * US_FS);
    check(ffw_wait_epochs - waited0 >= epochs - 2, $sformatf(
          "FFW waited at %0d epochs of the stall", ffw_wait_epochs - waited0));
    fault_snapshot(x, irq_bits);
    fault_judge("ready held low", x, irq_bits);
  endtask

  // Judge the limits, the loop and the records at the end of a fault test
  task automatic fault_final(bit hold_expected);
    int missing;

    note($sformatf(
         "TOD over %0d windows of 2^N cycles: worst %.1f ps beyond nominal, %.2f of the limit",
         tod_windows,
         tod_worst_ps,
         tod_worst_ratio
         ));
    check(tod_windows > 0 && tod_violations == 0, $sformatf(
          "TOD within SLEW_MAX, trim and alignment per 2^N cycles (%0d of %0d windows beyond)",
          tod_violations,
          tod_windows
          ));
    check(ffw_checked > 0 && ffw_violations == 0 && ffw_unstable == 0, $sformatf(
          "FFW transfers within FFW_DMAX per epoch: %0d checked, %0d beyond, %0d at the limit, worst %.2f of the limit, %0d data changes while waiting",
          ffw_checked,
          ffw_violations,
          ffw_at_limit,
          ffw_worst_ratio,
          ffw_unstable
          ));
    check(tod_err_peak_ps <= 100.0 && tod_err_peak_ps >= -100.0, $sformatf(
          "TOD error against master time within 100 ps, peak %.1f ps", tod_err_peak_ps));
    if (!hold_expected)
      check(fault_losses == 0 && state_change_fs.size() == 0, $sformatf(
            "lock and alignment held through the faults (%0d losses, %0d state changes)",
            fault_losses,
            state_change_fs.size()
            ));
    check(fx_count_errors == 0, $sformatf("%0d readings differ from the expectation",
                                          fx_count_errors));
    if (fx.cnt[XK_DLY_OUTLIER] + fx.cnt[XK_OFS_OUTLIER] > 0)
      note($sformatf(
           "smallest sample the expectation rejected at a gate %.1f ns, against %.3f ns of TOD error",
           fx.least_outlier_ns,
           tod_err_peak_ps / 1000.0
           ));

    // Timestamps of every record read after alignment
    note(fault_rx_stats.show());
    note(fault_tx_stats.show());
    check(fault_rx_stats.n >= 20 && fault_rx_stats.over_50 <= fault_rx_stats.n / 1000 &&
              fault_rx_stats.over_200 == 0, $sformatf(
          "RX timestamps: %0d of %0d beyond 50 ps, %0d beyond 200 ps",
          fault_rx_stats.over_50,
          fault_rx_stats.n,
          fault_rx_stats.over_200
          ));
    check(fault_tx_stats.n >= 10 && fault_tx_stats.over_50 <= fault_tx_stats.n / 1000 &&
              fault_tx_stats.over_200 == 0, $sformatf(
          "TX timestamps: %0d of %0d beyond 50 ps, %0d beyond 200 ps",
          fault_tx_stats.over_50,
          fault_tx_stats.n,
          fault_tx_stats.over_200
          ));
    check(fault_coarse == 0, $sformatf("%0d coarse RX records after alignment", fault_coarse));

    // Records and counters against the wire
    missing = 0;
    foreach (truth.sync_copies[seq]) missing += truth.sync_copies[seq].size();
    check(missing == 0 && fault_rx_unknown == 0 && fault_tx_unknown == 0 && fault_tx_dup == 0 &&
              fault_bad_fields == 0, $sformatf(
          "records: %0d RX and %0d TX read, %0d Sync copies without a record, %0d unknown RX, %0d unknown TX, %0d duplicated TX, %0d with wrong fields",
          fault_rx_read,
          fault_tx_read,
          missing,
          fault_rx_unknown,
          fault_tx_unknown,
          fault_tx_dup,
          fault_bad_fields
          ));
    fault_counters();
  endtask

  // Check the port counters against the messages at the MDI
  task automatic fault_counters();
    bit [31:0] c[13];
    bit [31:0] rx_lvl, tx_lvl;
    int syncs, generals, dreqs;
    syncs = 0;
    generals = 0;
    dreqs = 0;
    foreach (truth.wire_log[i]) begin
      if (truth.wire_log[i].tx) dreqs++;
      else if (truth.wire_log[i].msg.msg_type == MSG_SYNC) syncs++;
      else generals++;
    end
    for (int k = 0; k < 13; k++) rd(A_CNT0 + 12'(4 * k), c[k]);
    rd(A_RXLVL0, rx_lvl);
    rd(A_TXLVL0, tx_lvl);
    check(c[0] == c[2] + rx_lvl + c[1] && c[9] == c[11] + tx_lvl + c[10], $sformatf(
          "seen = read + waiting + dropped: RX %0d %0d %0d %0d, TX %0d %0d %0d %0d",
          c[0],
          c[2],
          rx_lvl,
          c[1],
          c[9],
          c[11],
          tx_lvl,
          c[10]
          ));
    check(c[0] == syncs && c[7] == generals && c[9] == dreqs && c[1] == 0 && c[10] == 0, $sformatf(
          "RX_SEEN %0d for %0d Syncs, RX_GENERAL %0d for %0d general messages, TX_SEEN %0d for %0d Delay_Reqs, no drops",
          c[0],
          syncs,
          c[7],
          generals,
          c[9],
          dreqs
          ));
    check(c[3] == 0 && c[4] == 0 && c[5] == 0 && c[6] == 0 && c[8] == 0 && c[12] == 0, $sformatf(
          "error counters zero (fcs %0d abort %0d runt %0d malformed %0d orphan %0d tx_bad %0d)",
          c[3],
          c[4],
          c[5],
          c[6],
          c[8],
          c[12]
          ));
  endtask

  // Short faults, each judged on its own
  task automatic fault_run_short();
    bit [31:0] x[XCNT_N];
    fault_bring_up(x);
    fault_case("lost Sync", FAULT_LOSE_SYNC, 0);
    if (cfg.two_step) begin
      fault_case("lost Follow_Up", FAULT_LOSE_FUP, 0);
      fault_case("Follow_Up of an older Sync", FAULT_STALE_FUP, 0);
      fault_case("duplicated Follow_Up", FAULT_DUP_FUP, 0);
    end
    fault_case("duplicated Sync", FAULT_DUP_SYNC, 0);
    fault_case("Sync delayed in the fiber", FAULT_DELAY_SYNC, 0);
    fault_case("duplicated Delay_Resp", FAULT_DUP_RESP, 1);
    fault_case("Delay_Resp for another requester", FAULT_OTHER_REQ, 1);
    fault_rogue(40 * US_FS);
    fault_ffw_stall(6);
    fault_serve(20 * US_FS);
    fault_watch = 0;
    traffic_on  = 0;
    note("traffic off, draining");
    fault_serve(30 * US_FS);
    fault_final(0);
  endtask

  // Syncs lost for longer than the exchange timeout
  task automatic fault_run_timeout();
    bit [31:0] x[XCNT_N];
    bit [31:0] irq_bits, status;
    int outage_us;
    longint outage_fs, start_fs, stop_fs, epoch_fs, timeout_fs, last_before, first_after;
    longint relock_fs, t;
    int entries_late;

    fault_bring_up(x);
    outage_us = 120;
    void'($value$plusargs("OUTAGE_US=%d", outage_us));
    outage_fs = longint'(outage_us) * US_FS;
    epoch_fs = (64'd1 << DDMTD_LOG2N) * T_FS;
    timeout_fs = FAULT_TIMEOUT * epoch_fs;

    // Lose every Sync the master sends during the outage
    wr(A_IRQ_STATUS, (32'd1 << IRQ_HOLDOVER) | (32'd1 << IRQ_HOLDOVER_EXIT));
    wr(A_IRQ_ENABLE, 32'd1 << IRQ_HOLDOVER);
    start_fs = $time;
    u_master.lose_syncs_until_fs = $time - cfg.fiber_ms_fs - cfg.rx_phy_fs + outage_fs;
    note($sformatf("Syncs lost for %.1f us, EXCH_TIMEOUT %0d epochs (%.1f us)", fs_to_us(outage_fs),
                   FAULT_TIMEOUT, fs_to_us(timeout_fs)));

    // Serve the FIFOs and take each holdover entry from the pin
    relock_fs = 0;
    stop_fs = $time + outage_fs + 250 * US_FS;
    while ($time < stop_fs) begin
      fault_service();
      if (irq) begin
        hold_rise_fs.push_back(irq_rise_fs);
        rd(A_IRQ_STATUS, status);
        check(status[IRQ_HOLDOVER], $sformatf("holdover set with irq high (IRQ_STATUS 0x%08x)",
                                              status));
        wr(A_IRQ_STATUS, 32'd1 << IRQ_HOLDOVER);
        note($sformatf("holdover entered, irq at %.3f us", fs_to_us(irq_rise_fs)));
      end
      if (relock_fs == 0 && $time > start_fs + outage_fs + 10 * US_FS &&
          fault_state == `MTO_ST_PLL && fault_locked && fault_aligned)
        relock_fs = $time;
      if (relock_fs > 0 && $time > relock_fs + 60 * US_FS) break;
      if ($time >= next_report_fs) begin
        report_status();
        next_report_fs = $time + 100 * US_FS;
      end
      idle(200);
    end
    wr(A_IRQ_ENABLE, 0);
    fault_snapshot(x, irq_bits);
    fault_judge("Syncs lost beyond the timeout", x, irq_bits);

    // Find the last offset before the outage and the first one after it
    last_before = 0;
    first_after = 0;
    foreach (fx.offset_fs[i]) begin
      t = fx.offset_fs[i] - cfg.master_t0_fs;
      if (t < start_fs) last_before = t;
      else if (first_after == 0) first_after = t;
    end
    note($sformatf(
         "last offset before the outage at %.3f us, first after it at %.3f us, %0d Syncs lost",
         fs_to_us(last_before),
         fs_to_us(first_after),
         truth.sync_lost
         ));

    // Judge the holdover entries against the timeout
    check(hold_rise_fs.size() >= 1, $sformatf("%0d holdover entries during the outage",
                                              hold_rise_fs.size()));
    if (hold_rise_fs.size() >= 1)
      check(
          hold_rise_fs[0] >= last_before + timeout_fs &&
              hold_rise_fs[0] <= last_before + timeout_fs + epoch_fs + US_FS,
          $sformatf(
          "first holdover %.3f us after the last offset, within one epoch of the timeout (%.3f to %.3f us)",
          fs_to_us(hold_rise_fs[0] - last_before),
          fs_to_us(timeout_fs),
          fs_to_us(timeout_fs + epoch_fs + US_FS)
          ));
    entries_late = 0;
    foreach (hold_rise_fs[i]) begin
      if (i > 0 && hold_rise_fs[i] - hold_rise_fs[i-1] < timeout_fs + epoch_fs) entries_late++;
      if (first_after > 0 && hold_rise_fs[i] > first_after + epoch_fs + US_FS) entries_late++;
    end
    check(entries_late == 0 && first_after > 0, $sformatf(
          "holdover entered only after a full timeout in PLL and not after the offsets resumed (%0d out of place)",
          entries_late));
    check(irq_bits[IRQ_HOLDOVER_EXIT], $sformatf("holdover_exit raised (IRQ_STATUS 0x%08x)",
                                                  irq_bits));

    // Every entry leaves for FLL and the loop comes back to phase lock
    begin
      int bad;
      string s;
      bad = 0;
      s = "";
      foreach (state_change_to[i]) begin
        s = {s, $sformatf(" %0d@%.1f", state_change_to[i], fs_to_us(state_change_fs[i]))};
        if (i > 0 && state_change_to[i-1] == `MTO_ST_HOLD && state_change_to[i] != `MTO_ST_FLL)
          bad++;
      end
      note({"servo states:", s});
      check(bad == 0 && state_change_to.size() > 0 && state_change_to[$] == `MTO_ST_PLL, $sformatf(
            "every holdover left for FLL and the servo ended in phase lock (%0d other exits)", bad));
    end
    check(relock_fs > 0, relock_fs > 0 ? $sformatf(
          "locked and aligned again %.1f us after the first offset", fs_to_us(relock_fs - first_after)
          ) : "locked and aligned again after the outage");
    fault_serve(20 * US_FS);
    fault_watch = 0;
    traffic_on  = 0;
    note("traffic off, draining");
    fault_serve(30 * US_FS);
    fault_final(1);
  endtask


  // Firmware's MAC for the Delay_Req rate test, on port 0 in place of the lock tests' sender.
  // A Delay_Req is held back while a Delay_Resp reaches the port within about a microsecond of
  // it, or an epoch pulse within 200 ns, because the testbench does not know the order of such
  // a pair at the exchange.
  bit own_dreq_on = 0;
  bit dreq_mode = 0;
  int own_dreq_sent = 0;
  int own_dreq_held = 0;
  bit own_dreq_stop = 0;
  longint own_dreq_first_fs = 0;
  longint own_dreq_last_fs = 0;
  initial begin
    xword_t q[$];
    xword_t w;
    longint next_cycle, arrive;
    bit [15:0] seq;
    bit clash;
    ptp_msg_t m;
    tb_rng srng;
    wait (own_dreq_on);
    srng = new(longint'(cfg.seed) * 64'd43 + 64'd29);
    port_tx_word[0] = XIDLE;
    port_tx_on[0] = 1'b1;
    next_cycle = 0;
    seq = 0;
    forever begin
      @(posedge clk);
      if (q.size() == 0 && traffic_on && !own_dreq_stop && cycles >= next_cycle) begin
        clash = 0;
        foreach (u_master.resp_q[i]) begin
          arrive = u_master.resp_q[i].due_fs + cfg.fiber_ms_fs;
          if (arrive < $time + 64'd500_000_000 && arrive + US_FS > $time - US_FS) clash = 1;
        end
        for (int i = truth.wire_log.size() - 1; i >= 0 && i >= truth.wire_log.size() - 8; i--)
        if (truth.wire_log[i].msg.msg_type == MSG_DELAY_RESP &&
            truth.wire_log[i].at_fs - cfg.master_t0_fs > $time - US_FS)
          clash = 1;

        // Keep the record away from an epoch pulse too, which may age its entry or not
        if (fx_on && fx_epoch_fs.size() > 0) begin
          longint period, phase;
          period = (64'd1 << DDMTD_LOG2N) * T_FS;
          phase = ($time + 64'd100_000_000 - (fx_epoch_fs[$] - cfg.master_t0_fs)) % period;
          if (phase < 64'd200_000_000 || phase > period - 64'd200_000_000) clash = 1;
        end
        if (clash) begin
          own_dreq_held++;
          next_cycle = cycles + 128;
        end else begin
          next_cycle = cycles + cfg.dreq_cycles + srng.below(256);
          m = '{default: 0};
          m.msg_type = MSG_DELAY_REQ;
          m.domain = cfg.domain;
          m.src_id = {cfg.own_id, 16'd1};
          m.seq_id = seq++;
          xgmii_encode(eth_frame(PTP_MCAST, {8'h02, cfg.own_id[39:0]}, 16'h88F7, ptp_bytes(m)),
                       srng.below(2) * 4, 2, q);
          own_dreq_sent++;
          if (own_dreq_first_fs == 0) own_dreq_first_fs = $time;
          own_dreq_last_fs = $time;
        end
      end
      w = q.size() > 0 ? q.pop_front() : XIDLE;
      port_tx_word[0] <= w;
    end
  end

  // Judge lock, alignment, outputs and timestamps as the lock tests do
  task automatic dreq_judge_lock(int lock_lost, int align_lost);
    note(per_stats.show());
    check(locked_fs > 0 && aligned_fs > 0, aligned_fs > 0 ? $sformatf(
          "locked %.1f us and aligned %.1f us after servo enable",
          fs_to_us(locked_fs - servo_on_fs),
          fs_to_us(aligned_fs - servo_on_fs)
          ) : "aligned before the end of the run");
    check(lock_lost == 0 && align_lost == 0, $sformatf(
          "no loss of lock (%0d) or alignment (%0d) from acquisition to the end of the traffic",
          lock_lost, align_lost));
    check(per_stats.n >= 10 && per_stats.mean() <= 100.0 && per_stats.mean() >= -100.0, $sformatf(
          "periodic output mean %.2f ps within 100 ps over %0d edges", per_stats.mean(), per_stats.n
          ));
    check(per_stats.n >= 10 && per_stats.peak() <= 400.0 && per_stats.peak() >= -400.0, $sformatf(
          "periodic output peak %.2f ps within 400 ps", per_stats.peak()));
    note(rx_stats.show());
    note(tx_stats.show());
    check(rx_stats.n >= 50 && rx_stats.over_50 <= rx_stats.n / 1000 && rx_stats.over_200 == 0,
          $sformatf(
          "RX timestamps: %0d of %0d beyond 50 ps, %0d beyond 200 ps",
          rx_stats.over_50,
          rx_stats.n,
          rx_stats.over_200
          ));
    check(tx_stats.n >= 50 && tx_stats.over_50 <= tx_stats.n / 1000 && tx_stats.over_200 == 0,
          $sformatf(
          "TX timestamps: %0d of %0d beyond 50 ps, %0d beyond 200 ps",
          tx_stats.over_50,
          tx_stats.n,
          tx_stats.over_200
          ));
    check(rx_coarse_aligned == 0, $sformatf("%0d coarse RX records after alignment",
                                            rx_coarse_aligned));
    check(rx_unknown == 0 && rx_dup == 0 && tx_unknown == 0 && tx_dup == 0 && rec_bad_fields == 0,
          $sformatf(
          "records: %0d RX and %0d TX read, unknown %0d and %0d, duplicated %0d and %0d, %0d with wrong fields",
          rx_read,
          tx_read,
          rx_unknown,
          tx_unknown,
          rx_dup,
          tx_dup,
          rec_bad_fields
          ));
  endtask

  // Delay_Reqs at twice the round-trip rate, answered late, out of order or never
  task automatic dreq_run();
    bit [31:0] x[XCNT_N];
    bit [31:0] irq_bits;
    longint deadline, end_fs, next_snap_fs;
    int meas_us, n_snap;
    int lock_lost, align_lost;

    dreq_mode = 1;
    meas_us = 600;
    void'($value$plusargs("MEAS_US=%d", meas_us));
    u_master.resp_late_pct = 30;
    u_master.resp_lost_pct = 8;
    void'($value$plusargs("RESP_LATE_PCT=%d", u_master.resp_late_pct));
    void'($value$plusargs("RESP_LOST_PCT=%d", u_master.resp_lost_pct));
    own_dreq_on = 1;
    note($sformatf(
         "Delay_Req every %0d to %0d cycles, %0d %% answered 4 to 16 us late, %0d %% never",
         cfg.dreq_cycles,
         cfg.dreq_cycles + 255,
         u_master.resp_late_pct,
         u_master.resp_lost_pct
         ));

    // Lock and align with the exchange timeout set
    configure(DDMTD_LOG2N);
    wr(A_EXCH_TIMEOUT, FAULT_TIMEOUT);
    commit(0);
    servo_on_fs = $time;
    traffic_on  = 1;
    note("servo on, traffic on");
    if (cfg.preset) preset_time();
    else acquire_time();

    // Start the expectation at the commit that starts the time loop
    fx_start();
    fx.dly_gate_ns = 0.0;
    fx.ofs_gate_ns = 0.0;
    begin
      longint req_fs;
      req_fs = $time;
      start_time_loop();
      foreach (fx_epoch_fs[i]) begin
        if (fx_epoch_fs[i] - cfg.master_t0_fs > req_fs) begin
          fx_ctrl.push_back('{fx_epoch_fs[i], FX_GEN, 0});
          break;
        end
      end
    end
    deadline = $time + 1500 * US_FS;
    while (aligned_fs == 0 && $time < deadline) serve_for(5 * US_FS);
    serve_for(20 * US_FS);
    fault_snapshot(x, irq_bits);
    fault_base(x);

    // Measure, comparing the counters every 100 us
    end_fs = $time + longint'(meas_us) * US_FS;
    next_snap_fs = $time + 100 * US_FS;
    n_snap = 0;
    while ($time < end_fs) begin
      serve_for(5 * US_FS);
      if ($time >= next_snap_fs) begin
        n_snap++;
        fault_snapshot(x, irq_bits);
        fault_judge($sformatf("Delay_Req table, reading %0d", n_snap), x, irq_bits);
        next_snap_fs = $time + 100 * US_FS;
      end
    end

    // Leave the last Delay_Req unanswered, stop them and let the unanswered entries expire
    // while the Syncs go on
    begin
      int applied0;
      applied0 = u_master.faults_applied;
      u_master.resp_fault = FAULT_LOSE_RESP;
      while (u_master.faults_applied == applied0 && $time < end_fs + 20 * US_FS)
        serve_for(US_FS);
    end
    own_dreq_stop = 1;
    note("Delay_Reqs off, waiting for the table to empty");
    serve_for(FAULT_TIMEOUT * (64'd1 << DDMTD_LOG2N) * T_FS + 30 * US_FS);
    fault_snapshot(x, irq_bits);
    fault_judge("Delay_Req table after the Delay_Reqs", x, irq_bits);
    lock_lost  = lock_losses;
    align_lost = align_losses;
    traffic_on = 0;
    note("traffic off, draining");
    serve_for(30 * US_FS);
    note($sformatf(
         "%0d Delay_Reqs sent, %.2f us apart on average (%0d sends put off by 128 cycles), %0d answered late, %0d never; expected in all %0d evictions, %0d expiries, %0d stale Delay_Resps, %0d delay samples",
         own_dreq_sent,
         fs_to_us(own_dreq_last_fs - own_dreq_first_fs) / real'(own_dreq_sent - 1),
         own_dreq_held,
         u_master.resp_late,
         u_master.resp_lost,
         fx.cnt[XK_DREQ_EVICT],
         fx.cnt[XK_DREQ_EXPIRE],
         fx.cnt[XK_STALE_DRESP],
         fx.delay_samples
         ));
    check(fx.cnt[XK_DREQ_EVICT] > 0 && fx.cnt[XK_DREQ_EXPIRE] > 0, $sformatf(
          "the run evicted %0d and expired %0d Delay_Req entries", fx.cnt[XK_DREQ_EVICT],
          fx.cnt[XK_DREQ_EXPIRE]));
    check(fx.outstanding() == 0, $sformatf("%0d entries left in the expected table",
                                           fx.outstanding()));
    dreq_judge_lock(lock_lost, align_lost);
    fault_counters();
    check(fx_count_errors == 0, $sformatf("%0d readings differ from the expectation",
                                          fx_count_errors));
  endtask

  task automatic fault_test_run();
    fault_mon_on = 1;
    if (cfg.test.substr(0, 11) == "exch_timeout") fault_run_timeout();
    else if (cfg.test.substr(0, 8) == "dreq_rate") dreq_run();
    else fault_run_short();
    note($sformatf("simulated %.1f us, %0d core cycles", now_us(), cycles));
    $display("%s: %0d passed, %0d failed", cfg.test, n_pass, n_fail);
    if (n_fail > 0) $fatal(1, "%s failed", cfg.test);
    $finish;
  endtask
