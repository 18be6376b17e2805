// Grandmaster, fiber and PHY plant

`timescale 1fs / 1fs

module mto_tb_master (
    input  logic        enable,
    input  logic        clk,
    input  logic [63:0] clk_rise_fs,
    output logic        rx_clk,
    output logic [63:0] s_rx_data,
    output logic [ 7:0] s_rx_ctrl,
    input  logic [63:0] m_tx_data,
    input  logic [ 7:0] m_tx_ctrl
);
  import mto_tb_pkg::*;

  localparam longint RESP_DELAY_FS = 64'd1_000_000_000;

  typedef struct {
    longint    due_fs;
    bit [15:0] seq_id;
    bit [79:0] src_id;
    bit [79:0] req_id;
    longint    t4_fs;
  } resp_t;

  localparam bit [63:0] OTHER_SLAVE_ID = 64'h0066_77FF_FE12_3456;
  localparam bit [63:0] ROGUE_ID = 64'h00AA_BBFF_FECC_DDEE;
  localparam longint ROGUE_TIME_FS = 64'd1_000_000_000_000;
  localparam int DUP_GAP_WORDS = 40;

  tb_config cfg;
  plant_truth truth;
  tb_rng rng;
  tb_rng frng;

  // Index of the latest rx_clk rising edge, equal to the master clock edge it recovers
  longint rx_edge;
  longint next_sync_fs;
  bit [15:0] sync_seq;
  ptp_msg_t pend_q[$];
  bit filler_pending;
  resp_t resp_q[$];
  xword_t word_q[$];

  // Faults armed by the tests, each cleared once applied
  fault_e sync_fault = FAULT_NONE;
  fault_e resp_fault = FAULT_NONE;
  longint sync_delay_fs = 64'd3_000_000_000;
  longint lose_syncs_until_fs = 0;
  int faults_applied = 0;
  ptp_msg_t last_fup;
  bit have_last_fup = 0;

  // A second master with its own identity and time on the same link
  bit rogue_on = 0;
  longint rogue_next_fs = 0;
  bit [15:0] rogue_seq = 16'h8000;
  int rogue_sent = 0;

  // Answers held back or lost, in percent of the Delay_Reqs
  int resp_late_pct = 0;
  int resp_lost_pct = 0;
  longint resp_late_min_fs = 64'd4_000_000_000;
  longint resp_late_max_fs = 64'd16_000_000_000;
  int resp_late = 0;
  int resp_lost = 0;

  // Pull the recovered clock off frequency between two edges
  longint pull_from_edge = -1;
  longint pull_to_edge = -1;
  longint pull_fs_per_edge = 0;

  function automatic longint pull_fs(longint k);
    if (pull_from_edge < 0 || k <= pull_from_edge) return 0;
    return ((k < pull_to_edge ? k : pull_to_edge) - pull_from_edge) * pull_fs_per_edge;
  endfunction

  // Return the master's emission time (real) of the word received at rx edge k
  function automatic longint emit_fs(longint k);
    return cfg.master_phase_fs + k * T_FS - pull_fs(k);
  endfunction

  function automatic bit [47:0] master_mac();
    return {8'h02, cfg.master_id[39:0]};
  endfunction

  // Queue one PTP frame whose start word is received at rx edge k
  function automatic void send_ptp(ptp_msg_t m, int lane);
    xgmii_encode(eth_frame(PTP_MCAST, master_mac(), 16'h88F7, ptp_bytes(m)), lane, 2 + rng.below(3),
                 word_q);
  endfunction

  // Queue a PTP frame behind the queued words and log its arrival, in master time
  function automatic longint send_logged(ptp_msg_t m, int lane, longint k);
    wire_msg_t w;
    w.at_fs = emit_fs(k + longint'(word_q.size()) + 1) + LANE_FS * lane + cfg.fiber_ms_fs +
        cfg.master_t0_fs;
    w.tx = 0;
    w.msg = m;
    truth.wire_log.push_back(w);
    if (m.msg_type == MSG_SYNC) truth.add_sync_copy(int'(m.seq_id), w.at_fs);
    send_ptp(m, lane);
    return w.at_fs;
  endfunction

  // Keep the answers in order of their due times
  function automatic void queue_resp(resp_t r);
    int at;
    at = resp_q.size();
    while (at > 0 && resp_q[at-1].due_fs > r.due_fs) at--;
    resp_q.insert(at, r);
  endfunction

  // Send a Sync of the second master, two-step, on its own time
  function automatic void send_rogue(longint k, int lane);
    ptp_msg_t m;
    longint t1_fs, sec, ns, sub;
    rogue_next_fs = emit_fs(k) + T_FS * (1500 + frng.below(256));
    t1_fs = emit_fs(k + 1) + LANE_FS * lane + cfg.master_t0_fs + ROGUE_TIME_FS;
    fs_split(t1_fs, sec, ns, sub);
    m = '{default: 0};
    m.msg_type = MSG_SYNC;
    m.domain = cfg.domain;
    m.src_id = {ROGUE_ID, 16'd1};
    m.seq_id = rogue_seq++;
    m.flags[9] = 1'b1;
    m.ts_sec = 48'(sec);
    m.ts_ns = 32'(ns);
    void'(send_logged(m, lane, k));
    m.msg_type = MSG_FOLLOW_UP;
    m.flags = 0;
    m.corr = fs_to_units(sub);
    pend_q.push_back(m);
    rogue_sent++;
  endfunction

  // Pick the next frame for the word received at rx edge k
  function automatic void schedule(longint k);
    ptp_msg_t m;
    int lane;
    longint t1_fs, sec, ns, sub;

    lane = rng.below(2) * 4;

    // Send the Follow_Up right behind its Sync
    if (pend_q.size() > 0) begin
      m = pend_q.pop_front();
      void'(send_logged(m, lane, k));
      return;
    end

    // Answer a Delay_Req once it has been processed
    if (resp_q.size() > 0 && resp_q[0].due_fs <= emit_fs(k)) begin
      resp_t r;
      r = resp_q.pop_front();
      fs_split(r.t4_fs, sec, ns, sub);
      m = '{default: 0};
      m.msg_type = MSG_DELAY_RESP;
      m.domain = cfg.domain;
      m.src_id = r.src_id;
      m.seq_id = r.seq_id;
      m.ts_sec = 48'(sec);
      m.ts_ns = 32'(ns);
      m.corr = -fs_to_units(sub);
      m.req_id = r.req_id;
      void'(send_logged(m, lane, k));
      truth.resp_sent++;
      return;
    end

    if (!enable) return;

    // Send a Sync, timestamped at the master MDI when its SOF word leaves
    if (emit_fs(k) >= next_sync_fs) begin
      fault_e f;
      ptp_msg_t fup;
      longint at_fs;
      f = sync_fault;
      if (f == FAULT_DELAY_SYNC && resp_q.size() > 0 &&
          resp_q[0].due_fs <= emit_fs(k) + sync_delay_fs + 64'd2_000_000_000)
        f = FAULT_NONE;
      if (f != FAULT_NONE) begin
        sync_fault = FAULT_NONE;
        faults_applied++;
      end
      if (emit_fs(k) < lose_syncs_until_fs) f = FAULT_LOSE_SYNC;

      next_sync_fs = emit_fs(k) + T_FS * (cfg.sync_cycles + rng.below(64));
      t1_fs = emit_fs(k + 1) + LANE_FS * lane + cfg.master_t0_fs;
      fs_split(t1_fs, sec, ns, sub);
      m = '{default: 0};
      m.msg_type = MSG_SYNC;
      m.domain = cfg.domain;
      m.src_id = {cfg.master_id, cfg.master_port};
      m.seq_id = sync_seq;
      m.ts_sec = 48'(sec);
      m.ts_ns = 32'(ns);
      if (cfg.two_step) begin
        m.flags[9] = 1'b1;
        fup = m;
        fup.msg_type = MSG_FOLLOW_UP;
        fup.flags = 0;
        fup.corr = fs_to_units(sub);
      end else begin
        m.corr = fs_to_units(sub);
      end

      // Put the Sync on the wire as the fault has it
      at_fs = t1_fs + cfg.fiber_ms_fs;
      case (f)
        FAULT_LOSE_SYNC: truth.sync_lost++;
        FAULT_DELAY_SYNC: begin
          repeat (int'(sync_delay_fs / T_FS)) word_q.push_back(XIDLE);
          at_fs = send_logged(m, lane, k);
        end
        FAULT_DUP_SYNC: begin
          at_fs = send_logged(m, lane, k);
          repeat (DUP_GAP_WORDS) word_q.push_back(XIDLE);
          void'(send_logged(m, lane, k));
        end
        default: at_fs = send_logged(m, lane, k);
      endcase
      if (f != FAULT_LOSE_SYNC) truth.sync_arrival[int'(sync_seq)] = at_fs;

      // Queue the Follow_Up as the fault has it
      if (cfg.two_step) begin
        case (f)
          FAULT_LOSE_FUP: ;
          FAULT_STALE_FUP: begin
            if (have_last_fup) pend_q.push_back(last_fup);
            pend_q.push_back(fup);
          end
          FAULT_DUP_FUP: begin
            pend_q.push_back(fup);
            pend_q.push_back(fup);
          end
          default: pend_q.push_back(fup);
        endcase
        last_fup = fup;
        have_last_fup = 1;
      end
      truth.sync_sent++;
      sync_seq++;
      filler_pending = rng.below(3) == 0;
      return;
    end

    // Let the second master send between the master's frames
    if (rogue_on && emit_fs(k) >= rogue_next_fs) begin
      send_rogue(k, lane);
      return;
    end

    // Send other traffic that must not produce records
    if (filler_pending) begin
      bytes_t payload;
      filler_pending = 0;
      repeat (60 + rng.below(200)) payload.push_back(8'(rng.below(256)));
      xgmii_encode(eth_frame(48'h02_AA_BB_CC_DD_EE, master_mac(), 16'h88B5, payload), lane, 2,
                   word_q);
      truth.filler_sent++;
    end
  endfunction

  // Queue the answers to one Delay_Req, with the faults armed for it
  function automatic void answer(resp_t r);
    resp_t x;

    // Answer late or not at all
    if (resp_fault == FAULT_LOSE_RESP || (resp_lost_pct > 0 && frng.below(100) < resp_lost_pct))
    begin
      if (resp_fault == FAULT_LOSE_RESP) begin
        resp_fault = FAULT_NONE;
        faults_applied++;
      end
      resp_lost++;
      return;
    end
    if (resp_late_pct > 0 && frng.below(100) < resp_late_pct) begin
      r.due_fs += resp_late_min_fs + longint'(frng.uniform() * real'(resp_late_max_fs -
                                                                      resp_late_min_fs));
      resp_late++;
    end

    // Let another slave's answer or the second master's come first
    if (resp_fault == FAULT_OTHER_REQ) begin
      x = r;
      x.due_fs -= 64'd300_000_000;
      x.req_id = {OTHER_SLAVE_ID, 16'd1};
      queue_resp(x);
    end
    if (rogue_on) begin
      x = r;
      x.due_fs -= 64'd500_000_000;
      x.src_id = {ROGUE_ID, 16'd1};
      x.t4_fs += ROGUE_TIME_FS;
      queue_resp(x);
    end
    queue_resp(r);
    if (resp_fault == FAULT_DUP_RESP) begin
      x = r;
      x.due_fs += 64'd200_000_000;
      queue_resp(x);
    end
    if (resp_fault != FAULT_NONE) begin
      resp_fault = FAULT_NONE;
      faults_applied++;
    end
  endfunction

  initial begin
    cfg = get_config();
    truth = get_truth();
    rng = new(longint'(cfg.seed) * 64'd13 + 64'd5);
    frng = new(longint'(cfg.seed) * 64'd41 + 64'd23);
    next_sync_fs = 0;
    sync_seq = 16'd0;
    filler_pending = 0;
  end

  // Recover the master clock, delayed by the fiber and the RX PHY, with jitter
  initial begin
    longint nominal;
    rx_clk = 0;
    #1;
    rx_edge = -(cfg.fiber_ms_fs + cfg.rx_phy_fs) / T_FS;
    forever begin
      nominal = emit_fs(rx_edge + 1) + cfg.fiber_ms_fs + cfg.rx_phy_fs;
      #(nominal + longint'(real'(cfg.jitter_fs) * rng.gauss()) - $time);
      rx_edge++;
      rx_clk = 1;
      #(nominal + T_FS / 2 + longint'(real'(cfg.jitter_fs) * rng.gauss()) - $time);
      rx_clk = 0;
    end
  end

  // Drive the word that the next rx edge receives
  initial begin
    xword_t w;
    s_rx_data = XIDLE.data;
    s_rx_ctrl = XIDLE.ctrl;
    forever begin
      @(posedge rx_clk);
      if (word_q.size() == 0) schedule(rx_edge + 1);
      w = word_q.size() > 0 ? word_q.pop_front() : XIDLE;
      s_rx_data <= w.data;
      s_rx_ctrl <= w.ctrl;
    end
  end

  // Receive the slave's frames at its MDI and answer Delay_Req
  initial begin
    xgmii_rx mon;
    bit sof, done;
    bit [2:0] lane;
    longint sof_fs;
    int sof_lane;
    ptp_msg_t m;
    longint depart_fs;
    resp_t r;

    mon = new();
    sof_fs = 0;
    sof_lane = 0;
    forever begin
      @(negedge clk);
      done = mon.push({m_tx_data, m_tx_ctrl}, sof, lane);
      if (sof) begin
        sof_fs   = longint'(clk_rise_fs);
        sof_lane = int'(lane);
      end
      if (done) begin
        truth.tx_frames_seen++;
        if (ptp_parse(mon.frame, m)) begin
          if (m.msg_type == MSG_DELAY_REQ) begin
            wire_msg_t w;
            depart_fs = sof_fs + cfg.tx_phy_fs + LANE_FS * sof_lane;
            truth.dreq_departure[int'(m.seq_id)] = depart_fs + cfg.master_t0_fs;
            truth.dreq_seen++;
            w.at_fs = depart_fs + cfg.master_t0_fs;
            w.tx = 1;
            w.msg = m;
            truth.wire_log.push_back(w);
            r.due_fs = depart_fs + cfg.fiber_sm_fs + RESP_DELAY_FS;
            r.seq_id = m.seq_id;
            r.src_id = {cfg.master_id, cfg.master_port};
            r.req_id = m.src_id;
            r.t4_fs  = depart_fs + cfg.fiber_sm_fs + cfg.master_t0_fs;
            answer(r);
          end
        end else if (mon.frame.size() >= 18 && get_be(mon.frame, 12, 2) == 64'h88F7) begin
          truth.tx_bad_frames++;
        end
      end
    end
  end

endmodule
