// Marettimo-PTP saturating counters

`include "mto_regmap.vh"

module mto_regs_cnt #(
    parameter NUM_PORTS = 4
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [16*NUM_PORTS-1:0] cnt_inc_port,
    input  wire [             7:0] cnt_inc_exch,
    input  wire                    rd_exch,
    input  wire [             2:0] rd_port,
    input  wire [             3:0] rd_index,
    output wire [            31:0] rd_data
);

  localparam MAX_PORTS = 8;
  localparam PORT_SLOTS = `MTO_RM_CNT_KCOUNT;
  localparam PORT_USED = 13;
  localparam EXCH_USED = `MTO_RM_XCNT_KCOUNT;

  wire [32*PORT_SLOTS*MAX_PORTS-1:0] port_counts;
  wire [           32*EXCH_USED-1:0] exch_counts;

  genvar p;
  genvar k;
  generate
    // Per-port counters, unused slots read as zero
    for (p = 0; p < MAX_PORTS; p = p + 1) begin : g_port
      for (k = 0; k < PORT_SLOTS; k = k + 1) begin : g_cnt
        if (p < NUM_PORTS && k < PORT_USED) begin : g_used
          reg  [31:0] count_reg;
          wire [31:0] count_next;
          wire        step;

          assign step       = cnt_inc_port[16*p+k] && !(&count_reg);
          assign count_next = step ? count_reg + 32'd1 : count_reg;

          always @(posedge clk) begin
            if (rst) begin
              count_reg <= 32'd0;
            end else begin
              count_reg <= count_next;
            end
          end

          assign port_counts[32*(PORT_SLOTS*p+k)+:32] = count_reg;
        end else begin : g_unused
          if (p < NUM_PORTS) begin : g_tied
            wire unused_inc = cnt_inc_port[16*p+k];
          end
          assign port_counts[32*(PORT_SLOTS*p+k)+:32] = 32'd0;
        end
      end
    end

    // Exchange counters
    for (k = 0; k < EXCH_USED; k = k + 1) begin : g_exch
      reg  [31:0] count_reg;
      wire [31:0] count_next;
      wire        step;

      assign step       = cnt_inc_exch[k] && !(&count_reg);
      assign count_next = step ? count_reg + 32'd1 : count_reg;

      always @(posedge clk) begin
        if (rst) begin
          count_reg <= 32'd0;
        end else begin
          count_reg <= count_next;
        end
      end

      assign exch_counts[32*k+:32] = count_reg;
    end
  endgenerate

  // Select one counter
  wire [31:0] port_word;
  wire [31:0] exch_word;

  assign port_word = port_counts[32*{rd_port, rd_index}+:32];
  assign exch_word = exch_counts[32*rd_index[2:0]+:32];
  assign rd_data   = rd_exch ? exch_word : port_word;

endmodule
