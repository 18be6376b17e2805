// Marettimo-PTP pending step of a commit

`include "mto_defs.vh"
`include "mto_regmap.vh"

module mto_regs_pstep #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst,

    input wire apply,

    // Shadow bank being applied, and the active bank from the next edge
    input wire [                               2:0] ref_port_new,
    input wire [32*`MTO_RM_PSH_WORDS*NUM_PORTS-1:0] port_shadow,
    input wire [32*`MTO_RM_PSH_WORDS*NUM_PORTS-1:0] port_next,

    // Active bank of the apply cycle
    input wire [2:0] ref_port_old,
    input wire       cand_en_old,
    input wire [2:0] cand_port_old,

    // New master against the qualified candidate, and the phases behind the rebase
    input wire [79:0] master_id_new,
    input wire [79:0] cand_master_old,
    input wire [NUM_PORTS-1:0] ph_ok,

    input wire [`MTO_OFS_W-1:0] sts_ofs,
    input wire [`MTO_OFS_W-1:0] sts_cand_ofs,
    input wire                  sts_cand_valid,
    input wire                  sts_ref_valid,

    output wire                   commit_handover,
    output wire                   m_pstep_valid,
    output wire [`MTO_PEND_W-1:0] m_pstep_add
);

  localparam P = NUM_PORTS;
  localparam OFS_W = `MTO_OFS_W;
  localparam PEND_W = `MTO_PEND_W;
  localparam PSH_W = 32 * `MTO_RM_PSH_WORDS;

  // Widths of the exact intermediate values
  localparam DELTA_W = 33;
  localparam TWICE_W = 35;
  localparam LAT_W = 34;
  localparam SUM_W = 66;
  localparam LOW_W = 33;
  localparam HIGH_W = SUM_W - LOW_W;
  localparam FRAC_SHIFT = 16;
  localparam FIT_W = PEND_W - FRAC_SHIFT;

  localparam [PEND_W-1:0] ADD_MAX = {1'b0, {(PEND_W - 1) {1'b1}}};
  localparam [PEND_W-1:0] ADD_MIN = {1'b1, {(PEND_W - 1) {1'b0}}};

  integer i;

  // Form latency part ahead

  // The shadow bank is stable for at least two cycles before an apply, and the
  // old bank is taken from the active bank's next value, so this free-running
  // pipeline holds the right value in the apply cycle.

  reg [PSH_W-1:0] shadow;
  reg [PSH_W-1:0] active;
  wire [31:0] rx_new;
  wire [31:0] tx_new;
  wire [31:0] asym_new;
  wire [31:0] rx_old;
  wire [31:0] tx_old;
  wire [31:0] asym_old;

  // Select the new reference port from both banks
  always @* begin
    shadow = {PSH_W{1'b0}};
    active = {PSH_W{1'b0}};
    for (i = 0; i < P; i = i + 1) begin
      if (ref_port_new == i[2:0]) begin
        shadow = port_shadow[PSH_W*i+:PSH_W];
        active = port_next[PSH_W*i+:PSH_W];
      end
    end
  end

  assign rx_new   = shadow[`MTO_RM_PSH_RX_LAT_LAT];
  assign tx_new   = shadow[`MTO_RM_PSH_TX_LAT_LAT];
  assign asym_new = shadow[`MTO_RM_PSH_ASYM_ASYM];
  assign rx_old   = active[`MTO_RM_PSH_RX_LAT_LAT];
  assign tx_old   = active[`MTO_RM_PSH_TX_LAT_LAT];
  assign asym_old = active[`MTO_RM_PSH_ASYM_ASYM];

  reg  [DELTA_W-1:0] rx_delta_reg;
  wire [DELTA_W-1:0] rx_delta_next;
  reg  [DELTA_W-1:0] tx_delta_reg;
  wire [DELTA_W-1:0] tx_delta_next;
  reg  [DELTA_W-1:0] asym_delta_reg;
  wire [DELTA_W-1:0] asym_delta_next;

  // Changes, new minus old, latencies unsigned and asymmetry signed
  assign rx_delta_next   = {1'b0, rx_new} - {1'b0, rx_old};
  assign tx_delta_next   = {1'b0, tx_new} - {1'b0, tx_old};
  assign asym_delta_next = {asym_new[31], asym_new} - {asym_old[31], asym_old};

  // Form -2s = 2 da - dtx + drx + d0, where d0 is the bit that floor((dtx - drx) / 2)
  // drops, so -s is exact after one arithmetic shift
  wire [TWICE_W-1:0] asym_twice;
  wire [TWICE_W-1:0] tx_ext;
  wire [TWICE_W-1:0] rx_ext;
  wire               odd;
  wire [TWICE_W-1:0] twice_neg;
  reg  [  LAT_W-1:0] lat_neg_reg;
  wire [  LAT_W-1:0] lat_neg_next;

  assign asym_twice   = {asym_delta_reg[DELTA_W-1], asym_delta_reg, 1'b0};
  assign tx_ext       = {{(TWICE_W - DELTA_W) {tx_delta_reg[DELTA_W-1]}}, tx_delta_reg};
  assign rx_ext       = {{(TWICE_W - DELTA_W) {rx_delta_reg[DELTA_W-1]}}, rx_delta_reg};
  assign odd          = tx_delta_reg[0] ^ rx_delta_reg[0];
  assign twice_neg    = asym_twice - tx_ext + rx_ext + {{(TWICE_W - 1) {1'b0}}, odd};
  assign lat_neg_next = twice_neg[TWICE_W-1:1];

  // Bit 0 of -2s is always zero
  wire unused_even = twice_neg[0];

  always @(posedge clk) begin
    if (rst) begin
      rx_delta_reg   <= {DELTA_W{1'b0}};
      tx_delta_reg   <= {DELTA_W{1'b0}};
      asym_delta_reg <= {DELTA_W{1'b0}};
      lat_neg_reg    <= {LAT_W{1'b0}};
    end else begin
      rx_delta_reg   <= rx_delta_next;
      tx_delta_reg   <= tx_delta_next;
      asym_delta_reg <= asym_delta_next;
      lat_neg_reg    <= lat_neg_next;
    end
  end

  // Qualify and add low half at apply

  wire same_ref;
  wire qualified;
  wire use_offsets;

  reg  new_ph_ok;

  // Require a valid phase on the new port, because the servo rebases on it
  always @* begin
    new_ph_ok = 1'b0;
    for (i = 0; i < P; i = i + 1) begin
      if (ref_port_new == i[2:0]) begin
        new_ph_ok = ph_ok[i];
      end
    end
  end

  assign same_ref = ref_port_new == ref_port_old;
  assign qualified = !same_ref && cand_en_old && cand_port_old == ref_port_new &&
      master_id_new == cand_master_old && new_ph_ok && sts_cand_valid && sts_ref_valid;
  assign use_offsets = !same_ref;

  // Sum o_r - o_c + (-s) in carry-save form, the +1 of the negation in the
  // free carry bit
  wire [SUM_W-1:0] ofs_ref;
  wire [SUM_W-1:0] ofs_cand_inv;
  wire [SUM_W-1:0] lat_ext;
  wire [SUM_W-1:0] save_sum;
  wire [SUM_W-1:0] save_carry;
  wire [  LOW_W:0] low_next;

  assign ofs_ref = use_offsets ? {{(SUM_W - OFS_W) {sts_ofs[OFS_W-1]}}, sts_ofs} : {SUM_W{1'b0}};
  assign ofs_cand_inv = use_offsets ? ~{{(SUM_W - OFS_W) {sts_cand_ofs[OFS_W-1]}}, sts_cand_ofs} :
      {SUM_W{1'b1}};
  assign lat_ext = {{(SUM_W - LAT_W) {lat_neg_reg[LAT_W-1]}}, lat_neg_reg};
  assign save_sum = ofs_ref ^ ofs_cand_inv ^ lat_ext;
  assign save_carry = {
    (ofs_ref[SUM_W-2:0] & ofs_cand_inv[SUM_W-2:0]) |
    (ofs_ref[SUM_W-2:0] & lat_ext[SUM_W-2:0]) |
    (ofs_cand_inv[SUM_W-2:0] & lat_ext[SUM_W-2:0]),
    1'b1
  };
  assign low_next = {1'b0, save_sum[LOW_W-1:0]} + {1'b0, save_carry[LOW_W-1:0]};

  reg               formed_reg;
  wire              formed_next;
  reg  [   LOW_W:0] low_reg;
  reg  [HIGH_W-1:0] high_sum_reg;
  reg  [HIGH_W-1:0] high_carry_reg;
  reg               handover_reg;
  wire              handover_next;

  // Form an amount for an unchanged reference or a qualified switchover
  assign formed_next   = apply && (same_ref || qualified);
  assign handover_next = apply && qualified;

  always @(posedge clk) begin
    if (rst) begin
      formed_reg   <= 1'b0;
      handover_reg <= 1'b0;
    end else begin
      formed_reg   <= formed_next;
      handover_reg <= handover_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      low_reg        <= {(LOW_W + 1) {1'b0}};
      high_sum_reg   <= {HIGH_W{1'b0}};
      high_carry_reg <= {HIGH_W{1'b0}};
    end else if (formed_next) begin
      low_reg        <= low_next;
      high_sum_reg   <= save_sum[SUM_W-1:LOW_W];
      high_carry_reg <= save_carry[SUM_W-1:LOW_W];
    end
  end

  // Add high half and saturate

  wire [HIGH_W-1:0] high;
  wire [ SUM_W-1:0] amount;
  wire              fits;
  wire              nonzero;
  wire [PEND_W-1:0] add_next;
  reg               pstep_valid_reg;
  wire              pstep_valid_next;
  reg  [PEND_W-1:0] pstep_add_reg;

  assign high = high_sum_reg + high_carry_reg + {{(HIGH_W - 1) {1'b0}}, low_reg[LOW_W]};
  assign amount = {high, low_reg[LOW_W-1:0]};

  // Scale to 2^-32 ns, saturating when the amount needs more than 48 bits
  assign fits = &amount[SUM_W-1:FIT_W-1] || ~|amount[SUM_W-1:FIT_W-1];
  assign add_next = fits ? {amount[FIT_W-1:0], {FRAC_SHIFT{1'b0}}} :
      (amount[SUM_W-1] ? ADD_MIN : ADD_MAX);
  assign nonzero = |amount;
  assign pstep_valid_next = formed_reg && nonzero;

  always @(posedge clk) begin
    if (rst) begin
      pstep_valid_reg <= 1'b0;
      pstep_add_reg   <= {PEND_W{1'b0}};
    end else begin
      pstep_valid_reg <= pstep_valid_next;
      if (formed_reg) begin
        pstep_add_reg <= add_next;
      end
    end
  end

  assign commit_handover = handover_reg;
  assign m_pstep_valid   = pstep_valid_reg;
  assign m_pstep_add     = pstep_add_reg;

endmodule
