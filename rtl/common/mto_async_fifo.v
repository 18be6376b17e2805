// Asynchronous FIFO with reset handshake

module mto_async_fifo #(
    parameter WIDTH      = 32,
    parameter DEPTH_LOG2 = 3
) (
    input  wire             s_clk,
    input  wire             s_rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    input  wire             m_clk,
    input  wire             m_rst,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire             s_flush,
    output wire             m_flush
);

  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam PTR_W = DEPTH_LOG2 + 1;
  localparam ACK_D = 4;
  localparam HOLD_W = 3;
  localparam [HOLD_W-1:0] HOLD_DONE = {HOLD_W{1'b1}};

  // Stop elaboration below four entries, where the full compare has no low
  // pointer bits. A missing module is used instead of $error, which is only
  // a warning in builds with -Wno-fatal.
  generate
    if (DEPTH_LOG2 < 2) begin : g_depth_unsupported
      mto_async_fifo_depth_log2_below_2_unsupported u_stop ();
    end
  endgenerate

  function [PTR_W-1:0] bin2gray;
    input [PTR_W-1:0] bin;
    begin
      bin2gray = bin ^ (bin >> 1);
    end
  endfunction

  reg  [ WIDTH-1:0] mem         [0:DEPTH-1];

  // Write side handshake
  reg               w_req_reg;
  reg               w_req_next;
  reg  [ ACK_D-1:0] w_ack_reg;
  reg  [HOLD_W-1:0] w_hold_reg;
  reg  [HOLD_W-1:0] w_hold_next;
  wire              r_req_sync;
  wire              r_ack_sync;
  wire              w_busy;

  // Read side handshake
  reg               r_req_reg;
  reg               r_req_next;
  reg  [ ACK_D-1:0] r_ack_reg;
  reg  [HOLD_W-1:0] r_hold_reg;
  reg  [HOLD_W-1:0] r_hold_next;
  wire              w_req_sync;
  wire              w_ack_sync;
  wire              r_busy;

  // Pointers
  reg  [ PTR_W-1:0] wbin_reg;
  reg  [ PTR_W-1:0] wbin_next;
  reg  [ PTR_W-1:0] wgray_reg;
  reg  [ PTR_W-1:0] rbin_reg;
  reg  [ PTR_W-1:0] rbin_next;
  reg  [ PTR_W-1:0] rgray_reg;
  wire [ PTR_W-1:0] wgray_sync;
  wire [ PTR_W-1:0] rgray_sync;

  // Cross the request and acknowledge levels through two flops and the
  // pointers through three. A reset zeroes a pointer in the same cycle as it
  // raises the request, so the far side always sees the request first and is
  // in flush before the pointer jump can reach its logic.
  mto_sync_bit u_w_req_sync (
      .clk(m_clk),
      .rst(m_rst),
      .d  (w_req_reg),
      .q  (w_req_sync)
  );

  mto_sync_bit u_w_ack_sync (
      .clk(m_clk),
      .rst(m_rst),
      .d  (w_ack_reg[ACK_D-1]),
      .q  (w_ack_sync)
  );

  mto_sync_bit u_r_req_sync (
      .clk(s_clk),
      .rst(s_rst),
      .d  (r_req_reg),
      .q  (r_req_sync)
  );

  mto_sync_bit u_r_ack_sync (
      .clk(s_clk),
      .rst(s_rst),
      .d  (r_ack_reg[ACK_D-1]),
      .q  (r_ack_sync)
  );

  genvar b;
  generate
    for (b = 0; b < PTR_W; b = b + 1) begin : g_ptr_sync
      mto_sync_bit #(
          .STAGES(3)
      ) u_wgray_sync (
          .clk(m_clk),
          .rst(m_rst),
          .d  (wgray_reg[b]),
          .q  (wgray_sync[b])
      );

      mto_sync_bit #(
          .STAGES(3)
      ) u_rgray_sync (
          .clk(s_clk),
          .rst(s_rst),
          .d  (rgray_reg[b]),
          .q  (rgray_sync[b])
      );
    end
  endgenerate

  // Flush write side on reset or handshake
  assign w_busy  = s_rst || w_req_reg || r_req_sync || (w_ack_reg != {ACK_D{1'b0}});
  assign s_flush = w_busy || (w_hold_reg != HOLD_DONE);

  wire w_full = (wgray_reg == {~rgray_sync[PTR_W-1:PTR_W-2], rgray_sync[PTR_W-3:0]});
  wire w_push = s_valid && s_ready;

  assign s_ready = !s_flush && !w_full;

  always @(*) begin
    w_req_next = w_req_reg;
    if (r_ack_sync) begin
      w_req_next = 1'b0;
    end

    // Stay in flush a few cycles after the handshake so that the read
    // pointer zeroed by the other side has crossed back before any write.
    w_hold_next = w_hold_reg;
    if (w_busy) begin
      w_hold_next = {HOLD_W{1'b0}};
    end else if (w_hold_reg != HOLD_DONE) begin
      w_hold_next = w_hold_reg + 1'b1;
    end

    wbin_next = wbin_reg + {{(PTR_W - 1) {1'b0}}, w_push};
    if (s_flush) begin
      wbin_next = {PTR_W{1'b0}};
    end
  end

  always @(posedge s_clk) begin
    if (s_rst) begin
      w_req_reg  <= 1'b1;
      w_ack_reg  <= {ACK_D{1'b0}};
      w_hold_reg <= {HOLD_W{1'b0}};
      wbin_reg   <= {PTR_W{1'b0}};
      wgray_reg  <= {PTR_W{1'b0}};
    end else begin
      w_req_reg  <= w_req_next;
      w_ack_reg  <= {w_ack_reg[ACK_D-2:0], r_req_sync};
      w_hold_reg <= w_hold_next;
      wbin_reg   <= wbin_next;
      wgray_reg  <= bin2gray(wbin_next);
    end
  end

  always @(posedge s_clk) begin
    if (w_push) begin
      mem[wbin_reg[DEPTH_LOG2-1:0]] <= s_data;
    end
  end

  // Flush read side on reset or handshake
  assign r_busy  = m_rst || r_req_reg || w_req_sync || (r_ack_reg != {ACK_D{1'b0}});
  assign m_flush = r_busy || (r_hold_reg != HOLD_DONE);

  wire r_empty = (rgray_reg == wgray_sync);
  wire r_pop = m_valid && m_ready;

  assign m_valid = !m_flush && !r_empty;
  assign m_data  = mem[rbin_reg[DEPTH_LOG2-1:0]];

  always @(*) begin
    r_req_next = r_req_reg;
    if (w_ack_sync) begin
      r_req_next = 1'b0;
    end

    r_hold_next = r_hold_reg;
    if (r_busy) begin
      r_hold_next = {HOLD_W{1'b0}};
    end else if (r_hold_reg != HOLD_DONE) begin
      r_hold_next = r_hold_reg + 1'b1;
    end

    rbin_next = rbin_reg + {{(PTR_W - 1) {1'b0}}, r_pop};
    if (m_flush) begin
      rbin_next = {PTR_W{1'b0}};
    end
  end

  always @(posedge m_clk) begin
    if (m_rst) begin
      r_req_reg  <= 1'b1;
      r_ack_reg  <= {ACK_D{1'b0}};
      r_hold_reg <= {HOLD_W{1'b0}};
      rbin_reg   <= {PTR_W{1'b0}};
      rgray_reg  <= {PTR_W{1'b0}};
    end else begin
      r_req_reg  <= r_req_next;
      r_ack_reg  <= {r_ack_reg[ACK_D-2:0], w_req_sync};
      r_hold_reg <= r_hold_next;
      rbin_reg   <= rbin_next;
      rgray_reg  <= bin2gray(rbin_next);
    end
  end

endmodule
