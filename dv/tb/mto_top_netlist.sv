// Synthesized netlist in place of mto_top

`include "mto_defs.vh"

module mto_top #(
    parameter int NUM_PORTS     = 4,
    parameter int DDMTD_LOG2N   = 14,
    parameter int TS_FIFO_DEPTH = 16
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  hclk,
    input  wire                  hrst,
    input  wire [ NUM_PORTS-1:0] rx_clk,
    input  wire [ NUM_PORTS-1:0] rx_rst,
    input  wire [64*NUM_PORTS-1:0] s_rx_data,
    input  wire [ 8*NUM_PORTS-1:0] s_rx_ctrl,
    output wire [64*NUM_PORTS-1:0] m_rx_data,
    output wire [ 8*NUM_PORTS-1:0] m_rx_ctrl,
    input  wire [64*NUM_PORTS-1:0] s_tx_data,
    input  wire [ 8*NUM_PORTS-1:0] s_tx_ctrl,
    output wire [64*NUM_PORTS-1:0] m_tx_data,
    output wire [ 8*NUM_PORTS-1:0] m_tx_ctrl,
    input  wire [ NUM_PORTS-1:0] link_up,
    input  wire                  s_apb_psel,
    input  wire                  s_apb_penable,
    input  wire                  s_apb_pwrite,
    input  wire [          11:0] s_apb_paddr,
    input  wire [          31:0] s_apb_pwdata,
    input  wire [           3:0] s_apb_pstrb,
    input  wire [           2:0] s_apb_pprot,
    output wire [          31:0] s_apb_prdata,
    output wire                  s_apb_pready,
    output wire                  s_apb_pslverr,
    output wire                  m_ffw_valid,
    input  wire                  m_ffw_ready,
    output wire [          39:0] m_ffw_data,
    output wire                  pps,
    output wire                  per_out,
    output wire                  irq,
    output wire [          47:0] m_tod_sec,
    output wire [          29:0] m_tod_ns,
    output wire [          31:0] m_tod_frac
);

  localparam int P = NUM_PORTS;

  mto_top_netlist u_netlist (.*);

  // Internal nets the testbench reads
  // Synthesis drops the names of the top-level wires, so each is taken from
  // a port of a unit that is kept as hierarchy.
  wire [    `MTO_GEN_W-1:0] cfg_gen = u_netlist.u_regs.cfg_gen;
  wire                      step_valid = u_netlist.u_regs.m_step_valid;
  wire                      epoch = u_netlist.u_regs.epoch;
  wire [          16*P-1:0] cnt_inc_port = u_netlist.u_regs.cnt_inc_port;
  wire [`MTO_LEVEL_W*P-1:0] rx_fifo_level = u_netlist.u_regs.rx_fifo_level;
  wire [`MTO_LEVEL_W*P-1:0] tx_fifo_level = u_netlist.u_regs.tx_fifo_level;
  wire [             P-1:0] ph_ok = u_netlist.u_ddmtd.ph_ok;
  wire [             P-1:0] ph_sample = u_netlist.u_ddmtd.ph_sample;
  wire [             P-1:0] in_range = u_netlist.u_ddmtd.in_range;
  wire [             P-1:0] stopped = u_netlist.u_ddmtd.stopped;
  wire [ `MTO_FDET_W*P-1:0] fdet = u_netlist.u_ddmtd.m_fdet;
  wire [             P-1:0] fdet_valid = u_netlist.u_ddmtd.m_fdet_valid;
  wire                      ofs_valid = u_netlist.u_exch.m_ofs_valid;
  wire [    `MTO_OFS_W-1:0] ofs = u_netlist.u_exch.m_ofs;
  wire [             P-1:0] rx_rec_valid = u_netlist.u_exch.s_rx_valid;
  wire [  `MTO_RXR_W*P-1:0] rx_rec = u_netlist.u_exch.s_rx_rec;
  wire [             P-1:0] tx_rec_valid = u_netlist.u_exch.s_tx_valid;
  wire [  `MTO_TXR_W*P-1:0] tx_rec = u_netlist.u_exch.s_tx_rec;

endmodule
