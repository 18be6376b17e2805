// Marettimo-PTP top level

`include "mto_defs.vh"

module mto_top #(
    parameter NUM_PORTS     = 4,
    parameter DDMTD_LOG2N   = 14,
    parameter TS_FIFO_DEPTH = 16
) (
    input wire                 clk,
    input wire                 rst,
    input wire                 hclk,
    input wire                 hrst,
    input wire [NUM_PORTS-1:0] rx_clk,
    input wire [NUM_PORTS-1:0] rx_rst,

    input  wire [64*NUM_PORTS-1:0] s_rx_data,
    input  wire [ 8*NUM_PORTS-1:0] s_rx_ctrl,
    output wire [64*NUM_PORTS-1:0] m_rx_data,
    output wire [ 8*NUM_PORTS-1:0] m_rx_ctrl,
    input  wire [64*NUM_PORTS-1:0] s_tx_data,
    input  wire [ 8*NUM_PORTS-1:0] s_tx_ctrl,
    output wire [64*NUM_PORTS-1:0] m_tx_data,
    output wire [ 8*NUM_PORTS-1:0] m_tx_ctrl,
    input  wire [   NUM_PORTS-1:0] link_up,

    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    output wire                  m_ffw_valid,
    input  wire                  m_ffw_ready,
    output wire [`MTO_FFW_W-1:0] m_ffw_data,

    output wire pps,
    output wire per_out,
    output wire irq,

    output wire [`MTO_SEC_W-1:0] m_tod_sec,
    output wire [ `MTO_NS_W-1:0] m_tod_ns,
    output wire [          31:0] m_tod_frac
);

  localparam P = NUM_PORTS;

  // Active configuration
  wire                      cfg_servo_en;
  wire                      cfg_time_en;
  wire                      cfg_align_en;
  wire [               2:0] cfg_ref_port;
  wire                      cfg_cand_en;
  wire [               2:0] cfg_cand_port;
  wire [              79:0] cfg_cand_master_id;
  wire [               7:0] cfg_domain;
  wire [              79:0] cfg_master_id;
  wire [              63:0] cfg_own_clock_id;
  wire [   `MTO_GAIN_W-1:0] cfg_fll_gain;
  wire [   `MTO_GAIN_W-1:0] cfg_freq_kp;
  wire [   `MTO_GAIN_W-1:0] cfg_freq_ki;
  wire [   `MTO_GAIN_W-1:0] cfg_time_kp;
  wire [   `MTO_GAIN_W-1:0] cfg_time_ki;
  wire [   `MTO_GAIN_W-1:0] cfg_align_gain;
  wire [              31:0] cfg_ffw_max;
  wire [              31:0] cfg_ffw_dmax;
  wire [              31:0] cfg_slew_max;
  wire [              31:0] cfg_align_max;
  wire [              31:0] cfg_trim_max;
  wire [              31:0] cfg_lock_ph_thr;
  wire [              31:0] cfg_unlock_ph_thr;
  wire [              31:0] cfg_lock_ofs_thr;
  wire [              31:0] cfg_unlock_ofs_thr;
  wire [               7:0] cfg_lock_cnt;
  wire [              31:0] cfg_align_thr;
  wire [              31:0] cfg_unalign_thr;
  wire [              31:0] cfg_dly_gate;
  wire [              31:0] cfg_ofs_gate;
  wire [               7:0] cfg_reseed_cnt;
  wire [               3:0] cfg_dly_filt;
  wire [              15:0] cfg_exch_timeout;
  wire [              15:0] cfg_dgl_win;
  wire [               7:0] cfg_one_step_en;
  wire [               7:0] cfg_one_step_norec;
  wire [              23:0] cfg_pps_width;
  wire                      cfg_per_en;
  wire [    `MTO_SEC_W-1:0] cfg_per_start_sec;
  wire [     `MTO_NS_W-1:0] cfg_per_start_ns;
  wire [     `MTO_NS_W-1:0] cfg_per_period;
  wire [              15:0] cfg_per_width;
  wire [          32*P-1:0] cfg_rx_lat;
  wire [          32*P-1:0] cfg_tx_lat;
  wire [          32*P-1:0] cfg_asym;
  wire [    `MTO_GEN_W-1:0] cfg_gen;
  wire                      commit_applied;

  wire                      step_valid;
  wire [    `MTO_SEC_W-1:0] step_sec;
  wire [     `MTO_NS_W-1:0] step_ns;
  wire [  `MTO_TFRAC_W-1:0] step_frac;

  // TOD
  wire [     `MTO_TS_W-1:0] tod_la;
  wire [    `MTO_GEN_W-1:0] tod_la_gen;
  wire [     `MTO_TS_W-1:0] hist_tod;
  wire [    `MTO_GEN_W-1:0] hist_gen;
  wire [  `MTO_PSTEP_W-1:0] tod_la_pstep;
  wire [  `MTO_PSTEP_W-1:0] hist_pstep;
  wire [              31:0] tod_res;
  wire [   `MTO_PEND_W-1:0] pstep_rem;
  wire [   `MTO_SLEW_W-1:0] slew_rem;

  // Pending step and switchover of a commit
  wire                      pstep_valid;
  wire [   `MTO_PEND_W-1:0] pstep_add;
  wire                      commit_handover;
  wire                      sts_switchover;

  // Servo commands
  wire                      epoch;
  wire                      slew_valid;
  wire [   `MTO_SLEW_W-1:0] slew_add;
  wire                      align_valid;
  wire [  `MTO_ALIGN_W-1:0] align_move;
  wire                      trim_valid;
  wire [   `MTO_TRIM_W-1:0] trim;
  wire                      exch_reseed;

  // DDMTD
  wire [ `MTO_CCNT_W*P-1:0] rx_gray_rise;
  wire [ `MTO_CCNT_W*P-1:0] rx_gray_fall;
  wire [             P-1:0] sfd_valid;
  wire [ `MTO_CCNT_W*P-1:0] sfd_cnt_rise;
  wire [ `MTO_CCNT_W*P-1:0] sfd_cnt_fall;
  wire [  `MTO_TAG_W*P-1:0] sfd_tag;
  wire [             P-1:0] mts_valid;
  wire [   `MTO_TS_W*P-1:0] mts_ts;
  wire [  `MTO_GEN_W*P-1:0] mts_gen;
  wire [`MTO_PSTEP_W*P-1:0] mts_pstep;
  wire [             P-1:0] mts_coarse;
  wire [  `MTO_TAG_W*P-1:0] mts_tag;
  wire [   `MTO_PH_W*P-1:0] ph;
  wire [             P-1:0] ph_ok;
  wire [             P-1:0] ph_sample;
  wire [ `MTO_FDET_W*P-1:0] fdet;
  wire [             P-1:0] fdet_valid;
  wire [             P-1:0] in_range;
  wire [             P-1:0] stopped;
  wire [             P-1:0] link;

  // Records
  wire [             P-1:0] rx_rec_valid;
  wire [  `MTO_RXR_W*P-1:0] rx_rec;
  wire [             P-1:0] tx_rec_valid;
  wire [  `MTO_TXR_W*P-1:0] tx_rec;
  wire [             P-1:0] rx_fifo_pop;
  wire [ `MTO_HREC_W*P-1:0] rx_fifo_data;
  wire [`MTO_LEVEL_W*P-1:0] rx_fifo_level;
  wire [             P-1:0] tx_fifo_pop;
  wire [ `MTO_HREC_W*P-1:0] tx_fifo_data;
  wire [`MTO_LEVEL_W*P-1:0] tx_fifo_level;
  wire [          16*P-1:0] cnt_inc_port;
  wire [               9:0] cnt_inc_exch;
  wire [               9:0] cand_cnt_inc;

  // Exchange to servo and status
  wire                      ofs_valid;
  wire [    `MTO_OFS_W-1:0] ofs;
  wire [    `MTO_OFS_W-1:0] sts_ofs;
  wire [              31:0] sts_mpd;
  wire                      sts_ofs_big;
  wire [              31:0] sts_big_sec;
  wire [              31:0] sts_big_ns;
  wire                      sts_ref_valid;
  wire                      sts_cand_valid;
  wire [    `MTO_OFS_W-1:0] sts_cand_ofs;
  wire [              31:0] sts_cand_mpd;
  wire                      cand_ofs_valid;
  wire [               2:0] sts_servo_state;
  wire                      sts_locked;
  wire                      sts_aligned;
  wire                      sts_ref_ok;
  wire [    `MTO_FFW_W-1:0] sts_ffw;
  wire [   `MTO_TRIM_W-1:0] sts_trim;
  wire [              31:0] sts_phase_err;
  wire [              31:0] sts_residue;

  // Register file
  mto_regs #(
      .NUM_PORTS    (NUM_PORTS),
      .DDMTD_LOG2N  (DDMTD_LOG2N),
      .TS_FIFO_DEPTH(TS_FIFO_DEPTH)
  ) u_regs (
      .clk               (clk),
      .rst               (rst),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .epoch             (epoch),
      .cfg_servo_en      (cfg_servo_en),
      .cfg_time_en       (cfg_time_en),
      .cfg_align_en      (cfg_align_en),
      .cfg_ref_port      (cfg_ref_port),
      .cfg_domain        (cfg_domain),
      .cfg_master_id     (cfg_master_id),
      .cfg_own_clock_id  (cfg_own_clock_id),
      .cfg_fll_gain      (cfg_fll_gain),
      .cfg_freq_kp       (cfg_freq_kp),
      .cfg_freq_ki       (cfg_freq_ki),
      .cfg_time_kp       (cfg_time_kp),
      .cfg_time_ki       (cfg_time_ki),
      .cfg_align_gain    (cfg_align_gain),
      .cfg_ffw_max       (cfg_ffw_max),
      .cfg_ffw_dmax      (cfg_ffw_dmax),
      .cfg_slew_max      (cfg_slew_max),
      .cfg_align_max     (cfg_align_max),
      .cfg_trim_max      (cfg_trim_max),
      .cfg_lock_ph_thr   (cfg_lock_ph_thr),
      .cfg_unlock_ph_thr (cfg_unlock_ph_thr),
      .cfg_lock_ofs_thr  (cfg_lock_ofs_thr),
      .cfg_unlock_ofs_thr(cfg_unlock_ofs_thr),
      .cfg_lock_cnt      (cfg_lock_cnt),
      .cfg_align_thr     (cfg_align_thr),
      .cfg_unalign_thr   (cfg_unalign_thr),
      .cfg_dly_gate      (cfg_dly_gate),
      .cfg_ofs_gate      (cfg_ofs_gate),
      .cfg_reseed_cnt    (cfg_reseed_cnt),
      .cfg_dly_filt      (cfg_dly_filt),
      .cfg_exch_timeout  (cfg_exch_timeout),
      .cfg_dgl_win       (cfg_dgl_win),
      .cfg_one_step_en   (cfg_one_step_en),
      .cfg_one_step_norec(cfg_one_step_norec),
      .cfg_pps_width     (cfg_pps_width),
      .cfg_per_en        (cfg_per_en),
      .cfg_per_start_sec (cfg_per_start_sec),
      .cfg_per_start_ns  (cfg_per_start_ns),
      .cfg_per_period    (cfg_per_period),
      .cfg_per_width     (cfg_per_width),
      .cfg_rx_lat        (cfg_rx_lat),
      .cfg_tx_lat        (cfg_tx_lat),
      .cfg_asym          (cfg_asym),
      .cfg_gen           (cfg_gen),
      .cfg_cand_en       (cfg_cand_en),
      .cfg_cand_port     (cfg_cand_port),
      .cfg_cand_master_id(cfg_cand_master_id),
      .commit_applied    (commit_applied),
      .commit_handover   (commit_handover),
      .m_pstep_valid     (pstep_valid),
      .m_pstep_add       (pstep_add),
      .m_step_valid      (step_valid),
      .m_step_sec        (step_sec),
      .m_step_ns         (step_ns),
      .m_step_frac       (step_frac),
      .tod_sec           (m_tod_sec),
      .tod_ns            (m_tod_ns),
      .tod_frac          (m_tod_frac),
      .sts_servo_state   (sts_servo_state),
      .sts_locked        (sts_locked),
      .sts_aligned       (sts_aligned),
      .sts_ref_ok        (sts_ref_ok),
      .sts_ffw_wait      (m_ffw_valid & ~m_ffw_ready),
      .sts_ffw           (sts_ffw),
      .sts_trim          (sts_trim),
      .sts_phase_err     (sts_phase_err),
      .sts_residue       (sts_residue),
      .sts_ofs           (sts_ofs),
      .sts_mpd           (sts_mpd),
      .sts_ofs_big       (sts_ofs_big),
      .sts_big_sec       (sts_big_sec),
      .sts_big_ns        (sts_big_ns),
      .sts_cand_valid    (sts_cand_valid),
      .sts_cand_ofs      (sts_cand_ofs),
      .sts_cand_mpd      (sts_cand_mpd),
      .sts_ref_valid     (sts_ref_valid),
      .pstep_rem         (pstep_rem),
      .sts_switchover    (sts_switchover),
      .sts_link          (link),
      .sts_ph_ok         (ph_ok),
      .sts_in_range      (in_range),
      .sts_stopped       (stopped),
      .sts_fdet          (fdet),
      .cnt_inc_port      (cnt_inc_port),
      .cnt_inc_exch      (cnt_inc_exch),
      .cand_cnt_inc      (cand_cnt_inc),
      .rx_fifo_data      (rx_fifo_data),
      .rx_fifo_level     (rx_fifo_level),
      .rx_fifo_pop       (rx_fifo_pop),
      .tx_fifo_data      (tx_fifo_data),
      .tx_fifo_level     (tx_fifo_level),
      .tx_fifo_pop       (tx_fifo_pop),
      .irq               (irq)
  );

  // Time of day
  mto_tod #(
      .DDMTD_LOG2N(DDMTD_LOG2N)
  ) u_tod (
      .clk              (clk),
      .rst              (rst),
      .cfg_slew_max     (cfg_slew_max),
      .cfg_gen          (cfg_gen),
      .cfg_pps_width    (cfg_pps_width),
      .cfg_per_en       (cfg_per_en),
      .cfg_per_start_sec(cfg_per_start_sec),
      .cfg_per_start_ns (cfg_per_start_ns),
      .cfg_per_period   (cfg_per_period),
      .cfg_per_width    (cfg_per_width),
      .s_slew_valid     (slew_valid),
      .s_slew_add       (slew_add),
      .s_align_valid    (align_valid),
      .s_align_move     (align_move),
      .s_trim_valid     (trim_valid),
      .s_trim           (trim),
      .s_step_valid     (step_valid),
      .s_step_sec       (step_sec),
      .s_step_ns        (step_ns),
      .s_step_frac      (step_frac),
      .s_pstep_valid    (pstep_valid),
      .s_pstep_add      (pstep_add),
      .tod_sec          (m_tod_sec),
      .tod_ns           (m_tod_ns),
      .tod_frac         (m_tod_frac),
      .tod_la           (tod_la),
      .tod_la_gen       (tod_la_gen),
      .hist_tod         (hist_tod),
      .hist_gen         (hist_gen),
      .tod_la_pstep     (tod_la_pstep),
      .hist_pstep       (hist_pstep),
      .tod_res          (tod_res),
      .slew_rem         (slew_rem),
      .pstep_rem        (pstep_rem),
      .pps              (pps),
      .per_out          (per_out)
  );

  // Servo
  mto_servo #(
      .NUM_PORTS  (NUM_PORTS),
      .DDMTD_LOG2N(DDMTD_LOG2N)
  ) u_servo (
      .clk               (clk),
      .rst               (rst),
      .cfg_servo_en      (cfg_servo_en),
      .cfg_time_en       (cfg_time_en),
      .cfg_align_en      (cfg_align_en),
      .cfg_ref_port      (cfg_ref_port),
      .cfg_fll_gain      (cfg_fll_gain),
      .cfg_freq_kp       (cfg_freq_kp),
      .cfg_freq_ki       (cfg_freq_ki),
      .cfg_time_kp       (cfg_time_kp),
      .cfg_time_ki       (cfg_time_ki),
      .cfg_align_gain    (cfg_align_gain),
      .cfg_ffw_max       (cfg_ffw_max),
      .cfg_ffw_dmax      (cfg_ffw_dmax),
      .cfg_align_max     (cfg_align_max),
      .cfg_trim_max      (cfg_trim_max),
      .cfg_lock_ph_thr   (cfg_lock_ph_thr),
      .cfg_unlock_ph_thr (cfg_unlock_ph_thr),
      .cfg_lock_ofs_thr  (cfg_lock_ofs_thr),
      .cfg_unlock_ofs_thr(cfg_unlock_ofs_thr),
      .cfg_lock_cnt      (cfg_lock_cnt),
      .cfg_align_thr     (cfg_align_thr),
      .cfg_unalign_thr   (cfg_unalign_thr),
      .cfg_exch_timeout  (cfg_exch_timeout),
      .commit_applied    (commit_applied),
      .commit_handover   (commit_handover),
      .epoch             (epoch),
      .ph                (ph),
      .ph_ok             (ph_ok),
      .ph_sample         (ph_sample),
      .s_fdet            (fdet),
      .s_fdet_valid      (fdet_valid),
      .in_range          (in_range),
      .stopped           (stopped),
      .link              (link),
      .tod_res           (tod_res),
      .s_ofs_valid       (ofs_valid),
      .s_ofs             (ofs),
      .m_slew_valid      (slew_valid),
      .m_slew_add        (slew_add),
      .m_align_valid     (align_valid),
      .m_align_move      (align_move),
      .m_trim_valid      (trim_valid),
      .m_trim            (trim),
      .exch_reseed       (exch_reseed),
      .m_ffw_valid       (m_ffw_valid),
      .m_ffw_ready       (m_ffw_ready),
      .m_ffw_data        (m_ffw_data),
      .sts_servo_state   (sts_servo_state),
      .sts_locked        (sts_locked),
      .sts_aligned       (sts_aligned),
      .sts_ref_ok        (sts_ref_ok),
      .sts_ffw           (sts_ffw),
      .sts_trim          (sts_trim),
      .sts_phase_err     (sts_phase_err),
      .sts_residue       (sts_residue),
      .sts_switchover    (sts_switchover)
  );

  // Exchange
  mto_exch #(
      .NUM_PORTS(NUM_PORTS)
  ) u_exch (
      .clk               (clk),
      .rst               (rst),
      .cfg_ref_port      (cfg_ref_port),
      .cfg_domain        (cfg_domain),
      .cfg_master_id     (cfg_master_id),
      .cfg_own_clock_id  (cfg_own_clock_id),
      .cfg_asym          (cfg_asym),
      .cfg_dly_gate      (cfg_dly_gate),
      .cfg_ofs_gate      (cfg_ofs_gate),
      .cfg_reseed_cnt    (cfg_reseed_cnt),
      .cfg_dly_filt      (cfg_dly_filt),
      .cfg_gen           (cfg_gen),
      .cfg_cand_en       (cfg_cand_en),
      .cfg_cand_port     (cfg_cand_port),
      .cfg_cand_master_id(cfg_cand_master_id),
      .cfg_exch_timeout  (cfg_exch_timeout),
      .cfg_rx_lat        (cfg_rx_lat),
      .cfg_tx_lat        (cfg_tx_lat),
      .epoch             (epoch),
      .tod_step          (step_valid),
      .reseed            (exch_reseed),
      .s_rx_valid        (rx_rec_valid),
      .s_rx_rec          (rx_rec),
      .s_tx_valid        (tx_rec_valid),
      .s_tx_rec          (tx_rec),
      .m_ofs_valid       (ofs_valid),
      .m_ofs             (ofs),
      .sts_ofs           (sts_ofs),
      .sts_mpd           (sts_mpd),
      .sts_ofs_big       (sts_ofs_big),
      .sts_big_sec       (sts_big_sec),
      .sts_big_ns        (sts_big_ns),
      .cnt_inc           (cnt_inc_exch),
      .m_cand_ofs_valid  (cand_ofs_valid),
      .sts_cand_valid    (sts_cand_valid),
      .sts_cand_ofs      (sts_cand_ofs),
      .sts_cand_mpd      (sts_cand_mpd),
      .sts_ref_valid     (sts_ref_valid),
      .cand_cnt_inc      (cand_cnt_inc)
  );

  // DDMTD phase detection and coarse-fine merge
  mto_ddmtd #(
      .NUM_PORTS  (NUM_PORTS),
      .DDMTD_LOG2N(DDMTD_LOG2N)
  ) u_ddmtd (
      .clk           (clk),
      .rst           (rst),
      .hclk          (hclk),
      .hrst          (hrst),
      .rx_clk        (rx_clk),
      .rx_rst        (rx_rst),
      .rx_gray_rise  (rx_gray_rise),
      .rx_gray_fall  (rx_gray_fall),
      .s_sfd_valid   (sfd_valid),
      .s_sfd_cnt_rise(sfd_cnt_rise),
      .s_sfd_cnt_fall(sfd_cnt_fall),
      .s_sfd_tag     (sfd_tag),
      .m_mts_valid   (mts_valid),
      .m_mts_ts      (mts_ts),
      .m_mts_gen     (mts_gen),
      .m_mts_pstep   (mts_pstep),
      .m_mts_coarse  (mts_coarse),
      .m_mts_tag     (mts_tag),
      .hist_tod      (hist_tod),
      .hist_gen      (hist_gen),
      .hist_pstep    (hist_pstep),
      .cfg_dgl_win   (cfg_dgl_win),
      .ph            (ph),
      .ph_ok         (ph_ok),
      .ph_sample     (ph_sample),
      .m_fdet        (fdet),
      .m_fdet_valid  (fdet_valid),
      .in_range      (in_range),
      .stopped       (stopped)
  );

  // Per-port paths
  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_port
      wire [8:0] rx_cnt_inc;
      wire [3:0] tx_cnt_inc;

      // Link status into the core domain
      mto_sync_bit u_link_sync (
          .clk(clk),
          .rst(rst),
          .d  (link_up[p]),
          .q  (link[p])
      );

      // Receive path
      mto_rxts #(
          .TS_FIFO_DEPTH(TS_FIFO_DEPTH)
      ) u_rxts (
          .rx_clk        (rx_clk[p]),
          .rx_rst        (rx_rst[p]),
          .s_rx_data     (s_rx_data[64*p+:64]),
          .s_rx_ctrl     (s_rx_ctrl[8*p+:8]),
          .m_rx_data     (m_rx_data[64*p+:64]),
          .m_rx_ctrl     (m_rx_ctrl[8*p+:8]),
          .rx_gray_rise  (rx_gray_rise[`MTO_CCNT_W*p+:`MTO_CCNT_W]),
          .rx_gray_fall  (rx_gray_fall[`MTO_CCNT_W*p+:`MTO_CCNT_W]),
          .clk           (clk),
          .rst           (rst),
          .m_sfd_valid   (sfd_valid[p]),
          .m_sfd_cnt_rise(sfd_cnt_rise[`MTO_CCNT_W*p+:`MTO_CCNT_W]),
          .m_sfd_cnt_fall(sfd_cnt_fall[`MTO_CCNT_W*p+:`MTO_CCNT_W]),
          .m_sfd_tag     (sfd_tag[`MTO_TAG_W*p+:`MTO_TAG_W]),
          .s_mts_valid   (mts_valid[p]),
          .s_mts_ts      (mts_ts[`MTO_TS_W*p+:`MTO_TS_W]),
          .s_mts_gen     (mts_gen[`MTO_GEN_W*p+:`MTO_GEN_W]),
          .s_mts_pstep   (mts_pstep[`MTO_PSTEP_W*p+:`MTO_PSTEP_W]),
          .s_mts_coarse  (mts_coarse[p]),
          .s_mts_tag     (mts_tag[`MTO_TAG_W*p+:`MTO_TAG_W]),
          .m_rec_valid   (rx_rec_valid[p]),
          .m_rec         (rx_rec[`MTO_RXR_W*p+:`MTO_RXR_W]),
          .cfg_rx_lat    (cfg_rx_lat[32*p+:32]),
          .cfg_gen       (cfg_gen),
          .fifo_pop      (rx_fifo_pop[p]),
          .fifo_data     (rx_fifo_data[`MTO_HREC_W*p+:`MTO_HREC_W]),
          .fifo_level    (rx_fifo_level[`MTO_LEVEL_W*p+:`MTO_LEVEL_W]),
          .cnt_inc       (rx_cnt_inc)
      );

      // Transmit path
      mto_txts #(
          .TS_FIFO_DEPTH(TS_FIFO_DEPTH)
      ) u_txts (
          .clk               (clk),
          .rst               (rst),
          .s_tx_data         (s_tx_data[64*p+:64]),
          .s_tx_ctrl         (s_tx_ctrl[8*p+:8]),
          .m_tx_data         (m_tx_data[64*p+:64]),
          .m_tx_ctrl         (m_tx_ctrl[8*p+:8]),
          .tod_la            (tod_la),
          .tod_la_gen        (tod_la_gen),
          .tod_la_pstep      (tod_la_pstep),
          .cfg_tx_lat        (cfg_tx_lat[32*p+:32]),
          .cfg_gen           (cfg_gen),
          .cfg_one_step_en   (cfg_one_step_en[p]),
          .cfg_one_step_norec(cfg_one_step_norec[p]),
          .m_rec_valid       (tx_rec_valid[p]),
          .m_rec             (tx_rec[`MTO_TXR_W*p+:`MTO_TXR_W]),
          .fifo_pop          (tx_fifo_pop[p]),
          .fifo_data         (tx_fifo_data[`MTO_HREC_W*p+:`MTO_HREC_W]),
          .fifo_level        (tx_fifo_level[`MTO_LEVEL_W*p+:`MTO_LEVEL_W]),
          .cnt_inc           (tx_cnt_inc)
      );

      assign cnt_inc_port[16*p+:16] = {3'b000, tx_cnt_inc, rx_cnt_inc};
    end
  endgenerate

endmodule
