// Marettimo-PTP exchange delay filter and outlier gates

`include "mto_defs.vh"

module mto_exch_gate (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  clear,
    input  wire                  reseed,
    input  wire                  ms_drop,
    input  wire                  s_shift_valid,
    input  wire [          63:0] s_shift_value,
    input  wire [          31:0] cfg_asym,
    input  wire [          31:0] cfg_dly_gate,
    input  wire [          31:0] cfg_ofs_gate,
    input  wire [           7:0] cfg_reseed_cnt,
    input  wire [           3:0] cfg_dly_filt,
    input  wire [          15:0] cfg_exch_timeout,
    input  wire                  epoch,
    input  wire                  s_valid,
    input  wire                  s_kind,
    input  wire                  s_big,
    input  wire [          63:0] s_x,
    input  wire [          31:0] s_big_sec,
    input  wire [          31:0] s_big_ns,
    output wire                  m_ofs_valid,
    output wire [`MTO_OFS_W-1:0] m_ofs,
    output wire [`MTO_OFS_W-1:0] sts_ofs,
    output wire [          31:0] sts_mpd,
    output wire                  sts_ofs_big,
    output wire [          31:0] sts_big_sec,
    output wire [          31:0] sts_big_ns,
    output wire                  sts_valid,
    output wire                  dly_outlier,
    output wire                  ofs_outlier,
    output wire                  reseed_inc,
    output wire                  offset_inc
);

  localparam KIND_SYNC = 1'b0;
  localparam KIND_DELAY = 1'b1;

  // |x| > gate for a 65-bit signed x and an unsigned gate
  //
  // A negative x passes when ~x >= gate, so the sign bit joins the compare
  // as its lowest bit and one comparator serves both signs.
  function beyond_gate;
    input [64:0] x;
    input [31:0] gate;
    reg [63:0] mag;
    begin
      mag         = x[63:0] ^ {64{x[64]}};
      beyond_gate = (mag[63:32] != 32'd0) || ({mag[31:0], x[64]} > {gate, 1'b0});
    end
  endfunction

  reg         ms_valid_reg;
  reg  [63:0] ms_last_reg;
  reg         mpd_ok_reg;
  reg  [63:0] mpd_f_reg;
  reg  [63:0] pred_reg;

  // Subtract the asymmetry or add the latest ms, low half
  wire        sync_in = s_valid && (s_kind == KIND_SYNC);
  wire        sync_ok = sync_in && !s_big;
  wire        delay_ok = s_valid && (s_kind == KIND_DELAY) && !s_big && ms_valid_reg;
  wire [63:0] asym_inv = ~{{32{cfg_asym[31]}}, cfg_asym};
  wire [63:0] addend = sync_in ? asym_inv : ms_last_reg;
  wire [32:0] pre_lo_sum = {1'b0, s_x[31:0]} + {1'b0, addend[31:0]} + {32'd0, sync_in};

  reg         pre1_valid_reg;
  reg         pre1_kind_reg;
  reg  [31:0] pre1_lo_reg;
  reg         pre1_carry_reg;
  reg  [31:0] pre1_x_hi_reg;
  reg  [31:0] pre1_addend_hi_reg;
  reg         big_reg;
  reg  [31:0] big_sec_reg;
  reg  [31:0] big_ns_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      pre1_valid_reg <= 1'b0;
      ms_valid_reg   <= 1'b0;
    end else begin
      pre1_valid_reg <= sync_ok || delay_ok;
      if (ms_drop) begin
        ms_valid_reg <= 1'b0;
      end else if (sync_in) begin
        ms_valid_reg <= !s_big;
      end
    end
    if (rst) begin
      big_reg     <= 1'b0;
      big_sec_reg <= 32'd0;
      big_ns_reg  <= 32'd0;
    end else if (sync_in && !clear) begin
      big_reg <= s_big;
      if (s_big) begin
        big_sec_reg <= s_big_sec;
        big_ns_reg  <= s_big_ns;
      end
    end
    if (sync_ok) begin
      ms_last_reg <= s_x;
    end
    pre1_kind_reg      <= s_kind;
    pre1_lo_reg        <= pre_lo_sum[31:0];
    pre1_carry_reg     <= pre_lo_sum[32];
    pre1_x_hi_reg      <= s_x[63:32];
    pre1_addend_hi_reg <= addend[63:32];
  end

  // Add the high half and halve the delay sum
  wire [32:0] pre_hi_sum = {pre1_x_hi_reg[31], pre1_x_hi_reg} +
                           {pre1_addend_hi_reg[31], pre1_addend_hi_reg} +
                           {32'd0, pre1_carry_reg};
  wire [63:0] pre_value = (pre1_kind_reg == KIND_DELAY) ? {pre_hi_sum, pre1_lo_reg[31:1]} :
                                                          {pre_hi_sum[31:0], pre1_lo_reg};

  reg pre2_valid_reg;
  reg pre2_kind_reg;
  reg [63:0] pre2_value_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      pre2_valid_reg <= 1'b0;
    end else begin
      pre2_valid_reg <= pre1_valid_reg;
    end
    pre2_kind_reg  <= pre1_kind_reg;
    pre2_value_reg <= pre_value;
  end

  // Subtract mpd_f, low half
  //
  // Completing records are at least 4 cycles apart, so mpd_f and ofs_pred are
  // written back before the next sample reads them. Offsets wait for a seeded filter.
  wire        e0_take = pre2_valid_reg && ((pre2_kind_reg == KIND_DELAY) || mpd_ok_reg);
  wire [32:0] e0_lo_diff = {1'b0, pre2_value_reg[31:0]} + {1'b0, ~mpd_f_reg[31:0]} + 33'd1;

  reg         e0_valid_reg;
  reg         e0_kind_reg;
  reg  [31:0] e0_value_hi_reg;
  reg  [31:0] e0_lo_reg;
  reg         e0_carry_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      e0_valid_reg <= 1'b0;
    end else begin
      e0_valid_reg <= e0_take;
    end
    e0_kind_reg     <= pre2_kind_reg;
    e0_value_hi_reg <= pre2_value_reg[63:32];
    e0_lo_reg       <= e0_lo_diff[31:0];
    e0_carry_reg    <= e0_lo_diff[32];
  end

  // Subtract mpd_f, high half
  wire [32:0] e1_hi_diff = {e0_value_hi_reg[31], e0_value_hi_reg} +
                           {~mpd_f_reg[63], ~mpd_f_reg[63:32]} +
                           {32'd0, e0_carry_reg};

  reg e1_valid_reg;
  reg e1_kind_reg;
  reg [64:0] e1_diff_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= e0_valid_reg;
    end
    e1_kind_reg <= e0_kind_reg;
    e1_diff_reg <= {e1_hi_diff, e0_lo_reg};
  end

  // Gate the delay and step the filter, low half
  wire dly_take_seed;
  wire dly_take_filt;
  wire dly_reject;
  wire dly_restart;

  wire e1_delay = e1_valid_reg && (e1_kind_reg == KIND_DELAY);
  wire signed [64:0] d_signed = e1_diff_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [64:0] d_shifted = d_signed >>> cfg_dly_filt;
  /* verilator lint_on UNUSEDSIGNAL */
  // Round half up by adding bit k-1 of d as a carry, which saves an adder in the loop
  wire [15:0] d_low = e1_diff_reg[15:0];
  wire d_round = (cfg_dly_filt != 4'd0) && d_low[cfg_dly_filt-4'd1];
  // Seed mpd_f as mpd_f + d, and shift it in an empty slot after a
  // generation change, all through the same adders
  wire [63:0] filt_step = dly_take_seed ? e1_diff_reg[63:0] : d_shifted[63:0];
  wire [31:0] filt_lo_step = s_shift_valid ? s_shift_value[31:0] : filt_step[31:0];
  wire filt_lo_carry = !s_shift_valid && !dly_take_seed && d_round;
  wire dly_beyond = (cfg_dly_gate != 32'd0) && beyond_gate(e1_diff_reg, cfg_dly_gate);

  mto_exch_outlier u_dly_outlier (
      .clk           (clk),
      .rst           (rst),
      .clear         (clear),
      .reseed        (reseed),
      .reseed_cnt    (cfg_reseed_cnt),
      .s_sample_valid(e1_delay),
      .beyond        (dly_beyond),
      .take_seed     (dly_take_seed),
      .take_inside   (dly_take_filt),
      .reject        (dly_reject),
      .restart       (dly_restart)
  );

  // Compare the offset with the prediction, low half
  //
  // A delay sample, a shift and an offset never meet in one stage, so the
  // filter step and the compare share one adder here and one in the next stage.
  wire        lo_filt = s_shift_valid || (e1_kind_reg == KIND_DELAY);
  wire [31:0] lo_a = lo_filt ? mpd_f_reg[31:0] : e1_diff_reg[31:0];
  wire [31:0] lo_b = lo_filt ? filt_lo_step : ~pred_reg[31:0];
  wire        lo_carry = lo_filt ? filt_lo_carry : 1'b1;
  wire [32:0] lo_sum = {1'b0, lo_a} + {1'b0, lo_b} + {32'd0, lo_carry};

  reg         e2_valid_reg;
  reg         e2_kind_reg;
  reg         e2_seed_reg;
  reg         e2_filt_reg;
  reg  [31:0] e2_ofs_lo_reg;
  reg  [31:0] e2_lo_reg;
  reg         e2_carry_reg;
  reg  [31:0] e2_hi_reg;
  reg         dly_outlier_reg;
  reg         dly_restart_reg;
  reg         e2_shift_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      e2_valid_reg    <= 1'b0;
      e2_seed_reg     <= 1'b0;
      e2_filt_reg     <= 1'b0;
      dly_outlier_reg <= 1'b0;
      dly_restart_reg <= 1'b0;
      mpd_ok_reg      <= 1'b0;
    end else begin
      e2_valid_reg    <= e1_valid_reg;
      e2_seed_reg     <= dly_take_seed;
      e2_filt_reg     <= dly_take_filt;
      dly_outlier_reg <= dly_reject;
      dly_restart_reg <= dly_restart;
      if (dly_take_seed) begin
        mpd_ok_reg <= 1'b1;
      end
    end
    if (rst) begin
      e2_shift_reg <= 1'b0;
    end else begin
      e2_shift_reg <= s_shift_valid;
    end
    e2_kind_reg   <= e1_kind_reg;
    e2_ofs_lo_reg <= e1_diff_reg[31:0];
    e2_lo_reg     <= lo_sum[31:0];
    e2_carry_reg  <= lo_sum[32];
    if (s_shift_valid) begin
      e2_hi_reg <= s_shift_value[63:32];
    end else if (e1_kind_reg == KIND_DELAY) begin
      e2_hi_reg <= filt_step[63:32];
    end else begin
      e2_hi_reg <= e1_diff_reg[63:32];
    end
  end

  // Step the filter or compare the offset, high half
  wire hi_filt = e2_shift_reg || (e2_kind_reg == KIND_DELAY);
  wire [32:0] hi_a = hi_filt ? {mpd_f_reg[63], mpd_f_reg[63:32]} : {e2_hi_reg[31], e2_hi_reg};
  wire [32:0] hi_b = hi_filt ? {e2_hi_reg[31], e2_hi_reg} : {~pred_reg[63], ~pred_reg[63:32]};
  wire [32:0] hi_sum = hi_a + hi_b + {32'd0, e2_carry_reg};

  always @(posedge clk) begin
    if (rst) begin
      mpd_f_reg <= 64'd0;
    end else if (e2_shift_reg) begin
      mpd_f_reg <= {hi_sum[31:0], e2_lo_reg};
    end else if (!clear && (e2_seed_reg || e2_filt_reg)) begin
      mpd_f_reg <= {hi_sum[31:0], e2_lo_reg};
    end
  end

  reg e3_valid_reg;
  reg [63:0] e3_ofs_reg;
  reg [64:0] e3_q_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      e3_valid_reg <= 1'b0;
    end else begin
      e3_valid_reg <= e2_valid_reg && (e2_kind_reg == KIND_SYNC);
    end
    e3_ofs_reg <= {e2_hi_reg, e2_ofs_lo_reg};
    e3_q_reg   <= {hi_sum, e2_lo_reg};
  end

  // Gate the offset
  wire ofs_beyond = (cfg_ofs_gate != 32'd0) && beyond_gate(e3_q_reg, cfg_ofs_gate);

  wire ofs_take_seed;
  wire ofs_take_inside;
  wire ofs_reject;
  wire ofs_restart;

  mto_exch_outlier u_ofs_outlier (
      .clk           (clk),
      .rst           (rst),
      .clear         (clear),
      .reseed        (reseed),
      .reseed_cnt    (cfg_reseed_cnt),
      .s_sample_valid(e3_valid_reg),
      .beyond        (ofs_beyond),
      .take_seed     (ofs_take_seed),
      .take_inside   (ofs_take_inside),
      .reject        (ofs_reject),
      .restart       (ofs_restart)
  );

  wire        ofs_take = ofs_take_seed || ofs_take_inside;

  reg         ofs_valid_reg;
  reg         ofs_outlier_reg;
  reg         ofs_restart_reg;
  reg         ofs_seen_reg;
  reg  [31:0] sts_mpd_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      ofs_valid_reg   <= 1'b0;
      ofs_outlier_reg <= 1'b0;
      ofs_restart_reg <= 1'b0;
      ofs_seen_reg    <= 1'b0;
    end else begin
      ofs_valid_reg   <= ofs_take;
      ofs_outlier_reg <= ofs_reject;
      ofs_restart_reg <= ofs_restart;
      if (ofs_take) begin
        ofs_seen_reg <= 1'b1;
      end
    end
    if (rst) begin
      pred_reg <= 64'd0;
    end else if (ofs_take && !clear) begin
      pred_reg <= e3_ofs_reg;
    end
  end

  // Age the last accepted offset in epochs
  //
  // An epoch counts only when no offset came out since the epoch before, as
  // the servo counts ofs_gap, so the flag drops at the epoch at which the
  // servo judges the same offsets lost.
  reg         ofs_fresh_reg;
  reg  [15:0] ofs_age_reg;
  reg         ofs_live_reg;

  wire        ofs_age_step = epoch && !ofs_fresh_reg && !ofs_valid_reg && !(&ofs_age_reg);
  wire        ofs_aged = (cfg_exch_timeout != 16'd0) && (ofs_age_reg >= cfg_exch_timeout);

  always @(posedge clk) begin
    if (rst || clear) begin
      ofs_fresh_reg <= 1'b0;
      ofs_age_reg   <= 16'd0;
      ofs_live_reg  <= 1'b0;
    end else begin
      ofs_fresh_reg <= ofs_valid_reg || (ofs_fresh_reg && !epoch);
      if (ofs_take) begin
        ofs_age_reg <= 16'd0;
      end else if (ofs_age_step) begin
        ofs_age_reg <= ofs_age_reg + 16'd1;
      end
      ofs_live_reg <= ofs_take || (ofs_seen_reg && !ofs_aged);
    end
  end

  // Saturate mpd_f for status
  always @(posedge clk) begin
    if (rst) begin
      sts_mpd_reg <= 32'd0;
    end else if (mpd_f_reg[63]) begin
      sts_mpd_reg <= 32'd0;
    end else if (mpd_f_reg[62:32] != 31'd0) begin
      sts_mpd_reg <= 32'hFFFF_FFFF;
    end else begin
      sts_mpd_reg <= mpd_f_reg[31:0];
    end
  end

  assign m_ofs_valid = ofs_valid_reg;
  assign m_ofs       = pred_reg;
  assign sts_ofs     = pred_reg;
  assign sts_mpd     = sts_mpd_reg;
  assign sts_ofs_big = big_reg;
  assign sts_big_sec = big_sec_reg;
  assign sts_big_ns  = big_ns_reg;
  assign sts_valid   = ofs_live_reg;
  assign dly_outlier = dly_outlier_reg;
  assign ofs_outlier = ofs_outlier_reg;
  assign reseed_inc  = dly_restart_reg || ofs_restart_reg;
  assign offset_inc  = ofs_valid_reg;

endmodule
