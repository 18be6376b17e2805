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
    bit [79:0] req_id;
    longint    t4_fs;
  } resp_t;

  tb_config cfg;
  plant_truth truth;
  tb_rng rng;

  // Index of the latest rx_clk rising edge, equal to the master clock edge it recovers
  longint rx_edge;
  longint next_sync_fs;
  bit [15:0] sync_seq;
  bit fup_pending;
  ptp_msg_t fup;
  bit filler_pending;
  resp_t resp_q[$];
  xword_t word_q[$];

  // Return the master's emission time (real) of the word received at rx edge k
  function automatic longint emit_fs(longint k);
    return cfg.master_phase_fs + k * T_FS;
  endfunction

  function automatic bit [47:0] master_mac();
    return {8'h02, cfg.master_id[39:0]};
  endfunction

  // Queue one PTP frame whose start word is received at rx edge k
  function automatic void send_ptp(ptp_msg_t m, int lane);
    xgmii_encode(eth_frame(PTP_MCAST, master_mac(), 16'h88F7, ptp_bytes(m)), lane, 2 + rng.below(3),
                 word_q);
  endfunction

  // Pick the next frame for the word received at rx edge k
  function automatic void schedule(longint k);
    ptp_msg_t m;
    int lane;
    longint t1_fs, sec, ns, sub;

    lane = rng.below(2) * 4;

    // Send the Follow_Up right behind its Sync
    if (fup_pending) begin
      fup_pending = 0;
      send_ptp(fup, lane);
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
      m.src_id = {cfg.master_id, cfg.master_port};
      m.seq_id = r.seq_id;
      m.ts_sec = 48'(sec);
      m.ts_ns = 32'(ns);
      m.corr = -fs_to_units(sub);
      m.req_id = r.req_id;
      send_ptp(m, lane);
      truth.resp_sent++;
      return;
    end

    if (!enable) return;

    // Send a Sync, timestamped at the master MDI when its SOF word leaves
    if (emit_fs(k) >= next_sync_fs) begin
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
        fup_pending = 1;
      end else begin
        m.corr = fs_to_units(sub);
      end
      send_ptp(m, lane);
      truth.sync_arrival[int'(sync_seq)] = t1_fs + cfg.fiber_ms_fs;
      truth.sync_sent++;
      sync_seq++;
      filler_pending = rng.below(3) == 0;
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

  initial begin
    cfg = get_config();
    truth = get_truth();
    rng = new(longint'(cfg.seed) * 64'd13 + 64'd5);
    next_sync_fs = 0;
    sync_seq = 16'd0;
    fup_pending = 0;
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
            depart_fs = sof_fs + cfg.tx_phy_fs + LANE_FS * sof_lane;
            truth.dreq_departure[int'(m.seq_id)] = depart_fs + cfg.master_t0_fs;
            truth.dreq_seen++;
            r.due_fs = depart_fs + cfg.fiber_sm_fs + RESP_DELAY_FS;
            r.seq_id = m.seq_id;
            r.req_id = m.src_id;
            r.t4_fs  = depart_fs + cfg.fiber_sm_fs + cfg.master_t0_fs;
            resp_q.push_back(r);
          end
        end else if (mon.frame.size() >= 18 && get_be(mon.frame, 12, 2) == 64'h88F7) begin
          truth.tx_bad_frames++;
        end
      end
    end
  end

endmodule
