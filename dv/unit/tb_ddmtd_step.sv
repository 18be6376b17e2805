// DDMTD frequency step testbench

`timescale 1fs / 1fs

`include "mto_defs.vh"

package ddmtd_step_pkg;

  typedef enum int {
    IDLE,
    STEADY,
    ALIAS,
    SPLIT,
    LARGE,
    SMALL
  } kind_e;

  // One port of a unit. u is d x 2^N, the RX offset from the core clock in
  // units of the helper offset. A step moves u from u_before to u_after in
  // equal parts, the first one delay cycles after a rising beat edge and the
  // others spacing cycles apart. A core step moves clk and hclk together.
  typedef struct {
    kind_e kind;
    bit    core;
    real   u_before;
    real   u_after;
    int    steps;
    int    delay;
    int    spacing;
    bit    jitter;
    bit    full;
  } plan_t;

  function automatic real ppm_u(real ppm, int n);
    return ppm * 1.0e-6 * real'(longint'(1) << n);
  endfunction

  // Start point from which a step to u_after leaves the old rate ratio
  // cycles per new beat away from the new one
  function automatic real alias_from(real u_after, real ratio);
    return u_after + ratio * (1.0 + u_after);
  endfunction

  function automatic plan_t make(kind_e kind, bit core, real u_before, real u_after, int steps,
                                 int delay, int spacing, bit jitter, bit full);
    plan_t p;
    p.kind     = kind;
    p.core     = core;
    p.u_before = u_before;
    p.u_after  = u_after;
    p.steps    = steps;
    p.delay    = delay;
    p.spacing  = spacing;
    p.jitter   = jitter;
    p.full     = full;
    return p;
  endfunction

  function automatic plan_t steady(real u, bit full);
    return make(STEADY, 1'b0, u, u, 0, 0, 0, 1'b1, full);
  endfunction

  // Cases per unit and port. Every step of 2^-(N+5) or more (ALIAS, SPLIT,
  // LARGE) must drop ph_ok within two beats and bring it back within five,
  // and records from two beats after the step must be within 200 ps. A small
  // step keeps ph_ok, with records within 320 ps for 16 beats and 200 ps
  // after. A steady port never loses ph_ok, and 99.9% of its records are
  // within 50 ps. Ports marked full are left out of the +short run.
  //
  // The alias steps come shortly after a beat edge, so that the first sample
  // after the step sees a residual below 1/8 cycle and the tracker without
  // the frequency check keeps ph_ok. At N=10 a beat before the step lasts
  // only about 1,800 cycles, so those ports sit near the low edge of the
  // range and miss a whole cycle by 3 to 4% to keep that residual small.
  function automatic plan_t plan(int unit, int port);
    case (unit)
      // N=16, clk and hclk up by 7.129 ppm, d from -0.977 to -8.106 ppm
      0: return make(ALIAS, 1'b1, ppm_u(-0.977, 16), ppm_u(-8.106, 16), 1, 700, 0, 1'b0, 1'b0);

      // N=16, RX steps and steady ports
      1:
      case (port)
        0: return make(ALIAS, 1'b0, ppm_u(-0.977, 16), ppm_u(-8.106, 16), 1, 1200, 0, 1'b0, 1'b1);
        1: return make(SPLIT, 1'b0, alias_from(-0.6, 1.003), -0.6, 2, 300, 1000, 1'b0, 1'b1);
        2: return steady(-0.5, 1'b1);
        3: return steady(0.2, 1'b1);
        4: return steady(0.85, 1'b1);
        5: return steady(-0.7, 1'b1);
        default: return make(IDLE, 1'b0, 0.0, 0.0, 0, 0, 0, 1'b0, 1'b0);
      endcase

      // N=14, clk and hclk step
      2: return make(ALIAS, 1'b1, alias_from(-0.55, 0.98), -0.55, 1, 500, 0, 1'b0, 1'b0);

      // N=14, RX steps and steady ports
      3:
      case (port)
        0: return make(ALIAS, 1'b0, alias_from(-0.7, 1.02), -0.7, 1, 1500, 0, 1'b0, 1'b1);
        1: return make(SPLIT, 1'b0, alias_from(-0.55, 1.003), -0.55, 3, 200, 500, 1'b0, 1'b0);
        2: return make(LARGE, 1'b0, 0.0, 0.5, 1, 500, 0, 1'b0, 1'b0);
        3: return make(SMALL, 1'b0, -0.6, -0.6 - 0.75 / 32.0, 1, 500, 0, 1'b0, 1'b1);
        4: return steady(-0.7, 1'b1);
        5: return steady(-0.1, 1'b0);
        6: return steady(0.9, 1'b0);
        default: return make(IDLE, 1'b0, 0.0, 0.0, 0, 0, 0, 1'b0, 1'b0);
      endcase

      // N=10, clk and hclk step
      4: return make(ALIAS, 1'b1, alias_from(-0.73, 1.03), -0.73, 1, 200, 0, 1'b0, 1'b0);

      // N=10, RX steps and steady ports
      5:
      case (port)
        0: return make(ALIAS, 1'b0, alias_from(-0.72, 1.035), -0.72, 1, 200, 0, 1'b0, 1'b0);
        1: return make(SPLIT, 1'b0, alias_from(-0.73, 1.04), -0.73, 2, 200, 40, 1'b0, 1'b0);
        2: return make(LARGE, 1'b0, -0.3, 0.3, 1, 200, 0, 1'b0, 1'b0);
        3: return make(SMALL, 1'b0, -0.6, -0.6 - 0.75 / 32.0, 1, 200, 0, 1'b0, 1'b0);
        4: return steady(-0.7, 1'b0);
        5: return steady(-0.25, 1'b0);
        6: return steady(0.3, 1'b0);
        7: return steady(0.95, 1'b0);
        default: return make(IDLE, 1'b0, 0.0, 0.0, 0, 0, 0, 1'b0, 1'b0);
      endcase
      default: return make(IDLE, 1'b0, 0.0, 0.0, 0, 0, 0, 1'b0, 1'b0);
    endcase
  endfunction

  function automatic string kind_name(kind_e kind);
    case (kind)
      STEADY:  return "steady";
      ALIAS:   return "whole-cycle alias";
      SPLIT:   return "alias in parts";
      LARGE:   return "large step";
      SMALL:   return "small step";
      default: return "idle";
    endcase
  endfunction

endpackage

module ddmtd_step_unit #(
    parameter int    UNIT    = 0,
    parameter int    N       = 16,
    parameter int    PORTS   = 1,
    parameter int    DGL_WIN = 1024,
    parameter string NAME    = "N=16"
);
  import ddmtd_step_pkg::*;

  // Time base in femtoseconds
  localparam longint T_FS = 2_560_000;
  localparam real JITTER_FS = 5000.0;
  localparam longint AMB_FS = 3000;
  localparam int RST_CYC = 20;
  localparam int RING = 16;
  localparam int MERGE_LAT = 22;
  localparam longint BASE_SEC = 5;
  localparam real TWO_N = real'(longint'(1) << N);

  // A beat edge reaches the tracker a deglitch window and some 60 cycles of
  // sampling, crossing and arithmetic after it happens. Every beat bound
  // below allows the window and 200 cycles more.
  localparam int EDGE_LAT = DGL_WIN + 200;

  // Beats followed after the last step, and the small-step transient
  localparam int FOLLOW = 6;
  localparam int FOLLOW_SMALL = 24;
  localparam int SMALL_BEATS = 16;

  // Follow short beats further, so that records after the return are seen
  localparam int FOLLOW_MIN = 4000;

  // Record error bounds in ps
  localparam real FINE_PS = 200.0;
  localparam real SMALL_PS = 320.0;
  localparam real STEADY_PS = 50.0;

  // Steady measurement after two beats of settling
  localparam int STEADY_BEATS = (N >= 16) ? 4 : 8;
  localparam longint STEADY_MIN = 60_000;

  bit                           short_run;
  bit                           running = 1'b1;
  bit                           done = 1'b0;
  int                           passed = 0;
  int                           failed = 0;

  // Clocks, resets and shared inputs
  logic                         clk;
  logic                         rst;
  logic                         hclk;
  logic                         hrst;
  logic   [          PORTS-1:0] rx_clk;
  logic   [      `MTO_TS_W-1:0] hist_tod;
  longint                       cyc;

  // DUT buses
  logic   [          PORTS-1:0] sfd_valid;
  logic   [        6*PORTS-1:0] sfd_rise;
  logic   [        6*PORTS-1:0] sfd_fall;
  logic   [        4*PORTS-1:0] sfd_tag;
  wire    [          PORTS-1:0] mts_valid;
  wire    [`MTO_TS_W*PORTS-1:0] mts_ts;
  wire    [          PORTS-1:0] mts_coarse;
  wire    [        4*PORTS-1:0] mts_tag;
  wire    [          PORTS-1:0] ph_ok;
  wire    [          PORTS-1:0] in_range;

  mto_ddmtd #(
      .NUM_PORTS  (PORTS),
      .DDMTD_LOG2N(N)
  ) u_dut (
      .clk           (clk),
      .rst           (rst),
      .hclk          (hclk),
      .hrst          (hrst),
      .rx_clk        (rx_clk),
      .rx_rst        ({PORTS{rst}}),
      .rx_gray_rise  (),
      .rx_gray_fall  (),
      .s_sfd_valid   (sfd_valid),
      .s_sfd_cnt_rise(sfd_rise),
      .s_sfd_cnt_fall(sfd_fall),
      .s_sfd_tag     (sfd_tag),
      .m_mts_valid   (mts_valid),
      .m_mts_ts      (mts_ts),
      .m_mts_gen     (),
      .m_mts_pstep   (),
      .m_mts_coarse  (mts_coarse),
      .m_mts_tag     (mts_tag),
      .hist_tod      (hist_tod),
      .hist_gen      (8'h30),
      .hist_pstep    ('0),
      .cfg_dgl_win   (16'(DGL_WIN)),
      .ph            (),
      .ph_ok         (ph_ok),
      .ph_sample     (),
      .m_fdet        (),
      .m_fdet_valid  (),
      .in_range      (in_range),
      .stopped       ()
  );

  // Random numbers (xorshift64, seeded per unit)
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(UNIT + 1) * 64'hD1B5_4A32_D192_ED03);

  `include "unit/tb_rand.svh"

  // Clock offsets from the nominal oscillator, as fractions
  real core_ofs = 0.0;
  real rx_ofs         [PORTS];
  real rx_per         [PORTS];
  bit  rx_on          [PORTS];
  real rx_jitter      [PORTS];

  // Rising core edge times of the last 64 cycles and the next edge
  real edge_fs        [   64];
  real next_edge_fs;

  function automatic real cur_u(int p);
    return ((1.0 + rx_ofs[p]) / (1.0 + core_ofs) - 1.0) * TWO_N;
  endfunction

  function automatic real ppm_of(real u);
    return u / TWO_N * 1.0e6;
  endfunction

  // Set port p to u by moving its RX clock, or the core and helper clocks
  task automatic set_u(int p, real u, bit core);
    real d;
    d = u / TWO_N;
    if (core) begin
      core_ofs = (1.0 + rx_ofs[p]) / (1.0 + d) - 1.0;
    end else begin
      rx_ofs[p] = (1.0 + d) * (1.0 + core_ofs) - 1.0;
      rx_per[p] = real'(T_FS) / (1.0 + rx_ofs[p]);
    end
  endtask

  // TOD of cycle c, exactly 2.56 ns a cycle from second 5
  function automatic logic [`MTO_TS_W-1:0] tod_of(longint c);
    longint ns;
    longint frac;
    longint sec;
    ns   = (c * 64) / 25;
    frac = (((c * 64) % 25) * 65536) / 25;
    sec  = BASE_SEC;
    return {sec[47:0], ns[29:0], frac[15:0]};
  endfunction

  // Position of a timestamp in core cycles
  function automatic real ts_cycles(logic [`MTO_TS_W-1:0] ts);
    real ns;
    ns = real'(longint'(ts[`MTO_TS_SEC]) - BASE_SEC) * 1.0e9 + real'(longint'(ts[`MTO_TS_NS])) +
        real'(longint'(ts[`MTO_TS_FRAC])) / 65536.0;
    return ns * 1.0e6 / real'(T_FS);
  endfunction

  function automatic int cnt_of(longint c);
    return int'((c - RST_CYC) & 63);
  endfunction

  // Expected items, a ring per port
  longint it_drive     [PORTS] [RING];
  longint it_m         [PORTS] [RING];
  real    it_phi       [PORTS] [RING];
  int     it_rise      [PORTS] [RING];
  int     it_fall      [PORTS] [RING];
  int     it_tag       [PORTS] [RING];
  int     it_wr        [PORTS];
  int     it_drv       [PORTS];
  int     it_chk       [PORTS];
  longint next_sof     [PORTS];
  longint last_drive   [PORTS];
  int     tag_next     [PORTS];
  longint item_bad = 0;

  // Record an SOF at an RX edge as the RX side would sample the counters.
  // The edge lies in core cycle m at fraction phi of that cycle's own
  // period, which is the position a perfect merge reports.
  task automatic make_item(int p, real t);
    longint m;
    real    base;
    real    per;
    real    off;
    longint rise_c;
    longint fall_c;
    longint drive;
    int     w;
    if (cyc < 100) return;
    m    = cyc;
    base = edge_fs[m&63];
    per  = next_edge_fs - base;
    off  = t - base;

    // Take a core edge of the same instant that has not run yet
    if (off >= per) begin
      m   = m + 1;
      off = off - per;
      per = real'(T_FS) / (1.0 + core_ofs);
    end
    rise_c = m;
    if (off < real'(AMB_FS) && rnd_int(2) == 1) rise_c = m - 1;
    if (per - off < real'(AMB_FS) && rnd_int(2) == 1) rise_c = m + 1;
    fall_c = (off < per / 2.0) ? m - 1 : m;
    if (fabs(off - per / 2.0) < real'(AMB_FS)) fall_c = m - 1 + rnd_int(2);
    drive = m + 3 + rnd_int(13);
    if (drive <= last_drive[p]) drive = last_drive[p] + 1;
    if (drive > m + 15 || it_wr[p] - it_chk[p] >= RING) return;
    last_drive[p]  = drive;
    w              = it_wr[p] % RING;
    it_drive[p][w] = drive;
    it_m[p][w]     = m;
    it_phi[p][w]   = off / per;
    it_rise[p][w]  = cnt_of(rise_c);
    it_fall[p][w]  = cnt_of(fall_c);
    it_tag[p][w]   = tag_next[p];
    tag_next[p]    = (tag_next[p] + 1) % 16;
    it_wr[p]       = it_wr[p] + 1;
    next_sof[p]    = m + 20 + rnd_int(40);
  endtask

  // Core clock, TOD history and SFD drive
  initial begin
    real t;
    real per;
    short_run = $test$plusargs("short");
    clk       = 1'b0;
    rst       = 1'b1;
    cyc       = -1;
    sfd_valid = '0;
    sfd_rise  = '0;
    sfd_fall  = '0;
    sfd_tag   = '0;
    hist_tod  = '0;
    t         = real'(1_234_567 + UNIT * 311_111);
    #(longint'(t));
    while (running) begin
      per             = real'(T_FS) / (1.0 + core_ofs);
      cyc             = cyc + 1;
      edge_fs[cyc&63] = t;
      next_edge_fs    = t + per;
      clk             = 1'b1;
      rst      <= (cyc < RST_CYC);
      hist_tod <= (cyc >= 16) ? tod_of(cyc - 16) : '0;
      for (int p = 0; p < PORTS; p++) begin
        int r;
        r = it_drv[p] % RING;
        if (it_drv[p] < it_wr[p] && it_drive[p][r] == cyc) begin
          sfd_valid[p]     <= 1'b1;
          sfd_rise[6*p+:6] <= 6'(it_rise[p][r]);
          sfd_fall[6*p+:6] <= 6'(it_fall[p][r]);
          sfd_tag[4*p+:4]  <= 4'(it_tag[p][r]);
          it_drv[p] = it_drv[p] + 1;
        end else begin
          sfd_valid[p] <= 1'b0;
        end
      end
      #(longint'(t + 0.5 * per) - $time);
      clk = 1'b0;
      #(longint'(t + 0.75 * per) - $time);
      monitor();
      t = t + per;
      #(longint'(t) - $time);
    end
  end

  // Helper clock from the same oscillator, and the beat edges seen by it. A
  // rising beat edge is the first high sample of an RX clock after at least
  // 2^(N-3) low ones.
  localparam int BEAT_GAP = 1 << (N - 3);
  int     beat_n  [PORTS];
  longint beat_cyc[PORTS];
  int     low_run [PORTS];

  initial begin
    real t;
    real per;
    hclk = 1'b0;
    t    = real'(777_777 + UNIT * 91_919);
    for (int p = 0; p < PORTS; p++) begin
      beat_n[p]   = 0;
      beat_cyc[p] = -1;
      low_run[p]  = 0;
    end
    while (running) begin
      per = real'(T_FS) / (1.0 + core_ofs) * TWO_N / (TWO_N - 1.0);
      #(longint'(t) - $time);
      hclk = 1'b1;
      for (int p = 0; p < PORTS; p++) begin
        if (rx_clk[p]) begin
          if (low_run[p] >= BEAT_GAP) begin
            beat_n[p]   = beat_n[p] + 1;
            beat_cyc[p] = cyc;
          end
          low_run[p] = 0;
        end else begin
          low_run[p] = low_run[p] + 1;
        end
      end
      #(longint'(t + 0.5 * per) - $time);
      hclk = 1'b0;
      t    = t + per;
    end
  end

  initial begin
    hrst = 1'b1;
    #(40 * T_FS);
    @(posedge hclk) hrst <= 1'b0;
  end

  // RX clocks, with 5 ps rms jitter on the steady ports
  genvar g;
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_rx
      initial begin
        real    nom;
        longint t;
        rx_clk[g] = 1'b0;
        wait (rx_on[g]);
        nom = real'($time) + (1.3 + 0.17 * real'(g)) * real'(T_FS);
        while (running) begin
          t = longint'(nom + rx_jitter[g] * rnd_gauss());
          if (t > $time) #(t - $time);
          rx_clk[g] = 1'b1;
          if (cyc >= next_sof[g] && rnd_int(8) == 0) make_item(g, real'($time));
          t = longint'(nom + 0.5 * rx_per[g] + rx_jitter[g] * rnd_gauss());
          if (t > $time) #(t - $time);
          rx_clk[g] = 1'b0;
          nom = nom + rx_per[g];
        end
      end
    end
  endgenerate

  // Record windows per port: 0 before the step or steady, 1 after the
  // follow point, 2 the small-step transient. Windows hold the item cycle m.
  localparam int WINS = 3;
  longint             win_from        [PORTS] [WINS];
  longint             win_to          [PORTS] [WINS];
  real                win_bound       [PORTS] [WINS];
  longint             win_n           [PORTS] [WINS];
  longint             win_over        [PORTS] [WINS];
  longint             win_in50        [PORTS] [WINS];
  longint             win_crs         [PORTS] [WINS];
  real                win_max         [PORTS] [WINS];
  int                 shown           [PORTS];

  // ph_ok after the first step, and in steady state
  bit                 armed           [PORTS];
  bit                 ok_prev         [PORTS];
  longint             drop_cyc        [PORTS];
  longint             back_cyc        [PORTS];
  bit                 steady_on       [PORTS];
  longint             steady_lost     [PORTS];
  longint             gray_errors = 0;
  logic   [PORTS-1:0] port_done;

  task automatic open_win(int p, int w, longint from, longint to, real bound);
    win_from[p][w]  = from;
    win_to[p][w]    = to;
    win_bound[p][w] = bound;
    win_n[p][w]     = 0;
    win_over[p][w]  = 0;
    win_in50[p][w]  = 0;
    win_crs[p][w]   = 0;
    win_max[p][w]   = 0.0;
  endtask

  task automatic check(input bit cond, input string what);
    if (cond) begin
      passed++;
      $display("[%0d] %s: PASS %s", cyc, NAME, what);
    end else begin
      failed++;
      $display("[%0d] %s: FAIL %s", cyc, NAME, what);
    end
  endtask

  // Per-cycle monitor, three quarters into the cycle
  task automatic monitor();
    logic [5:0] gray;
    if (cyc > RST_CYC + 1) begin
      gray = 6'(cnt_of(cyc) ^ (cnt_of(cyc) >> 1));
      if (u_dut.gray_rise != gray || u_dut.gray_fall != gray) gray_errors++;
    end
    for (int p = 0; p < PORTS; p++) begin
      // Watch ph_ok
      if (armed[p]) begin
        if (!ph_ok[p] && ok_prev[p] && drop_cyc[p] < 0) begin
          drop_cyc[p] = cyc;
          $display("[%0d] %s port %0d: ph_ok dropped", cyc, NAME, p);
        end
        if (ph_ok[p] && !ok_prev[p] && drop_cyc[p] >= 0) begin
          back_cyc[p] = cyc;
          $display("[%0d] %s port %0d: ph_ok back", cyc, NAME, p);
        end
      end
      if (steady_on[p] && !ph_ok[p]) steady_lost[p]++;
      ok_prev[p] = ph_ok[p];

      // Merged timestamps against the true RX edge
      if (mts_valid[p]) begin
        int  r;
        real err;
        while (it_chk[p] < it_drv[p] && int'(mts_tag[4*p+:4]) != it_tag[p][it_chk[p]%RING] &&
               cyc > it_m[p][it_chk[p]%RING] + MERGE_LAT + 1) begin
          item_bad++;
          $display("[%0d] %s port %0d: no timestamp for tag %0d", cyc, NAME, p,
                   it_tag[p][it_chk[p]%RING]);
          it_chk[p]++;
        end
        r = it_chk[p] % RING;
        if (it_chk[p] >= it_drv[p] || int'(mts_tag[4*p+:4]) != it_tag[p][r]) begin
          item_bad++;
          $display("[%0d] %s port %0d: unexpected merged timestamp, tag %0d", cyc, NAME, p,
                   mts_tag[4*p+:4]);
        end else begin
          it_chk[p]++;
          err = (ts_cycles(mts_ts[`MTO_TS_W*p+:`MTO_TS_W]) - (real'(it_m[p][r]) + it_phi[p][r])) *
              real'(T_FS) / 1000.0;
          for (int w = 0; w < WINS; w++) begin
            if (it_m[p][r] >= win_from[p][w] && it_m[p][r] < win_to[p][w]) begin
              if (mts_coarse[p]) begin
                win_crs[p][w]++;
              end else begin
                win_n[p][w]++;
                if (fabs(err) > win_max[p][w]) win_max[p][w] = fabs(err);
                if (fabs(err) <= STEADY_PS) win_in50[p][w]++;
                if (fabs(err) > win_bound[p][w]) begin
                  win_over[p][w]++;
                  if (shown[p] < 4) begin
                    shown[p]++;
                    $display("[%0d] %s port %0d: record of cycle %0d off by %0.1f ps", cyc, NAME,
                             p, it_m[p][r], err);
                  end
                end
              end
            end
          end
        end
      end
    end
  endtask

  task automatic wait_cycle(longint c);
    while (cyc < c) @(posedge clk);
  endtask

  // Wait for ph_ok of port p, at most limit cycles
  task automatic wait_ok(int p, longint limit);
    while (!ph_ok[p] && cyc < limit) @(posedge clk);
  endtask

  // Acquisition takes up to two detector windows and several beats
  function automatic longint acq_limit(real beat);
    return cyc + (longint'(1) << (N + 5)) + longint'(10.0 * beat);
  endfunction

  function automatic string beats_after(longint c, longint from, real beat);
    if (c < 0) return "never";
    return $sformatf("%0.2f beats after the step", real'(c - from) / beat);
  endfunction

  task automatic report_steady(int p, real u, longint from);
    real frac;
    frac = (win_n[p][0] > 0) ? real'(win_in50[p][0]) / real'(win_n[p][0]) : 0.0;
    $display(
        "[%0d] %s port %0d: d = %0.3f ppm, %0d fine records, %0.3f%% within 50 ps, max %0.1f ps",
        cyc, NAME, p, ppm_of(u), win_n[p][0], 100.0 * frac, win_max[p][0]);
    check(steady_lost[p] == 0, $sformatf(
          "steady port %0d (u = %0.2f): ph_ok never drops after cycle %0d (%0d cycles low)",
          p,
          u,
          from,
          steady_lost[p]
          ));
    check(win_n[p][0] >= 500 && frac >= 0.999 && win_max[p][0] <= FINE_PS && win_crs[p][0] == 0,
          $sformatf(
          "steady port %0d (u = %0.2f): %0d fine records, %0.2f%% within 50 ps, max %0.1f ps, %0d coarse",
          p,
          u,
          win_n[p][0],
          100.0 * frac,
          win_max[p][0],
          win_crs[p][0]
          ));
  endtask

  task automatic run_port(int p);
    plan_t  pl;
    real    b0;
    real    b1;
    longint limit;
    longint t_ok;
    longint first;
    longint last;
    longint follow_end;
    int     k;
    string  what;
    string  moved;
    pl             = plan(UNIT, p);
    armed[p]       = 1'b0;
    ok_prev[p]     = 1'b0;
    drop_cyc[p]    = -1;
    back_cyc[p]    = -1;
    steady_on[p]   = 1'b0;
    steady_lost[p] = 0;
    shown[p]       = 0;
    it_wr[p]       = 0;
    it_drv[p]      = 0;
    it_chk[p]      = 0;
    next_sof[p]    = 0;
    last_drive[p]  = 0;
    tag_next[p]    = 0;
    for (int w = 0; w < WINS; w++) open_win(p, w, 0, 0, FINE_PS);
    rx_ofs[p] = 0.0;
    rx_per[p] = real'(T_FS);
    if (pl.kind == IDLE || (pl.full && short_run)) begin
      port_done[p] = 1'b1;
      return;
    end

    // Start the port at u_before
    set_u(p, pl.u_before, 1'b0);
    rx_jitter[p] = pl.jitter ? JITTER_FS : 0.0;
    rx_on[p]     = 1'b1;
    b0           = TWO_N / (1.0 + pl.u_before);
    b1           = TWO_N / (1.0 + pl.u_after);
    what         = $sformatf("port %0d %s", p, kind_name(pl.kind));
    if (pl.core) moved = "clk and hclk";
    else moved = "RX clock";
    wait_cycle(RST_CYC + 8);
    $display("[%0d] %s %s: d = %0.3f ppm (u = %0.4f), beat %0.0f cycles, jitter %0.0f ps rms", cyc,
             NAME, what, ppm_of(pl.u_before), pl.u_before, b0, rx_jitter[p] / 1000.0);
    limit = acq_limit(b0);
    wait_ok(p, limit);
    if (!ph_ok[p]) begin
      check(1'b0, $sformatf("%s: no ph_ok by cycle %0d", what, limit));
      port_done[p] = 1'b1;
      return;
    end
    t_ok = cyc;
    $display("[%0d] %s %s: ph_ok set", cyc, NAME, what);

    // Steady: ph_ok must hold from here, and records are measured after two beats
    if (pl.kind == STEADY) begin
      longint span;
      span = longint'(real'(STEADY_BEATS) * b0);
      if (span < STEADY_MIN) span = STEADY_MIN;
      steady_on[p] = 1'b1;
      open_win(p, 0, t_ok + longint'(2.0 * b0), t_ok + longint'(2.0 * b0) + span, FINE_PS);
      wait_cycle(t_ok + longint'(2.0 * b0) + span + MERGE_LAT + 20);
      steady_on[p] = 1'b0;
      report_steady(p, pl.u_before, t_ok);
      port_done[p] = 1'b1;
      return;
    end

    // Records before the step must be good, or the case proves nothing
    open_win(p, 0, t_ok, longint'(1) << 62, FINE_PS);

    // Step delay cycles after the next beat edge
    k = beat_n[p];
    limit = cyc + longint'(2.0 * b0);
    while (beat_n[p] < k + 1 && cyc < limit) @(posedge clk);
    if (beat_n[p] < k + 1) begin
      check(1'b0, $sformatf("%s: no beat edge by cycle %0d", what, limit));
      port_done[p] = 1'b1;
      return;
    end
    wait_cycle(beat_cyc[p] + pl.delay);
    first = cyc;
    win_to[p][0] = first;
    ok_prev[p] = ph_ok[p];
    armed[p] = 1'b1;
    for (int s = 1; s <= pl.steps; s++) begin
      real u;
      wait_cycle(first + (s - 1) * pl.spacing);
      u = pl.u_before + (pl.u_after - pl.u_before) * real'(s) / real'(pl.steps);
      set_u(p, u, pl.core);
      $display(
          "[%0d] %s %s: %s step %0d of %0d, %0d cycles after the beat edge of cycle %0d, d now %0.3f ppm (u = %0.4f)",
          cyc, NAME, what, moved, s, pl.steps, cyc - beat_cyc[p], beat_cyc[p], ppm_of(cur_u(p)),
          cur_u(p));
    end
    last = cyc;
    $display("[%0d] %s %s: new beat %0.0f cycles, step x beat = %0.4f cycles", cyc, NAME, what, b1,
             fabs(pl.u_after - pl.u_before) / (1.0 + pl.u_after));

    // Expected results
    if (pl.kind == SMALL) begin
      $display(
          "[%0d] %s %s: expect ph_ok to hold, records within %0.0f ps for %0d beats and %0.0f ps after",
          cyc, NAME, what, SMALL_PS, SMALL_BEATS, FINE_PS);
      open_win(p, 2, first, last + longint'(real'(SMALL_BEATS) * b1), SMALL_PS);
      open_win(p, 1, last + longint'(real'(SMALL_BEATS) * b1), longint'(1) << 62, FINE_PS);
      for (int b = 1; b <= FOLLOW_SMALL; b++) begin
        wait_cycle(last + longint'(real'(b) * b1));
        if (b % 8 == 0) $display("[%0d] %s %s: %0d beats after the step", cyc, NAME, what, b);
      end
    end else begin
      $display(
          "[%0d] %s %s: expect ph_ok to drop within 2 beats and return within 5, records within %0.0f ps from 2 beats on",
          cyc, NAME, what, FINE_PS);
      open_win(p, 1, last + longint'(2.0 * b1), longint'(1) << 62, FINE_PS);
      follow_end = last + longint'(real'(FOLLOW) * b1);
      if (follow_end < last + longint'(5.0 * b1) + EDGE_LAT + FOLLOW_MIN)
        follow_end = last + longint'(5.0 * b1) + EDGE_LAT + FOLLOW_MIN;
      for (int b = 1; last + longint'(real'(b - 1) * b1) < follow_end; b++) begin
        wait_cycle(last + longint'(real'(b) * b1));
        $display(
            "[%0d] %s %s: %0d beats after the step, ph_ok %0b, %0d fine records checked, worst %0.1f ps",
            cyc, NAME, what, b, ph_ok[p], win_n[p][1], win_max[p][1]);
      end
    end
    win_to[p][1] = cyc;
    win_to[p][2] = (win_to[p][2] < cyc) ? win_to[p][2] : cyc;
    wait_cycle(cyc + MERGE_LAT + 20);
    armed[p] = 1'b0;

    // Results
    $display("[%0d] %s %s: ph_ok drop %s, return %s", cyc, NAME, what, beats_after(
             drop_cyc[p], first, b1), beats_after(back_cyc[p], last, b1));
    check(win_n[p][0] >= 10 && win_over[p][0] == 0, $sformatf(
          "%s: %0d fine records before the step, worst %0.1f ps", what, win_n[p][0], win_max[p][0]
          ));
    if (pl.kind == SMALL) begin
      check(drop_cyc[p] < 0 && ph_ok[p], $sformatf(
            "%s: ph_ok holds through a step of %0.4f x 2^-N", what, pl.u_after - pl.u_before));
      check(win_n[p][2] >= 20 && win_over[p][2] == 0, $sformatf(
            "%s: %0d fine records within %0.0f ps in the first %0d beats, worst %0.1f ps",
            what,
            win_n[p][2],
            SMALL_PS,
            SMALL_BEATS,
            win_max[p][2]
            ));
    end else begin
      longint drop_by;
      longint back_by;
      drop_by = last + longint'(2.0 * b1) + EDGE_LAT;
      back_by = last + longint'(5.0 * b1) + EDGE_LAT;
      check(drop_cyc[p] >= 0 && drop_cyc[p] <= drop_by, $sformatf(
            "%s: ph_ok drops within 2 beats (dropped %s)", what, beats_after(drop_cyc[p], first, b1)
            ));
      check(back_cyc[p] >= 0 && back_cyc[p] <= back_by && ph_ok[p], $sformatf(
            "%s: ph_ok returns within 5 beats and holds (back %s)",
            what,
            beats_after(
                back_cyc[p], last, b1
            )
            ));
    end
    check(win_n[p][1] >= 20 && win_over[p][1] == 0, $sformatf(
          "%s: fine records within %0.0f ps from %0d beats after the step, %0d of %0d beyond, worst %0.1f ps, %0d coarse",
          what,
          FINE_PS,
          (pl.kind == SMALL) ? SMALL_BEATS : 2,
          win_over[p][1],
          win_n[p][1],
          win_max[p][1],
          win_crs[p][1]
          ));
    port_done[p] = 1'b1;
  endtask

  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_port
      initial begin
        port_done[g] = 1'b0;
        rx_on[g]     = 1'b0;
        rx_jitter[g] = 0.0;
        #1;
        run_port(g);
      end
    end
  endgenerate

  // Progress and the end of the unit
  initial begin
    longint step;
    step = longint'(1) << (N + 3);
    if (step < 100_000) step = 100_000;
    #2;
    while (port_done != '1) begin
      @(posedge clk);
      if (cyc % step == 0)
        $display("[%0d] %s: progress, ph_ok %b in_range %b", cyc, NAME, ph_ok, in_range);
    end
    wait_cycle(cyc + 64);
    check(item_bad == 0, $sformatf("every SFD item gives one merged timestamp (%0d bad)", item_bad
          ));
    check(gray_errors == 0, $sformatf(
          "gray_rise and gray_fall follow the core cycle (%0d mismatches)", gray_errors));
    $display("[%0d] %s: done, %0d passed, %0d failed", cyc, NAME, passed, failed);
    done    = 1'b1;
    running = 1'b0;
  end

endmodule

module tb_ddmtd_step;

  // Watchdog in simulated time, well past the last check of every unit
  localparam longint WATCHDOG_FS = 64'd14_000_000_000_000;

  ddmtd_step_unit #(
      .UNIT   (0),
      .N      (16),
      .PORTS  (1),
      .DGL_WIN(1024),
      .NAME   ("N=16 core")
  ) u_n16_core ();

  ddmtd_step_unit #(
      .UNIT   (1),
      .N      (16),
      .PORTS  (6),
      .DGL_WIN(3000),
      .NAME   ("N=16 RX")
  ) u_n16_rx ();

  ddmtd_step_unit #(
      .UNIT   (2),
      .N      (14),
      .PORTS  (1),
      .DGL_WIN(1024),
      .NAME   ("N=14 core")
  ) u_n14_core ();

  ddmtd_step_unit #(
      .UNIT   (3),
      .N      (14),
      .PORTS  (7),
      .DGL_WIN(1024),
      .NAME   ("N=14 RX")
  ) u_n14_rx ();

  ddmtd_step_unit #(
      .UNIT   (4),
      .N      (10),
      .PORTS  (1),
      .DGL_WIN(64),
      .NAME   ("N=10 core")
  ) u_n10_core ();

  ddmtd_step_unit #(
      .UNIT   (5),
      .N      (10),
      .PORTS  (8),
      .DGL_WIN(64),
      .NAME   ("N=10 RX")
  ) u_n10_rx ();

  int passed;
  int failed;

  task automatic tally();
    passed = u_n16_core.passed + u_n16_rx.passed + u_n14_core.passed + u_n14_rx.passed +
        u_n10_core.passed + u_n10_rx.passed;
    failed = u_n16_core.failed + u_n16_rx.failed + u_n14_core.failed + u_n14_rx.failed +
        u_n10_core.failed + u_n10_rx.failed;
  endtask

  initial begin
    if ($test$plusargs("short")) $display("[0] tb_ddmtd_step: frequency steps, short subset");
    else $display("[0] tb_ddmtd_step: frequency steps at N=10, 14 and 16");
    wait (u_n16_core.done && u_n16_rx.done && u_n14_core.done && u_n14_rx.done &&
          u_n10_core.done && u_n10_rx.done);
    tally();
    $display("tb_ddmtd_step: simulated %0.3f ms", real'($time) / 1.0e12);
    $display("tb_ddmtd_step: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ddmtd_step: failures");
    $finish;
  end

  initial begin
    #(WATCHDOG_FS);
    tally();
    $display("tb_ddmtd_step: watchdog expired at %0.3f ms", real'($time) / 1.0e12);
    $display("tb_ddmtd_step: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_ddmtd_step: watchdog");
  end

endmodule
