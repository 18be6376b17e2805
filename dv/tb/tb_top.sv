// Closed-loop top-level testbench

`include "mto_defs.vh"

`timescale 1fs / 1fs

`include "tb_handshake.svh"

module tb_top #(
    parameter int NUM_PORTS     = 4,
    parameter int DDMTD_LOG2N   = 14,
    parameter int TS_FIFO_DEPTH = 16
);
  import mto_tb_pkg::*;

  localparam int P = NUM_PORTS;

  // Register offsets
  localparam bit [11:0] A_ID = 12'h000;
  localparam bit [11:0] A_PARAMS = 12'h004;
  localparam bit [11:0] A_COMMIT = 12'h008;
  localparam bit [11:0] A_COMMIT_STS = 12'h00C;
  localparam bit [11:0] A_GEN = 12'h010;
  localparam bit [11:0] A_SNAP = 12'h014;
  localparam bit [11:0] A_SNAP_SEC_HI = 12'h018;
  localparam bit [11:0] A_SNAP_SEC_LO = 12'h01C;
  localparam bit [11:0] A_SNAP_NS = 12'h020;
  localparam bit [11:0] A_SNAP_FRAC = 12'h024;
  localparam bit [11:0] A_CTRL = 12'h040;
  localparam bit [11:0] A_REF_PORT = 12'h044;
  localparam bit [11:0] A_DOMAIN = 12'h048;
  localparam bit [11:0] A_MASTER_ID_HI = 12'h04C;
  localparam bit [11:0] A_MASTER_ID_LO = 12'h050;
  localparam bit [11:0] A_MASTER_PORT = 12'h054;
  localparam bit [11:0] A_OWN_ID_HI = 12'h058;
  localparam bit [11:0] A_OWN_ID_LO = 12'h05C;
  localparam bit [11:0] A_FLL_GAIN = 12'h060;
  localparam bit [11:0] A_FREQ_KP = 12'h064;
  localparam bit [11:0] A_FREQ_KI = 12'h068;
  localparam bit [11:0] A_TIME_KP = 12'h06C;
  localparam bit [11:0] A_TIME_KI = 12'h070;
  localparam bit [11:0] A_ALIGN_GAIN = 12'h074;
  localparam bit [11:0] A_FFW_MAX = 12'h078;
  localparam bit [11:0] A_FFW_DMAX = 12'h07C;
  localparam bit [11:0] A_SLEW_MAX = 12'h080;
  localparam bit [11:0] A_ALIGN_MAX = 12'h084;
  localparam bit [11:0] A_TRIM_MAX = 12'h088;
  localparam bit [11:0] A_LOCK_PH_THR = 12'h08C;
  localparam bit [11:0] A_UNLOCK_PH_THR = 12'h090;
  localparam bit [11:0] A_LOCK_OFS_THR = 12'h094;
  localparam bit [11:0] A_UNLOCK_OFS_THR = 12'h098;
  localparam bit [11:0] A_LOCK_CNT = 12'h09C;
  localparam bit [11:0] A_ALIGN_THR = 12'h0A0;
  localparam bit [11:0] A_UNALIGN_THR = 12'h0A4;
  localparam bit [11:0] A_DLY_GATE = 12'h0A8;
  localparam bit [11:0] A_RESEED_CNT = 12'h0B0;
  localparam bit [11:0] A_DLY_FILT = 12'h0B4;
  localparam bit [11:0] A_EXCH_TIMEOUT = 12'h0B8;
  localparam bit [11:0] A_DGL_WIN = 12'h0BC;
  localparam bit [11:0] A_STEP_SEC_HI = 12'h0C4;
  localparam bit [11:0] A_STEP_SEC_LO = 12'h0C8;
  localparam bit [11:0] A_STEP_NS = 12'h0CC;
  localparam bit [11:0] A_STEP_FRAC = 12'h0D0;
  localparam bit [11:0] A_PPS_WIDTH = 12'h0D4;
  localparam bit [11:0] A_PER_CTRL = 12'h0D8;
  localparam bit [11:0] A_PER_START_SEC_HI = 12'h0DC;
  localparam bit [11:0] A_PER_START_SEC_LO = 12'h0E0;
  localparam bit [11:0] A_PER_START_NS = 12'h0E4;
  localparam bit [11:0] A_PER_PERIOD = 12'h0E8;
  localparam bit [11:0] A_PER_WIDTH = 12'h0EC;
  localparam bit [11:0] A_CAND_CTRL = 12'h0F0;
  localparam bit [11:0] A_CAND_MASTER_ID_HI = 12'h0F4;
  localparam bit [11:0] A_CAND_MASTER_ID_LO = 12'h0F8;
  localparam bit [11:0] A_CAND_MASTER_PORT = 12'h0FC;
  localparam bit [11:0] A_RX_LAT0 = 12'h100;
  localparam bit [11:0] A_TX_LAT0 = 12'h104;
  localparam bit [11:0] A_ASYM0 = 12'h108;
  localparam bit [11:0] A_SERVO_STS = 12'h200;
  localparam bit [11:0] A_FFW_HI = 12'h204;
  localparam bit [11:0] A_FFW_LO = 12'h208;
  localparam bit [11:0] A_TRIM_HI = 12'h20C;
  localparam bit [11:0] A_TRIM_LO = 12'h210;
  localparam bit [11:0] A_OFFSET_HI = 12'h214;
  localparam bit [11:0] A_OFFSET_LO = 12'h218;
  localparam bit [11:0] A_MPD = 12'h21C;
  localparam bit [11:0] A_PHASE_ERR = 12'h220;
  localparam bit [11:0] A_RESIDUE = 12'h224;
  localparam bit [11:0] A_BIG_OFS_SEC = 12'h228;
  localparam bit [11:0] A_BIG_OFS_NS = 12'h22C;
  localparam bit [11:0] A_CAND_STS = 12'h230;
  localparam bit [11:0] A_CAND_OFS_HI = 12'h234;
  localparam bit [11:0] A_CAND_OFS_LO = 12'h238;
  localparam bit [11:0] A_PORT_STS0 = 12'h240;
  localparam bit [11:0] A_PSTEP_HI = 12'h280;
  localparam bit [11:0] A_PSTEP_LO = 12'h284;
  localparam bit [11:0] A_FDET0 = 12'h260;
  localparam bit [11:0] A_CNT0 = 12'h800;
  localparam bit [11:0] A_XCNT = 12'hA00;
  localparam bit [11:0] A_CXCNT = 12'hA40;
  localparam bit [11:0] A_RXREC0 = 12'hC00;
  localparam bit [11:0] A_RXLVL0 = 12'hC10;
  localparam bit [11:0] A_TXREC0 = 12'hC20;
  localparam bit [11:0] A_TXLVL0 = 12'hC30;

  localparam longint PER_PERIOD_NS = 64'd4096;
  localparam longint STEP_THR_UNITS = 64'd100 * 64'd65536;

  tb_config cfg;
  plant_truth truth;
  tb_rng rng;

  // Clocks and resets
  logic clk;
  logic hclk;
  logic rx_clk0;
  logic rst;
  logic hrst;
  logic [P-1:0] rx_rst;
  wire [63:0] clk_rise_fs;
  wire [P-1:0] rx_clk;

  // Per-port traffic and RX clock hooks of the line-rate tests
  logic [P-1:0] port_rx_on = '0;
  logic [P-1:0] port_tx_on = '0;
  logic [P-1:0] port_clk_own = '0;
  logic [P-1:0] port_clk;
  xword_t port_rx_word[P];
  xword_t port_tx_word[P];

  // MII
  logic [63:0] s_rx0_data;
  logic [7:0] s_rx0_ctrl;
  logic [63:0] s_tx0_data;
  logic [7:0] s_tx0_ctrl;
  wire [64*P-1:0] s_rx_data;
  wire [8*P-1:0] s_rx_ctrl;
  wire [64*P-1:0] s_tx_data;
  wire [8*P-1:0] s_tx_ctrl;
  wire [64*P-1:0] m_rx_data;
  wire [8*P-1:0] m_rx_ctrl;
  wire [64*P-1:0] m_tx_data;
  wire [8*P-1:0] m_tx_ctrl;

  // APB and outputs
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire m_ffw_valid;
  wire m_ffw_ready;
  wire [39:0] m_ffw_data;
  wire pps;
  wire per_out;
  wire irq;
  wire [47:0] m_tod_sec;
  wire [29:0] m_tod_ns;
  wire [31:0] m_tod_frac;

  logic traffic_on;

  // Gate of the port 0 RX clock, opened and closed only while rx_clk0 is low
  logic rx_clk_run = 1'b1;

  // Link status from the PCS of each port
  logic [P-1:0] link_up = '1;

  assign s_rx_data[63:0] = port_rx_on[0] ? port_rx_word[0].data : s_rx0_data;
  assign s_rx_ctrl[7:0] = port_rx_on[0] ? port_rx_word[0].ctrl : s_rx0_ctrl;
  assign s_tx_data[63:0] = port_tx_on[0] ? port_tx_word[0].data : s_tx0_data;
  assign s_tx_ctrl[7:0] = port_tx_on[0] ? port_tx_word[0].ctrl : s_tx0_ctrl;
  assign rx_clk[0] = rx_clk0 & rx_clk_run;

  // Drive Idle on the other ports unless a test drives them
  for (genvar p = 1; p < P; p++) begin : g_idle
    assign s_rx_data[64*p+:64] = port_rx_on[p] ? port_rx_word[p].data : XIDLE.data;
    assign s_rx_ctrl[8*p+:8]   = port_rx_on[p] ? port_rx_word[p].ctrl : XIDLE.ctrl;
    assign s_tx_data[64*p+:64] = port_tx_on[p] ? port_tx_word[p].data : XIDLE.data;
    assign s_tx_ctrl[8*p+:8]   = port_tx_on[p] ? port_tx_word[p].ctrl : XIDLE.ctrl;
    assign rx_clk[p]           = port_clk_own[p] ? port_clk[p] : rx_clk0;
  end

  mto_tb_osc #(
      .DDMTD_LOG2N(DDMTD_LOG2N)
  ) u_osc (
      .clk          (clk),
      .hclk         (hclk),
      .m_ffw_valid  (m_ffw_valid),
      .m_ffw_ready  (m_ffw_ready),
      .clk_rise_time(clk_rise_fs),
      .m_ffw_data   (m_ffw_data)
  );

  mto_tb_master u_master (
      .enable     (traffic_on),
      .clk        (clk),
      .clk_rise_fs(clk_rise_fs),
      .rx_clk     (rx_clk0),
      .s_rx_data  (s_rx0_data),
      .s_rx_ctrl  (s_rx0_ctrl),
      .m_tx_data  (m_tx_data[63:0]),
      .m_tx_ctrl  (m_tx_ctrl[7:0])
  );

  mto_top #(
      .NUM_PORTS    (NUM_PORTS),
      .DDMTD_LOG2N  (DDMTD_LOG2N),
      .TS_FIFO_DEPTH(TS_FIFO_DEPTH)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .hclk         (hclk),
      .hrst         (hrst),
      .rx_clk       (rx_clk),
      .rx_rst       (rx_rst),
      .s_rx_data    (s_rx_data),
      .s_rx_ctrl    (s_rx_ctrl),
      .m_rx_data    (m_rx_data),
      .m_rx_ctrl    (m_rx_ctrl),
      .s_tx_data    (s_tx_data),
      .s_tx_ctrl    (s_tx_ctrl),
      .m_tx_data    (m_tx_data),
      .m_tx_ctrl    (m_tx_ctrl),
      .link_up      (link_up),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (pwdata),
      .s_apb_pstrb  (4'hF),
      .s_apb_pprot  (3'b000),
      .s_apb_prdata (prdata),
      .s_apb_pready (pready),
      .s_apb_pslverr(pslverr),
      .m_ffw_valid  (m_ffw_valid),
      .m_ffw_ready  (m_ffw_ready),
      .m_ffw_data   (m_ffw_data),
      .pps          (pps),
      .per_out      (per_out),
      .irq          (irq),
      .m_tod_sec    (m_tod_sec),
      .m_tod_ns     (m_tod_ns),
      .m_tod_frac   (m_tod_frac)
  );

  // Results
  int n_pass = 0;
  int n_fail = 0;
  longint servo_on_fs;
  longint locked_fs;
  longint aligned_fs;
  longint time_on_fs;
  int lock_losses = 0;
  int align_losses = 0;
  bit locked_now = 0;
  bit aligned_now = 0;
  longint per_start_fs;
  err_stats per_stats;
  err_stats pps_stats;
  err_stats rx_stats;
  err_stats tx_stats;
  err_stats rx_own_stats;
  err_stats tx_own_stats;
  int rx_coarse_aligned = 0;
  int rx_read = 0;
  int tx_read = 0;
  int rx_dup = 0;
  int tx_dup = 0;
  int rx_unknown = 0;
  int tx_unknown = 0;
  int rec_bad_fields = 0;
  int rx_seen_seq[int];
  int tx_seen_seq[int];
  int dreq_sent;
  int tx_filler_sent;
  int rx_words_checked = 0;
  int rx_word_errors = 0;
  int tx_words_checked = 0;
  int tx_word_errors = 0;
  longint cycles;

  function automatic real now_us();
    return real'($time) * 1.0e-9;
  endfunction

  function automatic void note(string s);
    $display("[%10.3f us] %s", now_us(), s);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      n_pass++;
      note({"PASS ", what});
    end else begin
      n_fail++;
      note({"FAIL ", what});
    end
  endfunction

  // Gain register from mantissa and signed shift
  function automatic bit [31:0] gain_reg(int mant, int shift);
    return 32'(mto_model_pkg::mk_gain(mant, shift));
  endfunction

  // Run APB4 transfers in one driver process. Every task is inlined into its
  // caller when verilated, so the bus sequence lives here once and the tasks
  // below only hand a request over.
  `HANDSHAKE_DECLARE(apb)
  bit        apb_write;
  bit        apb_want_ok;
  bit [11:0] apb_addr;
  bit [31:0] apb_wdata;
  bit [31:0] apb_rdata;
  bit        apb_err;

  always begin
    `HANDSHAKE_ACCEPT(apb)

    // Drive the setup and access phases, sampling the read data mid-access
    @(posedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= apb_write;
    paddr <= apb_addr;
    pwdata <= apb_wdata;
    @(posedge clk);
    penable <= 1;
    forever begin
      @(negedge clk);
      if (pready) break;
      @(posedge clk);
    end
    apb_rdata = prdata;
    apb_err   = pslverr;
    @(posedge clk);
    psel <= 0;
    penable <= 0;

    // Report an error response where none was expected
    if (apb_err && apb_want_ok) begin
      if (apb_write) check(0, $sformatf("write 0x%03x = 0x%08x accepted without PSLVERR",
                                        apb_addr, apb_wdata));
      else check(0, $sformatf("read 0x%03x accepted without PSLVERR", apb_addr));
    end

    `HANDSHAKE_RELEASE(apb)
  end

  task automatic apb_xfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          input bit want_ok);
    `HANDSHAKE_CLAIM(apb)
    apb_write = write;
    apb_addr = addr;
    apb_wdata = wdata;
    apb_want_ok = want_ok;
    `HANDSHAKE_CALL(apb)
  endtask

  task automatic apb(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                     output bit [31:0] rdata, output bit err);
    apb_xfer(write, addr, wdata, 0);
    rdata = apb_rdata;
    err   = apb_err;
  endtask

  task automatic wr(input bit [11:0] addr, input bit [31:0] data);
    apb_xfer(1, addr, data, 1);
  endtask

  task automatic rd(input bit [11:0] addr, output bit [31:0] data);
    apb_xfer(0, addr, 0, 1);
    data = apb_rdata;
  endtask

  // Wait in core cycles
  task automatic idle(int n);
    repeat (n) @(posedge clk);
  endtask

  // Check one record read from a FIFO
  function automatic void take_record(bit is_tx, bit [31:0] w[4]);
    logic [93:0] ts;
    int seq;
    longint true_fs;
    real err;
    bit [3:0] msg_type;

    ts = {w[1][15:0], w[2], w[3][29:0], w[1][31:16]};
    seq = int'(w[0][31:16]);
    msg_type = w[0][7:4];
    if (!w[0][3] || w[0][15:8] != cfg.domain ||
        msg_type != (is_tx ? MSG_DELAY_REQ : MSG_SYNC)) begin
      rec_bad_fields++;
      note($sformatf("%s record with unexpected word 0 0x%08x", is_tx ? "TX" : "RX", w[0]));
      return;
    end

    // Match against the plant's SFD instant
    if (is_tx) begin
      tx_read++;
      if (!truth.dreq_departure.exists(seq)) begin
        tx_unknown++;
        return;
      end
      if (tx_seen_seq.exists(seq)) tx_dup++;
      tx_seen_seq[seq] = 1;
      true_fs = truth.dreq_departure[seq];
    end else begin
      rx_read++;
      if (!truth.sync_arrival.exists(seq)) begin
        rx_unknown++;
        return;
      end
      if (rx_seen_seq.exists(seq)) rx_dup++;
      rx_seen_seq[seq] = 1;
      true_fs = truth.sync_arrival[seq];
    end
    err = ts_err_ps(ts, true_fs);

    // Score only frames after alignment
    if (aligned_fs > 0 && true_fs - cfg.master_t0_fs > aligned_fs) begin
      if (is_tx) begin
        tx_stats.add(err);
        tx_own_stats.add(err - tod_error_at(true_fs - cfg.master_t0_fs));
      end else begin
        rx_stats.add(err);
        rx_own_stats.add(err - tod_error_at(true_fs - cfg.master_t0_fs));
        if (w[0][2]) rx_coarse_aligned++;
      end
      if (err > 200.0 || err < -200.0)
        note($sformatf("%s seq %0d error %.1f ps", is_tx ? "TX" : "RX", seq, err));
    end
  endfunction

  // Drain both record FIFOs of port 0 and poll the servo status
  task automatic service_body();
    bit [31:0] lvl;
    bit [31:0] w[4];
    bit [31:0] sts;

    for (int dir = 0; dir < 2; dir++) begin
      rd(dir ? A_TXLVL0 : A_RXLVL0, lvl);
      repeat (int'(lvl[6:0])) begin
        for (int k = 0; k < 4; k++) rd((dir ? A_TXREC0 : A_RXREC0) + 12'(4 * k), w[k]);
        take_record(dir == 1, w);
      end
    end

    rd(A_SERVO_STS, sts);
    loss_poll_note(sts);
    if (sts[4] && !locked_now) begin
      if (locked_fs == 0) begin
        locked_fs = $time;
        note($sformatf("locked after %.1f us", real'(locked_fs - servo_on_fs) * 1.0e-9));
      end
    end
    if (!sts[4] && locked_now) begin
      lock_losses++;
      note("lock lost");
    end
    if (sts[5] && !aligned_now && time_on_fs > 0) begin
      if (aligned_fs == 0) begin
        aligned_fs = $time;
        note($sformatf("aligned after %.1f us", real'(aligned_fs - servo_on_fs) * 1.0e-9));
      end
    end
    if (!sts[5] && aligned_now && aligned_fs > 0) begin
      align_losses++;
      note("alignment lost");
    end
    locked_now  = sts[4];
    aligned_now = sts[5];
  endtask

  // Measure the TOD bus against the master's time at the same edge, in ps
  task automatic tod_error(output real err_ps);
    longint tod_fs;
    @(negedge clk);
    tod_fs = longint'(m_tod_sec) * FS_PER_SEC + longint'(m_tod_ns) * FS_PER_NS;
    err_ps = (real'(tod_fs - longint'(clk_rise_fs) - cfg.master_t0_fs) +
              real'(m_tod_frac) * 1.0e6 / 4294967296.0) / 1000.0;
  endtask

  // Print the loop state with the plant's view of it
  task automatic report_status_body();
    bit [31:0] sts, ffw_hi, ffw_lo, ofs_hi, ofs_lo, mpd, ph_err, res, port, fdet;
    real   tod_err;
    string s;
    rd(A_SERVO_STS, sts);
    rd(A_FFW_HI, ffw_hi);
    rd(A_FFW_LO, ffw_lo);
    rd(A_OFFSET_HI, ofs_hi);
    rd(A_OFFSET_LO, ofs_lo);
    rd(A_MPD, mpd);
    rd(A_PHASE_ERR, ph_err);
    rd(A_RESIDUE, res);
    rd(A_PORT_STS0, port);
    rd(A_FDET0, fdet);
    tod_error(tod_err);
    s = $sformatf(
        "state %0d ref_ok %0d locked %0d aligned %0d port %04b fdet %.3f ppm",
        sts[2:0],
        sts[7],
        sts[4],
        sts[5],
        port[3:0],
        real'(signed'(fdet)) * 2.0 ** (-40) * 1.0e6
    );
    s = {
      s,
      $sformatf(
          " ffw %.4f ppm phase error %.2f ps residue %.2f ps",
          real'(longint'({{24{ffw_hi[7]}}, ffw_hi[7:0], ffw_lo})) * 2.0 ** (-48) * 1.0e6,
          real'(signed'(ph_err)) * 2560.0 / 4294967296.0,
          real'(signed'(res)) * 2560.0 / 4294967296.0
      )
    };
    s = {
      s,
      $sformatf(
          " offset %.1f ps mpd %.3f ns",
          real'(longint'({ofs_hi, ofs_lo})) * 1000.0 / 65536.0,
          real'(mpd) / 65536.0
      )
    };
    note({
         s,
         $sformatf(
             " | plant: frequency %.4f ppm, TOD error %.1f ps", u_osc.frac_freq() * 1.0e6, tod_err
         )
         });
  endtask

  // Run the FIFO service and the status report in one worker process, for
  // the same reason as the APB driver
  localparam int WORK_SERVICE = 0;
  localparam int WORK_FAULT_SERVICE = 1;
  localparam int WORK_REPORT = 2;
  localparam int WORK_LOSS_SERVICE = 3;
  `HANDSHAKE_DECLARE(work)
  int work_cmd;

  always begin
    `HANDSHAKE_ACCEPT(work)
    case (work_cmd)
      WORK_SERVICE:       service_body();
      WORK_FAULT_SERVICE: fault_service_body();
      WORK_LOSS_SERVICE:  loss_service_body();
      default:            report_status_body();
    endcase
    `HANDSHAKE_RELEASE(work)
  end

  task automatic work(int cmd);
    `HANDSHAKE_CLAIM(work)
    work_cmd = cmd;
    `HANDSHAKE_CALL(work)
  endtask

  task automatic service();
    work(WORK_SERVICE);
  endtask

  task automatic report_status();
    work(WORK_REPORT);
  endtask

  // Service the FIFOs for a while
  longint next_report_fs = 0;
  task automatic serve_for(longint fs);
    longint stop_fs;
    stop_fs = $time + fs;
    while ($time < stop_fs) begin
      service();
      if ($time >= next_report_fs) begin
        report_status();
        next_report_fs = $time + 64'd100_000_000_000;
      end
      idle(200);
    end
  endtask

  // Commit the shadow bank and wait until it is applied. The lock and burst
  // tests serve the FIFOs while they wait, because at N = 16 two epochs hold
  // more Syncs than an 8-entry FIFO.
  bit commit_serves = 0;

  task automatic commit(bit with_step);
    bit [31:0] sts;
    longint deadline;
    wr(A_COMMIT, {30'd0, with_step, 1'b1});
    rd(A_COMMIT_STS, sts);
    if (sts[1]) begin
      check(0, $sformatf("commit accepted (refused, field word 0x%02x)", sts[15:8]));
      return;
    end
    deadline = $time + 2 * (longint'(1) << DDMTD_LOG2N) * 64'd2_560_000 + 64'd10_000_000_000;
    do begin
      if (commit_serves) service();
      else idle(64);
      rd(A_COMMIT_STS, sts);
    end while (!sts[2] && $time < deadline);
    if (!sts[2]) check(0, "commit applied within two epochs");
  endtask

  // Step the TOD by a signed amount in 2^-16 ns
  task automatic step_tod(longint amount);
    localparam longint UNITS_PER_SEC = 64'd1_000_000_000 * 64'd65536;
    longint sec, rem;
    sec = amount / UNITS_PER_SEC;
    rem = amount % UNITS_PER_SEC;
    if (rem < 0) begin
      rem += UNITS_PER_SEC;
      sec -= 1;
    end
    note($sformatf("step TOD by %.3f ns", real'(amount) / 65536.0));
    wr(A_STEP_SEC_HI, 32'(sec >>> 32) & 32'hFFFF);
    wr(A_STEP_SEC_LO, 32'(sec));
    wr(A_STEP_NS, 32'(rem / 65536));
    wr(A_STEP_FRAC, 32'(rem % 65536));
    commit(1);
  endtask

  // Program the shadow bank for the frequency loop
  task automatic configure(int n);
    bit [31:0] dgl_win;
    wr(A_CTRL, 32'h1);
    wr(A_REF_PORT, 0);
    wr(A_DOMAIN, 32'(cfg.domain));
    wr(A_MASTER_ID_HI, cfg.master_id[63:32]);
    wr(A_MASTER_ID_LO, cfg.master_id[31:0]);
    wr(A_MASTER_PORT, 32'(cfg.master_port));
    wr(A_OWN_ID_HI, cfg.own_id[63:32]);
    wr(A_OWN_ID_LO, cfg.own_id[31:0]);
    wr(A_FLL_GAIN, gain_reg(1, -7));
    wr(A_FREQ_KP, gain_reg(1, n - 13));
    wr(A_FREQ_KI, gain_reg(1, n - 9));
    wr(A_TIME_KP, gain_reg(1, 2));
    wr(A_TIME_KI, gain_reg(1, n - 25));
    wr(A_ALIGN_GAIN, gain_reg(1, 3));
    note($sformatf(
         "frequency loop alpha %.4f beta %.6f, time loop %.4f and %.6f per Sync",
         mto_model_pkg::gain_real(
             23'(gain_reg(1, n - 13))
         ) * 2.0 ** (n - 16),
         mto_model_pkg::gain_real(
             23'(gain_reg(1, n - 9))
         ) * 2.0 ** (n - 16),
         mto_model_pkg::gain_real(
             23'(gain_reg(1, 2))
         ),
         mto_model_pkg::gain_real(
             23'(gain_reg(1, n - 25))
         ) * 2.0 ** (-31 + n)
         ));
    wr(A_FFW_MAX, 32'h0D1B_7176);
    wr(A_FFW_DMAX, 32'h8000_0000);
    wr(A_SLEW_MAX, 32'h0010_0000);
    wr(A_ALIGN_MAX, 32'h0080_0000);
    wr(A_TRIM_MAX, 32'h002A_0000);
    wr(A_LOCK_PH_THR, 32'h0100_0000);
    wr(A_UNLOCK_PH_THR, 32'h0800_0000);
    wr(A_LOCK_OFS_THR, 32'h0001_0000);
    wr(A_UNLOCK_OFS_THR, 32'h0010_0000);
    wr(A_LOCK_CNT, 8);
    wr(A_ALIGN_THR, 32'h0100_0000);
    wr(A_UNALIGN_THR, 32'h0400_0000);
    wr(A_DLY_FILT, 3);
    // Program the deglitch window only when asked, and otherwise check its reset value
    if ($test$plusargs("PROGRAM_DGL_WIN")) begin
      wr(A_DGL_WIN, 1 << (n - 6));
    end else begin
      rd(A_DGL_WIN, dgl_win);
      check(dgl_win == 32'(1 << (n - 6)), $sformatf("DGL_WIN resets to 2^(N-6) = %0d (read %0d)",
                                                    1 << (n - 6), dgl_win));
    end
    wr(A_PPS_WIDTH, 1000);
    wr(A_PER_PERIOD, 32'(PER_PERIOD_NS));
    wr(A_PER_WIDTH, 64);
    wr(A_RX_LAT0, 32'(cfg.rx_phy_fs * 65536 / FS_PER_NS));
    wr(A_TX_LAT0, 32'(cfg.tx_phy_fs * 65536 / FS_PER_NS));
    wr(A_ASYM0, 32'((cfg.fiber_ms_fs - cfg.fiber_sm_fs) * 32768 / FS_PER_NS));
  endtask

  // Bring the slave TOD close to the master by steps, from the offsets the block reports
  task automatic acquire_time();
    bit [31:0] sts, count, base, hi, lo;
    longint ofs, settle_fs, deadline;
    int steps;

    steps = 0;
    settle_fs = $time + 64'd20_000_000_000;
    deadline = $time + 64'd1_500_000_000_000;
    rd(A_XCNT + 12'd28, base);
    forever begin
      serve_for(64'd4_000_000_000);
      if ($time > deadline) begin
        check(0, "TOD acquired from reported offsets within 1.5 ms");
        return;
      end
      if ($time < settle_fs) continue;
      rd(A_SERVO_STS, sts);
      rd(A_XCNT + 12'd28, count);
      if (count > base + 1) begin
        rd(A_OFFSET_HI, hi);
        rd(A_OFFSET_LO, lo);
        ofs = longint'({hi, lo});
        note($sformatf("offset %.3f ns", real'(ofs) / 65536.0));
        if (ofs < STEP_THR_UNITS && ofs > -STEP_THR_UNITS) break;
        step_tod(-ofs);
      end else if (sts[6]) begin
        rd(A_BIG_OFS_SEC, hi);
        rd(A_BIG_OFS_NS, lo);
        note($sformatf("big offset %0d s %0d ns", signed'(hi), signed'(lo)));
        step_tod(-(longint'(signed'(hi)) * 64'd1_000_000_000 + longint'(signed'(lo))) * 65536);
      end else begin
        continue;
      end
      steps++;
      rd(A_XCNT + 12'd28, base);
      settle_fs = $time + 64'd20_000_000_000;
    end
    check(steps > 0 && steps <= 3, $sformatf("TOD acquired with %0d steps", steps));
  endtask

  // Step the TOD to the master's time as a time source outside PTP would give it
  task automatic preset_time();
    bit [31:0] hi, lo, ns, frac;
    longint snap_fs, amount;
    serve_for(64'd10_000_000_000);
    wr(A_SNAP, 1);
    snap_fs = $time + cfg.master_t0_fs;
    rd(A_SNAP_SEC_HI, hi);
    rd(A_SNAP_SEC_LO, lo);
    rd(A_SNAP_NS, ns);
    rd(A_SNAP_FRAC, frac);
    amount = (snap_fs / FS_PER_NS) * 65536 - (longint'({hi[15:0], lo}) * 64'd1_000_000_000 +
                                             longint'(ns[29:0])) * 65536 - longint'(frac[31:16]);
    step_tod(amount);
    serve_for(64'd20_000_000_000);
  endtask

  // Start the time loop, the alignment and the periodic output
  task automatic start_time_loop();
    longint m_fs, sec, ns, sub, start_ns;
    m_fs = $time + cfg.master_t0_fs + 64'd300_000_000_000;
    fs_split(m_fs, sec, ns, sub);
    start_ns = (ns / PER_PERIOD_NS + 1) * PER_PERIOD_NS;
    if (start_ns >= 64'd1_000_000_000) begin
      start_ns -= 64'd1_000_000_000;
      sec++;
    end
    per_start_fs = sec * FS_PER_SEC + start_ns * FS_PER_NS;
    wr(A_PER_START_SEC_HI, 32'(sec >>> 32) & 32'hFFFF);
    wr(A_PER_START_SEC_LO, 32'(sec));
    wr(A_PER_START_NS, 32'(start_ns));
    wr(A_PER_CTRL, 1);
    wr(A_CTRL, 32'h7);
    commit(0);
    time_on_fs = $time;
    note($sformatf("time loop and alignment on, periodic output from %0d s %0d ns", sec, start_ns));
  endtask

  // Read the counters of port 0 and of the exchange
  task automatic final_counts();
    bit [31:0] c[13];
    bit [31:0] x[8];
    bit [31:0] lvl;
    string s;

    for (int k = 0; k < 13; k++) rd(A_CNT0 + 12'(4 * k), c[k]);
    for (int k = 0; k < 8; k++) rd(A_XCNT + 12'(4 * k), x[k]);
    s = "counters port 0:";
    foreach (c[k]) s = {s, $sformatf(" %0d", c[k])};
    note(s);
    s = "exchange counters:";
    foreach (x[k]) s = {s, $sformatf(" %0d", x[k])};
    note(s);

    rd(A_RXLVL0, lvl);
    check(c[0] == c[2] + lvl + c[1], $sformatf(
          "RX seen %0d = read %0d + waiting %0d + dropped %0d", c[0], c[2], lvl, c[1]));
    check(c[0] == truth.sync_sent && c[1] == 0, $sformatf(
          "RX_SEEN %0d equals Syncs sent %0d, RX_DROP %0d", c[0], truth.sync_sent, c[1]));
    check(c[2] == rx_read, $sformatf("RX_READ %0d equals records read %0d", c[2], rx_read));
    check(c[3] == 0 && c[4] == 0 && c[5] == 0 && c[6] == 0 && c[8] == 0, $sformatf(
          "RX error counters zero (fcs %0d abort %0d runt %0d malformed %0d orphan %0d)",
          c[3],
          c[4],
          c[5],
          c[6],
          c[8]
          ));
    check(c[7] == truth.resp_sent + (cfg.two_step ? truth.sync_sent : 0), $sformatf(
          "RX_GENERAL %0d equals general messages sent %0d",
          c[7],
          truth.resp_sent + (cfg.two_step ? truth.sync_sent : 0)
          ));
    rd(A_TXLVL0, lvl);
    check(c[9] == c[11] + lvl + c[10], $sformatf(
          "TX seen %0d = read %0d + waiting %0d + dropped %0d", c[9], c[11], lvl, c[10]));
    check(c[9] == dreq_sent && c[10] == 0 && c[12] == 0, $sformatf(
          "TX_SEEN %0d equals Delay_Req sent %0d, TX_DROP %0d, TX_BAD %0d",
          c[9],
          dreq_sent,
          c[10],
          c[12]
          ));
    check(c[11] == tx_read, $sformatf("TX_READ %0d equals records read %0d", c[11], tx_read));
    check(x[7] > 0, $sformatf("exchange passed %0d offsets to the servo", x[7]));
  endtask

  // Stop a run that hangs
  initial begin
    longint limit;
    cfg = get_config();
    limit = longint'(real'(cfg.run_us + 1000) * 390.625 * 1.05);
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > limit) begin
        $display("%s: %0d passed, %0d failed", cfg.test, n_pass, n_fail + 1);
        $fatal(1, "watchdog: %0d core cycles without completion", cycles);
      end
    end
  end

  // Send Delay_Req and other frames on s_tx of port 0
  initial begin
    xword_t q[$];
    xword_t w;
    longint next_cycle;
    bit [15:0] seq;
    ptp_msg_t m;
    bytes_t payload;

    s_tx0_data = XIDLE.data;
    s_tx0_ctrl = XIDLE.ctrl;
    next_cycle = 0;
    seq = 0;
    dreq_sent = 0;
    tx_filler_sent = 0;
    forever begin
      @(posedge clk);
      if (q.size() == 0 && traffic_on && cycles >= next_cycle) begin
        next_cycle = cycles + cfg.dreq_cycles + rng.below(256);
        m = '{default: 0};
        m.msg_type = MSG_DELAY_REQ;
        m.domain = cfg.domain;
        m.src_id = {cfg.own_id, 16'd1};
        m.seq_id = seq++;
        xgmii_encode(eth_frame(PTP_MCAST, {8'h02, cfg.own_id[39:0]}, 16'h88F7, ptp_bytes(m)),
                     rng.below(2) * 4, 2, q);
        dreq_sent++;
        if (rng.below(2) == 0) begin
          payload.delete();
          repeat (46 + rng.below(300)) payload.push_back(8'(rng.below(256)));
          xgmii_encode(eth_frame(48'h02_12_34_56_78_9A, {8'h02, cfg.own_id[39:0]}, 16'h88B5, payload
                       ), rng.below(2) * 4, 1 + rng.below(3), q);
          tx_filler_sent++;
        end
      end
      w = q.size() > 0 ? q.pop_front() : XIDLE;
      s_tx0_data <= w.data;
      s_tx0_ctrl <= w.ctrl;
    end
  end

  // Check the pass-through latency of both MII paths
  initial begin
    xword_t hist[$];
    forever begin
      @(negedge clk);
      hist.push_back({s_tx_data[63:0], s_tx_ctrl[7:0]});
      if (hist.size() > 14) void'(hist.pop_front());
      if (!rst && cycles > 200 && hist.size() == 14) begin
        tx_words_checked++;
        if ({m_tx_data[63:0], m_tx_ctrl[7:0]} != hist[0]) begin
          if (tx_word_errors < 5)
            note($sformatf(
                 "m_tx word %016x/%02x, expected s_tx of 13 cycles before %016x/%02x",
                 m_tx_data[63:0],
                 m_tx_ctrl[7:0],
                 hist[0].data,
                 hist[0].ctrl
                 ));
          tx_word_errors++;
        end
      end
    end
  end

  initial begin
    xword_t hist[$];
    forever begin
      @(negedge rx_clk0);
      hist.push_back({s_rx_data[63:0], s_rx_ctrl[7:0]});
      if (hist.size() > 3) void'(hist.pop_front());
      if (!rx_rst[0] && cycles > 200 && hist.size() == 3) begin
        rx_words_checked++;
        if ({m_rx_data[63:0], m_rx_ctrl[7:0]} != hist[0]) begin
          if (rx_word_errors < 5)
            note($sformatf(
                 "m_rx word %016x/%02x, expected s_rx of 2 cycles before %016x/%02x",
                 m_rx_data[63:0],
                 m_rx_ctrl[7:0],
                 hist[0].data,
                 hist[0].ctrl
                 ));
          rx_word_errors++;
        end
      end
    end
  end

  // Record the TOD error, to separate timestamping from the time loop
  longint tod_hist_fs[$];
  real tod_hist_err[$];
  initial begin
    longint tod_fs;
    forever begin
      repeat (64) @(negedge clk);
      tod_fs = longint'(m_tod_sec) * FS_PER_SEC + longint'(m_tod_ns) * FS_PER_NS;
      tod_hist_fs.push_back(longint'(clk_rise_fs));
      tod_hist_err.push_back(
          (real'(tod_fs - longint'(clk_rise_fs) - cfg.master_t0_fs) +
                              real'(m_tod_frac) * 1.0e6 / 4294967296.0) / 1000.0);
      if (tod_hist_fs.size() > 2000) begin
        void'(tod_hist_fs.pop_front());
        void'(tod_hist_err.pop_front());
      end
    end
  end

  // Look up the TOD error in ps at a real time
  function automatic real tod_error_at(longint t_fs);
    for (int i = tod_hist_fs.size() - 1; i >= 0; i--)
    if (tod_hist_fs[i] <= t_fs) return tod_hist_err[i];
    return 0.0;
  endfunction

  // Trace the records reaching the exchange on request
  initial begin
    int budget;
    budget = 0;
    void'($value$plusargs("TRACE_EXCH=%d", budget));
    while (budget > 0) begin
      @(posedge clk);
      if (dut.tx_rec_valid[0]) begin
        note($sformatf(
             "exchange TX record type %0d domain %0d seq %0d gen %0d cfg_gen %0d active %0d",
             dut.tx_rec[3:0],
             dut.tx_rec[11:4],
             dut.tx_rec[27:12],
             dut.tx_rec[129:122],
             dut.tx_rec[137:130],
             dut.cfg_gen
             ));
        budget--;
      end
      if (dut.rx_rec_valid[0]) begin
        note($sformatf(
             "exchange RX record type %0d domain %0d seq %0d req %020x gen %0d cfg_gen %0d active %0d",
             dut.rx_rec[3:0],
             dut.rx_rec[11:4],
             dut.rx_rec[187:172],
             dut.rx_rec[347:268],
             dut.rx_rec[451:444],
             dut.rx_rec[459:452],
             dut.cfg_gen
             ));
        budget--;
      end
    end
  end

  // Trace the port status of port 0 on request
  initial begin
    bit [2:0] last;
    int budget;
    budget = 0;
    last   = 0;
    void'($value$plusargs("TRACE_PORT=%d", budget));
    while (budget > 0) begin
      @(posedge clk);
      if ({dut.stopped[0], dut.in_range[0], dut.ph_ok[0]} != last || dut.fdet_valid[0]) begin
        last = {dut.stopped[0], dut.in_range[0], dut.ph_ok[0]};
        note($sformatf(
             "port 0 stopped %0d in_range %0d ph_ok %0d fdet_valid %0d fdet %.3f ppm",
             last[2],
             last[1],
             last[0],
             dut.fdet_valid[0],
             real'(signed'(dut.fdet[31:0])) * 2.0 ** (-40) * 1.0e6
             ));
        budget--;
      end
    end
  end

  // Measure the periodic output and PPS against the master's due times
  initial begin
    longint m_fs, k, err_fs;
    forever begin
      @(posedge per_out);
      if (aligned_fs > 0 && per_start_fs > 0) begin
        m_fs = $time + cfg.master_t0_fs;
        k = (m_fs - per_start_fs + PER_PERIOD_NS * FS_PER_NS / 2) / (PER_PERIOD_NS * FS_PER_NS);
        err_fs = m_fs - per_start_fs - k * PER_PERIOD_NS * FS_PER_NS;
        per_stats.add(real'(err_fs) / 1000.0);
      end
    end
  end

  initial begin
    longint m_fs, err_fs;
    forever begin
      @(posedge pps);
      m_fs   = $time + cfg.master_t0_fs;
      err_fs = m_fs - (m_fs + FS_PER_SEC / 2) / FS_PER_SEC * FS_PER_SEC;
      note($sformatf(
           "PPS at master time %0d.%015d s, error %.2f ps",
           m_fs / FS_PER_SEC,
           m_fs % FS_PER_SEC,
           real'(err_fs) / 1000.0
           ));
      if (aligned_fs > 0) pps_stats.add(real'(err_fs) / 1000.0);
    end
  end

  // Run each test group in a process of its own after the identification.
  // Every task is inlined into its caller when verilated, so one process holding all
  // the groups becomes a single C++ function too large to compile quickly.
  bit identified = 0;

  function automatic bit group_test();
    return burst_test() || reset_test_selected(cfg.test) || cfg.test == "irq_sources" ||
      fault_test_selected(cfg.test) || reconfig_test_selected(cfg.test) ||
      loss_test_selected(cfg.test);
  endfunction

  // Line-rate and merge tests
  initial begin
    wait (identified);
    if (burst_test()) run_burst_test();
  end

  // Reset and step tests
  initial begin
    wait (identified);
    if (reset_test_selected(cfg.test)) reset_test_run();
  end

  // Interrupt test
  initial begin
    wait (identified);
    if (cfg.test == "irq_sources") irq_test_run();
  end

  // Exchange fault and Delay_Req rate tests
  initial begin
    wait (identified);
    if (fault_test_selected(cfg.test)) fault_test_run();
  end

  // Reconfiguration tests
  initial begin
    wait (identified);
    if (reconfig_test_selected(cfg.test)) reconfig_group_run();
  end

  // Reference loss, slow Sync and alignment step tests
  initial begin
    wait (identified);
    if (loss_test_selected(cfg.test)) loss_test_run();
  end

  // Run the firmware and the lock test sequence
  initial begin
    bit [31:0] data;
    int n;
    longint end_fs, boundary_fs, run_end_fs, edge_fs0, edge_n0;
    real freq_err;

    cfg = get_config();
    truth = get_truth();
    rng = new(longint'(cfg.seed) * 64'd29 + 64'd11);
    per_stats = new("periodic output");
    pps_stats = new("PPS");
    rx_stats = new("RX timestamps");
    tx_stats = new("TX timestamps");
    rx_own_stats = new("RX timestamps against the slave's own TOD");
    tx_own_stats = new("TX timestamps against the slave's own TOD");
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    traffic_on = 0;
    rst = 1;
    hrst = 1;
    rx_rst = '1;
    servo_on_fs = 0;
    locked_fs = 0;
    aligned_fs = 0;
    time_on_fs = 0;
    per_start_fs = 0;
    note($sformatf(
         "%s: %0d ports, N=%0d, %0d-entry FIFOs, %s master, oscillator %0d ppm",
         cfg.test,
         P,
         DDMTD_LOG2N,
         TS_FIFO_DEPTH,
         cfg.two_step ? "two-step" : "one-step",
         cfg.offset_ppm
         ));

    // Start the assertions only after a few edges have put the reset into every flop,
    // because a $past() at the first edge sees the random power-up state
    $assertoff;
    repeat (8) @(posedge clk);
    $asserton;
    #(64'd200_000_000);
    @(posedge hclk) hrst <= 0;
    @(posedge rx_clk0) rx_rst <= '0;
    @(posedge clk) rst <= 0;
    idle(32);

    // Identify the block
    rd(A_ID, data);
    check(data == 32'h4D54_5031, $sformatf("ID reads 0x%08x", data));
    rd(A_PARAMS, data);
    check(data[3:0] == 4'(P) && data[12:8] == 5'(DDMTD_LOG2N) && data[22:16] == 7'(TS_FIFO_DEPTH),
          $sformatf("PARAMS reads 0x%08x", data));

    // Hand a test group over to its own process
    identified = 1;
    if (group_test()) wait (0);

    // Start the frequency loop
    commit_serves = 1;
    configure(DDMTD_LOG2N);
    commit(0);
    servo_on_fs = $time;
    traffic_on  = 1;
    note("servo on, traffic on");

    // Acquire the time
    if (cfg.preset) begin
      preset_time();
    end else begin
      acquire_time();
    end
    start_time_loop();

    // Track until the measurement window is over
    run_end_fs = longint'(cfg.run_us) * 64'd1_000_000_000;
    boundary_fs = (cfg.master_t0_fs / FS_PER_SEC + 1) * FS_PER_SEC - cfg.master_t0_fs;
    end_fs = run_end_fs;
    edge_fs0 = 0;
    edge_n0 = 0;
    while ($time < end_fs) begin
      serve_for(64'd5_000_000_000);
      if (aligned_fs > 0 && edge_fs0 == 0) begin
        edge_fs0 = u_osc.clk_rise_fs;
        edge_n0  = u_osc.clk_rise_count;
        end_fs   = aligned_fs + longint'(cfg.meas_us) * 64'd1_000_000_000;
        if (boundary_fs > end_fs && boundary_fs + 64'd50_000_000_000 <= run_end_fs)
          end_fs = boundary_fs + 64'd50_000_000_000;
        if (end_fs > run_end_fs) end_fs = run_end_fs;
        note($sformatf("measuring stop_fs %.1f us", real'(end_fs) * 1.0e-9));
      end
    end

    // Stop traffic and drain
    traffic_on = 0;
    note("traffic off, draining");
    serve_for(64'd30_000_000_000);

    // Judge lock and alignment
    check(locked_fs > 0, locked_fs > 0 ? $sformatf(
          "locked %.1f us after servo enable", real'(locked_fs - servo_on_fs) * 1.0e-9
          ) : "locked before the end of the run");
    check(aligned_fs > 0, aligned_fs > 0 ? $sformatf(
          "aligned %.1f us after servo enable", real'(aligned_fs - servo_on_fs) * 1.0e-9
          ) : "aligned before the end of the run");
    check(lock_losses == 0 && align_losses == 0, $sformatf(
          "no loss of lock (%0d) or alignment (%0d) after acquisition", lock_losses, align_losses));
    if (edge_fs0 > 0) begin
      freq_err = (real'(u_osc.clk_rise_fs - edge_fs0) /
                  (real'(u_osc.clk_rise_count - edge_n0) * real'(T_FS)) - 1.0) * -1.0e9;
      note($sformatf("mean core frequency error over the window %.3f ppb (plant truth)", freq_err));
    end

    // Judge the periodic output and PPS
    note(per_stats.show());
    check(per_stats.n >= 10 && per_stats.mean() <= 100.0 && per_stats.mean() >= -100.0, $sformatf(
          "periodic output mean %.2f ps within 100 ps over %0d edges", per_stats.mean(), per_stats.n
          ));
    check(per_stats.n >= 10 && per_stats.peak() <= 400.0 && per_stats.peak() >= -400.0, $sformatf(
          "periodic output peak %.2f ps within 400 ps", per_stats.peak()));
    note(pps_stats.show());
    if (aligned_fs > 0 && boundary_fs > aligned_fs && boundary_fs < end_fs)
      check(pps_stats.n == 1 && pps_stats.peak() <= 400.0 && pps_stats.peak() >= -400.0, $sformatf(
            "one PPS at the second boundary, error %.2f ps", pps_stats.peak()));
    else note("no second boundary between alignment and the end of the run, PPS not measured");

    // Judge the timestamps
    note(rx_stats.show());
    note(tx_stats.show());
    note(rx_own_stats.show());
    note(tx_own_stats.show());
    check(rx_stats.n >= 50 && rx_stats.over_50 <= rx_stats.n / 1000 && rx_stats.over_200 == 0,
          $sformatf(
          "RX timestamps: %0d of %0d beyond 50 ps, %0d beyond 200 ps",
          rx_stats.over_50,
          rx_stats.n,
          rx_stats.over_200
          ));
    check(tx_stats.n >= 50 && tx_stats.over_50 <= tx_stats.n / 1000 && tx_stats.over_200 == 0,
          $sformatf(
          "TX timestamps: %0d of %0d beyond 50 ps, %0d beyond 200 ps",
          tx_stats.over_50,
          tx_stats.n,
          tx_stats.over_200
          ));
    check(rx_coarse_aligned == 0, $sformatf(
          "%0d coarse RX records after alignment", rx_coarse_aligned));

    // Check record conservation
    n = 0;
    for (int s = 0; s < truth.sync_sent; s++) if (!rx_seen_seq.exists(s)) n++;
    check(n == 0 && rx_dup == 0 && rx_unknown == 0 && rx_read == truth.sync_sent, $sformatf(
          "RX records: %0d Syncs, %0d records, %0d missing, %0d duplicated, %0d unknown",
          truth.sync_sent,
          rx_read,
          n,
          rx_dup,
          rx_unknown
          ));
    n = 0;
    for (int s = 0; s < dreq_sent; s++) if (!tx_seen_seq.exists(s)) n++;
    check(
        n == 0 && tx_dup == 0 && tx_unknown == 0 && tx_read == dreq_sent &&
          truth.dreq_seen == dreq_sent,
        $sformatf(
        "TX records: %0d Delay_Req (%0d at the MDI), %0d records, %0d missing, %0d duplicated, %0d unknown",
        dreq_sent,
        truth.dreq_seen,
        tx_read,
        n,
        tx_dup,
        tx_unknown
        ));
    check(rec_bad_fields == 0, $sformatf(
          "%0d records with wrong type, domain or present bit", rec_bad_fields));
    check(truth.tx_frames_seen == dreq_sent + tx_filler_sent && truth.tx_bad_frames == 0, $sformatf(
          "%0d frames at the TX MDI for %0d sent, %0d PTP frames unparsable",
          truth.tx_frames_seen,
          dreq_sent + tx_filler_sent,
          truth.tx_bad_frames
          ));
    check(tx_word_errors == 0 && tx_words_checked > 0, $sformatf(
          "TX pass-through: %0d of %0d words differ", tx_word_errors, tx_words_checked));
    check(rx_word_errors == 0 && rx_words_checked > 0, $sformatf(
          "RX pass-through: %0d of %0d words differ", rx_word_errors, rx_words_checked));
    final_counts();

    note($sformatf("simulated %.1f us, %0d core cycles", now_us(), cycles));
    $display("%s: %0d passed, %0d failed", cfg.test, n_pass, n_fail);
    if (n_fail > 0) $fatal(1, "%s failed", cfg.test);
    $finish;
  end

  `include "tb_burst_tests.svh"
  `include "tb_reset_tests.svh"
  `include "tb_irq_tests.svh"
  `include "tb_fault_tests.svh"
  `include "tb_reconfig_tests.svh"
  `include "tb_loss_tests.svh"

endmodule
