// Netlist reset from X

`timescale 1fs / 1fs

module tb_gate #(
    parameter integer NUM_PORTS   = 1,
    parameter integer DDMTD_LOG2N = 10
);
  localparam integer P = NUM_PORTS;
  localparam real CLK_FS = 2_560_000.0;
  localparam real HCLK_FS = CLK_FS / (1.0 - 1.0 / (2.0 ** DDMTD_LOG2N));
  localparam real RX_FS = CLK_FS * (1.0 - 20.0e-6);
  localparam integer RESET_CYCLES = 3;
  localparam [31:0] ID_VALUE = 32'h4D54_5031;

  reg clk = 0;
  reg hclk = 0;
  reg [P-1:0] rx_clk = 0;
  reg rst = 1;
  reg hrst = 1;
  reg [P-1:0] rx_rst = {P{1'b1}};

  reg psel = 0;
  reg penable = 0;
  reg pwrite = 0;
  reg [11:0] paddr = 0;
  reg [31:0] pwdata = 0;

  wire [64*P-1:0] m_rx_data;
  wire [8*P-1:0] m_rx_ctrl;
  wire [64*P-1:0] m_tx_data;
  wire [8*P-1:0] m_tx_ctrl;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire m_ffw_valid;
  wire [39:0] m_ffw_data;
  wire pps;
  wire per_out;
  wire irq;
  wire [47:0] m_tod_sec;
  wire [29:0] m_tod_ns;
  wire [31:0] m_tod_frac;

  integer n_pass = 0;
  integer n_fail = 0;
  integer x_reports = 0;
  integer run_cycles = 4096;
  integer cycles = 0;

  // Clocks
  always #(CLK_FS / 2.0) clk = ~clk;
  always #(HCLK_FS / 2.0) hclk = ~hclk;

  genvar p;
  generate
    for (p = 0; p < P; p = p + 1) begin : g_rx_clk
      initial begin
        #(p * 400_000);
        forever #(RX_FS / 2.0) rx_clk[p] = ~rx_clk[p];
      end
    end
  endgenerate

  // Idle on every MII input, link up, FFW always taken
  mto_top dut (
      .clk          (clk),
      .rst          (rst),
      .hclk         (hclk),
      .hrst         (hrst),
      .rx_clk       (rx_clk),
      .rx_rst       (rx_rst),
      .s_rx_data    ({(8 * P) {8'h07}}),
      .s_rx_ctrl    ({(8 * P) {1'b1}}),
      .m_rx_data    (m_rx_data),
      .m_rx_ctrl    (m_rx_ctrl),
      .s_tx_data    ({(8 * P) {8'h07}}),
      .s_tx_ctrl    ({(8 * P) {1'b1}}),
      .m_tx_data    (m_tx_data),
      .m_tx_ctrl    (m_tx_ctrl),
      .link_up      ({P{1'b1}}),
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
      .m_ffw_ready  (1'b1),
      .m_ffw_data   (m_ffw_data),
      .pps          (pps),
      .per_out      (per_out),
      .irq          (irq),
      .m_tod_sec    (m_tod_sec),
      .m_tod_ns     (m_tod_ns),
      .m_tod_frac   (m_tod_frac)
  );

  task check(input ok, input [8*96-1:0] what);
    begin
      if (ok) n_pass = n_pass + 1;
      else n_fail = n_fail + 1;
      $display("[%0t fs] %s %0s", $time, ok ? "PASS" : "FAIL", what);
    end
  endtask

  task report_x(input [8*32-1:0] name, input [63:0] value);
    begin
      n_fail = n_fail + 1;
      if (x_reports < 20) $display("[%0t fs] FAIL %0s is %b", $time, name, value);
      x_reports = x_reports + 1;
    end
  endtask

  // Watch the outputs that the specification defines during rst
  // They are checked from the first clk edge of the reset, the other clk
  // outputs from the first edge after the release.
  reg rst_seen = 0;
  reg released = 0;
  integer clk_checks = 0;

  always @(posedge clk) begin
    if (rst) rst_seen <= 1;
    if (!rst) released <= 1;
  end

  always @(negedge clk) begin
    if (rst_seen) begin
      clk_checks = clk_checks + 1;
      if (^m_tx_ctrl === 1'bx) report_x("m_tx_ctrl", m_tx_ctrl);
      if (^pready === 1'bx) report_x("s_apb_pready", pready);
      if (^m_ffw_valid === 1'bx) report_x("m_ffw_valid", m_ffw_valid);
    end
    if (released) begin
      if (^pslverr === 1'bx) report_x("s_apb_pslverr", pslverr);
      if (^pps === 1'bx) report_x("pps", pps);
      if (^per_out === 1'bx) report_x("per_out", per_out);
      if (^irq === 1'bx) report_x("irq", irq);
    end
  end

  // Watch the RX MII control of each port from the first edge of its reset
  integer rx_checks = 0;

  generate
    for (p = 0; p < P; p = p + 1) begin : g_rx_check
      reg rx_rst_seen = 0;
      always @(posedge rx_clk[p]) if (rx_rst[p]) rx_rst_seen <= 1;
      always @(negedge rx_clk[p]) begin
        if (rx_rst_seen) begin
          rx_checks = rx_checks + 1;
          if (^m_rx_ctrl[8*p+:8] === 1'bx) report_x("m_rx_ctrl", m_rx_ctrl[8*p+:8]);
        end
      end
    end
  endgenerate

  // Release each reset after its minimum length
  initial begin
    repeat (RESET_CYCLES) @(posedge hclk);
    hrst <= 0;
  end

  generate
    for (p = 0; p < P; p = p + 1) begin : g_rx_reset
      initial begin
        repeat (RESET_CYCLES) @(posedge rx_clk[p]);
        rx_rst[p] <= 0;
      end
    end
  endgenerate

  // Read one word over APB4 and wait for pready
  reg [31:0] read_data;
  reg read_err;

  task apb_read(input [11:0] addr);
    begin
      @(posedge clk);
      psel <= 1;
      penable <= 0;
      pwrite <= 0;
      paddr <= addr;
      @(posedge clk);
      penable <= 1;
      @(negedge clk);
      while (pready !== 1'b1) @(negedge clk);
      read_data = prdata;
      read_err  = pslverr;
      @(posedge clk);
      psel <= 0;
      penable <= 0;
    end
  endtask

  // Run the reset, two reads and the idle block
  initial begin
    if ($value$plusargs("RUN_CYCLES=%d", run_cycles)) ;
    $display("tb_gate: %0d ports, N=%0d, every flop from X, resets held %0d cycles", P,
             DDMTD_LOG2N, RESET_CYCLES);
    #1;
    check(^{m_tx_ctrl, m_rx_ctrl, pready, m_ffw_valid, irq} === 1'bx,
          "control outputs start unknown before the first clock edge");

    repeat (RESET_CYCLES) @(posedge clk);
    rst <= 0;
    $display("[%0t fs] tb_gate: rst released", $time);
    repeat (32) @(posedge clk);

    apb_read(12'h000);
    check(read_data === ID_VALUE && read_err === 1'b0, "ID reads 0x4D545031 without PSLVERR");
    apb_read(12'h002);
    check(read_err === 1'b1, "unaligned address gives PSLVERR");

    while (cycles < run_cycles) begin
      @(posedge clk);
      cycles = cycles + 1;
      if (cycles % 1024 == 0) $display("[%0t fs] tb_gate: %0d cycles after the reads", $time, cycles);
    end

    check(x_reports == 0, "every control output known from its start point");
    check(clk_checks > run_cycles && rx_checks > run_cycles * P,
          "control outputs watched on every clk and rx_clk cycle");
    $display("tb_gate: %0d X samples, %0d clk and %0d rx_clk cycles watched", x_reports,
             clk_checks, rx_checks);
    $display("tb_gate: %0d passed, %0d failed", n_pass, n_fail);
    if (n_fail > 0) $fatal(1, "tb_gate failed");
    $finish;
  end

endmodule
