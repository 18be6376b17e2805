// Asynchronous FIFO proof harness

module fv_async_fifo #(
    parameter int WIDTH      = 1,
    parameter int DEPTH_LOG2 = 2
) (
    input logic             s_clk,
    input logic             s_rst,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_clk,
    input logic             m_rst,
    input logic             m_ready,
    input logic             pick
);

  localparam int DEPTH = 1 << DEPTH_LOG2;
  localparam int PTR_W = DEPTH_LOG2 + 1;
  localparam int CNT_W = PTR_W + 1;

  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;
  logic             s_flush;
  logic             m_flush;

  mto_async_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) dut (
      .s_clk  (s_clk),
      .s_rst  (s_rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_clk  (m_clk),
      .m_rst  (m_rst),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .s_flush(s_flush),
      .m_flush(m_flush)
  );

  // Hold both resets until each clock has had three edges, then release
  // them for good
  logic [1:0] s_edges = 2'd0;
  logic [1:0] m_edges = 2'd0;

  always_ff @(posedge s_clk) if (s_edges != 2'd3) s_edges <= s_edges + 2'd1;
  always_ff @(posedge m_clk) if (m_edges != 2'd3) m_edges <= m_edges + 2'd1;

  always_comb begin
    assume (s_rst == (s_edges != 2'd3 || m_edges != 2'd3));
    assume (m_rst == (s_edges != 2'd3 || m_edges != 2'd3));
  end

  // Count words written and read
  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  logic [CNT_W-1:0] w_count;
  logic [CNT_W-1:0] r_count;

  always_ff @(posedge s_clk) begin
    if (s_rst) w_count <= '0;
    else w_count <= w_count + CNT_W'(push);
  end

  always_ff @(posedge m_clk) begin
    if (m_rst) r_count <= '0;
    else r_count <= r_count + CNT_W'(pop);
  end

  // Follow one word picked at random
  logic             track_reg;
  logic             done_reg;
  logic [CNT_W-1:0] track_index;
  logic [WIDTH-1:0] track_data;

  always_ff @(posedge s_clk) begin
    if (s_rst) begin
      track_reg <= 1'b0;
    end else if (push && pick && !track_reg) begin
      track_reg   <= 1'b1;
      track_index <= w_count;
      track_data  <= s_data;
    end
  end

  always_ff @(posedge m_clk) begin
    if (m_rst) done_reg <= 1'b0;
    else if (pop && track_reg && r_count == track_index) done_reg <= 1'b1;
  end

  // Keep the previous Gray pointers of each side
  logic [PTR_W-1:0] wgray_prev;
  logic [PTR_W-1:0] rgray_prev;
  logic             s_run = 1'b0;
  logic             m_run = 1'b0;

  always_ff @(posedge s_clk) begin
    wgray_prev <= dut.wgray_reg;
    s_run      <= !s_rst;
  end

  always_ff @(posedge m_clk) begin
    rgray_prev <= dut.rgray_reg;
    m_run      <= !m_rst;
  end

  function automatic logic onehot0(input logic [PTR_W-1:0] x);
    return (x & (x - 1'b1)) == '0;
  endfunction

  // Check the words and pointers
  always_comb begin
    if (s_run && m_run) begin
      // Nothing read that was not written, nothing held past the depth
      a_occupancy : assert (CNT_W'(w_count - r_count) <= DEPTH);

      // The picked word leaves once, unchanged and in its turn
      if (track_reg && !done_reg && m_valid && r_count == track_index)
        a_track_data : assert (m_data == track_data);
      if (!track_reg) a_track_order : assert (!done_reg);
    end
    if (s_run) a_wgray_step : assert (onehot0(dut.wgray_reg ^ wgray_prev));
    if (m_run) a_rgray_step : assert (onehot0(dut.rgray_reg ^ rgray_prev));
  end

  // Reach a full FIFO and the picked word's exit
  always_comb begin
    if (s_run && m_run) begin
      c_full : cover (dut.w_full && !s_flush);
      c_track_out : cover (track_reg && !done_reg && pop && r_count == track_index && w_count != track_index + 1);
    end
  end

endmodule
