// Marettimo-PTP exchange unit testbench

`include "mto_defs.vh"

module tb_exch;

  timeunit 1ns; timeprecision 1ps;

  localparam int P = 4;
  localparam int RXR_W = `MTO_RXR_W;
  localparam int TXR_W = `MTO_TXR_W;
  localparam int MAX_CYCLES = 1000000;

  typedef logic signed [127:0] i128_t;

  localparam i128_t Q_PER_NS = 128'sd65536;
  localparam i128_t Q_PER_SEC = 128'sd65536000000000;

  // Message identities
  localparam logic [63:0] MASTER_CLOCK = 64'h0011_22FF_FE33_4455;
  localparam logic [15:0] MASTER_PORT = 16'd1;
  localparam logic [63:0] OWN_CLOCK = 64'hAABB_CCFF_FEDD_EE00;

  logic               clk = 1'b0;
  logic               rst = 1'b1;
  logic [        2:0] cfg_ref_port = 3'd1;
  logic [        7:0] cfg_domain = 8'd24;
  logic [       79:0] cfg_master_id = {MASTER_CLOCK, MASTER_PORT};
  logic [       63:0] cfg_own_clock_id = OWN_CLOCK;
  logic [   32*P-1:0] cfg_asym = '0;
  logic [       31:0] cfg_dly_gate = '0;
  logic [       31:0] cfg_ofs_gate = '0;
  logic [        7:0] cfg_reseed_cnt = 8'd4;
  logic [        3:0] cfg_dly_filt = 4'd3;
  logic [        7:0] cfg_gen = 8'd0;
  logic               reseed = 1'b0;
  logic [      P-1:0] s_rx_valid = '0;
  logic [RXR_W*P-1:0] s_rx_rec = '0;
  logic [      P-1:0] s_tx_valid = '0;
  logic [TXR_W*P-1:0] s_tx_rec = '0;
  logic               ofs_valid;
  logic [       63:0] ofs;
  logic [       63:0] sts_ofs;
  logic [       31:0] sts_mpd;
  logic               sts_ofs_big;
  logic [       31:0] sts_big_sec;
  logic [       31:0] sts_big_ns;
  logic [        7:0] cnt_inc;

  mto_exch #(
      .NUM_PORTS(P)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .cfg_ref_port    (cfg_ref_port),
      .cfg_domain      (cfg_domain),
      .cfg_master_id   (cfg_master_id),
      .cfg_own_clock_id(cfg_own_clock_id),
      .cfg_asym        (cfg_asym),
      .cfg_dly_gate    (cfg_dly_gate),
      .cfg_ofs_gate    (cfg_ofs_gate),
      .cfg_reseed_cnt  (cfg_reseed_cnt),
      .cfg_dly_filt    (cfg_dly_filt),
      .cfg_gen         (cfg_gen),
      .reseed          (reseed),
      .s_rx_valid      (s_rx_valid),
      .s_rx_rec        (s_rx_rec),
      .s_tx_valid      (s_tx_valid),
      .s_tx_rec        (s_tx_rec),
      .ofs_valid       (ofs_valid),
      .ofs             (ofs),
      .sts_ofs         (sts_ofs),
      .sts_mpd         (sts_mpd),
      .sts_ofs_big     (sts_ofs_big),
      .sts_big_sec     (sts_big_sec),
      .sts_big_ns      (sts_big_ns),
      .cnt_inc         (cnt_inc)
  );

  always #1.28 clk = ~clk;

  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int model_checks = 0;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "tb_exch: watchdog expired at cycle %0d", cycle);
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_exch: FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // Model the exchange from the DUT inputs

  typedef enum int {
    EV_FILT,
    EV_STALE_FUP,
    EV_STALE_DRESP,
    EV_GAP,
    EV_DLY_OUT,
    EV_OFS_OUT,
    EV_RESEED,
    EV_OFS,
    EV_BIG,
    EV_MPDF
  } ev_kind_t;

  typedef struct {
    int          due;
    ev_kind_t    kind;
    i128_t       value;
    logic        flag;
    logic [31:0] sec;
    logic [31:0] ns;
  } event_t;

  typedef struct {
    int    decide;
    bit    delay;
    i128_t value;
    i128_t asym;
  } sample_t;

  event_t         events               [$];
  sample_t        samples              [$];

  // Pairing state
  bit             m_hs_valid;
  logic    [15:0] m_hs_seq;
  logic    [93:0] m_hs_t2;
  i128_t          m_hs_corr;
  bit             m_ls_valid;
  logic    [15:0] m_ls_seq;
  bit             m_dq_valid;
  logic    [15:0] m_dq_seq;
  logic    [93:0] m_dq_t3;

  // Filter and gate state
  bit             m_ms_valid;
  i128_t          m_ms;
  bit             m_mpd_ok;
  i128_t          m_mpd_f;
  i128_t          m_pred;
  bit             m_dly_seed;
  int             m_dly_count;
  bit             m_ofs_seed;
  int             m_ofs_count;
  int             m_backlog;

  // Status as seen at the outputs
  i128_t          m_sts_ofs;
  i128_t          m_mpd_f_shown;
  bit             m_big;
  logic    [31:0] m_big_sec;
  logic    [31:0] m_big_ns;

  logic    [ 7:0] m_prev_gen;
  logic    [ 2:0] m_prev_ref;

  // Observed counts for the directed checks
  int             obs_cnt              [8];
  i128_t          obs_ofs              [$];
  int             mismatches_shown = 0;

  function automatic i128_t sext64(input logic [63:0] v);
    return i128_t'($signed(v));
  endfunction

  function automatic i128_t wrap64(input i128_t v);
    return sext64(v[63:0]);
  endfunction

  function automatic i128_t abs128(input i128_t v);
    return (v < 0) ? -v : v;
  endfunction

  function automatic i128_t rsh(input i128_t x, input int s);
    if (s == 0) return x;
    return (x + (i128_t'(1) <<< (s - 1))) >>> s;
  endfunction

  function automatic bit outlier(input i128_t x, input logic [31:0] gate);
    return (gate != 0) && (abs128(x) > i128_t'({96'd0, gate}));
  endfunction

  // Split a timestamp into exact integers, frac 0 for wire timestamps
  function automatic void ts_fields(input logic [95:0] opd, output i128_t sec, output i128_t ns,
                                    output i128_t frac);
    sec  = i128_t'({80'd0, opd[95:48]});
    ns   = i128_t'({96'd0, opd[47:16]});
    frac = i128_t'({112'd0, opd[15:0]});
  endfunction

  function automatic logic [95:0] opd_ts(input logic [93:0] ts);
    return {ts[`MTO_TS_SEC], 2'b00, ts[`MTO_TS_NS], ts[`MTO_TS_FRAC]};
  endfunction

  function automatic logic [95:0] opd_wire(input logic [79:0] w);
    return {w, 16'd0};
  endfunction

  // X = A - B - C with the two-second limit
  function automatic void pair_diff(input logic [95:0] a, input logic [95:0] b, input i128_t c,
                                    output bit big, output i128_t x, output logic [31:0] big_sec,
                                    output logic [31:0] big_ns);
    i128_t a_sec, a_ns, a_frac, b_sec, b_ns, b_frac, dsec, d, ns_diff;
    ts_fields(a, a_sec, a_ns, a_frac);
    ts_fields(b, b_sec, b_ns, b_frac);
    dsec    = a_sec - b_sec;
    ns_diff = a_ns - b_ns;
    big     = (dsec < -2) || (dsec > 2);
    if (dsec > 128'sd2147483647) big_sec = 32'h7FFF_FFFF;
    else if (dsec < -128'sd2147483648) big_sec = 32'h8000_0000;
    else big_sec = dsec[31:0];
    big_ns = ns_diff[31:0];
    d      = (dsec * 128'sd1000000000 + ns_diff) * Q_PER_NS + a_frac - b_frac;
    x      = wrap64(d - c);
  endfunction

  task automatic model_restart();
    m_hs_valid  = 0;
    m_ls_valid  = 0;
    m_dq_valid  = 0;
    m_ms_valid  = 0;
    m_mpd_ok    = 0;
    m_dly_seed  = 1;
    m_dly_count = 0;
    m_ofs_seed  = 1;
    m_ofs_count = 0;
    m_backlog   = 0;
  endtask

  task automatic model_reset();
    model_restart();
    events.delete();
    samples.delete();
    m_mpd_f       = 0;
    m_pred        = 0;
    m_sts_ofs     = 0;
    m_mpd_f_shown = 0;
    m_big         = 0;
    m_big_sec     = 0;
    m_big_ns      = 0;
    m_prev_gen    = 0;
    m_prev_ref    = 0;
  endtask

  function automatic void post(input int due, input ev_kind_t kind, input i128_t value = 0,
                               input logic flag = 0, input logic [31:0] sec = 0,
                               input logic [31:0] ns = 0);
    event_t e;
    e.due   = due;
    e.kind  = kind;
    e.value = value;
    e.flag  = flag;
    e.sec   = sec;
    e.ns    = ns;
    events.push_back(e);
  endfunction

  function automatic i128_t sat_mpd(input i128_t v);
    if (v < 0) return 0;
    if (v > 128'sd4294967295) return 128'sd4294967295;
    return v;
  endfunction

  // Gate decisions scheduled for this cycle
  task automatic model_decide(input int c);
    sample_t s;
    i128_t d, o, q;
    int limit;
    limit = (cfg_reseed_cnt == 0) ? 1 : int'(cfg_reseed_cnt);
    for (int i = 0; i < samples.size(); i++) begin
      if (samples[i].decide != c) continue;
      s = samples[i];
      samples.delete(i);
      i--;
      if (s.delay) begin
        d = s.value - m_mpd_f;
        if (m_dly_seed) begin
          m_mpd_f     = s.value;
          m_mpd_ok    = 1;
          m_dly_seed  = 0;
          m_dly_count = 0;
          post(c + 2, EV_MPDF, m_mpd_f);
        end else if (outlier(d, cfg_dly_gate)) begin
          post(c + 1, EV_DLY_OUT);
          m_dly_count++;
          if (m_dly_count >= limit) begin
            m_dly_seed  = 1;
            m_dly_count = 0;
            post(c + 1, EV_RESEED);
          end
        end else begin
          m_mpd_f     = m_mpd_f + rsh(d, int'(cfg_dly_filt));
          m_dly_count = 0;
          if (m_mpd_f != wrap64(m_mpd_f)) $fatal(1, "tb_exch: model mpd_f left 64 bits");
          post(c + 2, EV_MPDF, m_mpd_f);
        end
      end else if (m_mpd_ok) begin
        o = wrap64(s.value - m_mpd_f - s.asym);
        q = o - m_pred;
        if (m_ofs_seed || !outlier(q, cfg_ofs_gate)) begin
          m_ofs_seed  = 0;
          m_ofs_count = 0;
          m_pred      = o;
          post(c + 1, EV_OFS, o);
        end else begin
          post(c + 1, EV_OFS_OUT);
          m_ofs_count++;
          if (m_ofs_count >= limit) begin
            m_ofs_seed  = 1;
            m_ofs_count = 0;
            post(c + 1, EV_RESEED);
          end
        end
      end
    end
  endtask

  // Records presented in this cycle
  task automatic model_records(input int c);
    int           r;
    logic [461:0] rx;
    logic [137:0] tx;
    bit rx_used, rx_pass, tx_used, tx_pass;
    bit is_sync, is_fup, is_dresp, two_step;
    logic [15:0] flags;
    bit          big;
    i128_t x, corr;
    logic [31:0] big_sec, big_ns;
    logic [15:0] seq;
    r = int'(cfg_ref_port);
    if (r >= P) return;
    rx = s_rx_rec[RXR_W*r+:RXR_W];
    tx = s_tx_rec[TXR_W*r+:TXR_W];
    is_sync = rx[`MTO_PR_MSG_TYPE] == `MTO_MSG_SYNC;
    is_fup = rx[`MTO_PR_MSG_TYPE] == `MTO_MSG_FOLLOW_UP;
    is_dresp = rx[`MTO_PR_MSG_TYPE] == `MTO_MSG_DELAY_RESP;
    rx_used = s_rx_valid[r] && (is_sync || is_fup || is_dresp);
    rx_pass  = (rx[`MTO_PR_DOMAIN] == cfg_domain) && (rx[`MTO_RXR_GEN] == cfg_gen) &&
               (rx[`MTO_RXR_CFG_GEN] == cfg_gen) && (rx[`MTO_PR_SRC_ID] == cfg_master_id) &&
               (!is_dresp || (rx[`MTO_PR_REQ_ID] == {cfg_own_clock_id, 16'(r + 1)}));
    tx_used = s_tx_valid[r] && (tx[`MTO_TXR_MSG_TYPE] == `MTO_MSG_DELAY_REQ);
    tx_pass  = (tx[`MTO_TXR_DOMAIN] == cfg_domain) && (tx[`MTO_TXR_GEN] == cfg_gen) &&
               (tx[`MTO_TXR_CFG_GEN] == cfg_gen);
    if (rx_used && !rx_pass) post(c + 2, EV_FILT);
    if (tx_used && !tx_pass) post(c + 2, EV_FILT);
    seq      = rx[`MTO_PR_SEQ_ID];
    flags    = rx[`MTO_PR_FLAGS];
    two_step = flags[`MTO_FLAG_TWO_STEP];
    corr     = sext64(rx[`MTO_PR_CORR]);

    if (rx_used && rx_pass) begin
      if (is_sync) begin
        if (m_ls_valid && (seq != 16'(m_ls_seq + 1))) post(c + 3, EV_GAP);
        m_ls_valid = 1;
        m_ls_seq   = seq;
        m_hs_valid = two_step;
        m_hs_seq   = seq;
        m_hs_t2    = rx[`MTO_RXR_TS];
        m_hs_corr  = corr;
        if (!two_step) begin
          pair_diff(opd_ts(rx[`MTO_RXR_TS]), opd_wire(rx[`MTO_PR_BODY_TS]), corr, big, x, big_sec,
                    big_ns);
          model_sync_pair(c, big, x, big_sec, big_ns);
        end
      end else if (is_fup) begin
        if (m_hs_valid && (m_hs_seq == seq)) begin
          m_hs_valid = 0;
          pair_diff(opd_ts(m_hs_t2), opd_wire(rx[`MTO_PR_BODY_TS]), m_hs_corr + corr, big, x,
                    big_sec, big_ns);
          model_sync_pair(c, big, x, big_sec, big_ns);
        end else begin
          post(c + 3, EV_STALE_FUP);
        end
      end else begin
        if (m_dq_valid && (m_dq_seq == seq)) begin
          m_dq_valid = 0;
          pair_diff(opd_wire(rx[`MTO_PR_BODY_TS]), opd_ts(m_dq_t3), corr, big, x, big_sec, big_ns);
          if (!big && m_ms_valid) begin
            sample_t s;
            s.decide = c + 12;
            s.delay  = 1;
            s.value  = (m_ms + x) >>> 1;
            s.asym   = 0;
            samples.push_back(s);
          end
        end else begin
          post(c + 3, EV_STALE_DRESP);
        end
      end
    end

    if (tx_used && tx_pass) begin
      m_dq_valid = 1;
      m_dq_seq   = tx[`MTO_TXR_SEQ_ID];
      m_dq_t3    = tx[`MTO_TXR_TS];
    end
  endtask

  task automatic model_sync_pair(input int c, input bit big, input i128_t x,
                                 input logic [31:0] big_sec, input logic [31:0] big_ns);
    sample_t s;
    post(c + 9, EV_BIG, 0, big, big_sec, big_ns);
    if (big) begin
      m_ms_valid = 0;
      return;
    end
    m_ms_valid = 1;
    m_ms       = x;
    s.decide   = c + 14;
    s.delay    = 0;
    s.value    = x;
    s.asym     = i128_t'($signed(cfg_asym[32*cfg_ref_port+:32]));
    samples.push_back(s);
  endtask

  // Step the model by one cycle
  //
  // Outputs due now are compared first, then the change, the gate decisions, the reseed
  // pulse and the records of the cycle are applied in that order, as in the channel.
  task automatic model_cycle(input int c);
    logic  [7:0] exp_cnt;
    bit          exp_valid;
    i128_t       exp_ofs;
    i128_t       exp_mpd;
    int          arrivals;
    bit          change;
    bit          active;

    if (rst) begin
      model_reset();
      return;
    end

    exp_cnt   = 0;
    exp_valid = 0;
    exp_ofs   = 0;
    arrivals  = 0;
    exp_mpd   = sat_mpd(m_mpd_f_shown);
    for (int i = 0; i < events.size(); i++) begin
      if (events[i].due != c) continue;
      case (events[i].kind)
        EV_FILT:        arrivals++;
        EV_STALE_FUP:   exp_cnt[1] = 1;
        EV_STALE_DRESP: exp_cnt[2] = 1;
        EV_GAP:         exp_cnt[3] = 1;
        EV_DLY_OUT:     exp_cnt[4] = 1;
        EV_OFS_OUT:     exp_cnt[5] = 1;
        EV_RESEED:      exp_cnt[6] = 1;
        EV_OFS: begin
          exp_cnt[7] = 1;
          exp_valid  = 1;
          exp_ofs    = events[i].value;
          m_sts_ofs  = events[i].value;
        end
        EV_BIG: begin
          m_big = events[i].flag;
          if (events[i].flag) begin
            m_big_sec = events[i].sec;
            m_big_ns  = events[i].ns;
          end
        end
        EV_MPDF:        m_mpd_f_shown = events[i].value;
        default:        ;
      endcase
      events.delete(i);
      i--;
    end
    arrivals += m_backlog;
    exp_cnt[0] = (arrivals != 0);
    m_backlog  = arrivals - int'(exp_cnt[0]);
    if (m_backlog > 3) m_backlog = 3;

    // Compare
    active = (cnt_inc != 0) || (exp_cnt != 0) || ofs_valid || exp_valid;
    if ((cnt_inc !== exp_cnt) || (ofs_valid !== exp_valid) || (exp_valid && (sext64(
            ofs
        ) != exp_ofs)) || (sext64(
            sts_ofs
        ) != m_sts_ofs) || (i128_t'({96'd0, sts_mpd}) != exp_mpd) || (sts_ofs_big !== m_big) ||
            (sts_big_sec !== m_big_sec) || (sts_big_ns !== m_big_ns)) begin
      failed++;
      if (mismatches_shown < 20) begin
        mismatches_shown++;
        $display(
            "tb_exch: FAIL cycle %0d: cnt_inc %b exp %b, ofs_valid %0d exp %0d, ofs %0d exp %0d",
            c, cnt_inc, exp_cnt, ofs_valid, exp_valid, $signed(ofs), exp_ofs);
        $display(
            "tb_exch:   sts_ofs %0d exp %0d, sts_mpd %0d exp %0d, big %0d/%0d/%0d exp %0d/%0d/%0d",
            $signed(sts_ofs), m_sts_ofs, sts_mpd, exp_mpd, sts_ofs_big, $signed(sts_big_sec),
            sts_big_ns, m_big, $signed(m_big_sec), m_big_ns);
      end
    end else if (active) begin
      passed++;
      model_checks++;
    end
    for (int k = 0; k < 8; k++) obs_cnt[k] += int'(cnt_inc[k]);
    if (ofs_valid) obs_ofs.push_back(sext64(ofs));

    // Generation or reference change drops everything in flight
    change     = (cfg_gen != m_prev_gen) || (cfg_ref_port != m_prev_ref);
    m_prev_gen = cfg_gen;
    m_prev_ref = cfg_ref_port;
    if (change) begin
      events.delete();
      samples.delete();
      model_restart();
    end

    model_decide(c);

    if (reseed) begin
      m_dly_seed  = 1;
      m_dly_count = 0;
      m_ofs_seed  = 1;
      m_ofs_count = 0;
    end

    model_records(c);
  endtask

  always @(negedge clk) model_cycle(cycle);

  // Build records and exchanges

  logic [15:0] seq_sync = 0;
  logic [15:0] seq_dreq = 0;

  function automatic logic [93:0] ts94(input i128_t q);
    i128_t sec, rem;
    sec = q / Q_PER_SEC;
    rem = q - sec * Q_PER_SEC;
    return {sec[47:0], 30'(rem / Q_PER_NS), 16'(rem % Q_PER_NS)};
  endfunction

  // Wire timestamp, rounded down to the ns
  function automatic logic [79:0] wts(input i128_t q);
    i128_t sec, rem;
    sec = q / Q_PER_SEC;
    rem = q - sec * Q_PER_SEC;
    return {sec[47:0], 32'(rem / Q_PER_NS)};
  endfunction

  function automatic i128_t q_of(input i128_t sec, input i128_t ns, input i128_t frac = 0);
    return sec * Q_PER_SEC + ns * Q_PER_NS + frac;
  endfunction

  function automatic i128_t q_ts(input logic [93:0] ts);
    return q_of(
        i128_t'({
          80'd0, ts[`MTO_TS_SEC]
        }),
        i128_t'({
          98'd0, ts[`MTO_TS_NS]
        }),
        i128_t'({
          112'd0, ts[`MTO_TS_FRAC]
        })
    );
  endfunction

  function automatic i128_t q_wts(input logic [79:0] w);
    return q_of(i128_t'({80'd0, w[79:32]}), i128_t'({96'd0, w[31:0]}));
  endfunction

  function automatic logic [RXR_W-1:0] rec_rx(input logic [3:0] msg, input logic [15:0] seq,
                                              input logic [79:0] body, input logic [93:0] ts,
                                              input logic [63:0] corr, input bit two_step = 0);
    logic [RXR_W-1:0] r;
    r                   = '0;
    r[`MTO_PR_MSG_TYPE] = msg;
    r[`MTO_PR_DOMAIN]   = cfg_domain;
    r[`MTO_PR_FLAGS]    = two_step ? (16'd1 << `MTO_FLAG_TWO_STEP) : 16'd0;
    r[`MTO_PR_CORR]     = corr;
    r[`MTO_PR_SRC_ID]   = cfg_master_id;
    r[`MTO_PR_SEQ_ID]   = seq;
    r[`MTO_PR_BODY_TS]  = body;
    r[`MTO_PR_REQ_ID]   = {cfg_own_clock_id, 16'(cfg_ref_port + 1)};
    r[`MTO_RXR_TS]      = ts;
    r[`MTO_RXR_GEN]     = cfg_gen;
    r[`MTO_RXR_CFG_GEN] = cfg_gen;
    r[`MTO_RXR_EVENT]   = (msg < 4'd4);
    return r;
  endfunction

  function automatic logic [TXR_W-1:0] rec_tx(input logic [15:0] seq, input logic [93:0] ts);
    logic [TXR_W-1:0] r;
    r                    = '0;
    r[`MTO_TXR_MSG_TYPE] = `MTO_MSG_DELAY_REQ;
    r[`MTO_TXR_DOMAIN]   = cfg_domain;
    r[`MTO_TXR_SEQ_ID]   = seq;
    r[`MTO_TXR_TS]       = ts;
    r[`MTO_TXR_GEN]      = cfg_gen;
    r[`MTO_TXR_CFG_GEN]  = cfg_gen;
    return r;
  endfunction

  task automatic put_rx(input int p, input logic [RXR_W-1:0] r);
    s_rx_valid[p]            = 1'b1;
    s_rx_rec[RXR_W*p+:RXR_W] = r;
  endtask

  task automatic put_tx(input int p, input logic [TXR_W-1:0] r);
    s_tx_valid[p]            = 1'b1;
    s_tx_rec[TXR_W*p+:TXR_W] = r;
  endtask

  // Leave the current cycle's inputs and idle for n - 1 cycles
  task automatic wait_cycles(input int n);
    repeat (n) begin
      @(posedge clk);
      #0.2;
      s_rx_valid = '0;
      s_tx_valid = '0;
      reseed     = 1'b0;
    end
  endtask

  // Commit the active bank with a new generation, as the registers do
  task automatic commit();
    cfg_gen = cfg_gen + 8'd1;
    wait_cycles(1);
  endtask

  function automatic int ref_port();
    return int'(cfg_ref_port);
  endfunction

  // Sync pair for true offset and delay, master time t1 (2^-16 ns)
  task automatic sync_pair(input i128_t t1, input i128_t offset, input i128_t delay,
                           input bit two_step = 1, input logic [63:0] corr_sync = 0,
                           input logic [63:0] corr_fup = 0, input int spacing = 10);
    logic [79:0] t1_wire;
    logic [93:0] t2;
    t1_wire  = wts(t1);
    t2       = ts94(q_wts(t1_wire) + offset + delay);
    seq_sync = seq_sync + 16'd1;
    if (two_step) begin
      put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, seq_sync, 80'd0, t2, corr_sync, 1));
      wait_cycles(spacing);
      put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq_sync, t1_wire, 94'd0, corr_fup));
    end else begin
      put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, seq_sync, t1_wire, t2, corr_sync));
    end
    wait_cycles(spacing);
  endtask

  // Delay pair for true offset and delay, slave time t3 (2^-16 ns)
  task automatic delay_pair(input i128_t t3, input i128_t offset, input i128_t delay,
                            input logic [63:0] corr = 0, input int spacing = 10);
    seq_dreq = seq_dreq + 16'd1;
    put_tx(ref_port(), rec_tx(seq_dreq, ts94(t3)));
    wait_cycles(spacing);
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, wts(t3 - offset + delay), 94'd0, corr
           ));
    wait_cycles(spacing);
  endtask

  // Wait until the pipeline is empty
  task automatic drain();
    wait_cycles(24);
  endtask

  int base_cnt [8];
  int base_ofs;

  task automatic mark();
    for (int k = 0; k < 8; k++) base_cnt[k] = obs_cnt[k];
    base_ofs = obs_ofs.size();
  endtask

  function automatic int delta(input int k);
    return obs_cnt[k] - base_cnt[k];
  endfunction

  task automatic expect_counts(input string name, input int filtered, input int stale_fup,
                               input int stale_dresp, input int gap, input int dly_out,
                               input int ofs_out, input int reseeds, input int offsets);
    int want[8];
    want = '{filtered, stale_fup, stale_dresp, gap, dly_out, ofs_out, reseeds, offsets};
    for (int k = 0; k < 8; k++)
      check(delta(k) == want[k], $sformatf(
            "%s: XCNT[%0d] rose by %0d, expected %0d", name, k, delta(k), want[k]));
  endtask

  function automatic i128_t last_ofs();
    return obs_ofs[obs_ofs.size()-1];
  endfunction

  // Run directed cases

  localparam i128_t NS = Q_PER_NS;
  i128_t t_now;

  task automatic start_case(input string name);
    $display("tb_exch: [cycle %0d] %s", cycle, name);
    mark();
  endtask

  task automatic case_two_step();
    start_case("two-step pairing");
    // ms = 1484.5 ns, sm = 983.5 ns, so mpd = 1234 ns and ofs = 250.5 ns
    sync_pair(q_of(100, 500000000), 250 * NS + 32768, 1234 * NS);
    check(obs_ofs.size() == base_ofs, "no offset before the delay filter is seeded");
    delay_pair(q_of(100, 600000000, 32768), 250 * NS + 32768, 1234 * NS);
    drain();
    check(sts_mpd == 32'(1234 * 65536), $sformatf("sts_mpd %0d after the seed", sts_mpd));
    sync_pair(q_of(100, 700000000), 250 * NS + 32768, 1234 * NS);
    drain();
    expect_counts("two-step", 0, 0, 0, 0, 0, 0, 0, 1);
    check(last_ofs() == 250 * NS + 32768, $sformatf("offset %0d, expected 250.5 ns", last_ofs()));
    check($signed(sts_ofs) == 64'sd16416768, "sts_ofs holds the accepted offset");
  endtask

  task automatic case_one_step();
    start_case("one-step pairing and correctionField");
    sync_pair(q_of(101, 0), 250 * NS + 32768, 1234 * NS, 0);
    drain();
    check(last_ofs() == 64'sd16416768, $sformatf("one-step offset %0d", last_ofs()));
    // 100 ns of correction reduces ms and the offset
    sync_pair(q_of(101, 100000000), 250 * NS + 32768, 1234 * NS, 0, 64'(100 * 65536));
    drain();
    check(last_ofs() == 64'sd9863168, $sformatf("one-step offset with correction %0d", last_ofs()));
    // Two-step adds both fields, one of them negative
    sync_pair(q_of(101, 200000000), 250 * NS + 32768, 1234 * NS, 1, 64'(40 * 65536),
              -64'(10 * 65536 + 5));
    drain();
    check(last_ofs() == 64'sd16416768 - 30 * 65536 + 5, $sformatf(
          "two-step offset with corrections %0d", last_ofs()));
    expect_counts("one-step", 0, 0, 0, 0, 0, 0, 0, 3);
  endtask

  task automatic case_stale_fup();
    logic [93:0] t2;
    start_case("stale Follow_Up");
    t2       = ts94(q_of(102, 1484) + 32768);
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, seq_sync, 80'd0, t2, 0, 1));
    wait_cycles(6);
    put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq_sync - 16'd1, wts(q_of(102, 0)), 94'd0, 0));
    wait_cycles(6);
    put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq_sync, wts(q_of(102, 0)), 94'd0, 0));
    wait_cycles(6);
    // Nothing held any more
    put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq_sync, wts(q_of(102, 0)), 94'd0, 0));
    wait_cycles(6);
    // A one-step Sync releases a held two-step Sync
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, seq_sync, 80'd0, t2, 0, 1));
    wait_cycles(6);
    sync_pair(q_of(102, 500), 250 * NS + 32768, 1234 * NS, 0);
    put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq_sync - 16'd1, wts(q_of(102, 0)), 94'd0, 0));
    drain();
    expect_counts("stale Follow_Up", 0, 3, 0, 0, 0, 0, 0, 2);
  endtask

  task automatic case_stale_dresp();
    start_case("stale Delay_Resp");
    seq_dreq = seq_dreq + 16'd1;
    put_tx(ref_port(), rec_tx(seq_dreq, ts94(q_of(103, 0))));
    wait_cycles(8);
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq + 16'd1, wts(q_of(103, 1000)), 94'd0, 0
           ));
    wait_cycles(8);
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, wts(q_of(103, 983)), 94'd0, 0));
    wait_cycles(8);
    // Released after the match
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, wts(q_of(103, 983)), 94'd0, 0));
    drain();
    expect_counts("stale Delay_Resp", 0, 0, 2, 0, 0, 0, 0, 0);
  endtask

  task automatic case_gaps();
    start_case("Sync sequence gaps");
    seq_sync = 16'hFFFD;
    sync_pair(q_of(104, 0), 250 * NS, 1234 * NS, 0);
    sync_pair(q_of(104, 1000), 250 * NS, 1234 * NS, 0);
    sync_pair(q_of(104, 2000), 250 * NS, 1234 * NS, 1);
    seq_sync = 16'd7;
    sync_pair(q_of(104, 3000), 250 * NS, 1234 * NS, 0);
    // A gap discards the held two-step Sync
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, seq_sync, 80'd0, ts94(q_of(104, 5000)), 0, 1));
    wait_cycles(6);
    seq_sync = seq_sync + 16'd2;
    put_rx(ref_port(), rec_rx(
           `MTO_MSG_SYNC, seq_sync, wts(q_of(104, 5000)), ts94(q_of(104, 6484)), 0, 0));
    wait_cycles(6);
    put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq_sync - 16'd2, wts(q_of(104, 4000)), 94'd0, 0
           ));
    drain();
    expect_counts("gaps", 0, 1, 0, 3, 0, 0, 0, 5);
  endtask

  task automatic case_filters();
    logic [RXR_W-1:0] r;
    logic [TXR_W-1:0] t;
    start_case("domain, identity and generation filters");
    r = rec_rx(`MTO_MSG_SYNC, seq_sync + 16'd1, wts(q_of(105, 0)), ts94(q_of(105, 1484)), 0);
    r[`MTO_PR_DOMAIN] = cfg_domain + 8'd1;
    put_rx(ref_port(), r);
    wait_cycles(5);
    r = rec_rx(`MTO_MSG_SYNC, seq_sync + 16'd1, wts(q_of(105, 0)), ts94(q_of(105, 1484)), 0);
    r[`MTO_PR_SRC_ID] = {MASTER_CLOCK, MASTER_PORT + 16'd1};
    put_rx(ref_port(), r);
    wait_cycles(5);
    r = rec_rx(`MTO_MSG_FOLLOW_UP, seq_sync, wts(q_of(105, 0)), 94'd0, 0);
    r[`MTO_PR_SRC_ID] = {MASTER_CLOCK ^ 64'h1_0000_0000, MASTER_PORT};
    put_rx(ref_port(), r);
    wait_cycles(5);
    r = rec_rx(`MTO_MSG_SYNC, seq_sync + 16'd1, wts(q_of(105, 0)), ts94(q_of(105, 1484)), 0);
    r[`MTO_RXR_GEN] = cfg_gen - 8'd1;
    put_rx(ref_port(), r);
    wait_cycles(5);
    r = rec_rx(`MTO_MSG_SYNC, seq_sync + 16'd1, wts(q_of(105, 0)), ts94(q_of(105, 1484)), 0);
    r[`MTO_RXR_CFG_GEN] = cfg_gen + 8'd1;
    put_rx(ref_port(), r);
    wait_cycles(5);
    // Delay_Resp for another port or clock
    seq_dreq = seq_dreq + 16'd1;
    put_tx(ref_port(), rec_tx(seq_dreq, ts94(q_of(105, 100))));
    wait_cycles(5);
    r = rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, wts(q_of(105, 1083)), 94'd0, 0);
    r[`MTO_PR_REQ_ID] = {OWN_CLOCK, 16'(cfg_ref_port)};
    put_rx(ref_port(), r);
    wait_cycles(5);
    r = rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, wts(q_of(105, 1083)), 94'd0, 0);
    r[`MTO_PR_REQ_ID] = {OWN_CLOCK ^ 64'h80, 16'(cfg_ref_port + 1)};
    put_rx(ref_port(), r);
    wait_cycles(5);
    r = rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, wts(q_of(105, 1083)), 94'd0, 0);
    r[`MTO_PR_DOMAIN] = 8'd0;
    put_rx(ref_port(), r);
    wait_cycles(5);
    // TX Delay_Req with a wrong domain or generation
    t = rec_tx(seq_dreq + 16'd1, ts94(q_of(105, 200)));
    t[`MTO_TXR_DOMAIN] = 8'd99;
    put_tx(ref_port(), t);
    wait_cycles(5);
    t = rec_tx(seq_dreq + 16'd1, ts94(q_of(105, 200)));
    t[`MTO_TXR_CFG_GEN] = cfg_gen + 8'd3;
    put_tx(ref_port(), t);
    wait_cycles(5);
    // RX and TX filtered in one cycle give two increments
    r = rec_rx(`MTO_MSG_SYNC, seq_sync + 16'd1, wts(q_of(105, 0)), ts94(q_of(105, 1484)), 0);
    r[`MTO_PR_DOMAIN] = 8'd1;
    t = rec_tx(seq_dreq + 16'd1, ts94(q_of(105, 200)));
    t[`MTO_TXR_GEN] = 8'd200;
    put_rx(ref_port(), r);
    put_tx(ref_port(), t);
    wait_cycles(5);
    // Other message types are not counted
    r = rec_rx(4'hB, seq_sync, wts(q_of(105, 0)), ts94(q_of(105, 0)), 0);
    r[`MTO_PR_DOMAIN] = 8'd1;
    put_rx(ref_port(), r);
    wait_cycles(5);
    put_rx(ref_port(), rec_rx(
           `MTO_MSG_PDELAY_REQ, seq_sync, wts(q_of(105, 0)), ts94(q_of(105, 0)), 0));
    t = rec_tx(seq_dreq, ts94(q_of(105, 0)));
    t[`MTO_TXR_MSG_TYPE] = `MTO_MSG_SYNC;
    put_tx(ref_port(), t);
    wait_cycles(5);
    // The held Delay_Req is still the kept one
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, wts(q_of(105, 1083)), 94'd0, 0));
    drain();
    expect_counts("filters", 12, 0, 0, 0, 0, 0, 0, 0);
  endtask

  task automatic case_asym();
    i128_t ms, sm, mpd, expect_ofs;
    start_case("correctionFields and asymmetry after a commit");
    cfg_asym[32*1+:32] = -32'sd213000;
    cfg_asym[32*2+:32] = 32'sd999999;
    commit();
    // Offsets wait for a new delay seed
    sync_pair(q_of(106, 0), 500 * NS, 2000 * NS, 1, 64'(1000), 64'(3 * 65536));
    delay_pair(q_of(106, 100000, 7), 500 * NS, 2000 * NS, -64'(1234567));
    sync_pair(q_of(106, 200000), 500 * NS, 2000 * NS, 1, -64'(77777), 64'(12345));
    drain();
    // ms = 2500 ns - c_s, sm = floor(t3 - 500 + 2000) - t3 - c_r
    ms         = 2500 * NS - 1000 - 3 * 65536;
    sm         = 1500 * NS - 7 + 1234567;
    mpd        = (ms + sm) >>> 1;
    expect_ofs = (2500 * NS + 77777 - 12345) - mpd + 213000;
    check(sts_mpd == 32'(mpd), $sformatf("sts_mpd %0d, expected %0d", sts_mpd, mpd));
    check(last_ofs() == expect_ofs, $sformatf("offset %0d, expected %0d", last_ofs(), expect_ofs));
    expect_counts("asymmetry", 0, 0, 0, 0, 0, 0, 0, 1);
  endtask

  task automatic case_second_boundary();
    i128_t ms, expect_ofs;
    logic [93:0] t2;
    start_case("seconds boundary between t1 and t2");
    // t1 = 199.999999900 s, t2 = 200.000001734 s + 0.25 ns
    t2 = {48'd200, 30'd1734, 16'd16384};
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, seq_sync, {48'd199, 32'd999999900}, t2, 0));
    wait_cycles(10);
    // And the other way round across the boundary of t4 and t3
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(
           `MTO_MSG_SYNC, seq_sync, {48'd201, 32'd100}, {48'd200, 30'd999999990, 16'd1}, 0));
    drain();
    ms         = 1834 * NS + 16384;
    expect_ofs = ms - m_mpd_f + 213000;
    check(obs_ofs[base_ofs] == expect_ofs, $sformatf(
          "offset %0d, expected %0d", obs_ofs[base_ofs], expect_ofs));
    expect_ofs = -110 * NS + 1 - m_mpd_f + 213000;
    check(last_ofs() == expect_ofs, $sformatf("offset %0d, expected %0d", last_ofs(), expect_ofs));
    expect_counts("seconds boundary", 0, 0, 0, 0, 0, 0, 0, 2);
  endtask

  task automatic case_big();
    logic [31:0] mpd_before;
    start_case("big offsets");
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(
           `MTO_MSG_SYNC, seq_sync, {48'd300, 32'd700000000}, {48'd303, 30'd100, 16'd0}, 0));
    drain();
    check(sts_ofs_big && sts_big_sec == 32'd3 && sts_big_ns == 32'(100 - 700000000),
          "three seconds ahead is big");
    // A delay pair after a big Sync pair has no ms to use
    mpd_before = sts_mpd;
    delay_pair(q_of(300, 800000000), 0, 1000 * NS);
    drain();
    check(sts_mpd == mpd_before, "delay sample without ms is dropped");
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(
           `MTO_MSG_SYNC, seq_sync, {48'd310, 32'd5}, {48'd307, 30'd999999999, 16'd9}, 0, 1));
    wait_cycles(3);
    put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq_sync, {48'd310, 32'd5}, 94'd0, 0));
    drain();
    check(sts_ofs_big && sts_big_sec == -32'sd3 && sts_big_ns == 32'd999999994,
          "three seconds behind is big");
    // Two seconds is still exact
    sync_pair(q_of(320, 0), 2 * Q_PER_SEC + 999000000 * NS, 1234 * NS, 0);
    drain();
    check(!sts_ofs_big, "two seconds clears the big status");
    // Two seconds behind is exact too, with ms = -1.8 s
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(
           `MTO_MSG_SYNC, seq_sync, {48'd340, 32'd700000000}, {48'd338, 30'd900000000, 16'd0}, 0));
    drain();
    check(!sts_ofs_big && last_ofs() == -1800000000 * NS - m_mpd_f + 213000, $sformatf(
          "offset across minus two seconds %0d", last_ofs()));
    // Saturated seconds
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(
           `MTO_MSG_SYNC, seq_sync, {48'h7000_0000_0000, 32'd0}, {48'd5, 30'd0, 16'd0}, 0));
    wait_cycles(10);
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(
           `MTO_MSG_SYNC, seq_sync, {48'd5, 32'd0}, {48'hFFFF_0000_0000, 30'd0, 16'd0}, 0));
    drain();
    check(sts_ofs_big && sts_big_sec == 32'h7FFF_FFFF, "huge seconds saturate");
    // A big delay pair is dropped
    sync_pair(q_of(330, 0), 100 * NS, 1000 * NS, 0);
    mpd_before = sts_mpd;
    delay_pair(q_of(330, 100000), -5 * Q_PER_SEC, 1000 * NS);
    drain();
    check(sts_mpd == mpd_before, "big delay pair is dropped");
    expect_counts("big offsets", 0, 0, 0, 0, 0, 0, 0, 3);
  endtask

  // Fields are unsigned, so a wire ns above 2^31 is still exact
  task automatic case_wide_ns();
    start_case("nanoseconds fields above 2^31");
    // t1.ns = 3.25e9 two seconds before t2 gives ms = -1.25 s
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(
           `MTO_MSG_SYNC, seq_sync, {48'd350, 32'd3250000000}, {48'd352, 30'd0, 16'd0}, 0));
    drain();
    check(!sts_ofs_big && last_ofs() == -1250000000 * NS - m_mpd_f + 213000, $sformatf(
          "offset with t1.ns = 3.25e9 %0d", last_ofs()));
    // t4.ns = 3.0e9 two seconds before t3 gives sm = +1 s
    seq_dreq = seq_dreq + 16'd1;
    put_tx(ref_port(), rec_tx(seq_dreq, {48'd360, 30'd0, 16'd0}));
    wait_cycles(10);
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, {48'd358, 32'd3000000000}, 94'd0, 0));
    drain();
    check(delta(7) == 1, "wide nanoseconds give one offset");
  endtask

  task automatic case_filter_recursion();
    start_case("delay filter recursion");
    cfg_dly_filt = 4'd3;
    commit();
    // Seed 1000 ns, then 1100 ns moves mpd_f by rsh(100 ns, 3)
    sync_pair(q_of(400, 0), 0, 1000 * NS, 0);
    delay_pair(q_of(400, 100000), 0, 1000 * NS);
    drain();
    check(sts_mpd == 32'(1000 * 65536), $sformatf("seed %0d", sts_mpd));
    delay_pair(q_of(400, 200000), -200 * NS, 1000 * NS);
    drain();
    check(sts_mpd == 32'(1000 * 65536 + 819200), $sformatf("filtered %0d", sts_mpd));
    // Round half up on an odd remainder
    delay_pair(q_of(400, 300000, 3), 0, 1000 * NS);
    delay_pair(q_of(400, 400000, 4), 0, 1000 * NS);
    cfg_dly_filt = 4'd0;
    commit();
    sync_pair(q_of(400, 500000), 0, 900 * NS, 0);
    delay_pair(q_of(400, 600000), 0, 900 * NS);
    delay_pair(q_of(400, 700000), 0, 800 * NS);
    drain();
    check(sts_mpd == 32'((1700 * 65536) / 2 - 0), $sformatf("k = 0 takes the sample %0d", sts_mpd));
    cfg_dly_filt = 4'd8;
    commit();
    sync_pair(q_of(400, 800000), 0, 900 * NS, 0);
    delay_pair(q_of(400, 900000), 0, 900 * NS);
    for (int i = 0; i < 6; i++) delay_pair(q_of(401, 100000 * i), 0, (900 + 50 * i) * NS);
    drain();
    expect_counts("filter recursion", 0, 0, 0, 0, 0, 0, 0, 0);
  endtask

  task automatic case_outliers();
    start_case("outlier gates, seeding and re-seeding");
    cfg_dly_filt = 4'd2;
    cfg_dly_gate = 32'(100 * 65536);
    cfg_ofs_gate = 32'(50 * 65536);
    cfg_reseed_cnt = 8'd3;
    cfg_asym[32*1+:32] = 0;
    commit();
    sync_pair(q_of(500, 0), 10 * NS, 1000 * NS);
    delay_pair(q_of(500, 100000), 10 * NS, 1000 * NS);
    // Seed offset, then one within the gate
    sync_pair(q_of(500, 200000), 10 * NS, 1000 * NS);
    sync_pair(q_of(500, 300000), 60 * NS, 1000 * NS);
    // Exactly at the gate passes, one above is rejected
    sync_pair(q_of(500, 400000), 110 * NS, 1000 * NS);
    sync_pair(q_of(500, 500000), 160 * NS + 1, 1000 * NS);
    // Three rejections in a row re-seed
    sync_pair(q_of(500, 600000), 400 * NS, 1000 * NS);
    sync_pair(q_of(500, 700000), 400 * NS, 1000 * NS);
    drain();
    check(last_ofs() == 110 * NS, $sformatf("last accepted offset %0d", last_ofs()));
    sync_pair(q_of(500, 900000), -800 * NS, 1000 * NS);
    drain();
    check(last_ofs() == -800 * NS, "re-seeded offset accepted");
    expect_counts("offset gate", 0, 0, 0, 0, 0, 3, 1, 4);
    mark();
    // Delay gate with ms = 200 ns, so a pair with delay D gives mpd = (1000 ns + D) / 2
    sync_pair(q_of(501, 0), -800 * NS, 1000 * NS);
    delay_pair(q_of(501, 100000), -800 * NS, 1200 * NS);
    drain();
    check(sts_mpd == 32'(1025 * 65536), $sformatf("filtered delay %0d", sts_mpd));
    delay_pair(q_of(501, 200000), -800 * NS, 1600 * NS);
    delay_pair(q_of(501, 300000), -800 * NS, 1600 * NS);
    delay_pair(q_of(501, 400000), -800 * NS, 1600 * NS);
    delay_pair(q_of(501, 500000), -800 * NS, 1600 * NS);
    drain();
    check(sts_mpd == 32'(1300 * 65536), $sformatf("re-seeded delay %0d", sts_mpd));
    // The servo pulse re-seeds both gates
    reseed = 1'b1;
    wait_cycles(1);
    delay_pair(q_of(502, 0), -800 * NS, 5000 * NS);
    sync_pair(q_of(502, 100000), 3000 * NS, 1000 * NS, 0);
    drain();
    check(sts_mpd == 32'(3000 * 65536), $sformatf("delay seed after reseed %0d", sts_mpd));
    expect_counts("delay gate and reseed", 0, 0, 0, 0, 3, 0, 1, 2);
    cfg_dly_gate = 0;
    cfg_ofs_gate = 0;
    commit();
  endtask

  task automatic case_other_ports();
    start_case("records of other ports are ignored");
    for (int p = 0; p < P; p++) begin
      if (p == ref_port()) continue;
      put_rx(p, rec_rx(`MTO_MSG_SYNC, seq_sync + 16'd5, wts(q_of(600, 0)), ts94(q_of(600, 100)), 0
             ));
      put_tx(p, rec_tx(seq_dreq + 16'd1, ts94(q_of(600, 0))));
    end
    wait_cycles(6);
    for (int p = 0; p < P; p++) begin
      if (p == ref_port()) continue;
      put_rx(p, rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq + 16'd1, wts(q_of(600, 100)), 94'd0, 0));
    end
    drain();
    expect_counts("other ports", 0, 0, 0, 0, 0, 0, 0, 0);
  endtask

  task automatic case_same_cycle();
    start_case("RX and TX in the same cycle");
    sync_pair(q_of(700, 0), 0, 1000 * NS, 0);
    seq_dreq = seq_dreq + 16'd1;
    put_tx(ref_port(), rec_tx(seq_dreq, ts94(q_of(700, 100000))));
    wait_cycles(7);
    // Delay_Resp matches the Delay_Req held before the one arriving with it
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, wts(q_of(700, 101000)), 94'd0, 0));
    put_tx(ref_port(), rec_tx(seq_dreq + 16'd1, ts94(q_of(700, 200000))));
    wait_cycles(7);
    seq_dreq = seq_dreq + 16'd1;
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, wts(q_of(700, 201000)), 94'd0, 0));
    put_tx(ref_port(), rec_tx(seq_dreq + 16'd1, ts94(q_of(700, 300000))));
    wait_cycles(7);
    // A Delay_Resp cannot match the Delay_Req of its own cycle
    seq_dreq = seq_dreq + 16'd2;
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, wts(q_of(700, 401000)), 94'd0, 0));
    put_tx(ref_port(), rec_tx(seq_dreq, ts94(q_of(700, 400000))));
    wait_cycles(7);
    // Follow_Up one cycle after its Sync
    sync_pair(q_of(700, 500000), 0, 1000 * NS, 1, 0, 0, 1);
    drain();
    expect_counts("same cycle", 0, 0, 1, 0, 0, 0, 0, 1);
  endtask

  task automatic case_generation();
    start_case("generation and reference changes");
    // Sync pair in flight when the generation changes
    sync_pair(q_of(800, 0), 0, 1000 * NS, 0, 0, 0, 5);
    commit();
    drain();
    // Held Sync is gone, so its Follow_Up is stale
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, seq_sync, 80'd0, ts94(q_of(800, 100000)), 0, 1));
    wait_cycles(6);
    commit();
    put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq_sync, wts(q_of(800, 99000)), 94'd0, 0));
    wait_cycles(6);
    // No gap for the first Sync after a change
    seq_sync = seq_sync + 16'd9;
    sync_pair(q_of(800, 200000), 0, 1000 * NS, 0);
    delay_pair(q_of(800, 300000), 0, 1000 * NS);
    sync_pair(q_of(800, 400000), 0, 1000 * NS, 0);
    drain();
    // Move the reference to port 2
    cfg_ref_port = 3'd2;
    commit();
    sync_pair(q_of(800, 500000), 0, 1000 * NS, 0);
    delay_pair(q_of(800, 600000), 0, 1000 * NS);
    sync_pair(q_of(800, 700000), 20 * NS, 1000 * NS, 0);
    drain();
    check(last_ofs() == 20 * NS - 999999, $sformatf("offset on port 2 %0d", last_ofs()));
    // Port 1 is ignored now
    put_rx(1, rec_rx(
           `MTO_MSG_SYNC, seq_sync + 16'd1, wts(q_of(800, 800000)), ts94(q_of(800, 801000)), 0));
    drain();
    cfg_ref_port = 3'd1;
    commit();
    expect_counts("changes", 0, 1, 0, 0, 0, 0, 0, 2);
  endtask

  // Move the generation change across every stage a Sync pair can be in
  task automatic case_change_sweep();
    logic [31:0] mpd_before;
    start_case("generation change at each pipeline stage");
    for (int d = 1; d <= 10; d++) begin
      seq_sync = seq_sync + 16'd1;
      put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, seq_sync, wts(q_of(900 + d, 0)),
                                ts94(q_of(900 + d, 0) + 1500 * NS), 0));
      wait_cycles(d);
      commit();
      drain();
      // A Sync pair cut off by the change leaves no ms for the delay pair
      mpd_before = sts_mpd;
      delay_pair(q_of(900 + d, 100000), 0, 1000 * NS);
      drain();
      check(sts_mpd == mpd_before, $sformatf(
            "change %0d cycles after the Sync leaves no delay sample", d));
    end
  endtask

  // Run random traffic against the model

  task automatic case_random(input int count);
    i128_t t, offset, delay;
    int    pick;
    logic [RXR_W-1:0] r;
    start_case($sformatf("random traffic, %0d exchanges", count));
    t      = q_of(1000, 0);
    offset = 300 * NS;
    delay  = 2000 * NS;
    for (int i = 0; i < count; i++) begin
      pick   = $urandom_range(0, 99);
      t      = t + i128_t'($urandom_range(1, 50000000)) * NS;
      offset = offset + i128_t'($signed($urandom_range(0, 2000))) - 1000;
      if (pick < 30) begin
        sync_pair(t, offset + i128_t'($urandom_range(0, 4000)), delay, $urandom_range(0, 1),
                  64'($urandom_range(0, 100000)), 64'($signed($urandom_range(0, 2000)) - 1000),
                  $urandom_range(4, 12));
      end else if (pick < 55) begin
        delay_pair(t, offset, delay + i128_t'($urandom_range(0, 4000)) * NS / 64,
                   64'($urandom_range(0, 50000)), $urandom_range(4, 12));
      end else if (pick < 62) begin
        // Spike for the gates
        sync_pair(t, offset + i128_t'($urandom_range(0, 1)) * 5000 * NS, delay, 1, 0, 0,
                  $urandom_range(4, 12));
      end else if (pick < 67) begin
        delay_pair(t, offset, delay + 3000 * NS, 0, $urandom_range(4, 12));
      end else if (pick < 72) begin
        // Corrupted or stray record
        r = rec_rx(4'($urandom_range(0, 9)), 16'($urandom), wts(t), ts94(t + offset),
                   64'($urandom));
        if ($urandom_range(0, 1)) r[`MTO_PR_DOMAIN] = 8'($urandom);
        if ($urandom_range(0, 3) == 0) r[`MTO_RXR_GEN] = 8'($urandom);
        put_rx(ref_port(), r);
        if ($urandom_range(0, 1)) put_tx(ref_port(), rec_tx(16'($urandom), ts94(t)));
        wait_cycles($urandom_range(4, 12));
      end else if (pick < 77) begin
        put_rx(int'($urandom_range(0, P - 1)), rec_rx(
               `MTO_MSG_SYNC, seq_sync + 16'd1, wts(t), ts94(t + delay), 0));
        put_tx(int'($urandom_range(0, P - 1)), rec_tx(seq_dreq + 16'd1, ts94(t)));
        wait_cycles($urandom_range(4, 12));
      end else if (pick < 80) begin
        seq_sync = seq_sync + 16'($urandom_range(1, 3));
      end else if (pick < 83) begin
        reseed = 1'b1;
        wait_cycles($urandom_range(1, 20));
      end else if (pick < 85) begin
        // Offsets of whole seconds, big or not
        sync_pair(t, (i128_t'($urandom_range(0, 18)) - 9) * Q_PER_SEC + i128_t'($urandom_range(
                  0, 999999999)) * NS, delay, $urandom_range(0, 1), 0, 0, 6);
      end else if (pick < 88) begin
        cfg_dly_filt = 4'($urandom_range(0, 8));
        cfg_dly_gate = ($urandom_range(0, 2) == 0) ? 32'd0 : 32'($urandom_range(1, 4000)) * 65536;
        cfg_ofs_gate = ($urandom_range(0, 2) == 0) ? 32'd0 : 32'($urandom_range(1, 4000)) * 65536;
        cfg_reseed_cnt = 8'($urandom_range(0, 5));
        cfg_asym[32*ref_port()+:32] = 32'($signed($urandom_range(0, 200000)) - 100000);
        if ($urandom_range(0, 3) == 0) cfg_ref_port = 3'($urandom_range(0, P - 1));
        commit();
        wait_cycles($urandom_range(0, 1) ? 1 : 30);
      end else begin
        wait_cycles($urandom_range(1, 40));
      end
      if (i % 2500 == 2499)
        $display(
            "tb_exch:   %0d exchanges, %0d offsets, %0d failed", i + 1, obs_ofs.size(), failed
        );
    end
    drain();
    check(obs_ofs.size() - base_ofs > count / 20, $sformatf(
          "random traffic gave %0d offsets", obs_ofs.size() - base_ofs));
    check(delta(4) > 0 && delta(5) > 0 && delta(6) > 0,
          "random traffic exercised both gates and re-seeding");
  endtask

  initial begin
    void'($urandom(32'd20261220));
    $display("tb_exch: start");
    wait_cycles(5);
    rst = 1'b0;
    cfg_gen = 8'd1;
    wait_cycles(3);
    case_two_step();
    case_one_step();
    case_stale_fup();
    case_stale_dresp();
    case_gaps();
    case_filters();
    case_asym();
    case_second_boundary();
    case_big();
    case_wide_ns();
    case_filter_recursion();
    case_outliers();
    case_other_ports();
    case_same_cycle();
    case_generation();
    case_change_sweep();
    case_random(20000);
    drain();
    check(model_checks > 1000, $sformatf("model compared %0d active cycles", model_checks));
    $display("tb_exch: model compared %0d active cycles", model_checks);
    $display("tb_exch: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_exch: %0d failures", failed);
    $finish;
  end

endmodule
