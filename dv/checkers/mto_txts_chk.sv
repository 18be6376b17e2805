// Marettimo-PTP transmit path checker

`include "mto_defs.vh"

module mto_txts_chk (
    input logic                  clk,
    input logic                  rst,
    input logic [          63:0] s_tx_data,
    input logic [           7:0] s_tx_ctrl,
    input logic [          63:0] m_tx_data,
    input logic [           7:0] m_tx_ctrl,
    input logic [           1:0] pend_reg,
    input logic                  sof,
    input logic [           2:0] sof_lane,
    input logic                  m_rec_valid,
    input logic [`MTO_TXR_W-1:0] m_rec,
    input logic [ `MTO_TS_W-1:0] wrap_ts,
    input logic                  sum_valid_reg
);

  localparam int LAT = `MTO_TX_LAT;
  localparam logic [71:0] IDLE_WORD = {8'hFF, {8{`MTO_XGMII_IDLE}}};

  // Keep the input words and the cycles since the last reset
  int unsigned settle_cnt;
  logic [71:0] in_hist[LAT];

  always_ff @(posedge clk) begin
    if (rst) settle_cnt <= 0;
    else if (settle_cnt < LAT) settle_cnt <= settle_cnt + 1;
    in_hist[0] <= {s_tx_ctrl, s_tx_data};
    for (int k = 1; k < LAT; k++) in_hist[k] <= in_hist[k-1];
  end

  // Every word leaves exactly MTO_TX_LAT cycles after it entered
  a_latency :
  assert property (@(posedge clk) disable iff (rst)
      (settle_cnt == LAT) |-> ({m_tx_ctrl, m_tx_data} == in_hist[LAT-1]));

  a_idle_in_reset :
  assert property (@(posedge clk) rst |=> ({m_tx_ctrl, m_tx_data} == IDLE_WORD));

  // Open frames never exceed the two slots
  a_pend_range :
  assert property (@(posedge clk) disable iff (rst) pend_reg <= 2'd2);

  a_sof_lane :
  assert property (@(posedge clk) disable iff (rst) sof |-> (sof_lane == 3'd0 || sof_lane == 3'd4));

  // Timestamps stay inside the second
  a_slot_ns :
  assert property (@(posedge clk) disable iff (rst)
      sum_valid_reg |-> (wrap_ts[`MTO_TS_NS] < 30'd1_000_000_000));

  logic [`MTO_TS_W-1:0] rec_ts;
  assign rec_ts = m_rec[`MTO_TXR_TS];

  a_rec_ns :
  assert property (@(posedge clk) disable iff (rst)
      m_rec_valid |-> (rec_ts[`MTO_TS_NS] < 30'd1_000_000_000));

endmodule

bind mto_txts mto_txts_chk u_txts_chk (
    .clk          (clk),
    .rst          (rst),
    .s_tx_data    (s_tx_data),
    .s_tx_ctrl    (s_tx_ctrl),
    .m_tx_data    (m_tx_data),
    .m_tx_ctrl    (m_tx_ctrl),
    .pend_reg     (pend_reg),
    .sof          (sof),
    .sof_lane     (sof_lane),
    .m_rec_valid  (m_rec_valid),
    .m_rec        (m_rec),
    .wrap_ts      (wrap_ts),
    .sum_valid_reg(sum_valid_reg)
);
