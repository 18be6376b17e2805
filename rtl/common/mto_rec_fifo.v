// Record FIFO with conservation counters

`include "mto_defs.vh"

module mto_rec_fifo #(
    parameter WIDTH = 123,
    parameter DEPTH = 16
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    s_valid,
    input  wire [       WIDTH-1:0] s_data,
    input  wire                    pop,
    output wire [       WIDTH-1:0] m_data,
    output wire [`MTO_LEVEL_W-1:0] level,
    output wire                    seen_inc,
    output wire                    drop_inc,
    output wire                    read_inc
);

  localparam LEVEL_W = $clog2(DEPTH) + 1;
  localparam OUT_W = `MTO_LEVEL_W;

  // Stop elaboration above 64 entries, whose level the 7-bit port cannot
  // hold. A missing module is used instead of $error, which is only a
  // warning in builds with -Wno-fatal.
  generate
    if (DEPTH > 64) begin : g_depth_unsupported
      mto_rec_fifo_depth_above_64_unsupported u_stop ();
    end
  endgenerate

  wire               s_ready;
  wire               m_valid;
  wire [  WIDTH-1:0] head;
  wire [LEVEL_W-1:0] fifo_level;

  mto_sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(pop),
      .m_data (head),
      .level  (fifo_level)
  );

  assign m_data = m_valid ? head : {WIDTH{1'b0}};
  generate
    if (OUT_W > LEVEL_W) begin : g_pad
      assign level = {{(OUT_W - LEVEL_W) {1'b0}}, fifo_level};
    end else begin : g_no_pad
      assign level = fifo_level;
    end
  endgenerate

  assign seen_inc = s_valid;
  assign drop_inc = s_valid && !s_ready;
  assign read_inc = pop && m_valid;

endmodule
