// Marettimo-PTP register file testbench

`include "mto_defs.vh"

module tb_regs;

  parameter int NUM_PORTS = 4;
  parameter int DDMTD_LOG2N = 14;
  parameter int TS_FIFO_DEPTH = 16;
  localparam int P = NUM_PORTS;
  localparam int PORT_COUNTERS = 13;
  localparam int EXCH_COUNTERS = 10;
  localparam int CAND_COUNTERS = 10;
  localparam int CXCNT_OFFSETS = 7;
  localparam int WATCHDOG = 2000000;

  //--------------------------------------------------------------------------
  // Clock, reset and the device
  //--------------------------------------------------------------------------

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [             11:0] paddr;
  logic [             31:0] pwdata;
  logic [              3:0] pstrb;
  wire  [             31:0] prdata;
  wire                      pready;
  wire                      pslverr;
  logic                     epoch;

  wire                      cfg_servo_en;
  wire                      cfg_time_en;
  wire                      cfg_align_en;
  wire  [              2:0] cfg_ref_port;
  wire  [              7:0] cfg_domain;
  wire  [             79:0] cfg_master_id;
  wire  [             63:0] cfg_own_clock_id;
  wire  [  `MTO_GAIN_W-1:0] cfg_fll_gain;
  wire  [  `MTO_GAIN_W-1:0] cfg_freq_kp;
  wire  [  `MTO_GAIN_W-1:0] cfg_freq_ki;
  wire  [  `MTO_GAIN_W-1:0] cfg_time_kp;
  wire  [  `MTO_GAIN_W-1:0] cfg_time_ki;
  wire  [  `MTO_GAIN_W-1:0] cfg_align_gain;
  wire  [             31:0] cfg_ffw_max;
  wire  [             31:0] cfg_ffw_dmax;
  wire  [             31:0] cfg_slew_max;
  wire  [             31:0] cfg_align_max;
  wire  [             31:0] cfg_trim_max;
  wire  [             31:0] cfg_lock_ph_thr;
  wire  [             31:0] cfg_unlock_ph_thr;
  wire  [             31:0] cfg_lock_ofs_thr;
  wire  [             31:0] cfg_unlock_ofs_thr;
  wire  [              7:0] cfg_lock_cnt;
  wire  [             31:0] cfg_align_thr;
  wire  [             31:0] cfg_unalign_thr;
  wire  [             31:0] cfg_dly_gate;
  wire  [             31:0] cfg_ofs_gate;
  wire  [              7:0] cfg_reseed_cnt;
  wire  [              3:0] cfg_dly_filt;
  wire  [             15:0] cfg_exch_timeout;
  wire  [             15:0] cfg_dgl_win;
  wire  [              7:0] cfg_one_step_en;
  wire  [              7:0] cfg_one_step_norec;
  wire  [             23:0] cfg_pps_width;
  wire                      cfg_per_en;
  wire  [   `MTO_SEC_W-1:0] cfg_per_start_sec;
  wire  [    `MTO_NS_W-1:0] cfg_per_start_ns;
  wire  [    `MTO_NS_W-1:0] cfg_per_period;
  wire  [             15:0] cfg_per_width;
  wire  [         32*P-1:0] cfg_rx_lat;
  wire  [         32*P-1:0] cfg_tx_lat;
  wire  [         32*P-1:0] cfg_asym;
  wire                      cfg_cand_en;
  wire  [              2:0] cfg_cand_port;
  wire  [             79:0] cfg_cand_master_id;
  wire  [   `MTO_GEN_W-1:0] cfg_gen;
  wire                      commit_applied;
  wire                      commit_handover;
  wire                      step_valid;
  wire  [   `MTO_SEC_W-1:0] step_sec;
  wire  [    `MTO_NS_W-1:0] step_ns;
  wire  [ `MTO_TFRAC_W-1:0] step_frac;
  wire                      pstep_valid;
  wire  [             63:0] pstep_add;

  logic [   `MTO_SEC_W-1:0] tod_sec;
  logic [    `MTO_NS_W-1:0] tod_ns;
  logic [             31:0] tod_frac;
  logic [              2:0] sts_servo_state;
  logic                     sts_locked;
  logic                     sts_aligned;
  logic                     sts_ref_ok;
  logic                     sts_ffw_wait;
  logic [   `MTO_FFW_W-1:0] sts_ffw;
  logic [  `MTO_TRIM_W-1:0] sts_trim;
  logic [             31:0] sts_phase_err;
  logic [             31:0] sts_residue;
  logic [             63:0] sts_ofs;
  logic [             31:0] sts_mpd;
  logic                     sts_ofs_big;
  logic [             31:0] sts_big_sec;
  logic [             31:0] sts_big_ns;
  logic [            P-1:0] sts_link;
  logic [            P-1:0] sts_ph_ok;
  logic [            P-1:0] sts_in_range;
  logic [            P-1:0] sts_stopped;
  logic [`MTO_FDET_W*P-1:0] sts_fdet;
  logic                     sts_cand_valid;
  logic [             63:0] sts_cand_ofs;
  logic [             31:0] sts_cand_mpd;
  logic                     sts_ref_valid;
  logic [             63:0] pstep_rem;
  logic                     sts_switchover;
  logic [         16*P-1:0] cnt_inc_port;
  logic [              9:0] cnt_inc_exch;
  logic [              9:0] cand_cnt_inc;
  logic [`MTO_HREC_W*P-1:0] rx_fifo_data;
  logic [          7*P-1:0] rx_fifo_level;
  wire  [            P-1:0] rx_fifo_pop;
  logic [`MTO_HREC_W*P-1:0] tx_fifo_data;
  logic [          7*P-1:0] tx_fifo_level;
  wire  [            P-1:0] tx_fifo_pop;
  wire                      irq;

  mto_regs #(
      .NUM_PORTS    (NUM_PORTS),
      .DDMTD_LOG2N  (DDMTD_LOG2N),
      .TS_FIFO_DEPTH(TS_FIFO_DEPTH)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_paddr       (paddr),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (pstrb),
      .s_apb_prdata      (prdata),
      .s_apb_pready      (pready),
      .s_apb_pslverr     (pslverr),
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
      .cfg_cand_en       (cfg_cand_en),
      .cfg_cand_port     (cfg_cand_port),
      .cfg_cand_master_id(cfg_cand_master_id),
      .cfg_gen           (cfg_gen),
      .commit_applied    (commit_applied),
      .commit_handover   (commit_handover),
      .m_step_valid        (step_valid),
      .m_step_sec          (step_sec),
      .m_step_ns           (step_ns),
      .m_step_frac         (step_frac),
      .m_pstep_valid       (pstep_valid),
      .m_pstep_add         (pstep_add),
      .tod_sec           (tod_sec),
      .tod_ns            (tod_ns),
      .tod_frac          (tod_frac),
      .sts_servo_state   (sts_servo_state),
      .sts_locked        (sts_locked),
      .sts_aligned       (sts_aligned),
      .sts_ref_ok        (sts_ref_ok),
      .sts_ffw_wait      (sts_ffw_wait),
      .sts_ffw           (sts_ffw),
      .sts_trim          (sts_trim),
      .sts_phase_err     (sts_phase_err),
      .sts_residue       (sts_residue),
      .sts_ofs           (sts_ofs),
      .sts_mpd           (sts_mpd),
      .sts_ofs_big       (sts_ofs_big),
      .sts_big_sec       (sts_big_sec),
      .sts_big_ns        (sts_big_ns),
      .sts_link          (sts_link),
      .sts_ph_ok         (sts_ph_ok),
      .sts_in_range      (sts_in_range),
      .sts_stopped       (sts_stopped),
      .sts_fdet          (sts_fdet),
      .sts_cand_valid    (sts_cand_valid),
      .sts_cand_ofs      (sts_cand_ofs),
      .sts_cand_mpd      (sts_cand_mpd),
      .sts_ref_valid     (sts_ref_valid),
      .pstep_rem         (pstep_rem),
      .sts_switchover    (sts_switchover),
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

  //--------------------------------------------------------------------------
  // Results
  //--------------------------------------------------------------------------

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_regs: FAIL at %0t: %s", $time, what);
    end
  endfunction

  //--------------------------------------------------------------------------
  // Register table from doc/registers.csv
  //--------------------------------------------------------------------------

  typedef struct {
    string         reg_name;
    int            offset;
    int            pstride;
    int            istride;
    int            icount;
    bit            per_port;
    string access;
    string         field;
    int            msb;
    int            lsb;
    longint        reset;
    bit            ranged;
    longint        low;
    longint        high;
  } field_t;

  typedef struct {
    string         name;
    string access;
    bit [31:0]     mask;
    bit [31:0]     reset;
    int            port;
    int            index;
  } reg_t;

  field_t fields    [$];
  reg_t   regs      [int];
  int     reg_fields[int] [$];

  task automatic exp_add(string r, int offset, int pstride, int istride, int icount, int per_port,
                         string access, string f, int msb, int lsb, longint reset, int ranged,
                         longint low, longint high);
    field_t e;
    e.reg_name = r;
    e.offset   = offset;
    e.pstride  = pstride;
    e.istride  = istride;
    e.icount   = icount;
    e.per_port = per_port[0];
    e.access   = access;
    e.field    = f;
    e.msb      = msb;
    e.lsb      = lsb;
    e.reset    = reset;
    e.ranged   = ranged[0];
    e.low      = low;
    e.high     = high;
    fields.push_back(e);
  endtask

  `include "unit/tb_regs_exp.svh"

  function automatic bit [31:0] field_mask(int fi);
    return 32'((64'd1 << (fields[fi].msb + 1)) - (64'd1 << fields[fi].lsb));
  endfunction

  // Expand the repeated rows into one entry per address
  function automatic void build_map();
    for (int fi = 0; fi < fields.size(); fi++) begin
      int ports = fields[fi].per_port ? P : 1;
      for (int p = 0; p < ports; p++) begin
        for (int k = 0; k < fields[fi].icount; k++) begin
          int   a = fields[fi].offset + fields[fi].pstride * p + fields[fi].istride * k;
          reg_t r;
          if (regs.exists(a)) begin
            r = regs[a];
          end else begin
            r.name   = fields[fi].reg_name;
            r.access = fields[fi].access;
            r.mask   = 0;
            r.reset  = 0;
            r.port   = p;
            r.index  = k;
          end
          r.mask |= field_mask(fi);
          r.reset |= 32'(fields[fi].reset << fields[fi].lsb);
          regs[a] = r;
          reg_fields[a].push_back(fi);
        end
      end
    end
  endfunction

  function automatic int find_field(string r, string f);
    foreach (fields[i]) begin
      if (fields[i].reg_name == r && fields[i].field == f) return i;
    end
    $fatal(1, "tb_regs: no field %s.%s", r, f);
    return -1;
  endfunction

  function automatic int addr_of(string r, int p = 0, int k = 0);
    foreach (fields[i]) begin
      if (fields[i].reg_name == r)
        return fields[i].offset + fields[i].pstride * p + fields[i].istride * k;
    end
    $fatal(1, "tb_regs: no register %s", r);
    return -1;
  endfunction

  function automatic longint get_field(bit [31:0] w, int fi);
    return longint'((w & field_mask(fi)) >> fields[fi].lsb);
  endfunction

  function automatic bit [31:0] set_field(bit [31:0] w, int fi, longint v);
    return (w & ~field_mask(fi)) | (32'(v << fields[fi].lsb) & field_mask(fi));
  endfunction

  function automatic bit [31:0] put(bit [31:0] w, string r, string f, longint v);
    return set_field(w, find_field(r, f), v);
  endfunction

  //--------------------------------------------------------------------------
  // Reference model
  //--------------------------------------------------------------------------

  typedef struct {
    bit [15:0] seq;
    bit [7:0]  domain;
    bit [3:0]  msg;
    bit        coarse;
    bit [47:0] sec;
    bit [29:0] ns;
    bit [15:0] frac;
  } rec_t;

  // Pending step of the commit applied in cycle E, due in E + 1 and E + 2
  typedef struct {
    bit        handover;
    bit        valid;
    bit [63:0] add;
  } pstep_t;

  bit              [ 31:0] m_sh             [int];
  bit              [ 31:0] m_act            [int];
  bit                      m_pending;
  bit                      m_step;
  bit                      m_refused;
  bit                      m_applied;
  bit              [  7:0] m_field;
  bit              [ 31:0] m_gen;
  bit                      m_applied_pulse;
  bit                      m_step_pulse;
  bit                      m_step_next;
  bit              [ 47:0] m_snap_sec;
  bit              [ 29:0] m_snap_ns;
  bit              [ 31:0] m_snap_frac;
  longint unsigned         m_cnt            [            P] [16];
  longint unsigned         m_xcnt           [EXCH_COUNTERS];
  longint unsigned         m_cxcnt          [CAND_COUNTERS];
  int                      m_cand_count;
  rec_t                    rxq              [            P] [ $];
  rec_t                    txq              [            P] [ $];

  // FIFO heads as the device sees them in the current cycle
  rec_t                    rx_head_seen     [            P];
  rec_t                    tx_head_seen     [            P];
  int                      rx_level_seen    [            P];
  int                      tx_level_seen    [            P];

  // Setup-phase expectations for the following access phase
  bit                      setup_seen;
  bit              [ 31:0] exp_rdata;
  bit              [P-1:0] exp_rx_pop;
  bit              [P-1:0] exp_tx_pop;

  // Expected active outputs, rebuilt whenever the active bank changes
  logic            [255:0] exp_cfg          [string];

  int                      cycle;
  int                      model_errors;
  int                      commits_applied;
  int                      commits_refused;
  int                      pops_seen;
  int                      steps_seen;
  pstep_t                  m_pstep_now;
  pstep_t                  m_pstep_next;
  bit                      m_handover_pulse;
  int                      psteps_seen;
  int                      handovers_seen;


  // Interrupt model
  bit              [ 31:0] m_irq_status;
  bit              [ 31:0] m_irq_enable;
  bit              [ 31:0] m_irq_raw;
  bit              [ 31:0] m_fifo_status;
  bit              [ 31:0] m_fifo_enable;
  bit              [ 31:0] m_fifo_raw;
  bit              [ 31:0] m_irq_clear;
  bit              [ 31:0] m_fifo_clear;
  bit                      m_irq;
  bit                      m_prev_locked;
  bit                      m_prev_aligned;
  bit                      m_prev_holdover;
  int                      irq_cycles;
  bit                      in_reset;
  int                      lost_transfers;

  // Traffic switches
  bit                      fifo_traffic;
  bit                      cnt_traffic;
  bit                      sts_traffic;
  bit                      hold_fifos;

  // Single counter pulses, one every other cycle
  int                      pulse_left;
  int                      pulse_port;
  int                      pulse_index;
  bit                      pulse_phase;
  int                      cand_pulse_left;
  bit                      cand_pulse_phase;

  function automatic longint act_field(string r, string f, int p = 0);
    int fi = find_field(r, f);
    return get_field(m_act[fields[fi].offset+fields[fi].pstride*p], fi);
  endfunction

  function automatic longint sh_field(string r, string f, int p = 0);
    int fi = find_field(r, f);
    return get_field(m_sh[fields[fi].offset+fields[fi].pstride*p], fi);
  endfunction

  // Floor of x / 2, from the truncating divide
  function automatic logic signed [127:0] floor_half(logic signed [127:0] x);
    if (x >= 0) return x / 2;
    return -((-x + 1) / 2);
  endfunction

  function automatic logic signed [127:0] sat64(logic signed [127:0] x);
    logic signed [127:0] top = (128'sd1 <<< 63) - 1;
    logic signed [127:0] bottom = -(128'sd1 <<< 63);
    if (x > top) return top;
    if (x < bottom) return bottom;
    return x;
  endfunction

  // Pending step of a commit applied now, from the old active and the shadow
  // bank of the model and the exchange inputs of the apply cycle
  function automatic pstep_t pstep_expect(logic [63:0] ofs_ref, logic [63:0] ofs_cand,
                                          bit cand_valid, bit ref_valid);
    pstep_t              e;
    int                  r_old = int'(act_field("REF_PORT", "PORT"));
    int                  r = int'(sh_field("REF_PORT", "PORT"));
    logic signed [127:0] d_rx;
    logic signed [127:0] d_tx;
    logic signed [127:0] d_asym;
    logic signed [127:0] o_r;
    logic signed [127:0] o_c;
    logic signed [127:0] s;
    logic signed [127:0] amount;
    bit          [ 79:0] m_new;
    bit          [ 79:0] c_old;
    d_rx = sh_field("RX_LAT", "LAT", r) - act_field("RX_LAT", "LAT", r);
    d_tx = sh_field("TX_LAT", "LAT", r) - act_field("TX_LAT", "LAT", r);
    d_asym = longint'($signed(32'(sh_field("ASYM", "ASYM", r)))) -
        longint'($signed(32'(act_field("ASYM", "ASYM", r))));
    o_r = $signed(ofs_ref);
    o_c = $signed(ofs_cand);
    s = floor_half(d_tx - d_rx) - d_asym;
    m_new = {
      32'(sh_field("MASTER_ID_HI", "CLOCK_ID_HI")),
      32'(sh_field("MASTER_ID_LO", "CLOCK_ID_LO")),
      16'(sh_field("MASTER_PORT", "PORT_NUMBER"))
    };
    c_old = {
      32'(act_field("CAND_MASTER_ID_HI", "CLOCK_ID_HI")),
      32'(act_field("CAND_MASTER_ID_LO", "CLOCK_ID_LO")),
      16'(act_field("CAND_MASTER_PORT", "PORT_NUMBER"))
    };
    e.handover = r != r_old && act_field("CAND_CTRL", "ENABLE") == 1 &&
        act_field("CAND_CTRL", "PORT") == r && m_new == c_old && sts_ph_ok[r] && cand_valid &&
        ref_valid;
    if (r == r_old) amount = -s * 65536;
    else if (e.handover) amount = -(s + o_c - o_r) * 65536;
    else amount = 0;
    amount  = sat64(amount);
    e.valid = amount != 0;
    e.add   = 64'(amount);
    return e;
  endfunction

  function automatic void build_exp_cfg();
    logic [255:0] rx;
    logic [255:0] tx;
    logic [255:0] asym;
    exp_cfg["servo_en"] = 256'(act_field("CTRL", "SERVO_EN"));
    exp_cfg["time_en"] = 256'(act_field("CTRL", "TIME_EN"));
    exp_cfg["align_en"] = 256'(act_field("CTRL", "ALIGN_EN"));
    exp_cfg["ref_port"] = 256'(act_field("REF_PORT", "PORT"));
    exp_cfg["domain"] = 256'(act_field("DOMAIN", "DOMAIN"));
    exp_cfg["master_id"] = {
      176'd0,
      act_field("MASTER_ID_HI", "CLOCK_ID_HI") [31:0],
      act_field("MASTER_ID_LO", "CLOCK_ID_LO") [31:0],
      act_field("MASTER_PORT", "PORT_NUMBER") [15:0]
    };
    exp_cfg["own_clock_id"] = {
      192'd0,
      act_field("OWN_ID_HI", "CLOCK_ID_HI") [31:0],
      act_field("OWN_ID_LO", "CLOCK_ID_LO") [31:0]
    };
    exp_cfg["fll_gain"] = {
      233'd0, act_field("FLL_GAIN", "SHIFT") [6:0], act_field("FLL_GAIN", "MANT") [15:0]
    };
    exp_cfg["freq_kp"] = {
      233'd0, act_field("FREQ_KP", "SHIFT") [6:0], act_field("FREQ_KP", "MANT") [15:0]
    };
    exp_cfg["freq_ki"] = {
      233'd0, act_field("FREQ_KI", "SHIFT") [6:0], act_field("FREQ_KI", "MANT") [15:0]
    };
    exp_cfg["time_kp"] = {
      233'd0, act_field("TIME_KP", "SHIFT") [6:0], act_field("TIME_KP", "MANT") [15:0]
    };
    exp_cfg["time_ki"] = {
      233'd0, act_field("TIME_KI", "SHIFT") [6:0], act_field("TIME_KI", "MANT") [15:0]
    };
    exp_cfg["align_gain"] = {
      233'd0, act_field("ALIGN_GAIN", "SHIFT") [6:0], act_field("ALIGN_GAIN", "MANT") [15:0]
    };
    exp_cfg["ffw_max"] = 256'(act_field("FFW_MAX", "MAX"));
    exp_cfg["ffw_dmax"] = 256'(act_field("FFW_DMAX", "DMAX"));
    exp_cfg["slew_max"] = 256'(act_field("SLEW_MAX", "MAX"));
    exp_cfg["align_max"] = 256'(act_field("ALIGN_MAX", "MAX"));
    exp_cfg["trim_max"] = 256'(act_field("TRIM_MAX", "MAX"));
    exp_cfg["lock_ph_thr"] = 256'(act_field("LOCK_PH_THR", "THR"));
    exp_cfg["unlock_ph_thr"] = 256'(act_field("UNLOCK_PH_THR", "THR"));
    exp_cfg["lock_ofs_thr"] = 256'(act_field("LOCK_OFS_THR", "THR"));
    exp_cfg["unlock_ofs_thr"] = 256'(act_field("UNLOCK_OFS_THR", "THR"));
    exp_cfg["lock_cnt"] = 256'(act_field("LOCK_CNT", "CNT"));
    exp_cfg["align_thr"] = 256'(act_field("ALIGN_THR", "THR"));
    exp_cfg["unalign_thr"] = 256'(act_field("UNALIGN_THR", "THR"));
    exp_cfg["dly_gate"] = 256'(act_field("DLY_GATE", "GATE"));
    exp_cfg["ofs_gate"] = 256'(act_field("OFS_GATE", "GATE"));
    exp_cfg["reseed_cnt"] = 256'(act_field("RESEED_CNT", "CNT"));
    exp_cfg["dly_filt"] = 256'(act_field("DLY_FILT", "SHIFT"));
    exp_cfg["exch_timeout"] = 256'(act_field("EXCH_TIMEOUT", "EPOCHS"));
    exp_cfg["dgl_win"] = 256'(act_field("DGL_WIN", "WIN"));
    exp_cfg["one_step_en"] = 256'(act_field("TX_CTRL", "ONE_STEP_EN"));
    exp_cfg["one_step_norec"] = 256'(act_field("TX_CTRL", "ONE_STEP_NOREC"));
    exp_cfg["pps_width"] = 256'(act_field("PPS_WIDTH", "CYCLES"));
    exp_cfg["per_en"] = 256'(act_field("PER_CTRL", "ENABLE"));
    exp_cfg["per_start_sec"] = {
      208'd0,
      act_field("PER_START_SEC_HI", "SEC_HI") [15:0],
      act_field("PER_START_SEC_LO", "SEC_LO") [31:0]
    };
    exp_cfg["per_start_ns"] = 256'(act_field("PER_START_NS", "NS"));
    exp_cfg["per_period"] = 256'(act_field("PER_PERIOD", "NS"));
    exp_cfg["per_width"] = 256'(act_field("PER_WIDTH", "CYCLES"));
    exp_cfg["step_sec"] = {
      208'd0, act_field("STEP_SEC_HI", "SEC_HI") [15:0], act_field("STEP_SEC_LO", "SEC_LO") [31:0]
    };
    exp_cfg["step_ns"] = 256'(act_field("STEP_NS", "NS"));
    exp_cfg["step_frac"] = 256'(act_field("STEP_FRAC", "FRAC"));
    rx = 0;
    tx = 0;
    asym = 0;
    for (int p = 0; p < P; p++) begin
      rx[32*p+:32]   = 32'(act_field("RX_LAT", "LAT", p));
      tx[32*p+:32]   = 32'(act_field("TX_LAT", "LAT", p));
      asym[32*p+:32] = 32'(act_field("ASYM", "ASYM", p));
    end
    exp_cfg["rx_lat"] = rx;
    exp_cfg["tx_lat"] = tx;
    exp_cfg["asym"] = asym;
    exp_cfg["cand_en"] = 256'(act_field("CAND_CTRL", "ENABLE"));
    exp_cfg["cand_port"] = 256'(act_field("CAND_CTRL", "PORT"));
    exp_cfg["cand_master_id"] = {
      176'd0,
      act_field("CAND_MASTER_ID_HI", "CLOCK_ID_HI") [31:0],
      act_field("CAND_MASTER_ID_LO", "CLOCK_ID_LO") [31:0],
      act_field("CAND_MASTER_PORT", "PORT_NUMBER") [15:0]
    };
  endfunction

  function automatic void model_error(string what);
    model_errors++;
    check(1'b0, what);
  endfunction

  function automatic void check_out(string name, logic [255:0] got);
    if (got !== exp_cfg[name]) begin
      model_error($sformatf(
                  "cfg_%s = %0h, expected %0h (cycle %0d)", name, got, exp_cfg[name], cycle));
    end
  endfunction

  function automatic void check_outputs();
    check_out("servo_en", 256'(cfg_servo_en));
    check_out("time_en", 256'(cfg_time_en));
    check_out("align_en", 256'(cfg_align_en));
    check_out("ref_port", 256'(cfg_ref_port));
    check_out("domain", 256'(cfg_domain));
    check_out("master_id", 256'(cfg_master_id));
    check_out("own_clock_id", 256'(cfg_own_clock_id));
    check_out("fll_gain", 256'(cfg_fll_gain));
    check_out("freq_kp", 256'(cfg_freq_kp));
    check_out("freq_ki", 256'(cfg_freq_ki));
    check_out("time_kp", 256'(cfg_time_kp));
    check_out("time_ki", 256'(cfg_time_ki));
    check_out("align_gain", 256'(cfg_align_gain));
    check_out("ffw_max", 256'(cfg_ffw_max));
    check_out("ffw_dmax", 256'(cfg_ffw_dmax));
    check_out("slew_max", 256'(cfg_slew_max));
    check_out("align_max", 256'(cfg_align_max));
    check_out("trim_max", 256'(cfg_trim_max));
    check_out("lock_ph_thr", 256'(cfg_lock_ph_thr));
    check_out("unlock_ph_thr", 256'(cfg_unlock_ph_thr));
    check_out("lock_ofs_thr", 256'(cfg_lock_ofs_thr));
    check_out("unlock_ofs_thr", 256'(cfg_unlock_ofs_thr));
    check_out("lock_cnt", 256'(cfg_lock_cnt));
    check_out("align_thr", 256'(cfg_align_thr));
    check_out("unalign_thr", 256'(cfg_unalign_thr));
    check_out("dly_gate", 256'(cfg_dly_gate));
    check_out("ofs_gate", 256'(cfg_ofs_gate));
    check_out("reseed_cnt", 256'(cfg_reseed_cnt));
    check_out("dly_filt", 256'(cfg_dly_filt));
    check_out("exch_timeout", 256'(cfg_exch_timeout));
    check_out("dgl_win", 256'(cfg_dgl_win));
    check_out("one_step_en", 256'(cfg_one_step_en));
    check_out("one_step_norec", 256'(cfg_one_step_norec));
    check_out("pps_width", 256'(cfg_pps_width));
    check_out("per_en", 256'(cfg_per_en));
    check_out("per_start_sec", 256'(cfg_per_start_sec));
    check_out("per_start_ns", 256'(cfg_per_start_ns));
    check_out("per_period", 256'(cfg_per_period));
    check_out("per_width", 256'(cfg_per_width));
    check_out("rx_lat", 256'(cfg_rx_lat));
    check_out("tx_lat", 256'(cfg_tx_lat));
    check_out("asym", 256'(cfg_asym));
    check_out("cand_en", 256'(cfg_cand_en));
    check_out("cand_port", 256'(cfg_cand_port));
    check_out("cand_master_id", 256'(cfg_cand_master_id));
    if (cfg_gen !== m_gen[7:0])
      model_error($sformatf("cfg_gen = %0d, expected %0d", cfg_gen, m_gen[7:0]));
    if (commit_applied !== m_applied_pulse)
      model_error($sformatf("commit_applied = %b", commit_applied));
    if (step_valid !== m_step_pulse) model_error($sformatf("step_valid = %b", step_valid));
    if (commit_handover !== m_handover_pulse)
      model_error($sformatf("commit_handover = %b, expected %b", commit_handover, m_handover_pulse
                  ));
    if (pstep_valid !== m_pstep_now.valid)
      model_error($sformatf("pstep_valid = %b, expected %b", pstep_valid, m_pstep_now.valid));
    if (pstep_valid && pstep_add !== m_pstep_now.add)
      model_error($sformatf("pstep_add = %h, expected %h", pstep_add, m_pstep_now.add));
    if (step_valid) begin
      check_out("step_sec", 256'(step_sec));
      check_out("step_ns", 256'(step_ns));
      check_out("step_frac", 256'(step_frac));
    end
    if (irq !== m_irq) model_error($sformatf("irq = %b, expected %b", irq, m_irq));
  endfunction

  // Host record words as given in the interface
  function automatic bit [31:0] record_word(rec_t r, int w, bit rx);
    case (w)
      0: return {r.seq, r.domain, r.msg, 1'b1, rx ? r.coarse : 1'b0, 2'b00};
      1: return {r.frac, r.sec[47:32]};
      2: return r.sec[31:0];
      default: return {2'b00, r.ns};
    endcase
  endfunction

  function automatic logic [`MTO_HREC_W-1:0] pack_record(rec_t r);
    logic [`MTO_HREC_W-1:0] d;
    d                     = '0;
    d[`MTO_HREC_SEQ_ID]   = r.seq;
    d[`MTO_HREC_DOMAIN]   = r.domain;
    d[`MTO_HREC_MSG_TYPE] = r.msg;
    d[`MTO_HREC_COARSE]   = r.coarse;
    d[`MTO_TS_SEC]        = r.sec;
    d[`MTO_TS_NS]         = r.ns;
    d[`MTO_TS_FRAC]       = r.frac;
    return d;
  endfunction

  function automatic rec_t random_record();
    rec_t r;
    r.seq    = 16'($urandom);
    r.domain = 8'($urandom);
    r.msg    = 4'($urandom);
    r.coarse = 1'($urandom);
    r.sec    = {16'($urandom), 32'($urandom)};
    r.ns     = 30'($urandom_range(0, 999999999));
    r.frac   = 16'($urandom);
    return r;
  endfunction

  // Expected read data of an address in the current cycle
  function automatic bit [31:0] expected_read(int a);
    reg_t        r;
    bit   [31:0] w;
    if (!regs.exists(a)) return 0;
    r = regs[a];
    w = 0;
    if (r.access == "SH") return m_sh[a];
    if (r.access == "WO") return 0;
    case (r.name)
      "ID", "PARAMS": w = r.reset;
      "COMMIT_STS": begin
        w = put(w, "COMMIT_STS", "PENDING", m_pending);
        w = put(w, "COMMIT_STS", "REFUSED", m_refused);
        w = put(w, "COMMIT_STS", "APPLIED", m_applied);
        w = put(w, "COMMIT_STS", "FIELD", m_field);
      end
      "GEN": w = m_gen;
      "IRQ_STATUS": w = m_irq_status;
      "IRQ_ENABLE": w = m_irq_enable;
      "IRQ_RAW": w = m_irq_raw;
      "IRQ_FIFO_STATUS": w = m_fifo_status;
      "IRQ_FIFO_ENABLE": w = m_fifo_enable;
      "IRQ_FIFO_RAW": w = m_fifo_raw;
      "SNAP_SEC_HI": w = put(w, "SNAP_SEC_HI", "SEC_HI", m_snap_sec[47:32]);
      "SNAP_SEC_LO": w = m_snap_sec[31:0];
      "SNAP_NS": w = put(w, "SNAP_NS", "NS", m_snap_ns);
      "SNAP_FRAC": w = m_snap_frac;
      "SERVO_STS": begin
        w = put(w, "SERVO_STS", "STATE", sts_servo_state);
        w = put(w, "SERVO_STS", "LOCKED", sts_locked);
        w = put(w, "SERVO_STS", "ALIGNED", sts_aligned);
        w = put(w, "SERVO_STS", "OFS_BIG", sts_ofs_big);
        w = put(w, "SERVO_STS", "REF_OK", sts_ref_ok);
      end
      "FFW_HI": w = put(w, "FFW_HI", "FFW_HI", sts_ffw[39:32]);
      "FFW_LO": w = sts_ffw[31:0];
      "TRIM_HI": w = put(w, "TRIM_HI", "TRIM_HI", sts_trim[39:32]);
      "TRIM_LO": w = sts_trim[31:0];
      "OFFSET_HI": w = sts_ofs[63:32];
      "OFFSET_LO": w = sts_ofs[31:0];
      "MPD": w = sts_mpd;
      "PHASE_ERR": w = sts_phase_err;
      "RESIDUE": w = sts_residue;
      "BIG_OFS_SEC": w = sts_big_sec;
      "BIG_OFS_NS": w = sts_big_ns;
      "CAND_STS": begin
        w = put(w, "CAND_STS", "VALID", sts_cand_valid);
        w = put(w, "CAND_STS", "COUNT", m_cand_count);
      end
      "CAND_OFS_HI": w = sts_cand_ofs[63:32];
      "CAND_OFS_LO": w = sts_cand_ofs[31:0];
      "CAND_MPD": w = sts_cand_mpd;
      "PSTEP_HI": w = pstep_rem[63:32];
      "PSTEP_LO": w = pstep_rem[31:0];
      "PORT_STS": begin
        w = put(w, "PORT_STS", "LINK", sts_link[r.port]);
        w = put(w, "PORT_STS", "PHASE_OK", sts_ph_ok[r.port]);
        w = put(w, "PORT_STS", "IN_RANGE", sts_in_range[r.port]);
        w = put(w, "PORT_STS", "STOPPED", sts_stopped[r.port]);
      end
      "FDET": w = sts_fdet[32*r.port+:32];
      "CNT": w = r.index < PORT_COUNTERS ? 32'(m_cnt[r.port][r.index]) : 32'd0;
      "XCNT": w = 32'(m_xcnt[r.index]);
      "CXCNT": w = 32'(m_cxcnt[r.index]);
      "RXREC":
      w = rx_level_seen[r.port] != 0 ? record_word(rx_head_seen[r.port], r.index, 1'b1) : 32'd0;
      "TXREC":
      w = tx_level_seen[r.port] != 0 ? record_word(tx_head_seen[r.port], r.index, 1'b0) : 32'd0;
      "RXLVL": w = put(w, "RXLVL", "LEVEL", rx_level_seen[r.port]);
      "TXLVL": w = put(w, "TXLVL", "LEVEL", tx_level_seen[r.port]);
      default: $fatal(1, "tb_regs: no read model for %s", r.name);
    endcase
    return w;
  endfunction

  // First out-of-range shadow register, or -1
  function automatic int first_range_failure();
    foreach (m_sh[a]) begin
      foreach (reg_fields[a][j]) begin
        int     fi = reg_fields[a][j];
        longint v;
        if (!fields[fi].ranged) continue;
        v = get_field(m_sh[a], fi);
        if (fields[fi].low < 0 && v[fields[fi].msb-fields[fi].lsb]) begin
          v = v - (longint'(1) << (fields[fi].msb - fields[fi].lsb + 1));
        end
        if (v < fields[fi].low || v > fields[fi].high) return a;
      end
    end
    return -1;
  endfunction

  function automatic bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strobe,
                                      bit [31:0] mask);
    bit [31:0] bytes;
    bytes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    return ((old & ~bytes) | (data & bytes)) & mask;
  endfunction

  // Bits of the per-port interrupt fields that exist in this build
  function automatic bit [31:0] fifo_port_mask();
    return {4{8'((1 << P) - 1)}};
  endfunction

  // Compute the set condition of every status bit
  function automatic void irq_sources();
    bit       holdover = sts_servo_state == 3'd3;
    int       ref_port = int'(act_field("REF_PORT", "PORT"));
    bit [7:0] rx_ne = 0;
    bit [7:0] rx_ov = 0;
    bit [7:0] tx_ne = 0;
    bit [7:0] tx_ov = 0;
    m_irq_raw = 0;
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "LOCK", sts_locked && !m_prev_locked);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "UNLOCK", !sts_locked && m_prev_locked);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "ALIGN", sts_aligned && !m_prev_aligned);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "UNALIGN", !sts_aligned && m_prev_aligned);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "HOLDOVER", holdover && !m_prev_holdover);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "HOLDOVER_EXIT", !holdover && m_prev_holdover);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "SWITCHOVER", sts_switchover);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "COMMIT_APPLIED", epoch && m_pending);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "STALE_FUP", cnt_inc_exch[1]);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "STALE_DRESP", cnt_inc_exch[2]);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "GAP", cnt_inc_exch[3]);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "DLY_OUTLIER", cnt_inc_exch[4]);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "OFS_OUTLIER", cnt_inc_exch[5]);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "FFW_WAIT", epoch && sts_ffw_wait);
    m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "REF_RANGE", !sts_in_range[ref_port]);
    for (int p = 0; p < P; p++) begin
      rx_ne[p] = rx_level_seen[p] != 0;
      tx_ne[p] = tx_level_seen[p] != 0;
      rx_ov[p] = cnt_inc_port[16*p+1];
      tx_ov[p] = cnt_inc_port[16*p+10];
    end
    m_fifo_raw = 0;
    m_fifo_raw = put(m_fifo_raw, "IRQ_FIFO_STATUS", "RX_NONEMPTY", rx_ne);
    m_fifo_raw = put(m_fifo_raw, "IRQ_FIFO_STATUS", "RX_OVERFLOW", rx_ov);
    m_fifo_raw = put(m_fifo_raw, "IRQ_FIFO_STATUS", "TX_NONEMPTY", tx_ne);
    m_fifo_raw = put(m_fifo_raw, "IRQ_FIFO_STATUS", "TX_OVERFLOW", tx_ov);
    m_prev_locked = sts_locked;
    m_prev_aligned = sts_aligned;
    m_prev_holdover = holdover;
  endfunction

  function automatic void model_reset();
    foreach (regs[a]) begin
      if (regs[a].access == "SH") begin
        m_sh[a]  = regs[a].reset;
        m_act[a] = regs[a].reset;
      end
    end
    m_pending       = 0;
    m_step          = 0;
    m_refused       = 0;
    m_applied       = 0;
    m_field         = 0;
    m_gen           = 0;
    m_applied_pulse = 0;
    m_step_pulse    = 0;
    m_step_next     = 0;
    m_snap_sec      = 0;
    m_snap_ns       = 0;
    m_snap_frac     = 0;
    m_irq_status    = 0;
    m_irq_enable    = 0;
    m_fifo_status   = 0;
    m_fifo_enable   = 0;
    m_irq           = 0;
    m_prev_locked   = 0;
    m_prev_aligned  = 0;
    m_prev_holdover = 0;
    exp_rx_pop      = 0;
    exp_tx_pop      = 0;
    for (int p = 0; p < P; p++) begin
      for (int k = 0; k < 16; k++) m_cnt[p][k] = 0;
    end
    for (int k = 0; k < EXCH_COUNTERS; k++) m_xcnt[k] = 0;
    for (int k = 0; k < CAND_COUNTERS; k++) m_cxcnt[k] = 0;
    m_cand_count     = 0;
    m_pstep_now      = '{default: 0};
    m_pstep_next     = '{default: 0};
    m_handover_pulse = 0;
    build_exp_cfg();
  endfunction

  // Access phase of the transfer ending at this edge
  function automatic void model_access();
    int a = int'(paddr);
    bit err = 0;
    bit hit = regs.exists(a);
    if (!hit) begin
      err = 1;
    end else if (pwrite) begin
      case (regs[a].access)
        "RO": err = 1;
        "SH": begin
          if (m_pending) err = 1;
          else m_sh[a] = merge(m_sh[a], pwdata, pstrb, regs[a].mask);
        end
        "W1C": begin
          bit [31:0] ones = merge(32'd0, pwdata, pstrb, 32'hFFFF_FFFF);
          if (regs[a].name == "IRQ_STATUS") m_irq_clear = ones;
          else m_fifo_clear = ones;
        end
        "RW": begin
          if (regs[a].name == "IRQ_ENABLE")
            m_irq_enable = merge(m_irq_enable, pwdata, pstrb, regs[a].mask);
          else m_fifo_enable = merge(m_fifo_enable, pwdata, pstrb, regs[a].mask & fifo_port_mask());
        end
        default: begin
          if (regs[a].name == "COMMIT" && pstrb[0] && pwdata[0]) begin
            if (m_pending) begin
              err = 1;
            end else begin
              int bad = first_range_failure();
              m_refused = bad >= 0;
              if (bad >= 0) m_irq_raw = put(m_irq_raw, "IRQ_STATUS", "COMMIT_REFUSED", 1);
              if (bad >= 0) commits_refused++;
              m_applied = 0;
              m_pending = bad < 0;
              m_field   = bad >= 0 ? 8'(bad >> 2) : 8'd0;
              m_step    = pwdata[1];
            end
          end
          if (regs[a].name == "SNAP" && pstrb[0] && pwdata[0]) begin
            m_snap_sec  = tod_sec;
            m_snap_ns   = tod_ns;
            m_snap_frac = tod_frac;
          end
        end
      endcase
    end
    if (pslverr !== err)
      model_error($sformatf("pslverr = %b at %03h (write %b)", pslverr, a, pwrite));
    if (!pwrite && prdata !== exp_rdata) begin
      model_error($sformatf("read %03h = %08h, expected %08h", a, prdata, exp_rdata));
    end
    if (pready !== 1'b1) model_error("pready low in the access phase");
  endfunction

  // Access phase of a transfer whose setup phase the core reset took
  function automatic void lost_access();
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== 32'd0) begin
      model_error($sformatf(
                  "lost transfer at %03h: pready %b pslverr %b prdata %08h, expected 1 0 0",
                  paddr,
                  pready,
                  pslverr,
                  prdata
                  ));
    end
    lost_transfers++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "tb_regs: watchdog expired at cycle %0d", cycle);
    if (rst) begin
      if (pready !== 1'b0) model_error("pready high during reset");
      if (in_reset && irq !== 1'b0) model_error("irq high after a reset edge");
      in_reset = 1'b1;
      setup_seen = 1'b0;
      model_reset();
    end else begin
      bit access;
      bit apply;
      in_reset = 1'b0;
      access   = psel && penable;

      // Compare the outputs of the cycle that ends here
      check_outputs();
      if (rx_fifo_pop !== (access ? exp_rx_pop : '0) || tx_fifo_pop !== (access ? exp_tx_pop : '0)) begin
        model_error($sformatf(
                    "pop rx %b tx %b, expected rx %b tx %b",
                    rx_fifo_pop,
                    tx_fifo_pop,
                    exp_rx_pop,
                    exp_tx_pop
                    ));
      end

      // Evaluate the interrupt sources before the access and the epoch act
      irq_sources();
      m_irq = |(m_irq_status & m_irq_enable) || |(m_fifo_status & m_fifo_enable);
      m_irq_clear = 0;
      m_fifo_clear = 0;
      if (m_irq) irq_cycles++;

      // Sample the setup phase
      if (psel && !penable) begin
        int a;
        a          = int'(paddr);
        setup_seen = 1'b1;
        exp_rdata  = pwrite ? 32'd0 : expected_read(a);
        exp_rx_pop = 0;
        exp_tx_pop = 0;
        if (!pwrite && regs.exists(a) && regs[a].index == 3) begin
          if (regs[a].name == "RXREC" && rx_level_seen[regs[a].port] != 0)
            exp_rx_pop[regs[a].port] = 1'b1;
          if (regs[a].name == "TXREC" && tx_level_seen[regs[a].port] != 0)
            exp_tx_pop[regs[a].port] = 1'b1;
        end
      end

      // Epoch and access effects
      apply           = epoch && m_pending;
      m_applied_pulse = apply;
      m_step_pulse    = m_step_next;
      m_step_next     = apply && m_step;

      // Form the pending step from the banks and inputs of the apply cycle
      m_pstep_now     = m_pstep_next;
      m_pstep_next    = '{default: 0};
      if (apply) m_pstep_next = pstep_expect(sts_ofs, sts_cand_ofs, sts_cand_valid, sts_ref_valid);
      m_handover_pulse = m_pstep_next.handover;
      if (pstep_valid) psteps_seen++;
      if (commit_handover) handovers_seen++;
      if (access && setup_seen) model_access();
      else if (access) lost_access();
      if (access) setup_seen = 1'b0;
      if (apply) begin
        foreach (m_sh[a]) m_act[a] = m_sh[a];
        m_gen++;
        m_pending = 0;
        m_applied = 1;
        commits_applied++;
        build_exp_cfg();
      end
      if (m_step_pulse) steps_seen++;

      // Update the sticky status, set after clear
      m_irq_status  = (m_irq_status & ~m_irq_clear) | m_irq_raw;
      m_fifo_status = (m_fifo_status & ~m_fifo_clear) | m_fifo_raw;

      // Counters
      for (int p = 0; p < P; p++) begin
        for (int k = 0; k < PORT_COUNTERS; k++) begin
          if (cnt_inc_port[16*p+k] && m_cnt[p][k] != 64'hFFFF_FFFF) m_cnt[p][k]++;
        end
      end
      for (int k = 0; k < EXCH_COUNTERS; k++) begin
        if (cnt_inc_exch[k] && m_xcnt[k] != 64'hFFFF_FFFF) m_xcnt[k]++;
      end
      for (int k = 0; k < CAND_COUNTERS; k++) begin
        if (cand_cnt_inc[k] && m_cxcnt[k] != 64'hFFFF_FFFF) m_cxcnt[k]++;
      end

      // Accepted candidate offsets since the channel last had none
      if (cand_cnt_inc[CXCNT_OFFSETS]) begin
        if (m_cand_count < 255) m_cand_count++;
      end else if (!sts_cand_valid) begin
        m_cand_count = 0;
      end

      // Record FIFOs
      for (int p = 0; p < P; p++) begin
        if (rx_fifo_pop[p] || tx_fifo_pop[p]) pops_seen++;
        if (rx_fifo_pop[p] && rxq[p].size() != 0) void'(rxq[p].pop_front());
        if (tx_fifo_pop[p] && txq[p].size() != 0) void'(txq[p].pop_front());
        if (fifo_traffic && !hold_fifos && $urandom_range(
                0, 15
            ) == 0 && rxq[p].size() < TS_FIFO_DEPTH) begin
          rxq[p].push_back(random_record());
        end
        if (fifo_traffic && !hold_fifos && $urandom_range(
                0, 15
            ) == 0 && txq[p].size() < TS_FIFO_DEPTH) begin
          txq[p].push_back(random_record());
        end
      end
    end

    drive_inputs();
  end

  // Present the FIFO heads and the traffic for the next cycle
  task automatic drive_inputs();
    for (int p = 0; p < P; p++) begin
      rx_fifo_data[`MTO_HREC_W*p+:`MTO_HREC_W] <= rxq[p].size() != 0 ? pack_record(rxq[p][0]) : '0;
      tx_fifo_data[`MTO_HREC_W*p+:`MTO_HREC_W] <= txq[p].size() != 0 ? pack_record(txq[p][0]) : '0;
      rx_fifo_level[7*p+:7]                    <= 7'(rxq[p].size());
      tx_fifo_level[7*p+:7]                    <= 7'(txq[p].size());
      rx_level_seen[p]                         <= rxq[p].size();
      tx_level_seen[p]                         <= txq[p].size();
      if (rxq[p].size() != 0) rx_head_seen[p] <= rxq[p][0];
      if (txq[p].size() != 0) tx_head_seen[p] <= txq[p][0];
    end
    tod_sec  <= {16'($urandom), 32'($urandom)};
    tod_ns   <= 30'($urandom_range(0, 999999999));
    tod_frac <= $urandom;
    if (cnt_traffic) begin
      for (int p = 0; p < P; p++) cnt_inc_port[16*p+:16] <= 16'($urandom & $urandom);
      cnt_inc_exch <= 10'($urandom & $urandom);
      cand_cnt_inc <= 10'($urandom & $urandom);
    end else begin
      cnt_inc_port <= '0;
      cnt_inc_exch <= '0;
      cand_cnt_inc <= '0;
      if (pulse_left > 0) begin
        if (!pulse_phase) begin
          cnt_inc_port[16*pulse_port+pulse_index] <= 1'b1;
          pulse_left--;
        end
        pulse_phase = !pulse_phase;
      end
      if (cand_pulse_left > 0) begin
        if (!cand_pulse_phase) begin
          cand_cnt_inc[CXCNT_OFFSETS] <= 1'b1;
          cand_pulse_left--;
        end
        cand_pulse_phase = !cand_pulse_phase;
      end
    end
    if (sts_traffic && $urandom_range(0, 7) == 0) begin
      sts_servo_state <= 3'($urandom);
      sts_locked      <= 1'($urandom);
      sts_aligned     <= 1'($urandom);
      sts_ref_ok      <= 1'($urandom);
      sts_ffw_wait    <= 1'($urandom);
      sts_ffw         <= {8'($urandom), 32'($urandom)};
      sts_trim        <= {8'($urandom), 32'($urandom)};
      sts_phase_err   <= $urandom;
      sts_residue     <= $urandom;
      sts_ofs         <= random_offset();
      sts_mpd         <= $urandom;
      sts_ofs_big     <= 1'($urandom);
      sts_big_sec     <= $urandom;
      sts_big_ns      <= $urandom;
      sts_link        <= P'($urandom);
      sts_ph_ok       <= P'($urandom);
      sts_in_range    <= P'($urandom);
      sts_stopped     <= P'($urandom);
      for (int p = 0; p < P; p++) sts_fdet[32*p+:32] <= $urandom;
      sts_cand_valid <= 1'($urandom);
      sts_ref_valid  <= 1'($urandom);
      sts_cand_ofs   <= random_offset();
      sts_cand_mpd   <= $urandom;
      pstep_rem      <= {32'($urandom), 32'($urandom)};
      sts_switchover <= $urandom_range(0, 3) == 0;
    end
  endtask

  // Offsets of every size, mostly small enough not to saturate a switchover
  function automatic logic [63:0] random_offset();
    case ($urandom_range(
        0, 3
    ))
      0: return 64'(longint'($signed(21'($urandom))));
      1: return 64'(longint'($signed(41'({$urandom, $urandom}))));
      2: return 64'(longint'($signed(49'({$urandom, $urandom}))));
      default: return {32'($urandom), 32'($urandom)};
    endcase
  endfunction

  //--------------------------------------------------------------------------
  // APB4 requester
  //--------------------------------------------------------------------------

  // Bus signals change on the falling edge. A transfer that starts in the
  // time step where the previous one ended follows it without an idle cycle.
  bit  epoch_in_access;
  time apb_end;

  task automatic apb(bit write, int a, bit [31:0] data, bit [3:0] strobe, output bit [31:0] rdata,
                     output bit err);
    int gap = $urandom_range(0, 3);
    if (gap == 0 && $time != apb_end) gap = 1;
    repeat (gap) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(a);
    pwdata  = write ? data : $urandom;
    pstrb   = write ? strobe : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    if (epoch_in_access) epoch = 1'b1;
    if (|exch_inc_in_access) cnt_inc_exch = exch_inc_in_access;
    if (|port_inc_in_access) cnt_inc_port = port_inc_in_access;
    @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    if (epoch_in_access) epoch = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    apb_end = $time;
  endtask

  task automatic apb_read(int a, output bit [31:0] rdata, output bit err);
    apb(1'b0, a, 32'd0, 4'b0000, rdata, err);
  endtask

  task automatic apb_write(int a, bit [31:0] data, output bit err, input bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    apb(1'b1, a, data, strobe, unused, err);
  endtask

  task automatic read_expect(int a, bit [31:0] expect_data, string what);
    bit [31:0] d;
    bit        e;
    apb_read(a, d, e);
    check(!e && d == expect_data, $sformatf(
          "%s: read %03h = %08h err %b, expected %08h", what, a, d, e, expect_data));
  endtask

  task automatic write_expect(int a, bit [31:0] data, bit expect_err, string what);
    bit e;
    apb_write(a, data, e);
    check(e == expect_err, $sformatf(
          "%s: write %03h pslverr %b, expected %b", what, a, e, expect_err));
  endtask

  task automatic pulse_epoch();
    @(negedge clk);
    epoch = 1'b1;
    @(negedge clk);
    epoch = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Helpers for directed tests
  //--------------------------------------------------------------------------

  int sh_addrs[$];
  int ranged_fields[$];
  int ranged_addrs[$];

  function automatic longint random_in_range(int fi);
    int     w = fields[fi].msb - fields[fi].lsb + 1;
    longint lo;
    longint hi;
    longint v;
    if (!fields[fi].ranged) return longint'({$urandom, $urandom}) & ((longint'(1) << w) - 1);
    lo = fields[fi].low;
    hi = fields[fi].high;
    case ($urandom_range(
        0, 3
    ))
      0: v = lo;
      1: v = hi;
      default: v = lo + longint'({$urandom, $urandom} % longint'(hi - lo + 1));
    endcase
    return v & ((longint'(1) << w) - 1);
  endfunction

  function automatic bit [31:0] random_valid_word(int a);
    bit [31:0] w = 0;
    foreach (reg_fields[a][j])
    w = set_field(w, reg_fields[a][j], random_in_range(reg_fields[a][j]));
    return w;
  endfunction

  // Whether a ranged field can hold a value outside its range at all
  function automatic bit has_bad_value(int fi);
    int w = fields[fi].msb - fields[fi].lsb + 1;
    if (fields[fi].low < 0)
      return fields[fi].low > -(longint'(1) << (w - 1)) ||
                                   fields[fi].high < (longint'(1) << (w - 1)) - 1;
    return fields[fi].low > 0 || fields[fi].high < (longint'(1) << w) - 1;
  endfunction

  // An out-of-range value for a ranged field, below or above the range
  function automatic longint random_bad(int fi);
    int     w = fields[fi].msb - fields[fi].lsb + 1;
    bit     signed_ = fields[fi].low < 0;
    longint type_lo = signed_ ? -(longint'(1) << (w - 1)) : 0;
    longint type_hi = signed_ ? (longint'(1) << (w - 1)) - 1 : (longint'(1) << w) - 1;
    bit     can_lo = fields[fi].low > type_lo;
    bit     can_hi = fields[fi].high < type_hi;
    longint v;
    if (can_lo && (!can_hi || $urandom_range(0, 1) == 0)) begin
      v = type_lo + longint'($urandom % longint'(fields[fi].low - type_lo));
    end else begin
      v = fields[fi].high + 1 + longint'($urandom % longint'(type_hi - fields[fi].high));
    end
    return v & ((longint'(1) << w) - 1);
  endfunction

  task automatic wait_idle(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic load_valid_shadow();
    bit e;
    foreach (sh_addrs[i]) begin
      apb_write(sh_addrs[i], random_valid_word(sh_addrs[i]), e);
      check(!e, $sformatf("shadow write %03h accepted", sh_addrs[i]));
    end
  endtask

  task automatic commit(bit step, output bit err);
    apb_write(addr_of("COMMIT"), {30'd0, step, 1'b1}, err);
  endtask

  function automatic bit [31:0] sts_word(bit pending, bit refused, bit applied, bit [7:0] code);
    bit [31:0] w = 0;
    w = put(w, "COMMIT_STS", "PENDING", pending);
    w = put(w, "COMMIT_STS", "REFUSED", refused);
    w = put(w, "COMMIT_STS", "APPLIED", applied);
    w = put(w, "COMMIT_STS", "FIELD", code);
    return w;
  endfunction

  // Counter presets through the hierarchy, test only
  localparam int PRESET_EXCH = -1;
  localparam int PRESET_CAND = -2;
  event        preset_event;
  int          preset_port;
  int          preset_index;
  logic [31:0] preset_value;

  // Banks 0 to 7 are the ports, 8 and 9 the XCNT and CXCNT counters
  for (genvar gb = 0; gb < 10; gb++) begin : g_preset_bank
    localparam int OWNER = gb == 8 ? PRESET_EXCH : (gb == 9 ? PRESET_CAND : gb);
    localparam int USED = gb == 8 ? EXCH_COUNTERS : (gb == 9 ? CAND_COUNTERS : (gb < P ? PORT_COUNTERS : 0));
    for (genvar gk = 0; gk < USED; gk++) begin : g_preset_cnt
      always @(preset_event) begin
        if (preset_port == OWNER && preset_index == gk) begin
          force dut.u_cnt.g_bank[gb].g_cnt[gk].g_used.count_reg = preset_value;
          release dut.u_cnt.g_bank[gb].g_cnt[gk].g_used.count_reg;
        end
      end
    end
  end

  // Port p, or the exchange or candidate counters
  task automatic preset_counter(int p, int k, bit [31:0] value);
    @(negedge clk);
    preset_port  = p;
    preset_index = k;
    preset_value = value;
    ->preset_event;
    if (p == PRESET_EXCH) m_xcnt[k] = value;
    else if (p == PRESET_CAND) m_cxcnt[k] = value;
    else m_cnt[p][k] = value;
  endtask

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  task automatic test_reset();
    $display("tb_regs: reset values");
    foreach (regs[a]) begin
      bit [31:0] value = regs[a].access == "WO" ? 32'd0 : regs[a].reset;

      // Level sources set their status bits in the first cycle after reset
      if (regs[a].name inside {"IRQ_STATUS", "IRQ_RAW", "IRQ_FIFO_STATUS", "IRQ_FIFO_RAW"})
        value = expected_read(a);
      read_expect(a, value, $sformatf("reset %s", regs[a].name));
    end
    check(irq == 1'b0, "irq low after reset");
    check(
        cfg_ref_port == 0 && cfg_pps_width == 24'h030000 && cfg_gen == 0 && !cfg_cand_en &&
          cfg_cand_port == 0 && cfg_cand_master_id == 0,
        "active outputs hold the reset values");
    check(!pstep_valid && !commit_handover, "no pending step after reset");

    // DGL_WIN resets to 2^(N-6) of the built N
    begin
      int dgl_by_n[int] = '{10: 16, 11: 32, 12: 64, 13: 128, 14: 256, 15: 512, 16: 1024};
      check(dgl_by_n.exists(DDMTD_LOG2N), $sformatf("N = %0d is a legal build", DDMTD_LOG2N));
      check(cfg_dgl_win == 16'(dgl_by_n[DDMTD_LOG2N]) && cfg_dgl_win == 16'(2 ** (DDMTD_LOG2N - 6)),
            $sformatf("cfg_dgl_win = %0d at N = %0d", cfg_dgl_win, DDMTD_LOG2N));
      read_expect(addr_of("DGL_WIN"), 32'(dgl_by_n[DDMTD_LOG2N]), $sformatf(
                  "DGL_WIN reads %0d at N = %0d", dgl_by_n[DDMTD_LOG2N], DDMTD_LOG2N));
    end
  endtask

  task automatic test_map();
    bit [31:0] d;
    bit        e;
    $display("tb_regs: address map, read-only and write-only registers");
    for (int a = 0; a < 4096; a += 4) begin
      apb_read(a, d, e);
      check(e == !regs.exists(a), $sformatf("read %03h pslverr %b", a, e));
      if (!regs.exists(a)) check(d == 0, $sformatf("read %03h outside the map returns zero", a));
    end
    for (int i = 0; i < 64; i++) begin
      int a = 4 * $urandom_range(0, 1023) + $urandom_range(1, 3);
      apb_read(a, d, e);
      check(e, $sformatf("misaligned read %03h refused", a));
    end
    foreach (regs[a]) begin
      if (regs[a].access == "RO")
        write_expect(a, $urandom, 1'b1, $sformatf("write to %s", regs[a].name));
      if (regs[a].access == "WO") read_expect(a, 32'd0, $sformatf("read of %s", regs[a].name));
    end
    for (int i = 0; i < 200; i++) begin
      int a = 4 * $urandom_range(0, 1023);
      if (!regs.exists(a)) write_expect(a, $urandom, 1'b1, "write outside the map");
    end
    foreach (sh_addrs[i])
      read_expect(sh_addrs[i], m_sh[sh_addrs[i]], "shadow after refused writes");
    read_expect(addr_of("GEN"), 32'd0, "GEN after refused writes");
  endtask

  task automatic test_shadow_rw();
    bit e;
    $display("tb_regs: shadow write and read-back with byte strobes");
    foreach (sh_addrs[i]) begin
      int        a = sh_addrs[i];
      bit [31:0] expected = m_sh[a];
      for (int n = 0; n < 4; n++) begin
        bit [31:0] data = $urandom;
        bit [ 3:0] strobe = n == 0 ? 4'hF : 4'($urandom);
        apb_write(a, data, e, strobe);
        check(!e, $sformatf("shadow write %03h", a));
        expected = merge(expected, data, strobe, regs[a].mask);
        read_expect(a, expected, $sformatf("read-back %s", regs[a].name));
      end
    end
    check(cfg_gen == 0, "shadow writes leave the active bank alone");
  endtask

  task automatic test_commit();
    bit [31:0] gen;
    bit [31:0] domain;
    bit        e;
    int        ctrl = addr_of("COMMIT_STS");
    $display("tb_regs: commit applied at the epoch");
    for (int n = 0; n < 4; n++) begin
      load_valid_shadow();
      domain = m_sh[addr_of("DOMAIN")];
      gen    = m_gen;
      wait_idle($urandom_range(0, 20));
      commit(1'b0, e);
      check(!e, "commit request accepted");
      read_expect(ctrl, sts_word(1, 0, 0, 0), "pending after the request");
      wait_idle($urandom_range(1, 50));
      check(cfg_gen == gen[7:0] && m_pending, "no change before the epoch");
      @(negedge clk);
      epoch = 1'b1;
      @(posedge clk);
      check(commit_applied == 1'b0 && cfg_gen == gen[7:0], "old bank during the epoch cycle");
      @(negedge clk);
      epoch = 1'b0;
      @(posedge clk);
      check(commit_applied == 1'b1 && cfg_gen == 8'(gen + 1) && cfg_domain == domain[7:0],
            "new bank and pulse in the cycle after the epoch");
      @(posedge clk);
      check(commit_applied == 1'b0, "commit_applied lasts one cycle");
      read_expect(ctrl, sts_word(0, 0, 1, 0), "applied after the epoch");
      read_expect(addr_of("GEN"), gen + 1, "GEN increments");
      pulse_epoch();
      read_expect(addr_of("GEN"), gen + 1, "GEN holds without a commit");
    end
  endtask

  task automatic test_range();
    bit e;
    int ctrl = addr_of("COMMIT_STS");
    $display("tb_regs: range refusals");
    foreach (ranged_fields[i]) begin
      int        fi = ranged_fields[i];
      int        a = ranged_addrs[i];
      bit [31:0] old = m_sh[a];
      bit [31:0] bad = set_field(old, fi, random_bad(fi));
      bit [31:0] gen = m_gen;
      apb_write(a, bad, e);
      check(!e, "out-of-range shadow write is accepted");
      commit($urandom_range(0, 1), e);
      check(!e, "refused commit gives no PSLVERR");
      read_expect(ctrl, sts_word(0, 1, 0, 8'(a >> 2)), $sformatf(
                  "refusal code for %s.%s", regs[a].name, fields[fi].field));
      pulse_epoch();
      wait_idle(2);
      read_expect(addr_of("GEN"), gen, "GEN unchanged by a refused commit");
      read_expect(a, bad, "shadow unchanged by a refused commit");
      apb_write(a, old, e);
    end

    // Two failures report the lower address
    begin
      int        last = ranged_fields.size() - 1;
      int        lo = ranged_addrs[0];
      int        hi = ranged_addrs[last];
      bit [31:0] old_lo = m_sh[lo];
      bit [31:0] old_hi = m_sh[hi];
      apb_write(hi, set_field(old_hi, ranged_fields[last], random_bad(ranged_fields[last])), e);
      apb_write(lo, set_field(old_lo, ranged_fields[0], random_bad(ranged_fields[0])), e);
      commit(1'b0, e);
      read_expect(ctrl, sts_word(0, 1, 0, 8'(lo >> 2)), "lowest failing register is reported");
      apb_write(lo, old_lo, e);
      apb_write(hi, old_hi, e);
      commit(1'b0, e);
      read_expect(ctrl, sts_word(1, 0, 0, 0), "next commit clears the refusal");
      pulse_epoch();
    end
  endtask

  task automatic test_epoch_collision();
    bit [31:0] gen;
    bit        e;
    int        ctrl = addr_of("COMMIT_STS");
    $display("tb_regs: commit request in an epoch cycle, writes while pending");
    for (int n = 0; n < 4; n++) begin
      load_valid_shadow();
      gen             = m_gen;
      epoch_in_access = 1'b1;
      commit(1'b0, e);
      epoch_in_access = 1'b0;
      check(!e, "commit in the epoch cycle accepted");
      wait_idle(2);
      check(cfg_gen == gen[7:0], "not applied at the epoch of the request");
      read_expect(ctrl, sts_word(1, 0, 0, 0), "still pending after that epoch");

      // Shadow write and second request while pending
      begin
        int        a = sh_addrs[$urandom_range(0, sh_addrs.size()-1)];
        bit [31:0] old = m_sh[a];
        write_expect(a, ~old, 1'b1, "shadow write while pending");
        read_expect(a, old, "shadow unchanged while pending");
        commit(1'b0, e);
        check(e, "commit request while pending");
        write_expect(addr_of("COMMIT"), 32'd0, 1'b0,
                     "COMMIT write without a request while pending");
      end
      pulse_epoch();
      wait_idle(1);
      check(cfg_gen == 8'(gen + 1), "applied at the next epoch");
    end
  endtask

  task automatic test_step();
    bit e;
    int steps;
    $display("tb_regs: time step with the commit");
    for (int n = 0; n < 6; n++) begin
      bit step = n % 2 == 0;
      load_valid_shadow();
      steps = steps_seen;
      commit(step, e);
      wait_idle($urandom_range(0, 10));
      fork
        pulse_epoch();
        begin
          bit applied_before = 0;
          repeat (4) begin
            @(posedge clk);
            if (step_valid) begin
              check(applied_before, "step_valid one cycle after commit_applied");
              check(step_sec == {m_sh[addr_of("STEP_SEC_HI")][15:0], m_sh[addr_of("STEP_SEC_LO"
                    )]} && step_ns == m_sh[addr_of("STEP_NS")][29:0] && step_frac == m_sh[addr_of(
                    "STEP_FRAC")][15:0], "staged step amount");
            end
            applied_before = commit_applied;
          end
        end
      join
      check(steps_seen - steps == int'(step), $sformatf(
            "step pulses %0d for COMMIT.step %b", steps_seen - steps, step));
    end
  endtask

  task automatic test_counters();
    $display("tb_regs: counters");
    cnt_traffic = 1;
    wait_idle(2000);
    cnt_traffic = 0;
    wait_idle(2);
    for (int p = 0; p < P; p++) begin
      for (int k = 0; k < 16; k++)
      read_expect(addr_of("CNT", p, k), 32'(m_cnt[p][k]), "counter value");
    end
    for (int k = 0; k < EXCH_COUNTERS; k++)
      read_expect(addr_of("XCNT", 0, k), 32'(m_xcnt[k]), "exchange counter");
    for (int k = 0; k < CAND_COUNTERS; k++)
      read_expect(addr_of("CXCNT", 0, k), 32'(m_cxcnt[k]), "candidate counter");
    for (int k = 0; k < EXCH_COUNTERS; k++)
      check(m_xcnt[k] > 0 && m_cxcnt[k] > 0, $sformatf("counter %0d of both channels moved", k));

    // Exact pulse count on one counter
    begin
      int p = $urandom_range(0, P - 1);
      int k = $urandom_range(0, PORT_COUNTERS - 1);
      bit [31:0] start_value = 32'(m_cnt[p][k]);
      @(negedge clk);
      pulse_port  = p;
      pulse_index = k;
      pulse_phase = 0;
      pulse_left  = 37;
      wait (pulse_left == 0);
      wait_idle(3);
      read_expect(addr_of("CNT", p, k), start_value + 37, "37 pulses counted");
    end

    // Exact pulse count on each candidate counter, none on the others
    for (int k = 0; k < CAND_COUNTERS; k++) begin
      bit [31:0] cand_before              [CAND_COUNTERS];
      bit [31:0] exch_before              [EXCH_COUNTERS];
      int        n = $urandom_range(1, 9);
      foreach (cand_before[j]) cand_before[j] = 32'(m_cxcnt[j]);
      foreach (exch_before[j]) exch_before[j] = 32'(m_xcnt[j]);
      repeat (n) begin
        @(negedge clk);
        cand_cnt_inc[k] = 1'b1;
        @(negedge clk);
      end
      wait_idle(2);
      for (int j = 0; j < CAND_COUNTERS; j++)
      read_expect(addr_of("CXCNT", 0, j), cand_before[j] + (j == k ? n : 0), $sformatf(
                  "CXCNT[%0d] after %0d pulses on bit %0d", j, n, k));
      for (int j = 0; j < EXCH_COUNTERS; j++)
      read_expect(addr_of("XCNT", 0, j), exch_before[j], "XCNT untouched by the candidate");
    end

    // Saturation
    for (int p = PRESET_CAND; p < P; p++) begin
      int count = p == PRESET_CAND ? CAND_COUNTERS : p == PRESET_EXCH ? EXCH_COUNTERS :
          PORT_COUNTERS;
      for (int k = 0; k < count; k++) begin
        preset_counter(p, k, 32'hFFFF_FFF0);
      end
    end
    cnt_traffic = 1;
    wait_idle(200);
    cnt_traffic = 0;
    wait_idle(2);
    for (int p = 0; p < P; p++) begin
      for (int k = 0; k < PORT_COUNTERS; k++)
      read_expect(addr_of("CNT", p, k), 32'hFFFF_FFFF, "saturated");
      for (int k = PORT_COUNTERS; k < 16; k++)
      read_expect(addr_of("CNT", p, k), 32'd0, "unused slot");
    end
    for (int k = 0; k < EXCH_COUNTERS; k++)
      read_expect(addr_of("XCNT", 0, k), 32'hFFFF_FFFF, "saturated");
    for (int k = 0; k < CAND_COUNTERS; k++)
      read_expect(addr_of("CXCNT", 0, k), 32'hFFFF_FFFF, "saturated");
  endtask

  task automatic test_records();
    bit [31:0] d;
    bit        e;
    $display("tb_regs: record windows");
    hold_fifos = 1;
    @(negedge clk);
    for (int p = 0; p < P; p++) begin
      for (int n = 0; n < 3; n++) begin
        rxq[p].push_back(random_record());
        txq[p].push_back(random_record());
      end
    end
    wait_idle(2);
    for (int p = 0; p < P; p++) begin
      for (int dir = 0; dir < 2; dir++) begin
        string name = dir == 0 ? "RXREC" : "TXREC";
        string lvl = dir == 0 ? "RXLVL" : "TXLVL";
        for (int n = 3; n > 0; n--) begin
          rec_t r = dir == 0 ? rxq[p][0] : txq[p][0];
          read_expect(addr_of(lvl, p), 32'(n), "level");
          for (int w = 0; w < 3; w++) begin
            read_expect(addr_of(name, p, w), record_word(r, w, dir == 0), $sformatf(
                        "%s word %0d", name, w));
            read_expect(addr_of(name, p, w), record_word(r, w, dir == 0), $sformatf(
                        "%s word %0d again", name, w));
          end
          read_expect(addr_of(lvl, p), 32'(n), "no pop on words 0 to 2");
          write_expect(addr_of(name, p, 3), $urandom, 1'b1, "write to word 3");
          read_expect(addr_of(lvl, p), 32'(n), "no pop on a write");
          read_expect(addr_of(name, p, 3), record_word(r, 3, dir == 0), $sformatf("%s word 3", name
                      ));
          read_expect(addr_of(lvl, p), 32'(n - 1), "pop on word 3");
        end
        read_expect(addr_of(name, p, 0), 32'd0, "empty word 0");
        read_expect(addr_of(name, p, 3), 32'd0, "empty word 3");
        read_expect(addr_of(lvl, p), 32'd0, "empty level");
      end
    end
    hold_fifos = 0;
  endtask

  task automatic test_snapshot();
    $display("tb_regs: TOD snapshot and status registers");
    sts_traffic = 1;
    for (int n = 0; n < 8; n++) begin
      bit e;
      apb_write(addr_of("SNAP"), 32'd1, e);
      check(!e, "capture accepted");
      read_expect(addr_of("SNAP_SEC_HI"), {16'd0, m_snap_sec[47:32]}, "SNAP_SEC_HI");
      read_expect(addr_of("SNAP_SEC_LO"), m_snap_sec[31:0], "SNAP_SEC_LO");
      read_expect(addr_of("SNAP_NS"), {2'd0, m_snap_ns}, "SNAP_NS");
      read_expect(addr_of("SNAP_FRAC"), m_snap_frac, "SNAP_FRAC");
      apb_write(addr_of("SNAP"), 32'd1, e, 4'b1110);
      apb_write(addr_of("SNAP"), 32'd0, e);
    end
    sts_traffic = 0;
  endtask

  // Random traffic against the reference model
  task automatic test_random(int count);
    bit [31:0] d;
    bit        e;
    int        addrs[$];
    $display("tb_regs: random traffic, %0d transfers", count);
    foreach (regs[a]) addrs.push_back(a);
    fifo_traffic = 1;
    cnt_traffic  = 1;
    sts_traffic  = 1;
    for (int n = 0; n < count; n++) begin
      int a;
      case ($urandom_range(
          0, 9
      ))
        0: a = 4 * $urandom_range(0, 1023);
        1: a = addr_of("COMMIT");
        2: a = addr_of("COMMIT_STS");
        default: a = addrs[$urandom_range(0, addrs.size()-1)];
      endcase
      if ($urandom_range(0, 7) == 0) begin
        fork
          pulse_epoch();
        join_none
      end
      epoch_in_access = $urandom_range(0, 15) == 0;
      if ($urandom_range(0, 1) == 0) begin
        apb_read(a, d, e);
      end else if (regs.exists(a) && regs[a].access == "SH" && $urandom_range(0, 7) != 0) begin
        apb(1'b1, a, random_valid_word(a), 4'hF, d, e);
      end else begin
        apb(1'b1, a, $urandom, 4'($urandom), d, e);
      end
      epoch_in_access = 0;
      if (n % 1000 == 999) begin
        $display(
            "tb_regs: %0d transfers, %0d commits applied, %0d refused, %0d steps, %0d pending steps, %0d handovers, %0d pops, %0d irq cycles",
            n + 1, commits_applied, commits_refused, steps_seen, psteps_seen, handovers_seen,
            pops_seen, irq_cycles);
      end
    end
    fifo_traffic = 0;
    cnt_traffic  = 0;
    sts_traffic  = 0;
    wait_idle(4);
  endtask

  task automatic clear_status();
    sts_servo_state = '0;
    sts_locked      = 1'b0;
    sts_aligned     = 1'b0;
    sts_ref_ok      = 1'b0;
    sts_ffw_wait    = 1'b0;
    sts_ffw         = '0;
    sts_trim        = '0;
    sts_phase_err   = '0;
    sts_residue     = '0;
    sts_ofs         = '0;
    sts_mpd         = '0;
    sts_ofs_big     = 1'b0;
    sts_big_sec     = '0;
    sts_big_ns      = '0;
    sts_link        = '0;
    sts_ph_ok       = '0;
    sts_in_range    = '0;
    sts_stopped     = '0;
    sts_fdet        = '0;
    sts_cand_valid  = 1'b0;
    sts_cand_ofs    = '0;
    sts_cand_mpd    = '0;
    sts_ref_valid   = 1'b0;
    pstep_rem       = '0;
    sts_switchover  = 1'b0;
    cnt_inc_port    = '0;
    cnt_inc_exch    = '0;
    cand_cnt_inc    = '0;
  endtask

  task automatic test_core_reset();
    $display("tb_regs: core reset during operation");
    hold_fifos = 1;
    @(negedge clk);
    clear_status();
    for (int p = 0; p < P; p++) begin
      rxq[p].delete();
      txq[p].delete();
    end
    rst = 1'b1;
    repeat (4) begin
      @(posedge clk);
      check(pready == 1'b0, "pready low during reset");
    end
    @(negedge clk);
    rst = 1'b0;
    hold_fifos = 0;
    test_reset();
  endtask


  // Transfer driven by hand against a core reset of four cycles
  localparam int RESET_IN_ACCESS = 0;
  localparam int RESET_IN_SETUP = 1;
  localparam int SETUP_AFTER_RESET = 2;

  task automatic reset_transfer(int mode, bit write, int a, bit [31:0] data,
                                output bit [31:0] rdata, output bit err);
    string what = $sformatf("%s %03h, reset %s", write ? "write" : "read", a,
                            mode == RESET_IN_ACCESS ? "in the access phase" :
                            mode == RESET_IN_SETUP ? "in the setup phase" :
                            "just before the setup phase");

    // Raise the reset ahead of the transfer
    @(negedge clk);
    if (mode != RESET_IN_ACCESS) begin
      rst = 1'b1;
      repeat (3) @(negedge clk);
      if (mode == SETUP_AFTER_RESET) begin
        rst = 1'b0;
      end
    end

    // Setup phase
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(a);
    pwdata  = write ? data : 32'd0;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);

    // Access phase, held by the reset or released with it
    penable = 1'b1;
    if (mode == RESET_IN_ACCESS) begin
      rst = 1'b1;
      repeat (4) begin
        @(posedge clk);
        check(pready === 1'b0, $sformatf("%s: pready low while the reset holds", what));
      end
      @(negedge clk);
    end
    rst = 1'b0;
    @(posedge clk);
    check(pready === 1'b1, $sformatf("%s: pready high in the first access cycle", what));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    apb_end = $time;
  endtask

  task automatic test_apb_reset();
    bit [31:0] d;
    bit        e;
    int        id = addr_of("ID");
    int        domain = addr_of("DOMAIN");
    int        enable = addr_of("IRQ_ENABLE");
    int        unmapped = 0;
    $display("tb_regs: core reset during an APB transfer");
    while (regs.exists(unmapped)) unmapped += 4;
    hold_fifos = 1;
    @(negedge clk);
    clear_status();
    for (int p = 0; p < P; p++) begin
      rxq[p].delete();
      txq[p].delete();
    end

    // Reset in the access phase loses the transfer
    reset_transfer(RESET_IN_ACCESS, 0, id, 0, d, e);
    check(!e && d == 0, $sformatf("ID read across a reset: prdata %08h pslverr %b", d, e));
    reset_transfer(RESET_IN_ACCESS, 0, unmapped, 0, d, e);
    check(!e && d == 0, $sformatf("unmapped read across a reset: prdata %08h pslverr %b", d, e));
    reset_transfer(RESET_IN_ACCESS, 1, enable, 32'hFFFF_FFFF, d, e);
    check(!e, "IRQ_ENABLE write across a reset without pslverr");
    read_expect(enable, 32'd0, "IRQ_ENABLE write lost to the reset");
    reset_transfer(RESET_IN_ACCESS, 1, domain, 32'h0000_005A, d, e);
    check(!e, "DOMAIN write across a reset without pslverr");
    reset_transfer(RESET_IN_ACCESS, 1, addr_of("COMMIT"), 32'd1, d, e);
    check(!e, "commit request across a reset without pslverr");
    test_reset();

    // Reset in the setup phase loses the transfer too
    reset_transfer(RESET_IN_SETUP, 0, id, 0, d, e);
    check(!e && d == 0, $sformatf("ID read set up in reset: prdata %08h pslverr %b", d, e));
    reset_transfer(RESET_IN_SETUP, 1, addr_of("SERVO_STS"), 32'd1, d, e);
    check(!e, "read-only write set up in reset without pslverr");
    reset_transfer(RESET_IN_SETUP, 1, domain, 32'h0000_005A, d, e);
    check(!e, "DOMAIN write set up in reset without pslverr");
    read_expect(domain, 32'd0, "DOMAIN write lost to the reset");
    reset_transfer(RESET_IN_SETUP, 1, addr_of("COMMIT"), 32'd1, d, e);
    read_expect(addr_of("COMMIT_STS"), 32'd0, "commit request lost to the reset");

    // Setup phase in the first cycle after the reset is served
    reset_transfer(SETUP_AFTER_RESET, 0, id, 0, d, e);
    check(!e && d == regs[id].reset, $sformatf(
          "ID read set up after the reset: prdata %08h pslverr %b", d, e));
    reset_transfer(SETUP_AFTER_RESET, 1, domain, 32'h0000_005A, d, e);
    check(!e, "DOMAIN write set up after the reset accepted");
    read_expect(domain, 32'h0000_005A, "DOMAIN written after the reset");
    reset_transfer(SETUP_AFTER_RESET, 1, addr_of("SERVO_STS"), 32'd1, d, e);
    check(e, "read-only write set up after the reset refused");
    reset_transfer(SETUP_AFTER_RESET, 0, unmapped, 0, d, e);
    check(e && d == 0, $sformatf(
          "unmapped read set up after the reset: prdata %08h pslverr %b", d, e));
    check(lost_transfers == 9, $sformatf(
          "model saw %0d transfers lost to a reset", lost_transfers));
    hold_fifos = 0;
  endtask


  //--------------------------------------------------------------------------
  // Candidate channel status and the pending step
  //--------------------------------------------------------------------------

  task automatic test_cand_status();
    $display("tb_regs: candidate channel and pending step status registers");
    for (int n = 0; n < 8; n++) begin
      bit        valid = 1'($urandom);
      bit [63:0] ofs = {$urandom, $urandom};
      bit [31:0] mpd = $urandom;
      bit [63:0] rem = {$urandom, $urandom};
      @(negedge clk);
      sts_cand_valid = valid;
      sts_cand_ofs   = ofs;
      sts_cand_mpd   = mpd;
      pstep_rem      = rem;
      wait_idle(2);
      read_expect(addr_of("CAND_STS"), 32'(valid) | 32'(m_cand_count) << 8, "CAND_STS");
      read_expect(addr_of("CAND_OFS_HI"), ofs[63:32], "CAND_OFS_HI");
      read_expect(addr_of("CAND_OFS_LO"), ofs[31:0], "CAND_OFS_LO");
      read_expect(addr_of("CAND_MPD"), mpd, "CAND_MPD");
      read_expect(addr_of("PSTEP_HI"), rem[63:32], "PSTEP_HI");
      read_expect(addr_of("PSTEP_LO"), rem[31:0], "PSTEP_LO");
    end

    // Count accepted candidate offsets, clear while the channel has none
    @(negedge clk);
    sts_cand_valid = 1'b0;
    wait_idle(2);
    read_expect(addr_of("CAND_STS"), 32'd0, "CAND_STS clear without an offset");
    @(negedge clk);
    sts_cand_valid   = 1'b1;
    cand_pulse_phase = 0;
    cand_pulse_left  = 5;
    wait (cand_pulse_left == 0);
    wait_idle(3);
    read_expect(addr_of("CAND_STS"), 32'h0000_0501, "five accepted candidate offsets");
    cand_pulse_left = 260;
    wait (cand_pulse_left == 0);
    wait_idle(3);
    read_expect(addr_of("CAND_STS"), 32'h0000_FF01, "count saturates at 255");
    @(negedge clk);
    sts_cand_valid = 1'b0;
    wait_idle(2);
    read_expect(addr_of("CAND_STS"), 32'd0, "count clears with the channel restart");
    @(negedge clk);
    cand_cnt_inc[CXCNT_OFFSETS] = 1'b1;
    sts_cand_valid = 1'b1;
    wait_idle(3);
    read_expect(addr_of("CAND_STS"), 32'h0000_0101, "first offset with the valid flag");
    clear_status();
  endtask

  // Write one shadow field, keeping the rest of its register
  task automatic write_field(string r, string f, longint v, int p = 0);
    int fi = find_field(r, f);
    int a = fields[fi].offset + fields[fi].pstride * p;
    bit e;
    apb_write(a, set_field(m_sh[a], fi, v), e);
    check(!e, $sformatf("write %s.%s", r, f));
  endtask

  // Commit and apply without exchange inputs, for setting up the old bank
  task automatic commit_quiet();
    bit e;
    @(negedge clk);
    sts_cand_valid = 1'b0;
    sts_ref_valid  = 1'b0;
    commit(1'b0, e);
    check(!e && m_pending, "set-up commit accepted");
    pulse_epoch();
    wait_idle(3);
  endtask

  int pstep_cases;

  // Apply the pending commit with the exchange inputs given in the epoch cycle E
  // and the opposite flags and other offsets around it. Check that the handover
  // comes in E + 1 and the pending step in E + 2 with the amount of the rule
  // and, when one is given, the literal amount.
  task automatic pstep_case(string what, bit cand_valid, bit ref_valid, logic [63:0] ofs_ref,
                            logic [63:0] ofs_cand, bit has_literal = 0, logic [63:0] literal = 0,
                            bit step = 0);
    pstep_t e;
    bit     err;
    commit(step, err);
    check(!err && m_pending, $sformatf("%s: commit accepted", what));
    wait_idle($urandom_range(0, 3));
    @(negedge clk);
    sts_cand_valid = !cand_valid;
    sts_ref_valid  = !ref_valid;
    sts_ofs        = ~ofs_ref;
    sts_cand_ofs   = ~ofs_cand;
    @(negedge clk);
    epoch          = 1'b1;
    sts_cand_valid = cand_valid;
    sts_ref_valid  = ref_valid;
    sts_ofs        = ofs_ref;
    sts_cand_ofs   = ofs_cand;
    e              = pstep_expect(ofs_ref, ofs_cand, cand_valid, ref_valid);
    if (has_literal) begin
      check(e.valid == (literal != 0) && (!e.valid || e.add == literal), $sformatf(
            "%s: rule gives %h, worked value %h", what, e.valid ? e.add : 64'd0, literal));
    end
    @(posedge clk);
    check(!commit_applied && !commit_handover && !pstep_valid, $sformatf(
          "%s: nothing in the epoch cycle", what));
    @(negedge clk);
    epoch          = 1'b0;
    sts_cand_valid = !cand_valid;
    sts_ref_valid  = !ref_valid;
    sts_ofs        = ofs_cand;
    sts_cand_ofs   = ofs_ref;
    @(posedge clk);
    check(commit_applied && !step_valid && commit_handover == e.handover && !pstep_valid,
          $sformatf(
          "%s: E + 1 commit_applied %b step_valid %b commit_handover %b, expected 1 0 %b",
          what,
          commit_applied,
          step_valid,
          commit_handover,
          e.handover
          ));
    @(posedge clk);
    check(pstep_valid == e.valid && (!e.valid || pstep_add == e.add) && !commit_handover &&
          step_valid == step, $sformatf(
          "%s: E + 2 pstep_valid %b pstep_add %h step_valid %b, expected %b %h %b",
          what,
          pstep_valid,
          pstep_add,
          step_valid,
          e.valid,
          e.add,
          step
          ));
    @(posedge clk);
    check(!pstep_valid, $sformatf("%s: pstep_valid lasts one cycle", what));
    pstep_cases++;
  endtask

  // Set the reference and candidate of the active bank, with the new bank
  // otherwise unchanged
  task automatic set_reference(int ref_port, bit cand_en, int cand_port);
    write_field("REF_PORT", "PORT", ref_port);
    write_field("CAND_CTRL", "ENABLE", cand_en);
    write_field("CAND_CTRL", "PORT", cand_port);
    commit_quiet();
  endtask

  // Candidate whose offsets stopped, as the exchange shows it at its age limit:
  // sts_cand_valid low and the last offset still held
  task automatic test_stale_candidate();
    $display("tb_regs: switchover to a candidate whose offset aged out");
    write_field("EXCH_TIMEOUT", "EPOCHS", 3);
    set_reference(0, 1, 1);
    check(cfg_exch_timeout == 16'd3, "EXCH_TIMEOUT of 3 epochs active");

    // Count three offsets of a fresh candidate
    @(negedge clk);
    sts_cand_valid   = 1'b1;
    sts_ref_valid    = 1'b1;
    sts_cand_ofs     = 64'd1000;
    sts_ofs          = 64'd400;
    cand_pulse_phase = 0;
    cand_pulse_left  = 3;
    wait (cand_pulse_left == 0);
    wait_idle(3);
    read_expect(addr_of("CAND_STS"), 32'h0000_0301, "fresh candidate with three offsets");

    // Age it out and commit the switchover
    @(negedge clk);
    sts_cand_valid = 1'b0;
    wait_idle(2);
    read_expect(addr_of("CAND_STS"), 32'd0, "aged-out candidate without valid flag or count");
    read_expect(addr_of("CAND_OFS_LO"), 32'd1000, "aged-out candidate offset still shown");
    write_field("REF_PORT", "PORT", 1);
    pstep_case("stale candidate", 0, 1, 64'd400, 64'd1000, 1, 64'd0);
    check(cfg_ref_port == 1, "reference moved without a handover");

    // A new offset sets the flag again and qualifies the way back
    set_reference(1, 1, 0);
    @(negedge clk);
    sts_cand_valid   = 1'b1;
    sts_ref_valid    = 1'b1;
    cand_pulse_phase = 0;
    cand_pulse_left  = 1;
    wait (cand_pulse_left == 0);
    wait_idle(3);
    read_expect(addr_of("CAND_STS"), 32'h0000_0101, "candidate valid again with one offset");
    write_field("REF_PORT", "PORT", 0);
    pstep_case("candidate fresh again", 1, 1, 64'd400, 64'd1000, 1, -64'sd600 * 65536);
    write_field("EXCH_TIMEOUT", "EPOCHS", 0);
  endtask

  task automatic test_pstep();
    int        r;
    int        c;
    int        other;
    bit        cand_valid;
    bit        ref_valid;
    bit [63:0] big = 64'h0000_7FFF_FFFF_FFFF;
    $display("tb_regs: pending step and handover of a commit");
    clear_status();
    sts_ph_ok = '1;
    pstep_cases = 0;

    // Start from zero latencies and asymmetries, reference 0, candidate off
    for (int p = 0; p < P; p++) begin
      write_field("RX_LAT", "LAT", 0, p);
      write_field("TX_LAT", "LAT", 0, p);
      write_field("ASYM", "ASYM", 0, p);
    end
    set_reference(0, 0, 0);
    check(cfg_ref_port == 0 && !cfg_cand_en, "reference 0 and no candidate");

    // Latency and asymmetry changes of the reference, worked by hand
    write_field("RX_LAT", "LAT", 1000);
    write_field("TX_LAT", "LAT", 2000);
    pstep_case("latencies up, s = 500", 1, 1, 64'd7, 64'd9, 1, -64'sd500 * 65536);
    write_field("ASYM", "ASYM", 32'hFFFF_FFF9);
    pstep_case("asymmetry -7, s = 7", 1, 1, 64'd7, 64'd9, 1, -64'sd7 * 65536);
    write_field("TX_LAT", "LAT", 2003);
    pstep_case("TX up 3, s = floor(3 / 2) = 1", 0, 0, 0, 0, 1, -64'sd1 * 65536);
    write_field("RX_LAT", "LAT", 1003);
    pstep_case("RX up 3, s = floor(-3 / 2) = -2", 0, 0, 0, 0, 1, 64'sd2 * 65536);
    write_field("TX_LAT", "LAT", 2004);
    pstep_case("TX up 1, s = floor(1 / 2) = 0", 0, 0, 0, 0, 1, 64'd0);
    write_field("TX_LAT", "LAT", 2003);
    pstep_case("TX down 1, s = floor(-1 / 2) = -1", 0, 0, 0, 0, 1, 64'sd1 * 65536);
    write_field("RX_LAT", "LAT", 1005);
    write_field("TX_LAT", "LAT", 2007);
    write_field("ASYM", "ASYM", 32'h0000_0003);
    pstep_case("all three, s = floor(2 / 2) - 10 = -9", 0, 0, 0, 0, 1, 64'sd9 * 65536);
    pstep_case("nothing changed", 1, 1, 64'd5, 64'd6, 1, 64'd0);
    write_field("RX_LAT", "LAT", 32'h0FFF_FFFF);
    write_field("TX_LAT", "LAT", 0);
    write_field("ASYM", "ASYM", 32'h8000_0000);
    pstep_case("largest change", 0, 0, 0, 0);
    write_field("ASYM", "ASYM", 32'h7FFF_FFFF);
    write_field("TX_LAT", "LAT", 32'h0FFF_FFFF);
    pstep_case("largest change back", 0, 0, 0, 0, 0, 0, 1);
    if (P > 1) begin
      write_field("RX_LAT", "LAT", 12345, P - 1);
      write_field("ASYM", "ASYM", 999, P - 1);
      pstep_case("change of another port only", 1, 1, 64'd5, 64'd6, 1, 64'd0);
    end

    // Random changes of the reference's fields, with the step now and then
    for (int n = 0; n < 40; n++) begin
      r = $urandom_range(0, P - 1);
      if (r != cfg_ref_port) set_reference(r, 1'($urandom), $urandom_range(0, P - 1));
      if ($urandom_range(0, 2) != 0)
        write_field("RX_LAT", "LAT", $urandom_range(0, 32'h0FFF_FFFF), r);
      if ($urandom_range(0, 2) != 0)
        write_field("TX_LAT", "LAT", $urandom_range(0, 32'h0FFF_FFFF), r);
      if ($urandom_range(0, 2) != 0) write_field("ASYM", "ASYM", $urandom, r);
      pstep_case($sformatf("random re-trim %0d on port %0d", n, r), 1'($urandom), 1'($urandom),
                 random_offset(), random_offset(), 0, 0, n % 5 == 0);
    end

    if (P > 1) begin
      // Qualified switchover, worked by hand, with the new master the candidate's
      write_field("MASTER_ID_HI", "CLOCK_ID_HI", 32'h0011_2233);
      write_field("MASTER_ID_LO", "CLOCK_ID_LO", 32'h4455_6677);
      write_field("MASTER_PORT", "PORT_NUMBER", 1);
      write_field("CAND_MASTER_ID_HI", "CLOCK_ID_HI", 32'h0011_2233);
      write_field("CAND_MASTER_ID_LO", "CLOCK_ID_LO", 32'h4455_6677);
      write_field("CAND_MASTER_PORT", "PORT_NUMBER", 1);
      for (int p = 0; p < P; p++) begin
        write_field("RX_LAT", "LAT", 0, p);
        write_field("TX_LAT", "LAT", 0, p);
        write_field("ASYM", "ASYM", 0, p);
      end
      set_reference(0, 1, 1);
      write_field("REF_PORT", "PORT", 1);
      pstep_case("switchover, o_c - o_r = 600", 1, 1, 64'd400, 64'd1000, 1, -64'sd600 * 65536);
      check(cfg_ref_port == 1, "reference is port 1");
      set_reference(1, 1, 0);
      write_field("REF_PORT", "PORT", 0);
      write_field("TX_LAT", "LAT", 10, 0);
      write_field("ASYM", "ASYM", 32'hFFFF_FFFE, 0);
      pstep_case("switchover with re-trim, s = 7, o_c - o_r = -100", 1, 1, 64'd50, -64'sd50, 1,
                 64'sd93 * 65536);

      // Switchovers that do not qualify, and one that qualifies with no amount
      set_reference(0, 1, 1);
      write_field("REF_PORT", "PORT", 1);
      pstep_case("no candidate offset", 0, 1, 64'd400, 64'd1000, 1, 64'd0);
      check(cfg_ref_port == 1, "reference moved without a handover");
      set_reference(1, 1, 0);
      write_field("REF_PORT", "PORT", 0);
      pstep_case("no reference offset", 1, 0, 64'd400, 64'd1000, 1, 64'd0);
      set_reference(0, 0, 1);
      write_field("REF_PORT", "PORT", 1);
      pstep_case("candidate disabled", 1, 1, 64'd400, 64'd1000, 1, 64'd0);
      set_reference(1, 0, 0);
      write_field("CAND_CTRL", "ENABLE", 1);
      write_field("REF_PORT", "PORT", 0);
      pstep_case("candidate enabled only by this commit", 1, 1, 64'd400, 64'd1000, 1, 64'd0);
      set_reference(0, 1, 0);
      write_field("REF_PORT", "PORT", 1);
      pstep_case("candidate on the old reference", 1, 1, 64'd400, 64'd1000, 1, 64'd0);
      set_reference(1, 1, 0);
      write_field("REF_PORT", "PORT", 0);
      write_field("MASTER_PORT", "PORT_NUMBER", 2);
      pstep_case("new master not the candidate's", 1, 1, 64'd400, 64'd1000, 1, 64'd0);
      write_field("MASTER_PORT", "PORT_NUMBER", 1);
      set_reference(0, 1, 1);
      write_field("REF_PORT", "PORT", 1);
      sts_ph_ok[1] = 1'b0;
      pstep_case("no valid phase on the new port", 1, 1, 64'd400, 64'd1000, 1, 64'd0);
      sts_ph_ok[1] = 1'b1;
      if (P > 2) begin
        set_reference(1, 1, 2);
        write_field("REF_PORT", "PORT", 0);
        pstep_case("candidate on another port", 1, 1, 64'd400, 64'd1000, 1, 64'd0);
      end
      set_reference(0, 1, 1);
      write_field("REF_PORT", "PORT", 1);
      pstep_case("qualified with equal offsets", 1, 1, 64'd777, 64'd777, 1, 64'd0);
      check(handovers_seen > 0, "handover seen");

      // Candidate on the reference port, with the reference master moved to the candidate's
      write_field("MASTER_PORT", "PORT_NUMBER", 2);
      set_reference(1, 1, 1);
      write_field("MASTER_PORT", "PORT_NUMBER", 1);
      write_field("TX_LAT", "LAT", 10, 1);
      begin
        int handovers_before = handovers_seen;
        pstep_case("candidate on the reference port, s = 5", 1, 1, 64'd400, 64'd1000, 1,
                   -64'sd5 * 65536);
        check(handovers_seen == handovers_before,
              "no handover with the candidate on the reference port");
      end
      test_stale_candidate();

      // Saturation at the 48-bit boundary of the amount in 2^-16 ns
      set_reference(1, 1, 0);
      write_field("REF_PORT", "PORT", 0);
      pstep_case("largest amount that fits", 1, 1, big, 64'd0, 1, {big[47:0], 16'd0});
      set_reference(0, 1, 1);
      write_field("REF_PORT", "PORT", 1);
      pstep_case("one above saturates", 1, 1, big + 1, 64'd0, 1, 64'h7FFF_FFFF_FFFF_FFFF);
      set_reference(1, 1, 0);
      write_field("REF_PORT", "PORT", 0);
      pstep_case("most negative that fits", 1, 1, ~big, 64'd0, 1, 64'h8000_0000_0000_0000);
      set_reference(0, 1, 1);
      write_field("REF_PORT", "PORT", 1);
      pstep_case("one below saturates", 1, 1, ~big, 64'd1, 1, 64'h8000_0000_0000_0000);
      set_reference(1, 1, 0);
      write_field("REF_PORT", "PORT", 0);
      pstep_case("offsets of opposite extremes", 1, 1, 64'h8000_0000_0000_0000,
                 64'h7FFF_FFFF_FFFF_FFFF, 1, 64'h8000_0000_0000_0000);
      set_reference(0, 1, 1);
      write_field("REF_PORT", "PORT", 1);
      pstep_case("offsets of opposite extremes, reversed", 1, 1, 64'h7FFF_FFFF_FFFF_FFFF,
                 64'h8000_0000_0000_0000, 1, 64'h7FFF_FFFF_FFFF_FFFF);

      // Random switchovers with random flags, candidates and re-trims
      for (int n = 0; n < 60; n++) begin
        r = int'(cfg_ref_port);
        c = $urandom_range(0, P - 1);
        other = $urandom_range(0, P - 1);
        set_reference(r, 1'($urandom_range(0, 3) != 0), c);
        write_field("REF_PORT", "PORT", $urandom_range(0, 3) != 0 ? c : other);
        if ($urandom_range(0, 1)) write_field("TX_LAT", "LAT", $urandom_range(0, 32'hFFFF), c);
        if ($urandom_range(0, 1)) write_field("ASYM", "ASYM", $urandom, c);
        cand_valid = $urandom_range(0, 3) != 0;
        ref_valid  = $urandom_range(0, 3) != 0;
        sts_ph_ok  = ~P'($urandom_range(0, 3) == 0 ? 1 << c : 0);
        write_field("MASTER_PORT", "PORT_NUMBER", $urandom_range(0, 7) == 0 ? 2 : 1);
        pstep_case($sformatf("random switchover %0d", n), cand_valid, ref_valid, random_offset(),
                   random_offset(), 0, 0, n % 7 == 0);
      end
    end
    test_back_to_back();
    $display("tb_regs: %0d pending-step cases, %0d pulses, %0d handovers", pstep_cases,
             psteps_seen, handovers_seen);
    clear_status();
  endtask

  // Apply a re-trim, then the same bank again two cycles later, which must
  // give no second pending step
  task automatic test_back_to_back();
    bit        e;
    bit [31:0] gen;
    int        pulses;
    for (int n = 0; n < 4; n++) begin
      int r = int'(cfg_ref_port);
      write_field("RX_LAT", "LAT", (sh_field("RX_LAT", "LAT", r) + 2) % (1 << 28), r);
      commit(1'b0, e);
      check(!e && m_pending, "first commit accepted");
      wait_idle(2);
      gen    = m_gen;
      pulses = psteps_seen;

      // Setup of the second request in the epoch cycle, access in the next
      // cycle and the following epoch right after it
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = 12'(addr_of("COMMIT"));
      pwdata  = 32'd1;
      pstrb   = 4'hF;
      epoch   = 1'b1;
      @(negedge clk);
      penable = 1'b1;
      epoch   = 1'b0;
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      epoch   = 1'b1;
      @(negedge clk);
      epoch   = 1'b0;
      apb_end = $time;
      wait_idle(4);
      check(m_gen == gen + 2 && cfg_gen == 8'(gen + 2), "two applies two cycles apart");
      check(
          psteps_seen - pulses == 1, $sformatf(
          "one pending step for the re-trim and none for the repeat, %0d seen", psteps_seen - pulses
          ));
    end
  endtask


  //--------------------------------------------------------------------------
  // Interrupts
  //--------------------------------------------------------------------------

  typedef struct {
    string status;
    string enable;
    string field;
    int    port;
    bit    level;
  } source_t;

  source_t            sources            [$];

  // Pulses on the counter increments in the access phase of the next transfer
  bit      [16*P-1:0] port_inc_in_access;
  bit      [     9:0] exch_inc_in_access;

  function automatic void add_source(string status, string field, int port, bit level);
    source_t src;
    src.status = status;
    src.enable = status == "IRQ_STATUS" ? "IRQ_ENABLE" : "IRQ_FIFO_ENABLE";
    src.field  = field;
    src.port   = port;
    src.level  = level;
    sources.push_back(src);
  endfunction

  function automatic bit [31:0] source_bit(source_t src);
    int fi = find_field(src.status, src.field);
    return 32'(1) << (fields[fi].lsb + src.port);
  endfunction

  function automatic string source_name(source_t src);
    if (src.status == "IRQ_STATUS") return src.field;
    return $sformatf("%s port %0d", src.field, src.port);
  endfunction

  function automatic int reference_port();
    return int'(act_field("REF_PORT", "PORT"));
  endfunction

  // Drive one source from the next falling edge and return in its first
  // cycle. Event sources last one cycle.
  task automatic raise_source(source_t src);
    int k;
    @(negedge clk);

    // Records reach the FIFO level one cycle after the push
    if (src.field inside {"RX_NONEMPTY", "TX_NONEMPTY"}) begin
      if (src.field == "RX_NONEMPTY") rxq[src.port].push_back(random_record());
      else txq[src.port].push_back(random_record());
      @(negedge clk);
      return;
    end
    case (src.field)
      "LOCK":           sts_locked = 1'b1;
      "UNLOCK":         sts_locked = 1'b0;
      "ALIGN":          sts_aligned = 1'b1;
      "UNALIGN":        sts_aligned = 1'b0;
      "HOLDOVER":       sts_servo_state = 3'd3;
      "HOLDOVER_EXIT":  sts_servo_state = 3'd2;
      "SWITCHOVER":     sts_switchover = 1'b1;
      "COMMIT_APPLIED": epoch = 1'b1;
      "STALE_FUP", "STALE_DRESP", "GAP", "DLY_OUTLIER", "OFS_OUTLIER": begin
        case (src.field)
          "STALE_FUP": k = 1;
          "STALE_DRESP": k = 2;
          "GAP": k = 3;
          "DLY_OUTLIER": k = 4;
          default: k = 5;
        endcase
        cnt_inc_exch[k] = 1'b1;
      end
      "FFW_WAIT": begin
        epoch        = 1'b1;
        sts_ffw_wait = 1'b1;
      end
      "REF_RANGE":      sts_in_range[reference_port()] = 1'b0;
      "RX_OVERFLOW":    cnt_inc_port[16*src.port+1] = 1'b1;
      "TX_OVERFLOW":    cnt_inc_port[16*src.port+10] = 1'b1;
      default:          $fatal(1, "tb_regs: no way to raise %s", src.field);
    endcase
    fork
      begin
        @(negedge clk);
        epoch          = 1'b0;
        sts_ffw_wait   = 1'b0;
        sts_switchover = 1'b0;
      end
    join_none
  endtask

  // Remove a level source, popping a record through the window
  task automatic drop_source(source_t src);
    bit [31:0] d;
    bit        e;
    case (src.field)
      "REF_RANGE": begin
        @(negedge clk);
        sts_in_range = '1;
      end
      "RX_NONEMPTY": apb_read(addr_of("RXREC", src.port, 3), d, e);
      "TX_NONEMPTY": apb_read(addr_of("TXREC", src.port, 3), d, e);
      default: ;
    endcase
    wait_idle(2);
  endtask

  // Put the edge sources at the level before their event
  task automatic prime_source(source_t src);
    @(negedge clk);
    case (src.field)
      "LOCK": sts_locked = 1'b0;
      "UNLOCK": sts_locked = 1'b1;
      "ALIGN": sts_aligned = 1'b0;
      "UNALIGN": sts_aligned = 1'b1;
      "HOLDOVER": sts_servo_state = 3'd2;
      "HOLDOVER_EXIT": sts_servo_state = 3'd3;
      default: ;
    endcase
  endtask

  task automatic quiet_sources();
    @(negedge clk);
    sts_locked      = 1'b0;
    sts_aligned     = 1'b0;
    sts_servo_state = 3'd2;
    sts_in_range    = '1;
    sts_ffw_wait    = 1'b0;
    sts_switchover  = 1'b0;
    cnt_inc_exch    = '0;
    cnt_inc_port    = '0;
  endtask

  task automatic clear_irq_all();
    bit e;
    apb_write(addr_of("IRQ_STATUS"), 32'hFFFF_FFFF, e);
    apb_write(addr_of("IRQ_FIFO_STATUS"), 32'hFFFF_FFFF, e);
  endtask

  task automatic set_enables(bit [31:0] global_bits, bit [31:0] fifo_bits);
    bit e;
    apb_write(addr_of("IRQ_ENABLE"), global_bits, e);
    check(!e, "IRQ_ENABLE write accepted");
    apb_write(addr_of("IRQ_FIFO_ENABLE"), fifo_bits, e);
    check(!e, "IRQ_FIFO_ENABLE write accepted");
  endtask

  // Sample irq at the next rising edges, one bit per edge
  task automatic sample_irq(int n, output bit [7:0] seen);
    seen = 0;
    for (int i = 0; i < n; i++) begin
      @(posedge clk);
      seen[i] = irq;
    end
  endtask

  // Raise a commit source, which needs transfers around it
  task automatic raise_commit(bit refuse);
    bit e;
    if (refuse) begin
      int        fi = ranged_fields[0];
      int        a = ranged_addrs[0];
      bit [31:0] old = m_sh[a];
      apb_write(a, set_field(old, fi, random_bad(fi)), e);
      commit(1'b0, e);
      apb_write(a, old, e);
    end else begin
      load_valid_shadow();
      commit(1'b0, e);
      check(!e && m_pending, "commit accepted for the interrupt");
      raise_source(sources[find_source("COMMIT_APPLIED")]);
    end
  endtask

  function automatic int find_source(string field, int port = 0);
    foreach (sources[i]) if (sources[i].field == field && sources[i].port == port) return i;
    $fatal(1, "tb_regs: no source %s", field);
    return -1;
  endfunction

  task automatic raise_any(source_t src);
    if (src.field == "COMMIT_APPLIED") raise_commit(1'b0);
    else if (src.field == "COMMIT_REFUSED") raise_commit(1'b1);
    else raise_source(src);
  endtask

  task automatic test_irq_sources();
    bit [ 7:0] seen;
    bit [31:0] all_global = regs[addr_of("IRQ_ENABLE")].mask;
    bit [31:0] all_fifo = regs[addr_of("IRQ_FIFO_ENABLE")].mask & fifo_port_mask();
    $display("tb_regs: interrupt sources, masking, clearing and irq timing");
    hold_fifos = 1;
    quiet_sources();
    set_enables(0, 0);
    clear_irq_all();
    read_expect(addr_of("IRQ_STATUS"), 32'd0, "quiet status");
    read_expect(addr_of("IRQ_FIFO_STATUS"), 32'd0, "quiet FIFO status");

    foreach (sources[i]) begin
      source_t        src = sources[i];
      bit             is_global = src.status == "IRQ_STATUS";
      bit      [31:0] b = source_bit(src);
      bit      [31:0] other_global = is_global ? all_global & ~b : all_global;
      bit      [31:0] other_fifo = is_global ? all_fifo : all_fifo & ~b;
      string          name = source_name(src);
      int             sa = addr_of(src.status);
      int             ea = addr_of(src.enable);
      int             ra = addr_of(is_global ? "IRQ_RAW" : "IRQ_FIFO_RAW");
      bit             timed = src.field != "COMMIT_REFUSED";

      // Check masking with every other bit enabled
      prime_source(src);
      wait_idle(2);
      clear_irq_all();
      set_enables(other_global, other_fifo);
      raise_any(src);
      sample_irq(6, seen);
      check(seen[5:0] == 0, $sformatf("%s: irq low while its enable is clear", name));
      read_expect(sa, b, $sformatf("%s: status bit set", name));
      read_expect(ra, src.level ? b : 32'd0, $sformatf("%s: raw source", name));
      read_expect(is_global ? addr_of("IRQ_FIFO_STATUS") : addr_of("IRQ_STATUS"), 32'd0, $sformatf(
                  "%s: other status register untouched", name));

      // Enable the bit, and irq rises in the second cycle after the write
      write_expect(is_global ? addr_of("IRQ_FIFO_ENABLE") : addr_of("IRQ_ENABLE"), 32'd0, 1'b0,
                   "other enables off");
      write_expect(ea, b, 1'b0, $sformatf("%s: enable", name));
      sample_irq(3, seen);
      check(seen[2:0] == 3'b110, $sformatf("%s: irq after the enable write %b", name, seen[2:0]));

      // Clear the other bits, and this one stays
      write_expect(sa, ~b, 1'b0, $sformatf("%s: clear of other bits", name));
      read_expect(sa, b, $sformatf("%s: status kept", name));
      check(irq, $sformatf("%s: irq kept", name));

      // Clear a level source while it is active, and it sets again
      if (src.level) begin
        write_expect(sa, b, 1'b0, $sformatf("%s: clear while active", name));
        read_expect(sa, b, $sformatf("%s: level source sets again", name));
        drop_source(src);
        read_expect(ra, 32'd0, $sformatf("%s: raw source gone", name));
      end

      // Clear the bit, and irq falls in the second cycle after the write
      write_expect(sa, b, 1'b0, $sformatf("%s: write one to clear", name));
      sample_irq(3, seen);
      check(seen[2:0] == 3'b001, $sformatf("%s: irq after the clear %b", name, seen[2:0]));
      read_expect(sa, 32'd0, $sformatf("%s: status cleared", name));

      // Time irq from the source cycle with the enable set
      if (timed) begin
        prime_source(src);
        wait_idle(2);
        clear_irq_all();
        if (src.field == "COMMIT_APPLIED") begin
          bit e;
          load_valid_shadow();
          commit(1'b0, e);
        end
        raise_source(src);
        sample_irq(4, seen);
        check(seen[3:0] == 4'b1100, $sformatf("%s: irq from the source cycle %b", name, seen[3:0]));
        if (src.level) drop_source(src);
        clear_irq_all();
        sample_irq(3, seen);
        check(seen[2] == 1'b0, $sformatf("%s: irq low after the final clear", name));
      end

      set_enables(0, 0);
      quiet_sources();
      wait_idle(2);
      clear_irq_all();
    end
    hold_fifos = 0;
  endtask

  task automatic test_irq_special();
    bit [31:0] d;
    bit [ 7:0] seen;
    bit        e;
    int        sa = addr_of("IRQ_STATUS");
    int        fa = addr_of("IRQ_FIFO_STATUS");
    bit [31:0] gap = source_bit(sources[find_source("GAP")]);
    bit [31:0] applied = source_bit(sources[find_source("COMMIT_APPLIED")]);
    bit [31:0] ffw = source_bit(sources[find_source("FFW_WAIT")]);
    bit [31:0] range = source_bit(sources[find_source("REF_RANGE")]);
    bit [31:0] switchover = source_bit(sources[find_source("SWITCHOVER")]);
    $display("tb_regs: interrupt set and clear in one cycle, qualified sources");
    hold_fifos = 1;
    quiet_sources();
    clear_irq_all();

    // Collide a set with its clear, where the set wins and irq stays high
    set_enables(gap, 0);
    @(negedge clk);
    cnt_inc_exch[3] = 1'b1;
    wait_idle(3);
    check(irq, "irq high before the collision");
    exch_inc_in_access = 10'h008;
    write_expect(sa, gap, 1'b0, "clear of GAP while GAP fires");
    exch_inc_in_access = 0;
    sample_irq(4, seen);
    check(seen[3:0] == 4'hF, $sformatf("irq stays high through the collision %b", seen[3:0]));
    read_expect(sa, gap, "GAP kept by the collision");
    write_expect(sa, gap, 1'b0, "plain clear of GAP");
    read_expect(sa, 32'd0, "GAP cleared");

    // Collide an overflow with its clear on every port
    for (int p = 0; p < P; p++) begin
      bit [31:0] ov = source_bit(sources[find_source("TX_OVERFLOW", p)]);
      port_inc_in_access = 0;
      port_inc_in_access[16*p+10] = 1'b1;
      write_expect(fa, ov, 1'b0, "clear of TX_OVERFLOW while it fires");
      port_inc_in_access = 0;
      read_expect(fa, ov, $sformatf("TX_OVERFLOW port %0d kept by the collision", p));
      write_expect(fa, ov, 1'b0, "plain clear of TX_OVERFLOW");
      read_expect(fa, 32'd0, "TX_OVERFLOW cleared");
    end

    // Apply a commit in the access cycle of its clear
    load_valid_shadow();
    commit(1'b0, e);
    epoch_in_access = 1'b1;
    write_expect(sa, applied, 1'b0, "clear of COMMIT_APPLIED at the epoch");
    epoch_in_access = 1'b0;
    read_expect(sa, applied, "COMMIT_APPLIED kept by the collision");
    write_expect(sa, applied, 1'b0, "plain clear of COMMIT_APPLIED");
    read_expect(sa, 32'd0, "COMMIT_APPLIED cleared");

    // Check that FFW_WAIT needs both the epoch and the wait
    @(negedge clk);
    sts_ffw_wait = 1'b1;
    wait_idle(4);
    @(negedge clk);
    sts_ffw_wait = 1'b0;
    pulse_epoch();
    wait_idle(2);
    read_expect(sa, 32'd0, "no FFW_WAIT without an epoch or without a wait");
    raise_source(sources[find_source("FFW_WAIT")]);
    wait_idle(2);
    read_expect(sa, ffw, "FFW_WAIT at the epoch");
    clear_irq_all();

    // Check that only the reference port sets REF_RANGE
    for (int p = 0; p < P; p++) begin
      @(negedge clk);
      sts_in_range    = '1;
      sts_in_range[p] = 1'b0;
      wait_idle(2);
      clear_irq_all();
      read_expect(sa, p == reference_port() ? range : 32'd0, $sformatf(
                  "REF_RANGE with port %0d out of range, reference %0d", p, reference_port()));
    end
    quiet_sources();
    wait_idle(2);
    clear_irq_all();

    // Check that a switchover pulse sets its bit alone, with irq two cycles later
    set_enables(switchover, 0);
    read_expect(addr_of("IRQ_ENABLE"), switchover, "switchover enable kept");
    sample_irq(4, seen);
    check(seen[3:0] == 0, "no switchover interrupt before the pulse");
    @(negedge clk);
    sts_switchover = 1'b1;
    @(negedge clk);
    sts_switchover = 1'b0;
    read_expect(sa, switchover, "switchover status set by the pulse");
    check(irq, "irq from the switchover");
    write_expect(sa, switchover, 1'b0, "clear of the switchover status");
    read_expect(sa, 32'd0, "switchover status cleared");

    // Write enables with strobes and with absent ports
    apb_write(addr_of("IRQ_ENABLE"), 32'hFFFF_FFFF, e, 4'b0010);
    read_expect(addr_of("IRQ_ENABLE"), switchover | 32'h0000_FF00, "IRQ_ENABLE byte 1 only");
    apb_write(addr_of("IRQ_FIFO_ENABLE"), 32'hFFFF_FFFF, e);
    read_expect(addr_of("IRQ_FIFO_ENABLE"), fifo_port_mask(), "IRQ_FIFO_ENABLE bits of the ports");
    set_enables(0, 0);

    // Clear byte 0 only
    @(negedge clk);
    cnt_inc_exch = 10'h03E;
    @(negedge clk);
    cnt_inc_exch = 10'h000;
    wait_idle(2);
    d = m_irq_status;
    apb_write(sa, 32'hFFFF_FFFF, e, 4'b0001);
    read_expect(sa, d & 32'hFFFF_FF00, "strobed clear of byte 0");
    clear_irq_all();
    hold_fifos = 0;
  endtask

  //--------------------------------------------------------------------------
  // Sequence
  //--------------------------------------------------------------------------

  initial begin
    rst     = 1'b1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    epoch   = 1'b0;
    clear_status();

    exp_load();
    build_map();
    foreach (regs[a]) begin
      if (regs[a].access == "SH") sh_addrs.push_back(a);
      foreach (reg_fields[a][j]) begin
        if (fields[reg_fields[a][j]].ranged && has_bad_value(reg_fields[a][j])) begin
          ranged_fields.push_back(reg_fields[a][j]);
          ranged_addrs.push_back(a);
        end
      end
    end
    foreach (fields[i]) begin
      if (fields[i].reg_name == "IRQ_STATUS")
        add_source("IRQ_STATUS", fields[i].field, 0, fields[i].field == "REF_RANGE");
    end
    foreach (fields[i]) begin
      if (fields[i].reg_name == "IRQ_FIFO_STATUS") begin
        for (int p = 0; p < P; p++)
        add_source("IRQ_FIFO_STATUS", fields[i].field, p,
                   fields[i].field inside {"RX_NONEMPTY", "TX_NONEMPTY"});
      end
    end
    $display(
        "tb_regs: %0d fields, %0d addresses, %0d shadow registers, %0d refusable ranged fields",
        fields.size(), regs.size(), sh_addrs.size(), ranged_fields.size());

    repeat (8) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    test_reset();
    test_map();
    test_shadow_rw();
    test_commit();
    test_range();
    test_epoch_collision();
    test_step();
    test_counters();
    test_records();
    test_snapshot();
    test_cand_status();
    test_pstep();
    test_irq_sources();
    test_irq_special();
    test_random(6000);
    test_core_reset();
    test_apb_reset();

    check(model_errors == 0, $sformatf("reference model agrees on every cycle (%0d cycles)", cycle
          ));
    $display("tb_regs: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_regs: failures");
    $finish;
  end

endmodule
