// Word synchronizer

module mto_sync_word #(
    parameter WIDTH = 32
) (
    input  wire             s_clk,
    input  wire             s_rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    input  wire             m_clk,
    input  wire             m_rst,
    output wire             m_valid,
    output wire [WIDTH-1:0] m_data
);

  localparam HOLD_W = 3;

  // Source side
  reg               req_reg;
  reg               req_next;
  reg  [ WIDTH-1:0] data_reg;
  reg  [HOLD_W-1:0] hold_reg;
  reg  [HOLD_W-1:0] hold_next;
  wire              ack_sync;
  wire              take = s_valid && s_ready;

  // Keep s_ready low for a few cycles after a source reset. A word cancelled
  // by the reset may still be captured by the destination, so its data must
  // not change underneath it.
  assign s_ready = !req_reg && !ack_sync && (hold_reg == {HOLD_W{1'b1}});

  always @(*) begin
    req_next  = req_reg;
    hold_next = hold_reg;
    if (hold_reg != {HOLD_W{1'b1}}) begin
      hold_next = hold_reg + 1'b1;
    end
    if (take) begin
      req_next = 1'b1;
    end else if (req_reg && ack_sync) begin
      req_next = 1'b0;
    end
  end

  always @(posedge s_clk) begin
    if (s_rst) begin
      req_reg  <= 1'b0;
      hold_reg <= {HOLD_W{1'b0}};
    end else begin
      req_reg  <= req_next;
      hold_reg <= hold_next;
    end
  end

  always @(posedge s_clk) begin
    if (take) begin
      data_reg <= s_data;
    end
  end

  // Destination side
  wire             req_sync;
  reg              ack_reg;
  reg              valid_reg;
  reg              valid_next;
  reg  [WIDTH-1:0] out_reg;

  // Leave the request synchronizer out of reset and let the acknowledge
  // follow it during m_rst. A word pending across a destination reset is then
  // acknowledged and dropped instead of being delivered twice. m_rst must be
  // held for at least three m_clk cycles to flush the synchronizer.
  mto_sync_bit u_req_sync (
      .clk(m_clk),
      .rst(1'b0),
      .d  (req_reg),
      .q  (req_sync)
  );

  always @(*) begin
    valid_next = !m_rst && req_sync && !ack_reg;
  end

  always @(posedge m_clk) begin
    if (m_rst) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge m_clk) begin
    ack_reg <= req_sync;
  end

  always @(posedge m_clk) begin
    if (valid_next) begin
      out_reg <= data_reg;
    end
  end

  mto_sync_bit u_ack_sync (
      .clk(s_clk),
      .rst(s_rst),
      .d  (ack_reg),
      .q  (ack_sync)
  );

  assign m_valid = valid_reg;
  assign m_data  = out_reg;

endmodule
