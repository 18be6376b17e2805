// Ethernet CRC-32 over 64-bit words

module mto_crc64 (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_valid,
    input  wire        s_first,
    input  wire        s_lane4,
    input  wire        s_last,
    input  wire [ 3:0] s_bytes,
    input  wire [63:0] s_data,
    output wire        m_valid,
    output wire [31:0] m_crc
);

  localparam [31:0] INIT = 32'hFFFF_FFFF;
  // Register value that four zero octets turn into INIT
  localparam [31:0] INIT_LANE4 = 32'h9226_F562;
  localparam [3:0] WORD_BYTES = 4'd8;
  localparam [3:0] HALF_BYTES = 4'd4;

  // Whole words
  reg  [31:0] run_reg;
  reg  [31:0] run_next;
  wire        lane4_first = s_first && s_lane4;

  // A frame that starts on lane 4 is fed as four zero octets ahead of its
  // data, from a start value that those octets turn into all ones.
  wire [31:0] crc_in = s_first ? (s_lane4 ? INIT_LANE4 : INIT) : run_reg;
  wire [63:0] data_in = lane4_first ? {s_data[63:32], 32'd0} : s_data;
  wire [31:0] word_crc;
  wire [31:0] half_crc;

  mto_crc_step #(
      .BYTES(8)
  ) u_word (
      .crc    (crc_in),
      .data   (data_in),
      .crc_out(word_crc)
  );

  mto_crc_step #(
      .BYTES(4)
  ) u_half (
      .crc    (crc_in),
      .data   (data_in[31:0]),
      .crc_out(half_crc)
  );

  // Last word, first four octets
  reg        tail_valid_reg;
  reg [31:0] tail_crc_reg;
  reg [23:0] tail_data_reg;
  reg [ 1:0] tail_bytes_reg;
  reg [31:0] tail_crc_next;
  reg [23:0] tail_data_next;
  reg [ 1:0] tail_bytes_next;

  always @(*) begin
    run_next = run_reg;
    if (s_valid && !s_last) begin
      run_next = word_crc;
    end

    if (s_bytes == WORD_BYTES) begin
      tail_crc_next   = word_crc;
      tail_data_next  = data_in[55:32];
      tail_bytes_next = 2'd0;
    end else if (s_bytes >= HALF_BYTES) begin
      tail_crc_next   = half_crc;
      tail_data_next  = data_in[55:32];
      tail_bytes_next = s_bytes[1:0];
    end else begin
      tail_crc_next   = crc_in;
      tail_data_next  = data_in[23:0];
      tail_bytes_next = s_bytes[1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tail_valid_reg <= 1'b0;
    end else begin
      tail_valid_reg <= s_valid && s_last;
    end
  end

  always @(posedge clk) begin
    run_reg <= run_next;
    if (s_valid && s_last) begin
      tail_crc_reg   <= tail_crc_next;
      tail_data_reg  <= tail_data_next;
      tail_bytes_reg <= tail_bytes_next;
    end
  end

  // Last word, remaining zero to three octets
  reg         done_valid_reg;
  reg  [31:0] done_crc_reg;
  reg  [31:0] final_crc;
  wire [31:0] one_crc;
  wire [31:0] two_crc;
  wire [31:0] three_crc;

  mto_crc_step #(
      .BYTES(1)
  ) u_one (
      .crc    (tail_crc_reg),
      .data   (tail_data_reg[7:0]),
      .crc_out(one_crc)
  );

  mto_crc_step #(
      .BYTES(2)
  ) u_two (
      .crc    (tail_crc_reg),
      .data   (tail_data_reg[15:0]),
      .crc_out(two_crc)
  );

  mto_crc_step #(
      .BYTES(3)
  ) u_three (
      .crc    (tail_crc_reg),
      .data   (tail_data_reg),
      .crc_out(three_crc)
  );

  always @(*) begin
    case (tail_bytes_reg)
      2'd1: final_crc = one_crc;
      2'd2: final_crc = two_crc;
      2'd3: final_crc = three_crc;
      default: final_crc = tail_crc_reg;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= tail_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (tail_valid_reg) begin
      done_crc_reg <= ~final_crc;
    end
  end

  assign m_valid = done_valid_reg;
  assign m_crc   = done_crc_reg;

endmodule
