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
  localparam int MAX_CYCLES = 400000;
  localparam int MAX_FAIL = 20;

  typedef enum int {
    K_EVENT,
    K_GENERAL,
    K_NOT_PTP,
    K_BAD_FCS,
    K_RUNT,
    K_ABORT
  } kind_t;

  typedef struct {
    kind_t       kind;
    logic [3:0]  msg_type;
    logic [7:0]  domain;
    logic [15:0] seq;
  } frame_t;

  typedef struct packed {
    logic [3:0]  msg_type;
    logic [7:0]  domain;
    logic [15:0] seq;
    logic [93:0] ts;
    logic [7:0]  gen;
    logic [7:0]  cfg_gen;
  } rec_t;

  logic                   clk = 1'b0;
  logic                   rst;
  logic [           63:0] s_tx_data;
  logic [            7:0] s_tx_ctrl;
  wire  [           63:0] m_tx_data;
  wire  [            7:0] m_tx_ctrl;
  logic [  `MTO_TS_W-1:0] tod_la;
  logic [ `MTO_GEN_W-1:0] tod_la_gen;
  logic [           31:0] cfg_tx_lat;
  logic [ `MTO_GEN_W-1:0] cfg_gen;
  wire                    m_rec_valid;
  wire  [ `MTO_TXR_W-1:0] m_rec;
  logic                   fifo_pop;
  wire  [`MTO_HREC_W-1:0] fifo_data;
  wire  [            6:0] fifo_level;
  wire  [            3:0] cnt_inc;

  always #1280 clk = ~clk;

  // Histories per cycle
  longint cyc = 0;
  logic [71:0] sent_hist[longint];
  bit rst_hist[longint];
  logic [31:0] lat_hist[longint];
  logic [7:0] cfg_gen_hist[longint];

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
  int pop_gap = 0;
  bit rst_drive = 1'b1;
  bit garbage = 1'b0;
  int passed = 0;
  int failed = 0;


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
      .cfg_tx_lat        (cfg_tx_lat),
      .cfg_gen           (cfg_gen),
      .cfg_one_step_en   (1'b0),
      .cfg_one_step_norec(1'b0),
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

  function automatic void build_frame(ref byte unsigned f[$], input frame_t fr, input bit vlan);
    int ptp_len;
    f = {8'h01, 8'h1B, 8'h19, 8'h00, 8'h00, 8'h00, 8'h00, 8'h11, 8'h22, 8'h33, 8'h44, 8'h55};
    if (vlan) f = {f, 8'h81, 8'h00, 8'h00, 8'h05};
    if (fr.kind == K_NOT_PTP) begin
      f = {f, 8'h08, 8'h00, 8'h45, 8'h00, 8'h00, 8'h2E, 8'h00, 8'h00, 8'h00, 8'h00, 8'h40, 8'h06};
      repeat (40) f.push_back(8'($urandom));
    end else begin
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
    begin
      logic [31:0] c = crc32(f);
      if (fr.kind == K_BAD_FCS) c ^= 32'h0000_0100;
      f = {f, c[7:0], c[15:8], c[23:16], c[31:24]};
    end
  endfunction

  // Lane stream towards the DUT, {ctrl, data} per lane
  logic [8:0] lanes[$];
  int ipg_idles = 11;
  frame_t frames_in[$];

  function automatic void add_idles(input int n);
    repeat (n) lanes.push_back({1'b1, `MTO_XGMII_IDLE});
  endfunction

  function automatic void add_frame(input frame_t fr, input bit lane4, input bit vlan);
    byte unsigned f[$];
    int pos;
    build_frame(f, fr, vlan);
    // Align the start character to lane 0 or lane 4
    while ((lanes.size() % 8) != (lane4 ? 4 : 0)) lanes.push_back({1'b1, `MTO_XGMII_IDLE});
    lanes.push_back({1'b1, `MTO_XGMII_START});
    repeat (6) lanes.push_back({1'b0, `MTO_XGMII_PRE});
    lanes.push_back({1'b0, `MTO_XGMII_SFD});
    pos = $urandom_range(20, 50);
    foreach (f[i]) begin
      if (fr.kind == K_ABORT && i == pos) lanes.push_back({1'b1, `MTO_XGMII_ERROR});
      else lanes.push_back({1'b0, f[i]});
    end
    lanes.push_back({1'b1, `MTO_XGMII_TERM});
    add_idles(ipg_idles);
    frames_in.push_back(fr);
  endfunction

  function automatic frame_t random_frame();
    frame_t fr;
    int r = $urandom_range(0, 99);
    fr.domain = 8'($urandom_range(0, 3));
    fr.seq = 16'($urandom);
    fr.msg_type = `MTO_MSG_SYNC;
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
    return fr;
  endfunction

  function automatic void add_traffic(input int n, input int gap_max);
    repeat (n) begin
      add_frame(random_frame(), 1'($urandom), ($urandom_range(0, 7) == 0));
      add_idles(8 * $urandom_range(0, gap_max));
    end
  endfunction

  function automatic bit rst_within(input longint from, input longint to);
    for (longint k = from; k <= to; k++) if (rst_hist.exists(k) && rst_hist[k]) return 1'b1;
    return 1'b0;
  endfunction

  // Check the outputs of cycle n
  function automatic void observe(input longint n);
    logic [71:0] out_word = {m_tx_ctrl, m_tx_data};
    logic [71:0] exp_word;
    bit host_full;

    // Fixed latency for every word
    if (out_check_en) begin
      if (rst_within(n - LAT, n - 1)) exp_word = {8'hFF, {8{`MTO_XGMII_IDLE}}};
      else exp_word = sent_hist[n-LAT];
      check(out_word === exp_word, $sformatf("m_tx %h expected %h", out_word, exp_word));
    end

    // Expected record for the SOF word launched in this cycle
    if (sof_next) begin
      frame_t fr;
      longint ofs;
      sof_next = 1'b0;
      if (frames_in.size() == 0) begin
        check(1'b0, "SOF without a frame");
      end else begin
        fr = frames_in.pop_front();
        if (fr.kind == K_EVENT) begin
          rec_t r;
          r.msg_type = fr.msg_type;
          r.domain = fr.domain;
          r.seq = fr.seq;
          ofs = (sof_next_lane4 ? LANE4_OFS : 0) + longint'(lat_hist[n-LA]);
          r.ts = ts_add(tod(n), ofs);
          if (longint'(tod(n) & 94'h3FFF_FFFF_FFFF) + ofs >= SECOND) carry_records++;
          if (sof_next_lane4) lane4_records++;
          r.gen = gen_of(n);
          r.cfg_gen = cfg_gen_hist[n-LA];
          exp_rec.push_back(r);
        end
        if (fr.kind inside {K_BAD_FCS, K_RUNT, K_ABORT}) exp_bad++;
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
      if (exp_rec.size() == 0) begin
        check(1'b0, "unexpected TX record");
      end else begin
        e = exp_rec.pop_front();
        check(r == e, $sformatf(
              "record type %0d seq %h ts %h gen %0d cfg_gen %0d, expected type %0d seq %h ts %h gen %0d cfg_gen %0d",
              r.msg_type,
              r.seq,
              r.ts,
              r.gen,
              r.cfg_gen,
              e.msg_type,
              e.seq,
              e.ts,
              e.gen,
              e.cfg_gen
              ));
      end
      records++;
      last_rec_cyc = n;

      // Host FIFO model
      exp_seen++;
      if (host_full) exp_drop++;
      else host_q.push_back(r);
    end

    if (dut.pend_reg == 2'd2) overlap_cycles++;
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
    $display("[%0d] %s: seen %0d read %0d level %0d dropped %0d bad %0d records %0d", cyc, where,
             got_seen, got_read, fifo_level, got_drop, got_bad, records);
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
    s_tx_data <= w[63:0];
    s_tx_ctrl <= w[71:64];
    sent_hist[cyc] = w;
    rst <= rst_drive;
    rst_hist[cyc] = rst_drive;
    tod_la <= tod(cyc + LA);
    tod_la_gen <= gen_of(cyc + LA);
    lat_hist[cyc] = cfg_tx_lat_next;
    cfg_gen_hist[cyc] = cfg_gen_next;
    cfg_tx_lat <= cfg_tx_lat_next;
    cfg_gen <= cfg_gen_next;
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
            "[%0d] records %0d, frames waiting %0d, lanes left %0d",
            cyc,
            records,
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

  int unsigned seed;

  initial begin
    // Seed the stimulus, overridden with +seed=N
    seed = 32'd20261220;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d", seed);
    rst = 1'b1;
    s_tx_data = '0;
    s_tx_ctrl = '0;
    tod_la = '0;
    tod_la_gen = '0;
    cfg_tx_lat = '0;
    cfg_gen = '0;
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

    // Spread traffic with an eager host
    $display("[%0d] spread traffic, eager host", cyc);
    pop_eager = 1'b1;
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

    check(exp_rec.size() == 0, $sformatf("%0d records missing", exp_rec.size()));
    check(frames_in.size() == 0, "frames not seen at the output");
    check(lane4_records > 0 && lane4_records < records, "records from both SOF lanes");
    check(overlap_cycles > 0, "no frame started before the previous one ended");
    check(carry_records > 0, "records whose offset carries into the next second");
    $display("[%0d] records %0d", cyc, records);
    finish();
  end

endmodule
