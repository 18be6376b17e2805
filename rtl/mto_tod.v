// Time of day

`include "mto_defs.vh"

module mto_tod #(
    parameter DDMTD_LOG2N = 14
) (
    input wire clk,
    input wire rst,

    input wire [          31:0] cfg_slew_max,
    input wire [`MTO_GEN_W-1:0] cfg_gen,
    input wire [          23:0] cfg_pps_width,
    input wire                  cfg_per_en,
    input wire [`MTO_SEC_W-1:0] cfg_per_start_sec,
    input wire [ `MTO_NS_W-1:0] cfg_per_start_ns,
    input wire [ `MTO_NS_W-1:0] cfg_per_period,
    input wire [          15:0] cfg_per_width,

    input wire                    s_slew_valid,
    input wire [ `MTO_SLEW_W-1:0] s_slew_add,
    input wire                    s_align_valid,
    input wire [`MTO_ALIGN_W-1:0] s_align_move,
    input wire                    s_trim_valid,
    input wire [ `MTO_TRIM_W-1:0] s_trim,
    input wire                    s_step_valid,
    input wire [  `MTO_SEC_W-1:0] s_step_sec,
    input wire [   `MTO_NS_W-1:0] s_step_ns,
    input wire [`MTO_TFRAC_W-1:0] s_step_frac,
    input wire                    s_pstep_valid,
    input wire [ `MTO_PEND_W-1:0] s_pstep_add,

    output wire [  `MTO_SEC_W-1:0] tod_sec,
    output wire [   `MTO_NS_W-1:0] tod_ns,
    output wire [            31:0] tod_frac,
    output wire [   `MTO_TS_W-1:0] tod_la,
    output wire [  `MTO_GEN_W-1:0] tod_la_gen,
    output wire [   `MTO_TS_W-1:0] hist_tod,
    output wire [  `MTO_GEN_W-1:0] hist_gen,
    output wire [            31:0] tod_res,
    output wire [ `MTO_SLEW_W-1:0] slew_rem,
    output wire [ `MTO_PEND_W-1:0] pstep_rem,
    output wire [`MTO_PSTEP_W-1:0] tod_la_pstep,
    output wire [`MTO_PSTEP_W-1:0] hist_pstep,
    output wire                    pps,
    output wire                    per_out
);

  localparam SEC_W = `MTO_SEC_W;
  localparam NS_W = `MTO_NS_W;
  localparam GEN_W = `MTO_GEN_W;
  localparam TRIM_W = `MTO_TRIM_W;
  localparam ALIGN_W = `MTO_ALIGN_W;
  localparam FRAC_W = 48;
  localparam DELTA_W = 57;
  localparam SHARE_W = 56;
  localparam MOVE_W = 52;
  localparam PP_W = 50;
  localparam PSUM_W = 67;
  localparam PSTEP_W = `MTO_PSTEP_W;

  // Stage i of the delay line holds the leading TOD of i cycles ago
  localparam LEAD_D = `MTO_TX_LA;
  localparam HIST_D = LEAD_D + `MTO_HIST_D;
  localparam PULSE_TAP = LEAD_D - 4;
  localparam RES_TAP = LEAD_D - 2;
  localparam BUS_W = SEC_W + NS_W + 32;
  localparam NEAR_W = BUS_W + GEN_W + 1;
  localparam FAR_W = `MTO_TS_W + GEN_W;

  localparam signed [31:0] NS_PER_SEC = 32'sd1000000000;
  localparam signed [31:0] NS_PER_SEC_NEG = -32'sd1000000000;
  localparam [FRAC_W-1:0] T_FRAC = `MTO_T_FRAC48;
  localparam signed [DELTA_W-1:0] T_NOM = {{(DELTA_W - 50) {1'b0}}, 2'b10, `MTO_T_FRAC48};
  localparam signed [31:0] T_NS = 32'sd2;

  // Nominal period in 16-bit pieces for the alignment multiply
  localparam [63:0] PERIOD = {14'd0, 2'b10, `MTO_T_FRAC48};
  localparam [15:0] PERIOD_K0 = PERIOD[15:0];
  localparam [15:0] PERIOD_K1 = PERIOD[31:16];
  localparam [15:0] PERIOD_K2 = PERIOD[47:32];
  localparam [15:0] PERIOD_K3 = PERIOD[63:48];

  integer                   i;

  // Form slew and pending step shares

  wire signed [SHARE_W-1:0] share;
  wire        [PSTEP_W-1:0] lead_pstep;

  mto_tod_slew #(
      .DDMTD_LOG2N(DDMTD_LOG2N)
  ) u_slew (
      .clk          (clk),
      .rst          (rst),
      .cfg_slew_max (cfg_slew_max),
      .s_slew_valid (s_slew_valid),
      .s_slew_add   (s_slew_add),
      .s_step_valid (s_step_valid),
      .s_pstep_valid(s_pstep_valid),
      .s_pstep_add  (s_pstep_add),
      .share        (share),
      .slew_rem     (slew_rem),
      .pstep_rem    (pstep_rem),
      .lead_pstep   (lead_pstep)
  );

  // Trim the nominal increment

  reg signed [DELTA_W-1:0] inc_reg;

  always @(posedge clk) begin
    if (rst) begin
      inc_reg <= T_NOM;
    end else if (s_trim_valid) begin
      inc_reg <= T_NOM + {{(DELTA_W - TRIM_W) {s_trim[TRIM_W-1]}}, s_trim};
    end
  end

  // Scale the alignment move, floor(-align_move x period / 2^32)

  reg move_valid1_reg;
  reg move_valid2_reg;
  reg move_valid3_reg;
  reg move_valid_reg;
  reg signed [ALIGN_W:0] move_neg_reg;
  reg signed [PP_W-1:0] move_pp0_reg;
  reg signed [PP_W-1:0] move_pp1_reg;
  reg signed [PP_W-1:0] move_pp2_reg;
  reg signed [PP_W-1:0] move_pp3_reg;
  reg signed [PSUM_W-1:0] move_lo_reg;
  reg signed [PSUM_W-1:0] move_hi_reg;
  reg signed [MOVE_W-1:0] move_reg;

  wire signed [PSUM_W-1:0] move_pp0_wide = {{(PSUM_W - PP_W) {move_pp0_reg[PP_W-1]}}, move_pp0_reg};
  wire signed [PSUM_W-1:0] move_pp1_wide = {{(PSUM_W - PP_W) {move_pp1_reg[PP_W-1]}}, move_pp1_reg};
  wire signed [PSUM_W-1:0] move_pp2_wide = {{(PSUM_W - PP_W) {move_pp2_reg[PP_W-1]}}, move_pp2_reg};
  wire signed [PSUM_W-1:0] move_pp3_wide = {{(PSUM_W - PP_W) {move_pp3_reg[PP_W-1]}}, move_pp3_reg};
  // The sum carries sign copies above the move width
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PSUM_W-1:0] move_sum = move_hi_reg + (move_lo_reg >>> 32);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      move_valid1_reg <= 1'b0;
      move_valid2_reg <= 1'b0;
      move_valid3_reg <= 1'b0;
      move_valid_reg  <= 1'b0;
    end else begin
      move_valid1_reg <= s_align_valid;
      move_valid2_reg <= move_valid1_reg;
      move_valid3_reg <= move_valid2_reg;
      move_valid_reg  <= move_valid3_reg;
    end
  end

  always @(posedge clk) begin
    // Negate
    move_neg_reg <= -{s_align_move[ALIGN_W-1], s_align_move};

    // Form partial products
    move_pp0_reg <= move_neg_reg * $signed({1'b0, PERIOD_K0});
    move_pp1_reg <= move_neg_reg * $signed({1'b0, PERIOD_K1});
    move_pp2_reg <= move_neg_reg * $signed({1'b0, PERIOD_K2});
    move_pp3_reg <= move_neg_reg * $signed({1'b0, PERIOD_K3});

    // Sum pairs
    move_lo_reg <= move_pp0_wide + (move_pp1_wide <<< 16);
    move_hi_reg <= move_pp2_wide + (move_pp3_wide <<< 16);

    // Take the floor of the product over 2^32
    move_reg <= move_sum[MOVE_W-1:0];
  end

  // Build increment packets

  reg signed [DELTA_W-1:0] p1_delta_reg;
  reg signed [DELTA_W-1:0] p2_delta_reg;
  reg [FRAC_W-1:0] p3_frac_reg;
  reg p3_carry_reg;
  reg signed [31:0] p3_ns_reg;
  reg [SEC_W-1:0] p3_sec_reg;
  reg [GEN_W-1:0] gen_delay_reg;
  reg [GEN_W-1:0] p3_gen_reg;
  reg p3_jump_reg;
  reg [FRAC_W-1:0] p4_frac_reg;
  reg signed [31:0] p4_ns_reg;
  reg [SEC_W-1:0] p4_sec_reg;
  reg [GEN_W-1:0] p4_gen_reg;
  reg p4_jump_reg;
  reg signed [31:0] p5_ns_reg;
  reg signed [31:0] p5_ns_down_reg;
  reg signed [31:0] p5_ns_up_reg;
  reg [SEC_W-1:0] p5_sec_reg;
  reg [GEN_W-1:0] p5_gen_reg;
  reg p5_jump_reg;
  reg [SEC_W-1:0] p6_sec_reg;
  reg [SEC_W-1:0] p6_sec_down_reg;
  reg [SEC_W-1:0] p6_sec_up_reg;
  reg [GEN_W-1:0] p6_gen_reg;
  reg p6_jump_reg;

  wire signed [DELTA_W-1:0] p2_move = move_valid_reg ?
      {{(DELTA_W-MOVE_W){move_reg[MOVE_W-1]}}, move_reg} : {DELTA_W{1'b0}};
  wire [FRAC_W-1:0] p3_step_frac = s_step_valid ? {s_step_frac, 32'd0} : {FRAC_W{1'b0}};
  wire signed [31:0] p3_step_ns = s_step_valid ? {2'b00, s_step_ns} : 32'sd0;
  wire [FRAC_W:0] p3_frac_sum = {1'b0, p2_delta_reg[FRAC_W-1:0]} + {1'b0, p3_step_frac};
  wire signed [31:0] p3_ns_part = {
    {(32 - (DELTA_W - FRAC_W)) {p2_delta_reg[DELTA_W-1]}}, p2_delta_reg[DELTA_W-1:FRAC_W]
  };
  wire signed [31:0] p4_ns_sum = p3_ns_reg + {31'd0, p3_carry_reg};
  wire signed [31:0] p4_ns_wrap = p3_ns_reg + {31'd0, p3_carry_reg} + NS_PER_SEC_NEG;

  always @(posedge clk) begin
    if (rst) begin
      // Reset to nominal packets, with the two packets already past the
      // fraction stage empty, so the leading TOD starts from zero
      p1_delta_reg    <= T_NOM;
      p2_delta_reg    <= T_NOM;
      p3_frac_reg     <= T_FRAC;
      p3_carry_reg    <= 1'b0;
      p3_ns_reg       <= T_NS;
      p3_sec_reg      <= {SEC_W{1'b0}};
      gen_delay_reg   <= {GEN_W{1'b0}};
      p3_gen_reg      <= {GEN_W{1'b0}};
      p3_jump_reg     <= 1'b0;
      p4_frac_reg     <= T_FRAC;
      p4_ns_reg       <= T_NS;
      p4_sec_reg      <= {SEC_W{1'b0}};
      p4_gen_reg      <= {GEN_W{1'b0}};
      p4_jump_reg     <= 1'b0;
      p5_ns_reg       <= 32'sd0;
      p5_ns_down_reg  <= NS_PER_SEC_NEG;
      p5_ns_up_reg    <= NS_PER_SEC;
      p5_sec_reg      <= {SEC_W{1'b0}};
      p5_gen_reg      <= {GEN_W{1'b0}};
      p5_jump_reg     <= 1'b0;
      p6_sec_reg      <= {SEC_W{1'b0}};
      p6_sec_down_reg <= {SEC_W{1'b1}};
      p6_sec_up_reg   <= {{(SEC_W - 1) {1'b0}}, 1'b1};
      p6_gen_reg      <= {GEN_W{1'b0}};
      p6_jump_reg     <= 1'b0;
    end else begin
      // Hold the generation back to the cycle of its step
      gen_delay_reg <= cfg_gen;

      // Add the slew share
      p1_delta_reg <= inc_reg + {{(DELTA_W-SHARE_W){share[SHARE_W-1]}}, share};

      // Add the alignment move
      p2_delta_reg <= p1_delta_reg + p2_move;

      // Split into ns and fraction, add the step
      p3_frac_reg  <= p3_frac_sum[FRAC_W-1:0];
      p3_carry_reg <= p3_frac_sum[FRAC_W];
      p3_ns_reg    <= p3_ns_part + p3_step_ns;
      p3_sec_reg   <= s_step_valid ? s_step_sec : {SEC_W{1'b0}};
      p3_gen_reg   <= gen_delay_reg;
      p3_jump_reg  <= s_step_valid;

      // Bring the ns part below one second
      p4_frac_reg <= p3_frac_reg;
      if (!p4_ns_wrap[31]) begin
        p4_ns_reg  <= p4_ns_wrap;
        p4_sec_reg <= p3_sec_reg + 1'b1;
      end else begin
        p4_ns_reg  <= p4_ns_sum;
        p4_sec_reg <= p3_sec_reg;
      end
      p4_gen_reg      <= p3_gen_reg;
      p4_jump_reg     <= p3_jump_reg;

      // Prepare the ns operand for each wrap outcome
      p5_ns_reg       <= p4_ns_reg;
      p5_ns_down_reg  <= p4_ns_reg + NS_PER_SEC_NEG;
      p5_ns_up_reg    <= p4_ns_reg + NS_PER_SEC;
      p5_sec_reg      <= p4_sec_reg;
      p5_gen_reg      <= p4_gen_reg;
      p5_jump_reg     <= p4_jump_reg;

      // Prepare the seconds operand for each wrap outcome
      p6_sec_reg      <= p5_sec_reg;
      p6_sec_down_reg <= p5_sec_reg - 1'b1;
      p6_sec_up_reg   <= p5_sec_reg + 1'b1;
      p6_gen_reg      <= p5_gen_reg;
      p6_jump_reg     <= p5_jump_reg;
    end
  end

  // Accumulate the leading TOD, fraction first, ns one cycle later, seconds last

  reg [FRAC_W-1:0] frac_reg;
  reg frac_carry_reg;
  reg [31:0] frac_d1_reg;
  reg [31:0] frac_d2_reg;
  reg [NS_W-1:0] ns_reg;
  reg ns_up_reg;
  reg ns_down_reg;
  reg [NS_W-1:0] ns_d1_reg;
  reg [SEC_W-1:0] sec_reg;
  reg [GEN_W-1:0] lead_gen_reg;
  reg lead_jump_reg;

  wire [FRAC_W:0] frac_sum = {1'b0, frac_reg} + {1'b0, p4_frac_reg};
  wire signed [31:0] ns_wide = {2'b00, ns_reg};
  // Only the sign and the ns bits of each candidate are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [31:0] ns_stay = ns_wide + p5_ns_reg + {31'd0, frac_carry_reg};
  wire signed [31:0] ns_down = ns_wide + p5_ns_down_reg + {31'd0, frac_carry_reg};
  wire signed [31:0] ns_up = ns_wide + p5_ns_up_reg + {31'd0, frac_carry_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SEC_W-1:0]   sec_step   = ns_up_reg ? p6_sec_up_reg :
                                  ns_down_reg ? p6_sec_down_reg : p6_sec_reg;

  always @(posedge clk) begin
    if (rst) begin
      frac_reg       <= {FRAC_W{1'b0}};
      frac_carry_reg <= 1'b0;
      frac_d1_reg    <= 32'd0;
      frac_d2_reg    <= 32'd0;
      ns_reg         <= {NS_W{1'b0}};
      ns_up_reg      <= 1'b0;
      ns_down_reg    <= 1'b0;
      ns_d1_reg      <= {NS_W{1'b0}};
      sec_reg        <= {SEC_W{1'b0}};
      lead_gen_reg   <= {GEN_W{1'b0}};
      lead_jump_reg  <= 1'b0;
    end else begin
      // Add the fraction
      frac_reg       <= frac_sum[FRAC_W-1:0];
      frac_carry_reg <= frac_sum[FRAC_W];
      frac_d1_reg    <= frac_reg[FRAC_W-1:FRAC_W-32];
      frac_d2_reg    <= frac_d1_reg;

      // Add ns, wrapping at one second
      if (!ns_down[31]) begin
        ns_reg      <= ns_down[NS_W-1:0];
        ns_up_reg   <= 1'b1;
        ns_down_reg <= 1'b0;
      end else if (!ns_stay[31]) begin
        ns_reg      <= ns_stay[NS_W-1:0];
        ns_up_reg   <= 1'b0;
        ns_down_reg <= 1'b0;
      end else begin
        ns_reg      <= ns_up[NS_W-1:0];
        ns_up_reg   <= 1'b0;
        ns_down_reg <= 1'b1;
      end
      ns_d1_reg     <= ns_reg;

      // Add the seconds
      sec_reg       <= sec_reg + sec_step;
      lead_gen_reg  <= p6_gen_reg;
      lead_jump_reg <= p6_jump_reg;
    end
  end

  // Delay to the current TOD and the history

  reg [NEAR_W-1:0] near_reg[1:LEAD_D];
  reg [FAR_W-1:0] far_reg[LEAD_D+1:HIST_D];
  reg [PSTEP_W-1:0] pstep_line_reg[1:HIST_D];

  wire [BUS_W-1:0] lead_bus = {sec_reg, ns_d1_reg, frac_d2_reg};
  wire [BUS_W-1:0] cur_bus = near_reg[LEAD_D][NEAR_W-1:GEN_W+1];

  always @(posedge clk) begin
    if (rst) begin
      for (i = 1; i <= LEAD_D; i = i + 1) begin
        near_reg[i] <= {NEAR_W{1'b0}};
      end
      for (i = LEAD_D + 1; i <= HIST_D; i = i + 1) begin
        far_reg[i] <= {FAR_W{1'b0}};
      end
    end else begin
      near_reg[1] <= {lead_bus, lead_gen_reg, lead_jump_reg};
      for (i = 2; i <= LEAD_D; i = i + 1) begin
        near_reg[i] <= near_reg[i-1];
      end
      far_reg[LEAD_D+1] <= {cur_bus[BUS_W-1:16], near_reg[LEAD_D][GEN_W:1]};
      for (i = LEAD_D + 2; i <= HIST_D; i = i + 1) begin
        far_reg[i] <= far_reg[i-1];
      end
    end
  end

  // Keep each pending step alongside the history
  always @(posedge clk) begin
    if (rst) begin
      for (i = 1; i <= HIST_D; i = i + 1) begin
        pstep_line_reg[i] <= {PSTEP_W{1'b0}};
      end
    end else begin
      pstep_line_reg[1] <= lead_pstep;
      for (i = 2; i <= HIST_D; i = i + 1) begin
        pstep_line_reg[i] <= pstep_line_reg[i-1];
      end
    end
  end

  assign tod_sec      = cur_bus[BUS_W-1:NS_W+32];
  assign tod_ns       = cur_bus[NS_W+31:32];
  assign tod_frac     = cur_bus[31:0];
  assign tod_la       = {sec_reg, ns_d1_reg, frac_d2_reg[31:32-`MTO_TFRAC_W]};
  assign tod_la_gen   = lead_gen_reg;
  assign hist_tod     = far_reg[HIST_D][FAR_W-1:GEN_W];
  assign hist_gen     = far_reg[HIST_D][GEN_W-1:0];
  assign tod_la_pstep = lead_pstep;
  assign hist_pstep   = pstep_line_reg[HIST_D];

  // Form residue bits 37:6 of (ns x 2^32 + frac) x 25, two cycles ahead

  reg  [37:0] res_sub_reg;
  reg  [37:0] res_part_reg;
  reg  [31:0] res_reg;

  wire [37:0] res_sub = near_reg[RES_TAP][GEN_W+32+6:GEN_W+1];

  // The bits below the residue only carry into it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [37:0] res_sum = res_part_reg + res_sub_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      res_sub_reg  <= 38'd0;
      res_part_reg <= 38'd0;
      res_reg      <= 32'd0;
    end else begin
      res_sub_reg  <= res_sub;
      res_part_reg <= (res_sub << 4) + (res_sub << 3);
      res_reg      <= res_sum[37:6];
    end
  end

  assign tod_res = res_reg;

  // Drive PPS and periodic output

  mto_tod_pulse u_pulse (
      .clk              (clk),
      .rst              (rst),
      .cfg_pps_width    (cfg_pps_width),
      .cfg_per_en       (cfg_per_en),
      .cfg_per_start_sec(cfg_per_start_sec),
      .cfg_per_start_ns (cfg_per_start_ns),
      .cfg_per_period   (cfg_per_period),
      .cfg_per_width    (cfg_per_width),
      .tod_sec          (near_reg[PULSE_TAP][NEAR_W-1:NS_W+32+GEN_W+1]),
      .tod_ns           (near_reg[PULSE_TAP][NS_W+32+GEN_W:32+GEN_W+1]),
      .tod_frac         (near_reg[PULSE_TAP][32+GEN_W:GEN_W+1]),
      .tod_jump         (near_reg[PULSE_TAP][0]),
      .pps              (pps),
      .per_out          (per_out)
  );

endmodule
