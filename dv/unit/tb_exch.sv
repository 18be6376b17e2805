// Marettimo-PTP exchange unit testbench

`include "mto_defs.vh"

module tb_exch;

  timeunit 1ns; timeprecision 1ps;

  localparam int P = 4;
  localparam int RXR_W = `MTO_RXR_W;
  localparam int TXR_W = `MTO_TXR_W;
  localparam int PSTEP_W = `MTO_PSTEP_W;
  localparam int CNT_W = 10;
  localparam int ENTRIES = 4;
  localparam int MAX_CYCLES = 2000000;

  typedef logic signed [127:0] i128_t;

  localparam i128_t Q_PER_NS = 128'sd65536;
  localparam i128_t Q_PER_SEC = 128'sd65536000000000;

  // Message identities
  localparam logic [63:0] MASTER_CLOCK = 64'h0011_22FF_FE33_4455;
  localparam logic [15:0] MASTER_PORT = 16'd1;
  localparam logic [63:0] CAND_CLOCK = 64'h0066_77FF_FE88_99AA;
  localparam logic [15:0] CAND_PORT = 16'd3;
  localparam logic [63:0] OWN_CLOCK = 64'hAABB_CCFF_FEDD_EE00;

  // Counter slots
  localparam int K_FILT = 0;
  localparam int K_STALE_FUP = 1;
  localparam int K_STALE_DRESP = 2;
  localparam int K_GAP = 3;
  localparam int K_DLY_OUT = 4;
  localparam int K_OFS_OUT = 5;
  localparam int K_RESEED = 6;
  localparam int K_OFS = 7;
  localparam int K_EVICT = 8;
  localparam int K_EXPIRE = 9;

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
  logic               cfg_cand_en = 1'b0;
  logic [        2:0] cfg_cand_port = 3'd2;
  logic [       79:0] cfg_cand_master_id = {CAND_CLOCK, CAND_PORT};
  logic [       15:0] cfg_exch_timeout = '0;
  logic [   32*P-1:0] cfg_rx_lat = '0;
  logic [   32*P-1:0] cfg_tx_lat = '0;
  logic               epoch = 1'b0;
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
  logic [  CNT_W-1:0] cnt_inc;
  logic               cand_ofs_valid;
  logic               sts_cand_valid;
  logic [       63:0] sts_cand_ofs;
  logic [       31:0] sts_cand_mpd;
  logic               sts_ref_valid;
  logic [  CNT_W-1:0] cand_cnt_inc;

  `include "unit/tb_exch_dut.svh"

  always #1.28 clk = ~clk;

  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int model_checks = 0;
  int mismatches_shown = 0;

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

  // Fixed-point helpers

  function automatic i128_t sext64(input logic [63:0] v);
    return i128_t'($signed(v));
  endfunction

  function automatic i128_t sext_pstep(input logic [PSTEP_W-1:0] v);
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

  function automatic i128_t sat_mpd(input i128_t v);
    if (v < 0) return 0;
    if (v > 128'sd4294967295) return 128'sd4294967295;
    return v;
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

  // X = A - B - C + Q with the two-second limit
  function automatic void pair_diff(input logic [95:0] a, input logic [95:0] b, input i128_t c,
                                    input i128_t q, output bit big, output i128_t x,
                                    output logic [31:0] big_sec, output logic [31:0] big_ns);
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
    x      = wrap64(d - c + q);
  endfunction

  // Model one channel from the DUT inputs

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
    EV_MPDF,
    EV_SHIFT,
    EV_EVICT,
    EV_EXPIRE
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
    bit    shift;
    i128_t value;
  } sample_t;

  typedef struct {
    bit          valid;
    logic [15:0] seq;
    logic [93:0] t3;
    i128_t       p3;
    int          age;
    longint      stamp;
    bit          old;
  } entry_t;

  // What a channel sees in one cycle
  typedef struct {
    bit               active;
    bit               change;
    bit               step;
    i128_t            rx_lat_step;
    i128_t            tx_lat_step;
    int               port;
    logic [79:0]      master_id;
    logic [7:0]       domain;
    logic [7:0]       gen;
    logic [63:0]      own_clock;
    i128_t            asym;
    logic [31:0]      dly_gate;
    logic [31:0]      ofs_gate;
    logic [7:0]       reseed_cnt;
    logic [3:0]       dly_filt;
    logic [15:0]      timeout;
    bit               reseed;
    bit               epoch;
    bit               rx_valid;
    logic [RXR_W-1:0] rx;
    bit               tx_valid;
    logic [TXR_W-1:0] tx;
  } view_t;

  // What a channel shows in one cycle
  typedef struct {
    logic [CNT_W-1:0] cnt_inc;
    logic             ofs_valid;
    logic [63:0]      ofs;
    logic [63:0]      sts_ofs;
    logic [31:0]      sts_mpd;
    logic             big;
    logic [31:0]      big_sec;
    logic [31:0]      big_ns;
    logic             sts_valid;
  } shown_t;

  class chan_model;
    string          name;
    bit             has_big;
    event_t         events         [      $];
    sample_t        samples        [      $];

    // Pairing state
    bit             hs_valid;
    bit             hs_old;
    logic    [15:0] hs_seq;
    logic    [93:0] hs_t2;
    i128_t          hs_corr;
    i128_t          hs_p2;
    bit             ls_valid;
    logic    [15:0] ls_seq;
    entry_t         dreq           [ENTRIES];
    longint         stamp;

    // Filter and gate state
    bit             ms_valid;
    i128_t          ms;
    bit             mpd_ok;
    i128_t          mpd_f;
    i128_t          pred;
    bit             dly_seed;
    int             dly_count;
    bit             ofs_seed;
    int             ofs_count;
    int             backlog;
    int             expire_backlog;
    i128_t          asym_seen      [     16];

    // Status as seen at the outputs
    i128_t          sts_ofs;
    i128_t          mpd_f_shown;
    bit             big;
    logic    [31:0] big_sec;
    logic    [31:0] big_ns;
    bit             ofs_seen;
    bit             ofs_live;

    // Age of the last offset in epochs, and whether an offset came since the last epoch
    int             ofs_age;
    bit             ofs_fresh;
    bit             epoch_prev;

    // Observed pulses for the directed checks
    int             obs_cnt        [  CNT_W];
    i128_t          obs_ofs        [      $];
    int             obs_ofs_cycle  [      $];
    int             cnt_cycle      [  CNT_W] [$];
    int             valid_rise     [      $];
    int             valid_fall     [      $];
    bit             valid_last;

    function new(input string n, input bit b);
      name    = n;
      has_big = b;
      reset();
    endfunction

    function void restart();
      hs_valid       = 0;
      hs_old         = 0;
      ls_valid       = 0;
      ms_valid       = 0;
      mpd_ok         = 0;
      dly_seed       = 1;
      dly_count      = 0;
      ofs_seed       = 1;
      ofs_count      = 0;
      backlog        = 0;
      expire_backlog = 0;
      ofs_seen       = 0;
      ofs_live       = 0;
      ofs_age        = 0;
      ofs_fresh      = 0;
      for (int i = 0; i < ENTRIES; i++) dreq[i].valid = 0;
    endfunction

    function void reset();
      restart();
      events.delete();
      samples.delete();
      stamp       = 0;
      valid_last  = 0;
      epoch_prev  = 0;
      mpd_f       = 0;
      pred        = 0;
      sts_ofs     = 0;
      mpd_f_shown = 0;
      big         = 0;
      big_sec     = 0;
      big_ns      = 0;
    endfunction

    function void post(input int due, input ev_kind_t kind, input i128_t value = 0,
                       input logic flag = 0, input logic [31:0] sec = 0, input logic [31:0] ns = 0);
      event_t e;
      e.due   = due;
      e.kind  = kind;
      e.value = value;
      e.flag  = flag;
      e.sec   = sec;
      e.ns    = ns;
      events.push_back(e);
    endfunction

    function int valid_entries();
      int n = 0;
      for (int i = 0; i < ENTRIES; i++) n += int'(dreq[i].valid);
      return n;
    endfunction

    // Gate decisions scheduled for this cycle
    function void decide(input int c, input view_t v);
      sample_t s;
      i128_t d, o, q;
      int limit;
      limit = (v.reseed_cnt == 0) ? 1 : int'(v.reseed_cnt);
      for (int i = 0; i < samples.size(); i++) begin
        if (samples[i].decide != c) continue;
        s = samples[i];
        samples.delete(i);
        i--;
        if (s.shift) begin
          mpd_f = mpd_f + s.value;
          post(c + 2, EV_SHIFT, mpd_f);
        end else if (s.delay) begin
          d = s.value - mpd_f;
          if (dly_seed) begin
            mpd_f     = s.value;
            mpd_ok    = 1;
            dly_seed  = 0;
            dly_count = 0;
            post(c + 2, EV_MPDF, mpd_f);
          end else if (outlier(d, v.dly_gate)) begin
            post(c + 1, EV_DLY_OUT);
            dly_count++;
            if (dly_count >= limit) begin
              dly_seed  = 1;
              dly_count = 0;
              post(c + 1, EV_RESEED);
            end
          end else begin
            mpd_f     = mpd_f + rsh(d, int'(v.dly_filt));
            dly_count = 0;
            if (mpd_f != wrap64(mpd_f)) $fatal(1, "tb_exch: model mpd_f left 64 bits");
            post(c + 2, EV_MPDF, mpd_f);
          end
        end else if (mpd_ok) begin
          // ASYM is read seven cycles after the record
          o = wrap64(s.value - mpd_f - asym_seen[(s.decide-7)%16]);
          q = o - pred;
          if (ofs_seed || !outlier(q, v.ofs_gate)) begin
            ofs_seed  = 0;
            ofs_count = 0;
            pred      = o;
            post(c + 1, EV_OFS, o);
          end else begin
            post(c + 1, EV_OFS_OUT);
            ofs_count++;
            if (ofs_count >= limit) begin
              ofs_seed  = 1;
              ofs_count = 0;
              post(c + 1, EV_RESEED);
            end
          end
        end
      end
    endfunction

    function void sync_done(input int c, input view_t v, input bit is_big, input i128_t x,
                            input logic [31:0] b_sec, input logic [31:0] b_ns);
      sample_t s;
      post(c + 9, EV_BIG, 0, is_big, b_sec, b_ns);
      if (is_big) begin
        ms_valid = 0;
        return;
      end
      ms_valid = 1;
      ms       = x;
      s.decide = c + 14;
      s.delay  = 0;
      s.shift  = 0;
      s.value  = x;
      samples.push_back(s);
    endfunction

    // Records and epoch of this cycle
    function void records(input int c, input view_t v);
      logic [RXR_W-1:0] rx;
      logic [TXR_W-1:0] tx;
      bit rx_used, rx_pass, tx_used, tx_pass;
      bit is_sync, is_fup, is_dresp, two_step, is_big;
      logic [15:0] flags, seq, tx_seq;
      logic [31:0] b_sec, b_ns;
      i128_t x, corr, p_rx;
      int hit, slot;
      rx = v.rx;
      tx = v.tx;
      is_sync = rx[`MTO_PR_MSG_TYPE] == `MTO_MSG_SYNC;
      is_fup = rx[`MTO_PR_MSG_TYPE] == `MTO_MSG_FOLLOW_UP;
      is_dresp = rx[`MTO_PR_MSG_TYPE] == `MTO_MSG_DELAY_RESP;
      rx_used = v.rx_valid && (is_sync || is_fup || is_dresp);
      rx_pass  = (rx[`MTO_PR_DOMAIN] == v.domain) && (rx[`MTO_RXR_GEN] == v.gen) &&
                 (rx[`MTO_RXR_CFG_GEN] == v.gen) && (rx[`MTO_PR_SRC_ID] == v.master_id) &&
                 (!is_dresp || (rx[`MTO_PR_REQ_ID] == {v.own_clock, 16'(v.port + 1)}));
      tx_used = v.tx_valid && (tx[`MTO_TXR_MSG_TYPE] == `MTO_MSG_DELAY_REQ);
      tx_pass  = (tx[`MTO_TXR_DOMAIN] == v.domain) && (tx[`MTO_TXR_GEN] == v.gen) &&
                 (tx[`MTO_TXR_CFG_GEN] == v.gen);
      if (rx_used && !rx_pass) post(c + 2, EV_FILT);
      if (tx_used && !tx_pass) post(c + 2, EV_FILT);
      seq      = rx[`MTO_PR_SEQ_ID];
      flags    = rx[`MTO_PR_FLAGS];
      two_step = flags[`MTO_FLAG_TWO_STEP];
      corr     = sext64(rx[`MTO_PR_CORR]);
      p_rx     = sext_pstep(rx[`MTO_RXR_PSTEP]);

      // RX record, a Delay_Resp against the table as it was before this cycle
      if (rx_used && rx_pass) begin
        if (is_sync) begin
          if (ls_valid && (seq != 16'(ls_seq + 1))) post(c + 3, EV_GAP);
          ls_valid = 1;
          ls_seq   = seq;
          hs_valid = two_step;
          hs_old   = 0;
          hs_seq   = seq;
          hs_t2    = rx[`MTO_RXR_TS];
          hs_corr  = corr;
          hs_p2    = p_rx;
          if (!two_step) begin
            pair_diff(opd_ts(rx[`MTO_RXR_TS]), opd_wire(rx[`MTO_PR_BODY_TS]), corr, p_rx, is_big, x,
                      b_sec, b_ns);
            sync_done(c, v, is_big, x, b_sec, b_ns);
          end
        end else if (is_fup) begin
          if (hs_valid && (hs_seq == seq)) begin
            hs_valid = 0;
            if (!hs_old) begin
              pair_diff(opd_ts(hs_t2), opd_wire(rx[`MTO_PR_BODY_TS]), hs_corr + corr, hs_p2, is_big,
                        x, b_sec, b_ns);
              sync_done(c, v, is_big, x, b_sec, b_ns);
            end
          end else begin
            post(c + 3, EV_STALE_FUP);
          end
        end else begin
          hit = -1;
          for (int i = 0; i < ENTRIES; i++) if (dreq[i].valid && (dreq[i].seq == seq)) hit = i;
          if ((hit >= 0) && dreq[hit].old) begin
            dreq[hit].valid = 0;
          end else if (hit >= 0) begin
            dreq[hit].valid = 0;
            pair_diff(opd_wire(rx[`MTO_PR_BODY_TS]), opd_ts(dreq[hit].t3), corr, -dreq[hit].p3,
                      is_big, x, b_sec, b_ns);
            if (!is_big && ms_valid) begin
              sample_t s;
              s.decide = c + 12;
              s.delay  = 1;
              s.shift  = 0;
              s.value  = (ms + x) >>> 1;
              samples.push_back(s);
            end
          end else begin
            post(c + 3, EV_STALE_DRESP);
          end
        end
      end

      // Epoch ages what the Delay_Resp left
      if (v.epoch) begin
        for (int i = 0; i < ENTRIES; i++) begin
          if (!dreq[i].valid) continue;
          dreq[i].age++;
          if ((v.timeout != 0) && (dreq[i].age >= int'(v.timeout))) begin
            dreq[i].valid = 0;
            post(c + 3, EV_EXPIRE);
          end
        end
      end

      // TX Delay_Req overwrites, fills or evicts
      if (tx_used && tx_pass) begin
        tx_seq = tx[`MTO_TXR_SEQ_ID];
        slot   = -1;
        for (int i = 0; i < ENTRIES; i++) if (dreq[i].valid && (dreq[i].seq == tx_seq)) slot = i;
        if (slot < 0) begin
          for (int i = ENTRIES - 1; i >= 0; i--) if (!dreq[i].valid) slot = i;
        end
        if (slot < 0) begin
          slot = 0;
          for (int i = 1; i < ENTRIES; i++) if (dreq[i].stamp < dreq[slot].stamp) slot = i;
          post(c + 3, EV_EVICT);
        end
        stamp++;
        dreq[slot].valid = 1;
        dreq[slot].seq   = tx_seq;
        dreq[slot].t3    = tx[`MTO_TXR_TS];
        dreq[slot].p3    = sext_pstep(tx[`MTO_TXR_PSTEP]);
        dreq[slot].age   = 0;
        dreq[slot].stamp = stamp;
        dreq[slot].old   = 0;
      end
    endfunction

    // Retire the pairing state and schedule the shift of mpd_f
    //
    // The shift takes the filter slot of a delay pair completed one cycle after the change.
    function void generation(input int c, input view_t v);
      sample_t s;
      hs_old   = 1;
      ms_valid = 0;
      for (int i = 0; i < ENTRIES; i++) dreq[i].old = 1;
      s.decide = c + 13;
      s.delay  = 0;
      s.shift  = 1;
      s.value  = (-(v.rx_lat_step + v.tx_lat_step)) >>> 1;
      samples.push_back(s);
    endfunction

    // Step by one cycle, returns -1 on a mismatch, 1 for a matching active cycle
    //
    // Outputs due now are compared first, then the restart, the gate decisions, the reseed
    // pulse and the records of the cycle are applied in that order, as in the channel.
    function int step(input int c, input view_t v, input shown_t o);
      logic [CNT_W-1:0] exp_cnt;
      bit exp_valid, exp_sts_valid, active, bad;
      i128_t exp_ofs, exp_mpd;
      int arrivals, expiries;
      exp_cnt   = 0;
      exp_valid = 0;
      exp_ofs   = 0;
      arrivals  = 0;
      expiries  = 0;
      exp_mpd   = sat_mpd(mpd_f_shown);
      for (int i = 0; i < events.size(); i++) begin
        if (events[i].due != c) continue;
        case (events[i].kind)
          EV_FILT:        arrivals++;
          EV_STALE_FUP:   exp_cnt[K_STALE_FUP] = 1;
          EV_STALE_DRESP: exp_cnt[K_STALE_DRESP] = 1;
          EV_GAP:         exp_cnt[K_GAP] = 1;
          EV_DLY_OUT:     exp_cnt[K_DLY_OUT] = 1;
          EV_OFS_OUT:     exp_cnt[K_OFS_OUT] = 1;
          EV_RESEED:      exp_cnt[K_RESEED] = 1;
          EV_EVICT:       exp_cnt[K_EVICT] = 1;
          EV_EXPIRE:      expiries++;
          EV_OFS: begin
            exp_cnt[K_OFS] = 1;
            exp_valid      = 1;
            exp_ofs        = events[i].value;
            sts_ofs        = events[i].value;
            ofs_seen       = 1;
          end
          EV_BIG: begin
            big = events[i].flag;
            if (events[i].flag) begin
              big_sec = events[i].sec;
              big_ns  = events[i].ns;
            end
          end
          EV_MPDF:        mpd_f_shown = events[i].value;
          EV_SHIFT:       mpd_f_shown = events[i].value;
          default:        ;
        endcase
        events.delete(i);
        i--;
      end
      arrivals += backlog;
      exp_cnt[K_FILT] = (arrivals != 0);
      backlog = arrivals - int'(exp_cnt[K_FILT]);
      if (backlog > 3) backlog = 3;
      expiries += expire_backlog;
      exp_cnt[K_EXPIRE] = (expiries != 0);
      expire_backlog = expiries - int'(exp_cnt[K_EXPIRE]);
      exp_sts_valid = exp_valid || ofs_live;

      // Compare
      active = (o.cnt_inc != 0) || (exp_cnt != 0) || o.ofs_valid || exp_valid;
      bad = (o.cnt_inc !== exp_cnt) || (o.ofs_valid !== exp_valid) ||
          (exp_valid && (sext64(o.ofs) != exp_ofs)) || (sext64(o.sts_ofs) != sts_ofs) ||
          (i128_t'({96'd0, o.sts_mpd}) != exp_mpd) || (o.sts_valid !== exp_sts_valid);
      if (has_big) bad = bad || (o.big !== big) || (o.big_sec !== big_sec) || (o.big_ns !== big_ns);
      if (bad && (mismatches_shown < 20)) begin
        mismatches_shown++;
        $display(
            "tb_exch: FAIL cycle %0d %s: cnt_inc %b exp %b, ofs_valid %0d exp %0d, ofs %0d exp %0d",
            c, name, o.cnt_inc, exp_cnt, o.ofs_valid, exp_valid, $signed(o.ofs), exp_ofs);
        $display("tb_exch:   sts_ofs %0d exp %0d, sts_mpd %0d exp %0d, valid %0d exp %0d",
                 $signed(o.sts_ofs), sts_ofs, o.sts_mpd, exp_mpd, o.sts_valid, exp_sts_valid);
        if (has_big)
          $display(
              "tb_exch:   big %0d/%0d/%0d exp %0d/%0d/%0d",
              o.big,
              $signed(
                  o.big_sec
              ),
              o.big_ns,
              big,
              $signed(
                  big_sec
              ),
              big_ns
          );
      end
      for (int k = 0; k < CNT_W; k++) begin
        obs_cnt[k] += int'(o.cnt_inc[k]);
        if (o.cnt_inc[k]) cnt_cycle[k].push_back(c);
      end
      if (o.sts_valid && !valid_last) valid_rise.push_back(c);
      if (!o.sts_valid && valid_last) valid_fall.push_back(c);
      valid_last = o.sts_valid;
      if (o.ofs_valid) begin
        obs_ofs.push_back(sext64(o.ofs));
        obs_ofs_cycle.push_back(c);
      end

      // Judge the offset age for the next cycle, then count the epoch the gate sees now
      //
      // The epoch reaches the gate one cycle late and counts only when no offset came out
      // since the epoch before it. An offset shown now has cleared the age.
      if (exp_valid) ofs_age = 0;
      ofs_live = !v.change && ofs_seen && ((v.timeout == 0) || (ofs_age < int'(v.timeout)));
      if (epoch_prev && !ofs_fresh && !exp_valid && (ofs_age < 65535)) ofs_age++;
      ofs_fresh  = exp_valid || (ofs_fresh && !epoch_prev);
      epoch_prev = v.epoch;

      // Restart drops everything in flight except the shift of an earlier generation change
      //
      // A dropped filter update never reaches mpd_f, so mpd_f goes back to the value shown.
      if (v.change) begin
        for (int i = 0; i < events.size(); i++) begin
          if (events[i].kind == EV_MPDF) mpd_f = mpd_f_shown;
          if (events[i].kind != EV_SHIFT) begin
            events.delete(i);
            i--;
          end
        end
        for (int i = 0; i < samples.size(); i++) begin
          if (!samples[i].shift) begin
            samples.delete(i);
            i--;
          end
        end
        restart();
      end else if (v.step) begin
        generation(c, v);
      end

      asym_seen[c%16] = v.asym;
      decide(c, v);

      if (v.reseed) begin
        dly_seed  = 1;
        dly_count = 0;
        ofs_seed  = 1;
        ofs_count = 0;
      end

      if (v.active) records(c, v);
      if (bad) return -1;
      return active ? 1 : 0;
    endfunction
  endclass

  chan_model            ref_model = new("reference", 1);
  chan_model            cand_model = new("candidate", 0);

  logic      [     7:0] prev_gen;
  logic      [     2:0] prev_ref;
  logic      [     2:0] prev_cand_port;
  logic                 prev_cand_en;
  logic      [     7:0] prev_domain;
  logic      [    79:0] prev_master_id;
  logic      [    79:0] prev_cand_master_id;
  logic      [    63:0] prev_own_clock;
  logic      [32*P-1:0] prev_rx_lat;
  logic      [32*P-1:0] prev_tx_lat;

  // Latency change of one port against the previous cycle
  function automatic i128_t lat_step(input logic [32*P-1:0] now, input logic [32*P-1:0] earlier,
                                     input int port);
    if (port >= P) return 0;
    return i128_t'({96'd0, now[32*port+:32]}) - i128_t'({96'd0, earlier[32*port+:32]});
  endfunction

  function automatic view_t make_view(input int port, input logic [79:0] master_id);
    view_t v;
    v.active      = 1;
    v.change      = 0;
    v.step        = 0;
    v.rx_lat_step = lat_step(cfg_rx_lat, prev_rx_lat, port);
    v.tx_lat_step = lat_step(cfg_tx_lat, prev_tx_lat, port);
    v.port        = port;
    v.master_id   = master_id;
    v.domain      = cfg_domain;
    v.gen         = cfg_gen;
    v.own_clock   = cfg_own_clock_id;
    v.asym        = (port < P) ? i128_t'($signed(cfg_asym[32*port+:32])) : 0;
    v.dly_gate    = cfg_dly_gate;
    v.ofs_gate    = cfg_ofs_gate;
    v.reseed_cnt  = cfg_reseed_cnt;
    v.dly_filt    = cfg_dly_filt;
    v.timeout     = cfg_exch_timeout;
    v.reseed      = 0;
    v.epoch       = epoch;
    v.rx_valid    = (port < P) ? s_rx_valid[port] : 0;
    v.rx          = (port < P) ? s_rx_rec[RXR_W*port+:RXR_W] : '0;
    v.tx_valid    = (port < P) ? s_tx_valid[port] : 0;
    v.tx          = (port < P) ? s_tx_rec[TXR_W*port+:TXR_W] : '0;
    return v;
  endfunction

  function automatic void tally(input int r);
    if (r < 0) failed++;
    if (r > 0) begin
      passed++;
      model_checks++;
    end
  endfunction

  always @(negedge clk) begin
    view_t  v;
    shown_t o;
    bit     gen_change;
    bit     shared_change;
    if (rst) begin
      ref_model.reset();
      cand_model.reset();
      prev_gen            <= 0;
      prev_ref            <= 0;
      prev_cand_port      <= 0;
      prev_cand_en        <= 0;
      prev_domain         <= 0;
      prev_master_id      <= 0;
      prev_cand_master_id <= 0;
      prev_own_clock      <= 0;
      prev_rx_lat         <= cfg_rx_lat;
      prev_tx_lat         <= cfg_tx_lat;
    end else begin
      gen_change = (cfg_gen != prev_gen);
      shared_change = (cfg_domain != prev_domain) || (cfg_own_clock_id != prev_own_clock);

      v = make_view(int'(cfg_ref_port), cfg_master_id);
      v.change = shared_change || (cfg_ref_port != prev_ref) || (cfg_master_id != prev_master_id);
      v.step = gen_change && !v.change;
      v.reseed = reseed;
      o.cnt_inc = cnt_inc;
      o.ofs_valid = ofs_valid;
      o.ofs = ofs;
      o.sts_ofs = sts_ofs;
      o.sts_mpd = sts_mpd;
      o.big = sts_ofs_big;
      o.big_sec = sts_big_sec;
      o.big_ns = sts_big_ns;
      o.sts_valid = sts_ref_valid;
      tally(ref_model.step(cycle, v, o));

      v = make_view(int'(cfg_cand_port), cfg_cand_master_id);
      v.active = cfg_cand_en;
      v.change = shared_change || (cfg_cand_port != prev_cand_port) ||
                 (cfg_cand_en != prev_cand_en) || (cfg_cand_master_id != prev_cand_master_id) ||
                 !cfg_cand_en;
      v.step = gen_change && !v.change;
      o.cnt_inc = cand_cnt_inc;
      o.ofs_valid = cand_ofs_valid;
      o.ofs = sts_cand_ofs;
      o.sts_ofs = sts_cand_ofs;
      o.sts_mpd = sts_cand_mpd;
      o.big = 0;
      o.big_sec = 0;
      o.big_ns = 0;
      o.sts_valid = sts_cand_valid;
      tally(cand_model.step(cycle, v, o));

      prev_gen            <= cfg_gen;
      prev_ref            <= cfg_ref_port;
      prev_cand_port      <= cfg_cand_port;
      prev_cand_en        <= cfg_cand_en;
      prev_domain         <= cfg_domain;
      prev_master_id      <= cfg_master_id;
      prev_cand_master_id <= cfg_cand_master_id;
      prev_own_clock      <= cfg_own_clock_id;
      prev_rx_lat         <= cfg_rx_lat;
      prev_tx_lat         <= cfg_tx_lat;
    end
  end

  // Build records and exchanges

  logic [15:0] seq_sync = 0;
  logic [15:0] seq_dreq = 0;
  logic [15:0] cand_seq_sync = 0;
  logic [15:0] cand_seq_dreq = 0;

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

  // Channel 0 is the reference, channel 1 the candidate
  function automatic int port_of(input int ch);
    return (ch == 0) ? int'(cfg_ref_port) : int'(cfg_cand_port);
  endfunction

  function automatic logic [RXR_W-1:0] rec_rx(
      input logic [3:0] msg, input logic [15:0] seq, input logic [79:0] body, input logic [93:0] ts,
      input logic [63:0] corr, input bit two_step = 0, input logic [PSTEP_W-1:0] pstep = '0,
      input int ch = 0);
    logic [RXR_W-1:0] r;
    r                   = '0;
    r[`MTO_PR_MSG_TYPE] = msg;
    r[`MTO_PR_DOMAIN]   = cfg_domain;
    r[`MTO_PR_FLAGS]    = two_step ? (16'd1 << `MTO_FLAG_TWO_STEP) : 16'd0;
    r[`MTO_PR_CORR]     = corr;
    r[`MTO_PR_SRC_ID]   = (ch == 0) ? cfg_master_id : cfg_cand_master_id;
    r[`MTO_PR_SEQ_ID]   = seq;
    r[`MTO_PR_BODY_TS]  = body;
    r[`MTO_PR_REQ_ID]   = {cfg_own_clock_id, 16'(port_of(ch) + 1)};
    r[`MTO_RXR_TS]      = ts;
    r[`MTO_RXR_GEN]     = cfg_gen;
    r[`MTO_RXR_CFG_GEN] = cfg_gen;
    r[`MTO_RXR_EVENT]   = (msg < 4'd4);
    r[`MTO_RXR_PSTEP]   = pstep;
    return r;
  endfunction

  function automatic logic [TXR_W-1:0] rec_tx(input logic [15:0] seq, input logic [93:0] ts,
                                              input logic [PSTEP_W-1:0] pstep = '0);
    logic [TXR_W-1:0] r;
    r                    = '0;
    r[`MTO_TXR_MSG_TYPE] = `MTO_MSG_DELAY_REQ;
    r[`MTO_TXR_DOMAIN]   = cfg_domain;
    r[`MTO_TXR_SEQ_ID]   = seq;
    r[`MTO_TXR_TS]       = ts;
    r[`MTO_TXR_GEN]      = cfg_gen;
    r[`MTO_TXR_CFG_GEN]  = cfg_gen;
    r[`MTO_TXR_PSTEP]    = pstep;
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
      epoch      = 1'b0;
    end
  endtask

  // Commit the active bank with a new generation, as the registers do
  //
  // Records of the new generation arrive no sooner than five cycles later.
  //
  // Commits are applied at epochs, so generation changes are far apart.
  int last_commit = -100;

  task automatic commit_slot();
    while (cycle - last_commit < 14) wait_cycles(1);
  endtask

  task automatic commit();
    commit_slot();
    cfg_gen     = cfg_gen + 8'd1;
    last_commit = cycle;
    wait_cycles(5);
  endtask

  // Commit new latencies of one port
  task automatic commit_lat(input int port, input i128_t rx_step, input i128_t tx_step);
    commit_slot();
    cfg_rx_lat[32*port+:32] = 32'(i128_t'({96'd0, cfg_rx_lat[32*port+:32]}) + rx_step);
    cfg_tx_lat[32*port+:32] = 32'(i128_t'({96'd0, cfg_tx_lat[32*port+:32]}) + tx_step);
    commit();
  endtask

  // Commit with a restart of both channels by a change of the domain and back
  task automatic commit_fresh();
    commit_slot();
    cfg_gen     = cfg_gen + 8'd1;
    cfg_domain  = cfg_domain + 8'd1;
    last_commit = cycle;
    wait_cycles(1);
    cfg_domain = cfg_domain - 8'd1;
    wait_cycles(1);
    drain();
  endtask

  // Restart both channels by a change of the domain and back
  task automatic restart_channels();
    cfg_domain = cfg_domain + 8'd1;
    wait_cycles(1);
    cfg_domain = cfg_domain - 8'd1;
    wait_cycles(1);
    drain();
  endtask

  function automatic int ref_port();
    return int'(cfg_ref_port);
  endfunction

  function automatic logic [15:0] next_sync_seq(input int ch);
    if (ch == 0) begin
      seq_sync = seq_sync + 16'd1;
      return seq_sync;
    end
    cand_seq_sync = cand_seq_sync + 16'd1;
    return cand_seq_sync;
  endfunction

  function automatic logic [15:0] next_dreq_seq(input int ch);
    if (ch == 0) begin
      seq_dreq = seq_dreq + 16'd1;
      return seq_dreq;
    end
    cand_seq_dreq = cand_seq_dreq + 16'd1;
    return cand_seq_dreq;
  endfunction

  // Sync pair for true offset and delay, master time t1 (2^-16 ns)
  //
  // The local TOD lags its final value by p2, which the record carries, so the
  // offset does not depend on p2.
  task automatic sync_pair(input i128_t t1, input i128_t offset, input i128_t delay,
                           input bit two_step = 1, input logic [63:0] corr_sync = 0,
                           input logic [63:0] corr_fup = 0, input int spacing = 10,
                           input int ch = 0, input i128_t p2 = 0);
    logic [79:0] t1_wire;
    logic [93:0] t2;
    logic [15:0] seq;
    t1_wire = wts(t1);
    t2      = ts94(q_wts(t1_wire) + offset + delay - p2);
    seq     = next_sync_seq(ch);
    if (two_step) begin
      put_rx(port_of(ch), rec_rx(`MTO_MSG_SYNC, seq, 80'd0, t2, corr_sync, 1, PSTEP_W'(p2), ch));
      wait_cycles(spacing);
      put_rx(port_of(ch), rec_rx(`MTO_MSG_FOLLOW_UP, seq, t1_wire, 94'd0, corr_fup, 0, '0, ch));
    end else begin
      put_rx(port_of(ch), rec_rx(`MTO_MSG_SYNC, seq, t1_wire, t2, corr_sync, 0, PSTEP_W'(p2), ch));
    end
    wait_cycles(spacing);
  endtask

  // Delay pair for true offset and delay, slave time t3 (2^-16 ns), with the TOD lagging by p3
  task automatic delay_pair(input i128_t t3, input i128_t offset, input i128_t delay,
                            input logic [63:0] corr = 0, input int spacing = 10, input int ch = 0,
                            input i128_t p3 = 0);
    logic [15:0] seq;
    seq = next_dreq_seq(ch);
    put_tx(port_of(ch), rec_tx(seq, ts94(t3 - p3), PSTEP_W'(p3)));
    wait_cycles(spacing);
    put_rx(port_of(ch), rec_rx(
           `MTO_MSG_DELAY_RESP, seq, wts(t3 - offset + delay), 94'd0, corr, 0, '0, ch));
    wait_cycles(spacing);
  endtask

  // Wait until the pipeline is empty
  task automatic drain();
    wait_cycles(24);
  endtask

  int base_cnt[2] [CNT_W];
  int base_ofs[2];

  function automatic chan_model model_of(input int ch);
    return (ch == 0) ? ref_model : cand_model;
  endfunction

  task automatic mark();
    chan_model m;
    for (int ch = 0; ch < 2; ch++) begin
      m = model_of(ch);
      for (int k = 0; k < CNT_W; k++) base_cnt[ch][k] = m.obs_cnt[k];
      base_ofs[ch] = m.obs_ofs.size();
    end
  endtask

  function automatic int delta(input int k, input int ch = 0);
    chan_model m = model_of(ch);
    return m.obs_cnt[k] - base_cnt[ch][k];
  endfunction

  function automatic int new_offsets(input int ch = 0);
    chan_model m = model_of(ch);
    return m.obs_ofs.size() - base_ofs[ch];
  endfunction

  task automatic expect_counts(input string name, input int filtered, input int stale_fup,
                               input int stale_dresp, input int gap, input int dly_out,
                               input int ofs_out, input int reseeds, input int offsets,
                               input int evicts = 0, input int expiries = 0, input int ch = 0);
    int want[CNT_W];
    want = '{
        filtered,
        stale_fup,
        stale_dresp,
        gap,
        dly_out,
        ofs_out,
        reseeds,
        offsets,
        evicts,
        expiries
    };
    for (int k = 0; k < CNT_W; k++)
      check(delta(k, ch) == want[k], $sformatf(
            "%s: %s[%0d] rose by %0d, expected %0d",
            name,
            (ch == 0) ? "XCNT" : "CXCNT",
            k,
            delta(
                k, ch
            ),
            want[k]
            ));
  endtask

  function automatic i128_t last_ofs(input int ch = 0);
    chan_model m = model_of(ch);
    return m.obs_ofs[m.obs_ofs.size()-1];
  endfunction

  function automatic i128_t ofs_at(input int i, input int ch = 0);
    chan_model m = model_of(ch);
    return m.obs_ofs[base_ofs[ch]+i];
  endfunction

  function automatic i128_t ref_mpd_f();
    return ref_model.mpd_f;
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
    check(new_offsets() == 0, "no offset before the delay filter is seeded");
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

  // Drop records presented before a restart, with their counts and offsets
  task automatic case_record_before_restart();
    logic [31:0] mpd_before;
    start_case("stale Follow_Up in the cycle before a restart");
    put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq_sync + 16'd100, wts(q_of(102, 0)), 94'd0, 0
           ));
    wait_cycles(1);
    cfg_own_clock_id = ~cfg_own_clock_id;
    wait_cycles(30);
    cfg_own_clock_id = ~cfg_own_clock_id;
    wait_cycles(1);
    drain();
    expect_counts("record before a restart", 0, 0, 0, 0, 0, 0, 0, 0);

    // Cut a completing one-step Sync short at every stage of the offset pipeline
    for (int d = 1; d <= 14; d++) begin
      restart_channels();
      sync_pair(q_of(110, 100000000 * d), 250 * NS, 1234 * NS);
      delay_pair(q_of(110, 100000000 * d + 50000000), 250 * NS, 1234 * NS);
      drain();
      start_case($sformatf("one-step Sync %0d cycles before a restart", d));
      put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, next_sync_seq(0), wts(q_of(111, 0)),
                                ts94(q_of(111, 0) + 1484 * NS), 0, 0));
      wait_cycles(d);
      cfg_own_clock_id = ~cfg_own_clock_id;
      wait_cycles(30);

      // A delay pair after the restart finds no latest ms, so mpd_f stays
      mpd_before = sts_mpd;
      delay_pair(q_of(111, 500000000), 250 * NS, 2000 * NS);
      drain();
      check(sts_mpd == mpd_before, $sformatf(
            "Sync %0d cycles before a restart: sts_mpd %0d moved from %0d", d, sts_mpd, mpd_before));
      cfg_own_clock_id = ~cfg_own_clock_id;
      wait_cycles(1);
      drain();
      expect_counts($sformatf("Sync %0d cycles before a restart", d), 0, 0, 0, 0, 0, 0, 0, 0);
    end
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
    // The kept Delay_Req is still in the table
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, wts(q_of(105, 1083)), 94'd0, 0));
    drain();
    expect_counts("filters", 12, 0, 0, 0, 0, 0, 0, 0);
  endtask

  task automatic case_asym();
    i128_t ms, sm, mpd, expect_ofs;
    start_case("correctionFields and asymmetry after a commit");
    cfg_asym[32*1+:32] = -32'sd213000;
    cfg_asym[32*2+:32] = 32'sd999999;
    commit_fresh();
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
    expect_ofs = ms - ref_mpd_f() + 213000;
    check(ofs_at(0) == expect_ofs, $sformatf("offset %0d, expected %0d", ofs_at(0), expect_ofs));
    expect_ofs = -110 * NS + 1 - ref_mpd_f() + 213000;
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
    check(!sts_ofs_big && last_ofs() == -1800000000 * NS - ref_mpd_f() + 213000, $sformatf(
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
    check(!sts_ofs_big && last_ofs() == -1250000000 * NS - ref_mpd_f() + 213000, $sformatf(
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
    commit_fresh();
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
    commit_fresh();
    sync_pair(q_of(400, 500000), 0, 900 * NS, 0);
    delay_pair(q_of(400, 600000), 0, 900 * NS);
    delay_pair(q_of(400, 700000), 0, 800 * NS);
    drain();
    check(sts_mpd == 32'((1700 * 65536) / 2 - 0), $sformatf("k = 0 takes the sample %0d", sts_mpd));
    cfg_dly_filt = 4'd8;
    commit_fresh();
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
    commit_fresh();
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
    commit_fresh();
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
    restart_channels();
    sync_pair(q_of(700, 0), 0, 1000 * NS, 0);
    seq_dreq = seq_dreq + 16'd1;
    put_tx(ref_port(), rec_tx(seq_dreq, ts94(q_of(700, 100000))));
    wait_cycles(7);
    // Delay_Resp matches an entry written before its own cycle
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
    restart_channels();
    // Sync pair in flight when the generation changes
    sync_pair(q_of(800, 0), 0, 1000 * NS, 0, 0, 0, 5);
    commit();
    drain();
    // Held Sync is retired, so its Follow_Up is neither paired nor stale
    seq_sync = seq_sync + 16'd1;
    put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, seq_sync, 80'd0, ts94(q_of(800, 100000)), 0, 1));
    wait_cycles(6);
    commit();
    put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq_sync, wts(q_of(800, 99000)), 94'd0, 0));
    wait_cycles(6);
    // The last sequenceId is kept, so a skip counts a gap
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
    expect_counts("changes", 0, 0, 0, 1, 0, 0, 0, 2);
  endtask

  // Move the generation change across every stage a Sync pair can be in
  task automatic case_change_sweep();
    logic [31:0] mpd_before;
    start_case("generation change at each pipeline stage");
    for (int d = 1; d <= 10; d++) begin
      seq_sync = seq_sync + 16'd1;
      put_rx(ref_port(), rec_rx(
             `MTO_MSG_SYNC, seq_sync, wts(q_of(900 + d, 0)), ts94(q_of(900 + d, 0) + 1500 * NS), 0
             ));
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

  // Delay_Req table

  // First logged cycle at or after from, -1 when there is none
  function automatic int first_from(input int log_q[$], input int from);
    foreach (log_q[i]) if (log_q[i] >= from) return log_q[i];
    return -1;
  endfunction

  function automatic int pulse_at(input int ch, input int k, input int from);
    chan_model m = model_of(ch);
    return first_from(m.cnt_cycle[k], from);
  endfunction

  // Delay filter off and ms = 1000 ns, so a delay pair with sm = x shows mpd = (1000 ns + x) / 2
  localparam i128_t MS_TABLE = 1000 * NS;

  task automatic table_setup(input int ch = 0);
    cfg_dly_filt = 4'd0;
    cfg_dly_gate = 0;
    cfg_ofs_gate = 0;
    cfg_asym[32*port_of(ch)+:32] = 0;
    commit_fresh();
    sync_pair(q_of(1100, 0), 0, MS_TABLE, 0, 0, 0, 6, ch);
  endtask

  // Delay_Req of one sequenceId at slave time t3, the TOD lagging by p3
  task automatic send_req(input logic [15:0] seq, input i128_t t3, input i128_t p3 = 0,
                          input int ch = 0, input int spacing = 5);
    put_tx(port_of(ch), rec_tx(seq, ts94(t3 - p3), PSTEP_W'(p3)));
    wait_cycles(spacing);
  endtask

  // Delay_Resp with t4 = t3 + sm, so sm is exact for t3 on a whole ns
  task automatic send_resp(input logic [15:0] seq, input i128_t t3, input i128_t sm,
                           input int ch = 0, input int spacing = 5);
    put_rx(port_of(ch), rec_rx(`MTO_MSG_DELAY_RESP, seq, wts(t3 + sm), 94'd0, 0, 0, '0, ch));
    wait_cycles(spacing);
  endtask

  function automatic logic [31:0] table_mpd(input i128_t sm);
    return 32'((MS_TABLE + sm) >>> 1);
  endfunction

  task automatic check_mpd(input logic [31:0] want, input string what, input int ch = 0);
    logic [31:0] seen;
    seen = (ch == 0) ? sts_mpd : sts_cand_mpd;
    check(seen == want, $sformatf("%s: mpd %0d, expected %0d", what, seen, want));
  endtask

  // Delay_Req k of a case: t3 100 us apart and sm = 1100 ns + 10 ns x k
  function automatic i128_t req_t3(input int k);
    return q_of(1101, 100000 * (k + 1));
  endfunction

  function automatic i128_t req_sm(input int k);
    return (1100 + 10 * k) * NS;
  endfunction

  // Answer Delay_Req k and check that its own entry was used, or that it was stale
  task automatic answer(input logic [15:0] base, input int k, input bit stale, input string what,
                        input int ch = 0);
    logic [31:0] mpd_prev;
    mpd_prev = (ch == 0) ? sts_mpd : sts_cand_mpd;
    send_resp(base + 16'(k), req_t3(k), req_sm(k), ch);
    drain();
    check_mpd(stale ? mpd_prev : table_mpd(req_sm(k)), what, ch);
  endtask

  task automatic case_dreq_order();
    logic [15:0] b;
    start_case("Delay_Resps out of order, late, duplicated and lost");
    table_setup();
    b = seq_dreq;
    // Three outstanding, answered as 2, 0, 1
    for (int k = 0; k < 3; k++) send_req(b + 16'(k), req_t3(k), 0);
    answer(b, 2, 0, "third Delay_Resp first");
    answer(b, 0, 0, "first Delay_Resp second");
    answer(b, 1, 0, "second Delay_Resp last");
    expect_counts("out of order", 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    mark();
    // Late after three newer Delay_Reqs
    for (int k = 3; k < 7; k++) send_req(b + 16'(k), req_t3(k), 0);
    answer(b, 3, 0, "Delay_Resp after three newer Delay_Reqs");
    for (int k = 4; k < 7; k++) answer(b, k, 0, $sformatf("Delay_Resp %0d after the late one", k));
    expect_counts("late", 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    mark();
    // Four newer evict the oldest
    for (int k = 7; k < 12; k++) send_req(b + 16'(k), req_t3(k), 0);
    answer(b, 7, 1, "evicted entry is stale");
    for (int k = 8; k < 12; k++) answer(b, k, 0, $sformatf("Delay_Resp %0d after an eviction", k));
    expect_counts("eviction", 0, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    mark();
    // Duplicate counts once as stale
    answer(b, 11, 1, "duplicated Delay_Resp");
    expect_counts("duplicate", 0, 0, 1, 0, 0, 0, 0, 0, 0, 0);
    mark();
    // A lost Delay_Resp costs only its entry
    for (int k = 12; k < 15; k++) send_req(b + 16'(k), req_t3(k), 0);
    answer(b, 12, 0, "Delay_Resp before the lost one");
    answer(b, 14, 0, "Delay_Resp after the lost one");
    for (int k = 15; k < 19; k++) send_req(b + 16'(k), req_t3(k), 0);
    answer(b, 13, 1, "lost entry was the one evicted");
    for (int k = 15; k < 19; k++) answer(b, k, 0, $sformatf("Delay_Resp %0d after a loss", k));
    expect_counts("lost", 0, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    mark();
    // Overwrite keeps the newer t3 and makes the entry the newest
    send_req(b + 16'd19, req_t3(30), 0);
    for (int k = 20; k < 23; k++) send_req(b + 16'(k), req_t3(k), 0);
    send_req(b + 16'd19, req_t3(19), 0);
    send_req(b + 16'd23, req_t3(23), 0);
    answer(b, 20, 1, "oldest write evicted after an overwrite");
    answer(b, 19, 0, "overwritten entry uses the newer t3");
    for (int k = 21; k < 24; k++)
      answer(b, k, 0, $sformatf("Delay_Resp %0d after an overwrite", k));
    expect_counts("overwrite", 0, 0, 1, 0, 0, 0, 0, 0, 1, 0);
    seq_dreq = b + 16'd24;
  endtask

  task automatic case_dreq_same_cycle();
    logic [15:0] b;
    int n;
    start_case("Delay_Resp and Delay_Req in the same cycle");
    table_setup();
    b = seq_dreq;
    for (int k = 0; k < 4; k++) send_req(b + 16'(k), req_t3(k), 0);
    // The released entry takes the new Delay_Req, nothing is evicted
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, b, wts(req_t3(0) + req_sm(0)), 94'd0, 0));
    put_tx(ref_port(), rec_tx(b + 16'd4, ts94(req_t3(4))));
    n = cycle;
    drain();
    check_mpd(table_mpd(req_sm(0)), "Delay_Resp with a Delay_Req in its cycle");
    check(pulse_at(0, K_EVICT, n) < 0, "no eviction when the Delay_Resp frees an entry");
    for (int k = 1; k < 5; k++)
      answer(b, k, 0, $sformatf("Delay_Resp %0d after the shared cycle", k));
    // One sequenceId in both: the Delay_Resp takes the old t3, the entry the new one
    send_req(b + 16'd5, req_t3(40), 0);
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, b + 16'd5, wts(req_t3(40) + req_sm(6)), 94'd0, 0
           ));
    put_tx(ref_port(), rec_tx(b + 16'd5, ts94(req_t3(5))));
    drain();
    check_mpd(table_mpd(req_sm(6)), "Delay_Resp uses the entry before its cycle");
    answer(b, 5, 0, "entry rewritten in the same cycle");
    expect_counts("same cycle table", 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    seq_dreq = b + 16'd6;
  endtask

  task automatic pulse_epochs(input int n, input int spacing = 4);
    repeat (n) begin
      epoch = 1'b1;
      wait_cycles(spacing);
    end
  endtask

  task automatic case_dreq_expiry();
    logic [15:0] b;
    int m, first;
    start_case("Delay_Req expiry after EXCH_TIMEOUT epochs");
    cfg_exch_timeout = 16'd3;
    table_setup();
    b = seq_dreq;
    // Two epochs leave the entry
    send_req(b, req_t3(0), 0);
    pulse_epochs(2);
    answer(b, 0, 0, "Delay_Resp after two of three epochs");
    expect_counts("no expiry", 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    mark();
    // The third epoch releases it, counted 3 cycles later
    send_req(b + 16'd1, req_t3(1), 0);
    pulse_epochs(2);
    epoch = 1'b1;
    m = cycle;
    wait_cycles(8);
    check(pulse_at(0, K_EXPIRE, m) == m + 3, $sformatf(
          "DREQ_EXPIRE at epoch + %0d, expected + 3", pulse_at(0, K_EXPIRE, m) - m));
    answer(b, 1, 1, "expired entry is stale");
    expect_counts("one expiry", 0, 0, 1, 0, 0, 0, 0, 0, 0, 1);
    mark();
    // Four at once are counted one per cycle
    for (int k = 2; k < 6; k++) send_req(b + 16'(k), req_t3(k), 0);
    pulse_epochs(2);
    epoch = 1'b1;
    m = cycle;
    wait_cycles(10);
    for (int i = 0; i < 4; i++)
      check(pulse_at(0, K_EXPIRE, m + 3 + i) == m + 3 + i, $sformatf(
            "expiry %0d of four at epoch + %0d", i, pulse_at(0, K_EXPIRE, m + 3 + i) - m));
    check(pulse_at(0, K_EXPIRE, m + 7) < 0, "exactly four expiries");
    answer(b, 2, 1, "first of four expired entries");
    expect_counts("four expiries", 0, 0, 1, 0, 0, 0, 0, 0, 0, 4);
    mark();
    // A Delay_Resp in the expiring epoch's cycle still matches
    send_req(b + 16'd6, req_t3(6), 0);
    pulse_epochs(2);
    epoch = 1'b1;
    answer(b, 6, 0, "Delay_Resp in the expiring cycle");
    expect_counts("Delay_Resp wins", 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    mark();
    // Expiring entries are free for a Delay_Req in their cycle
    for (int k = 7; k < 11; k++) send_req(b + 16'(k), req_t3(k), 0);
    pulse_epochs(2);
    epoch = 1'b1;
    send_req(b + 16'd11, req_t3(11), 0);
    wait_cycles(8);
    pulse_epochs(2);
    answer(b, 11, 0, "Delay_Req written in an expiring cycle");
    expect_counts("expiry frees entries", 0, 0, 0, 0, 0, 0, 0, 0, 0, 4);
    mark();
    // An entry written in an epoch cycle is not aged by that epoch
    epoch = 1'b1;
    send_req(b + 16'd12, req_t3(12), 0);
    pulse_epochs(2);
    answer(b, 12, 0, "entry written with an epoch survives two more");
    epoch = 1'b1;
    send_req(b + 16'd13, req_t3(13), 0);
    pulse_epochs(3);
    answer(b, 13, 1, "entry written with an epoch expires at the third after");
    expect_counts("written at an epoch", 0, 0, 1, 0, 0, 0, 0, 0, 0, 1);
    mark();
    // EXCH_TIMEOUT = 0 keeps entries
    cfg_exch_timeout = 16'd0;
    commit_fresh();
    sync_pair(q_of(1100, 500000), 0, MS_TABLE, 0, 0, 0, 6);
    send_req(b + 16'd14, req_t3(14), 0);
    pulse_epochs(12);
    answer(b, 14, 0, "no expiry with EXCH_TIMEOUT = 0");
    expect_counts("timeout off", 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    mark();
    // A restart clears the table without counting
    cfg_exch_timeout = 16'd2;
    commit_fresh();
    send_req(b + 16'd15, req_t3(15), 0);
    send_req(b + 16'd16, req_t3(16), 0);
    commit_fresh();
    pulse_epochs(4);
    answer(b, 15, 1, "entry from before a restart");
    expect_counts("restart", 0, 0, 1, 0, 0, 0, 0, 0, 0, 0);
    cfg_exch_timeout = 16'd0;
    commit_fresh();
    seq_dreq = b + 16'd17;
  endtask

  // Pending steps

  task automatic case_pstep();
    i128_t p2, p3, ms, sm, mpd_before, want;
    logic [15:0] seq;
    logic [79:0] t1;
    logic [93:0] t2;
    start_case("pending step carried with t2 and t3");
    cfg_dly_filt = 4'd0;
    cfg_dly_gate = 0;
    cfg_ofs_gate = 0;
    cfg_asym[32*ref_port()+:32] = 0;
    commit_fresh();
    // TOD behind by the carried step gives the offset without it
    sync_pair(q_of(1200, 0), 250 * NS + 32768, 1234 * NS, 1, 0, 0, 10, 0,
              -(i128_t'(7) <<< 40) - 12345);
    delay_pair(q_of(1200, 100000, 32768), 250 * NS + 32768, 1234 * NS, 0, 10, 0,
               (i128_t'(3) <<< 44) + 777);
    sync_pair(q_of(1200, 200000), 250 * NS + 32768, 1234 * NS, 0, 0, 0, 10, 0, 98765);
    drain();
    check(sts_mpd == 32'(1234 * 65536), $sformatf("mpd with steps on t2 and t3 %0d", sts_mpd));
    check(last_ofs() == 250 * NS + 32768, $sformatf(
          "offset with a step on t2 %0d, expected 250.5 ns", last_ofs()));
    sync_pair(q_of(1200, 300000), 250 * NS + 32768, 1234 * NS, 1, 0, 0, 10, 0,
              (i128_t'(1) <<< 46) + 1);
    drain();
    check(last_ofs() == 250 * NS + 32768, $sformatf(
          "two-step offset with a step on t2 %0d", last_ofs()));
    expect_counts("steps removed", 0, 0, 0, 0, 0, 0, 0, 2);
    mark();
    // ms takes +p2 of the Sync, the Follow_Up's value is not used
    t1 = {48'd1201, 32'd0};
    t2 = {48'd1201, 30'd1500, 16'd0};
    for (int i = 0; i < 3; i++) begin
      p2  = (i == 0) ? -(i128_t'(1) <<< 47) : (i == 1) ? (i128_t'(1) <<< 47) - 1 : -3;
      seq = next_sync_seq(0);
      put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, seq, 80'd0, t2, 0, 1, PSTEP_W'(p2)));
      wait_cycles(6);
      put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq, t1, 94'd0, 0, 0, PSTEP_W'(i128_t'(999))));
      drain();
      want = 1500 * NS + p2 - 1234 * NS;
      check(last_ofs() == want, $sformatf(
            "two-step ms with p2 = %0d: offset %0d, expected %0d", p2, last_ofs(), want));
      seq = next_sync_seq(0);
      put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, seq, t1, t2, 0, 0, PSTEP_W'(p2)));
      drain();
      check(last_ofs() == want, $sformatf(
            "one-step ms with p2 = %0d: offset %0d, expected %0d", p2, last_ofs(), want));
    end
    // sm takes -p3 of the entry, the Delay_Resp's value is not used
    ms = 1500 * NS - 3;
    for (int i = 0; i < 3; i++) begin
      p3  = (i == 0) ? 327683 : (i == 1) ? -(i128_t'(5) * NS) - 1 : 0;
      seq = next_dreq_seq(0);
      put_tx(ref_port(), rec_tx(seq, {48'd1202, 30'd7000, 16'd0}, PSTEP_W'(p3)));
      wait_cycles(6);
      put_rx(ref_port(), rec_rx(
             `MTO_MSG_DELAY_RESP, seq, {48'd1202, 32'd8300}, 94'd0, 0, 0, PSTEP_W'(i128_t'(-4444))
             ));
      drain();
      sm   = 1300 * NS - p3;
      want = (ms + sm) >>> 1;
      check(sts_mpd == 32'(want), $sformatf(
            "sm with p3 = %0d: mpd %0d, expected %0d", p3, sts_mpd, want));
    end
    expect_counts("raw steps", 0, 0, 0, 0, 0, 0, 0, 6);
  endtask

  // Candidate channel

  localparam int CAND_ASYM = 12345;

  task automatic cand_setup(input int port);
    cfg_cand_en = 1'b1;
    cfg_cand_port = 3'(port);
    cfg_cand_master_id = {CAND_CLOCK, CAND_PORT};
    cfg_dly_filt = 4'd0;
    cfg_dly_gate = 0;
    cfg_ofs_gate = 0;
    cfg_asym[32*ref_port()+:32] = 0;
    cfg_asym[32*port+:32] = 32'(CAND_ASYM);
    commit();
  endtask

  // One-step Sync pairs on both channels in the same cycles
  task automatic both_syncs(input i128_t t1, input i128_t ref_ofs, input i128_t cand_ofs,
                            input i128_t delay);
    logic [15:0] rs, cs;
    rs = next_sync_seq(0);
    cs = next_sync_seq(1);
    put_rx(port_of(0), rec_rx(`MTO_MSG_SYNC, rs, wts(t1), ts94(q_wts(wts(t1)) + ref_ofs + delay), 0
           ));
    put_rx(port_of(1), rec_rx(
           `MTO_MSG_SYNC, cs, wts(t1), ts94(q_wts(wts(t1)) + cand_ofs + delay), 0, 0, '0, 1));
    wait_cycles(8);
  endtask

  task automatic both_delays(input i128_t t3, input i128_t ref_ofs, input i128_t cand_ofs,
                             input i128_t delay);
    logic [15:0] rs, cs;
    rs = next_dreq_seq(0);
    cs = next_dreq_seq(1);
    put_tx(port_of(0), rec_tx(rs, ts94(t3)));
    put_tx(port_of(1), rec_tx(cs, ts94(t3)));
    wait_cycles(8);
    put_rx(port_of(0), rec_rx(`MTO_MSG_DELAY_RESP, rs, wts(t3 - ref_ofs + delay), 94'd0, 0));
    put_rx(port_of(1), rec_rx(
           `MTO_MSG_DELAY_RESP, cs, wts(t3 - cand_ofs + delay), 94'd0, 0, 0, '0, 1));
    wait_cycles(8);
  endtask

  task automatic case_cand_pairing();
    logic [RXR_W-1:0] r;
    start_case("candidate channel pairs its own port");
    cand_setup(2);
    restart_channels();
    both_syncs(q_of(1300, 0), 40 * NS, -70 * NS, 2000 * NS);
    both_delays(q_of(1300, 100000), 40 * NS, -70 * NS, 2000 * NS);
    both_syncs(q_of(1300, 200000), 40 * NS, -70 * NS, 2000 * NS);
    drain();
    check(last_ofs(0) == 40 * NS, $sformatf("reference offset %0d", last_ofs(0)));
    check(last_ofs(1) == -70 * NS - CAND_ASYM, $sformatf("candidate offset %0d", last_ofs(1)));
    check($signed(sts_cand_ofs) == 64'(-70 * NS - CAND_ASYM), "sts_cand_ofs holds it");
    check(sts_cand_mpd == 32'(2000 * 65536), $sformatf("sts_cand_mpd %0d", sts_cand_mpd));
    check(sts_mpd == 32'(2000 * 65536), $sformatf("sts_mpd %0d", sts_mpd));
    check(sts_cand_valid && sts_ref_valid, "both channels valid");
    expect_counts("candidate pairs", 0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 1);
    expect_counts("reference beside the candidate", 0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0);
    mark();
    // Candidate master on the reference port and reference master on the candidate port
    sync_pair(q_of(1301, 0), 0, 2000 * NS, 1, 0, 0, 8, 0);
    r = rec_rx(
        `MTO_MSG_SYNC,
        cand_seq_sync + 16'd1,
        wts(
            q_of(1301, 100)
        ),
        ts94(
            q_of(1301, 2100)
        ),
        0,
        0,
        '0,
        1
    );
    put_rx(port_of(0), r);
    wait_cycles(6);
    r = rec_rx(`MTO_MSG_SYNC, seq_sync + 16'd1, wts(q_of(1301, 100)), ts94(q_of(1301, 2100)), 0);
    put_rx(port_of(1), r);
    wait_cycles(6);
    // Delay_Resp naming the reference port on the candidate port
    cand_seq_dreq = cand_seq_dreq + 16'd1;
    put_tx(port_of(1), rec_tx(cand_seq_dreq, ts94(q_of(1301, 200000))));
    wait_cycles(6);
    r = rec_rx(`MTO_MSG_DELAY_RESP, cand_seq_dreq, wts(q_of(1301, 202000)), 94'd0, 0, 0, '0, 1);
    r[`MTO_PR_REQ_ID] = {OWN_CLOCK, 16'(port_of(0) + 1)};
    put_rx(port_of(1), r);
    wait_cycles(6);
    // Delay_Req on the reference port does not reach the candidate table
    seq_dreq = seq_dreq + 16'd1;
    put_tx(port_of(0), rec_tx(seq_dreq, ts94(q_of(1301, 300000))));
    wait_cycles(6);
    put_rx(port_of(1), rec_rx(
           `MTO_MSG_DELAY_RESP, seq_dreq, wts(q_of(1301, 302000)), 94'd0, 0, 0, '0, 1));
    wait_cycles(6);
    put_rx(port_of(0), rec_rx(`MTO_MSG_DELAY_RESP, seq_dreq, wts(q_of(1301, 302000)), 94'd0, 0));
    drain();
    expect_counts("reference ignores the candidate port", 1, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0);
    expect_counts("candidate ignores the reference port", 2, 0, 1, 0, 0, 0, 0, 0, 0, 0, 1);
    mark();
    // Candidate on the reference port pairs the same records under its own master identity
    cfg_cand_port = cfg_ref_port;
    cfg_cand_master_id = cfg_master_id;
    commit_fresh();
    sync_pair(q_of(1302, 0), 15 * NS, 2000 * NS, 0);
    delay_pair(q_of(1302, 100000), 15 * NS, 2000 * NS);
    sync_pair(q_of(1302, 200000), 15 * NS, 2000 * NS, 1);
    drain();
    check(last_ofs(0) == 15 * NS && last_ofs(1) == 15 * NS, $sformatf(
          "one port for both channels: %0d and %0d", last_ofs(0), last_ofs(1)));
    expect_counts("shared port, reference", 0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0);
    expect_counts("shared port, candidate", 0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 1);
    cfg_cand_en = 1'b0;
    cfg_cand_port = 3'd2;
    cfg_cand_master_id = {CAND_CLOCK, CAND_PORT};
    commit_fresh();
  endtask

  task automatic case_cand_on_ref();
    logic [15:0] seq;
    i128_t t3;
    start_case("candidate on the reference port with a second master");
    cfg_cand_en = 1'b1;
    cfg_cand_port = cfg_ref_port;
    cfg_cand_master_id = {CAND_CLOCK, CAND_PORT};
    cfg_dly_filt = 4'd0;
    cfg_dly_gate = 0;
    cfg_ofs_gate = 0;
    cfg_asym[32*ref_port()+:32] = 0;
    commit_fresh();
    mark();

    // Send one Sync from each master on the shared port
    sync_pair(q_of(1700, 0), 40 * NS, 2000 * NS, 0, 0, 0, 8, 0);
    sync_pair(q_of(1700, 1000), -70 * NS, 2000 * NS, 0, 0, 0, 8, 1);

    // Answer one Delay_Req from both masters
    seq = next_dreq_seq(0);
    t3  = q_of(1700, 100000);
    put_tx(ref_port(), rec_tx(seq, ts94(t3)));
    wait_cycles(8);
    put_rx(ref_port(), rec_rx(`MTO_MSG_DELAY_RESP, seq, wts(t3 - 40 * NS + 2000 * NS), 94'd0, 0));
    wait_cycles(8);
    put_rx(ref_port(), rec_rx(
           `MTO_MSG_DELAY_RESP, seq, wts(t3 + 70 * NS + 2000 * NS), 94'd0, 0, 0, '0, 1));
    wait_cycles(8);

    // Send the Syncs that give the offsets
    sync_pair(q_of(1700, 200000), 40 * NS, 2000 * NS, 0, 0, 0, 8, 0);
    sync_pair(q_of(1700, 201000), -70 * NS, 2000 * NS, 0, 0, 0, 8, 1);
    drain();

    check(new_offsets(0) == 1 && last_ofs(0) == 40 * NS, $sformatf(
          "reference offset %0d from its own master", last_ofs(0)));
    check(new_offsets(1) == 1 && last_ofs(1) == -70 * NS, $sformatf(
          "candidate offset %0d from the second master", last_ofs(1)));
    check($signed(sts_ofs) == 64'(40 * NS) && $signed(sts_cand_ofs) == 64'(-70 * NS),
          "sts_ofs and sts_cand_ofs keep their own masters");
    check(sts_mpd == 32'(2000 * 65536) && sts_cand_mpd == 32'(2000 * 65536), $sformatf(
          "sts_mpd %0d and sts_cand_mpd %0d", sts_mpd, sts_cand_mpd));
    check(sts_ref_valid && sts_cand_valid, "both channels valid on one port");
    expect_counts("shared port, reference filters the second master", 3, 0, 0, 0, 0, 0, 0, 1, 0,
                  0, 0);
    expect_counts("shared port, candidate filters the reference master", 3, 0, 0, 0, 0, 0, 0, 1,
                  0, 0, 1);

    cfg_cand_en = 1'b0;
    cfg_cand_port = 3'd2;
    commit_fresh();
  endtask

  task automatic cand_seed(input i128_t t, input i128_t offset);
    sync_pair(t, offset, 2000 * NS, 0, 0, 0, 8, 1);
    delay_pair(t + 100000 * NS, offset, 2000 * NS, 0, 8, 1);
  endtask

  task automatic case_cand_restart();
    int m, n;
    logic [63:0] ofs_before;
    logic [31:0] mpd_before;
    logic [RXR_W-1:0] r;
    start_case("candidate restart on enable, port and domain");
    cand_setup(2);
    sync_pair(q_of(1400, 0), 30 * NS, 2000 * NS, 0);
    delay_pair(q_of(1400, 100000), 30 * NS, 2000 * NS);
    sync_pair(q_of(1400, 200000), 30 * NS, 2000 * NS, 0);
    cand_seed(q_of(1400, 300000), 60 * NS);
    sync_pair(q_of(1400, 500000), 60 * NS, 2000 * NS, 0, 0, 0, 8, 1);
    drain();
    check(sts_cand_valid && sts_ref_valid, "both channels valid before the restarts");
    ofs_before = sts_cand_ofs;
    mpd_before = sts_cand_mpd;
    // Disable: held cleared, nothing counted, status kept
    cfg_cand_en = 1'b0;
    m = cycle;
    wait_cycles(2);
    check(first_from(cand_model.valid_fall, m) == m + 1, $sformatf(
          "sts_cand_valid falls at disable + %0d", first_from(cand_model.valid_fall, m) - m));
    mark();
    cand_seed(q_of(1401, 0), 60 * NS);
    r = rec_rx(`MTO_MSG_SYNC, cand_seq_sync + 16'd1, 80'd0, 94'd0, 0);
    put_rx(port_of(1), r);
    drain();
    expect_counts("disabled candidate", 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1);
    check(sts_cand_ofs == ofs_before && sts_cand_mpd == mpd_before,
          "candidate status holds while disabled");
    check(sts_ref_valid, "reference untouched by the candidate");
    mark();
    // A record in the enable cycle is judged, one before it is not
    r = rec_rx(`MTO_MSG_SYNC, 16'd0, 80'd0, 94'd0, 0, 0, '0, 1);
    r[`MTO_PR_DOMAIN] = cfg_domain + 8'd1;
    put_rx(port_of(1), r);
    wait_cycles(1);
    cfg_cand_en = 1'b1;
    put_rx(port_of(1), r);
    wait_cycles(6);
    expect_counts("enable boundary", 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1);
    mark();
    // After enable an offset needs a new delay seed
    sync_pair(q_of(1402, 0), 60 * NS, 2000 * NS, 0, 0, 0, 8, 1);
    drain();
    check(!sts_cand_valid && new_offsets(1) == 0, "no candidate offset before a new seed");
    cand_seed(q_of(1402, 100000), 80 * NS);
    n = cycle;
    sync_pair(q_of(1402, 300000), 80 * NS, 2000 * NS, 0, 0, 0, 20, 1);
    check(first_from(cand_model.obs_ofs_cycle, n) == n + 15, $sformatf(
          "cand_ofs_valid at record + %0d", first_from(cand_model.obs_ofs_cycle, n) - n));
    check(first_from(cand_model.valid_rise, n) == n + 15, $sformatf(
          "sts_cand_valid rises at record + %0d", first_from(cand_model.valid_rise, n) - n));
    check(last_ofs(1) == 80 * NS - CAND_ASYM, $sformatf("candidate offset %0d", last_ofs(1)));
    // A held Sync does not survive a disable and enable
    cand_seq_sync = cand_seq_sync + 16'd1;
    put_rx(port_of(1), rec_rx(
           `MTO_MSG_SYNC, cand_seq_sync, 80'd0, ts94(q_of(1402, 400000)), 0, 1, '0, 1));
    wait_cycles(4);
    cfg_cand_en = 1'b0;
    wait_cycles(1);
    cfg_cand_en = 1'b1;
    wait_cycles(4);
    put_rx(port_of(1), rec_rx(
           `MTO_MSG_FOLLOW_UP, cand_seq_sync, wts(q_of(1402, 398000)), 94'd0, 0, 0, '0, 1));
    drain();
    expect_counts("restart by enable", 0, 1, 0, 0, 0, 0, 0, 1, 0, 0, 1);
    mark();
    // Port change restarts on the new port with its own asymmetry and identity
    cand_seed(q_of(1403, 0), 80 * NS);
    sync_pair(q_of(1403, 200000), 80 * NS, 2000 * NS, 0, 0, 0, 8, 1);
    drain();
    check(sts_cand_valid, "candidate valid on port 2");
    cfg_asym[32*3+:32] = -32'sd777;
    cfg_cand_port = 3'd3;
    m = cycle;
    wait_cycles(2);
    check(first_from(cand_model.valid_fall, m) == m + 1, $sformatf(
          "sts_cand_valid falls at port change + %0d", first_from(cand_model.valid_fall, m) - m));
    sync_pair(q_of(1404, 0), -90 * NS, 2000 * NS, 0, 0, 0, 8, 1);
    drain();
    check(new_offsets(1) == 1, "no offset from the unseeded new port");
    cand_seed(q_of(1404, 100000), -90 * NS);
    sync_pair(q_of(1404, 300000), -90 * NS, 2000 * NS, 0, 0, 0, 8, 1);
    drain();
    check(last_ofs(1) == -90 * NS + 777, $sformatf("offset on port 3 %0d", last_ofs(1)));
    // Port 2 is ignored now
    put_rx(
        2, rec_rx(
        `MTO_MSG_SYNC, cand_seq_sync + 16'd1, wts(q_of(1404, 0)), ts94(q_of(1404, 9)), 0, 0, '0, 1
        ));
    drain();
    expect_counts("restart by port", 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 1);
    mark();
    // Generation change keeps both running
    ofs_before = sts_cand_ofs;
    mpd_before = sts_cand_mpd;
    commit_slot();
    cfg_gen     = cfg_gen + 8'd1;
    last_commit = cycle;
    m           = cycle;
    wait_cycles(20);
    check(first_from(cand_model.valid_fall, m) < 0 && first_from(ref_model.valid_fall, m) < 0,
          "both valid flags hold at a generation change");
    check(sts_cand_ofs == ofs_before && sts_cand_mpd == mpd_before,
          "candidate status holds across a generation change");
    // Domain change restarts both, status values hold
    cfg_domain = cfg_domain + 8'd1;
    m = cycle;
    wait_cycles(2);
    check(first_from(cand_model.valid_fall, m) == m + 1 && first_from(ref_model.valid_fall, m
          ) == m + 1, "both valid flags fall at a domain change + 1");
    check(sts_cand_ofs == ofs_before && sts_cand_mpd == mpd_before,
          "candidate status holds across a restart");
    cfg_domain = cfg_domain - 8'd1;
    drain();
    // Reference valid rises with its first offset after the restart
    sync_pair(q_of(1405, 0), 30 * NS, 2000 * NS, 0);
    delay_pair(q_of(1405, 100000), 30 * NS, 2000 * NS);
    n = cycle;
    sync_pair(q_of(1405, 200000), 30 * NS, 2000 * NS, 0, 0, 0, 20);
    check(first_from(ref_model.valid_rise, n) == n + 15, $sformatf(
          "sts_ref_valid rises at record + %0d", first_from(ref_model.valid_rise, n) - n));
    cfg_cand_en   = 1'b0;
    cfg_cand_port = 3'd2;
    commit();
  endtask

  // Offset age against EXCH_TIMEOUT

  task automatic case_ofs_age();
    int n, m, first;
    int ep[6];
    start_case("valid flags age out after EXCH_TIMEOUT epochs without an offset");
    cfg_exch_timeout = 16'd3;
    cand_setup(2);
    restart_channels();
    sync_pair(q_of(1600, 0), 30 * NS, 2000 * NS, 0);
    delay_pair(q_of(1600, 100000), 30 * NS, 2000 * NS);
    cand_seed(q_of(1600, 200000), 60 * NS);
    drain();
    mark();

    // Last candidate offset in the first epoch cycle, last reference offset one cycle later
    n = cycle;
    put_rx(port_of(1), rec_rx(`MTO_MSG_SYNC, next_sync_seq(1), wts(q_of(1600, 400000)), ts94(
           q_wts(wts(q_of(1600, 400000))) + 60 * NS + 2000 * NS), 0, 0, '0, 1));
    wait_cycles(1);
    put_rx(port_of(0), rec_rx(`MTO_MSG_SYNC, next_sync_seq(0), wts(q_of(1600, 400000)), ts94(
           q_wts(wts(q_of(1600, 400000))) + 30 * NS + 2000 * NS), 0));
    wait_cycles(14);
    for (int i = 0; i < 6; i++) begin
      epoch = 1'b1;
      ep[i] = cycle;
      wait_cycles(40);
    end
    check(pulse_at(1, K_OFS, n) == ep[0], $sformatf(
          "candidate offset in the first epoch cycle, at epoch + %0d", pulse_at(1, K_OFS, n) - ep[0]));
    check(pulse_at(0, K_OFS, n) == ep[0] + 1, $sformatf(
          "reference offset one cycle after it, at epoch + %0d", pulse_at(0, K_OFS, n) - ep[0]));

    // The epoch of an offset's own window does not count, the third after it does
    first = first_from(cand_model.valid_fall, n);
    check(first == ep[3] + 3, $sformatf(
          "sts_cand_valid falls at fourth epoch + %0d, expected + 3", first - ep[3]));
    first = first_from(ref_model.valid_fall, n);
    check(first == ep[4] + 3, $sformatf(
          "sts_ref_valid falls at fifth epoch + %0d, expected + 3", first - ep[4]));
    check(!sts_cand_valid && !sts_ref_valid, "both valid flags low without offsets");
    check(sts_cand_ofs == 64'(60 * NS - CAND_ASYM) && sts_ofs == 64'(30 * NS),
          "stale offsets still shown");

    // The next offset sets each flag again with its cand_ofs_valid or ofs_valid
    n = cycle;
    both_syncs(q_of(1600, 600000), 35 * NS, 65 * NS, 2000 * NS);
    drain();
    check(first_from(cand_model.valid_rise, n) == n + 15 && pulse_at(1, K_OFS, n) == n + 15,
          $sformatf("sts_cand_valid rises at record + %0d with its offset at record + %0d",
                    first_from(cand_model.valid_rise, n) - n, pulse_at(1, K_OFS, n) - n));
    check(first_from(ref_model.valid_rise, n) == n + 15 && pulse_at(0, K_OFS, n) == n + 15,
          $sformatf("sts_ref_valid rises at record + %0d with its offset at record + %0d",
                    first_from(ref_model.valid_rise, n) - n, pulse_at(0, K_OFS, n) - n));
    check(last_ofs(1) == 65 * NS - CAND_ASYM && last_ofs(0) == 35 * NS, $sformatf(
          "fresh offsets %0d and %0d", last_ofs(0), last_ofs(1)));

    // An offset in every window keeps the flags up
    m = cycle;
    for (int i = 0; i < 6; i++) begin
      epoch = 1'b1;
      wait_cycles(4);
      both_syncs(q_of(1600, 700000 + 1000 * i), 35 * NS, 65 * NS, 2000 * NS);
      wait_cycles(20);
    end
    drain();
    check(first_from(cand_model.valid_fall, m) < 0 && first_from(ref_model.valid_fall, m) < 0,
          "valid flags held with an offset between epochs");

    // Age both out again, then EXCH_TIMEOUT = 0 shows the held offsets as valid
    pulse_epochs(5, 40);
    drain();
    check(!sts_cand_valid && !sts_ref_valid, "both valid flags low again");
    commit_slot();
    cfg_exch_timeout = 16'd0;
    cfg_gen = cfg_gen + 8'd1;
    last_commit = cycle;
    m = cycle;
    wait_cycles(5);
    check(first_from(cand_model.valid_rise, m) == m + 1 && first_from(ref_model.valid_rise, m
          ) == m + 1, "both valid flags rise the cycle after EXCH_TIMEOUT = 0");
    m = cycle;
    pulse_epochs(20, 40);
    drain();
    check(first_from(cand_model.valid_fall, m) < 0 && first_from(ref_model.valid_fall, m) < 0,
          "no ageing with EXCH_TIMEOUT = 0");
    expect_counts("aged candidate", 0, 0, 0, 0, 0, 0, 0, 8, 0, 0, 1);
    expect_counts("aged reference", 0, 0, 0, 0, 0, 0, 0, 8, 0, 0, 0);
    cfg_cand_en   = 1'b0;
    cfg_cand_port = 3'd2;
    commit();
  endtask

  // Generation changes without a restart

  // First cycle at or after from in which sts_mpd (or sts_cand_mpd) shows want
  task automatic wait_mpd(input int ch, input logic [31:0] want, input int limit, output int seen);
    seen = -1;
    for (int i = 0; i < limit; i++) begin
      if (((ch == 0) ? sts_mpd : sts_cand_mpd) == want) begin
        seen = cycle;
        break;
      end
      wait_cycles(1);
    end
  endtask

  task automatic seed_ref(input i128_t t, input i128_t offset, input i128_t delay);
    sync_pair(t, offset, delay, 0);
    delay_pair(t + 100000 * NS, offset, delay);
    sync_pair(t + 200000 * NS, offset, delay, 0);
    drain();
  endtask

  task automatic case_gen_running();
    logic [31:0] mpd_before;
    logic [15:0] seq;
    int n;
    start_case("gain commit keeps the reference channel running");
    restart_channels();
    cfg_dly_filt = 4'd0;
    cfg_dly_gate = 32'(100 * NS);
    cfg_ofs_gate = 32'(50 * NS);
    cfg_reseed_cnt = 8'd4;
    cfg_asym[32*ref_port()+:32] = 0;
    commit();
    seed_ref(q_of(1500, 0), 40 * NS, 1000 * NS);
    check(last_ofs() == 40 * NS, $sformatf("seed offset %0d", last_ofs()));
    check(sts_mpd == 32'(1000 * NS), $sformatf("seed mpd_f %0d", sts_mpd));
    mpd_before = sts_mpd;
    mark();
    // A Sync pair completed two cycles before the change still gives its offset
    sync_pair(q_of(1500, 300000), 45 * NS, 1000 * NS, 0, 0, 0, 2);
    commit();
    drain();
    expect_counts("pair in flight", 0, 0, 0, 0, 0, 0, 0, 1);
    check(last_ofs() == 45 * NS, $sformatf("offset in flight %0d", last_ofs()));
    mark();
    // Follow_Up after the change releases the held Sync without a pair or a count
    seq = next_sync_seq(0);
    put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, seq, 80'd0, ts94(q_of(1500, 400000) + 1045 * NS), 0, 1
           ));
    wait_cycles(4);
    commit();
    put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq, wts(q_of(1500, 400000)), 94'd0, 0));
    wait_cycles(6);
    // Nothing is held any more, so a repeat is stale
    put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq, wts(q_of(1500, 400000)), 94'd0, 0));
    wait_cycles(6);
    // Delay_Resp after the change releases its entry the same way
    seq = next_dreq_seq(0);
    put_tx(ref_port(), rec_tx(seq, ts94(q_of(1500, 500000))));
    wait_cycles(4);
    commit();
    put_rx(ref_port(), rec_rx(
           `MTO_MSG_DELAY_RESP, seq, wts(q_of(1500, 500000) + 1300 * NS), 94'd0, 0));
    wait_cycles(6);
    put_rx(ref_port(), rec_rx(
           `MTO_MSG_DELAY_RESP, seq, wts(q_of(1500, 500000) + 1300 * NS), 94'd0, 0));
    drain();
    expect_counts("retired pairs", 0, 1, 1, 0, 0, 0, 0, 0);
    check(sts_mpd == mpd_before, "a retired entry gives no delay sample");
    check(sts_ref_valid, "sts_ref_valid holds across gain commits");
    mark();
    // The next complete pair passes the kept offset gate at once
    n = cycle;
    sync_pair(q_of(1500, 600000), 70 * NS, 1000 * NS, 0, 0, 0, 20);
    check(
        first_from(ref_model.obs_ofs_cycle, n) == n + 15, $sformatf(
        "first offset after the commits at record + %0d", first_from(ref_model.obs_ofs_cycle, n) - n
        ));
    check(last_ofs() == 70 * NS, $sformatf("offset after the commits %0d", last_ofs()));
    // A jump beyond the gate is rejected, so the gate did not re-seed
    sync_pair(q_of(1500, 700000), 200 * NS, 1000 * NS, 0);
    drain();
    expect_counts("offsets resume", 0, 0, 0, 0, 0, 1, 0, 1);
    mark();
    // The last sequenceId survives the change
    seq_sync = seq_sync + 16'd1;
    commit();
    sync_pair(q_of(1500, 800000), 70 * NS, 1000 * NS, 0);
    // The latest ms is cleared, so a delay pair needs a new Sync pair
    commit();
    delay_pair(q_of(1500, 900000), 70 * NS, 1300 * NS);
    drain();
    check(sts_mpd == mpd_before, "no delay sample without an ms of the new generation");
    // The kept delay gate rejects a jump of 150 ns instead of seeding
    sync_pair(q_of(1501, 0), 70 * NS, 1300 * NS, 0);
    delay_pair(q_of(1501, 100000), 70 * NS, 1300 * NS);
    drain();
    check(sts_mpd == mpd_before, "delay gate kept its seed across the change");
    expect_counts("sequence and ms", 0, 0, 0, 1, 1, 1, 0, 1);
    cfg_dly_gate = 0;
    cfg_ofs_gate = 0;
    commit();
  endtask

  // mpd_f + floor(-(drx + dtx) / 2) for one latency commit
  function automatic i128_t shifted(input i128_t mpd, input i128_t rx_step, input i128_t tx_step);
    return mpd + ((-(rx_step + tx_step)) >>> 1);
  endfunction

  task automatic case_gen_shift();
    i128_t mpd, want, rx_step, tx_step;
    i128_t rx_val[7], tx_val[7];
    int n, m, seen, delay_lag;
    start_case("latency commit shifts mpd_f");
    restart_channels();
    cfg_dly_filt = 4'd0;
    cfg_rx_lat   = '0;
    cfg_tx_lat   = '0;
    commit();
    sync_pair(q_of(1600, 0), 0, 1234 * NS, 0);
    n = cycle;
    delay_pair(q_of(1600, 100000), 0, 1234 * NS, 0, 12);
    wait_mpd(0, 32'(1234 * NS), 40, seen);
    delay_lag = seen - (n + 12);
    check(seen > 0, "seed reached sts_mpd");
    $display("tb_exch:   delay sample reaches sts_mpd at record + %0d", delay_lag);
    mpd = 1234 * NS;
    // Odd and even sums of both signs, and the widest steps the registers allow
    rx_val = '{3, 0, 0, 1000, 0, 32'h0FFF_FFFF, 0};
    tx_val = '{4, 5, 0, 70001, 70000, 32'h0FFF_FFFF, 0};
    for (int i = 0; i < 7; i++) begin
      rx_step                       = rx_val[i] - i128_t'({96'd0, cfg_rx_lat[32*ref_port()+:32]});
      tx_step                       = tx_val[i] - i128_t'({96'd0, cfg_tx_lat[32*ref_port()+:32]});
      want                          = shifted(mpd, rx_step, tx_step);
      m                             = cycle;
      cfg_rx_lat[32*ref_port()+:32] = 32'(rx_val[i]);
      cfg_tx_lat[32*ref_port()+:32] = 32'(tx_val[i]);
      cfg_gen                       = cfg_gen + 8'd1;
      last_commit                   = cycle;
      wait_mpd(0, 32'(sat_mpd(want)), 40, seen);
      check(seen > 0 && sts_mpd == 32'(sat_mpd(want)), $sformatf(
            "shift %0d: drx %0d dtx %0d gives sts_mpd %0d, expected %0d",
            i,
            rx_step,
            tx_step,
            sts_mpd,
            want
            ));
      // The shift takes the filter slot of a delay pair completed one cycle later
      check(seen - m == delay_lag + 1, $sformatf(
            "shift %0d reached sts_mpd at change + %0d, a delay sample at + %0d",
            i,
            seen - m,
            delay_lag
            ));
      mpd = want;
      drain();
    end
    // Latencies of another port do not move the channel
    commit_lat(0, 5000, 7000);
    drain();
    check(sts_mpd == 32'(mpd), $sformatf("other port moved mpd_f to %0d", sts_mpd));
    // Several changes in a row add up
    commit_lat(ref_port(), 11, 0);
    commit_lat(ref_port(), 0, 4);
    commit_lat(ref_port(), -9, 2);
    mpd = shifted(shifted(shifted(mpd, 11, 0), 0, 4), -9, 2);
    drain();
    check(sts_mpd == 32'(mpd), $sformatf("three changes give %0d, expected %0d", sts_mpd, mpd));
    // The next delay sample is filtered against the shifted value
    sync_pair(q_of(1601, 0), 0, 1234 * NS, 0);
    delay_pair(q_of(1601, 100000), 0, 1234 * NS);
    drain();
    check(sts_mpd == 32'(1234 * NS), $sformatf("unfiltered sample gives %0d", sts_mpd));
    // Leave the latencies at zero
    cfg_rx_lat = '0;
    cfg_tx_lat = '0;
    commit();
    drain();
  endtask

  task automatic case_gen_identity();
    logic [31:0] mpd_before;
    logic [15:0] seq;
    int m;
    start_case("identity change restarts the channel");
    for (int which = 0; which < 3; which++) begin
      restart_channels();
      seed_ref(q_of(1700 + which, 0), 10 * NS, 1000 * NS);
      mpd_before = sts_mpd;
      mark();
      seq = next_sync_seq(0);
      put_rx(ref_port(), rec_rx(
             `MTO_MSG_SYNC, seq, 80'd0, ts94(q_of(1700 + which, 300000) + 1010 * NS), 0, 1));
      wait_cycles(4);
      case (which)
        0: cfg_master_id = {MASTER_CLOCK ^ 64'h1, MASTER_PORT};
        1: cfg_own_clock_id = OWN_CLOCK ^ 64'h100;
        default: cfg_domain = cfg_domain + 8'd1;
      endcase
      cfg_rx_lat[32*ref_port()+:32] = 32'd4000;
      m = cycle;
      commit();
      check(first_from(ref_model.valid_fall, m) == m + 1, $sformatf(
            "identity %0d: sts_ref_valid falls at change + %0d",
            which,
            first_from(
                ref_model.valid_fall, m
            ) - m
            ));
      put_rx(ref_port(), rec_rx(`MTO_MSG_FOLLOW_UP, seq, wts(q_of(1700 + which, 300000)), 94'd0, 0
             ));
      drain();
      expect_counts($sformatf("identity %0d", which), 0, 1, 0, 0, 0, 0, 0, 0);
      check(sts_mpd == mpd_before, $sformatf("identity %0d: no shift at a restart", which));
      cfg_master_id    = {MASTER_CLOCK, MASTER_PORT};
      cfg_own_clock_id = OWN_CLOCK;
      cfg_domain       = 8'd24;
      cfg_rx_lat       = '0;
      commit();
    end
  endtask

  task automatic case_gen_cand();
    logic [31:0] ref_mpd, cand_mpd;
    logic [15:0] seq;
    start_case("candidate follows generation changes on its own port");
    cand_setup(2);
    seed_ref(q_of(1800, 0), 30 * NS, 2000 * NS);
    cand_seed(q_of(1800, 300000), 60 * NS);
    sync_pair(q_of(1800, 500000), 60 * NS, 2000 * NS, 0, 0, 0, 8, 1);
    drain();
    check(sts_cand_valid && sts_ref_valid, "both channels valid");
    ref_mpd  = sts_mpd;
    cand_mpd = sts_cand_mpd;
    mark();
    // Each channel shifts by the latencies of its own port
    cfg_rx_lat[32*ref_port()+:32] = 32'd10;
    cfg_tx_lat[32*ref_port()+:32] = 32'd0;
    cfg_rx_lat[32*port_of(1)+:32] = 32'd0;
    cfg_tx_lat[32*port_of(1)+:32] = 32'd15;
    commit();
    drain();
    check(sts_mpd == 32'(shifted(ref_mpd, 10, 0)), $sformatf("reference mpd_f %0d", sts_mpd));
    check(sts_cand_mpd == 32'(shifted(cand_mpd, 0, 15)), $sformatf(
          "candidate mpd_f %0d", sts_cand_mpd));
    check(sts_cand_valid && sts_ref_valid, "both channels stay valid");
    cand_mpd = sts_cand_mpd;
    // A gain commit between the candidate's Sync and Follow_Up
    seq = next_sync_seq(1);
    put_rx(port_of(1), rec_rx(
           `MTO_MSG_SYNC, seq, 80'd0, ts94(q_of(1801, 0) + 2060 * NS), 0, 1, '0, 1));
    wait_cycles(4);
    commit();
    put_rx(port_of(1), rec_rx(`MTO_MSG_FOLLOW_UP, seq, wts(q_of(1801, 0)), 94'd0, 0, 0, '0, 1));
    drain();
    expect_counts("candidate retired Sync", 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1);
    // The next candidate pair gives an offset without a new delay seed
    sync_pair(q_of(1801, 100000), 60 * NS, 2000 * NS, 0, 0, 0, 8, 1);
    drain();
    check(new_offsets(1) == 1 && last_ofs(1) == 60 * NS + 8 - CAND_ASYM, $sformatf(
          "candidate offset %0d after the change", last_ofs(1)));
    cfg_rx_lat  = '0;
    cfg_tx_lat  = '0;
    cfg_cand_en = 1'b0;
    commit();
    drain();
  endtask

  // Counter timing of the table against its record
  task automatic case_table_timing();
    logic [15:0] b;
    int n;
    start_case("DREQ_EVICT timing on both channels");
    cand_setup(2);
    for (int ch = 0; ch < 2; ch++) begin
      b = (ch == 0) ? seq_dreq : cand_seq_dreq;
      for (int k = 1; k <= 4; k++) send_req(b + 16'(k), req_t3(k), 0, ch);
      n = cycle;
      send_req(b + 16'd5, req_t3(5), 0, ch, 8);
      check(pulse_at(ch, K_EVICT, n) == n + 3, $sformatf(
            "channel %0d DREQ_EVICT at record + %0d", ch, pulse_at(ch, K_EVICT, n) - n));
      if (ch == 0) seq_dreq = b + 16'd5;
      else cand_seq_dreq = b + 16'd5;
    end
    drain();
    expect_counts("reference evict", 0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 0);
    expect_counts("candidate evict", 0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 1);
    cfg_cand_en = 1'b0;
    commit();
  endtask

  // Run random traffic against the model

  typedef struct {
    logic [15:0] seq;
    i128_t       t4;
    int          ch;
  } pending_t;

  function automatic i128_t random_pstep();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 5) return 0;
    if (pick < 9) return i128_t'($signed($urandom_range(0, 2000000))) - 1000000;
    return (i128_t'($signed($urandom_range(0, 2000000))) - 1000000) <<< 26;
  endfunction

  task automatic case_random(input int count);
    i128_t t, p, offset[2], delay[2];
    int pick, ch, idx;
    logic [15:0] seq;
    logic [RXR_W-1:0] r;
    pending_t pend[$];
    pending_t e;
    start_case($sformatf("random traffic, %0d exchanges", count));
    t                = q_of(2000, 0);
    offset[0]        = 300 * NS;
    offset[1]        = -500 * NS;
    delay[0]         = 2000 * NS;
    delay[1]         = 3000 * NS;
    cfg_cand_en      = 1'b1;
    cfg_exch_timeout = 16'd3;
    commit();
    for (int i = 0; i < count; i++) begin
      pick = $urandom_range(0, 99);
      ch   = ($urandom_range(0, 2) == 0) ? 1 : 0;
      p    = random_pstep();
      t    = t + i128_t'($urandom_range(1, 50000000)) * NS;
      for (int c = 0; c < 2; c++)
      offset[c] = offset[c] + i128_t'($signed($urandom_range(0, 2000))) - 1000;
      if ($urandom_range(0, 19) == 0) epoch = 1'b1;
      if (pick < 24) begin
        sync_pair(t, offset[ch] + i128_t'($urandom_range(0, 4000)), delay[ch], $urandom_range(0, 1),
                  64'($urandom_range(0, 100000)), 64'($signed($urandom_range(0, 2000)) - 1000),
                  $urandom_range(4, 12), ch, p);
      end else if (pick < 40) begin
        delay_pair(t, offset[ch], delay[ch] + i128_t'($urandom_range(0, 4000)) * NS / 64,
                   64'($urandom_range(0, 50000)), $urandom_range(4, 12), ch, p);
      end else if (pick < 45) begin
        // Spike for the gates
        sync_pair(t, offset[ch] + i128_t'($urandom_range(0, 1)) * 5000 * NS, delay[ch], 1, 0, 0,
                  $urandom_range(4, 12), ch, p);
      end else if (pick < 48) begin
        delay_pair(t, offset[ch], delay[ch] + 3000 * NS, 0, $urandom_range(4, 12), ch, p);
      end else if (pick < 54) begin
        // Delay_Req left outstanding
        seq = next_dreq_seq(ch);
        put_tx(port_of(ch), rec_tx(seq, ts94(t - p), PSTEP_W'(p)));
        e.seq = seq;
        e.t4  = t - offset[ch] + delay[ch];
        e.ch  = ch;
        pend.push_back(e);
        if (pend.size() > 12) pend.delete(0);
        wait_cycles($urandom_range(4, 12));
      end else if (pick < 61) begin
        // Delay_Resp in any order, sometimes twice, sometimes with a Delay_Req
        if (pend.size() != 0) begin
          idx = $urandom_range(0, pend.size() - 1);
          e   = pend[idx];
          put_rx(port_of(e.ch), rec_rx(
                 `MTO_MSG_DELAY_RESP,
                 e.seq,
                 wts(
                     e.t4
                 ),
                 94'd0,
                 64'($urandom_range(
                     0, 50000
                 )),
                 0,
                 PSTEP_W'(random_pstep()),
                 e.ch
                 ));
          if ($urandom_range(0, 4) != 0) pend.delete(idx);
          if ($urandom_range(0, 2) == 0) begin
            seq = ($urandom_range(0, 3) == 0) ? e.seq : next_dreq_seq(e.ch);
            put_tx(port_of(e.ch), rec_tx(seq, ts94(t - p), PSTEP_W'(p)));
            e.seq = seq;
            e.t4  = t - offset[e.ch] + delay[e.ch];
            pend.push_back(e);
          end
        end
        wait_cycles($urandom_range(4, 12));
      end else if (pick < 65) begin
        // Corrupted or stray record
        r = rec_rx(
            4'($urandom_range(
                0, 9
            )),
            16'($urandom),
            wts(
                t
            ),
            ts94(
                t + offset[ch]
            ),
            64'($urandom),
            0,
            PSTEP_W'(p),
            ch
        );
        if ($urandom_range(0, 1)) r[`MTO_PR_DOMAIN] = 8'($urandom);
        if ($urandom_range(0, 3) == 0) r[`MTO_RXR_GEN] = 8'($urandom);
        put_rx(port_of(ch), r);
        if ($urandom_range(0, 1)) put_tx(port_of(ch), rec_tx(16'($urandom), ts94(t)));
        wait_cycles($urandom_range(4, 12));
      end else if (pick < 69) begin
        put_rx(int'($urandom_range(0, P - 1)), rec_rx(
               `MTO_MSG_SYNC, seq_sync + 16'd1, wts(t), ts94(t + delay[0]), 0));
        put_tx(int'($urandom_range(0, P - 1)), rec_tx(seq_dreq + 16'd1, ts94(t)));
        wait_cycles($urandom_range(4, 12));
      end else if (pick < 71) begin
        if (ch == 0) seq_sync = seq_sync + 16'($urandom_range(1, 3));
        else cand_seq_sync = cand_seq_sync + 16'($urandom_range(1, 3));
      end else if (pick < 73) begin
        reseed = 1'b1;
        wait_cycles($urandom_range(1, 20));
      end else if (pick < 77) begin
        epoch = 1'b1;
        wait_cycles($urandom_range(1, 8));
      end else if (pick < 79) begin
        // Offsets of whole seconds, big or not
        sync_pair(t, (i128_t'($urandom_range(0, 18)) - 9) * Q_PER_SEC + i128_t'($urandom_range(
                  0, 999999999)) * NS, delay[ch], $urandom_range(0, 1), 0, 0, 6, ch);
      end else if (pick < 82) begin
        // Keep EXCH_TIMEOUT steady for the two cycles after an epoch
        epoch = 1'b0;
        wait_cycles(2);
        commit_slot();
        cfg_dly_filt = 4'($urandom_range(0, 8));
        cfg_dly_gate = ($urandom_range(0, 2) == 0) ? 32'd0 : 32'($urandom_range(1, 4000)) * 65536;
        cfg_ofs_gate = ($urandom_range(0, 2) == 0) ? 32'd0 : 32'($urandom_range(1, 4000)) * 65536;
        cfg_reseed_cnt = 8'($urandom_range(0, 5));
        cfg_exch_timeout = 16'($urandom_range(0, 4));
        cfg_asym[32*ref_port()+:32] = 32'($signed($urandom_range(0, 200000)) - 100000);
        cfg_asym[32*port_of(1)+:32] = 32'($signed($urandom_range(0, 200000)) - 100000);
        if ($urandom_range(0, 3) == 0) cfg_ref_port = 3'($urandom_range(0, P - 1));
        if ($urandom_range(0, 3) == 0) cfg_cand_port = 3'($urandom_range(0, P - 1));
        if ($urandom_range(0, 5) == 0) cfg_cand_en = !cfg_cand_en;
        for (int q = 0; q < P; q++) begin
          if ($urandom_range(0, 2) == 0) cfg_rx_lat[32*q+:32] = 32'($urandom_range(0, 400000));
          if ($urandom_range(0, 2) == 0) cfg_tx_lat[32*q+:32] = 32'($urandom_range(0, 400000));
        end
        if ($urandom_range(0, 7) == 0) cfg_rx_lat[32*ref_port()+:32] = 32'h0FFF_FFFF;
        commit();
        wait_cycles($urandom_range(0, 1) ? 1 : 30);
      end else if (pick < 84) begin
        // Candidate restart without a new generation
        if ($urandom_range(0, 1)) cfg_cand_port = 3'($urandom_range(0, P - 1));
        else cfg_cand_en = !cfg_cand_en;
        if (!cfg_cand_en && ($urandom_range(0, 1) == 0)) cfg_cand_en = 1'b1;
        wait_cycles($urandom_range(1, 30));
      end else begin
        wait_cycles($urandom_range(1, 40));
      end
      if (i % 2500 == 2499)
        $display(
            "tb_exch:   %0d exchanges, %0d + %0d offsets, %0d failed",
            i + 1,
            new_offsets(
                0
            ),
            new_offsets(
                1
            ),
            failed
        );
    end
    drain();
    check(new_offsets(0) > count / 20, $sformatf("random traffic gave %0d offsets", new_offsets(0)
          ));
    check(new_offsets(1) > count / 50, $sformatf(
          "random traffic gave %0d candidate offsets", new_offsets(1)));
    check(delta(K_DLY_OUT) > 0 && delta(K_OFS_OUT) > 0 && delta(K_RESEED) > 0,
          "random traffic exercised both gates and re-seeding");
    check(delta(K_EVICT) > 0 && delta(K_EXPIRE) > 0 && delta(K_STALE_DRESP) > 0,
          "random traffic exercised eviction, expiry and stale Delay_Resps");
    check(delta(K_EVICT, 1) > 0 && delta(K_EXPIRE, 1) > 0,
          "random traffic exercised the candidate table");
    $display(
        "tb_exch:   reference XCNT %0d filtered, %0d stale Delay_Resp, %0d evicted, %0d expired",
        delta(K_FILT), delta(K_STALE_DRESP), delta(K_EVICT), delta(K_EXPIRE));
    $display(
        "tb_exch:   candidate CXCNT %0d filtered, %0d stale Delay_Resp, %0d evicted, %0d expired",
        delta(K_FILT, 1), delta(K_STALE_DRESP, 1), delta(K_EVICT, 1), delta(K_EXPIRE, 1));
  endtask

  // Reset values

  task automatic config_reset_values();
    cfg_ref_port       = 3'd0;
    cfg_domain         = 8'd0;
    cfg_master_id      = '0;
    cfg_own_clock_id   = '0;
    cfg_asym           = '0;
    cfg_dly_gate       = '0;
    cfg_ofs_gate       = '0;
    cfg_reseed_cnt     = 8'd4;
    cfg_dly_filt       = 4'd3;
    cfg_gen            = 8'd0;
    cfg_cand_en        = 1'b0;
    cfg_cand_port      = 3'd0;
    cfg_cand_master_id = '0;
    cfg_exch_timeout   = '0;
    cfg_rx_lat         = '0;
    cfg_tx_lat         = '0;
  endtask

  // Leave a core reset with every field at its reset value, so nothing restarts the channels
  //
  // A reset of the minimum three cycles that starts while a reference pair
  // enters the difference pipeline leaves that pair's channel tag in stage 3.
  // The sweep puts the reset start at every stage the one-step Sync can be in.
  task automatic case_reset_values();
    start_case("core reset with every field at its reset value");
    config_reset_values();
    wait_cycles(2);
    drain();
    for (int len = 3; len <= 4; len++) begin
      for (int d = 1; d <= 6; d++) begin
        start_case($sformatf("%0d-cycle reset %0d cycles after a one-step Sync", len, d));
        put_rx(ref_port(), rec_rx(`MTO_MSG_SYNC, next_sync_seq(0), wts(q_of(120 + d, 0)),
                                  ts94(q_of(120 + d, 0) + 1484 * NS), 0, 0));
        wait_cycles(d);
        rst = 1'b1;
        wait_cycles(len);
        rst = 1'b0;

        // Check the outputs without traffic
        wait_cycles(40);
        expect_counts("after reset", 0, 0, 0, 0, 0, 0, 0, 0);
        check(sts_mpd == 0 && sts_ofs == 0 && !sts_ofs_big && !sts_ref_valid, $sformatf(
              "after reset: sts_mpd %0d, sts_ofs %0d, big %0d, valid %0d", sts_mpd,
              $signed(sts_ofs), sts_ofs_big, sts_ref_valid));

        // Send a delay pair, which has no ms since the reset
        delay_pair(q_of(130 + d, 0), 250 * NS, 1000 * NS);
        drain();
        check(sts_mpd == 0, $sformatf("delay pair after reset: sts_mpd %0d, expected 0", sts_mpd));

        // Seed the filter and take one offset
        sync_pair(q_of(140 + d, 0), 250 * NS, 1234 * NS);
        delay_pair(q_of(140 + d, 100000000), 250 * NS, 1234 * NS);
        drain();
        check(sts_mpd == 32'(1234 * 65536), $sformatf(
              "seed after reset: sts_mpd %0d, expected 1234 ns", sts_mpd));
        sync_pair(q_of(140 + d, 200000000), 250 * NS, 1234 * NS);
        drain();
        expect_counts("traffic after reset", 0, 0, 0, 0, 0, 0, 0, 1);
        check(new_offsets() == 1 && last_ofs() == 250 * NS, $sformatf(
              "traffic after reset: %0d offsets, last %0d", new_offsets(), last_ofs()));
      end
    end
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
    case_dreq_order();
    case_dreq_same_cycle();
    case_dreq_expiry();
    case_pstep();
    case_cand_pairing();
    case_cand_restart();
    case_table_timing();
    case_gen_running();
    case_gen_shift();
    case_gen_identity();
    case_gen_cand();
    case_random(20000);
    case_record_before_restart();
    case_ofs_age();
    case_cand_on_ref();
    case_reset_values();
    drain();
    check(model_checks > 1000, $sformatf("model compared %0d active cycles", model_checks));
    $display("tb_exch: model compared %0d active cycles", model_checks);
    $display("tb_exch: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_exch: %0d failures", failed);
    $finish;
  end

endmodule
