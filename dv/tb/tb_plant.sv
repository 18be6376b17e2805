// Plant loopback testbench

`timescale 1fs / 1fs

module tb_plant #(
    parameter int DDMTD_LOG2N = 10
);
  import mto_tb_pkg::*;

  logic clk;
  logic hclk;
  logic rx_clk;
  wire [63:0] clk_rise_fs;
  logic ffw_valid;
  wire ffw_ready;
  logic [39:0] ffw_data;
  logic [63:0] rx_data;
  logic [7:0] rx_ctrl;
  logic [63:0] tx_data;
  logic [7:0] tx_ctrl;
  logic enable;

  tb_config cfg;
  plant_truth truth;
  int n_pass = 0;
  int n_fail = 0;
  int dreq_lane[int];
  longint dreq_depart[int];

  mto_tb_osc #(
      .DDMTD_LOG2N(DDMTD_LOG2N)
  ) u_osc (
      .clk          (clk),
      .hclk         (hclk),
      .m_ffw_valid  (ffw_valid),
      .m_ffw_ready  (ffw_ready),
      .clk_rise_time(clk_rise_fs),
      .m_ffw_data   (ffw_data)
  );

  mto_tb_master u_master (
      .enable     (enable),
      .clk        (clk),
      .clk_rise_fs(clk_rise_fs),
      .rx_clk     (rx_clk),
      .s_rx_data  (rx_data),
      .s_rx_ctrl  (rx_ctrl),
      .m_tx_data  (tx_data),
      .m_tx_ctrl  (tx_ctrl)
  );

  function automatic void check(bit ok, string what);
    if (ok) n_pass++;
    else n_fail++;
    $display("[%10.3f us] %s %s", real'($time) * 1.0e-9, ok ? "PASS" : "FAIL", what);
  endfunction

  // Hand one FFW to the oscillator
  task automatic send_ffw(longint value);
    @(posedge clk);
    ffw_valid <= 1;
    ffw_data  <= 40'(value);
    do @(posedge clk); while (!ffw_ready);
    ffw_valid <= 0;
  endtask

  // Measure the mean frequency error of clk over a window from its edge times
  task automatic measure_clk(longint window_fs, output real frac, output longint n_clk,
                             output longint n_hclk);
    longint t0, c0, h0;
    @(posedge clk);
    t0 = $time;
    c0 = u_osc.clk_rise_count;
    h0 = 0;
    fork
      begin
        #(window_fs);
      end
      forever begin
        @(posedge hclk);
        h0++;
      end
    join_any
    disable fork;
    @(posedge clk);
    n_clk  = u_osc.clk_rise_count - c0;
    n_hclk = h0;
    frac   = real'(n_clk) * real'(T_FS) / real'($time - t0) - 1.0;
  endtask

  // Compare the recovered clock edges with the master edges delayed by fiber and PHY
  err_stats rx_edge_stats;
  initial begin
    longint nominal;
    rx_edge_stats = new("rx_clk edge");
    forever begin
      @(posedge rx_clk);
      nominal = cfg.master_phase_fs + u_master.rx_edge * T_FS + cfg.fiber_ms_fs + cfg.rx_phy_fs;
      rx_edge_stats.add(real'(longint'($time) - nominal) / 1000.0);
    end
  end

  // Check the master's timestamps and the truth of the frames at the slave's PHY
  int sync_ok = 0;
  int sync_bad = 0;
  int resp_ok = 0;
  int resp_bad = 0;
  initial begin
    xgmii_rx mon;
    bit sof, done;
    bit [2:0] lane;
    longint sof_edge, arrival, t_fs;
    int sof_lane;
    ptp_msg_t m;
    ptp_msg_t held[int];

    mon = new();
    forever begin
      @(posedge rx_clk);
      done = mon.push({rx_data, rx_ctrl}, sof, lane);
      if (sof) begin
        sof_edge = u_master.rx_edge;
        sof_lane = int'(lane);
      end
      if (done && ptp_parse(mon.frame, m)) begin
        arrival = cfg.master_phase_fs + sof_edge * T_FS + LANE_FS * sof_lane + cfg.fiber_ms_fs +
            cfg.master_t0_fs;
        t_fs = longint'(m.ts_sec) * FS_PER_SEC + longint'(m.ts_ns) * FS_PER_NS;
        case (m.msg_type)
          MSG_SYNC: begin
            if (truth.sync_arrival[int'(m.seq_id)] != arrival) sync_bad++;
            if (m.flags[9]) held[int'(m.seq_id)] = m;
            else if (t_fs + m.corr * FS_PER_NS / 65536 - (arrival - cfg.fiber_ms_fs) > 8 ||
                     t_fs + m.corr * FS_PER_NS / 65536 - (arrival - cfg.fiber_ms_fs) < -8)
              sync_bad++;
            else sync_ok++;
          end
          MSG_FOLLOW_UP: begin
            if (!held.exists(int'(m.seq_id))) sync_bad++;
            else if (t_fs + m.corr * FS_PER_NS / 65536 - (truth.sync_arrival[int'(m.seq_id)] -
                cfg.fiber_ms_fs) > 8 || t_fs + m.corr * FS_PER_NS / 65536 -
                (truth.sync_arrival[int'(m.seq_id)] - cfg.fiber_ms_fs) < -8)
              sync_bad++;
            else sync_ok++;
          end
          MSG_DELAY_RESP: begin
            t_fs = t_fs - m.corr * FS_PER_NS / 65536;
            if (!dreq_depart.exists(
                    int'(m.seq_id)
                ) || m.req_id != {cfg.own_id, 16'd1} ||
                    t_fs - dreq_depart[int'(m.seq_id)] - cfg.master_t0_fs - cfg.fiber_sm_fs > 8 ||
                    t_fs - dreq_depart[int'(m.seq_id)] - cfg.master_t0_fs - cfg.fiber_sm_fs < -8)
              resp_bad++;
            else resp_ok++;
          end
          default: ;
        endcase
      end
    end
  end

  // Send Delay_Req straight onto the wire, as an ideal slave MAC and PHY
  initial begin
    xword_t q[$];
    xword_t w;
    bit [15:0] seq;
    int lane;
    int gap;
    ptp_msg_t m;
    bit just_built, sof_pending;
    sof_pending = 0;
    tx_data = XIDLE.data;
    tx_ctrl = XIDLE.ctrl;
    seq = 0;
    gap = 0;
    forever begin
      @(posedge clk);
      just_built = 0;
      if (q.size() == 0 && enable && ++gap > 2000) begin
        gap = 0;
        just_built = 1;
        lane = (seq % 2) * 4;
        m = '{default: 0};
        m.msg_type = MSG_DELAY_REQ;
        m.domain = cfg.domain;
        m.src_id = {cfg.own_id, 16'd1};
        m.seq_id = seq;
        xgmii_encode(eth_frame(PTP_MCAST, 48'h02_00_00_00_00_02, 16'h88F7, ptp_bytes(m)), lane, 2,
                     q);
        dreq_lane[int'(seq)] = lane;
        seq++;
      end
      w = q.size() > 0 ? q.pop_front() : XIDLE;

      // The SOF word follows the start word by one cycle
      if (sof_pending && !just_built) begin
        dreq_depart[int'(seq)-1] = $time + cfg.tx_phy_fs + LANE_FS * dreq_lane[int'(seq)-1];
        sof_pending = 0;
      end
      if (just_built) sof_pending = 1;
      tx_data <= w.data;
      tx_ctrl <= w.ctrl;
    end
  end

  initial begin
    real frac;
    longint n_clk, n_hclk;
    longint ffw;
    real ratio_err;
    int mismatch;

    cfg = get_config();
    truth = get_truth();
    ffw_valid = 0;
    ffw_data = 0;
    enable = 0;
    #(64'd10_000_000_000);
    enable = 1;
    $display("plant loopback: oscillator %0d ppm, N=%0d", cfg.offset_ppm, DDMTD_LOG2N);

    // Measure the free-running frequency
    measure_clk(64'd50_000_000_000, frac, n_clk, n_hclk);
    check(frac * 1.0e6 > cfg.offset_ppm - 0.01 && frac * 1.0e6 < cfg.offset_ppm + 0.01, $sformatf(
          "free-running clk %.4f ppm", frac * 1.0e6));

    // Cancel the offset with the FFW, then steer to +10 ppm
    ffw = longint'(-real'(cfg.offset_ppm) * 1.0e-6 * 2.0 ** 48);
    send_ffw(ffw);
    #(64'd1_000_000_000);
    measure_clk(64'd100_000_000_000, frac, n_clk, n_hclk);
    check(frac > -3.0e-9 && frac < 3.0e-9, $sformatf(
          "clk with cancelling FFW %.3f ppb", frac * 1.0e9));
    ratio_err = real'(n_clk) - real'(n_hclk) / (1.0 - 2.0 ** (-DDMTD_LOG2N));
    check(ratio_err < 2.0 && ratio_err > -2.0, $sformatf(
          "hclk edges %0d for %0d clk edges (ratio error %.2f edges)", n_hclk, n_clk, ratio_err));
    ffw = longint'((10.0 - real'(cfg.offset_ppm)) * 1.0e-6 * 2.0 ** 48);
    send_ffw(ffw);
    #(64'd1_000_000_000);
    measure_clk(64'd100_000_000_000, frac, n_clk, n_hclk);
    check(frac * 1.0e6 > 10.0 - 0.003 && frac * 1.0e6 < 10.0 + 0.003, $sformatf(
          "clk with FFW for +10 ppm %.4f ppm", frac * 1.0e6));

    // Check the recovered clock
    $display("%s", rx_edge_stats.show());
    check(
        rx_edge_stats.mean() < 0.5 && rx_edge_stats.mean() > -0.5 &&
          rx_edge_stats.rms() > 4.5 && rx_edge_stats.rms() < 5.5,
        $sformatf(
        "rx_clk edges against master edges + fiber + PHY: mean %.3f ps, rms %.3f ps",
        rx_edge_stats.mean(),
        rx_edge_stats.rms()
        ));

    // Check the frames and their truth
    mismatch = 0;
    foreach (dreq_depart[s])
    if (truth.dreq_departure.exists(
            s
        ) && truth.dreq_departure[s] != dreq_depart[s] + cfg.master_t0_fs)
      mismatch++;
    check(truth.sync_sent > 20 && sync_bad == 0 && sync_ok >= truth.sync_sent - 1, $sformatf(
          "Sync truth and master timestamps: %0d good, %0d bad of %0d sent",
          sync_ok,
          sync_bad,
          truth.sync_sent
          ));
    check(truth.dreq_seen > 20 && mismatch == 0, $sformatf(
          "Delay_Req departure truth: %0d seen, %0d differ from the launch edges",
          truth.dreq_seen,
          mismatch
          ));
    check(resp_ok > 20 && resp_bad == 0 && resp_ok >= truth.resp_sent - 1, $sformatf(
          "Delay_Resp t4 and identity: %0d good, %0d bad of %0d sent",
          resp_ok,
          resp_bad,
          truth.resp_sent
          ));

    $display("plant: %0d passed, %0d failed", n_pass, n_fail);
    if (n_fail > 0) $fatal(1, "plant loopback failed");
    $finish;
  end

endmodule
