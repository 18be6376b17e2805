// DDMTD beat deglitcher

module mto_ddmtd_deglitch #(
    parameter LOG2N  = 14,
    parameter WIDE_W = 20
) (
    input  wire              hclk,
    input  wire              hrst,
    input  wire              level,
    input  wire [      15:0] win,
    input  wire [ LOG2N-1:0] count,
    input  wire [WIDE_W-1:0] count_wide,
    output wire              m_edge_valid,
    output wire [   LOG2N:0] m_edge_tag,
    output wire [  WIDE_W:0] m_edge_wide
);

  localparam [LOG2N-1:0] MOD = {LOG2N{1'b1}};
  localparam [LOG2N+1:0] MOD2 = {1'b0, MOD, 1'b0};
  localparam [1:0] S_LOW = 2'd0;
  localparam [1:0] S_ARMED = 2'd1;
  localparam [1:0] S_HIGH = 2'd2;

  reg  [       1:0] state_reg;
  reg  [       1:0] state_next;
  reg  [      15:0] run_reg;
  reg  [      15:0] run_next;
  reg               prev_reg;
  reg  [ LOG2N-1:0] first_reg;
  reg  [ LOG2N-1:0] first_next;
  reg  [ LOG2N-1:0] last_reg;
  reg  [ LOG2N-1:0] last_next;
  reg  [WIDE_W-1:0] first_wide_reg;
  reg  [WIDE_W-1:0] first_wide_next;
  reg  [WIDE_W-1:0] last_wide_reg;
  reg  [WIDE_W-1:0] last_wide_next;
  reg               done_reg;
  reg               done_next;

  wire [      15:0] run_inc = (run_reg == 16'hFFFF) ? run_reg : run_reg + 16'd1;

  // Arm on a long low run, then follow the rising transitions until the
  // level has stayed high for the window
  always @* begin
    state_next      = state_reg;
    run_next        = run_reg;
    first_next      = first_reg;
    last_next       = last_reg;
    first_wide_next = first_wide_reg;
    last_wide_next  = last_wide_reg;
    done_next       = 1'b0;
    case (state_reg)
      S_LOW: begin
        if (level) begin
          run_next = 16'd0;
        end else begin
          run_next = run_inc;
          if (run_inc >= win) begin
            state_next = S_ARMED;
          end
        end
      end
      S_ARMED: begin
        if (level) begin
          first_next      = count;
          last_next       = count;
          first_wide_next = count_wide;
          last_wide_next  = count_wide;
          run_next        = 16'd1;
          state_next      = S_HIGH;
          if (win <= 16'd1) begin
            done_next  = 1'b1;
            run_next   = 16'd0;
            state_next = S_LOW;
          end
        end
      end
      default: begin
        if (level) begin
          if (!prev_reg) begin
            last_next      = count;
            last_wide_next = count_wide;
            run_next       = 16'd1;
          end else begin
            run_next = run_inc;
          end
          if (run_next >= win) begin
            done_next  = 1'b1;
            run_next   = 16'd0;
            state_next = S_LOW;
          end
        end else begin
          run_next = 16'd0;
        end
      end
    endcase
  end

  always @(posedge hclk) begin
    if (hrst) begin
      state_reg <= S_LOW;
      run_reg   <= 16'd0;
      prev_reg  <= 1'b1;
      done_reg  <= 1'b0;
    end else begin
      state_reg <= state_next;
      run_reg   <= run_next;
      prev_reg  <= level;
      done_reg  <= done_next;
    end
    first_reg      <= first_next;
    last_reg       <= last_next;
    first_wide_reg <= first_wide_next;
    last_wide_reg  <= last_wide_next;
  end

  // Measure spread modulo 2^N - 1
  wire [LOG2N:0] spread_raw = {1'b0, last_reg} - {1'b0, first_reg};
  wire [LOG2N-1:0] spread     = spread_raw[LOG2N] ? spread_raw[LOG2N-1:0] - 1'b1 :
      spread_raw[LOG2N-1:0];

  reg mean_valid_reg;
  reg [LOG2N-1:0] spread_reg;
  reg [LOG2N:0] first2_reg;
  reg [WIDE_W:0] wide_sum_reg;

  always @(posedge hclk) begin
    if (hrst) begin
      mean_valid_reg <= 1'b0;
    end else begin
      mean_valid_reg <= done_reg;
    end
    spread_reg   <= spread;
    first2_reg   <= {first_reg, 1'b0};
    wide_sum_reg <= {1'b0, first_wide_reg} + {1'b0, last_wide_reg};
  end

  // Take mean of first and last transitions, in half helper cycles
  wire [LOG2N+1:0] mean_sum = {1'b0, first2_reg} + {2'b00, spread_reg};
  wire [LOG2N:0]   mean_mod = (mean_sum >= MOD2) ? mean_sum[LOG2N:0] - MOD2[LOG2N:0] :
      mean_sum[LOG2N:0];

  reg edge_valid_reg;
  reg [LOG2N:0] edge_tag_reg;
  reg [WIDE_W:0] edge_wide_reg;

  always @(posedge hclk) begin
    if (hrst) begin
      edge_valid_reg <= 1'b0;
    end else begin
      edge_valid_reg <= mean_valid_reg;
    end
    edge_tag_reg  <= mean_mod;
    edge_wide_reg <= wide_sum_reg;
  end

  assign m_edge_valid = edge_valid_reg;
  assign m_edge_tag   = edge_tag_reg;
  assign m_edge_wide  = edge_wide_reg;

endmodule
