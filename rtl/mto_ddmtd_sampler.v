// DDMTD sampler flops

module mto_ddmtd_sampler #(
    parameter WIDTH = 1
) (
    input  wire             hclk,
    input  wire [WIDTH-1:0] clock_in,
    output wire [WIDTH-1:0] sample
);

  // Sample each clock as data. These are the only flops with a clock on their
  // D pin, and they carry no reset because every cycle overwrites them.
  reg [WIDTH-1:0] sample_reg;

  always @(posedge hclk) begin
    sample_reg <= clock_in;
  end

  assign sample = sample_reg;

endmodule
