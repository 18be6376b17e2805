// Exchange model

// Exchange counter bits
localparam int XC_FILTERED = 0;
localparam int XC_STALE_FUP = 1;
localparam int XC_STALE_DRESP = 2;
localparam int XC_GAP = 3;
localparam int XC_DLY_OUTLIER = 4;
localparam int XC_OFS_OUTLIER = 5;
localparam int XC_RESEED = 6;
localparam int XC_OFFSETS = 7;

// Result latencies from the presenting cycle
localparam int XL_FILTERED = 2;
localparam int XL_PAIRING = 3;
localparam int XL_BIG = 9;
localparam int XL_DLY = 13;
localparam int XL_MPD_F = 14;
localparam int XL_OFS = 15;

typedef struct {
  int          ref_port;
  logic [7:0]  domain;
  logic [79:0] master_id;
  logic [63:0] own_clock_id;
  logic [31:0] asym;
  logic [31:0] dly_gate;
  logic [31:0] ofs_gate;
  logic [7:0]  reseed_cnt;
  logic [3:0]  dly_filt;
  logic [7:0]  gen;
} exch_cfg_t;

typedef struct {
  logic               ofs_valid;
  logic signed [63:0] ofs;
  logic signed [63:0] sts_ofs;
  logic [31:0]        sts_mpd;
  logic               sts_ofs_big;
  logic [31:0]        sts_big_sec;
  logic [31:0]        sts_big_ns;
  logic [7:0]         cnt_inc;
} exch_out_t;

// Scheduled event kinds
localparam int XE_COUNT = 0;
localparam int XE_BIG = 1;
localparam int XE_DELAY = 2;
localparam int XE_MPD = 3;
localparam int XE_OFFSET = 4;

typedef struct {
  longint      due;
  int          kind;
  int          bit_index;
  logic        big;
  logic [31:0] big_sec;
  logic [31:0] big_ns;
  wide_t       value;
} exch_ev_t;

// Result of one timestamp difference
typedef struct {
  logic               big;
  logic signed [63:0] x;
  logic [31:0]        big_sec;
  logic [31:0]        big_ns;
} exch_diff_t;

