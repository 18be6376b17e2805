// Shared FIFO and synchronizer testbench

`timescale 1ps / 1ps

module tb_fifo;

  localparam int S_HALF = 1280;
  localparam int M_HALF = 1283;
  localparam int AF_W = 32;
  localparam int AF_LOG2 = 3;
  localparam int WATCHDOG_CYCLES = 400000;

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s at %0t", what, $time);
    end
  endtask

  // Clocks
  logic s_clk = 1'b0;
  logic m_clk = 1'b0;
  int   m_half = M_HALF;

  always #(S_HALF) s_clk = ~s_clk;
  always #(m_half) m_clk = ~m_clk;

  int s_cycles = 0;
  always @(posedge s_clk) begin
    s_cycles++;
    if (s_cycles > WATCHDOG_CYCLES) begin
      $display("tb_fifo: watchdog expired");
      $fatal(1, "tb_fifo: watchdog");
    end
  end

  // Asynchronous FIFO
  logic            af_s_rst = 1'b1;
  logic            af_m_rst = 1'b1;
  logic            af_s_valid = 1'b0;
  logic            af_s_ready;
  logic [AF_W-1:0] af_s_data = '0;
  logic            af_m_valid;
  logic            af_m_ready = 1'b0;
  logic [AF_W-1:0] af_m_data;
  logic            af_s_flush;
  logic            af_m_flush;

  mto_async_fifo #(
      .WIDTH     (AF_W),
      .DEPTH_LOG2(AF_LOG2)
  ) u_async_fifo (
      .s_clk  (s_clk),
      .s_rst  (af_s_rst),
      .s_valid(af_s_valid),
      .s_ready(af_s_ready),
      .s_data (af_s_data),
      .m_clk  (m_clk),
      .m_rst  (af_m_rst),
      .m_valid(af_m_valid),
      .m_ready(af_m_ready),
      .m_data (af_m_data),
      .s_flush(af_s_flush),
      .m_flush(af_m_flush)
  );

  // Word synchronizer
  logic        sw_s_rst = 1'b1;
  logic        sw_m_rst = 1'b1;
  logic        sw_s_valid = 1'b0;
  logic        sw_s_ready;
  logic [31:0] sw_s_data = '0;
  logic        sw_m_valid;
  logic [31:0] sw_m_data;

  mto_sync_word #(
      .WIDTH(32)
  ) u_sync_word (
      .s_clk  (s_clk),
      .s_rst  (sw_s_rst),
      .s_valid(sw_s_valid),
      .s_ready(sw_s_ready),
      .s_data (sw_s_data),
      .m_clk  (m_clk),
      .m_rst  (sw_m_rst),
      .m_valid(sw_m_valid),
      .m_data (sw_m_data)
  );

  // Record FIFOs, one in flops and one in macros
  logic         rf_rst = 1'b1;
  logic         rf_s_valid = 1'b0;
  logic [122:0] rf_s_data = '0;
  logic         rf_pop = 1'b0;
  logic [122:0] rf_m_data         [2];
  logic [  6:0] rf_level          [2];
  logic         rf_seen           [2];
  logic         rf_drop           [2];
  logic         rf_read           [2];

  mto_rec_fifo #(
      .WIDTH(123),
      .DEPTH(16)
  ) u_rec_fifo_flops (
      .clk     (s_clk),
      .rst     (rf_rst),
      .s_valid (rf_s_valid),
      .s_data  (rf_s_data),
      .pop     (rf_pop),
      .m_data  (rf_m_data[0]),
      .level   (rf_level[0]),
      .seen_inc(rf_seen[0]),
      .drop_inc(rf_drop[0]),
      .read_inc(rf_read[0])
  );

  mto_rec_fifo #(
      .WIDTH(123),
      .DEPTH(64)
  ) u_rec_fifo_macros (
      .clk     (s_clk),
      .rst     (rf_rst),
      .s_valid (rf_s_valid),
      .s_data  (rf_s_data),
      .pop     (rf_pop),
      .m_data  (rf_m_data[1]),
      .level   (rf_level[1]),
      .seen_inc(rf_seen[1]),
      .drop_inc(rf_drop[1]),
      .read_inc(rf_read[1])
  );

  // Async FIFO scoreboard
  int unsigned af_push_id = 0;
  int unsigned af_floor_pending = 0;
  int unsigned af_floor = 0;
  int unsigned af_floor_latch = 0;
  int unsigned af_last_pop = 0;
  bit          af_any_pop = 1'b0;
  bit          af_quiet = 1'b0;
  int unsigned af_quiet_first = 0;
  int unsigned af_quiet_expect = 0;
  int unsigned af_quiet_pops = 0;
  int          af_s_busy_pct = 70;
  int          af_m_busy_pct = 70;

  always @(posedge s_clk) begin
    if (af_s_flush) begin
      af_floor_pending <= af_push_id;
    end
    if (af_s_valid && af_s_ready) begin
      af_push_id <= af_push_id + 1;
    end
  end

  always @(posedge s_clk) begin
    if (!(af_s_valid && !af_s_ready)) begin
      af_s_valid <= ($urandom_range(99) < af_s_busy_pct);
    end
    if (!af_s_valid || af_s_ready) begin
      af_s_data <= (af_s_valid && af_s_ready) ? af_push_id + 1 : af_push_id;
    end
  end

  always @(posedge m_clk) begin
    // Entries pushed before a flush the read side has answered are stale
    if (af_m_flush && (u_async_fifo.w_req_sync || u_async_fifo.r_req_reg)) begin
      af_floor_latch <= af_floor_pending;
    end
    if ($fell(af_m_flush)) begin
      af_floor <= af_floor_latch;
    end
    af_m_ready <= ($urandom_range(99) < af_m_busy_pct);
    if (af_m_valid && af_m_ready && !af_m_rst) begin
      check(!af_any_pop || (af_m_data > af_last_pop), "async fifo order");
      check(af_m_data >= af_floor, "async fifo stale entry after reset");
      if (af_quiet) begin
        check(af_m_data == af_quiet_expect, $sformatf(
              "async fifo lossless, got %0d expected %0d", af_m_data, af_quiet_expect));
        af_quiet_expect <= af_m_data + 1;
        af_quiet_pops   <= af_quiet_pops + 1;
      end
      af_any_pop  <= 1'b1;
      af_last_pop <= af_m_data;
    end
  end

  task automatic af_pulse_reset(input bit write_side, input int cycles);
    if (write_side) begin
      @(posedge s_clk);
      af_s_rst <= 1'b1;
      repeat (cycles) @(posedge s_clk);
      af_s_rst <= 1'b0;
    end else begin
      @(posedge m_clk);
      af_m_rst <= 1'b1;
      repeat (cycles) @(posedge m_clk);
      af_m_rst <= 1'b0;
    end
  endtask

  task automatic run_async_fifo();
    int unsigned start_pop;
    $display("tb_fifo: async fifo, random resets on both sides");
    af_pulse_reset(1'b1, 4);
    fork
      af_pulse_reset(1'b0, 4);
    join
    for (int round = 0; round < 60; round++) begin
      af_s_busy_pct = $urandom_range(20, 100);
      af_m_busy_pct = $urandom_range(20, 100);
      repeat ($urandom_range(20, 200)) @(posedge s_clk);
      case ($urandom_range(
          2
      ))
        0: af_pulse_reset(1'b1, $urandom_range(3, 8));
        1: af_pulse_reset(1'b0, $urandom_range(3, 8));
        default: begin
          fork
            af_pulse_reset(1'b1, $urandom_range(3, 8));
            begin
              repeat ($urandom_range(0, 6)) @(posedge m_clk);
              af_pulse_reset(1'b0, $urandom_range(3, 8));
            end
          join
        end
      endcase
      if (round % 20 == 19)
        $display("tb_fifo: async fifo round %0d, %0d pushed", round + 1, af_push_id);
    end

    // Check that nothing is lost once resets stop
    repeat (50) @(posedge s_clk);
    wait (!af_s_flush);
    @(posedge m_clk);
    wait (!af_m_flush);
    @(posedge s_clk);
    af_s_busy_pct = 100;
    af_m_busy_pct = 50;
    start_pop = af_push_id;
    @(posedge m_clk);
    af_quiet_expect = (af_any_pop && af_last_pop >= af_floor) ? af_last_pop + 1 : af_floor;
    af_quiet = 1'b1;
    repeat (2000) @(posedge s_clk);
    af_s_busy_pct = 0;
    repeat (100) @(posedge s_clk);
    check(af_quiet_expect == af_push_id, "async fifo drains completely");
    check(af_quiet_pops > 500, "async fifo quiet phase moved data");
    $display("tb_fifo: async fifo done, %0d words in the quiet phase from id %0d", af_quiet_pops,
             start_pop);
    af_quiet = 1'b0;
  endtask

  // Word synchronizer scoreboard
  int unsigned sw_sent = 0;
  int unsigned sw_last = 0;
  bit          sw_any = 1'b0;
  int unsigned sw_got = 0;
  bit          sw_strict = 1'b0;

  always @(posedge s_clk) begin
    sw_s_valid <= ($urandom_range(99) < 50);
    if (sw_s_valid && sw_s_ready) begin
      sw_sent   <= sw_sent + 1;
      sw_s_data <= sw_sent + 2;
    end else if (!sw_s_valid) begin
      sw_s_data <= sw_sent + 1;
    end
  end

  always @(posedge m_clk) begin
    if (sw_m_valid && !sw_m_rst) begin
      check(!sw_any || (sw_m_data > sw_last), "sync word order without duplicates");
      if (sw_strict) begin
        check(sw_m_data == sw_last + 1, "sync word lossless");
      end
      sw_any  <= 1'b1;
      sw_last <= sw_m_data;
      sw_got  <= sw_got + 1;
    end
  end

  task automatic run_sync_word();
    $display("tb_fifo: word synchronizer");
    @(posedge s_clk);
    sw_s_rst <= 1'b0;
    @(posedge m_clk);
    sw_m_rst <= 1'b0;
    repeat (300) @(posedge s_clk);
    for (int round = 0; round < 20; round++) begin
      if (round % 2 == 0) begin
        @(posedge s_clk);
        sw_s_rst <= 1'b1;
        repeat ($urandom_range(3, 6)) @(posedge s_clk);
        sw_s_rst <= 1'b0;
      end else begin
        @(posedge m_clk);
        sw_m_rst <= 1'b1;
        repeat ($urandom_range(3, 6)) @(posedge m_clk);
        sw_m_rst <= 1'b0;
      end
      repeat ($urandom_range(30, 100)) @(posedge s_clk);
    end
    repeat (20) @(posedge m_clk);
    sw_strict = 1'b1;
    repeat (500) @(posedge s_clk);
    check(sw_got > 100, "sync word delivered words");
    $display("tb_fifo: word synchronizer done, %0d words delivered", sw_got);
  endtask

  // Record FIFO model
  logic        [122:0] rf_model         [2] [$];
  int unsigned         rf_seen_cnt      [2];
  int unsigned         rf_drop_cnt      [2];
  int unsigned         rf_read_cnt      [2];
  int                  rf_push_pct = 50;
  int                  rf_pop_pct = 50;
  bit                  rf_run = 1'b0;
  localparam int RF_DEPTH[2] = '{16, 64};

  always @(posedge s_clk) begin
    if (rf_run) begin
      for (int k = 0; k < 2; k++) begin
        check(rf_level[k] == rf_model[k].size(), $sformatf("rec fifo %0d level", k));
        check(rf_m_data[k] == ((rf_model[k].size() != 0) ? rf_model[k][0] : '0), $sformatf(
              "rec fifo %0d head", k));
        check(rf_seen[k] == rf_s_valid, "rec fifo seen pulse");
        check(rf_drop[k] == (rf_s_valid && (rf_model[k].size() == RF_DEPTH[k])),
              "rec fifo drop pulse");
        check(rf_read[k] == (rf_pop && (rf_model[k].size() != 0)), "rec fifo read pulse");
        if (rf_pop && rf_model[k].size() != 0) void'(rf_model[k].pop_front());
        if (rf_s_valid && (rf_level[k] != RF_DEPTH[k])) rf_model[k].push_back(rf_s_data);
        rf_seen_cnt[k] += rf_seen[k];
        rf_drop_cnt[k] += rf_drop[k];
        rf_read_cnt[k] += rf_read[k];
      end
      rf_s_valid <= ($urandom_range(99) < rf_push_pct);
      rf_s_data  <= {$urandom(), $urandom(), $urandom(), $urandom()};
      rf_pop     <= ($urandom_range(99) < rf_pop_pct);
    end
  end

  task automatic run_rec_fifo();
    $display("tb_fifo: record fifos, flops and macros");
    @(posedge s_clk);
    rf_rst <= 1'b0;
    @(posedge s_clk);
    rf_run <= 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      case (phase % 4)
        0: begin
          rf_push_pct = 50;
          rf_pop_pct  = 50;
        end
        1: begin
          rf_push_pct = 90;
          rf_pop_pct  = 10;
        end
        2: begin
          rf_push_pct = 100;
          rf_pop_pct  = 100;
        end
        default: begin
          rf_push_pct = 5;
          rf_pop_pct  = 95;
        end
      endcase
      repeat (1500) @(posedge s_clk);
      $display("tb_fifo: record fifo phase %0d, levels %0d and %0d, drops %0d and %0d", phase,
               rf_level[0], rf_level[1], rf_drop_cnt[0], rf_drop_cnt[1]);
    end
    rf_run <= 1'b0;
    @(posedge s_clk);
    for (int k = 0; k < 2; k++) begin
      check(rf_seen_cnt[k] == rf_read_cnt[k] + rf_drop_cnt[k] + rf_model[k].size(),
            "rec fifo conservation");
      check(rf_drop_cnt[k] > 0, "rec fifo reached full");
    end
  endtask

  initial begin
    $display("tb_fifo: start");
    repeat (5) @(posedge s_clk);
    fork
      run_async_fifo();
      run_sync_word();
      run_rec_fifo();
    join

    // Repeat the async FIFO with a slower read clock
    m_half = 1700;
    af_any_pop = 1'b0;
    run_async_fifo();

    $display("tb_fifo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fifo: failures");
    $finish;
  end

endmodule
