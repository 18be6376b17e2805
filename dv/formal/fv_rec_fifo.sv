// Record FIFO proof harness

module fv_rec_fifo #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 8
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             pop,
    input logic             pick
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CNT_W = 6;

  logic [WIDTH-1:0] m_data;
  logic [      6:0] level;
  logic             seen_inc;
  logic             drop_inc;
  logic             read_inc;

  mto_rec_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk     (clk),
      .rst     (rst),
      .s_valid (s_valid),
      .s_data  (s_data),
      .pop     (pop),
      .m_data  (m_data),
      .level   (level),
      .seen_inc(seen_inc),
      .drop_inc(drop_inc),
      .read_inc(read_inc)
  );

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (rst);

  // Count records seen, read and dropped
  logic [CNT_W-1:0] seen_cnt;
  logic [CNT_W-1:0] read_cnt;
  logic [CNT_W-1:0] drop_cnt;

  always_ff @(posedge clk) begin
    if (rst) begin
      seen_cnt <= '0;
      read_cnt <= '0;
      drop_cnt <= '0;
    end else begin
      seen_cnt <= seen_cnt + CNT_W'(seen_inc);
      read_cnt <= read_cnt + CNT_W'(read_inc);
      drop_cnt <= drop_cnt + CNT_W'(drop_inc);
    end
  end

  // Internal FIFO state
  wire             push = dut.u_fifo.push;
  wire             fpop = dut.u_fifo.pop;
  wire             head_valid = dut.u_fifo.head_valid_reg;
  wire             stage_valid = dut.u_fifo.stage_valid_reg;
  wire [ADDR_W:0]  ram_level = dut.u_fifo.ram_level_reg;
  wire [ADDR_W-1:0] wr_ptr = dut.u_fifo.wr_ptr_reg;
  wire [ADDR_W-1:0] rd_ptr = dut.u_fifo.rd_ptr_reg;
  wire [WIDTH-1:0] head_data = dut.u_fifo.head_reg;
  wire [WIDTH-1:0] stage_data = dut.u_fifo.stage_data;

  // Follow one record picked at random from entry to exit
  logic             track_reg;
  logic             done_reg;
  logic [ADDR_W:0]  track_pos;
  logic [WIDTH-1:0] track_data;
  wire  [ADDR_W:0]  entry_pos = ADDR_W'(level) - (ADDR_W + 1)'(fpop);
  wire  [ADDR_W-1:0] ram_addr_raw = rd_ptr + ADDR_W'(track_pos - 2);
  wire  [ADDR_W-1:0] ram_addr = (ram_addr_raw >= DEPTH) ? ram_addr_raw - DEPTH : ram_addr_raw;

  always_ff @(posedge clk) begin
    if (rst) begin
      track_reg <= 1'b0;
      done_reg  <= 1'b0;
    end else if (!track_reg && !done_reg && push && pick) begin
      track_reg  <= 1'b1;
      track_pos  <= entry_pos;
      track_data <= s_data;
    end else if (track_reg && fpop) begin
      if (track_pos == 0) begin
        track_reg <= 1'b0;
        done_reg  <= 1'b1;
      end
      track_pos <= track_pos - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst && !first) begin
      // Records seen equal records read, dropped and held
      a_conserve : assert (seen_cnt == read_cnt + drop_cnt + CNT_W'(level));

      // No pop from an empty FIFO and no write to a full one
      a_pop_filled : assert (!fpop || level != 0);
      a_push_room : assert (!push || level < DEPTH);
      a_drop_full : assert (!drop_inc || level == DEPTH);
      a_level_range : assert (level <= DEPTH);
      a_read_is_pop : assert (read_inc == fpop);

      // The picked record leaves unchanged and in its turn
      if (track_reg) begin
        a_track_held : assert (track_pos < level);
        if (track_pos == 0) a_track_head : assert (head_data == track_data);
        if (track_pos == 1) a_track_stage : assert (stage_data == track_data);
        if (track_pos >= 2) a_track_ram : assert (dut.u_fifo.u_ram.g_flops.mem[ram_addr] == track_data);
        if (track_pos == 0 && pop) a_track_out : assert (m_data == track_data);
      end

      // Keep the head, stage and RAM in step with the level
      a_head_valid : assert (head_valid == (level != 0));
      a_stage_valid : assert (stage_valid == (level > 1));
      a_ram_level : assert (ram_level == ((level > 2) ? level - 2 : 0));
      a_ram_ptrs : assert (ADDR_W'(wr_ptr - rd_ptr) == ADDR_W'(ram_level) || ram_level == DEPTH);
    end
  end

  // Reach a full FIFO, a drop and the picked record's exit
  always_ff @(posedge clk) begin
    if (!rst) begin
      c_full : cover (level == DEPTH);
      c_drop : cover (drop_inc);
      c_track_out : cover (track_reg && track_pos == 0 && pop);
    end
  end

endmodule
