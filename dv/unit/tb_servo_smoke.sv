// Servo smoke testbench

`timescale 1ns / 1ps

`include "mto_defs.vh"

module tb_servo_smoke;

  localparam int P = 4;
  localparam int LOG2N = 10;
  localparam int EPOCH = 1 << LOG2N;
  localparam int LAT = 64;
  localparam int EPOCHS = 70;
  localparam longint MAX_CYCLES = (EPOCHS + 4) * EPOCH;
  localparam int REF = 2;

  logic clk = 0;
  logic rst = 1;

  logic cfg_servo_en;
  logic cfg_time_en;
  logic cfg_align_en;
  logic [2:0] cfg_ref_port;
  logic [22:0] cfg_fll_gain;
  logic [22:0] cfg_freq_kp;
  logic [22:0] cfg_freq_ki;
  logic [22:0] cfg_time_kp;
  logic [22:0] cfg_time_ki;
  logic [22:0] cfg_align_gain;
  logic [31:0] cfg_ffw_max;
  logic [31:0] cfg_ffw_dmax;
  logic [31:0] cfg_align_max;
  logic [31:0] cfg_trim_max;
  logic [31:0] cfg_lock_ph_thr;
  logic [31:0] cfg_unlock_ph_thr;
  logic [31:0] cfg_lock_ofs_thr;
  logic [31:0] cfg_unlock_ofs_thr;
  logic [7:0] cfg_lock_cnt;
  logic [31:0] cfg_align_thr;
  logic [31:0] cfg_unalign_thr;

  logic [32*P-1:0] ph;
  logic [P-1:0] ph_ok;
  logic [P-1:0] ph_sample;
  logic [32*P-1:0] fdet;
  logic [P-1:0] fdet_valid;
  logic [P-1:0] in_range;
  logic [P-1:0] stopped;
  logic [P-1:0] link;
  logic [31:0] tod_res;
  logic ofs_valid;
  logic [63:0] ofs;
  logic m_ffw_ready;

  wire epoch;
  wire slew_valid;
  wire [63:0] slew_add;
  wire align_valid;
  wire [31:0] align_move;
  wire trim_valid;
  wire [39:0] trim;
  wire exch_reseed;
  wire m_ffw_valid;
  wire [39:0] m_ffw_data;
  wire [2:0] sts_servo_state;
  wire sts_locked;
  wire sts_aligned;
  wire sts_ref_ok;
  wire [39:0] sts_ffw;
  wire [39:0] sts_trim;
  wire [31:0] sts_phase_err;
  wire [31:0] sts_residue;
  wire sts_switchover;

  mto_servo #(
      .NUM_PORTS  (P),
      .DDMTD_LOG2N(LOG2N)
  ) dut (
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
      .cfg_exch_timeout  (16'd0),
      .commit_applied    (1'b0),
      .commit_handover   (1'b0),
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

  always #1.28 clk = ~clk;

  // Watchdog on the clock itself
  longint watchdog = 0;
  always @(posedge clk) begin
    watchdog++;
    if (watchdog > MAX_CYCLES + 100) $fatal(1, "tb_servo_smoke: watchdog expired");
  end

  // Second multiplier for a direct random test of gain()
  logic mul_start = 0;
  logic [63:0] mul_operand = 0;
  logic [22:0] mul_gain = 0;
  wire mul_valid;
  wire [63:0] mul_result;

  mto_servo_mul u_mul (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (mul_start),
      .s_operand(mul_operand),
      .s_gain   (mul_gain),
      .m_valid  (mul_valid),
      .m_result (mul_result)
  );

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("tb_servo_smoke: FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // ------------------------------------------------------------------
  // Reference model of the loop update

  typedef logic signed [127:0] wide_t;

  function automatic logic signed [63:0] sat64(input wide_t x);
    if (x > 128'sh7FFF_FFFF_FFFF_FFFF) return 64'sh7FFF_FFFF_FFFF_FFFF;
    if (x < -(128'sd1 <<< 63)) return 64'sh8000_0000_0000_0000;
    return 64'(x);
  endfunction

  function automatic wide_t clampw(input wide_t x, input wide_t a);
    if (x > a) return a;
    if (x < -a) return -a;
    return x;
  endfunction

  function automatic logic signed [63:0] gain(input logic [22:0] k, input wide_t e);
    wide_t p;
    int s;
    p = e * wide_t'(k[15:0]);
    s = int'($signed(k[22:16]));
    if (s > 0) p = (p + (128'sd1 <<< (s - 1))) >>> s;
    else if (s < 0) p = p <<< (-s);
    return sat64(p);
  endfunction

  function automatic wide_t sx(input logic [63:0] v, input int w);
    wide_t r;
    r = wide_t'(v) <<< (128 - w);
    return r >>> (128 - w);
  endfunction

  // Model loop state
  logic [2:0] m_state;
  wide_t m_ffw;
  wide_t m_if;
  logic [31:0] m_sp;
  wide_t m_it;
  wide_t m_trim;
  wide_t m_olast;
  int m_lock_cnt;
  int m_align_cnt;
  bit m_locked;
  bit m_aligned;
  logic [31:0] m_phase_err;
  logic [31:0] m_residue;
  bit m_ref_ok;
  wide_t m_ffw_avg;
  wide_t m_trim_avg;
  int m_ph_gap;

  // Expected commands of the pending update
  bit x_slew_v;
  logic [63:0] x_slew;
  bit x_align_v;
  logic [31:0] x_align;
  bit x_reseed;

  // Samples of the epoch cycle and the window since the previous epoch
  logic [31:0] s_ph;
  bit s_ph_ok;
  bit s_ref_ok;
  logic [31:0] s_res;
  bit win_fdet_new;
  logic [31:0] win_fdet;
  bit win_ofs_new;
  logic [63:0] win_ofs;
  bit win_ph_sample;

  int handovers;
  int pll_updates;
  int holds;
  int lock_epochs;
  int aligned_epochs;
  int ffw_stalls;
  int hold_entries;
  int hold_exits;
  int hold_updates;

  task automatic model_update();
    wide_t e, pf, kf, itry, raw, lim, afw, nffw, a, o, kt, ttry, at;
    bit en, pll, lost, move;
    en = cfg_servo_en;
    x_slew_v = 0;
    x_align_v = 0;
    x_reseed = 0;
    pll = 0;
    m_ref_ok = s_ref_ok;
    m_residue = s_res;
    if (win_ofs_new) m_olast = sx(win_ofs, 64);
    e = sx({32'd0, m_sp - s_ph}, 32);
    move = 0;

    // Reference judgement, with EXCH_TIMEOUT at zero
    if (m_state != 2 || win_ph_sample) m_ph_gap = 0;
    else if (m_ph_gap < 15) m_ph_gap++;
    lost = !s_ref_ok || m_ph_gap >= 8;

    if (!en) begin
      m_state = 0;
      m_ffw = 0;
      m_if = 0;
      m_sp = 0;
      m_it = 0;
      m_trim = 0;
      m_ffw_avg = 0;
      m_trim_avg = 0;
    end else if (m_state == 0) begin
      m_state = 1;
    end else if (m_state == 1) begin
      if (s_ref_ok && win_fdet_new) begin
        if (sx(
                {32'd0, win_fdet}, 32
            ) < (128'sd1 <<< (37 - LOG2N)) && sx(
                {32'd0, win_fdet}, 32
            ) > -(128'sd1 <<< (37 - LOG2N)) && s_ph_ok) begin
          m_state = 2;
          m_sp = s_ph;
          m_if = m_ffw;
          x_reseed = 1;
          handovers++;
        end else begin
          raw   = sat64(m_ffw + gain(cfg_fll_gain, sx({32'd0, win_fdet}, 32)));
          afw   = wide_t'(cfg_ffw_max > 32'h7FFF_FFFF ? 32'h7FFF_FFFF : cfg_ffw_max) <<< 8;
          lim   = clampw(raw, afw);
          m_ffw = m_ffw + clampw(lim - m_ffw, wide_t'(cfg_ffw_dmax));
        end
      end
    end else if (m_state == 2 && lost) begin
      m_state = 3;
      move = 1;
      hold_entries++;
    end else if (m_state == 3 && s_ref_ok && s_ph_ok) begin
      m_state  = 1;
      x_reseed = 1;
      hold_exits++;
    end else if (m_state == 3) begin
      move = 1;
    end else if (m_state == 2 && s_ph_ok) begin
      pll = 1;
      pll_updates++;
      pf   = gain(cfg_freq_kp, e);
      kf   = gain(cfg_freq_ki, e);
      itry = sat64(m_if + kf);
      raw  = sat64(pf + itry);
      afw  = wide_t'(cfg_ffw_max > 32'h7FFF_FFFF ? 32'h7FFF_FFFF : cfg_ffw_max) <<< 8;
      lim  = clampw(raw, afw);
      nffw = m_ffw + clampw(lim - m_ffw, wide_t'(cfg_ffw_dmax));
      if (!(nffw != raw && ((kf > 0 && raw > nffw) || (kf < 0 && raw < nffw)))) m_if = itry;
      m_ffw = nffw;
      m_phase_err = 32'(e);
      if (cfg_align_en) begin
        a = clampw(gain(cfg_align_gain, sx({32'd0, s_res}, 32)), wide_t'(cfg_align_max));
        m_sp = m_sp + 32'(a);
        x_align_v = 1;
        x_align = 32'(a);
      end
      if (cfg_time_en && win_ofs_new) begin
        o = sx(win_ofs, 64);
        x_slew_v = 1;
        x_slew = sat64(-wide_t'(gain(cfg_time_kp, o)) * (128'sd1 <<< 32));
        kt = gain(cfg_time_ki, o);
        ttry = sat64(m_it - kt);
        at = wide_t'(cfg_trim_max > 32'h7FFF_FFFF ? 32'h7FFF_FFFF : cfg_trim_max) <<< 8;
        m_trim = clampw(ttry, at);
        if (!((kt < 0 && ttry > at) || (kt > 0 && ttry < -at))) m_it = ttry;
      end
    end else begin
      holds++;
    end

    // Holdover move towards the averages
    if (move) begin
      hold_updates++;
      afw = wide_t'(cfg_ffw_max > 32'h7FFF_FFFF ? 32'h7FFF_FFFF : cfg_ffw_max) <<< 8;
      lim = clampw(m_ffw_avg, afw);
      m_ffw = m_ffw + clampw(lim - m_ffw, wide_t'(cfg_ffw_dmax));
      at = wide_t'(cfg_trim_max > 32'h7FFF_FFFF ? 32'h7FFF_FFFF : cfg_trim_max) <<< 8;
      m_trim = clampw(m_trim_avg, at);
      m_it = m_trim;
    end

    // Lock and alignment status
    if (pll) begin
      wide_t ae, ao, ar;
      bit lin, lout;
      ae = (e < 0) ? -e : e;
      ao = (m_olast < 0) ? -m_olast : m_olast;
      ar = sx({32'd0, s_res}, 32);
      if (ar < 0) ar = -ar;
      lout = (ae > wide_t'(cfg_unlock_ph_thr)) || (cfg_time_en && ao > wide_t'(cfg_unlock_ofs_thr));
      lin = (ae < wide_t'(cfg_lock_ph_thr)) && (!cfg_time_en || ao < wide_t'(cfg_lock_ofs_thr));
      if (lout) begin
        m_locked   = 0;
        m_lock_cnt = 0;
      end else if (lin) begin
        m_lock_cnt = (m_lock_cnt == 255) ? 255 : m_lock_cnt + 1;
        if (m_lock_cnt >= cfg_lock_cnt) m_locked = 1;
      end else begin
        m_lock_cnt = 0;
      end
      if (!m_locked || ar > wide_t'(cfg_unalign_thr)) begin
        m_aligned   = 0;
        m_align_cnt = 0;
      end else if (ar < wide_t'(cfg_align_thr)) begin
        m_align_cnt = (m_align_cnt == 255) ? 255 : m_align_cnt + 1;
        if (m_align_cnt >= cfg_lock_cnt) m_aligned = 1;
      end else begin
        m_align_cnt = 0;
      end
      if (m_locked) begin
        m_ffw_avg  = m_ffw_avg + ((m_ffw - m_ffw_avg + 8) >>> 4);
        m_trim_avg = m_trim_avg + ((m_trim - m_trim_avg + 8) >>> 4);
      end else begin
        m_ffw_avg  = m_ffw;
        m_trim_avg = m_trim;
      end
    end else begin
      m_locked = 0;
      m_aligned = 0;
      m_lock_cnt = 0;
      m_align_cnt = 0;
    end
    if (m_locked) lock_epochs++;
    if (m_aligned) aligned_epochs++;
  endtask

  // ------------------------------------------------------------------
  // Simple plant: the reference phase drifts by the frequency error

  logic [63:0] mul_expect[8];
  int mul_checks = 0;
  longint mul_cycle = 0;

  always @(negedge clk) begin
    if (!rst) begin
      if (mul_valid) begin
        check(mul_result == mul_expect[(mul_cycle-8)%8], $sformatf(
              "gain result %h expected %h", mul_result, mul_expect[(mul_cycle-8)%8]));
        mul_checks++;
      end
      mul_start = (mul_cycle % 4) == 0;
      if (mul_start) begin
        case ($urandom_range(
            0, 5
        ))
          0: mul_operand = 64'h8000_0000_0000_0000;
          1: mul_operand = 64'h7FFF_FFFF_FFFF_FFFF;
          2: mul_operand = {{32{1'b1}}, $urandom()};
          3: mul_operand = {32'd0, $urandom()};
          default: mul_operand = {$urandom(), $urandom()} >>> $urandom_range(0, 63);
        endcase
        mul_gain[15:0] = ($urandom_range(0, 3) == 0) ? 16'hFFFF : 16'($urandom());
        mul_gain[22:16] = 7'($signed($urandom_range(0, 95)) - 32);
        mul_expect[mul_cycle%8] = gain(mul_gain, sx(mul_operand, 64));
      end
      mul_cycle++;
    end
  end

  longint plant_freq;
  longint plant_phase;

  initial begin
    longint k;
    longint e_idx;
    longint pos;
    logic [39:0] ffw_prev;
    logic [39:0] taken;
    bit valid_prev;
    bit ready_prev;
    logic [39:0] data_prev;
    logic [39:0] ffw_seen;
    int stall;
    logic [31:0] res_moved;

    cfg_servo_en = 0;
    cfg_time_en = 0;
    cfg_align_en = 0;
    cfg_ref_port = 3'(REF);
    cfg_fll_gain = {7'h78, 16'd1};  // x 2^8
    cfg_freq_kp = {7'h02, 16'd3};
    cfg_freq_ki = {7'h0A, 16'd40000};
    cfg_time_kp = {7'h04, 16'd3};
    cfg_time_ki = {7'h08, 16'd5};
    cfg_align_gain = {7'h01, 16'd1};
    cfg_ffw_max = 32'h7FFF_FFFF;
    cfg_ffw_dmax = 32'hFFFF_FFFF;
    cfg_align_max = 32'h0010_0000;
    cfg_trim_max = 32'h0000_1000;
    cfg_lock_ph_thr = 32'h0400_0000;
    cfg_unlock_ph_thr = 32'h2000_0000;
    cfg_lock_ofs_thr = 32'h0010_0000;
    cfg_unlock_ofs_thr = 32'h0100_0000;
    cfg_lock_cnt = 8'd3;
    cfg_align_thr = 32'h0040_0000;
    cfg_unalign_thr = 32'h0100_0000;
    ph = '0;
    ph_ok = '1;
    ph_sample = '0;
    fdet = '0;
    fdet_valid = '0;
    in_range = '1;
    stopped = '0;
    link = '1;
    tod_res = 32'h0030_0000;
    ofs_valid = 0;
    ofs = 0;
    m_ffw_ready = 1;

    m_state = 0;
    m_ffw = 0;
    m_if = 0;
    m_sp = 0;
    m_it = 0;
    m_trim = 0;
    m_olast = 0;
    m_lock_cnt = 0;
    m_align_cnt = 0;
    m_locked = 0;
    m_aligned = 0;
    m_phase_err = 0;
    m_residue = 0;
    m_ref_ok = 0;
    m_ffw_avg = 0;
    m_trim_avg = 0;
    m_ph_gap = 0;
    win_ph_sample = 0;
    hold_entries = 0;
    hold_exits = 0;
    hold_updates = 0;
    x_slew_v = 0;
    x_align_v = 0;
    x_reseed = 0;
    win_fdet_new = 0;
    win_fdet = 0;
    win_ofs_new = 0;
    win_ofs = 0;
    handovers = 0;
    pll_updates = 0;
    holds = 0;
    lock_epochs = 0;
    aligned_epochs = 0;
    ffw_stalls = 0;
    plant_freq = 64'sd1 <<< 28;
    plant_phase = 0;
    taken = 0;
    valid_prev = 0;
    ready_prev = 1;
    data_prev = 0;
    ffw_seen = 0;
    stall = 0;
    res_moved = 0;

    $display("tb_servo_smoke: reset");
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 0;

    forever begin
      e_idx = cycle / EPOCH;
      pos   = cycle % EPOCH;

      // ---------------- checks of this cycle
      check(epoch == (cycle > 0 && pos == 0), "epoch timing");
      if (cycle > EPOCH && pos == LAT) begin
        check(sts_servo_state == m_state, $sformatf(
              "state %0d expected %0d", sts_servo_state, m_state));
        check($signed(sts_ffw) == m_ffw, $sformatf("ffw %0d expected %0d", $signed(sts_ffw), m_ffw
              ));
        check($signed(trim) == m_trim && sts_trim == trim, $sformatf(
              "trim %0d expected %0d", $signed(trim), m_trim));
        check(trim_valid, "trim_valid at the update");
        check(slew_valid == x_slew_v && (!x_slew_v || slew_add == x_slew), $sformatf(
              "slew %0d %h expected %0d %h", slew_valid, slew_add, x_slew_v, x_slew));
        check(align_valid == x_align_v && (!x_align_v || align_move == x_align), $sformatf(
              "align %0d %h expected %0d %h", align_valid, align_move, x_align_v, x_align));
        check(exch_reseed == x_reseed, "exch_reseed");
        check(
            sts_locked == m_locked && sts_aligned == m_aligned, $sformatf(
            "locked %0d aligned %0d expected %0d %0d", sts_locked, sts_aligned, m_locked, m_aligned
            ));
        check(sts_ref_ok == m_ref_ok && sts_residue == m_residue, "ref_ok and residue");
        check(sts_phase_err == m_phase_err, $sformatf(
              "phase error %h expected %h", sts_phase_err, m_phase_err));
        if (pos == LAT && e_idx % 10 == 0) begin
          $display("tb_servo_smoke: epoch %0d state %0d ffw %0d trim %0d locked %0d aligned %0d",
                   e_idx, sts_servo_state, $signed(sts_ffw), $signed(trim), sts_locked,
                   sts_aligned);
        end
      end else begin
        check(!slew_valid && !align_valid && !trim_valid && !exch_reseed, "pulse outside update");
      end
      check(!sts_switchover, "switchover without a handover");

      // FFW interface: stable while waiting, newest value after each free cycle
      if (valid_prev && !ready_prev) begin
        check(m_ffw_valid && m_ffw_data == data_prev, "FFW changed while waiting");
      end else if (cycle > 0) begin
        check(m_ffw_data == ffw_seen && m_ffw_valid == (ffw_seen != taken), $sformatf(
              "FFW offer %h valid %0d expected %h", m_ffw_data, m_ffw_valid, ffw_seen));
      end

      if (failed > 20) $fatal(1, "tb_servo_smoke: too many failures");

      // ---------------- stimulus for this cycle
      fdet_valid = '0;
      ofs_valid  = 0;
      ph_sample  = '0;

      // Scenario, changing the configuration only in epoch cycles
      if (pos == 0) begin
        case (e_idx)
          2: begin
            $display("tb_servo_smoke: enable the servo");
            cfg_servo_en = 1;
          end
          20: begin
            $display("tb_servo_smoke: alignment and time loop on");
            cfg_align_en = 1;
            cfg_time_en  = 1;
          end
          30: begin
            $display("tb_servo_smoke: reference link down for two epochs");
            link[REF] = 0;
          end
          32: link[REF] = 1;
          35: begin
            $display("tb_servo_smoke: reference phase invalid for two epochs");
            ph_ok[REF] = 0;
          end
          37: ph_ok[REF] = 1;
          40: begin
            $display("tb_servo_smoke: FFW interface stalls");
            stall = 3 * EPOCH;
          end
          50: begin
            $display("tb_servo_smoke: tighter FFW limits");
            cfg_ffw_max  = 32'h0000_0100;
            cfg_ffw_dmax = 32'h0000_1000;
          end
          60: begin
            $display("tb_servo_smoke: disable the servo");
            cfg_servo_en = 0;
          end
          default: ;
        endcase
      end

      // Plant: frequency error falls with the FFW, the phase drifts
      if (pos == 300 || pos == 800) begin
        fdet[32*REF+:32] = 32'(plant_freq - ($signed(sts_ffw) >>> 8));
        fdet_valid[REF] = (pos == 300) || (e_idx % 3 == 0);
        fdet[32*1+:32] = 32'h7FFF_0000;
        fdet_valid[1] = 1;
      end
      if (pos == 500) begin
        plant_phase = plant_phase - ((plant_freq - ($signed(sts_ffw) >>> 8)) >>> 2) +
            longint'($urandom_range(0, 32'h00FF_FFFF)) - 64'sh0080_0000;
        ph[32*REF+:32] = 32'(plant_phase);
        ph_sample[REF] = 1;
        ph[32*0+:32] = $urandom();
        tod_res = 32'($signed(tod_res) - $signed(res_moved)) + 32'($urandom_range(0, 32'hFFFF)) -
            32'h8000;
        res_moved = 0;
      end
      if ((pos == 200 || pos == 900) && e_idx % 2 == 0 && e_idx != 24) begin
        ofs_valid = 1;
        ofs = 64'($signed(64'($urandom_range(0, 32'h001F_FFFF))) - 64'sh0010_0000) +
            ((e_idx < 25) ? 64'sh0000_0100_0000_0000 : 64'sd0);
      end
      if (pos == EPOCH - 1 && e_idx == 26) begin
        ofs_valid = 1;
        ofs = 64'sh8000_0000_0000_0000;
      end
      if (align_valid) res_moved = res_moved + align_move;
      if (stall > 0) begin
        stall--;
        m_ffw_ready = 0;
        ffw_stalls++;
      end else begin
        m_ffw_ready = $urandom_range(0, 3) != 0;
      end

      // Handshake of this cycle
      if (m_ffw_valid && m_ffw_ready) taken = m_ffw_data;
      valid_prev = m_ffw_valid;
      ready_prev = m_ffw_ready;
      data_prev  = m_ffw_data;
      ffw_seen   = sts_ffw;

      // Collect the window, then sample and update in the epoch cycle
      if (fdet_valid[REF]) begin
        win_fdet = fdet[32*REF+:32];
        win_fdet_new = 1;
      end
      if (ofs_valid) begin
        win_ofs = ofs;
        win_ofs_new = 1;
      end
      if (ph_sample[REF]) win_ph_sample = 1;
      if (cycle > 0 && pos == 0) begin
        s_ph = ph[32*REF+:32];
        s_ph_ok = ph_ok[REF];
        s_ref_ok = link[REF] && !stopped[REF] && in_range[REF];
        s_res = tod_res;
        model_update();
        win_fdet_new  = 0;
        win_ofs_new   = 0;
        win_ph_sample = 0;
      end

      cycle++;
      if (cycle % (10 * EPOCH) == 0) begin
        $display("tb_servo_smoke: cycle %0d, %0d passed, %0d failed", cycle, passed, failed);
      end
      if (cycle == EPOCHS * EPOCH) break;
      @(negedge clk);
    end

    check(mul_checks > 10000, $sformatf("%0d direct gain checks", mul_checks));
    check(handovers == 2, $sformatf("%0d handovers, one after holdover", handovers));
    check(hold_entries == 1 && hold_exits == 1 && hold_updates == 2, $sformatf(
          "holdover entries %0d, exits %0d, moves %0d", hold_entries, hold_exits, hold_updates));
    check(pll_updates > 20, $sformatf("%0d phase-locked updates", pll_updates));
    check(holds >= 2, $sformatf("%0d holds", holds));
    check(lock_epochs > 0, "never locked");
    check(aligned_epochs > 0, "never aligned");
    $display("tb_servo_smoke: direct gain checks %0d", mul_checks);
    $display("tb_servo_smoke: handovers %0d, PLL updates %0d, holds %0d, locked %0d, aligned %0d",
             handovers, pll_updates, holds, lock_epochs, aligned_epochs);
    $display("tb_servo_smoke: holdover entries %0d, exits %0d", hold_entries, hold_exits);
    $display("tb_servo_smoke: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_servo_smoke: failures");
    $finish;
  end

endmodule
