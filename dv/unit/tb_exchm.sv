// Exchange unit testbench

`include "mto_defs.vh"

module tb_exchm;
  import mto_model_pkg::*;

  localparam int P = 4;
  localparam longint MAX_CYCLES = 4_000_000;

  logic clk = 0;
  logic rst = 1;

  // Active configuration
  logic [2:0] cfg_ref_port;
  logic [7:0] cfg_domain;
  logic [79:0] cfg_master_id;
  logic [63:0] cfg_own_clock_id;
  logic [32*P-1:0] cfg_asym;
  logic [31:0] cfg_dly_gate;
  logic [31:0] cfg_ofs_gate;
  logic [7:0] cfg_reseed_cnt;
  logic [3:0] cfg_dly_filt;
  logic [7:0] cfg_gen;
  logic reseed;

  // Record streams
  logic [P-1:0] s_rx_valid;
  logic [`MTO_RXR_W*P-1:0] s_rx_rec;
  logic [P-1:0] s_tx_valid;
  logic [`MTO_TXR_W*P-1:0] s_tx_rec;

  // Results
  wire ofs_valid;
  wire [63:0] ofs;
  wire [63:0] sts_ofs;
  wire [31:0] sts_mpd;
  wire sts_ofs_big;
  wire [31:0] sts_big_sec;
  wire [31:0] sts_big_ns;
  wire [7:0] cnt_inc;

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

  always #1 clk = ~clk;

  // Testbench state
  exch_model model;
  int passed = 0;
  int failed = 0;
  int mismatches = 0;
  longint cyc = 0;
  bit compare_on = 0;

  // Results seen at the DUT
  typedef struct {
    longint cycle;
    logic signed [63:0] value;
  } ofs_seen_t;
  ofs_seen_t dut_ofs[$];
  longint dut_cnt[8];
  longint dut_cnt_cycle[8][$];

  // Message of one record
  typedef struct {
    logic [3:0]  mt;
    logic [7:0]  dom;
    logic [15:0] flags;
    logic [63:0] corr;
    logic [79:0] src;
    logic [15:0] seq;
    logic [79:0] body;
    logic [79:0] req;
    ts_t         ts;
    logic [7:0]  gen;
    logic [7:0]  cgen;
    logic        coarse;
  } msg_t;

  localparam logic [79:0] MASTER = 80'h0011_22FF_FE33_4455_0001;
  localparam logic [63:0] OWN = 64'h00AA_BBFF_FECC_DDEE;
  localparam logic [7:0] DOMAIN = 8'd24;

  function automatic logic [`MTO_RXR_W-1:0] rx_pack(msg_t m);
    logic [`MTO_RXR_W-1:0] r;
    r = '0;
    r[`MTO_PR_MSG_TYPE] = m.mt;
    r[`MTO_PR_DOMAIN] = m.dom;
    r[`MTO_PR_FLAGS] = m.flags;
    r[`MTO_PR_CORR] = m.corr;
    r[`MTO_PR_SRC_ID] = m.src;
    r[`MTO_PR_SEQ_ID] = m.seq;
    r[`MTO_PR_BODY_TS] = m.body;
    r[`MTO_PR_REQ_ID] = m.req;
    r[`MTO_PR_ENCAP] = `MTO_ENC_ETH;
    r[`MTO_RXR_TS] = m.ts;
    r[`MTO_RXR_GEN] = m.gen;
    r[`MTO_RXR_CFG_GEN] = m.cgen;
    r[`MTO_RXR_COARSE] = m.coarse;
    r[`MTO_RXR_EVENT] = (m.mt < 4);
    return r;
  endfunction

  function automatic logic [`MTO_TXR_W-1:0] tx_pack(msg_t m);
    logic [`MTO_TXR_W-1:0] r;
    r = '0;
    r[`MTO_TXR_MSG_TYPE] = m.mt;
    r[`MTO_TXR_DOMAIN] = m.dom;
    r[`MTO_TXR_SEQ_ID] = m.seq;
    r[`MTO_TXR_TS] = m.ts;
    r[`MTO_TXR_GEN] = m.gen;
    r[`MTO_TXR_CFG_GEN] = m.cgen;
    return r;
  endfunction

  // Message with every field matching the active configuration
  function automatic msg_t good_msg(logic [3:0] mt, logic [15:0] seq);
    msg_t m;
    m = '{default: 0};
    m.mt = mt;
    m.dom = cfg_domain;
    m.src = cfg_master_id;
    m.seq = seq;
    m.req = {cfg_own_clock_id, 16'(cfg_ref_port + 1)};
    m.gen = cfg_gen;
    m.cgen = cfg_gen;
    m.coarse = $urandom_range(0, 1);
    return m;
  endfunction

  function automatic logic [79:0] wire_ts(ts_t t);
    return {t[`MTO_TS_SEC], 32'(t[`MTO_TS_NS])};
  endfunction

  function automatic ts_t ns_ts(longint sec, longint ns);
    return ts_make(48'(sec), 30'(ns), 16'd0);
  endfunction

  // Inputs of one cycle
  logic [P-1:0] nx_rx_valid;
  logic [`MTO_RXR_W-1:0] nx_rx_rec[P];
  logic [P-1:0] nx_tx_valid;
  logic [`MTO_TXR_W-1:0] nx_tx_rec[P];
  logic nx_reseed;

  task automatic put_rx(int port, msg_t m);
    if (nx_rx_valid[port]) $fatal(1, "tb_exchm: two RX records on port %0d in one cycle", port);
    nx_rx_valid[port] = 1;
    nx_rx_rec[port]   = rx_pack(m);
  endtask

  task automatic put_tx(int port, msg_t m);
    if (nx_tx_valid[port]) $fatal(1, "tb_exchm: two TX records on port %0d in one cycle", port);
    nx_tx_valid[port] = 1;
    nx_tx_rec[port]   = tx_pack(m);
  endtask

  function automatic exch_cfg_t model_cfg();
    exch_cfg_t c;
    c.ref_port = int'(cfg_ref_port);
    c.domain = cfg_domain;
    c.master_id = cfg_master_id;
    c.own_clock_id = cfg_own_clock_id;
    c.asym = (cfg_ref_port < P) ? cfg_asym[32*cfg_ref_port+:32] : 32'd0;
    c.dly_gate = cfg_dly_gate;
    c.ofs_gate = cfg_ofs_gate;
    c.reseed_cnt = cfg_reseed_cnt;
    c.dly_filt = cfg_dly_filt;
    c.gen = cfg_gen;
    return c;
  endfunction

  // Compare the DUT outputs of this cycle with the model
  task automatic compare();
    exch_out_t e;
    string diff;
    e = model.out;
    diff = "";
    if (ofs_valid !== e.ofs_valid)
      diff = {diff, $sformatf(" ofs_valid %0b/%0b", ofs_valid, e.ofs_valid)};
    else if (e.ofs_valid && ofs !== e.ofs)
      diff = {diff, $sformatf(" ofs %0d/%0d", $signed(ofs), e.ofs)};
    if (sts_ofs !== e.sts_ofs)
      diff = {diff, $sformatf(" sts_ofs %0d/%0d", $signed(sts_ofs), e.sts_ofs)};
    if (sts_mpd !== e.sts_mpd) diff = {diff, $sformatf(" sts_mpd %0d/%0d", sts_mpd, e.sts_mpd)};
    if (sts_ofs_big !== e.sts_ofs_big)
      diff = {diff, $sformatf(" sts_ofs_big %0b/%0b", sts_ofs_big, e.sts_ofs_big)};
    if (sts_big_sec !== e.sts_big_sec)
      diff = {
        diff, $sformatf(" sts_big_sec %0d/%0d", $signed(sts_big_sec), $signed(e.sts_big_sec))
      };
    if (sts_big_ns !== e.sts_big_ns)
      diff = {diff, $sformatf(" sts_big_ns %h/%h", sts_big_ns, e.sts_big_ns)};
    if (cnt_inc !== e.cnt_inc) diff = {diff, $sformatf(" cnt_inc %b/%b", cnt_inc, e.cnt_inc)};
    if (diff != "") begin
      mismatches++;
      if (mismatches <= 20) $display("tb_exchm: cycle %0d mismatch (seen/expected):%s", cyc, diff);
    end
  endtask

  // Advance one cycle with the inputs set so far
  task automatic step();
    exch_cfg_t c;
    for (int p = 0; p < P; p++) begin
      s_rx_rec[`MTO_RXR_W*p+:`MTO_RXR_W] = nx_rx_rec[p];
      s_tx_rec[`MTO_TXR_W*p+:`MTO_TXR_W] = nx_tx_rec[p];
    end
    s_rx_valid = nx_rx_valid;
    s_tx_valid = nx_tx_valid;
    reseed = nx_reseed;
    if (compare_on) compare();
    if (ofs_valid) dut_ofs.push_back('{cyc, $signed(ofs)});
    for (int k = 0; k < 8; k++)
      if (cnt_inc[k]) begin
        dut_cnt[k]++;
        dut_cnt_cycle[k].push_back(cyc);
      end
    if (rst) model.reset();
    else begin
      logic [7:0] rv, tv;
      logic [`MTO_RXR_W-1:0] rr[8];
      logic [`MTO_TXR_W-1:0] tr[8];
      rv = 8'(nx_rx_valid);
      tv = 8'(nx_tx_valid);
      for (int p = 0; p < 8; p++) begin
        rr[p] = (p < P) ? nx_rx_rec[p] : '0;
        tr[p] = (p < P) ? nx_tx_rec[p] : '0;
      end
      c = model_cfg();
      model.tick(c, nx_reseed, rv, rr, tv, tr);
    end
    compare_on = 1;
    @(negedge clk);
    cyc++;
    if (cyc > MAX_CYCLES) $fatal(1, "tb_exchm: watchdog at cycle %0d", cyc);
    nx_rx_valid = '0;
    nx_tx_valid = '0;
    nx_reseed   = 0;
    for (int p = 0; p < P; p++) begin
      nx_rx_rec[p] = $urandom();
      nx_tx_rec[p] = $urandom();
    end
  endtask

  task automatic idle(int n);
    repeat (n) step();
  endtask

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("tb_exchm: FAIL %s", what);
    end
  endtask

  // Close a test: every cycle must have matched the model
  task automatic end_test(string name);
    idle(24);
    check(mismatches == 0, $sformatf("%s: %0d cycles differ from the model", name, mismatches));
    if (mismatches == 0) $display("tb_exchm: %s matches the model", name);
    mismatches = 0;
  endtask

  task automatic base_config();
    cfg_ref_port = 3'd1;
    cfg_domain = DOMAIN;
    cfg_master_id = MASTER;
    cfg_own_clock_id = OWN;
    cfg_asym = '0;
    cfg_dly_gate = 0;
    cfg_ofs_gate = 0;
    cfg_reseed_cnt = 4;
    cfg_dly_filt = 0;
  endtask

  task automatic do_reset();
    rst = 1;
    idle(4);
    rst = 0;
    dut_ofs.delete();
    foreach (dut_cnt[k]) begin
      dut_cnt[k] = 0;
      dut_cnt_cycle[k].delete();
    end
  endtask

  // Hand-computed results
  localparam longint U = 65536;

  // Present one-step Sync with t2 = t1 + d (ns)
  task automatic sync1(logic [15:0] seq, ts_t t1, longint d_ns, longint corr = 0);
    msg_t m;
    m = good_msg(`MTO_MSG_SYNC, seq);
    m.body = wire_ts(t1);
    m.corr = corr;
    m.ts = ts_add(t1, wide_t'(d_ns) * U);
    put_rx(cfg_ref_port, m);
  endtask

  task automatic dreq(logic [15:0] seq, ts_t t3);
    msg_t m;
    m = good_msg(`MTO_MSG_DELAY_REQ, seq);
    m.ts = t3;
    put_tx(cfg_ref_port, m);
  endtask

  task automatic dresp(logic [15:0] seq, ts_t t4, longint corr = 0);
    msg_t m;
    m = good_msg(`MTO_MSG_DELAY_RESP, seq);
    m.body = wire_ts(t4);
    m.corr = corr;
    put_rx(cfg_ref_port, m);
  endtask

  // Check the DUT gave exactly these offsets at these cycles since index from
  task automatic expect_ofs(int from, longint cycles[$], longint values[$], string name);
    bit ok;
    ok = (dut_ofs.size() - from == cycles.size());
    for (int i = 0; ok && i < cycles.size(); i++)
      ok = (dut_ofs[from+i].cycle == cycles[i] && dut_ofs[from+i].value == values[i]);
    check(ok, $sformatf("%s: offsets %0d expected %0d", name, dut_ofs.size() - from, cycles.size()
          ));
    if (!ok)
      foreach (dut_ofs[i])
        if (i >= from)
          $display("tb_exchm:   seen ofs %0d at cycle %0d", dut_ofs[i].value, dut_ofs[i].cycle);
  endtask

  task automatic expect_count(int k, longint cycles[$], string name);
    bit ok;
    ok = (dut_cnt_cycle[k].size() == cycles.size());
    for (int i = 0; ok && i < cycles.size(); i++) ok = (dut_cnt_cycle[k][i] == cycles[i]);
    check(ok, $sformatf("%s: XCNT[%0d] pulses %p expected %p", name, k, dut_cnt_cycle[k], cycles));
  endtask

  // Hand-computed cases for the model's arithmetic and parser
  task automatic chk(string what, wide_t seen, wide_t expected);
    check(seen == expected, $sformatf("model %s: %0d expected %0d", what, seen, expected));
  endtask

  task automatic t_model_arith();
    ts_t a, b;
    parse_t r;
    byte_q_t m, f, s;
    string t;
    $display("tb_exchm: test model arithmetic and parser on hand-computed cases");

    // Check the fixed-point helpers
    chk("rsh 5 1", rsh(5, 1), 3);
    chk("rsh -5 1", rsh(-5, 1), -2);
    chk("rsh -6 2", rsh(-6, 2), -1);
    chk("gain 3 >> 1 of 5", gain(mk_gain(3, 1), 5), 8);
    chk("gain 3 << 2 of -5", gain(mk_gain(3, -2), -5), -60);
    chk("gain saturates", gain(mk_gain(65535, -32), -(wide_t'(1) <<< 62)), -(wide_t'(1) <<< 63));
    chk("clamp", clamp(-10, 4), -4);

    // Check carry, borrow and the timestamp conventions
    b = ts_add(ts_make(10, 999_999_999, 65535), 1);
    chk("carry", ts_sec(b) * 1_000_000_000 + ts_ns(b) + ts_frac(b), 64'd11_000_000_000);
    b = ts_add(ts_make(5, 0, 0), -1);
    chk("borrow sec", ts_sec(b), 4);
    chk("borrow ns", ts_ns(b), 999_999_999);
    chk("borrow frac", ts_frac(b), 65535);
    chk("diff", ts_diff(ts_make(7, 1, 0), ts_make(5, 999_999_999, 1)), 64'd1_000_000_002 * U - 1);
    chk("lane 4", lane_offset(4), 83886);
    b = rx_timestamp(ts_make(1, 100, 0), 4, 32'd10 * U);
    chk("rx ts", ts_ns(b) * U + ts_frac(b), 91 * U + 83886 - U);
    b = tx_timestamp(ts_make(1, 999_999_999, 0), 0, 32'd1 * U);
    chk("tx ts carry", ts_sec(b) * 1_000_000_000 + ts_ns(b), 2_000_000_000);
    chk("half cycle", phase_to_units(32'h8000_0000), 83886);
    chk("residue on grid", tod_residue('{sec: 0, ns: 30'd64, frac: 0}), 0);
    chk("residue half", tod_residue('{sec: 0, ns: 30'd32, frac: 0}), 32'sh8000_0000);
    a = real_to_ts(1234.5);
    chk("real to ts", ts_ns(a), 500_000_000);
    chk("ts diff real", longint'(ts_diff_real(ts_make(3, 0, 0), ts_make(1, 500_000_000, 0)
        ) * 1.0e9), 1_500_000_000);

    // Check the FCS against the standard check value
    t = "123456789";
    for (int i = 0; i < t.len(); i++) s.push_back(t[i]);
    chk("crc check value", crc32(s, 0, 9), 32'hCBF4_3926);

    // Parse the encapsulations
    m = ptp_message(
        `MTO_MSG_SYNC,
        8'd24,
        16'h0200,
        64'h1234,
        80'hAABB_CCDD_EEFF_0011_0001,
        16'd77,
        {
          48'd5, 32'd123
        },
        80'd0
    );
    r = parse_frame(eth_frame(m, 2), 0, 0);
    chk("eth status", r.status, `MTO_PST_OK);
    chk("eth hdr_off", r.hdr_off, 22);
    chk("eth seq", r.msg[`MTO_PR_SEQ_ID], 77);
    chk("eth src", r.msg[`MTO_PR_SRC_ID] == 80'hAABB_CCDD_EEFF_0011_0001, 1);
    chk("eth body ns", r.msg[`MTO_PR_BODY_NS], 123);
    chk("eth two-step", r.msg[12+`MTO_FLAG_TWO_STEP], 1);
    f = eth_frame(m, 0);
    f[30] ^= 8'h01;
    chk("bad fcs", parse_frame(f, 0, 0).status, `MTO_PST_BAD_FCS);
    f = ipv4_frame(m, 5, 319);
    chk("ipv4 hdr_off", parse_frame(f, 4, 0).hdr_off, 42);
    chk("abort", parse_frame(f, 4, 1).status, `MTO_PST_ABORT);
    f = ipv4_frame(m, 15, 320);
    chk("ipv4 options", parse_frame(f, 0, 0).hdr_off, 82);
    f = ipv4_frame(m, 5, 321);
    chk("other port", parse_frame(f, 0, 0).status, `MTO_PST_NOT_PTP);
    f = ipv6_frame(m, 319);
    r = parse_frame(f, 0, 0);
    chk("ipv6 status", r.status, `MTO_PST_OK);
    chk("ipv6 hdr_off", r.hdr_off, 62);
    m = m[0:40];
    chk("malformed", parse_frame(ipv6_frame(m, 319), 0, 0).status, `MTO_PST_MALFORMED);
    f = eth_frame(m, 0);
    f = f[0:55];
    append_fcs(f);
    chk("runt", parse_frame(f, 0, 0).status, `MTO_PST_RUNT);
    m[1] = 8'h01;
    chk("version 1", parse_frame(eth_frame(m, 0), 0, 0).status, `MTO_PST_NOT_PTP);
    end_test("model arithmetic");
  endtask

  // Offset and delay of the directed tests, in ns
  localparam longint MS_NS = 1250;
  localparam longint SM_NS = 750;
  localparam longint OFS_U = 250 * U;
  localparam longint MPD_U = 1000 * U;

  task automatic t_basic();
    longint n1, n2, n3;
    int from;
    $display("tb_exchm: test basic one-step exchange");
    do_reset();
    from = dut_ofs.size();
    sync1(1, ns_ts(100, 0), MS_NS);
    n1 = cyc;
    idle(10);
    dreq(7, ns_ts(100, 500_000));
    idle(10);
    dresp(7, ns_ts(100, 500_000 + SM_NS));
    n2 = cyc;
    idle(20);
    sync1(2, ns_ts(100, 1_000_000), MS_NS);
    n3 = cyc;
    idle(30);
    expect_ofs(from, '{n3 + 15}, '{OFS_U}, "basic offset");
    expect_count(XC_OFFSETS, '{n3 + 15}, "basic OFFSETS");
    check(sts_mpd == 32'(MPD_U), $sformatf("basic sts_mpd %0d expected %0d", sts_mpd, MPD_U));
    check($signed(sts_ofs) == OFS_U, "basic sts_ofs");
    end_test("basic");
  endtask

  task automatic t_two_step();
    longint n;
    int from;
    msg_t m;
    ts_t t1;
    $display("tb_exchm: test two-step Sync across a second boundary with asymmetry");
    from = dut_ofs.size();
    cfg_asym[32*1+:32] = 32'd100;
    t1 = ns_ts(200, 999_999_500);
    m = good_msg(`MTO_MSG_SYNC, 3);
    m.flags = 16'h0200;
    m.corr = 10 * U;
    m.ts = ts_add(t1, wide_t'(MS_NS + 15) * U);
    put_rx(cfg_ref_port, m);
    idle(6);
    m = good_msg(`MTO_MSG_FOLLOW_UP, 3);
    m.body = wire_ts(t1);
    m.corr = 5 * U;
    put_rx(cfg_ref_port, m);
    n = cyc;
    idle(30);
    expect_ofs(from, '{n + 15}, '{OFS_U - 100}, "two-step offset");
    end_test("two-step");
  endtask

  task automatic t_big();
    longint n1, n2, n3;
    int   from;
    msg_t m;
    $display("tb_exchm: test offsets beyond two seconds");
    from = dut_ofs.size();
    m = good_msg(`MTO_MSG_SYNC, 4);
    m.body = wire_ts(ns_ts(300, 0));
    m.ts = ns_ts(303, 5);
    put_rx(cfg_ref_port, m);
    n1 = cyc;
    idle(8);
    check(sts_ofs_big == 0, "big flag early");
    idle(1);
    check(sts_ofs_big == 1 && sts_big_sec == 3 && sts_big_ns == 5, $sformatf(
          "big +3 s: %0b %0d %0d", sts_ofs_big, sts_big_sec, sts_big_ns));
    dreq(8, ns_ts(300, 100));
    idle(10);
    dresp(8, ns_ts(300, 900));
    idle(30);
    check(sts_mpd == 32'(MPD_U), "big pair keeps mpd_f");
    m = good_msg(`MTO_MSG_SYNC, 5);
    m.body = wire_ts(ns_ts(310, 10));
    m.ts = ns_ts(307, 0);
    put_rx(cfg_ref_port, m);
    idle(20);
    check(sts_ofs_big == 1 && sts_big_sec == 32'hFFFF_FFFD && sts_big_ns == 32'hFFFF_FFF6,
          $sformatf("big -3 s: %0b %h %h", sts_ofs_big, sts_big_sec, sts_big_ns));
    sync1(6, ns_ts(320, 0), MS_NS);
    n3 = cyc;
    idle(30);
    check(sts_ofs_big == 0, "normal pair clears big");
    expect_ofs(from, '{n3 + 15}, '{OFS_U - 100}, "offset after big");
    cfg_asym = '0;
    end_test("big");
  endtask

  task automatic t_counters();
    longint n_gap, n_fup, n_dresp, n_same, n_filt;
    msg_t m;
    $display("tb_exchm: test gap, stale and filtered counts");
    do_reset();
    sync1(10, ns_ts(400, 0), MS_NS);
    idle(10);
    sync1(12, ns_ts(400, 1000), MS_NS);
    n_gap = cyc;
    idle(10);
    m = good_msg(`MTO_MSG_FOLLOW_UP, 99);
    put_rx(cfg_ref_port, m);
    n_fup = cyc;
    idle(10);
    dresp(55, ns_ts(400, 5000));
    n_dresp = cyc;
    idle(10);
    dreq(60, ns_ts(400, 6000));
    idle(10);
    dresp(61, ns_ts(400, 7000));
    dreq(61, ns_ts(400, 6500));
    n_same = cyc;
    idle(10);
    m = good_msg(`MTO_MSG_SYNC, 13);
    m.dom = DOMAIN + 1;
    put_rx(cfg_ref_port, m);
    m = good_msg(`MTO_MSG_DELAY_REQ, 13);
    m.gen = cfg_gen - 1;
    put_tx(cfg_ref_port, m);
    m = good_msg(`MTO_MSG_SYNC, 13);
    put_rx(0, m);
    n_filt = cyc;
    idle(1);
    m = good_msg(4'hB, 13);
    put_rx(cfg_ref_port, m);
    idle(1);
    m = good_msg(`MTO_MSG_DELAY_RESP, 13);
    m.req[0] = ~m.req[0];
    put_rx(cfg_ref_port, m);
    idle(1);
    m = good_msg(`MTO_MSG_FOLLOW_UP, 13);
    m.src[40] = ~m.src[40];
    put_rx(cfg_ref_port, m);
    idle(1);
    m = good_msg(`MTO_MSG_SYNC, 13);
    m.cgen = cfg_gen + 1;
    put_rx(cfg_ref_port, m);
    idle(30);
    expect_count(XC_GAP, '{n_gap + 3}, "gap");
    expect_count(XC_STALE_FUP, '{n_fup + 3}, "stale Follow_Up");
    expect_count(XC_STALE_DRESP, '{n_dresp + 3, n_same + 3}, "stale Delay_Resp");
    expect_count(XC_FILTERED, '{n_filt + 2, n_filt + 3, n_filt + 4, n_filt + 5, n_filt + 6},
                 "filtered with backlog");
    end_test("counters");
  endtask

  // Delay pair with t4 - t3 = sm_ns ns + sm_u units
  task automatic delay_pair(logic [15:0] seq, longint sm_ns, longint sm_u, output longint n);
    ts_t t4, t3;
    t4 = ns_ts(500, 2_000_000 + 1000 * seq);
    t3 = ts_sub(t4, wide_t'(sm_ns) * U + sm_u);
    dreq(seq, t3);
    idle(5);
    dresp(seq, t4);
    n = cyc;
    idle(5);
  endtask

  task automatic t_delay_gate();
    longint n[6];
    $display("tb_exchm: test delay gate, re-seed and filter");
    do_reset();
    cfg_dly_gate   = 1000;
    cfg_reseed_cnt = 2;
    cfg_dly_filt   = 2;
    sync1(1, ns_ts(500, 0), MS_NS);
    idle(5);
    delay_pair(1, SM_NS, 0, n[0]);
    delay_pair(2, SM_NS + 2, 0, n[1]);
    delay_pair(3, SM_NS + 2, 0, n[2]);
    delay_pair(4, SM_NS + 2, 0, n[3]);
    idle(20);
    check(sts_mpd == 32'(MPD_U + U), $sformatf("re-seeded mpd_f %0d", sts_mpd));
    delay_pair(5, SM_NS + 2, 800, n[4]);
    idle(20);
    check(sts_mpd == 32'(MPD_U + U + 100), $sformatf("filtered mpd_f %0d", sts_mpd));
    expect_count(XC_DLY_OUTLIER, '{n[1] + 13, n[2] + 13}, "delay outliers");
    expect_count(XC_RESEED, '{n[2] + 13}, "delay re-seed");
    end_test("delay gate");
    cfg_dly_gate = 0;
    cfg_dly_filt = 0;
  endtask

  task automatic t_ofs_gate();
    longint n[4];
    int from;
    $display("tb_exchm: test offset gate and re-seed");
    do_reset();
    cfg_ofs_gate   = 5000;
    cfg_reseed_cnt = 1;
    sync1(1, ns_ts(600, 0), MS_NS);
    idle(5);
    delay_pair(1, SM_NS, 0, n[0]);
    from = dut_ofs.size();
    sync1(2, ns_ts(600, 1000), MS_NS);
    n[0] = cyc;
    idle(10);
    sync1(3, ns_ts(600, 2000), MS_NS, -10000);
    n[1] = cyc;
    idle(10);
    sync1(4, ns_ts(600, 3000), MS_NS, -10000);
    n[2] = cyc;
    idle(10);
    sync1(5, ns_ts(600, 4000), MS_NS, -13000);
    n[3] = cyc;
    idle(30);
    expect_ofs(from, '{n[0] + 15, n[2] + 15, n[3] + 15}, '{OFS_U, OFS_U + 10000, OFS_U + 13000},
               "offset gate");
    expect_count(XC_OFS_OUTLIER, '{n[1] + 15}, "offset outlier");
    expect_count(XC_RESEED, '{n[1] + 15}, "offset re-seed");
    end_test("offset gate");
    cfg_ofs_gate   = 0;
    cfg_reseed_cnt = 4;
  endtask

  task automatic t_gen_change();
    longint n;
    int from;
    $display("tb_exchm: test generation change drops work in flight");
    do_reset();
    sync1(1, ns_ts(700, 0), MS_NS);
    idle(5);
    delay_pair(1, SM_NS, 0, n);
    idle(20);
    from = dut_ofs.size();
    sync1(2, ns_ts(700, 1000), MS_NS);
    idle(5);
    cfg_gen = cfg_gen + 1;
    idle(20);
    sync1(3, ns_ts(700, 2000), MS_NS);
    idle(30);
    expect_ofs(from, '{}, '{}, "no offset across a generation change");
    check(sts_mpd == 32'(MPD_U), "sts_mpd kept");
    delay_pair(4, SM_NS, 0, n);
    sync1(4, ns_ts(700, 3000), MS_NS);
    n = cyc;
    idle(30);
    expect_ofs(from, '{n + 15}, '{OFS_U}, "offset after new seed");
    end_test("generation change");
  endtask

  task automatic t_reseed_timing();
    longint n;
    $display("tb_exchm: test re-seed pulse timing");
    do_reset();
    cfg_dly_gate   = 1000;
    cfg_reseed_cnt = 8;
    sync1(1, ns_ts(800, 0), MS_NS);
    idle(5);
    delay_pair(1, SM_NS, 0, n);
    idle(20);
    dreq(2, ns_ts(800, 10_000));
    idle(5);
    dresp(2, ns_ts(800, 10_000 + SM_NS + 10));
    n = cyc;
    idle(11);
    nx_reseed = 1;
    idle(20);
    check(sts_mpd == 32'(MPD_U + 5 * U), $sformatf("re-seed at n + 11 seeds (%0d)", sts_mpd));
    expect_count(XC_DLY_OUTLIER, '{}, "no outlier with re-seed at n + 11");
    dreq(3, ns_ts(800, 20_000));
    idle(5);
    dresp(3, ns_ts(800, 20_000 + SM_NS - 10));
    n = cyc;
    idle(12);
    nx_reseed = 1;
    idle(20);
    expect_count(XC_DLY_OUTLIER, '{n + 13}, "outlier with re-seed at n + 12");
    check(sts_mpd == 32'(MPD_U + 5 * U), "outlier leaves mpd_f");
    end_test("re-seed timing");
    cfg_dly_gate   = 0;
    cfg_reseed_cnt = 4;
  endtask

  // Random exchange traffic
  typedef struct {
    bit   valid;
    msg_t m;
    bit   tx;
  } pending_t;

  longint rnd_master_ns;
  longint rnd_theta_u;
  longint rnd_delay_u;
  logic [15:0] rnd_seq;
  logic [15:0] rnd_dseq;

  function automatic bit chance(int percent);
    return ($urandom_range(0, 99) < percent);
  endfunction

  // Master time of the next Sync, sometimes close to a second boundary
  function automatic ts_t next_master_time();
    rnd_master_ns += $urandom_range(100_000, 2_000_000);
    if (chance(10))
      rnd_master_ns = (rnd_master_ns / 1_000_000_000 + 1) * 1_000_000_000 - $urandom_range(0, 3000);
    return ns_ts(rnd_master_ns / 1_000_000_000, rnd_master_ns % 1_000_000_000);
  endfunction

  // Path error: noise, outliers or a jump beyond two seconds
  function automatic wide_t path_error(bit allow_big);
    wide_t e;
    e = wide_t'($signed($urandom_range(0, 4000))) - 2000;
    if (chance(8)) e += (chance(50) ? 1 : -1) * wide_t'($urandom_range(20_000, 20_000_000));
    if (allow_big && chance(2))
      e += (chance(50) ? 1 : -1) * wide_t'($urandom_range(3, 9)) * wide_t'(UNITS_PER_SEC);
    return e;
  endfunction

  function automatic logic [63:0] random_corr();
    case ($urandom_range(
        0, 5
    ))
      0: return 64'd0;
      1: return 64'($urandom_range(0, 1 << 20));
      2: return -64'($urandom_range(0, 1 << 20));
      3: return {$urandom(), $urandom()};
      default: return 64'($urandom_range(0, 1 << 12));
    endcase
  endfunction

  // Spoil a message so that it is filtered
  function automatic msg_t spoil(msg_t m, bit tx);
    int at, how;
    at = $urandom_range(0, 79);

    // Pick a field the exchange checks for this record
    do
    how = $urandom_range(0, 4);
    while ((tx && (how == 1 || how == 2)) || (how == 2 && m.mt != `MTO_MSG_DELAY_RESP));

    case (how)
      0: m.dom = m.dom + 8'($urandom_range(1, 255));
      1: m.src[at] = ~m.src[at];
      2: m.req[at] = ~m.req[at];
      3: m.gen = m.gen + 8'($urandom_range(1, 255));
      default: m.cgen = m.cgen + 8'($urandom_range(1, 255));
    endcase
    return m;
  endfunction

  task automatic t_random(int cycles, int seed);
    pending_t fup, dresp_p, dreq_p;
    longint next_slot, dreq_at;
    int junk_pct, change_per;
    msg_t m;
    ts_t t1;
    wide_t err;
    longint start;
    $display("tb_exchm: random traffic, seed %0d, %0d cycles", seed, cycles);
    void'($urandom(seed));
    do_reset();
    cfg_gen = 8'(seed * 16);
    cfg_ref_port = 3'd1;
    cfg_dly_filt = $urandom_range(0, 8);
    cfg_dly_gate = chance(70) ? $urandom_range(1000, 2_000_000) : 0;
    cfg_ofs_gate = chance(70) ? $urandom_range(1000, 2_000_000) : 0;
    cfg_reseed_cnt = $urandom_range(0, 6);
    for (int p = 0; p < P; p++) cfg_asym[32*p+:32] = $urandom_range(0, 200_000) - 100_000;
    rnd_master_ns = 64'd1_000 * 1_000_000_000 + $urandom_range(0, 999_999_999);
    rnd_theta_u = $urandom_range(0, 2_000_000) - 1_000_000;
    rnd_delay_u = $urandom_range(50_000, 5_000_000);
    rnd_seq = $urandom();
    rnd_dseq = $urandom();
    fup = '{default: 0};
    dresp_p = '{default: 0};
    dreq_p = '{default: 0};
    next_slot = cyc + 4;
    dreq_at = cyc + $urandom_range(10, 200);
    junk_pct = $urandom_range(2, 30);
    change_per = $urandom_range(2000, 20000);
    start = cyc;
    while (cyc - start < cycles) begin
      // Change the generation, the reference or re-seed
      if ($urandom_range(0, change_per - 1) == 0) begin
        cfg_gen = cfg_gen + 1;
        if (chance(30)) cfg_ref_port = $urandom_range(0, P - 1);
        if (chance(30)) cfg_dly_filt = $urandom_range(0, 8);
        if (chance(30)) cfg_dly_gate = chance(70) ? $urandom_range(1000, 2_000_000) : 0;
        if (chance(30)) cfg_ofs_gate = chance(70) ? $urandom_range(1000, 2_000_000) : 0;
        if (chance(30)) cfg_reseed_cnt = $urandom_range(0, 6);
      end
      if ($urandom_range(0, 1999) == 0) nx_reseed = 1;

      // Exchange messages of the reference port, at least 4 cycles apart
      if (cyc >= next_slot) begin
        if (fup.valid && chance(60)) begin
          m = fup.m;
          m.gen = cfg_gen;
          m.cgen = cfg_gen;
          m.dom = cfg_domain;
          put_rx(cfg_ref_port, m);
          fup.valid = 0;
        end else if (dresp_p.valid && chance(60)) begin
          m = dresp_p.m;
          m.gen = cfg_gen;
          m.cgen = cfg_gen;
          m.dom = cfg_domain;
          m.req = {cfg_own_clock_id, 16'(cfg_ref_port + 1)};
          if (chance(5)) m.seq = m.seq + 1;
          put_rx(cfg_ref_port, m);
          dresp_p.valid = 0;
        end else begin
          rnd_seq = rnd_seq + (chance(4) ? 16'($urandom_range(2, 5)) : 16'd1);
          t1 = next_master_time();
          err = path_error(1);
          m = good_msg(`MTO_MSG_SYNC, rnd_seq);
          m.corr = random_corr();
          m.ts = ts_add(t1, wide_t'(rnd_delay_u + rnd_theta_u) + err + wide_t'($signed(m.corr)));
          if (chance(50)) begin
            m.flags = 16'h0200;
            fup.valid = 1;
            fup.m = good_msg(`MTO_MSG_FOLLOW_UP, chance(5) ? rnd_seq + 1 : rnd_seq);
            fup.m.body = wire_ts(t1);
            fup.m.corr = random_corr();
            m.ts = ts_add(m.ts, wide_t'($signed(fup.m.corr)));
          end else begin
            m.body = wire_ts(t1);
          end
          if (chance(5)) m = spoil(m, 0);
          put_rx(cfg_ref_port, m);
        end
        next_slot = cyc + (chance(50) ? $urandom_range(4, 6) : $urandom_range(7, 60));
      end

      // Delay_Req on the TX stream, answered later
      if (cyc >= dreq_at) begin
        rnd_dseq = rnd_dseq + 1;
        m = good_msg(`MTO_MSG_DELAY_REQ, rnd_dseq);
        m.ts = ts_add(next_master_time(), wide_t'(rnd_theta_u));
        if (chance(4)) m = spoil(m, 1);
        put_tx(cfg_ref_port, m);
        dresp_p.valid = 1;
        dresp_p.m = good_msg(`MTO_MSG_DELAY_RESP, rnd_dseq);
        t1 = ts_add(m.ts, wide_t'(rnd_delay_u - rnd_theta_u) + path_error(1));
        dresp_p.m.corr = random_corr();
        dresp_p.m.body = wire_ts(ts_add(t1, wide_t'($signed(dresp_p.m.corr))));
        if (chance(5)) dresp_p.m = spoil(dresp_p.m, 0);
        dreq_at = cyc + $urandom_range(1, 300);
      end

      // Junk on every port
      for (int p = 0; p < P; p++) begin
        if (chance(junk_pct) && !nx_rx_valid[p]) begin
          m = good_msg(4'($urandom_range(0, 15)), $urandom());
          m.body = {$urandom(), $urandom(), $urandom()};
          m.ts = {$urandom(), $urandom(), $urandom()};
          m.flags = $urandom();
          if (p == cfg_ref_port) begin
            if (m.mt inside {`MTO_MSG_SYNC, `MTO_MSG_FOLLOW_UP, `MTO_MSG_DELAY_RESP})
              m = spoil(m, 0);
          end
          put_rx(p, m);
        end
        if (chance(junk_pct / 2) && !nx_tx_valid[p]) begin
          m = good_msg(4'($urandom_range(0, 15)), $urandom());
          m.ts = ts_add(next_master_time(), 0);
          if (p == cfg_ref_port && m.mt == `MTO_MSG_DELAY_REQ) m = spoil(m, 1);
          put_tx(p, m);
        end
      end
      step();
      if ((cyc - start) % 50000 == 0)
        $display(
            "tb_exchm: cycle %0d, offsets %0d, delays %0d, mismatching cycles %0d",
            cyc,
            model.n_offsets,
            model.n_delays,
            mismatches
        );
    end
    $display("tb_exchm: random seed %0d done, offsets %0d, delays %0d, counters %p", seed,
             model.n_offsets, model.n_delays, dut_cnt);
    check(model.n_offsets > 10, $sformatf("random seed %0d produced offsets", seed));
    end_test($sformatf("random seed %0d", seed));
  endtask

  task automatic run_all();
    int only;
    model.trace = $test$plusargs("trace");
    if ($value$plusargs("seed=%d", only)) begin
      t_random(100_000, only);
      return;
    end
    t_model_arith();
    t_basic();
    t_two_step();
    t_big();
    t_counters();
    t_delay_gate();
    t_ofs_gate();
    t_gen_change();
    t_reseed_timing();
    base_config();
    for (int s = 1; s <= 24; s++) t_random(100_000, s);
  endtask

  initial begin
    model = new(P);
    nx_rx_valid = '0;
    nx_tx_valid = '0;
    nx_reseed = 0;
    foreach (nx_rx_rec[p]) nx_rx_rec[p] = '0;
    foreach (nx_tx_rec[p]) nx_tx_rec[p] = '0;
    cfg_gen = 8'd3;
    base_config();
    @(negedge clk);
    run_all();
    $display("tb_exchm: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_exchm: %0d checks failed", failed);
    $finish;
  end
endmodule
