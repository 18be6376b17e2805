// Marettimo-PTP message exchange

`include "mto_defs.vh"

module mto_exch #(
    parameter NUM_PORTS = 4
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire [                     2:0] cfg_ref_port,
    input  wire [                     7:0] cfg_domain,
    input  wire [                    79:0] cfg_master_id,
    input  wire [                    63:0] cfg_own_clock_id,
    input  wire [        32*NUM_PORTS-1:0] cfg_asym,
    input  wire [                    31:0] cfg_dly_gate,
    input  wire [                    31:0] cfg_ofs_gate,
    input  wire [                     7:0] cfg_reseed_cnt,
    input  wire [                     3:0] cfg_dly_filt,
    input  wire [          `MTO_GEN_W-1:0] cfg_gen,
    input  wire                            reseed,
    input  wire [           NUM_PORTS-1:0] s_rx_valid,
    input  wire [`MTO_RXR_W*NUM_PORTS-1:0] s_rx_rec,
    input  wire [           NUM_PORTS-1:0] s_tx_valid,
    input  wire [`MTO_TXR_W*NUM_PORTS-1:0] s_tx_rec,
    output wire                            ofs_valid,
    output wire [          `MTO_OFS_W-1:0] ofs,
    output wire [                    63:0] sts_ofs,
    output wire [                    31:0] sts_mpd,
    output wire                            sts_ofs_big,
    output wire [                    31:0] sts_big_sec,
    output wire [                    31:0] sts_big_ns,
    output wire [                     7:0] cnt_inc
);

  localparam RXR_W = `MTO_RXR_W;
  localparam TXR_W = `MTO_TXR_W;
  localparam GEN_W = `MTO_GEN_W;

  integer             p;

  reg                 rx_valid_reg;
  reg                 rx_valid_next;
  reg     [RXR_W-1:0] rx_rec_reg;
  reg     [RXR_W-1:0] rx_rec_next;
  reg                 tx_valid_reg;
  reg                 tx_valid_next;
  reg     [TXR_W-1:0] tx_rec_reg;
  reg     [TXR_W-1:0] tx_rec_next;
  reg     [GEN_W-1:0] gen_reg;
  reg     [      2:0] ref_port_reg;
  reg     [     31:0] asym_reg;
  reg     [     31:0] asym_next;

  wire                change;
  wire    [     15:0] own_port_number;

  // Select the reference port
  always @* begin
    rx_valid_next = 1'b0;
    rx_rec_next   = rx_rec_reg;
    tx_valid_next = 1'b0;
    tx_rec_next   = tx_rec_reg;
    asym_next     = asym_reg;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if ({29'd0, cfg_ref_port} == p) begin
        rx_valid_next = s_rx_valid[p];
        tx_valid_next = s_tx_valid[p];
        asym_next     = cfg_asym[32*p+:32];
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
      gen_reg      <= {GEN_W{1'b0}};
      ref_port_reg <= 3'd0;
    end else begin
      rx_valid_reg <= rx_valid_next;
      tx_valid_reg <= tx_valid_next;
      gen_reg      <= cfg_gen;
      ref_port_reg <= cfg_ref_port;
    end
    rx_rec_reg <= rx_rec_next;
    tx_rec_reg <= tx_rec_next;
    asym_reg   <= asym_next;
  end

  // Restart the channel on a new generation or reference
  assign change          = (cfg_gen != gen_reg) || (cfg_ref_port != ref_port_reg);
  assign own_port_number = {13'd0, ref_port_reg} + 16'd1;

  mto_exch_chan u_chan (
      .clk           (clk),
      .rst           (rst),
      .clear         (change),
      .reseed        (reseed),
      .cfg_gen       (gen_reg),
      .cfg_domain    (cfg_domain),
      .cfg_master_id (cfg_master_id),
      .cfg_own_id    ({cfg_own_clock_id, own_port_number}),
      .cfg_asym      (asym_reg),
      .cfg_dly_gate  (cfg_dly_gate),
      .cfg_ofs_gate  (cfg_ofs_gate),
      .cfg_reseed_cnt(cfg_reseed_cnt),
      .cfg_dly_filt  (cfg_dly_filt),
      .s_rx_valid    (rx_valid_reg),
      .s_rx_rec      (rx_rec_reg),
      .s_tx_valid    (tx_valid_reg),
      .s_tx_rec      (tx_rec_reg),
      .ofs_valid     (ofs_valid),
      .ofs           (ofs),
      .sts_ofs       (sts_ofs),
      .sts_mpd       (sts_mpd),
      .sts_ofs_big   (sts_ofs_big),
      .sts_big_sec   (sts_big_sec),
      .sts_big_ns    (sts_big_ns),
      .cnt_inc       (cnt_inc)
  );

endmodule
