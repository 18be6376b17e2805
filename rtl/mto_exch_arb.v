// Marettimo-PTP exchange difference arbiter

`include "mto_defs.vh"

module mto_exch_arb (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    cand_clear,
    input  wire                    s_ref_valid,
    input  wire                    s_ref_kind,
    input  wire [            95:0] s_ref_a,
    input  wire [            95:0] s_ref_b,
    input  wire [            63:0] s_ref_c1,
    input  wire [            63:0] s_ref_c2,
    input  wire [`MTO_PSTEP_W-1:0] s_ref_p,
    input  wire                    s_cand_valid,
    input  wire                    s_cand_kind,
    input  wire [            95:0] s_cand_a,
    input  wire [            95:0] s_cand_b,
    input  wire [            63:0] s_cand_c1,
    input  wire [            63:0] s_cand_c2,
    input  wire [`MTO_PSTEP_W-1:0] s_cand_p,
    output wire                    m_valid,
    output wire                    m_chan,
    output wire                    m_late,
    output wire                    m_kind,
    output wire [            95:0] m_a,
    output wire [            95:0] m_b,
    output wire [            63:0] m_c1,
    output wire [            63:0] m_c2,
    output wire [`MTO_PSTEP_W-1:0] m_p
);

  localparam CHAN_REF = 1'b0;
  localparam CHAN_CAND = 1'b1;

  // Hold a candidate pair for one cycle behind a reference pair
  //
  // Completing records of one channel are at least 4 cycles apart, so the
  // reference never asks in the cycle after, and the candidate's own pair
  // registers keep the waiting pair until then.
  reg wait_reg;

  always @(posedge clk) begin
    if (rst || cand_clear) begin
      wait_reg <= 1'b0;
    end else begin
      wait_reg <= s_ref_valid && s_cand_valid;
    end
  end

  // Give the reference every slot it asks for
  wire pick_ref = s_ref_valid;

  assign m_valid = s_ref_valid || s_cand_valid || wait_reg;
  assign m_chan  = pick_ref ? CHAN_REF : CHAN_CAND;
  assign m_late  = !pick_ref && wait_reg;
  assign m_kind  = pick_ref ? s_ref_kind : s_cand_kind;
  assign m_a     = pick_ref ? s_ref_a : s_cand_a;
  assign m_b     = pick_ref ? s_ref_b : s_cand_b;
  assign m_c1    = pick_ref ? s_ref_c1 : s_cand_c1;
  assign m_c2    = pick_ref ? s_ref_c2 : s_cand_c2;
  assign m_p     = pick_ref ? s_ref_p : s_cand_p;

endmodule
