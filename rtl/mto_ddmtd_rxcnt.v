// RX cycle counter and stop detector

module mto_ddmtd_rxcnt #(
    parameter STOP_CYCLES = 64
) (
    input  wire       rx_clk,
    input  wire       clk,
    input  wire       rst,
    output wire [2:0] rx_inc,
    output wire       stopped
);

  localparam GRAY_W = 4;
  localparam STOP_W = $clog2(STOP_CYCLES + 1);
  localparam [1:0] FILL_DONE = 2'd3;

  // Count RX cycles in Gray code. The counter has no reset because the core
  // side only uses the differences of its samples.
  reg  [GRAY_W-1:0] rx_bin_reg;
  reg  [GRAY_W-1:0] rx_gray_reg;
  wire [GRAY_W-1:0] rx_bin_next = rx_bin_reg + 1'b1;

  always @(posedge rx_clk) begin
    rx_bin_reg  <= rx_bin_next;
    rx_gray_reg <= rx_bin_next ^ (rx_bin_next >> 1);
  end

  // Bring the Gray count into the core clock
  wire [GRAY_W-1:0] gray_sync;

  genvar i;
  generate
    for (i = 0; i < GRAY_W; i = i + 1) begin : g_sync
      mto_sync_bit u_sync (
          .clk(clk),
          .rst(rst),
          .d  (rx_gray_reg[i]),
          .q  (gray_sync[i])
      );
    end
  endgenerate

  // Decode Gray count
  reg [GRAY_W-1:0] bin_sync;
  integer k;
  always @* begin
    bin_sync[GRAY_W-1] = gray_sync[GRAY_W-1];
    for (k = GRAY_W - 2; k >= 0; k = k - 1) begin
      bin_sync[k] = bin_sync[k+1] ^ gray_sync[k];
    end
  end

  // Difference only once the synchronizer and the previous value hold real
  // counts, three cycles after reset
  reg  [       1:0] fill_reg;
  wire              prev_ok = (fill_reg == FILL_DONE);
  reg  [GRAY_W-1:0] bin_prev_reg;
  reg  [       2:0] inc_reg;
  reg  [STOP_W-1:0] idle_reg;
  reg               stopped_reg;

  wire [GRAY_W-1:0] diff = bin_sync - bin_prev_reg;
  wire [       2:0] inc = !prev_ok ? 3'd0 : (diff > 4'd7) ? 3'd7 : diff[2:0];

  always @(posedge clk) begin
    if (rst) begin
      fill_reg    <= 2'd0;
      inc_reg     <= 3'd0;
      idle_reg    <= {STOP_W{1'b0}};
      stopped_reg <= 1'b0;
    end else begin
      if (!prev_ok) begin
        fill_reg <= fill_reg + 2'd1;
      end
      inc_reg <= inc;
      if (prev_ok && inc == 3'd0) begin
        if (idle_reg != STOP_CYCLES[STOP_W-1:0]) begin
          idle_reg <= idle_reg + 1'b1;
        end
        stopped_reg <= (idle_reg >= STOP_CYCLES - 1);
      end else begin
        idle_reg    <= {STOP_W{1'b0}};
        stopped_reg <= 1'b0;
      end
    end
    bin_prev_reg <= bin_sync;
  end

  assign rx_inc  = inc_reg;
  assign stopped = stopped_reg;

endmodule
