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
localparam int XC_DREQ_EVICT = 8;
localparam int XC_DREQ_EXPIRE = 9;
localparam int XC_W = 10;

// Result latencies from the presenting cycle
localparam int XL_FILTERED = 2;
localparam int XL_PAIRING = 3;
localparam int XL_BIG = 9;
localparam int XL_DLY = 13;
localparam int XL_MPD_F = 14;
localparam int XL_OFS = 15;
localparam int XL_ASYM = 7;

// Delay_Req table
localparam int DREQ_ENTRIES = 4;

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
  logic [15:0] exch_timeout;
  logic        cand_en;
  int          cand_port;
  logic [79:0] cand_master_id;
  logic [31:0] cand_asym;
  logic [31:0] rx_lat[8];
  logic [31:0] tx_lat[8];
} exch_cfg_t;

typedef struct {
  logic               ofs_valid;
  logic signed [63:0] ofs;
  logic signed [63:0] sts_ofs;
  logic [31:0]        sts_mpd;
  logic               sts_ofs_big;
  logic [31:0]        sts_big_sec;
  logic [31:0]        sts_big_ns;
  logic [XC_W-1:0]    cnt_inc;
  logic               sts_ref_valid;
  logic               cand_ofs_valid;
  logic               sts_cand_valid;
  logic signed [63:0] sts_cand_ofs;
  logic [31:0]        sts_cand_mpd;
  logic [XC_W-1:0]    cand_cnt_inc;
} exch_out_t;

// Configuration of one channel
typedef struct {
  int          port;
  logic [7:0]  domain;
  logic [79:0] master_id;
  logic [79:0] req_id;
  logic [31:0] asym;
  logic [31:0] dly_gate;
  logic [31:0] ofs_gate;
  logic [7:0]  reseed_cnt;
  logic [3:0]  dly_filt;
  logic [7:0]  gen;
  logic [15:0] exch_timeout;
  logic [31:0] rx_lat;
  logic [31:0] tx_lat;
} chan_cfg_t;

// Outputs of one channel
typedef struct {
  logic               ofs_valid;
  logic signed [63:0] ofs;
  logic signed [63:0] sts_ofs;
  logic [31:0]        sts_mpd;
  logic               sts_ofs_big;
  logic [31:0]        sts_big_sec;
  logic [31:0]        sts_big_ns;
  logic [XC_W-1:0]    cnt_inc;
  logic               sts_valid;
} chan_out_t;

// Scheduled event kinds
localparam int XE_COUNT = 0;
localparam int XE_BIG = 1;
localparam int XE_DELAY = 2;
localparam int XE_MPD = 3;
localparam int XE_OFFSET = 4;
localparam int XE_SHIFT = 5;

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

// One Delay_Req table entry
typedef struct {
  bit                 valid;
  logic [15:0]        seq;
  ts_t                t3;
  logic signed [47:0] p3;
  int                 age;
  longint             written;
  bit                 old;
} dreq_entry_t;

