// Merge queue checker

`include "mto_defs.vh"

module mto_ddmtd_merge_chk (
    input logic       clk,
    input logic       rst,
    input logic [5:0] count,
    input logic       sfd_valid,
    input logic       arr_late,
    input logic       push,
    input logic       free_index,
    input logic [1:0] slot_valid,
    input logic [1:0] slot_hit,
    input logic [5:0] slot_base0,
    input logic [5:0] slot_base1
);

  localparam logic [5:0] AGE_MAX = 6'(`MTO_HIST_D + 2);

  // Items must arrive before their merge cycle
  a_not_late :
  assert property (@(posedge clk) disable iff (rst) sfd_valid |-> !arr_late)
  else $error("SFD item arrived after its merge cycle");

  // The queue never overflows
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
    push |-> !slot_valid[free_index] || slot_hit[free_index])
  else $error("merge queue overflow");

  // At most one item leaves per cycle
  a_one_hit :
  assert property (@(posedge clk) disable iff (rst) $onehot0(slot_hit))
  else $error("two queued items due in one cycle");

  // Every queued item leaves by its last merge cycle
  a_slot0_age :
  assert property (@(posedge clk) disable iff (rst) slot_valid[0] |-> 6'(count - slot_base0) <= AGE_MAX)
  else $error("queued item missed its merge cycle");

  a_slot1_age :
  assert property (@(posedge clk) disable iff (rst) slot_valid[1] |-> 6'(count - slot_base1) <= AGE_MAX)
  else $error("queued item missed its merge cycle");

endmodule

// Merged timestamp checker
module mto_ddmtd_merge_ts_chk (
    input logic                    clk,
    input logic                    rst,
    input logic [   `MTO_TS_W-1:0] hist_tod,
    input logic [  `MTO_GEN_W-1:0] hist_gen,
    input logic [`MTO_PSTEP_W-1:0] hist_pstep,
    input logic                    m_mts_valid,
    input logic [   `MTO_TS_W-1:0] m_mts_ts,
    input logic [  `MTO_GEN_W-1:0] m_mts_gen,
    input logic [`MTO_PSTEP_W-1:0] m_mts_pstep
);

  // hist_tod of cycle m + 16 is TOD(m), and the merged timestamp leaves in m + 22
  localparam int HIST_TO_OUT = 6;
  localparam longint SECOND = 64'd1_000_000_000 << 16;
  localparam longint PERIOD = 64'd167772;

  logic [`MTO_TS_W-1:0] tod_hist[HIST_TO_OUT];
  logic [`MTO_GEN_W-1:0] gen_hist[HIST_TO_OUT];
  logic [`MTO_PSTEP_W-1:0] pstep_hist[HIST_TO_OUT];
  int unsigned settle_cnt;

  always_ff @(posedge clk) begin
    if (rst) settle_cnt <= 0;
    else if (settle_cnt < HIST_TO_OUT) settle_cnt <= settle_cnt + 1;
    tod_hist[0]   <= hist_tod;
    gen_hist[0]   <= hist_gen;
    pstep_hist[0] <= hist_pstep;
    for (int k = 1; k < HIST_TO_OUT; k++) begin
      tod_hist[k]   <= tod_hist[k-1];
      gen_hist[k]   <= gen_hist[k-1];
      pstep_hist[k] <= pstep_hist[k-1];
    end
  end

  // Distance from TOD(m) to the merged timestamp, in 2^-16 ns
  function automatic longint ts_diff(input logic [`MTO_TS_W-1:0] a, input logic [`MTO_TS_W-1:0] b);
    longint sec = longint'(a[`MTO_TS_SEC]) - longint'(b[`MTO_TS_SEC]);
    return sec * SECOND + longint'(a[45:0]) - longint'(b[45:0]);
  endfunction

  logic [`MTO_TS_W-1:0] base_tod;
  longint ts_ofs;
  assign base_tod = tod_hist[HIST_TO_OUT-1];
  assign ts_ofs   = ts_diff(m_mts_ts, base_tod);

  // The generation and the pending step belong to the TOD the timestamp is formed from
  a_gen_with_tod :
  assert property (@(posedge clk) disable iff (rst)
      m_mts_valid && settle_cnt == HIST_TO_OUT |-> m_mts_gen == gen_hist[HIST_TO_OUT-1])
  else $error("merged generation %0d, TOD came with %0d", m_mts_gen, gen_hist[HIST_TO_OUT-1]);

  a_pstep_with_tod :
  assert property (@(posedge clk) disable iff (rst)
      m_mts_valid && settle_cnt == HIST_TO_OUT |-> m_mts_pstep == pstep_hist[HIST_TO_OUT-1])
  else $error("merged pending step %h, TOD came with %h", m_mts_pstep, pstep_hist[HIST_TO_OUT-1]);

  // The timestamp lies within one cycle after that TOD
  a_ts_in_cycle :
  assert property (@(posedge clk) disable iff (rst)
      m_mts_valid && settle_cnt == HIST_TO_OUT |-> ts_ofs >= 0 && ts_ofs <= PERIOD)
  else $error("merged timestamp %0d past the TOD of its cycle", ts_ofs);

endmodule

bind mto_ddmtd_merge mto_ddmtd_merge_ts_chk u_merge_ts_chk (
    .clk        (clk),
    .rst        (rst),
    .hist_tod   (hist_tod),
    .hist_gen   (hist_gen),
    .hist_pstep (hist_pstep),
    .m_mts_valid(m_mts_valid),
    .m_mts_ts   (m_mts_ts),
    .m_mts_gen  (m_mts_gen),
    .m_mts_pstep(m_mts_pstep)
);
