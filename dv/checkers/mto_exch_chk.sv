// Marettimo-PTP exchange channel checker

module mto_exch_chk (
    input logic        clk,
    input logic        rst,
    input logic        clear,
    input logic        step,
    input logic        shift_valid,
    input logic        shift_write,
    input logic        dly_write,
    input logic        held_old,
    input logic        s_rx_valid,
    input logic        s_tx_valid,
    input logic        pair_valid,
    input logic        late_valid,
    input logic        aligned_valid,
    input logic [ 2:0] filtered_left,
    input logic        gate_in_valid,
    input logic        gate_st0_valid,
    input logic        gate_st1_valid,
    input logic        gate_st2_valid,
    input logic        dly_restart,
    input logic        ofs_restart,
    input logic        dly_outlier,
    input logic        ofs_outlier,
    input logic        ofs_valid,
    input logic [63:0] ofs,
    input logic [63:0] sts_ofs,
    input logic        sts_valid,
    input logic        epoch,
    input logic [15:0] cfg_exch_timeout,
    input logic [ 9:0] cnt_inc
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // Record streams
  a_rx_valid_known :
  assert property (!$isunknown(s_rx_valid));
  a_tx_valid_known :
  assert property (!$isunknown(s_tx_valid));

  // Completing records keep the filter and gates hazard free
  a_pair_spacing :
  assert property (disable iff (rst || clear)
    pair_valid |=> !pair_valid ##1 !pair_valid ##1 !pair_valid)
  else $error("mto_exch: completing records less than 4 cycles apart");

  // A generation change keeps its five cycles free of completing records, so the
  // shift of mpd_f finds the filter slot empty and every reader sees it
  a_step_slot :
  assert property (step |-> ##2 !pair_valid [* 5])
  else $error("mto_exch: completing record within five cycles of a generation change");
  a_step_spacing :
  assert property (step |=> !step [* 13])
  else $error("mto_exch: generation changes less than 14 cycles apart");
  a_shift_empty :
  assert property (shift_valid |-> !gate_st1_valid);
  a_shift_alone :
  assert property (!(shift_write && dly_write));

  // A restart clears the retired Sync
  a_clear_old :
  assert property (clear |=> !held_old);

  // A difference that waited for the shared pipeline never meets the one
  // held for alignment, so the gate gets one sample at a time in order
  a_late_alone :
  assert property (!(late_valid && aligned_valid))
  else $error("mto_exch: two differences reach one gate together");

  // Gate stages never hold two samples that share state
  a_gate_spacing :
  assert property (gate_in_valid |-> !(gate_st0_valid || gate_st1_valid || gate_st2_valid));

  // No filtered increment is lost
  a_backlog :
  assert property (filtered_left <= 3'd3);

  // Increments from the two gates never collide
  a_restart_once :
  assert property (!(dly_restart && ofs_restart));
  a_outlier_once :
  assert property (!(dly_outlier && ofs_outlier));

  // Offsets to the servo
  a_ofs_counted :
  assert property (ofs_valid == cnt_inc[7]);
  a_ofs_status :
  assert property (ofs_valid |-> (sts_ofs == ofs));
  a_ofs_known :
  assert property (ofs_valid |-> !$isunknown(ofs));
  a_cnt_known :
  assert property (!$isunknown(cnt_inc) && !$isunknown(ofs_valid) && !$isunknown(sts_valid));

  // Valid status follows the accepted offsets
  a_valid_with_ofs :
  assert property (ofs_valid |-> sts_valid);
  a_valid_rises_with_ofs :
  assert property ($rose(sts_valid) |-> ofs_valid ||
                   ($past(cfg_exch_timeout) != $past(cfg_exch_timeout, 2)));

  // Valid status falls at a restart, an epoch or a new EXCH_TIMEOUT
  a_valid_falls_for_cause :
  assert property ($fell(sts_valid) |-> $past(clear) || $past(epoch, 2) ||
                   ($past(cfg_exch_timeout) != $past(cfg_exch_timeout, 2)));

  // A restart silences the channel from the next cycle
  a_clear_quiet :
  assert property (clear |=> (cnt_inc == 10'd0) && !ofs_valid && !sts_valid);

endmodule

module mto_exch_dreq_chk #(
    parameter int ENTRIES = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       clear,
    input logic                       epoch,
    input logic                       s_req_valid,
    input logic                       s_resp_valid,
    input logic [        ENTRIES-1:0] valid_reg,
    input logic [     ENTRIES*16-1:0] seq_reg,
    input logic [ENTRIES*ENTRIES-1:0] older_reg,
    input logic [        ENTRIES-1:0] resp_hit,
    input logic [        ENTRIES-1:0] req_hit,
    input logic [        ENTRIES-1:0] expire,
    input logic [        ENTRIES-1:0] write,
    input logic                       evict,
    input logic [                2:0] expire_sum,
    input logic [                2:0] expire_left,
    input logic                       retire,
    input logic [        ENTRIES-1:0] old_reg,
    input logic                       m_hit,
    input logic                       m_match,
    input logic                       evict_inc,
    input logic                       expire_inc
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  function automatic bit seq_unique(input logic [ENTRIES-1:0] valid,
                                    input logic [ENTRIES*16-1:0] seq);
    for (int i = 0; i < ENTRIES; i++)
    for (int j = i + 1; j < ENTRIES; j++)
    if (valid[i] && valid[j] && (seq[16*i+:16] == seq[16*j+:16])) return 0;
    return 1;
  endfunction

  // Strict total order: antisymmetric, complete and transitive
  function automatic bit order_ok(input logic [ENTRIES*ENTRIES-1:0] older);
    for (int i = 0; i < ENTRIES; i++)
    for (int j = 0; j < ENTRIES; j++) begin
      if (i == j) continue;
      if (older[ENTRIES*i+j] == older[ENTRIES*j+i]) return 0;
      for (int k = 0; k < ENTRIES; k++)
      if (k != i && k != j && older[ENTRIES*i+j] && older[ENTRIES*j+k] && !older[ENTRIES*i+k])
        return 0;
    end
    return 1;
  endfunction

  // Table contents
  a_seq_unique :
  assert property (seq_unique(valid_reg, seq_reg))
  else $error("mto_exch_dreq: two valid entries share a sequenceId");
  a_order :
  assert property (order_ok(older_reg))
  else $error("mto_exch_dreq: write order is not a total order");
  a_known :
  assert property (!$isunknown(valid_reg) && !$isunknown(older_reg));

  // One entry per record
  a_resp_onehot :
  assert property ($onehot0(resp_hit));
  a_req_onehot :
  assert property ($onehot0(req_hit));
  a_write_onehot :
  assert property ($onehot0(write));
  a_write_with_req :
  assert property ((write != '0) == s_req_valid);
  a_hit :
  assert property (m_hit == (resp_hit != '0));
  a_match :
  assert property (m_match == ((resp_hit & ~old_reg) != '0));
  a_match_hit :
  assert property (m_match |-> m_hit);

  // A generation change retires every entry, a Delay_Req makes its entry current
  a_retire_all :
  assert property (disable iff (rst || clear) retire |=> (old_reg == '1));
  a_write_current :
  assert property (disable iff (rst || clear) !retire |=> ((old_reg & $past(write)) == '0));

  // Eviction only from a full table that nothing releases
  a_evict_full :
  assert property (evict |-> (&valid_reg) && (resp_hit == '0) && (expire == '0) && (req_hit == '0));
  a_evict_oldest :
  assert property (evict |-> $onehot(write));

  // Expiry only at an epoch, never of a matched entry
  a_expire_epoch :
  assert property ((expire != '0) |-> epoch);
  a_expire_not_matched :
  assert property ((expire & resp_hit) == '0);

  // Counts stay bounded, so every expiry is emitted within four cycles
  a_expire_sum :
  assert property (expire_sum <= 3'd4);
  a_expire_backlog :
  assert property (expire_left <= 3'd3);

  // A restart empties the table without counting
  a_clear_empty :
  assert property (clear |=> (valid_reg == '0) && !evict_inc && !expire_inc);

endmodule

module mto_exch_arb_chk (
    input logic clk,
    input logic rst,
    input logic cand_clear,
    input logic wait_reg,
    input logic s_ref_valid,
    input logic s_cand_valid,
    input logic m_valid,
    input logic m_chan,
    input logic m_late
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // A candidate pair waits at most one cycle, and no pair of either channel
  // arrives while it waits, so none is lost or overtaken
  a_wait_bound :
  assert property (wait_reg |-> !s_ref_valid && !s_cand_valid)
  else $error("mto_exch_arb: pair arrived while a candidate pair waits");
  a_wait_issued :
  assert property (wait_reg |-> m_valid && m_chan && m_late);
  a_ref_first :
  assert property (s_ref_valid |-> m_valid && !m_chan && !m_late);
  a_wait_set :
  assert property (disable iff (rst || cand_clear) s_ref_valid && s_cand_valid |=> wait_reg);

endmodule

bind mto_exch_arb mto_exch_arb_chk u_arb_chk (
    .clk         (clk),
    .rst         (rst),
    .cand_clear  (cand_clear),
    .wait_reg    (wait_reg),
    .s_ref_valid (s_ref_valid),
    .s_cand_valid(s_cand_valid),
    .m_valid     (m_valid),
    .m_chan      (m_chan),
    .m_late      (m_late)
);

bind mto_exch_chan mto_exch_chk u_exch_chk (
    .clk             (clk),
    .rst             (rst),
    .clear           (clear),
    .step            (step),
    .shift_valid     (u_gate.s_shift_valid),
    .shift_write     (u_gate.e2_shift_reg),
    .dly_write       (u_gate.e2_seed_reg || u_gate.e2_filt_reg),
    .held_old        (held_sync_old_reg),
    .s_rx_valid      (s_rx_used),
    .s_tx_valid      (s_tx_used),
    .pair_valid      (pair_valid_reg),
    .late_valid      (late_valid),
    .aligned_valid   (diff_valid_reg),
    .filtered_left   (filtered_left),
    .gate_in_valid   (u_gate.pre2_valid_reg),
    .gate_st0_valid  (u_gate.e0_valid_reg),
    .gate_st1_valid  (u_gate.e1_valid_reg),
    .gate_st2_valid  (u_gate.e2_valid_reg),
    .dly_restart     (u_gate.dly_restart_reg),
    .ofs_restart     (u_gate.ofs_restart_reg),
    .dly_outlier     (dly_outlier),
    .ofs_outlier     (ofs_outlier),
    .ofs_valid       (m_ofs_valid),
    .ofs             (m_ofs),
    .sts_ofs         (sts_ofs),
    .sts_valid       (sts_valid),
    .epoch           (epoch),
    .cfg_exch_timeout(cfg_exch_timeout),
    .cnt_inc         (cnt_inc)
);

bind mto_exch_dreq mto_exch_dreq_chk u_dreq_chk (
    .clk         (clk),
    .rst         (rst),
    .clear       (clear),
    .epoch       (epoch),
    .s_req_valid (s_req_valid),
    .s_resp_valid(s_resp_valid),
    .valid_reg   (valid_reg),
    .seq_reg     (seq_reg),
    .older_reg   (older_reg),
    .resp_hit    (resp_hit),
    .req_hit     (req_hit),
    .expire      (expire),
    .write       (write),
    .evict       (evict),
    .expire_sum  (expire_sum),
    .expire_left (expire_left),
    .retire      (retire),
    .old_reg     (old_reg),
    .m_hit       (m_hit),
    .m_match     (m_match),
    .evict_inc   (evict_inc),
    .expire_inc  (expire_inc)
);
