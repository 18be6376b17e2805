// Marettimo-PTP transmit path checker

`include "mto_defs.vh"

module mto_txts_chk (
    input logic                    clk,
    input logic                    rst,
    input logic [             1:0] sof_num_reg,
    input logic [             1:0] eof_num_reg,
    input logic [             3:0] held_reg,
    input logic [             1:0] slot_cnt_reg,
    input logic                    grant,
    input logic                    release_slot,
    input logic                    sof,
    input logic [             2:0] sof_lane,
    input logic [  `MTO_GEN_W-1:0] tod_la_gen,
    input logic [`MTO_PSTEP_W-1:0] tod_la_pstep,
    input logic                    m_rec_valid,
    input logic [  `MTO_TXR_W-1:0] m_rec,
    input logic [   `MTO_TS_W-1:0] wrap_ts,
    input logic                    sum_valid_reg,
    input logic                    commit,
    input logic                    norec_reg,
    input logic                    eof,
    input logic [  `MTO_PST_W-1:0] status,
    input logic                    event_msg,
    input logic                    rec_valid_next,
    input logic                    bad_next,
    input logic [             1:0] slot_quiet_reg,
    input logic                    cfg_one_step_norec,
    input logic                    rec_valid_reg,
    input logic [`MTO_LEVEL_W-1:0] fifo_level,
    input logic [             3:0] cnt_inc
);

  logic [1:0] open_cnt;
  logic [1:0] held_open;
  assign open_cnt = sof_num_reg - eof_num_reg;

  always_comb begin
    held_open = 2'd0;
    for (int k = 0; k < 3; k++) begin
      if (k < int'(open_cnt)) held_open += 2'(held_reg[2'(eof_num_reg+2'(k))]);
    end
  end

  // The parser ends every frame at its first control character, so at most
  // three frames are open and every end belongs to an open frame
  a_open_bound :
  assert property (@(posedge clk) disable iff (rst) !(sof && !eof && open_cnt == 2'd3))
  else $error("fourth frame opened");

  a_eof_open :
  assert property (@(posedge clk) disable iff (rst) eof |-> (open_cnt != 2'd0))
  else $error("frame end with no open frame");

  // Slots are held by open frames only, at most two
  a_slot_count :
  assert property (@(posedge clk) disable iff (rst) slot_cnt_reg == held_open && slot_cnt_reg <= 2'd2)
  else $error("slot count %0d, held by open frames %0d", slot_cnt_reg, held_open);

  a_grant_free :
  assert property (@(posedge clk) disable iff (rst)
      grant |-> (slot_cnt_reg != 2'd2 || release_slot));

  a_sof_lane :
  assert property (@(posedge clk) disable iff (rst) sof |-> (sof_lane == 3'd0 || sof_lane == 3'd4));

  // Timestamps stay inside the second
  a_slot_ns :
  assert property (@(posedge clk) disable iff (rst)
      sum_valid_reg |-> (wrap_ts[`MTO_TS_NS] < 30'd1_000_000_000));

  logic [`MTO_TS_W-1:0] rec_ts;
  assign rec_ts = m_rec[`MTO_TXR_TS];

  a_rec_ns :
  assert property (@(posedge clk) disable iff (rst)
      m_rec_valid |-> (rec_ts[`MTO_TS_NS] < 30'd1_000_000_000));

  // Keep the generation and pending step of every frame by its own count of
  // starts and ends, and compare each record with those of its frame
  logic [7:0] sof_cnt;
  logic [7:0] eof_cnt;
  logic [7:0] rec_frame;
  logic [`MTO_GEN_W-1:0] frame_gen[256];
  logic [`MTO_PSTEP_W-1:0] frame_pstep[256];

  always_ff @(posedge clk) begin
    if (rst) begin
      sof_cnt <= '0;
      eof_cnt <= '0;
    end else begin
      sof_cnt <= sof_cnt + 8'(sof);
      eof_cnt <= eof_cnt + 8'(eof);
    end
    if (sof) begin
      frame_gen[sof_cnt]   <= tod_la_gen;
      frame_pstep[sof_cnt] <= tod_la_pstep;
    end
    if (rec_valid_next) rec_frame <= eof_cnt;
  end

  a_rec_own_frame :
  assert property (@(posedge clk) disable iff (rst) m_rec_valid && !$past(
      rst
  ) |-> (m_rec[`MTO_TXR_GEN] == frame_gen[rec_frame] &&
         m_rec[`MTO_TXR_PSTEP] == frame_pstep[rec_frame]))
  else $error("record of frame %0d carries another frame's generation or pending step", rec_frame);

  // Records come only from frames holding a slot, and a frame without one is
  // counted as bad
  a_rec_held :
  assert property (@(posedge clk) disable iff (rst) rec_valid_next |-> release_slot);

  a_unheld_counted :
  assert property (@(posedge clk) disable iff (rst)
      (eof && open_cnt != 2'd0 && !held_reg[eof_num_reg]) |-> bad_next)
  else $error("frame without a slot not counted as bad");

  // Only the newest frame can be edited, and only when it holds a slot
  a_commit_held :
  assert property (@(posedge clk) disable iff (rst)
      commit |-> (open_cnt != 2'd0) && held_reg[2'(sof_num_reg-2'd1)])
  else $error("commit for a frame without a slot");

  // Only a commit with records switched off silences a slot
  for (genvar k = 0; k < 2; k++) begin : g_quiet
    a_quiet_from_commit :
    assert property (@(posedge clk) disable iff (rst) ($rose(
        slot_quiet_reg[k]
    ) && !$past(
        rst
    )) |-> $past(
        commit && norec_reg
    ));
  end

  // Follow the open frames in order, oldest in entry 0, each with its slot,
  // its edit and the norec value at its SOF
  localparam int OPEN_MAX = 3;

  logic [1:0] list_cnt;
  logic       list_held  [OPEN_MAX];
  logic       list_quiet [OPEN_MAX];
  logic       list_norec [OPEN_MAX];
  logic       kept_held  [OPEN_MAX];
  logic       kept_quiet [OPEN_MAX];
  logic       kept_norec [OPEN_MAX];
  logic       list_ends;
  logic [1:0] kept_cnt;
  logic [1:0] slots_used;

  always_comb begin
    list_ends = eof && list_cnt != 0;
    kept_cnt  = list_cnt - 2'(list_ends);
    for (int k = 0; k < OPEN_MAX; k++) begin
      kept_held[k]  = list_ends ? (k + 1 < OPEN_MAX ? list_held[k+1] : 1'b0) : list_held[k];
      kept_quiet[k] = list_ends ? (k + 1 < OPEN_MAX ? list_quiet[k+1] : 1'b0) : list_quiet[k];
      kept_norec[k] = list_ends ? (k + 1 < OPEN_MAX ? list_norec[k+1] : 1'b0) : list_norec[k];
    end
    slots_used = '0;
    for (int k = 0; k < OPEN_MAX; k++) if (k < kept_cnt && kept_held[k]) slots_used++;
  end

  // Count frames due a record at their end, and the record FIFO pulses
  logic        due;
  int unsigned due_cnt;
  int unsigned seen_cnt;
  int unsigned read_cnt;
  int unsigned drop_cnt;
  assign due = list_ends && list_held[0] && status == `MTO_PST_OK && event_msg && !list_quiet[0];

  always_ff @(posedge clk) begin
    if (rst) begin
      list_cnt <= '0;
      for (int k = 0; k < OPEN_MAX; k++) begin
        list_held[k]  <= 1'b0;
        list_quiet[k] <= 1'b0;
        list_norec[k] <= 1'b0;
      end
      due_cnt  <= 0;
      seen_cnt <= 0;
      read_cnt <= 0;
      drop_cnt <= 0;
    end else begin
      for (int k = 0; k < OPEN_MAX; k++) begin
        list_held[k]  <= kept_held[k];
        list_quiet[k] <= kept_quiet[k];
        list_norec[k] <= kept_norec[k];
      end
      if (commit && kept_cnt != 0 && kept_held[kept_cnt-1]) begin
        list_quiet[kept_cnt-1] <= kept_norec[kept_cnt-1];
      end
      if (sof) begin
        list_held[kept_cnt]  <= slots_used < 2;
        list_quiet[kept_cnt] <= 1'b0;
        list_norec[kept_cnt] <= cfg_one_step_norec;
      end
      list_cnt <= kept_cnt + 2'(sof);
      due_cnt  <= due_cnt + 32'(due);
      seen_cnt <= seen_cnt + 32'(cnt_inc[0]);
      drop_cnt <= drop_cnt + 32'(cnt_inc[1]);
      read_cnt <= read_cnt + 32'(cnt_inc[2]);
    end
  end

  // Frames due equal records read, dropped, held and in flight
  a_conserve :
  assert property (@(posedge clk) disable iff (rst)
      due_cnt == read_cnt + drop_cnt + 32'(fifo_level) + 32'(rec_valid_reg))
  else
    $error(
        "TX records: %0d due, %0d read, %0d dropped, %0d held, %0d in flight",
        due_cnt,
        read_cnt,
        drop_cnt,
        fifo_level,
        rec_valid_reg
    );

  a_offered :
  assert property (@(posedge clk) disable iff (rst) due_cnt == seen_cnt + 32'(rec_valid_reg))
  else $error("TX records: %0d due, %0d seen, %0d in flight", due_cnt, seen_cnt, rec_valid_reg);

  c_record_suppressed :
  cover property (@(posedge clk) disable iff (rst)
      eof && status == `MTO_PST_OK && event_msg && !rec_valid_next);

  c_no_slot :
  cover property (@(posedge clk) disable iff (rst) sof && !grant);

  c_three_open :
  cover property (@(posedge clk) disable iff (rst) open_cnt == 2'd3);

endmodule

module mto_txts_edit_chk (
    input logic        clk,
    input logic        rst,
    input logic [63:0] s_data,
    input logic [ 7:0] s_ctrl,
    input logic        s_sof,
    input logic        s_sof_lane4,
    input logic        cfg_one_step_en,
    input logic [63:0] m_data,
    input logic [ 7:0] m_ctrl,
    input logic        s_one_step,
    input logic [10:0] s_one_step_off,
    input logic        take,
    input logic        commit_now,
    input logic        front_cand_reg,
    input logic        front_open_reg,
    input logic        front_lane4_reg,
    input logic        front_en_reg,
    input logic        front_frame_reg,
    input logic [ 8:0] front_idx_reg,
    input logic [ 8:0] need_idx_reg,
    input logic [ 7:0] need_lanes_reg,
    input logic        commit_valid_reg,
    input logic        commit_frame_reg,
    input logic        edit_frame_reg,
    input logic        edit_open_reg,
    input logic        sof_edit,
    input logic        edit_active,
    input logic        edit_hit,
    input logic [11:0] edit_pos,
    input logic [11:0] job_base_reg,
    input logic        job_ipv4_reg,
    input logic [11:0] patch_pos,
    input logic [ 7:0] edit_lanes,
    input logic [63:0] fcs_bits,
    input logic        fix_fcs,
    input logic        new_crc_valid,
    input logic        crc_last,
    input logic        orig_crc_valid
);

  localparam int LAT = `MTO_TX_LAT;
  localparam int EDIT_TO_OUT = 4;
  localparam int PATCH_LAST = 45;
  localparam int ETH_PATCH_FIRST = 10;
  localparam logic [71:0] IDLE_WORD = {8'hFF, {8{`MTO_XGMII_IDLE}}};

  // The lookahead of the editor is worked out for this latency
  initial assert (LAT == 13);

  // Keep the input words, the lanes allowed to change and the cycles since the last reset
  int unsigned settle_cnt;
  logic [71:0] in_hist[LAT];
  logic [7:0] edit_hist[EDIT_TO_OUT];
  logic [7:0] fcs_lanes_reg;
  logic [7:0] fcs_lanes;

  always_comb begin
    for (int k = 0; k < 8; k++) fcs_lanes[k] = (fcs_bits[8*k+:8] != 8'd0);
  end

  always_ff @(posedge clk) begin
    if (rst) settle_cnt <= 0;
    else if (settle_cnt < LAT) settle_cnt <= settle_cnt + 1;
    in_hist[0] <= {s_ctrl, s_data};
    for (int k = 1; k < LAT; k++) in_hist[k] <= in_hist[k-1];
    edit_hist[0] <= edit_lanes;
    for (int k = 1; k < EDIT_TO_OUT; k++) edit_hist[k] <= edit_hist[k-1];
    fcs_lanes_reg <= fcs_lanes;
  end

  logic [71:0] in_word;
  logic [ 7:0] changed;
  logic [ 7:0] allowed;
  assign in_word = in_hist[LAT-1];
  assign allowed = edit_hist[EDIT_TO_OUT-1] | fcs_lanes_reg;

  always_comb begin
    for (int k = 0; k < 8; k++) changed[k] = (m_data[8*k+:8] != in_word[8*k+:8]);
  end

  // Every word leaves exactly MTO_TX_LAT cycles after it entered, and only
  // the lanes of the edit and of the FCS can change
  a_ctrl_latency :
  assert property (@(posedge clk) disable iff (rst) (settle_cnt == LAT) |-> (m_ctrl == in_word[71:64]));

  a_data_latency :
  assert property (@(posedge clk) disable iff (rst)
      (settle_cnt == LAT) |-> ((changed & ~allowed) == 8'd0));


  // Frame of each word on the delay line, from the parser's strobes alone.
  // Entry 1 is the word at stage 0, entry LAT the word at the output.
  localparam int EDIT_AT = 9;
  localparam int STROBE_AT = 4;
  localparam logic [11:0] POS_STOP = 12'd1024;

  function automatic logic [7:0] field_lanes(input logic [11:0] pos, input logic [10:0] off);
    logic signed [12:0] octet;
    for (int k = 0; k < 8; k++) begin
      octet = $signed({pos[11], pos}) + 13'(k) - $signed({2'b00, off});
      field_lanes[k] = (octet >= 8 && octet <= 15) || (octet >= 34 && octet <= 43) ||
          (off > 11'd22 && (octet == -2 || octet == -1));
    end
  endfunction

  function automatic logic legal_offset(input logic [10:0] off);
    return off == 11'd14 || off == 11'd18 || off == 11'd22 ||
        (off >= 11'd42 && off <= 11'd90 && off[1:0] == 2'd2);
  endfunction

  function automatic logic [11:0] pos_step(input logic [11:0] pos);
    return (pos[11] || !pos[10]) ? pos + 12'd8 : pos;
  endfunction

  logic        line_in        [1:LAT];
  logic [11:0] line_pos       [1:LAT];
  logic [ 3:0] line_tag       [1:LAT];
  logic        line_en        [1:LAT];
  logic        line_strobed   [1:LAT];
  logic [10:0] line_off       [1:LAT];
  logic [ 7:0] line_lanes     [1:LAT];
  logic        line_end       [1:LAT];
  logic [11:0] line_end_pos   [1:LAT];
  logic        strobed_next   [1:LAT];
  logic [10:0] off_next       [1:LAT];
  logic [ 7:0] fields         [1:LAT];

  logic        cur_open;
  logic [11:0] cur_pos;
  logic [ 3:0] cur_tag;
  logic        cur_lane4;
  logic        cur_en;
  logic        cur_strobed;
  logic [10:0] cur_off;

  logic [ 7:0] front_mask;
  logic [ 7:0] front_ctrl;
  logic [ 3:0] front_end_lane;

  // Describe the word at stage 0
  always_comb begin
    front_mask = (s_sof && s_sof_lane4) ? 8'hF0 : 8'hFF;
    front_ctrl = in_hist[0][71:64] & front_mask;
    front_end_lane = 4'd8;
    for (int k = 7; k >= 0; k--) if (front_ctrl[k]) front_end_lane = 4'(k);

    line_in[1] = s_sof || cur_open;
    line_pos[1] = s_sof ? (s_sof_lane4 ? -12'sd4 : 12'd0) : cur_pos;
    line_tag[1] = cur_tag + 4'(s_sof);
    line_en[1] = s_sof ? cfg_one_step_en : cur_en;
    line_strobed[1] = s_sof ? 1'b0 : cur_strobed;
    line_off[1] = cur_off;
    line_end[1] = line_in[1] && front_ctrl != 8'd0;
    line_end_pos[1] = line_pos[1] + 12'(front_end_lane);
    line_lanes[1] = line_in[1] ? front_mask & ~(8'hFF << front_end_lane) : 8'd0;
  end

  // Give a strobe to every word of the frame four words behind stage 0
  always_comb begin
    for (int k = 1; k <= LAT; k++) begin
      strobed_next[k] = line_strobed[k];
      off_next[k] = line_off[k];
      if (s_one_step && line_tag[k] == line_tag[STROBE_AT]) begin
        strobed_next[k] = 1'b1;
        off_next[k] = s_one_step_off;
      end
      fields[k] = (line_in[k] && line_strobed[k] && line_en[k]) ?
          field_lanes(line_pos[k], line_off[k]) & line_lanes[k] : 8'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cur_open    <= 1'b0;
      cur_pos     <= POS_STOP;
      cur_tag     <= '0;
      cur_lane4   <= 1'b0;
      cur_en      <= 1'b0;
      cur_strobed <= 1'b0;
      cur_off     <= '0;
      for (int k = 2; k <= LAT; k++) begin
        line_in[k]      <= 1'b0;
        line_pos[k]     <= POS_STOP;
        line_tag[k]     <= '0;
        line_en[k]      <= 1'b0;
        line_strobed[k] <= 1'b0;
        line_off[k]     <= '0;
        line_lanes[k]   <= '0;
        line_end[k]     <= 1'b0;
        line_end_pos[k] <= '0;
      end
    end else begin
      cur_open    <= line_in[1] && !line_end[1];
      cur_pos     <= pos_step(line_pos[1]);
      cur_tag     <= line_tag[1];
      cur_lane4   <= s_sof ? s_sof_lane4 : cur_lane4;
      cur_en      <= line_en[1];
      cur_strobed <= strobed_next[1];
      cur_off     <= off_next[1];
      for (int k = 2; k <= LAT; k++) begin
        line_in[k]      <= line_in[k-1];
        line_pos[k]     <= line_pos[k-1];
        line_tag[k]     <= line_tag[k-1];
        line_en[k]      <= line_en[k-1];
        line_strobed[k] <= strobed_next[k-1];
        line_off[k]     <= off_next[k-1];
        line_lanes[k]   <= line_lanes[k-1];
        line_end[k]     <= line_end[k-1];
        line_end_pos[k] <= line_end_pos[k-1];
      end
    end
  end

  // The parser starts a frame one word after a start character on lane 0 or
  // 4, and strobes once per frame, four words after header octet 15
  logic [71:0] start_word;
  logic start0;
  logic start4;
  logic signed [12:0] strobe_first;
  logic signed [12:0] strobe_octet;
  assign start_word = in_hist[1];
  assign start0 = start_word[64] && start_word[7:0] == `MTO_XGMII_START &&
      start_word[71:65] == 7'd0;
  assign start4 = start_word[68] && start_word[39:32] == `MTO_XGMII_START &&
      start_word[71:69] == 3'd0 && in_hist[0][67:64] == 4'd0;
  assign strobe_first = $signed({line_pos[STROBE_AT][11], line_pos[STROBE_AT]});
  assign strobe_octet = $signed({2'b00, s_one_step_off}) + 13'sd15;

  a_sof_start :
  assert property (@(posedge clk) disable iff (rst)
      (s_sof && settle_cnt >= 2) |-> (s_sof_lane4 ? start4 : start0));

  a_strobe_frame :
  assert property (@(posedge clk) disable iff (rst) s_one_step |->
      line_in[STROBE_AT] && !line_end[STROBE_AT] && !line_strobed[STROBE_AT] &&
      legal_offset(
      s_one_step_off
  ) && strobe_octet >= strobe_first && strobe_octet <= strobe_first + 13'sd7);

  // Find the four octets in front of a terminate character
  logic [ 15:0] window_ctrl;
  logic [127:0] window_data;
  logic [  7:0] fcs_window;
  assign window_ctrl = {in_hist[LAT-2][71:64], in_word[71:64]};
  assign window_data = {in_hist[LAT-2][63:0], in_word[63:0]};

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      fcs_window[k] = 1'b0;
      for (int j = 1; j <= 4; j++) begin
        if (window_ctrl[k+j] && window_data[8*(k+j)+:8] == `MTO_XGMII_TERM && !window_ctrl[k] &&
            ((window_ctrl >> (k + 1)) & ((16'd1 << (j - 1)) - 16'd1)) == 16'd0)
          fcs_window[k] = 1'b1;
      end
    end
  end

  // Only the fields of a strobed frame and the FCS change on the way out
  a_data_fields :
  assert property (@(posedge clk) disable iff (rst)
      (settle_cnt == LAT) |-> ((changed & ~fields[LAT] & ~fcs_window) == 8'd0))
  else
    $error(
        "octets %b changed outside the fields and the FCS", changed & ~fields[LAT] & ~fcs_window
    );

  a_edit_fields :
  assert property (@(posedge clk) disable iff (rst) (edit_lanes & ~fields[EDIT_AT]) == 8'd0)
  else $error("edit lanes %b outside the fields %b", edit_lanes, fields[EDIT_AT]);

  // Follow the frame of the edit values and of the commit
  logic        job_valid;
  logic [ 3:0] job_tag;
  logic [10:0] job_off;
  logic [ 3:0] commit_tag;
  logic [10:0] commit_off;

  always_ff @(posedge clk) begin
    if (rst) begin
      job_valid <= 1'b0;
    end else if (take) begin
      job_valid <= 1'b1;
      job_tag   <= cur_tag;
      job_off   <= s_one_step_off;
    end
    if (commit_now) begin
      commit_tag <= job_tag;
      commit_off <= job_off;
    end
  end

  logic [11:0] last_hdr;
  logic [11:0] last_octet;
  logic [11:0] front_word;
  logic [ 3:0] commit_lag;
  logic [ 3:0] commit_age;
  logic [ 3:0] job_age;
  logic [11:0] commit_hdr;
  logic [11:0] commit_last;
  logic [ 3:0] edit_age;
  assign last_hdr = {1'b0, cur_off} + 12'd47;
  assign last_octet = ((last_hdr > 12'd63) ? last_hdr : 12'd63) + (cur_lane4 ? 12'd4 : 12'd0);
  assign front_word = cur_pos + (cur_lane4 ? 12'd4 : 12'd0);
  assign commit_lag = commit_tag - line_tag[EDIT_AT+1];
  assign commit_age = cur_tag - commit_tag;
  assign job_age = cur_tag - job_tag;
  assign commit_hdr = {1'b0, commit_off} + 12'd47;
  assign commit_last = (commit_hdr > 12'd63) ? commit_hdr : 12'd63;
  assign edit_age = cur_tag - line_tag[EDIT_AT+1];

  // Editor state against the frames on the line
  a_front_state :
  assert property (@(posedge clk) disable iff (rst)
      front_open_reg == cur_open && front_lane4_reg == cur_lane4 && front_en_reg == cur_en &&
      front_frame_reg == cur_tag[0] && (!cur_strobed || legal_offset(
      cur_off
  )));

  a_front_idx :
  assert property (@(posedge clk) disable iff (rst) cur_pos <= 12'd1031 &&
      ((cur_pos[10] && !cur_pos[11]) ? front_idx_reg >= 9'd128 :
                                       {front_idx_reg, 3'b000} == front_word));

  a_edit_state :
  assert property (@(posedge clk) disable iff (rst)
      edit_frame_reg == line_tag[EDIT_AT+1][0] &&
      edit_open_reg == (line_in[EDIT_AT+1] && !line_end[EDIT_AT+1]) &&
      edit_pos == line_pos[EDIT_AT]);

  a_cand :
  assert property (@(posedge clk) disable iff (rst) front_cand_reg |->
      job_valid && job_tag == cur_tag && cur_strobed && cur_en && cur_off == job_off &&
      !(commit_valid_reg && commit_tag == cur_tag) &&
      need_idx_reg == last_octet[11:3] && need_lanes_reg == ~(8'hFE << last_octet[2:0]));

  a_job :
  assert property (@(posedge clk) disable iff (rst) job_valid |-> legal_offset(
      job_off
  ) && job_base_reg == {1'b0, job_off} - 12'd2 && job_ipv4_reg == (job_off > 11'd22));

  a_commit :
  assert property (@(posedge clk) disable iff (rst) commit_valid_reg |->
      job_valid && commit_frame_reg == commit_tag[0] && commit_lag <= 4'd1 &&
      commit_age <= edit_age && (commit_tag != cur_tag || cur_pos > commit_last) &&
      (job_tag == commit_tag ? job_off == commit_off : job_age < commit_age));

  for (genvar k = 1; k <= LAT; k++) begin : g_line
    a_line_offset :
    assert property (@(posedge clk) disable iff (rst) line_strobed[k] |-> legal_offset(
        line_off[k]
    ));

    a_job_frame :
    assert property (@(posedge clk) disable iff (rst) (front_cand_reg && line_tag[k] == job_tag) |->
        line_strobed[k] && line_en[k] && line_off[k] == job_off);

    a_commit_frame :
    assert property (@(posedge clk) disable iff (rst)
        (commit_valid_reg && line_tag[k] == commit_tag) |->
        line_strobed[k] && line_en[k] && line_off[k] == commit_off);

    a_commit_long :
    assert property (@(posedge clk) disable iff (rst)
        (commit_valid_reg && line_tag[k] == commit_tag && line_in[k] && line_end[k]) |->
        line_end_pos[k] >= 12'd64 && line_end_pos[k] >= {1'b0, commit_off} + 12'd48);

    if (k >= 2 && k <= EDIT_AT) begin : g_stale
      a_stale :
      assert property (@(posedge clk) disable iff (rst)
          (commit_valid_reg && job_tag != commit_tag && line_tag[k] == commit_tag && line_in[k]) |->
          field_lanes(
          line_pos[k], job_off
      ) == 8'd0);
    end
  end

  a_idle_in_reset :
  assert property (@(posedge clk) rst |=> ({m_ctrl, m_data} == IDLE_WORD));

  // Frame numbers at stage 0 and at the edit stage, wider than the parity
  // the design keeps
  logic [7:0] front_frames;
  logic [7:0] edit_frames;

  always_ff @(posedge clk) begin
    if (rst) begin
      front_frames <= '0;
      edit_frames  <= '0;
    end else begin
      front_frames <= front_frames + 8'(s_sof);
      edit_frames  <= edit_frames + 8'(sof_edit);
    end
  end

  // The header offset keeps the patch on four-octet chunks
  a_hdr_aligned :
  assert property (@(posedge clk) disable iff (rst) take |-> (s_one_step_off[1:0] == 2'd2));

  // The decision comes before the first edited octet of the frame reaches
  // the edit stage
  function automatic logic reached(input logic [11:0] pos, input logic [11:0] base,
                                   input logic ipv4);
    return $signed(pos + 12'd7) >= $signed(base + (ipv4 ? 12'd0 : 12'(ETH_PATCH_FIRST)));
  endfunction

  logic same_frame;
  logic patch_reached;
  logic patch_reached_new;
  assign same_frame = !sof_edit && (edit_frames == front_frames);
  assign patch_reached = reached(edit_pos, job_base_reg, job_ipv4_reg);
  assign patch_reached_new = reached(
      edit_pos, {1'b0, s_one_step_off} - 12'd2, s_one_step_off > 11'd22
  );

  a_commit_in_time :
  assert property (@(posedge clk) disable iff (rst)
      !(front_cand_reg && front_open_reg && same_frame && edit_active && patch_reached));

  a_strobe_before_patch :
  assert property (@(posedge clk) disable iff (rst)
      take |-> !(same_frame && edit_active && patch_reached_new));

  // A new candidate never replaces the edit values of a frame whose next
  // word still needs them
  logic signed [11:0] patch_at;
  assign patch_at = patch_pos;

  a_job_stable :
  assert property (@(posedge clk) disable iff (rst)
      take |-> !(edit_hit && (patch_at + 12'sd8 <= PATCH_LAST)));

  c_job_just_in_time :
  cover property (@(posedge clk) disable iff (rst) take && edit_hit && (patch_at <= PATCH_LAST));

  // The new CRC is ready when the word with the first FCS octet reaches the FCS stage
  a_fcs_has_crc :
  assert property (@(posedge clk) disable iff (rst) fix_fcs |-> new_crc_valid);

  a_crc_order :
  assert property (@(posedge clk) disable iff (rst) crc_last |-> ##2 orig_crc_valid);

  c_commit :
  cover property (@(posedge clk) disable iff (rst) commit_now);

  c_fcs_fixed :
  cover property (@(posedge clk) disable iff (rst) fix_fcs);

endmodule

bind mto_txts mto_txts_chk u_txts_chk (
    .clk               (clk),
    .rst               (rst),
    .sof_num_reg       (sof_num_reg),
    .eof_num_reg       (eof_num_reg),
    .held_reg          (held_reg),
    .slot_cnt_reg      (slot_cnt_reg),
    .grant             (grant),
    .release_slot      (release_slot),
    .sof               (sof),
    .sof_lane          (sof_lane),
    .tod_la_gen        (tod_la_gen),
    .tod_la_pstep      (tod_la_pstep),
    .m_rec_valid       (m_rec_valid),
    .m_rec             (m_rec),
    .wrap_ts           (wrap_ts),
    .sum_valid_reg     (sum_valid_reg),
    .commit            (commit),
    .norec_reg         (norec_reg),
    .eof               (eof),
    .status            (status),
    .event_msg         (event_msg),
    .rec_valid_next    (rec_valid_next),
    .bad_next          (bad_next),
    .slot_quiet_reg    (slot_quiet_reg),
    .cfg_one_step_norec(cfg_one_step_norec),
    .rec_valid_reg     (rec_valid_reg),
    .fifo_level        (fifo_level),
    .cnt_inc           (cnt_inc)
);

bind mto_txts_edit mto_txts_edit_chk u_txts_edit_chk (
    .clk             (clk),
    .rst             (rst),
    .s_data          (s_data),
    .s_ctrl          (s_ctrl),
    .s_sof           (s_sof),
    .s_sof_lane4     (s_sof_lane4),
    .cfg_one_step_en (cfg_one_step_en),
    .m_data          (m_data),
    .m_ctrl          (m_ctrl),
    .s_one_step      (s_one_step),
    .s_one_step_off  (s_one_step_off),
    .take            (take),
    .commit_now      (commit_now),
    .front_cand_reg  (front_cand_reg),
    .front_open_reg  (front_open_reg),
    .front_lane4_reg (front_lane4_reg),
    .front_en_reg    (front_en_reg),
    .front_frame_reg (front_frame_reg),
    .front_idx_reg   (front_idx_reg),
    .need_idx_reg    (need_idx_reg),
    .need_lanes_reg  (need_lanes_reg),
    .commit_valid_reg(commit_valid_reg),
    .commit_frame_reg(commit_frame_reg),
    .edit_frame_reg  (edit_frame_reg),
    .edit_open_reg   (edit_open_reg),
    .sof_edit        (sof_edit),
    .edit_active     (edit_active),
    .edit_hit        (edit_hit),
    .edit_pos        (edit_pos),
    .job_base_reg    (job_base_reg),
    .job_ipv4_reg    (job_ipv4_reg),
    .patch_pos       (patch_pos),
    .edit_lanes      (edit_lanes),
    .fcs_bits        (fcs_bits),
    .fix_fcs         (fix_fcs),
    .new_crc_valid   (new_crc_valid),
    .crc_last        (crc_last),
    .orig_crc_valid  (orig_crc_valid)
);
