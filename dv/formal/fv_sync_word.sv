// Word synchronizer proof harness

module fv_sync_word #(
    parameter int WIDTH = 2
) (
    input logic             s_clk,
    input logic             s_rst,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_clk,
    input logic             m_rst
);

  localparam int CNT_W = 4;

  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;

  mto_sync_word #(
      .WIDTH(WIDTH)
  ) dut (
      .s_clk  (s_clk),
      .s_rst  (s_rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_clk  (m_clk),
      .m_rst  (m_rst),
      .m_valid(m_valid),
      .m_data (m_data)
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

  // Count words taken and delivered, and keep the last word taken
  wire take = s_valid && s_ready;

  logic [CNT_W-1:0] take_count;
  logic [CNT_W-1:0] give_count;
  logic [WIDTH-1:0] last_data;
  logic             s_run = 1'b0;
  logic             m_run = 1'b0;

  always_ff @(posedge s_clk) begin
    s_run <= !s_rst;
    if (s_rst) begin
      take_count <= '0;
    end else if (take) begin
      take_count <= take_count + 1'b1;
      last_data  <= s_data;
    end
  end

  always_ff @(posedge m_clk) begin
    m_run <= !m_rst;
    if (m_rst) give_count <= '0;
    else give_count <= give_count + CNT_W'(m_valid);
  end

  // Deliver each word once, unchanged and in order
  always_comb begin
    if (s_run && m_run) begin
      a_in_flight : assert (CNT_W'(take_count - give_count) <= 1);
      if (m_valid) begin
        a_give_taken : assert (CNT_W'(take_count - give_count) == 1);
        a_give_data : assert (m_data == last_data);
      end
    end
  end

  // Reach two words delivered back to back
  always_comb begin
    if (s_run && m_run) c_two : cover (give_count == 2 && m_valid);
  end

endmodule
