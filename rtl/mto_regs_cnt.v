// Marettimo-PTP saturating counters

`include "mto_regmap.vh"

module mto_regs_cnt #(
    parameter NUM_PORTS = 4
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [16*NUM_PORTS-1:0] cnt_inc_port,
    input  wire [             9:0] cnt_inc_exch,
    input  wire [             9:0] cand_cnt_inc,
    input  wire                    cand_valid,
    input  wire                    rd_exch,
    input  wire                    rd_cand,
    input  wire [             2:0] rd_port,
    input  wire [             3:0] rd_index,
    output wire [            31:0] rd_data,
    output wire [             7:0] cand_count
);

  localparam MAX_PORTS = 8;
  localparam PORT_SLOTS = `MTO_RM_CNT_KCOUNT;
  localparam PORT_USED = 13;
  localparam EXCH_USED = `MTO_RM_XCNT_KCOUNT;
  localparam CAND_USED = `MTO_RM_CXCNT_KCOUNT;
  localparam EXCH_SLOTS = 16;
  localparam CXCNT_OFFSETS = 7;

  wire [32*PORT_SLOTS*MAX_PORTS-1:0] port_counts;
  wire [          32*EXCH_SLOTS-1:0] exch_counts;
  wire [          32*EXCH_SLOTS-1:0] cand_counts;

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

    // Candidate channel counters
    for (k = 0; k < CAND_USED; k = k + 1) begin : g_cand
      reg  [31:0] count_reg;
      wire [31:0] count_next;
      wire        step;

      assign step       = cand_cnt_inc[k] && !(&count_reg);
      assign count_next = step ? count_reg + 32'd1 : count_reg;

      always @(posedge clk) begin
        if (rst) begin
          count_reg <= 32'd0;
        end else begin
          count_reg <= count_next;
        end
      end

      assign cand_counts[32*k+:32] = count_reg;
    end

    // Slots past the last counter are never selected by a decoded read
    for (k = EXCH_USED; k < EXCH_SLOTS; k = k + 1) begin : g_exch_pad
      assign exch_counts[32*k+:32] = 32'd0;
    end
    for (k = CAND_USED; k < EXCH_SLOTS; k = k + 1) begin : g_cand_pad
      assign cand_counts[32*k+:32] = 32'd0;
    end
  endgenerate

  // Count accepted candidate offsets while the channel has one
  reg  [7:0] cand_count_reg;
  reg  [7:0] cand_count_next;
  wire       cand_offset;

  assign cand_offset = cand_cnt_inc[CXCNT_OFFSETS];

  always @* begin
    cand_count_next = cand_count_reg;
    if (cand_offset && !(&cand_count_reg)) begin
      cand_count_next = cand_count_reg + 8'd1;
    end else if (!cand_offset && !cand_valid) begin
      cand_count_next = 8'd0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cand_count_reg <= 8'd0;
    end else begin
      cand_count_reg <= cand_count_next;
    end
  end

  assign cand_count = cand_count_reg;

  // Select one counter
  wire [31:0] port_word;
  wire [31:0] exch_word;
  wire [31:0] cand_word;

  assign port_word = port_counts[32*{rd_port, rd_index}+:32];
  assign exch_word = exch_counts[32*rd_index+:32];
  assign cand_word = cand_counts[32*rd_index+:32];
  assign rd_data   = rd_cand ? cand_word : (rd_exch ? exch_word : port_word);

endmodule
