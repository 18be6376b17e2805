// DDMTD unit testbench

`timescale 1fs / 1fs

`include "mto_defs.vh"

module tb_ddmtd;

  // Time base in femtoseconds
  localparam longint T_FS = 2_560_000;
  localparam longint T0_FS = 1_234_567;
  localparam longint TH0_FS = 777_777;
  localparam real JITTER_FS = 5000.0;
  localparam longint AMB_FS = 3000;
  localparam int RST_CYC = 20;
  localparam int LANES = 16;
  localparam int P10 = 4;
  localparam int P14 = 8;
  localparam int P16 = 4;
  localparam int L16 = P10 + P14;
  localparam int MERGE_LAT = 22;
  localparam int END14 = 520_000;
  localparam int SETTLE16 = 1_120_000;
  localparam int MAX_CYC = 1_400_000;
  localparam int ROUNDS = 4;
  localparam longint WIN16 = longint'(1) << 20;
  localparam longint SWEEP_END = RST_CYC + 1 + (2 + 3 * ROUNDS) * WIN16 + 200;
  localparam int RING = 16;
  localparam longint BASE_SEC = 5;
  localparam longint BASE_NS = 999_999_400;

  // Phase boundaries in core cycles
  localparam int A_END = 160_000;
  localparam int B_END = 330_000;
  localparam int C_END = 440_000;
  localparam int STOP_CYC = 445_000;
  localparam int RUN_CYC = 455_000;
  localparam int HRST_CYC = 480_000;
  localparam int SETTLE10 = 30_000;
  localparam int SETTLE14 = 400_000;
  localparam int FD_SETTLE14 = 330_000;

  // Clocks, resets and shared inputs
  logic                        clk;
  logic                        rst;
  wire                         hclk10;
  wire                         hclk14;
  wire                         hclk16;
  logic                        hrst10;
  logic                        hrst14;
  logic                        hrst16;
  logic   [         LANES-1:0] rx_clk;
  logic   [     `MTO_TS_W-1:0] hist_tod;
  logic   [    `MTO_GEN_W-1:0] hist_gen;
  logic   [              15:0] dgl_win10;
  logic   [              15:0] dgl_win14;
  logic   [              15:0] dgl_win16;

  longint                      cyc;
  int                          passed;
  int                          failed;

  // SFD inputs per lane
  logic   [         LANES-1:0] sfd_valid;
  logic   [               5:0] sfd_rise       [LANES];
  logic   [               5:0] sfd_fall       [LANES];
  logic   [               3:0] sfd_tag        [LANES];

  // Outputs per lane
  logic   [         LANES-1:0] mts_valid;
  logic   [     `MTO_TS_W-1:0] mts_ts         [LANES];
  logic   [    `MTO_GEN_W-1:0] mts_gen        [LANES];
  logic   [         LANES-1:0] mts_coarse;
  logic   [               3:0] mts_tag        [LANES];
  logic   [              31:0] ph_l           [LANES];
  logic   [         LANES-1:0] ph_ok_l;
  logic   [         LANES-1:0] ph_sample_l;
  logic   [              31:0] fdet_l         [LANES];
  logic   [         LANES-1:0] fdet_valid_l;
  logic   [         LANES-1:0] in_range_l;
  logic   [         LANES-1:0] stopped_l;
  logic   [               5:0] gray_rise10;
  logic   [               5:0] gray_fall10;
  logic   [               5:0] gray_rise14;
  logic   [               5:0] gray_fall14;
  logic   [               5:0] gray_rise16;
  logic   [               5:0] gray_fall16;
  wire    [         6*P10-1:0] d10_rx_rise;
  wire    [         6*P10-1:0] d10_rx_fall;
  wire    [         6*P14-1:0] d14_rx_rise;
  wire    [         6*P14-1:0] d14_rx_fall;
  wire    [         6*P16-1:0] d16_rx_rise;
  wire    [         6*P16-1:0] d16_rx_fall;

  // Flat DUT buses
  wire    [           P10-1:0] d10_mts_valid;
  wire    [ `MTO_TS_W*P10-1:0] d10_mts_ts;
  wire    [`MTO_GEN_W*P10-1:0] d10_mts_gen;
  wire    [           P10-1:0] d10_mts_coarse;
  wire    [         4*P10-1:0] d10_mts_tag;
  wire    [        32*P10-1:0] d10_ph;
  wire    [           P10-1:0] d10_ph_ok;
  wire    [           P10-1:0] d10_ph_sample;
  wire    [        32*P10-1:0] d10_fdet;
  wire    [           P10-1:0] d10_fdet_valid;
  wire    [           P10-1:0] d10_in_range;
  wire    [           P10-1:0] d10_stopped;
  wire    [           P14-1:0] d14_mts_valid;
  wire    [ `MTO_TS_W*P14-1:0] d14_mts_ts;
  wire    [`MTO_GEN_W*P14-1:0] d14_mts_gen;
  wire    [           P14-1:0] d14_mts_coarse;
  wire    [         4*P14-1:0] d14_mts_tag;
  wire    [        32*P14-1:0] d14_ph;
  wire    [           P14-1:0] d14_ph_ok;
  wire    [           P14-1:0] d14_ph_sample;
  wire    [        32*P14-1:0] d14_fdet;
  wire    [           P14-1:0] d14_fdet_valid;
  wire    [           P14-1:0] d14_in_range;
  wire    [           P14-1:0] d14_stopped;
  wire    [           P16-1:0] d16_mts_valid;
  wire    [ `MTO_TS_W*P16-1:0] d16_mts_ts;
  wire    [`MTO_GEN_W*P16-1:0] d16_mts_gen;
  wire    [           P16-1:0] d16_mts_coarse;
  wire    [         4*P16-1:0] d16_mts_tag;
  wire    [        32*P16-1:0] d16_ph;
  wire    [           P16-1:0] d16_ph_ok;
  wire    [           P16-1:0] d16_ph_sample;
  wire    [        32*P16-1:0] d16_fdet;
  wire    [           P16-1:0] d16_fdet_valid;
  wire    [           P16-1:0] d16_in_range;
  wire    [           P16-1:0] d16_stopped;
  logic   [         6*P16-1:0] d16_sfd_rise;
  logic   [         6*P16-1:0] d16_sfd_fall;
  logic   [         4*P16-1:0] d16_sfd_tag;
  logic   [         6*P10-1:0] d10_sfd_rise;
  logic   [         6*P10-1:0] d10_sfd_fall;
  logic   [         4*P10-1:0] d10_sfd_tag;
  logic   [         6*P14-1:0] d14_sfd_rise;
  logic   [         6*P14-1:0] d14_sfd_fall;
  logic   [         4*P14-1:0] d14_sfd_tag;

  mto_ddmtd #(
      .NUM_PORTS  (P10),
      .DDMTD_LOG2N(10)
  ) u_dut10 (
      .clk           (clk),
      .rst           (rst),
      .hclk          (hclk10),
      .hrst          (hrst10),
      .rx_clk        (rx_clk[P10-1:0]),
      .rx_rst        ({P10{rst}}),
      .rx_gray_rise  (d10_rx_rise),
      .rx_gray_fall  (d10_rx_fall),
      .s_sfd_valid   (sfd_valid[P10-1:0]),
      .s_sfd_cnt_rise(d10_sfd_rise),
      .s_sfd_cnt_fall(d10_sfd_fall),
      .s_sfd_tag     (d10_sfd_tag),
      .m_mts_valid   (d10_mts_valid),
      .m_mts_ts      (d10_mts_ts),
      .m_mts_gen     (d10_mts_gen),
      .m_mts_coarse  (d10_mts_coarse),
      .m_mts_tag     (d10_mts_tag),
      .hist_tod      (hist_tod),
      .hist_gen      (hist_gen),
      .cfg_dgl_win   (dgl_win10),
      .ph            (d10_ph),
      .ph_ok         (d10_ph_ok),
      .ph_sample     (d10_ph_sample),
      .m_fdet          (d10_fdet),
      .m_fdet_valid    (d10_fdet_valid),
      .in_range      (d10_in_range),
      .stopped       (d10_stopped)
  );

  mto_ddmtd #(
      .NUM_PORTS  (P14),
      .DDMTD_LOG2N(14)
  ) u_dut14 (
      .clk           (clk),
      .rst           (rst),
      .hclk          (hclk14),
      .hrst          (hrst14),
      .rx_clk        (rx_clk[L16-1:P10]),
      .rx_rst        ({P14{rst}}),
      .rx_gray_rise  (d14_rx_rise),
      .rx_gray_fall  (d14_rx_fall),
      .s_sfd_valid   (sfd_valid[L16-1:P10]),
      .s_sfd_cnt_rise(d14_sfd_rise),
      .s_sfd_cnt_fall(d14_sfd_fall),
      .s_sfd_tag     (d14_sfd_tag),
      .m_mts_valid   (d14_mts_valid),
      .m_mts_ts      (d14_mts_ts),
      .m_mts_gen     (d14_mts_gen),
      .m_mts_coarse  (d14_mts_coarse),
      .m_mts_tag     (d14_mts_tag),
      .hist_tod      (hist_tod),
      .hist_gen      (hist_gen),
      .cfg_dgl_win   (dgl_win14),
      .ph            (d14_ph),
      .ph_ok         (d14_ph_ok),
      .ph_sample     (d14_ph_sample),
      .m_fdet          (d14_fdet),
      .m_fdet_valid    (d14_fdet_valid),
      .in_range      (d14_in_range),
      .stopped       (d14_stopped)
  );

  mto_ddmtd #(
      .NUM_PORTS  (P16),
      .DDMTD_LOG2N(16)
  ) u_dut16 (
      .clk           (clk),
      .rst           (rst),
      .hclk          (hclk16),
      .hrst          (hrst16),
      .rx_clk        (rx_clk[LANES-1:L16]),
      .rx_rst        ({P16{rst}}),
      .rx_gray_rise  (d16_rx_rise),
      .rx_gray_fall  (d16_rx_fall),
      .s_sfd_valid   (sfd_valid[LANES-1:L16]),
      .s_sfd_cnt_rise(d16_sfd_rise),
      .s_sfd_cnt_fall(d16_sfd_fall),
      .s_sfd_tag     (d16_sfd_tag),
      .m_mts_valid   (d16_mts_valid),
      .m_mts_ts      (d16_mts_ts),
      .m_mts_gen     (d16_mts_gen),
      .m_mts_coarse  (d16_mts_coarse),
      .m_mts_tag     (d16_mts_tag),
      .hist_tod      (hist_tod),
      .hist_gen      (hist_gen),
      .cfg_dgl_win   (dgl_win16),
      .ph            (d16_ph),
      .ph_ok         (d16_ph_ok),
      .ph_sample     (d16_ph_sample),
      .m_fdet          (d16_fdet),
      .m_fdet_valid    (d16_fdet_valid),
      .in_range      (d16_in_range),
      .stopped       (d16_stopped)
  );

  // Gray copies inside each DUT, ahead of their RX synchronizers
  assign gray_rise10 = u_dut10.gray_rise;
  assign gray_fall10 = u_dut10.gray_fall;
  assign gray_rise14 = u_dut14.gray_rise;
  assign gray_fall14 = u_dut14.gray_fall;
  assign gray_rise16 = u_dut16.gray_rise;
  assign gray_fall16 = u_dut16.gray_fall;

  // Map lanes to DUT ports
  genvar g;
  generate
    for (g = 0; g < P10; g = g + 1) begin : g_l10
      assign d10_sfd_rise[6*g+:6] = sfd_rise[g];
      assign d10_sfd_fall[6*g+:6] = sfd_fall[g];
      assign d10_sfd_tag[4*g+:4]  = sfd_tag[g];
      assign mts_valid[g]         = d10_mts_valid[g];
      assign mts_ts[g]            = d10_mts_ts[`MTO_TS_W*g+:`MTO_TS_W];
      assign mts_gen[g]           = d10_mts_gen[`MTO_GEN_W*g+:`MTO_GEN_W];
      assign mts_coarse[g]        = d10_mts_coarse[g];
      assign mts_tag[g]           = d10_mts_tag[4*g+:4];
      assign ph_l[g]              = d10_ph[32*g+:32];
      assign ph_ok_l[g]           = d10_ph_ok[g];
      assign ph_sample_l[g]       = d10_ph_sample[g];
      assign fdet_l[g]            = d10_fdet[32*g+:32];
      assign fdet_valid_l[g]      = d10_fdet_valid[g];
      assign in_range_l[g]        = d10_in_range[g];
      assign stopped_l[g]         = d10_stopped[g];
    end
    for (g = 0; g < P14; g = g + 1) begin : g_l14
      assign d14_sfd_rise[6*g+:6] = sfd_rise[P10+g];
      assign d14_sfd_fall[6*g+:6] = sfd_fall[P10+g];
      assign d14_sfd_tag[4*g+:4]  = sfd_tag[P10+g];
      assign mts_valid[P10+g]     = d14_mts_valid[g];
      assign mts_ts[P10+g]        = d14_mts_ts[`MTO_TS_W*g+:`MTO_TS_W];
      assign mts_gen[P10+g]       = d14_mts_gen[`MTO_GEN_W*g+:`MTO_GEN_W];
      assign mts_coarse[P10+g]    = d14_mts_coarse[g];
      assign mts_tag[P10+g]       = d14_mts_tag[4*g+:4];
      assign ph_l[P10+g]          = d14_ph[32*g+:32];
      assign ph_ok_l[P10+g]       = d14_ph_ok[g];
      assign ph_sample_l[P10+g]   = d14_ph_sample[g];
      assign fdet_l[P10+g]        = d14_fdet[32*g+:32];
      assign fdet_valid_l[P10+g]  = d14_fdet_valid[g];
      assign in_range_l[P10+g]    = d14_in_range[g];
      assign stopped_l[P10+g]     = d14_stopped[g];
    end
    for (g = 0; g < P16; g = g + 1) begin : g_l16
      assign d16_sfd_rise[6*g+:6] = sfd_rise[L16+g];
      assign d16_sfd_fall[6*g+:6] = sfd_fall[L16+g];
      assign d16_sfd_tag[4*g+:4]  = sfd_tag[L16+g];
      assign mts_valid[L16+g]     = d16_mts_valid[g];
      assign mts_ts[L16+g]        = d16_mts_ts[`MTO_TS_W*g+:`MTO_TS_W];
      assign mts_gen[L16+g]       = d16_mts_gen[`MTO_GEN_W*g+:`MTO_GEN_W];
      assign mts_coarse[L16+g]    = d16_mts_coarse[g];
      assign mts_tag[L16+g]       = d16_mts_tag[4*g+:4];
      assign ph_l[L16+g]          = d16_ph[32*g+:32];
      assign ph_ok_l[L16+g]       = d16_ph_ok[g];
      assign ph_sample_l[L16+g]   = d16_ph_sample[g];
      assign fdet_l[L16+g]        = d16_fdet[32*g+:32];
      assign fdet_valid_l[L16+g]  = d16_fdet_valid[g];
      assign in_range_l[L16+g]    = d16_in_range[g];
      assign stopped_l[L16+g]     = d16_stopped[g];
    end
  endgenerate

  // Random numbers (xorshift64, fixed seed)
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  `include "unit/tb_rand.svh"

  function automatic real wrap1(real x);
    return x - $floor(x + 0.5);
  endfunction

  // Lane settings
  int     lane_n      [LANES];
  real    lane_d      [LANES];
  real    lane_period [LANES];
  bit     lane_run    [LANES];
  bit     lane_frames [LANES];
  real    nom_next    [LANES];
  real    nom_last    [LANES];
  real    nom_prev    [LANES];
  longint last_edge_fs[LANES];
  longint change_cyc  [LANES];
  real    lane_jitter [LANES] = '{default: JITTER_FS};

  task automatic set_lane(int l, real d);
    lane_d[l]      = d;
    lane_period[l] = real'(T_FS) / (1.0 + d);
    change_cyc[l]  = cyc;
  endtask

  // Move the next RX edges of lane l to phase phi of the core cycle
  task automatic set_phase(int l, real phi);
    real now;
    now = (nom_next[l] - real'(T0_FS)) / real'(T_FS);
    nom_next[l] = nom_next[l] + wrap1(phi - now) * real'(T_FS);
  endtask

  function automatic bit expect_in_range(int l);
    real u;
    u = lane_d[l] * real'(longint'(1) << lane_n[l]);
    return (u > -0.75) && (u < 1.0) && lane_run[l];
  endfunction

  // True phase of lane l at time t (fs), in cycles
  function automatic real true_phase(int l, real t);
    real ref_edge;
    ref_edge = (nom_last[l] <= t) ? nom_last[l] : nom_prev[l];
    return (ref_edge - real'(T0_FS)) / real'(T_FS) +
           (t - ref_edge) * (1.0 / real'(T_FS) - 1.0 / lane_period[l]);
  endfunction

  // Expected items, a ring per lane
  longint it_drive  [LANES] [RING];
  longint it_m      [LANES] [RING];
  longint it_fs     [LANES] [RING];
  real    it_phi    [LANES] [RING];
  int     it_rise   [LANES] [RING];
  int     it_fall   [LANES] [RING];
  int     it_tag    [LANES] [RING];
  int     it_wr     [LANES];
  int     it_drv    [LANES];
  int     it_chk    [LANES];
  longint next_sof  [LANES];
  longint last_drive[LANES];
  int     tag_next  [LANES];

  function automatic int cnt_of(longint c);
    return int'((c - RST_CYC) & 63);
  endfunction

  // Record an SOF at an RX edge as the RX side would sample the counters
  task automatic make_item(int l, longint t_fs);
    longint rel;
    longint m;
    longint off;
    longint rise_c;
    longint fall_c;
    longint drive;
    int     w;
    rel = t_fs - T0_FS;
    m = rel / T_FS;
    off = rel % T_FS;
    rise_c = m;
    if (off < AMB_FS && rnd_int(2) == 1) rise_c = m - 1;
    if (T_FS - off < AMB_FS && rnd_int(2) == 1) rise_c = m + 1;
    fall_c = (off < T_FS / 2) ? m - 1 : m;
    if ((off - T_FS / 2 < AMB_FS) && (T_FS / 2 - off < AMB_FS)) fall_c = m - 1 + rnd_int(2);
    drive = m + 3 + rnd_int(13);
    if (drive <= last_drive[l]) drive = last_drive[l] + 1;
    if (drive > m + 15 || it_wr[l] - it_chk[l] >= RING) return;
    last_drive[l]  = drive;
    w              = it_wr[l] % RING;
    it_drive[l][w] = drive;
    it_m[l][w]     = m;
    it_fs[l][w]    = t_fs;
    it_phi[l][w]   = real'(off) / real'(T_FS);
    it_rise[l][w]  = cnt_of(rise_c);
    it_fall[l][w]  = cnt_of(fall_c);
    it_tag[l][w]   = tag_next[l];
    tag_next[l]    = (tag_next[l] + 1) % 16;
    it_wr[l]       = it_wr[l] + 1;
    next_sof[l]    = m + 10 + rnd_int(24);
  endtask

  // Core clock, TOD history and SFD drive
  // TOD of cycle c. It restarts every 512 cycles, with a new generation,
  // shortly before a second boundary, so every block carries into the
  // seconds.
  function automatic logic [`MTO_TS_W-1:0] tod_of(longint c);
    longint blk;
    longint ns_int;
    longint rem;
    longint ns;
    longint sec;
    longint frac;
    blk    = c >> 9;
    ns_int = ((c & 511) * 64) / 25;
    rem    = ((c & 511) * 64) % 25;
    frac   = (rem * 65536) / 25;
    ns     = BASE_NS - (blk % 5) * 100 + ns_int;
    sec    = BASE_SEC + blk + ns / 1_000_000_000;
    ns     = ns % 1_000_000_000;
    return {sec[47:0], ns[29:0], frac[15:0]};
  endfunction

  // Interval a - b of two timestamps in ns
  function automatic real ts_diff(logic [`MTO_TS_W-1:0] a, logic [`MTO_TS_W-1:0] b);
    return real'(longint'(a[`MTO_TS_SEC]) - longint'(b[`MTO_TS_SEC])) * 1.0e9 +
           real'(longint'(a[`MTO_TS_NS]) - longint'(b[`MTO_TS_NS])) +
           real'(longint'(a[`MTO_TS_FRAC]) - longint'(b[`MTO_TS_FRAC])) / 65536.0;
  endfunction

  function automatic logic [7:0] gen_of(longint c);
    return 8'((c >> 9) + 8'h30);
  endfunction

  int gray_errors;

  initial begin
    clk       = 1'b0;
    rst       = 1'b1;
    cyc       = -1;
    sfd_valid = '0;
    hist_tod  = '0;
    hist_gen  = '0;
    for (int l = 0; l < LANES; l++) begin
      sfd_rise[l] = '0;
      sfd_fall[l] = '0;
      sfd_tag[l]  = '0;
    end
    #(T0_FS);
    forever begin
      cyc = cyc + 1;
      clk = 1'b1;
      rst      <= (cyc < RST_CYC);
      hist_tod <= (cyc >= 16) ? tod_of(cyc - 16) : '0;
      hist_gen <= (cyc >= 16) ? gen_of(cyc - 16) : '0;
      for (int l = 0; l < LANES; l++) begin
        int r;
        r = it_drv[l] % RING;
        if (it_drv[l] < it_wr[l] && it_drive[l][r] == cyc) begin
          sfd_valid[l] <= 1'b1;
          sfd_rise[l]  <= 6'(it_rise[l][r]);
          sfd_fall[l]  <= 6'(it_fall[l][r]);
          sfd_tag[l]   <= 4'(it_tag[l][r]);
          it_drv[l] = it_drv[l] + 1;
        end else begin
          sfd_valid[l] <= 1'b0;
        end
      end
      #(T_FS / 2);
      clk = 1'b0;
      #(T_FS / 4);
      monitor();
      #(T_FS / 4);
    end
  end

  // Helper clocks from the same time base
  logic [2:0] hclk_bus;
  assign hclk10 = hclk_bus[0];
  assign hclk14 = hclk_bus[1];
  assign hclk16 = hclk_bus[2];

  generate
    for (g = 0; g < 3; g = g + 1) begin : g_hclk
      initial begin
        real    th;
        longint k;
        longint t;
        int     n;
        n = (g == 0) ? 10 : (g == 1) ? 14 : 16;
        th = real'(T_FS) * real'(longint'(1) << n) / real'((longint'(1) << n) - 1);
        k = 0;
        hclk_bus[g] = 1'b0;
        forever begin
          t = longint'(real'(TH0_FS) + real'(k) * th);
          #(t - $time);
          hclk_bus[g] = 1'b1;
          t = longint'(real'(TH0_FS) + (real'(k) + 0.5) * th);
          #(t - $time);
          hclk_bus[g] = 1'b0;
          k = k + 1;
        end
      end
    end
  endgenerate

  initial begin
    hrst10 = 1'b1;
    hrst14 = 1'b1;
    hrst16 = 1'b1;
    #(40 * T_FS);
    @(posedge hclk10) hrst10 <= 1'b0;
    @(posedge hclk14) hrst14 <= 1'b0;
    @(posedge hclk16) hrst16 <= 1'b0;
  end

  // RX clocks with jitter
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_rx
      initial begin
        longint t;
        rx_clk[g] = 1'b0;
        #1;
        forever begin
          if (!lane_run[g]) begin
            rx_clk[g] = 1'b0;
            wait (lane_run[g]);
            nom_next[g] = real'($time) + real'(T_FS);
          end
          t = longint'(nom_next[g] + lane_jitter[g] * rnd_gauss());
          if (t > $time) #(t - $time);
          rx_clk[g] = 1'b1;
          last_edge_fs[g] = $time;
          if (lane_frames[g] && cyc >= 0 && (($time - T0_FS) / T_FS) >= next_sof[g] && rnd_int(
                  6
              ) == 0) begin
            make_item(g, $time);
          end
          t = longint'(nom_next[g] + 0.5 * lane_period[g] + lane_jitter[g] * rnd_gauss());
          if (t > $time) #(t - $time);
          rx_clk[g]   = 1'b0;
          nom_prev[g] = nom_last[g];
          nom_last[g] = nom_next[g];
          nom_next[g] = nom_next[g] + lane_period[g];
        end
      end
    end
  endgenerate

  // Detector tolerance in units of 2^-N. A value issued in the slot of a
  // window verdict comes from the RX cycle count, which is good to two
  // cycles of the 2^(N+4)-cycle window. A beat value of a port ahead of the
  // helper must resolve 2^-N / 16. Within 2^-N / 8 of d = -2^-N a verdict
  // may fall either way, and a beat value then carries the alias error
  // 2 |1 + d x 2^N|. A port certainly behind the helper gets no beat value.
  localparam longint WIN_BASE = RST_CYC + 1;
  localparam int SLOT_LO = 110;
  localparam int SLOT_HI = 150;

  function automatic real lane_u(int l);
    return lane_d[l] * real'(longint'(1) << lane_n[l]);
  endfunction

  function automatic bit in_slot(int l);
    longint pos;
    pos = (cyc - WIN_BASE) % (longint'(1) << (lane_n[l] + 4));
    return pos >= SLOT_LO && pos <= SLOT_HI;
  endfunction

  function automatic real fd_tol(int l, bit slot);
    real u;
    u = lane_u(l);
    if (slot) return 1.0 / 8.0;
    if (u > -0.875) return 1.0 / 16.0;
    if (u >= -1.125) return 1.0 / 4.0;
    return 0.0;
  endfunction

  // Statistics
  real    ts_sum2    [    4];
  real    ts_max     [    4];
  longint ts_n       [    4];
  longint ts_in50    [    4];
  longint ts_coarse  [    4];
  longint ts_bad     [    4];
  real    ph_sum2    [    6];
  real    ph_max     [    6];
  longint ph_n       [    6];
  real    fd_max     [LANES];
  longint fd_n       [LANES];
  longint fd_count   [LANES];
  longint fd_bad     [LANES];
  longint settle_from[LANES];
  longint fd_from    [LANES];
  int     stat_group [LANES];
  longint ok_lost    [LANES];

  function automatic int ph_group(int l);
    if (l < P10) return (cyc < A_END) ? 0 : (cyc < B_END) ? 1 : -1;
    if (l >= L16) return sweep_on ? 5 : 4;
    return (l == 4) ? 3 : 2;
  endfunction

  // Saturated count value and long idle cases, kept by the monitor
  localparam int SAT_LANE = 0;
  localparam int IDLE_LANE = 2;
  bit     sat_watch = 1'b0;
  longint sat_n = 0;
  longint sat_bad = 0;
  bit     idle_expected = 1'b0;
  longint idle_fdet_cyc = -1;

  // Clamp case state, kept by the monitor
  localparam int CL_LANE = 1;
  bit                   cl_watch = 1'b0;
  longint               cl_sample_cyc = -1;
  longint               cl_cross_cyc = -1;
  logic   [        1:0] cl_quarter;
  int                   cl_tag = -1;
  longint               cl_out_cyc = -1;
  logic   [`MTO_TS_W-1:0] cl_out_ts;
  bit                   cl_out_coarse;

  task automatic check(input bit cond, input string what);
    if (cond) begin
      passed++;
      $display("[%0d] PASS %s", cyc, what);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cyc, what);
    end
  endtask

  // Per-cycle monitor, three quarters into the cycle
  task automatic monitor();
    real t_c;
    real e;
    if (cyc > RST_CYC + 1) begin
      if (gray_rise10 != 6'(cnt_of(
              cyc
          ) ^ (cnt_of(
              cyc
          ) >> 1)) || gray_fall10 != 6'(cnt_of(
              cyc
          ) ^ (cnt_of(
              cyc
          ) >> 1)) || gray_rise14 != gray_rise10 || gray_fall14 != gray_fall10 ||
              gray_rise16 != gray_rise10 || gray_fall16 != gray_fall10) begin
        gray_errors++;
      end
    end
    t_c = real'(T0_FS + cyc * T_FS);

    // Count the saturated detector values and the last value of the idle lane
    if (sat_watch && fdet_valid_l[SAT_LANE]) begin
      sat_n++;
      if (fdet_l[SAT_LANE] != 32'h8000_0000) sat_bad++;
    end
    if (fdet_valid_l[IDLE_LANE]) idle_fdet_cyc = cyc;

    // Note the samples of the clamp lane and its first drop from the first to the last quarter
    if (ph_sample_l[CL_LANE]) cl_sample_cyc = cyc;
    if (cl_watch) begin
      if (cl_cross_cyc < 0 && cl_quarter == 2'b00 && ph_l[CL_LANE][31:30] == 2'b11)
        cl_cross_cyc = cyc;
      cl_quarter = ph_l[CL_LANE][31:30];
    end

    if (cyc >= STOP_CYC - 100 && cyc < RUN_CYC && stopped_l[3] && stop_seen_cyc < 0) begin
      stop_seen_cyc = cyc;
    end
    for (int l = 0; l < LANES; l++) begin
      if (stopped_l[l] && cyc > 1000 && (l != 3 || cyc < STOP_CYC || cyc > RUN_CYC + 10) &&
          !(l == IDLE_LANE && idle_expected) &&
          !(l == 3 && stop_expected) && !(sweep_on && l < L16))
        false_stop++;
    end
    for (int l = 0; l < LANES; l++) begin
      bit settled;
      bit ph_settled;
      settled    = (cyc >= settle_from[l]) && lane_run[l];
      ph_settled = settled && (!sweep_on || l < L16 || cyc >= sweep_meas_from);
      // Phase accuracy
      if (ph_settled && expect_in_range(l) && (cyc % 4 == 0)) begin
        int grp;
        grp = ph_group(l);
        if (!ph_ok_l[l]) begin
          ok_lost[l]++;
        end else if (grp >= 0) begin
          e = wrap1(real'(ph_l[l]) / 4294967296.0 - true_phase(l, t_c)) * real'(T_FS) / 1000.0;
          ph_sum2[grp] += e * e;
          lane_sum2[l] += e * e;
          lane_cnt[l]++;
          if (fabs(e) > lane_max[l]) lane_max[l] = fabs(e);
          ph_n[grp]++;
          if (fabs(e) > ph_max[grp]) ph_max[grp] = fabs(e);
          if (sweep_on && l >= L16) begin
            sw_sum2[l] += e * e;
            sw_cnt[l]++;
            if (fabs(e) > sw_max[l]) sw_max[l] = fabs(e);
          end
        end
      end
      // Detector values after the long stop
      if (fdet_valid_l[l] && l == 3 && restart_watch) begin
        e = fabs(real'($signed(fdet_l[l])) / 1099511627776.0 - lane_d[l]) *
            real'(longint'(1) << lane_n[l]);
        restart_fd_n++;
        if (e >= fd_tol(l, in_slot(l))) begin
          restart_fd_bad++;
          $display("[%0d] lane %0d: fdet %0.1f ppm after the restart", cyc, l, real'($signed
                   (fdet_l[l])) / 1099511.627776);
        end
      end
      // Samples of lane 3 after its first fdet since a restart
      if (l == 3 && rejoin_watch) begin
        if (rejoin_fdet_cyc >= 0 && ph_sample_l[l]) rejoin_samples++;
        if (ph_ok_l[l] && rejoin_samples < 3 && rejoin_early_cyc < 0) rejoin_early_cyc = cyc;
        if (ph_ok_l[l] && rejoin_ok_cyc < 0) rejoin_ok_cyc = cyc;
        if (fdet_valid_l[l] && rejoin_fdet_cyc < 0) rejoin_fdet_cyc = cyc;
      end
      // Frequency detector
      if (fdet_valid_l[l] && cyc >= fd_from[l] && lane_run[l]) begin
        real fd;
        bit  slot;
        fd   = real'($signed(fdet_l[l])) / 1099511627776.0;
        e    = fabs(fd - lane_d[l]) * real'(longint'(1) << lane_n[l]);
        slot = in_slot(l);
        fd_n[l]++;
        if (slot) fd_count[l]++;
        if (e > fd_max[l]) fd_max[l] = e;
        if (e >= fd_tol(l, slot)) begin
          fd_bad[l]++;
          if (fd_bad[l] <= 4) begin
            $display("[%0d] lane %0d (d=%0.3f ppm): fdet %0.4f ppm, error %0.4f x 2^-N, %s", cyc,
                     l, lane_d[l] * 1.0e6, fd * 1.0e6, e, slot ? "verdict slot" : "beat value");
          end
        end
      end
      // Sweep bookkeeping
      if (sweep_on && l >= L16) begin
        if (fdet_valid_l[l] && sw_first[l] < 0) sw_first[l] = cyc - sweep_change;
        if (fdet_valid_l[l] && cyc >= sweep_base + WIN16 + 100 && cyc < sweep_base + 2 * WIN16 + 100)
          sw_span[l][0]++;
        if (fdet_valid_l[l] && cyc >= sweep_base + 2 * WIN16 + 100) sw_span[l][1]++;
        if (cyc >= sweep_meas_from && cyc < sweep_base + 3 * WIN16 && cyc % 4 == 0) begin
          sw_range_n[l]++;
          if (in_range_l[l] != expect_in_range(l) || ph_ok_l[l] != expect_in_range(l))
            sw_range_bad[l]++;
        end
      end
      // Merged timestamps
      if (mts_valid[l]) begin
        int                     r;
        longint                 m_out;
        longint                 exp_cyc;
        logic   [`MTO_TS_W-1:0] ref_tod;
        bit                     tag_ok;
        bit                     gen_ok;
        bit                     cyc_ok;
        real                    err_ps;
        logic   [`MTO_TS_W-1:0] ts;
        if (l == CL_LANE && cl_tag >= 0 && cl_out_cyc < 0 && int'(mts_tag[l]) == cl_tag) begin
          cl_out_cyc    = cyc;
          cl_out_ts     = mts_ts[l];
          cl_out_coarse = mts_coarse[l];
        end
        // Count items passed over without an output as missing
        while (it_chk[l] < it_drv[l] && int'(mts_tag[l]) != it_tag[l][it_chk[l] % RING] &&
               cyc > it_m[l][it_chk[l] % RING] + MERGE_LAT + 1) begin
          r = it_chk[l] % RING;
          ts_bad[0]++;
          $display(
              "[%0d] lane %0d: no timestamp for tag %0d (m %0d, phi %0.4f, drive %0d, rise %0d, fall %0d)",
              cyc, l, it_tag[l][r], it_m[l][r], it_phi[l][r], it_drive[l][r], it_rise[l][r],
              it_fall[l][r]);
          it_chk[l]++;
        end
        r = it_chk[l] % RING;
        if (it_chk[l] >= it_drv[l]) begin
          ts_bad[0]++;
          $display("[%0d] lane %0d: unexpected merged timestamp", cyc, l);
        end else begin
          it_chk[l]++;
          exp_cyc = it_m[l][r] + MERGE_LAT;
          m_out = cyc - MERGE_LAT;
          ts = mts_ts[l];
          ref_tod = tod_of(m_out);
          err_ps = (ts_diff(ts, ref_tod) - real'(it_fs[l][r] - T0_FS - m_out * T_FS) / 1.0e6) *
              1000.0;
          if (ts[`MTO_TS_SEC] != ref_tod[`MTO_TS_SEC]) carries++;
          tag_ok = int'(mts_tag[l]) == it_tag[l][r];
          gen_ok = mts_gen[l] == gen_of(m_out);
          cyc_ok = (cyc == exp_cyc) ||
              (fabs(wrap1(it_phi[l][r])) < 0.05 && cyc >= exp_cyc - 1 && cyc <= exp_cyc + 1);
          if (!tag_ok || !gen_ok || !cyc_ok) begin
            ts_bad[0]++;
            $display("[%0d] lane %0d: tag %0d/%0d gen %0h/%0h cycle %0d/%0d", cyc, l, mts_tag[l],
                     it_tag[l][r], mts_gen[l], gen_of(m_out), cyc, exp_cyc);
          end else if (l == 3 && restart_watch && it_m[l][r] >= restart_cyc) begin
            if (mts_coarse[l]) begin
              restart_coarse++;
            end else begin
              restart_n++;
              if (fabs(err_ps) > 200.0) begin
                restart_bad++;
                $display("[%0d] lane %0d: timestamp error %0.1f ps after the restart", cyc, l,
                         err_ps);
              end
            end
          end else if (it_m[l][r] >= settle_from[l] && expect_in_range(l)) begin
            int grp;
            grp = (l >= L16) ? 3 : (l >= P10) ? 2 : (it_m[l][r] < A_END) ? 0 : 1;
            if (mts_coarse[l]) begin
              ts_coarse[grp]++;
            end else begin
              ts_n[grp]++;
              ts_sum2[grp] += err_ps * err_ps;
              if (fabs(err_ps) <= 50.0) ts_in50[grp]++;
              if (fabs(err_ps) > ts_max[grp]) ts_max[grp] = fabs(err_ps);
              if (fabs(err_ps) > 200.0) begin
                $display("[%0d] lane %0d: timestamp error %0.1f ps (phi %0.4f)", cyc, l, err_ps,
                         it_phi[l][r]);
              end
            end
          end
        end
      end
    end
  endtask

  // Long stop and restart
  bit     stop_expected = 1'b0;
  bit     restart_watch = 1'b0;
  longint restart_cyc;
  longint restart_n;
  longint restart_bad;
  longint restart_coarse;
  longint restart_fd_n;
  longint restart_fd_bad;

  // Reacquisition of lane 3. After a restart the phase may only return with
  // the third sample that follows the first fdet, because that fdet seeds the
  // rate, the next sample sets the phase and two good samples must follow.
  bit     rejoin_watch = 1'b0;
  longint rejoin_fdet_cyc;
  longint rejoin_ok_cyc;
  longint rejoin_early_cyc;
  int     rejoin_samples;

  task automatic rejoin_start();
    rejoin_fdet_cyc  = -1;
    rejoin_ok_cyc    = -1;
    rejoin_early_cyc = -1;
    rejoin_samples   = 0;
    rejoin_watch     = 1'b1;
  endtask

  task automatic rejoin_report(string what);
    rejoin_watch = 1'b0;
    check(rejoin_fdet_cyc >= 0 && rejoin_early_cyc < 0, $sformatf(
          "%s: ph_ok only after fdet, a new phase and two good samples (fdet at %0d, ph_ok at %0d, %0d samples)",
          what,
          rejoin_fdet_cyc,
          rejoin_ok_cyc,
          rejoin_samples
          ));
  endtask

  // Detector sweep and tracker capture range at N=16, in rounds of three
  // windows. The lanes change just after a window boundary. Detector values
  // are judged in the second and third window, tracker and range status in
  // the third.
  localparam real SWEEP_PPM[ROUNDS][P16] = '{
      '{-30.0, -20.0, -17.0, -15.2587890625},
      '{-14.0, -11.8, -11.0, -8.0},
      '{-3.0, 0.0, 5.0, 10.0},
      '{15.0, 15.6, 20.0, 30.0}
  };
  bit     sweep_on = 1'b0;
  longint sweep_base;
  longint sweep_change;
  longint sweep_meas_from;
  longint sw_first        [LANES];
  longint sw_span         [LANES] [2];
  longint sw_range_n      [LANES];
  longint sw_range_bad    [LANES];
  real    sw_sum2         [LANES];
  real    sw_max          [LANES];
  longint sw_cnt          [LANES];

  // Stop detection
  longint stop_edge_fs;
  longint stop_seen_cyc;
  bit     stop_early;

  longint false_stop;
  longint carries;
  real    lane_sum2       [LANES];
  real    lane_max        [LANES];
  longint lane_cnt        [LANES];

  // Watchdog
  initial begin
    #((SWEEP_END + 20_000) * T_FS);
    $display("tb_ddmtd: watchdog expired at cycle %0d", cyc);
    $fatal(1, "tb_ddmtd: watchdog");
  end

  task automatic wait_cycle(longint c);
    while (cyc < c) @(posedge clk);
  endtask

  task automatic report_fdet(int l, string what);
    check(fd_bad[l] == 0 && fd_n[l] > 0, $sformatf(
          "%s lane %0d (N=%0d, d=%0.1f ppm): fdet error max %0.5f x 2^-N over %0d values, %0d in verdict slots",
          what,
          l,
          lane_n[l],
          lane_d[l] * 1.0e6,
          fd_max[l],
          fd_n[l],
          fd_count[l]
          ));
    fd_max[l]   = 0.0;
    fd_n[l]     = 0;
    fd_count[l] = 0;
    fd_bad[l]   = 0;
  endtask

  task automatic report_range(int l, string what);
    check(in_range_l[l] == expect_in_range(l) && (expect_in_range(l) || !ph_ok_l[l]), $sformatf(
          "%s lane %0d (d=%0.1f ppm = %0.3f x 2^-N): in_range %0b, ph_ok %0b",
          what,
          l,
          lane_d[l] * 1.0e6,
          lane_d[l] * real'(longint'(1) << lane_n[l]),
          in_range_l[l],
          ph_ok_l[l]
          ));
  endtask

  task automatic report_ts(int grp, string what);
    real frac50;
    real rms;
    frac50 = (ts_n[grp] > 0) ? real'(ts_in50[grp]) / real'(ts_n[grp]) : 0.0;
    rms    = (ts_n[grp] > 0) ? $sqrt(ts_sum2[grp] / real'(ts_n[grp])) : 0.0;
    $display(
        "[%0d] %s: %0d timestamps, rms %0.2f ps, max %0.2f ps, %0.3f%% within 50 ps, %0d coarse",
        cyc, what, ts_n[grp], rms, ts_max[grp], 100.0 * frac50, ts_coarse[grp]);
    check(ts_n[grp] > 1000 && frac50 >= 0.999 && ts_max[grp] <= 200.0 && ts_coarse[grp] == 0,
          $sformatf("%s: merged timestamps within 50 ps for 99.9%% and never beyond 200 ps", what));
  endtask

  // The phase error may use what the 5 ps rms RX jitter leaves of the 50 ps
  // timestamp budget at 99.9% (3.3 sigma)
  localparam real PH_MAX_PS = 50.0 - 3.3 * JITTER_FS / 1000.0;
  localparam real PH_RMS_PS = 8.0;

  task automatic report_ph(int grp, string what);
    real rms;
    rms = (ph_n[grp] > 0) ? $sqrt(ph_sum2[grp] / real'(ph_n[grp])) : 0.0;
    $display("[%0d] %s: phase error rms %0.2f ps, max %0.2f ps over %0d samples", cyc, what, rms,
             ph_max[grp], ph_n[grp]);
    check(ph_n[grp] > 1000 && ph_max[grp] < PH_MAX_PS && rms < PH_RMS_PS, $sformatf(
          "%s: phase error below %0.1f ps and %0.1f ps rms", what, PH_MAX_PS, PH_RMS_PS));
  endtask

  // Stop a locked N=10 port with frames for 4 us, as a link that drops.
  // Merged timestamps must stay coarse until the port has acquired again.
  task automatic long_stop();
    longint limit;
    $display("[%0d] long stop: waiting for the phase of lane 3", cyc);
    set_lane(3, 20.0e-6);
    limit = cyc + 60_000;
    while (!ph_ok_l[3] && cyc < limit) @(posedge clk);
    wait_cycle(cyc + 3000);
    check(ph_ok_l[3], "lane 3 has its phase before the long stop");

    // Stop the clock with frames running
    lane_frames[3] = 1'b1;
    wait_cycle(cyc + 2000);
    stop_expected = 1'b1;
    lane_run[3]   = 1'b0;
    $display("[%0d] long stop: RX clock of lane 3 stopped", cyc);
    wait_cycle(cyc + 1562);
    check(stopped_l[3] && !ph_ok_l[3], "long stop flagged and the phase dropped");

    // Restart and watch every merged timestamp until the phase is back
    rejoin_start();
    restart_n      = 0;
    restart_bad    = 0;
    restart_coarse = 0;
    restart_fd_n   = 0;
    restart_fd_bad = 0;
    restart_cyc    = cyc;
    restart_watch  = 1'b1;
    lane_run[3]    = 1'b1;
    $display("[%0d] long stop: RX clock of lane 3 restarted", cyc);
    wait_cycle(cyc + 200);
    stop_expected = 1'b0;
    limit = cyc + 80_000;
    while (!ph_ok_l[3] && cyc < limit) @(posedge clk);
    $display("[%0d] long stop: phase back %0d cycles after the restart", cyc, cyc - restart_cyc);
    check(ph_ok_l[3], "lane 3 regains its phase after the long stop");
    rejoin_report("long stop");
    wait_cycle(cyc + 20_000);
    lane_frames[3] = 1'b0;
    wait_cycle(cyc + 100);
    restart_watch = 1'b0;
    $display("[%0d] long stop: %0d coarse and %0d fine timestamps after the restart", cyc,
             restart_coarse, restart_n);
    check(
        restart_fd_n > 0 && restart_fd_bad == 0, $sformatf(
        "fdet within tolerance after the restart (%0d of %0d beyond)", restart_fd_bad, restart_fd_n
        ));
    check(restart_coarse > 0 && restart_n > 20 && restart_bad == 0, $sformatf(
          "no fine merged timestamp beyond 200 ps after the restart (%0d of %0d)",
          restart_bad,
          restart_n
          ));
  endtask


  // Reset the N=10 helper while lane 3 moves from +20 to +26 ppm. The step
  // stays below 2^-16, so a tracker that kept its old rate would still see
  // small residuals and only the wait for a fresh seed shows the restart.
  // The phase is due five beat edges after the release, because the first
  // carries no period, the second gives fdet, the third sets the phase and
  // the last two are the good samples. Each sample reaches the tracker a
  // deglitch window and about 30 cycles of crossing and multiply latency
  // after its edge.
  localparam int HRST_HOLD = 3000;
  localparam int SAMPLE_LAT = 64;

  task automatic helper_reset();
    real    beat;
    longint release_cyc;
    longint bound;
    check(ph_ok_l[3] && in_range_l[3], "lane 3 has its phase before the helper reset");

    // Hold the helper in reset for about three beat periods
    @(posedge hclk10) hrst10 <= 1'b1;
    $display("[%0d] helper reset: N=10 helper held in reset", cyc);
    set_lane(3, 26.0e-6);
    wait_cycle(cyc + HRST_HOLD);
    check(!ph_ok_l[3], "helper reset clears the phase of lane 3");

    // Release and watch the reacquisition
    rejoin_start();
    @(posedge hclk10) hrst10 <= 1'b0;
    release_cyc = cyc;
    beat = 1.0 / (1.0 / real'(longint'(1) << lane_n[3]) + lane_d[3]);
    bound = release_cyc + longint'(5.0 * beat) + longint'(dgl_win10) + SAMPLE_LAT;
    $display("[%0d] helper reset: released, beat period %0.1f cycles, ph_ok due by %0d", cyc, beat,
             bound);
    while (!ph_ok_l[3] && cyc < bound) @(posedge clk);
    $display("[%0d] helper reset: ph_ok back %0d cycles after the release", cyc, cyc - release_cyc);
    check(ph_ok_l[3], $sformatf(
          "lane 3 regains its phase within %0d cycles of the helper reset", bound - release_cyc));
    rejoin_report("helper reset");
  endtask

  // Clamped merge of a first-quarter item. Lane 1 runs at d = 0 without
  // jitter, so its beat edges, samples and crossings repeat every 1024 core
  // cycles. A step of its RX phase from +0.015 to -0.085 cycles leaves a
  // residual of -0.1, of which alpha = 1/4 takes the tracked phase below zero
  // at the next sample without setting it outright. A first step finds the
  // cycle of that sample after a reference sample. The second step repeats it
  // with an item of the falling copy whose phases of cycles m - 1 and m lie on
  // either side of the drop, so its phase must be clamped to 0.
  localparam int BEAT10 = 1024;
  localparam real CL_HIGH = 0.015;
  localparam real CL_LOW = -0.085;
  localparam int CL_STEP_AT = 100;
  localparam int CL_SETTLE = 60;
  localparam real CL_TOL = 0.003;
  localparam int CL_PUSH_AT = 8;

  task automatic wait_sample();
    longint seen;
    longint limit;
    seen  = cl_sample_cyc;
    limit = cyc + 4 * BEAT10;
    while (cl_sample_cyc == seen && cyc < limit) @(posedge clk);
  endtask

  function automatic bit clamp_near(real phi);
    return fabs(wrap1(real'(ph_l[CL_LANE]) / 4294967296.0 - phi)) < CL_TOL;
  endfunction

  // Wait for two samples in a row that leave the tracked phase near phi.
  // The alpha-beta loop rings for about 30 beats after a 0.1-cycle step.
  task automatic clamp_settle(real phi);
    int near;
    near = 0;
    for (int k = 0; k < CL_SETTLE && near < 2; k++) begin
      wait_sample();
      wait_cycle(cyc + 2);
      if (clamp_near(phi)) near++;
      else near = 0;
    end
  endtask

  // Step lane 1 down a fixed time after a sample, return the reference sample
  task automatic clamp_step(output longint ref_cyc);
    wait_sample();
    ref_cyc = cl_sample_cyc;
    wait_cycle(ref_cyc + CL_STEP_AT);
    cl_cross_cyc = -1;
    set_phase(CL_LANE, CL_LOW);
  endtask

  task automatic clamp_return();
    longint ref_cyc;
    wait_sample();
    ref_cyc = cl_sample_cyc;
    wait_cycle(ref_cyc + CL_STEP_AT);
    set_phase(CL_LANE, CL_HIGH);
    clamp_settle(CL_HIGH);
  endtask

  task automatic fall_clamp();
    longint limit;
    longint ref_cyc;
    longint offset;
    longint due;
    longint base;
    longint m;
    int     w;
    logic [`MTO_TS_W-1:0] expected;

    // Hold lane 1 at d = 0 and phase +0.015 without jitter
    fd_from[CL_LANE]     = longint'(1) << 62;
    lane_jitter[CL_LANE] = 0.0;
    set_lane(CL_LANE, 0.0);
    set_phase(CL_LANE, CL_HIGH);
    $display("[%0d] clamp: lane 1 at d = 0 and phase %0.3f without jitter", cyc, CL_HIGH);

    // Give the tracker time to see the change of d, which drops ph_ok within
    // three beats, before waiting for ph_ok
    wait_cycle(cyc + 6 * BEAT10);
    limit = cyc + 40_000;
    while (!ph_ok_l[CL_LANE] && cyc < limit) @(posedge clk);
    clamp_settle(CL_HIGH);
    cl_quarter = ph_l[CL_LANE][31:30];
    cl_watch   = 1'b1;
    check(ph_ok_l[CL_LANE] && clamp_near(CL_HIGH), $sformatf(
          "clamp: lane 1 tracks phase %0.3f (ph 0x%08h)", CL_HIGH, ph_l[CL_LANE]));

    // Find the sample that takes the tracked phase below zero
    clamp_step(ref_cyc);
    wait_cycle(ref_cyc + 3 * BEAT10);
    offset = cl_cross_cyc - ref_cyc;
    $display("[%0d] clamp: first step after the sample of cycle %0d, phase dropped at cycle %0d", cyc,
             ref_cyc, cl_cross_cyc);
    check(cl_cross_cyc > ref_cyc + CL_STEP_AT && ph_ok_l[CL_LANE], $sformatf(
          "clamp: a 0.1-cycle step takes the tracked phase below zero and keeps ph_ok (%0d cycles after the sample)",
          offset));
    clamp_return();
    check(ph_ok_l[CL_LANE] && clamp_near(CL_HIGH), $sformatf(
          "clamp: lane 1 back at phase %0.3f (ph 0x%08h)", CL_HIGH, ph_l[CL_LANE]));

    // Repeat the step with an item of cnt_fall = due - 17, sent in the first quarter
    clamp_step(ref_cyc);
    due  = ref_cyc + offset;
    base = due - 17;
    m    = base + 1;
    w    = it_wr[CL_LANE] % RING;
    it_drive[CL_LANE][w] = base + CL_PUSH_AT;
    it_m[CL_LANE][w]     = m;
    it_fs[CL_LANE][w]    = T0_FS + m * T_FS + longint'(CL_HIGH * real'(T_FS));
    it_phi[CL_LANE][w]   = CL_HIGH;
    it_rise[CL_LANE][w]  = cnt_of(m);
    it_fall[CL_LANE][w]  = cnt_of(base);
    it_tag[CL_LANE][w]   = tag_next[CL_LANE];
    cl_tag               = tag_next[CL_LANE];
    cl_out_cyc           = -1;
    tag_next[CL_LANE]    = (tag_next[CL_LANE] + 1) % 16;
    last_drive[CL_LANE]  = base + CL_PUSH_AT;
    it_wr[CL_LANE]       = it_wr[CL_LANE] + 1;
    wait_cycle(due + MERGE_LAT + 20);
    $display("[%0d] clamp: second step after the sample of cycle %0d, phase dropped at cycle %0d, item of cycle %0d out at %0d",
             cyc, ref_cyc, cl_cross_cyc, m, cl_out_cyc);
    check(cl_cross_cyc == due, $sformatf("clamp: the second step drops the phase in cycle %0d (seen %0d)",
          due, cl_cross_cyc));

    // The merge must clamp the phase of cycle m to 0
    expected = mto_model_pkg::merge_timestamp(tod_of(m), 32'd0);
    check(cl_out_cyc == m + MERGE_LAT && !cl_out_coarse && cl_out_ts == expected, $sformatf(
          "clamp: first-quarter item merged at TOD(m) with phase 0 (ts %0h, expected %0h, coarse %0b)",
          cl_out_ts, expected, cl_out_coarse));
    cl_watch = 1'b0;
    cl_tag   = -1;
    set_lane(CL_LANE, 0.0);
    lane_jitter[CL_LANE] = JITTER_FS;
  endtask

  // Lane 0 at -3000 ppm lies beyond the count range of the detector, since
  // (S - 2^14) x 2^26 is about -3.3e9 at N = 10. Every count value must then
  // be the saturated 0x8000_0000. Wait two windows first, because the window
  // cut by the change may keep the old side until the verdict after it.
  task automatic fdet_floor();
    fd_from[SAT_LANE] = longint'(1) << 62;
    set_lane(SAT_LANE, -3000.0e-6);
    wait_cycle(cyc + 2 * 16_384 + 200);
    sat_watch = 1'b1;
    wait_cycle(cyc + 3 * 16_384);
    sat_watch = 1'b0;
    check(sat_n >= 2 && sat_bad == 0, $sformatf(
          "lane 0 at -3000 ppm: %0d count values, %0d of them not 0x8000_0000", sat_n, sat_bad));
  endtask

  // Stop lane 2 so that stopped rises about 40 cycles after a window ends,
  // inside the 128 cycles that hold the verdict of that window, and keep it
  // stopped for 70,000 cycles, longer than the 14-bit counts of helper cycles
  // since the last edge and of the beat age can hold. The verdict of the cut
  // window must not give a count value, and the port must regain its phase
  // at d = 0 after the restart.
  localparam longint WIN10 = 16_384;
  localparam int IDLE_CYC = 70_000;

  task automatic long_idle();
    longint window_end;
    longint restart;
    longint limit;
    window_end = WIN_BASE + ((cyc - WIN_BASE) / WIN10 + 2) * WIN10;
    wait_cycle(window_end - 68 + 40);
    idle_expected        = 1'b1;
    lane_run[IDLE_LANE]  = 1'b0;
    set_lane(IDLE_LANE, 0.0);
    fd_from[IDLE_LANE]   = longint'(1) << 62;
    $display("[%0d] idle: lane 2 stopped, window ends at %0d", cyc, window_end);
    wait_cycle(window_end + 300);
    check(stopped_l[IDLE_LANE] && idle_fdet_cyc < window_end, $sformatf(
          "idle: no count value from the window cut by the stop (last value at %0d)",
          idle_fdet_cyc));
    wait_cycle(window_end - 28 + IDLE_CYC);
    check(stopped_l[IDLE_LANE] && !ph_ok_l[IDLE_LANE] && !in_range_l[IDLE_LANE],
          "idle: lane 2 still stopped, without phase or range");
    lane_run[IDLE_LANE] = 1'b1;
    restart = cyc;
    wait_cycle(cyc + 200);
    idle_expected = 1'b0;
    check(!stopped_l[IDLE_LANE], "idle: restarted RX clock clears stopped");
    limit = restart + 4 * WIN10;
    while (!ph_ok_l[IDLE_LANE] && cyc < limit) @(posedge clk);
    check(ph_ok_l[IDLE_LANE] && in_range_l[IDLE_LANE], $sformatf(
          "idle: lane 2 regains its phase %0d cycles after the restart", cyc - restart));
  endtask

  // A deglitch window of 1 on clean beats. The window must outlast the
  // glitch zone, so every N=10 lane runs without jitter, and each beat edge
  // is then a single transition. Lanes 1 and 2 at d = 0 must keep their
  // phase as accurate as with the usual window.
  task automatic short_window();
    real e;
    real worst;
    bit  kept;
    for (int l = 0; l < P10; l++) lane_jitter[l] = 0.0;
    dgl_win10 = 16'd1;
    $display("[%0d] window: DGL_WIN of the N=10 ports set to 1", cyc);
    wait_cycle(cyc + 8 * BEAT10);
    worst = 0.0;
    kept  = 1'b1;
    repeat (4 * BEAT10) begin
      foreach (lane_jitter[l]) begin
        if (l == CL_LANE || l == IDLE_LANE) begin
          e = fabs(wrap1(real'(ph_l[l]) / 4294967296.0 - true_phase(l, real'($time)))) *
              real'(T_FS) / 1000.0;
          if (e > worst) worst = e;
          kept = kept && ph_ok_l[l];
        end
      end
      @(posedge clk);
    end
    check(kept && worst < PH_MAX_PS, $sformatf(
          "window: lanes 1 and 2 keep ph_ok with DGL_WIN = 1, phase error max %0.2f ps", worst));
    dgl_win10 = 16'd64;
    wait_cycle(cyc + 4 * BEAT10);
    for (int l = 0; l < P10; l++) lane_jitter[l] = JITTER_FS;
  endtask

  // Sweep the N=16 lanes from -30 to +30 ppm. The points cover the alias
  // side behind the helper, the no-beat band around d = -2^-N, both edges
  // of the tracker range and the FLL start points of +-20 ppm.
  task automatic sweep();
    sweep_on = 1'b1;
    for (int l = 0; l < L16; l++) begin
      lane_run[l]    = 1'b0;
      lane_frames[l] = 1'b0;
    end
    for (int l = L16; l < LANES; l++) lane_frames[l] = 1'b0;
    for (int r = 0; r < ROUNDS; r++) begin
      sweep_base = WIN_BASE + (2 + 3 * r) * WIN16;
      wait_cycle(sweep_base + 200);
      for (int k = 0; k < P16; k++) begin
        int l;
        l = L16 + k;
        set_lane(l, SWEEP_PPM[r][k] * 1.0e-6);
        settle_from[l]  = sweep_base + WIN16 + 100;
        fd_from[l]      = sweep_base + WIN16 + 100;
        sw_first[l]     = -1;
        sw_span[l][0]   = 0;
        sw_span[l][1]   = 0;
        sw_range_n[l]   = 0;
        sw_range_bad[l] = 0;
        sw_sum2[l]      = 0.0;
        sw_max[l]       = 0.0;
        sw_cnt[l]       = 0;
        fd_max[l]       = 0.0;
        fd_n[l]         = 0;
        fd_count[l]     = 0;
        fd_bad[l]       = 0;
      end
      sweep_change    = cyc;
      sweep_meas_from = sweep_base + 2 * WIN16 + 20_000;
      $display("[%0d] sweep round %0d: d = %0.2f, %0.2f, %0.2f, %0.2f ppm", cyc, r,
               SWEEP_PPM[r][0], SWEEP_PPM[r][1], SWEEP_PPM[r][2], SWEEP_PPM[r][3]);
      for (longint c = sweep_base + WIN16; c < sweep_base + 3 * WIN16; c += WIN16 / 2) begin
        wait_cycle(c);
        $display("[%0d] progress: ph_ok %b in_range %b fdet values %0d %0d %0d %0d", cyc,
                 ph_ok_l[LANES-1:L16], in_range_l[LANES-1:L16], fd_n[L16], fd_n[L16+1],
                 fd_n[L16+2], fd_n[L16+3]);
      end
      wait_cycle(sweep_base + 3 * WIN16 + 190);
      for (int k = 0; k < P16; k++) begin
        int l;
        l = L16 + k;
        check(fd_bad[l] == 0 && sw_span[l][0] > 0 && sw_span[l][1] > 0, $sformatf(
              "N=16 sweep d=%0.2f ppm (%0.3f x 2^-N): %0d and %0d values in windows 2 and 3, %0d in verdict slots, error max %0.5f x 2^-N, first %0d cycles after the change",
              lane_d[l] * 1.0e6,
              lane_u(
                  l
              ),
              sw_span[l][0],
              sw_span[l][1],
              fd_count[l],
              fd_max[l],
              sw_first[l]
              ));
        check(sw_range_n[l] > 1000 && sw_range_bad[l] == 0, $sformatf(
              "N=16 sweep d=%0.2f ppm: in_range and ph_ok %0b in %0d of %0d samples of window 3",
              lane_d[l] * 1.0e6,
              expect_in_range(
                  l
              ),
              sw_range_n[l] - sw_range_bad[l],
              sw_range_n[l]
              ));
        if (expect_in_range(l)) begin
          real rms;
          rms = (sw_cnt[l] > 0) ? $sqrt(sw_sum2[l] / real'(sw_cnt[l])) : 0.0;
          check(sw_cnt[l] > 1000 && rms < PH_RMS_PS && sw_max[l] < PH_MAX_PS, $sformatf(
                "N=16 sweep d=%0.2f ppm: phase error rms %0.2f ps, max %0.2f ps over %0d samples of window 3",
                lane_d[l] * 1.0e6,
                rms,
                sw_max[l],
                sw_cnt[l]
                ));
        end
      end
    end
    sweep_on = 1'b0;
  endtask

  // Test sequence
  initial begin
    int lost;
    passed        = 0;
    failed        = 0;
    gray_errors   = 0;
    stop_seen_cyc = -1;
    for (int l = 0; l < LANES; l++) begin
      lane_sum2[l] = 0.0;
      lane_max[l]  = 0.0;
      lane_cnt[l]  = 0;
    end
    false_stop = 0;
    dgl_win10  = 16'd64;
    dgl_win14  = 16'd1024;
    dgl_win16  = 16'd3000;
    for (int l = 0; l < LANES; l++) begin
      lane_n[l]      = (l < P10) ? 10 : (l < L16) ? 14 : 16;
      lane_run[l]    = 1'b1;
      lane_frames[l] = 1'b0;
      it_wr[l]       = 0;
      it_drv[l]      = 0;
      it_chk[l]      = 0;
      next_sof[l]    = 0;
      last_drive[l]  = 0;
      tag_next[l]    = 0;
      fd_max[l]      = 0.0;
      fd_n[l]        = 0;
      fd_count[l]    = 0;
      fd_bad[l]      = 0;
      ok_lost[l]     = 0;
      settle_from[l] = (l < P10) ? SETTLE10 : (l < L16) ? SETTLE14 : SETTLE16;
    end
    // Judge the detector at N=14 from an earlier point than the phase,
    // because ports near the lower range edge take longer to a valid phase.
    // Ports behind the helper get one value per window, so watch them from
    // before the first verdict.
    for (int l = 0; l < LANES; l++) fd_from[l] = settle_from[l];
    for (int l = P10; l < L16; l++) fd_from[l] = FD_SETTLE14;
    fd_from[10] = 200_000;
    fd_from[15] = WIN_BASE + WIN16 - 1000;
    for (int k = 0; k < 4; k++) begin
      ts_sum2[k] = 0.0;
      ts_max[k] = 0.0;
      ts_n[k] = 0;
      ts_in50[k] = 0;
      ts_coarse[k] = 0;
      ts_bad[k] = 0;
    end
    for (int k = 0; k < 6; k++) begin
      ph_sum2[k] = 0.0;
      ph_max[k] = 0.0;
      ph_n[k] = 0;
    end

    // Held phases at N=10, a mix at N=14
    set_lane(0, 0.0);
    set_lane(1, 0.0);
    set_lane(2, 0.0);
    set_lane(3, 0.0);
    set_lane(4, -25.0e-6);
    set_lane(5, 0.0);
    set_lane(6, 40.0e-6);
    set_lane(7, -40.0e-6);
    set_lane(8, 70.0e-6);
    set_lane(9, -50.0e-6);
    set_lane(10, -100.0e-6);
    set_lane(11, 10.0e-6);
    set_lane(12, -6.0e-6);
    set_lane(13, 8.0e-6);
    set_lane(14, 20.0e-6);
    set_lane(15, -20.0e-6);
    begin
      real start_phase[LANES] = '{
          0.0,
          0.25,
          0.5,
          0.75,
          0.3,
          0.0,
          0.6,
          0.1,
          0.2,
          0.4,
          0.8,
          0.75,
          0.2,
          0.9,
          0.5,
          0.5
      };
      for (int l = 0; l < LANES; l++) begin
        nom_next[l] = real'(T0_FS) + (2.0 + start_phase[l]) * real'(T_FS);
        nom_last[l] = nom_next[l] - lane_period[l];
        nom_prev[l] = nom_last[l] - lane_period[l];
      end
    end
    $display(
        "[0] tb_ddmtd: N=10 on 4 ports (held phases 0, 0.25, 0.5, 0.75), N=14 on 8 ports, N=16 on 4 ports");

    wait_cycle(SETTLE10 - 5000);
    for (int l = 0; l < P10; l++) lane_frames[l] = 1'b1;

    // Phase A at N=10: held phases
    for (longint c = SETTLE10; c < A_END; c += 50_000) begin
      wait_cycle(c);
      $display("[%0d] progress: ph_ok %b in_range %b stopped %b", cyc, ph_ok_l, in_range_l,
               stopped_l);
    end
    wait_cycle(A_END - 100);
    for (int l = 0; l < P10; l++) report_range(l, "N=10 held");
    for (int l = 0; l < P10; l++) report_fdet(l, "N=10 held");
    wait_cycle(A_END + 50);
    report_ph(0, "N=10 held phases");
    report_ts(0, "N=10 held phases 0, 0.25, 0.5, 0.75");

    // Phase B at N=10: phases swept by the frequency offset
    set_lane(0, 150.0e-6);
    set_lane(1, -300.0e-6);
    set_lane(2, 900.0e-6);
    set_lane(3, -650.0e-6);
    for (int l = 0; l < P10; l++) settle_from[l] = A_END + 20_000;
    for (int l = 0; l < P10; l++) fd_from[l] = settle_from[l];
    for (longint c = A_END + 20_000; c < B_END; c += 50_000) begin
      wait_cycle(c);
      $display("[%0d] progress: ph_ok %b in_range %b stopped %b", cyc, ph_ok_l, in_range_l,
               stopped_l);
    end
    wait_cycle(B_END - 100);
    for (int l = 0; l < P10; l++) report_range(l, "N=10 swept");
    for (int l = 0; l < P10; l++) report_fdet(l, "N=10 swept");
    for (int l = 0; l < P10; l++) lane_frames[l] = 1'b0;
    wait_cycle(B_END + 50);
    report_ph(1, "N=10 swept phases (d = +150, -300, +900, -650 ppm)");
    report_ts(1, "N=10 swept phases");

    // Phase C at N=10: detector across and outside the range
    set_lane(0, 1100.0e-6);
    set_lane(1, -850.0e-6);
    set_lane(2, -1500.0e-6);
    set_lane(3, 500.0e-6);
    for (int l = 0; l < P10; l++) settle_from[l] = B_END + 40_000;
    for (int l = 0; l < P10; l++) fd_from[l] = settle_from[l];
    wait_cycle(C_END - 100);
    for (int l = 0; l < P10; l++) report_range(l, "N=10 range");
    for (int l = 0; l < P10; l++) report_fdet(l, "N=10 range");

    // N=14 results, settled since SETTLE14
    for (int l = P10; l < L16; l++) report_range(l, "N=14");
    for (int l = P10; l < L16; l++) report_fdet(l, "N=14");

    // Stopped RX clock
    set_lane(3, 0.0);
    wait_cycle(STOP_CYC);
    lane_run[3]  = 1'b0;
    stop_edge_fs = last_edge_fs[3];
    wait_cycle(STOP_CYC + 200);
    begin
      real lag;
      lag = real'(T0_FS + stop_seen_cyc * T_FS - stop_edge_fs) / real'(T_FS);
      check(stop_seen_cyc > 0 && lag >= 64.0 && lag <= 69.0, $sformatf(
            "stopped RX clock flagged %0.1f core cycles after its last edge", lag));
      check(stopped_l[3] && !ph_ok_l[3] && !in_range_l[3],
            "stopped port has no phase and is not in range");
    end
    lane_run[3] = 1'b1;
    wait_cycle(RUN_CYC);
    check(!stopped_l[3], "restarted RX clock clears stopped");

    // End the short subset here, before the N=14 and N=16 results
    if ($test$plusargs("short")) begin
      long_stop();
      helper_reset();
      fork
        fall_clamp();
        fdet_floor();
        long_idle();
      join
      short_window();
      check(carries > 20, $sformatf("merged timestamps carried into the seconds %0d times", carries
            ));
      check(false_stop == 0, $sformatf("no running port flagged as stopped (%0d cycles)", false_stop
            ));
      check(gray_errors == 0, $sformatf(
            "gray_rise and gray_fall follow the core cycle (%0d mismatches)", gray_errors));
      check(ts_bad[0] == 0, $sformatf(
            "every merged timestamp has its tag, generation and cycle (%0d bad)", ts_bad[0]));
      $display("tb_ddmtd: short subset, simulated %0.3f ms", real'($time) / 1.0e12);
      $display("tb_ddmtd: %0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_ddmtd: failures");
      $finish;
    end

    // Helper reset alone
    wait_cycle(HRST_CYC);
    @(posedge hclk10) hrst10 <= 1'b1;
    wait_cycle(HRST_CYC + 3000);
    check(ph_ok_l[P10-1:0] == '0, "helper reset clears the phase of every port");
    @(posedge hclk10) hrst10 <= 1'b0;
    wait_cycle(END14 - 100);
    check(ph_ok_l[3] && in_range_l[3], "restarted port regains its phase");
    long_stop();
    fork
      fall_clamp();
      fdet_floor();
      long_idle();
    join
    short_window();

    // N=14 tracking and timestamps
    lost = 0;
    for (int l = P10; l < L16; l++) if (expect_in_range(l)) lost += ok_lost[l];
    $display("[%0d] N=14 in-range ports: %0d samples without ph_ok after settling", cyc, lost);
    check(ok_lost[4] == 0 && ph_n[3] > 1000, "N=14 port at d = -25 ppm keeps a valid phase");
    check(lost == 0, "N=14 in-range ports keep a valid phase");
    report_ph(2, "N=14 ports (d = 0, +40, -40, +10 ppm)");
    report_ph(3, "N=14 port at d = -25 ppm");
    for (int l = P10; l < L16; l++) lane_frames[l] = 1'b0;
    wait_cycle(END14);
    report_ts(2, "N=14 ports");

    // N=16 results
    for (longint c = END14; c < SETTLE16; c += 100_000) begin
      wait_cycle(c);
      $display("[%0d] progress: ph_ok %b in_range %b stopped %b", cyc, ph_ok_l, in_range_l,
               stopped_l);
    end
    wait_cycle(MAX_CYC - 100);
    for (int l = L16; l < LANES; l++) report_range(l, "N=16");
    for (int l = L16; l < LANES; l++) report_fdet(l, "N=16");
    lost = 0;
    for (int l = L16; l < LANES; l++) if (expect_in_range(l)) lost += ok_lost[l];
    check(lost == 0, $sformatf("N=16 in-range ports keep a valid phase (%0d samples without)", lost
          ));
    report_ph(4, "N=16 ports (d = -6, +8 ppm)");
    for (int l = L16; l < LANES; l++) lane_frames[l] = 1'b0;
    wait_cycle(MAX_CYC);
    report_ts(3, "N=16 ports");

    // Detector sweep and tracker capture range at N=16
    sweep();
    report_ph(5, "N=16 sweep ports in range (d = -11, -8, -3, 0, +5, +10, +15 ppm)");
    check(carries > 20, $sformatf("merged timestamps carried into the seconds %0d times", carries));
    check(false_stop == 0, $sformatf("no running port flagged as stopped (%0d cycles)", false_stop
          ));
    check(gray_errors == 0, $sformatf(
          "gray_rise and gray_fall follow the core cycle (%0d mismatches)", gray_errors));
    check(ts_bad[0] == 0, $sformatf(
          "every merged timestamp has its tag, generation and cycle (%0d bad)", ts_bad[0]));

    for (int l = 0; l < LANES; l++) begin
      if (lane_cnt[l] > 0) begin
        $display("lane %0d (N=%0d): phase error rms %0.2f ps, max %0.2f ps while in range", l,
                 lane_n[l], $sqrt(lane_sum2[l] / real'(lane_cnt[l])), lane_max[l]);
      end
    end
    $display("tb_ddmtd: simulated %0.3f ms", real'($time) / 1.0e12);
    $display("tb_ddmtd: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ddmtd: failures");
    $finish;
  end

  // Frames on N=14 and N=16 ports once settled
  initial begin
    wait_cycle(SETTLE14 - 5000);
    for (int l = P10; l < L16; l++) lane_frames[l] = expect_in_range(l);
    wait_cycle(SETTLE16 - 5000);
    for (int l = L16; l < LANES; l++) lane_frames[l] = expect_in_range(l);
  end

endmodule