// Difference A - B - C + Q of two {sec, ns, frac} timestamps, Q in 2^-16 ns
function automatic exch_diff_t exch_difference(
    logic [47:0] a_sec, logic [31:0] a_ns, logic [15:0] a_frac, logic [47:0] b_sec,
    logic [31:0] b_ns, logic [15:0] b_frac, logic [63:0] c, wide_t q = 0);
  exch_diff_t r;
  wide_t dsec, dns, d;
  dsec = wide_t'(a_sec) - wide_t'(b_sec);
  dns = wide_t'(a_ns) - wide_t'(b_ns);
  r.big = (dsec < -2 || dsec > 2);
  r.big_sec = 32'(sat(dsec, 32));
  r.big_ns = dns[31:0];
  d = (dsec * wide_t'(NS_PER_SEC) + dns) * 65536 + wide_t'(a_frac) - wide_t'(b_frac);
  d = d - wide_t'(c) + q;
  r.x = d[63:0];
  return r;
endfunction

// Move of mpd_f at a generation change, floor(-(drx + dtx) / 2)
function automatic wide_t mpd_shift(logic [31:0] old_rx, logic [31:0] new_rx, logic [31:0] old_tx,
                                    logic [31:0] new_tx);
  wide_t d;
  d = (wide_t'(new_rx) - wide_t'(old_rx)) + (wide_t'(new_tx) - wide_t'(old_tx));
  return (-d) >>> 1;
endfunction

function automatic logic [31:0] mpd_status(logic signed [63:0] mpd_f);
  if (mpd_f < 0) return 32'd0;
  if (wide_t'(mpd_f) > 64'hFFFF_FFFF) return 32'hFFFF_FFFF;
  return mpd_f[31:0];
endfunction

class exch_chan_model;
  string              name;

  // Pairing state
  bit                 held_v;
  logic        [15:0] held_seq;
  ts_t                held_t2;
  logic        [63:0] held_c;
  logic signed [47:0] held_p2;
  bit                 held_old;
  bit                 last_v;
  logic        [15:0] last_seq;
  dreq_entry_t        table_q      [DREQ_ENTRIES];
  longint             writes;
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

  // Age of the last accepted offset in epochs
  bit                 ofs_seen;
  bit                 ofs_fresh;
  int                 ofs_age;
  bit                 epoch_prev;

  // ASYM of the last cycles, read by an offset at n + XL_ASYM
  logic        [31:0] asym_hist    [16];

  // Outputs of the next cycle and the schedule
  chan_out_t          out;
  exch_ev_t           events       [           $];
  int                 filt_backlog;
  int                 filt_prev;
  longint             cycle;

  // Trace of decisions
  bit                 trace;

  // Totals for the report
  longint             n_offsets;
  longint             n_delays;
  longint             n_evict;
  longint             n_expire;
  longint             n_late;
  longint             n_overwrite;
  longint             n_regen;
  longint             n_fup_released;
  longint             n_dresp_released;

  function new(string name);
    this.name = name;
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
    epoch_prev = 0;
    writes = 0;
    n_offsets = 0;
    n_delays = 0;
    n_evict = 0;
    n_expire = 0;
    n_late = 0;
    n_overwrite = 0;
    n_regen = 0;
    n_fup_released = 0;
    n_dresp_released = 0;
  endfunction

  // State cleared by a restart
  function void clear_channel();
    held_v = 0;
    held_old = 0;
    last_v = 0;
    foreach (table_q[i]) table_q[i] = '{default: 0};
    ms_v = 0;
    mpd_seeded = 0;
    dly_seed = 1;
    ofs_seed = 1;
    dly_rej = 0;
    ofs_rej = 0;
    ofs_seen = 0;
    ofs_fresh = 0;
    ofs_age = 0;
  endfunction

  // Drop work in flight and start over, keeping mpd_f and ofs_pred
  function void restart();
    if (trace && events.size() > 0)
      $display("exch_model: %s cycle %0d restart, %0d events in flight", name, cycle, events.size());
    begin
      exch_ev_t keep[$];
      foreach (events[i]) if (events[i].kind == XE_SHIFT) keep.push_back(events[i]);
      events = keep;
    end
    filt_backlog = 0;
    filt_prev = 0;
    clear_channel();
  endfunction

  // Keep running across a generation change, and move the filter in the slot of a delay pair
  // of the next cycle, so that pairs completed before the change still see the old mpd_f
  function void regen(wide_t shift);
    exch_ev_t ev;
    if (trace)
      $display("exch_model: %s cycle %0d generation change, mpd_f %0d shift %0d", name, cycle,
               mpd_f, shift);
    if (held_v) held_old = 1;
    foreach (table_q[i]) if (table_q[i].valid) table_q[i].old = 1;
    ms_v = 0;
    ev = '{default: 0};
    ev.due = cycle + 1 + XL_MPD_F;
    ev.kind = XE_SHIFT;
    ev.value = shift;
    schedule(ev);
    n_regen++;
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
      if (rej >= limit) begin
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
  function void run_event(exch_ev_t ev, chan_cfg_t cfg);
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
              "exch_model: %s cycle %0d delay mpd %0d mpd_f %0d verdict %0d filt %0d",
              name,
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
      XE_SHIFT: begin
        o = wide_t'(mpd_f) + ev.value;
        mpd_f = o[63:0];
      end
      XE_OFFSET: begin
        if (mpd_seeded) begin
          o = wide_t'(ev.value[63:0]) - wide_t'(mpd_f) -
              wide_t'($signed(asym_hist[(ev.due - XL_OFS + XL_ASYM)&15]));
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
            ofs_seen = 1;
            ofs_age = 0;
            out.cnt_inc[XC_OFFSETS] = 1;
            n_offsets++;
          end
        end
      end
      default:  ;
    endcase
  endfunction

  function bit filtered(logic [7:0] domain, logic [7:0] gen, logic [7:0] rec_cfg_gen,
                        chan_cfg_t cfg);
    return !(domain == cfg.domain && gen == cfg.gen && rec_cfg_gen == cfg.gen);
  endfunction

  // Valid table entry of a sequenceId, or -1
  function int find_entry(logic [15:0] seq);
    foreach (table_q[i]) if (table_q[i].valid && table_q[i].seq == seq) return i;
    return -1;
  endfunction

  function int valid_entries();
    int n;
    n = 0;
    foreach (table_q[i]) n += table_q[i].valid;
    return n;
  endfunction

  function void rx_record(logic [`MTO_RXR_W-1:0] rec, chan_cfg_t cfg, ref int filt);
    logic [`MTO_PR_W-1:0] pr;
    logic [3:0] mt;
    logic [15:0] seq;
    logic signed [47:0] pstep;
    ts_t ts;
    exch_diff_t df;
    exch_ev_t ev;
    int i;
    pr = rec[`MTO_RXR_PR];
    mt = pr[`MTO_PR_MSG_TYPE];
    seq = pr[`MTO_PR_SEQ_ID];
    ts = rec[`MTO_RXR_TS];
    pstep = rec[`MTO_RXR_PSTEP];
    if (mt != `MTO_MSG_SYNC && mt != `MTO_MSG_FOLLOW_UP && mt != `MTO_MSG_DELAY_RESP) return;
    if (filtered(
            pr[`MTO_PR_DOMAIN], rec[`MTO_RXR_GEN], rec[`MTO_RXR_CFG_GEN], cfg
        ) || pr[`MTO_PR_SRC_ID] != cfg.master_id ||
            (mt == `MTO_MSG_DELAY_RESP && pr[`MTO_PR_REQ_ID] != cfg.req_id)) begin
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
          held_old = 0;
          held_seq = seq;
          held_t2  = ts;
          held_c   = pr[`MTO_PR_CORR];
          held_p2  = pstep;
        end else begin
          sync_pair(ts, pstep, pr[`MTO_PR_BODY_SEC], pr[`MTO_PR_BODY_NS], pr[`MTO_PR_CORR]);
        end
      end
      `MTO_MSG_FOLLOW_UP: begin
        if (held_v && held_seq == seq && held_old) begin
          held_v = 0;
          n_fup_released++;
        end else if (held_v && held_seq == seq) begin
          held_v = 0;
          sync_pair(held_t2, held_p2, pr[`MTO_PR_BODY_SEC], pr[`MTO_PR_BODY_NS],
                    held_c + pr[`MTO_PR_CORR]);
        end else count_later(XC_STALE_FUP, cycle + XL_PAIRING);
      end
      default: begin
        i = find_entry(seq);
        if (i >= 0 && table_q[i].old) begin
          table_q[i].valid = 0;
          n_dresp_released++;
        end else if (i >= 0) begin
          if (writes - table_q[i].written >= DREQ_ENTRIES) n_late++;
          table_q[i].valid = 0;
          df = exch_difference(
              pr[`MTO_PR_BODY_SEC],
              pr[`MTO_PR_BODY_NS],
              16'd0,
              table_q[i].t3[`MTO_TS_SEC],
              32'(table_q[i].t3[`MTO_TS_NS]),
              table_q[i].t3[`MTO_TS_FRAC],
              pr[`MTO_PR_CORR],
              -wide_t'(table_q[i].p3)
          );
          if (!df.big && ms_v) begin
            ev = '{default: 0};
            ev.due = cycle + XL_DLY;
            ev.kind = XE_DELAY;
            ev.value = (wide_t'(ms) + wide_t'(df.x)) >>> 1;
            if (trace)
              $display(
                  "exch_model: %s cycle %0d delay pair seq %0d ms %0d sm %0d",
                  name,
                  cycle,
                  seq,
                  ms,
                  df.x
              );
            schedule(ev);
          end
        end else count_later(XC_STALE_DRESP, cycle + XL_PAIRING);
      end
    endcase
  endfunction

  // Complete a Sync pair
  function void sync_pair(ts_t t2, logic signed [47:0] p2, logic [47:0] t1_sec, logic [31:0] t1_ns,
                          logic [63:0] c_s);
    exch_diff_t df;
    exch_ev_t   ev;
    df = exch_difference(
        t2[`MTO_TS_SEC],
        32'(t2[`MTO_TS_NS]),
        t2[`MTO_TS_FRAC],
        t1_sec,
        t1_ns,
        16'd0,
        c_s,
        wide_t'(p2)
    );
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

  // Keep a Delay_Req in the table
  function void tx_record(logic [`MTO_TXR_W-1:0] rec, chan_cfg_t cfg, ref int filt);
    int i, oldest;
    logic [15:0] seq;
    if (rec[`MTO_TXR_MSG_TYPE] != `MTO_MSG_DELAY_REQ) return;
    if (filtered(rec[`MTO_TXR_DOMAIN], rec[`MTO_TXR_GEN], rec[`MTO_TXR_CFG_GEN], cfg)) begin
      filt++;
      return;
    end
    seq = rec[`MTO_TXR_SEQ_ID];

    // Overwrite, take a free entry or evict the one written longest ago
    i   = find_entry(seq);
    if (i >= 0) n_overwrite++;
    if (i < 0)
      foreach (table_q[k])
      if (!table_q[k].valid) begin
        i = k;
        break;
      end
    if (i < 0) begin
      oldest = 0;
      foreach (table_q[k]) if (table_q[k].written < table_q[oldest].written) oldest = k;
      i = oldest;
      count_later(XC_DREQ_EVICT, cycle + XL_PAIRING);
      n_evict++;
      if (trace)
        $display(
            "exch_model: %s cycle %0d Delay_Req %0d evicts %0d", name, cycle, seq, table_q[i].seq
        );
    end
    table_q[i].valid = 1;
    table_q[i].seq = seq;
    table_q[i].t3 = rec[`MTO_TXR_TS];
    table_q[i].p3 = rec[`MTO_TXR_PSTEP];
    table_q[i].age = 0;
    table_q[i].written = writes;
    table_q[i].old = 0;
    writes++;
  endfunction

  // Age the table at an epoch and release the entries that reach the timeout
  function void age_table(logic [15:0] timeout);
    int expired;
    expired = 0;
    foreach (table_q[i])
    if (table_q[i].valid) begin
      if (table_q[i].age < 65535) table_q[i].age++;
      if (timeout != 0 && table_q[i].age >= int'(timeout)) begin
        table_q[i].valid = 0;
        count_later(XC_DREQ_EXPIRE, cycle + XL_PAIRING + expired);
        expired++;
        n_expire++;
        if (trace)
          $display("exch_model: %s cycle %0d Delay_Req %0d expires", name, cycle, table_q[i].seq);
      end
    end
  endfunction

  // Advance one cycle: restart, hold, reseed, epoch and this cycle's records of the port
  function void tick(chan_cfg_t cfg, bit do_restart, bit hold, bit gen_change, wide_t shift,
                     logic reseed, logic epoch, bit rx_v, logic [`MTO_RXR_W-1:0] rx, bit tx_v,
                     logic [`MTO_TXR_W-1:0] tx);
    exch_ev_t keep[$];
    exch_ev_t due_now[$];
    int filt;
    bit ofs_shown;
    bit live;

    // Pulses last one cycle
    ofs_shown = out.ofs_valid;
    out.ofs_valid = 0;
    out.cnt_inc = 0;

    // Judge and age the last offset, with the epoch one cycle late as the gate sees it
    //
    // An epoch counts only when no offset came out since the epoch before it.
    live = ofs_seen && (cfg.exch_timeout == 0 || ofs_age < int'(cfg.exch_timeout));
    if (epoch_prev && !ofs_fresh && !ofs_shown && ofs_age < 65535) ofs_age++;
    ofs_fresh  = ofs_shown || (ofs_fresh && !epoch_prev);
    epoch_prev = epoch;

    if (do_restart || hold) begin
      restart();
      live = 0;
    end

    // Show mpd_f of this cycle next cycle
    out.sts_mpd = mpd_status(mpd_f);
    asym_hist[cycle&15] = cfg.asym;

    if (gen_change && !do_restart && !hold) regen(shift);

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
    out.sts_valid = out.ofs_valid || live;

    // Re-seed both gates for later decisions
    if (reseed) begin
      dly_seed = 1;
      ofs_seed = 1;
      dly_rej  = 0;
      ofs_rej  = 0;
    end

    // Match the Delay_Resp, age the table at an epoch, then keep the Delay_Req
    filt = 0;
    if (!hold) begin
      if (rx_v) rx_record(rx, cfg, filt);
      if (epoch) age_table(cfg.exch_timeout);
      if (tx_v) tx_record(tx, cfg, filt);
    end
    filt_prev = filt;
    cycle++;
  endfunction
endclass

// Reference and candidate channels
class exch_model;
  int                   num_ports;
  exch_chan_model       ref_chan;
  exch_chan_model       cand_chan;
  exch_out_t            out;

  // Configuration of the previous cycle
  bit                   have_prev;
  logic           [7:0] prev_gen;
  int                   prev_ref;
  logic                 prev_cand_en;
  int                   prev_cand_port;
  logic           [7:0] prev_domain;
  logic          [79:0] prev_master_id;
  logic          [79:0] prev_cand_master_id;
  logic          [63:0] prev_own_clock_id;
  logic          [31:0] prev_rx_lat          [8];
  logic          [31:0] prev_tx_lat          [8];

  bit                   trace;

  // Totals of the reference channel for the report
  longint               n_offsets;
  longint               n_delays;

  function new(int num_ports);
    this.num_ports = num_ports;
    ref_chan = new("ref");
    cand_chan = new("cand");
    trace = 0;
    reset();
  endfunction

  function void reset();
    ref_chan.reset();
    cand_chan.reset();
    out = '{default: 0};
    have_prev = 0;
    n_offsets = 0;
    n_delays = 0;
  endfunction

  function chan_cfg_t ref_cfg(exch_cfg_t cfg);
    chan_cfg_t c;
    c.port = cfg.ref_port;
    c.domain = cfg.domain;
    c.master_id = cfg.master_id;
    c.req_id = {cfg.own_clock_id, 16'(cfg.ref_port + 1)};
    c.asym = cfg.asym;
    c.dly_gate = cfg.dly_gate;
    c.ofs_gate = cfg.ofs_gate;
    c.reseed_cnt = cfg.reseed_cnt;
    c.dly_filt = cfg.dly_filt;
    c.gen = cfg.gen;
    c.exch_timeout = cfg.exch_timeout;
    c.rx_lat = cfg.rx_lat[cfg.ref_port&7];
    c.tx_lat = cfg.tx_lat[cfg.ref_port&7];
    return c;
  endfunction

  function chan_cfg_t cand_cfg(exch_cfg_t cfg);
    chan_cfg_t c;
    c = ref_cfg(cfg);
    c.port = cfg.cand_port;
    c.master_id = cfg.cand_master_id;
    c.req_id = {cfg.own_clock_id, 16'(cfg.cand_port + 1)};
    c.asym = cfg.cand_asym;
    c.rx_lat = cfg.rx_lat[cfg.cand_port&7];
    c.tx_lat = cfg.tx_lat[cfg.cand_port&7];
    return c;
  endfunction

  // Advance one cycle: inputs of this cycle in, outputs of the next cycle in out
  function void tick(exch_cfg_t cfg, logic reseed, logic epoch, logic [7:0] rx_valid,
                     logic [`MTO_RXR_W-1:0] rx_rec[8], logic [7:0] tx_valid,
                     logic [`MTO_TXR_W-1:0] tx_rec[8]);
    chan_cfg_t rc, cc;
    bit ref_restart, cand_restart, gen_change, rp_ok, cp_ok;
    wide_t ref_shift, cand_shift;
    rc = ref_cfg(cfg);
    cc = cand_cfg(cfg);
    ref_chan.trace = trace;
    cand_chan.trace = trace;

    // Restart on a change of identity, follow a generation change otherwise
    ref_restart = have_prev && (cfg.ref_port != prev_ref || cfg.domain != prev_domain ||
                                cfg.master_id != prev_master_id ||
                                cfg.own_clock_id != prev_own_clock_id);
    cand_restart = have_prev && (cfg.cand_port != prev_cand_port || cfg.cand_en != prev_cand_en ||
                                 cfg.domain != prev_domain ||
                                 cfg.cand_master_id != prev_cand_master_id ||
                                 cfg.own_clock_id != prev_own_clock_id);
    gen_change = have_prev && cfg.gen != prev_gen;
    rp_ok = (cfg.ref_port < num_ports);
    cp_ok = (cfg.cand_port < num_ports);
    ref_shift = 0;
    cand_shift = 0;
    if (gen_change && rp_ok)
      ref_shift = mpd_shift(prev_rx_lat[cfg.ref_port], cfg.rx_lat[cfg.ref_port],
                            prev_tx_lat[cfg.ref_port], cfg.tx_lat[cfg.ref_port]);
    if (gen_change && cp_ok)
      cand_shift = mpd_shift(prev_rx_lat[cfg.cand_port], cfg.rx_lat[cfg.cand_port],
                             prev_tx_lat[cfg.cand_port], cfg.tx_lat[cfg.cand_port]);
    have_prev = 1;
    prev_gen = cfg.gen;
    prev_ref = cfg.ref_port;
    prev_cand_en = cfg.cand_en;
    prev_cand_port = cfg.cand_port;
    prev_domain = cfg.domain;
    prev_master_id = cfg.master_id;
    prev_cand_master_id = cfg.cand_master_id;
    prev_own_clock_id = cfg.own_clock_id;
    prev_rx_lat = cfg.rx_lat;
    prev_tx_lat = cfg.tx_lat;

    ref_chan.tick(rc, ref_restart, 0, gen_change, ref_shift, reseed, epoch,
                  rp_ok && rx_valid[rc.port&7], rx_rec[rc.port&7], rp_ok && tx_valid[rc.port&7],
                  tx_rec[rc.port&7]);
    cand_chan.tick(cc, cand_restart, !cfg.cand_en, gen_change, cand_shift, 1'b0, epoch,
                   cp_ok && rx_valid[cc.port&7], rx_rec[cc.port&7], cp_ok && tx_valid[cc.port&7],
                   tx_rec[cc.port&7]);

    out.ofs_valid = ref_chan.out.ofs_valid;
    out.ofs = ref_chan.out.ofs;
    out.sts_ofs = ref_chan.out.sts_ofs;
    out.sts_mpd = ref_chan.out.sts_mpd;
    out.sts_ofs_big = ref_chan.out.sts_ofs_big;
    out.sts_big_sec = ref_chan.out.sts_big_sec;
    out.sts_big_ns = ref_chan.out.sts_big_ns;
    out.cnt_inc = ref_chan.out.cnt_inc;
    out.sts_ref_valid = ref_chan.out.sts_valid;
    out.cand_ofs_valid = cand_chan.out.ofs_valid;
    out.sts_cand_valid = cand_chan.out.sts_valid;
    out.sts_cand_ofs = cand_chan.out.sts_ofs;
    out.sts_cand_mpd = cand_chan.out.sts_mpd;
    out.cand_cnt_inc = cand_chan.out.cnt_inc;
    n_offsets = ref_chan.n_offsets;
    n_delays = ref_chan.n_delays;
  endfunction
endclass
