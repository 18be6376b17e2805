// Marettimo-PTP register file checker

`include "mto_regmap.vh"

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
    input logic                   commit_go,
    input logic                   commit_refused,
    input logic [           31:0] generation,
    input logic                   commit_applied,
    input logic                   step_valid,
    input logic                   pstep_valid,
    input logic [           63:0] pstep_add,
    input logic                   commit_handover,
    input logic [            7:0] cfg_gen,
    input logic [            2:0] cfg_ref_port,
    input logic [      ACT_W-1:0] shadow,
    input logic [      ACT_W-1:0] active,
    input logic [      ACT_W-1:0] active_next,
    input logic [  NUM_PORTS-1:0] rx_fifo_pop,
    input logic [  NUM_PORTS-1:0] tx_fifo_pop,
    input logic [7*NUM_PORTS-1:0] rx_fifo_level,
    input logic [7*NUM_PORTS-1:0] tx_fifo_level,
    input logic                   irq,
    input logic [           31:0] irq_status,
    input logic [           31:0] irq_enable,
    input logic [           31:0] irq_raw,
    input logic [           31:0] irq_clear,
    input logic [           31:0] irq_fifo_status,
    input logic [           31:0] irq_fifo_enable,
    input logic [           31:0] irq_fifo_raw,
    input logic [           31:0] irq_fifo_clear
);

  localparam logic [31:0] FIFO_BITS = {4{8'((1 << NUM_PORTS) - 1)}};

  // APB completer
  a_ready_follows_reset :
  assert property (@(posedge clk) pready == !rst);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (rst) pslverr |-> psel && penable);

  // An access phase held by the reset is a wait state and may go on after the release
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (rst) psel && penable |->
                   $past(psel && !penable) || $past(psel && penable && !pready));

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

  // The active bank is always the shadow bank of the last applied commit
  logic [ACT_W-1:0] commit_bank;
  logic [ACT_W-1:0] applied_bank;
  logic             reset_q;

  always_ff @(posedge clk) begin
    reset_q <= rst;
    if (rst) begin
      applied_bank <= shadow;
    end else begin
      if (commit_go && !commit_refused) commit_bank <= shadow;
      if (epoch && pending) applied_bank <= commit_bank;
    end
  end

  a_active_snapshot :
  assert property (@(posedge clk) disable iff (rst) !reset_q |-> active == applied_bank);

  a_shadow_frozen :
  assert property (@(posedge clk) disable iff (rst) pending |-> shadow == commit_bank);

  // A refused commit changes nothing
  a_refused_unchanged :
  assert property (@(posedge clk) disable iff (rst) commit_refused |=>
      $stable(shadow) && $stable(active) && !pending && $stable(generation));

  a_step_with_commit :
  assert property (@(posedge clk) disable iff (rst) step_valid |-> $past(commit_applied));

  // Pending step, formed ahead from banks that must not move in the two
  // cycles before the apply
  logic [ACT_W-1:0] shadow_q;
  logic [ACT_W-1:0] shadow_qq;
  logic [ACT_W-1:0] active_next_q;
  logic [ACT_W-1:0] active_next_qq;

  always_ff @(posedge clk) begin
    shadow_q       <= shadow;
    shadow_qq      <= shadow_q;
    active_next_q  <= active_next;
    active_next_qq <= active_next_q;
  end

  a_pstep_banks_settled :
  assert property (@(posedge clk) disable iff (rst) epoch && pending |->
      shadow == shadow_qq && active == active_next_qq);

  a_pstep_after_commit :
  assert property (@(posedge clk) disable iff (rst) pstep_valid |-> $past(commit_applied));

  a_pstep_not_zero :
  assert property (@(posedge clk) disable iff (rst) pstep_valid |-> pstep_add != 64'd0);

  a_handover_with_commit :
  assert property (@(posedge clk) disable iff (rst) commit_handover |-> commit_applied);

  a_handover_new_reference :
  assert property (@(posedge clk) disable iff (rst) commit_handover |-> $changed(cfg_ref_port));

  // Keep last-cycle copies for the interrupt properties
  logic        rst_q;
  logic        irq_any_q;
  logic [31:0] status_q;
  logic [31:0] raw_q;
  logic [31:0] clear_q;
  logic [31:0] fifo_status_q;
  logic [31:0] fifo_raw_q;
  logic [31:0] fifo_clear_q;

  always_ff @(posedge clk) begin
    rst_q         <= rst;
    irq_any_q     <= |(irq_status & irq_enable) || |(irq_fifo_status & irq_fifo_enable);
    status_q      <= irq_status;
    raw_q         <= irq_raw;
    clear_q       <= irq_clear;
    fifo_status_q <= irq_fifo_status;
    fifo_raw_q    <= irq_fifo_raw;
    fifo_clear_q  <= irq_fifo_clear;
  end

  // Interrupt output
  a_irq_registered :
  assert property (@(posedge clk) disable iff (rst) !rst_q |-> irq == irq_any_q);

  // Sticky status, where a source wins over a clear in the same cycle
  a_status_set_wins :
  assert property (@(posedge clk) disable iff (rst) !rst_q |->
      (irq_status & raw_q) == raw_q && (irq_fifo_status & fifo_raw_q) == fifo_raw_q);

  a_status_sets_from_source :
  assert property (@(posedge clk) disable iff (rst) !rst_q |->
      (irq_status & ~(status_q | raw_q)) == 0 &&
      (irq_fifo_status & ~(fifo_status_q | fifo_raw_q)) == 0);

  a_status_clears_by_write :
  assert property (@(posedge clk) disable iff (rst) !rst_q |->
      (status_q & ~irq_status & ~clear_q) == 0 &&
      (fifo_status_q & ~irq_fifo_status & ~fifo_clear_q) == 0);

  a_clear_in_write_access :
  assert property (@(posedge clk) disable iff (rst)
      (|{irq_clear, irq_fifo_clear}) |-> psel && penable && pwrite);

  // Undefined and absent-port bits
  a_irq_bits_defined :
  assert property (@(posedge clk) disable iff (rst) irq_status[31:16] == 0 && irq_enable[31:16] == 0
                   && irq_raw[31:16] == 0);

  a_fifo_bits_of_ports :
  assert property (@(posedge clk) disable iff (rst) ((irq_fifo_status | irq_fifo_enable | irq_fifo_raw) & ~FIFO_BITS) == 0);

endmodule

bind mto_regs mto_regs_chk #(
    .NUM_PORTS(NUM_PORTS),
    .ACT_W    (SH_W + PSH_W * NUM_PORTS)
) u_regs_chk (
    .clk            (clk),
    .rst            (rst),
    .psel           (s_apb_psel),
    .penable        (s_apb_penable),
    .pwrite         (s_apb_pwrite),
    .pready         (s_apb_pready),
    .pslverr        (s_apb_pslverr),
    .epoch          (epoch),
    .pending        (pending_reg),
    .commit_go      (commit_go),
    .commit_refused (commit_refused),
    .generation     (gen_reg),
    .commit_applied (commit_applied),
    .step_valid     (m_step_valid),
    .pstep_valid    (m_pstep_valid),
    .pstep_add      (m_pstep_add),
    .commit_handover(commit_handover),
    .cfg_gen        (cfg_gen),
    .cfg_ref_port   (cfg_ref_port),
    .shadow         ({psh_reg, sh_reg}),
    .active         ({pact_reg, act_reg}),
    .active_next    ({pact_next, act_next}),
    .rx_fifo_pop    (rx_fifo_pop),
    .tx_fifo_pop    (tx_fifo_pop),
    .rx_fifo_level  (rx_fifo_level),
    .tx_fifo_level  (tx_fifo_level),
    .irq            (irq),
    .irq_status     (irq_status),
    .irq_enable     (irq_enable),
    .irq_raw        (irq_raw),
    .irq_clear      (irq_clear),
    .irq_fifo_status(irq_fifo_status),
    .irq_fifo_enable(irq_fifo_enable),
    .irq_fifo_raw   (irq_fifo_raw),
    .irq_fifo_clear (irq_fifo_clear)
);
