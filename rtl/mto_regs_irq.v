// Marettimo-PTP interrupt status

`include "mto_defs.vh"
`include "mto_regmap.vh"

module mto_regs_irq #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst,

    input wire                              epoch,
    input wire [                       2:0] sts_servo_state,
    input wire                              sts_locked,
    input wire                              sts_aligned,
    input wire                              sts_ffw_wait,
    input wire                              sts_switchover,
    input wire                              ref_in_range,
    input wire                              commit_applied,
    input wire                              commit_refused,
    input wire [                       9:0] cnt_inc_exch,
    input wire [          16*NUM_PORTS-1:0] cnt_inc_port,
    input wire [`MTO_LEVEL_W*NUM_PORTS-1:0] rx_fifo_level,
    input wire [`MTO_LEVEL_W*NUM_PORTS-1:0] tx_fifo_level,

    input wire [31:0] status_clear,
    input wire [31:0] fifo_status_clear,
    input wire        enable_write,
    input wire        fifo_enable_write,
    input wire [31:0] write_data,
    input wire [31:0] write_mask,

    output wire [31:0] status,
    output wire [31:0] enable,
    output wire [31:0] raw,
    output wire [31:0] fifo_status,
    output wire [31:0] fifo_enable,
    output wire [31:0] fifo_raw,
    output wire        irq
);

  localparam P = NUM_PORTS;
  localparam MAX_PORTS = 8;

  // Counter increment bits that double as event sources
  localparam XCNT_STALE_FUP = 1;
  localparam XCNT_STALE_DRESP = 2;
  localparam XCNT_GAP = 3;
  localparam XCNT_DLY_OUTLIER = 4;
  localparam XCNT_OFS_OUTLIER = 5;
  localparam CNT_RX_DROP = 1;
  localparam CNT_TX_DROP = 10;

  // Writable bits, port groups trimmed to NUM_PORTS
  localparam [31:0] STATUS_MASK = 32'h0000_FFFF;
  localparam [MAX_PORTS-1:0] PORT_MASK = {MAX_PORTS{1'b1}} >> (MAX_PORTS - P);
  localparam [31:0] FIFO_MASK = {4{PORT_MASK}};

  genvar g;

  // Gather event sources

  reg                  locked_reg;
  reg                  aligned_reg;
  reg                  holdover_reg;
  wire                 holdover;

  wire [MAX_PORTS-1:0] rx_nonempty;
  wire [MAX_PORTS-1:0] rx_drop;
  wire [MAX_PORTS-1:0] tx_nonempty;
  wire [MAX_PORTS-1:0] tx_drop;
  reg  [         31:0] raw_set;
  reg  [         31:0] fifo_raw_set;

  assign holdover = sts_servo_state == `MTO_ST_HOLD;

  // Remember the servo levels for edge detection
  always @(posedge clk) begin
    if (rst) begin
      locked_reg   <= 1'b0;
      aligned_reg  <= 1'b0;
      holdover_reg <= 1'b0;
    end else begin
      locked_reg   <= sts_locked;
      aligned_reg  <= sts_aligned;
      holdover_reg <= holdover;
    end
  end

  // Gather the per-port sources
  generate
    for (g = 0; g < MAX_PORTS; g = g + 1) begin : g_port
      if (g < P) begin : g_used
        assign rx_nonempty[g] = |rx_fifo_level[`MTO_LEVEL_W*g+:`MTO_LEVEL_W];
        assign tx_nonempty[g] = |tx_fifo_level[`MTO_LEVEL_W*g+:`MTO_LEVEL_W];
        assign rx_drop[g]     = cnt_inc_port[16*g+CNT_RX_DROP];
        assign tx_drop[g]     = cnt_inc_port[16*g+CNT_TX_DROP];
      end else begin : g_absent
        assign rx_nonempty[g] = 1'b0;
        assign tx_nonempty[g] = 1'b0;
        assign rx_drop[g]     = 1'b0;
        assign tx_drop[g]     = 1'b0;
      end
    end
  endgenerate

  always @* begin
    raw_set                                        = 32'd0;
    raw_set[`MTO_RM_IRQ_STATUS_LOCK]               = sts_locked && !locked_reg;
    raw_set[`MTO_RM_IRQ_STATUS_UNLOCK]             = !sts_locked && locked_reg;
    raw_set[`MTO_RM_IRQ_STATUS_ALIGN]              = sts_aligned && !aligned_reg;
    raw_set[`MTO_RM_IRQ_STATUS_UNALIGN]            = !sts_aligned && aligned_reg;
    raw_set[`MTO_RM_IRQ_STATUS_HOLDOVER]           = holdover && !holdover_reg;
    raw_set[`MTO_RM_IRQ_STATUS_HOLDOVER_EXIT]      = !holdover && holdover_reg;
    raw_set[`MTO_RM_IRQ_STATUS_SWITCHOVER]         = sts_switchover;
    raw_set[`MTO_RM_IRQ_STATUS_COMMIT_APPLIED]     = commit_applied;
    raw_set[`MTO_RM_IRQ_STATUS_COMMIT_REFUSED]     = commit_refused;
    raw_set[`MTO_RM_IRQ_STATUS_STALE_FUP]          = cnt_inc_exch[XCNT_STALE_FUP];
    raw_set[`MTO_RM_IRQ_STATUS_STALE_DRESP]        = cnt_inc_exch[XCNT_STALE_DRESP];
    raw_set[`MTO_RM_IRQ_STATUS_GAP]                = cnt_inc_exch[XCNT_GAP];
    raw_set[`MTO_RM_IRQ_STATUS_DLY_OUTLIER]        = cnt_inc_exch[XCNT_DLY_OUTLIER];
    raw_set[`MTO_RM_IRQ_STATUS_OFS_OUTLIER]        = cnt_inc_exch[XCNT_OFS_OUTLIER];
    raw_set[`MTO_RM_IRQ_STATUS_FFW_WAIT]           = epoch && sts_ffw_wait;
    raw_set[`MTO_RM_IRQ_STATUS_REF_RANGE]          = !ref_in_range;

    fifo_raw_set                                   = 32'd0;
    fifo_raw_set[`MTO_RM_IRQ_FIFO_RAW_RX_NONEMPTY] = rx_nonempty;
    fifo_raw_set[`MTO_RM_IRQ_FIFO_RAW_RX_OVERFLOW] = rx_drop;
    fifo_raw_set[`MTO_RM_IRQ_FIFO_RAW_TX_NONEMPTY] = tx_nonempty;
    fifo_raw_set[`MTO_RM_IRQ_FIFO_RAW_TX_OVERFLOW] = tx_drop;
  end

  // Keep sticky status and enables

  reg  [31:0] status_reg;
  wire [31:0] status_next;
  reg  [31:0] enable_reg;
  wire [31:0] enable_next;
  reg  [31:0] fifo_status_reg;
  wire [31:0] fifo_status_next;
  reg  [31:0] fifo_enable_reg;
  wire [31:0] fifo_enable_next;
  reg         irq_reg;
  wire        irq_next;

  // Set after clear, so an event in the cycle of its own clear is kept
  assign status_next = ((status_reg & ~status_clear) | raw_set) & STATUS_MASK;
  assign fifo_status_next = ((fifo_status_reg & ~fifo_status_clear) | fifo_raw_set) & FIFO_MASK;

  assign enable_next = enable_write ?
      ((enable_reg & ~write_mask) | write_data) & STATUS_MASK : enable_reg;
  assign fifo_enable_next = fifo_enable_write ?
      ((fifo_enable_reg & ~write_mask) | write_data) & FIFO_MASK : fifo_enable_reg;

  assign irq_next = |(status_reg & enable_reg) || |(fifo_status_reg & fifo_enable_reg);

  always @(posedge clk) begin
    if (rst) begin
      status_reg      <= 32'd0;
      enable_reg      <= 32'd0;
      fifo_status_reg <= 32'd0;
      fifo_enable_reg <= 32'd0;
      irq_reg         <= 1'b0;
    end else begin
      status_reg      <= status_next;
      enable_reg      <= enable_next;
      fifo_status_reg <= fifo_status_next;
      fifo_enable_reg <= fifo_enable_next;
      irq_reg         <= irq_next;
    end
  end

  assign status      = status_reg;
  assign enable      = enable_reg;
  assign raw         = raw_set & STATUS_MASK;
  assign fifo_status = fifo_status_reg;
  assign fifo_enable = fifo_enable_reg;
  assign fifo_raw    = fifo_raw_set & FIFO_MASK;
  assign irq         = irq_reg;

  // Mark the counter increments without an interrupt as used
  wire unused_inc = ^{cnt_inc_exch, cnt_inc_port};

endmodule
