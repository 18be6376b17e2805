// Frame field capture at a byte offset

module mto_ptp_field #(
    parameter BASE  = 0,
    parameter BYTES = 2,
    parameter POS_W = 12
) (
    input  wire               clk,
    input  wire               s_valid,
    input  wire [  POS_W-1:0] s_pos,
    input  wire [       63:0] s_data,
    output wire [8*BYTES-1:0] m_field
);

  localparam LANES = 8;

  genvar b;
  genvar lane;
  generate
    for (b = 0; b < BYTES; b = b + 1) begin : g_byte
      wire    [  LANES-1:0] hits;
      wire    [8*LANES-1:0] picks;
      reg     [        7:0] byte_reg;
      reg     [        7:0] byte_next;
      integer               i;

      // Compare the word offset against the one that puts BASE + b on each lane
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer MATCH = BASE + b - lane;
        localparam [POS_W-1:0] MATCH_POS = MATCH[POS_W-1:0];

        assign hits[lane]       = (s_pos == MATCH_POS);
        assign picks[8*lane+:8] = hits[lane] ? s_data[8*lane+:8] : 8'd0;
      end

      always @(*) begin
        byte_next = 8'd0;
        for (i = 0; i < LANES; i = i + 1) begin
          byte_next = byte_next | picks[8*i+:8];
        end
      end

      always @(posedge clk) begin
        if (s_valid && (hits != {LANES{1'b0}})) begin
          byte_reg <= byte_next;
        end
      end

      // First byte on the wire is the most significant
      assign m_field[8*(BYTES-1-b)+:8] = byte_reg;
    end
  endgenerate

endmodule
