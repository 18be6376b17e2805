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
  // The Liberty view does not promise that rdata_out holds while ren_in is
  // low, nor what a read of the address being written returns, so both
  // leave it undefined. Verilator turns an X into one value for the whole
  // run, so there a new random word is drawn each time.
  wire read_ok = ren_in && !(wen_in && (waddr_in == raddr_in));

  always @(posedge rclk) begin
    if (read_ok) begin
      rdata_reg <= mem[raddr_in];
    end else begin
`ifdef VERILATOR
      rdata_reg <= {$urandom, $urandom};
`else
      rdata_reg <= {64{1'bx}};
`endif
    end
  end

  assign rdata_out = rdata_reg;

endmodule
