// One-step Sync editor on the TX delay line

`include "mto_defs.vh"

module mto_txts_edit (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [           63:0] s_data,
    input  wire [            7:0] s_ctrl,
    input  wire                   s_sof,
    input  wire                   s_sof_lane4,
    input  wire                   s_one_step,
    input  wire [`MTO_HOFF_W-1:0] s_one_step_off,
    input  wire [           63:0] s_one_step_corr,
    input  wire [  `MTO_TS_W-1:0] s_ts,
    input  wire                   cfg_one_step_en,
    output wire [           63:0] m_data,
    output wire [            7:0] m_ctrl,
    output wire                   m_commit
);

  localparam LAT = `MTO_TX_LAT;
  localparam WORD_W = 72;
  localparam [WORD_W-1:0] IDLE_WORD = {8'hFF, {8{`MTO_XGMII_IDLE}}};
  localparam EDIT = 8;
  localparam FCS = LAT - 2;
  localparam TAIL = FCS - EDIT;
  localparam POS_W = 12;
  localparam IDX_W = POS_W - 3;
  localparam [IDX_W-1:0] IDX_MAX = {IDX_W{1'b1}};
  localparam [IDX_W-1:0] TS_READY_IDX = 3;
  localparam [POS_W-1:0] POS_LANE4 = -12'sd4;
  localparam [POS_W-1:0] POS_WORD = 12'd8;
  // Outside a frame the position count stops at the first word past 1023
  localparam [POS_W-1:0] POS_IDLE = 12'd1024;
  localparam [POS_W-1:0] LAST_MIN = 12'd63;
  localparam [POS_W-1:0] LAST_AFTER_HDR = 12'd47;
  localparam [POS_W-1:0] LANE4_SHIFT = 12'd4;
  localparam [POS_W-1:0] PATCH_BEFORE_HDR = 12'd2;
  localparam [`MTO_HOFF_W-1:0] ETH_HDR_MAX = 22;
  localparam CHUNK_W = 4;
  localparam PATCH_OCTETS = 4 << CHUNK_W;
  localparam CORR_AT = 10;
  localparam SEC_AT = 36;
  localparam NS_AT = 42;

  function [2:0] first_lane;
    input [7:0] lanes;
    integer k;
    begin
      first_lane = 3'd0;
      for (k = 7; k >= 0; k = k - 1) begin
        if (lanes[k]) begin
          first_lane = k[2:0];
        end
      end
    end
  endfunction

  // Delay stages 0 to EDIT
  reg  [WORD_W*(EDIT+1)-1:0] head_reg;
  reg  [             EDIT:1] sof_line_reg;
  reg  [             EDIT:1] lane4_line_reg;

  wire [                7:0] ctrl0 = head_reg[64+:8];
  wire [         WORD_W-1:0] word_next = head_reg[WORD_W*(EDIT-1)+:WORD_W];
  wire [         WORD_W-1:0] word_edit = head_reg[WORD_W*EDIT+:WORD_W];

  always @(posedge clk) begin
    if (rst) begin
      head_reg       <= {(EDIT + 1) {IDLE_WORD}};
      sof_line_reg   <= {EDIT{1'b0}};
      lane4_line_reg <= {EDIT{1'b0}};
    end else begin
      head_reg       <= {head_reg[WORD_W*EDIT-1:0], s_ctrl, s_data};
      sof_line_reg   <= {sof_line_reg[EDIT-1:1], s_sof};
      lane4_line_reg <= {lane4_line_reg[EDIT-1:1], s_sof_lane4};
    end
  end

  // Take the candidate and commit the edit at stage 0

  reg front_open_reg;
  reg front_cand_reg;
  reg front_frame_reg;
  reg front_lane4_reg;
  reg front_en_reg;
  reg [IDX_W-1:0] front_idx_reg;
  reg [IDX_W-1:0] need_idx_reg;
  reg [7:0] need_lanes_reg;

  wire [7:0] front_lanes = (s_sof && s_sof_lane4) ? 8'hF0 : 8'hFF;
  wire front_active = s_sof || front_open_reg;
  wire front_open_next = front_active && ((ctrl0 & front_lanes) == 8'd0);
  wire [IDX_W-1:0] front_idx = s_sof ? {IDX_W{1'b0}} : front_idx_reg;
  wire [IDX_W-1:0] front_idx_next = (front_idx == IDX_MAX) ? IDX_MAX : front_idx + 1'b1;

  // Ignore a strobe in the first three words after an SOF. It belongs to the
  // previous frame, and the new frame's timestamp is not formed yet.
  wire take = s_one_step && !s_sof && front_open_reg && front_en_reg &&
      (front_idx_reg >= TS_READY_IDX);

  // Find the word and lanes that octet max(63, header + 47) falls into
  wire [POS_W-1:0] last_hdr = {1'b0, s_one_step_off} + LAST_AFTER_HDR;
  wire [POS_W-1:0] last_octet = ((last_hdr > LAST_MIN) ? last_hdr : LAST_MIN) +
      (front_lane4_reg ? LANE4_SHIFT : {POS_W{1'b0}});

  // Commit once every octet up to the last one is data
  wire commit_now = front_cand_reg && front_open_reg && !s_sof && (front_idx_reg == need_idx_reg) &&
      ((ctrl0 & need_lanes_reg) == 8'd0);

  always @(posedge clk) begin
    if (rst) begin
      front_open_reg  <= 1'b0;
      front_cand_reg  <= 1'b0;
      front_frame_reg <= 1'b0;
    end else begin
      front_open_reg <= front_open_next;
      if (s_sof) begin
        front_cand_reg  <= 1'b0;
        front_frame_reg <= !front_frame_reg;
      end else if (take) begin
        front_cand_reg <= 1'b1;
      end else if (commit_now) begin
        front_cand_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      front_idx_reg   <= IDX_MAX;
      front_lane4_reg <= 1'b0;
      front_en_reg    <= 1'b0;
      need_idx_reg    <= {IDX_W{1'b0}};
      need_lanes_reg  <= 8'd0;
    end else begin
      front_idx_reg <= front_idx_next;
      if (s_sof) begin
        front_lane4_reg <= s_sof_lane4;
        front_en_reg    <= cfg_one_step_en;
      end
      if (take) begin
        need_idx_reg   <= last_octet[POS_W-1:3];
        need_lanes_reg <= ~(8'hFE << last_octet[2:0]);
      end
    end
  end

  // Hold the edit values of the candidate
  reg [POS_W-1:0] job_base_reg;
  reg job_ipv4_reg;
  reg [`MTO_SEC_W-1:0] job_sec_reg;
  reg [`MTO_NS_W-1:0] job_ns_reg;
  reg [63:0] job_corr_reg;

  // Add the fraction below the 16-bit boundary and select the upper part
  wire [16:0] corr_low = {1'b0, s_one_step_corr[15:0]} + {1'b0, s_ts[`MTO_TS_FRAC]};
  wire [47:0] corr_high_inc = s_one_step_corr[63:16] + 1'b1;
  wire [63:0] corr_sum = {corr_low[16] ? corr_high_inc : s_one_step_corr[63:16], corr_low[15:0]};

  always @(posedge clk) begin
    if (take) begin
      job_base_reg <= {1'b0, s_one_step_off} - PATCH_BEFORE_HDR;
      job_ipv4_reg <= (s_one_step_off > ETH_HDR_MAX);
      job_sec_reg  <= s_ts[`MTO_TS_SEC];
      job_ns_reg   <= s_ts[`MTO_TS_NS];
      job_corr_reg <= corr_sum;
    end
  end

  // Hand the commit to stage EDIT by frame parity
  reg  commit_valid_reg;
  reg  commit_frame_reg;
  reg  commit_pulse_reg;
  reg  edit_frame_reg;
  wire sof_edit = sof_line_reg[EDIT];
  wire lane4_edit = lane4_line_reg[EDIT];

  always @(posedge clk) begin
    if (rst) begin
      commit_valid_reg <= 1'b0;
      commit_pulse_reg <= 1'b0;
    end else begin
      commit_pulse_reg <= commit_now;
      if (commit_now) begin
        commit_valid_reg <= 1'b1;
      end else if (sof_edit && (edit_frame_reg == commit_frame_reg)) begin
        commit_valid_reg <= 1'b0;
      end
    end
    if (commit_now) begin
      commit_frame_reg <= front_frame_reg;
    end
  end

  assign m_commit = commit_pulse_reg;

  // Track extent, CRC framing and field edits at stage EDIT

  reg edit_open_reg;
  reg [POS_W-1:0] edit_pos_reg;

  wire [7:0] edit_ctrl = word_edit[71:64] & ((sof_edit && lane4_edit) ? 8'hF0 : 8'hFF);
  wire edit_active = sof_edit || edit_open_reg;
  wire edit_end = edit_active && (edit_ctrl != 8'd0);
  wire [2:0] edit_end_lane = first_lane(edit_ctrl);
  wire next_end = (word_next[67:64] != 4'd0);
  wire [2:0] next_end_lane = first_lane({4'd0, word_next[67:64]});
  wire [POS_W-1:0] edit_pos = sof_edit ? (lane4_edit ? POS_LANE4 : {POS_W{1'b0}}) : edit_pos_reg;
  wire [POS_W-1:0] edit_pos_next = (edit_pos[POS_W-1] || !edit_pos[10]) ? edit_pos + POS_WORD :
      edit_pos;

  // Feed the CRCs up to the word that holds the first FCS octet
  wire crc_valid = edit_active && !(edit_end && !edit_end_lane[2]);
  wire crc_last = edit_active && (edit_end ? edit_end_lane[2] : next_end);
  wire [2:0] fcs_lane = edit_end ? {1'b0, edit_end_lane[1:0]} : {1'b1, next_end_lane[1:0]};
  wire [7:0] end_char = edit_end ? word_edit[8*edit_end_lane+:8] : word_next[8*next_end_lane+:8];
  wire end_term = (end_char == `MTO_XGMII_TERM);

  always @(posedge clk) begin
    if (rst) begin
      edit_open_reg  <= 1'b0;
      edit_frame_reg <= 1'b0;
      edit_pos_reg   <= POS_IDLE;
    end else begin
      edit_open_reg <= edit_active && !edit_end;
      if (sof_edit) begin
        edit_frame_reg <= !edit_frame_reg;
      end
      edit_pos_reg <= edit_pos_next;
    end
  end

  // Lay out the octets from the UDP checksum to the end of originTimestamp
  reg     [8*PATCH_OCTETS-1:0] patch_data;
  reg     [  PATCH_OCTETS-1:0] patch_mask;
  wire    [              31:0] job_ns_wire = {{(32 - `MTO_NS_W) {1'b0}}, job_ns_reg};
  integer                      i;

  always @(*) begin
    patch_data = {8 * PATCH_OCTETS{1'b0}};
    patch_mask = {PATCH_OCTETS{1'b0}};
    patch_mask[1:0] = {2{job_ipv4_reg}};
    for (i = 0; i < 8; i = i + 1) begin
      patch_data[8*(CORR_AT+i)+:8] = job_corr_reg[8*(7-i)+:8];
      patch_mask[CORR_AT+i] = 1'b1;
    end
    for (i = 0; i < 6; i = i + 1) begin
      patch_data[8*(SEC_AT+i)+:8] = job_sec_reg[8*(5-i)+:8];
      patch_mask[SEC_AT+i] = 1'b1;
    end
    for (i = 0; i < 4; i = i + 1) begin
      patch_data[8*(NS_AT+i)+:8] = job_ns_wire[8*(3-i)+:8];
      patch_mask[NS_AT+i] = 1'b1;
    end
  end

  // Headers start two octets past a multiple of four, so each half word
  // takes one four-octet chunk of the patch
  wire             edit_hit = edit_active && !sof_edit && commit_valid_reg &&
      (commit_frame_reg == edit_frame_reg);
  // The two low bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W-1:0] patch_pos = edit_pos - job_base_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [POS_W-3:0] chunk_low = patch_pos[POS_W-1:2];
  wire [POS_W-3:0] chunk_high = chunk_low + 1'b1;
  wire low_hit = edit_hit && (chunk_low[POS_W-3:CHUNK_W] == 0);
  wire high_hit = edit_hit && (chunk_high[POS_W-3:CHUNK_W] == 0);
  wire [63:0] edit_value = {
    patch_data[32*chunk_high[CHUNK_W-1:0]+:32], patch_data[32*chunk_low[CHUNK_W-1:0]+:32]
  };
  wire [7:0] edit_lanes = {
    high_hit ? patch_mask[4*chunk_high[CHUNK_W-1:0]+:4] : 4'd0,
    low_hit ? patch_mask[4*chunk_low[CHUNK_W-1:0]+:4] : 4'd0
  };
  wire [63:0] edit_bits;

  genvar lane;
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_lane
      assign edit_bits[8*lane+:8] = {8{edit_lanes[lane]}};
    end
  endgenerate

  // Delay through stages EDIT + 1 to FCS

  reg [WORD_W*TAIL-1:0] tail_reg;
  reg [TAIL-1:0] fix_line_reg;
  reg [3*TAIL-1:0] fcs_lane_line_reg;
  reg crc_valid_reg;
  reg crc_first_reg;
  reg crc_lane4_reg;
  reg crc_last_reg;

  wire [WORD_W-1:0] word_edited = {
    word_edit[71:64], (word_edit[63:0] & ~edit_bits) | (edit_value & edit_bits)
  };
  wire fix_next = edit_hit && crc_last && end_term;

  always @(posedge clk) begin
    if (rst) begin
      tail_reg      <= {TAIL{IDLE_WORD}};
      fix_line_reg  <= {TAIL{1'b0}};
      crc_valid_reg <= 1'b0;
      crc_first_reg <= 1'b0;
      crc_lane4_reg <= 1'b0;
      crc_last_reg  <= 1'b0;
    end else begin
      tail_reg      <= {tail_reg[WORD_W*(TAIL-1)-1:0], word_edited};
      fix_line_reg  <= {fix_line_reg[TAIL-2:0], fix_next};
      crc_valid_reg <= crc_valid;
      crc_first_reg <= sof_edit;
      crc_lane4_reg <= lane4_edit;
      crc_last_reg  <= crc_last;
    end
    fcs_lane_line_reg <= {fcs_lane_line_reg[3*(TAIL-1)-1:0], fcs_lane};
  end

  // Compute the CRC of the frame as it arrived and as it leaves
  /* verilator lint_off UNUSEDSIGNAL */
  wire        orig_crc_valid;
  wire        new_crc_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] orig_crc;
  wire [31:0] new_crc;

  mto_crc64 u_crc_orig (
      .clk    (clk),
      .rst    (rst),
      .s_valid(crc_valid),
      .s_first(sof_edit),
      .s_lane4(lane4_edit),
      .s_last (crc_last),
      .s_bytes({1'b0, fcs_lane}),
      .s_data (word_edit[63:0]),
      .m_valid(orig_crc_valid),
      .m_crc  (orig_crc)
  );

  mto_crc64 u_crc_new (
      .clk    (clk),
      .rst    (rst),
      .s_valid(crc_valid_reg),
      .s_first(crc_first_reg),
      .s_lane4(crc_lane4_reg),
      .s_last (crc_last_reg),
      .s_bytes({1'b0, fcs_lane_line_reg[2:0]}),
      .s_data (tail_reg[63:0]),
      .m_valid(new_crc_valid),
      .m_crc  (new_crc)
  );

  // Fold the CRC change into the FCS octets at stage FCS

  // XORing the difference of the two CRCs keeps the syndrome of the frame,
  // so a frame with a bad FCS still leaves with a bad one.
  reg  [WORD_W-1:0] out_reg;
  reg  [      31:0] fcs_carry_reg;

  wire [WORD_W-1:0] word_fcs = tail_reg[WORD_W*(TAIL-1)+:WORD_W];
  wire              fix_fcs = fix_line_reg[TAIL-1];
  wire [       2:0] fcs_lane_fcs = fcs_lane_line_reg[3*(TAIL-1)+:3];
  wire [      95:0] fcs_spread = {64'd0, new_crc ^ orig_crc} << {fcs_lane_fcs, 3'b000};
  wire [      63:0] fcs_bits = (fix_fcs ? fcs_spread[63:0] : 64'd0) ^ {32'd0, fcs_carry_reg};

  always @(posedge clk) begin
    if (rst) begin
      out_reg       <= IDLE_WORD;
      fcs_carry_reg <= 32'd0;
    end else begin
      out_reg       <= {word_fcs[71:64], word_fcs[63:0] ^ fcs_bits};
      fcs_carry_reg <= fix_fcs ? fcs_spread[95:64] : 32'd0;
    end
  end

  assign m_data = out_reg[63:0];
  assign m_ctrl = out_reg[71:64];

endmodule
