// Marettimo-PTP exchange timestamp difference

`include "mto_defs.vh"

module mto_exch_diff (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [             1:0] kill,
    input  wire                    s_valid,
    input  wire                    s_chan,
    input  wire                    s_late,
    input  wire                    s_kind,
    input  wire [            95:0] s_a,
    input  wire [            95:0] s_b,
    input  wire [            63:0] s_c1,
    input  wire [            63:0] s_c2,
    input  wire [`MTO_PSTEP_W-1:0] s_p,
    output wire                    m_valid,
    output wire                    m_chan,
    output wire                    m_late,
    output wire                    m_kind,
    output wire                    m_big,
    output wire [            63:0] m_x
);

  localparam [34:0] NS_ONE_SEC = 35'd1000000000;
  localparam [34:0] NS_TWO_SEC = 35'd2000000000;
  localparam [31:0] SEC_MAX = 32'h7FFF_FFFF;
  localparam [31:0] SEC_MIN = 32'h8000_0000;
  localparam KIND_SYNC = 1'b0;
  localparam PSTEP_W = `MTO_PSTEP_W;

  // Split operands {sec 48, ns 32, frac 16}
  wire [47:0] a_sec = s_a[95:48];
  wire [31:0] a_ns = s_a[47:16];
  wire [15:0] a_frac = s_a[15:0];
  wire [47:0] b_sec = s_b[95:48];
  wire [31:0] b_ns = s_b[47:16];
  wire [15:0] b_frac = s_b[15:0];

  // Subtract low seconds, nanoseconds and fractions
  wire [24:0] sec_lo_diff = {1'b0, a_sec[23:0]} - {1'b0, b_sec[23:0]};
  wire [32:0] ns_diff = {1'b0, a_ns} - {1'b0, b_ns};
  wire [16:0] frac_diff = {1'b0, a_frac} - {1'b0, b_frac};

  // Fold the pending step into the correction. C - Q takes -p for a Sync
  // pair and +p for a delay pair. The +1 of the negation rides in the free low
  // bit of the carry-save carry word.
  wire [63:0] p_ext = {{(64 - PSTEP_W) {s_p[PSTEP_W-1]}}, s_p};
  wire [63:0] q_opd = (s_kind == KIND_SYNC) ? ~p_ext : p_ext;
  wire [63:0] csa_sum = s_c1 ^ s_c2 ^ q_opd;
  wire [62:0] csa_maj = (s_c1[62:0] & s_c2[62:0]) | (s_c1[62:0] & q_opd[62:0]) |
                        (s_c2[62:0] & q_opd[62:0]);
  wire [63:0] csa_carry = {csa_maj, s_kind == KIND_SYNC};
  wire [32:0] corr_lo_sum = {1'b0, csa_sum[31:0]} + {1'b0, csa_carry[31:0]};

  reg s1_valid_reg;
  reg s1_chan_reg;
  reg s1_late_reg;
  reg s1_kind_reg;
  reg [23:0] s1_sec_lo_reg;
  reg s1_sec_borrow_reg;
  reg [23:0] s1_a_sec_hi_reg;
  reg [23:0] s1_b_sec_hi_reg;
  reg [32:0] s1_ns_diff_reg;
  reg [15:0] s1_frac_reg;
  reg s1_frac_borrow_reg;
  reg [32:0] s1_corr_lo_reg;
  reg [31:0] s1_corr_sum_hi_reg;
  reg [31:0] s1_corr_carry_hi_reg;

  // Drop the work of a channel that restarts, wherever it is
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s_valid && !kill[s_chan];
    end
    s1_chan_reg          <= s_chan;
    s1_late_reg          <= s_late;
    s1_kind_reg          <= s_kind;
    s1_sec_lo_reg        <= sec_lo_diff[23:0];
    s1_sec_borrow_reg    <= sec_lo_diff[24];
    s1_a_sec_hi_reg      <= a_sec[47:24];
    s1_b_sec_hi_reg      <= b_sec[47:24];
    s1_ns_diff_reg       <= ns_diff;
    s1_frac_reg          <= frac_diff[15:0];
    s1_frac_borrow_reg   <= frac_diff[16];
    s1_corr_lo_reg       <= corr_lo_sum;
    s1_corr_sum_hi_reg   <= csa_sum[63:32];
    s1_corr_carry_hi_reg <= csa_carry[63:32];
  end

  // Subtract high seconds, apply the fraction borrow
  wire [24:0] sec_hi_diff = {1'b0, s1_a_sec_hi_reg} - {1'b0, s1_b_sec_hi_reg} -
      {24'd0, s1_sec_borrow_reg};
  wire [33:0] ns_adj = {s1_ns_diff_reg[32], s1_ns_diff_reg} - {33'd0, s1_frac_borrow_reg};
  wire [31:0] corr_hi_sum = s1_corr_sum_hi_reg + s1_corr_carry_hi_reg + {31'd0, s1_corr_lo_reg[32]};

  reg s2_valid_reg;
  reg s2_chan_reg;
  reg s2_late_reg;
  reg s2_kind_reg;
  reg [48:0] s2_dsec_reg;
  reg [33:0] s2_ns_adj_reg;
  reg [15:0] s2_frac_reg;
  reg [63:0] s2_corr_reg;
  reg [31:0] s2_big_ns_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg && !kill[s1_chan_reg];
    end
    s2_chan_reg   <= s1_chan_reg;
    s2_late_reg   <= s1_late_reg;
    s2_kind_reg   <= s1_kind_reg;
    s2_dsec_reg   <= {sec_hi_diff, s1_sec_lo_reg};
    s2_ns_adj_reg <= ns_adj;
    s2_frac_reg   <= s1_frac_reg;
    s2_corr_reg   <= {corr_hi_sum, s1_corr_lo_reg[31:0]};
    s2_big_ns_reg <= s1_ns_diff_reg[31:0];
  end

  // Check the seconds range and fold seconds into nanoseconds
  wire        dsec_neg = s2_dsec_reg[48];
  wire        dsec_small = (s2_dsec_reg[48:2] == 47'd0) && (s2_dsec_reg[1:0] != 2'd3);
  wire        dsec_small_neg = (&s2_dsec_reg[48:2]) && s2_dsec_reg[1];
  wire        dsec_fits32 = (s2_dsec_reg[48:31] == 18'd0) || (&s2_dsec_reg[48:31]);
  reg  [34:0] sec_ns;
  reg  [31:0] big_sec;

  always @* begin
    case (s2_dsec_reg[2:0])
      3'b001:  sec_ns = NS_ONE_SEC;
      3'b010:  sec_ns = NS_TWO_SEC;
      3'b111:  sec_ns = -NS_ONE_SEC;
      3'b110:  sec_ns = -NS_TWO_SEC;
      default: sec_ns = 35'd0;
    endcase
    big_sec = s2_dsec_reg[31:0];
    if (!dsec_fits32) begin
      big_sec = dsec_neg ? SEC_MIN : SEC_MAX;
    end
  end

  wire [34:0] tot_ns = {s2_ns_adj_reg[33], s2_ns_adj_reg} + sec_ns;
  wire        big = !(dsec_small || dsec_small_neg);

  // Carry the seconds and nanoseconds of a big pair in x, which it leaves unused
  wire [63:0] d_next = big ? {big_sec, s2_big_ns_reg} : {{13{tot_ns[34]}}, tot_ns, s2_frac_reg};
  wire [63:0] corr_next = big ? 64'd0 : s2_corr_reg;

  reg         s3_valid_reg;
  reg         s3_chan_reg;
  reg         s3_late_reg;
  reg         s3_kind_reg;
  reg         s3_big_reg;
  reg  [63:0] s3_d_reg;
  reg  [63:0] s3_corr_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg && !kill[s2_chan_reg];
    end
    s3_chan_reg <= s2_chan_reg;
    s3_late_reg <= s2_late_reg;
    s3_kind_reg <= s2_kind_reg;
    s3_big_reg  <= big;
    s3_d_reg    <= d_next;
    s3_corr_reg <= corr_next;
  end

  // Subtract the correction, low half
  wire [32:0] x_lo_diff = {1'b0, s3_d_reg[31:0]} - {1'b0, s3_corr_reg[31:0]};

  reg         s4_valid_reg;
  reg         s4_chan_reg;
  reg         s4_late_reg;
  reg         s4_kind_reg;
  reg         s4_big_reg;
  reg  [31:0] s4_x_lo_reg;
  reg         s4_borrow_reg;
  reg  [31:0] s4_d_hi_reg;
  reg  [31:0] s4_corr_hi_reg;

  always @(posedge clk) begin
    if (rst) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg && !kill[s3_chan_reg];
    end
    s4_chan_reg    <= s3_chan_reg;
    s4_late_reg    <= s3_late_reg;
    s4_kind_reg    <= s3_kind_reg;
    s4_big_reg     <= s3_big_reg;
    s4_x_lo_reg    <= x_lo_diff[31:0];
    s4_borrow_reg  <= x_lo_diff[32];
    s4_d_hi_reg    <= s3_d_reg[63:32];
    s4_corr_hi_reg <= s3_corr_reg[63:32];
  end

  // Subtract the correction, high half
  wire [31:0] x_hi_diff = s4_d_hi_reg - s4_corr_hi_reg - {31'd0, s4_borrow_reg};

  reg s5_valid_reg;
  reg s5_chan_reg;
  reg s5_late_reg;
  reg s5_kind_reg;
  reg s5_big_reg;
  reg [63:0] s5_x_reg;

  always @(posedge clk) begin
    if (rst) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg && !kill[s4_chan_reg];
    end
    s5_chan_reg <= s4_chan_reg;
    s5_late_reg <= s4_late_reg;
    s5_kind_reg <= s4_kind_reg;
    s5_big_reg  <= s4_big_reg;
    s5_x_reg    <= {x_hi_diff, s4_x_lo_reg};
  end

  assign m_valid = s5_valid_reg;
  assign m_chan  = s5_chan_reg;
  assign m_late  = s5_late_reg;
  assign m_kind  = s5_kind_reg;
  assign m_big   = s5_big_reg;
  assign m_x     = s5_x_reg;

endmodule
