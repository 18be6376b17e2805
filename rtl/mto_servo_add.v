// Servo saturating add, two stages

module mto_servo_add (
    input  wire        clk,
    input  wire [63:0] a,
    input  wire [63:0] b,
    input  wire        sub,
    output wire [63:0] y
);

  localparam [63:0] SAT_MAX = {1'b0, {63{1'b1}}};
  localparam [63:0] SAT_MIN = {1'b1, {63{1'b0}}};

  reg  [31:0] lo_reg;
  reg         carry_reg;
  reg  [31:0] a_hi_reg;
  reg  [31:0] b_hi_reg;
  reg  [63:0] y_reg;

  wire [63:0] b_eff = sub ? ~b : b;
  wire [32:0] lo_sum = {1'b0, a[31:0]} + {1'b0, b_eff[31:0]} + {32'd0, sub};
  wire [31:0] hi_sum = a_hi_reg + b_hi_reg + {31'd0, carry_reg};
  wire        ovf = (a_hi_reg[31] == b_hi_reg[31]) && (hi_sum[31] != a_hi_reg[31]);

  // Low half with the carry out
  always @(posedge clk) begin
    lo_reg    <= lo_sum[31:0];
    carry_reg <= lo_sum[32];
    a_hi_reg  <= a[63:32];
    b_hi_reg  <= b_eff[63:32];
  end

  // High half and saturation
  always @(posedge clk) begin
    if (ovf) begin
      y_reg <= a_hi_reg[31] ? SAT_MIN : SAT_MAX;
    end else begin
      y_reg <= {hi_sum, lo_reg};
    end
  end

  assign y = y_reg;

endmodule
