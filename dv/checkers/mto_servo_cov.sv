// Servo functional coverage

`include "mto_defs.vh"

module mto_servo_cov (
    input logic       clk,
    input logic       rst,
    input logic [2:0] state,
    input logic       restart
);

  localparam logic [2:0] FREE = `MTO_ST_FREE;
  localparam logic [2:0] FLL = `MTO_ST_FLL;
  localparam logic [2:0] PLL = `MTO_ST_PLL;
  localparam logic [2:0] HOLD = `MTO_ST_HOLD;

  covergroup cg_servo_arc with function sample (logic [2:0] from, logic [2:0] to, bit by_restart);
    cp_arc: coverpoint {from, to, by_restart} {
      bins free_to_fll = {{FREE, FLL, 1'b0}};
      bins handover = {{FLL, PLL, 1'b0}};
      bins holdover = {{PLL, HOLD, 1'b0}};
      bins holdover_exit = {{HOLD, FLL, 1'b0}};
      bins restart_pll = {{PLL, FLL, 1'b1}};
      bins restart_hold = {{HOLD, FLL, 1'b1}};
      bins fll_to_free = {{FLL, FREE, 1'b0}};
      bins pll_to_free = {{PLL, FREE, 1'b0}};
      bins hold_to_free = {{HOLD, FREE, 1'b0}};
    }
  endgroup

  cg_servo_arc cov_arc = new();

  // Sample every state change with the restart decision of the update
  logic [2:0] state_last;
  logic       restart_last;
  always_ff @(posedge clk) begin
    state_last   <= state;
    restart_last <= restart;
    if (!rst && state != state_last) cov_arc.sample(state_last, state, restart_last);
  end

endmodule

bind mto_servo mto_servo_cov u_servo_cov (
    .clk    (clk),
    .rst    (rst),
    .state  (state_reg),
    .restart(restart)
);

module mto_servo_commit_cov (
    input logic       clk,
    input logic       rst,
    input logic       commit_applied,
    input logic       update,
    input logic [2:0] state,
    input logic       hold_enter,
    input logic       switchover,
    input logic       restart
);

  covergroup cg_servo_commit with function sample (
      logic [2:0] state, bit ref_loss, bit handover, bit by_restart
  );
    cp_state: coverpoint state {
      bins free = {`MTO_ST_FREE};
      bins fll = {`MTO_ST_FLL};
      bins pll = {`MTO_ST_PLL};
      bins hold = {`MTO_ST_HOLD};
    }
    cp_ref_loss: coverpoint ref_loss {bins loss = {1'b1};}
    cp_handover: coverpoint handover {bins handover = {1'b1};}
    cp_restart: coverpoint by_restart {bins restart = {1'b1};}
  endgroup

  cg_servo_commit cov_commit = new();

  // Note each applied commit until the update of its epoch
  logic applied_seen;
  always_ff @(posedge clk) begin
    if (rst) begin
      applied_seen <= 1'b0;
    end else if (update) begin
      applied_seen <= commit_applied;
      if (applied_seen || commit_applied) begin
        cov_commit.sample(state, hold_enter, switchover, restart);
      end
    end else if (commit_applied) begin
      applied_seen <= 1'b1;
    end
  end

endmodule

bind mto_servo mto_servo_commit_cov u_servo_commit_cov (
    .clk           (clk),
    .rst           (rst),
    .commit_applied(commit_applied),
    .update        (commit),
    .state         (state_reg),
    .hold_enter    (hold_enter),
    .switchover    (switchover),
    .restart       (restart)
);
