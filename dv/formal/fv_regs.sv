// Register bank and APB proof harness

`include "mto_defs.vh"
`include "mto_regmap.vh"

module fv_regs #(
    parameter int NUM_PORTS = 1
) (
    input logic        clk,
    input logic        rst,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic        epoch
);

  localparam int DDMTD_LOG2N = 10;
  localparam int SH_W = 32 * `MTO_RM_SH_WORDS;
  localparam int PSH_W = 32 * `MTO_RM_PSH_WORDS * NUM_PORTS;
  localparam int BANK_W = SH_W + PSH_W;

  logic [31:0] s_apb_prdata;
  logic        s_apb_pready;
  logic        s_apb_pslverr;

  // Drive every status input from the solver
  (* anyseq *) logic [4095:0] free;

  mto_regs #(
      .NUM_PORTS    (NUM_PORTS),
      .DDMTD_LOG2N  (DDMTD_LOG2N),
      .TS_FIFO_DEPTH(8)
  ) dut (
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
      .tod_sec           (free[47:0]),
      .tod_ns            (free[77:48]),
      .tod_frac          (free[109:78]),
      .sts_servo_state   (free[112:110]),
      .sts_locked        (free[113]),
      .sts_aligned       (free[114]),
      .sts_ref_ok        (free[115]),
      .sts_ffw_wait      (free[116]),
      .sts_ffw           (free[156:117]),
      .sts_trim          (free[196:157]),
      .sts_phase_err     (free[228:197]),
      .sts_residue       (free[260:229]),
      .sts_ofs           (free[324:261]),
      .sts_mpd           (free[356:325]),
      .sts_ofs_big       (free[357]),
      .sts_big_sec       (free[389:358]),
      .sts_big_ns        (free[421:390]),
      .sts_link          (free[422+:NUM_PORTS]),
      .sts_ph_ok         (free[430+:NUM_PORTS]),
      .sts_in_range      (free[438+:NUM_PORTS]),
      .sts_stopped       (free[446+:NUM_PORTS]),
      .sts_fdet          (free[454+:`MTO_FDET_W*NUM_PORTS]),
      .sts_cand_valid    (free[1000]),
      .sts_cand_ofs      (free[1064:1001]),
      .sts_cand_mpd      (free[1096:1065]),
      .sts_ref_valid     (free[1097]),
      .pstep_rem         (free[1161:1098]),
      .sts_switchover    (free[1162]),
      .cnt_inc_port      (free[1200+:16*NUM_PORTS]),
      .cnt_inc_exch      (free[1339:1330]),
      .cand_cnt_inc      (free[1349:1340]),
      .rx_fifo_data      (free[1400+:`MTO_HREC_W*NUM_PORTS]),
      .rx_fifo_level     (free[2600+:7*NUM_PORTS]),
      .tx_fifo_data      (free[2700+:`MTO_HREC_W*NUM_PORTS]),
      .tx_fifo_level     (free[3900+:7*NUM_PORTS]),
      .rx_fifo_pop       (),
      .tx_fifo_pop       (),
      .cfg_servo_en      (),
      .cfg_time_en       (),
      .cfg_align_en      (),
      .cfg_ref_port      (),
      .cfg_domain        (),
      .cfg_master_id     (),
      .cfg_own_clock_id  (),
      .cfg_fll_gain      (),
      .cfg_freq_kp       (),
      .cfg_freq_ki       (),
      .cfg_time_kp       (),
      .cfg_time_ki       (),
      .cfg_align_gain    (),
      .cfg_ffw_max       (),
      .cfg_ffw_dmax      (),
      .cfg_slew_max      (),
      .cfg_align_max     (),
      .cfg_trim_max      (),
      .cfg_lock_ph_thr   (),
      .cfg_unlock_ph_thr (),
      .cfg_lock_ofs_thr  (),
      .cfg_unlock_ofs_thr(),
      .cfg_lock_cnt      (),
      .cfg_align_thr     (),
      .cfg_unalign_thr   (),
      .cfg_dly_gate      (),
      .cfg_ofs_gate      (),
      .cfg_reseed_cnt    (),
      .cfg_dly_filt      (),
      .cfg_exch_timeout  (),
      .cfg_dgl_win       (),
      .cfg_one_step_en   (),
      .cfg_one_step_norec(),
      .cfg_pps_width     (),
      .cfg_per_en        (),
      .cfg_per_start_sec (),
      .cfg_per_start_ns  (),
      .cfg_per_period    (),
      .cfg_per_width     (),
      .cfg_rx_lat        (),
      .cfg_tx_lat        (),
      .cfg_asym          (),
      .cfg_cand_en       (),
      .cfg_cand_port     (),
      .cfg_cand_master_id(),
      .cfg_gen           (),
      .commit_applied    (),
      .commit_handover   (),
      .m_step_valid      (),
      .m_step_sec        (),
      .m_step_ns         (),
      .m_step_frac       (),
      .m_pstep_valid     (),
      .m_pstep_add       (),
      .irq               ()
  );

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (rst);

  // Follow the APB protocol, keeping the request through the access phase
  logic        setup_prev;
  logic        setup_write;
  logic        write_prev;
  logic [11:0] addr_prev;
  logic [31:0] wdata_prev;
  logic [ 3:0] strb_prev;

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;

  always_ff @(posedge clk) begin
    setup_prev <= setup && !rst;
    if (setup && !rst) setup_write <= s_apb_pwrite;
    write_prev <= s_apb_pwrite;
    addr_prev  <= s_apb_paddr;
    wdata_prev <= s_apb_pwdata;
    strb_prev  <= s_apb_pstrb;
  end

  always_comb begin
    if (!first) begin
      assume (access == setup_prev);
      if (access) begin
        assume (s_apb_pwrite == write_prev);
        assume (s_apb_paddr == addr_prev);
        assume (s_apb_pwdata == wdata_prev);
        assume (s_apb_pstrb == strb_prev);
      end
    end
  end

  // Both banks side by side
  wire [BANK_W-1:0] shadow = {dut.psh_reg, dut.sh_reg};
  wire [BANK_W-1:0] active = {dut.pact_reg, dut.act_reg};
  wire [BANK_W-1:0] reset_bank = {{NUM_PORTS{`MTO_RM_PSH_RST}}, `MTO_RM_SH_RST};

  wire shadow_sel = (dut.sh_sel_reg != '0) || (dut.psh_sel_reg != '0);
  wire apply = dut.apply;
  wire accepted = dut.commit_go && !dut.range_bad;
  wire refused = dut.commit_refused;

  // Keep the bank of the last accepted commit and of the last apply
  logic [BANK_W-1:0] commit_bank;
  logic [BANK_W-1:0] applied_bank;
  logic [BANK_W-1:0] shadow_prev;
  logic [BANK_W-1:0] active_prev;
  logic [      31:0] gen_prev;
  logic              pending_prev;
  logic              apply_prev;
  logic              refused_prev;
  logic              run = 1'b0;

  always_ff @(posedge clk) begin
    run          <= !rst;
    shadow_prev  <= shadow;
    active_prev  <= active;
    gen_prev     <= dut.gen_reg;
    pending_prev <= dut.pending_reg;
    apply_prev   <= apply;
    refused_prev <= refused;
    if (rst) begin
      applied_bank <= reset_bank;
    end else begin
      if (accepted) commit_bank <= shadow;
      if (apply) applied_bank <= commit_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst && run) begin
      // The active bank is the bank of the last applied commit
      a_active_snapshot : assert (active == applied_bank);

      // It changes only at an apply, and then to the bank of that commit
      if (!apply_prev) a_active_holds : assert (active == active_prev);
      if (apply_prev) a_active_commit : assert (active == commit_bank);

      // A pending commit holds its shadow bank
      if (dut.pending_reg) a_shadow_frozen : assert (shadow == commit_bank);

      // A refused commit changes nothing
      if (refused_prev) begin
        a_refused_active : assert (active == active_prev);
        a_refused_shadow : assert (shadow == shadow_prev);
        a_refused_pending : assert (dut.pending_reg == pending_prev);
        a_refused_gen : assert (dut.gen_reg == gen_prev);
      end

      // Keep the registered decode consistent with the request
      if (shadow_sel && setup_write) a_decode_hit : assert (dut.shadow_hit_reg);
      a_decode_sel : assert (!(dut.commit_req_reg && shadow_sel));

      // One generation per apply
      a_gen_step : assert (dut.gen_reg == gen_prev + 32'(apply_prev));
    end
  end

  // Complete every transfer in its access phase, and flag errors only then
  always_comb begin
    if (!rst) begin
      if (s_apb_psel && s_apb_penable) a_apb_ready : assert (s_apb_pready);
      a_apb_error : assert (!s_apb_pslverr || (s_apb_pready && s_apb_psel && s_apb_penable));
    end
  end

  // Reach an accepted commit applied, a refused commit and a write refused
  // while pending
  always_ff @(posedge clk) begin
    if (!rst && run) begin
      c_apply : cover (apply_prev && active != active_prev);
      c_refused : cover (refused_prev);
      c_busy : cover (s_apb_pslverr && dut.pending_reg);
    end
  end

endmodule
