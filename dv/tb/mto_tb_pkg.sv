// Closed-loop testbench package

package mto_tb_pkg;

  // Time constants in fs
  localparam longint FS_PER_NS = 64'd1_000_000;
  localparam longint FS_PER_SEC = 64'd1_000_000_000_000_000;
  localparam longint T_FS = 64'd2_560_000;
  localparam longint LANE_FS = 64'd320_000;
  localparam real F_NOM_HZ = 390.625e6;

  // PTP message types
  localparam bit [3:0] MSG_SYNC = 4'h0;
  localparam bit [3:0] MSG_DELAY_REQ = 4'h1;
  localparam bit [3:0] MSG_FOLLOW_UP = 4'h8;
  localparam bit [3:0] MSG_DELAY_RESP = 4'h9;

  localparam bit [47:0] PTP_MCAST = 48'h01_1B_19_00_00_00;

  typedef byte unsigned bytes_t[$];

  // One XGMII word
  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  ctrl;
  } xword_t;

  localparam xword_t XIDLE = {{8{8'h07}}, 8'hFF};

  // Test configuration, parsed once from the plusargs
  class tb_config;
    string test = "unnamed";
    int offset_ppm = 20;
    bit two_step = 1;
    int run_us = 4200;
    int meas_us = 1500;
    int seed = 1;
    bit preset = 0;
    longint fiber_ms_fs = 64'd5_000_000_000;
    longint fiber_sm_fs = 64'd5_002_000_000;
    longint rx_phy_fs = 64'd41_375_000;
    longint tx_phy_fs = 64'd28_625_000;
    longint jitter_fs = 64'd5_000;
    longint master_t0_fs = 64'd999_996_500_000_000_000;
    int second_shift_ms = 0;
    longint master_phase_fs = 64'd1_234_567;
    int sync_cycles = 2048;
    int dreq_cycles = 5500;
    real drift_per_s = 2.0e-6;
    real wander_step = 5.0e-11;
    bit [7:0] domain = 8'd4;
    bit [63:0] master_id = 64'h0011_22FF_FE33_4455;
    bit [15:0] master_port = 16'd1;
    bit [63:0] own_id = 64'h0066_77FF_FE88_99AA;

    function new();
      void'($value$plusargs("TEST=%s", test));
      void'($value$plusargs("OFFSET_PPM=%d", offset_ppm));
      void'($value$plusargs("TWO_STEP=%d", two_step));
      void'($value$plusargs("RUN_US=%d", run_us));
      void'($value$plusargs("MEAS_US=%d", meas_us));
      void'($value$plusargs("SEED=%d", seed));
      void'($value$plusargs("PRESET=%d", preset));
      void'($value$plusargs("JITTER_FS=%d", jitter_fs));
      void'($value$plusargs("SYNC_CYCLES=%d", sync_cycles));
      void'($value$plusargs("DREQ_CYCLES=%d", dreq_cycles));

      // Move the master's second boundary later by whole ms, keeping its grid phase
      if ($value$plusargs("SECOND_SHIFT_MS=%d", second_shift_ms))
        master_t0_fs -= longint'(second_shift_ms) * 64'd1_000_000_000_000;
    endfunction
  endclass

  tb_config cfg_singleton;

  function automatic tb_config get_config();
    if (cfg_singleton == null) cfg_singleton = new();
    return cfg_singleton;
  endfunction

  // Seeded xorshift generator, independent of the simulator's own RNG
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned n);
      return int'((next64() >> 32) % longint'(n));
    endfunction

    function real uniform();
      return (real'(next64() >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    // Draw from a unit normal distribution (Box-Muller)
    function real gauss();
      real u1, u2;
      u1 = uniform();
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction
  endclass

  // Split a non-negative time in fs into seconds, ns and fs
  function automatic void fs_split(longint t, output longint sec, output longint ns,
                                   output longint sub);
    sec = t / FS_PER_SEC;
    ns  = (t % FS_PER_SEC) / FS_PER_NS;
    sub = t % FS_PER_NS;
  endfunction

  // Round sub-ns fs to the nearest 2^-16 ns
  function automatic longint fs_to_units(longint sub);
    return (sub * 64'd65536 + FS_PER_NS / 2) / FS_PER_NS;
  endfunction

  // Subtract a time in fs from a timestamp {sec, ns, frac}, giving ps
  function automatic real ts_err_ps(logic [93:0] ts, longint truth_fs);
    longint whole;
    whole = longint'(ts[93:46]) * FS_PER_SEC + longint'(ts[45:16]) * FS_PER_NS - truth_fs;
    return (real'(whole) + real'(ts[15:0]) * 1.0e6 / 65536.0) / 1000.0;
  endfunction

  // Compute the IEEE 802.3 CRC-32 of a byte queue
  function automatic bit [31:0] crc32(const ref bytes_t b);
    bit [31:0] c;
    c = 32'hFFFF_FFFF;
    foreach (b[i]) begin
      c ^= 32'(b[i]);
      for (int k = 0; k < 8; k++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
    end
    return ~c;
  endfunction

  // PTP message fields used by the plant
  typedef struct {
    bit [3:0]  msg_type;
    bit [7:0]  domain;
    bit [15:0] flags;
    longint    corr;
    bit [79:0] src_id;
    bit [15:0] seq_id;
    bit [47:0] ts_sec;
    bit [31:0] ts_ns;
    bit [79:0] req_id;
  } ptp_msg_t;

  function automatic void put_be(ref bytes_t b, input longint unsigned v, input int n);
    for (int i = n - 1; i >= 0; i--) b.push_back(8'(v >> (8 * i)));
  endfunction

  function automatic longint unsigned get_be(const ref bytes_t b, input int at, input int n);
    longint unsigned v;
    v = 0;
    for (int i = 0; i < n; i++) v = (v << 8) | longint'(b[at+i]);
    return v;
  endfunction

  // Build the header and body of a PTPv2 message
  function automatic bytes_t ptp_bytes(ptp_msg_t m);
    bytes_t b;
    int len;
    len = (m.msg_type == MSG_DELAY_RESP) ? 54 : 44;
    b.push_back({4'h0, m.msg_type});
    b.push_back(8'h02);
    put_be(b, len, 2);
    b.push_back(m.domain);
    b.push_back(8'h00);
    put_be(b, m.flags, 2);
    put_be(b, m.corr, 8);
    put_be(b, 0, 4);
    put_be(b, m.src_id[79:16], 8);
    put_be(b, m.src_id[15:0], 2);
    put_be(b, m.seq_id, 2);
    case (m.msg_type)
      MSG_SYNC:      b.push_back(8'h00);
      MSG_DELAY_REQ: b.push_back(8'h01);
      MSG_FOLLOW_UP: b.push_back(8'h02);
      default:       b.push_back(8'h03);
    endcase
    b.push_back(8'hF9);
    put_be(b, m.ts_sec, 6);
    put_be(b, m.ts_ns, 4);
    if (m.msg_type == MSG_DELAY_RESP) begin
      put_be(b, m.req_id[79:16], 8);
      put_be(b, m.req_id[15:0], 2);
    end
    return b;
  endfunction

  // Build an Ethernet frame from DA to FCS, padded to the minimum size
  function automatic bytes_t eth_frame(bit [47:0] da, bit [47:0] sa, bit [15:0] ethertype,
                                       bytes_t payload);
    bytes_t f;
    bit [31:0] fcs;
    put_be(f, da, 6);
    put_be(f, sa, 6);
    put_be(f, ethertype, 2);
    foreach (payload[i]) f.push_back(payload[i]);
    while (f.size() < 60) f.push_back(8'h00);
    fcs = crc32(f);
    for (int i = 0; i < 4; i++) f.push_back(fcs[8*i+:8]);
    return f;
  endfunction

  // Parse a received frame (DA to FCS), returning 0 unless it is PTP with a good FCS
  function automatic bit ptp_parse(bytes_t f, output ptp_msg_t m);
    bytes_t body;
    bit [31:0] fcs;
    m = '{default: 0};
    if (f.size() < 64) return 0;
    body = f[0:f.size()-5];
    fcs  = crc32(body);
    for (int i = 0; i < 4; i++) if (f[f.size()-4+i] != fcs[8*i+:8]) return 0;
    if (get_be(f, 12, 2) != 64'h88F7 || f.size() < 14 + 44 + 4) return 0;
    m.msg_type = f[14][3:0];
    m.domain   = f[18];
    m.flags    = 16'(get_be(f, 20, 2));
    m.corr     = longint'(get_be(f, 22, 8));
    m.src_id   = {get_be(f, 34, 8), 16'(get_be(f, 42, 2))};
    m.seq_id   = 16'(get_be(f, 44, 2));
    m.ts_sec   = 48'(get_be(f, 48, 6));
    m.ts_ns    = 32'(get_be(f, 54, 4));
    if (m.msg_type == MSG_DELAY_RESP && f.size() >= 14 + 54 + 4)
      m.req_id = {get_be(f, 58, 8), 16'(get_be(f, 66, 2))};
    return 1;
  endfunction

  // Encode one frame with its start character on the given lane, followed by idle words.
  // The SOF word is always the second word.
  function automatic void xgmii_encode(bytes_t f, int lane, int idle_words, ref xword_t q[$]);
    byte unsigned s[$];
    bit c[$];
    xword_t w;
    int n;

    // Build the lane stream
    for (int i = 0; i < lane; i++) begin
      s.push_back(8'h07);
      c.push_back(1);
    end
    s.push_back(8'hFB);
    c.push_back(1);
    for (int i = 0; i < 6; i++) begin
      s.push_back(8'h55);
      c.push_back(0);
    end
    s.push_back(8'hD5);
    c.push_back(0);
    foreach (f[i]) begin
      s.push_back(f[i]);
      c.push_back(0);
    end
    s.push_back(8'hFD);
    c.push_back(1);
    while (s.size() % 8 != 0) begin
      s.push_back(8'h07);
      c.push_back(1);
    end

    // Pack into words, lane 0 first
    n = s.size() / 8;
    for (int k = 0; k < n; k++) begin
      for (int l = 0; l < 8; l++) begin
        w.data[8*l+:8] = s[8*k+l];
        w.ctrl[l] = c[8*k+l];
      end
      q.push_back(w);
    end
    for (int k = 0; k < idle_words; k++) q.push_back(XIDLE);
  endfunction

  // Collect one frame at a time from an XGMII word stream
  class xgmii_rx;
    bit in_frame;
    int word_idx;
    int sof_lane;
    int pre_left;
    bytes_t frame;
    int errors;

    // Take one word, returning 1 at the terminate character and flagging the SOF word
    function bit push(xword_t w, output bit sof_word, output bit [2:0] lane);
      bit done;
      done = 0;
      sof_word = 0;
      lane = 3'(sof_lane);
      for (int l = 0; l < 8; l++) begin
        byte unsigned d;
        bit c;
        d = w.data[8*l+:8];
        c = w.ctrl[l];
        if (!in_frame) begin
          if (c && d == 8'hFB && !done) begin
            if (l != 0 && l != 4) errors++;
            in_frame = 1;
            sof_lane = l;
            pre_left = 7;
            frame.delete();
          end
        end else if (pre_left > 0) begin
          pre_left--;
          if (c || d != (pre_left == 0 ? 8'hD5 : 8'h55)) begin
            errors++;
            in_frame = 0;
          end
        end else if (c) begin
          if (d != 8'hFD) errors++;
          in_frame = 0;
          done = 1;
        end else begin
          if (frame.size() == 0) begin
            sof_word = 1;
            lane = 3'(sof_lane);
            if (l != sof_lane) errors++;
          end
          frame.push_back(d);
        end
      end
      return done;
    endfunction
  endclass

  // Faults the master applies to its next Sync or to its answer to the next Delay_Req
  typedef enum int {
    FAULT_NONE,
    FAULT_LOSE_SYNC,
    FAULT_LOSE_FUP,
    FAULT_STALE_FUP,
    FAULT_DUP_SYNC,
    FAULT_DUP_FUP,
    FAULT_DELAY_SYNC,
    FAULT_DUP_RESP,
    FAULT_OTHER_REQ,
    FAULT_LOSE_RESP
  } fault_e;

  // One PTP message at the slave's MDI, timed in master time at its timestamp point
  typedef struct {
    longint   at_fs;
    bit       tx;
    ptp_msg_t msg;
  } wire_msg_t;

  // Plant truth shared by the plant parts and the checks
  class plant_truth;
    longint sync_arrival[int];
    longint dreq_departure[int];
    longint sync_copies[int][$];
    wire_msg_t wire_log[$];
    int sync_lost;

    // Note each Sync copy that reaches the slave, and take them back in order
    function void add_sync_copy(int seq, longint at_fs);
      longint q[$];
      if (sync_copies.exists(seq)) q = sync_copies[seq];
      q.push_back(at_fs);
      sync_copies[seq] = q;
    endfunction

    function bit take_sync_copy(int seq, output longint at_fs);
      longint q[$];
      at_fs = 0;
      if (!sync_copies.exists(seq)) return 0;
      q = sync_copies[seq];
      if (q.size() == 0) return 0;
      at_fs = q.pop_front();
      sync_copies[seq] = q;
      return 1;
    endfunction
    int sync_sent;
    int dreq_sent;
    int dreq_seen;
    int resp_sent;
    int filler_sent;
    int tx_frames_seen;
    int tx_bad_frames;
  endclass

  plant_truth truth_singleton;

  function automatic plant_truth get_truth();
    if (truth_singleton == null) truth_singleton = new();
    return truth_singleton;
  endfunction

  // Running statistics of an error in ps
  class err_stats;
    string name;
    int n;
    real sum;
    real sum2;
    real min_v;
    real max_v;
    int over_50;
    int over_200;

    function new(string name);
      this.name = name;
      min_v = 1.0e30;
      max_v = -1.0e30;
    endfunction

    function void add(real e);
      n++;
      sum += e;
      sum2 += e * e;
      if (e < min_v) min_v = e;
      if (e > max_v) max_v = e;
      if (e > 50.0 || e < -50.0) over_50++;
      if (e > 200.0 || e < -200.0) over_200++;
    endfunction

    function real mean();
      return n > 0 ? sum / n : 0.0;
    endfunction

    function real rms();
      return n > 0 ? $sqrt(sum2 / n) : 0.0;
    endfunction

    function real peak();
      return n == 0 ? 0.0 : (max_v > -min_v ? max_v : min_v);
    endfunction

    function string show();
      return $sformatf(
          "%s: n=%0d mean=%.2f ps rms=%.2f ps min=%.2f ps max=%.2f ps beyond 50 ps=%0d beyond 200 ps=%0d",
          name,
          n,
          mean(),
          rms(),
          n ? min_v : 0.0,
          n ? max_v : 0.0,
          over_50,
          over_200
      );
    endfunction
  endclass

endpackage
