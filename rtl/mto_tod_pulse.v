// PPS and periodic output

`include "mto_defs.vh"

module mto_tod_pulse (
    input wire clk,
    input wire rst,

    input wire [          23:0] cfg_pps_width,
    input wire                  cfg_per_en,
    input wire [`MTO_SEC_W-1:0] cfg_per_start_sec,
    input wire [ `MTO_NS_W-1:0] cfg_per_start_ns,
    input wire [ `MTO_NS_W-1:0] cfg_per_period,
    input wire [          15:0] cfg_per_width,

    // TOD of the cycle four cycles ahead
    input wire [`MTO_SEC_W-1:0] tod_sec,
    input wire [ `MTO_NS_W-1:0] tod_ns,
    input wire [          31:0] tod_frac,
    input wire                  tod_jump,

    output wire pps,
    output wire per_out
);

  localparam SEC_W = `MTO_SEC_W;
  localparam NS_W = `MTO_NS_W;

  // Half a period, 1 ns + 0x47AE147A x 2^-32 ns, rounded down
  localparam [31:0] HALF_FRAC_CARRY = 32'hB851EB86;
  localparam signed [31:0] NS_PER_SEC_NEG = -32'sd1000000000;

  // Add half a period to the TOD

  reg         [SEC_W-1:0] half_sec_reg;
  reg         [   NS_W:0] half_ns_reg;
  reg                     half_jump_reg;
  reg         [SEC_W-1:0] x_sec_reg;
  reg         [ NS_W-1:0] x_ns_reg;
  reg         [SEC_W-1:0] x_sec_next_reg;
  reg                     x_jump_reg;

  wire                    half_carry = tod_frac >= HALF_FRAC_CARRY;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [     31:0] half_ns_wrap = {1'b0, half_ns_reg} + NS_PER_SEC_NEG;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      half_sec_reg   <= {SEC_W{1'b0}};
      half_ns_reg    <= {(NS_W + 1) {1'b0}};
      half_jump_reg  <= 1'b0;
      x_sec_reg      <= {SEC_W{1'b0}};
      x_ns_reg       <= {NS_W{1'b0}};
      x_sec_next_reg <= {{(SEC_W - 1) {1'b0}}, 1'b1};
      x_jump_reg     <= 1'b0;
    end else begin
      // Add 1 ns and the carry of the half-period fraction
      half_sec_reg  <= tod_sec;
      half_ns_reg   <= {1'b0, tod_ns} + {{NS_W{1'b0}}, 1'b1} + {{NS_W{1'b0}}, half_carry};
      half_jump_reg <= tod_jump;

      // Wrap at one second
      if (!half_ns_wrap[31]) begin
        x_sec_reg      <= half_sec_reg + 1'b1;
        x_ns_reg       <= half_ns_wrap[NS_W-1:0];
        x_sec_next_reg <= half_sec_reg + {{(SEC_W - 2) {1'b0}}, 2'd2};
      end else begin
        x_sec_reg      <= half_sec_reg;
        x_ns_reg       <= half_ns_reg[NS_W-1:0];
        x_sec_next_reg <= half_sec_reg + 1'b1;
      end
      x_jump_reg <= half_jump_reg;
    end
  end

  // Track the PPS due time

  reg  [SEC_W-1:0] pps_due_reg;
  reg              pps_fire_reg;

  // Compare seconds as a signed difference so the 2^48 s wrap is harmless
  wire [SEC_W-1:0] pps_diff = x_sec_reg - pps_due_reg;
  wire             pps_reached = !pps_diff[SEC_W-1];

  always @(posedge clk) begin
    if (rst) begin
      pps_due_reg  <= {{(SEC_W - 1) {1'b0}}, 1'b1};
      pps_fire_reg <= 1'b0;
    end else if (x_jump_reg) begin
      // Re-arm on the next whole second after a step
      pps_due_reg  <= x_sec_next_reg;
      pps_fire_reg <= 1'b0;
    end else if (pps_reached) begin
      pps_due_reg  <= pps_due_reg + 1'b1;
      pps_fire_reg <= 1'b1;
    end else begin
      pps_fire_reg <= 1'b0;
    end
  end

  // Track the periodic due time

  reg per_en_reg;
  reg per_armed_reg;
  reg per_fire_reg;
  reg [SEC_W-1:0] per_due_sec_reg;
  reg [NS_W-1:0] per_due_ns_reg;
  reg [SEC_W-1:0] per_next_sec_reg;
  reg [NS_W-1:0] per_next_ns_reg;
  reg per_next_ok_reg;
  reg [NS_W-1:0] per_period_reg;
  reg signed [31:0] per_period_wrap_reg;

  wire [SEC_W-1:0] per_diff = x_sec_reg - per_due_sec_reg;
  wire             per_reached = (per_diff == {SEC_W{1'b0}}) ? (x_ns_reg >= per_due_ns_reg) :
                                                                !per_diff[SEC_W-1];
  wire per_load = cfg_per_en && !per_en_reg;
  wire per_advance = cfg_per_en && !per_load && !x_jump_reg && per_reached && per_next_ok_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [31:0] per_sum = {2'b00, per_due_ns_reg} + {2'b00, per_period_reg};
  wire signed [31:0] per_sum_wrap = {2'b00, per_due_ns_reg} + per_period_wrap_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      per_en_reg          <= 1'b0;
      per_armed_reg       <= 1'b0;
      per_fire_reg        <= 1'b0;
      per_due_sec_reg     <= {SEC_W{1'b0}};
      per_due_ns_reg      <= {NS_W{1'b0}};
      per_next_ok_reg     <= 1'b0;
      per_period_reg      <= {NS_W{1'b0}};
      per_period_wrap_reg <= 32'sd0;
    end else begin
      per_en_reg          <= cfg_per_en;
      per_period_reg      <= cfg_per_period;
      per_period_wrap_reg <= {2'b00, cfg_per_period} + NS_PER_SEC_NEG;
      per_fire_reg        <= per_advance && per_armed_reg;

      // Load the first due time, or advance by one period
      if (per_load) begin
        per_due_sec_reg <= cfg_per_start_sec;
        per_due_ns_reg  <= cfg_per_start_ns;
      end else if (per_advance) begin
        per_due_sec_reg <= per_next_sec_reg;
        per_due_ns_reg  <= per_next_ns_reg;
      end
      per_next_ok_reg <= !per_load && !per_advance;

      // Arm once the due time is seen ahead, disarm on a step or a late start
      if (!cfg_per_en || per_load || x_jump_reg) begin
        per_armed_reg <= 1'b0;
      end else if (!per_reached) begin
        per_armed_reg <= 1'b1;
      end
    end
  end

  // Form the next due time, valid from the second cycle after each change
  always @(posedge clk) begin
    if (!per_sum_wrap[31]) begin
      per_next_sec_reg <= per_due_sec_reg + 1'b1;
      per_next_ns_reg  <= per_sum_wrap[NS_W-1:0];
    end else begin
      per_next_sec_reg <= per_due_sec_reg;
      per_next_ns_reg  <= per_sum[NS_W-1:0];
    end
  end

  // Time the pulse widths

  reg [23:0] pps_count_reg;
  reg pps_reg;
  reg [15:0] per_count_reg;
  reg per_out_reg;

  wire [23:0] pps_count_next = pps_fire_reg ? cfg_pps_width :
                               (pps_count_reg != 24'd0) ? pps_count_reg - 1'b1 : 24'd0;
  wire [15:0] per_count_next = per_fire_reg ? cfg_per_width :
                               (per_count_reg != 16'd0) ? per_count_reg - 1'b1 : 16'd0;

  always @(posedge clk) begin
    if (rst) begin
      pps_count_reg <= 24'd0;
      pps_reg       <= 1'b0;
      per_count_reg <= 16'd0;
      per_out_reg   <= 1'b0;
    end else begin
      pps_count_reg <= pps_count_next;
      pps_reg       <= pps_count_next != 24'd0;
      per_count_reg <= per_count_next;
      per_out_reg   <= per_count_next != 16'd0;
    end
  end

  assign pps     = pps_reg;
  assign per_out = per_out_reg;

endmodule
