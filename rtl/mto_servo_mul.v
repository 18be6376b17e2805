// Servo gain multiplier

module mto_servo_mul (
    input wire clk,
    input wire rst,

    input wire        s_valid,
    input wire [63:0] s_operand,
    input wire [22:0] s_gain,

    output wire        m_valid,
    output wire [63:0] m_result
);

  localparam CHUNK_W = 16;
  localparam PP_W = 34;
  localparam ACC_W = 35;
  localparam PROD_W = 81;
  localparam WIDE_W = PROD_W + 33;
  localparam SHIFT_W = 7;

  localparam signed [63:0] SAT_MAX = {1'b0, {63{1'b1}}};
  localparam signed [63:0] SAT_MIN = {1'b1, {63{1'b0}}};

  // Load the operand, one 16-bit chunk per cycle, low chunk first

  reg [       63:0] op_reg;
  reg [       15:0] mant_reg;
  reg [SHIFT_W-1:0] shift_reg;
  reg [        1:0] chunk_reg;
  reg               busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      chunk_reg <= 2'd0;
      busy_reg  <= 1'b0;
    end else if (s_valid) begin
      chunk_reg <= 2'd0;
      busy_reg  <= 1'b1;
    end else if (busy_reg) begin
      chunk_reg <= chunk_reg + 2'd1;
      busy_reg  <= chunk_reg != 2'd3;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      op_reg    <= s_operand;
      mant_reg  <= s_gain[15:0];
      shift_reg <= s_gain[22:16];
    end
  end

  // Form partial product, top chunk signed

  reg                       pp_valid_reg;
  reg         [        1:0] pp_chunk_reg;
  reg         [SHIFT_W-1:0] pp_shift_reg;
  reg signed  [   PP_W-1:0] pp_reg;

  wire        [CHUNK_W-1:0] chunk = op_reg[CHUNK_W*chunk_reg+:CHUNK_W];
  wire                      chunk_top = (chunk_reg == 2'd3) && chunk[CHUNK_W-1];
  wire signed [       16:0] chunk_ext = {chunk_top, chunk};
  wire signed [       16:0] mant_ext = {1'b0, mant_reg};

  always @(posedge clk) begin
    if (rst) begin
      pp_valid_reg <= 1'b0;
    end else begin
      pp_valid_reg <= busy_reg;
    end
  end

  always @(posedge clk) begin
    pp_chunk_reg <= chunk_reg;
    pp_shift_reg <= shift_reg;
    pp_reg       <= chunk_ext * mant_ext;
  end

  // Accumulate with the carry part of the previous sum

  reg prod_valid_reg;
  reg [SHIFT_W-1:0] prod_shift_reg;
  reg signed [ACC_W-1:0] acc_reg;
  reg [PROD_W-1:0] prod_reg;

  wire signed [ACC_W-1:0]  acc_carry = (pp_chunk_reg == 2'd0) ? {ACC_W{1'b0}} :
      (acc_reg >>> CHUNK_W);
  wire signed [ACC_W-1:0] acc_next = acc_carry + {{(ACC_W - PP_W) {pp_reg[PP_W-1]}}, pp_reg};

  always @(posedge clk) begin
    if (rst) begin
      prod_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= pp_valid_reg && (pp_chunk_reg == 2'd3);
    end
  end

  always @(posedge clk) begin
    if (pp_valid_reg) begin
      acc_reg <= acc_next;
      case (pp_chunk_reg)
        2'd0: prod_reg[15:0] <= acc_next[15:0];
        2'd1: prod_reg[31:16] <= acc_next[15:0];
        2'd2: prod_reg[47:32] <= acc_next[15:0];
        default: prod_reg[PROD_W-1:48] <= acc_next[PROD_W-49:0];
      endcase
      if (pp_chunk_reg == 2'd3) begin
        prod_shift_reg <= pp_shift_reg;
      end
    end
  end

  // Shift right by s keeping the round bit, or left by -s

  reg shift_valid_reg;
  reg [63:0] quot_reg;
  reg round_reg;
  reg ovf_reg;
  reg neg_reg;

  // The product is placed 33 bits up, so a right shift by s + 32 leaves
  // the round bit at bit 0 for every legal s from -32 to 63
  wire signed [SHIFT_W:0] shift_bias = {prod_shift_reg[SHIFT_W-1], prod_shift_reg} + 8'sd32;
  wire [SHIFT_W-1:0] shift_amt = shift_bias[SHIFT_W] ? {SHIFT_W{1'b0}} : shift_bias[SHIFT_W-1:0];
  wire signed [WIDE_W-1:0] wide = {prod_reg, 33'd0};
  wire signed [WIDE_W-1:0] wide_shift = wide >>> shift_amt;
  wire [WIDE_W-65:0] wide_top = wide_shift[WIDE_W-1:64];

  always @(posedge clk) begin
    if (rst) begin
      shift_valid_reg <= 1'b0;
    end else begin
      shift_valid_reg <= prod_valid_reg;
    end
  end

  always @(posedge clk) begin
    quot_reg  <= wide_shift[64:1];
    round_reg <= wide_shift[0];
    ovf_reg   <= (wide_top != {(WIDE_W - 64) {1'b0}}) && (wide_top != {(WIDE_W - 64) {1'b1}});
    neg_reg   <= wide_shift[WIDE_W-1];
  end

  // Round half up and saturate

  reg        result_valid_reg;
  reg [63:0] result_reg;

  always @(posedge clk) begin
    if (rst) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= shift_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (ovf_reg) begin
      result_reg <= neg_reg ? SAT_MIN : SAT_MAX;
    end else if (round_reg && (quot_reg != SAT_MAX)) begin
      result_reg <= quot_reg + 64'd1;
    end else begin
      result_reg <= quot_reg;
    end
  end

  assign m_valid  = result_valid_reg;
  assign m_result = result_reg;

endmodule
