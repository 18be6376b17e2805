// Helper-side sample handshake checker

module mto_ddmtd_phase_chk (
    input logic hclk,
    input logic hrst,
    input logic stage_valid,
    input logic m_valid,
    input logic m_ready
);

  // A word is offered until the crossing takes it
  a_hold :
  assert property (@(posedge hclk) disable iff (hrst) m_valid && !m_ready |=> m_valid)
  else $error("phase word withdrawn before it was taken");

  // A new beat edge never overwrites a word still waiting
  a_no_overwrite :
  assert property (@(posedge hclk) disable iff (hrst) stage_valid |-> !m_valid || m_ready)
  else $error("phase word overwritten before it was taken");

endmodule
