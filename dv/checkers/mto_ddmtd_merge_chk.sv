// Merge queue checker

`include "mto_defs.vh"

module mto_ddmtd_merge_chk (
    input logic       clk,
    input logic       rst,
    input logic [5:0] count,
    input logic       sfd_valid,
    input logic       arr_late,
    input logic       push,
    input logic       free_index,
    input logic [1:0] slot_valid,
    input logic [1:0] slot_hit,
    input logic [5:0] slot_base0,
    input logic [5:0] slot_base1
);

  localparam logic [5:0] AGE_MAX = 6'(`MTO_HIST_D + 2);

  // Items must arrive before their merge cycle
  a_not_late :
  assert property (@(posedge clk) disable iff (rst) sfd_valid |-> !arr_late)
  else $error("SFD item arrived after its merge cycle");

  // The queue never overflows
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
    push |-> !slot_valid[free_index] || slot_hit[free_index])
  else $error("merge queue overflow");

  // At most one item leaves per cycle
  a_one_hit :
  assert property (@(posedge clk) disable iff (rst) $onehot0(slot_hit))
  else $error("two queued items due in one cycle");

  // Every queued item leaves by its last merge cycle
  a_slot0_age :
  assert property (@(posedge clk) disable iff (rst) slot_valid[0] |-> 6'(count - slot_base0) <= AGE_MAX)
  else $error("queued item missed its merge cycle");

  a_slot1_age :
  assert property (@(posedge clk) disable iff (rst) slot_valid[1] |-> 6'(count - slot_base1) <= AGE_MAX)
  else $error("queued item missed its merge cycle");

endmodule
