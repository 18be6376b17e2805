// Servo checkers

`include "mto_defs.vh"

module mto_servo_chk #(
    parameter int DDMTD_LOG2N = 14
) (
    input logic        clk,
    input logic        rst,
    input logic        epoch,
    input logic        slew_valid,
    input logic        align_valid,
    input logic        trim_valid,
    input logic        exch_reseed,
    input logic        m_ffw_valid,
    input logic        m_ffw_ready,
    input logic [39:0] m_ffw_data,
    input logic [ 2:0] sts_servo_state,
    input logic        sts_locked,
    input logic        sts_aligned,
    input logic        sts_switchover,
    input logic [39:0] sts_ffw,
    input logic [31:0] cfg_ffw_dmax,
    input logic [31:0] prop_err,
    input logic [22:0] prop_kp
);

  localparam int UPDATE_LAT = 64;
  localparam logic [2:0] ST_FREE = `MTO_ST_FREE;
  localparam logic [2:0] ST_FLL = `MTO_ST_FLL;
  localparam logic [2:0] ST_PLL = `MTO_ST_PLL;
  localparam logic [2:0] ST_HOLD = `MTO_ST_HOLD;

  // FFW step of the last edge, exactly
  logic        [39:0] ffw_prev;
  logic signed [40:0] ffw_step;
  logic        [40:0] ffw_step_abs;

  // State transitions of the last edge
  logic        [ 2:0] state_prev;
  logic               hold_now;
  logic               hold_entry;
  logic               hold_exit;
  logic               handover;
  logic               restart;

  always_ff @(posedge clk) begin
    ffw_prev   <= sts_ffw;
    state_prev <= sts_servo_state;
  end

  assign hold_now = sts_servo_state == ST_HOLD;
  assign hold_entry = hold_now && state_prev != ST_HOLD;
  assign hold_exit = sts_servo_state == ST_FLL && state_prev == ST_HOLD;
  assign handover = sts_servo_state == ST_PLL && state_prev == ST_FLL;
  assign restart = sts_servo_state == ST_FLL && state_prev == ST_PLL;

  assign ffw_step = $signed({sts_ffw[39], sts_ffw}) - $signed({ffw_prev[39], ffw_prev});
  assign ffw_step_abs = ffw_step[40] ? -ffw_step : ffw_step;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // Epoch is a single-cycle pulse
  a_epoch_pulse :
  assert property (epoch |=> !epoch);

  // FFW held while the PLL has not taken it
  a_ffw_hold :
  assert property (m_ffw_valid && !m_ffw_ready |=> m_ffw_valid && $stable(m_ffw_data));
  a_ffw_known :
  assert property (!$isunknown(m_ffw_valid) && (!m_ffw_valid || !$isunknown(m_ffw_data)));

  // Commands leave only with the update, a fixed time after the epoch
  a_update_time :
  assert property (trim_valid |-> $past(epoch, UPDATE_LAT));
  a_update_pulse :
  assert property (trim_valid |=> !trim_valid);
  a_slew_with_update :
  assert property (slew_valid |-> trim_valid);
  a_align_with_update :
  assert property (align_valid |-> trim_valid);
  a_reseed_with_update :
  assert property (exch_reseed |-> trim_valid && (handover || hold_exit || restart));

  // A switchover keeps the loops in PLL, or enters holdover when the new
  // reference is lost, and never re-seeds the exchange
  a_switchover_with_update :
  assert property (sts_switchover |-> trim_valid && state_prev == ST_PLL && !exch_reseed &&
                   (sts_servo_state == ST_PLL || sts_servo_state == ST_HOLD));
  a_switchover_pulse :
  assert property (sts_switchover |=> !sts_switchover);

  // State codes and status
  a_state_legal :
  assert property (sts_servo_state <= ST_HOLD);

  // Holdover is entered from PLL and left to FLL or FREE
  a_hold_entry :
  assert property (hold_entry |-> state_prev == ST_PLL);
  a_hold_exit :
  assert property (state_prev == ST_HOLD && !hold_now |-> hold_exit || sts_servo_state == ST_FREE);

  // The loops stay still in holdover, and the FFW obeys FFW_DMAX
  a_hold_quiet :
  assert property (hold_now |-> !slew_valid && !align_valid);
  a_hold_ffw_rate :
  assert property (hold_now |-> ffw_step_abs <= {9'd0, $past(cfg_ffw_dmax)});
  a_locked_in_pll :
  assert property (sts_locked |-> sts_servo_state == ST_PLL);
  // The kept proportional error starts from zero in PLL and is clear when free
  a_prop_handover :
  assert property (handover |-> prop_err == 32'd0);
  a_prop_free :
  assert property (sts_servo_state == ST_FREE |-> prop_err == 32'd0 && prop_kp == 23'd0);
  a_aligned_locked :
  assert property (sts_aligned |-> sts_locked);
  a_known :
  assert property (!$isunknown({slew_valid, align_valid, trim_valid, exch_reseed, sts_switchover}));

endmodule

module mto_servo_mul_chk (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic busy
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // A new operand only after the four chunks of the previous one
  a_start_spacing :
  assert property (s_valid |=> !s_valid ##1 !s_valid ##1 !s_valid);
  a_start_idle :
  assert property (s_valid |-> !busy || $past(s_valid, 4));

endmodule

bind mto_servo mto_servo_chk #(
    .DDMTD_LOG2N(DDMTD_LOG2N)
) u_servo_chk (
    .clk            (clk),
    .rst            (rst),
    .epoch          (epoch),
    .slew_valid     (m_slew_valid),
    .align_valid    (m_align_valid),
    .trim_valid     (m_trim_valid),
    .exch_reseed    (exch_reseed),
    .m_ffw_valid    (m_ffw_valid),
    .m_ffw_ready    (m_ffw_ready),
    .m_ffw_data     (m_ffw_data),
    .sts_servo_state(sts_servo_state),
    .sts_locked     (sts_locked),
    .sts_aligned    (sts_aligned),
    .sts_switchover (sts_switchover),
    .sts_ffw        (sts_ffw),
    .cfg_ffw_dmax   (cfg_ffw_dmax),
    .prop_err       (prop_err_reg),
    .prop_kp        (prop_kp_reg)
);

bind mto_servo_mul mto_servo_mul_chk u_servo_mul_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .busy   (busy_reg)
);
