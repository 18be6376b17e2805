// Single-clock RAM, one read and one write port

module mto_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 16
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;
  localparam MACRO_W = 64;
  localparam MACRO_D = 64;
  localparam MACRO_AW = 6;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem         [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      wire [COLS*MACRO_W-1:0] wr_data_pad;
      wire [COLS*MACRO_W-1:0] row_data    [0:ROWS-1];
      wire [    MACRO_AW-1:0] wr_low;
      wire [    MACRO_AW-1:0] rd_low;
      wire [       ROW_W-1:0] wr_row;
      wire [       ROW_W-1:0] rd_row;
      reg  [       ROW_W-1:0] rd_row_reg;

      // Pad the write data to whole macros
      if (COLS * MACRO_W > WIDTH) begin : g_pad
        assign wr_data_pad = {{(COLS * MACRO_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_no_pad
        assign wr_data_pad = wr_data;
      end

      // Split the address into macro row and word within the macro
      if (ROWS > 1) begin : g_rows
        assign wr_low = wr_addr[MACRO_AW-1:0];
        assign rd_low = rd_addr[MACRO_AW-1:0];
        assign wr_row = wr_addr[ADDR_W-1:MACRO_AW];
        assign rd_row = rd_addr[ADDR_W-1:MACRO_AW];
      end else if (ADDR_W < MACRO_AW) begin : g_short
        assign wr_low = {{(MACRO_AW - ADDR_W) {1'b0}}, wr_addr};
        assign rd_low = {{(MACRO_AW - ADDR_W) {1'b0}}, rd_addr};
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end else begin : g_full
        assign wr_low = wr_addr;
        assign rd_low = rd_addr;
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (rd_en && (rd_row == row)),
              .raddr_in (rd_low),
              .rdata_out(row_data[row][col*MACRO_W+:MACRO_W]),
              .wen_in   (wr_en && (wr_row == row)),
              .waddr_in (wr_low),
              .wdata_in (wr_data_pad[col*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end

      // Select the row read in the previous cycle. The pad bits of the last
      // column are read back and dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLS*MACRO_W-1:0] rd_sel = row_data[rd_row_reg];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rd_data = rd_sel[WIDTH-1:0];
    end
  endgenerate

endmodule
