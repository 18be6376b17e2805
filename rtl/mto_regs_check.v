// Marettimo-PTP commit range checks

`include "mto_regmap.vh"

module mto_regs_check #(
    parameter NUM_PORTS = 4
) (
    input  wire                                      clk,
    input  wire                                      rst,
    // Only the ranged fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           32*`MTO_RM_SH_WORDS-1:0] shadow,
    input  wire [32*`MTO_RM_PSH_WORDS*NUM_PORTS-1:0] port_shadow,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                      bad,
    output wire [                               7:0] code
);

  localparam P = NUM_PORTS;
  localparam PSH_W = 32 * `MTO_RM_PSH_WORDS;

  // Refusal codes are word offsets
  localparam [11:0] ADDR_RX_LAT = `MTO_RM_RX_LAT;
  localparam [11:0] ADDR_TX_LAT = `MTO_RM_TX_LAT;
  localparam [11:0] PSH_STEP = `MTO_RM_RX_LAT_PSTRIDE;
  localparam [11:0] ADDR_REF_PORT = `MTO_RM_REF_PORT;
  localparam [11:0] ADDR_FLL_GAIN = `MTO_RM_FLL_GAIN;
  localparam [11:0] ADDR_FREQ_KP = `MTO_RM_FREQ_KP;
  localparam [11:0] ADDR_FREQ_KI = `MTO_RM_FREQ_KI;
  localparam [11:0] ADDR_TIME_KP = `MTO_RM_TIME_KP;
  localparam [11:0] ADDR_TIME_KI = `MTO_RM_TIME_KI;
  localparam [11:0] ADDR_ALIGN_GAIN = `MTO_RM_ALIGN_GAIN;
  localparam [11:0] ADDR_FFW_DMAX = `MTO_RM_FFW_DMAX;
  localparam [11:0] ADDR_SLEW_MAX = `MTO_RM_SLEW_MAX;
  localparam [11:0] ADDR_ALIGN_MAX = `MTO_RM_ALIGN_MAX;
  localparam [11:0] ADDR_LOCK_CNT = `MTO_RM_LOCK_CNT;
  localparam [11:0] ADDR_RESEED_CNT = `MTO_RM_RESEED_CNT;
  localparam [11:0] ADDR_DLY_FILT = `MTO_RM_DLY_FILT;
  localparam [11:0] ADDR_DGL_WIN = `MTO_RM_DGL_WIN;
  localparam [11:0] ADDR_STEP_NS = `MTO_RM_STEP_NS;
  localparam [11:0] ADDR_PPS_WIDTH = `MTO_RM_PPS_WIDTH;
  localparam [11:0] ADDR_PER_START_NS = `MTO_RM_PER_START_NS;
  localparam [11:0] ADDR_PER_PERIOD = `MTO_RM_PER_PERIOD;
  localparam [11:0] ADDR_PER_WIDTH = `MTO_RM_PER_WIDTH;
  localparam [11:0] ADDR_CAND_CTRL = `MTO_RM_CAND_CTRL;

  integer i;
  genvar g;

  reg          bad_reg;
  reg          bad_next;
  reg  [  7:0] code_reg;
  reg  [  7:0] code_next;

  // Check every field against its range
  wire [P-1:0] rx_lat_bad;
  wire [P-1:0] tx_lat_bad;
  wire         ref_port_bad;
  wire         fll_gain_bad;
  wire         freq_kp_bad;
  wire         freq_ki_bad;
  wire         time_kp_bad;
  wire         time_ki_bad;
  wire         align_gain_bad;
  wire         ffw_dmax_bad;
  wire         slew_max_bad;
  wire         align_max_bad;
  wire         lock_cnt_bad;
  wire         reseed_cnt_bad;
  wire         dly_filt_bad;
  wire         dgl_win_bad;
  wire         step_ns_bad;
  wire         pps_width_bad;
  wire         per_start_ns_bad;
  wire         per_period_bad;
  wire         per_width_bad;
  wire         cand_port_bad;

  assign ref_port_bad     = `MTO_RM_REF_PORT_PORT_BAD(shadow[`MTO_RM_SH_REF_PORT_PORT]);
  assign fll_gain_bad     = `MTO_RM_FLL_GAIN_SHIFT_BAD(shadow[`MTO_RM_SH_FLL_GAIN_SHIFT]);
  assign freq_kp_bad      = `MTO_RM_FREQ_KP_SHIFT_BAD(shadow[`MTO_RM_SH_FREQ_KP_SHIFT]);
  assign freq_ki_bad      = `MTO_RM_FREQ_KI_SHIFT_BAD(shadow[`MTO_RM_SH_FREQ_KI_SHIFT]);
  assign time_kp_bad      = `MTO_RM_TIME_KP_SHIFT_BAD(shadow[`MTO_RM_SH_TIME_KP_SHIFT]);
  assign time_ki_bad      = `MTO_RM_TIME_KI_SHIFT_BAD(shadow[`MTO_RM_SH_TIME_KI_SHIFT]);
  assign align_gain_bad   = `MTO_RM_ALIGN_GAIN_SHIFT_BAD(shadow[`MTO_RM_SH_ALIGN_GAIN_SHIFT]);
  assign ffw_dmax_bad     = `MTO_RM_FFW_DMAX_DMAX_BAD(shadow[`MTO_RM_SH_FFW_DMAX_DMAX]);
  assign slew_max_bad     = `MTO_RM_SLEW_MAX_MAX_BAD(shadow[`MTO_RM_SH_SLEW_MAX_MAX]);
  assign align_max_bad    = `MTO_RM_ALIGN_MAX_MAX_BAD(shadow[`MTO_RM_SH_ALIGN_MAX_MAX]);
  assign lock_cnt_bad     = `MTO_RM_LOCK_CNT_CNT_BAD(shadow[`MTO_RM_SH_LOCK_CNT_CNT]);
  assign reseed_cnt_bad   = `MTO_RM_RESEED_CNT_CNT_BAD(shadow[`MTO_RM_SH_RESEED_CNT_CNT]);
  assign dly_filt_bad     = `MTO_RM_DLY_FILT_SHIFT_BAD(shadow[`MTO_RM_SH_DLY_FILT_SHIFT]);
  assign dgl_win_bad      = `MTO_RM_DGL_WIN_WIN_BAD(shadow[`MTO_RM_SH_DGL_WIN_WIN]);
  assign step_ns_bad      = `MTO_RM_STEP_NS_NS_BAD(shadow[`MTO_RM_SH_STEP_NS_NS]);
  assign pps_width_bad    = `MTO_RM_PPS_WIDTH_CYCLES_BAD(shadow[`MTO_RM_SH_PPS_WIDTH_CYCLES]);
  assign per_start_ns_bad = `MTO_RM_PER_START_NS_NS_BAD(shadow[`MTO_RM_SH_PER_START_NS_NS]);
  assign per_period_bad   = `MTO_RM_PER_PERIOD_NS_BAD(shadow[`MTO_RM_SH_PER_PERIOD_NS]);
  assign per_width_bad    = `MTO_RM_PER_WIDTH_CYCLES_BAD(shadow[`MTO_RM_SH_PER_WIDTH_CYCLES]);
  assign cand_port_bad    = `MTO_RM_CAND_CTRL_PORT_BAD(shadow[`MTO_RM_SH_CAND_CTRL_PORT]);

  // Report the lowest failing word offset, so test from the top down
  always @* begin
    code_next = 8'd0;
    for (i = P - 1; i >= 0; i = i - 1) begin
      if (tx_lat_bad[i]) begin
        code_next = ADDR_TX_LAT[9:2] + PSH_STEP[9:2] * i[7:0];
      end
      if (rx_lat_bad[i]) begin
        code_next = ADDR_RX_LAT[9:2] + PSH_STEP[9:2] * i[7:0];
      end
    end
    if (cand_port_bad) begin
      code_next = ADDR_CAND_CTRL[9:2];
    end
    if (per_width_bad) begin
      code_next = ADDR_PER_WIDTH[9:2];
    end
    if (per_period_bad) begin
      code_next = ADDR_PER_PERIOD[9:2];
    end
    if (per_start_ns_bad) begin
      code_next = ADDR_PER_START_NS[9:2];
    end
    if (pps_width_bad) begin
      code_next = ADDR_PPS_WIDTH[9:2];
    end
    if (step_ns_bad) begin
      code_next = ADDR_STEP_NS[9:2];
    end
    if (dgl_win_bad) begin
      code_next = ADDR_DGL_WIN[9:2];
    end
    if (dly_filt_bad) begin
      code_next = ADDR_DLY_FILT[9:2];
    end
    if (reseed_cnt_bad) begin
      code_next = ADDR_RESEED_CNT[9:2];
    end
    if (lock_cnt_bad) begin
      code_next = ADDR_LOCK_CNT[9:2];
    end
    if (align_max_bad) begin
      code_next = ADDR_ALIGN_MAX[9:2];
    end
    if (slew_max_bad) begin
      code_next = ADDR_SLEW_MAX[9:2];
    end
    if (ffw_dmax_bad) begin
      code_next = ADDR_FFW_DMAX[9:2];
    end
    if (align_gain_bad) begin
      code_next = ADDR_ALIGN_GAIN[9:2];
    end
    if (time_ki_bad) begin
      code_next = ADDR_TIME_KI[9:2];
    end
    if (time_kp_bad) begin
      code_next = ADDR_TIME_KP[9:2];
    end
    if (freq_ki_bad) begin
      code_next = ADDR_FREQ_KI[9:2];
    end
    if (freq_kp_bad) begin
      code_next = ADDR_FREQ_KP[9:2];
    end
    if (fll_gain_bad) begin
      code_next = ADDR_FLL_GAIN[9:2];
    end
    if (ref_port_bad) begin
      code_next = ADDR_REF_PORT[9:2];
    end

    bad_next = (|rx_lat_bad) || (|tx_lat_bad) || ref_port_bad || fll_gain_bad ||
        freq_kp_bad || freq_ki_bad || time_kp_bad || time_ki_bad || align_gain_bad ||
        ffw_dmax_bad || slew_max_bad || align_max_bad || lock_cnt_bad || reseed_cnt_bad ||
        dly_filt_bad || dgl_win_bad || step_ns_bad || pps_width_bad || per_start_ns_bad ||
        per_period_bad || per_width_bad || cand_port_bad;
  end

  generate
    for (g = 0; g < P; g = g + 1) begin : g_port
      wire [31:0] rx_lat;
      wire [31:0] tx_lat;

      assign rx_lat = port_shadow[PSH_W*g+(`MTO_RM_RX_LAT-`MTO_RM_PSH_BASE)*8+:32];
      assign tx_lat = port_shadow[PSH_W*g+(`MTO_RM_TX_LAT-`MTO_RM_PSH_BASE)*8+:32];

      assign rx_lat_bad[g] = `MTO_RM_RX_LAT_LAT_BAD(rx_lat[`MTO_RM_RX_LAT_LAT]);
      assign tx_lat_bad[g] = `MTO_RM_TX_LAT_LAT_BAD(tx_lat[`MTO_RM_TX_LAT_LAT]);
    end
  endgenerate

  // Register the result. A shadow write and the next commit request are
  // always two cycles apart on APB, so the result is never stale.
  always @(posedge clk) begin
    if (rst) begin
      bad_reg  <= 1'b0;
      code_reg <= 8'd0;
    end else begin
      bad_reg  <= bad_next;
      code_reg <= code_next;
    end
  end

  assign bad  = bad_reg;
  assign code = code_reg;

endmodule
