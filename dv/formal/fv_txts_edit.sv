// One-step editor proof harness

`include "mto_defs.vh"

module fv_txts_edit (
    input logic                 clk,
    input logic                 rst,
    input logic [         63:0] s_data,
    input logic [          7:0] s_ctrl,
    input logic                 s_sof,
    input logic                 s_sof_lane4,
    input logic                 s_one_step,
    input logic [         10:0] s_one_step_off,
    input logic [         63:0] s_one_step_corr,
    input logic [`MTO_TS_W-1:0] s_ts,
    input logic                 cfg_one_step_en
);

  localparam int LAT = `MTO_TX_LAT;
  localparam int EDIT_AT = 9;
  localparam int STROBE_AT = 4;
  localparam logic [7:0] TERM = `MTO_XGMII_TERM;
  localparam logic [7:0] START = `MTO_XGMII_START;
  localparam logic [11:0] POS_STOP = 12'd1024;

  logic [63:0] m_data;
  logic [ 7:0] m_ctrl;

  mto_txts_edit dut (
      .clk            (clk),
      .rst            (rst),
      .s_data         (s_data),
      .s_ctrl         (s_ctrl),
      .s_sof          (s_sof),
      .s_sof_lane4    (s_sof_lane4),
      .s_one_step     (s_one_step),
      .s_one_step_off (s_one_step_off),
      .s_one_step_corr(s_one_step_corr),
      .s_ts           (s_ts),
      .cfg_one_step_en(cfg_one_step_en),
      .m_data         (m_data),
      .m_ctrl         (m_ctrl),
      .m_commit       ()
  );

  // Lanes of a word that hold the edited header fields of a frame whose PTP
  // header starts at offset off, the word starting at frame octet pos
  function automatic logic [7:0] field_lanes(input logic [11:0] pos, input logic [10:0] off);
    logic signed [12:0] octet;
    for (int k = 0; k < 8; k++) begin
      octet = $signed({pos[11], pos}) + 13'(k) - $signed({2'b00, off});
      field_lanes[k] = (octet >= 8 && octet <= 15) || (octet >= 34 && octet <= 43) ||
          (off > 11'd22 && (octet == -2 || octet == -1));
    end
  endfunction

  // Header offsets the parser gives with a one-step strobe
  function automatic logic legal_offset(input logic [10:0] off);
    return off == 11'd14 || off == 11'd18 || off == 11'd22 ||
        (off >= 11'd42 && off <= 11'd90 && off[1:0] == 2'd2);
  endfunction

  function automatic logic [11:0] pos_step(input logic [11:0] pos);
    return (pos[11] || !pos[10]) ? pos + 12'd8 : pos;
  endfunction

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  // Count cycles out of reset
  logic [4:0] run;
  always_ff @(posedge clk) begin
    if (rst) run <= '0;
    else if (run != 5'd31) run <= run + 1'b1;
  end

  // Keep the input words
  logic [71:0] in_line[1:LAT];

  always_ff @(posedge clk) begin
    in_line[1] <= {s_ctrl, s_data};
    for (int k = 2; k <= LAT; k++) in_line[k] <= in_line[k-1];
  end

  // Frame of each word on the line, from the parser's strobes. Entry 1 is
  // the word at the editor's stage 0.
  logic        line_in        [1:LAT];
  logic        line_sof       [1:LAT];
  logic [11:0] line_pos       [1:LAT];
  logic [ 3:0] line_tag       [1:LAT];
  logic        line_en        [1:LAT];
  logic        line_strobed   [1:LAT];
  logic [10:0] line_off       [1:LAT];
  logic [ 7:0] line_lanes     [1:LAT];
  logic        line_end       [1:LAT];
  logic [11:0] line_end_pos   [1:LAT];

  logic        cur_open;
  logic [11:0] cur_pos;
  logic [ 3:0] cur_tag;
  logic        cur_lane4;
  logic        cur_en;
  logic        cur_strobed;
  logic [10:0] cur_off;

  // Describe the word entering stage 0
  logic [ 7:0] front_mask;
  logic [ 7:0] front_ctrl;
  logic [ 3:0] front_end_lane;

  always_comb begin
    front_mask = (s_sof && s_sof_lane4) ? 8'hF0 : 8'hFF;
    front_ctrl = in_line[1][71:64] & front_mask;
    front_end_lane = 4'd8;
    for (int k = 7; k >= 0; k--) if (front_ctrl[k]) front_end_lane = 4'(k);

    line_in[1] = s_sof || cur_open;
    line_sof[1] = s_sof;
    line_pos[1] = s_sof ? (s_sof_lane4 ? -12'sd4 : 12'd0) : cur_pos;
    line_tag[1] = cur_tag + 4'(s_sof);
    line_en[1] = s_sof ? cfg_one_step_en : cur_en;
    line_strobed[1] = s_sof ? 1'b0 : cur_strobed;
    line_off[1] = cur_off;
    line_end[1] = line_in[1] && front_ctrl != 8'd0;
    line_end_pos[1] = line_pos[1] + 12'(front_end_lane);
    line_lanes[1] = line_in[1] ? front_mask & ~(8'hFF << front_end_lane) : 8'd0;
  end

  // Mark every word of the frame that the strobe belongs to, which is the
  // frame of the word at the parser's input four cycles ago
  logic        strobed_next[1:LAT];
  logic [10:0] off_next    [1:LAT];

  always_comb begin
    for (int k = 1; k <= LAT; k++) begin
      strobed_next[k] = line_strobed[k];
      off_next[k] = line_off[k];
      if (s_one_step && line_tag[k] == line_tag[STROBE_AT]) begin
        strobed_next[k] = 1'b1;
        off_next[k] = s_one_step_off;
      end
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
        line_sof[k]     <= 1'b0;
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
        line_sof[k]     <= line_sof[k-1];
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

  // Octets allowed to change, from the frame alone
  logic [7:0] allowed[1:LAT];

  always_comb begin
    for (int k = 1; k <= LAT; k++) begin
      allowed[k] = (line_in[k] && line_strobed[k] && line_en[k]) ?
          field_lanes(line_pos[k], line_off[k]) & line_lanes[k] : 8'd0;
    end
  end

  // Take only the legal input. The parser raises m_sof one cycle after the
  // SOF word, which follows a start character on lane 0 or 4 with data
  // octets after it. It raises m_one_step once per frame, four cycles after
  // the word that holds header octet 15, when the frame goes on past that
  // word, and with a header offset of 14, 18 or 22 over Ethernet or 42 to 90
  // over IPv4.
  wire [71:0] start_word = in_line[2];
  wire start0 = start_word[64] && start_word[7:0] == START && start_word[71:65] == 7'd0;
  wire start4 = start_word[68] && start_word[39:32] == START && start_word[71:69] == 3'd0 &&
      in_line[1][67:64] == 4'd0;
  wire signed [12:0] strobe_first = $signed({line_pos[STROBE_AT][11], line_pos[STROBE_AT]});
  wire signed [12:0] strobe_octet = $signed({2'b00, s_one_step_off}) + 13'sd15;
  wire strobe_word = line_in[STROBE_AT] && !line_end[STROBE_AT] && !line_strobed[STROBE_AT];
  wire strobe_legal = legal_offset(s_one_step_off);
  wire strobe_hit = strobe_octet >= strobe_first && strobe_octet <= strobe_first + 13'sd7;

  always_comb begin
    if (first) assume (rst);
    if (!rst && s_sof) assume (run >= 2 && (s_sof_lane4 ? start4 : start0));
    if (!rst && s_one_step) assume (strobe_word && strobe_legal && strobe_hit);
  end

  // Find the four octets in front of a terminate character
  wire  [ 71:0] word = in_line[LAT];
  wire  [ 71:0] word_after = in_line[LAT-1];
  wire  [ 15:0] window_ctrl = {word_after[71:64], word[71:64]};
  wire  [127:0] window_data = {word_after[63:0], word[63:0]};
  logic [  7:0] fcs_lanes;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      fcs_lanes[k] = 1'b0;
      for (int j = 1; j <= 4; j++) begin
        if (window_ctrl[k+j] && window_data[8*(k+j)+:8] == TERM &&
            (window_ctrl[k+:1] == 1'b0) && ((window_ctrl >> (k + 1)) & ((16'd1 << (j - 1)) - 16'd1)) == 16'd0)
          fcs_lanes[k] = 1'b1;
      end
    end
  end

  logic [7:0] changed;
  always_comb begin
    for (int k = 0; k < 8; k++) changed[k] = (m_data[8*k+:8] != word[8*k+:8]);
  end

  always_ff @(posedge clk) begin
    if (!rst && run >= LAT) begin
      // Control lanes pass unchanged after exactly LAT cycles
      a_ctrl : assert (m_ctrl == word[71:64]);

      // Data octets change only in the fields of a strobed frame or the FCS
      a_octet : assert ((changed & ~allowed[LAT] & ~fcs_lanes) == 8'd0);
    end
  end

  // Follow the frame of the editor's edit values and of its commit
  logic        job_valid;
  logic [ 3:0] job_tag;
  logic [10:0] job_off;
  logic [ 3:0] commit_tag;
  logic [10:0] commit_off;

  always_ff @(posedge clk) begin
    if (rst) begin
      job_valid <= 1'b0;
    end else if (dut.take) begin
      job_valid <= 1'b1;
      job_tag   <= cur_tag;
      job_off   <= s_one_step_off;
    end
    if (dut.commit_now) begin
      commit_tag <= job_tag;
      commit_off <= job_off;
    end
  end

  // Octet the commit waits for
  wire [11:0] last_hdr = {1'b0, cur_off} + 12'd47;
  wire [11:0] last_octet = ((last_hdr > 12'd63) ? last_hdr : 12'd63) + (cur_lane4 ? 12'd4 : 12'd0);
  wire [11:0] front_word = cur_pos + (cur_lane4 ? 12'd4 : 12'd0);
  wire [3:0] commit_lag = commit_tag - line_tag[EDIT_AT+1];
  wire [3:0] commit_age = cur_tag - commit_tag;
  wire [3:0] job_age = cur_tag - job_tag;
  wire [11:0] commit_hdr = {1'b0, commit_off} + 12'd47;
  wire [11:0] commit_last = (commit_hdr > 12'd63) ? commit_hdr : 12'd63;
  wire [3:0] edit_age = cur_tag - line_tag[EDIT_AT+1];
  wire cand = dut.front_cand_reg;
  wire commit_valid = dut.commit_valid_reg;

  // Tie the editor's frame state to the frames on the line, as induction
  // strengthening
  always_ff @(posedge clk) begin
    if (!rst) begin
      a_front_open : assert (dut.front_open_reg == cur_open);
      a_front_lane4 : assert (dut.front_lane4_reg == cur_lane4);
      a_front_en : assert (dut.front_en_reg == cur_en);
      a_front_frame : assert (dut.front_frame_reg == cur_tag[0]);
      a_front_pos : assert (cur_pos <= 12'd1031);
      a_front_idx :
      assert ((cur_pos[10] && !cur_pos[11]) ? dut.front_idx_reg >= 9'd128 :
                                              {dut.front_idx_reg, 3'b000} == front_word);
      a_edit_frame : assert (dut.edit_frame_reg == line_tag[EDIT_AT+1][0]);
      a_edit_open : assert (dut.edit_open_reg == (line_in[EDIT_AT+1] && !line_end[EDIT_AT+1]));
      a_edit_pos : assert (dut.edit_pos == line_pos[EDIT_AT]);
      if (cur_strobed) a_front_offset : assert (legal_offset(cur_off));
      if (cand)
        a_cand :
        assert (job_valid && job_tag == cur_tag && cur_strobed && cur_en && cur_off == job_off &&
                !(commit_valid && commit_tag == cur_tag) &&
                dut.need_idx_reg == last_octet[11:3] &&
                dut.need_lanes_reg == ~(8'hFE << last_octet[2:0]));
      if (job_valid)
        a_job :
        assert (legal_offset(
            job_off
        ) && dut.job_base_reg == {1'b0, job_off} - 12'd2 && dut.job_ipv4_reg == (job_off > 11'd22));
      if (commit_valid)
        a_commit :
        assert (job_valid && dut.commit_frame_reg == commit_tag[0] && commit_lag <= 4'd1 &&
                commit_age <= edit_age && (commit_tag != cur_tag || cur_pos > commit_last) &&
                (job_tag == commit_tag ? job_off == commit_off : job_age < commit_age));

      // Edit only the allowed octets at stage 8
      a_edit_allowed : assert ((dut.edit_lanes & ~allowed[EDIT_AT]) == 8'd0);
    end
  end

  for (genvar k = 1; k <= LAT; k++) begin : g_line
    always_ff @(posedge clk) begin
      if (!rst) begin
        if (line_strobed[k]) a_line_offset : assert (legal_offset(line_off[k]));
        if (cand && line_tag[k] == job_tag)
          a_job_frame : assert (line_strobed[k] && line_en[k] && line_off[k] == job_off);
        if (commit_valid && line_tag[k] == commit_tag) begin
          a_commit_frame : assert (line_strobed[k] && line_en[k] && line_off[k] == commit_off);
          if (line_in[k] && line_end[k])
            a_commit_long :
            assert (line_end_pos[k] >= 12'd64 && line_end_pos[k] >= {1'b0, commit_off} + 12'd48);
        end
        if (k >= 2 && k <= EDIT_AT && commit_valid && job_tag != commit_tag &&
            line_tag[k] == commit_tag && line_in[k])
          a_stale : assert (field_lanes(line_pos[k], job_off) == 8'd0);
      end
    end
  end

  // Reach an edited frame leaving with a changed FCS
  always_ff @(posedge clk) begin
    if (!rst && run >= LAT) begin
      c_edit : cover ((changed & allowed[LAT]) != 8'd0);
      c_ipv4 : cover ((changed & allowed[LAT]) != 8'd0 && line_off[LAT] > 11'd22);
      c_fcs : cover ((changed & fcs_lanes) != 8'd0 && allowed[LAT] == 8'd0);
    end
  end

endmodule
