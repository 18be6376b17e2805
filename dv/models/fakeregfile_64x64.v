// ASAP7 fakeregfile_64x64 simulation model

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem       [0:63];
  reg [63:0] rdata_reg;

  // Write the bits selected by the mask
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Register read data
  // The Liberty view does not say that rdata_out holds while ren_in is low,
  // so a clock edge without a read leaves it undefined.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_reg <= mem[raddr_in];
    end else begin
      rdata_reg <= {64{1'bx}};
    end
  end

  assign rdata_out = rdata_reg;

endmodule
