// DDMTD phase and beat period of one port

`include "mto_defs.vh"

module mto_ddmtd_phase #(
    parameter LOG2N  = 14,
    parameter WIDE_W = 20,
    parameter PER_W  = 20,
    parameter AGE_W  = 16
) (
    input  wire                               hclk,
    input  wire                               hrst,
    input  wire                               s_edge_valid,
    input  wire [                    LOG2N:0] s_edge_tag,
    input  wire [                   WIDE_W:0] s_edge_wide,
    input  wire                               clk_tag_ok,
    input  wire [                    LOG2N:0] clk_tag,
    input  wire [                 WIDE_W-1:0] count_wide,
    output wire                               m_valid,
    input  wire                               m_ready,
    output wire [1+PER_W+AGE_W+`MTO_PH_W-1:0] m_data
);

  localparam [LOG2N:0] MOD2 = {{LOG2N{1'b1}}, 1'b0};
  localparam SINCE_W = LOG2N + 4;
  localparam PH_W = `MTO_PH_W;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  // Count helper cycles since the last beat edge
  reg  [SINCE_W-1:0] since_reg;
  wire               since_full = &since_reg;

  always @(posedge hclk) begin
    if (hrst || s_edge_valid) begin
      since_reg <= {SINCE_W{1'b0}};
    end else if (!since_full) begin
      since_reg <= since_reg + 1'b1;
    end
  end

  // Take phase against latest core clock tag, modulo 2(2^N - 1) half cycles
  wire [LOG2N+1:0] phase_raw = {1'b0, s_edge_tag} - {1'b0, clk_tag};
  wire [  LOG2N:0] phase_mod = phase_raw[LOG2N+1] ? phase_raw[LOG2N:0] + MOD2 : phase_raw[LOG2N:0];

  // Measure beat period and edge age in half helper cycles
  reg              prev_ok_reg;
  reg  [PER_W-1:0] prev_wide_reg;
  wire [PER_W-1:0] period_full = s_edge_wide[PER_W-1:0] - prev_wide_reg;
  wire [ WIDE_W:0] age_full = {count_wide, 1'b0} - s_edge_wide;

  reg              stage_valid_reg;
  reg  [  LOG2N:0] stage_phase_reg;
  reg  [PER_W-1:0] stage_period_reg;
  reg              stage_period_ok_reg;
  reg  [AGE_W-1:0] stage_age_reg;

  always @(posedge hclk) begin
    if (hrst) begin
      prev_ok_reg     <= 1'b0;
      stage_valid_reg <= 1'b0;
    end else begin
      if (s_edge_valid) begin
        prev_ok_reg <= 1'b1;
      end
      stage_valid_reg <= s_edge_valid && clk_tag_ok;
    end
    if (s_edge_valid) begin
      prev_wide_reg <= s_edge_wide[PER_W-1:0];
    end
    stage_phase_reg     <= phase_mod;
    stage_period_reg    <= period_full;
    stage_period_ok_reg <= prev_ok_reg && !since_full;
    stage_age_reg       <= (|age_full[WIDE_W:AGE_W]) ? AGE_MAX : age_full[AGE_W-1:0];
  end

  // Rescale to 2^-32 cycle as p x 2^(32-N) + p x 2^(32-2N), p in half units
  wire [     63:0] scale_hi = {{(63 - LOG2N) {1'b0}}, stage_phase_reg} << (63 - LOG2N);
  wire [     63:0] scale_lo = {{(63 - LOG2N) {1'b0}}, stage_phase_reg} << (63 - 2 * LOG2N);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     63:0] scale_sum = scale_hi + scale_lo;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold the word until the crossing takes it, ageing it meanwhile
  reg              hold_valid_reg;
  reg  [ PH_W-1:0] hold_phase_reg;
  reg  [PER_W-1:0] hold_period_reg;
  reg              hold_period_ok_reg;
  reg  [AGE_W-1:0] hold_age_reg;

  wire [  AGE_W:0] age_load = {1'b0, stage_age_reg} + 4;
  wire [  AGE_W:0] age_step = {1'b0, hold_age_reg} + 2;

  always @(posedge hclk) begin
    if (hrst) begin
      hold_valid_reg <= 1'b0;
    end else if (stage_valid_reg) begin
      hold_valid_reg <= 1'b1;
    end else if (m_ready) begin
      hold_valid_reg <= 1'b0;
    end
    if (stage_valid_reg) begin
      hold_phase_reg     <= scale_sum[63:32];
      hold_period_reg    <= stage_period_reg;
      hold_period_ok_reg <= stage_period_ok_reg;
      hold_age_reg       <= age_load[AGE_W] ? AGE_MAX : age_load[AGE_W-1:0];
    end else begin
      hold_age_reg <= age_step[AGE_W] ? AGE_MAX : age_step[AGE_W-1:0];
    end
  end

  assign m_valid = hold_valid_reg;
  assign m_data  = {hold_period_ok_reg, hold_period_reg, hold_age_reg, hold_phase_reg};

endmodule
