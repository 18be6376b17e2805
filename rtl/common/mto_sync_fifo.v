// Synchronous FIFO, first word fall through

module mto_sync_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 16
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH):0] level
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam LEVEL_W = ADDR_W + 1;
  localparam integer LAST = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST[ADDR_W-1:0];
  localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH[LEVEL_W-1:0];

  // The oldest entry sits in head_reg and the next one in the stage. Older
  // entries never wait in the RAM while the head or stage is empty, so the
  // output never bubbles behind the one-cycle RAM read.
  //
  // The RAM read data is used only in the cycle after the read, because the
  // register file macro does not hold it while read enable is low. A stage
  // entry that is not taken into the head in that cycle is copied into
  // stage_reg, which also takes entries that bypass the RAM.
  reg                head_valid_reg;
  reg                head_valid_next;
  reg  [  WIDTH-1:0] head_reg;
  reg                stage_valid_reg;
  reg                stage_valid_next;
  reg                stage_fresh_reg;
  reg  [  WIDTH-1:0] stage_reg;
  reg  [ ADDR_W-1:0] wr_ptr_reg;
  reg  [ ADDR_W-1:0] wr_ptr_next;
  reg  [ ADDR_W-1:0] rd_ptr_reg;
  reg  [ ADDR_W-1:0] rd_ptr_next;
  reg  [LEVEL_W-1:0] ram_level_reg;
  reg  [LEVEL_W-1:0] ram_level_next;
  reg  [LEVEL_W-1:0] level_reg;
  reg  [LEVEL_W-1:0] level_next;
  reg                head_load;
  reg                head_from_stage;
  reg                bypass_load;
  reg                stage_capture;
  reg                ram_write;
  reg                ram_read;
  wire [  WIDTH-1:0] ram_rd_data;
  wire [  WIDTH-1:0] stage_data = stage_fresh_reg ? ram_rd_data : stage_reg;

  wire               push = s_valid && s_ready;
  wire               pop = m_valid && m_ready;
  wire               ram_empty = (ram_level_reg == {LEVEL_W{1'b0}});

  assign s_ready = (level_reg != FULL_LEVEL);
  assign m_valid = head_valid_reg;
  assign m_data  = head_reg;
  assign level   = level_reg;

  always @(*) begin
    head_valid_next  = head_valid_reg && !pop;
    stage_valid_next = stage_valid_reg;
    head_load        = 1'b0;
    head_from_stage  = 1'b0;
    bypass_load      = 1'b0;
    ram_write        = 1'b0;
    ram_read         = 1'b0;

    // Refill the head from the stage, or from the input when nothing waits
    if (!head_valid_next) begin
      if (stage_valid_reg) begin
        head_load        = 1'b1;
        head_from_stage  = 1'b1;
        head_valid_next  = 1'b1;
        stage_valid_next = 1'b0;
      end else if (push) begin
        head_load       = 1'b1;
        head_valid_next = 1'b1;
      end
    end

    // Refill the stage from the RAM, or from the input when the RAM is empty
    if (!stage_valid_next) begin
      if (!ram_empty) begin
        ram_read         = 1'b1;
        stage_valid_next = 1'b1;
      end else if (push && !(head_load && !head_from_stage)) begin
        bypass_load      = 1'b1;
        stage_valid_next = 1'b1;
      end
    end

    // Keep RAM read data that the head did not take
    stage_capture = stage_fresh_reg && !head_from_stage;

    // Anything else goes to the RAM
    ram_write = push && !(head_load && !head_from_stage) && !bypass_load;

    wr_ptr_next = wr_ptr_reg;
    if (ram_write) begin
      wr_ptr_next = (wr_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end
    rd_ptr_next = rd_ptr_reg;
    if (ram_read) begin
      rd_ptr_next = (rd_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end
    ram_level_next = ram_level_reg + {{(LEVEL_W - 1) {1'b0}}, ram_write} -
        {{(LEVEL_W - 1) {1'b0}}, ram_read};
    level_next = level_reg + {{(LEVEL_W - 1) {1'b0}}, push} - {{(LEVEL_W - 1) {1'b0}}, pop};
  end

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg  <= 1'b0;
      stage_valid_reg <= 1'b0;
      stage_fresh_reg <= 1'b0;
      wr_ptr_reg      <= {ADDR_W{1'b0}};
      rd_ptr_reg      <= {ADDR_W{1'b0}};
      ram_level_reg   <= {LEVEL_W{1'b0}};
      level_reg       <= {LEVEL_W{1'b0}};
    end else begin
      head_valid_reg  <= head_valid_next;
      stage_valid_reg <= stage_valid_next;
      stage_fresh_reg <= ram_read;
      wr_ptr_reg      <= wr_ptr_next;
      rd_ptr_reg      <= rd_ptr_next;
      ram_level_reg   <= ram_level_next;
      level_reg       <= level_next;
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      head_reg <= head_from_stage ? stage_data : s_data;
    end
    if (bypass_load) begin
      stage_reg <= s_data;
    end else if (stage_capture) begin
      stage_reg <= ram_rd_data;
    end
  end

  mto_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

endmodule
