// Pending step functional coverage

`include "mto_defs.vh"

module mto_stamp_cov #(
    parameter bit TX = 1'b0
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    rec_valid,
    input logic [             3:0] msg_type,
    input logic [`MTO_PSTEP_W-1:0] pstep
);

  // Record kinds stamped while a pending step is left to drain
  covergroup cg_stamp_pstep with function sample (bit tx, logic [3:0] msg_type);
    cp_kind: coverpoint {tx, msg_type} {
      bins rx_sync = {5'h00};
      bins rx_follow_up = {5'h08};
      bins rx_delay_resp = {5'h09};
      bins tx_sync = {5'h10};
      bins tx_delay_req = {5'h11};
    }
  endgroup

  cg_stamp_pstep cov_pstep = new();

  always_ff @(posedge clk) begin
    if (!rst && rec_valid && pstep != '0) cov_pstep.sample(TX, msg_type);
  end

endmodule

bind mto_rxts mto_stamp_cov #(
    .TX(1'b0)
) u_stamp_cov (
    .clk      (clk),
    .rst      (rst),
    .rec_valid(m_rec_valid),
    .msg_type (m_rec[3:0]),
    .pstep    (m_rec[`MTO_RXR_PSTEP])
);

bind mto_txts mto_stamp_cov #(
    .TX(1'b1)
) u_stamp_cov (
    .clk      (clk),
    .rst      (rst),
    .rec_valid(m_rec_valid),
    .msg_type (m_rec[`MTO_TXR_MSG_TYPE]),
    .pstep    (m_rec[`MTO_TXR_PSTEP])
);
