// Marettimo-PTP exchange port select

`include "mto_defs.vh"

module mto_exch_sel #(
    parameter NUM_PORTS = 4
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire [                     2:0] port,
    input  wire [        32*NUM_PORTS-1:0] cfg_asym,
    input  wire [        32*NUM_PORTS-1:0] cfg_rx_lat,
    input  wire [        32*NUM_PORTS-1:0] cfg_tx_lat,
    input  wire [           NUM_PORTS-1:0] s_rx_valid,
    input  wire [`MTO_RXR_W*NUM_PORTS-1:0] s_rx_rec,
    input  wire [           NUM_PORTS-1:0] s_tx_valid,
    input  wire [`MTO_TXR_W*NUM_PORTS-1:0] s_tx_rec,
    output wire                            m_rx_valid,
    output wire [          `MTO_RXR_W-1:0] m_rx_rec,
    output wire                            m_tx_valid,
    output wire [          `MTO_TXR_W-1:0] m_tx_rec,
    output wire [                    31:0] m_asym,
    output wire [                    31:0] m_rx_lat,
    output wire [                    31:0] m_tx_lat
);

  localparam RXR_W = `MTO_RXR_W;
  localparam TXR_W = `MTO_TXR_W;

  integer             p;

  reg                 rx_valid_reg;
  reg                 rx_valid_next;
  reg     [RXR_W-1:0] rx_rec_reg;
  reg     [RXR_W-1:0] rx_rec_next;
  reg                 tx_valid_reg;
  reg                 tx_valid_next;
  reg     [TXR_W-1:0] tx_rec_reg;
  reg     [TXR_W-1:0] tx_rec_next;
  reg     [     31:0] asym_reg;
  reg     [     31:0] asym_next;
  reg     [     31:0] rx_lat_reg;
  reg     [     31:0] rx_lat_next;
  reg     [     31:0] tx_lat_reg;
  reg     [     31:0] tx_lat_next;

  // Select the records, asymmetry and latencies of one port
  always @* begin
    rx_valid_next = 1'b0;
    rx_rec_next   = rx_rec_reg;
    tx_valid_next = 1'b0;
    tx_rec_next   = tx_rec_reg;
    asym_next     = asym_reg;
    rx_lat_next   = rx_lat_reg;
    tx_lat_next   = tx_lat_reg;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if ({29'd0, port} == p) begin
        rx_valid_next = s_rx_valid[p];
        tx_valid_next = s_tx_valid[p];
        asym_next     = cfg_asym[32*p+:32];
        rx_lat_next   = cfg_rx_lat[32*p+:32];
        tx_lat_next   = cfg_tx_lat[32*p+:32];
        if (s_rx_valid[p]) begin
          rx_rec_next = s_rx_rec[RXR_W*p+:RXR_W];
        end
        if (s_tx_valid[p]) begin
          tx_rec_next = s_tx_rec[TXR_W*p+:TXR_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rx_valid_reg <= 1'b0;
      tx_valid_reg <= 1'b0;
    end else begin
      rx_valid_reg <= rx_valid_next;
      tx_valid_reg <= tx_valid_next;
    end
    rx_rec_reg <= rx_rec_next;
    tx_rec_reg <= tx_rec_next;
    asym_reg   <= asym_next;
    rx_lat_reg <= rx_lat_next;
    tx_lat_reg <= tx_lat_next;
  end

  assign m_rx_valid = rx_valid_reg;
  assign m_rx_rec   = rx_rec_reg;
  assign m_tx_valid = tx_valid_reg;
  assign m_tx_rec   = tx_rec_reg;
  assign m_asym     = asym_reg;
  assign m_rx_lat   = rx_lat_reg;
  assign m_tx_lat   = tx_lat_reg;

endmodule
