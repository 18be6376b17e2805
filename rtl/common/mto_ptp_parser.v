// PTP frame parser

`include "mto_defs.vh"

module mto_ptp_parser (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [           63:0] s_data,
    input  wire [            7:0] s_ctrl,
    output wire                   m_sof,
    output wire [            2:0] m_sof_lane,
    output wire                   m_eof,
    output wire [ `MTO_PST_W-1:0] m_status,
    output wire                   m_ptp,
    output wire                   m_event,
    output wire [  `MTO_PR_W-1:0] m_msg,
    output wire                   m_fcs_ok,
    output wire [`MTO_HOFF_W-1:0] m_hdr_off,
    output wire                   m_one_step,
    output wire [`MTO_HOFF_W-1:0] m_one_step_off
);

  localparam LANES = 8;
  localparam POS_W = 12;
  localparam [POS_W-1:0] POS_LANE4 = -12'sd4;
  localparam [POS_W-1:0] POS_WORD = 12'd8;
  localparam [POS_W-1:0] POS_FX_DONE = 12'd24;
  localparam [POS_W-1:0] POS_TAG1 = 12'd12;
  localparam [POS_W-1:0] POS_TAG2 = 12'd16;
  localparam [POS_W-1:0] MIN_FRAME = 12'd64;
  localparam [POS_W-1:0] FCS_BYTES = 12'd4;
  localparam [POS_W-1:0] ETH_HDR = 12'd14;
  localparam [POS_W-1:0] UDP_HDR = 12'd8;
  localparam [POS_W-1:0] IPV6_HDR = 12'd40;
  localparam [POS_W-1:0] CLS_BYTES = 12'd2;
  localparam [POS_W-1:0] LEN_HDR = 12'd34;
  localparam [POS_W-1:0] LEN_TS = 12'd44;
  localparam [POS_W-1:0] LEN_PORT = 12'd54;
  localparam [POS_W-1:0] CORR_LAST = 12'd15;
  localparam [15:0] TPID_C = 16'h8100;
  localparam [15:0] TPID_S = 16'h88A8;
  localparam [15:0] ETYPE_PTP = 16'h88F7;
  localparam [15:0] ETYPE_IPV4 = 16'h0800;
  localparam [15:0] ETYPE_IPV6 = 16'h86DD;
  localparam [7:0] IP_PROTO_UDP = 8'd17;
  localparam [3:0] IHL_MIN = 4'd5;
  localparam [15:0] UDP_PORT_EVENT = 16'd319;
  localparam [15:0] UDP_PORT_GENERAL = 16'd320;
  localparam [3:0] PTP_VERSION = 4'd2;
  localparam [31:0] FCS_RESIDUE = 32'h2144_DF1C;
  localparam FX_BASE = 12;
  localparam FX_BYTES = 20;
  localparam FX_LAST = FX_BASE + FX_BYTES - 1;

  function [7:0] fx_byte;
    input [8*FX_BYTES-1:0] fx;
    input integer offset;
    begin
      fx_byte = fx[8*(FX_LAST-offset)+:8];
    end
  endfunction

  function is_tpid;
    input [15:0] value;
    begin
      is_tpid = (value == TPID_C) || (value == TPID_S);
    end
  endfunction

  // Detect frame start

  reg            pend_valid_reg;
  reg            pend_lane4_reg;
  reg            pend_valid_next;
  reg            pend_lane4_next;
  reg            sof_d1_reg;
  reg            lane4_d1_reg;
  reg     [63:0] data_d1_reg;
  reg     [ 7:0] ctrl_d1_reg;
  reg     [ 7:0] term_d1_reg;
  reg     [ 7:0] term_in;
  integer        lane;

  wire           start0 = s_ctrl[0] && (s_data[7:0] == `MTO_XGMII_START);
  wire           start4 = s_ctrl[4] && (s_data[39:32] == `MTO_XGMII_START);
  wire           sof_in = pend_valid_reg && (!pend_lane4_reg || (s_ctrl[3:0] == 4'd0));

  // Drop a start with control in the preamble
  always @(*) begin
    pend_valid_next = 1'b0;
    pend_lane4_next = 1'b0;
    if (start4) begin
      pend_valid_next = (s_ctrl[7:5] == 3'd0);
      pend_lane4_next = 1'b1;
    end else if (start0) begin
      pend_valid_next = (s_ctrl[7:1] == 7'd0);
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      term_in[lane] = s_ctrl[lane] && (s_data[8*lane+:8] == `MTO_XGMII_TERM);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg <= 1'b0;
      pend_lane4_reg <= 1'b0;
      sof_d1_reg     <= 1'b0;
      lane4_d1_reg   <= 1'b0;
    end else begin
      pend_valid_reg <= pend_valid_next;
      pend_lane4_reg <= pend_lane4_next;
      sof_d1_reg     <= sof_in;
      lane4_d1_reg   <= pend_lane4_reg;
    end
  end

  always @(posedge clk) begin
    data_d1_reg <= s_data;
    ctrl_d1_reg <= s_ctrl;
    term_d1_reg <= term_in;
  end

  assign m_sof      = sof_d1_reg;
  assign m_sof_lane = lane4_d1_reg ? 3'd4 : 3'd0;

  // Track extent and tags in stage 1

  reg                 in_frame_reg;
  reg                 in_frame_next;
  reg     [POS_W-1:0] pos_reg;
  reg     [POS_W-1:0] pos_next;
  reg     [      7:0] end_lanes;
  reg     [      3:0] end_lane;
  reg                 tag1_reg;
  reg                 tag2_reg;
  reg                 tag1_now;
  reg                 tag2_now;
  reg     [POS_W-1:0] h_eth_reg;
  reg     [POS_W-1:0] h_eth_next;
  reg                 fx_done_reg;
  reg     [     15:0] pair12;
  reg     [     15:0] pair16;
  reg                 hit12;
  reg                 hit16;
  integer             k;

  wire                active_d1 = sof_d1_reg || in_frame_reg;
  wire                lane4_sof = sof_d1_reg && lane4_d1_reg;
  wire    [POS_W-1:0] pos_cur = sof_d1_reg ? (lane4_d1_reg ? POS_LANE4 : {POS_W{1'b0}}) : pos_reg;
  wire                end_d1 = active_d1 && (end_lanes != 8'd0);
  wire                term_d1 = term_d1_reg[end_lane[2:0]];
  wire    [      3:0] bytes_d1 = end_d1 ? end_lane : 4'd8;
  wire    [POS_W-1:0] len_d1 = pos_cur + {{(POS_W - 4) {1'b0}}, end_lane};

  // Find first control character
  always @(*) begin
    end_lanes = ctrl_d1_reg & (lane4_sof ? 8'hF0 : 8'hFF);
    end_lane  = 4'd8;
    for (k = LANES - 1; k >= 0; k = k - 1) begin
      if (end_lanes[k]) begin
        end_lane = k[3:0];
      end
    end

    in_frame_next = active_d1 && !end_d1;

    // Stop counting past 1 KiB, beyond any field
    pos_next = pos_cur;
    if (pos_cur[POS_W-1] || !pos_cur[10]) begin
      pos_next = pos_cur + POS_WORD;
    end
  end

  // Count VLAN tags as the tag fields go by. The header offset they give is
  // needed for the very word that holds them, so this uses the lanes
  // directly instead of the captured bytes.
  always @(*) begin
    pair12 = 16'd0;
    pair16 = 16'd0;
    hit12  = 1'b0;
    hit16  = 1'b0;
    for (k = 0; k < LANES - 1; k = k + 1) begin
      if (pos_cur == (POS_TAG1 - k[POS_W-1:0])) begin
        pair12 = {data_d1_reg[8*k+:8], data_d1_reg[8*(k+1)+:8]};
        hit12  = 1'b1;
      end
      if (pos_cur == (POS_TAG2 - k[POS_W-1:0])) begin
        pair16 = {data_d1_reg[8*k+:8], data_d1_reg[8*(k+1)+:8]};
        hit16  = 1'b1;
      end
    end

    tag1_now = sof_d1_reg ? 1'b0 : tag1_reg;
    tag2_now = sof_d1_reg ? 1'b0 : tag2_reg;
    if (hit12) begin
      tag1_now = is_tpid(pair12);
    end
    if (hit16) begin
      tag2_now = tag1_now && is_tpid(pair16);
    end

    h_eth_next = ETH_HDR + {{(POS_W - 4) {1'b0}}, tag1_now, 2'b00} +
        {{(POS_W - 4) {1'b0}}, tag2_now, 2'b00};
  end

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
    end else begin
      in_frame_reg <= in_frame_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tag1_reg    <= 1'b0;
      tag2_reg    <= 1'b0;
      fx_done_reg <= 1'b0;
    end else if (active_d1) begin
      tag1_reg <= tag1_now;
      tag2_reg <= tag2_now;
      fx_done_reg <= !sof_d1_reg &&
          (fx_done_reg || (!pos_cur[POS_W-1] && (pos_cur >= POS_FX_DONE)));
    end
  end

  always @(posedge clk) begin
    if (active_d1) begin
      pos_reg   <= pos_next;
      h_eth_reg <= h_eth_next;
    end
  end

  // Check FCS
  wire        crc_valid;
  wire [31:0] crc_value;

  mto_crc64 u_crc (
      .clk    (clk),
      .rst    (rst),
      .s_valid(active_d1),
      .s_first(sof_d1_reg),
      .s_lane4(lane4_d1_reg),
      .s_last (end_d1),
      .s_bytes(bytes_d1),
      .s_data (data_d1_reg),
      .m_valid(crc_valid),
      .m_crc  (crc_value)
  );

  // Capture octets 12 to 31, which hold every network field used
  wire [8*FX_BYTES-1:0] fx;

  mto_ptp_field #(
      .BASE (FX_BASE),
      .BYTES(FX_BYTES),
      .POS_W(POS_W)
  ) u_fx (
      .clk    (clk),
      .s_valid(active_d1),
      .s_pos  (pos_cur),
      .s_data (data_d1_reg),
      .m_field(fx)
  );

  // Decode network layer

  reg             is_ip_reg;
  reg             eth_ptp_reg;
  reg [      1:0] encap_reg;
  reg [POS_W-1:0] h_ip_reg;
  reg [     15:0] etype;
  reg [      7:0] ver_ihl;
  reg [      7:0] ip_b6;
  reg [      7:0] ip_b7;
  reg [      7:0] ip_b9;
  reg             ipv4_ok;
  reg             ipv6_ok;
  reg [POS_W-1:0] l3_off;
  reg [POS_W-1:0] h_ip_next;

  always @(*) begin
    case ({
      tag2_reg, tag1_reg
    })
      2'b01: begin
        etype   = {fx_byte(fx, 16), fx_byte(fx, 17)};
        ver_ihl = fx_byte(fx, 18);
        ip_b6   = fx_byte(fx, 24);
        ip_b7   = fx_byte(fx, 25);
        ip_b9   = fx_byte(fx, 27);
      end
      2'b11: begin
        etype   = {fx_byte(fx, 20), fx_byte(fx, 21)};
        ver_ihl = fx_byte(fx, 22);
        ip_b6   = fx_byte(fx, 28);
        ip_b7   = fx_byte(fx, 29);
        ip_b9   = fx_byte(fx, 31);
      end
      default: begin
        etype   = {fx_byte(fx, 12), fx_byte(fx, 13)};
        ver_ihl = fx_byte(fx, 14);
        ip_b6   = fx_byte(fx, 20);
        ip_b7   = fx_byte(fx, 21);
        ip_b9   = fx_byte(fx, 23);
      end
    endcase

    // Reject IPv4 fragments (MF set or a non-zero offset)
    ipv4_ok = (etype == ETYPE_IPV4) && (ver_ihl[7:4] == 4'd4) && (ver_ihl[3:0] >= IHL_MIN) &&
        (ip_b9 == IP_PROTO_UDP) && !ip_b6[5] && (ip_b6[4:0] == 5'd0) && (ip_b7 == 8'd0);
    ipv6_ok = (etype == ETYPE_IPV6) && (ver_ihl[7:4] == 4'd6) && (ip_b6 == IP_PROTO_UDP);

    l3_off = ETH_HDR + {{(POS_W - 4) {1'b0}}, tag1_reg, 2'b00} +
        {{(POS_W - 4) {1'b0}}, tag2_reg, 2'b00};
    if (ipv4_ok) begin
      h_ip_next = l3_off + {{(POS_W - 6) {1'b0}}, ver_ihl[3:0], 2'b00} + UDP_HDR;
    end else begin
      h_ip_next = l3_off + IPV6_HDR + UDP_HDR;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      is_ip_reg   <= 1'b0;
      eth_ptp_reg <= 1'b0;
    end else if (sof_d1_reg) begin
      is_ip_reg   <= 1'b0;
      eth_ptp_reg <= 1'b0;
    end else begin
      is_ip_reg   <= fx_done_reg && (ipv4_ok || ipv6_ok);
      eth_ptp_reg <= fx_done_reg && (etype == ETYPE_PTP);
    end
  end

  always @(posedge clk) begin
    h_ip_reg  <= h_ip_next;
    encap_reg <= ipv4_ok ? `MTO_ENC_IPV4 : (ipv6_ok ? `MTO_ENC_IPV6 : `MTO_ENC_ETH);
  end

  // Select PTP header offset
  wire [POS_W-1:0] hdr_off = is_ip_reg ? h_ip_reg : h_eth_reg;

  // Capture PTP fields in stage 2

  reg  [     63:0] data_d2_reg;
  reg              active_d2_reg;
  reg  [POS_W-1:0] pos_d2_reg;
  reg              end_d2_reg;
  reg              term_d2_reg;
  reg  [POS_W-1:0] len_d2_reg;

  always @(posedge clk) begin
    if (rst) begin
      active_d2_reg <= 1'b0;
      end_d2_reg    <= 1'b0;
    end else begin
      active_d2_reg <= active_d1;
      end_d2_reg    <= end_d1;
    end
  end

  always @(posedge clk) begin
    data_d2_reg <= data_d1_reg;
    pos_d2_reg  <= pos_cur;
    term_d2_reg <= term_d1;
    len_d2_reg  <= len_d1;
  end

  wire [POS_W-1:0] rel_d2 = pos_d2_reg - hdr_off;
  wire [     15:0] udp_port;
  // transportSpecific and minorVersionPTP are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     39:0] ptp_head;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     15:0] ptp_flags;
  wire [     63:0] ptp_corr;
  wire [     79:0] ptp_src;
  wire [     15:0] ptp_seq;
  wire [     79:0] ptp_ts;
  wire [     79:0] ptp_req;

  mto_ptp_field #(
      .BASE (-6),
      .BYTES(2),
      .POS_W(POS_W)
  ) u_udp_port (
      .clk    (clk),
      .s_valid(active_d2_reg),
      .s_pos  (rel_d2),
      .s_data (data_d2_reg),
      .m_field(udp_port)
  );

  // messageType, versionPTP, messageLength, domainNumber
  mto_ptp_field #(
      .BASE (0),
      .BYTES(5),
      .POS_W(POS_W)
  ) u_head (
      .clk    (clk),
      .s_valid(active_d2_reg),
      .s_pos  (rel_d2),
      .s_data (data_d2_reg),
      .m_field(ptp_head)
  );

  mto_ptp_field #(
      .BASE (6),
      .BYTES(2),
      .POS_W(POS_W)
  ) u_flags (
      .clk    (clk),
      .s_valid(active_d2_reg),
      .s_pos  (rel_d2),
      .s_data (data_d2_reg),
      .m_field(ptp_flags)
  );

  mto_ptp_field #(
      .BASE (8),
      .BYTES(8),
      .POS_W(POS_W)
  ) u_corr (
      .clk    (clk),
      .s_valid(active_d2_reg),
      .s_pos  (rel_d2),
      .s_data (data_d2_reg),
      .m_field(ptp_corr)
  );

  mto_ptp_field #(
      .BASE (20),
      .BYTES(10),
      .POS_W(POS_W)
  ) u_src (
      .clk    (clk),
      .s_valid(active_d2_reg),
      .s_pos  (rel_d2),
      .s_data (data_d2_reg),
      .m_field(ptp_src)
  );

  mto_ptp_field #(
      .BASE (30),
      .BYTES(2),
      .POS_W(POS_W)
  ) u_seq (
      .clk    (clk),
      .s_valid(active_d2_reg),
      .s_pos  (rel_d2),
      .s_data (data_d2_reg),
      .m_field(ptp_seq)
  );

  mto_ptp_field #(
      .BASE (34),
      .BYTES(10),
      .POS_W(POS_W)
  ) u_ts (
      .clk    (clk),
      .s_valid(active_d2_reg),
      .s_pos  (rel_d2),
      .s_data (data_d2_reg),
      .m_field(ptp_ts)
  );

  mto_ptp_field #(
      .BASE (44),
      .BYTES(10),
      .POS_W(POS_W)
  ) u_req (
      .clk    (clk),
      .s_valid(active_d2_reg),
      .s_pos  (rel_d2),
      .s_data (data_d2_reg),
      .m_field(ptp_req)
  );

  // Snapshot the frame summary before a following frame reloads stage 1
  reg                    end_d3_reg;
  reg                    term_d3_reg;
  reg                    runt_d3_reg;
  reg                    cls_len_d3_reg;
  reg                    len_hdr_d3_reg;
  reg                    len_ts_d3_reg;
  reg                    len_port_d3_reg;
  reg                    is_ip_d3_reg;
  reg                    eth_ptp_d3_reg;
  reg  [            1:0] encap_d3_reg;
  reg  [`MTO_HOFF_W-1:0] hdr_off_d3_reg;
  wire [      POS_W-1:0] payload_d2 = len_d2_reg - FCS_BYTES;

  always @(posedge clk) begin
    if (rst) begin
      end_d3_reg <= 1'b0;
    end else begin
      end_d3_reg <= end_d2_reg;
    end
  end

  always @(posedge clk) begin
    term_d3_reg     <= term_d2_reg;
    runt_d3_reg     <= (len_d2_reg < MIN_FRAME);
    cls_len_d3_reg  <= (len_d2_reg >= FCS_BYTES) && (payload_d2 >= hdr_off + CLS_BYTES);
    len_hdr_d3_reg  <= (len_d2_reg >= FCS_BYTES) && (payload_d2 >= hdr_off + LEN_HDR);
    len_ts_d3_reg   <= (len_d2_reg >= FCS_BYTES) && (payload_d2 >= hdr_off + LEN_TS);
    len_port_d3_reg <= (len_d2_reg >= FCS_BYTES) && (payload_d2 >= hdr_off + LEN_PORT);
    is_ip_d3_reg    <= is_ip_reg;
    eth_ptp_d3_reg  <= eth_ptp_reg;
    encap_d3_reg    <= is_ip_reg ? encap_reg : `MTO_ENC_ETH;
    hdr_off_d3_reg  <= hdr_off[`MTO_HOFF_W-1:0];
  end

  // Mark the word that holds header octet 15, the last correctionField octet.
  // A frame that ends in that word is not a candidate, so the class registers
  // cannot be cleared by the next frame before stage 3 reads them.
  reg corr_end_d3_reg;
  reg corr_end_ip_d3_reg;
  reg [`MTO_HOFF_W-1:0] corr_end_off_d3_reg;
  wire corr_end_d2 = active_d2_reg && !end_d2_reg && (rel_d2[POS_W-1:3] == CORR_LAST[POS_W-1:3]);

  always @(posedge clk) begin
    if (rst) begin
      corr_end_d3_reg <= 1'b0;
    end else begin
      corr_end_d3_reg <= corr_end_d2;
    end
  end

  always @(posedge clk) begin
    corr_end_ip_d3_reg  <= is_ip_reg;
    corr_end_off_d3_reg <= hdr_off[`MTO_HOFF_W-1:0];
  end

  // Judge frame status in stage 3

  reg [`MTO_PST_W-1:0] status_next;
  reg long_enough;
  reg [15:0] need_len;
  wire [3:0] msg_type = ptp_head[35:32];
  wire [3:0] version = ptp_head[27:24];
  wire [15:0] msg_len = ptp_head[23:8];
  wire fcs_ok = crc_valid && (crc_value == FCS_RESIDUE);
  wire udp_ok = (udp_port == UDP_PORT_EVENT) || (udp_port == UDP_PORT_GENERAL);
  wire                  cls = cls_len_d3_reg && (version == PTP_VERSION) &&
      (eth_ptp_d3_reg || (is_ip_d3_reg && udp_ok));
  wire ptp_next = cls && long_enough && !runt_d3_reg;

  always @(*) begin
    // Look up length each messageType needs
    case (msg_type)
      `MTO_MSG_SYNC, `MTO_MSG_DELAY_REQ, `MTO_MSG_PDELAY_REQ, `MTO_MSG_FOLLOW_UP: begin
        need_len    = {4'd0, LEN_TS};
        long_enough = len_ts_d3_reg;
      end
      `MTO_MSG_PDELAY_RESP, `MTO_MSG_DELAY_RESP, `MTO_MSG_PDELAY_RESP_FUP: begin
        need_len    = {4'd0, LEN_PORT};
        long_enough = len_port_d3_reg;
      end
      default: begin
        need_len    = {4'd0, LEN_HDR};
        long_enough = len_hdr_d3_reg;
      end
    endcase
    long_enough = long_enough && (msg_len >= need_len);

    if (!term_d3_reg) begin
      status_next = `MTO_PST_ABORT;
    end else if (!fcs_ok) begin
      status_next = `MTO_PST_BAD_FCS;
    end else if (runt_d3_reg) begin
      status_next = `MTO_PST_RUNT;
    end else if (cls && !long_enough) begin
      status_next = `MTO_PST_MALFORMED;
    end else if (!cls) begin
      status_next = `MTO_PST_NOT_PTP;
    end else begin
      status_next = `MTO_PST_OK;
    end
  end

  // Flag a one-step Sync over Ethernet or IPv4 as soon as its header is in.
  // An IP strobe taken before the IP header offset was known lands on an
  // Ethernet offset and is dropped here by the Ethernet class check.
  reg one_step_reg;
  reg [`MTO_HOFF_W-1:0] one_step_off_reg;
  wire        one_step_net = corr_end_ip_d3_reg ?
      (is_ip_reg && (encap_reg == `MTO_ENC_IPV4) && udp_ok) : eth_ptp_reg;
  wire        one_step_next = corr_end_d3_reg && one_step_net && (version == PTP_VERSION) &&
      (msg_type == `MTO_MSG_SYNC) && !ptp_flags[`MTO_FLAG_TWO_STEP] && (msg_len >= {4'd0, LEN_TS});

  always @(posedge clk) begin
    if (rst) begin
      one_step_reg <= 1'b0;
    end else begin
      one_step_reg <= one_step_next;
    end
  end

  always @(posedge clk) begin
    one_step_off_reg <= corr_end_off_d3_reg;
  end

  assign m_one_step     = one_step_reg;
  assign m_one_step_off = one_step_off_reg;

  // Register frame result
  reg                   eof_reg;
  reg [ `MTO_PST_W-1:0] status_reg;
  reg                   ptp_reg;
  reg                   event_reg;
  reg                   fcs_ok_reg;
  reg [`MTO_HOFF_W-1:0] hdr_off_reg;
  reg [            1:0] encap_out_reg;

  always @(posedge clk) begin
    if (rst) begin
      eof_reg <= 1'b0;
    end else begin
      eof_reg <= end_d3_reg;
    end
  end

  always @(posedge clk) begin
    if (end_d3_reg) begin
      status_reg    <= status_next;
      ptp_reg       <= ptp_next;
      event_reg     <= ptp_next && !msg_type[3] && !msg_type[2];
      fcs_ok_reg    <= term_d3_reg && fcs_ok;
      hdr_off_reg   <= hdr_off_d3_reg;
      encap_out_reg <= encap_d3_reg;
    end
  end

  assign m_eof                   = eof_reg;
  assign m_status                = status_reg;
  assign m_ptp                   = ptp_reg;
  assign m_event                 = event_reg;
  assign m_fcs_ok                = fcs_ok_reg;
  assign m_hdr_off               = hdr_off_reg;

  // The captured fields hold until the next frame's stage 2 reaches them,
  // which is at least one cycle after m_eof.
  assign m_msg[`MTO_PR_MSG_TYPE] = msg_type;
  assign m_msg[`MTO_PR_DOMAIN]   = ptp_head[7:0];
  assign m_msg[`MTO_PR_FLAGS]    = ptp_flags;
  assign m_msg[`MTO_PR_CORR]     = ptp_corr;
  assign m_msg[`MTO_PR_SRC_ID]   = ptp_src;
  assign m_msg[`MTO_PR_SEQ_ID]   = ptp_seq;
  assign m_msg[`MTO_PR_BODY_TS]  = ptp_ts;
  assign m_msg[`MTO_PR_REQ_ID]   = ptp_req;
  assign m_msg[`MTO_PR_ENCAP]    = encap_out_reg;

endmodule
