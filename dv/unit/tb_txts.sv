// Marettimo-PTP transmit path testbench

`timescale 1ps / 1ps
`include "mto_defs.vh"

module tb_txts;

  localparam int DEPTH = 8;
  localparam int LAT = `MTO_TX_LAT;
  localparam int LA = `MTO_TX_LA;
  localparam longint SECOND = 64'd1_000_000_000 << 16;
  localparam longint TOD_INC = 167772;
  localparam longint TOD_BLOCK = 1700;
  localparam longint LANE4_OFS = 83886;
  localparam int MAX_CYCLES = 800000;
  localparam int MAX_FAIL = 20;

  localparam int ENC_ETH = 0;
  localparam int ENC_IPV4 = 1;
  localparam int ENC_IPV6 = 2;
  localparam int ENC_OTHER = 3;

  typedef enum int {
    K_EVENT,
    K_GENERAL,
    K_NOT_PTP,
    K_BAD_FCS,
    K_RUNT,
    K_ABORT,
    K_MALFORMED
  } kind_t;

  // A frame as sent, octets from the destination address through the FCS
  typedef struct {
    kind_t        kind;
    logic [3:0]   msg_type;
    logic [7:0]   domain;
    logic [15:0]  seq;
    byte unsigned oct[$];
    int           err_at;
    bit           cand;
    int           hdr_off;
    int           encap;
    int           vlans;
    string        name;
  } frame_t;

  // Settings of a PTP frame built for the one-step tests
  typedef struct {
    int          encap;
    int          vlans;
    int          ihl;
    logic [3:0]  msg_type;
    bit          two_step;
    int          frag;
    logic [15:0] udp_port;
    int          extra;
    int          keep;
    bit          pad;
    bit          bad_fcs;
    int          err_at;
    logic [63:0] corr;
  } ptp_cfg_t;

  typedef struct packed {
    logic [3:0]  msg_type;
    logic [7:0]  domain;
    logic [15:0] seq;
    logic [93:0] ts;
    logic [7:0]  gen;
    logic [7:0]  cfg_gen;
    logic [47:0] pstep;
  } rec_t;

  logic                    clk = 1'b0;
  logic                    rst;
  logic [            63:0] s_tx_data;
  logic [             7:0] s_tx_ctrl;
  wire  [            63:0] m_tx_data;
  wire  [             7:0] m_tx_ctrl;
  logic [   `MTO_TS_W-1:0] tod_la;
  logic [  `MTO_GEN_W-1:0] tod_la_gen;
  logic [`MTO_PSTEP_W-1:0] tod_la_pstep;
  logic [            31:0] cfg_tx_lat;
  logic [  `MTO_GEN_W-1:0] cfg_gen;
  logic                    cfg_one_step_en;
  logic                    cfg_one_step_norec;
  wire                     m_rec_valid;
  wire  [  `MTO_TXR_W-1:0] m_rec;
  logic                    fifo_pop;
  wire  [ `MTO_HREC_W-1:0] fifo_data;
  wire  [             6:0] fifo_level;
  wire  [             3:0] cnt_inc;

  always #1280 clk = ~clk;

  // Histories per cycle
  longint cyc = 0;
  logic [71:0] sent_hist[longint];
  bit rst_hist[longint];
  logic [31:0] lat_hist[longint];
  logic [7:0] cfg_gen_hist[longint];
  bit en_hist[longint];
  bit norec_hist[longint];

  // Scoreboards
  rec_t exp_rec[$];
  rec_t host_q[$];
  int exp_seen = 0;
  int exp_drop = 0;
  int exp_read = 0;
  int exp_bad = 0;
  int got_seen = 0;
  int got_drop = 0;
  int got_read = 0;
  int got_bad = 0;
  int records = 0;
  int lane4_records = 0;
  int carry_records = 0;
  int overlap_cycles = 0;
  longint last_rec_cyc = -100;
  bit pop_eager = 1'b0;
  bit sof_next = 1'b0;
  bit sof_next_lane4 = 1'b0;
  bit out_check_en = 1'b0;

  logic [31:0] cfg_tx_lat_next = 32'd0;
  logic [7:0] cfg_gen_next = 8'd0;
  bit en_next = 1'b0;
  bit norec_next = 1'b0;
  bit cfg_toggle = 1'b0;
  int pop_gap = 0;
  bit rst_drive = 1'b1;
  bit garbage = 1'b0;
  int passed = 0;
  int failed = 0;

  // One-step results
  logic [7:0] patch_mask[longint];
  logic [63:0] patch_data[longint];
  int edited = 0;
  int edited_kind[string];
  int quiet_frames = 0;
  int out_frames = 0;
  int other_frames = 0;
  int no_slot_event = 0;
  int unedited_cand = 0;
  int edit_carry = 0;
  int edit_roll = 0;
  int straddle_sec = 0;
  int straddle_ns = 0;
  int bad_fcs_edits = 0;
  int abort_edits = 0;
  int words_checked = 0;
  int words_edited = 0;

  // Latency of the start and terminate words, edited frames and the others
  longint start_in[$];
  longint term_in[$];
  longint pending_start_lat;
  int lat_min[2];
  int lat_max[2];
  int lat_count[2];

  // Frame leaving the DUT
  bit out_open = 1'b0;
  frame_t out_fr;
  bit out_edit;
  byte unsigned out_exp[$];
  byte unsigned out_got[$];
  logic [93:0] out_ts;

  // Capture of the edited frames
  int pcap_fd = 0;
  int exp_fd = 0;
  int pcap_frames = 0;

  mto_txts #(
      .TS_FIFO_DEPTH(DEPTH)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .s_tx_data         (s_tx_data),
      .s_tx_ctrl         (s_tx_ctrl),
      .m_tx_data         (m_tx_data),
      .m_tx_ctrl         (m_tx_ctrl),
      .tod_la            (tod_la),
      .tod_la_gen        (tod_la_gen),
      .tod_la_pstep      (tod_la_pstep),
      .cfg_tx_lat        (cfg_tx_lat),
      .cfg_gen           (cfg_gen),
      .cfg_one_step_en   (cfg_one_step_en),
      .cfg_one_step_norec(cfg_one_step_norec),
      .m_rec_valid       (m_rec_valid),
      .m_rec             (m_rec),
      .fifo_pop          (fifo_pop),
      .fifo_data         (fifo_data),
      .fifo_level        (fifo_level),
      .cnt_inc           (cnt_inc)
  );

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR at cycle %0d: %s", cyc, what);
      if (failed >= MAX_FAIL) finish();
    end
  endfunction

  function automatic void finish();
    if (pcap_fd != 0) $fclose(pcap_fd);
    if (exp_fd != 0) $fclose(exp_fd);
    $display("tb_txts: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_txts: failures");
    $finish;
  endfunction

  // TOD sequence, TOD(n) being the time of edge n
  function automatic logic [93:0] tod(input longint n);
    longint total;
    longint sec;
    total = SECOND - TOD_BLOCK / 2 * TOD_INC + (n % TOD_BLOCK) * TOD_INC;
    sec   = 48'h0000_1234_5600 + n / TOD_BLOCK + total / SECOND;
    return {sec[47:0], 46'(total % SECOND)};
  endfunction

  function automatic logic [7:0] gen_of(input longint n);
    return 8'(n / 1300 + 7);
  endfunction

  // Pending step that comes with TOD(n), a new value every cycle of either sign
  function automatic logic [47:0] pstep_of(input longint n);
    logic [63:0] mix = 64'(n) * 64'h9E37_79B9_7F4A_7C15;
    return mix[63:16];
  endfunction

  function automatic logic [93:0] ts_add(input logic [93:0] t, input longint ofs);
    longint nsf;
    logic [47:0] sec;
    nsf = longint'(t[45:0]) + ofs;
    sec = t[93:46];
    if (nsf >= SECOND) begin
      nsf -= SECOND;
      sec += 1;
    end
    return {sec, 46'(nsf)};
  endfunction

  // Frame bytes
  function automatic logic [31:0] crc32(input byte unsigned d[$]);
    logic [31:0] c = 32'hFFFF_FFFF;
    foreach (d[i]) begin
      c ^= {24'h0, d[i]};
      repeat (8) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    end
    return ~c;
  endfunction

  function automatic void push_fcs(ref byte unsigned f[$], input bit bad);
    logic [31:0] c = crc32(f);
    if (bad) c ^= 32'h0000_0100;
    f = {f, c[7:0], c[15:8], c[23:16], c[31:24]};
  endfunction

  function automatic logic [31:0] swap32(input logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  function automatic void push_be(ref byte unsigned f[$], input logic [79:0] value, input int n);
    for (int i = n - 1; i >= 0; i--) f.push_back(value[8*i+:8]);
  endfunction

  function automatic void push_rand(ref byte unsigned f[$], input int n);
    repeat (n) f.push_back(8'($urandom));
  endfunction

  function automatic int need_len(input logic [3:0] msg_type);
    case (msg_type)
      4'h0, 4'h1, 4'h2, 4'h8: return 44;
      4'h3, 4'h9, 4'hA: return 54;
      default: return 34;
    endcase
  endfunction

  function automatic logic [63:0] field_at(input byte unsigned f[$], input int at, input int n);
    logic [63:0] value = '0;
    for (int i = 0; i < n; i++) value = {value[55:0], f[at+i]};
    return value;
  endfunction

  // Status and one-step rules of the specification, from the octets
  function automatic void classify(ref frame_t fr, input bit net_ok, input bit bad_fcs);
    int len = fr.oct.size();
    int payload = len - 4;
    int hdr = fr.hdr_off;
    bit present = (payload >= hdr + 2);
    bit cls = net_ok && present && (fr.oct[hdr+1][3:0] == 4'd2);
    logic [3:0] msg_type = present ? fr.oct[hdr][3:0] : 4'd0;
    int need = need_len(msg_type);
    int mlen = (payload >= hdr + 4) ? int'({fr.oct[hdr+2], fr.oct[hdr+3]}) : 0;
    bit complete = (payload >= hdr + need) && (mlen >= need);

    fr.msg_type = msg_type;
    fr.domain = (payload >= hdr + 5) ? fr.oct[hdr+4] : 8'd0;
    fr.seq = (payload >= hdr + 32) ? 16'(field_at(fr.oct, hdr + 30, 2)) : 16'd0;
    if (fr.err_at >= 0) fr.kind = K_ABORT;
    else if (bad_fcs) fr.kind = K_BAD_FCS;
    else if (len < 64) fr.kind = K_RUNT;
    else if (cls && !complete) fr.kind = K_MALFORMED;
    else if (!cls) fr.kind = K_NOT_PTP;
    else if (msg_type < 4) fr.kind = K_EVENT;
    else fr.kind = K_GENERAL;

    // One-step Sync over Ethernet or IPv4, whatever happens later in the frame
    fr.cand = 1'b0;
    if ((fr.encap == ENC_ETH || fr.encap == ENC_IPV4) && net_ok && len >= hdr + 16) begin
      fr.cand = (fr.oct[hdr][3:0] == `MTO_MSG_SYNC) && (fr.oct[hdr+1][3:0] == 4'd2) &&
          !fr.oct[hdr+6][1] && ({fr.oct[hdr+2], fr.oct[hdr+3]} >= 16'd44);
    end
  endfunction

  // Ethernet PTP frames with two-step Syncs and other traffic
  function automatic void build_frame(ref frame_t fr, input bit vlan);
    int ptp_len;
    byte unsigned f[$];
    f = {8'h01, 8'h1B, 8'h19, 8'h00, 8'h00, 8'h00, 8'h00, 8'h11, 8'h22, 8'h33, 8'h44, 8'h55};
    if (vlan) f = {f, 8'h81, 8'h00, 8'h00, 8'h05};
    fr.vlans   = vlan;
    fr.hdr_off = vlan ? 18 : 14;
    if (fr.kind == K_NOT_PTP) begin
      fr.encap = ENC_OTHER;
      f = {f, 8'h08, 8'h00, 8'h45, 8'h00, 8'h00, 8'h2E, 8'h00, 8'h00, 8'h00, 8'h00, 8'h40, 8'h06};
      repeat (40) f.push_back(8'($urandom));
    end else begin
      fr.encap = ENC_ETH;
      ptp_len = (fr.msg_type == `MTO_MSG_PDELAY_REQ || fr.msg_type == `MTO_MSG_DELAY_RESP) ?
          54 : 44;
      f = {
        f,
        8'h88,
        8'hF7,
        8'(fr.msg_type),
        8'h02,
        8'(ptp_len >> 8),
        8'(ptp_len),
        fr.domain,
        8'h00,
        8'h02,
        8'h00
      };
      repeat (8) f.push_back(8'($urandom));
      repeat (4) f.push_back(8'h00);
      repeat (10) f.push_back(8'($urandom));
      f = {f, fr.seq[15:8], fr.seq[7:0], 8'h00, 8'h00};
      repeat (ptp_len - 34) f.push_back(8'($urandom));
      if (fr.kind == K_RUNT) f = f[0:39];
    end
    while (fr.kind != K_RUNT && f.size() < 60) f.push_back(8'h00);
    push_fcs(f, fr.kind == K_BAD_FCS);
    fr.oct = f;
    fr.err_at = (fr.kind == K_ABORT) ? $urandom_range(20, 50) : -1;
    fr.cand = 1'b0;
  endfunction

  // PTP frames over Ethernet, IPv4 and IPv6 for the one-step tests
  function automatic ptp_cfg_t one_step_cfg(input int encap, input int vlans);
    ptp_cfg_t c;
    c.encap = encap;
    c.vlans = vlans;
    c.ihl = 5;
    c.msg_type = `MTO_MSG_SYNC;
    c.two_step = 1'b0;
    c.frag = 0;
    c.udp_port = 16'd319;
    c.extra = 0;
    c.keep = -1;
    c.pad = 1'b1;
    c.bad_fcs = 1'b0;
    c.err_at = -1;
    c.corr = {$urandom, $urandom};
    return c;
  endfunction

  function automatic frame_t build_ptp(input ptp_cfg_t c, input string name);
    frame_t fr;
    byte unsigned p[$];
    byte unsigned f[$];
    bit net_ok;
    int mlen = need_len(c.msg_type) + c.extra;

    // PTP message
    p = {8'({4'($urandom), c.msg_type}), 8'({4'($urandom), 4'd2}), 8'(mlen >> 8), 8'(mlen)};
    p.push_back(8'($urandom_range(0, 3)));
    push_rand(p, 1);
    p.push_back({6'($urandom), c.two_step, 1'($urandom)});
    push_rand(p, 1);
    push_be(p, c.corr, 8);
    push_rand(p, 4 + 10 + 2 + 2 + 10);
    push_rand(p, mlen - 44);
    if (c.keep >= 0 && c.keep < p.size()) p = p[0:c.keep-1];

    // Link and network headers
    f = {8'h01, 8'h1B, 8'h19, 8'h00, 8'h00, 8'h00, 8'h00, 8'h11, 8'h22, 8'h33, 8'h44, 8'h55};
    for (int v = 0; v < c.vlans; v++) begin
      push_be(f, (v == 0 && c.vlans == 2) ? 16'h88A8 : 16'h8100, 2);
      push_rand(f, 2);
    end
    fr.hdr_off = 14 + 4 * c.vlans;
    case (c.encap)
      ENC_ETH: begin
        push_be(f, 16'h88F7, 2);
        net_ok = (c.vlans <= 2);
      end
      ENC_IPV4: begin
        push_be(f, 16'h0800, 2);
        f.push_back({4'd4, 4'(c.ihl)});
        push_rand(f, 1);
        push_be(f, 16'(4 * c.ihl + 8 + p.size()), 2);
        push_rand(f, 2);
        case (c.frag)
          1: push_be(f, 16'h2000, 2);
          2: push_be(f, 16'($urandom_range(1, 8191)), 2);
          default: push_be(f, $urandom_range(1) ? 16'h4000 : 16'h0000, 2);
        endcase
        f = {f, 8'd64, 8'd17};
        push_rand(f, 10 + 4 * (c.ihl - 5));
        push_rand(f, 2);
        push_be(f, c.udp_port, 2);
        push_be(f, 16'(8 + p.size()), 2);
        push_be(f, 16'($urandom_range(1, 16'hFFFF)), 2);
        fr.hdr_off += 4 * c.ihl + 8;
        net_ok = (c.frag == 0) && (c.udp_port == 319 || c.udp_port == 320);
      end
      default: begin
        push_be(f, 16'h86DD, 2);
        f.push_back(8'h60);
        push_rand(f, 3);
        push_be(f, 16'(8 + p.size()), 2);
        f = {f, 8'd17, 8'd64};
        push_rand(f, 32 + 2);
        push_be(f, c.udp_port, 2);
        push_be(f, 16'(8 + p.size()), 2);
        push_rand(f, 2);
        fr.hdr_off += 48;
        net_ok = (c.udp_port == 319 || c.udp_port == 320);
      end
    endcase
    f = {f, p};
    if (c.pad) while (f.size() < 60) f.push_back(8'h00);
    push_fcs(f, c.bad_fcs);

    fr.oct = f;
    fr.err_at = (c.err_at < f.size()) ? c.err_at : -1;
    fr.encap = c.encap;
    fr.vlans = c.vlans;
    fr.name = name;
    classify(fr, net_ok, c.bad_fcs);
    return fr;
  endfunction

  // Lane stream towards the DUT, {ctrl, data} per lane
  logic [8:0] lanes[$];
  int ipg_idles = 11;
  frame_t frames_in[$];
  bit gen_term_q[$];

  function automatic void add_idles(input int n);
    repeat (n) lanes.push_back({1'b1, `MTO_XGMII_IDLE});
  endfunction

  function automatic void add_frame(input frame_t fr, input bit lane4);
    // Align the start character to lane 0 or lane 4
    while ((lanes.size() % 8) != (lane4 ? 4 : 0)) lanes.push_back({1'b1, `MTO_XGMII_IDLE});
    lanes.push_back({1'b1, `MTO_XGMII_START});
    repeat (6) lanes.push_back({1'b0, `MTO_XGMII_PRE});
    lanes.push_back({1'b0, `MTO_XGMII_SFD});
    foreach (fr.oct[i]) begin
      if (i == fr.err_at) lanes.push_back({1'b1, `MTO_XGMII_ERROR});
      else lanes.push_back({1'b0, fr.oct[i]});
    end
    lanes.push_back({1'b1, `MTO_XGMII_TERM});
    add_idles(ipg_idles);
    frames_in.push_back(fr);
    gen_term_q.push_back(fr.err_at < 0);
  endfunction

  // Start of a frame that a reset will cut, kept out of the scoreboards
  function automatic void add_cut_start(input frame_t fr);
    lanes.push_back({1'b1, `MTO_XGMII_START});
    repeat (6) lanes.push_back({1'b0, `MTO_XGMII_PRE});
    lanes.push_back({1'b0, `MTO_XGMII_SFD});
    foreach (fr.oct[i]) lanes.push_back({1'b0, fr.oct[i]});
  endfunction

  // Frame for the malformed streams. The start goes on the next four-lane
  // boundary when packed is set, right behind the previous frame, and the
  // frame ends with a terminate only when term is set. Without one, the
  // first octet not kept ends it, as an idle or the next frame's start.
  function automatic void add_frame_ext(input frame_t fr, input bit term, input int keep,
                                        input bit packed_start, input bit lane4);
    bit start4;
    if (keep == 0) fr.oct.delete();
    else if (keep > 0 && keep < fr.oct.size()) fr.oct = fr.oct[0:keep-1];
    if (!term) begin
      if (fr.err_at < 0 || fr.err_at >= fr.oct.size()) fr.err_at = fr.oct.size();
      fr.kind = K_ABORT;
    end
    if (packed_start) begin
      while ((lanes.size() % 4) != 0) lanes.push_back({1'b1, `MTO_XGMII_IDLE});
      start4 = (lanes.size() % 8) == 4;
    end else begin
      start4 = lane4;
      while ((lanes.size() % 8) != (start4 ? 4 : 0)) lanes.push_back({1'b1, `MTO_XGMII_IDLE});
    end
    lanes.push_back({1'b1, `MTO_XGMII_START});
    repeat (6) lanes.push_back({1'b0, `MTO_XGMII_PRE});
    lanes.push_back({1'b0, `MTO_XGMII_SFD});
    foreach (fr.oct[i]) begin
      if (i == fr.err_at) lanes.push_back({1'b1, `MTO_XGMII_ERROR});
      else lanes.push_back({1'b0, fr.oct[i]});
    end
    if (term) lanes.push_back({1'b1, `MTO_XGMII_TERM});
    frames_in.push_back(fr);
    gen_term_q.push_back(term && fr.err_at < 0);
  endfunction

  // A few octets, with a good FCS when there is room for one
  function automatic frame_t tiny_frame(input int n);
    frame_t fr;
    push_rand(fr.oct, n);
    if (n >= 4) begin
      fr.oct = fr.oct[0:n-5];
      push_fcs(fr.oct, 1'b0);
    end
    fr.kind = (n >= 4) ? K_RUNT : K_BAD_FCS;
    fr.msg_type = 4'd0;
    fr.domain = 8'd0;
    fr.seq = 16'd0;
    fr.err_at = -1;
    fr.cand = 1'b0;
    fr.hdr_off = 14;
    fr.encap = ENC_OTHER;
    fr.vlans = 0;
    fr.name = "tiny";
    return fr;
  endfunction

  // Framing of the stream as the parser sees it, word by word: a start opens
  // a frame unless a control character falls in its preamble, and the first
  // control character from the SOF lane on ends it. m_sof comes one cycle
  // after the SOF word and m_eof four cycles after the word with the end.
  bit fm_pend = 1'b0;
  bit fm_pend_lane4 = 1'b0;
  bit fm_open = 1'b0;
  longint fm_sof_at[$];
  longint fm_eof_at[$];
  int model_frames = 0;

  // Slots as the specification gives them: a start takes one of the two
  // slots if one is free after the ends of the same cycle
  bit slot_open[$];
  int slot_held = 0;
  bit slot_q[$];
  int no_slot = 0;
  int three_open = 0;

  function automatic void frame_model(input logic [71:0] w, input longint c, input bit in_rst);
    logic [7:0] ctrl = w[71:64];
    logic [7:0] end_lanes;
    bit sof_here;

    if (in_rst) begin
      fm_pend = 1'b0;
      fm_open = 1'b0;
      fm_sof_at.delete();
      fm_eof_at.delete();
      slot_open.delete();
      slot_held = 0;
      return;
    end

    // Ends and starts of this cycle, ends first
    while (fm_eof_at.size() != 0 && fm_eof_at[0] == c) begin
      void'(fm_eof_at.pop_front());
      if (slot_open.size() == 0) begin
        check(1'b0, "model: frame end with no open frame");
      end else if (slot_open.pop_front()) begin
        slot_held--;
      end
    end
    while (fm_sof_at.size() != 0 && fm_sof_at[0] == c) begin
      bit held = (slot_held < 2);
      void'(fm_sof_at.pop_front());
      if (slot_open.size() == 2) three_open++;
      slot_open.push_back(held);
      slot_q.push_back(held);
      if (held) slot_held++;
      else no_slot++;
    end

    // Framing of the word entering in this cycle
    sof_here = fm_pend && (!fm_pend_lane4 || ctrl[3:0] == 4'd0);
    if (sof_here) begin
      fm_sof_at.push_back(c + 1);
      fm_open = 1'b1;
      model_frames++;
    end
    end_lanes = ctrl & ((sof_here && fm_pend_lane4) ? 8'hF0 : 8'hFF);
    if (fm_open && end_lanes != 8'd0) begin
      int k = 0;
      while (!end_lanes[k]) k++;
      fm_eof_at.push_back(c + 4);
      fm_open = 1'b0;
      if (gen_term_q.size() == 0) begin
        check(1'b0, "model: frame end with no frame sent");
      end else begin
        bit term = gen_term_q.pop_front();
        check(term == (w[8*k+:8] == `MTO_XGMII_TERM), $sformatf(
              "model: frame %0d ended by %h on lane %0d", model_frames, w[8*k+:8], k));
      end
    end
    if (ctrl[4] && w[39:32] == `MTO_XGMII_START) begin
      fm_pend = (ctrl[7:5] == 3'd0);
      fm_pend_lane4 = 1'b1;
    end else if (ctrl[0] && w[7:0] == `MTO_XGMII_START) begin
      fm_pend = (ctrl[7:1] == 7'd0);
      fm_pend_lane4 = 1'b0;
    end else begin
      fm_pend = 1'b0;
    end
  endfunction

  function automatic frame_t random_frame();
    frame_t fr;
    int r = $urandom_range(0, 99);
    fr.domain = 8'($urandom_range(0, 3));
    fr.seq = 16'($urandom);
    fr.msg_type = `MTO_MSG_SYNC;
    fr.name = "random";
    if (r < 30) fr.kind = K_EVENT;
    else if (r < 45) begin
      fr.kind = K_EVENT;
      fr.msg_type = `MTO_MSG_DELAY_REQ;
    end else if (r < 55) begin
      fr.kind = K_EVENT;
      fr.msg_type = `MTO_MSG_PDELAY_REQ;
    end else if (r < 70) begin
      fr.kind = K_GENERAL;
      fr.msg_type = `MTO_MSG_FOLLOW_UP;
    end else if (r < 78) fr.kind = K_NOT_PTP;
    else if (r < 86) fr.kind = K_BAD_FCS;
    else if (r < 93) fr.kind = K_RUNT;
    else fr.kind = K_ABORT;
    build_frame(fr, ($urandom_range(0, 7) == 0));
    return fr;
  endfunction

  function automatic void add_traffic(input int n, input int gap_max);
    repeat (n) begin
      add_frame(random_frame(), 1'($urandom));
      add_idles(8 * $urandom_range(0, gap_max));
    end
  endfunction

  // One-step Syncs mixed with every kind of frame that must pass unchanged
  function automatic frame_t mixed_frame();
    int r = $urandom_range(0, 99);
    ptp_cfg_t c = one_step_cfg($urandom_range(0, 1), $urandom_range(0, 2));
    c.ihl   = $urandom_range(5, 15);
    c.extra = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 120) : 0;
    if (r < 35) return build_ptp(c, "one-step");
    if (r < 45) return random_frame();
    if (r < 50) c.two_step = 1'b1;
    else if (r < 55) c.encap = ENC_IPV6;
    else if (r < 60) c.msg_type = `MTO_MSG_DELAY_REQ;
    else if (r < 64) c.frag = $urandom_range(1, 2);
    else if (r < 70) c.bad_fcs = 1'b1;
    else if (r < 76) c.err_at = $urandom_range(20, 140);
    else if (r < 82) c.keep = $urandom_range(0, 43);
    else if (r < 86) begin
      c.keep = $urandom_range(0, 43);
      c.pad  = 1'b0;
    end else if (r < 90) c.udp_port = 16'd320;
    else if (r < 94) c.msg_type = `MTO_MSG_FOLLOW_UP;
    else c.corr = {32'hFFFF_FFFF, 16'hFFFF, 16'($urandom)};
    if (c.encap == ENC_IPV4 && $urandom_range(0, 3) == 0) c.ihl = 15;
    return build_ptp(c, "mixed");
  endfunction

  // Good event frames among runts, frames with no terminate, starts right
  // behind the previous frame and error characters
  function automatic void add_malformed(input int n);
    repeat (n) begin
      frame_t fr;
      ptp_cfg_t c;
      int r = $urandom_range(0, 99);
      bit term = 1'b1;
      int keep = -1;
      bit packed_start = ($urandom_range(0, 3) != 0);
      if (r < 30) begin
        c = one_step_cfg($urandom_range(0, 1), $urandom_range(0, 2));
        if ($urandom_range(0, 3) == 0) c.msg_type = `MTO_MSG_DELAY_REQ;
        fr = build_ptp(c, "malformed good");
      end else if (r < 45) begin
        fr = random_frame();
      end else if (r < 60) begin
        c = one_step_cfg($urandom_range(0, 1), $urandom_range(0, 2));
        fr = $urandom_range(0, 1) ? random_frame() : build_ptp(c, "no terminate");
        term = 1'b0;
        keep = 4 * $urandom_range(0, fr.oct.size() / 4);
      end else if (r < 85) begin
        term = $urandom_range(0, 1);
        fr   = tiny_frame(term ? $urandom_range(0, 12) : 4 * $urandom_range(0, 3));
      end else begin
        c = one_step_cfg($urandom_range(0, 1), $urandom_range(0, 2));
        c.err_at = $urandom_range(0, 120);
        fr = build_ptp(c, "error character");
      end
      add_frame_ext(fr, term, keep, packed_start, 1'($urandom));
      if (!packed_start) add_idles($urandom_range(0, 12));
    end
  endfunction

  function automatic bit rst_within(input longint from, input longint to);
    for (longint k = from; k <= to; k++) if (rst_hist.exists(k) && rst_hist[k]) return 1'b1;
    return 1'b0;
  endfunction

  // Expected edit of a one-step Sync, from the specification
  function automatic void edit_frame(ref byte unsigned o[$], input logic [93:0] ts, input int hdr,
                                     input bit ipv4, input bit term);
    int len = o.size();
    byte unsigned d[$];
    logic [31:0] syndrome = '0;
    logic [63:0] corr;
    logic [47:0] sec = ts[`MTO_TS_SEC];
    logic [31:0] ns = {2'b00, ts[`MTO_TS_NS]};
    logic [31:0] fcs;

    if (term) begin
      d = o[0:len-5];
      syndrome = crc32(d) ^ {o[len-1], o[len-2], o[len-3], o[len-4]};
    end
    corr = field_at(o, hdr + 8, 8) + 64'(ts[`MTO_TS_FRAC]);
    for (int i = 0; i < 8; i++) o[hdr+8+i] = corr[8*(7-i)+:8];
    for (int i = 0; i < 6; i++) o[hdr+34+i] = sec[8*(5-i)+:8];
    for (int i = 0; i < 4; i++) o[hdr+40+i] = ns[8*(3-i)+:8];
    if (ipv4) begin
      o[hdr-2] = 8'h00;
      o[hdr-1] = 8'h00;
    end
    if (term) begin
      d   = o[0:len-5];
      fcs = crc32(d) ^ syndrome;
      for (int i = 0; i < 4; i++) o[len-4+i] = fcs[8*i+:8];
    end
  endfunction

  // Libpcap file with an Ethernet link type, and one expectation line per frame
  function automatic void put_le(input int fd, input logic [31:0] value, input int n);
    for (int i = 0; i < n; i++) $fwrite(fd, "%c", value[8*i+:8]);
  endfunction

  function automatic void pcap_open(input string path, input string exp_path);
    pcap_fd = $fopen(path, "wb");
    exp_fd  = $fopen(exp_path, "w");
    if (pcap_fd == 0 || exp_fd == 0) begin
      check(1'b0, $sformatf("cannot open %s or %s", path, exp_path));
      finish();
    end
    put_le(pcap_fd, 32'hA1B2_C3D4, 4);
    put_le(pcap_fd, 32'd2, 2);
    put_le(pcap_fd, 32'd4, 2);
    put_le(pcap_fd, 32'd0, 4);
    put_le(pcap_fd, 32'd0, 4);
    put_le(pcap_fd, 32'd65535, 4);
    put_le(pcap_fd, 32'd1, 4);
    $fwrite(exp_fd, "# frame messagetype twostep seconds nanoseconds correction sequenceid");
    $fwrite(exp_fd, " udp_checksum fcs name\n");
  endfunction

  function automatic void pcap_write(input byte unsigned got[$], input frame_t fr,
                                     input byte unsigned want[$], input logic [93:0] ts,
                                     input bit fcs_good);
    longint ps = cyc * 2560;
    logic [63:0] corr = field_at(want, fr.hdr_off + 8, 8);
    pcap_frames++;
    if (pcap_fd == 0) return;
    put_le(pcap_fd, 32'(ps / 1_000_000_000_000), 4);
    put_le(pcap_fd, 32'((ps / 1_000_000) % 1_000_000), 4);
    put_le(pcap_fd, 32'(got.size()), 4);
    put_le(pcap_fd, 32'(got.size()), 4);
    foreach (got[i]) $fwrite(pcap_fd, "%c", got[i]);
    $fwrite(exp_fd, "%0d 0 0 %0d %0d %0d %0d %s %s %s\n", pcap_frames, ts[`MTO_TS_SEC],
            ts[`MTO_TS_NS], $signed(corr), fr.seq, (fr.encap == ENC_IPV4) ? "0" : "-",
            fcs_good ? "good" : "bad", fr.name);
  endfunction

  // Compare an edited frame that has left, field by field
  function automatic void out_frame_done(input bit term);
    int hdr = out_fr.hdr_off;
    int len = out_exp.size();
    bit fcs_good;
    string tag = $sformatf(
        "%s frame encap %0d vlans %0d hdr %0d len %0d",
        out_fr.name,
        out_fr.encap,
        out_fr.vlans,
        hdr,
        len
    );
    if (!out_edit) return;
    if (term) begin
      check(out_got.size() == len, $sformatf("%s: %0d octets out", tag, out_got.size()));
      if (out_got.size() != len) return;
    end else begin
      check(out_got.size() == out_fr.err_at, $sformatf("%s: cut at %0d", tag, out_got.size()));
      if (out_got.size() != out_fr.err_at) return;
    end
    check(field_at(out_got, hdr + 34, 6) == field_at(out_exp, hdr + 34, 6), {
          tag, ": originTimestamp seconds"});
    check(field_at(out_got, hdr + 40, 4) == field_at(out_exp, hdr + 40, 4), {
          tag, ": originTimestamp nanoseconds"});
    check(field_at(out_got, hdr + 8, 8) == field_at(out_exp, hdr + 8, 8), {tag, ": correctionField"
          });
    if (out_fr.encap == ENC_IPV4) begin
      check(field_at(out_got, hdr - 2, 2) == 0, {tag, ": UDP checksum"});
    end
    for (int i = 0; i < out_got.size(); i++) begin
      if (!((i >= hdr + 34 && i < hdr + 44) || (i >= hdr + 8 && i < hdr + 16) ||
            (i >= hdr - 2 && i < hdr) || (term && i >= len - 4))) begin
        if (out_got[i] != out_fr.oct[i]) begin
          check(1'b0, $sformatf("%s: octet %0d changed", tag, i));
          break;
        end
      end
    end
    if (!term) begin
      abort_edits++;
      return;
    end

    // The FCS is good exactly when it was good on the way in
    begin
      byte unsigned d[$] = out_got[0:len-5];
      byte unsigned s[$] = out_fr.oct[0:len-5];
      logic [31:0] fcs_out = 32'(field_at(out_got, len - 4, 4));
      logic [31:0] fcs_in = 32'(field_at(out_fr.oct, len - 4, 4));
      logic [31:0] syn_out = swap32(fcs_out) ^ crc32(d);
      logic [31:0] syn_in = swap32(fcs_in) ^ crc32(s);
      check(field_at(out_got, len - 4, 4) == field_at(out_exp, len - 4, 4), {tag, ": FCS"});
      check(syn_out == syn_in, $sformatf("%s: syndrome %08h expected %08h", tag, syn_out, syn_in));
      fcs_good = (syn_in == 0);
      if (!fcs_good) bad_fcs_edits++;
    end
    pcap_write(out_got, out_fr, out_exp, out_ts, fcs_good);
  endfunction

  // Latency of a start or terminate word
  function automatic void note_latency(input int lat, input bit edit);
    if (lat_count[edit] == 0 || lat < lat_min[edit]) lat_min[edit] = lat;
    if (lat_count[edit] == 0 || lat > lat_max[edit]) lat_max[edit] = lat;
    lat_count[edit]++;
  endfunction

  // Check the outputs of cycle n
  function automatic void observe(input longint n);
    logic [71:0] out_word = {m_tx_ctrl, m_tx_data};
    logic [71:0] exp_word;
    bit host_full;
    int first_lane = 0;

    // Fixed latency for every word, with the expected edits in place
    if (out_check_en) begin
      if (rst_within(n - LAT, n - 1)) exp_word = {8'hFF, {8{`MTO_XGMII_IDLE}}};
      else exp_word = sent_hist[n-LAT];
      if (patch_mask.exists(n)) begin
        for (int k = 0; k < 8; k++) begin
          if (patch_mask[n][k]) exp_word[8*k+:8] = patch_data[n][8*k+:8];
        end
        words_edited++;
        patch_mask.delete(n);
        patch_data.delete(n);
      end
      check(out_word === exp_word, $sformatf("m_tx %h expected %h", out_word, exp_word));
      words_checked++;
    end

    // Expected record and edit for the SOF word launched in this cycle
    if (sof_next) begin
      frame_t fr;
      longint ofs;
      logic [93:0] ts;
      sof_next = 1'b0;
      if (frames_in.size() == 0) begin
        check(1'b0, "SOF without a frame");
      end else begin
        bit edit;
        bit held;
        bit lane4 = sof_next_lane4;
        int ends_at;
        int need;
        fr = frames_in.pop_front();
        out_frames++;
        if (slot_q.size() == 0) begin
          check(1'b0, "SOF left before the model saw it");
          held = 1'b1;
        end else begin
          held = slot_q.pop_front();
        end
        ofs = (lane4 ? LANE4_OFS : 0) + longint'(lat_hist[n-LA]);
        ts = ts_add(tod(n), ofs);

        // Edited when every octet up to max(63, header + 47) is data
        ends_at = (fr.err_at >= 0) ? fr.err_at : fr.oct.size();
        need = (fr.hdr_off + 48 > 64) ? fr.hdr_off + 48 : 64;
        edit = en_hist[n-LA] && fr.cand && (ends_at >= need) && held;
        if (fr.cand && !edit) unedited_cand++;
        out_exp = fr.oct;
        if (edit) begin
          int shift = lane4 ? 4 : 0;
          edit_frame(out_exp, ts, fr.hdr_off, fr.encap == ENC_IPV4, fr.err_at < 0);
          foreach (out_exp[i]) begin
            if (out_exp[i] != fr.oct[i]) begin
              longint at = n + (i + shift) / 8;
              int k = (i + shift) % 8;
              if (!patch_mask.exists(at)) begin
                patch_mask[at] = '0;
                patch_data[at] = '0;
              end
              patch_mask[at][k] = 1'b1;
              patch_data[at][8*k+:8] = out_exp[i];
            end
          end
          edited++;
          edited_kind[$sformatf(
              "%s %s vlans %0d lane %0d",
              fr.name,
              (fr.encap==ENC_IPV4)?"ipv4" : "eth",
              fr.vlans,
              shift
          )]++;
          if (ts[`MTO_TS_SEC] != tod(n) >> 46) edit_carry++;
          if (tod(n) >> 46 != tod(n + (fr.oct.size() + shift) / 8) >> 46) edit_roll++;
          if (fr.vlans == 2 && (fr.hdr_off + 34 + shift) / 8 != (fr.hdr_off + 39 + shift) / 8)
            straddle_sec++;
          if (fr.vlans == 2 && (fr.hdr_off + 40 + shift) / 8 != (fr.hdr_off + 43 + shift) / 8)
            straddle_ns++;
        end

        // A frame without a slot gives no record and counts as bad
        if (!held && fr.kind == K_EVENT) no_slot_event++;
        if (held && fr.kind inside {K_GENERAL, K_NOT_PTP}) other_frames++;
        if (fr.kind == K_EVENT && edit && norec_hist[n-LA]) quiet_frames++;
        if (held && fr.kind == K_EVENT && !(edit && norec_hist[n-LA])) begin
          rec_t r;
          r.msg_type = fr.msg_type;
          r.domain = fr.domain;
          r.seq = fr.seq;
          r.ts = ts;
          if (longint'(tod(n) & 94'h3FFF_FFFF_FFFF) + ofs >= SECOND) carry_records++;
          if (lane4) lane4_records++;
          r.gen = gen_of(n);
          r.cfg_gen = cfg_gen_hist[n-LA];
          r.pstep = pstep_of(n);
          exp_rec.push_back(r);
        end
        if (fr.kind inside {K_BAD_FCS, K_RUNT, K_ABORT, K_MALFORMED} || !held) exp_bad++;

        // Start collecting the octets of the frame as it leaves
        out_open = 1'b1;
        out_fr = fr;
        out_edit = edit;
        out_ts = ts;
        out_got = {};
        first_lane = lane4 ? 4 : 0;
        note_latency(int'(pending_start_lat), edit);
      end
    end
    if (out_check_en && out_open) begin
      for (int k = first_lane; k < 8; k++) begin
        if (out_word[64+k]) begin
          out_open = 1'b0;
          out_frame_done(out_word[8*k+:8] == `MTO_XGMII_TERM);
          break;
        end
        out_got.push_back(out_word[8*k+:8]);
      end
    end

    // Latency of the start and terminate characters
    if (out_check_en) begin
      for (int k = 0; k < 8; k++) begin
        if (out_word[64+k] && out_word[8*k+:8] == `MTO_XGMII_START) begin
          if (start_in.size() == 0) check(1'b0, "start character out of nowhere");
          else pending_start_lat = n - start_in.pop_front();
        end
        if (out_word[64+k] && out_word[8*k+:8] == `MTO_XGMII_TERM) begin
          if (term_in.size() == 0) check(1'b0, "terminate character out of nowhere");
          else note_latency(int'(n - term_in.pop_front()), out_edit);
        end
      end
    end

    if (out_check_en && out_word[64] && out_word[7:0] == `MTO_XGMII_START) begin
      sof_next = 1'b1;
      sof_next_lane4 = 1'b0;
    end
    if (out_check_en && out_word[68] && out_word[39:32] == `MTO_XGMII_START) begin
      sof_next = 1'b1;
      sof_next_lane4 = 1'b1;
    end

    // Host FIFO state before this cycle's pop and push
    host_full = (host_q.size() == DEPTH);

    // Pops of the host FIFO
    if (fifo_pop) begin
      if (host_q.size() == 0) begin
        check(1'b0, "pop without a host record");
      end else begin
        rec_t h = host_q.pop_front();
        check(
            fifo_data[`MTO_HREC_TS] == h.ts && fifo_data[`MTO_HREC_COARSE] == 1'b0 &&
                  fifo_data[`MTO_HREC_MSG_TYPE] == h.msg_type &&
                  fifo_data[`MTO_HREC_DOMAIN] == h.domain &&
                  fifo_data[`MTO_HREC_SEQ_ID] == h.seq,
            $sformatf("host record %h, expected seq %h ts %h", fifo_data, h.seq, h.ts));
        check(int'(fifo_level) == host_q.size() + 1, $sformatf(
              "level %0d expected %0d", fifo_level, host_q.size() + 1));
        exp_read++;
      end
    end

    // Records against the expected ones
    if (m_rec_valid) begin
      rec_t r;
      rec_t e;
      r.msg_type = m_rec[`MTO_TXR_MSG_TYPE];
      r.domain = m_rec[`MTO_TXR_DOMAIN];
      r.seq = m_rec[`MTO_TXR_SEQ_ID];
      r.ts = m_rec[`MTO_TXR_TS];
      r.gen = m_rec[`MTO_TXR_GEN];
      r.cfg_gen = m_rec[`MTO_TXR_CFG_GEN];
      r.pstep = m_rec[`MTO_TXR_PSTEP];
      if (exp_rec.size() == 0) begin
        check(1'b0, "unexpected TX record");
      end else begin
        e = exp_rec.pop_front();
        check(r == e, $sformatf(
              "record type %0d seq %h ts %h gen %0d cfg_gen %0d pstep %h, expected type %0d seq %h ts %h gen %0d cfg_gen %0d pstep %h",
              r.msg_type,
              r.seq,
              r.ts,
              r.gen,
              r.cfg_gen,
              r.pstep,
              e.msg_type,
              e.seq,
              e.ts,
              e.gen,
              e.cfg_gen,
              e.pstep
              ));
      end
      records++;
      last_rec_cyc = n;

      // Host FIFO model
      exp_seen++;
      if (host_full) exp_drop++;
      else host_q.push_back(r);
    end

    if (slot_open.size() >= 2) overlap_cycles++;
    got_seen += cnt_inc[0];
    got_drop += cnt_inc[1];
    got_read += cnt_inc[2];
    got_bad += cnt_inc[3];
  endfunction

  function automatic void check_counters(input string where);
    check(got_seen == exp_seen, $sformatf("%s: TX_SEEN %0d expected %0d", where, got_seen, exp_seen
          ));
    check(got_drop == exp_drop, $sformatf("%s: TX_DROP %0d expected %0d", where, got_drop, exp_drop
          ));
    check(got_read == exp_read, $sformatf("%s: TX_READ %0d expected %0d", where, got_read, exp_read
          ));
    check(got_bad == exp_bad, $sformatf("%s: TX_BAD %0d expected %0d", where, got_bad, exp_bad));
    check(got_seen == got_read + int'(fifo_level) + got_drop, $sformatf(
          "%s: seen %0d != read %0d + level %0d + dropped %0d",
          where,
          got_seen,
          got_read,
          fifo_level,
          got_drop
          ));
    $display("[%0d] %s: seen %0d read %0d level %0d dropped %0d bad %0d records %0d edited %0d",
             cyc, where, got_seen, got_read, fifo_level, got_drop, got_bad, records, edited);
  endfunction

  // Drive one cycle: stimulus for cycle n, observation of cycle n - 1

  task automatic step();
    logic [71:0] w;
    @(posedge clk);
    if (cyc > 0) observe(cyc);
    cyc++;
    if (cyc > MAX_CYCLES) begin
      check(1'b0, "watchdog");
      finish();
    end
    if (garbage) begin
      w = {8'h00, 32'($urandom), 32'($urandom)};
    end else if (lanes.size() != 0) begin
      while (lanes.size() % 8 != 0) lanes.push_back({1'b1, `MTO_XGMII_IDLE});
      for (int k = 0; k < 8; k++) begin
        logic [8:0] l = lanes.pop_front();
        w[8*k+:8] = l[7:0];
        w[64+k]   = l[8];
      end
    end else begin
      w = {8'hFF, {8{`MTO_XGMII_IDLE}}};
    end
    for (int k = 0; k < 8; k++) begin
      if (w[64+k] && w[8*k+:8] == `MTO_XGMII_START) start_in.push_back(cyc);
      if (w[64+k] && w[8*k+:8] == `MTO_XGMII_TERM) term_in.push_back(cyc);
    end
    if (cfg_toggle) begin
      if ($urandom_range(0, 5) == 0) en_next = !en_next;
      if ($urandom_range(0, 5) == 0) norec_next = !norec_next;
    end
    frame_model(w, cyc, rst_drive);
    s_tx_data <= w[63:0];
    s_tx_ctrl <= w[71:64];
    sent_hist[cyc] = w;
    rst <= rst_drive;
    rst_hist[cyc] = rst_drive;
    tod_la <= tod(cyc + LA);
    tod_la_gen <= gen_of(cyc + LA);
    tod_la_pstep <= pstep_of(cyc + LA);
    lat_hist[cyc] = cfg_tx_lat_next;
    cfg_gen_hist[cyc] = cfg_gen_next;
    en_hist[cyc] = en_next;
    norec_hist[cyc] = norec_next;
    cfg_tx_lat <= cfg_tx_lat_next;
    cfg_gen <= cfg_gen_next;
    cfg_one_step_en <= en_next;
    cfg_one_step_norec <= norec_next;
    fifo_pop <= pop_next();
  endtask

  // Pop only away from pushes, so that the FIFO model needs no cycle timing
  function automatic bit pop_next();
    pop_gap++;
    if (cyc - last_rec_cyc < 3 || host_q.size() == 0) return 1'b0;
    if (!pop_eager && pop_gap < 300) return 1'b0;
    pop_gap = 0;
    return 1'b1;
  endfunction

  task automatic run_until_idle();
    while (lanes.size() != 0) begin
      step();
      if (cyc % 2000 == 0) begin
        cfg_gen_next++;
        case ($urandom_range(
            0, 3
        ))
          0: cfg_tx_lat_next = 32'd0;
          1: cfg_tx_lat_next = 32'h0FFF_FFFF;
          2: cfg_tx_lat_next = 32'hFFFF_FFFF;
          default: cfg_tx_lat_next = $urandom_range(0, 32'h0FFF_FFFF);
        endcase
      end
      if (cyc % 5000 == 0)
        $display(
            "[%0d] records %0d, edited %0d, frames waiting %0d, lanes left %0d",
            cyc,
            records,
            edited,
            frames_in.size(),
            lanes.size()
        );
    end
    repeat (60) step();
  endtask

  task automatic drain_host();
    pop_eager = 1'b1;
    while (host_q.size() != 0) step();
    repeat (10) step();
    pop_eager = 1'b0;
  endtask

  // Frames of the directed one-step cases
  function automatic void add_one_step(input ptp_cfg_t c, input bit lane4, input string name);
    add_frame(build_ptp(c, name), lane4);
    add_idles(8 * $urandom_range(0, 2));
  endfunction

  task automatic one_step_cases();
    ptp_cfg_t c;

    // Every encapsulation, tag count, start lane and FCS position
    for (int encap = 0; encap < 2; encap++) begin
      for (int vlans = 0; vlans < 3; vlans++) begin
        for (int lane4 = 0; lane4 < 2; lane4++) begin
          for (int k = 0; k < 16; k++) begin
            c = one_step_cfg(encap, vlans);
            c.ihl = 5 + (k % 11);
            c.extra = k;
            case (k % 4)
              1: c.corr[15:0] = 16'hFFFF;
              2: c.corr = 64'hFFFF_FFFF_FFFF_FFF0 | 64'(k);
              3: c.corr = {1'b1, 63'($urandom)};
              default: ;
            endcase
            add_one_step(c, lane4, "one-step");
          end
          c = one_step_cfg(encap, vlans);
          c.extra = $urandom_range(100, 400);
          add_one_step(c, lane4, "one-step long");
          c = one_step_cfg(encap, vlans);
          c.bad_fcs = 1'b1;
          c.extra = $urandom_range(0, 7);
          add_one_step(c, lane4, "bad fcs");
        end
      end
    end

    // Error characters before and after the commit point, truncated frames and runts
    for (int lane4 = 0; lane4 < 2; lane4++) begin
      for (int encap = 0; encap < 2; encap++) begin
        for (int at = 20; at < 150; at += 3) begin
          c = one_step_cfg(encap, at % 3);
          c.extra = 40;
          c.err_at = at;
          add_one_step(c, lane4, "error character");
        end
        for (int keep = 0; keep <= 44; keep += 2) begin
          c = one_step_cfg(encap, keep % 3);
          c.keep = keep;
          c.pad = keep % 4 == 0;
          add_one_step(c, lane4, "truncated");
        end
      end
      c = one_step_cfg(ENC_ETH, 0);
      c.pad = 1'b0;
      add_one_step(c, lane4, "runt");
      c = one_step_cfg(ENC_ETH, 1);
      c.pad = 1'b0;
      c.keep = 40;
      add_one_step(c, lane4, "runt");
    end

    // Frames that are never edited
    for (int lane4 = 0; lane4 < 2; lane4++) begin
      for (int vlans = 0; vlans < 3; vlans++) begin
        c = one_step_cfg(ENC_IPV6, vlans);
        add_one_step(c, lane4, "ipv6");
        c = one_step_cfg(vlans % 2, vlans);
        c.two_step = 1'b1;
        add_one_step(c, lane4, "two-step");
        c = one_step_cfg(ENC_IPV4, vlans);
        c.frag = 1;
        add_one_step(c, lane4, "ipv4 more fragments");
        c = one_step_cfg(ENC_IPV4, vlans);
        c.frag = 2;
        add_one_step(c, lane4, "ipv4 fragment offset");
        c = one_step_cfg(vlans % 2, vlans);
        c.msg_type = `MTO_MSG_DELAY_REQ;
        add_one_step(c, lane4, "delay_req");
        c = one_step_cfg(ENC_IPV4, vlans);
        c.udp_port = 16'd5000;
        add_one_step(c, lane4, "udp port 5000");
      end
    end
  endtask

  int unsigned seed;
  string pcap_path;
  string exp_path;

  initial begin
    // Seed the stimulus, overridden with +seed=N
    seed = 32'd20261220;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d", seed);
    // Write the edited frames with +pcap=FILE, the expectations next to it
    if ($value$plusargs("pcap=%s", pcap_path)) begin
      exp_path = {pcap_path.substr(0, pcap_path.len() - 6), ".exp"};
      pcap_open(pcap_path, exp_path);
      $display("capture %s, expectations %s", pcap_path, exp_path);
    end
    rst = 1'b1;
    s_tx_data = '0;
    s_tx_ctrl = '0;
    tod_la = '0;
    tod_la_gen = '0;
    tod_la_pstep = '0;
    cfg_tx_lat = '0;
    cfg_gen = '0;
    cfg_one_step_en = 1'b0;
    cfg_one_step_norec = 1'b0;
    fifo_pop = 1'b0;

    // Reset
    $display("[%0d] reset", cyc);
    repeat (8) step();
    rst_drive = 1'b0;
    repeat (2) step();
    out_check_en = 1'b1;

    // Dense traffic with slow reads, so the host FIFO overflows
    $display("[%0d] dense traffic, slow host", cyc);
    add_idles(40);
    ipg_idles = 3;
    add_traffic(600, 1);
    ipg_idles = 11;
    run_until_idle();
    check_counters("dense");
    drain_host();
    check_counters("drained");
    check(exp_drop > 0, "no FIFO overflow was provoked");

    // Spread traffic with an eager host, two-step Syncs with one-step enabled
    $display("[%0d] spread traffic, eager host, one-step enabled", cyc);
    pop_eager = 1'b1;
    en_next = 1'b1;
    cfg_tx_lat_next = 32'h0123_4567;
    cfg_gen_next++;
    add_traffic(600, 6);
    run_until_idle();
    drain_host();
    check_counters("spread");

    // Reset while random data words enter
    $display("[%0d] reset with data words in flight", cyc);
    garbage = 1'b1;
    repeat (5) step();
    rst_drive = 1'b1;
    repeat (6) step();
    garbage = 1'b0;
    repeat (3) step();
    rst_drive = 1'b0;
    repeat (LAT + 4) step();
    exp_seen = 0;
    exp_drop = 0;
    exp_read = 0;
    exp_bad  = 0;
    got_seen = 0;
    got_drop = 0;
    got_read = 0;
    got_bad  = 0;
    host_q.delete();

    // Traffic after the reset
    $display("[%0d] traffic after reset", cyc);
    pop_eager = 1'b0;
    add_traffic(300, 3);
    run_until_idle();
    drain_host();
    check_counters("after reset");

    // Directed one-step cases with records on
    $display("[%0d] one-step cases, records on", cyc);
    pop_eager = 1'b1;
    en_next = 1'b1;
    norec_next = 1'b0;
    cfg_tx_lat_next = 32'h0001_2345;
    one_step_cases();
    run_until_idle();
    drain_host();
    check_counters("one-step");
    check(quiet_frames == 0, "record suppressed with records on");

    // The same cases with one-step disabled pass unchanged
    $display("[%0d] one-step cases, one-step disabled", cyc);
    begin
      int edited_before;
      edited_before = edited;
      en_next = 1'b0;
      one_step_cases();
      run_until_idle();
      drain_host();
      check_counters("one-step disabled");
      check(edited == edited_before, "frames edited while one-step was disabled");
    end

    // Records of edited Syncs suppressed
    $display("[%0d] one-step cases, records off", cyc);
    en_next = 1'b1;
    norec_next = 1'b1;
    one_step_cases();
    run_until_idle();
    drain_host();
    check_counters("records off");
    check(quiet_frames > 0, "no record was suppressed");

    // Back-to-back minimum frames at line rate, settings changing under them
    $display("[%0d] back-to-back minimum frames at line rate", cyc);
    norec_next = 1'b0;
    ipg_idles  = 0;
    cfg_toggle = 1'b1;
    for (int i = 0; i < 1500; i++) begin
      ptp_cfg_t c;
      int r;
      c = one_step_cfg($urandom_range(0, 2) == 0, 0);
      r = $urandom_range(0, 9);
      if (r < 5) add_frame(build_ptp(c, "line rate"), 1'($urandom));
      else if (r < 7) add_frame(random_frame(), 1'($urandom));
      else begin
        c.two_step = (r == 7);
        c.msg_type = (r == 8) ? `MTO_MSG_DELAY_REQ : `MTO_MSG_SYNC;
        c.bad_fcs  = (r == 9);
        add_frame(build_ptp(c, "line rate"), 1'($urandom));
      end
    end
    run_until_idle();
    cfg_toggle = 1'b0;
    drain_host();
    check_counters("line rate");

    // One-step Syncs across second boundaries with a large TX latency
    $display("[%0d] one-step Syncs across second boundaries", cyc);
    en_next = 1'b1;
    ipg_idles = 3;
    cfg_tx_lat_next = 32'h0FFF_0000;
    begin
      int carry_before;
      carry_before = edit_carry;
      for (int i = 0; i < 500; i++) begin
        ptp_cfg_t c;
        c = one_step_cfg(i % 2, i % 3);
        add_frame(build_ptp(c, "rollover"), 1'(i / 2));
      end
      run_until_idle();
      drain_host();
      check_counters("rollover");
      check(edit_carry > carry_before, "no insertion carried into the next second");
    end

    // Everything mixed, with random gaps and lanes
    $display("[%0d] mixed traffic", cyc);
    ipg_idles  = 1;
    cfg_toggle = 1'b1;
    for (int i = 0; i < 2000; i++) begin
      add_frame(mixed_frame(), 1'($urandom));
      add_idles(8 * $urandom_range(0, 1));
    end
    run_until_idle();
    cfg_toggle = 1'b0;
    drain_host();
    check_counters("mixed");

    // Malformed streams, with every frame accounted for once
    $display("[%0d] malformed streams", cyc);
    begin
      int frames_before;
      int seen_before;
      int bad_before;
      int quiet_before;
      int other_before;
      int sum;
      frames_before = out_frames;
      seen_before = got_seen;
      bad_before = got_bad;
      quiet_before = quiet_frames;
      other_before = other_frames;
      en_next = 1'b1;
      cfg_toggle = 1'b1;
      add_idles(16);
      add_malformed(4000);
      run_until_idle();
      cfg_toggle = 1'b0;
      drain_host();
      check_counters("malformed");
      sum = (got_seen - seen_before) + (got_bad - bad_before) + (quiet_frames - quiet_before) +
          (other_frames - other_before);
      $display(
          "[%0d] malformed: frames %0d = seen %0d + bad %0d + suppressed %0d + general or not PTP %0d",
          cyc, out_frames - frames_before, got_seen - seen_before, got_bad - bad_before,
          quiet_frames - quiet_before, other_frames - other_before);
      check(sum == out_frames - frames_before, $sformatf(
            "malformed: counters add up to %0d of %0d frames", sum, out_frames - frames_before));
      check(model_frames == out_frames, $sformatf(
            "model saw %0d frames, %0d left the DUT", model_frames, out_frames));
      $display(
          "[%0d] malformed: three frames open %0d times, frames without a slot %0d (%0d event)",
          cyc, three_open, no_slot, no_slot_event);
      check(three_open > 0 && no_slot > 0, "no frame started while both slots were held");
      check(no_slot_event > 0, "no event frame went without a slot");
    end

    // Reset inside an edited Sync and send another in the first cycle after
    $display("[%0d] resets inside an edited Sync", cyc);
    begin
      int edited_before;
      edited_before = edited;
      en_next = 1'b1;
      norec_next = 1'b0;
      pop_eager = 1'b1;
      // Reset 9 to 11 cycles after the cut frame starts. Its body then fills
      // the edit stage while its start is still inside the delay line.
      for (int hold = 1; hold <= 3; hold += 2) begin
        for (int depth = 9; depth <= 11; depth++) begin
          ptp_cfg_t c;
          c = one_step_cfg(ENC_ETH, 0);
          c.extra = 100;
          add_cut_start(build_ptp(c, "cut by reset"));
          repeat (depth) step();
          rst_drive = 1'b1;
          repeat (hold) step();
          rst_drive = 1'b0;

          // Drop the cut frame from the stimulus and the framing model
          lanes.delete();
          start_in.delete();
          slot_q.delete();
          add_frame(build_ptp(one_step_cfg(ENC_ETH, 0), "after reset"), 1'b0);
          run_until_idle();
        end
      end
      drain_host();
      check_counters("resets inside an edit");
      check(edited - edited_before == 6, $sformatf(
            "%0d of 6 Syncs edited after a reset", edited - edited_before));
    end

    check(exp_rec.size() == 0, $sformatf("%0d records missing", exp_rec.size()));
    check(frames_in.size() == 0, "frames not seen at the output");
    check(lane4_records > 0 && lane4_records < records, "records from both SOF lanes");
    check(overlap_cycles > 0, "no frame started before the previous one ended");
    check(carry_records > 0, "records whose offset carries into the next second");
    check(edit_roll > 0, "no TOD second rollover while an edited frame was sent");
    check(straddle_sec > 0 && straddle_ns > 0, "originTimestamp never straddled a word");
    check(bad_fcs_edits > 0, "no edited frame with a bad FCS");
    check(abort_edits > 0, "no edited frame ended by an error character");
    check(pcap_frames > 0, "no edited frame for the capture");
    foreach (edited_kind[k]) $display("[%0d] edited %-36s %0d", cyc, k, edited_kind[k]);
    $display(
        "[%0d] records %0d, edited %0d (%0d into the next second, %0d with a rollover on the wire)",
        cyc, records, edited, edit_carry, edit_roll);
    $display(
        "[%0d] edited with a bad FCS %0d, ended by an error %0d, candidates left unchanged %0d",
        cyc, bad_fcs_edits, abort_edits, unedited_cand);
    $display("[%0d] words checked %0d, with edits %0d, records suppressed %0d, pcap frames %0d",
             cyc, words_checked, words_edited, quiet_frames, pcap_frames);
    $display(
        "[%0d] latency of start and terminate words: edited frames %0d to %0d cycles (%0d), other frames %0d to %0d cycles (%0d)",
        cyc, lat_min[1], lat_max[1], lat_count[1], lat_min[0], lat_max[0], lat_count[0]);
    check(lat_count[1] > 0 && lat_min[1] == LAT && lat_max[1] == LAT, "latency of edited frames");
    check(lat_count[0] > 0 && lat_min[0] == LAT && lat_max[0] == LAT, "latency of other frames");
    check(start_in.size() == 0 && term_in.size() == 0, "start or terminate characters lost");
    finish();
  end

endmodule
