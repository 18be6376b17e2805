// Exchange unit testbench

`include "mto_defs.vh"
`include "tb/tb_handshake.svh"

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
  logic [15:0] cfg_exch_timeout;
  logic [32*P-1:0] cfg_rx_lat;
  logic [32*P-1:0] cfg_tx_lat;
  logic cfg_cand_en;
  logic [2:0] cfg_cand_port;
  logic [79:0] cfg_cand_master_id;
  logic reseed;
  logic epoch;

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
  wire [9:0] cnt_inc;
  wire cand_ofs_valid;
  wire sts_cand_valid;
  wire [63:0] sts_cand_ofs;
  wire [31:0] sts_cand_mpd;
  wire sts_ref_valid;
  wire [9:0] cand_cnt_inc;

  `include "unit/tb_exch_dut.svh"

  always #1 clk = ~clk;

  // Testbench state
  exch_model model;
  int passed = 0;
  int failed = 0;
  int mismatches = 0;
  longint cyc = 0;
  bit compare_on = 0;

  // Offsets and counter pulses, one set from the DUT (0) and one from the model (1)
  typedef struct {
    longint cycle;
    logic signed [63:0] value;
  } ofs_seen_t;
  ofs_seen_t seen_ofs[2][$];
  ofs_seen_t seen_cand_ofs[2][$];
  longint seen_cnt_cycle[2][XC_W][$];
  longint seen_ccnt_cycle[2][XC_W][$];
  longint dut_cnt[XC_W];
  longint dut_ccnt[XC_W];
  string source_name[2] = '{"dut", "model"};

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
    logic [47:0] pstep;
  } msg_t;

  localparam logic [79:0] MASTER = 80'h0011_22FF_FE33_4455_0001;
  localparam logic [79:0] CAND_MASTER = 80'h0066_77FF_FE88_99AA_0002;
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
    r[`MTO_RXR_PSTEP] = m.pstep;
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
    r[`MTO_TXR_PSTEP] = m.pstep;
    return r;
  endfunction

  // Message with every field matching the active configuration of a channel (1 candidate)
  function automatic msg_t chan_msg(int ch, logic [3:0] mt, logic [15:0] seq);
    msg_t m;
    m = '{default: 0};
    m.mt = mt;
    m.dom = cfg_domain;
    m.src = (ch == 0) ? cfg_master_id : cfg_cand_master_id;
    m.seq = seq;
    m.req = {cfg_own_clock_id, 16'(((ch == 0) ? cfg_ref_port : cfg_cand_port) + 1)};
    m.gen = cfg_gen;
    m.cgen = cfg_gen;
    m.coarse = $urandom_range(0, 1);
    return m;
  endfunction

  function automatic msg_t good_msg(logic [3:0] mt, logic [15:0] seq);
    return chan_msg(0, mt, seq);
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
  logic nx_epoch;

  // Pack records in one worker process, for the same reason as the step below
  `HANDSHAKE_DECLARE(put)
  bit   put_is_tx;
  int   put_port;
  msg_t put_msg;

  always begin
    `HANDSHAKE_ACCEPT(put)
    if (put_is_tx) begin
      if (nx_tx_valid[put_port])
        $fatal(1, "tb_exchm: two TX records on port %0d in one cycle", put_port);
      nx_tx_valid[put_port] = 1;
      nx_tx_rec[put_port]   = tx_pack(put_msg);
    end else begin
      if (nx_rx_valid[put_port])
        $fatal(1, "tb_exchm: two RX records on port %0d in one cycle", put_port);
      nx_rx_valid[put_port] = 1;
      nx_rx_rec[put_port]   = rx_pack(put_msg);
    end
    `HANDSHAKE_RELEASE(put)
  end

  task automatic put(bit is_tx, int port, msg_t m);
    `HANDSHAKE_CLAIM(put)
    put_is_tx = is_tx;
    put_port = port;
    put_msg = m;
    `HANDSHAKE_CALL(put)
  endtask

  task automatic put_rx(int port, msg_t m);
    put(0, port, m);
  endtask

  task automatic put_tx(int port, msg_t m);
    put(1, port, m);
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
    c.exch_timeout = cfg_exch_timeout;
    c.cand_en = cfg_cand_en;
    c.cand_port = int'(cfg_cand_port);
    c.cand_master_id = cfg_cand_master_id;
    c.cand_asym = (cfg_cand_port < P) ? cfg_asym[32*cfg_cand_port+:32] : 32'd0;
    for (int p = 0; p < 8; p++) begin
      c.rx_lat[p] = (p < P) ? cfg_rx_lat[32*p+:32] : 32'd0;
      c.tx_lat[p] = (p < P) ? cfg_tx_lat[32*p+:32] : 32'd0;
    end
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
    if (sts_mpd !== e.sts_mpd)
      diff = {diff, $sformatf(" sts_mpd %0d/%0d", sts_mpd, e.sts_mpd)};
    if (sts_ofs_big !== e.sts_ofs_big)
      diff = {diff, $sformatf(" sts_ofs_big %0b/%0b", sts_ofs_big, e.sts_ofs_big)};
    if (sts_big_sec !== e.sts_big_sec)
      diff = {
        diff, $sformatf(" sts_big_sec %0d/%0d", $signed(sts_big_sec), $signed(e.sts_big_sec))
      };
    if (sts_big_ns !== e.sts_big_ns)
      diff = {diff, $sformatf(" sts_big_ns %h/%h", sts_big_ns, e.sts_big_ns)};
    if (cnt_inc !== e.cnt_inc) diff = {diff, $sformatf(" cnt_inc %b/%b", cnt_inc, e.cnt_inc)};
    if (sts_ref_valid !== e.sts_ref_valid)
      diff = {diff, $sformatf(" sts_ref_valid %0b/%0b", sts_ref_valid, e.sts_ref_valid)};
    if (cand_ofs_valid !== e.cand_ofs_valid)
      diff = {diff, $sformatf(" cand_ofs_valid %0b/%0b", cand_ofs_valid, e.cand_ofs_valid)};
    if (sts_cand_valid !== e.sts_cand_valid)
      diff = {diff, $sformatf(" sts_cand_valid %0b/%0b", sts_cand_valid, e.sts_cand_valid)};
    if (sts_cand_ofs !== e.sts_cand_ofs)
      diff = {diff, $sformatf(" sts_cand_ofs %0d/%0d", $signed(sts_cand_ofs), e.sts_cand_ofs)};
    if (sts_cand_mpd !== e.sts_cand_mpd)
      diff = {diff, $sformatf(" sts_cand_mpd %0d/%0d", sts_cand_mpd, e.sts_cand_mpd)};
    if (cand_cnt_inc !== e.cand_cnt_inc)
      diff = {diff, $sformatf(" cand_cnt_inc %b/%b", cand_cnt_inc, e.cand_cnt_inc)};
    if (diff != "") begin
      mismatches++;
      if (mismatches <= 20) $display("tb_exchm: cycle %0d mismatch (seen/expected):%s", cyc, diff);
    end
  endtask

  // Note the offsets and counter pulses of one source in this cycle
  task automatic note(int s, logic ov, logic signed [63:0] o, logic [XC_W-1:0] ci, logic cov,
                      logic signed [63:0] co, logic [XC_W-1:0] cci);
    if (ov) seen_ofs[s].push_back('{cyc, o});
    if (cov) seen_cand_ofs[s].push_back('{cyc, co});
    for (int k = 0; k < XC_W; k++) begin
      if (ci[k]) seen_cnt_cycle[s][k].push_back(cyc);
      if (cci[k]) seen_ccnt_cycle[s][k].push_back(cyc);
    end
  endtask

  // Advance cycles in one worker process. Every task is inlined into its
  // caller when verilated, and one copy of the step at each of its call
  // sites made a C++ function too large to compile quickly.
  `HANDSHAKE_DECLARE(step)

  always begin
    `HANDSHAKE_ACCEPT(step)
    step_body();
    `HANDSHAKE_RELEASE(step)
  end

  task automatic step();
    `HANDSHAKE_CLAIM(step)
    `HANDSHAKE_CALL(step)
  endtask

  // Advance one cycle with the inputs set so far
  task automatic step_body();
    exch_cfg_t c;
    for (int p = 0; p < P; p++) begin
      s_rx_rec[`MTO_RXR_W*p+:`MTO_RXR_W] = nx_rx_rec[p];
      s_tx_rec[`MTO_TXR_W*p+:`MTO_TXR_W] = nx_tx_rec[p];
    end
    s_rx_valid = nx_rx_valid;
    s_tx_valid = nx_tx_valid;
    reseed = nx_reseed;
    epoch = nx_epoch;
    if (compare_on) compare();
    note(0, ofs_valid, $signed(ofs), cnt_inc, cand_ofs_valid, $signed(sts_cand_ofs), cand_cnt_inc);
    note(1, model.out.ofs_valid, model.out.ofs, model.out.cnt_inc, model.out.cand_ofs_valid,
         model.out.sts_cand_ofs, model.out.cand_cnt_inc);
    for (int k = 0; k < XC_W; k++) begin
      if (cnt_inc[k]) dut_cnt[k]++;
      if (cand_cnt_inc[k]) dut_ccnt[k]++;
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
      model.tick(c, nx_reseed, nx_epoch, rv, rr, tv, tr);
    end
    compare_on = 1;
    @(negedge clk);
    cyc++;
    if (cyc > MAX_CYCLES) $fatal(1, "tb_exchm: watchdog at cycle %0d", cyc);
    nx_rx_valid = '0;
    nx_tx_valid = '0;
    nx_reseed   = 0;
    nx_epoch    = 0;
    for (int p = 0; p < P; p++) begin
      nx_rx_rec[p] = {$urandom(), $urandom(), $urandom()};
      nx_tx_rec[p] = {$urandom(), $urandom()};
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
    cfg_exch_timeout = 0;
    cfg_cand_en = 0;
    cfg_cand_port = 3'd2;
    cfg_cand_master_id = CAND_MASTER;
    for (int p = 0; p < P; p++) begin
      cfg_rx_lat[32*p+:32] = 32'(100 * U + 7 * p);
      cfg_tx_lat[32*p+:32] = 32'(200 * U + 3 * p);
    end
  endtask

  task automatic do_reset();
    rst = 1;
    idle(4);
    rst = 0;
    for (int s = 0; s < 2; s++) begin
      seen_ofs[s].delete();
      seen_cand_ofs[s].delete();
      for (int k = 0; k < XC_W; k++) begin
        seen_cnt_cycle[s][k].delete();
        seen_ccnt_cycle[s][k].delete();
      end
    end
    foreach (dut_cnt[k]) begin
      dut_cnt[k]  = 0;
      dut_ccnt[k] = 0;
    end
  endtask

  // Hand-computed results
  localparam longint U = 65536;

  // Present one-step Sync with t2 = t1 + d (ns)
  task automatic sync1(logic [15:0] seq, ts_t t1, longint d_ns, longint corr = 0, longint pstep = 0,
                       int ch = 0);
    msg_t m;
    m = chan_msg(ch, `MTO_MSG_SYNC, seq);
    m.body = wire_ts(t1);
    m.corr = corr;
    m.ts = ts_add(t1, wide_t'(d_ns) * U);
    m.pstep = 48'(pstep);
    put_rx(ch ? cfg_cand_port : cfg_ref_port, m);
  endtask

  task automatic dreq(logic [15:0] seq, ts_t t3, longint pstep = 0, int ch = 0);
    msg_t m;
    m = chan_msg(ch, `MTO_MSG_DELAY_REQ, seq);
    m.ts = t3;
    m.pstep = 48'(pstep);
    put_tx(ch ? cfg_cand_port : cfg_ref_port, m);
  endtask

  task automatic dresp(logic [15:0] seq, ts_t t4, longint corr = 0, int ch = 0);
    msg_t m;
    m = chan_msg(ch, `MTO_MSG_DELAY_RESP, seq);
    m.body = wire_ts(t4);
    m.corr = corr;
    m.pstep = 48'($urandom());
    put_rx(ch ? cfg_cand_port : cfg_ref_port, m);
  endtask

  // Check that the DUT and the model gave exactly these offsets at these cycles
  int mark_ofs[2];
  int mark_cand_ofs[2];

  // Start the lists checked by expect_ofs and expect_cand_ofs here
  task automatic mark();
    for (int s = 0; s < 2; s++) begin
      mark_ofs[s] = seen_ofs[s].size();
      mark_cand_ofs[s] = seen_cand_ofs[s].size();
    end
  endtask

  task automatic expect_list(ofs_seen_t got[$], int from, longint cycles[$], longint values[$],
                             string name);
    bit ok;
    ok = (got.size() - from == cycles.size());
    for (int i = 0; ok && i < cycles.size(); i++)
      ok = (got[from+i].cycle == cycles[i] && got[from+i].value == values[i]);
    check(ok, $sformatf("%s: %0d offsets, expected %0d", name, got.size() - from, cycles.size()));
    if (!ok) begin
      foreach (got[i])
      if (i >= from) $display("tb_exchm:   seen %0d at cycle %0d", got[i].value, got[i].cycle);
      foreach (cycles[i]) $display("tb_exchm:   expected %0d at cycle %0d", values[i], cycles[i]);
    end
  endtask

  task automatic expect_ofs(longint cycles[$], longint values[$], string name);
    for (int s = 0; s < 2; s++)
      expect_list(seen_ofs[s], mark_ofs[s], cycles, values, $sformatf("%s %s", source_name[s], name
                  ));
  endtask

  task automatic expect_cand_ofs(longint cycles[$], longint values[$], string name);
    for (int s = 0; s < 2; s++)
      expect_list(seen_cand_ofs[s], mark_cand_ofs[s], cycles, values, $sformatf(
                  "%s %s", source_name[s], name));
  endtask

  task automatic expect_count(int k, longint cycles[$], string name, int ch = 0);
    bit ok;
    longint got[$];
    for (int s = 0; s < 2; s++) begin
      got = ch ? seen_ccnt_cycle[s][k] : seen_cnt_cycle[s][k];
      ok  = (got.size() == cycles.size());
      for (int i = 0; ok && i < cycles.size(); i++) ok = (got[i] == cycles[i]);
      check(ok, $sformatf(
            "%s %s: %s[%0d] pulses %p expected %p",
            source_name[s],
            name,
            ch ? "CXCNT" : "XCNT",
            k,
            got,
            cycles
            ));
    end
  endtask

  // Hand-computed cases for the model's arithmetic and parser
  task automatic chk(string what, wide_t seen, wide_t expected);
    check(seen == expected, $sformatf("model %s: %0d expected %0d", what, seen, expected));
  endtask

  // Pending step amounts worked out by hand from the table of the specification
  task automatic t_model_pstep();
    pstep_bank_t old_bank, new_bank;
    pstep_t p;
    old_bank = '{ref_port: 1, cand_en: 1, cand_port: 2, default: 0};
    foreach (old_bank.rx_lat[i]) begin
      old_bank.rx_lat[i] = 32'(1000 * (i + 1));
      old_bank.tx_lat[i] = 32'(3000 * (i + 1));
      old_bank.asym[i]   = 32'(-50 * i);
    end

    // Latency and asymmetry change on the reference port
    new_bank = old_bank;
    new_bank.tx_lat[1] = 32'(6000 + 7);
    new_bank.rx_lat[1] = 32'(2000 - 4);
    new_bank.asym[1] = 32'(-50 + 3);
    p = pstep_form(old_bank, new_bank, 0, 0, 0, 0);
    chk("pstep s", p.s, 5 - 3);
    chk("pstep re-trim", p.add, -2 * U);
    chk("pstep re-trim valid", p.valid, 1);
    chk("pstep re-trim handover", p.handover, 0);

    // Odd difference rounds down, also below zero
    new_bank = old_bank;
    new_bank.rx_lat[1] = 32'(2000 + 3);
    p = pstep_form(old_bank, new_bank, 0, 0, 0, 0);
    chk("pstep floor", p.s, -2);
    chk("pstep floor amount", p.add, 2 * U);

    // Change on another port moves nothing
    new_bank = old_bank;
    new_bank.tx_lat[3] = 32'd1;
    p = pstep_form(old_bank, new_bank, 0, 0, 1, 1);
    chk("pstep other port", p.valid, 0);

    // Qualified switchover to port 2 with a latency change there
    new_bank = old_bank;
    new_bank.ref_port = 2;
    new_bank.tx_lat[2] = 32'(9000 + 10);
    p = pstep_form(old_bank, new_bank, 64'sd700, -64'sd200, 1, 1);
    chk("switchover amount", p.add, -(5 + 700 + 200) * U);
    chk("switchover handover", p.handover, 1);
    chk("switchover valid", p.valid, 1);

    // Offsets that cancel leave the handover without a step
    new_bank.tx_lat[2] = old_bank.tx_lat[2];
    p = pstep_form(old_bank, new_bank, 64'sd300, 64'sd300, 1, 1);
    chk("switchover zero amount", p.valid, 0);
    chk("switchover zero handover", p.handover, 1);

    // Each missing condition disqualifies
    p = pstep_form(old_bank, new_bank, 64'sd700, 64'sd0, 0, 1);
    chk("no candidate offset", p.valid | p.handover, 0);
    p = pstep_form(old_bank, new_bank, 64'sd700, 64'sd0, 1, 0);
    chk("no reference offset", p.valid | p.handover, 0);
    old_bank.cand_en = 0;
    p = pstep_form(old_bank, new_bank, 64'sd700, 64'sd0, 1, 1);
    chk("candidate disabled", p.valid | p.handover, 0);
    old_bank.cand_en = 1;
    new_bank.ref_port = 3;
    p = pstep_form(old_bank, new_bank, 64'sd700, 64'sd0, 1, 1);
    chk("other port than the candidate", p.valid | p.handover, 0);

    // Amounts beyond 64 bits saturate
    new_bank.ref_port = 2;
    p = pstep_form(old_bank, new_bank, 64'sh7FFF_FFFF_FFFF_FFFF, -64'sh7FFF_FFFF_FFFF_FFFF, 1, 1);
    chk("switchover saturates", p.add, -(wide_t'(1) <<< 63));
  endtask

  // One cycle of a hand-driven model, with at most one RX and one TX record on a port
  task automatic hand_tick(exch_model h, exch_cfg_t c, int port, msg_t rx, bit rx_v, msg_t tx,
                           bit tx_v, output logic [XC_W-1:0] ref_cnt);
    logic [`MTO_RXR_W-1:0] rr[8];
    logic [`MTO_TXR_W-1:0] tr[8];
    logic [7:0] rv, tv;
    foreach (rr[p]) begin
      rr[p] = '0;
      tr[p] = '0;
    end
    rv = '0;
    tv = '0;
    rr[port] = rx_pack(rx);
    tr[port] = tx_pack(tx);
    rv[port] = rx_v;
    tv[port] = tx_v;
    h.tick(c, 1'b0, 1'b0, rv, rr, tv, tr);
    ref_cnt = h.out.cnt_inc;
  endtask

  // Generation change of the model alone, against hand-computed values
  task automatic t_model_regen();
    exch_model h;
    exch_cfg_t c;
    msg_t none, m, d;
    logic [XC_W-1:0] ci;
    int stale_fup, stale_dresp, verdict;
    bit reseeded;
    $display("tb_exchm: test model generation change on hand-computed cases");

    // Check the shift with odd, even and negative sums
    chk("shift 3 6", mpd_shift(100, 103, 200, 206), -5);
    chk("shift 4 6", mpd_shift(100, 104, 200, 206), -5);
    chk("shift -3 -4", mpd_shift(100, 97, 200, 196), 3);
    chk("shift -2 -4", mpd_shift(100, 98, 200, 196), 3);
    chk("shift 5 -8", mpd_shift(100, 105, 200, 192), 1);
    chk("shift 1 0", mpd_shift(100, 101, 200, 200), -1);
    chk("shift -1 0", mpd_shift(100, 99, 200, 200), 0);
    chk("shift full range", mpd_shift(32'h0FFF_FFFF, 0, 32'h0FFF_FFFF, 0), 32'h0FFF_FFFF);
    chk("shift 32 bits", mpd_shift(0, 32'hFFFF_FFFF, 0, 32'hFFFF_FFFF), -(wide_t'(32'hFFFF_FFFF)));

    // Seeded channels on ports 1 and 2
    h = new(P);
    c = model_cfg();
    c.ref_port = 1;
    c.cand_en = 1;
    c.cand_port = 2;
    none = '{default: 0};
    repeat (2) hand_tick(h, c, 1, none, 0, none, 0, ci);
    h.ref_chan.mpd_f = 1000;
    h.ref_chan.mpd_seeded = 1;
    h.ref_chan.dly_seed = 0;
    h.ref_chan.ofs_seed = 0;
    h.ref_chan.ofs_rej = 2;
    h.ref_chan.ofs_pred = 77;
    h.cand_chan.mpd_f = -7;
    h.cand_chan.mpd_seeded = 1;

    // Hold a two-step Sync and a Delay_Req in the old generation
    m = '{default: 0};
    m.mt = `MTO_MSG_SYNC;
    m.dom = c.domain;
    m.src = c.master_id;
    m.req = {c.own_clock_id, 16'd2};
    m.seq = 9;
    m.flags = 16'h0200;
    m.gen = c.gen;
    m.cgen = c.gen;
    d = m;
    d.mt = `MTO_MSG_DELAY_REQ;
    hand_tick(h, c, 1, m, 1, d, 1, ci);
    hand_tick(h, c, 1, none, 0, none, 0, ci);
    chk("held before the change", h.ref_chan.held_v, 1);
    chk("entry before the change", h.ref_chan.find_entry(9) >= 0, 1);

    // Commit with latency changes on both channel ports and one unused port
    c.gen = c.gen + 1;
    c.rx_lat[1] = c.rx_lat[1] + 3;
    c.tx_lat[1] = c.tx_lat[1] + 4;
    c.tx_lat[2] = c.tx_lat[2] - 5;
    c.rx_lat[3] = c.rx_lat[3] + 1000;
    hand_tick(h, c, 1, none, 0, none, 0, ci);
    chk("not shifted at the change", h.ref_chan.mpd_f, 1000);
    chk("seeded kept", h.ref_chan.mpd_seeded, 1);
    chk("delay seed flag kept", h.ref_chan.dly_seed, 0);
    chk("offset count kept", h.ref_chan.ofs_rej, 2);
    chk("ofs_pred kept", h.ref_chan.ofs_pred, 77);
    chk("latest ms cleared", h.ref_chan.ms_v, 0);

    // New-generation Follow_Up and Delay_Resp release the old entries silently
    stale_fup = 0;
    stale_dresp = 0;
    m.mt = `MTO_MSG_FOLLOW_UP;
    m.flags = 0;
    m.gen = c.gen;
    m.cgen = c.gen;
    hand_tick(h, c, 1, m, 1, none, 0, ci);
    chk("Follow_Up releases the old Sync", h.ref_chan.held_v, 0);
    repeat (5) begin
      hand_tick(h, c, 1, none, 0, none, 0, ci);
      stale_fup += ci[XC_STALE_FUP];
    end
    m.mt = `MTO_MSG_DELAY_RESP;
    hand_tick(h, c, 1, m, 1, none, 0, ci);
    chk("Delay_Resp releases the old entry", h.ref_chan.find_entry(9), -1);
    repeat (5) begin
      hand_tick(h, c, 1, none, 0, none, 0, ci);
      stale_dresp += ci[XC_STALE_DRESP];
    end
    chk("no stale Follow_Up", stale_fup, 0);
    chk("no stale Delay_Resp", stale_dresp, 0);
    chk("only the shift scheduled", h.ref_chan.events.size(), 1);

    // The shift lands in the filter slot of a delay pair of cycle m + 1
    hand_tick(h, c, 1, none, 0, none, 0, ci);
    chk("not shifted in cycle m + 14", h.ref_chan.mpd_f, 1000);
    hand_tick(h, c, 1, none, 0, none, 0, ci);
    chk("reference shift floor(-7 / 2)", h.ref_chan.mpd_f, 996);
    chk("candidate shift floor(5 / 2)", h.cand_chan.mpd_f, -5);
    hand_tick(h, c, 1, none, 0, none, 0, ci);
    chk("sts_mpd in cycle m + 16", h.out.sts_mpd, 996);

    // The same answers again are stale
    m.mt = `MTO_MSG_FOLLOW_UP;
    hand_tick(h, c, 1, m, 1, none, 0, ci);
    repeat (5) begin
      hand_tick(h, c, 1, none, 0, none, 0, ci);
      stale_fup += ci[XC_STALE_FUP];
    end
    m.mt = `MTO_MSG_DELAY_RESP;
    hand_tick(h, c, 1, m, 1, none, 0, ci);
    repeat (5) begin
      hand_tick(h, c, 1, none, 0, none, 0, ci);
      stale_dresp += ci[XC_STALE_DRESP];
    end
    chk("repeated Follow_Up is stale", stale_fup, 1);
    chk("repeated Delay_Resp is stale", stale_dresp, 1);

    // A change of identity restarts without a shift
    c.gen = c.gen + 1;
    c.domain = c.domain + 1;
    c.rx_lat[1] = c.rx_lat[1] + 20;
    hand_tick(h, c, 1, none, 0, none, 0, ci);
    chk("no shift at a restart", h.ref_chan.mpd_f, 996);
    chk("restart clears the seed", h.ref_chan.mpd_seeded, 0);
    chk("candidate restarts on the domain", h.cand_chan.mpd_seeded, 0);
    chk("candidate not shifted at a restart", h.cand_chan.mpd_f, -5);

    // A shift already made survives a restart that follows
    hand_tick(h, c, 1, none, 0, none, 0, ci);
    c.gen = c.gen + 1;
    c.tx_lat[1] = c.tx_lat[1] - 8;
    hand_tick(h, c, 1, none, 0, none, 0, ci);
    repeat (13) hand_tick(h, c, 1, none, 0, none, 0, ci);
    c.gen = c.gen + 1;
    c.own_clock_id = c.own_clock_id ^ 64'h1;
    repeat (20) hand_tick(h, c, 1, none, 0, none, 0, ci);
    chk("shift survives a restart", h.ref_chan.mpd_f, 1000);

    // A count kept above a lowered RESEED_CNT re-seeds at the next outlier
    h.ref_chan.ofs_seed = 0;
    h.ref_chan.ofs_rej = 5;
    verdict = h.ref_chan.gate_decide(1, 1000, 32'd10, 8'd2, reseeded);
    chk("outlier past RESEED_CNT", verdict, 2);
    chk("re-seed past RESEED_CNT", reseeded, 1);
    chk("count cleared past RESEED_CNT", h.ref_chan.ofs_rej, 0);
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
    m[3] = 8'd43;
    chk("short messageLength", parse_frame(eth_frame(m, 0), 0, 0).status, `MTO_PST_MALFORMED);
    m[3] = 8'd44;
    m = m[0:40];
    chk("malformed", parse_frame(ipv6_frame(m, 319), 0, 0).status, `MTO_PST_MALFORMED);
    f = eth_frame(m, 0);
    f = f[0:55];
    append_fcs(f);
    chk("runt", parse_frame(f, 0, 0).status, `MTO_PST_RUNT);
    m[1] = 8'h01;
    chk("version 1", parse_frame(eth_frame(m, 0), 0, 0).status, `MTO_PST_NOT_PTP);
    // Check Q in the differences against the formula
    chk("diff q", exch_difference(48'd10, 32'd5, 16'd0, 48'd10, 32'd3, 16'd1, 64'd7, -wide_t'(9)).x,
        2 * U - 1 - 7 - 9);
    chk("diff q wraps", exch_difference(
        48'd10, 32'd0, 16'd0, 48'd10, 32'd0, 16'd0, 64'd0, (wide_t'(1) <<< 63)).x,
        -(wide_t'(1) <<< 63));
    chk("diff big ignores q", exch_difference(
        48'd13, 32'd0, 16'd0, 48'd10, 32'd0, 16'd0, 64'd0, -(wide_t'(4) * wide_t'(UNITS_PER_SEC))
        ).big, 1);
    t_model_pstep();
    t_model_regen();
    end_test("model arithmetic");
  endtask

  // Offset and delay of the directed tests, in ns
  localparam longint MS_NS = 1250;
  localparam longint SM_NS = 750;
  localparam longint OFS_U = 250 * U;
  localparam longint MPD_U = 1000 * U;

  task automatic t_basic();
    longint n1, n2, n3;
    $display("tb_exchm: test basic one-step exchange");
    do_reset();
    mark();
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
    expect_ofs('{n3 + 15}, '{OFS_U}, "basic offset");
    expect_count(XC_OFFSETS, '{n3 + 15}, "basic OFFSETS");
    check(sts_mpd == 32'(MPD_U), $sformatf("basic sts_mpd %0d expected %0d", sts_mpd, MPD_U));
    check($signed(sts_ofs) == OFS_U, "basic sts_ofs");
    end_test("basic");
  endtask

  task automatic t_two_step();
    longint n;
    msg_t m;
    ts_t t1;
    $display("tb_exchm: test two-step Sync across a second boundary with asymmetry");
    mark();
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
    expect_ofs('{n + 15}, '{OFS_U - 100}, "two-step offset");
    end_test("two-step");
  endtask

  task automatic t_big();
    longint n1, n2, n3;
    msg_t m;
    $display("tb_exchm: test offsets beyond two seconds");
    mark();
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
    expect_ofs('{n3 + 15}, '{OFS_U - 100}, "offset after big");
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
    $display("tb_exchm: test offset gate and re-seed");
    do_reset();
    cfg_ofs_gate   = 5000;
    cfg_reseed_cnt = 1;
    sync1(1, ns_ts(600, 0), MS_NS);
    idle(5);
    delay_pair(1, SM_NS, 0, n[0]);
    mark();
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
    expect_ofs('{n[0] + 15, n[2] + 15, n[3] + 15}, '{OFS_U, OFS_U + 10000, OFS_U + 13000},
               "offset gate");
    expect_count(XC_OFS_OUTLIER, '{n[1] + 15}, "offset outlier");
    expect_count(XC_RESEED, '{n[1] + 15}, "offset re-seed");
    end_test("offset gate");
    cfg_ofs_gate   = 0;
    cfg_reseed_cnt = 4;
  endtask

  // Move the latencies of one port at a commit
  task automatic commit_lat(int port, longint d_rx, longint d_tx);
    cfg_gen = cfg_gen + 1;
    cfg_rx_lat[32*port+:32] = 32'(longint'(cfg_rx_lat[32*port+:32]) + d_rx);
    cfg_tx_lat[32*port+:32] = 32'(longint'(cfg_tx_lat[32*port+:32]) + d_tx);
  endtask

  // Commit that also changes the own clock identity, so both channels restart
  task automatic commit_restart();
    cfg_gen = cfg_gen + 1;
    cfg_own_clock_id = cfg_own_clock_id ^ 64'h1;
  endtask

  task automatic two_step_sync(logic [15:0] seq, ts_t t1, longint d_ns);
    msg_t m;
    m = good_msg(`MTO_MSG_SYNC, seq);
    m.flags = 16'h0200;
    m.ts = ts_add(t1, wide_t'(d_ns) * U);
    put_rx(cfg_ref_port, m);
  endtask

  task automatic follow_up(logic [15:0] seq, ts_t t1);
    msg_t m;
    m = good_msg(`MTO_MSG_FOLLOW_UP, seq);
    m.body = wire_ts(t1);
    put_rx(cfg_ref_port, m);
  endtask

  task automatic t_gen_change();
    longint n;
    longint fup[$];
    $display("tb_exchm: test generation change keeps the channel and shifts mpd_f");
    do_reset();
    sync1(1, ns_ts(700, 0), MS_NS);
    idle(5);
    delay_pair(1, SM_NS, 0, n);
    idle(20);
    sync1(2, ns_ts(700, 1000), MS_NS);
    idle(30);
    expect_mpd(MPD_U, "seeded before the change");
    mark();

    // Hold a two-step Sync and two Delay_Reqs across a latency commit
    two_step_sync(3, ns_ts(700, 2000), MS_NS);
    dreq(3, ns_ts(700, 2100));
    idle(4);
    dreq(4, ns_ts(700, 2200));
    idle(4);
    commit_lat(1, 3, 6);
    cfg_rx_lat[32*3+:32] = cfg_rx_lat[32*3+:32] + 32'd12345;
    idle(3);
    follow_up(3, ns_ts(700, 2000));
    idle(5);
    dresp(3, ns_ts(700, 2100 + SM_NS));
    idle(25);
    expect_flag(sts_ref_valid, model.out.sts_ref_valid, 1, "sts_ref_valid kept");
    expect_count(XC_STALE_FUP, '{}, "old Sync released without a stale count");
    expect_count(XC_STALE_DRESP, '{}, "old Delay_Req released without a stale count");
    expect_ofs('{}, '{}, "no pair from old entries");
    expect_mpd(MPD_U - 5, "shift by floor(-9 / 2)");

    // The first new Sync gives an offset against the moved filter
    sync1(5, ns_ts(700, 3000), MS_NS);
    n = cyc;
    idle(6);

    // Overwrite the other old entry, so it pairs in the new generation
    dreq(4, ns_ts(700, 2300));
    idle(5);
    dresp(4, ns_ts(700, 2300 + SM_NS));
    idle(25);
    expect_ofs('{n + 15}, '{OFS_U + 5}, "offset against the shifted filter");
    expect_count(XC_STALE_DRESP, '{}, "overwritten entry pairs");
    expect_mpd(MPD_U, "new delay sample");

    // Negative odd and even sums
    commit_lat(1, -4, -3);
    idle(20);
    expect_mpd(MPD_U + 3, "shift by floor(7 / 2)");
    commit_lat(1, -10, 4);
    idle(20);
    expect_mpd(MPD_U + 6, "shift by floor(6 / 2)");
    commit_lat(1, 1, 0);
    idle(20);
    expect_mpd(MPD_U + 5, "shift by floor(-1 / 2)");

    // A change of identity restarts without a shift, with a latency change as well
    mark();
    two_step_sync(7, ns_ts(700, 4000), MS_NS);
    idle(5);
    commit_restart();
    cfg_rx_lat[32*1+:32] = cfg_rx_lat[32*1+:32] + 32'd100;
    cfg_tx_lat[32*1+:32] = cfg_tx_lat[32*1+:32] + 32'd100;
    idle(1);
    expect_flag(sts_ref_valid, model.out.sts_ref_valid, 0, "sts_ref_valid cleared by a restart");
    idle(3);
    follow_up(7, ns_ts(700, 4000));
    fup.push_back(cyc + 3);
    idle(20);
    expect_count(XC_STALE_FUP, fup, "held Sync dropped by a restart");
    expect_mpd(MPD_U + 5, "no shift at a restart");
    sync1(8, ns_ts(700, 5000), MS_NS);
    idle(30);
    expect_ofs('{}, '{}, "no offset before a new seed");
    delay_pair(9, SM_NS, 0, n);
    sync1(10, ns_ts(700, 6000), MS_NS);
    n = cyc;
    idle(30);
    expect_ofs('{n + 15}, '{OFS_U}, "offset after the new seed");

    // A restart 14 cycles after a latency commit keeps the shift
    commit_lat(1, 8, 0);
    idle(14);
    commit_restart();
    idle(20);
    expect_mpd(MPD_U - 4, "shift kept across a restart in cycle m + 14");
    if (cfg_own_clock_id != OWN) commit_restart();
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

  // sts_mpd of the DUT and the model against a hand-computed value
  task automatic expect_mpd(longint value, string name);
    check(sts_mpd == 32'(value), $sformatf("dut %s: sts_mpd %0d expected %0d", name, sts_mpd, value
          ));
    check(model.out.sts_mpd == 32'(value), $sformatf(
          "model %s: sts_mpd %0d expected %0d", name, model.out.sts_mpd, value));
  endtask

  task automatic expect_cand_mpd(longint value, string name);
    check(sts_cand_mpd == 32'(value), $sformatf(
          "dut %s: sts_cand_mpd %0d expected %0d", name, sts_cand_mpd, value));
    check(model.out.sts_cand_mpd == 32'(value), $sformatf(
          "model %s: sts_cand_mpd %0d expected %0d", name, model.out.sts_cand_mpd, value));
  endtask

  // A status flag of the DUT and the model in this cycle
  task automatic expect_flag(logic dut_flag, logic model_flag, logic value, string name);
    check(dut_flag === value, $sformatf("dut %s: %0b expected %0b", name, dut_flag, value));
    check(model_flag === value, $sformatf("model %s: %0b expected %0b", name, model_flag, value));
  endtask

  // DREQ_EXPIRE pulses one per expired entry from three cycles after each epoch
  task automatic expect_expire(longint epochs[$], int counts[$], string name, int ch = 0);
    longint exact[$];
    foreach (epochs[i]) for (int k = 0; k < counts[i]; k++) exact.push_back(epochs[i] + 3 + k);
    expect_count(XC_DREQ_EXPIRE, exact, name, ch);
  endtask

  task automatic pulse_epoch(output longint e);
    nx_epoch = 1;
    e = cyc;
    step();
  endtask

  // Pending step carried by the records into both differences
  task automatic t_pstep();
    longint n;
    msg_t m;
    ts_t t1;
    $display("tb_exchm: test pending step in the Sync and delay differences");
    do_reset();
    sync1(1, ns_ts(900, 0), MS_NS);
    idle(10);

    // sm = 750 - 30 ns, mpd = (1250 + 720) / 2
    dreq(1, ns_ts(900, 500_000), 30 * U);
    idle(6);
    dresp(1, ns_ts(900, 500_000 + SM_NS));
    idle(20);
    expect_mpd(985 * U, "mpd with p3");

    // ms = 1250 + 10 ns
    mark();
    sync1(2, ns_ts(900, 1_000_000), MS_NS, 0, 10 * U);
    n = cyc;
    idle(20);
    expect_ofs('{n + 15}, '{275 * U}, "offset with p2");

    // sm = 750 ns + 3 units, the half rounds down
    dreq(2, ns_ts(900, 2_000_000), -3);
    idle(6);
    dresp(2, ns_ts(900, 2_000_000 + SM_NS));
    idle(20);
    expect_mpd(1005 * U + 1, "mpd with a negative p3");

    // Two-step Sync takes p2 from the Sync, never from the Follow_Up
    mark();
    t1 = ns_ts(900, 3_000_000);
    m = good_msg(`MTO_MSG_SYNC, 3);
    m.flags = 16'h0200;
    m.ts = ts_add(t1, wide_t'(MS_NS) * U);
    m.pstep = 48'(-7 * U);
    put_rx(cfg_ref_port, m);
    idle(6);
    m = good_msg(`MTO_MSG_FOLLOW_UP, 3);
    m.body = wire_ts(t1);
    m.pstep = 48'h7FFF_0000_1234;
    put_rx(cfg_ref_port, m);
    n = cyc;
    idle(20);
    expect_ofs('{n + 15}, '{238 * U - 1}, "two-step offset with p2");
    end_test("pending step");
  endtask

  // Delay pair for the table tests: sm = 750 ns + 2 x tag units, so mpd = 1000 ns + tag units
  function automatic ts_t table_t4(int seq);
    return ns_ts(1000, 1_000_000 + 10_000 * seq);
  endfunction

  task automatic table_dreq(int seq, int tag, int ch = 0);
    dreq(16'(seq), ts_sub(table_t4(seq), wide_t'(SM_NS) * U + 2 * tag), 0, ch);
  endtask

  task automatic table_dresp(int seq, output longint n, input int ch = 0);
    dresp(16'(seq), table_t4(seq), 0, ch);
    n = cyc;
  endtask

  // Out of order, late, duplicated, overwritten and evicted Delay_Reqs
  task automatic t_dreq_table();
    longint n, stale[$], evict[$];
    $display("tb_exchm: test Delay_Req table");
    do_reset();
    sync1(1, ns_ts(1000, 0), MS_NS);
    idle(10);

    // Three outstanding, answered out of order with one duplicate
    table_dreq(1, 1);
    idle(5);
    table_dreq(2, 2);
    idle(5);
    table_dreq(3, 3);
    idle(5);
    table_dresp(3, n);
    idle(20);
    expect_mpd(1000 * U + 3, "third answered first");
    table_dresp(1, n);
    idle(20);
    expect_mpd(1000 * U + 1, "first answered second");
    table_dresp(1, n);
    stale.push_back(n + 3);
    idle(6);
    table_dresp(2, n);
    idle(20);
    expect_mpd(1000 * U + 2, "second after a duplicate");

    // Late answer after three newer Delay_Reqs
    for (int s = 10; s <= 13; s++) begin
      table_dreq(s, s);
      idle(5);
    end
    table_dresp(10, n);
    idle(20);
    expect_mpd(1000 * U + 10, "late answer");

    // Fill, overwrite 12, then evict the two written longest ago
    table_dreq(14, 14);
    idle(5);
    table_dreq(12, 50);
    idle(5);
    table_dreq(15, 15);
    evict.push_back(cyc + 3);
    idle(6);
    table_dresp(11, n);
    stale.push_back(n + 3);
    idle(6);
    table_dreq(16, 16);
    evict.push_back(cyc + 3);
    idle(6);
    table_dresp(13, n);
    stale.push_back(n + 3);
    idle(6);
    table_dresp(12, n);
    idle(20);
    expect_mpd(1000 * U + 50, "overwritten entry");

    // Delay_Resp and Delay_Req of one sequenceId in one cycle
    table_dresp(14, n);
    table_dreq(14, 60);
    idle(20);
    expect_mpd(1000 * U + 14, "answer sees the table before the cycle");
    table_dresp(14, n);
    idle(20);
    expect_mpd(1000 * U + 60, "request of the same cycle kept");
    table_dresp(20, n);
    table_dreq(20, 20);
    stale.push_back(n + 3);
    idle(6);
    table_dresp(20, n);
    idle(20);
    expect_mpd(1000 * U + 20, "request kept after a stale answer");
    table_dresp(15, n);
    idle(6);
    table_dresp(16, n);
    idle(20);
    expect_mpd(1000 * U + 16, "last entries");
    expect_count(XC_STALE_DRESP, stale, "stale answers");
    expect_count(XC_DREQ_EVICT, evict, "evictions");
    expect_count(XC_DREQ_EXPIRE, '{}, "no expiry without epochs");
    end_test("Delay_Req table");
  endtask

  // Entries released after EXCH_TIMEOUT epochs, and a restart that counts nothing
  task automatic t_dreq_expire();
    longint n, e[5], stale[$];
    $display("tb_exchm: test Delay_Req expiry");
    cfg_exch_timeout = 2;
    do_reset();
    sync1(1, ns_ts(1100, 0), MS_NS);
    idle(10);
    table_dreq(1, 1);
    idle(20);
    pulse_epoch(e[0]);
    idle(20);
    table_dreq(2, 2);
    idle(20);
    pulse_epoch(e[1]);
    idle(20);
    table_dresp(1, n);
    stale.push_back(n + 3);
    idle(6);
    table_dresp(2, n);
    idle(20);
    expect_mpd(1000 * U + 2, "entry younger than the timeout");

    // Four entries of one age expire together
    for (int s = 3; s <= 6; s++) begin
      table_dreq(s, s);
      idle(5);
    end
    idle(20);
    pulse_epoch(e[2]);
    idle(40);
    table_dresp(4, n);
    idle(20);
    expect_mpd(1000 * U + 4, "one epoch old");
    pulse_epoch(e[3]);
    idle(20);
    table_dresp(3, n);
    stale.push_back(n + 3);
    idle(20);
    expect_expire('{e[1], e[3]}, '{1, 3}, "expiry at EXCH_TIMEOUT");
    expect_count(XC_STALE_DRESP, stale, "expired entries are stale");

    // Without a timeout entries stay, and a restart drops them uncounted
    cfg_exch_timeout = 0;
    commit_restart();
    idle(20);
    sync1(2, ns_ts(1100, 5_000_000), MS_NS);
    idle(10);
    table_dreq(7, 7);
    idle(10);
    repeat (5) begin
      pulse_epoch(n);
      idle(30);
    end
    table_dresp(7, n);
    idle(20);
    expect_mpd(1000 * U + 7, "kept five epochs without a timeout");
    cfg_exch_timeout = 1;
    table_dreq(8, 8);
    idle(10);
    commit_restart();
    idle(10);
    pulse_epoch(e[4]);
    idle(20);
    table_dresp(8, n);
    stale.push_back(n + 3);
    idle(20);
    expect_expire('{e[1], e[3]}, '{1, 3}, "no expiry after a restart");
    expect_count(XC_STALE_DRESP, stale, "table cleared by the restart");
    cfg_exch_timeout = 0;
    if (cfg_own_clock_id != OWN) commit_restart();
    end_test("Delay_Req expiry");
  endtask

  // Delay_Resp, aging and Delay_Req in the cycle of an epoch
  task automatic t_dreq_epoch_order();
    longint n, n_stale, e[4];
    $display("tb_exchm: test epoch in the cycle of a Delay_Resp and a Delay_Req");
    cfg_exch_timeout = 2;
    do_reset();
    sync1(1, ns_ts(1150, 0), MS_NS);
    idle(10);
    table_dreq(1, 1);
    idle(20);
    pulse_epoch(n);
    idle(20);
    for (int s = 2; s <= 4; s++) begin
      table_dreq(s, s);
      idle(5);
    end
    idle(20);

    // Entry 1 reaches the timeout with this epoch and still matches, entry 5 takes its place
    table_dresp(1, n);
    table_dreq(5, 5);
    pulse_epoch(e[0]);
    idle(20);
    expect_mpd(1000 * U + 1, "answer with the expiring epoch");

    // Entries 2 to 4 expire, entry 5 has aged once
    pulse_epoch(e[1]);
    idle(20);
    for (int s = 6; s <= 8; s++) begin
      table_dreq(s, s);
      idle(5);
    end
    idle(20);

    // Entry 5 expires and frees a place for 9 without an eviction
    table_dreq(9, 9);
    pulse_epoch(e[2]);
    idle(20);
    table_dresp(5, n_stale);
    idle(20);
    pulse_epoch(e[3]);
    idle(20);
    table_dresp(9, n);
    idle(20);
    expect_mpd(1000 * U + 9, "request of an epoch cycle starts at age 0");
    expect_expire('{e[1], e[2], e[3]}, '{3, 1, 3}, "expiries");
    expect_count(XC_DREQ_EVICT, '{}, "no eviction");
    expect_count(XC_STALE_DRESP, '{n_stale + 3}, "expired entry 5 is stale");
    cfg_exch_timeout = 0;
    end_test("epoch order");
  endtask

  // Candidate channel next to the reference channel
  task automatic t_candidate();
    longint n, nc, filt[$], cfilt[$];
    msg_t m;
    $display("tb_exchm: test candidate channel");
    do_reset();
    cfg_asym[32*2+:32] = 32'd50;
    cfg_cand_en = 1;
    cfg_cand_port = 3'd2;
    idle(2);
    mark();

    // Reference pair on port 1 and candidate pair on port 2 in the same cycles
    sync1(1, ns_ts(1200, 0), MS_NS);
    sync1(1, ns_ts(1200, 0), 1300, 0, 0, 1);
    idle(10);
    dreq(1, ns_ts(1200, 500_000));
    dreq(1, ns_ts(1200, 500_000), 0, 1);
    idle(6);
    dresp(1, ns_ts(1200, 500_000 + SM_NS));
    dresp(1, ns_ts(1200, 500_000 + 700), 0, 1);
    idle(20);
    expect_mpd(MPD_U, "reference mpd");
    expect_cand_mpd(1000 * U, "candidate mpd");
    sync1(2, ns_ts(1200, 1_000_000), MS_NS);
    n = cyc;
    idle(6);
    sync1(2, ns_ts(1200, 1_000_000), 1300, 0, 0, 1);
    nc = cyc;
    idle(8);
    expect_flag(sts_ref_valid, model.out.sts_ref_valid, 0, "sts_ref_valid before the offset");
    idle(1);
    expect_flag(sts_ref_valid, model.out.sts_ref_valid, 1, "sts_ref_valid with the offset");
    idle(5);
    expect_flag(sts_cand_valid, model.out.sts_cand_valid, 0, "sts_cand_valid before the offset");
    idle(1);
    expect_flag(sts_cand_valid, model.out.sts_cand_valid, 1, "sts_cand_valid with the offset");
    idle(10);
    expect_ofs('{n + 15}, '{OFS_U}, "reference offset");
    expect_cand_ofs('{nc + 15}, '{300 * U - 50}, "candidate offset with ASYM[2]");
    check($signed(sts_cand_ofs) == 300 * U - 50 && sts_ofs == OFS_U,
          "dut sts_cand_ofs and sts_ofs");
    check(model.out.sts_cand_ofs == 300 * U - 50 && model.out.sts_ofs == OFS_U,
          "model sts_cand_ofs and sts_ofs");
    expect_count(XC_OFFSETS, '{n + 15}, "reference OFFSETS");
    expect_count(XC_OFFSETS, '{nc + 15}, "candidate OFFSETS", 1);

    // Each channel filters the other's master and requesting port
    m = good_msg(`MTO_MSG_SYNC, 3);
    put_rx(2, m);
    cfilt.push_back(cyc + 2);
    idle(5);
    m = chan_msg(1, `MTO_MSG_DELAY_RESP, 2);
    m.req = {OWN, 16'd2};
    put_rx(2, m);
    cfilt.push_back(cyc + 2);
    m = chan_msg(1, `MTO_MSG_SYNC, 3);
    put_rx(1, m);
    filt.push_back(cyc + 2);
    idle(20);
    expect_count(XC_FILTERED, filt, "candidate master on the reference port");
    expect_count(XC_FILTERED, cfilt, "reference master on the candidate port", 1);

    // Disabled: held cleared, records ignored, results kept
    cfg_cand_en = 0;
    idle(1);
    expect_flag(sts_cand_valid, model.out.sts_cand_valid, 0, "sts_cand_valid when disabled");
    sync1(4, ns_ts(1200, 2_000_000), 1300, 0, 0, 1);
    idle(6);
    dresp(1, ns_ts(1200, 500_000 + 700), 0, 1);
    idle(30);
    expect_count(XC_FILTERED, cfilt, "nothing counted while disabled", 1);
    expect_count(XC_STALE_DRESP, '{}, "no stale count while disabled", 1);
    expect_cand_mpd(1000 * U, "candidate mpd kept while disabled");
    check($signed(sts_cand_ofs) == 300 * U - 50, "dut sts_cand_ofs kept while disabled");

    // Enabled again: a fresh start needs a new delay pair
    cfg_cand_en = 1;
    idle(2);
    sync1(5, ns_ts(1200, 3_000_000), 1300, 0, 0, 1);
    idle(30);
    expect_flag(sts_cand_valid, model.out.sts_cand_valid, 0, "no candidate offset before a delay");
    expect_count(XC_OFFSETS, '{nc + 15}, "no candidate offset before a delay", 1);

    // Candidate on the reference port with the reference master gives the same offsets
    commit_restart();
    cfg_cand_port = cfg_ref_port;
    cfg_cand_master_id = MASTER;
    idle(1);
    expect_flag(sts_ref_valid, model.out.sts_ref_valid, 0, "sts_ref_valid cleared by a restart");
    mark();
    sync1(6, ns_ts(1200, 4_000_000), MS_NS);
    idle(10);
    dreq(2, ns_ts(1200, 4_500_000));
    idle(6);
    dresp(2, ns_ts(1200, 4_500_000 + SM_NS));
    idle(10);
    sync1(7, ns_ts(1200, 5_000_000), MS_NS);
    n = cyc;
    idle(30);
    expect_ofs('{n + 15}, '{OFS_U}, "reference offset with a shared port");
    expect_cand_ofs('{n + 15}, '{OFS_U}, "candidate offset with a shared port");
    cfg_asym = '0;
    cfg_cand_en = 0;
    cfg_cand_port = 3'd2;
    cfg_cand_master_id = CAND_MASTER;
    if (cfg_own_clock_id != OWN) commit_restart();
    end_test("candidate channel");
  endtask

  // Random exchange traffic, one stream per channel (0 reference, 1 candidate)
  typedef struct {
    longint due;
    msg_t   m;
  } resp_t;

  typedef struct {
    longint      master_ns;
    longint      theta_u;
    longint      delay_u;
    logic [15:0] seq;
    logic [15:0] dseq;
    bit          fup_valid;
    msg_t        fup;
    resp_t       resp[$];
    longint      next_slot;
    longint      dreq_at;
    int          lost_pct;
    int          late_pct;
    int          dup_pct;
    int          burst_pct;
  } stream_t;

  stream_t st[2];
  longint epoch_base;
  int epoch_period;

  // Totals over every random stream
  longint tot_evict, tot_expire, tot_late, tot_overwrite, tot_cand_ofs, tot_stale;
  longint tot_epoch_record;

  // Epochs at least EPOCH_GAP cycles apart, so that their DREQ_EXPIRE pulses never meet
  localparam int EPOCH_GAP = 16;
  longint last_epoch;
  bit table_record;

  function automatic bit chance(int percent);
    return ($urandom_range(0, 99) < percent);
  endfunction

  // Periodic epochs, and now and then one in the cycle of a Delay_Req or Delay_Resp
  function automatic bit epoch_due();
    longint r;
    r = (cyc - epoch_base) % epoch_period;
    if (cyc < epoch_base) return 0;
    if (r == 0) return 1;
    return table_record && chance(
        5
    ) && cyc - last_epoch >= EPOCH_GAP && epoch_period - r >= EPOCH_GAP;
  endfunction

  function automatic int stream_port(int ch);
    return ch ? int'(cfg_cand_port) : int'(cfg_ref_port);
  endfunction

  // Master time of the next Sync, sometimes close to a second boundary
  function automatic ts_t next_master_time(int ch);
    st[ch].master_ns += $urandom_range(100_000, 2_000_000);
    if (chance(10))
      st[ch].master_ns = (st[ch].master_ns / 1_000_000_000 + 1) * 1_000_000_000 - $urandom_range(
          0, 3000
      );
    return ns_ts(st[ch].master_ns / 1_000_000_000, st[ch].master_ns % 1_000_000_000);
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

  // Pending step on a record, mostly zero or small, sometimes any 48-bit value
  function automatic logic [47:0] random_pstep();
    case ($urandom_range(
        0, 19
    ))
      0: return {$urandom(), $urandom()};
      1, 2: return 48'(longint'($urandom_range(0, 1 << 30)) - (longint'(1) << 29)) << 4;
      3, 4, 5, 6, 7: return 48'($urandom_range(0, 1 << 20)) - 48'(1 << 19);
      default: return 48'd0;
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

  // Give a held message the identity of its channel now
  function automatic msg_t restamp(int ch, msg_t m);
    msg_t g;
    g = chan_msg(ch, m.mt, m.seq);
    m.dom = g.dom;
    m.src = g.src;
    m.req = g.req;
    m.gen = g.gen;
    m.cgen = g.cgen;
    return m;
  endfunction

  task automatic stream_init(int ch);
    st[ch].master_ns = 64'd1_000 * 1_000_000_000 + $urandom_range(0, 999_999_999);
    st[ch].theta_u = $urandom_range(0, 2_000_000) - 1_000_000;
    st[ch].delay_u = $urandom_range(50_000, 5_000_000);
    st[ch].seq = $urandom();
    st[ch].dseq = $urandom();
    st[ch].fup_valid = 0;
    st[ch].resp.delete();
    st[ch].next_slot = cyc + 4;
    st[ch].dreq_at   = cyc + $urandom_range(10, 200);
    st[ch].lost_pct  = $urandom_range(0, 15);
    st[ch].late_pct  = $urandom_range(0, 30);
    st[ch].dup_pct   = $urandom_range(0, 10);
    st[ch].burst_pct = $urandom_range(0, 40);
  endtask

  // Answer to a Delay_Req: lost, in time, late or twice
  task automatic queue_resp(int ch, msg_t m);
    resp_t r;
    r.m = m;
    if (chance(st[ch].lost_pct)) return;
    r.due = cyc + (chance(st[ch].late_pct) ? $urandom_range(300, 1500) : $urandom_range(6, 300));
    st[ch].resp.push_back(r);
    if (chance(st[ch].dup_pct)) begin
      r.due = r.due + $urandom_range(4, 400);
      st[ch].resp.push_back(r);
    end
    while (st[ch].resp.size() > 24) st[ch].resp.delete(0);
  endtask

  // Messages of one channel's port in this cycle
  task automatic stream_step(int ch);
    msg_t m;
    ts_t t0, t1;
    wide_t err;
    int port, pick;
    port = stream_port(ch);

    // The candidate stays quiet while it shares the reference port
    if (ch == 1 && cfg_cand_port == cfg_ref_port) return;

    // RX messages at least 4 cycles apart
    pick = -1;
    foreach (st[ch].resp[i])
      if (st[ch].resp[i].due <= cyc) begin
        pick = i;
        break;
      end
    if (cyc >= st[ch].next_slot && cyc - last_commit >= COMMIT_CLEAR) begin
      if (st[ch].fup_valid && chance(60)) begin
        m = restamp(ch, st[ch].fup);
        last_done = cyc;
        put_rx(port, m);
        st[ch].fup_valid = 0;
      end else if (pick >= 0 && chance(70)) begin
        m = restamp(ch, st[ch].resp[pick].m);
        table_record = 1;
        if (chance(3)) m.seq = m.seq + 1;
        if (chance(4)) m = spoil(m, 0);
        last_done = cyc;
        put_rx(port, m);
        st[ch].resp.delete(pick);
      end else begin
        st[ch].seq = st[ch].seq + (chance(4) ? 16'($urandom_range(2, 5)) : 16'd1);
        t1 = next_master_time(ch);
        err = path_error(1);
        m = chan_msg(ch, `MTO_MSG_SYNC, st[ch].seq);
        m.corr = random_corr();
        m.pstep = random_pstep();
        m.ts = ts_add(
            t1,
            wide_t'(st[ch].delay_u + st[ch].theta_u) + err + wide_t'($signed(
                m.corr
            )) - wide_t'($signed(
                m.pstep))
        );
        if (chance(50)) begin
          m.flags = 16'h0200;
          st[ch].fup_valid = 1;
          st[ch].fup = chan_msg(ch, `MTO_MSG_FOLLOW_UP, chance(5) ? st[ch].seq + 1 : st[ch].seq);
          st[ch].fup.body = wire_ts(t1);
          st[ch].fup.corr = random_corr();
          st[ch].fup.pstep = random_pstep();
          m.ts = ts_add(m.ts, wide_t'($signed(st[ch].fup.corr)));
          if (chance(3)) commit_pending = 1;
        end else begin
          m.body = wire_ts(t1);
          last_done = cyc;
        end
        if (chance(5)) m = spoil(m, 0);
        put_rx(port, m);
      end
      st[ch].next_slot = cyc + (chance(50) ? $urandom_range(4, 6) : $urandom_range(7, 60));
    end

    // Delay_Req on the TX stream, away from the epochs
    if (cyc >= st[ch].dreq_at) begin
      table_record = 1;
      if (!chance(3)) st[ch].dseq = st[ch].dseq + 1;
      m = chan_msg(ch, `MTO_MSG_DELAY_REQ, st[ch].dseq);
      m.pstep = random_pstep();
      t0 = next_master_time(ch);
      m.ts = ts_add(t0, wide_t'(st[ch].theta_u) - wide_t'($signed(m.pstep)));
      if (chance(4)) m = spoil(m, 1);
      if (chance(2)) commit_pending = 1;
      put_tx(port, m);
      t1 = ts_add(t0, wide_t'(st[ch].delay_u) + path_error(1));
      m = chan_msg(ch, `MTO_MSG_DELAY_RESP, st[ch].dseq);
      m.corr = random_corr();
      m.pstep = random_pstep();
      m.body = wire_ts(ts_add(t1, wide_t'($signed(m.corr))));
      queue_resp(ch, m);
      st[ch].dreq_at = cyc +
          (chance(st[ch].burst_pct) ? $urandom_range(1, 12) : $urandom_range(20, 400));
    end
  endtask

  // Hold a commit until no pair has been completed for quiet cycles (+quiet=N, none by default)
  int quiet = 0;
  bit commit_pending;
  longint last_done;
  longint last_commit;

  // No completing record in the commit cycle and the 4 after it, as in the core
  localparam int COMMIT_CLEAR = 5;

  // The model reads EXCH_TIMEOUT in the epoch cycle and the core one cycle later, so keep
  // epochs out of the cycles just before a commit
  localparam int EPOCH_CLEAR = 3;
  longint tot_commits, tot_restarts, tot_lat_commits, tot_in_sync, tot_in_dreq;
  longint tot_fup_released, tot_dresp_released;

  function automatic logic [31:0] new_latency(logic [31:0] old);
    longint v;
    if (chance(30)) return 32'($urandom_range(0, 32'h0FFF_FFFF));
    v = longint'(old) + $urandom_range(0, 80) - 40;
    if (v < 0) v = 0;
    if (v > 32'h0FFF_FFFF) v = 32'h0FFF_FFFF;
    return 32'(v);
  endfunction

  // New active bank at a commit
  task automatic random_commit();
    logic [2:0] old_ref, old_cand;
    logic [7:0] old_domain;
    logic [63:0] old_own;
    logic [79:0] old_master, old_cand_master;
    logic old_en;
    old_ref = cfg_ref_port;
    old_cand = cfg_cand_port;
    old_domain = cfg_domain;
    old_own = cfg_own_clock_id;
    old_master = cfg_master_id;
    old_cand_master = cfg_cand_master_id;
    old_en = cfg_cand_en;
    tot_commits++;
    tot_in_sync += st[0].fup_valid + st[1].fup_valid;
    tot_in_dreq += (st[0].resp.size() > 0) + (st[1].resp.size() > 0);
    cfg_gen = cfg_gen + 1;

    // Identity, now and then
    if (chance(15)) cfg_ref_port = $urandom_range(0, P - 1);
    if (chance(4)) cfg_domain = cfg_domain ^ 8'h01;
    if (chance(4)) cfg_master_id = cfg_master_id ^ 80'h1;
    if (chance(4)) cfg_own_clock_id = cfg_own_clock_id ^ 64'h1;

    // Settings that keep the channels running
    if (chance(30)) cfg_dly_filt = $urandom_range(0, 8);
    if (chance(30)) cfg_dly_gate = chance(70) ? $urandom_range(1000, 2_000_000) : 0;
    if (chance(30)) cfg_ofs_gate = chance(70) ? $urandom_range(1000, 2_000_000) : 0;
    if (chance(30)) cfg_reseed_cnt = $urandom_range(0, 6);
    if (chance(40)) cfg_exch_timeout = chance(30) ? 16'd0 : 16'($urandom_range(1, 6));
    if (chance(15)) cfg_cand_en = chance(80);
    if (chance(15)) cfg_cand_port = $urandom_range(0, P - 1);
    if (cfg_cand_port == cfg_ref_port)
      cfg_cand_master_id = chance(50) ? cfg_master_id : CAND_MASTER;
    else cfg_cand_master_id = CAND_MASTER;
    if (chance(20))
      for (int p = 0; p < P; p++) cfg_asym[32*p+:32] = $urandom_range(0, 200_000) - 100_000;

    // Latencies of the channel ports and of others
    if (chance(60)) begin
      tot_lat_commits++;
      repeat ($urandom_range(1, 3)) begin
        int p;
        p = chance(70) ? (chance(50) ? int'(cfg_ref_port) : int'(cfg_cand_port)) :
            $urandom_range(0, P - 1);
        if (chance(80)) cfg_rx_lat[32*p+:32] = new_latency(cfg_rx_lat[32*p+:32]);
        if (chance(80)) cfg_tx_lat[32*p+:32] = new_latency(cfg_tx_lat[32*p+:32]);
      end
    end

    if (cfg_ref_port != old_ref || cfg_domain != old_domain || cfg_own_clock_id != old_own ||
        cfg_master_id != old_master)
      tot_restarts++;
    else if (cfg_cand_en && (cfg_cand_port != old_cand || cfg_cand_master_id != old_cand_master ||
                             cfg_cand_en != old_en))
      tot_restarts++;
  endtask

  task automatic t_random(int cycles, int seed);
    int junk_pct, change_per;
    msg_t   m;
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
    cfg_exch_timeout = chance(30) ? 16'd0 : 16'($urandom_range(1, 6));
    cfg_cand_en = chance(85);
    cfg_cand_port = 3'd2;
    cfg_cand_master_id = CAND_MASTER;
    for (int p = 0; p < P; p++) cfg_asym[32*p+:32] = $urandom_range(0, 200_000) - 100_000;
    for (int p = 0; p < P; p++) begin
      cfg_rx_lat[32*p+:32] = $urandom_range(0, 32'h0FFF_FFFF);
      cfg_tx_lat[32*p+:32] = $urandom_range(0, 32'h0FFF_FFFF);
    end
    commit_pending = 0;
    last_done = cyc;
    last_commit = cyc;
    stream_init(0);
    stream_init(1);
    epoch_period = chance(50) ? $urandom_range(100, 600) : $urandom_range(600, 4000);
    epoch_base = cyc + $urandom_range(0, epoch_period - 1);
    junk_pct = $urandom_range(2, 30);
    change_per = $urandom_range(2000, 20000);
    start = cyc;
    last_epoch = cyc;
    while (cyc - start < cycles) begin
      // Commit, lone candidate changes and re-seed
      if ($urandom_range(0, change_per - 1) == 0) commit_pending = 1;
      if (commit_pending && cyc - last_done >= quiet && cyc - last_commit >= 14 &&
          cyc - last_epoch >= EPOCH_CLEAR) begin
        random_commit();
        commit_pending = 0;
        last_commit = cyc;
      end else if ($urandom_range(0, 9 * change_per) == 0) begin
        if (chance(50)) cfg_cand_en = ~cfg_cand_en;
        else cfg_cand_port = $urandom_range(0, P - 1);
      end
      if ($urandom_range(0, 1999) == 0) nx_reseed = 1;

      // Channel streams, then the epoch
      table_record = 0;
      stream_step(0);
      stream_step(1);
      if (epoch_due()) begin
        nx_epoch   = 1;
        last_epoch = cyc;
        tot_epoch_record += table_record;
      end

      // Junk on every port, spoiled where a channel would use it
      for (int p = 0; p < P; p++) begin
        bit used;
        used = (p == cfg_ref_port) || (p == cfg_cand_port);
        if (chance(junk_pct) && !nx_rx_valid[p]) begin
          m = good_msg(4'($urandom_range(0, 15)), $urandom());
          m.body = {$urandom(), $urandom(), $urandom()};
          m.ts = {$urandom(), $urandom(), $urandom()};
          m.flags = $urandom();
          m.pstep = random_pstep();
          if (used && m.mt inside {`MTO_MSG_SYNC, `MTO_MSG_FOLLOW_UP, `MTO_MSG_DELAY_RESP})
            m = spoil(m, 0);
          put_rx(p, m);
        end
        if (chance(junk_pct / 2) && !nx_tx_valid[p]) begin
          m = good_msg(4'($urandom_range(0, 15)), $urandom());
          m.ts = ts_add(next_master_time(0), 0);
          m.pstep = random_pstep();
          if (used && m.mt == `MTO_MSG_DELAY_REQ) m = spoil(m, 1);
          put_tx(p, m);
        end
      end
      step();
      if ((cyc - start) % 50000 == 0)
        $display(
            "tb_exchm: cycle %0d, offsets %0d and %0d, delays %0d, mismatching cycles %0d",
            cyc,
            model.ref_chan.n_offsets,
            model.cand_chan.n_offsets,
            model.ref_chan.n_delays,
            mismatches
        );
    end
    tot_evict += model.ref_chan.n_evict + model.cand_chan.n_evict;
    tot_expire += model.ref_chan.n_expire + model.cand_chan.n_expire;
    tot_late += model.ref_chan.n_late + model.cand_chan.n_late;
    tot_overwrite += model.ref_chan.n_overwrite + model.cand_chan.n_overwrite;
    tot_cand_ofs += model.cand_chan.n_offsets;
    tot_fup_released += model.ref_chan.n_fup_released + model.cand_chan.n_fup_released;
    tot_dresp_released += model.ref_chan.n_dresp_released + model.cand_chan.n_dresp_released;
    tot_stale += seen_cnt_cycle[1][XC_STALE_DRESP].size();
    tot_stale += seen_ccnt_cycle[1][XC_STALE_DRESP].size();
    $display("tb_exchm: seed %0d done, offsets %0d and %0d, evictions %0d, expiries %0d, late %0d",
             seed, model.ref_chan.n_offsets, model.cand_chan.n_offsets,
             model.ref_chan.n_evict + model.cand_chan.n_evict,
             model.ref_chan.n_expire + model.cand_chan.n_expire,
             model.ref_chan.n_late + model.cand_chan.n_late);
    $display("tb_exchm: counters %p, candidate %p", dut_cnt, dut_ccnt);
    $display("tb_exchm: seed %0d generation changes %0d and %0d", seed, model.ref_chan.n_regen,
             model.cand_chan.n_regen);
    $display("tb_exchm: seed %0d released Follow_Up %0d, Delay_Resp %0d", seed,
             model.ref_chan.n_fup_released + model.cand_chan.n_fup_released,
             model.ref_chan.n_dresp_released + model.cand_chan.n_dresp_released);
    check(model.n_offsets > 10, $sformatf("random seed %0d produced offsets", seed));
    cfg_cand_en = 0;
    end_test($sformatf("random seed %0d", seed));
  endtask

  task automatic run_all();
    int only;
    int streams;
    model.trace = $test$plusargs("trace");
    void'($value$plusargs("quiet=%d", quiet));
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
    t_pstep();
    t_dreq_table();
    t_dreq_expire();
    t_dreq_epoch_order();
    t_candidate();
    base_config();

    // Random streams, four in the CI subset
    streams = $test$plusargs("short") ? 4 : 24;
    for (int s = 1; s <= streams; s++) t_random(100_000, s);
    $display("tb_exchm: %0d random streams", streams);
    $display("tb_exchm: random totals: evictions %0d, expiries %0d, late answers %0d", tot_evict,
             tot_expire, tot_late);
    $display("tb_exchm: random totals: overwrites %0d, stale answers %0d, candidate offsets %0d",
             tot_overwrite, tot_stale, tot_cand_ofs);
    $display("tb_exchm: random totals: epochs with a Delay_Req or Delay_Resp %0d",
             tot_epoch_record);
    $display("tb_exchm: random totals: commits %0d, with a restart %0d, with latencies %0d",
             tot_commits, tot_restarts, tot_lat_commits);
    $display("tb_exchm: random totals: Follow_Up due at a commit %0d, Delay_Resp due %0d",
             tot_in_sync, tot_in_dreq);
    $display("tb_exchm: random totals: released Follow_Up %0d, Delay_Resp %0d",
             tot_fup_released, tot_dresp_released);
    check(tot_restarts > 0 && tot_lat_commits > 0 && tot_fup_released > 0 &&
              tot_dresp_released > 0,
          "random commits restart, shift latencies and release old entries");
    check(
        tot_evict > 0 && tot_expire > 0 && tot_late > 0 && tot_overwrite > 0 &&
              tot_stale > 0 && tot_cand_ofs > 0 && tot_epoch_record > 0,
        "random streams evict, expire, answer late, overwrite and feed the candidate");
  endtask

  initial begin
    model = new(P);
    nx_rx_valid = '0;
    nx_tx_valid = '0;
    nx_reseed = 0;
    nx_epoch = 0;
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
