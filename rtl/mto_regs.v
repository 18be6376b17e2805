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

    output wire                    m_step_valid,
    output wire [  `MTO_SEC_W-1:0] m_step_sec,
    output wire [   `MTO_NS_W-1:0] m_step_ns,
    output wire [`MTO_TFRAC_W-1:0] m_step_frac,

    output wire                   m_pstep_valid,
    output wire [`MTO_PEND_W-1:0] m_pstep_add,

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
    input wire [           `MTO_OFS_W-1:0] sts_ofs,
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
    input wire [           `MTO_OFS_W-1:0] sts_cand_ofs,
    input wire [                     31:0] sts_cand_mpd,
    input wire                             sts_ref_valid,
    input wire [          `MTO_PEND_W-1:0] pstep_rem,
    input wire                             sts_switchover,

    input wire [16*NUM_PORTS-1:0] cnt_inc_port,
    input wire [             9:0] cnt_inc_exch,
    input wire [             9:0] cand_cnt_inc,

    input  wire [ `MTO_HREC_W*NUM_PORTS-1:0] rx_fifo_data,
    input  wire [`MTO_LEVEL_W*NUM_PORTS-1:0] rx_fifo_level,
    output wire [             NUM_PORTS-1:0] rx_fifo_pop,
    input  wire [ `MTO_HREC_W*NUM_PORTS-1:0] tx_fifo_data,
    input  wire [`MTO_LEVEL_W*NUM_PORTS-1:0] tx_fifo_level,
    output wire [             NUM_PORTS-1:0] tx_fifo_pop,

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

  // Interrupt register selects
  localparam SEL_STATUS = `MTO_IRQ_SEL_STATUS;
  localparam SEL_ENABLE = `MTO_IRQ_SEL_ENABLE;
  localparam SEL_FIFO_STATUS = `MTO_IRQ_SEL_FIFO_STATUS;
  localparam SEL_FIFO_ENABLE = `MTO_IRQ_SEL_FIFO_ENABLE;
  localparam SELS = `MTO_IRQ_SELS;

  integer i;
  genvar g;

  // APB phases
  wire setup;
  wire access;

  assign setup        = s_apb_psel && !s_apb_penable;
  assign access       = s_apb_psel && s_apb_penable && !rst;
  assign s_apb_pready = !rst;

  // Hold the register state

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
  wire [           31:0] prdata_next;
  reg                    error_reg;
  wire                   error_next;
  reg                    shadow_hit_reg;
  wire                   shadow_hit_next;
  reg                    commit_req_reg;
  wire                   commit_req_next;
  reg                    capture_reg;
  wire                   capture_next;
  reg  [   SH_WORDS-1:0] sh_sel_reg;
  wire [   SH_WORDS-1:0] sh_sel_next;
  reg  [PSH_WORDS*P-1:0] psh_sel_reg;
  wire [PSH_WORDS*P-1:0] psh_sel_next;
  reg  [          P-1:0] rx_pop_reg;
  wire [          P-1:0] rx_pop_next;
  reg  [          P-1:0] tx_pop_reg;
  wire [          P-1:0] tx_pop_next;
  reg  [       SELS-1:0] irq_sel_reg;
  wire [       SELS-1:0] irq_sel_next;

  // Interrupt registers
  wire [           31:0] irq_status;
  wire [           31:0] irq_enable;
  wire [           31:0] irq_raw;
  wire [           31:0] irq_fifo_status;
  wire [           31:0] irq_fifo_enable;
  wire [           31:0] irq_fifo_raw;

  // Serve the access phase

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
      .clk(clk),
      .rst(rst),
      .apply(apply),
      .ref_port_new(sh_reg[`MTO_RM_SH_REF_PORT_PORT]),
      .port_shadow(psh_reg),
      .port_next(pact_next),
      .ref_port_old(act_reg[`MTO_RM_SH_REF_PORT_PORT]),
      .cand_en_old(act_reg[`MTO_RM_SH_CAND_CTRL_ENABLE]),
      .cand_port_old(act_reg[`MTO_RM_SH_CAND_CTRL_PORT]),
      .master_id_new({
        sh_reg[`MTO_RM_SH_MASTER_ID_HI_CLOCK_ID_HI],
        sh_reg[`MTO_RM_SH_MASTER_ID_LO_CLOCK_ID_LO],
        sh_reg[`MTO_RM_SH_MASTER_PORT_PORT_NUMBER]
      }),
      .cand_master_old(cfg_cand_master_id),
      .ph_ok(sts_ph_ok),
      .sts_ofs(sts_ofs),
      .sts_cand_ofs(sts_cand_ofs),
      .sts_cand_valid(sts_cand_valid),
      .sts_ref_valid(sts_ref_valid),
      .commit_handover(commit_handover),
      .m_pstep_valid(m_pstep_valid),
      .m_pstep_add(m_pstep_add)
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

  // Drive the active configuration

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
  assign m_step_valid = step_valid_reg;
  assign m_step_sec = {
    act_reg[`MTO_RM_SH_STEP_SEC_HI_SEC_HI], act_reg[`MTO_RM_SH_STEP_SEC_LO_SEC_LO]
  };
  assign m_step_ns = act_reg[`MTO_RM_SH_STEP_NS_NS];
  assign m_step_frac = act_reg[`MTO_RM_SH_STEP_FRAC_FRAC];

  generate
    for (g = 0; g < P; g = g + 1) begin : g_port
      wire [PSH_W-1:0] active;

      assign active = pact_reg[PSH_W*g+:PSH_W];
      assign cfg_rx_lat[32*g+:32] = active[`MTO_RM_PSH_RX_LAT_LAT];
      assign cfg_tx_lat[32*g+:32] = active[`MTO_RM_PSH_TX_LAT_LAT];
      assign cfg_asym[32*g+:32] = active[`MTO_RM_PSH_ASYM_ASYM];
    end
  endgenerate

  // Decode the address and register the read data

  wire        cnt_exch;
  wire        cnt_cand;
  wire [ 2:0] cnt_port;
  wire [ 3:0] cnt_index;
  wire [31:0] cnt_word;
  wire [ 7:0] cand_count;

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

  mto_regs_decode #(
      .NUM_PORTS    (NUM_PORTS),
      .DDMTD_LOG2N  (DDMTD_LOG2N),
      .TS_FIFO_DEPTH(TS_FIFO_DEPTH)
  ) u_decode (
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .pending        (pending_reg),
      .refused        (refused_reg),
      .applied        (applied_reg),
      .field          (field_reg),
      .generation     (gen_reg),
      .snap_sec       (snap_sec_reg),
      .snap_ns        (snap_ns_reg),
      .snap_frac      (snap_frac_reg),
      .shadow         (sh_reg),
      .port_shadow    (psh_reg),
      .irq_status     (irq_status),
      .irq_enable     (irq_enable),
      .irq_raw        (irq_raw),
      .irq_fifo_status(irq_fifo_status),
      .irq_fifo_enable(irq_fifo_enable),
      .irq_fifo_raw   (irq_fifo_raw),
      .sts_servo_state(sts_servo_state),
      .sts_locked     (sts_locked),
      .sts_aligned    (sts_aligned),
      .sts_ofs_big    (sts_ofs_big),
      .sts_ref_ok     (sts_ref_ok),
      .sts_ffw        (sts_ffw),
      .sts_trim       (sts_trim),
      .sts_ofs        (sts_ofs),
      .sts_mpd        (sts_mpd),
      .sts_phase_err  (sts_phase_err),
      .sts_residue    (sts_residue),
      .sts_big_sec    (sts_big_sec),
      .sts_big_ns     (sts_big_ns),
      .sts_cand_valid (sts_cand_valid),
      .sts_cand_ofs   (sts_cand_ofs),
      .sts_cand_mpd   (sts_cand_mpd),
      .pstep_rem      (pstep_rem),
      .sts_link       (sts_link),
      .sts_ph_ok      (sts_ph_ok),
      .sts_in_range   (sts_in_range),
      .sts_stopped    (sts_stopped),
      .sts_fdet       (sts_fdet),
      .cnt_exch       (cnt_exch),
      .cnt_cand       (cnt_cand),
      .cnt_port       (cnt_port),
      .cnt_index      (cnt_index),
      .cnt_word       (cnt_word),
      .cand_count     (cand_count),
      .rx_fifo_data   (rx_fifo_data),
      .rx_fifo_level  (rx_fifo_level),
      .tx_fifo_data   (tx_fifo_data),
      .tx_fifo_level  (tx_fifo_level),
      .read_data      (prdata_next),
      .error          (error_next),
      .shadow_hit     (shadow_hit_next),
      .commit_req     (commit_req_next),
      .capture        (capture_next),
      .shadow_sel     (sh_sel_next),
      .port_shadow_sel(psh_sel_next),
      .rx_pop         (rx_pop_next),
      .tx_pop         (tx_pop_next),
      .irq_sel        (irq_sel_next)
  );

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
      shadow_hit_reg <= shadow_hit_next && s_apb_pwrite;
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

  // Raise the interrupts

  // Pad the range flags to eight ports, so that a reference port at or above
  // NUM_PORTS reads as out of range.
  wire [MAX_PORTS-1:0] in_range_pad;
  wire                 ref_in_range;

  generate
    if (P < MAX_PORTS) begin : g_pad
      assign in_range_pad = {{(MAX_PORTS - P) {1'b0}}, sts_in_range};
    end else begin : g_full
      assign in_range_pad = sts_in_range;
    end
  endgenerate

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
