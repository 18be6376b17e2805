// DDMTD phase tracker of one port

`include "mto_defs.vh"

module mto_ddmtd_tracker #(
    parameter LOG2N  = 14,
    parameter PER_W  = 20,
    parameter AGE_W  = 16,
    parameter XING_Q = 40
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_valid,
    input  wire [      `MTO_PH_W-1:0] s_phase,
    input  wire [          AGE_W-1:0] s_age,
    input  wire [          PER_W-1:0] s_period,
    input  wire                       s_period_ok,
    input  wire [    `MTO_FDET_W-1:0] s_fdet,
    input  wire                       s_fdet_valid,
    input  wire                       in_range,
    input  wire                       stopped,
    output wire [  `MTO_TRK_PH_W-1:0] phase,
    output wire [`MTO_TRK_RATE_W-1:0] rate,
    output wire                       phase_ok,
    output wire                       phase_sample
);

  localparam PHASE_W = `MTO_TRK_PH_W;
  localparam RATE_W = `MTO_TRK_RATE_W;
  localparam PH_W = `MTO_PH_W;
  localparam FDET_W = `MTO_FDET_W;
  localparam [FDET_W-1:0] FDET_MIN = {1'b1, {(FDET_W - 1) {1'b0}}};
  localparam BETA_EXT = RATE_W - PHASE_W + LOG2N + 4;

  // Age of a sample in 2^-4 core cycles
  localparam A_W = AGE_W + 5;
  localparam STEP_W = $clog2(A_W + 1);
  localparam PIPE_Q = (A_W + 1) * 16;
  localparam ACC_W = 52;
  localparam [PER_W-1:0] GAP_DEFAULT = 1 << (LOG2N + 3);

  // Sampler depth of 3.5 helper cycles, in half cycles
  localparam SAMPLER_DELAY = 7;
  // A half cycle is 8 age units
  localparam HALF_CYCLE_SHIFT = 3;

  // Small residuals in a row that give ph_ok
  localparam [1:0] GOOD_SAMPLES = 2'd2;

  reg  [PHASE_W-1:0] phase_reg;
  reg  [PHASE_W-1:0] phase_next;
  reg  [ RATE_W-1:0] rate_reg;
  reg  [ RATE_W-1:0] rate_next;

  // Convert the helper-cycle age to core cycles and add the crossing and
  // the multiply latency
  wire [    A_W-1:0] age_units = ({{5{1'b0}}, s_age} + SAMPLER_DELAY) << HALF_CYCLE_SHIFT;
  wire [    A_W-1:0] age_core = age_units + (age_units >> LOG2N) + XING_Q + PIPE_Q;
  wire               age_ok = ~&s_age;

  // Roll the prediction back by rate x age, one multiplier bit per cycle
  reg                mul_busy_reg;
  reg  [ STEP_W-1:0] mul_step_reg;
  reg  [    A_W-1:0] mul_plier_reg;
  reg  [  ACC_W-1:0] mul_cand_reg;
  reg  [  ACC_W-1:0] mul_acc_reg;
  reg  [   PH_W-1:0] smp_phase_reg;
  reg                mul_done_reg;

  wire               take = s_valid && age_ok && !mul_busy_reg && !mul_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      mul_busy_reg <= 1'b0;
      mul_done_reg <= 1'b0;
      mul_step_reg <= {STEP_W{1'b0}};
    end else begin
      mul_done_reg <= 1'b0;
      if (take) begin
        mul_busy_reg <= 1'b1;
        mul_step_reg <= A_W[STEP_W-1:0];
      end else if (mul_busy_reg) begin
        mul_step_reg <= mul_step_reg - 1'b1;
        if (mul_step_reg == 1) begin
          mul_busy_reg <= 1'b0;
          mul_done_reg <= 1'b1;
        end
      end
    end
    if (take) begin
      mul_plier_reg <= age_core;
      mul_cand_reg  <= {{(ACC_W - RATE_W) {rate_reg[RATE_W-1]}}, rate_reg};
      mul_acc_reg   <= {ACC_W{1'b0}};
      smp_phase_reg <= s_phase;
    end else if (mul_busy_reg) begin
      mul_plier_reg <= mul_plier_reg >> 1;
      mul_cand_reg  <= mul_cand_reg << 1;
      mul_acc_reg   <= mul_plier_reg[0] ? mul_acc_reg + mul_cand_reg : mul_acc_reg;
    end
  end

  // Take residual at the edge, wrapped to half a cycle
  reg               res_valid_reg;
  reg [PHASE_W-1:0] res_reg;

  always @(posedge clk) begin
    if (rst) begin
      res_valid_reg <= 1'b0;
    end else begin
      res_valid_reg <= mul_done_reg;
    end
    res_reg <= {smp_phase_reg, {(PHASE_W - PH_W) {1'b0}}} + mul_acc_reg[ACC_W-1:4] - phase_reg;
  end

  wire res_small = (res_reg[PHASE_W-1-:3] == 3'b000) || (res_reg[PHASE_W-1-:3] == 3'b111);
  wire [PHASE_W-1:0] res_alpha = {{2{res_reg[PHASE_W-1]}}, res_reg[PHASE_W-1:2]};
  wire [RATE_W-1:0] res_beta = {{BETA_EXT{res_reg[PHASE_W-1]}}, res_reg[PHASE_W-1:LOG2N+4]};

  // Restart after a stop, and after a helper reset, which the first sample
  // then shows by having no beat period
  wire restart = stopped || (s_valid && !s_period_ok);

  // Seed the rate from the detector (rate = -d)
  reg seed_ok_reg;
  reg [RATE_W-1:0] seed_reg;
  wire [RATE_W-1:0] seed_new = (s_fdet == FDET_MIN) ? {1'b0, {(RATE_W - 1) {1'b1}}} :
      -{s_fdet, {(RATE_W - FDET_W) {1'b0}}};

  always @(posedge clk) begin
    if (rst) begin
      seed_ok_reg <= 1'b0;
      seed_reg    <= {RATE_W{1'b0}};
    end else if (restart) begin
      seed_ok_reg <= 1'b0;
    end else if (s_fdet_valid) begin
      seed_ok_reg <= 1'b1;
      seed_reg    <= seed_new;
    end
  end

  // Set the phase again after a seed that moved the rate by 2^-(N+6) or
  // more. The last outright phase was rolled forward from its edge with the
  // old rate, so it is off by the rate step times the age of the sample.
  // The seed is -fdet, so the step is the negated sum of fdet and the rate.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RATE_W-1:0] seed_gap = {s_fdet, {(RATE_W - FDET_W) {1'b0}}} + rate_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire seed_far = seed_gap[RATE_W-1] ? !(&seed_gap[RATE_W-2:RATE_W+2-LOG2N]) :
      |seed_gap[RATE_W-2:RATE_W+2-LOG2N];
  reg seed_jump_reg;

  // Seed again when two fdet values in a row find the rate 2^-(N+5) or more
  // off on the same side. Such a rate has missed a frequency step, perhaps by
  // whole cycles per beat, which the wrapped residual cannot show. A single
  // far value is left alone, because a phase step of the RX clock moves the
  // beat period of one beat.
  wire fdet_far = seed_gap[RATE_W-1] ? !(&seed_gap[RATE_W-2:RATE_W+3-LOG2N]) :
      |seed_gap[RATE_W-2:RATE_W+3-LOG2N];
  reg far_reg;
  reg far_side_reg;
  wire far_again = fdet_far && far_reg && (far_side_reg == seed_gap[RATE_W-1]);

  always @(posedge clk) begin
    if (rst || restart) begin
      far_reg      <= 1'b0;
      far_side_reg <= 1'b0;
    end else if (s_fdet_valid) begin
      far_reg      <= fdet_far;
      far_side_reg <= seed_gap[RATE_W-1];
    end
  end

  // Supervise the gap between samples
  reg [PER_W-1:0] gap_reg;
  reg [PER_W-1:0] gap_limit_reg;
  wire gap_over = gap_reg > gap_limit_reg;

  always @(posedge clk) begin
    if (rst) begin
      gap_reg       <= {PER_W{1'b0}};
      gap_limit_reg <= GAP_DEFAULT;
    end else if (s_valid) begin
      gap_reg       <= {PER_W{1'b0}};
      gap_limit_reg <= s_period_ok ? s_period : GAP_DEFAULT;
    end else if (!gap_over) begin
      gap_reg <= gap_reg + 1'b1;
    end
  end

  // Alpha-beta update. Samples set the phase outright until the rate has
  // been seeded, so that the filter starts from a small error.
  reg       acq_reg;
  reg       acq_next;
  reg       seeded_reg;
  reg       seeded_next;
  reg [1:0] good_reg;
  reg [1:0] good_next;
  reg       sample_reg;

  always @* begin
    phase_next = phase_reg + {{(PHASE_W - RATE_W) {rate_reg[RATE_W-1]}}, rate_reg};
    rate_next  = rate_reg;
    acq_next    = acq_reg;
    good_next   = good_reg;
    seeded_next = seeded_reg;
    if (restart || gap_over) begin
      acq_next    = 1'b1;
      good_next   = 2'd0;
      seeded_next = 1'b0;
    end else if (res_valid_reg) begin
      if (acq_reg) begin
        phase_next = phase_next + res_reg;
        acq_next   = !seeded_reg;
        good_next  = 2'd0;
      end else if (res_small) begin
        phase_next = phase_next + res_alpha;
        rate_next  = rate_reg + res_beta;
        good_next  = (good_reg == GOOD_SAMPLES) ? GOOD_SAMPLES : good_reg + 2'd1;
      end else begin
        acq_next    = 1'b1;
        good_next   = 2'd0;
        seeded_next = seed_ok_reg;
        if (seed_ok_reg) begin
          rate_next = seed_reg;
        end
      end
    end else if (s_fdet_valid && (good_reg != GOOD_SAMPLES || far_again)) begin
      rate_next   = seed_new;
      seeded_next = 1'b1;
      if (!seeded_reg || good_reg == GOOD_SAMPLES) begin
        acq_next  = 1'b1;
        good_next = 2'd0;
      end
    end else if (seed_jump_reg && good_reg != GOOD_SAMPLES) begin
      acq_next  = 1'b1;
      good_next = 2'd0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg  <= {PHASE_W{1'b0}};
      rate_reg   <= {RATE_W{1'b0}};
      acq_reg    <= 1'b1;
      seeded_reg <= 1'b0;
      good_reg   <= 2'd0;
      sample_reg <= 1'b0;
    end else begin
      phase_reg  <= phase_next;
      rate_reg   <= rate_next;
      acq_reg    <= acq_next;
      seeded_reg <= seeded_next;
      good_reg   <= good_next;
      sample_reg <= res_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      seed_jump_reg <= 1'b0;
    end else begin
      seed_jump_reg <= s_fdet_valid && good_reg != GOOD_SAMPLES && seeded_reg && seed_far &&
          !restart && !gap_over && !res_valid_reg;
    end
  end

  assign phase        = phase_reg;
  assign rate         = rate_reg;
  assign phase_ok     = (good_reg == GOOD_SAMPLES) && in_range && !stopped;
  assign phase_sample = sample_reg;

endmodule
