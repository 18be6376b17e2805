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
    input  wire                            cfg_cand_en,
    input  wire [                     2:0] cfg_cand_port,
    input  wire [                    79:0] cfg_cand_master_id,
    input  wire [                    15:0] cfg_exch_timeout,
    input  wire [        32*NUM_PORTS-1:0] cfg_rx_lat,
    input  wire [        32*NUM_PORTS-1:0] cfg_tx_lat,
    input  wire                            epoch,
    input  wire                            tod_step,
    input  wire                            reseed,
    input  wire [           NUM_PORTS-1:0] s_rx_valid,
    input  wire [`MTO_RXR_W*NUM_PORTS-1:0] s_rx_rec,
    input  wire [           NUM_PORTS-1:0] s_tx_valid,
    input  wire [`MTO_TXR_W*NUM_PORTS-1:0] s_tx_rec,
    output wire                            m_ofs_valid,
    output wire [          `MTO_OFS_W-1:0] m_ofs,
    output wire [                    63:0] sts_ofs,
    output wire [                    31:0] sts_mpd,
    output wire                            sts_ofs_big,
    output wire [                    31:0] sts_big_sec,
    output wire [                    31:0] sts_big_ns,
    output wire [                     9:0] cnt_inc,
    output wire                            m_cand_ofs_valid,
    output wire                            sts_cand_valid,
    output wire [                    63:0] sts_cand_ofs,
    output wire [                    31:0] sts_cand_mpd,
    output wire                            sts_ref_valid,
    output wire [                     9:0] cand_cnt_inc
);

  localparam RXR_W = `MTO_RXR_W;
  localparam TXR_W = `MTO_TXR_W;
  localparam GEN_W = `MTO_GEN_W;

  reg [GEN_W-1:0] gen_reg;
  reg [      2:0] ref_port_reg;
  reg [      7:0] domain_reg;
  reg [     79:0] master_id_reg;
  reg [     63:0] own_clock_id_reg;
  reg [      2:0] cand_port_reg;
  reg             cand_en_reg;
  reg [     79:0] cand_master_id_reg;
  reg             epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      gen_reg            <= {GEN_W{1'b0}};
      ref_port_reg       <= 3'd0;
      domain_reg         <= 8'd0;
      master_id_reg      <= 80'd0;
      own_clock_id_reg   <= 64'd0;
      cand_port_reg      <= 3'd0;
      cand_en_reg        <= 1'b0;
      cand_master_id_reg <= 80'd0;
      epoch_reg          <= 1'b0;
    end else begin
      gen_reg            <= cfg_gen;
      ref_port_reg       <= cfg_ref_port;
      domain_reg         <= cfg_domain;
      master_id_reg      <= cfg_master_id;
      own_clock_id_reg   <= cfg_own_clock_id;
      cand_port_reg      <= cfg_cand_port;
      cand_en_reg        <= cfg_cand_en;
      cand_master_id_reg <= cfg_cand_master_id;
      epoch_reg          <= epoch;
    end
  end

  // Restart a channel on a new identity or a step, hold the candidate while disabled
  wire gen_change = (cfg_gen != gen_reg);
  // A commanded step moves every later offset, so it restarts both channels like a new identity
  wire shared_change = (cfg_domain != domain_reg) || (cfg_own_clock_id != own_clock_id_reg) ||
                       tod_step;
  wire ref_clear = shared_change || (cfg_ref_port != ref_port_reg) ||
                   (cfg_master_id != master_id_reg);
  wire cand_clear = shared_change || (cfg_cand_port != cand_port_reg) ||
                    (cfg_cand_en != cand_en_reg) || (cfg_cand_master_id != cand_master_id_reg) ||
                    !cfg_cand_en;

  // Carry on across any other generation change
  wire ref_step = gen_change && !ref_clear;
  wire cand_step = gen_change && !cand_clear;
  wire [15:0] ref_port_number = {13'd0, ref_port_reg} + 16'd1;
  wire [15:0] cand_port_number = {13'd0, cand_port_reg} + 16'd1;

  // Reference channel
  wire ref_rx_valid;
  wire [RXR_W-1:0] ref_rx_rec;
  wire ref_tx_valid;
  wire [TXR_W-1:0] ref_tx_rec;
  wire [31:0] ref_asym;
  wire [31:0] ref_rx_lat;
  wire [31:0] ref_tx_lat;

  mto_exch_sel #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ref_sel (
      .clk       (clk),
      .rst       (rst),
      .port      (cfg_ref_port),
      .cfg_asym  (cfg_asym),
      .cfg_rx_lat(cfg_rx_lat),
      .cfg_tx_lat(cfg_tx_lat),
      .s_rx_valid(s_rx_valid),
      .s_rx_rec  (s_rx_rec),
      .s_tx_valid(s_tx_valid),
      .s_tx_rec  (s_tx_rec),
      .m_rx_valid(ref_rx_valid),
      .m_rx_rec  (ref_rx_rec),
      .m_tx_valid(ref_tx_valid),
      .m_tx_rec  (ref_tx_rec),
      .m_asym    (ref_asym),
      .m_rx_lat  (ref_rx_lat),
      .m_tx_lat  (ref_tx_lat)
  );

  mto_exch_chan u_chan (
      .clk             (clk),
      .rst             (rst),
      .clear           (ref_clear),
      .step            (ref_step),
      .reseed          (reseed),
      .cfg_gen         (gen_reg),
      .cfg_domain      (cfg_domain),
      .cfg_master_id   (cfg_master_id),
      .cfg_own_id      ({cfg_own_clock_id, ref_port_number}),
      .cfg_asym        (ref_asym),
      .cfg_rx_lat      (ref_rx_lat),
      .cfg_tx_lat      (ref_tx_lat),
      .cfg_dly_gate    (cfg_dly_gate),
      .cfg_ofs_gate    (cfg_ofs_gate),
      .cfg_reseed_cnt  (cfg_reseed_cnt),
      .cfg_dly_filt    (cfg_dly_filt),
      .cfg_exch_timeout(cfg_exch_timeout),
      .epoch           (epoch_reg),
      .s_rx_valid      (ref_rx_valid),
      .s_rx_rec        (ref_rx_rec),
      .s_tx_valid      (ref_tx_valid),
      .s_tx_rec        (ref_tx_rec),
      .m_ofs_valid     (m_ofs_valid),
      .m_ofs           (m_ofs),
      .sts_ofs         (sts_ofs),
      .sts_mpd         (sts_mpd),
      .sts_ofs_big     (sts_ofs_big),
      .sts_big_sec     (sts_big_sec),
      .sts_big_ns      (sts_big_ns),
      .sts_valid       (sts_ref_valid),
      .cnt_inc         (cnt_inc)
  );

  // Candidate channel
  wire             cand_rx_valid;
  wire [RXR_W-1:0] cand_rx_rec;
  wire             cand_tx_valid;
  wire [TXR_W-1:0] cand_tx_rec;
  wire [     31:0] cand_asym;
  wire [     31:0] cand_rx_lat;
  wire [     31:0] cand_tx_lat;

  mto_exch_sel #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cand_sel (
      .clk       (clk),
      .rst       (rst),
      .port      (cfg_cand_port),
      .cfg_asym  (cfg_asym),
      .cfg_rx_lat(cfg_rx_lat),
      .cfg_tx_lat(cfg_tx_lat),
      .s_rx_valid(s_rx_valid),
      .s_rx_rec  (s_rx_rec),
      .s_tx_valid(s_tx_valid),
      .s_tx_rec  (s_tx_rec),
      .m_rx_valid(cand_rx_valid),
      .m_rx_rec  (cand_rx_rec),
      .m_tx_valid(cand_tx_valid),
      .m_tx_rec  (cand_tx_rec),
      .m_asym    (cand_asym),
      .m_rx_lat  (cand_rx_lat),
      .m_tx_lat  (cand_tx_lat)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  mto_exch_chan u_cand (
      .clk             (clk),
      .rst             (rst),
      .clear           (cand_clear),
      .step            (cand_step),
      .reseed          (1'b0),
      .cfg_gen         (gen_reg),
      .cfg_domain      (cfg_domain),
      .cfg_master_id   (cfg_cand_master_id),
      .cfg_own_id      ({cfg_own_clock_id, cand_port_number}),
      .cfg_asym        (cand_asym),
      .cfg_rx_lat      (cand_rx_lat),
      .cfg_tx_lat      (cand_tx_lat),
      .cfg_dly_gate    (cfg_dly_gate),
      .cfg_ofs_gate    (cfg_ofs_gate),
      .cfg_reseed_cnt  (cfg_reseed_cnt),
      .cfg_dly_filt    (cfg_dly_filt),
      .cfg_exch_timeout(cfg_exch_timeout),
      .epoch           (epoch_reg),
      .s_rx_valid      (cand_rx_valid),
      .s_rx_rec        (cand_rx_rec),
      .s_tx_valid      (cand_tx_valid),
      .s_tx_rec        (cand_tx_rec),
      .m_ofs_valid     (m_cand_ofs_valid),
      .m_ofs           (),
      .sts_ofs         (sts_cand_ofs),
      .sts_mpd         (sts_cand_mpd),
      .sts_ofs_big     (),
      .sts_big_sec     (),
      .sts_big_ns      (),
      .sts_valid       (sts_cand_valid),
      .cnt_inc         (cand_cnt_inc)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
