// Servo model

localparam int SERVO_LATENCY = 64;

localparam logic [2:0] ST_FREE = `MTO_ST_FREE;
localparam logic [2:0] ST_FLL = `MTO_ST_FLL;
localparam logic [2:0] ST_PLL = `MTO_ST_PLL;
localparam logic [2:0] ST_HOLD = `MTO_ST_HOLD;

// Empty PLL epochs that mean the phase samples are lost
localparam int PH_GAP_LOST = 8;

typedef struct {
  logic                   servo_en;
  logic                   time_en;
  logic                   align_en;
  logic [`MTO_GAIN_W-1:0] fll_gain;
  logic [`MTO_GAIN_W-1:0] freq_kp;
  logic [`MTO_GAIN_W-1:0] freq_ki;
  logic [`MTO_GAIN_W-1:0] time_kp;
  logic [`MTO_GAIN_W-1:0] time_ki;
  logic [`MTO_GAIN_W-1:0] align_gain;
  logic [31:0]            ffw_max;
  logic [31:0]            ffw_dmax;
  logic [31:0]            align_max;
  logic [31:0]            trim_max;
  logic [31:0]            lock_ph_thr;
  logic [31:0]            unlock_ph_thr;
  logic [31:0]            lock_ofs_thr;
  logic [31:0]            unlock_ofs_thr;
  logic [7:0]             lock_cnt;
  logic [31:0]            align_thr;
  logic [31:0]            unalign_thr;
  logic [15:0]            exch_timeout;
} servo_cfg_t;

// Inputs of one port as used by one epoch
typedef struct {
  logic [31:0] ph;
  logic        ph_ok;
  logic        link;
  logic        stopped;
  logic        in_range;
  logic        fdet_new;
  logic [31:0] fdet;
  logic        ph_sample;
} servo_port_t;

// Inputs of one epoch: every port, the reference before and after the commit, and the offset
typedef struct {
  servo_port_t port[8];
  int          ref_old;
  int          ref_new;
  logic        handover;
  logic [31:0] res;
  logic        ofs_new;
  logic [63:0] ofs;
} servo_in_t;

typedef struct {
  logic [2:0]         state;
  logic               locked;
  logic               aligned;
  logic               ref_ok;
  logic signed [39:0] ffw;
  logic signed [39:0] trim;
  logic [31:0]        phase_err;
  logic [31:0]        residue;
  logic               slew_valid;
  logic signed [63:0] slew_add;
  logic               align_valid;
  logic signed [31:0] align_move;
  logic               trim_valid;
  logic               exch_reseed;
  logic               switchover;
} servo_out_t;

