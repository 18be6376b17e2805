// DDMTD frequency detector of one port

`include "mto_defs.vh"

module mto_ddmtd_fdet #(
    parameter LOG2N = 14,
    parameter PER_W = 20
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   s_valid,
    input  wire [      PER_W-1:0] s_period,
    input  wire                   s_period_ok,
    input  wire [            2:0] rx_inc,
    input  wire                   stopped,
    input  wire                   window_end,
    output wire [`MTO_FDET_W-1:0] m_fdet,
    output wire                   m_fdet_valid,
    output wire                   in_range
);

  localparam FDET_W = `MTO_FDET_W;
  localparam [FDET_W-1:0] FDET_MAX = {1'b0, {(FDET_W - 1) {1'b1}}};
  localparam [FDET_W-1:0] FDET_MIN = {1'b1, {(FDET_W - 1) {1'b0}}};
  localparam SHIFT = 40 - LOG2N;
  localparam DIV_W = LOG2N + 7 + SHIFT;
  localparam STEP_W = $clog2(DIV_W + 1);
  localparam ACC_W = LOG2N + 6;
  localparam DEV_W = ACC_W + 1;
  localparam WIDE_DEV_W = DEV_W + 36 - LOG2N;
  localparam [ACC_W-1:0] ACC_MAX = {ACC_W{1'b1}};
  localparam [ACC_W-1:0] WINDOW = 1 << (LOG2N + 4);
  localparam [ACC_W-1:0] FWD_MIN = WINDOW - 16;
  localparam [ACC_W-1:0] ACC_FILL = 3;
  localparam POS_W = LOG2N + 4;
  localparam signed [DEV_W-1:0] PROOF_MIN = 3;
  localparam BEAT_W = LOG2N + 4;
  localparam [LOG2N+6:0] MOD2 = {6'd0, {LOG2N{1'b1}}, 1'b0};
  localparam signed [FDET_W-1:0] RANGE_LO = -(3 << (38 - LOG2N));
  localparam signed [FDET_W-1:0] RANGE_HI = 1 << (40 - LOG2N);
  localparam HOLD_W = 8;
  localparam [HOLD_W-1:0] HOLD_CYCLES = 8'd128;
  localparam [1:0] FRESH_DONE = 2'd2;

  // Count RX cycles over 2^(N+4) core cycles to tell on which side of the
  // helper the port runs
  reg  [ ACC_W-1:0] acc_reg;
  reg               dirty_reg;
  reg               seen_reg;
  reg               side_ok_reg;
  reg               side_fwd_reg;
  reg               verdict_reg;
  reg               verdict_dirty_reg;
  reg               verdict_seen_reg;
  reg  [ DEV_W-1:0] verdict_dev_reg;
  reg  [HOLD_W-1:0] hold_reg;
  reg               count_out_reg;
  wire              beat_take;

  wire [   ACC_W:0] acc_sum = {1'b0, acc_reg} + {{ACC_W - 2{1'b0}}, rx_inc};
  wire [ ACC_W-1:0] acc_new = acc_sum[ACC_W] ? ACC_MAX : acc_sum[ACC_W-1:0];

  // The RX count reaches the core side three cycles after reset, so the
  // first window starts with those three cycles already counted
  always @(posedge clk) begin
    if (rst) begin
      acc_reg   <= ACC_FILL;
      dirty_reg <= 1'b0;
      seen_reg  <= 1'b0;
    end else if (window_end) begin
      acc_reg   <= {ACC_W{1'b0}};
      dirty_reg <= stopped;
      seen_reg  <= 1'b0;
    end else begin
      acc_reg <= acc_new;
      if (stopped) begin
        dirty_reg <= 1'b1;
      end
      if (beat_take) begin
        seen_reg <= 1'b1;
      end
    end
  end

  // Prove the port ahead before the window ends once the running count
  // exceeds the helper cycles by more than its error. The proof waits for
  // 2^N cycles of the window, because the first window starts with the
  // three cycles of the count pipeline already counted.
  reg  [POS_W-1:0] pos_reg;
  reg  [DEV_W-1:0] margin_reg;
  reg              margin_ok_reg;

  wire [DEV_W-1:0] pos_ext = {3'd0, pos_reg};
  wire [DEV_W-1:0] pos_slip = {{(LOG2N + 3) {1'b0}}, pos_reg[POS_W-1:LOG2N]};
  wire             proof_fwd = margin_ok_reg && ($signed(margin_reg) >= PROOF_MIN);

  always @(posedge clk) begin
    if (rst || window_end) begin
      pos_reg <= {POS_W{1'b0}};
    end else begin
      pos_reg <= pos_reg + 1'b1;
    end
    margin_reg    <= {1'b0, acc_reg} - pos_ext + pos_slip;
    margin_ok_reg <= !rst && !window_end && !dirty_reg && !stopped && |pos_reg[POS_W-1:LOG2N];
  end

  // Hold each verdict until a stop that began in its window would show.
  // A window cut by a stop leaves the side as it was.
  always @(posedge clk) begin
    if (rst) begin
      side_ok_reg       <= 1'b0;
      side_fwd_reg      <= 1'b1;
      verdict_reg       <= 1'b1;
      verdict_dirty_reg <= 1'b0;
      verdict_seen_reg  <= 1'b0;
      hold_reg          <= {HOLD_W{1'b0}};
      count_out_reg     <= 1'b0;
    end else begin
      count_out_reg <= 1'b0;
      if (window_end) begin
        verdict_reg       <= acc_new > FWD_MIN;
        verdict_dirty_reg <= dirty_reg || stopped;
        verdict_seen_reg  <= seen_reg || beat_take;
        hold_reg          <= HOLD_CYCLES;
      end else if (hold_reg != {HOLD_W{1'b0}}) begin
        hold_reg <= hold_reg - 1'b1;
        if (stopped) begin
          verdict_dirty_reg <= 1'b1;
        end
      end

      if (stopped) begin
        side_ok_reg <= 1'b0;
      end else if (hold_reg == {{(HOLD_W - 1) {1'b0}}, 1'b1}) begin
        side_ok_reg   <= !verdict_dirty_reg;
        count_out_reg <= !verdict_dirty_reg && (!verdict_reg || !verdict_seen_reg);
        if (!verdict_dirty_reg) begin
          side_fwd_reg <= verdict_reg;
        end
      end else if (proof_fwd) begin
        side_ok_reg  <= 1'b1;
        side_fwd_reg <= 1'b1;
      end
    end
    if (window_end) begin
      verdict_dev_reg <= {1'b0, acc_new} - {1'b0, WINDOW};
    end
  end

  // Scale the window count to d x 2^40, saturated
  wire [WIDE_DEV_W-1:0] dev_wide = {{(36 - LOG2N) {verdict_dev_reg[DEV_W-1]}}, verdict_dev_reg} <<
      (36 - LOG2N);
  wire dev_neg = verdict_dev_reg[DEV_W-1];
  wire dev_big = dev_neg ? !(&dev_wide[WIDE_DEV_W-1:FDET_W-1]) : |dev_wide[WIDE_DEV_W-1:FDET_W-1];
  wire [FDET_W-1:0] fdet_count = !dev_big ? dev_wide[FDET_W-1:0] : dev_neg ? FDET_MIN : FDET_MAX;

  // Skip the two samples after a stop. The first one's period spans the stop
  // and the second may start at an edge made by the clock starting again.
  reg [1:0] fresh_reg;
  wire fresh = (fresh_reg == FRESH_DONE);

  always @(posedge clk) begin
    if (rst) begin
      fresh_reg <= FRESH_DONE;
    end else if (stopped) begin
      fresh_reg <= 2'd0;
    end else if (s_valid && !fresh) begin
      fresh_reg <= fresh_reg + 2'd1;
    end
  end

  // Form numerator 2(2^N - 1) - 2B for a port ahead of the helper
  wire [ LOG2N+6:0] period_ext = {{(LOG2N + 7 - PER_W) {1'b0}}, s_period};
  wire [ LOG2N+6:0] num_fwd = MOD2 - period_ext;
  wire              num_neg = num_fwd[LOG2N+6];
  wire [ LOG2N+6:0] num_mag = num_neg ? -num_fwd : num_fwd;
  wire              beat_ok = side_ok_reg && side_fwd_reg;

  // Divide |num| x 2^(40-N) by the period, one quotient bit per cycle
  reg               busy_reg;
  reg  [STEP_W-1:0] step_reg;
  reg  [ DIV_W-1:0] dividend_reg;
  reg  [ DIV_W-1:0] quotient_reg;
  reg  [   PER_W:0] rem_reg;
  reg  [ PER_W-1:0] divisor_reg;
  reg               neg_reg;
  reg               done_reg;

  wire [ PER_W+1:0] rem_shift = {rem_reg, dividend_reg[DIV_W-1]};
  wire [ PER_W+1:0] rem_sub = rem_shift - {2'b00, divisor_reg};
  wire              rem_ge = !rem_sub[PER_W+1];

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      if (!busy_reg) begin
        if (s_valid && s_period_ok && |s_period && fresh && !stopped && beat_ok) begin
          busy_reg <= 1'b1;
          step_reg <= DIV_W[STEP_W-1:0];
        end
      end else begin
        step_reg <= step_reg - 1'b1;
        if (step_reg == 1) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
    if (!busy_reg) begin
      dividend_reg <= {num_mag, {SHIFT{1'b0}}};
      divisor_reg  <= s_period;
      neg_reg      <= num_neg;
      rem_reg      <= {(PER_W + 1) {1'b0}};
      quotient_reg <= {DIV_W{1'b0}};
    end else begin
      dividend_reg <= dividend_reg << 1;
      rem_reg      <= rem_ge ? rem_sub[PER_W:0] : rem_shift[PER_W:0];
      quotient_reg <= {quotient_reg[DIV_W-2:0], rem_ge};
    end
  end

  // Sign and saturate
  wire              quot_big = |quotient_reg[DIV_W-1:FDET_W-1];
  wire [FDET_W-1:0] quot_pos = quot_big ? FDET_MAX : {1'b0, quotient_reg[FDET_W-2:0]};
  wire [FDET_W-1:0] quot_neg = quot_big ? FDET_MIN : -{1'b0, quotient_reg[FDET_W-2:0]};

  // Lose the range without beats or RX cycles
  reg  [BEAT_W-1:0] beat_age_reg;
  wire              beat_lost = &beat_age_reg;

  always @(posedge clk) begin
    if (rst || s_valid) begin
      beat_age_reg <= {BEAT_W{1'b0}};
    end else if (!beat_lost) begin
      beat_age_reg <= beat_age_reg + 1'b1;
    end
  end

  // Take a beat result only while the side still allows it. A count result
  // clears the band because it comes from a port without usable beats.
  reg [FDET_W-1:0] fdet_reg;
  reg              fdet_valid_reg;
  reg              band_reg;
  reg              in_range_reg;

  assign beat_take = done_reg && beat_ok && !count_out_reg;

  always @(posedge clk) begin
    if (rst) begin
      fdet_reg       <= {FDET_W{1'b0}};
      fdet_valid_reg <= 1'b0;
      band_reg       <= 1'b0;
      in_range_reg   <= 1'b0;
    end else begin
      in_range_reg   <= band_reg && side_ok_reg && side_fwd_reg && !stopped && !beat_lost;
      fdet_valid_reg <= beat_take || count_out_reg;
      if (count_out_reg) begin
        fdet_reg <= fdet_count;
        band_reg <= 1'b0;
      end else if (beat_take) begin
        fdet_reg <= neg_reg ? quot_neg : quot_pos;
        band_reg <= !neg_reg ? (!quot_big && $signed(
            quot_pos
        ) < RANGE_HI) : (!quot_big && $signed(
            quot_neg
        ) > RANGE_LO);
      end
    end
  end

  assign m_fdet       = fdet_reg;
  assign m_fdet_valid = fdet_valid_reg;
  assign in_range     = in_range_reg;

endmodule
