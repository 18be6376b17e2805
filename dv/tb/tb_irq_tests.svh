// Interrupt test

  localparam bit [11:0] A_IRQ_STATUS = 12'h028;
  localparam bit [11:0] A_IRQ_ENABLE = 12'h02C;
  localparam bit [11:0] A_IRQ_RAW = 12'h030;
  localparam bit [11:0] A_IRQ_FIFO_ENABLE = 12'h038;
  localparam bit [11:0] A_RX_DROP0 = 12'h804;
  localparam bit [11:0] A_TX_DROP0 = 12'h828;
  localparam longint EPOCH_CYCLES = 64'd1 << DDMTD_LOG2N;

  // IRQ_STATUS bits
  localparam int IRQ_LOCK = 0;
  localparam int IRQ_UNLOCK = 1;
  localparam int IRQ_ALIGN = 2;
  localparam int IRQ_UNALIGN = 3;
  localparam int IRQ_HOLDOVER = 4;
  localparam int IRQ_HOLDOVER_EXIT = 5;
  localparam int IRQ_COMMIT_APPLIED = 7;
  localparam int IRQ_COMMIT_REFUSED = 8;
  localparam int IRQ_REF_RANGE = 15;

  localparam string OPTIONAL_NAMES[6] = '{
      "stale_fup",
      "stale_dresp",
      "gap",
      "dly_outlier",
      "ofs_outlier",
      "ffw_wait"
  };

  // IRQ_FIFO_STATUS bits of port 0
  localparam int IRQ_RX_NONEMPTY = 0;
  localparam int IRQ_RX_OVERFLOW = 8;
  localparam int IRQ_TX_NONEMPTY = 16;
  localparam int IRQ_TX_OVERFLOW = 24;

  longint irq_reset_cycle = 0;

  // Note the core cycle of the last reset release
  initial begin
    forever begin
      @(negedge rst);
      irq_reset_cycle = cycles;
    end
  end

  // Core cycles since the reset release, cycle 0 being the first one with rst low
  function automatic longint irq_cycle_now();
    return cycles - irq_reset_cycle;
  endfunction

  // Sample irq once the last write has had time to reach the pin
  task automatic irq_expect(bit want, string what);
    idle(2);
    @(negedge clk);
    check(irq == want, $sformatf("irq %0d %s", irq, what));
  endtask

  // Pop every record of both FIFOs of port 0 without scoring it
  task automatic irq_drain();
    bit [31:0] lvl, word;
    for (int dir = 0; dir < 2; dir++) begin
      rd(dir ? A_TXLVL0 : A_RXLVL0, lvl);
      repeat (int'(lvl[6:0]))
      for (int k = 0; k < 4; k++) rd((dir ? A_TXREC0 : A_RXREC0) + 12'(4 * k), word);
    end
  endtask

  // Take a set bit through the mask, the enable and the clear
  task automatic irq_exercise(bit fifo, int index, string name, bit level_holds, bit drain_first);
    bit [11:0] a_status, a_enable;
    bit [31:0] status;

    a_status = fifo ? A_IRQ_FIFO_STATUS : A_IRQ_STATUS;
    a_enable = fifo ? A_IRQ_FIFO_ENABLE : A_IRQ_ENABLE;
    rd(a_status, status);
    check(status[index], $sformatf("%s set (status 0x%08x)", name, status));
    irq_expect(0, {"with ", name, " masked"});

    wr(a_enable, 32'd1 << index);
    irq_expect(1, {"with ", name, " enabled"});

    // Write 0, then 1
    wr(a_status, 0);
    rd(a_status, status);
    check(status[index], $sformatf("%s kept by a write of 0 (status 0x%08x)", name, status));
    if (drain_first) irq_drain();
    wr(a_status, 32'd1 << index);
    rd(a_status, status);
    if (level_holds)
      check(
          status[index], $sformatf(
          "%s set again after a write of 1 while its condition holds (status 0x%08x)", name, status
          ));
    else
      check(!status[index], $sformatf("%s cleared by a write of 1 (status 0x%08x)", name, status));
    irq_expect(level_holds, {"after the clear of ", name});

    wr(a_enable, 0);
    irq_expect(0, {"with ", name, " disabled again"});
  endtask

  // Empty both FIFOs and clear their status, again if a record slips in between
  task automatic irq_fifo_clear(string what);
    bit [31:0] status, rx_level, tx_level;
    int tries;
    tries = 0;
    do begin
      irq_drain();
      wr(A_IRQ_FIFO_STATUS, 32'hFFFF_FFFF);
      rd(A_IRQ_FIFO_STATUS, status);
      rd(A_RXLVL0, rx_level);
      rd(A_TXLVL0, tx_level);
      tries++;
    end while ((status != 0 || rx_level != 0 || tx_level != 0) && tries < 4);
    check(status == 0, $sformatf(
          "IRQ_FIFO_STATUS cleared with both FIFOs empty %s (0x%08x after %0d tries)",
          what,
          status,
          tries
          ));
  endtask

  // Poll the FIFO levels without draining until one reaches a level
  task automatic irq_wait_level(bit [11:0] addr, int level, longint limit_fs,
                                output bit [31:0] got);
    longint stop_fs;
    stop_fs = $time + limit_fs;
    do begin
      idle(200);
      rd(addr, got);
    end while (int'(got) < level && $time < stop_fs);
  endtask

  // Wait for the pin while the firmware serves the FIFOs and polls the servo
  task automatic irq_wait_pin(longint limit_fs, output bit seen);
    longint stop_fs;
    stop_fs = $time + limit_fs;
    seen = 0;
    while (!seen && $time < stop_fs) begin
      service();
      idle(200);
      seen = irq;
    end
  endtask

  // Wait at the negedges for irq, counting core cycles
  task automatic irq_wait_rise(longint limit_cycles, output longint rise_cycle);
    rise_cycle = -1;
    for (longint n = 0; n < limit_cycles; n++) begin
      @(negedge clk);
      if (irq) begin
        rise_cycle = irq_cycle_now();
        break;
      end
    end
  endtask

  // Move to the middle of an epoch, so a synchronized change is judged at the next boundary
  task automatic irq_mid_epoch();
    do begin
      @(negedge clk);
    end while (irq_cycle_now() % EPOCH_CYCLES != EPOCH_CYCLES / 2);
  endtask

  // Check the cycle in which irq rose against the epoch after a link change
  function automatic void irq_judge_rise(string name, longint change_cycle, longint rise_cycle);
    longint expected;
    expected = (change_cycle / EPOCH_CYCLES + 1) * EPOCH_CYCLES + 66;

    // Allow one cycle either way, because the epoch grid is counted from the reset release
    // as the testbench sees it.
    check(rise_cycle >= expected - 1 && rise_cycle <= expected + 1, $sformatf(
          "irq rose for %s in cycle %0d, expected %0d (link change in cycle %0d)",
          name,
          rise_cycle,
          expected,
          change_cycle
          ));
  endfunction

  task automatic irq_test_run();
    bit [31:0] status, fifo, enable, fifo_enable, raw, port;
    bit [31:0] commit_status, servo, rx_level, tx_level;
    bit [31:0] rx_drop, tx_drop, count;
    longint deadline, drop_cycle, rise_cycle, restore_cycle;
    bit seen;

    // Check the state after reset
    note("irq_sources: state after reset");
    rd(A_IRQ_ENABLE, enable);
    rd(A_IRQ_FIFO_ENABLE, fifo_enable);
    check(enable == 0 && fifo_enable == 0, $sformatf(
          "IRQ_ENABLE 0x%08x and IRQ_FIFO_ENABLE 0x%08x clear after reset", enable, fifo_enable));
    rd(A_PORT_STS0, port);
    check(!port[2], $sformatf("PORT_STS 0x%08x has in_range low before the first window", port));
    rd(A_IRQ_STATUS, status);
    rd(A_IRQ_FIFO_STATUS, fifo);
    check(status == 32'd1 << IRQ_REF_RANGE && fifo == 0, $sformatf(
          "only ref_range set after reset (IRQ_STATUS 0x%08x, IRQ_FIFO_STATUS 0x%08x)", status, fifo
          ));
    rd(A_IRQ_RAW, raw);
    check(raw[IRQ_REF_RANGE], $sformatf("IRQ_RAW 0x%08x shows ref_range", raw));
    irq_expect(0, "with every source masked after reset");

    // Reference out of range
    irq_exercise(0, IRQ_REF_RANGE, "ref_range", 1, 0);

    // Refused commit
    note("irq_sources: commit refused and applied");
    wr(A_LOCK_CNT, 0);
    wr(A_COMMIT, 1);
    rd(A_COMMIT_STS, commit_status);
    check(commit_status[1:0] == 2'b10 && commit_status[15:8] == 8'(A_LOCK_CNT >> 2), $sformatf(
          "commit with LOCK_CNT 0 refused (COMMIT_STS 0x%08x)", commit_status));
    irq_exercise(0, IRQ_COMMIT_REFUSED, "commit_refused", 0, 0);

    // Applied commit, which starts the frequency loop
    configure(DDMTD_LOG2N);
    commit(0);
    servo_on_fs = $time;
    traffic_on  = 1;
    note("servo on, traffic on");
    irq_exercise(0, IRQ_COMMIT_APPLIED, "commit_applied", 0, 0);

    // Lock and align
    if (cfg.preset) preset_time();
    else acquire_time();
    start_time_loop();
    deadline = $time + 1500 * US_FS;
    while (aligned_fs == 0 && $time < deadline) serve_for(5 * US_FS);
    check(locked_fs > 0 && aligned_fs > 0, "locked and aligned within 1.5 ms of the servo enable");
    note("irq_sources: lock and align");
    irq_exercise(0, IRQ_LOCK, "lock", 0, 0);
    irq_exercise(0, IRQ_ALIGN, "align", 0, 0);

    // Clear ref_range now that the reference is in range
    rd(A_PORT_STS0, port);
    check(port[2], $sformatf("PORT_STS 0x%08x has in_range high after lock", port));
    irq_exercise(0, IRQ_REF_RANGE, "ref_range", 0, 0);

    // Exchange and FFW sources that came up on their own
    rd(A_IRQ_STATUS, status);
    for (int index = 9; index <= 14; index++)
      if (status[index]) irq_exercise(0, index, OPTIONAL_NAMES[index-9], 0, 0);
      else note($sformatf("%s not raised by the loop, not exercised", OPTIONAL_NAMES[index-9]));

    // Stop draining and let both FIFOs fill
    note("irq_sources: record FIFOs no longer drained");
    irq_fifo_clear("before the fill");
    rd(A_RX_DROP0, rx_drop);
    rd(A_TX_DROP0, tx_drop);
    irq_wait_level(A_RXLVL0, 1, 20 * US_FS, rx_level);
    check(rx_level != 0, $sformatf("RX record waiting (RXLVL %0d)", rx_level));
    irq_exercise(1, IRQ_RX_NONEMPTY, "rx_nonempty", 1, 0);
    irq_wait_level(A_TXLVL0, 1, 40 * US_FS, tx_level);
    check(tx_level != 0, $sformatf("TX record waiting (TXLVL %0d)", tx_level));
    irq_exercise(1, IRQ_TX_NONEMPTY, "tx_nonempty", 1, 0);

    // Wait for a drop in each direction
    deadline = $time + 400 * US_FS;
    do begin
      idle(400);
      rd(A_RX_DROP0, count);
      seen = count > rx_drop;
      rd(A_TX_DROP0, count);
      seen &= count > tx_drop;
    end while (!seen && $time < deadline);
    check(seen, "RX and TX records dropped by full FIFOs within 400 us");
    note("irq_sources: both FIFOs overflowed, draining on clear");
    irq_exercise(1, IRQ_RX_OVERFLOW, "rx_overflow", 0, 1);
    irq_exercise(1, IRQ_TX_OVERFLOW, "tx_overflow", 0, 1);

    // Raise irq from an empty RX FIFO as the next record lands
    irq_fifo_clear("after the overflow");
    wr(A_IRQ_FIFO_ENABLE, 32'd1 << IRQ_RX_NONEMPTY);
    irq_expect(0, "with rx_nonempty enabled and the RX FIFO empty");
    irq_wait_rise(64'd8 * cfg.sync_cycles, rise_cycle);
    rd(A_RXLVL0, rx_level);
    rd(A_IRQ_FIFO_STATUS, fifo);
    check(rise_cycle >= 0 && rx_level != 0 && fifo[IRQ_RX_NONEMPTY], $sformatf(
          "irq rose as an RX record arrived (RXLVL %0d, IRQ_FIFO_STATUS 0x%08x)", rx_level, fifo));
    irq_fifo_clear("after the rise");
    irq_expect(0, "with the RX FIFO drained and rx_nonempty cleared");
    wr(A_IRQ_FIFO_ENABLE, 0);

    // Clear the servo sources while locked
    note("irq_sources: link loss on the reference port");
    wr(A_IRQ_STATUS, 32'h0000_FFFF);
    rd(A_IRQ_STATUS, status);
    rd(A_SERVO_STS, servo);
    check(servo[2:0] == `MTO_ST_PLL && servo[4] && servo[5] && status[5:0] == 0, $sformatf(
          "phase locked and aligned with the servo sources clear (SERVO_STS 0x%08x, IRQ_STATUS 0x%08x)",
          servo,
          status
          ));

    // Drop the link of the reference port
    wr(A_IRQ_ENABLE, 32'd1 << IRQ_HOLDOVER);
    irq_expect(0, "with holdover enabled and clear");
    irq_mid_epoch();
    force dut.link_up = ~P'(1);
    drop_cycle = irq_cycle_now();
    note($sformatf("link_up of port 0 low in cycle %0d", drop_cycle));
    irq_wait_rise(3 * EPOCH_CYCLES, rise_cycle);
    irq_judge_rise("holdover", drop_cycle, rise_cycle);
    rd(A_SERVO_STS, servo);
    rd(A_PORT_STS0, port);
    check(servo[2:0] == `MTO_ST_HOLD && !servo[4] && !servo[5] && !servo[7] && !port[0], $sformatf(
          "holdover without lock or alignment (SERVO_STS 0x%08x, PORT_STS 0x%08x)", servo, port));
    rd(A_IRQ_STATUS, status);
    check(status[IRQ_HOLDOVER] && status[IRQ_UNLOCK] && status[IRQ_UNALIGN], $sformatf(
          "holdover, unlock and unalign set together (IRQ_STATUS 0x%08x)", status));
    wr(A_IRQ_STATUS, 32'd1 << IRQ_HOLDOVER);
    rd(A_IRQ_STATUS, status);
    check(!status[IRQ_HOLDOVER], $sformatf(
          "holdover cleared by a write of 1 (IRQ_STATUS 0x%08x)", status));
    irq_expect(0, "after the clear of holdover");
    wr(A_IRQ_ENABLE, 0);
    irq_exercise(0, IRQ_UNLOCK, "unlock", 0, 0);
    irq_exercise(0, IRQ_UNALIGN, "unalign", 0, 0);

    // Stay in holdover for a few epochs
    wr(A_IRQ_ENABLE, 32'd1 << IRQ_HOLDOVER_EXIT);
    repeat (4) begin
      idle(int'(EPOCH_CYCLES));
      irq_drain();
    end
    rd(A_SERVO_STS, servo);
    check(servo[2:0] == `MTO_ST_HOLD && !irq, $sformatf(
          "still in holdover with the link down, irq %0d (SERVO_STS 0x%08x)", irq, servo));

    // Restore the link
    irq_mid_epoch();
    release dut.link_up;
    restore_cycle = irq_cycle_now();
    note($sformatf("link_up of port 0 high in cycle %0d", restore_cycle));
    irq_wait_rise(3 * EPOCH_CYCLES, rise_cycle);
    irq_judge_rise("holdover_exit", restore_cycle, rise_cycle);
    rd(A_SERVO_STS, servo);
    check(servo[2:0] == `MTO_ST_FLL,
          $sformatf("servo left holdover for FLL (SERVO_STS 0x%08x)", servo));
    wr(A_IRQ_ENABLE, 0);
    irq_exercise(0, IRQ_HOLDOVER_EXIT, "holdover_exit", 0, 0);

    // Lock again with the lock source enabled
    note("irq_sources: lock and alignment after holdover");
    wr(A_IRQ_ENABLE, 32'd1 << IRQ_LOCK);
    irq_wait_pin(600 * US_FS, seen);
    rd(A_SERVO_STS, servo);
    rd(A_IRQ_STATUS, status);
    check(seen && servo[4] && status[IRQ_LOCK], $sformatf(
          "irq rose at the new lock (SERVO_STS 0x%08x, IRQ_STATUS 0x%08x)", servo, status));
    wr(A_IRQ_STATUS, 32'd1 << IRQ_LOCK);
    irq_expect(0, "after the clear of lock");

    // Align again with the align source enabled
    wr(A_IRQ_ENABLE, 32'd1 << IRQ_ALIGN);
    irq_wait_pin(600 * US_FS, seen);
    rd(A_SERVO_STS, servo);
    rd(A_IRQ_STATUS, status);
    check(seen && servo[5] && status[IRQ_ALIGN], $sformatf(
          "irq rose at the new alignment (SERVO_STS 0x%08x, IRQ_STATUS 0x%08x)", servo, status));
    wr(A_IRQ_STATUS, 32'd1 << IRQ_ALIGN);
    irq_expect(0, "after the clear of align");
    wr(A_IRQ_ENABLE, 0);

    rd(A_IRQ_STATUS, status);
    rd(A_IRQ_FIFO_STATUS, fifo);
    note($sformatf("IRQ_STATUS 0x%08x IRQ_FIFO_STATUS 0x%08x at the end", status, fifo));
    note($sformatf("simulated %.1f us, %0d core cycles", now_us(), cycles));
    $display("%s: %0d passed, %0d failed", cfg.test, n_pass, n_fail);
    if (n_fail > 0) $fatal(1, "%s failed", cfg.test);
    $finish;
  endtask