class servo_model;
  int                 log2n;

  // Loop state
  logic        [ 2:0] state;
  logic signed [39:0] ffw;
  logic signed [63:0] i_f;
  logic        [31:0] sp;
  logic signed [63:0] i_t;
  logic signed [39:0] trim;
  logic signed [63:0] o_last;
  int                 lock_cnt;
  int                 algn_cnt;
  logic               locked;
  logic               aligned;
  logic               ref_ok;
  logic        [31:0] phase_err;
  logic        [31:0] residue;
  logic signed [39:0] ffw_avg;
  logic signed [39:0] trim_avg;
  logic        [31:0] e_p;
  logic        [22:0] kp_p;
  int                 ph_gap;
  int                 ofs_gap;

  // Events of the last update, for coverage
  bit                 hit_ffw_max;
  bit                 hit_ffw_dmax;
  bit                 held_i_f;
  bit                 moved_i_f;
  bit                 hit_trim_max;
  bit                 held_i_t;
  bit                 hit_align_max;
  bit                 did_handover;
  bit                 did_pll;
  bit                 did_fll;
  bit                 did_hold_enter;
  bit                 did_hold_exit;
  bit                 did_switchover;
  bit                 did_restart;
  bit                 sat_hi[string];
  bit                 sat_lo[string];
  int                 port_used;
  bit                 lost_ref;
  bit                 lost_ph;
  bit                 lost_ofs;

  function new(int log2n);
    this.log2n = log2n;
    reset();
  endfunction

  function void reset();
    state = ST_FREE;
    ffw = 0;
    i_f = 0;
    sp = 0;
    i_t = 0;
    trim = 0;
    o_last = 0;
    lock_cnt = 0;
    algn_cnt = 0;
    locked = 0;
    aligned = 0;
    ref_ok = 0;
    phase_err = 0;
    residue = 0;
    ffw_avg = 0;
    trim_avg = 0;
    e_p = 0;
    kp_p = 0;
    ph_gap = 0;
    ofs_gap = 0;
  endfunction

  function void clear_lock();
    locked   = 0;
    aligned  = 0;
    lock_cnt = 0;
    algn_cnt = 0;
  endfunction

  // Range and rate limit of the FFW
  function logic signed [39:0] limit_ffw(wide_t ffw_raw, servo_cfg_t cfg);
    wide_t a_f, lim, step;
    a_f = wide_t'((cfg.ffw_max > 32'h7FFF_FFFF) ? 32'h7FFF_FFFF : cfg.ffw_max) <<< 8;
    lim = clamp(ffw_raw, a_f);
    step = clamp(lim - wide_t'(ffw), wide_t'(cfg.ffw_dmax));
    hit_ffw_max = (lim != ffw_raw);
    hit_ffw_dmax = (step != lim - wide_t'(ffw));
    return 40'(wide_t'(ffw) + step);
  endfunction

  // Move towards the averages without updating the loops
  function void holdover_move(servo_cfg_t cfg);
    wide_t a_t;
    ffw  = limit_ffw(wide_t'(ffw_avg), cfg);
    a_t  = wide_t'((cfg.trim_max > 32'h7FFF_FFFF) ? 32'h7FFF_FFFF : cfg.trim_max) <<< 8;
    trim = 40'(clamp(wide_t'(trim_avg), a_t));
    i_t  = 64'(trim);
  endfunction

  // Saturate a named sum to 64 bits and note the side it left on
  function wide_t sat64(wide_t x, string name);
    wide_t y;
    y = sat(x, 64);
    if (x > y) sat_hi[name] = 1;
    if (x < y) sat_lo[name] = 1;
    return y;
  endfunction

  // One epoch update
  function servo_out_t step(servo_in_t in, servo_cfg_t cfg);
    servo_out_t o;
    wide_t e, d_f, p_f, k_f, i_try, ffw_raw, a, k_t, t_try, a_t, abs_e, abs_o, abs_r;
    logic signed [31:0] e32;
    logic signed [39:0] ffw_new;
    bit pll_update;
    bit lost;
    bit ref_change;
    bit switchover;
    servo_port_t pi;

    o = '{default: 0};
    hit_ffw_max = 0;
    hit_ffw_dmax = 0;
    held_i_f = 0;
    moved_i_f = 0;
    hit_trim_max = 0;
    held_i_t = 0;
    hit_align_max = 0;
    did_handover = 0;
    did_pll = 0;
    did_fll = 0;
    did_hold_enter = 0;
    did_hold_exit = 0;
    did_switchover = 0;
    did_restart = 0;
    sat_hi.delete();
    sat_lo.delete();
    pll_update = 0;

    // Run on the new port for a switchover and on the port of cycle E otherwise
    ref_change = (in.ref_new != in.ref_old);
    switchover = in.handover && cfg.servo_en && state == ST_PLL;
    port_used = (switchover ? in.ref_new : in.ref_old) & 7;
    pi = in.port[port_used];

    // Rebase the setpoint so that e carries over to the new port
    if (switchover) begin
      if (in.port[in.ref_old&7].ph_ok) sp = sp + in.port[in.ref_new&7].ph - in.port[in.ref_old&7].ph;
      else sp = in.port[in.ref_new&7].ph + e_p;
      o.switchover = 1;
      did_switchover = 1;
    end

    ref_ok  = pi.link && !pi.stopped && pi.in_range;
    residue = in.res;
    if (in.ofs_new) o_last = in.ofs;

    // Gap counts and the judgement of the reference
    if (state != ST_PLL || pi.ph_sample) ph_gap = 0;
    else if (ph_gap < 15) ph_gap++;
    if (state != ST_PLL || in.ofs_new || !cfg.time_en) ofs_gap = 0;
    else if (ofs_gap < 65535) ofs_gap++;
    lost_ref = !ref_ok;
    lost_ph = ph_gap >= PH_GAP_LOST;
    lost_ofs = cfg.time_en && cfg.exch_timeout != 0 && ofs_gap >= int'(cfg.exch_timeout);
    lost = lost_ref || lost_ph || lost_ofs;

    // Pick the row of the state table
    if (!cfg.servo_en) begin
      ffw = 0;
      i_f = 0;
      sp = 0;
      i_t = 0;
      trim = 0;
      ffw_avg = 0;
      trim_avg = 0;
      e_p = 0;
      kp_p = 0;
      state = ST_FREE;
    end else if (ref_change && !switchover && (state == ST_PLL || state == ST_HOLD)) begin
      o.exch_reseed = 1;
      state = ST_FLL;
      did_restart = 1;
    end else if (state == ST_FREE) begin
      state = ST_FLL;
    end else if (state == ST_FLL) begin
      if (!pi.link || pi.stopped) begin
      end else if (pi.fdet_new && abs_w(
              wide_t'($signed(pi.fdet))
          ) < (wide_t'(1) <<< (37 - log2n)) && pi.ph_ok) begin
        sp = pi.ph;
        i_f = ffw;
        e_p = 0;
        kp_p = cfg.freq_kp;
        o.exch_reseed = 1;
        state = ST_PLL;
        did_handover = 1;
      end else if (pi.fdet_new) begin
        ffw_raw = sat64(wide_t'(ffw) + gain(cfg.fll_gain, wide_t'($signed(pi.fdet))), "fll");
        ffw = limit_ffw(ffw_raw, cfg);
        did_fll = 1;
      end
    end else if (state == ST_PLL) begin
      if (lost) begin
        holdover_move(cfg);
        state = ST_HOLD;
        did_hold_enter = 1;
      end else if (pi.ph_ok) pll_update = 1;
    end else if (state == ST_HOLD) begin
      if (ref_ok && pi.ph_ok) begin
        o.exch_reseed = 1;
        state = ST_FLL;
        did_hold_exit = 1;
      end else holdover_move(cfg);
    end

    // Phase-locked update
    if (pll_update) begin
      did_pll = 1;
      e32 = sp - pi.ph;
      e = wide_t'(e32);

      // Move the proportional difference of a FREQ_KP change into I_f
      d_f = sat64(gain(kp_p, wide_t'($signed(e_p))) - gain(cfg.freq_kp, wide_t'($signed(e_p))),
                  "d_f");
      moved_i_f = (d_f != 0);
      i_f = 64'(sat64(wide_t'(i_f) + d_f, "i_f"));

      p_f = gain(cfg.freq_kp, e);
      k_f = gain(cfg.freq_ki, e);
      i_try = sat64(wide_t'(i_f) + k_f, "i_try");
      ffw_raw = sat64(p_f + i_try, "ffw_raw");
      ffw_new = limit_ffw(ffw_raw, cfg);
      if (wide_t'(ffw_new) != ffw_raw &&
          ((k_f > 0 && ffw_raw > wide_t'(ffw_new)) || (k_f < 0 && ffw_raw < wide_t'(ffw_new))))
        held_i_f = 1;
      else i_f = i_try[63:0];
      ffw = ffw_new;
      phase_err = e32;
      e_p = e32;
      kp_p = cfg.freq_kp;

      // Alignment
      if (cfg.align_en) begin
        a = clamp(gain(cfg.align_gain, wide_t'($signed(in.res))), wide_t'(cfg.align_max));
        hit_align_max = (a != gain(cfg.align_gain, wide_t'($signed(in.res))));
        sp = sp + a[31:0];
        o.align_valid = 1;
        o.align_move = a[31:0];
      end

      // Time loop
      if (cfg.time_en && in.ofs_new) begin
        o.slew_valid = 1;
        o.slew_add = 64'(sat64(-(gain(cfg.time_kp, wide_t'($signed(in.ofs))) <<< 32), "slew"));
        k_t = gain(cfg.time_ki, wide_t'($signed(in.ofs)));
        t_try = sat64(wide_t'(i_t) - k_t, "t_try");
        a_t = wide_t'((cfg.trim_max > 32'h7FFF_FFFF) ? 32'h7FFF_FFFF : cfg.trim_max) <<< 8;
        trim = 40'(clamp(t_try, a_t));
        hit_trim_max = (wide_t'(trim) != t_try);
        if ((k_t < 0 && t_try > a_t) || (k_t > 0 && t_try < -a_t)) held_i_t = 1;
        else i_t = t_try[63:0];
      end

      // Lock status
      abs_e = abs_w(e);
      abs_o = abs_w(wide_t'(o_last));
      abs_r = abs_w(wide_t'($signed(in.res)));
      if (abs_e > wide_t'(cfg.unlock_ph_thr) ||
          (cfg.time_en && abs_o > wide_t'(cfg.unlock_ofs_thr))) begin
        locked   = 0;
        lock_cnt = 0;
      end else if (abs_e < wide_t'(cfg.lock_ph_thr) &&
                   (!cfg.time_en || abs_o < wide_t'(cfg.lock_ofs_thr))) begin
        if (lock_cnt < 255) lock_cnt++;
        if (lock_cnt >= int'(cfg.lock_cnt)) locked = 1;
      end else begin
        lock_cnt = 0;
      end
      if (!locked || abs_r > wide_t'(cfg.unalign_thr)) begin
        aligned  = 0;
        algn_cnt = 0;
      end else if (abs_r < wide_t'(cfg.align_thr)) begin
        if (algn_cnt < 255) algn_cnt++;
        if (algn_cnt >= int'(cfg.lock_cnt)) aligned = 1;
      end else begin
        algn_cnt = 0;
      end

      // Holdover averages
      if (locked) begin
        ffw_avg  = 40'(wide_t'(ffw_avg) + rsh(wide_t'(ffw) - wide_t'(ffw_avg), 4));
        trim_avg = 40'(wide_t'(trim_avg) + rsh(wide_t'(trim) - wide_t'(trim_avg), 4));
      end else begin
        ffw_avg  = ffw;
        trim_avg = trim;
      end
    end else begin
      clear_lock();
    end

    o.trim_valid = 1;
    return fill_status(o);
  endfunction

  function servo_out_t fill_status(servo_out_t o);
    o.state = state;
    o.locked = locked;
    o.aligned = aligned;
    o.ref_ok = ref_ok;
    o.ffw = ffw;
    o.trim = trim;
    o.phase_err = phase_err;
    o.residue = residue;
    return o;
  endfunction

  function servo_out_t status();
    servo_out_t o;
    o = '{default: 0};
    return fill_status(o);
  endfunction
endclass

// FFW handshake towards the PLL, one call per cycle
class ffw_port_model;
  logic               valid;
  logic signed [39:0] data;
  logic signed [39:0] accepted;

  function new();
    valid = 0;
    data = 0;
    accepted = 0;
  endfunction

  // Next-cycle output from this cycle's ready and the current ffw register
  function void tick(logic ready, logic signed [39:0] ffw_now);
    if (!valid || ready) begin
      if (valid && ready) accepted = data;
      data  = ffw_now;
      valid = (ffw_now != accepted);
    end
  endfunction
endclass
