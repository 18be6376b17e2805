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
  localparam CXCNT_OFFSETS = 7;

  // One bank of 16 slots for every port, then the XCNT and CXCNT banks
  localparam EXCH_BANK = MAX_PORTS;
  localparam CAND_BANK = MAX_PORTS + 1;
  localparam BANKS = MAX_PORTS + 2;

  wire [PORT_SLOTS*BANKS-1:0]    bank_inc;
  wire [32*PORT_SLOTS*BANKS-1:0] bank_counts;

  // Gather the increment vectors
  assign bank_inc[PORT_SLOTS*EXCH_BANK+:2*PORT_SLOTS] = {
    {(PORT_SLOTS - CAND_USED) {1'b0}},
    cand_cnt_inc[CAND_USED-1:0],
    {(PORT_SLOTS - EXCH_USED) {1'b0}},
    cnt_inc_exch[EXCH_USED-1:0]
  };

  genvar b;
  genvar k;
  generate
    // Tie increments of absent ports low
    for (b = 0; b < MAX_PORTS; b = b + 1) begin : g_port_inc
      if (b < NUM_PORTS) begin : g_on
        assign bank_inc[PORT_SLOTS*b+:PORT_SLOTS] = cnt_inc_port[16*b+:16];
      end else begin : g_off
        assign bank_inc[PORT_SLOTS*b+:PORT_SLOTS] = {PORT_SLOTS{1'b0}};
      end
    end

    // Count events, unused slots read as zero
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      for (k = 0; k < PORT_SLOTS; k = k + 1) begin : g_cnt
        if ((b < NUM_PORTS && k < PORT_USED) ||
            (b == EXCH_BANK && k < EXCH_USED) ||
            (b == CAND_BANK && k < CAND_USED)) begin : g_used
          reg  [31:0] count_reg;
          wire [31:0] count_next;
          wire        step;

          assign step       = bank_inc[PORT_SLOTS*b+k] && !(&count_reg);
          assign count_next = step ? count_reg + 32'd1 : count_reg;

          always @(posedge clk) begin
            if (rst) begin
              count_reg <= 32'd0;
            end else begin
              count_reg <= count_next;
            end
          end

          assign bank_counts[32*(PORT_SLOTS*b+k)+:32] = count_reg;
        end else begin : g_unused
          wire unused_inc = bank_inc[PORT_SLOTS*b+k];
          assign bank_counts[32*(PORT_SLOTS*b+k)+:32] = 32'd0;
        end
      end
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
  wire [3:0] rd_bank;

  assign rd_bank = rd_cand ? CAND_BANK[3:0] : (rd_exch ? EXCH_BANK[3:0] : {1'b0, rd_port});
  assign rd_data = bank_counts[32*{rd_bank, rd_index}+:32];

endmodule
