// Servo loops

`include "mto_defs.vh"

module mto_servo #(
    parameter NUM_PORTS   = 4,
    parameter DDMTD_LOG2N = 14
) (
    input wire clk,
    input wire rst,

    input wire                   cfg_servo_en,
    input wire                   cfg_time_en,
    input wire                   cfg_align_en,
    input wire [            2:0] cfg_ref_port,
    input wire [`MTO_GAIN_W-1:0] cfg_fll_gain,
    input wire [`MTO_GAIN_W-1:0] cfg_freq_kp,
    input wire [`MTO_GAIN_W-1:0] cfg_freq_ki,
    input wire [`MTO_GAIN_W-1:0] cfg_time_kp,
    input wire [`MTO_GAIN_W-1:0] cfg_time_ki,
    input wire [`MTO_GAIN_W-1:0] cfg_align_gain,
    input wire [           31:0] cfg_ffw_max,
    input wire [           31:0] cfg_ffw_dmax,
    input wire [           31:0] cfg_align_max,
    input wire [           31:0] cfg_trim_max,
    input wire [           31:0] cfg_lock_ph_thr,
    input wire [           31:0] cfg_unlock_ph_thr,
    input wire [           31:0] cfg_lock_ofs_thr,
    input wire [           31:0] cfg_unlock_ofs_thr,
    input wire [            7:0] cfg_lock_cnt,
    input wire [           31:0] cfg_align_thr,
    input wire [           31:0] cfg_unalign_thr,
    input wire [           15:0] cfg_exch_timeout,
    // Not needed, because a FREQ_KP change is found against the kept gain
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                   commit_applied,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   commit_handover,

    output wire epoch,

    input wire [  `MTO_PH_W*NUM_PORTS-1:0] ph,
    input wire [            NUM_PORTS-1:0] ph_ok,
    input wire [            NUM_PORTS-1:0] ph_sample,
    input wire [`MTO_FDET_W*NUM_PORTS-1:0] s_fdet,
    input wire [            NUM_PORTS-1:0] s_fdet_valid,
    input wire [            NUM_PORTS-1:0] in_range,
    input wire [            NUM_PORTS-1:0] stopped,
    input wire [            NUM_PORTS-1:0] link,
    input wire [                     31:0] tod_res,
    input wire                             s_ofs_valid,
    input wire [           `MTO_OFS_W-1:0] s_ofs,

    output wire                    m_slew_valid,
    output wire [ `MTO_SLEW_W-1:0] m_slew_add,
    output wire                    m_align_valid,
    output wire [`MTO_ALIGN_W-1:0] m_align_move,
    output wire                    m_trim_valid,
    output wire [ `MTO_TRIM_W-1:0] m_trim,
    output wire                    exch_reseed,

    output wire                  m_ffw_valid,
    input  wire                  m_ffw_ready,
    output wire [`MTO_FFW_W-1:0] m_ffw_data,

    output wire [            2:0] sts_servo_state,
    output wire                   sts_locked,
    output wire                   sts_aligned,
    output wire                   sts_ref_ok,
    output wire [ `MTO_FFW_W-1:0] sts_ffw,
    output wire [`MTO_TRIM_W-1:0] sts_trim,
    output wire [           31:0] sts_phase_err,
    output wire [           31:0] sts_residue,
    output wire                   sts_switchover
);

  localparam N = DDMTD_LOG2N;
  localparam PH_W = `MTO_PH_W;
  localparam FDET_W = `MTO_FDET_W;
  localparam FFW_W = `MTO_FFW_W;
  localparam TRIM_W = `MTO_TRIM_W;
  localparam OFS_W = `MTO_OFS_W;
  localparam SLEW_W = `MTO_SLEW_W;
  localparam ALIGN_W = `MTO_ALIGN_W;
  localparam GAIN_W = `MTO_GAIN_W;

  localparam [`MTO_ST_W-1:0] ST_FREE = `MTO_ST_FREE;
  localparam [`MTO_ST_W-1:0] ST_FLL = `MTO_ST_FLL;
  localparam [`MTO_ST_W-1:0] ST_PLL = `MTO_ST_PLL;
  localparam [`MTO_ST_W-1:0] ST_HOLD = `MTO_ST_HOLD;

  // Update sequence, in cycles after the epoch cycle. The switchover is known
  // from cycle 2, so the first product, of the phase error, starts in cycle 3.
  localparam SEQ_W = 7;
  localparam SEQ_SAMPLED = 1;
  localparam SEQ_MUL_KI = 3;
  localparam SEQ_MUL_KP = 7;
  localparam SEQ_MUL_FLL = 11;
  localparam SEQ_MUL_AL = 15;
  localparam SEQ_MUL_TKI = 19;
  localparam SEQ_MUL_TKP = 23;
  // The transfer products come last. Their I_f chain still settles by cycle 54.
  localparam SEQ_MUL_KP_OLD = 27;
  localparam SEQ_MUL_KP_NEW = 31;
  localparam MUL_LAT = 8;
  localparam SEQ_COMMIT = 63;

  // Handover when |fdet| < 2^(37-N)
  localparam HANDOVER_LOG2 = 37 - N;

  localparam [31:0] CAP_LIMIT = 32'h7FFF_FFFF;

  // An FFW change per epoch is within FFW_DMAX, so 33 bits signed
  localparam STEP_W = 33;

  // Time the epochs

  reg [N-1:0] epoch_cnt_reg;
  reg         epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      epoch_cnt_reg <= {N{1'b0}};
      epoch_reg     <= 1'b0;
    end else begin
      epoch_cnt_reg <= epoch_cnt_reg + 1'b1;
      epoch_reg     <= &epoch_cnt_reg;
    end
  end

  assign epoch = epoch_reg;

  // Sample the reference port in the epoch cycle

  reg  [       2:0] state_reg;

  wire              pll_mode = state_reg == ST_PLL;
  wire              hold_mode = state_reg == ST_HOLD;

  wire              commit;
  wire [  PH_W-1:0] smp_ph;
  wire [  PH_W-1:0] smp_ph_new;
  wire              smp_ph_ok_old;
  wire              smp_ph_ok;
  wire              smp_ref_ok;
  wire              smp_link_ok;
  wire [      31:0] smp_res;
  wire [FDET_W-1:0] smp_fdet;
  wire              smp_fdet_new;
  wire [ OFS_W-1:0] smp_ofs;
  wire              smp_ofs_new;
  wire              ref_lost;
  wire              ref_change;
  wire              switchover;

  mto_servo_ref #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ref (
      .clk             (clk),
      .rst             (rst),
      .epoch           (epoch_reg),
      .commit          (commit),
      .pll_mode        (pll_mode),
      .cfg_servo_en    (cfg_servo_en),
      .cfg_ref_port    (cfg_ref_port),
      .cfg_time_en     (cfg_time_en),
      .cfg_exch_timeout(cfg_exch_timeout),
      .commit_handover (commit_handover),
      .ph              (ph),
      .ph_ok           (ph_ok),
      .ph_sample       (ph_sample),
      .s_fdet          (s_fdet),
      .s_fdet_valid    (s_fdet_valid),
      .in_range        (in_range),
      .stopped         (stopped),
      .link            (link),
      .tod_res         (tod_res),
      .s_ofs_valid     (s_ofs_valid),
      .s_ofs           (s_ofs),
      .smp_ph          (smp_ph),
      .smp_ph_new      (smp_ph_new),
      .smp_ph_ok_old   (smp_ph_ok_old),
      .smp_ph_ok       (smp_ph_ok),
      .smp_ref_ok      (smp_ref_ok),
      .smp_link_ok     (smp_link_ok),
      .smp_res         (smp_res),
      .smp_fdet        (smp_fdet),
      .smp_fdet_new    (smp_fdet_new),
      .smp_ofs         (smp_ofs),
      .smp_ofs_new     (smp_ofs_new),
      .ref_lost        (ref_lost),
      .ref_change      (ref_change),
      .switchover      (switchover)
  );

  // Count the update sequence

  reg [SEQ_W-1:0] seq_reg;

  always @(posedge clk) begin
    if (rst) begin
      seq_reg <= {SEQ_W{1'b0}};
    end else if (epoch_reg) begin
      seq_reg <= SEQ_SAMPLED;
    end else if (seq_reg == SEQ_COMMIT) begin
      seq_reg <= {SEQ_W{1'b0}};
    end else if (seq_reg != {SEQ_W{1'b0}}) begin
      seq_reg <= seq_reg + 1'b1;
    end
  end

  assign commit = seq_reg == SEQ_COMMIT;

  // Loop registers

  reg  [               FFW_W-1:0] ffw_reg;
  reg  [                    63:0] freq_int_reg;
  reg  [                PH_W-1:0] setpoint_reg;
  reg  [                    63:0] time_int_reg;
  reg  [              TRIM_W-1:0] trim_reg;
  reg  [               OFS_W-1:0] ofs_last_reg;
  reg  [                PH_W-1:0] prop_err_reg;
  reg  [              GAIN_W-1:0] prop_kp_reg;

  wire                            locked;
  wire                            aligned;
  wire [               FFW_W-1:0] ffw_avg;
  wire [              TRIM_W-1:0] trim_hold;

  // Form the errors. These and the loop terms below run freely and settle
  // long before the commit, because their operands hold from the sampling on.

  reg  [                PH_W-1:0] err_reg;
  reg  [               OFS_W-1:0] ofs_cur_reg;
  reg                             fdet_small_reg;

  wire [FDET_W-HANDOVER_LOG2-1:0] fdet_high = smp_fdet[FDET_W-1:HANDOVER_LOG2];
  wire [       HANDOVER_LOG2-1:0] fdet_low = smp_fdet[HANDOVER_LOG2-1:0];

  always @(posedge clk) begin
    // Take the phase error and offset. A switchover away from a port without a
    // valid phase keeps the error of the last phase-locked update, as its rebase does.
    if (switchover && !smp_ph_ok_old) begin
      err_reg <= prop_err_reg;
    end else begin
      err_reg <= setpoint_reg - smp_ph;
    end
    ofs_cur_reg <= smp_ofs_new ? smp_ofs : ofs_last_reg;
  end

  // Compare fdet with the handover threshold
  always @(posedge clk) begin
    if (rst) begin
      fdet_small_reg <= 1'b0;
    end else begin
      fdet_small_reg <= (fdet_high == {(FDET_W-HANDOVER_LOG2){1'b0}}) ||
                        ((fdet_high == {(FDET_W-HANDOVER_LOG2){1'b1}}) &&
                         (fdet_low != {HANDOVER_LOG2{1'b0}}));
    end
  end

  wire              hold_exit = hold_mode && smp_ref_ok && smp_ph_ok;
  wire              hold_move = (pll_mode && ref_lost) || (hold_mode && !hold_exit);

  // Apply gains through the shared multiplier

  reg               mul_start;
  reg  [      63:0] mul_operand;
  reg  [GAIN_W-1:0] mul_gain;
  wire              mul_valid;
  wire [      63:0] mul_result;

  always @* begin
    mul_start   = 1'b1;
    mul_operand = {{(64-PH_W){err_reg[PH_W-1]}}, err_reg};
    mul_gain    = cfg_freq_ki;
    case (seq_reg)
      SEQ_MUL_KI: begin
      end
      SEQ_MUL_KP: begin
        mul_gain = cfg_freq_kp;
      end
      SEQ_MUL_FLL: begin
        mul_operand = {{(64-FDET_W){smp_fdet[FDET_W-1]}}, smp_fdet};
        mul_gain    = cfg_fll_gain;
      end
      SEQ_MUL_AL: begin
        mul_operand = {{32{smp_res[31]}}, smp_res};
        mul_gain    = cfg_align_gain;
      end
      SEQ_MUL_TKI: begin
        mul_operand = ofs_cur_reg;
        mul_gain    = cfg_time_ki;
      end
      SEQ_MUL_TKP: begin
        mul_operand = ofs_cur_reg;
        mul_gain    = cfg_time_kp;
      end
      SEQ_MUL_KP_OLD: begin
        mul_operand = {{(64 - PH_W) {prop_err_reg[PH_W-1]}}, prop_err_reg};
        mul_gain    = prop_kp_reg;
      end
      SEQ_MUL_KP_NEW: begin
        mul_operand = {{(64 - PH_W) {prop_err_reg[PH_W-1]}}, prop_err_reg};
        mul_gain    = cfg_freq_kp;
      end
      default: begin
        mul_start = 1'b0;
      end
    endcase
  end

  mto_servo_mul u_mul (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (mul_start),
      .s_operand(mul_operand),
      .s_gain   (mul_gain),
      .m_valid  (mul_valid),
      .m_result (mul_result)
  );

  reg [63:0] gain_ki_reg;
  reg [63:0] gain_kp_reg;
  reg [63:0] gain_fll_reg;
  reg [63:0] gain_align_reg;
  reg [63:0] gain_tki_reg;
  reg [63:0] gain_tkp_reg;
  reg [63:0] gain_kp_old_reg;
  reg [63:0] gain_kp_new_reg;

  always @(posedge clk) begin
    if (mul_valid) begin
      case (seq_reg)
        SEQ_MUL_KI + MUL_LAT:  gain_ki_reg    <= mul_result;
        SEQ_MUL_KP + MUL_LAT:  gain_kp_reg    <= mul_result;
        SEQ_MUL_FLL + MUL_LAT: gain_fll_reg   <= mul_result;
        SEQ_MUL_AL + MUL_LAT:  gain_align_reg <= mul_result;
        SEQ_MUL_TKI + MUL_LAT: gain_tki_reg   <= mul_result;
        SEQ_MUL_TKP + MUL_LAT: gain_tkp_reg   <= mul_result;
        SEQ_MUL_KP_OLD + MUL_LAT: gain_kp_old_reg <= mul_result;
        SEQ_MUL_KP_NEW + MUL_LAT: gain_kp_new_reg <= mul_result;
        default: ;
      endcase
    end
  end

  // Form the frequency loop terms

  wire [63:0] ffw_wide = {{(64 - FFW_W) {ffw_reg[FFW_W-1]}}, ffw_reg};
  wire [63:0] ffw_avg_wide = {{(64 - FFW_W) {ffw_avg[FFW_W-1]}}, ffw_avg};
  wire [63:0] freq_try;
  wire [63:0] ffw_raw;
  reg  [63:0] raw_a;
  reg  [63:0] raw_b;

  // Holdover aims at ffw_avg through the same limits
  always @* begin
    if (hold_move) begin
      raw_a = ffw_avg_wide;
      raw_b = 64'd0;
    end else if (pll_mode) begin
      raw_a = gain_kp_reg;
      raw_b = freq_try;
    end else begin
      raw_a = ffw_wide;
      raw_b = gain_fll_reg;
    end
  end

  wire [63:0] freq_diff;
  wire [63:0] freq_base;

  // Form the gain change transfer, gain(kp_p, e_p) - gain(FREQ_KP, e_p)
  mto_servo_add u_add_diff (
      .clk(clk),
      .a  (gain_kp_old_reg),
      .b  (gain_kp_new_reg),
      .sub(1'b1),
      .y  (freq_diff)
  );

  // Move the integral by the transfer (I_f + d_f)
  mto_servo_add u_add_move (
      .clk(clk),
      .a  (freq_int_reg),
      .b  (freq_diff),
      .sub(1'b0),
      .y  (freq_base)
  );

  // Add the integral step (I_f + k_f)
  mto_servo_add u_add_int (
      .clk(clk),
      .a  (freq_base),
      .b  (gain_ki_reg),
      .sub(1'b0),
      .y  (freq_try)
  );

  // Add the proportional term, the FLL step or the holdover target
  mto_servo_add u_add_raw (
      .clk(clk),
      .a  (raw_a),
      .b  (raw_b),
      .sub(1'b0),
      .y  (ffw_raw)
  );

  // Limit FFW range and rate
  wire [30:0] ffw_cap_mant = cfg_ffw_max[31] ? CAP_LIMIT[30:0] : cfg_ffw_max[30:0];
  wire signed [64:0] ffw_cap = {26'd0, ffw_cap_mant, 8'd0};
  wire signed [64:0] ffw_raw_wide = {ffw_raw[63], ffw_raw};
  wire signed [41:0] ffw_dmax = {10'd0, cfg_ffw_dmax};

  reg signed [FFW_W:0] ffw_lim_reg;
  reg signed [FFW_W+1:0] ffw_step_reg;
  reg signed [STEP_W-1:0] ffw_step_lim_reg;
  reg [FFW_W-1:0] ffw_new_reg;
  reg freq_hold_reg;

  // The new FFW lies between ffw and ffw_lim, so the low bits of the sum are exact
  wire [FFW_W-1:0]        ffw_new_sum  = ffw_reg +
      {{(FFW_W-STEP_W){ffw_step_lim_reg[STEP_W-1]}}, ffw_step_lim_reg};
  wire signed [64:0] ffw_new_ext = {{(65 - FFW_W) {ffw_new_reg[FFW_W-1]}}, ffw_new_reg};
  wire ki_pos = !gain_ki_reg[63] && (gain_ki_reg != 64'd0);
  wire ki_neg = gain_ki_reg[63];

  always @(posedge clk) begin
    // Clamp to the FFW range
    if (ffw_raw_wide > ffw_cap) begin
      ffw_lim_reg <= ffw_cap[FFW_W:0];
    end else if (ffw_raw_wide < -ffw_cap) begin
      ffw_lim_reg <= -ffw_cap[FFW_W:0];
    end else begin
      ffw_lim_reg <= ffw_raw_wide[FFW_W:0];
    end

    // Clamp the step to FFW_DMAX
    ffw_step_reg <= {ffw_lim_reg[FFW_W], ffw_lim_reg} - {{2{ffw_reg[FFW_W-1]}}, ffw_reg};
    if (ffw_step_reg > ffw_dmax) begin
      ffw_step_lim_reg <= ffw_dmax[STEP_W-1:0];
    end else if (ffw_step_reg < -ffw_dmax) begin
      ffw_step_lim_reg <= -ffw_dmax[STEP_W-1:0];
    end else begin
      ffw_step_lim_reg <= ffw_step_reg[STEP_W-1:0];
    end
    ffw_new_reg <= ffw_new_sum;
  end

  // Hold the integral when the clamp opposes it
  always @(posedge clk) begin
    if (rst) begin
      freq_hold_reg <= 1'b0;
    end else begin
      freq_hold_reg <= (ffw_new_ext != ffw_raw_wide) &&
                       ((ki_pos && (ffw_raw_wide > ffw_new_ext)) ||
                        (ki_neg && (ffw_raw_wide < ffw_new_ext)));
    end
  end

  // Clamp the alignment move

  wire        [       31:0] align_cap = cfg_align_max[31] ? CAP_LIMIT : cfg_align_max;
  wire signed [       64:0] align_cap_wide = {33'd0, align_cap};
  wire signed [       64:0] gain_align_wide = {gain_align_reg[63], gain_align_reg};

  reg         [ALIGN_W-1:0] align_reg;

  always @(posedge clk) begin
    if (gain_align_wide > align_cap_wide) begin
      align_reg <= align_cap;
    end else if (gain_align_wide < -align_cap_wide) begin
      align_reg <= -align_cap;
    end else begin
      align_reg <= gain_align_reg[ALIGN_W-1:0];
    end
  end

  // Form the time loop terms

  wire        [63:0] time_try;
  wire        [30:0] trim_cap_mant = cfg_trim_max[31] ? CAP_LIMIT[30:0] : cfg_trim_max[30:0];
  wire signed [64:0] trim_cap = {26'd0, trim_cap_mant, 8'd0};
  wire signed [64:0] time_try_wide = {time_try[63], time_try};
  wire signed [63:0] gain_tkp = gain_tkp_reg;
  wire        [31:0] slew_neg = -gain_tkp_reg[31:0];

  // Step the time integral (I_t - k_t)
  mto_servo_add u_add_time (
      .clk(clk),
      .a  (time_int_reg),
      .b  (gain_tki_reg),
      .sub(1'b1),
      .y  (time_try)
  );

  reg [TRIM_W-1:0] trim_new_reg;
  reg              time_hold_reg;
  reg [SLEW_W-1:0] slew_new_reg;

  always @(posedge clk) begin
    // Clamp to the trim limit
    if (time_try_wide > trim_cap) begin
      trim_new_reg <= trim_cap[TRIM_W-1:0];
    end else if (time_try_wide < -trim_cap) begin
      trim_new_reg <= -trim_cap[TRIM_W-1:0];
    end else begin
      trim_new_reg <= time_try_wide[TRIM_W-1:0];
    end

    // Saturate the slew, -gain(TIME_KP, o) x 2^32
    if (gain_tkp <= -64'sh8000_0000) begin
      slew_new_reg <= 64'h7FFF_FFFF_FFFF_FFFF;
    end else if (gain_tkp > 64'sh8000_0000) begin
      slew_new_reg <= 64'h8000_0000_0000_0000;
    end else begin
      slew_new_reg <= {slew_neg, 32'd0};
    end
  end

  // Hold I_t when the trim clamp acts in the update direction
  always @(posedge clk) begin
    if (rst) begin
      time_hold_reg <= 1'b0;
    end else if (time_try_wide > trim_cap) begin
      time_hold_reg <= gain_tki_reg[63];
    end else if (time_try_wide < -trim_cap) begin
      time_hold_reg <= !gain_tki_reg[63] && (gain_tki_reg != 64'd0);
    end else begin
      time_hold_reg <= 1'b0;
    end
  end

  // Decide the update

  wire servo_on = cfg_servo_en;
  wire go_free = !servo_on;
  wire go_fll = servo_on && (state_reg == ST_FREE);
  // The FLL pulls in from outside the DDMTD range, so it needs only a running link
  wire fll_ready = smp_link_ok && smp_fdet_new;
  wire handover = servo_on && (state_reg == ST_FLL) && fll_ready && fdet_small_reg && smp_ph_ok;
  wire fll_update = servo_on && (state_reg == ST_FLL) && fll_ready && !handover;
  wire restart = servo_on && (pll_mode || hold_mode) && ref_change && !switchover;
  wire pll_keep = servo_on && pll_mode && !restart;
  wire pll_update = pll_keep && !ref_lost && smp_ph_ok;
  wire hold_enter = pll_keep && ref_lost;
  wire hold_stay = servo_on && hold_mode && !restart && !hold_exit;
  wire hold_leave = servo_on && hold_exit && !restart;
  wire time_update = pll_update && cfg_time_en && smp_ofs_new;
  wire align_update = pll_update && cfg_align_en;

  // Rebase and align the setpoint

  reg [PH_W-1:0] rebase_reg;
  reg [PH_W-1:0] setpoint_base_reg;
  reg [PH_W-1:0] setpoint_new_reg;

  always @(posedge clk) begin
    // Rebase by ph[r] - ph[r_old], both of the epoch cycle. Without a valid
    // phase on the old port the rebase keeps the error of the last phase-locked update.
    if (!switchover) begin
      rebase_reg <= {PH_W{1'b0}};
    end else if (smp_ph_ok_old) begin
      rebase_reg <= smp_ph_new - smp_ph;
    end else begin
      rebase_reg <= smp_ph_new + prop_err_reg - setpoint_reg;
    end
    setpoint_base_reg <= setpoint_reg + rebase_reg;
    setpoint_new_reg  <= setpoint_base_reg + (align_update ? align_reg : 32'd0);
  end

  // Track lock and holdover values

  mto_servo_lock u_lock (
      .clk               (clk),
      .rst               (rst),
      .cfg_time_en       (cfg_time_en),
      .cfg_lock_ph_thr   (cfg_lock_ph_thr),
      .cfg_unlock_ph_thr (cfg_unlock_ph_thr),
      .cfg_lock_ofs_thr  (cfg_lock_ofs_thr),
      .cfg_unlock_ofs_thr(cfg_unlock_ofs_thr),
      .cfg_lock_cnt      (cfg_lock_cnt),
      .cfg_align_thr     (cfg_align_thr),
      .cfg_unalign_thr   (cfg_unalign_thr),
      .cfg_trim_max      (cfg_trim_max),
      .commit            (commit),
      .go_free           (go_free),
      .pll_update        (pll_update),
      .err               (err_reg),
      .ofs_cur           (ofs_cur_reg),
      .res               (smp_res),
      .ffw_new           (ffw_new_reg),
      .trim_next         (time_update ? trim_new_reg : trim_reg),
      .locked            (locked),
      .aligned           (aligned),
      .ffw_avg           (ffw_avg),
      .trim_hold         (trim_hold)
  );

  // Commit at the end of the sequence

  reg               slew_valid_reg;
  reg [ SLEW_W-1:0] slew_add_reg;
  reg               align_valid_reg;
  reg [ALIGN_W-1:0] align_move_reg;
  reg               trim_valid_reg;
  reg               reseed_reg;
  reg               switchover_reg;
  reg               ref_ok_reg;
  reg [   PH_W-1:0] phase_err_reg;
  reg [       31:0] residue_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= ST_FREE;
      ffw_reg         <= {FFW_W{1'b0}};
      freq_int_reg    <= 64'd0;
      setpoint_reg    <= {PH_W{1'b0}};
      time_int_reg    <= 64'd0;
      trim_reg        <= {TRIM_W{1'b0}};
      ofs_last_reg    <= {OFS_W{1'b0}};
      slew_valid_reg  <= 1'b0;
      slew_add_reg    <= {SLEW_W{1'b0}};
      align_valid_reg <= 1'b0;
      align_move_reg  <= {ALIGN_W{1'b0}};
      trim_valid_reg  <= 1'b0;
      reseed_reg      <= 1'b0;
      switchover_reg  <= 1'b0;
      ref_ok_reg      <= 1'b0;
      phase_err_reg   <= {PH_W{1'b0}};
      residue_reg     <= 32'd0;
      prop_err_reg    <= {PH_W{1'b0}};
      prop_kp_reg     <= {GAIN_W{1'b0}};
    end else begin
      slew_valid_reg  <= commit && time_update;
      align_valid_reg <= commit && align_update;
      trim_valid_reg  <= commit;
      reseed_reg      <= commit && (handover || hold_leave || restart);
      switchover_reg  <= commit && servo_on && switchover;

      if (commit) begin
        ofs_last_reg <= ofs_cur_reg;
        ref_ok_reg   <= smp_ref_ok;
        residue_reg  <= smp_res;

        // Every update that stays in PLL or enters HOLD from it keeps the
        // rebased setpoint
        if (pll_keep) begin
          setpoint_reg <= setpoint_new_reg;
        end

        // Update state and frequency loop
        if (go_free) begin
          state_reg    <= ST_FREE;
          ffw_reg      <= {FFW_W{1'b0}};
          freq_int_reg <= 64'd0;
          setpoint_reg <= {PH_W{1'b0}};
          time_int_reg <= 64'd0;
          trim_reg     <= {TRIM_W{1'b0}};
          prop_err_reg <= {PH_W{1'b0}};
          prop_kp_reg  <= {GAIN_W{1'b0}};
        end else if (go_fll || restart) begin
          state_reg <= ST_FLL;
        end else if (handover) begin
          state_reg    <= ST_PLL;
          setpoint_reg <= smp_ph;
          freq_int_reg <= ffw_wide;
          prop_err_reg <= {PH_W{1'b0}};
          prop_kp_reg  <= cfg_freq_kp;
        end else if (fll_update) begin
          ffw_reg <= ffw_new_reg;
        end else if (pll_update) begin
          ffw_reg       <= ffw_new_reg;
          phase_err_reg <= err_reg;
          prop_err_reg  <= err_reg;
          prop_kp_reg   <= cfg_freq_kp;

          // A held integrator still keeps the gain change transfer
          if (freq_hold_reg) begin
            freq_int_reg <= freq_base;
          end else begin
            freq_int_reg <= freq_try;
          end
        end else if (hold_enter || hold_stay) begin
          state_reg    <= ST_HOLD;
          ffw_reg      <= ffw_new_reg;
          trim_reg     <= trim_hold;
          time_int_reg <= {{(64 - TRIM_W) {trim_hold[TRIM_W-1]}}, trim_hold};
        end else if (hold_leave) begin
          state_reg <= ST_FLL;
        end

        // Move the alignment
        if (align_update) begin
          align_move_reg <= align_reg;
        end

        // Update the time loop
        if (time_update) begin
          slew_add_reg <= slew_new_reg;
          trim_reg     <= trim_new_reg;
          if (!time_hold_reg) begin
            time_int_reg <= time_try;
          end
        end
      end
    end
  end

  assign m_slew_valid  = slew_valid_reg;
  assign m_slew_add    = slew_add_reg;
  assign m_align_valid = align_valid_reg;
  assign m_align_move  = align_move_reg;
  assign m_trim_valid  = trim_valid_reg;
  assign m_trim        = trim_reg;
  assign exch_reseed   = reseed_reg;

  // Offer the newest FFW whenever the interface is free

  reg  [FFW_W-1:0] ffw_out_reg;
  reg  [FFW_W-1:0] ffw_taken_reg;
  reg              ffw_valid_reg;

  wire             ffw_xfer = ffw_valid_reg && m_ffw_ready;
  wire [FFW_W-1:0] ffw_taken_next = ffw_xfer ? ffw_out_reg : ffw_taken_reg;

  always @(posedge clk) begin
    if (rst) begin
      ffw_out_reg   <= {FFW_W{1'b0}};
      ffw_taken_reg <= {FFW_W{1'b0}};
      ffw_valid_reg <= 1'b0;
    end else begin
      ffw_taken_reg <= ffw_taken_next;
      if (!ffw_valid_reg || m_ffw_ready) begin
        ffw_out_reg   <= ffw_reg;
        ffw_valid_reg <= ffw_reg != ffw_taken_next;
      end
    end
  end

  assign m_ffw_valid     = ffw_valid_reg;
  assign m_ffw_data      = ffw_out_reg;

  // Drive the status

  assign sts_servo_state = state_reg;
  assign sts_locked      = locked;
  assign sts_aligned     = aligned;
  assign sts_ref_ok      = ref_ok_reg;
  assign sts_ffw         = ffw_reg;
  assign sts_trim        = trim_reg;
  assign sts_phase_err   = phase_err_reg;
  assign sts_residue     = residue_reg;
  assign sts_switchover  = switchover_reg;

endmodule
