// Line-rate, overflow and merge tests

  localparam bit [11:0] A_IRQ_FIFO_STATUS = 12'h034;

  // One frame sent by the line-rate generators
  typedef struct {
    int port;
    bit tx;
    bit event_msg;
    bit general;
    bit [3:0] msg_type;
    bit [7:0] domain;
    bit [15:0] seq;
    int lane;
    longint true_fs;
    longint lag_fs;
    int records;
    int order;
  } burst_frame_t;

  // One record read from a FIFO
  typedef struct {
    int port;
    bit tx;
    bit [127:0] words;
  } burst_rec_t;

  // XGMII lane stream of one port and direction
  class burst_stream;
    byte unsigned d[$];
    bit c[$];
    int sof_mark[int];
    int gap;
    xword_t words[$];
    int marks[$];
    int order[$];

    function new();
      gap = 64;
    endfunction

    function void idle(int n);
      repeat (n) begin
        d.push_back(8'h07);
        c.push_back(1);
        gap++;
      end
    endfunction

    // Append a frame after at least min_gap idle octets, starting on lane 0 or 4
    function int add(const ref bytes_t f, input int id, input int min_gap);
      int start;
      while (gap < min_gap || d.size() % 4 != 0) idle(1);
      start = d.size();
      d.push_back(8'hFB);
      c.push_back(1);
      repeat (6) begin
        d.push_back(8'h55);
        c.push_back(0);
      end
      d.push_back(8'hD5);
      c.push_back(0);
      foreach (f[i]) begin
        d.push_back(f[i]);
        c.push_back(0);
      end
      d.push_back(8'hFD);
      c.push_back(1);
      gap = 0;
      sof_mark[start/8+1] = id;
      order.push_back(id);
      return start % 8;
    endfunction

    // Pack the lane stream into words, marking each SOF word with its frame
    function void pack(int tail_words);
      xword_t w;
      idle(8 * tail_words);
      while (d.size() % 8 != 0) idle(1);
      for (int k = 0; k < d.size() / 8; k++) begin
        for (int l = 0; l < 8; l++) begin
          w.data[8*l+:8] = d[8*k+l];
          w.ctrl[l] = c[8*k+l];
        end
        words.push_back(w);
        marks.push_back(sof_mark.exists(k) ? sof_mark[k] : -1);
      end
      d.delete();
      c.delete();
      sof_mark.delete();
    endfunction
  endclass

  bit burst_active = 0;
  bit sweep_on = 0;
  burst_stream rx_stream[P];
  burst_stream tx_stream[P];
  longint own_edge_fs[P];
  burst_frame_t frames[$];
  int frame_of_key[longint];
  burst_rec_t recs[$];
  tb_rng brng;
  int peak_rx_level[P];
  int peak_tx_level[P];
  int pass_rx_checked[P];
  int pass_rx_errors[P];
  int pass_tx_checked[P];
  int pass_tx_errors[P];
  int tx_lane_errors = 0;
  int tx_monitor_errors = 0;
  longint sweep_offset_fs = 0;
  bit apb_gap = 0;
  bit grid_preset = 0;

  function automatic bit burst_test();
    return cfg.test.substr(0, 7) == "linerate" || cfg.test.substr(0, 4) == "merge";
  endfunction

  function automatic longint frame_key(int port, bit tx, bit [7:0] domain, bit [15:0] seq);
    return (longint'(port) << 26) | (longint'(tx) << 25) | (longint'(domain) << 16) | longint'(seq);
  endfunction

  // Nominal time of the latest rising edge of a port's rx_clk, without jitter
  function automatic longint edge_nominal_fs(int p);
    if (port_clk_own[p]) return own_edge_fs[p];
    return cfg.master_phase_fs + u_master.rx_edge * T_FS + cfg.fiber_ms_fs + cfg.rx_phy_fs;
  endfunction

  // Wrap a payload in Ethernet, IPv4 or IPv6 with zero to two VLAN tags, padded, with FCS
  function automatic bytes_t burst_wrap(int encap, int vlans, int ihl, int port, int dport,
                                        bit [15:0] raw_type, const ref bytes_t payload);
    bytes_t f;
    bit [31:0] fcs;
    int start;
    int len;
    longint unsigned sum;

    case (encap)
      1: put_be(f, 48'h01_00_5E_00_01_81, 6);
      2: put_be(f, 48'h33_33_00_00_01_81, 6);
      default: put_be(f, PTP_MCAST, 6);
    endcase
    put_be(f, {8'h02, 32'h00C0_FFEE, 8'(port)}, 6);
    for (int v = 0; v < vlans; v++) begin
      put_be(f, (vlans == 2 && v == 0) ? 16'h88A8 : 16'h8100, 2);
      put_be(f, 16'h0100 + 16'(16 * port + v), 2);
    end
    len = payload.size();
    case (encap)
      1: begin
        put_be(f, 16'h0800, 2);
        start = f.size();
        f.push_back({4'h4, 4'(ihl)});
        f.push_back(8'h00);
        put_be(f, 4 * ihl + 8 + len, 2);
        put_be(f, 16'h1234, 2);
        put_be(f, 16'h4000, 2);
        f.push_back(8'h01);
        f.push_back(8'h11);
        put_be(f, 0, 2);
        put_be(f, {8'd192, 8'd168, 8'(port), 8'd1}, 4);
        put_be(f, {8'd224, 8'd0, 8'd1, 8'd129}, 4);
        repeat (4 * (ihl - 5)) f.push_back(8'h01);
        sum = 0;
        for (int i = start; i < start + 4 * ihl; i += 2) sum += get_be(f, i, 2);
        while (sum >> 16 != 0) sum = (sum & 16'hFFFF) + (sum >> 16);
        f[start+10] = 8'(~sum >> 8);
        f[start+11] = 8'(~sum);
        put_be(f, 319, 2);
        put_be(f, dport, 2);
        put_be(f, 8 + len, 2);
        put_be(f, 0, 2);
      end
      2: begin
        put_be(f, 16'h86DD, 2);
        put_be(f, 32'h6000_0000, 4);
        put_be(f, 8 + len, 2);
        f.push_back(8'h11);
        f.push_back(8'h01);
        put_be(f, 64'hFE80_0000_0000_0000, 8);
        put_be(f, {48'h0200_C0FF_EE00, 8'(port), 8'h01}, 8);
        put_be(f, 64'hFF0E_0000_0000_0000, 8);
        put_be(f, 64'h0000_0000_0000_0181, 8);
        put_be(f, 319, 2);
        put_be(f, dport, 2);
        put_be(f, 8 + len, 2);
        put_be(f, 0, 2);
      end
      default: put_be(f, raw_type, 2);
    endcase
    foreach (payload[i]) f.push_back(payload[i]);
    while (f.size() < 60) f.push_back(8'h00);
    fcs = crc32(f);
    for (int i = 0; i < 4; i++) f.push_back(fcs[8*i+:8]);
    return f;
  endfunction

  // Add one random frame to a stream: an event message, a general message or other traffic
  function automatic void burst_add(int p, bit tx, bit want_event, int min_gap);
    burst_frame_t fr;
    ptp_msg_t m;
    bytes_t payload;
    bytes_t f;
    burst_stream s;
    int encap, vlans, ihl, kind, id;
    bit [7:0] domain;

    s = tx ? tx_stream[p] : rx_stream[p];
    fr = '{default: 0};
    fr.port = p;
    fr.tx = tx;
    encap = brng.below(10) < 4 ? 0 : (brng.below(2) ? 1 : 2);
    vlans = brng.below(3);
    ihl = brng.below(3) == 0 ? 5 : 6 + brng.below(10);
    kind = want_event ? 0 : 1 + brng.below(2);

    // Pick a domain the exchange filters out
    do domain = 8'(brng.below(256)); while (domain == cfg.domain);

    if (kind == 2) begin
      repeat (46 + brng.below(80)) payload.push_back(8'(brng.below(256)));
      f = burst_wrap(encap, vlans, ihl, p, 5000, 16'h88B5, payload);
    end else begin
      m = '{default: 0};
      if (kind == 0) m.msg_type = brng.below(2) ? MSG_SYNC : MSG_DELAY_REQ;
      else m.msg_type = brng.below(2) ? MSG_FOLLOW_UP : MSG_DELAY_RESP;
      m.domain = domain;
      m.src_id = {cfg.own_id ^ 64'(p + 1), 16'(p + 1)};
      m.seq_id = 16'h8000 + 16'(frames.size());
      m.flags[9] = m.msg_type == MSG_SYNC && brng.below(2);
      m.corr = longint'(brng.next64() >> 20);
      m.ts_sec = 48'(brng.next64());
      m.ts_ns = 32'(brng.below(1_000_000_000));
      m.req_id = {cfg.master_id, cfg.master_port};
      payload = ptp_bytes(m);
      f = burst_wrap(encap, vlans, ihl, p, kind == 0 ? 319 : 320, 16'h88F7, payload);
      fr.event_msg = kind == 0;
      fr.general = kind == 1;
      fr.msg_type = m.msg_type;
      fr.domain = domain;
      fr.seq = m.seq_id;
    end

    id = frames.size();
    fr.lane = s.add(f, id, min_gap);
    fr.order = s.order.size() - 1;
    frames.push_back(fr);
    if (kind != 2) frame_of_key[frame_key(p, tx, fr.domain, fr.seq)] = id;
  endfunction

  // Build a burst of n event frames per FIFO, with other traffic between them
  task automatic build_burst(bit [P-1:0] rx_ports, bit [P-1:0] tx_ports, int n, int other_pct,
                             int min_gap);
    for (int p = 0; p < P; p++) begin
      for (int dir = 0; dir < 2; dir++) begin
        if (!(dir ? tx_ports[p] : rx_ports[p])) continue;
        for (int k = 0; k < n; k++) begin
          while (brng.below(100) < other_pct) burst_add(p, dir == 1, 0, min_gap);
          burst_add(p, dir == 1, 1, min_gap);
        end
        if (dir) tx_stream[p].pack(4);
        else rx_stream[p].pack(4);
      end
    end
  endtask

  function automatic bit streams_empty();
    for (int p = 0; p < P; p++)
    if (rx_stream[p].words.size() > 0 || tx_stream[p].words.size() > 0) return 0;
    return 1;
  endfunction

  // Read one register in back-to-back APB transfers of two cycles each.
  // Drive on the falling edge and release 1 fs after the access edge. The
  // order of nonblocking assignments that two task calls make in one time step
  // is not kept by the simulator, which dropped the setup phase of the next read.
  task automatic rd_fast(input bit [11:0] addr, output bit [31:0] data);
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = addr;
    @(negedge clk);
    penable = 1;
    data = prdata;
    if (pslverr) check(0, $sformatf("read 0x%03x accepted without PSLVERR", addr));
    @(posedge clk);
    #1;
    psel = 0;
    penable = 0;
    if (apb_gap) @(posedge clk);
  endtask

  // Read at most one record from each FIFO in turn, probing word 0 first
  task automatic drain_round(output int got);
    bit [31:0] w[4];
    bit [11:0] base;
    burst_rec_t r;
    got = 0;
    @(posedge clk);
    for (int f = 0; f < 2 * P; f++) begin
      base = (f % 2 ? A_TXREC0 : A_RXREC0) + 12'(64 * (f / 2));
      rd_fast(base, w[0]);
      if (!w[0][3]) continue;
      for (int k = 1; k < 4; k++) rd_fast(base + 12'(4 * k), w[k]);
      r.port = f / 2;
      r.tx = f % 2;
      r.words = {w[3], w[2], w[1], w[0]};
      recs.push_back(r);
      got++;
    end
  endtask

  // Print each FIFO's level, the records taken from it and its latest word 0
  task automatic show_fifos();
    int n[2][P];
    bit [31:0] last[2][P];
    foreach (recs[i]) begin
      n[recs[i].tx][recs[i].port]++;
      last[recs[i].tx][recs[i].port] = recs[i].words[31:0];
    end
    for (int p = 0; p < P; p++)
      note($sformatf(
           "port %0d: RX level %0d, %0d records taken, last word 0 0x%08x; TX level %0d, %0d records taken, last word 0 0x%08x",
           p,
           dut.rx_fifo_level[7*p+:7],
           n[0][p],
           last[0][p],
           dut.tx_fifo_level[7*p+:7],
           n[1][p],
           last[1][p]
           ));
  endtask

  // Drain until every stream is sent and a whole round finds nothing
  task automatic drain_all();
    int got, left;
    longint quiet_fs, next_note_fs, limit_fs;
    quiet_fs = $time + 64'd2_000_000_000;
    next_note_fs = $time + 64'd10_000_000_000;
    limit_fs = $time + 64'd200_000_000_000;
    forever begin
      drain_round(got);
      if (!streams_empty()) quiet_fs = $time + 64'd2_000_000_000;
      if (got == 0 && $time > quiet_fs) break;
      if ($time > limit_fs) begin
        check(0, $sformatf(
              "FIFOs empty and streams sent within 200 us (%0d records read)", recs.size()));
        show_fifos();
        break;
      end

      // Report progress
      if ($time >= next_note_fs) begin
        left = 0;
        for (int p = 0; p < P; p++) left += rx_stream[p].words.size() + tx_stream[p].words.size();
        note($sformatf("draining, %0d records read, %0d words left to send", recs.size(), left));
        next_note_fs = $time + 64'd10_000_000_000;
      end
    end
  endtask

  // Read the counters of every port
  task automatic read_counters(output bit [31:0] c[]);
    c = new[13 * P];
    for (int p = 0; p < P; p++)
      for (int k = 0; k < 13; k++) rd(A_CNT0 + 12'(64 * p + 4 * k), c[13*p+k]);
  endtask

  // Judge the records against the frames sent and the plant's SFD instants
  task automatic judge_records(bit score, err_stats rx_ref, err_stats rx_own, err_stats tx_s,
                               output int unknown, output int dup, output int bad_fields,
                               output int coarse, output int near_edge);
    bit   [31:0] w  [4];
    logic [93:0] ts;
    longint key, true_fs;
    int id, seq;
    bit [7:0] domain;
    bit [3:0] msg_type;
    real err;

    unknown = 0;
    dup = 0;
    bad_fields = 0;
    coarse = 0;
    near_edge = 0;
    foreach (recs[i]) begin
      for (int k = 0; k < 4; k++) w[k] = recs[i].words[32*k+:32];
      ts = {w[1][15:0], w[2], w[3][29:0], w[1][31:16]};
      seq = int'(w[0][31:16]);
      domain = w[0][15:8];
      msg_type = w[0][7:4];

      // Frames of the master and of the firmware's MAC on port 0
      if (recs[i].port == 0 && domain == cfg.domain) begin
        if (recs[i].tx ? !truth.dreq_departure.exists(seq) : !truth.sync_arrival.exists(seq)) begin
          unknown++;
          continue;
        end
        if (msg_type != (recs[i].tx ? MSG_DELAY_REQ : MSG_SYNC)) bad_fields++;
        true_fs = recs[i].tx ? truth.dreq_departure[seq] : truth.sync_arrival[seq];
        if (recs[i].tx ? tx_seen_seq.exists(seq) : rx_seen_seq.exists(seq)) dup++;
        if (recs[i].tx) tx_seen_seq[seq] = 1;
        else rx_seen_seq[seq] = 1;
        if (!score || true_fs - cfg.master_t0_fs <= aligned_fs) continue;
        err = ts_err_ps(ts, true_fs);
        if (recs[i].tx) tx_s.add(err);
        else rx_ref.add(err);
        if (!recs[i].tx && w[0][2]) coarse++;
        continue;
      end

      // Frames of the line-rate generators
      key = frame_key(recs[i].port, recs[i].tx, domain, 16'(seq));
      if (!frame_of_key.exists(key)) begin
        unknown++;
        if (unknown <= 5)
          note($sformatf(
               "port %0d %s record with unknown word 0 0x%08x",
               recs[i].port,
               recs[i].tx ? "TX" : "RX",
               w[0]
               ));
        continue;
      end
      id = frame_of_key[key];
      frames[id].records++;
      if (frames[id].records > 1) dup++;
      if (!frames[id].event_msg || msg_type != frames[id].msg_type || !w[0][3]) begin
        bad_fields++;
        if (bad_fields <= 5)
          note($sformatf(
               "port %0d %s record 0x%08x for frame type %0d event %0d",
               recs[i].port,
               recs[i].tx ? "TX" : "RX",
               w[0],
               frames[id].msg_type,
               frames[id].event_msg
               ));
      end
      if (!recs[i].tx && w[0][2]) coarse++;
      if (!score) continue;
      err = ts_err_ps(ts, frames[id].true_fs);
      if (recs[i].tx) tx_s.add(err);
      else if (port_clk_own[recs[i].port]) rx_own.add(err);
      else begin
        rx_ref.add(err);
        if (frames[id].lag_fs < 64'd10_000 || frames[id].lag_fs > T_FS - 64'd10_000) near_edge++;
      end
      if (err > 200.0 || err < -200.0)
        note($sformatf(
             "port %0d %s seq 0x%04x lane %0d error %.1f ps",
             recs[i].port,
             recs[i].tx ? "TX" : "RX",
             seq,
             frames[id].lane,
             err
             ));
    end
  endtask

  // Check the counters, levels and overflow status of every port
  task automatic judge_counters(bit [31:0] c0[], bit [31:0] c1[], int keep);
    int ev[2][P], gen_rx[P], got[2][P], exp_drop;
    bit [31:0] lvl, fifo_sts;
    bit [7:0] want_rx_ovf, want_tx_ovf;

    foreach (frames[i]) begin
      if (frames[i].event_msg) ev[frames[i].tx][frames[i].port]++;
      if (frames[i].general && !frames[i].tx) gen_rx[frames[i].port]++;
    end
    foreach (recs[i]) got[recs[i].tx][recs[i].port]++;
    want_rx_ovf = 0;
    want_tx_ovf = 0;

    for (int p = 0; p < P; p++) begin
      for (int dir = 0; dir < 2; dir++) begin
        int b;
        b = dir ? 9 : 0;
        exp_drop = (keep > 0 && ev[dir][p] > keep) ? ev[dir][p] - keep : 0;
        if (exp_drop > 0) begin
          if (dir) want_tx_ovf[p] = 1;
          else want_rx_ovf[p] = 1;
        end
        rd((dir ? A_TXLVL0 : A_RXLVL0) + 12'(64 * p), lvl);
        check(c1[13*p+b] == c1[13*p+b+2] + lvl + c1[13*p+b+1], $sformatf(
              "port %0d %s seen %0d = read %0d + waiting %0d + dropped %0d",
              p,
              dir ? "TX" : "RX",
              c1[13*p+b],
              c1[13*p+b+2],
              lvl,
              c1[13*p+b+1]
              ));
        check(
            c1[13*p+b] - c0[13*p+b] == ev[dir][p] &&
                  c1[13*p+b+1] - c0[13*p+b+1] == exp_drop &&
                  c1[13*p+b+2] - c0[13*p+b+2] == got[dir][p] && lvl == 0,
            $sformatf(
            "port %0d %s burst: seen %0d of %0d event frames, dropped %0d (expected %0d), read %0d of %0d records taken, %0d left",
            p,
            dir ? "TX" : "RX",
            c1[13*p+b] - c0[13*p+b],
            ev[dir][p],
            c1[13*p+b+1] - c0[13*p+b+1],
            exp_drop,
            c1[13*p+b+2] - c0[13*p+b+2],
            got[dir][p],
            lvl
            ));
      end
      check(
          c1[13*p+3] == c0[13*p+3] && c1[13*p+4] == c0[13*p+4] && c1[13*p+5] == c0[13*p+5] &&
                c1[13*p+6] == c0[13*p+6] && c1[13*p+8] == c0[13*p+8] &&
                c1[13*p+12] == c0[13*p+12],
          $sformatf(
          "port %0d error counters unchanged (fcs %0d abort %0d runt %0d malformed %0d orphan %0d tx_bad %0d)",
          p,
          c1[13*p+3] - c0[13*p+3],
          c1[13*p+4] - c0[13*p+4],
          c1[13*p+5] - c0[13*p+5],
          c1[13*p+6] - c0[13*p+6],
          c1[13*p+8] - c0[13*p+8],
          c1[13*p+12] - c0[13*p+12]
          ));
      check(c1[13*p+7] - c0[13*p+7] == gen_rx[p], $sformatf(
            "port %0d RX_GENERAL rose by %0d for %0d general messages sent",
            p,
            c1[13*p+7] - c0[13*p+7],
            gen_rx[p]
            ));
    end

    rd(A_IRQ_FIFO_STATUS, fifo_sts);
    check(fifo_sts[15:8] == want_rx_ovf && fifo_sts[31:24] == want_tx_ovf, $sformatf(
          "IRQ_FIFO_STATUS overflow bits rx %02x tx %02x, expected %02x %02x",
          fifo_sts[15:8],
          fifo_sts[31:24],
          want_rx_ovf,
          want_tx_ovf
          ));
  endtask

  // Check that every event frame gave exactly the records it should
  task automatic judge_frames(int keep);
    int missing, extra, general_recs, wrong_kept;
    int kept[2][P];
    missing = 0;
    extra = 0;
    general_recs = 0;
    wrong_kept = 0;
    foreach (frames[i]) begin
      int want;
      if (!frames[i].event_msg) begin
        if (frames[i].records > 0) general_recs++;
        continue;
      end
      want = (keep == 0 || kept[frames[i].tx][frames[i].port] < keep) ? 1 : 0;
      kept[frames[i].tx][frames[i].port] += want;
      if (frames[i].records < want) missing++;
      if (frames[i].records > want) begin
        extra++;
        if (want == 0) wrong_kept++;
      end
    end
    check(missing == 0 && extra == 0 && general_recs == 0, $sformatf(
          "event frames: %0d without their record, %0d with extra records (%0d beyond the first %0d), %0d records for other frames",
          missing,
          extra,
          wrong_kept,
          keep,
          general_recs
          ));
  endtask

  task automatic judge_pass_through();
    for (int p = 0; p < P; p++) begin
      check(pass_rx_errors[p] == 0 && pass_rx_checked[p] > 0, $sformatf(
            "port %0d RX pass-through: %0d of %0d words differ",
            p,
            pass_rx_errors[p],
            pass_rx_checked[p]
            ));
      check(pass_tx_errors[p] == 0 && pass_tx_checked[p] > 0, $sformatf(
            "port %0d TX pass-through: %0d of %0d words differ",
            p,
            pass_tx_errors[p],
            pass_tx_checked[p]
            ));
    end
  endtask

  // Judge the timestamps against the requirement
  task automatic judge_stats(err_stats s, int min_n);
    note(s.show());
    check(s.n >= min_n && s.over_50 <= s.n / 1000 && s.over_200 == 0, $sformatf(
          "%s: %0d of %0d beyond 50 ps, %0d beyond 200 ps", s.name, s.over_50, s.n, s.over_200));
  endtask

  // Burst of event frames on every port and direction at line rate
  task automatic run_line_rate(bit locked);
    bit [31:0] c0[], c1[];
    int n, keep, other_pct, min_gap, unknown, dup, bad_fields, coarse, near_edge, ev_total;
    bit overflow;
    longint start_fs;
    real rho;

    overflow  = 0;
    other_pct = 30;
    min_gap   = 9;
    void'($value$plusargs("OVERFLOW=%d", overflow));
    void'($value$plusargs("OTHER_PCT=%d", other_pct));
    void'($value$plusargs("MIN_GAP=%d", min_gap));

    // Size the burst from the drain rate: each of the 2P FIFOs gets one record every 16P
    // cycles, and back-to-back minimum-size event frames arrive every 10 cycles or more.
    rho = 10.0 / (16.0 * real'(P));
    if (overflow) n = 2 * TS_FIFO_DEPTH + 5;
    else if (rho >= 1.0) n = TS_FIFO_DEPTH;
    else n = TS_FIFO_DEPTH + int'($floor(real'(TS_FIFO_DEPTH) * rho / (1.0 - rho))) - 1;
    if (n < TS_FIFO_DEPTH) n = TS_FIFO_DEPTH;
    void'($value$plusargs("BURST=%d", n));
    keep = overflow ? TS_FIFO_DEPTH : 0;

    // Quiet the master and the firmware's MAC, then drain port 0
    traffic_on = 0;
    note("traffic off, waiting for port 0 to go quiet");
    serve_for(64'd20_000_000_000);
    read_counters(c0);

    for (int p = 0; p < P; p++) begin
      rx_stream[p] = new();
      tx_stream[p] = new();
    end
    build_burst('1, '1, n, other_pct, min_gap);
    ev_total = 0;
    foreach (frames[i]) ev_total += frames[i].event_msg;
    note($sformatf(
         "burst: %0d event frames per FIFO (%0d in all) and %0d other frames on %0d ports, gap %0d octets or more, %s",
         n,
         ev_total,
         frames.size() - ev_total,
         P,
         min_gap,
         overflow ? "FIFOs read after the burst" : "FIFOs read during the burst"
         ));

    // Take over every port and send
    start_fs = $time;
    burst_active = 1;
    port_rx_on = '1;
    port_tx_on = '1;
    if (overflow) begin
      while (!streams_empty()) idle(64);
      idle(200);
    end
    drain_all();
    note($sformatf(
         "burst sent and drained in %.2f us, %0d records read",
         real'($time - start_fs) * 1.0e-9,
         recs.size()
         ));
    for (int p = 0; p < P; p++)
      note($sformatf(
           "port %0d peak FIFO level RX %0d TX %0d of %0d",
           p,
           peak_rx_level[p],
           peak_tx_level[p],
           TS_FIFO_DEPTH
           ));

    // Judge
    read_counters(c1);
    judge_counters(c0, c1, keep);
    rx_stats = new("RX timestamps of the burst");
    tx_stats = new("TX timestamps of the burst");
    judge_records(locked, rx_stats, rx_stats, tx_stats, unknown, dup, bad_fields, coarse,
                  near_edge);
    check(unknown == 0 && dup == 0 && bad_fields == 0, $sformatf(
          "records: %0d read, %0d unknown, %0d duplicated, %0d with wrong fields",
          recs.size(),
          unknown,
          dup,
          bad_fields
          ));
    judge_frames(keep);
    check(tx_lane_errors == 0 && tx_monitor_errors == 0, $sformatf(
          "TX MDI: %0d frames on an unexpected lane, %0d coding errors",
          tx_lane_errors,
          tx_monitor_errors
          ));
    judge_pass_through();
    if (locked) begin
      judge_stats(rx_stats, overflow ? P * keep : P * n);
      judge_stats(tx_stats, overflow ? P * keep : P * n);
      check(coarse == 0, $sformatf("%0d coarse RX records", coarse));
    end else begin
      note("loop not aligned, timestamps not scored");
    end
  endtask

  // Step the TOD to master time from a SNAP taken at a known core edge. A step leaves the
  // pending step of the latency commit in place, so the SNAP waits until it has drained.
  task automatic preset_exact();
    bit [31:0] hi, lo, ns, frac;
    longint snap_fs, amount, limit_fs;
    real err_ps;
    limit_fs = $time + 64'd200_000_000_000;
    do begin
      serve_for(64'd2_000_000_000);
      rd(A_PSTEP_HI, hi);
      rd(A_PSTEP_LO, lo);
    end while ({hi, lo} != 0 && $time < limit_fs);
    check({hi, lo} == 0, $sformatf("pending step drained before the SNAP (PSTEP %0d)",
                                   longint'({hi, lo})));

    // Write SNAP, noting the edge that starts the access phase
    @(posedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= 1;
    paddr <= A_SNAP;
    pwdata <= 1;
    @(posedge clk);
    penable <= 1;
    snap_fs = longint'(clk_rise_fs) + cfg.master_t0_fs;
    @(posedge clk);
    psel <= 0;
    penable <= 0;

    rd(A_SNAP_SEC_HI, hi);
    rd(A_SNAP_SEC_LO, lo);
    rd(A_SNAP_NS, ns);
    rd(A_SNAP_FRAC, frac);
    amount = (snap_fs / FS_PER_NS) * 65536 + (snap_fs % FS_PER_NS) * 65536 / FS_PER_NS -
        (longint'({hi[15:0], lo}) * 64'd1_000_000_000 + longint'(ns[29:0])) * 65536 -
        longint'(frac[31:16]);
    step_tod(amount);
    serve_for(64'd20_000_000_000);
    tod_error(err_ps);
    note($sformatf("TOD preset from the SNAP edge, error %.1f ps", err_ps));
  endtask

  // Reference port held on a core clock edge and swept across it, port 1 on its own clock
  task automatic run_merge();
    bit [31:0] c0[], c1[], sts;
    int meas_us, got, unknown, dup, bad_fields, coarse, near_edge, lost;
    int port1_bins[10];
    longint stop_fs, next_poll_fs;
    err_stats ref_stats, own_stats;
    bit was_locked, was_aligned;

    meas_us = 500;
    void'($value$plusargs("MEAS_US=%d", meas_us));
    check(P >= 2, $sformatf("merge test runs on %0d ports, two or more needed", P));
    if (P < 2) return;

    // Send Syncs faster, and event frames on the other ports for the whole window. The
    // faster Syncs start only now because the firmware drains nothing while it waits for a
    // commit, which takes up to an epoch.
    cfg.sync_cycles = 256;
    read_counters(c0);
    for (int p = 0; p < P; p++) begin
      rx_stream[p] = new();
      tx_stream[p] = new();
      if (p == 0) continue;
      for (int k = 0; k < meas_us * 5; k++) begin
        burst_add(p, 0, brng.below(4) != 0, 9);
        rx_stream[p].idle(8 * (24 + brng.below(64)));
      end
      rx_stream[p].pack(4);
    end
    note($sformatf(
         "merge: %0d frames on ports 1 to %0d, master Sync every %0d cycles",
         frames.size(),
         P - 1,
         cfg.sync_cycles
         ));
    burst_active = 1;
    for (int p = 1; p < P; p++) port_rx_on[p] = 1;
    sweep_on = 1;

    // Drain every FIFO and watch the loop status
    stop_fs = $time + longint'(meas_us) * 64'd1_000_000_000;
    next_poll_fs = 0;
    was_locked = 1;
    was_aligned = 1;
    lost = 0;
    while ($time < stop_fs) begin
      drain_round(got);
      if ($time >= next_poll_fs) begin
        rd(A_SERVO_STS, sts);
        if (!sts[4] && was_locked) lost++;
        if (!sts[5] && was_aligned) lost++;
        was_locked  = sts[4];
        was_aligned = sts[5];
        if ($time >= next_report_fs) begin
          report_status();
          note($sformatf("reference clock moved by %.1f ps", real'(sweep_offset_fs) / 1000.0));
          next_report_fs = $time + 64'd100_000_000_000;
        end
        next_poll_fs = $time + 64'd5_000_000_000;
      end
    end
    traffic_on = 0;
    note("traffic off, draining");
    drain_all();
    read_counters(c1);
    check(lost == 0, $sformatf("%0d losses of lock or alignment during the sweep", lost));

    // Judge the merged timestamps, split by clock
    ref_stats = new("RX timestamps on the reference clock (ports 0, 2 and up)");
    own_stats = new("RX timestamps on port 1's own clock");
    tx_stats  = new("TX timestamps of port 0");
    judge_records(1, ref_stats, own_stats, tx_stats, unknown, dup, bad_fields, coarse, near_edge);
    foreach (frames[i]) begin
      int b;
      if (frames[i].port != 1 || !frames[i].event_msg) continue;
      b = int'(frames[i].lag_fs * 10 / T_FS);
      port1_bins[b>9?9 : (b<0?0 : b)]++;
    end
    check(unknown == 0 && dup == 0 && bad_fields == 0 && coarse == 0, $sformatf(
          "records: %0d read, %0d unknown, %0d duplicated, %0d with wrong fields, %0d coarse",
          recs.size(),
          unknown,
          dup,
          bad_fields,
          coarse
          ));
    judge_frames(0);
    judge_stats(ref_stats, 500);
    judge_stats(own_stats, 500);
    judge_stats(tx_stats, 10);
    check(near_edge >= 100, $sformatf(
          "%0d RX edges on the reference clock within 10 ps of a core clock edge", near_edge));
    begin
      string s;
      int empty_bins;
      s = "port 1 SOF edges by tenth of the core cycle:";
      empty_bins = 0;
      foreach (port1_bins[b]) begin
        s = {s, $sformatf(" %0d", port1_bins[b])};
        if (port1_bins[b] == 0) empty_bins++;
      end
      note(s);
      check(empty_bins == 0, $sformatf(
            "port 1 phase covers the whole cycle (%0d empty tenths)", empty_bins));
    end
    for (int p = 0; p < P; p++) begin
      bit [31:0] lvl;
      rd(A_RXLVL0 + 12'(64 * p), lvl);
      check(
          c1[13*p] == c1[13*p+2] + lvl + c1[13*p+1] && c1[13*p+1] == 0 && c1[13*p+8] == c0[13*p+8],
          $sformatf(
          "port %0d RX seen %0d = read %0d + waiting %0d + dropped %0d, %0d orphans",
          p,
          c1[13*p],
          c1[13*p+2],
          lvl,
          c1[13*p+1],
          c1[13*p+8] - c0[13*p+8]
          ));
    end
  endtask

  // Run a line-rate or merge test to the end
  task automatic run_burst_test();
    bit locked;
    bit merge;
    int lock_cnt;
    longint limit_fs;

    locked = 1;
    void'($value$plusargs("LOCKED=%d", locked));
    void'($value$plusargs("APB_GAP=%d", apb_gap));
    merge = cfg.test.substr(0, 4) == "merge";
    brng  = new(longint'(cfg.seed) * 64'd31 + 64'd17);

    // Start the loops with the PHY latencies on every port
    commit_serves = 1;
    configure(DDMTD_LOG2N);
    for (int p = 1; p < P; p++) begin
      wr(A_RX_LAT0 + 12'(16 * p), 32'(cfg.rx_phy_fs * 65536 / FS_PER_NS));
      wr(A_TX_LAT0 + 12'(16 * p), 32'(cfg.tx_phy_fs * 65536 / FS_PER_NS));
    end
    if ($value$plusargs("LOCK_CNT=%d", lock_cnt)) wr(A_LOCK_CNT, 32'(lock_cnt));
    commit(0);
    servo_on_fs = $time;
    traffic_on  = 1;
    note("servo on, traffic on");

    // Acquire the time and wait for alignment
    if (locked || merge) begin
      if (grid_preset) preset_exact();
      else if (cfg.preset) preset_time();
      else acquire_time();
      start_time_loop();
      limit_fs = longint'(cfg.run_us) * 64'd1_000_000_000;
      while (aligned_fs == 0 && $time < limit_fs) serve_for(64'd5_000_000_000);
      check(aligned_fs > 0, aligned_fs > 0 ? $sformatf(
            "aligned %.1f us after servo enable", real'(aligned_fs - servo_on_fs) * 1.0e-9
            ) : "aligned before the end of the run");
      if (aligned_fs == 0) locked = 0;
      serve_for(64'd10_000_000_000);
    end else begin
      preset_time();
    end

    if (merge) run_merge();
    else run_line_rate(locked);

    note($sformatf("simulated %.1f us, %0d core cycles", now_us(), cycles));
    $display("%s: %0d passed, %0d failed", cfg.test, n_pass, n_fail);
    if (n_fail > 0) $fatal(1, "%s failed", cfg.test);
    $finish;
  endtask

  // Place the reference clock for the merge test and start port 1's own clock
  initial begin
    tb_config c;
    longint lag;
    int edge_fs;
    c = get_config();
    for (int p = 0; p < P; p++) begin
      port_rx_word[p] = XIDLE;
      port_tx_word[p] = XIDLE;
    end
    if (c.test.substr(0, 4) == "merge") begin
      edge_fs = 0;
      void'($value$plusargs("EDGE_FS=%d", edge_fs));
      void'($value$plusargs("GRID_PRESET=%d", grid_preset));

      // Put the master's time grid on the core clock edges, which run at nominal until the
      // PLL takes over, so that the loops start where they will settle
      if (grid_preset) begin
        @(posedge clk);
        c.master_t0_fs -= (longint'(clk_rise_fs) + c.master_t0_fs) % T_FS;
      end
      lag = (c.fiber_ms_fs + c.rx_phy_fs + c.master_t0_fs) % T_FS;
      c.master_phase_fs = ((longint'(edge_fs) - lag) % T_FS + T_FS) % T_FS;
      if (P > 1) port_clk_own = P'(2);
    end
  end

  // Move the reference clock slowly: hold, up, down through the edge, and back
  initial begin
    longint base_fs, start_fs, amp_fs;
    real t_us, s;
    int sweep_ps, sweep_rate, hold_us;
    tb_config c;
    c = get_config();
    sweep_ps = 40;
    sweep_rate = 400;
    hold_us = 100;
    void'($value$plusargs("SWEEP_PS=%d", sweep_ps));
    void'($value$plusargs("SWEEP_RATE=%d", sweep_rate));
    void'($value$plusargs("HOLD_US=%d", hold_us));
    wait (sweep_on);
    base_fs  = c.master_phase_fs;
    start_fs = $time;
    amp_fs   = longint'(sweep_ps) * 1000;
    forever begin
      @(posedge rx_clk0);
      t_us = real'($time - start_fs) * 1.0e-9 - real'(hold_us);
      s = t_us > 0.0 ? t_us * real'(sweep_rate) : 0.0;
      if (s < real'(amp_fs)) sweep_offset_fs = longint'(s);
      else if (s < 3.0 * real'(amp_fs)) sweep_offset_fs = 2 * amp_fs - longint'(s);
      else if (s < 4.0 * real'(amp_fs)) sweep_offset_fs = longint'(s) - 4 * amp_fs;
      else sweep_offset_fs = 0;
      c.master_phase_fs = base_fs + sweep_offset_fs;
    end
  end

  // Own clocks, each with its own frequency offset and white jitter
  for (genvar p = 1; p < P; p++) begin : g_own_clk
    initial begin
      tb_rng jrng;
      int ppm;
      real period;
      longint k, t_start, nominal;
      tb_config c;
      c = get_config();
      port_clk[p] = 0;
      ppm = 25;
      void'($value$plusargs("PORT_PPM=%d", ppm));
      jrng = new(longint'(c.seed) * 64'd37 + 64'(p));
      #1;
      wait (port_clk_own[p]);
      period = real'(T_FS) / (1.0 + real'(ppm) * 1.0e-6);
      t_start = $time + 64'd1_000_000 + 64'(333_333 * p);
      k = 0;
      forever begin
        nominal = t_start + longint'(real'(k) * period);
        #(nominal + longint'(real'(c.jitter_fs) * jrng.gauss()) - $time);
        own_edge_fs[p] = nominal;
        port_clk[p] = 1;
        #(nominal + longint'(period / 2.0) + longint'(real'(c.jitter_fs) * jrng.gauss()) - $time);
        port_clk[p] = 0;
        k++;
      end
    end
  end

  for (genvar p = 0; p < P; p++) begin : g_burst_port
    // Drive the RX stream and note each SOF word's receiving edge
    initial begin
      int mark;
      burst_stream s;
      mark = -1;
      wait (burst_active);
      forever begin
        @(posedge rx_clk[p]);
        if (mark >= 0) begin
          frames[mark].true_fs = edge_nominal_fs(p) - cfg.rx_phy_fs + LANE_FS * frames[mark].lane +
              cfg.master_t0_fs;
          frames[mark].lag_fs = $time - longint'(clk_rise_fs);
        end
        mark = -1;
        s = rx_stream[p];
        if (s != null && s.words.size() > 0) begin
          mark = s.marks.pop_front();
          port_rx_word[p] <= s.words.pop_front();
        end else begin
          port_rx_word[p] <= XIDLE;
        end
      end
    end

    // Drive the TX stream
    initial begin
      burst_stream s;
      wait (burst_active);
      forever begin
        @(posedge clk);
        s = tx_stream[p];
        if (s != null && s.words.size() > 0) begin
          void'(s.marks.pop_front());
          port_tx_word[p] <= s.words.pop_front();
        end else begin
          port_tx_word[p] <= XIDLE;
        end
      end
    end

    // Time each frame's SOF word at the TX MDI
    initial begin
      xgmii_rx mon;
      bit sof, done;
      bit [2:0] lane;
      int next;
      mon  = new();
      next = 0;
      wait (port_tx_on[p]);
      forever begin
        @(negedge clk);
        done = mon.push({m_tx_data[64*p+:64], m_tx_ctrl[8*p+:8]}, sof, lane);
        if (sof) begin
          if (tx_stream[p] == null || next >= tx_stream[p].order.size()) begin
            tx_monitor_errors++;
          end else begin
            int id;
            id = tx_stream[p].order[next];
            next++;
            frames[id].true_fs = longint'(clk_rise_fs) + cfg.tx_phy_fs + LANE_FS * int'(lane) +
                cfg.master_t0_fs;
            if (int'(lane) != frames[id].lane) tx_lane_errors++;
          end
        end
        if (done && mon.errors > 0) begin
          tx_monitor_errors += mon.errors;
          mon.errors = 0;
        end
      end
    end

    // Check the RX and TX pass-through of every port
    initial begin
      xword_t hist[$];
      wait (burst_active);
      forever begin
        @(negedge rx_clk[p]);
        hist.push_back({s_rx_data[64*p+:64], s_rx_ctrl[8*p+:8]});
        if (hist.size() > 3) void'(hist.pop_front());
        if (hist.size() == 3) begin
          pass_rx_checked[p]++;
          if ({m_rx_data[64*p+:64], m_rx_ctrl[8*p+:8]} != hist[0]) pass_rx_errors[p]++;
        end
      end
    end

    initial begin
      xword_t hist[$];
      wait (burst_active);
      forever begin
        @(negedge clk);
        hist.push_back({s_tx_data[64*p+:64], s_tx_ctrl[8*p+:8]});
        if (hist.size() > 14) void'(hist.pop_front());
        if (hist.size() == 14) begin
          pass_tx_checked[p]++;
          if ({m_tx_data[64*p+:64], m_tx_ctrl[8*p+:8]} != hist[0]) pass_tx_errors[p]++;
        end
        if (int'(dut.rx_fifo_level[7*p+:7]) > peak_rx_level[p])
          peak_rx_level[p] = int'(dut.rx_fifo_level[7*p+:7]);
        if (int'(dut.tx_fifo_level[7*p+:7]) > peak_tx_level[p])
          peak_tx_level[p] = int'(dut.tx_fifo_level[7*p+:7]);
      end
    end
  end
