// Frame parsing

typedef byte unsigned byte_q_t[$];

// Parser error flags
localparam int PERR_ABORT = 0;

typedef struct {
  logic [`MTO_PST_W-1:0] status;
  bit                    ptp;
  bit                    event_msg;
  logic [`MTO_PR_W-1:0]  msg;
  bit                    fcs_ok;
  logic [10:0]           hdr_off;
  int                    sof_lane;
} parse_t;

// CRC-32 of IEEE 802.3 over a byte queue, returned as the FCS value
function automatic logic [31:0] crc32(byte_q_t data, int first, int count);
  logic [31:0] crc;
  crc = 32'hFFFF_FFFF;
  for (int i = first; i < first + count; i++) begin
    crc = crc ^ {24'd0, data[i]};
    for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
  end
  return ~crc;
endfunction

// Append the FCS, least significant octet first
function automatic void append_fcs(ref byte_q_t frame);
  logic [31:0] fcs;
  fcs = crc32(frame, 0, frame.size());
  for (int i = 0; i < 4; i++) frame.push_back(fcs[8*i+:8]);
endfunction

function automatic logic [63:0] get_be(byte_q_t q, int at, int count);
  logic [63:0] v;
  v = 0;
  for (int i = 0; i < count; i++) v = {v[55:0], q[at+i]};
  return v;
endfunction

// Bytes the message body needs after the header
function automatic int ptp_needed(logic [3:0] msg_type);
  case (msg_type)
    `MTO_MSG_SYNC, `MTO_MSG_DELAY_REQ, `MTO_MSG_PDELAY_REQ, `MTO_MSG_FOLLOW_UP: return 44;
    `MTO_MSG_DELAY_RESP, `MTO_MSG_PDELAY_RESP, `MTO_MSG_PDELAY_RESP_FUP: return 54;
    default: return 34;
  endcase
endfunction

// Parse one frame, destination address to FCS
function automatic parse_t parse_frame(byte_q_t frame, int sof_lane, bit [7:0] err_flags);
  parse_t r;
  int n, len, at, vlans;
  logic [15:0] etype;
  bit udp, ptp_encap;
  logic [ 1:0] encap;
  logic [63:0] fcs_rx;
  logic [31:0] fcs_calc;

  r = '{default: 0};
  r.sof_lane = sof_lane;
  n = frame.size();
  len = n - 4;

  // Check the FCS
  if (n >= 4) begin
    fcs_calc = crc32(frame, 0, len);
    fcs_rx   = 0;
    for (int i = 0; i < 4; i++) fcs_rx[8*i+:8] = frame[len+i];
    r.fcs_ok = (fcs_calc == fcs_rx[31:0]);
  end

  // Find the PTP header
  ptp_encap = 0;
  encap = `MTO_ENC_ETH;
  at = 12;
  vlans = 0;
  etype = (len >= at + 2) ? get_be(frame, at, 2) : 16'h0;
  while ((etype == 16'h8100 || etype == 16'h88A8) && vlans < 2) begin
    vlans++;
    at += 4;
    etype = (len >= at + 2) ? get_be(frame, at, 2) : 16'h0;
  end
  at += 2;
  if (etype == 16'h88F7) begin
    ptp_encap = 1;
  end else if (etype == 16'h0800 && len >= at + 20) begin
    int ihl;
    logic [15:0] frag;
    ihl   = frame[at] & 8'h0F;
    frag  = get_be(frame, at + 6, 2);
    encap = `MTO_ENC_IPV4;
    if (ihl >= 5 && frame[at+9] == 8'd17 && frag[13:0] == 14'd0) begin
      at += 4 * ihl;
      udp = 1;
    end else udp = 0;
    if (udp && len >= at + 8) begin
      logic [15:0] dport;
      dport = get_be(frame, at + 2, 2);
      at += 8;
      ptp_encap = (dport == 16'd319 || dport == 16'd320);
    end
  end else if (etype == 16'h86DD && len >= at + 40) begin
    encap = `MTO_ENC_IPV6;
    if (frame[at+6] == 8'd17) begin
      at += 40;
      if (len >= at + 8) begin
        logic [15:0] dport;
        dport = get_be(frame, at + 2, 2);
        at += 8;
        ptp_encap = (dport == 16'd319 || dport == 16'd320);
      end
    end
  end

  // Check the version and the length
  r.hdr_off = at[10:0];
  if (ptp_encap && len >= at + 2 && frame[at+1][3:0] == 4'd2) begin
    logic [3:0] mt;
    mt = frame[at][3:0];
    r.msg[`MTO_PR_ENCAP] = encap;
    r.msg[`MTO_PR_MSG_TYPE] = mt;
    r.event_msg = (mt < 4);
    if (len >= at + ptp_needed(mt) && get_be(frame, at + 2, 2) >= ptp_needed(mt)) r.ptp = 1;
    if (len >= at + 34) begin
      r.msg[`MTO_PR_DOMAIN] = frame[at+4];
      r.msg[`MTO_PR_FLAGS]  = get_be(frame, at + 6, 2);
      r.msg[`MTO_PR_CORR]   = get_be(frame, at + 8, 8);
      r.msg[`MTO_PR_SRC_ID] = {get_be(frame, at + 20, 8), 16'(get_be(frame, at + 28, 2))};
      r.msg[`MTO_PR_SEQ_ID] = get_be(frame, at + 30, 2);
    end
    if (len >= at + 44)
      r.msg[`MTO_PR_BODY_TS] = {48'(get_be(frame, at + 34, 6)), 32'(get_be(frame, at + 40, 4))};
    if (len >= at + 54)
      r.msg[`MTO_PR_REQ_ID] = {get_be(frame, at + 44, 8), 16'(get_be(frame, at + 52, 2))};
    r.status = r.ptp ? `MTO_PST_OK : `MTO_PST_MALFORMED;
  end else begin
    r.status = `MTO_PST_NOT_PTP;
  end

  // Apply the status priority
  if (n < 64) r.status = `MTO_PST_RUNT;
  if (err_flags[PERR_ABORT]) r.status = `MTO_PST_ABORT;
  if (!r.fcs_ok) r.status = `MTO_PST_BAD_FCS;
  return r;
endfunction

// Build a PTP header and body
function automatic byte_q_t ptp_message(
    logic [3:0] msg_type, logic [7:0] domain, logic [15:0] flags, logic [63:0] corr,
    logic [79:0] src_id, logic [15:0] seq_id, logic [79:0] body_ts, logic [79:0] req_id);
  byte_q_t m;
  int len;
  len = ptp_needed(msg_type);
  m.push_back({4'h0, msg_type});
  m.push_back(8'h02);
  m.push_back(len[15:8]);
  m.push_back(len[7:0]);
  m.push_back(domain);
  m.push_back(8'h00);
  for (int i = 1; i >= 0; i--) m.push_back(flags[8*i+:8]);
  for (int i = 7; i >= 0; i--) m.push_back(corr[8*i+:8]);
  for (int i = 0; i < 4; i++) m.push_back(8'h00);
  for (int i = 9; i >= 0; i--) m.push_back(src_id[8*i+:8]);
  for (int i = 1; i >= 0; i--) m.push_back(seq_id[8*i+:8]);
  m.push_back(8'h00);
  m.push_back(8'h00);
  if (len >= 44) for (int i = 9; i >= 0; i--) m.push_back(body_ts[8*i+:8]);
  if (len >= 54) for (int i = 9; i >= 0; i--) m.push_back(req_id[8*i+:8]);
  return m;
endfunction

// Wrap a PTP message in Ethernet with optional VLAN tags, padded and with FCS
function automatic byte_q_t eth_frame(byte_q_t ptp, int vlans);
  byte_q_t f;
  for (int i = 0; i < 6; i++) f.push_back(i == 0 ? 8'h01 : 8'h1B);
  for (int i = 0; i < 6; i++) f.push_back(8'h02 + i);
  for (int v = 0; v < vlans; v++) begin
    f.push_back(v == 0 && vlans == 2 ? 8'h88 : 8'h81);
    f.push_back(v == 0 && vlans == 2 ? 8'hA8 : 8'h00);
    f.push_back(8'h00);
    f.push_back(8'h05 + v);
  end
  f.push_back(8'h88);
  f.push_back(8'hF7);
  foreach (ptp[i]) f.push_back(ptp[i]);
  while (f.size() < 60) f.push_back(8'h00);
  append_fcs(f);
  return f;
endfunction

// Wrap a PTP message in IPv4 and UDP
function automatic byte_q_t ipv4_frame(byte_q_t ptp, int ihl, logic [15:0] dport);
  byte_q_t f;
  int tot;
  for (int i = 0; i < 6; i++) f.push_back(i == 0 ? 8'h01 : 8'h5E);
  for (int i = 0; i < 6; i++) f.push_back(8'h02 + i);
  f.push_back(8'h08);
  f.push_back(8'h00);
  tot = 4 * ihl + 8 + ptp.size();
  f.push_back({4'h4, 4'(ihl)});
  f.push_back(8'h00);
  f.push_back(tot[15:8]);
  f.push_back(tot[7:0]);
  f.push_back(8'h00);
  f.push_back(8'h01);
  f.push_back(8'h40);
  f.push_back(8'h00);
  f.push_back(8'h01);
  f.push_back(8'd17);
  f.push_back(8'h00);
  f.push_back(8'h00);
  for (int i = 0; i < 8; i++) f.push_back(8'h0A);
  for (int i = 20; i < 4 * ihl; i++) f.push_back(8'h01);
  f.push_back(8'h01);
  f.push_back(8'h3F);
  f.push_back(dport[15:8]);
  f.push_back(dport[7:0]);
  f.push_back(8'((ptp.size() + 8) >> 8));
  f.push_back(8'(ptp.size() + 8));
  f.push_back(8'h00);
  f.push_back(8'h00);
  foreach (ptp[i]) f.push_back(ptp[i]);
  while (f.size() < 60) f.push_back(8'h00);
  append_fcs(f);
  return f;
endfunction

// Wrap a PTP message in IPv6 and UDP
function automatic byte_q_t ipv6_frame(byte_q_t ptp, logic [15:0] dport);
  byte_q_t f;
  int plen;
  for (int i = 0; i < 6; i++) f.push_back(i < 2 ? 8'h33 : 8'h01);
  for (int i = 0; i < 6; i++) f.push_back(8'h02 + i);
  f.push_back(8'h86);
  f.push_back(8'hDD);
  plen = 8 + ptp.size();
  f.push_back(8'h60);
  f.push_back(8'h00);
  f.push_back(8'h00);
  f.push_back(8'h00);
  f.push_back(plen[15:8]);
  f.push_back(plen[7:0]);
  f.push_back(8'd17);
  f.push_back(8'd1);
  for (int i = 0; i < 32; i++) f.push_back(8'hFE);
  f.push_back(8'h01);
  f.push_back(8'h3F);
  f.push_back(dport[15:8]);
  f.push_back(dport[7:0]);
  f.push_back(plen[15:8]);
  f.push_back(plen[7:0]);
  f.push_back(8'h00);
  f.push_back(8'h00);
  foreach (ptp[i]) f.push_back(ptp[i]);
  while (f.size() < 60) f.push_back(8'h00);
  append_fcs(f);
  return f;
endfunction

// One XGMII word
typedef struct packed {
  logic [7:0]  ctrl;
  logic [63:0] data;
} mii_word_t;

// Frame to XGMII words: start on lane 0 or 4, preamble, SFD, frame, terminate
function automatic void frame_to_mii(byte_q_t frame, int start_lane, ref mii_word_t words[$]);
  byte_q_t oct;
  bit is_ctrl[$];
  mii_word_t w;
  for (int i = 0; i < start_lane; i++) begin
    oct.push_back(`MTO_XGMII_IDLE);
    is_ctrl.push_back(1);
  end
  oct.push_back(`MTO_XGMII_START);
  is_ctrl.push_back(1);
  for (int i = 0; i < 6; i++) begin
    oct.push_back(`MTO_XGMII_PRE);
    is_ctrl.push_back(0);
  end
  oct.push_back(`MTO_XGMII_SFD);
  is_ctrl.push_back(0);
  foreach (frame[i]) begin
    oct.push_back(frame[i]);
    is_ctrl.push_back(0);
  end
  oct.push_back(`MTO_XGMII_TERM);
  is_ctrl.push_back(1);
  while (oct.size() % 8 != 0) begin
    oct.push_back(`MTO_XGMII_IDLE);
    is_ctrl.push_back(1);
  end
  for (int i = 0; i < oct.size(); i += 8) begin
    for (int k = 0; k < 8; k++) begin
      w.data[8*k+:8] = oct[i+k];
      w.ctrl[k] = is_ctrl[i+k];
    end
    words.push_back(w);
  end
endfunction
