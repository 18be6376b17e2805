// Marettimo-PTP receive path testbench

`timescale 1ps / 1fs
`include "mto_defs.vh"

module tb_rxts;

  localparam int DEPTH = 8;
  localparam realtime CLK_HALF = 1280.0;
  localparam realtime EDGE_GUARD = 10.0;
  localparam longint SECOND = 64'd1_000_000_000 << 16;
  localparam longint LANE4_OFS = 83886;
  localparam longint TOD_INC = 167772;
  localparam longint TOD_BLOCK = 900;
  localparam int MERGE_LAT = 24;
  localparam int ITEM_LAT_MAX = 7;
  localparam int MAX_CYCLES = 300000;
  localparam int MAX_FAIL = 20;
  localparam int RX_RST_DELAY[2] = '{60, 4};
  localparam int SOF_GAP = 9;

  typedef enum int {
    K_EVENT,
    K_GENERAL,
    K_NOT_PTP,
    K_BAD_FCS,
    K_RUNT,
    K_ABORT,
    K_SHORT_PTP
  } kind_t;

  typedef struct {
    kind_t       kind;
    logic [3:0]  msg_type;
    logic [7:0]  domain;
    logic [15:0] seq;
    bit          lane4;
    bit          lost;
    logic [3:0]  tag;
    logic [93:0] mts_ts;
    logic [7:0]  mts_gen;
    logic [47:0] mts_pstep;
    int          tiny;
    bit          term;
    int          keep;
    bit          skipped;
    bit          mts_coarse;
    int          encap;
    bit          one_step;
    int          msg_keep;
    int          len_short;
    logic [2:0]  model_status;
  } frame_t;

  typedef struct packed {
    logic [3:0]  msg_type;
    logic [7:0]  domain;
    logic [15:0] seq;
    logic [93:0] ts;
    bit          coarse;
  } hrec_t;

  logic                    clk = 1'b0;
  logic                    rx_clk = 1'b0;
  logic                    rst;
  logic                    rx_rst;
  logic [            63:0] s_rx_data;
  logic [             7:0] s_rx_ctrl;
  wire  [            63:0] m_rx_data;
  wire  [             7:0] m_rx_ctrl;
  logic [ `MTO_CCNT_W-1:0] gray_rise;
  logic [ `MTO_CCNT_W-1:0] gray_fall;
  wire  [ `MTO_CCNT_W-1:0] rx_gray_rise;
  wire  [ `MTO_CCNT_W-1:0] rx_gray_fall;
  wire                     m_sfd_valid;
  wire  [ `MTO_CCNT_W-1:0] m_sfd_cnt_rise;
  wire  [ `MTO_CCNT_W-1:0] m_sfd_cnt_fall;
  wire  [             3:0] m_sfd_tag;
  logic                    s_mts_valid;
  logic [   `MTO_TS_W-1:0] s_mts_ts;
  logic [  `MTO_GEN_W-1:0] s_mts_gen;
  logic [`MTO_PSTEP_W-1:0] s_mts_pstep;
  logic                    s_mts_coarse;
  logic [             3:0] s_mts_tag;
  wire                     m_rec_valid;
  wire  [  `MTO_RXR_W-1:0] m_rec;
  logic [            31:0] cfg_rx_lat;
  logic [  `MTO_GEN_W-1:0] cfg_gen;
  logic                    fifo_pop;
  wire  [ `MTO_HREC_W-1:0] fifo_data;
  wire  [             6:0] fifo_level;
  wire  [             8:0] cnt_inc;

  always #(CLK_HALF) clk = ~clk;
  // RX period offset in ppm, overridden with +rx_ppm=N
  int rx_ppm = 117;
  realtime rx_half;

  initial begin
    void'($value$plusargs("rx_ppm=%d", rx_ppm));
    rx_half = CLK_HALF * (1.0 + real'(rx_ppm) * 1.0e-6);
    forever #(rx_half) rx_clk = ~rx_clk;
  end

  // RX synchronizers of the Gray copies, as mto_ddmtd has them
  for (genvar i = 0; i < `MTO_CCNT_W; i++) begin : g_cnt_sync
    mto_sync_bit u_rise_sync (
        .clk(rx_clk),
        .rst(rx_rst),
        .d  (gray_rise[i]),
        .q  (rx_gray_rise[i])
    );

    mto_sync_bit u_fall_sync (
        .clk(rx_clk),
        .rst(rx_rst),
        .d  (gray_fall[i]),
        .q  (rx_gray_fall[i])
    );
  end

  mto_rxts #(
      .TS_FIFO_DEPTH(DEPTH)
  ) dut (
      .rx_clk        (rx_clk),
      .rx_rst        (rx_rst),
      .s_rx_data     (s_rx_data),
      .s_rx_ctrl     (s_rx_ctrl),
      .m_rx_data     (m_rx_data),
      .m_rx_ctrl     (m_rx_ctrl),
      .rx_gray_rise  (rx_gray_rise),
      .rx_gray_fall  (rx_gray_fall),
      .clk           (clk),
      .rst           (rst),
      .m_sfd_valid   (m_sfd_valid),
      .m_sfd_cnt_rise(m_sfd_cnt_rise),
      .m_sfd_cnt_fall(m_sfd_cnt_fall),
      .m_sfd_tag     (m_sfd_tag),
      .s_mts_valid   (s_mts_valid),
      .s_mts_ts      (s_mts_ts),
      .s_mts_gen     (s_mts_gen),
      .s_mts_pstep   (s_mts_pstep),
      .s_mts_coarse  (s_mts_coarse),
      .s_mts_tag     (s_mts_tag),
      .m_rec_valid   (m_rec_valid),
      .m_rec         (m_rec),
      .cfg_rx_lat    (cfg_rx_lat),
      .cfg_gen       (cfg_gen),
      .fifo_pop      (fifo_pop),
      .fifo_data     (fifo_data),
      .fifo_level    (fifo_level),
      .cnt_inc       (cnt_inc)
  );

  // Testbench state
  int passed = 0;
  int failed = 0;
  longint cyc = 0;
  longint rx_cyc = 0;
  frame_t frames[$];
  int next_sof = 0;
  int sof_ids[$];
  int rec_ids[$];
  hrec_t host_q[$];
  logic [8:0] lanes[$];
  int ipg_idles = 11;
  logic [71:0] rx_sent[longint];
  bit rx_rst_hist[longint];
  logic [31:0] lat_of_gen[int];
  int exp_cnt[9];
  int got_cnt[9];
  int item_lat_max = 0;
  int ambiguous = 0;
  int checked_items = 0;
  int records = 0;
  int borrow_records = 0;
  int carry_records = 0;
  int lane4_records = 0;
  int overlap_cycles = 0;
  int three_open_cycles = 0;
  int stale_cycles = 0;
  longint last_rec_cyc = -100;
  bit pop_eager = 1'b0;
  int pop_gap = 0;
  bit rst_drive = 1'b1;
  bit rx_rst_drive = 1'b1;
  int rx_frame_cnt = 0;

  function automatic void finish();
    $display("tb_rxts: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rxts: failures");
    $finish;
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR at core cycle %0d: %s", cyc, what);
      if (failed >= MAX_FAIL) finish();
    end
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

  function automatic void build_frame(ref byte unsigned f[$], input frame_t fr, input int pad);
    int ptp_len;
    // A few octets, with a good FCS when there is room for one
    if (fr.tiny >= 0) begin
      f.delete();
      repeat (fr.tiny) f.push_back(8'($urandom));
      if (fr.tiny >= 4) begin
        logic [31:0] c;
        f = f[0:fr.tiny-5];
        c = crc32(f);
        f = {f, c[7:0], c[15:8], c[23:16], c[31:24]};
      end
      return;
    end
    f = {8'h01, 8'h1B, 8'h19, 8'h00, 8'h00, 8'h00, 8'h00, 8'h11, 8'h22, 8'h33, 8'h44, 8'h55};
    if (fr.kind == K_NOT_PTP) begin
      f = {f, 8'h08, 8'h00, 8'h45, 8'h00, 8'h00, 8'h2E, 8'h00, 8'h00, 8'h00, 8'h00, 8'h40, 8'h06};
      repeat (40) f.push_back(8'($urandom));
    end else begin
      byte unsigned m[$];
      logic [15:0] port;
      ptp_len = (fr.msg_type == `MTO_MSG_PDELAY_REQ || fr.msg_type == `MTO_MSG_DELAY_RESP) ?
          54 : 44;
      m = {
        8'(fr.msg_type),
        8'h02,
        8'(ptp_len >> 8),
        8'(ptp_len),
        fr.domain,
        8'h00,
        fr.one_step ? 8'h00 : 8'h02,
        8'h00
      };
      repeat (8) m.push_back(8'($urandom));
      repeat (4) m.push_back(8'h00);
      repeat (10) m.push_back(8'($urandom));
      m = {m, fr.seq[15:8], fr.seq[7:0], 8'h00, 8'h00};
      repeat (ptp_len - 34) m.push_back(8'($urandom));

      // Cut the message or understate messageLength for a short PTP frame
      if (fr.kind == K_SHORT_PTP) begin
        int message_length = ptp_len - fr.len_short;
        m[2] = 8'(message_length >> 8);
        m[3] = 8'(message_length);
        if (fr.msg_keep >= 0 && fr.msg_keep < m.size()) m = m[0:fr.msg_keep-1];
        ptp_len = m.size();
      end

      // Wrap the message in IPv4 or IPv6 and UDP when asked
      port = (fr.kind == K_GENERAL) ? 16'd320 : 16'd319;
      if (fr.encap == 1) begin
        f = {
          f, 8'h08, 8'h00, 8'h45, 8'h00, 8'(ptp_len + 28 >> 8), 8'(ptp_len + 28),
          8'h12, 8'h34, 8'h00, 8'h00, 8'h40, 8'h11, 8'h00, 8'h00,
          8'd192, 8'd168, 8'd0, 8'd1, 8'd224, 8'd0, 8'd1, 8'd129
        };
      end else if (fr.encap == 2) begin
        f = {f, 8'h86, 8'hDD, 8'h60, 8'h00, 8'h00, 8'h00, 8'(ptp_len + 8 >> 8), 8'(ptp_len + 8),
             8'h11, 8'h40};
        repeat (15) f.push_back(8'h00);
        f.push_back(8'h01);
        f = {f, 8'hFF, 8'h0E};
        repeat (13) f.push_back(8'h00);
        f.push_back(8'h81);
      end else begin
        f = {f, 8'h88, 8'hF7};
      end
      if (fr.encap != 0) begin
        f = {f, 8'h01, 8'h3F, port[15:8], port[7:0], 8'(ptp_len + 8 >> 8), 8'(ptp_len + 8),
             8'h00, 8'h00};
      end
      f = {f, m};
      if (fr.kind == K_RUNT) f = f[0:39];
    end
    while (fr.kind != K_RUNT && f.size() < 60 + pad) f.push_back(8'h00);
    begin
      logic [31:0] c = crc32(f);
      if (fr.kind == K_BAD_FCS) c ^= 32'h0001_0000;
      f = {f, c[7:0], c[15:8], c[23:16], c[31:24]};
    end
  endfunction

  function automatic void add_idles(input int n);
    repeat (n) lanes.push_back({1'b1, `MTO_XGMII_IDLE});
  endfunction

  function automatic void add_frame(input frame_t fr, input int pad);
    add_frame_ext(fr, pad, 1'b0);
    add_idles(ipg_idles);
  endfunction

  // Start on the next four-lane boundary when packed is set, right behind the
  // previous frame. A frame without its terminate keeps its first keep octets
  // and ends at whatever follows, an idle or the next frame's start.
  function automatic void add_frame_ext(input frame_t fr, input int pad, input bit packed_start);
    byte unsigned f[$];
    int pos;
    build_frame(f, fr, pad);
    if (fr.keep == 0) f.delete();
    else if (fr.keep > 0 && fr.keep < f.size()) f = f[0:fr.keep-1];

    // Take the status of a short PTP frame from the reference model
    if (fr.kind == K_SHORT_PTP) fr.model_status = mto_model_pkg::parse_frame(f, 0, 8'd0).status;

    if (packed_start) begin
      while ((lanes.size() % 4) != 0) lanes.push_back({1'b1, `MTO_XGMII_IDLE});
      fr.lane4 = (lanes.size() % 8) == 4;
    end
    while ((lanes.size() % 8) != (fr.lane4 ? 4 : 0)) lanes.push_back({1'b1, `MTO_XGMII_IDLE});
    lanes.push_back({1'b1, `MTO_XGMII_START});
    repeat (6) lanes.push_back({1'b0, `MTO_XGMII_PRE});
    lanes.push_back({1'b0, `MTO_XGMII_SFD});
    pos = $urandom_range(20, 50);
    foreach (f[i]) begin
      if (fr.kind == K_ABORT && fr.term && i == pos) lanes.push_back({1'b1, `MTO_XGMII_ERROR});
      else lanes.push_back({1'b0, f[i]});
    end
    if (!fr.term) fr.kind = K_ABORT;
    else lanes.push_back({1'b1, `MTO_XGMII_TERM});
    frames.push_back(fr);
  endfunction

  function automatic frame_t random_frame();
    frame_t fr;
    int r = $urandom_range(0, 99);
    fr.domain = 8'($urandom_range(0, 3));
    fr.seq = 16'($urandom);
    fr.msg_type = `MTO_MSG_SYNC;
    fr.lane4 = 1'($urandom);
    fr.lost = 1'b0;
    fr.tiny = -1;
    fr.term = 1'b1;
    fr.keep = -1;
    fr.skipped = 1'b0;
    fr.encap = 0;
    fr.one_step = 1'b0;
    fr.msg_keep = -1;
    fr.len_short = 0;
    fr.model_status = `MTO_PST_OK;
    if (r < 30) fr.kind = K_EVENT;
    else if (r < 45) begin
      fr.kind = K_EVENT;
      fr.msg_type = `MTO_MSG_DELAY_REQ;
    end else if (r < 70) begin
      fr.kind = K_GENERAL;
      fr.msg_type = (r < 60) ? `MTO_MSG_FOLLOW_UP : `MTO_MSG_DELAY_RESP;
    end else if (r < 78) fr.kind = K_NOT_PTP;
    else if (r < 86) fr.kind = K_BAD_FCS;
    else if (r < 93) fr.kind = K_RUNT;
    else fr.kind = K_ABORT;
    return fr;
  endfunction

  function automatic void add_traffic(input int n, input int gap_max);
    repeat (n) begin
      add_frame(random_frame(), 0);
      add_idles(8 * $urandom_range(0, gap_max));
    end
  endfunction

  // Good event frames among runts, frames with no terminate, starts right
  // behind the previous frame and error characters
  function automatic void add_malformed(input int n);
    repeat (n) begin
      frame_t fr = random_frame();
      int r = $urandom_range(0, 99);
      bit packed_start = ($urandom_range(0, 3) != 0);
      byte unsigned f[$];
      if (r < 30) begin
        fr.kind = K_EVENT;
        fr.msg_type = $urandom_range(0, 1) ? `MTO_MSG_SYNC : `MTO_MSG_DELAY_REQ;
      end else if (r < 55) begin
        // Keep the octets up to a four-lane boundary and no terminate
        if (fr.kind == K_RUNT || fr.kind == K_ABORT) fr.kind = K_EVENT;
        build_frame(f, fr, 0);
        fr.term = 1'b0;
        fr.keep = 4 * $urandom_range(0, f.size() / 4);
      end else if (r < 85) begin
        fr.term = $urandom_range(0, 1);
        fr.tiny = fr.term ? $urandom_range(0, 12) : 4 * $urandom_range(0, 3);
        fr.kind = (fr.tiny >= 4) ? K_RUNT : K_BAD_FCS;
      end
      add_frame_ext(fr, 0, packed_start);
      if (!packed_start) add_idles($urandom_range(0, 12));
    end
  endfunction

  // PTP messages cut short or with a messageLength below what their type
  // needs, over Ethernet, IPv4 and IPv6
  function automatic void add_short_ptp(input int n);
    logic [3:0] types[4] = '{`MTO_MSG_SYNC, `MTO_MSG_DELAY_REQ, `MTO_MSG_FOLLOW_UP,
                             `MTO_MSG_DELAY_RESP};
    for (int i = 0; i < n; i++) begin
      frame_t fr = random_frame();
      int need;
      fr.kind = K_SHORT_PTP;
      fr.msg_type = types[$urandom_range(0, 3)];
      fr.encap = i % 3;
      fr.one_step = (fr.msg_type == `MTO_MSG_SYNC) && $urandom_range(0, 1);
      need = (fr.msg_type == `MTO_MSG_DELAY_RESP) ? 54 : 44;
      if (i % 2 == 0) begin
        fr.msg_keep = $urandom_range(2, need - 1);

        // Padding would complete a cut message over Ethernet, so state the kept length there
        if (fr.encap == 0) fr.len_short = need - fr.msg_keep;
      end else begin
        fr.len_short = $urandom_range(1, need);
      end
      add_frame(fr, 0);
      add_idles(8 * $urandom_range(0, 4));
    end
  endfunction

  function automatic void add_long_sync();
    frame_t fr = random_frame();
    fr.kind = K_EVENT;
    fr.msg_type = `MTO_MSG_SYNC;
    add_frame(fr, 1400);
  endfunction

  function automatic logic [93:0] ts_add(input logic [93:0] t, input longint ofs);
    longint nsf;
    logic [47:0] sec;
    nsf = longint'(t[45:0]) + ofs;
    sec = t[93:46];
    if (nsf >= SECOND) begin
      nsf -= SECOND;
      sec += 1;
    end else if (nsf < 0) begin
      nsf += SECOND;
      sec -= 1;
    end
    return {sec, 46'(nsf)};
  endfunction

  // TOD of core cycle n for the merge stand-in, wrapping once per block
  function automatic logic [93:0] tod(input longint n);
    longint total;
    longint sec;
    total = SECOND - TOD_BLOCK / 2 * TOD_INC + (n % TOD_BLOCK) * TOD_INC;
    sec   = 48'h0000_00AB_CD00 + n / TOD_BLOCK + total / SECOND;
    return {sec[47:0], 46'(total % SECOND)};
  endfunction

  function automatic logic [5:0] to_gray(input longint n);
    logic [5:0] b = 6'(n);
    return b ^ (b >> 1);
  endfunction

  // Core-cycle counters, as mto_ddmtd drives them
  longint  rise_m = 0;
  longint  fall_m = -1;
  realtime rise_time = 0.0;

  always @(posedge clk) begin
    rise_m++;
    rise_time = $realtime;
    gray_rise <= to_gray(rise_m);
  end

  always @(negedge clk) begin
    fall_m = rise_m;
    gray_fall <= to_gray(fall_m);
  end

  // Expected items in SOF order: frame index, core cycle, counters, ambiguity
  typedef struct {
    int         id;
    longint     m;
    logic [5:0] rise;
    logic [5:0] fall;
    bit         ambiguous;
  } item_t;

  item_t items[$];
  bit sof_pending = 1'b0;
  bit sof_check = 1'b0;
  int sof_in_flush = 0;
  longint last_taken = -100;
  longint prev_taken = -100;
  int skipped_frames = 0;

  // RX side: drive words, note the receiving edge of each SOF word
  always @(posedge rx_clk) begin : rx_side
    logic [71:0] w;
    logic [71:0] prev;
    logic [71:0] exp_word;
    logic [8:0] lane;
    realtime phase;
    item_t it;

    // Outputs of the previous RX cycle
    if (rx_cyc > 2) begin
      if (rx_rst_hist[rx_cyc-1] || rx_rst_hist[rx_cyc-2]) exp_word = {8'hFF, {8{`MTO_XGMII_IDLE}}};
      else exp_word = rx_sent[rx_cyc-2];
      check({m_rx_ctrl, m_rx_data} === exp_word, $sformatf(
            "m_rx %h expected %h", {m_rx_ctrl, m_rx_data}, exp_word));
    end

    // The SOF seen by the previous edge is dropped while a crossing is in flush
    if (sof_check) begin
      sof_check = 1'b0;
      if (dut.sfd_s_flush || dut.res_s_flush) begin
        void'(items.pop_back());
        void'(sof_ids.pop_back());
        rx_frame_cnt--;
        sof_in_flush++;
        last_taken = prev_taken;
      end
    end
    if (rx_rst_drive) last_taken = -100;

    // An SOF less than SOF_GAP cycles after the last taken one gets no item
    if (sof_pending && rx_cyc - last_taken < SOF_GAP) begin
      sof_pending = 1'b0;
      frames[next_sof].skipped = 1'b1;
      if (frames[next_sof].kind inside {K_EVENT, K_GENERAL}) exp_cnt[8]++;
      next_sof++;
      skipped_frames++;
    end

    // This edge receives the SOF word driven in the previous cycle
    if (sof_pending) begin
      sof_pending = 1'b0;
      prev_taken = last_taken;
      last_taken = rx_cyc;
      phase = $realtime - rise_time;
      it.id = next_sof;
      it.m = rise_m;
      it.rise = 6'(rise_m);
      it.fall = (phase < CLK_HALF) ? 6'(rise_m - 1) : 6'(rise_m);
      it.ambiguous = (phase < EDGE_GUARD) || (phase > 2.0 * CLK_HALF - EDGE_GUARD) ||
          (phase > CLK_HALF - EDGE_GUARD && phase < CLK_HALF + EDGE_GUARD);
      frames[next_sof].tag = 4'(rx_frame_cnt);
      rx_frame_cnt++;
      items.push_back(it);
      sof_ids.push_back(next_sof);
      next_sof++;
      sof_check = 1'b1;
    end

    rx_cyc++;
    if (rx_rst_drive || lanes.size() == 0) begin
      w = {8'hFF, {8{`MTO_XGMII_IDLE}}};
    end else begin
      while (lanes.size() % 8 != 0) lanes.push_back({1'b1, `MTO_XGMII_IDLE});
      for (int k = 0; k < 8; k++) begin
        lane = lanes.pop_front();
        w[8*k+:8] = lane[7:0];
        w[64+k] = lane[8];
      end
    end
    // The word after the one with the start character is the SOF word
    if (rx_sent.exists(rx_cyc - 1) && !rx_rst_drive) begin
      prev = rx_sent[rx_cyc-1];
      if ((prev[64] && prev[7:0] == `MTO_XGMII_START) ||
          (prev[68] && prev[39:32] == `MTO_XGMII_START))
        sof_pending = 1'b1;
    end
    s_rx_data <= w[63:0];
    s_rx_ctrl <= w[71:64];
    rx_sent[rx_cyc] = w;
    rx_rst <= rx_rst_drive;
    rx_rst_hist[rx_cyc] = rx_rst_drive;
  end

  // Merge stand-in with a fixed latency
  typedef struct {
    longint     due;
    logic [3:0] tag;
    int         id;
  } ret_t;

  ret_t returns[$];

  function automatic void merge_model(input longint n);
    if (m_sfd_valid) begin
      item_t it;
      ret_t  r;
      if (items.size() == 0) begin
        check(1'b0, "SFD item without an SOF");
        return;
      end
      it = items.pop_front();
      check(m_sfd_tag == frames[it.id].tag, $sformatf(
            "SFD tag %0d expected %0d", m_sfd_tag, frames[it.id].tag));
      if (it.ambiguous) begin
        ambiguous++;
      end else begin
        check(m_sfd_cnt_rise == it.rise && m_sfd_cnt_fall == it.fall, $sformatf(
              "SFD counters rise %0d fall %0d, expected %0d %0d",
              m_sfd_cnt_rise,
              m_sfd_cnt_fall,
              it.rise,
              it.fall
              ));
        checked_items++;
      end
      if (int'(n - it.m) > item_lat_max) item_lat_max = int'(n - it.m);
      r.due = n + MERGE_LAT;
      r.tag = m_sfd_tag;
      r.id = it.id;
      frames[it.id].mts_ts = ts_add(tod(it.m), longint'($urandom_range(0, 167771)));
      // Put some timestamps just below the second so that lane 4 carries
      if ($urandom_range(0, 5) == 0)
        frames[it.id].mts_ts[45:0] = 46'(SECOND - longint'($urandom_range(1, 90000)));
      frames[it.id].mts_gen = 8'($urandom);
      frames[it.id].mts_pstep = {$urandom, 16'($urandom)};
      frames[it.id].mts_coarse = 1'($urandom);
      returns.push_back(r);
    end
  endfunction

  // Core side: stand-in, records, host FIFO, counters
  function automatic void observe(input longint n);
    bit host_full = (host_q.size() == DEPTH);

    if (fifo_pop) begin
      if (host_q.size() == 0) begin
        check(1'b0, "pop without a host record");
      end else begin
        hrec_t h = host_q.pop_front();
        check(
            fifo_data[`MTO_HREC_TS] == h.ts && fifo_data[`MTO_HREC_COARSE] == h.coarse &&
                  fifo_data[`MTO_HREC_MSG_TYPE] == h.msg_type &&
                  fifo_data[`MTO_HREC_DOMAIN] == h.domain && fifo_data[`MTO_HREC_SEQ_ID] == h.seq,
            $sformatf("host record %h, expected seq %h ts %h", fifo_data, h.seq, h.ts));
        check(int'(fifo_level) == host_q.size() + 1, $sformatf(
              "level %0d expected %0d", fifo_level, host_q.size() + 1));
        exp_cnt[2]++;
      end
    end

    if (m_rec_valid) begin
      logic [`MTO_PR_W-1:0] pr = m_rec[`MTO_RXR_PR];
      logic [93:0] ts = m_rec[`MTO_RXR_TS];
      logic [7:0] rec_cfg_gen = m_rec[`MTO_RXR_CFG_GEN];
      bit event_msg = m_rec[`MTO_RXR_EVENT];
      records++;
      last_rec_cyc = n;
      if (rec_ids.size() == 0) begin
        check(1'b0, $sformatf("unexpected RX record seq %h", pr[`MTO_PR_SEQ_ID]));
      end else begin
        int id = rec_ids.pop_front();
        frame_t fr = frames[id];
        logic [93:0] exp_ts;
        longint ofs;
        // The encapsulation is not carried into the record
        check(
            pr[`MTO_PR_MSG_TYPE] == fr.msg_type && pr[`MTO_PR_DOMAIN] == fr.domain &&
                  pr[`MTO_PR_SEQ_ID] == fr.seq && event_msg == (fr.kind == K_EVENT) &&
                  pr[`MTO_PR_ENCAP] == 2'd0 &&
                  pr[12+`MTO_FLAG_TWO_STEP] == !fr.one_step,
            $sformatf(
            "record type %0d seq %h encap %0d flags %h, expected type %0d seq %h encap 0 one-step %0d (frame %0d, sent encap %0d)",
            pr[`MTO_PR_MSG_TYPE],
            pr[`MTO_PR_SEQ_ID],
            pr[`MTO_PR_ENCAP],
            pr[`MTO_PR_FLAGS],
            fr.msg_type,
            fr.seq,
            fr.one_step,
            id,
            fr.encap
            ));
        check(lat_of_gen.exists(rec_cfg_gen), $sformatf(
              "record cfg_gen %0d never active", rec_cfg_gen));
        ofs = (fr.lane4 ? LANE4_OFS : 0) - longint'(lat_of_gen[rec_cfg_gen]);
        exp_ts = ts_add(fr.mts_ts, ofs);
        check(
            ts == exp_ts && m_rec[`MTO_RXR_GEN] == fr.mts_gen &&
                  m_rec[`MTO_RXR_COARSE] == fr.mts_coarse &&
                  m_rec[`MTO_RXR_PSTEP] == fr.mts_pstep,
            $sformatf(
            "record ts %h gen %0d coarse %0d pstep %h, expected ts %h gen %0d coarse %0d pstep %h",
            ts,
            m_rec[`MTO_RXR_GEN],
            m_rec[`MTO_RXR_COARSE],
            m_rec[`MTO_RXR_PSTEP],
            exp_ts,
            fr.mts_gen,
            fr.mts_coarse,
            fr.mts_pstep
            ));
        if (longint'(fr.mts_ts[45:0]) + ofs < 0) borrow_records++;
        if (longint'(fr.mts_ts[45:0]) + ofs >= SECOND) carry_records++;
        if (fr.lane4) lane4_records++;
        if (event_msg) begin
          hrec_t h;
          h.msg_type = fr.msg_type;
          h.domain = fr.domain;
          h.seq = fr.seq;
          h.ts = exp_ts;
          h.coarse = fr.mts_coarse;
          exp_cnt[0]++;
          if (host_full) exp_cnt[1]++;
          else host_q.push_back(h);
        end else begin
          exp_cnt[7]++;
        end
      end
    end

    for (int k = 0; k < 9; k++) got_cnt[k] += cnt_inc[k];
    if (dut.pend_reg >= 2'd2) overlap_cycles++;
    if (dut.pend_reg == 2'd3) three_open_cycles++;
    if (dut.stale_cnt_reg != 0) stale_cycles++;

    // Merged timestamps due in this cycle
    if (returns.size() != 0 && returns[0].due == n + 1) begin
      ret_t   r = returns.pop_front();
      frame_t fr = frames[r.id];
      s_mts_valid <= 1'b1;
      s_mts_ts <= fr.mts_ts;
      s_mts_gen <= fr.mts_gen;
      s_mts_pstep <= fr.mts_pstep;
      s_mts_coarse <= fr.mts_coarse;
      s_mts_tag <= r.tag;
      if (!fr.lost && (fr.kind == K_EVENT || fr.kind == K_GENERAL)) rec_ids.push_back(r.id);
    end else begin
      s_mts_valid <= 1'b0;
      s_mts_ts <= 'x;
      s_mts_gen <= 'x;
      s_mts_pstep <= 'x;
      s_mts_tag <= 'x;
    end
    merge_model(n);
  endfunction

  function automatic bit pop_next();
    pop_gap++;
    if (cyc - last_rec_cyc < 3 || host_q.size() == 0) return 1'b0;
    if (!pop_eager && pop_gap < 300) return 1'b0;
    pop_gap = 0;
    return 1'b1;
  endfunction

  logic [31:0] lat_next = 32'd0;
  logic [ 7:0] gen_next = 8'd1;

  task automatic step();
    @(posedge clk);
    if (cyc > 0 && !rst) observe(cyc);
    else s_mts_valid <= 1'b0;
    cyc++;
    if (cyc > MAX_CYCLES) begin
      check(1'b0, "watchdog");
      finish();
    end
    if (cyc % 1500 == 0) begin
      gen_next++;
      case ($urandom_range(
          0, 2
      ))
        0: lat_next = 32'd0;
        1: lat_next = 32'h0FFF_FFFF;
        default: lat_next = $urandom_range(0, 32'h0FFF_FFFF);
      endcase
      lat_of_gen[gen_next] = lat_next;
    end
    if (cyc % 5000 == 0)
      $display(
          "[%0d] records %0d, items checked %0d, lanes left %0d",
          cyc,
          records,
          checked_items,
          lanes.size()
      );
    cfg_rx_lat <= lat_next;
    cfg_gen <= gen_next;
    rst <= rst_drive;
    fifo_pop <= pop_next();
  endtask

  task automatic run_until_idle();
    while (lanes.size() != 0) step();
    repeat (80) step();
  endtask

  task automatic drain_host();
    pop_eager = 1'b1;
    while (host_q.size() != 0) step();
    repeat (10) step();
    pop_eager = 1'b0;
  endtask

  function automatic void check_counters(input string where);
    string names[9] = '{
        "RX_SEEN",
        "RX_DROP",
        "RX_READ",
        "RX_BAD_FCS",
        "RX_ABORT",
        "RX_RUNT",
        "RX_MALFORMED",
        "RX_GENERAL",
        "RX_ORPHAN"
    };
    foreach (names[k]) begin
      if (k == 3 || k == 4) continue;
      check(got_cnt[k] == exp_cnt[k], $sformatf(
            "%s: %s %0d expected %0d", where, names[k], got_cnt[k], exp_cnt[k]));
    end
    // An aborted frame may also fail its FCS, so the two are checked together
    check(got_cnt[3] + got_cnt[4] == exp_cnt[3], $sformatf(
          "%s: RX_BAD_FCS + RX_ABORT %0d expected %0d", where, got_cnt[3] + got_cnt[4], exp_cnt[3]
          ));
    check(got_cnt[0] == got_cnt[2] + int'(fifo_level) + got_cnt[1], $sformatf(
          "%s: seen %0d != read %0d + level %0d + dropped %0d",
          where,
          got_cnt[0],
          got_cnt[2],
          fifo_level,
          got_cnt[1]
          ));
    $display("[%0d] %s: seen %0d read %0d level %0d dropped %0d orphans %0d records %0d", cyc,
             where, got_cnt[0], got_cnt[2], fifo_level, got_cnt[1], got_cnt[8], records);
  endfunction

  function automatic void count_statuses(input int from);
    for (int id = from; id < frames.size(); id++) begin
      if (frames[id].lost) continue;
      if (frames[id].kind inside {K_BAD_FCS, K_ABORT}) exp_cnt[3]++;
      if (frames[id].kind == K_RUNT) exp_cnt[5]++;
      if (frames[id].kind == K_SHORT_PTP) begin
        case (frames[id].model_status)
          `MTO_PST_BAD_FCS, `MTO_PST_ABORT: exp_cnt[3]++;
          `MTO_PST_RUNT: exp_cnt[5]++;
          `MTO_PST_MALFORMED: exp_cnt[6]++;
          default: ;
        endcase
      end
    end
  endfunction

  function automatic void clear_counts();
    foreach (exp_cnt[k]) begin
      exp_cnt[k] = 0;
      got_cnt[k] = 0;
    end
  endfunction

  int unsigned seed;

  initial begin
    int first;
    // Seed the stimulus, overridden with +seed=N
    seed = 32'd4242;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d, RX period offset %0d ppm", seed, rx_ppm);
    rst = 1'b1;
    rx_rst = 1'b1;
    s_rx_data = '0;
    s_rx_ctrl = '0;
    gray_rise = '0;
    gray_fall = '0;
    s_mts_valid = 1'b0;
    s_mts_ts = '0;
    s_mts_gen = '0;
    s_mts_pstep = '0;
    s_mts_coarse = 1'b0;
    s_mts_tag = '0;
    cfg_rx_lat = '0;
    cfg_gen = '0;
    fifo_pop = 1'b0;
    lat_of_gen[gen_next] = lat_next;
    clear_counts();

    // Reset both sides
    $display("[%0d] reset", cyc);
    repeat (10) step();
    rx_rst_drive = 1'b0;
    rst_drive = 1'b0;
    repeat (40) step();

    // Dense traffic with a slow host
    $display("[%0d] dense traffic, slow host", cyc);
    first = frames.size();
    add_idles(16);
    ipg_idles = 3;
    add_traffic(700, 1);
    ipg_idles = 11;
    count_statuses(first);
    run_until_idle();
    drain_host();
    check_counters("dense");
    check(exp_cnt[1] > 0, "no host FIFO overflow was provoked");

    // Spread traffic with an eager host
    $display("[%0d] spread traffic, eager host", cyc);
    pop_eager = 1'b1;
    first = frames.size();
    add_traffic(700, 8);
    count_statuses(first);
    run_until_idle();
    drain_host();
    check_counters("spread");

    // IPv4 and IPv6 messages and one-step Syncs
    $display("[%0d] IPv4, IPv6 and one-step Syncs", cyc);
    first = frames.size();
    for (int i = 0; i < 150; i++) begin : encap_frames
      frame_t fr;
      fr = random_frame();
      fr.encap = i % 3;
      fr.one_step = (fr.msg_type == `MTO_MSG_SYNC) && (i % 2 == 0);
      add_frame(fr, 0);
      add_idles(8 * $urandom_range(0, 4));
    end
    count_statuses(first);
    run_until_idle();
    drain_host();
    check_counters("encapsulations");

    // RX reset in the middle of a long frame, once with its item queued and
    // once with the item inside the merge. Nothing of it survives or counts.
    foreach (RX_RST_DELAY[i]) begin
      $display("[%0d] RX reset %0d cycles after a SOF", cyc, RX_RST_DELAY[i]);
      first = frames.size();
      add_long_sync();
      while (next_sof != first + 1) step();
      repeat (RX_RST_DELAY[i]) step();
      frames[first].lost = 1'b1;
      for (int k = rec_ids.size() - 1; k >= 0; k--) if (rec_ids[k] == first) rec_ids.delete(k);
      rx_rst_drive = 1'b1;
      lanes.delete();
      repeat (5) step();
      items.delete();
      rx_rst_drive = 1'b0;
      rx_frame_cnt = 0;
      repeat (60) step();
      first = frames.size();
      add_traffic(60, 4);
      count_statuses(first);
      run_until_idle();
      drain_host();
      check_counters("RX reset");
    end

    // RX reset 3 cycles into a Sync with frames right behind it, as from a
    // master that keeps sending. A frame that starts in the flush has no item
    // and must not leave an orphan.
    for (int gap = 0; gap < 12; gap += 2) begin
      frame_t fr;
      $display("[%0d] RX reset in a Sync, next frame %0d words after the release", cyc, gap);
      first = frames.size();
      fr = random_frame();
      fr.kind = K_EVENT;
      fr.msg_type = `MTO_MSG_SYNC;
      add_frame(fr, 0);
      while (next_sof != first + 1) step();
      repeat (3) step();
      frames[first].lost = 1'b1;
      for (int k = rec_ids.size() - 1; k >= 0; k--) if (rec_ids[k] == first) rec_ids.delete(k);
      rx_rst_drive = 1'b1;
      lanes.delete();
      repeat (5) step();
      items.delete();
      step();
      rx_rst_drive = 1'b0;
      rx_frame_cnt = 0;
      first = frames.size();
      add_idles(8 * gap);
      repeat (4) begin
        fr = random_frame();
        if (!(fr.kind inside {K_EVENT, K_GENERAL})) fr.kind = K_EVENT;
        add_frame(fr, 0);
      end
      add_traffic(20, 4);
      count_statuses(first);
      run_until_idle();
      drain_host();
      check_counters("RX reset in a Sync");
    end
    check(sof_in_flush > 0, "no frame started while a crossing was in flush");

    // Malformed streams, with every frame accounted for once
    $display("[%0d] malformed streams", cyc);
    begin
      int cnt_before[9];
      int not_ptp;
      int sum;
      not_ptp = 0;
      sum = 0;
      first = frames.size();
      cnt_before = got_cnt;
      add_idles(16);
      add_malformed(3000);
      count_statuses(first);
      run_until_idle();
      drain_host();
      check_counters("malformed");
      for (int id = first; id < frames.size(); id++) if (frames[id].kind == K_NOT_PTP) not_ptp++;
      foreach (got_cnt[k]) if (k == 0 || (k >= 3 && k <= 8)) sum += got_cnt[k] - cnt_before[k];
      $display(
          "[%0d] malformed: frames %0d, counted %0d, not PTP %0d, without an item %0d, three frames open %0d cycles",
          cyc, frames.size() - first, sum, not_ptp, skipped_frames, three_open_cycles);
      check(sum + not_ptp == frames.size() - first, $sformatf(
            "malformed: counters add up to %0d of %0d frames", sum + not_ptp, frames.size() - first
            ));
      check(three_open_cycles > 0, "never three frames open");
      check(skipped_frames > 0, "no SOF came too soon for an item");
    end

    // Core reset in the middle of a long frame: its result is an orphan
    $display("[%0d] core reset mid-frame", cyc);
    first = frames.size();
    add_long_sync();
    repeat (60) step();
    frames[first].lost = 1'b1;
    rst_drive = 1'b1;
    returns.delete();
    rec_ids.delete();
    host_q.delete();
    repeat (4) step();
    rst_drive = 1'b0;
    clear_counts();
    exp_cnt[8] = 1;
    first = frames.size();
    add_traffic(200, 3);
    count_statuses(first);
    run_until_idle();
    drain_host();
    check_counters("core reset");

    // Short PTP messages, counted as the reference model classifies them
    $display("[%0d] short PTP messages", cyc);
    begin
      int cnt_before[9];
      int malformed;
      malformed = 0;
      first = frames.size();
      cnt_before = got_cnt;
      add_short_ptp(600);
      count_statuses(first);
      run_until_idle();
      drain_host();
      check_counters("short PTP");
      for (int id = first; id < frames.size(); id++)
        if (frames[id].model_status == `MTO_PST_MALFORMED) malformed++;
      $display("[%0d] short PTP: frames %0d, MALFORMED by the model %0d, RX_MALFORMED counted %0d",
               cyc, frames.size() - first, malformed, got_cnt[6] - cnt_before[6]);
      check(malformed == frames.size() - first, $sformatf(
            "short PTP: the model finds %0d of %0d frames MALFORMED", malformed,
            frames.size() - first));
      check(got_cnt[6] - cnt_before[6] == malformed, $sformatf(
            "short PTP: RX_MALFORMED %0d expected %0d", got_cnt[6] - cnt_before[6], malformed));
    end

    // Coverage of the arithmetic and the counter sampling
    check(rec_ids.size() == 0, $sformatf("%0d records missing", rec_ids.size()));
    check(borrow_records > 0 && carry_records > 0, $sformatf(
          "records with a borrow %0d and a carry %0d", borrow_records, carry_records));
    check(lane4_records > 0 && lane4_records < records, "records from both SOF lanes");
    check(overlap_cycles > 0, "no frame started before the previous one ended");
    check(stale_cycles > 0, "no item was inside the merge at a flush");
    check(checked_items > 1000, $sformatf("only %0d SFD items checked", checked_items));
    check(item_lat_max <= ITEM_LAT_MAX, $sformatf(
          "SFD item reached the merge %0d core cycles after the SOF edge", item_lat_max));
    $display("[%0d] SFD items checked %0d, near an edge %0d, worst item latency %0d cycles", cyc,
             checked_items, ambiguous, item_lat_max);
    finish();
  end

endmodule
