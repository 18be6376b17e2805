// Marettimo-PTP exchange port select

`include "mto_defs.vh"

module mto_exch_sel #(
    parameter NUM_PORTS = 4
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire [                     2:0] port,
    input  wire [                     7:0] cfg_domain,
    input  wire [          `MTO_GEN_W-1:0] cfg_gen,
    input  wire [          `MTO_PID_W-1:0] cfg_master_id,
    input  wire [          `MTO_PID_W-1:0] cfg_own_id,
    input  wire [        32*NUM_PORTS-1:0] cfg_asym,
    input  wire [        32*NUM_PORTS-1:0] cfg_rx_lat,
    input  wire [        32*NUM_PORTS-1:0] cfg_tx_lat,
    input  wire [           NUM_PORTS-1:0] s_rx_valid,
    input  wire [`MTO_RXR_W*NUM_PORTS-1:0] s_rx_rec,
    input  wire [           NUM_PORTS-1:0] s_tx_valid,
    input  wire [`MTO_TXR_W*NUM_PORTS-1:0] s_tx_rec,
    output wire                            m_rx_used,
    output wire                            m_rx_pass,
    output wire                            m_rx_sync,
    output wire                            m_rx_fup,
    output wire                            m_rx_dresp,
    output wire                            m_rx_two_step,
    output wire [                    15:0] m_rx_seq,
    output wire [                    63:0] m_rx_corr,
    output wire [          `MTO_WTS_W-1:0] m_rx_body,
    output wire [           `MTO_TS_W-1:0] m_rx_ts,
    output wire [        `MTO_PSTEP_W-1:0] m_rx_pstep,
    output wire                            m_tx_used,
    output wire                            m_tx_pass,
    output wire [                    15:0] m_tx_seq,
    output wire [           `MTO_TS_W-1:0] m_tx_ts,
    output wire [        `MTO_PSTEP_W-1:0] m_tx_pstep,
    output wire [                    31:0] m_asym,
    output wire                            m_port_ok,
    output wire [                    31:0] m_rx_lat,
    output wire [                    31:0] m_tx_lat
);

  localparam RXR_W = `MTO_RXR_W;
  localparam TXR_W = `MTO_TXR_W;
  localparam GEN_W = `MTO_GEN_W;
  localparam TS_W = `MTO_TS_W;
  localparam WTS_W = `MTO_WTS_W;
  localparam PSTEP_W = `MTO_PSTEP_W;

  integer             p;

  reg                 port_ok;
  reg                 rx_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [RXR_W-1:0] rx_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                 tx_valid;
  reg     [TXR_W-1:0] tx_rec;
  reg     [     31:0] asym;
  reg     [     31:0] rx_lat;
  reg     [     31:0] tx_lat;

  // Select the records, asymmetry and latencies of one port
  //
  // Data start from port 0 and only the valid bits depend on the port being
  // in range. With one port the two channels then register the same record
  // bits, and synthesis keeps one copy.
  always @* begin
    port_ok  = 1'b0;
    rx_valid = 1'b0;
    tx_valid = 1'b0;
    rx_rec   = s_rx_rec[RXR_W-1:0];
    tx_rec   = s_tx_rec[TXR_W-1:0];
    asym     = cfg_asym[31:0];
    rx_lat   = cfg_rx_lat[31:0];
    tx_lat   = cfg_tx_lat[31:0];
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if ({29'd0, port} == p) begin
        port_ok  = 1'b1;
        rx_valid = s_rx_valid[p];
        tx_valid = s_tx_valid[p];
        rx_rec   = s_rx_rec[RXR_W*p+:RXR_W];
        tx_rec   = s_tx_rec[TXR_W*p+:TXR_W];
        asym     = cfg_asym[32*p+:32];
        rx_lat   = cfg_rx_lat[32*p+:32];
        tx_lat   = cfg_tx_lat[32*p+:32];
      end
    end
  end

  // Judge the records against the configuration of their own cycle
  wire [3:0] rx_type = rx_rec[`MTO_PR_MSG_TYPE];
  wire rx_is_sync = (rx_type == `MTO_MSG_SYNC);
  wire rx_is_fup = (rx_type == `MTO_MSG_FOLLOW_UP);
  wire rx_is_dresp = (rx_type == `MTO_MSG_DELAY_RESP);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] rx_flags = rx_rec[`MTO_PR_FLAGS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GEN_W-1:0] rx_gen = rx_rec[`MTO_RXR_GEN];
  wire [GEN_W-1:0] rx_cfg_gen = rx_rec[`MTO_RXR_CFG_GEN];
  wire rx_pass = (rx_rec[`MTO_PR_DOMAIN] == cfg_domain) && (rx_gen == cfg_gen) &&
                 (rx_cfg_gen == cfg_gen) && (rx_rec[`MTO_PR_SRC_ID] == cfg_master_id) &&
                 (!rx_is_dresp || (rx_rec[`MTO_PR_REQ_ID] == cfg_own_id));
  wire [GEN_W-1:0] tx_gen = tx_rec[`MTO_TXR_GEN];
  wire [GEN_W-1:0] tx_cfg_gen = tx_rec[`MTO_TXR_CFG_GEN];
  wire tx_pass = (tx_rec[`MTO_TXR_DOMAIN] == cfg_domain) && (tx_gen == cfg_gen) &&
                 (tx_cfg_gen == cfg_gen);

  reg rx_used_reg;
  reg rx_pass_reg;
  reg rx_sync_reg;
  reg rx_fup_reg;
  reg rx_dresp_reg;
  reg rx_two_step_reg;
  reg [15:0] rx_seq_reg;
  reg [63:0] rx_corr_reg;
  reg [WTS_W-1:0] rx_body_reg;
  reg [TS_W-1:0] rx_ts_reg;
  reg [PSTEP_W-1:0] rx_pstep_reg;
  reg tx_used_reg;
  reg tx_pass_reg;
  reg [15:0] tx_seq_reg;
  reg [TS_W-1:0] tx_ts_reg;
  reg [PSTEP_W-1:0] tx_pstep_reg;
  reg [31:0] asym_reg;

  always @(posedge clk) begin
    if (rst) begin
      rx_used_reg <= 1'b0;
      tx_used_reg <= 1'b0;
    end else begin
      rx_used_reg <= rx_valid && (rx_is_sync || rx_is_fup || rx_is_dresp);
      tx_used_reg <= tx_valid && (tx_rec[`MTO_TXR_MSG_TYPE] == `MTO_MSG_DELAY_REQ);
    end
    rx_pass_reg     <= rx_pass;
    rx_sync_reg     <= rx_is_sync;
    rx_fup_reg      <= rx_is_fup;
    rx_dresp_reg    <= rx_is_dresp;
    rx_two_step_reg <= rx_flags[`MTO_FLAG_TWO_STEP];
    rx_seq_reg      <= rx_rec[`MTO_PR_SEQ_ID];
    rx_corr_reg     <= rx_rec[`MTO_PR_CORR];
    rx_body_reg     <= rx_rec[`MTO_PR_BODY_TS];
    rx_ts_reg       <= rx_rec[`MTO_RXR_TS];
    rx_pstep_reg    <= rx_rec[`MTO_RXR_PSTEP];
    tx_pass_reg     <= tx_pass;
    tx_seq_reg      <= tx_rec[`MTO_TXR_SEQ_ID];
    tx_ts_reg       <= tx_rec[`MTO_TXR_TS];
    tx_pstep_reg    <= tx_rec[`MTO_TXR_PSTEP];
    asym_reg        <= asym;
  end

  assign m_rx_used     = rx_used_reg;
  assign m_rx_pass     = rx_pass_reg;
  assign m_rx_sync     = rx_sync_reg;
  assign m_rx_fup      = rx_fup_reg;
  assign m_rx_dresp    = rx_dresp_reg;
  assign m_rx_two_step = rx_two_step_reg;
  assign m_rx_seq      = rx_seq_reg;
  assign m_rx_corr     = rx_corr_reg;
  assign m_rx_body     = rx_body_reg;
  assign m_rx_ts       = rx_ts_reg;
  assign m_rx_pstep    = rx_pstep_reg;
  assign m_tx_used     = tx_used_reg;
  assign m_tx_pass     = tx_pass_reg;
  assign m_tx_seq      = tx_seq_reg;
  assign m_tx_ts       = tx_ts_reg;
  assign m_tx_pstep    = tx_pstep_reg;
  assign m_asym        = asym_reg;
  assign m_port_ok     = port_ok;
  assign m_rx_lat      = rx_lat;
  assign m_tx_lat      = tx_lat;

endmodule
