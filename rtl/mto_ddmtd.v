// DDMTD phase detection and coarse-fine merge

`include "mto_defs.vh"

module mto_ddmtd #(
    parameter NUM_PORTS   = 4,
    parameter DDMTD_LOG2N = 14
) (
    input wire                 clk,
    input wire                 rst,
    input wire                 hclk,
    input wire                 hrst,
    input wire [NUM_PORTS-1:0] rx_clk,
    input wire [NUM_PORTS-1:0] rx_rst,

    output wire [`MTO_CCNT_W*NUM_PORTS-1:0] rx_gray_rise,
    output wire [`MTO_CCNT_W*NUM_PORTS-1:0] rx_gray_fall,

    input  wire [             NUM_PORTS-1:0] s_sfd_valid,
    input  wire [ `MTO_CCNT_W*NUM_PORTS-1:0] s_sfd_cnt_rise,
    input  wire [ `MTO_CCNT_W*NUM_PORTS-1:0] s_sfd_cnt_fall,
    input  wire [  `MTO_TAG_W*NUM_PORTS-1:0] s_sfd_tag,
    output wire [             NUM_PORTS-1:0] m_mts_valid,
    output wire [   `MTO_TS_W*NUM_PORTS-1:0] m_mts_ts,
    output wire [  `MTO_GEN_W*NUM_PORTS-1:0] m_mts_gen,
    output wire [`MTO_PSTEP_W*NUM_PORTS-1:0] m_mts_pstep,
    output wire [             NUM_PORTS-1:0] m_mts_coarse,
    output wire [  `MTO_TAG_W*NUM_PORTS-1:0] m_mts_tag,

    input wire [   `MTO_TS_W-1:0] hist_tod,
    input wire [  `MTO_GEN_W-1:0] hist_gen,
    input wire [`MTO_PSTEP_W-1:0] hist_pstep,
    input wire [            15:0] cfg_dgl_win,

    output wire [  `MTO_PH_W*NUM_PORTS-1:0] ph,
    output wire [            NUM_PORTS-1:0] ph_ok,
    output wire [            NUM_PORTS-1:0] ph_sample,
    output wire [`MTO_FDET_W*NUM_PORTS-1:0] m_fdet,
    output wire [            NUM_PORTS-1:0] m_fdet_valid,
    output wire [            NUM_PORTS-1:0] in_range,
    output wire [            NUM_PORTS-1:0] stopped
);

  localparam P = NUM_PORTS;
  localparam N = DDMTD_LOG2N;
  localparam CW = `MTO_CCNT_W;
  localparam WIDE_W = N + 6;
  localparam PER_W = N + 6;
  localparam AGE_W = 16;
  localparam PH_W = `MTO_PH_W;
  localparam FDET_W = `MTO_FDET_W;
  localparam WORD_W = 1 + PER_W + AGE_W + PH_W;
  localparam WIN_W = N + 4;
  localparam [N-1:0] MOD_LAST = {{(N - 1) {1'b1}}, 1'b0};
  localparam [15:0] WIN_RESET = 16'd16;
  // Mean delay of mto_sync_word from the taking helper edge to m_valid, in
  // 2^-4 core cycles
  localparam XING_Q = 40;

  // Count core cycles, with Gray copies
  reg  [CW-1:0] cnt_reg;
  reg  [CW-1:0] gray_rise_reg;
  reg  [CW-1:0] gray_fall_reg;
  wire [CW-1:0] gray_rise;
  wire [CW-1:0] gray_fall;
  wire [CW-1:0] cnt_next = cnt_reg + 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      cnt_reg       <= {CW{1'b0}};
      gray_rise_reg <= {CW{1'b0}};
    end else begin
      cnt_reg       <= cnt_next;
      gray_rise_reg <= cnt_next ^ (cnt_next >> 1);
    end
  end

  // Copy the count on the falling edge. This is a deliberate half-cycle path
  // from cnt_reg, constrained as such in the SDC.
  always @(negedge clk) begin
    if (rst) begin
      gray_fall_reg <= {CW{1'b0}};
    end else begin
      gray_fall_reg <= cnt_reg ^ (cnt_reg >> 1);
    end
  end

  assign gray_rise = gray_rise_reg;
  assign gray_fall = gray_fall_reg;

  // Time the RX count window
  reg [WIN_W-1:0] window_reg;
  reg             window_end_reg;

  always @(posedge clk) begin
    if (rst) begin
      window_reg     <= {WIN_W{1'b0}};
      window_end_reg <= 1'b0;
    end else begin
      window_reg     <= window_reg + 1'b1;
      window_end_reg <= &window_reg;
    end
  end

  // Resend the deglitch window continuously so that a helper reset alone
  // picks it up again
  /* verilator lint_off UNUSEDSIGNAL */
  wire            win_ready;
  wire [WIDE_W:0] clk_edge_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire            win_valid;
  wire [    15:0] win_data;
  reg  [    15:0] win_reg;

  mto_sync_word #(
      .WIDTH(16)
  ) u_win_sync (
      .s_clk  (clk),
      .s_rst  (rst),
      .s_valid(1'b1),
      .s_ready(win_ready),
      .s_data (cfg_dgl_win),
      .m_clk  (hclk),
      .m_rst  (hrst),
      .m_valid(win_valid),
      .m_data (win_data)
  );

  always @(posedge hclk) begin
    if (hrst) begin
      win_reg <= WIN_RESET;
    end else if (win_valid) begin
      win_reg <= win_data;
    end
  end

  // Count helper cycles, modulo 2^N - 1 and binary
  reg [     N-1:0] count_reg;
  reg [WIDE_W-1:0] count_wide_reg;

  always @(posedge hclk) begin
    if (hrst) begin
      count_reg      <= {N{1'b0}};
      count_wide_reg <= {WIDE_W{1'b0}};
    end else begin
      count_reg      <= (count_reg == MOD_LAST) ? {N{1'b0}} : count_reg + 1'b1;
      count_wide_reg <= count_wide_reg + 1'b1;
    end
  end

  // Sample the RX clocks and the core clock
  wire [P:0] sample;
  wire [P:0] level;

  mto_ddmtd_sampler #(
      .WIDTH(P + 1)
  ) u_sampler (
      .hclk    (hclk),
      .clock_in({clk, rx_clk}),
      .sample  (sample)
  );

  genvar p;
  genvar i;
  generate
    for (p = 0; p <= P; p = p + 1) begin : g_level
      mto_sync_bit u_sync (
          .clk(hclk),
          .rst(hrst),
          .d  (sample[p]),
          .q  (level[p])
      );
    end
  endgenerate

  // Detect core clock beat
  wire       clk_edge_valid;
  wire [N:0] clk_edge_tag;
  reg        clk_tag_ok_reg;
  reg  [N:0] clk_tag_reg;

  mto_ddmtd_deglitch #(
      .LOG2N (N),
      .WIDE_W(WIDE_W)
  ) u_clk_deglitch (
      .hclk        (hclk),
      .hrst        (hrst),
      .level       (level[P]),
      .win         (win_reg),
      .count       (count_reg),
      .count_wide  (count_wide_reg),
      .m_edge_valid(clk_edge_valid),
      .m_edge_tag  (clk_edge_tag),
      .m_edge_wide (clk_edge_wide)
  );

  always @(posedge hclk) begin
    if (hrst) begin
      clk_tag_ok_reg <= 1'b0;
    end else if (clk_edge_valid) begin
      clk_tag_ok_reg <= 1'b1;
    end
    if (clk_edge_valid) begin
      clk_tag_reg <= clk_edge_tag;
    end
  end

  // Track each port
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port
      wire                       edge_valid;
      wire [                N:0] edge_tag;
      wire [           WIDE_W:0] edge_wide;
      wire                       word_valid;
      wire                       word_ready;
      wire [         WORD_W-1:0] word_data;
      wire                       smp_valid;
      wire [         WORD_W-1:0] smp_data;
      wire [                2:0] rx_inc;
      wire [  `MTO_TRK_PH_W-1:0] phase;
      wire [`MTO_TRK_RATE_W-1:0] rate;

      // Synchronize the Gray copies into the RX clock. They stay in this
      // unit, so the bounds on the copies lie within one layout.
      for (i = 0; i < CW; i = i + 1) begin : g_cnt_sync
        mto_sync_bit u_rise_sync (
            .clk(rx_clk[p]),
            .rst(rx_rst[p]),
            .d  (gray_rise[i]),
            .q  (rx_gray_rise[CW*p+i])
        );

        mto_sync_bit u_fall_sync (
            .clk(rx_clk[p]),
            .rst(rx_rst[p]),
            .d  (gray_fall[i]),
            .q  (rx_gray_fall[CW*p+i])
        );
      end

      mto_ddmtd_deglitch #(
          .LOG2N (N),
          .WIDE_W(WIDE_W)
      ) u_deglitch (
          .hclk        (hclk),
          .hrst        (hrst),
          .level       (level[p]),
          .win         (win_reg),
          .count       (count_reg),
          .count_wide  (count_wide_reg),
          .m_edge_valid(edge_valid),
          .m_edge_tag  (edge_tag),
          .m_edge_wide (edge_wide)
      );

      mto_ddmtd_phase #(
          .LOG2N (N),
          .WIDE_W(WIDE_W),
          .PER_W (PER_W),
          .AGE_W (AGE_W)
      ) u_phase (
          .hclk        (hclk),
          .hrst        (hrst),
          .s_edge_valid(edge_valid),
          .s_edge_tag  (edge_tag),
          .s_edge_wide (edge_wide),
          .clk_tag_ok  (clk_tag_ok_reg),
          .clk_tag     (clk_tag_reg),
          .count_wide  (count_wide_reg),
          .m_valid     (word_valid),
          .m_ready     (word_ready),
          .m_data      (word_data)
      );

      mto_sync_word #(
          .WIDTH(WORD_W)
      ) u_word_sync (
          .s_clk  (hclk),
          .s_rst  (hrst),
          .s_valid(word_valid),
          .s_ready(word_ready),
          .s_data (word_data),
          .m_clk  (clk),
          .m_rst  (rst),
          .m_valid(smp_valid),
          .m_data (smp_data)
      );

      mto_ddmtd_rxcnt u_rxcnt (
          .rx_clk (rx_clk[p]),
          .clk    (clk),
          .rst    (rst),
          .rx_inc (rx_inc),
          .stopped(stopped[p])
      );

      mto_ddmtd_fdet #(
          .LOG2N(N),
          .PER_W(PER_W)
      ) u_fdet (
          .clk         (clk),
          .rst         (rst),
          .s_valid     (smp_valid),
          .s_period    (smp_data[AGE_W+PH_W+:PER_W]),
          .s_period_ok (smp_data[WORD_W-1]),
          .rx_inc      (rx_inc),
          .stopped     (stopped[p]),
          .window_end  (window_end_reg),
          .m_fdet      (m_fdet[FDET_W*p+:FDET_W]),
          .m_fdet_valid(m_fdet_valid[p]),
          .in_range    (in_range[p])
      );

      mto_ddmtd_tracker #(
          .LOG2N (N),
          .PER_W (PER_W),
          .AGE_W (AGE_W),
          .XING_Q(XING_Q)
      ) u_tracker (
          .clk         (clk),
          .rst         (rst),
          .s_valid     (smp_valid),
          .s_phase     (smp_data[PH_W-1:0]),
          .s_age       (smp_data[PH_W+:AGE_W]),
          .s_period    (smp_data[AGE_W+PH_W+:PER_W]),
          .s_period_ok (smp_data[WORD_W-1]),
          .s_fdet      (m_fdet[FDET_W*p+:FDET_W]),
          .s_fdet_valid(m_fdet_valid[p]),
          .in_range    (in_range[p]),
          .stopped     (stopped[p]),
          .phase       (phase),
          .rate        (rate),
          .phase_ok    (ph_ok[p]),
          .phase_sample(ph_sample[p])
      );

      assign ph[`MTO_PH_W*p+:`MTO_PH_W] = phase[`MTO_TRK_PH_W-1-:`MTO_PH_W];

      mto_ddmtd_merge u_merge (
          .clk           (clk),
          .rst           (rst),
          .count         (cnt_reg),
          .s_sfd_valid   (s_sfd_valid[p]),
          .s_sfd_cnt_rise(s_sfd_cnt_rise[CW*p+:CW]),
          .s_sfd_cnt_fall(s_sfd_cnt_fall[CW*p+:CW]),
          .s_sfd_tag     (s_sfd_tag[`MTO_TAG_W*p+:`MTO_TAG_W]),
          .phase         (phase),
          .rate          (rate),
          .phase_ok      (ph_ok[p]),
          .hist_tod      (hist_tod),
          .hist_gen      (hist_gen),
          .hist_pstep    (hist_pstep),
          .m_mts_valid   (m_mts_valid[p]),
          .m_mts_ts      (m_mts_ts[`MTO_TS_W*p+:`MTO_TS_W]),
          .m_mts_gen     (m_mts_gen[`MTO_GEN_W*p+:`MTO_GEN_W]),
          .m_mts_pstep   (m_mts_pstep[`MTO_PSTEP_W*p+:`MTO_PSTEP_W]),
          .m_mts_coarse  (m_mts_coarse[p]),
          .m_mts_tag     (m_mts_tag[`MTO_TAG_W*p+:`MTO_TAG_W])
      );
    end
  endgenerate

endmodule
