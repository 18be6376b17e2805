// Marettimo-PTP register file checker

module mto_regs_chk #(
    parameter NUM_PORTS = 4,
    parameter ACT_W     = 32
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic                   pready,
    input logic                   pslverr,
    input logic                   epoch,
    input logic                   pending,
    input logic                   commit_applied,
    input logic                   step_valid,
    input logic [            7:0] cfg_gen,
    input logic [      ACT_W-1:0] active,
    input logic [  NUM_PORTS-1:0] rx_fifo_pop,
    input logic [  NUM_PORTS-1:0] tx_fifo_pop,
    input logic [7*NUM_PORTS-1:0] rx_fifo_level,
    input logic [7*NUM_PORTS-1:0] tx_fifo_level,
    input logic                   irq
);

  // APB completer
  a_ready_follows_reset :
  assert property (@(posedge clk) pready == !rst);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (rst) pslverr |-> psel && penable);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (rst) psel && penable |-> $past(psel && !penable));

  // Record FIFO pops
  a_pop_on_read_access :
  assert property (@(posedge clk) disable iff (rst) (|{rx_fifo_pop, tx_fifo_pop}) |-> psel && penable && !pwrite);

  a_pop_one_fifo :
  assert property (@(posedge clk) disable iff (rst) $onehot0({rx_fifo_pop, tx_fifo_pop}));

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      a_rx_pop_not_empty :
      assert property (@(posedge clk) disable iff (rst) rx_fifo_pop[p] |-> rx_fifo_level[7*p+:7] != 7'd0);

      a_tx_pop_not_empty :
      assert property (@(posedge clk) disable iff (rst) tx_fifo_pop[p] |-> tx_fifo_level[7*p+:7] != 7'd0);
    end
  endgenerate

  // Commit at the epoch
  a_apply_at_epoch :
  assert property (@(posedge clk) disable iff (rst) epoch && pending |=> commit_applied && !pending);

  a_applied_after_epoch :
  assert property (@(posedge clk) disable iff (rst) commit_applied |-> $past(epoch && pending));

  a_pending_holds :
  assert property (@(posedge clk) disable iff (rst) pending && !epoch |=> pending);

  a_gen_at_epoch :
  assert property (@(posedge clk) disable iff (rst) $changed(cfg_gen) |-> commit_applied);

  a_active_at_epoch :
  assert property (@(posedge clk) disable iff (rst) $changed(active) |-> commit_applied);

  a_step_with_commit :
  assert property (@(posedge clk) disable iff (rst) step_valid |-> commit_applied);

  a_irq_low :
  assert property (@(posedge clk) !irq);

endmodule

bind mto_regs mto_regs_chk #(
    .NUM_PORTS(NUM_PORTS),
    .ACT_W    (SH_W + PSH_W * NUM_PORTS)
) u_regs_chk (
    .clk           (clk),
    .rst           (rst),
    .psel          (s_apb_psel),
    .penable       (s_apb_penable),
    .pwrite        (s_apb_pwrite),
    .pready        (s_apb_pready),
    .pslverr       (s_apb_pslverr),
    .epoch         (epoch),
    .pending       (pending_reg),
    .commit_applied(commit_applied),
    .step_valid    (step_valid),
    .cfg_gen       (cfg_gen),
    .active        ({pact_reg, act_reg}),
    .rx_fifo_pop   (rx_fifo_pop),
    .tx_fifo_pop   (tx_fifo_pop),
    .rx_fifo_level (rx_fifo_level),
    .tx_fifo_level (tx_fifo_level),
    .irq           (irq)
);
