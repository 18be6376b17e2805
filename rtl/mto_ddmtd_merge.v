// Coarse-fine merge of one port

`include "mto_defs.vh"

module mto_ddmtd_merge (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [    `MTO_CCNT_W-1:0] count,
    input  wire                       s_sfd_valid,
    input  wire [    `MTO_CCNT_W-1:0] s_sfd_cnt_rise,
    input  wire [    `MTO_CCNT_W-1:0] s_sfd_cnt_fall,
    input  wire [     `MTO_TAG_W-1:0] s_sfd_tag,
    input  wire [  `MTO_TRK_PH_W-1:0] phase,
    input  wire [`MTO_TRK_RATE_W-1:0] rate,
    input  wire                       phase_ok,
    input  wire [      `MTO_TS_W-1:0] hist_tod,
    input  wire [     `MTO_GEN_W-1:0] hist_gen,
    input  wire [   `MTO_PSTEP_W-1:0] hist_pstep,
    output wire                       m_mts_valid,
    output wire [      `MTO_TS_W-1:0] m_mts_ts,
    output wire [     `MTO_GEN_W-1:0] m_mts_gen,
    output wire [   `MTO_PSTEP_W-1:0] m_mts_pstep,
    output wire                       m_mts_coarse,
    output wire [     `MTO_TAG_W-1:0] m_mts_tag
);

  localparam CW = `MTO_CCNT_W;
  localparam TAG_W = `MTO_TAG_W;
  localparam PHASE_W = `MTO_TRK_PH_W;
  localparam RATE_W = `MTO_TRK_RATE_W;
  localparam [CW-1:0] HIST_D1 = `MTO_HIST_D + 1;
  localparam [CW-1:0] HIST_D2 = `MTO_HIST_D + 2;
  localparam [1:0] C_MID = 2'd0;
  localparam [1:0] C_FALL = 2'd1;
  localparam [1:0] C_COARSE = 2'd2;
  localparam SLOTS = 2;
  // T / 2^16 ns per 2^-32 cycle, scaled by 2^40 (2^40 / 25600, rounded up)
  localparam [25:0] T_MULT = 26'd42949673;
  localparam [30:0] NS_WRAP = 31'd1_000_000_000;

  // Choose the counter from the tracked phase on arrival
  wire phase_mid = phase[PHASE_W-1] ^ phase[PHASE_W-2];
  wire [1:0] arr_class = !phase_ok ? C_COARSE : phase_mid ? C_MID : C_FALL;
  wire [CW-1:0] arr_base = (arr_class == C_FALL) ? s_sfd_cnt_fall : s_sfd_cnt_rise;
  wire arr_next = (arr_class == C_COARSE) || (arr_class == C_FALL && !phase[PHASE_W-1]);
  wire [CW-1:0] arr_cycle = arr_base + {{(CW - 1) {1'b0}}, arr_next};
  wire [CW-1:0] arr_age = count - arr_cycle;
  wire arr_late = arr_age >= HIST_D1;

  // Roll the phase back by 16 cycles and delay it and the history by one
  // more, so that the merge runs at cycle m + 17. The spare cycle lets an
  // item attributed to m - 1 near a core edge still arrive in time.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PHASE_W-1:0] phase_back = phase - {{(PHASE_W - RATE_W - 4) {rate[RATE_W-1]}}, rate, 4'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [31:0] back_reg;
  reg [`MTO_TS_W-1:0] hist_tod_reg;
  reg [`MTO_GEN_W-1:0] hist_gen_reg;
  reg [`MTO_PSTEP_W-1:0] hist_pstep_reg;

  always @(posedge clk) begin
    back_reg       <= phase_back[PHASE_W-1-:32];
    hist_tod_reg   <= hist_tod;
    hist_gen_reg   <= hist_gen;
    hist_pstep_reg <= hist_pstep;
  end

  reg     [SLOTS-1:0] slot_valid_reg;
  reg     [      1:0] slot_class_reg [0:SLOTS-1];
  reg     [   CW-1:0] slot_base_reg  [0:SLOTS-1];
  reg     [TAG_W-1:0] slot_tag_reg   [0:SLOTS-1];

  // Find the slot due in this cycle
  reg     [SLOTS-1:0] slot_hit;
  reg     [SLOTS-1:0] slot_clamp;
  reg     [   CW-1:0] slot_age;
  integer             i;
  always @* begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_age      = count - slot_base_reg[i];
      slot_hit[i]   = 1'b0;
      slot_clamp[i] = 1'b0;
      if (slot_valid_reg[i]) begin
        case (slot_class_reg[i])
          C_FALL: begin
            slot_hit[i]   = (slot_age == HIST_D1 && back_reg[31]) || slot_age == HIST_D2;
            slot_clamp[i] = slot_age == HIST_D2 && back_reg[31];
          end
          C_COARSE: slot_hit[i] = slot_age == HIST_D1 || slot_age == HIST_D2;
          default:  slot_hit[i] = slot_age == HIST_D1;
        endcase
      end
    end
  end

  wire hit = |slot_hit;
  wire hit_index = slot_hit[1];
  wire [1:0] hit_class = slot_class_reg[hit_index];
  wire [31:0]   hit_phase = (hit_class == C_COARSE) ? 32'h8000_0000 :
                            slot_clamp[hit_index] ? 32'd0 : back_reg;
  wire free_index = slot_valid_reg[0] && !slot_hit[0];
  wire push = s_sfd_valid && !arr_late && (!slot_valid_reg[free_index] || slot_hit[free_index]);

  // Queue the items until their cycle
  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg <= {SLOTS{1'b0}};
    end else begin
      slot_valid_reg <= slot_valid_reg & ~slot_hit;
      if (push) begin
        slot_valid_reg[free_index] <= 1'b1;
      end
    end
    if (push) begin
      slot_class_reg[free_index] <= arr_class;
      slot_base_reg[free_index]  <= arr_base;
      slot_tag_reg[free_index]   <= s_sfd_tag;
    end
  end

  // Latch phase and TOD of cycle m
  reg                    s1_valid_reg;
  reg [            31:0] s1_phase_reg;
  reg [   `MTO_TS_W-1:0] s1_tod_reg;
  reg [  `MTO_GEN_W-1:0] s1_gen_reg;
  reg [`MTO_PSTEP_W-1:0] s1_pstep_reg;
  reg [       TAG_W-1:0] s1_tag_reg;
  reg                    s1_coarse_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= hit;
    end
    s1_phase_reg  <= hit_phase;
    s1_tod_reg    <= hist_tod_reg;
    s1_gen_reg    <= hist_gen_reg;
    s1_pstep_reg  <= hist_pstep_reg;
    s1_tag_reg    <= slot_tag_reg[hit_index];
    s1_coarse_reg <= (hit_class == C_COARSE) || !phase_ok;
  end

  // Multiply phase by T in two halves
  reg                    s2_valid_reg;
  reg [            41:0] s2_prod_hi_reg;
  reg [            41:0] s2_prod_lo_reg;
  reg [   `MTO_TS_W-1:0] s2_tod_reg;
  reg [  `MTO_GEN_W-1:0] s2_gen_reg;
  reg [`MTO_PSTEP_W-1:0] s2_pstep_reg;
  reg [       TAG_W-1:0] s2_tag_reg;
  reg                    s2_coarse_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    s2_prod_hi_reg <= s1_phase_reg[31:16] * T_MULT;
    s2_prod_lo_reg <= s1_phase_reg[15:0] * T_MULT;
    s2_tod_reg     <= s1_tod_reg;
    s2_gen_reg     <= s1_gen_reg;
    s2_pstep_reg   <= s1_pstep_reg;
    s2_tag_reg     <= s1_tag_reg;
    s2_coarse_reg  <= s1_coarse_reg;
  end

  // Sum the halves, keeping 2^-16 ns
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            57:0] prod_sum = {s2_prod_hi_reg, 16'd0} + {16'd0, s2_prod_lo_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  reg                     s3_valid_reg;
  reg  [            17:0] s3_offset_reg;
  reg  [   `MTO_TS_W-1:0] s3_tod_reg;
  reg  [  `MTO_GEN_W-1:0] s3_gen_reg;
  reg  [`MTO_PSTEP_W-1:0] s3_pstep_reg;
  reg  [       TAG_W-1:0] s3_tag_reg;
  reg                     s3_coarse_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
    s3_offset_reg <= prod_sum[57:40];
    s3_tod_reg    <= s2_tod_reg;
    s3_gen_reg    <= s2_gen_reg;
    s3_pstep_reg  <= s2_pstep_reg;
    s3_tag_reg    <= s2_tag_reg;
    s3_coarse_reg <= s2_coarse_reg;
  end

  // Add the offset to ns and fraction
  wire [16:0] frac_sum = {1'b0, s3_tod_reg[`MTO_TS_FRAC]} + {1'b0, s3_offset_reg[15:0]};
  wire [30:0] ns_sum = {1'b0, s3_tod_reg[`MTO_TS_NS]} + {29'd0, s3_offset_reg[17:16]} +
                      {30'd0, frac_sum[16]};

  reg s4_valid_reg;
  reg [30:0] s4_ns_reg;
  reg [15:0] s4_frac_reg;
  reg [`MTO_SEC_W-1:0] s4_sec_reg;
  reg [`MTO_GEN_W-1:0] s4_gen_reg;
  reg [`MTO_PSTEP_W-1:0] s4_pstep_reg;
  reg [TAG_W-1:0] s4_tag_reg;
  reg s4_coarse_reg;

  always @(posedge clk) begin
    if (rst) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
    s4_ns_reg     <= ns_sum;
    s4_frac_reg   <= frac_sum[15:0];
    s4_sec_reg    <= s3_tod_reg[`MTO_TS_SEC];
    s4_gen_reg    <= s3_gen_reg;
    s4_pstep_reg  <= s3_pstep_reg;
    s4_tag_reg    <= s3_tag_reg;
    s4_coarse_reg <= s3_coarse_reg;
  end

  // Wrap ns into the seconds
  wire                    ns_wrap = s4_ns_reg >= NS_WRAP;
  wire [            29:0] ns_out = ns_wrap ? s4_ns_reg[29:0] - NS_WRAP[29:0] : s4_ns_reg[29:0];

  reg                     out_valid_reg;
  reg  [   `MTO_TS_W-1:0] out_ts_reg;
  reg  [  `MTO_GEN_W-1:0] out_gen_reg;
  reg  [`MTO_PSTEP_W-1:0] out_pstep_reg;
  reg  [       TAG_W-1:0] out_tag_reg;
  reg                     out_coarse_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= s4_valid_reg;
    end
    out_ts_reg     <= {s4_sec_reg + {47'd0, ns_wrap}, ns_out, s4_frac_reg};
    out_gen_reg    <= s4_gen_reg;
    out_pstep_reg  <= s4_pstep_reg;
    out_tag_reg    <= s4_tag_reg;
    out_coarse_reg <= s4_coarse_reg;
  end

  assign m_mts_valid  = out_valid_reg;
  assign m_mts_ts     = out_ts_reg;
  assign m_mts_gen    = out_gen_reg;
  assign m_mts_pstep  = out_pstep_reg;
  assign m_mts_coarse = out_coarse_reg;
  assign m_mts_tag    = out_tag_reg;

endmodule
