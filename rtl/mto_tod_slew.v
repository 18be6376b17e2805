// TOD slew and pending step shares

`include "mto_defs.vh"

module mto_tod_slew #(
    parameter DDMTD_LOG2N = 14
) (
    input wire clk,
    input wire rst,

    input wire [31:0] cfg_slew_max,

    input wire                   s_slew_valid,
    input wire [`MTO_SLEW_W-1:0] s_slew_add,
    input wire                   s_step_valid,
    input wire                   s_pstep_valid,
    input wire [`MTO_PEND_W-1:0] s_pstep_add,

    output wire [            55:0] share,
    output wire [ `MTO_SLEW_W-1:0] slew_rem,
    output wire [ `MTO_PEND_W-1:0] pstep_rem,
    output wire [`MTO_PSTEP_W-1:0] lead_pstep
);

  localparam SHARE_W = 56;
  localparam PSHARE_W = 40;
  localparam PCAP_W = 38;
  localparam WIN_W = PSHARE_W + 2;
  localparam PSTEP_W = `MTO_PSTEP_W;

  localparam SLEW_SHIFT = 32 - DDMTD_LOG2N;
  localparam PEND_UP = (DDMTD_LOG2N <= 15) ? 15 - DDMTD_LOG2N : 0;
  localparam PEND_DOWN = (DDMTD_LOG2N > 15) ? DDMTD_LOG2N - 15 : 0;

  localparam signed [63:0] SAT_MAX = {1'b0, {63{1'b1}}};
  localparam signed [63:0] SAT_MIN = {1'b1, {63{1'b0}}};
  localparam [PSTEP_W-1:0] PSTEP_MAX = {1'b0, {(PSTEP_W - 1) {1'b1}}};
  localparam [PSTEP_W-1:0] PSTEP_MIN = {1'b1, {(PSTEP_W - 1) {1'b0}}};

  // Form the wide sums as carry-select halves, so each update is one 32-bit
  // add and a few muxes deep
  function [64:0] split_add;
    input [64:0] x;
    input [64:0] y;
    input carry_in;
    reg [32:0] low;
    reg [32:0] high;
    reg [32:0] high_carry;
    begin
      low        = {1'b0, x[31:0]} + {1'b0, y[31:0]} + {32'd0, carry_in};
      high       = x[64:32] + y[64:32];
      high_carry = x[64:32] + y[64:32] + 33'd1;
      split_add  = {low[32] ? high_carry : high, low[31:0]};
    end
  endfunction

  // Three operands through one carry-save level into the carry-select add
  function [64:0] split_add3;
    input [64:0] x;
    input [64:0] y;
    input [64:0] z;
    input carry_in;
    reg [64:0] save_sum;
    reg [64:0] save_carry;
    begin
      save_sum   = x ^ y ^ z;
      save_carry = ((x & y) | (x & z) | (y & z)) << 1;
      split_add3 = split_add(save_sum, save_carry, carry_in);
    end
  endfunction

  // Scale the slew limits

  wire [64:0] slew_cap = {33'd0, cfg_slew_max} << SLEW_SHIFT;
  wire [PCAP_W-1:0] pend_cap_shift = ({6'd0, cfg_slew_max} << PEND_UP) >> PEND_DOWN;
  wire [  PCAP_W-1:0] pend_cap = (pend_cap_shift == {PCAP_W{1'b0}}) ?
      {{(PCAP_W - 1) {1'b0}}, 1'b1} : pend_cap_shift;
  wire [64:0] pend_cap_wide = {{(65 - PCAP_W) {1'b0}}, pend_cap};
  wire [PSHARE_W-1:0] pend_cap_share = {{(PSHARE_W - PCAP_W) {1'b0}}, pend_cap};

  // Drain the pending step

  reg signed [63:0] pend_reg;
  reg signed [63:0] pend_next;
  reg signed [PSHARE_W-1:0] pshare_reg;
  reg signed [PSHARE_W-1:0] pshare_next;
  reg [PSHARE_W-1:0] pmag_reg;
  reg [PSHARE_W-1:0] pmag_next;

  wire [64:0] pend_wide = {pend_reg[63], pend_reg};
  wire [64:0] pend_less = split_add(pend_wide, ~pend_cap_wide, 1'b1);
  wire [64:0] pend_more = split_add(pend_wide, pend_cap_wide, 1'b0);
  wire [64:0] pend_sum = split_add(pend_wide, {s_pstep_add[63], s_pstep_add}, 1'b0);
  wire [PSHARE_W-1:0] pend_neg = ~pend_reg[PSHARE_W-1:0] + 1'b1;

  always @* begin
    if (s_step_valid && !s_pstep_valid) begin
      pend_next   = pend_reg;
      pshare_next = {PSHARE_W{1'b0}};
      pmag_next   = {PSHARE_W{1'b0}};
    end else if (s_pstep_valid) begin
      if (pend_sum[64] != pend_sum[63]) begin
        pend_next = pend_sum[64] ? SAT_MIN : SAT_MAX;
      end else begin
        pend_next = pend_sum[63:0];
      end
      pshare_next = {PSHARE_W{1'b0}};
      pmag_next   = {PSHARE_W{1'b0}};
    end else if (!pend_less[64]) begin
      pend_next   = pend_less[63:0];
      pshare_next = pend_cap_share;
      pmag_next   = pend_cap_share;
    end else if (pend_more[64]) begin
      pend_next   = pend_more[63:0];
      pshare_next = -pend_cap_share;
      pmag_next   = pend_cap_share;
    end else begin
      pend_next   = 64'sd0;
      pshare_next = pend_reg[PSHARE_W-1:0];
      pmag_next   = pend_reg[63] ? pend_neg : pend_reg[PSHARE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pend_reg   <= 64'sd0;
      pshare_reg <= {PSHARE_W{1'b0}};
      pmag_reg   <= {PSHARE_W{1'b0}};
    end else begin
      pend_reg   <= pend_next;
      pshare_reg <= pshare_next;
      pmag_reg   <= pmag_next;
    end
  end

  // Slew the loop within what the pending share leaves

  reg signed [63:0] rem_reg;
  reg signed [63:0] rem_next;
  reg signed [SHARE_W-1:0] share_reg;
  reg signed [SHARE_W-1:0] share_next;

  wire [64:0] rem_wide = {rem_reg[63], rem_reg};
  wire [64:0] pmag_wide = {{(49 - PSHARE_W) {1'b0}}, pmag_reg, 16'd0};
  wire [SHARE_W-1:0] pshare_wide = {
    {(SHARE_W - 16 - PSHARE_W) {pshare_reg[PSHARE_W-1]}}, pshare_reg, 16'd0
  };

  // Test rem against the limit left, C - M
  wire [64:0] rem_less = split_add3(rem_wide, ~slew_cap, pmag_wide, 1'b1);
  wire [64:0] rem_more = split_add3(rem_wide, slew_cap, ~pmag_wide, 1'b1);
  wire [64:0] rem_sum = split_add(rem_wide, {s_slew_add[63], s_slew_add}, 1'b0);

  // The limit C - M is below zero only in the cycle after SLEW_MAX shrinks
  wire [SHARE_W:0] cap_left = {1'b0, slew_cap[SHARE_W-1:0]} - {1'b0, pmag_wide[SHARE_W-1:0]};
  wire cap_short = cap_left[SHARE_W];

  // Add loop and pending shares for each outcome
  wire [SHARE_W-1:0] total_up = slew_cap[SHARE_W-1:0] - {pmag_wide[SHARE_W-2:0], 1'b0};
  wire [SHARE_W-1:0] total_down = {pmag_wide[SHARE_W-2:0], 1'b0} - slew_cap[SHARE_W-1:0];
  wire [SHARE_W-1:0] total_mid = rem_reg[SHARE_W-1:0] + pshare_wide;
  wire pshare_neg = pshare_reg[PSHARE_W-1];

  always @* begin
    if (s_step_valid) begin
      rem_next   = 64'sd0;
      share_next = pshare_wide;
    end else if (s_slew_valid) begin
      // Skip the loop share in a command cycle to keep the update to one add
      if (rem_sum[64] != rem_sum[63]) begin
        rem_next = rem_sum[64] ? SAT_MIN : SAT_MAX;
      end else begin
        rem_next = rem_sum[63:0];
      end
      share_next = pshare_wide;
    end else if (cap_short) begin
      rem_next   = rem_reg;
      share_next = pshare_wide;
    end else if (!rem_less[64]) begin
      rem_next   = rem_less[63:0];
      share_next = pshare_neg ? total_up : slew_cap[SHARE_W-1:0];
    end else if (rem_more[64]) begin
      rem_next   = rem_more[63:0];
      share_next = pshare_neg ? -slew_cap[SHARE_W-1:0] : total_down;
    end else begin
      rem_next   = 64'sd0;
      share_next = total_mid;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rem_reg   <= 64'sd0;
      share_reg <= {SHARE_W{1'b0}};
    end else begin
      rem_reg   <= rem_next;
      share_reg <= share_next;
    end
  end

  // Sum the movement still due after the leading value, four cycles on

  reg [PSHARE_W-1:0] pshare_d1_reg;
  reg [PSHARE_W-1:0] pshare_d2_reg;
  reg [PSHARE_W-1:0] pshare_d3_reg;
  reg [63:0] pend_d1_reg;
  reg [63:0] pend_d2_reg;
  reg [PSHARE_W:0] pair_new_reg;
  reg [PSHARE_W:0] pair_old_reg;
  reg [WIN_W-1:0] window_reg;
  reg [15:0] sum_low_reg;
  reg sum_carry_reg;
  reg [32:0] pend_high_reg;
  reg [32:0] window_high_reg;
  reg [PSTEP_W-1:0] lead_pstep_reg;

  wire [PSHARE_W:0] pshare_ext = {pshare_reg[PSHARE_W-1], pshare_reg};
  wire [PSHARE_W:0] pshare_d1_ext = {pshare_d1_reg[PSHARE_W-1], pshare_d1_reg};
  wire [PSHARE_W:0] pshare_d2_ext = {pshare_d2_reg[PSHARE_W-1], pshare_d2_reg};
  wire [PSHARE_W:0] pshare_d3_ext = {pshare_d3_reg[PSHARE_W-1], pshare_d3_reg};
  wire [63:0] window_ext = {{(64 - WIN_W) {window_reg[WIN_W-1]}}, window_reg};
  // The bits below 2^-16 ns only carry into the result
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] sum_low = {1'b0, pend_d2_reg[31:0]} + {1'b0, window_ext[31:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [32:0] sum_high = pend_high_reg + window_high_reg + {32'd0, sum_carry_reg};

  always @(posedge clk) begin
    if (rst) begin
      pshare_d1_reg   <= {PSHARE_W{1'b0}};
      pshare_d2_reg   <= {PSHARE_W{1'b0}};
      pshare_d3_reg   <= {PSHARE_W{1'b0}};
      pend_d1_reg     <= 64'd0;
      pend_d2_reg     <= 64'd0;
      pair_new_reg    <= {(PSHARE_W + 1) {1'b0}};
      pair_old_reg    <= {(PSHARE_W + 1) {1'b0}};
      window_reg      <= {WIN_W{1'b0}};
      sum_low_reg     <= 16'd0;
      sum_carry_reg   <= 1'b0;
      pend_high_reg   <= 33'd0;
      window_high_reg <= 33'd0;
      lead_pstep_reg  <= {PSTEP_W{1'b0}};
    end else begin
      // Delay the shares not yet in the TOD
      pshare_d1_reg <= pshare_reg;
      pshare_d2_reg <= pshare_d1_reg;
      pshare_d3_reg <= pshare_d2_reg;
      pair_new_reg <= pshare_ext + pshare_d1_ext;
      pair_old_reg <= pshare_d2_ext + pshare_d3_ext;
      pend_d1_reg <= pend_reg;

      // Sum the four shares
      window_reg <= {pair_new_reg[PSHARE_W], pair_new_reg} + {pair_old_reg[PSHARE_W], pair_old_reg};
      pend_d2_reg <= pend_d1_reg;

      // Add the low half with the carry
      sum_low_reg <= sum_low[31:16];
      sum_carry_reg <= sum_low[32];
      pend_high_reg <= {pend_d2_reg[63], pend_d2_reg[63:32]};
      window_high_reg <= {window_ext[63], window_ext[63:32]};

      // Add the high half, floor to 2^-16 ns and saturate
      if (sum_high[32] != sum_high[31]) begin
        lead_pstep_reg <= sum_high[32] ? PSTEP_MIN : PSTEP_MAX;
      end else begin
        lead_pstep_reg <= {sum_high[31:0], sum_low_reg};
      end
    end
  end

  assign share      = share_reg;
  assign slew_rem   = rem_reg;
  assign pstep_rem  = pend_reg;
  assign lead_pstep = lead_pstep_reg;

endmodule
