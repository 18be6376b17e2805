// PTP parser testbench

`timescale 1ps / 1ps
`include "mto_defs.vh"

module tb_parser;

  localparam int HALF = 1280;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int EOF_LAT = 4;

  localparam int ENC_ETH = 0;
  localparam int ENC_IPV4 = 1;
  localparam int ENC_IPV6 = 2;
  localparam int ENC_OTHER = 3;

  typedef struct {
    int          encap;
    int          vlans;
    logic [15:0] tpid1;
    logic [15:0] tpid2;
    logic [15:0] tpid3;
    logic [15:0] other_etype;
    int          ihl;
    logic [7:0]  ip_proto;
    bit          frag_mf;
    logic [12:0] frag_off;
    logic [7:0]  next_hdr;
    logic [15:0] udp_port;
    logic [3:0]  version;
    logic [3:0]  msg_type;
    logic [7:0]  domain;
    logic [15:0] flags;
    logic [63:0] corr;
    logic [79:0] src_id;
    logic [15:0] seq_id;
    logic [79:0] body_ts;
    logic [79:0] req_id;
    int          extra;
    int          keep;
    int          len_short;
    bit          no_pad;
    int          payload_len;
  } frame_cfg_t;

  typedef struct {
    int lane;
    int gap;
    bit bad_fcs;
    int err_pos;
    bit no_term;
    bit pre_err;
  } wire_cfg_t;

  typedef struct {
    int                   eof_cycle;
    bit                   check_hdr;
    bit                   check_fields;
    bit                   check_ptp;
    logic [2:0]           status;
    bit                   ptp;
    bit                   event_msg;
    bit                   fcs_ok;
    logic [10:0]          hdr_off;
    logic [`MTO_PR_W-1:0] msg;
    string                name;
    string                desc;
  } expect_t;

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  // Reference CRC-32, one bit at a time
  function automatic logic [31:0] ref_crc(input logic [7:0] bytes[$]);
    logic [31:0] c = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      c ^= {24'd0, bytes[i]};
      for (int b = 0; b < 8; b++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    end
    return ~c;
  endfunction

  // PTP message length that each messageType needs
  function automatic int need_len(input logic [3:0] msg_type);
    case (msg_type)
      4'h0, 4'h1, 4'h2, 4'h8: return 44;
      4'h3, 4'h9, 4'hA: return 54;
      default: return 34;
    endcase
  endfunction

  function automatic void push_be(ref logic [7:0] q[$], input logic [79:0] value, input int n);
    for (int i = n - 1; i >= 0; i--) q.push_back(value[8*i+:8]);
  endfunction

  function automatic void push_rand(ref logic [7:0] q[$], input int n);
    for (int i = 0; i < n; i++) q.push_back(8'($urandom()));
  endfunction

  // Frame bytes from destination address up to, not including, the FCS
  function automatic void build_frame(input frame_cfg_t f, output logic [7:0] q[$],
                                      output int hdr_off, output int ptp_len);
    logic [7:0] ptp[$];
    int vlan_bytes = 4 * f.vlans;
    q = {};
    push_rand(q, 12);
    if (f.vlans > 0) begin
      push_be(q, f.tpid1, 2);
      push_rand(q, 2);
    end
    if (f.vlans > 1) begin
      push_be(q, f.tpid2, 2);
      push_rand(q, 2);
    end
    if (f.vlans > 2) begin
      push_be(q, f.tpid3, 2);
      push_rand(q, 2);
    end

    // PTP message
    ptp = {};
    ptp.push_back({4'($urandom()), f.msg_type});
    ptp.push_back({4'($urandom()), f.version});
    ptp.push_back(8'h00);
    ptp.push_back(8'h00);
    ptp.push_back(f.domain);
    push_rand(ptp, 1);
    push_be(ptp, f.flags, 2);
    push_be(ptp, f.corr, 8);
    push_rand(ptp, 4);
    push_be(ptp, f.src_id, 10);
    push_be(ptp, f.seq_id, 2);
    push_rand(ptp, 2);
    push_be(ptp, f.body_ts, 10);
    push_be(ptp, f.req_id, 10);
    push_rand(ptp, f.extra);
    begin
      int mlen = ptp.size() - f.len_short;
      ptp[2] = 8'(mlen >> 8);
      ptp[3] = 8'(mlen);
    end
    if (f.keep >= 0 && f.keep < ptp.size()) ptp = ptp[0:f.keep-1];
    ptp_len = ptp.size();

    case (f.encap)
      ENC_ETH: begin
        push_be(q, 16'h88F7, 2);
        hdr_off = 14 + vlan_bytes;
        q = {q, ptp};
      end
      ENC_IPV4: begin
        push_be(q, 16'h0800, 2);
        q.push_back({4'd4, 4'(f.ihl)});
        push_rand(q, 1);
        push_be(q, 16'(4 * f.ihl + 8 + ptp.size()), 2);
        push_rand(q, 2);
        push_be(q, {2'b00, f.frag_mf, f.frag_off}, 2);
        push_rand(q, 1);
        q.push_back(f.ip_proto);
        push_rand(q, 10);
        push_rand(q, 4 * (f.ihl - 5));
        push_rand(q, 2);
        push_be(q, f.udp_port, 2);
        push_be(q, 16'(8 + ptp.size()), 2);
        push_rand(q, 2);
        hdr_off = 14 + vlan_bytes + 4 * f.ihl + 8;
        q = {q, ptp};
      end
      ENC_IPV6: begin
        push_be(q, 16'h86DD, 2);
        q.push_back(8'h60 | 8'($urandom_range(15)));
        push_rand(q, 3);
        push_be(q, 16'(8 + ptp.size()), 2);
        q.push_back(f.next_hdr);
        push_rand(q, 33);
        push_rand(q, 2);
        push_be(q, f.udp_port, 2);
        push_be(q, 16'(8 + ptp.size()), 2);
        push_rand(q, 2);
        hdr_off = 14 + vlan_bytes + 48;
        q = {q, ptp};
      end
      default: begin
        push_be(q, f.other_etype, 2);
        hdr_off = 14 + vlan_bytes;
        push_rand(q, f.payload_len);
      end
    endcase

    // Pad to the minimum frame
    if (!f.no_pad) begin
      while (q.size() < 60) q.push_back(8'h00);
    end
  endfunction

  // Field of n octets at an offset of the frame, first octet most significant
  function automatic logic [79:0] field_at(input logic [7:0] q[$], input int offset, input int n);
    logic [79:0] value = '0;
    for (int i = 0; i < n; i++) value = {value[71:0], q[offset+i]};
    return value;
  endfunction

  // Expected outputs, written from the rules of the specification
  function automatic expect_t model(input frame_cfg_t f, input logic [7:0] q[$], input int hdr_off,
                                    input bit bad_fcs, input bit aborted);
    expect_t e;
    int payload = q.size();
    int len = q.size() + 4;
    bit net_ok;
    bit cls;
    bit complete;
    bit runt = (len < 64);
    bit port_ok = (f.udp_port == 319) || (f.udp_port == 320);
    bit present = (payload >= hdr_off + 2);
    logic [3:0] version = present ? q[hdr_off+1][3:0] : 4'd0;
    logic [3:0] msg_type = present ? q[hdr_off][3:0] : 4'd0;
    int need = need_len(msg_type);
    int mlen = (payload >= hdr_off + 4) ? int'({q[hdr_off+2], q[hdr_off+3]}) : 0;

    case (f.encap)
      ENC_ETH: net_ok = (f.vlans <= 2);
      ENC_IPV4:
      net_ok = (f.vlans <= 2) && (f.ihl >= 5) && (f.ip_proto == 17) && !f.frag_mf &&
          (f.frag_off == 0) && port_ok;
      ENC_IPV6: net_ok = (f.vlans <= 2) && (f.next_hdr == 17) && port_ok;
      default: net_ok = 1'b0;
    endcase

    cls = net_ok && present && (version == 2);
    complete = (payload >= hdr_off + need) && (mlen >= need);

    e.check_hdr = 1'b0;
    e.check_fields = 1'b0;
    e.check_ptp = !aborted;
    e.ptp = cls && complete && !runt;
    e.event_msg = e.ptp && (msg_type < 4);
    e.fcs_ok = !aborted && !bad_fcs;
    e.hdr_off = 11'(hdr_off);
    if (aborted) e.status = `MTO_PST_ABORT;
    else if (bad_fcs) e.status = `MTO_PST_BAD_FCS;
    else if (runt) e.status = `MTO_PST_RUNT;
    else if (cls && !complete) e.status = `MTO_PST_MALFORMED;
    else if (!cls) e.status = `MTO_PST_NOT_PTP;
    else e.status = `MTO_PST_OK;

    if (e.status == `MTO_PST_OK || e.status == `MTO_PST_MALFORMED) e.check_hdr = 1'b1;
    if (e.status == `MTO_PST_OK) begin
      e.check_fields = 1'b1;
      e.msg = '0;
      e.msg[`MTO_PR_MSG_TYPE] = msg_type;
      e.msg[`MTO_PR_DOMAIN] = field_at(q, hdr_off + 4, 1);
      e.msg[`MTO_PR_FLAGS] = field_at(q, hdr_off + 6, 2);
      e.msg[`MTO_PR_CORR] = field_at(q, hdr_off + 8, 8);
      e.msg[`MTO_PR_SRC_ID] = field_at(q, hdr_off + 20, 10);
      e.msg[`MTO_PR_SEQ_ID] = field_at(q, hdr_off + 30, 2);
      e.msg[`MTO_PR_BODY_TS] = field_at(q, hdr_off + 34, 10);
      e.msg[`MTO_PR_REQ_ID] = field_at(q, hdr_off + 44, 10);
      e.msg[`MTO_PR_ENCAP] = 2'(f.encap);
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------
  // XGMII stream
  // ---------------------------------------------------------------------

  typedef struct {
    logic [10:0] hdr_off;
    logic [63:0] corr;
    string       name;
  } one_step_t;

  logic      [8:0] chars               [$];
  int              sof_exp             [int];
  expect_t         eof_exp             [int];
  one_step_t       one_step_exp        [int];
  int              one_step_frames = 0;
  int              frames_sent = 0;
  bit              open_frame = 1'b0;
  int              open_data_end = 0;
  expect_t         open_exp;

  function automatic void push_idle(input int n);
    for (int i = 0; i < n; i++) chars.push_back({1'b1, `MTO_XGMII_IDLE});
  endfunction

  // Close a frame that had no terminate at the first control character
  function automatic void close_open_frame();
    if (open_frame) begin
      open_exp.eof_cycle = open_data_end / 8 + EOF_LAT;
      eof_exp[open_exp.eof_cycle] = open_exp;
      open_frame = 1'b0;
    end
  endfunction

  function automatic void send(input frame_cfg_t f, input wire_cfg_t w, input string name);
    logic [7:0] q[$];
    logic [31:0] fcs;
    int hdr_off;
    int ptp_len;
    int start;
    int data0;
    bit aborted;
    expect_t e;

    build_frame(f, q, hdr_off, ptp_len);
    fcs = ref_crc(q);
    if (w.bad_fcs) fcs ^= 32'h1 << $urandom_range(31);

    // Idles, then the start on the chosen lane
    if (!open_frame) push_idle(w.gap);
    while (chars.size() % 8 != w.lane) push_idle(1);
    close_open_frame();
    start = chars.size();
    chars.push_back({1'b1, `MTO_XGMII_START});
    for (int i = 0; i < 6; i++) chars.push_back({1'b0, `MTO_XGMII_PRE});
    chars.push_back({1'b0, `MTO_XGMII_SFD});
    if (w.pre_err) chars[start+3] = {1'b1, `MTO_XGMII_ERROR};
    data0 = chars.size();

    for (int i = 0; i < q.size(); i++) chars.push_back({1'b0, q[i]});
    for (int i = 0; i < 4; i++) chars.push_back({1'b0, fcs[8*i+:8]});
    aborted = (w.err_pos >= 0) || w.no_term;
    if (w.err_pos >= 0) chars[data0+w.err_pos] = {1'b1, `MTO_XGMII_ERROR};

    e = model(f, q, hdr_off, w.bad_fcs, aborted);
    e.name = $sformatf("%s #%0d", name, frames_sent);
    e.desc = $sformatf(
        "encap %0d vlans %0d ihl %0d type %0h keep %0d extra %0d lane %0d gap %0d len %0d",
        f.encap,
        f.vlans,
        f.ihl,
        f.msg_type,
        f.keep,
        f.extra,
        w.lane,
        w.gap,
        q.size() + 4
    );
    frames_sent++;

    // One-step Sync flag, taken from the octets as they go on the wire
    if (!w.pre_err) begin
      logic [7:0] o[$] = q;
      int end_at = data0 + ((w.err_pos >= 0) ? w.err_pos : q.size() + 4);
      int word = (data0 + hdr_off + 15) / 8;
      bit net;
      for (int i = 0; i < 4; i++) o.push_back(fcs[8*i+:8]);
      case (f.encap)
        ENC_ETH: net = (f.vlans <= 2);
        ENC_IPV4:
        net = (f.vlans <= 2) && (f.ihl >= 5) && (f.ip_proto == 17) && !f.frag_mf &&
            (f.frag_off == 0) && (f.udp_port == 319 || f.udp_port == 320);
        default: net = 1'b0;
      endcase
      if (net && end_at >= 8 * (word + 1) && o[hdr_off][3:0] == 4'h0 &&
          o[hdr_off+1][3:0] == 4'd2 && !o[hdr_off+6][1] && {o[hdr_off+2], o[hdr_off+3]} >= 16'd44)
          begin
        one_step_t t;
        t.hdr_off = 11'(hdr_off);
        t.corr = field_at(o, hdr_off + 8, 8);
        t.name = e.name;
        one_step_exp[word+EOF_LAT] = t;
      end
    end

    if (w.pre_err) begin
      chars.push_back({1'b1, `MTO_XGMII_TERM});
      return;
    end
    sof_exp[data0/8+1] = w.lane;
    if (w.err_pos >= 0) begin
      e.eof_cycle = (data0 + w.err_pos) / 8 + EOF_LAT;
      eof_exp[e.eof_cycle] = e;
      chars.push_back({1'b1, `MTO_XGMII_TERM});
    end else if (w.no_term) begin
      open_frame = 1'b1;
      open_data_end = chars.size();
      open_exp = e;
    end else begin
      e.eof_cycle = chars.size() / 8 + EOF_LAT;
      eof_exp[e.eof_cycle] = e;
      chars.push_back({1'b1, `MTO_XGMII_TERM});
    end
  endfunction

  // ---------------------------------------------------------------------
  // Frame settings
  // ---------------------------------------------------------------------

  function automatic frame_cfg_t ptp_frame(input int encap, input int vlans,
                                           input logic [3:0] msg_type);
    frame_cfg_t f;
    f.encap = encap;
    f.vlans = vlans;
    f.tpid1 = $urandom_range(1) ? 16'h8100 : 16'h88A8;
    f.tpid2 = $urandom_range(1) ? 16'h8100 : 16'h88A8;
    f.tpid3 = 16'h8100;
    f.other_etype = 16'h0806;
    f.ihl = 5;
    f.ip_proto = 8'd17;
    f.frag_mf = 1'b0;
    f.frag_off = '0;
    f.next_hdr = 8'd17;
    f.udp_port = $urandom_range(1) ? 16'd319 : 16'd320;
    f.version = 4'd2;
    f.msg_type = msg_type;
    f.domain = 8'($urandom());
    f.flags = 16'($urandom());
    f.corr = {$urandom(), $urandom()};
    f.src_id = {16'($urandom()), $urandom(), $urandom()};
    f.seq_id = 16'($urandom());
    f.body_ts = {16'($urandom()), $urandom(), $urandom()};
    f.req_id = {16'($urandom()), $urandom(), $urandom()};
    f.extra = 0;
    f.keep = -1;
    f.len_short = 0;
    f.no_pad = 1'b0;
    f.payload_len = 46;
    return f;
  endfunction

  function automatic wire_cfg_t plain_wire(input int lane);
    wire_cfg_t w;
    w.lane = lane;
    w.gap = 12;
    w.bad_fcs = 1'b0;
    w.err_pos = -1;
    w.no_term = 1'b0;
    w.pre_err = 1'b0;
    return w;
  endfunction

  function automatic frame_cfg_t random_frame();
    int r = $urandom_range(99);
    frame_cfg_t f = ptp_frame($urandom_range(2), $urandom_range(2), 4'($urandom()));
    f.ihl   = $urandom_range(5, 15);
    f.extra = $urandom_range(1) ? 0 : $urandom_range(200);
    if (r < 4) f.encap = ENC_OTHER;
    else if (r < 7) f.version = 4'($urandom_range(1) ? 1 : 3);
    else if (r < 10) f.udp_port = 16'($urandom_range(318, 321));
    else if (r < 12) f.frag_mf = 1'b1;
    else if (r < 14) f.frag_off = 13'($urandom_range(1, 8191));
    else if (r < 16) f.ip_proto = 8'd6;
    else if (r < 18) f.next_hdr = 8'd0;
    else if (r < 21) f.keep = $urandom_range(60);
    else if (r < 23) f.len_short = $urandom_range(1, 20);
    else if (r < 25) begin
      f.vlans = 3;
      f.encap = ENC_ETH;
    end
    if (f.encap == ENC_OTHER) begin
      f.other_etype = $urandom_range(1) ? 16'h0806 : 16'h88F8;
      f.payload_len = $urandom_range(40, 300);
    end
    return f;
  endfunction

  function automatic wire_cfg_t random_wire();
    int r = $urandom_range(99);
    wire_cfg_t w = plain_wire($urandom_range(1) ? 4 : 0);
    w.gap = $urandom_range(1, 16);
    if (r < 4) w.bad_fcs = 1'b1;
    else if (r < 7) w.err_pos = $urandom_range(50);
    else if (r < 9) w.no_term = 1'b1;
    else if (r < 10) w.pre_err = 1'b1;
    return w;
  endfunction

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------

  logic                  clk = 1'b0;
  logic                  rst = 1'b1;
  logic [          63:0] s_data;
  logic [           7:0] s_ctrl;
  logic                  m_sof;
  logic [           2:0] m_sof_lane;
  logic                  m_eof;
  logic [`MTO_PST_W-1:0] m_status;
  logic                  m_ptp;
  logic                  m_event;
  logic [ `MTO_PR_W-1:0] m_msg;
  logic                  m_fcs_ok;
  logic [          10:0] m_hdr_off;
  logic                  m_one_step;
  logic [          10:0] m_one_step_off;

  always #(HALF) clk = ~clk;

  mto_ptp_parser u_dut (
      .clk           (clk),
      .rst           (rst),
      .s_data        (s_data),
      .s_ctrl        (s_ctrl),
      .m_sof         (m_sof),
      .m_sof_lane    (m_sof_lane),
      .m_eof         (m_eof),
      .m_status      (m_status),
      .m_ptp         (m_ptp),
      .m_event       (m_event),
      .m_msg         (m_msg),
      .m_fcs_ok      (m_fcs_ok),
      .m_hdr_off     (m_hdr_off),
      .m_one_step    (m_one_step),
      .m_one_step_off(m_one_step_off)
  );

  // CRC block on its own, as the one-step editor uses it
  logic        crc_valid = 1'b0;
  logic        crc_first = 1'b0;
  logic        crc_lane4 = 1'b0;
  logic        crc_last = 1'b0;
  logic [ 3:0] crc_bytes = 4'd0;
  logic [63:0] crc_data = '0;
  logic        crc_m_valid;
  logic [31:0] crc_m_crc;
  logic [31:0] crc_exp          [$];

  mto_crc64 u_crc (
      .clk    (clk),
      .rst    (rst),
      .s_valid(crc_valid),
      .s_first(crc_first),
      .s_lane4(crc_lane4),
      .s_last (crc_last),
      .s_bytes(crc_bytes),
      .s_data (crc_data),
      .m_valid(crc_m_valid),
      .m_crc  (crc_m_crc)
  );

  always @(negedge clk) begin
    if (!rst && crc_m_valid) begin
      check(crc_exp.size() != 0, "crc result without a frame");
      if (crc_exp.size() != 0) begin
        logic [31:0] want;
        want = crc_exp.pop_front();
        check(crc_m_crc == want, $sformatf("crc %08h expected %08h", crc_m_crc, want));
      end
    end
  end

  // Feed frames of every length from 1 to 80 octets back to back
  task automatic run_crc();
    for (int n = 1; n <= 80; n++) begin
      for (int lane = 0; lane < 8; lane += 4) begin
        logic [7:0] q[$];
        logic [8:0] lanes[$];
        push_rand(q, n);
        crc_exp.push_back(ref_crc(q));
        lanes = {};
        for (int i = 0; i < lane; i++) lanes.push_back(9'h100);
        foreach (q[i]) lanes.push_back({1'b0, q[i]});
        while (lanes.size() % 8 != 0) lanes.push_back(9'h100);
        for (int w = 0; w < lanes.size() / 8; w++) begin
          @(posedge clk);
          crc_valid <= 1'b1;
          crc_first <= (w == 0);
          crc_lane4 <= (lane == 4);
          crc_last  <= (w == lanes.size() / 8 - 1);
          crc_bytes <= (w == lanes.size() / 8 - 1) ? 4'((lane + n - 1) % 8 + 1) : 4'd8;
          for (int i = 0; i < 8; i++) crc_data[8*i+:8] <= lanes[8*w+i][7:0];
        end
      end
    end
    @(posedge clk);
    crc_valid <= 1'b0;
    crc_last  <= 1'b0;
    repeat (4) @(posedge clk);
    check(crc_exp.size() == 0, "every crc result arrived");
    $display("tb_parser: %-28s %5d frames, %0d passed, %0d failed", "crc generation", 160, passed,
             failed);
  endtask

  int cycle = 0;
  int eofs_seen = 0;
  int sofs_seen = 0;
  int status_count  [8];

  // Drive word n during cycle n
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_parser: watchdog");
    if (!rst && chars.size() >= 8) begin
      for (int i = 0; i < 8; i++) begin
        {s_ctrl[i], s_data[8*i+:8]} <= chars.pop_front();
      end
    end else begin
      s_ctrl <= 8'hFF;
      s_data <= {8{`MTO_XGMII_IDLE}};
    end
  end

  // Compare in the middle of each cycle
  int word_base = 0;
  always @(negedge clk) begin
    int c;
    expect_t e;
    if (!rst) begin
      c = cycle - 1 - word_base;
      check(m_sof == sof_exp.exists(c), $sformatf("m_sof at word %0d", c));
      if (m_sof && sof_exp.exists(c)) begin
        check(m_sof_lane == 3'(sof_exp[c]), $sformatf("m_sof_lane at word %0d", c));
        sofs_seen++;
      end
      check(m_one_step == one_step_exp.exists(c), $sformatf("m_one_step at word %0d", c));
      if (m_one_step && one_step_exp.exists(c)) begin
        one_step_t t;
        t = one_step_exp[c];
        one_step_frames++;
        check(m_one_step_off == t.hdr_off, $sformatf(
              "%s m_one_step_off %0d expected %0d", t.name, m_one_step_off, t.hdr_off));
        check(m_msg[`MTO_PR_CORR] == t.corr, {t.name, " correctionField with m_one_step"});
      end
      check(m_eof == eof_exp.exists(c), $sformatf("m_eof at word %0d", c));
      if (m_eof && eof_exp.exists(c)) begin
        e = eof_exp[c];
        eofs_seen++;
        status_count[m_status]++;
        check(m_status == e.status, $sformatf(
              "%s status %0d expected %0d, %s", e.name, m_status, e.status, e.desc));
        check(m_fcs_ok == e.fcs_ok, $sformatf("%s fcs_ok", e.name));
        if (e.check_ptp) begin
          check(m_ptp == e.ptp, $sformatf("%s ptp", e.name));
          check(m_event == e.event_msg, $sformatf("%s event", e.name));
        end
        if (e.check_hdr) begin
          check(m_hdr_off == e.hdr_off, $sformatf(
                "%s hdr_off %0d expected %0d", e.name, m_hdr_off, e.hdr_off));
        end
        if (e.check_fields) begin
          check(m_msg[`MTO_PR_MSG_TYPE] == e.msg[`MTO_PR_MSG_TYPE], {e.name, " messageType"});
          check(m_msg[`MTO_PR_DOMAIN] == e.msg[`MTO_PR_DOMAIN], {e.name, " domainNumber"});
          check(m_msg[`MTO_PR_FLAGS] == e.msg[`MTO_PR_FLAGS], {e.name, " flags"});
          check(m_msg[`MTO_PR_CORR] == e.msg[`MTO_PR_CORR], {e.name, " correctionField"});
          check(m_msg[`MTO_PR_SRC_ID] == e.msg[`MTO_PR_SRC_ID], {e.name, " sourcePortIdentity"});
          check(m_msg[`MTO_PR_SEQ_ID] == e.msg[`MTO_PR_SEQ_ID], {e.name, " sequenceId"});
          if (need_len(e.msg[`MTO_PR_MSG_TYPE]) >= 44) begin
            check(m_msg[`MTO_PR_BODY_TS] == e.msg[`MTO_PR_BODY_TS], {e.name, " body timestamp"});
          end
          check(m_msg[`MTO_PR_ENCAP] == e.msg[`MTO_PR_ENCAP], {e.name, " encapsulation"});
          if (need_len(e.msg[`MTO_PR_MSG_TYPE]) == 54) begin
            check(m_msg[`MTO_PR_REQ_ID] == e.msg[`MTO_PR_REQ_ID], {e.name, " requestingPortIdentity"
                  });
          end
        end
      end
    end
  end

  // Send the queued characters and wait for the last result
  task automatic drain(input string group);
    int last = 0;
    close_open_frame();
    push_idle(24);
    while (chars.size() % 8 != 0) push_idle(1);
    foreach (eof_exp[c]) if (c > last) last = c;
    foreach (one_step_exp[c]) if (c > last) last = c;
    while (chars.size() != 0 || (cycle - 1 - word_base) <= last) @(posedge clk);
    repeat (2) @(posedge clk);
    $display("tb_parser: %-28s %5d frames, %0d passed, %0d failed", group, frames_sent, passed,
             failed);
  endtask

  // Restart word numbering at the next drive
  task automatic restart();
    @(negedge clk);
    sof_exp.delete();
    eof_exp.delete();
    one_step_exp.delete();
    word_base = cycle;
  endtask

  initial begin
    frame_cfg_t f;
    wire_cfg_t w;
    logic [3:0] types[10] = '{4'h0, 4'h1, 4'h2, 4'h3, 4'h8, 4'h9, 4'hA, 4'hB, 4'hC, 4'hD};

    s_data = {8{`MTO_XGMII_IDLE}};
    s_ctrl = 8'hFF;
    $display("tb_parser: start");
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    run_crc();

    // Every message type, encapsulation, VLAN count and start lane
    restart();
    foreach (types[t]) begin
      for (int encap = 0; encap < 3; encap++) begin
        for (int vlans = 0; vlans < 3; vlans++) begin
          for (int lane = 0; lane < 8; lane += 4) begin
            send(ptp_frame(encap, vlans, types[t]), plain_wire(lane), "message types");
          end
        end
      end
    end
    drain("message types");

    // IPv4 header lengths with options
    restart();
    for (int ihl = 5; ihl <= 15; ihl++) begin
      for (int lane = 0; lane < 8; lane += 4) begin
        for (int vlans = 0; vlans < 3; vlans++) begin
          f = ptp_frame(ENC_IPV4, vlans, 4'h0);
          f.ihl = ihl;
          send(f, plain_wire(lane), "ipv4 options");
        end
      end
    end
    f = ptp_frame(ENC_IPV4, 0, 4'h0);
    f.ihl = 4;
    send(f, plain_wire(0), "ipv4 ihl 4");
    drain("ipv4 options");

    // Frames that are not PTP
    restart();
    for (int lane = 0; lane < 8; lane += 4) begin
      f = ptp_frame(ENC_OTHER, 0, 4'h0);
      send(f, plain_wire(lane), "other ethertype");
      f = ptp_frame(ENC_IPV4, 1, 4'h0);
      f.frag_mf = 1'b1;
      send(f, plain_wire(lane), "ipv4 more fragments");
      f = ptp_frame(ENC_IPV4, 0, 4'h1);
      f.frag_off = 13'd185;
      send(f, plain_wire(lane), "ipv4 fragment offset");
      f = ptp_frame(ENC_IPV4, 2, 4'h0);
      f.ip_proto = 8'd6;
      send(f, plain_wire(lane), "ipv4 tcp");
      f = ptp_frame(ENC_IPV4, 0, 4'h0);
      f.udp_port = 16'd321;
      send(f, plain_wire(lane), "udp port 321");
      f = ptp_frame(ENC_IPV6, 0, 4'h1);
      f.udp_port = 16'd318;
      send(f, plain_wire(lane), "udp port 318");
      f = ptp_frame(ENC_IPV6, 1, 4'h1);
      f.next_hdr = 8'd0;
      send(f, plain_wire(lane), "ipv6 hop-by-hop");
      f = ptp_frame(ENC_ETH, 0, 4'h0);
      f.version = 4'd1;
      send(f, plain_wire(lane), "ptp version 1");
      f = ptp_frame(ENC_IPV4, 0, 4'h9);
      f.version = 4'd3;
      send(f, plain_wire(lane), "ptp version 3");
      f = ptp_frame(ENC_ETH, 3, 4'h0);
      send(f, plain_wire(lane), "three vlan tags");
    end
    drain("not ptp");

    // Damaged frames
    restart();
    for (int lane = 0; lane < 8; lane += 4) begin
      w = plain_wire(lane);
      w.bad_fcs = 1'b1;
      send(ptp_frame(ENC_ETH, 0, 4'h0), w, "bad fcs");
      send(ptp_frame(ENC_IPV4, 1, 4'h9), w, "bad fcs");
      for (int pos = 0; pos < 70; pos += 7) begin
        w = plain_wire(lane);
        w.err_pos = pos;
        send(ptp_frame(ENC_IPV6, 0, 4'h0), w, "error character");
      end
      f = ptp_frame(ENC_OTHER, 0, 4'h0);
      f.payload_len = 20;
      f.no_pad = 1'b1;
      send(f, plain_wire(lane), "runt");
      f = ptp_frame(ENC_ETH, 0, 4'h0);
      f.keep = 30;
      f.no_pad = 1'b1;
      send(f, plain_wire(lane), "runt ptp");
      for (int keep = 0; keep < 56; keep += 5) begin
        f = ptp_frame(ENC_IPV4, 0, 4'h9);
        f.keep = keep;
        send(f, plain_wire(lane), "truncated ptp");
        f = ptp_frame(ENC_IPV6, 1, 4'h0);
        f.keep = keep;
        send(f, plain_wire(lane), "truncated ptp");
      end
      for (int keep = 12; keep < 26; keep++) begin
        f = ptp_frame(keep % 2 ? ENC_IPV4 : ENC_ETH, keep % 3, 4'h0);
        f.flags[`MTO_FLAG_TWO_STEP] = 1'b0;
        f.keep = keep;
        f.no_pad = 1'b1;
        send(f, plain_wire(lane), "one-step sync cut short");
        f = ptp_frame(keep % 2 ? ENC_ETH : ENC_IPV4, keep % 3, 4'h0);
        f.flags[`MTO_FLAG_TWO_STEP] = 1'b0;
        w = plain_wire(lane);
        w.err_pos = f.encap == ENC_ETH ? keep + 14 : keep + 42;
        send(f, w, "one-step sync with error");
      end
      f = ptp_frame(ENC_ETH, 0, 4'h8);
      f.len_short = 11;
      send(f, plain_wire(lane), "short messageLength");
      w = plain_wire(lane);
      w.pre_err = 1'b1;
      send(ptp_frame(ENC_ETH, 0, 4'h0), w, "broken preamble");
    end
    drain("damaged frames");

    // Back to back minimum frames
    restart();
    for (int gap = 0; gap < 12; gap++) begin
      for (int lane = 0; lane < 8; lane += 4) begin
        f = ptp_frame(ENC_ETH, 0, 4'h0);
        w = plain_wire(lane);
        w.gap = gap;
        send(f, w, "back to back");
      end
    end
    for (int i = 0; i < 20; i++) begin
      f = ptp_frame(ENC_ETH, 0, 4'($urandom_range(1)));
      f.extra = $urandom_range(8);
      w = plain_wire($urandom_range(1) ? 4 : 0);
      w.gap = 1;
      w.no_term = (i % 3 == 1);
      send(f, w, "start without terminate");
    end
    drain("back to back");

    // Frames longer than 1 KiB, each followed by a short one
    restart();
    for (int lane = 0; lane < 8; lane += 4) begin
      for (int encap = 0; encap < 3; encap++) begin
        f = ptp_frame(encap, lane / 4, 4'h9);
        f.extra = 1100 + 200 * encap;
        send(f, plain_wire(lane), "long ptp frame");
        send(ptp_frame(encap, 0, 4'h0), plain_wire(lane), "after a long frame");
      end
      f = ptp_frame(ENC_OTHER, 0, 4'h0);
      f.payload_len = 1500;
      send(f, plain_wire(lane), "long other frame");
      f = ptp_frame(ENC_ETH, 2, 4'h0);
      f.extra = 1400;
      w = plain_wire(lane);
      w.bad_fcs = 1'b1;
      send(f, w, "long frame with bad fcs");
      send(ptp_frame(ENC_IPV4, 1, 4'h8), plain_wire(lane), "after a long frame");
    end
    drain("long frames");

    // Random traffic
    restart();
    for (int i = 0; i < 3000; i++) begin
      send(random_frame(), random_wire(), "random");
      if (i % 500 == 499) drain("random");
      if (i % 500 == 499) restart();
    end
    drain("random");

    check(sofs_seen == eofs_seen, "every start has an end");
    check(one_step_frames > 100, $sformatf("%0d one-step Sync flags seen", one_step_frames));
    $display("tb_parser: one-step Sync flags %0d", one_step_frames);
    $display(
        "tb_parser: status OK %0d, NOT_PTP %0d, BAD_FCS %0d, ABORT %0d, RUNT %0d, MALFORMED %0d",
        status_count[0], status_count[1], status_count[2], status_count[3], status_count[4],
        status_count[5]);
    $display("tb_parser: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_parser: failures");
    $finish;
  end

endmodule
