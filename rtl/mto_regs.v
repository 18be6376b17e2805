// Marettimo-PTP register file

`include "mto_defs.vh"
`include "mto_regmap.vh"

module mto_regs #(
    parameter NUM_PORTS     = 4,
    parameter DDMTD_LOG2N   = 14,
    parameter TS_FIFO_DEPTH = 16
) (
    input wire clk,
    input wire rst,

    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    input wire epoch,

    output wire                    cfg_servo_en,
    output wire                    cfg_time_en,
    output wire                    cfg_align_en,
    output wire [             2:0] cfg_ref_port,
    output wire [             7:0] cfg_domain,
    output wire [            79:0] cfg_master_id,
    output wire [            63:0] cfg_own_clock_id,
    output wire [ `MTO_GAIN_W-1:0] cfg_fll_gain,
    output wire [ `MTO_GAIN_W-1:0] cfg_freq_kp,
    output wire [ `MTO_GAIN_W-1:0] cfg_freq_ki,
    output wire [ `MTO_GAIN_W-1:0] cfg_time_kp,
    output wire [ `MTO_GAIN_W-1:0] cfg_time_ki,
    output wire [ `MTO_GAIN_W-1:0] cfg_align_gain,
    output wire [            31:0] cfg_ffw_max,
    output wire [            31:0] cfg_ffw_dmax,
    output wire [            31:0] cfg_slew_max,
    output wire [            31:0] cfg_align_max,
    output wire [            31:0] cfg_trim_max,
    output wire [            31:0] cfg_lock_ph_thr,
    output wire [            31:0] cfg_unlock_ph_thr,
    output wire [            31:0] cfg_lock_ofs_thr,
    output wire [            31:0] cfg_unlock_ofs_thr,
    output wire [             7:0] cfg_lock_cnt,
    output wire [            31:0] cfg_align_thr,
    output wire [            31:0] cfg_unalign_thr,
    output wire [            31:0] cfg_dly_gate,
    output wire [            31:0] cfg_ofs_gate,
    output wire [             7:0] cfg_reseed_cnt,
    output wire [             3:0] cfg_dly_filt,
    output wire [            15:0] cfg_exch_timeout,
    output wire [            15:0] cfg_dgl_win,
    output wire [             7:0] cfg_one_step_en,
    output wire [             7:0] cfg_one_step_norec,
    output wire [            23:0] cfg_pps_width,
    output wire                    cfg_per_en,
    output wire [  `MTO_SEC_W-1:0] cfg_per_start_sec,
    output wire [   `MTO_NS_W-1:0] cfg_per_start_ns,
    output wire [   `MTO_NS_W-1:0] cfg_per_period,
    output wire [            15:0] cfg_per_width,
    output wire [32*NUM_PORTS-1:0] cfg_rx_lat,
    output wire [32*NUM_PORTS-1:0] cfg_tx_lat,
    output wire [32*NUM_PORTS-1:0] cfg_asym,
    output wire                    cfg_cand_en,
    output wire [             2:0] cfg_cand_port,
    output wire [            79:0] cfg_cand_master_id,
    output wire [  `MTO_GEN_W-1:0] cfg_gen,
    output wire                    commit_applied,
    output wire                    commit_handover,

    output wire                    step_valid,
    output wire [  `MTO_SEC_W-1:0] step_sec,
    output wire [   `MTO_NS_W-1:0] step_ns,
    output wire [`MTO_TFRAC_W-1:0] step_frac,

    output wire        pstep_valid,
    output wire [63:0] pstep_add,

    input wire [`MTO_SEC_W-1:0] tod_sec,
    input wire [ `MTO_NS_W-1:0] tod_ns,
    input wire [          31:0] tod_frac,

    input wire [                      2:0] sts_servo_state,
    input wire                             sts_locked,
    input wire                             sts_aligned,
    input wire                             sts_ref_ok,
    input wire                             sts_ffw_wait,
    input wire [           `MTO_FFW_W-1:0] sts_ffw,
    input wire [          `MTO_TRIM_W-1:0] sts_trim,
    input wire [                     31:0] sts_phase_err,
    input wire [                     31:0] sts_residue,
    input wire [                     63:0] sts_ofs,
    input wire [                     31:0] sts_mpd,
    input wire                             sts_ofs_big,
    input wire [                     31:0] sts_big_sec,
    input wire [                     31:0] sts_big_ns,
    input wire [            NUM_PORTS-1:0] sts_link,
    input wire [            NUM_PORTS-1:0] sts_ph_ok,
    input wire [            NUM_PORTS-1:0] sts_in_range,
    input wire [            NUM_PORTS-1:0] sts_stopped,
    input wire [`MTO_FDET_W*NUM_PORTS-1:0] sts_fdet,
    input wire                             sts_cand_valid,
    input wire [                     63:0] sts_cand_ofs,
    input wire [                     31:0] sts_cand_mpd,
    input wire                             sts_ref_valid,
    input wire [                     63:0] pstep_rem,
    input wire                             sts_switchover,

    input wire [16*NUM_PORTS-1:0] cnt_inc_port,
    input wire [             9:0] cnt_inc_exch,
    input wire [             9:0] cand_cnt_inc,

    input  wire [`MTO_HREC_W*NUM_PORTS-1:0] rx_fifo_data,
    input  wire [          7*NUM_PORTS-1:0] rx_fifo_level,
    output wire [            NUM_PORTS-1:0] rx_fifo_pop,
    input  wire [`MTO_HREC_W*NUM_PORTS-1:0] tx_fifo_data,
    input  wire [          7*NUM_PORTS-1:0] tx_fifo_level,
    output wire [            NUM_PORTS-1:0] tx_fifo_pop,

    output wire irq
);

  localparam P = NUM_PORTS;
  localparam MAX_PORTS = 8;

  // Shadow banks
  localparam SH_WORDS = `MTO_RM_SH_WORDS;
  localparam SH_W = 32 * SH_WORDS;
  localparam PSH_WORDS = `MTO_RM_PSH_WORDS;
  localparam PSH_W = 32 * PSH_WORDS;

  localparam [SH_W-1:0] SH_MASK = `MTO_RM_SH_MASK;
  localparam [SH_W-1:0] SH_RST = `MTO_RM_SH_RST;
  localparam [PSH_W-1:0] PSH_MASK = `MTO_RM_PSH_MASK;
  localparam [PSH_W-1:0] PSH_RST = `MTO_RM_PSH_RST;

  // Address regions. Every block base is aligned to the block size, so the
  // low address bits index inside a block.
  localparam [3:0] PORTS = NUM_PORTS[3:0];
  localparam [11:0] SH_BASE = `MTO_RM_SH_BASE;
  localparam [11:0] SH_END = `MTO_RM_SH_BASE + 12'd4 * SH_WORDS[7:0];
  localparam [11:0] PSH_BASE = `MTO_RM_PSH_BASE;
  localparam [11:0] PSH_END = `MTO_RM_PSH_BASE + `MTO_RM_RX_LAT_PSTRIDE * PORTS;
  localparam [11:0] PSTS_BASE = `MTO_RM_PORT_STS;
  localparam [11:0] PSTS_END = `MTO_RM_PORT_STS + `MTO_RM_PORT_STS_PSTRIDE * PORTS;
  localparam [11:0] FDET_BASE = `MTO_RM_FDET;
  localparam [11:0] FDET_END = `MTO_RM_FDET + `MTO_RM_FDET_PSTRIDE * PORTS;
  localparam [11:0] CNT_BASE = `MTO_RM_CNT;
  localparam [11:0] CNT_END = `MTO_RM_CNT + `MTO_RM_CNT_PSTRIDE * PORTS;
  localparam [11:0] XCNT_BASE = `MTO_RM_XCNT;
  localparam [11:0] XCNT_END = `MTO_RM_XCNT + `MTO_RM_XCNT_KSTRIDE * `MTO_RM_XCNT_KCOUNT;
  localparam [11:0] CXCNT_BASE = `MTO_RM_CXCNT;
  localparam [11:0] CXCNT_END = `MTO_RM_CXCNT + `MTO_RM_CXCNT_KSTRIDE * `MTO_RM_CXCNT_KCOUNT;
  localparam [11:0] REC_BASE = `MTO_RM_RXREC;
  localparam [11:0] REC_END = `MTO_RM_RXREC + `MTO_RM_RXREC_PSTRIDE * PORTS;

  // Word slots inside one port's record block
  localparam [3:0] SLOT_RXLVL = 4'd4;
  localparam [1:0] SLOT_TXREC = 2'd2;
  localparam [3:0] SLOT_TXLVL = 4'd12;
  localparam [1:0] POP_WORD = 2'd3;

  // Interrupt register selects
  localparam SEL_STATUS = 0;
  localparam SEL_ENABLE = 1;
  localparam SEL_FIFO_STATUS = 2;
  localparam SEL_FIFO_ENABLE = 3;
  localparam SELS = 4;

  integer i;
  genvar g;

  // APB phases
  wire setup;
  wire access;

  assign setup        = s_apb_psel && !s_apb_penable;
  assign access       = s_apb_psel && s_apb_penable && !rst;
  assign s_apb_pready = !rst;

  //--------------------------------------------------------------------------
  // State
  //--------------------------------------------------------------------------

  reg  [       SH_W-1:0] sh_reg;
  reg  [       SH_W-1:0] sh_next;
  reg  [       SH_W-1:0] act_reg;
  wire [       SH_W-1:0] act_next;
  reg  [    PSH_W*P-1:0] psh_reg;
  reg  [    PSH_W*P-1:0] psh_next;
  reg  [    PSH_W*P-1:0] pact_reg;
  wire [    PSH_W*P-1:0] pact_next;

  reg                    pending_reg;
  wire                   pending_next;
  reg                    step_pending_reg;
  wire                   step_pending_next;
  reg                    refused_reg;
  wire                   refused_next;
  reg                    applied_reg;
  wire                   applied_next;
  reg  [            7:0] field_reg;
  wire [            7:0] field_next;
  reg  [           31:0] gen_reg;
  wire [           31:0] gen_next;
  reg                    commit_applied_reg;
  wire                   commit_applied_next;
  reg                    step_apply_reg;
  reg                    step_valid_reg;
  wire                   step_valid_next;

  wire                   range_bad;
  wire [            7:0] range_code;

  reg  [ `MTO_SEC_W-1:0] snap_sec_reg;
  wire [ `MTO_SEC_W-1:0] snap_sec_next;
  reg  [  `MTO_NS_W-1:0] snap_ns_reg;
  wire [  `MTO_NS_W-1:0] snap_ns_next;
  reg  [           31:0] snap_frac_reg;
  wire [           31:0] snap_frac_next;

  // Setup-phase decode, used in the access phase
  reg  [           31:0] prdata_reg;
  reg  [           31:0] prdata_next;
  reg                    error_reg;
  reg                    error_next;
  reg                    shadow_hit_reg;
  reg                    shadow_hit_next;
  reg                    commit_req_reg;
  reg                    commit_req_next;
  reg                    capture_reg;
  reg                    capture_next;
  reg  [   SH_WORDS-1:0] sh_sel_reg;
  reg  [   SH_WORDS-1:0] sh_sel_next;
  reg  [PSH_WORDS*P-1:0] psh_sel_reg;
  reg  [PSH_WORDS*P-1:0] psh_sel_next;
  reg  [          P-1:0] rx_pop_reg;
  reg  [          P-1:0] rx_pop_next;
  reg  [          P-1:0] tx_pop_reg;
  reg  [          P-1:0] tx_pop_next;
  reg  [       SELS-1:0] irq_sel_reg;
  reg  [       SELS-1:0] irq_sel_next;

  // Interrupt registers
  wire [           31:0] irq_status;
  wire [           31:0] irq_enable;
  wire [           31:0] irq_raw;
  wire [           31:0] irq_fifo_status;
  wire [           31:0] irq_fifo_enable;
  wire [           31:0] irq_fifo_raw;

  //--------------------------------------------------------------------------
  // Access phase
  //--------------------------------------------------------------------------

  wire                   busy;
  wire                   write_go;
  wire                   commit_go;
  wire                   apply;
  wire [           31:0] byte_mask;
  wire [           31:0] write_bytes;
  wire                   step_request;
  wire                   commit_refused;
  wire [           31:0] irq_clear;
  wire [           31:0] irq_fifo_clear;
  wire                   irq_enable_write;
  wire                   irq_fifo_enable_write;

  // Refuse shadow writes and commit requests while a commit is pending
  assign busy = pending_reg && (shadow_hit_reg || commit_req_reg);
  assign s_apb_pslverr = access && (error_reg || busy);
  assign s_apb_prdata = prdata_reg;
  assign write_go = access && s_apb_pwrite && !error_reg && !busy;
  assign commit_go = write_go && commit_req_reg;
  assign apply = epoch && pending_reg;

  assign byte_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  assign write_bytes = s_apb_pwdata & byte_mask;
  assign step_request = s_apb_pstrb[0] && s_apb_pwdata[`MTO_RM_COMMIT_STEP];
  assign commit_refused = commit_go && range_bad;

  // Interrupt register writes
  assign irq_clear = (write_go && irq_sel_reg[SEL_STATUS]) ? write_bytes : 32'd0;
  assign irq_fifo_clear = (write_go && irq_sel_reg[SEL_FIFO_STATUS]) ? write_bytes : 32'd0;
  assign irq_enable_write = write_go && irq_sel_reg[SEL_ENABLE];
  assign irq_fifo_enable_write = write_go && irq_sel_reg[SEL_FIFO_ENABLE];

  // Merge written bytes into the shadow banks
  always @* begin
    sh_next = sh_reg;
    for (i = 0; i < SH_WORDS; i = i + 1) begin
      if (write_go && sh_sel_reg[i]) begin
        sh_next[32*i+:32] = (sh_reg[32*i+:32] & ~byte_mask | write_bytes) & SH_MASK[32*i+:32];
      end
    end
  end

  always @* begin
    psh_next = psh_reg;
    for (i = 0; i < PSH_WORDS * P; i = i + 1) begin
      if (write_go && psh_sel_reg[i]) begin
        psh_next[32*i+:32] = (psh_reg[32*i+:32] & ~byte_mask | write_bytes) &
            PSH_MASK[32*(i%PSH_WORDS)+:32];
      end
    end
  end

  // Range check the shadow banks for the next commit request
  mto_regs_check #(
      .NUM_PORTS(NUM_PORTS)
  ) u_check (
      .clk        (clk),
      .rst        (rst),
      .shadow     (sh_reg),
      .port_shadow(psh_reg),
      .bad        (range_bad),
      .code       (range_code)
  );

  // Copy the shadow banks at the epoch
  assign act_next  = apply ? sh_reg : act_reg;
  assign pact_next = apply ? psh_reg : pact_reg;

  // Pending step and handover of the commit
  mto_regs_pstep #(
      .NUM_PORTS(NUM_PORTS)
  ) u_pstep (
      .clk            (clk),
      .rst            (rst),
      .apply          (apply),
      .ref_port_new   (sh_reg[`MTO_RM_SH_REF_PORT_PORT]),
      .port_shadow    (psh_reg),
      .port_next      (pact_next),
      .ref_port_old   (act_reg[`MTO_RM_SH_REF_PORT_PORT]),
      .cand_en_old    (act_reg[`MTO_RM_SH_CAND_CTRL_ENABLE]),
      .cand_port_old  (act_reg[`MTO_RM_SH_CAND_CTRL_PORT]),
      .master_id_new  ({
        sh_reg[`MTO_RM_SH_MASTER_ID_HI_CLOCK_ID_HI],
        sh_reg[`MTO_RM_SH_MASTER_ID_LO_CLOCK_ID_LO],
        sh_reg[`MTO_RM_SH_MASTER_PORT_PORT_NUMBER]
      }),
      .cand_master_old(cfg_cand_master_id),
      .ph_ok          (sts_ph_ok),
      .sts_ofs        (sts_ofs),
      .sts_cand_ofs   (sts_cand_ofs),
      .sts_cand_valid (sts_cand_valid),
      .sts_ref_valid  (sts_ref_valid),
      .commit_handover(commit_handover),
      .pstep_valid    (pstep_valid),
      .pstep_add      (pstep_add)
  );

  // Commit status
  assign pending_next = commit_go ? !range_bad : (pending_reg && !epoch);
  assign step_pending_next = commit_go ? step_request : step_pending_reg;
  assign refused_next = commit_go ? range_bad : refused_reg;
  assign field_next = commit_go ? range_code : field_reg;
  assign applied_next = commit_go ? 1'b0 : (applied_reg || apply);
  assign gen_next = apply ? gen_reg + 32'd1 : gen_reg;
  assign commit_applied_next = apply;
  assign step_valid_next = apply && step_pending_reg;

  always @(posedge clk) begin
    if (rst) begin
      sh_reg             <= SH_RST;
      act_reg            <= SH_RST;
      pending_reg        <= 1'b0;
      step_pending_reg   <= 1'b0;
      refused_reg        <= 1'b0;
      applied_reg        <= 1'b0;
      field_reg          <= 8'd0;
      gen_reg            <= 32'd0;
      commit_applied_reg <= 1'b0;
      step_apply_reg     <= 1'b0;
      step_valid_reg     <= 1'b0;
    end else begin
      sh_reg             <= sh_next;
      act_reg            <= act_next;
      pending_reg        <= pending_next;
      step_pending_reg   <= step_pending_next;
      refused_reg        <= refused_next;
      applied_reg        <= applied_next;
      field_reg          <= field_next;
      gen_reg            <= gen_next;
      commit_applied_reg <= commit_applied_next;
      step_apply_reg     <= step_valid_next;
      step_valid_reg     <= step_apply_reg;
    end
  end

  generate
    for (g = 0; g < P; g = g + 1) begin : g_psh
      always @(posedge clk) begin
        if (rst) begin
          psh_reg[PSH_W*g+:PSH_W]  <= PSH_RST;
          pact_reg[PSH_W*g+:PSH_W] <= PSH_RST;
        end else begin
          psh_reg[PSH_W*g+:PSH_W]  <= psh_next[PSH_W*g+:PSH_W];
          pact_reg[PSH_W*g+:PSH_W] <= pact_next[PSH_W*g+:PSH_W];
        end
      end
    end
  endgenerate

  // Capture the current TOD
  assign snap_sec_next  = (write_go && capture_reg) ? tod_sec : snap_sec_reg;
  assign snap_ns_next   = (write_go && capture_reg) ? tod_ns : snap_ns_reg;
  assign snap_frac_next = (write_go && capture_reg) ? tod_frac : snap_frac_reg;

  always @(posedge clk) begin
    if (rst) begin
      snap_sec_reg  <= {`MTO_SEC_W{1'b0}};
      snap_ns_reg   <= {`MTO_NS_W{1'b0}};
      snap_frac_reg <= 32'd0;
    end else begin
      snap_sec_reg  <= snap_sec_next;
      snap_ns_reg   <= snap_ns_next;
      snap_frac_reg <= snap_frac_next;
    end
  end

  //--------------------------------------------------------------------------
  // Active configuration
  //--------------------------------------------------------------------------

  assign cfg_servo_en = act_reg[`MTO_RM_SH_CTRL_SERVO_EN];
  assign cfg_time_en = act_reg[`MTO_RM_SH_CTRL_TIME_EN];
  assign cfg_align_en = act_reg[`MTO_RM_SH_CTRL_ALIGN_EN];
  assign cfg_ref_port = act_reg[`MTO_RM_SH_REF_PORT_PORT];
  assign cfg_domain = act_reg[`MTO_RM_SH_DOMAIN_DOMAIN];
  assign cfg_master_id = {
    act_reg[`MTO_RM_SH_MASTER_ID_HI_CLOCK_ID_HI],
    act_reg[`MTO_RM_SH_MASTER_ID_LO_CLOCK_ID_LO],
    act_reg[`MTO_RM_SH_MASTER_PORT_PORT_NUMBER]
  };
  assign cfg_own_clock_id = {
    act_reg[`MTO_RM_SH_OWN_ID_HI_CLOCK_ID_HI], act_reg[`MTO_RM_SH_OWN_ID_LO_CLOCK_ID_LO]
  };
  assign cfg_fll_gain = {act_reg[`MTO_RM_SH_FLL_GAIN_SHIFT], act_reg[`MTO_RM_SH_FLL_GAIN_MANT]};
  assign cfg_freq_kp = {act_reg[`MTO_RM_SH_FREQ_KP_SHIFT], act_reg[`MTO_RM_SH_FREQ_KP_MANT]};
  assign cfg_freq_ki = {act_reg[`MTO_RM_SH_FREQ_KI_SHIFT], act_reg[`MTO_RM_SH_FREQ_KI_MANT]};
  assign cfg_time_kp = {act_reg[`MTO_RM_SH_TIME_KP_SHIFT], act_reg[`MTO_RM_SH_TIME_KP_MANT]};
  assign cfg_time_ki = {act_reg[`MTO_RM_SH_TIME_KI_SHIFT], act_reg[`MTO_RM_SH_TIME_KI_MANT]};
  assign cfg_align_gain = {
    act_reg[`MTO_RM_SH_ALIGN_GAIN_SHIFT], act_reg[`MTO_RM_SH_ALIGN_GAIN_MANT]
  };
  assign cfg_ffw_max = act_reg[`MTO_RM_SH_FFW_MAX_MAX];
  assign cfg_ffw_dmax = act_reg[`MTO_RM_SH_FFW_DMAX_DMAX];
  assign cfg_slew_max = act_reg[`MTO_RM_SH_SLEW_MAX_MAX];
  assign cfg_align_max = act_reg[`MTO_RM_SH_ALIGN_MAX_MAX];
  assign cfg_trim_max = act_reg[`MTO_RM_SH_TRIM_MAX_MAX];
  assign cfg_lock_ph_thr = act_reg[`MTO_RM_SH_LOCK_PH_THR_THR];
  assign cfg_unlock_ph_thr = act_reg[`MTO_RM_SH_UNLOCK_PH_THR_THR];
  assign cfg_lock_ofs_thr = act_reg[`MTO_RM_SH_LOCK_OFS_THR_THR];
  assign cfg_unlock_ofs_thr = act_reg[`MTO_RM_SH_UNLOCK_OFS_THR_THR];
  assign cfg_lock_cnt = act_reg[`MTO_RM_SH_LOCK_CNT_CNT];
  assign cfg_align_thr = act_reg[`MTO_RM_SH_ALIGN_THR_THR];
  assign cfg_unalign_thr = act_reg[`MTO_RM_SH_UNALIGN_THR_THR];
  assign cfg_dly_gate = act_reg[`MTO_RM_SH_DLY_GATE_GATE];
  assign cfg_ofs_gate = act_reg[`MTO_RM_SH_OFS_GATE_GATE];
  assign cfg_reseed_cnt = act_reg[`MTO_RM_SH_RESEED_CNT_CNT];
  assign cfg_dly_filt = act_reg[`MTO_RM_SH_DLY_FILT_SHIFT];
  assign cfg_exch_timeout = act_reg[`MTO_RM_SH_EXCH_TIMEOUT_EPOCHS];
  assign cfg_dgl_win = act_reg[`MTO_RM_SH_DGL_WIN_WIN];
  assign cfg_one_step_en = act_reg[`MTO_RM_SH_TX_CTRL_ONE_STEP_EN];
  assign cfg_one_step_norec = act_reg[`MTO_RM_SH_TX_CTRL_ONE_STEP_NOREC];
  assign cfg_pps_width = act_reg[`MTO_RM_SH_PPS_WIDTH_CYCLES];
  assign cfg_per_en = act_reg[`MTO_RM_SH_PER_CTRL_ENABLE];
  assign cfg_per_start_sec = {
    act_reg[`MTO_RM_SH_PER_START_SEC_HI_SEC_HI], act_reg[`MTO_RM_SH_PER_START_SEC_LO_SEC_LO]
  };
  assign cfg_per_start_ns = act_reg[`MTO_RM_SH_PER_START_NS_NS];
  assign cfg_per_period = act_reg[`MTO_RM_SH_PER_PERIOD_NS];
  assign cfg_per_width = act_reg[`MTO_RM_SH_PER_WIDTH_CYCLES];
  assign cfg_cand_en = act_reg[`MTO_RM_SH_CAND_CTRL_ENABLE];
  assign cfg_cand_port = act_reg[`MTO_RM_SH_CAND_CTRL_PORT];
  assign cfg_cand_master_id = {
    act_reg[`MTO_RM_SH_CAND_MASTER_ID_HI_CLOCK_ID_HI],
    act_reg[`MTO_RM_SH_CAND_MASTER_ID_LO_CLOCK_ID_LO],
    act_reg[`MTO_RM_SH_CAND_MASTER_PORT_PORT_NUMBER]
  };
  assign cfg_gen = gen_reg[`MTO_GEN_W-1:0];
  assign commit_applied = commit_applied_reg;

  // Step amount from the bank copied at the epoch
  assign step_valid = step_valid_reg;
  assign step_sec = {
    act_reg[`MTO_RM_SH_STEP_SEC_HI_SEC_HI], act_reg[`MTO_RM_SH_STEP_SEC_LO_SEC_LO]
  };
  assign step_ns = act_reg[`MTO_RM_SH_STEP_NS_NS];
  assign step_frac = act_reg[`MTO_RM_SH_STEP_FRAC_FRAC];

  generate
    for (g = 0; g < P; g = g + 1) begin : g_port
      wire [PSH_W-1:0] active;

      assign active = pact_reg[PSH_W*g+:PSH_W];
      assign cfg_rx_lat[32*g+:32] = active[`MTO_RM_PSH_RX_LAT_LAT];
      assign cfg_tx_lat[32*g+:32] = active[`MTO_RM_PSH_TX_LAT_LAT];
      assign cfg_asym[32*g+:32] = active[`MTO_RM_PSH_ASYM_ASYM];
    end
  endgenerate

  //--------------------------------------------------------------------------
  // Setup phase: decode the address and register the read data
  //--------------------------------------------------------------------------

  // Pad the per-port inputs to the largest build
  wire [            MAX_PORTS-1:0] link_pad;
  wire [            MAX_PORTS-1:0] ph_ok_pad;
  wire [            MAX_PORTS-1:0] in_range_pad;
  wire [            MAX_PORTS-1:0] stopped_pad;
  wire [         32*MAX_PORTS-1:0] fdet_pad;
  wire [`MTO_HREC_W*MAX_PORTS-1:0] rx_data_pad;
  wire [`MTO_HREC_W*MAX_PORTS-1:0] tx_data_pad;
  wire [          7*MAX_PORTS-1:0] rx_level_pad;
  wire [          7*MAX_PORTS-1:0] tx_level_pad;
  wire [      PSH_W*MAX_PORTS-1:0] psh_pad;

  generate
    if (P < MAX_PORTS) begin : g_pad
      assign link_pad     = {{(MAX_PORTS - P) {1'b0}}, sts_link};
      assign ph_ok_pad    = {{(MAX_PORTS - P) {1'b0}}, sts_ph_ok};
      assign in_range_pad = {{(MAX_PORTS - P) {1'b0}}, sts_in_range};
      assign stopped_pad  = {{(MAX_PORTS - P) {1'b0}}, sts_stopped};
      assign fdet_pad     = {{(32 * (MAX_PORTS - P)) {1'b0}}, sts_fdet};
      assign rx_data_pad  = {{(`MTO_HREC_W * (MAX_PORTS - P)) {1'b0}}, rx_fifo_data};
      assign tx_data_pad  = {{(`MTO_HREC_W * (MAX_PORTS - P)) {1'b0}}, tx_fifo_data};
      assign rx_level_pad = {{(7 * (MAX_PORTS - P)) {1'b0}}, rx_fifo_level};
      assign tx_level_pad = {{(7 * (MAX_PORTS - P)) {1'b0}}, tx_fifo_level};
      assign psh_pad      = {{(PSH_W * (MAX_PORTS - P)) {1'b0}}, psh_reg};
    end else begin : g_full
      assign link_pad     = sts_link;
      assign ph_ok_pad    = sts_ph_ok;
      assign in_range_pad = sts_in_range;
      assign stopped_pad  = sts_stopped;
      assign fdet_pad     = sts_fdet;
      assign rx_data_pad  = rx_fifo_data;
      assign tx_data_pad  = tx_fifo_data;
      assign rx_level_pad = rx_fifo_level;
      assign tx_level_pad = tx_fifo_level;
      assign psh_pad      = psh_reg;
    end
  endgenerate

  wire [11:0] addr;
  wire        aligned;
  wire        read;
  wire        write;
  wire [ 5:0] sh_index;
  wire [ 2:0] psh_port;
  wire [ 1:0] psh_word;
  wire [ 2:0] psts_port;
  wire [ 2:0] fdet_port;
  wire [ 2:0] cnt_port;
  wire [ 3:0] xcnt_index;
  wire [ 2:0] rec_port;
  wire [ 3:0] rec_slot;
  wire        cnt_exch;
  wire        cnt_cand;
  wire [ 3:0] cnt_index;
  wire [31:0] cnt_word;
  wire [ 7:0] cand_count;

  assign addr       = s_apb_paddr;
  assign aligned    = addr[1:0] == 2'b00;
  assign read       = !s_apb_pwrite;
  assign write      = s_apb_pwrite;
  assign sh_index   = addr[7:2] - SH_BASE[7:2];
  assign psh_port   = addr[6:4];
  assign psh_word   = addr[3:2];
  assign psts_port  = addr[4:2];
  assign fdet_port  = addr[4:2];
  assign cnt_port   = addr[8:6];
  assign xcnt_index = addr[5:2];
  assign rec_port   = addr[8:6];
  assign rec_slot   = addr[5:2];
  assign cnt_exch   = addr >= XCNT_BASE;
  assign cnt_cand   = addr >= CXCNT_BASE;
  assign cnt_index  = cnt_exch ? xcnt_index : addr[5:2];

  mto_regs_cnt #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cnt (
      .clk         (clk),
      .rst         (rst),
      .cnt_inc_port(cnt_inc_port),
      .cnt_inc_exch(cnt_inc_exch),
      .cand_cnt_inc(cand_cnt_inc),
      .cand_valid  (sts_cand_valid),
      .rd_exch     (cnt_exch),
      .rd_cand     (cnt_cand),
      .rd_port     (cnt_port),
      .rd_index    (cnt_index),
      .rd_data     (cnt_word),
      .cand_count  (cand_count)
  );

  // Host record word w of a FIFO head entry
  function [31:0] record_word;
    input [`MTO_HREC_W-1:0] entry;
    input present;
    input coarse_valid;
    input [1:0] word;
    reg [`MTO_SEC_W-1:0] sec;
    begin
      sec = entry[`MTO_TS_SEC];
      case (word)
        2'd0:
        record_word = {
          entry[`MTO_HREC_SEQ_ID],
          entry[`MTO_HREC_DOMAIN],
          entry[`MTO_HREC_MSG_TYPE],
          1'b1,
          coarse_valid && entry[`MTO_HREC_COARSE],
          2'b00
        };
        2'd1: record_word = {entry[`MTO_TS_FRAC], sec[47:32]};
        2'd2: record_word = sec[31:0];
        default: record_word = {2'b00, entry[`MTO_TS_NS]};
      endcase
      if (!present) begin
        record_word = 32'd0;
      end
    end
  endfunction

  reg                   hit;
  reg                   read_only;
  reg [`MTO_HREC_W-1:0] rx_head;
  reg [`MTO_HREC_W-1:0] tx_head;
  reg                   rx_present;
  reg                   tx_present;

  always @* begin
    prdata_next     = 32'd0;
    hit             = 1'b0;
    read_only       = 1'b1;
    shadow_hit_next = 1'b0;
    commit_req_next = 1'b0;
    capture_next    = 1'b0;
    sh_sel_next     = {SH_WORDS{1'b0}};
    psh_sel_next    = {(PSH_WORDS * P) {1'b0}};
    rx_pop_next     = {P{1'b0}};
    tx_pop_next     = {P{1'b0}};
    irq_sel_next    = {SELS{1'b0}};

    rx_head         = rx_data_pad[`MTO_HREC_W*rec_port+:`MTO_HREC_W];
    tx_head         = tx_data_pad[`MTO_HREC_W*rec_port+:`MTO_HREC_W];
    rx_present      = |rx_level_pad[7*rec_port+:7];
    tx_present      = |tx_level_pad[7*rec_port+:7];

    // Single registers
    case (addr)
      `MTO_RM_ID: begin
        hit         = 1'b1;
        prdata_next = `MTO_RM_ID_ID_RST;
      end
      `MTO_RM_PARAMS: begin
        hit                                    = 1'b1;
        prdata_next[`MTO_RM_PARAMS_NUM_PORTS]  = NUM_PORTS[3:0];
        prdata_next[`MTO_RM_PARAMS_LOG2N]      = DDMTD_LOG2N[4:0];
        prdata_next[`MTO_RM_PARAMS_FIFO_DEPTH] = TS_FIFO_DEPTH[6:0];
      end
      `MTO_RM_COMMIT: begin
        hit             = 1'b1;
        read_only       = 1'b0;
        commit_req_next = s_apb_pstrb[0] && s_apb_pwdata[`MTO_RM_COMMIT_COMMIT];
      end
      `MTO_RM_COMMIT_STS: begin
        hit                                     = 1'b1;
        prdata_next[`MTO_RM_COMMIT_STS_PENDING] = pending_reg;
        prdata_next[`MTO_RM_COMMIT_STS_REFUSED] = refused_reg;
        prdata_next[`MTO_RM_COMMIT_STS_APPLIED] = applied_reg;
        prdata_next[`MTO_RM_COMMIT_STS_FIELD]   = field_reg;
      end
      `MTO_RM_GEN: begin
        hit         = 1'b1;
        prdata_next = gen_reg;
      end
      `MTO_RM_SNAP: begin
        hit          = 1'b1;
        read_only    = 1'b0;
        capture_next = s_apb_pstrb[0] && s_apb_pwdata[`MTO_RM_SNAP_CAPTURE];
      end
      `MTO_RM_SNAP_SEC_HI: begin
        hit                                     = 1'b1;
        prdata_next[`MTO_RM_SNAP_SEC_HI_SEC_HI] = snap_sec_reg[47:32];
      end
      `MTO_RM_SNAP_SEC_LO: begin
        hit         = 1'b1;
        prdata_next = snap_sec_reg[31:0];
      end
      `MTO_RM_SNAP_NS: begin
        hit                             = 1'b1;
        prdata_next[`MTO_RM_SNAP_NS_NS] = snap_ns_reg;
      end
      `MTO_RM_SNAP_FRAC: begin
        hit         = 1'b1;
        prdata_next = snap_frac_reg;
      end
      `MTO_RM_IRQ_STATUS: begin
        hit                      = 1'b1;
        read_only                = 1'b0;
        prdata_next              = irq_status;
        irq_sel_next[SEL_STATUS] = 1'b1;
      end
      `MTO_RM_IRQ_ENABLE: begin
        hit                      = 1'b1;
        read_only                = 1'b0;
        prdata_next              = irq_enable;
        irq_sel_next[SEL_ENABLE] = 1'b1;
      end
      `MTO_RM_IRQ_RAW: begin
        hit         = 1'b1;
        prdata_next = irq_raw;
      end
      `MTO_RM_IRQ_FIFO_STATUS: begin
        hit                           = 1'b1;
        read_only                     = 1'b0;
        prdata_next                   = irq_fifo_status;
        irq_sel_next[SEL_FIFO_STATUS] = 1'b1;
      end
      `MTO_RM_IRQ_FIFO_ENABLE: begin
        hit                           = 1'b1;
        read_only                     = 1'b0;
        prdata_next                   = irq_fifo_enable;
        irq_sel_next[SEL_FIFO_ENABLE] = 1'b1;
      end
      `MTO_RM_IRQ_FIFO_RAW: begin
        hit         = 1'b1;
        prdata_next = irq_fifo_raw;
      end
      `MTO_RM_SERVO_STS: begin
        hit                                    = 1'b1;
        prdata_next[`MTO_RM_SERVO_STS_STATE]   = sts_servo_state;
        prdata_next[`MTO_RM_SERVO_STS_LOCKED]  = sts_locked;
        prdata_next[`MTO_RM_SERVO_STS_ALIGNED] = sts_aligned;
        prdata_next[`MTO_RM_SERVO_STS_OFS_BIG] = sts_ofs_big;
        prdata_next[`MTO_RM_SERVO_STS_REF_OK]  = sts_ref_ok;
      end
      `MTO_RM_FFW_HI: begin
        hit                                = 1'b1;
        prdata_next[`MTO_RM_FFW_HI_FFW_HI] = sts_ffw[39:32];
      end
      `MTO_RM_FFW_LO: begin
        hit         = 1'b1;
        prdata_next = sts_ffw[31:0];
      end
      `MTO_RM_TRIM_HI: begin
        hit                                  = 1'b1;
        prdata_next[`MTO_RM_TRIM_HI_TRIM_HI] = sts_trim[39:32];
      end
      `MTO_RM_TRIM_LO: begin
        hit         = 1'b1;
        prdata_next = sts_trim[31:0];
      end
      `MTO_RM_OFFSET_HI: begin
        hit         = 1'b1;
        prdata_next = sts_ofs[63:32];
      end
      `MTO_RM_OFFSET_LO: begin
        hit         = 1'b1;
        prdata_next = sts_ofs[31:0];
      end
      `MTO_RM_MPD: begin
        hit         = 1'b1;
        prdata_next = sts_mpd;
      end
      `MTO_RM_PHASE_ERR: begin
        hit         = 1'b1;
        prdata_next = sts_phase_err;
      end
      `MTO_RM_RESIDUE: begin
        hit         = 1'b1;
        prdata_next = sts_residue;
      end
      `MTO_RM_BIG_OFS_SEC: begin
        hit         = 1'b1;
        prdata_next = sts_big_sec;
      end
      `MTO_RM_BIG_OFS_NS: begin
        hit         = 1'b1;
        prdata_next = sts_big_ns;
      end
      `MTO_RM_CAND_STS: begin
        hit                                 = 1'b1;
        prdata_next[`MTO_RM_CAND_STS_VALID] = sts_cand_valid;
        prdata_next[`MTO_RM_CAND_STS_COUNT] = cand_count;
      end
      `MTO_RM_CAND_OFS_HI: begin
        hit         = 1'b1;
        prdata_next = sts_cand_ofs[63:32];
      end
      `MTO_RM_CAND_OFS_LO: begin
        hit         = 1'b1;
        prdata_next = sts_cand_ofs[31:0];
      end
      `MTO_RM_CAND_MPD: begin
        hit         = 1'b1;
        prdata_next = sts_cand_mpd;
      end
      `MTO_RM_PSTEP_HI: begin
        hit         = 1'b1;
        prdata_next = pstep_rem[63:32];
      end
      `MTO_RM_PSTEP_LO: begin
        hit         = 1'b1;
        prdata_next = pstep_rem[31:0];
      end
      default: begin
      end
    endcase

    // Global shadow bank
    if (addr >= SH_BASE && addr < SH_END && aligned) begin
      hit                   = 1'b1;
      read_only             = 1'b0;
      shadow_hit_next       = 1'b1;
      prdata_next           = sh_reg[32*sh_index+:32];
      sh_sel_next[sh_index] = 1'b1;
    end

    // Per-port shadow bank
    if (addr >= PSH_BASE && addr < PSH_END && aligned && psh_word < PSH_WORDS) begin
      hit                                       = 1'b1;
      read_only                                 = 1'b0;
      shadow_hit_next                           = 1'b1;
      prdata_next                               = psh_pad[PSH_W*psh_port+32*psh_word+:32];
      psh_sel_next[PSH_WORDS*psh_port+psh_word] = 1'b1;
    end

    // Port status
    if (addr >= PSTS_BASE && addr < PSTS_END && aligned) begin
      hit                                    = 1'b1;
      prdata_next[`MTO_RM_PORT_STS_LINK]     = link_pad[psts_port];
      prdata_next[`MTO_RM_PORT_STS_PHASE_OK] = ph_ok_pad[psts_port];
      prdata_next[`MTO_RM_PORT_STS_IN_RANGE] = in_range_pad[psts_port];
      prdata_next[`MTO_RM_PORT_STS_STOPPED]  = stopped_pad[psts_port];
    end

    if (addr >= FDET_BASE && addr < FDET_END && aligned) begin
      hit         = 1'b1;
      prdata_next = fdet_pad[32*fdet_port+:32];
    end

    // Counters
    if ((addr >= CNT_BASE && addr < CNT_END || addr >= XCNT_BASE && addr < XCNT_END ||
         addr >= CXCNT_BASE && addr < CXCNT_END) && aligned) begin
      hit         = 1'b1;
      prdata_next = cnt_word;
    end

    // Record windows, where a read of word 3 of a present record pops it
    if (addr >= REC_BASE && addr < REC_END && aligned) begin
      if (rec_slot[3:2] == 2'd0) begin
        hit         = 1'b1;
        prdata_next = record_word(rx_head, rx_present, 1'b1, rec_slot[1:0]);
        for (i = 0; i < P; i = i + 1) begin
          rx_pop_next[i] = read && rx_present && rec_slot[1:0] == POP_WORD && rec_port == i[2:0];
        end
      end
      if (rec_slot == SLOT_RXLVL) begin
        hit                              = 1'b1;
        prdata_next[`MTO_RM_RXLVL_LEVEL] = rx_level_pad[7*rec_port+:7];
      end
      if (rec_slot[3:2] == SLOT_TXREC) begin
        hit         = 1'b1;
        prdata_next = record_word(tx_head, tx_present, 1'b0, rec_slot[1:0]);
        for (i = 0; i < P; i = i + 1) begin
          tx_pop_next[i] = read && tx_present && rec_slot[1:0] == POP_WORD && rec_port == i[2:0];
        end
      end
      if (rec_slot == SLOT_TXLVL) begin
        hit                              = 1'b1;
        prdata_next[`MTO_RM_TXLVL_LEVEL] = tx_level_pad[7*rec_port+:7];
      end
    end

    // Writes reach only the writable registers
    error_next = !hit || (write && read_only);
    if (!hit || write) begin
      prdata_next = 32'd0;
    end
    if (!hit || read) begin
      sh_sel_next     = {SH_WORDS{1'b0}};
      psh_sel_next    = {(PSH_WORDS * P) {1'b0}};
      commit_req_next = 1'b0;
      capture_next    = 1'b0;
      irq_sel_next    = {SELS{1'b0}};
    end
    if (!hit || read_only) begin
      shadow_hit_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      prdata_reg     <= 32'd0;
      error_reg      <= 1'b0;
      shadow_hit_reg <= 1'b0;
      commit_req_reg <= 1'b0;
      capture_reg    <= 1'b0;
      sh_sel_reg     <= {SH_WORDS{1'b0}};
      psh_sel_reg    <= {(PSH_WORDS * P) {1'b0}};
      irq_sel_reg    <= {SELS{1'b0}};
    end else if (setup) begin
      prdata_reg     <= prdata_next;
      error_reg      <= error_next;
      shadow_hit_reg <= shadow_hit_next && write;
      commit_req_reg <= commit_req_next;
      capture_reg    <= capture_next;
      sh_sel_reg     <= sh_sel_next;
      psh_sel_reg    <= psh_sel_next;
      irq_sel_reg    <= irq_sel_next;
    end
  end

  // Pop in the access phase, which always follows the setup phase, so the
  // next setup phase sees the new head. The pulse comes from a flop to keep
  // the APB inputs out of the FIFO pointer logic.
  always @(posedge clk) begin
    if (rst) begin
      rx_pop_reg <= {P{1'b0}};
      tx_pop_reg <= {P{1'b0}};
    end else begin
      rx_pop_reg <= setup ? rx_pop_next : {P{1'b0}};
      tx_pop_reg <= setup ? tx_pop_next : {P{1'b0}};
    end
  end

  assign rx_fifo_pop = rx_pop_reg;
  assign tx_fifo_pop = tx_pop_reg;

  //--------------------------------------------------------------------------
  // Interrupts
  //--------------------------------------------------------------------------

  wire ref_in_range;

  assign ref_in_range = in_range_pad[cfg_ref_port];

  mto_regs_irq #(
      .NUM_PORTS(NUM_PORTS)
  ) u_irq (
      .clk              (clk),
      .rst              (rst),
      .epoch            (epoch),
      .sts_servo_state  (sts_servo_state),
      .sts_locked       (sts_locked),
      .sts_aligned      (sts_aligned),
      .sts_ffw_wait     (sts_ffw_wait),
      .sts_switchover   (sts_switchover),
      .ref_in_range     (ref_in_range),
      .commit_applied   (apply),
      .commit_refused   (commit_refused),
      .cnt_inc_exch     (cnt_inc_exch),
      .cnt_inc_port     (cnt_inc_port),
      .rx_fifo_level    (rx_fifo_level),
      .tx_fifo_level    (tx_fifo_level),
      .status_clear     (irq_clear),
      .fifo_status_clear(irq_fifo_clear),
      .enable_write     (irq_enable_write),
      .fifo_enable_write(irq_fifo_enable_write),
      .write_data       (write_bytes),
      .write_mask       (byte_mask),
      .status           (irq_status),
      .enable           (irq_enable),
      .raw              (irq_raw),
      .fifo_status      (irq_fifo_status),
      .fifo_enable      (irq_fifo_enable),
      .fifo_raw         (irq_fifo_raw),
      .irq              (irq)
  );

endmodule
