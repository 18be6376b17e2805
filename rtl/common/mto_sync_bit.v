// Bit synchronizer

module mto_sync_bit #(
    parameter STAGES      = 2,
    parameter RESET_VALUE = 0
) (
    input  wire clk,
    input  wire rst,
    input  wire d,
    output wire q
);

  localparam [0:0] RESET_BIT = RESET_VALUE[0];

  (* async_reg = "true" *) reg [STAGES-1:0] sync_reg;

  always @(posedge clk) begin
    if (rst) begin
      sync_reg <= {STAGES{RESET_BIT}};
    end else begin
      sync_reg <= {sync_reg[STAGES-2:0], d};
    end
  end

  assign q = sync_reg[STAGES-1];

endmodule
