// Merge functional coverage

`include "mto_defs.vh"

module mto_ddmtd_merge_cov (
    input logic       clk,
    input logic       rst,
    input logic       push,
    input logic       free_index,
    input logic       phase_ok,
    input logic [1:0] phase_top,
    input logic [1:0] slot_hit,
    input logic [1:0] slot_clamp,
    input logic [1:0] class0,
    input logic [1:0] class1,
    input logic       back_half
);

  localparam logic [1:0] C_FALL = 2'd1;

  // Arrival: the copy and the quarter of the cycle the phase lies in
  covergroup cg_ddmtd_arrival with function sample (bit coarse, logic [1:0] quarter);
    cp_class: coverpoint {coarse, quarter} {
      bins fall_first_quarter = {3'b000};
      bins rise_second_quarter = {3'b001};
      bins rise_third_quarter = {3'b010};
      bins fall_last_quarter = {3'b011};
      bins coarse = {[3'b100 : 3'b111]};
    }
  endgroup

  // Merge cycle of an item that took the falling copy
  covergroup cg_ddmtd_fall with function sample (int outcome, bit late_quarter);
    cp_outcome: coverpoint outcome {
      bins same_cycle = {0};
      bins next_cycle = {1};
      bins clamped = {2};
    }
    cp_arrival: coverpoint late_quarter {bins first_quarter = {1'b0}; bins last_quarter = {1'b1};}
    x_outcome_arrival: cross cp_outcome, cp_arrival;
  endgroup

  cg_ddmtd_arrival cov_arrival = new();
  cg_ddmtd_fall    cov_fall = new();

  // Keep the arrival quarter of each queued item
  logic [1:0] quarter_slot;
  logic       index;
  logic [1:0] hit_class;

  assign index     = slot_hit[1];
  assign hit_class = index ? class1 : class0;

  always_ff @(posedge clk) begin
    if (push) quarter_slot[free_index] <= phase_top[1];
    if (!rst && push) cov_arrival.sample(!phase_ok, phase_top);
    if (!rst && |slot_hit && hit_class == C_FALL) begin
      cov_fall.sample(slot_clamp[index] ? 2 : back_half ? 0 : 1, quarter_slot[index]);
    end
  end

endmodule

bind mto_ddmtd_merge mto_ddmtd_merge_cov u_merge_cov (
    .clk       (clk),
    .rst       (rst),
    .push      (push),
    .free_index(free_index),
    .phase_ok  (phase_ok),
    .phase_top (phase[47:46]),
    .slot_hit  (slot_hit),
    .slot_clamp(slot_clamp),
    .class0    (slot_class_reg[0]),
    .class1    (slot_class_reg[1]),
    .back_half (back_reg[31])
);
