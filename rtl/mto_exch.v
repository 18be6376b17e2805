// Marettimo-PTP message exchange

`include "mto_defs.vh"

module mto_exch #(
    parameter NUM_PORTS = 4
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire [                     2:0] cfg_ref_port,
    input  wire [                     7:0] cfg_domain,
    input  wire [          `MTO_PID_W-1:0] cfg_master_id,
    input  wire [                    63:0] cfg_own_clock_id,
    input  wire [        32*NUM_PORTS-1:0] cfg_asym,
    input  wire [                    31:0] cfg_dly_gate,
    input  wire [                    31:0] cfg_ofs_gate,
    input  wire [                     7:0] cfg_reseed_cnt,
    input  wire [                     3:0] cfg_dly_filt,
    input  wire [          `MTO_GEN_W-1:0] cfg_gen,
    input  wire                            cfg_cand_en,
    input  wire [                     2:0] cfg_cand_port,
    input  wire [          `MTO_PID_W-1:0] cfg_cand_master_id,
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
    output wire [          `MTO_OFS_W-1:0] sts_ofs,
    output wire [                    31:0] sts_mpd,
    output wire                            sts_ofs_big,
    output wire [                    31:0] sts_big_sec,
    output wire [                    31:0] sts_big_ns,
    output wire [         `MTO_XCNT_W-1:0] cnt_inc,
    output wire                            m_cand_ofs_valid,
    output wire                            sts_cand_valid,
    output wire [          `MTO_OFS_W-1:0] sts_cand_ofs,
    output wire [                    31:0] sts_cand_mpd,
    output wire                            sts_ref_valid,
    output wire [         `MTO_XCNT_W-1:0] cand_cnt_inc
);

  localparam GEN_W = `MTO_GEN_W;
  localparam TS_W = `MTO_TS_W;
  localparam WTS_W = `MTO_WTS_W;
  localparam PSTEP_W = `MTO_PSTEP_W;
  localparam PID_W = `MTO_PID_W;
  localparam CHAN_REF = 1'b0;
  localparam CHAN_CAND = 1'b1;

  // Shared difference results
  wire             diff_valid;
  wire             diff_chan;
  wire             diff_late;
  wire             diff_kind;
  wire             diff_big;
  wire [     63:0] diff_x;

  reg  [GEN_W-1:0] gen_reg;
  reg  [      2:0] ref_port_reg;
  reg  [      7:0] domain_reg;
  reg  [PID_W-1:0] master_id_reg;
  reg  [     63:0] own_clock_id_reg;
  reg  [      2:0] cand_port_reg;
  reg              cand_en_reg;
  reg  [PID_W-1:0] cand_master_id_reg;
  reg              epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      gen_reg            <= {GEN_W{1'b0}};
      ref_port_reg       <= 3'd0;
      domain_reg         <= 8'd0;
      master_id_reg      <= {PID_W{1'b0}};
      own_clock_id_reg   <= 64'd0;
      cand_port_reg      <= 3'd0;
      cand_en_reg        <= 1'b0;
      cand_master_id_reg <= {PID_W{1'b0}};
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
  wire [15:0] ref_port_number = {13'd0, cfg_ref_port} + 16'd1;
  wire [15:0] cand_port_number = {13'd0, cfg_cand_port} + 16'd1;

  // Reference channel
  wire ref_rx_used;
  wire ref_rx_pass;
  wire ref_rx_sync;
  wire ref_rx_fup;
  wire ref_rx_dresp;
  wire ref_rx_two_step;
  wire [15:0] ref_rx_seq;
  wire [63:0] ref_rx_corr;
  wire [WTS_W-1:0] ref_rx_body;
  wire [TS_W-1:0] ref_rx_ts;
  wire [PSTEP_W-1:0] ref_rx_pstep;
  wire ref_tx_used;
  wire ref_tx_pass;
  wire [15:0] ref_tx_seq;
  wire [TS_W-1:0] ref_tx_ts;
  wire [PSTEP_W-1:0] ref_tx_pstep;
  wire [31:0] ref_asym;
  wire ref_port_ok;
  wire [31:0] ref_rx_lat;
  wire [31:0] ref_tx_lat;

  mto_exch_sel #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ref_sel (
      .clk          (clk),
      .rst          (rst),
      .port         (cfg_ref_port),
      .cfg_domain   (cfg_domain),
      .cfg_gen      (cfg_gen),
      .cfg_master_id(cfg_master_id),
      .cfg_own_id   ({cfg_own_clock_id, ref_port_number}),
      .cfg_asym     (cfg_asym),
      .cfg_rx_lat   (cfg_rx_lat),
      .cfg_tx_lat   (cfg_tx_lat),
      .s_rx_valid   (s_rx_valid),
      .s_rx_rec     (s_rx_rec),
      .s_tx_valid   (s_tx_valid),
      .s_tx_rec     (s_tx_rec),
      .m_rx_used    (ref_rx_used),
      .m_rx_pass    (ref_rx_pass),
      .m_rx_sync    (ref_rx_sync),
      .m_rx_fup     (ref_rx_fup),
      .m_rx_dresp   (ref_rx_dresp),
      .m_rx_two_step(ref_rx_two_step),
      .m_rx_seq     (ref_rx_seq),
      .m_rx_corr    (ref_rx_corr),
      .m_rx_body    (ref_rx_body),
      .m_rx_ts      (ref_rx_ts),
      .m_rx_pstep   (ref_rx_pstep),
      .m_tx_used    (ref_tx_used),
      .m_tx_pass    (ref_tx_pass),
      .m_tx_seq     (ref_tx_seq),
      .m_tx_ts      (ref_tx_ts),
      .m_tx_pstep   (ref_tx_pstep),
      .m_asym       (ref_asym),
      .m_port_ok    (ref_port_ok),
      .m_rx_lat     (ref_rx_lat),
      .m_tx_lat     (ref_tx_lat)
  );

  wire ref_pair_valid;
  wire ref_pair_kind;
  wire [95:0] ref_pair_a;
  wire [95:0] ref_pair_b;
  wire [63:0] ref_pair_c1;
  wire [63:0] ref_pair_c2;
  wire [PSTEP_W-1:0] ref_pair_p;
  wire ref_diff_valid;

  mto_exch_chan u_chan (
      .clk             (clk),
      .rst             (rst),
      .clear           (ref_clear),
      .step            (ref_step),
      .reseed          (reseed),
      .cfg_port_ok     (ref_port_ok),
      .cfg_asym        (ref_asym),
      .cfg_rx_lat      (ref_rx_lat),
      .cfg_tx_lat      (ref_tx_lat),
      .cfg_dly_gate    (cfg_dly_gate),
      .cfg_ofs_gate    (cfg_ofs_gate),
      .cfg_reseed_cnt  (cfg_reseed_cnt),
      .cfg_dly_filt    (cfg_dly_filt),
      .cfg_exch_timeout(cfg_exch_timeout),
      .epoch           (epoch_reg),
      .s_rx_used       (ref_rx_used),
      .s_rx_pass       (ref_rx_pass),
      .s_rx_sync       (ref_rx_sync),
      .s_rx_fup        (ref_rx_fup),
      .s_rx_dresp      (ref_rx_dresp),
      .s_rx_two_step   (ref_rx_two_step),
      .s_rx_seq        (ref_rx_seq),
      .s_rx_corr       (ref_rx_corr),
      .s_rx_body       (ref_rx_body),
      .s_rx_ts         (ref_rx_ts),
      .s_rx_pstep      (ref_rx_pstep),
      .s_tx_used       (ref_tx_used),
      .s_tx_pass       (ref_tx_pass),
      .s_tx_seq        (ref_tx_seq),
      .s_tx_ts         (ref_tx_ts),
      .s_tx_pstep      (ref_tx_pstep),
      .m_pair_valid    (ref_pair_valid),
      .m_pair_kind     (ref_pair_kind),
      .m_pair_a        (ref_pair_a),
      .m_pair_b        (ref_pair_b),
      .m_pair_c1       (ref_pair_c1),
      .m_pair_c2       (ref_pair_c2),
      .m_pair_p        (ref_pair_p),
      .s_diff_valid    (ref_diff_valid),
      .s_diff_late     (1'b0),
      .s_diff_kind     (diff_kind),
      .s_diff_big      (diff_big),
      .s_diff_x        (diff_x),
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
  wire cand_rx_used;
  wire cand_rx_pass;
  wire cand_rx_sync;
  wire cand_rx_fup;
  wire cand_rx_dresp;
  wire cand_rx_two_step;
  wire [15:0] cand_rx_seq;
  wire [63:0] cand_rx_corr;
  wire [WTS_W-1:0] cand_rx_body;
  wire [TS_W-1:0] cand_rx_ts;
  wire [PSTEP_W-1:0] cand_rx_pstep;
  wire cand_tx_used;
  wire cand_tx_pass;
  wire [15:0] cand_tx_seq;
  wire [TS_W-1:0] cand_tx_ts;
  wire [PSTEP_W-1:0] cand_tx_pstep;
  wire [31:0] cand_asym;
  wire cand_port_ok;
  wire [31:0] cand_rx_lat;
  wire [31:0] cand_tx_lat;

  mto_exch_sel #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cand_sel (
      .clk          (clk),
      .rst          (rst),
      .port         (cfg_cand_port),
      .cfg_domain   (cfg_domain),
      .cfg_gen      (cfg_gen),
      .cfg_master_id(cfg_cand_master_id),
      .cfg_own_id   ({cfg_own_clock_id, cand_port_number}),
      .cfg_asym     (cfg_asym),
      .cfg_rx_lat   (cfg_rx_lat),
      .cfg_tx_lat   (cfg_tx_lat),
      .s_rx_valid   (s_rx_valid),
      .s_rx_rec     (s_rx_rec),
      .s_tx_valid   (s_tx_valid),
      .s_tx_rec     (s_tx_rec),
      .m_rx_used    (cand_rx_used),
      .m_rx_pass    (cand_rx_pass),
      .m_rx_sync    (cand_rx_sync),
      .m_rx_fup     (cand_rx_fup),
      .m_rx_dresp   (cand_rx_dresp),
      .m_rx_two_step(cand_rx_two_step),
      .m_rx_seq     (cand_rx_seq),
      .m_rx_corr    (cand_rx_corr),
      .m_rx_body    (cand_rx_body),
      .m_rx_ts      (cand_rx_ts),
      .m_rx_pstep   (cand_rx_pstep),
      .m_tx_used    (cand_tx_used),
      .m_tx_pass    (cand_tx_pass),
      .m_tx_seq     (cand_tx_seq),
      .m_tx_ts      (cand_tx_ts),
      .m_tx_pstep   (cand_tx_pstep),
      .m_asym       (cand_asym),
      .m_port_ok    (cand_port_ok),
      .m_rx_lat     (cand_rx_lat),
      .m_tx_lat     (cand_tx_lat)
  );

  wire cand_pair_valid;
  wire cand_pair_kind;
  wire [95:0] cand_pair_a;
  wire [95:0] cand_pair_b;
  wire [63:0] cand_pair_c1;
  wire [63:0] cand_pair_c2;
  wire [PSTEP_W-1:0] cand_pair_p;
  wire cand_diff_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  mto_exch_chan #(
      .PAIR_HOLD(1)
  ) u_cand (
      .clk             (clk),
      .rst             (rst),
      .clear           (cand_clear),
      .step            (cand_step),
      .reseed          (1'b0),
      .cfg_port_ok     (cand_port_ok),
      .cfg_asym        (cand_asym),
      .cfg_rx_lat      (cand_rx_lat),
      .cfg_tx_lat      (cand_tx_lat),
      .cfg_dly_gate    (cfg_dly_gate),
      .cfg_ofs_gate    (cfg_ofs_gate),
      .cfg_reseed_cnt  (cfg_reseed_cnt),
      .cfg_dly_filt    (cfg_dly_filt),
      .cfg_exch_timeout(cfg_exch_timeout),
      .epoch           (epoch_reg),
      .s_rx_used       (cand_rx_used),
      .s_rx_pass       (cand_rx_pass),
      .s_rx_sync       (cand_rx_sync),
      .s_rx_fup        (cand_rx_fup),
      .s_rx_dresp      (cand_rx_dresp),
      .s_rx_two_step   (cand_rx_two_step),
      .s_rx_seq        (cand_rx_seq),
      .s_rx_corr       (cand_rx_corr),
      .s_rx_body       (cand_rx_body),
      .s_rx_ts         (cand_rx_ts),
      .s_rx_pstep      (cand_rx_pstep),
      .s_tx_used       (cand_tx_used),
      .s_tx_pass       (cand_tx_pass),
      .s_tx_seq        (cand_tx_seq),
      .s_tx_ts         (cand_tx_ts),
      .s_tx_pstep      (cand_tx_pstep),
      .m_pair_valid    (cand_pair_valid),
      .m_pair_kind     (cand_pair_kind),
      .m_pair_a        (cand_pair_a),
      .m_pair_b        (cand_pair_b),
      .m_pair_c1       (cand_pair_c1),
      .m_pair_c2       (cand_pair_c2),
      .m_pair_p        (cand_pair_p),
      .s_diff_valid    (cand_diff_valid),
      .s_diff_late     (diff_late),
      .s_diff_kind     (diff_kind),
      .s_diff_big      (diff_big),
      .s_diff_x        (diff_x),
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

  // Share one difference pipeline between the channels
  wire arb_valid;
  wire arb_chan;
  wire arb_late;
  wire arb_kind;
  wire [95:0] arb_a;
  wire [95:0] arb_b;
  wire [63:0] arb_c1;
  wire [63:0] arb_c2;
  wire [PSTEP_W-1:0] arb_p;

  mto_exch_arb u_arb (
      .clk         (clk),
      .rst         (rst),
      .cand_clear  (cand_clear),
      .s_ref_valid (ref_pair_valid),
      .s_ref_kind  (ref_pair_kind),
      .s_ref_a     (ref_pair_a),
      .s_ref_b     (ref_pair_b),
      .s_ref_c1    (ref_pair_c1),
      .s_ref_c2    (ref_pair_c2),
      .s_ref_p     (ref_pair_p),
      .s_cand_valid(cand_pair_valid),
      .s_cand_kind (cand_pair_kind),
      .s_cand_a    (cand_pair_a),
      .s_cand_b    (cand_pair_b),
      .s_cand_c1   (cand_pair_c1),
      .s_cand_c2   (cand_pair_c2),
      .s_cand_p    (cand_pair_p),
      .m_valid     (arb_valid),
      .m_chan      (arb_chan),
      .m_late      (arb_late),
      .m_kind      (arb_kind),
      .m_a         (arb_a),
      .m_b         (arb_b),
      .m_c1        (arb_c1),
      .m_c2        (arb_c2),
      .m_p         (arb_p)
  );

  mto_exch_diff u_diff (
      .clk    (clk),
      .rst    (rst),
      .kill   ({cand_clear, ref_clear}),
      .s_valid(arb_valid),
      .s_chan (arb_chan),
      .s_late (arb_late),
      .s_kind (arb_kind),
      .s_a    (arb_a),
      .s_b    (arb_b),
      .s_c1   (arb_c1),
      .s_c2   (arb_c2),
      .s_p    (arb_p),
      .m_valid(diff_valid),
      .m_chan (diff_chan),
      .m_late (diff_late),
      .m_kind (diff_kind),
      .m_big  (diff_big),
      .m_x    (diff_x)
  );

  assign ref_diff_valid  = diff_valid && (diff_chan == CHAN_REF);
  assign cand_diff_valid = diff_valid && (diff_chan == CHAN_CAND);

endmodule
