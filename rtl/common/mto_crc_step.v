// CRC-32 update over whole octets

module mto_crc_step #(
    parameter BYTES = 8
) (
    input  wire [       31:0] crc,
    input  wire [8*BYTES-1:0] data,
    output wire [       31:0] crc_out
);

  localparam [31:0] POLY = 32'hEDB8_8320;
  localparam DATA_W = 8 * BYTES;

  // Bit-serial reference, used only to build the XOR masks below
  function [31:0] crc_serial;
    input [31:0] crc_in;
    input [DATA_W-1:0] data_in;
    integer i;
    reg [31:0] c;
    begin
      c = crc_in;
      for (i = 0; i < DATA_W; i = i + 1) begin
        c = (c[0] ^ data_in[i]) ? ((c >> 1) ^ POLY) : (c >> 1);
      end
      crc_serial = c;
    end
  endfunction

  // Column j of each mask is the response to input bit j alone
  function [32*32-1:0] crc_masks;
    input integer crc_bits;
    integer i;
    integer j;
    reg [31:0] r;
    begin
      crc_masks = {32 * 32{1'b0}};
      for (j = 0; j < crc_bits; j = j + 1) begin
        r = crc_serial(32'd1 << j, {DATA_W{1'b0}});
        for (i = 0; i < 32; i = i + 1) begin
          crc_masks[32*i+j] = r[i];
        end
      end
    end
  endfunction

  function [32*DATA_W-1:0] data_masks;
    input integer data_bits;
    integer i;
    integer j;
    reg [31:0] r;
    begin
      data_masks = {32 * DATA_W{1'b0}};
      for (j = 0; j < data_bits; j = j + 1) begin
        r = crc_serial(32'd0, {{(DATA_W - 1) {1'b0}}, 1'b1} << j);
        for (i = 0; i < 32; i = i + 1) begin
          data_masks[DATA_W*i+j] = r[i];
        end
      end
    end
  endfunction

  localparam [32*32-1:0] CRC_MASKS = crc_masks(32);
  localparam [32*DATA_W-1:0] DATA_MASKS = data_masks(DATA_W);

  // Each output bit is one flat XOR of the inputs it depends on, so
  // synthesis sees a balanced tree rather than a bit-serial chain.
  genvar i;
  generate
    for (i = 0; i < 32; i = i + 1) begin : g_bit
      assign crc_out[i] = ^{crc & CRC_MASKS[32*i+:32], data & DATA_MASKS[DATA_W*i+:DATA_W]};
    end
  endgenerate

endmodule