// Difference A - B - C of two {sec, ns, frac} timestamps
function automatic exch_diff_t exch_difference(
    logic [47:0] a_sec, logic [31:0] a_ns, logic [15:0] a_frac, logic [47:0] b_sec,
    logic [31:0] b_ns, logic [15:0] b_frac, logic [63:0] c);
  exch_diff_t r;
  wide_t dsec, dns, d;
  dsec = wide_t'(a_sec) - wide_t'(b_sec);
  dns = wide_t'(a_ns) - wide_t'(b_ns);
  r.big = (dsec < -2 || dsec > 2);
  r.big_sec = 32'(sat(dsec, 32));
  r.big_ns = dns[31:0];
  d = (dsec * wide_t'(NS_PER_SEC) + dns) * 65536 + wide_t'(a_frac) - wide_t'(b_frac);
  d = d - wide_t'(c);
  r.x = d[63:0];
  return r;
endfunction

class exch_model;
  int                 num_ports;

  // Pairing state
  bit                 held_v;
  logic        [15:0] held_seq;
  ts_t                held_t2;
  logic        [63:0] held_c;
  bit                 last_v;
  logic        [15:0] last_seq;
  bit                 dreq_v;
  logic        [15:0] dreq_seq;
  ts_t                dreq_t3;
  bit                 ms_v;
  logic signed [63:0] ms;

  // Filter and gates
  bit                 mpd_seeded;
  logic signed [63:0] mpd_f;
  logic signed [63:0] ofs_pred;
  bit                 dly_seed;
  bit                 ofs_seed;
  int                 dly_rej;
  int                 ofs_rej;

  // Outputs of the next cycle and the schedule
  exch_out_t          out;
  exch_ev_t           events       [$];
  int                 filt_backlog;
  int                 filt_prev;
  longint             cycle;
  bit                 have_prev;
  logic        [ 7:0] prev_gen;
  int                 prev_ref;

  // Trace of decisions
  bit                 trace;

  // Totals for the report
  longint             n_offsets;
  longint             n_delays;

  function new(int num_ports);
    this.num_ports = num_ports;
    trace = 0;
    reset();
  endfunction

  function void reset();
    clear_channel();
    mpd_f = 0;
    ofs_pred = 0;
    out = '{default: 0};
    events.delete();
    filt_backlog = 0;
    filt_prev = 0;
    cycle = 0;
    have_prev = 0;
    n_offsets = 0;
    n_delays = 0;
  endfunction

  // Reset, generation or reference change
  function void clear_channel();
    held_v = 0;
    last_v = 0;
    dreq_v = 0;
    ms_v = 0;
    mpd_seeded = 0;
    dly_seed = 1;
    ofs_seed = 1;
    dly_rej = 0;
    ofs_rej = 0;
  endfunction

  function void schedule(exch_ev_t ev);
    events.push_back(ev);
  endfunction

  function void count_later(int bit_index, longint due);
    exch_ev_t ev;
    ev = '{default: 0};
    ev.due = due;
    ev.kind = XE_COUNT;
    ev.bit_index = bit_index;
    schedule(ev);
  endfunction

  // Gate decision (0 delay, 1 offset): 0 seed, 1 accepted, 2 outlier
  function int gate_decide(int which, wide_t x, logic [31:0] g, logic [7:0] reseed_cnt,
                           output bit reseeded);
    int limit;
    bit seed;
    int rej;
    reseeded = 0;
    limit = (reseed_cnt == 0) ? 1 : int'(reseed_cnt);
    seed = (which == 0) ? dly_seed : ofs_seed;
    rej = (which == 0) ? dly_rej : ofs_rej;
    if (seed) begin
      seed = 0;
      rej = 0;
      gate_decide = 0;
    end else if (g != 0 && abs_w(x) > wide_t'(g)) begin
      rej = (rej + 1) & 8'hFF;
      if (rej == limit) begin
        seed = 1;
        rej = 0;
        reseeded = 1;
      end
      gate_decide = 2;
    end else begin
      rej = 0;
      gate_decide = 1;
    end
    if (which == 0) begin
      dly_seed = seed;
      dly_rej  = rej;
    end else begin
      ofs_seed = seed;
      ofs_rej  = rej;
    end
  endfunction

  // Run one event whose results appear in the next cycle
  function void run_event(exch_ev_t ev, exch_cfg_t cfg);
    bit reseeded;
    int verdict;
    wide_t mpd, d, o, q;
    case (ev.kind)
      XE_COUNT: out.cnt_inc[ev.bit_index] = 1;
      XE_BIG: begin
        out.sts_ofs_big = ev.big;
        if (ev.big) begin
          out.sts_big_sec = ev.big_sec;
          out.sts_big_ns  = ev.big_ns;
        end
      end
      XE_DELAY: begin
        mpd = ev.value;
        d = mpd - wide_t'(mpd_f);
        verdict = gate_decide(0, d, cfg.dly_gate, cfg.reseed_cnt, reseeded);
        if (verdict == 2) out.cnt_inc[XC_DLY_OUTLIER] = 1;
        if (reseeded) out.cnt_inc[XC_RESEED] = 1;
        if (trace)
          $display(
              "exch_model: cycle %0d delay mpd %0d mpd_f %0d verdict %0d filt %0d",
              cycle,
              mpd,
              mpd_f,
              verdict,
              cfg.dly_filt
          );
        if (verdict != 2) begin
          exch_ev_t m;
          m = '{default: 0};
          m.due = ev.due + (XL_MPD_F - XL_DLY);
          m.kind = XE_MPD;
          m.value = (verdict == 0) ? mpd : wide_t'(mpd_f) + rsh(d, int'(cfg.dly_filt));
          schedule(m);
          n_delays++;
        end
      end
      XE_MPD: begin
        mpd_f = ev.value[63:0];
        mpd_seeded = 1;
      end
      XE_OFFSET: begin
        if (mpd_seeded) begin
          o = wide_t'(ev.value[63:0]) - wide_t'(mpd_f) - wide_t'($signed(cfg.asym));
          o = wide_t'($signed(o[63:0]));
          q = o - wide_t'(ofs_pred);
          verdict = gate_decide(1, q, cfg.ofs_gate, cfg.reseed_cnt, reseeded);
          if (verdict == 2) out.cnt_inc[XC_OFS_OUTLIER] = 1;
          if (reseeded) out.cnt_inc[XC_RESEED] = 1;
          if (verdict != 2) begin
            ofs_pred = o[63:0];
            out.ofs_valid = 1;
            out.ofs = o[63:0];
            out.sts_ofs = o[63:0];
            out.cnt_inc[XC_OFFSETS] = 1;
            n_offsets++;
          end
        end
      end
      default:  ;
    endcase
  endfunction

  // Judge one record of the reference port; returns 1 when it is filtered
  function bit filtered(logic [7:0] domain, logic [7:0] gen, logic [7:0] rec_cfg_gen,
                        exch_cfg_t cfg);
    return !(domain == cfg.domain && gen == cfg.gen && rec_cfg_gen == cfg.gen);
  endfunction

  function void rx_record(logic [`MTO_RXR_W-1:0] rec, exch_cfg_t cfg, ref int filt);
    logic [`MTO_PR_W-1:0] pr;
    logic [3:0] mt;
    logic [15:0] seq;
    ts_t ts;
    exch_diff_t df;
    exch_ev_t ev;
    pr  = rec[`MTO_RXR_PR];
    mt  = pr[`MTO_PR_MSG_TYPE];
    seq = pr[`MTO_PR_SEQ_ID];
    ts  = rec[`MTO_RXR_TS];
    if (mt != `MTO_MSG_SYNC && mt != `MTO_MSG_FOLLOW_UP && mt != `MTO_MSG_DELAY_RESP) return;
    if (filtered(
            pr[`MTO_PR_DOMAIN], rec[`MTO_RXR_GEN], rec[`MTO_RXR_CFG_GEN], cfg
        ) || pr[`MTO_PR_SRC_ID] != cfg.master_id ||
            (mt == `MTO_MSG_DELAY_RESP &&
             pr[`MTO_PR_REQ_ID] != {cfg.own_clock_id, 16'(cfg.ref_port + 1)})) begin
      filt++;
      return;
    end
    df.big = 0;
    case (mt)
      `MTO_MSG_SYNC: begin
        if (last_v && seq != 16'(last_seq + 1)) count_later(XC_GAP, cycle + XL_PAIRING);
        held_v   = 0;
        last_v   = 1;
        last_seq = seq;
        if (pr[12+`MTO_FLAG_TWO_STEP]) begin
          held_v   = 1;
          held_seq = seq;
          held_t2  = ts;
          held_c   = pr[`MTO_PR_CORR];
        end else begin
          sync_pair(ts, pr[`MTO_PR_BODY_SEC], pr[`MTO_PR_BODY_NS], pr[`MTO_PR_CORR]);
        end
      end
      `MTO_MSG_FOLLOW_UP: begin
        if (held_v && held_seq == seq) begin
          held_v = 0;
          sync_pair(held_t2, pr[`MTO_PR_BODY_SEC], pr[`MTO_PR_BODY_NS], held_c + pr[`MTO_PR_CORR]);
        end else count_later(XC_STALE_FUP, cycle + XL_PAIRING);
      end
      default: begin
        if (dreq_v && dreq_seq == seq) begin
          dreq_v = 0;
          df = exch_difference(
              pr[`MTO_PR_BODY_SEC],
              pr[`MTO_PR_BODY_NS],
              16'd0,
              dreq_t3[`MTO_TS_SEC],
              32'(dreq_t3[`MTO_TS_NS]),
              dreq_t3[`MTO_TS_FRAC],
              pr[`MTO_PR_CORR]
          );
          if (!df.big && ms_v) begin
            ev = '{default: 0};
            ev.due = cycle + XL_DLY;
            ev.kind = XE_DELAY;
            ev.value = (wide_t'(ms) + wide_t'(df.x)) >>> 1;
            if (trace) $display("exch_model: cycle %0d delay pair ms %0d sm %0d", cycle, ms, df.x);
            schedule(ev);
          end
        end else count_later(XC_STALE_DRESP, cycle + XL_PAIRING);
      end
    endcase
  endfunction

  // Complete a Sync pair
  function void sync_pair(ts_t t2, logic [47:0] t1_sec, logic [31:0] t1_ns, logic [63:0] c_s);
    exch_diff_t df;
    exch_ev_t   ev;
    df = exch_difference(t2[`MTO_TS_SEC], 32'(t2[`MTO_TS_NS]), t2[`MTO_TS_FRAC], t1_sec, t1_ns,
                         16'd0, c_s);
    ev = '{default: 0};
    ev.due = cycle + XL_BIG;
    ev.kind = XE_BIG;
    ev.big = df.big;
    ev.big_sec = df.big_sec;
    ev.big_ns = df.big_ns;
    schedule(ev);
    if (df.big) begin
      ms_v = 0;
      return;
    end
    ms_v = 1;
    ms = df.x;
    ev = '{default: 0};
    ev.due = cycle + XL_OFS;
    ev.kind = XE_OFFSET;
    ev.value = wide_t'(df.x);
    schedule(ev);
  endfunction

  function void tx_record(logic [`MTO_TXR_W-1:0] rec, exch_cfg_t cfg, ref int filt);
    if (rec[`MTO_TXR_MSG_TYPE] != `MTO_MSG_DELAY_REQ) return;
    if (filtered(rec[`MTO_TXR_DOMAIN], rec[`MTO_TXR_GEN], rec[`MTO_TXR_CFG_GEN], cfg)) begin
      filt++;
      return;
    end
    dreq_v   = 1;
    dreq_seq = rec[`MTO_TXR_SEQ_ID];
    dreq_t3  = rec[`MTO_TXR_TS];
  endfunction

  // Advance one cycle: inputs of this cycle in, outputs of the next cycle in out
  function void tick(exch_cfg_t cfg, logic reseed, logic [7:0] rx_valid,
                     logic [`MTO_RXR_W-1:0] rx_rec[8], logic [7:0] tx_valid,
                     logic [`MTO_TXR_W-1:0] tx_rec[8]);
    exch_ev_t keep[$];
    exch_ev_t due_now[$];
    int filt;

    // Pulses last one cycle
    out.ofs_valid = 0;
    out.cnt_inc   = 0;

    // Drop everything in flight on a generation or reference change
    if (have_prev && (cfg.gen != prev_gen || cfg.ref_port != prev_ref)) begin
      if (trace) $display("exch_model: cycle %0d change, %0d events dropped", cycle, events.size());
      events.delete();
      filt_backlog = 0;
      filt_prev = 0;
      clear_channel();
    end
    have_prev = 1;
    prev_gen  = cfg.gen;
    prev_ref  = cfg.ref_port;

    // Show mpd_f of this cycle next cycle
    if (mpd_f < 0) out.sts_mpd = 0;
    else if (wide_t'(mpd_f) > 64'hFFFF_FFFF) out.sts_mpd = 32'hFFFF_FFFF;
    else out.sts_mpd = mpd_f[31:0];

    // Emit filtered increments one per cycle
    filt_backlog += filt_prev;
    if (filt_backlog > 0) begin
      out.cnt_inc[XC_FILTERED] = 1;
      filt_backlog--;
    end

    // Run the events due next cycle, in the order they were made
    foreach (events[i]) begin
      if (events[i].due == cycle + 1) due_now.push_back(events[i]);
      else keep.push_back(events[i]);
    end
    events = keep;
    foreach (due_now[i]) run_event(due_now[i], cfg);

    // Re-seed both gates for later decisions
    if (reseed) begin
      dly_seed = 1;
      ofs_seed = 1;
      dly_rej  = 0;
      ofs_rej  = 0;
    end

    // Take this cycle's records, RX before TX
    filt = 0;
    if (cfg.ref_port < num_ports) begin
      if (rx_valid[cfg.ref_port]) rx_record(rx_rec[cfg.ref_port], cfg, filt);
      if (tx_valid[cfg.ref_port]) tx_record(tx_rec[cfg.ref_port], cfg, filt);
    end
    filt_prev = filt;
    cycle++;
  endfunction
endclass
