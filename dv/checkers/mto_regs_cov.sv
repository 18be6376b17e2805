// Register block functional coverage

`include "mto_regmap.vh"

module mto_regs_cov (
    input logic       clk,
    input logic       rst,
    input logic       commit_go,
    input logic       range_bad,
    input logic [7:0] range_code,
    input logic       commit_applied,
    input logic       commit_handover
);

  // Word offsets of the ranged registers
  localparam logic [7:0] W_REF_PORT = 8'(`MTO_RM_REF_PORT >> 2);
  localparam logic [7:0] W_FLL_GAIN = 8'(`MTO_RM_FLL_GAIN >> 2);
  localparam logic [7:0] W_FREQ_KP = 8'(`MTO_RM_FREQ_KP >> 2);
  localparam logic [7:0] W_FREQ_KI = 8'(`MTO_RM_FREQ_KI >> 2);
  localparam logic [7:0] W_TIME_KP = 8'(`MTO_RM_TIME_KP >> 2);
  localparam logic [7:0] W_TIME_KI = 8'(`MTO_RM_TIME_KI >> 2);
  localparam logic [7:0] W_ALIGN_GAIN = 8'(`MTO_RM_ALIGN_GAIN >> 2);
  localparam logic [7:0] W_FFW_DMAX = 8'(`MTO_RM_FFW_DMAX >> 2);
  localparam logic [7:0] W_SLEW_MAX = 8'(`MTO_RM_SLEW_MAX >> 2);
  localparam logic [7:0] W_ALIGN_MAX = 8'(`MTO_RM_ALIGN_MAX >> 2);
  localparam logic [7:0] W_LOCK_CNT = 8'(`MTO_RM_LOCK_CNT >> 2);
  localparam logic [7:0] W_RESEED_CNT = 8'(`MTO_RM_RESEED_CNT >> 2);
  localparam logic [7:0] W_DLY_FILT = 8'(`MTO_RM_DLY_FILT >> 2);
  localparam logic [7:0] W_DGL_WIN = 8'(`MTO_RM_DGL_WIN >> 2);
  localparam logic [7:0] W_STEP_NS = 8'(`MTO_RM_STEP_NS >> 2);
  localparam logic [7:0] W_PPS_WIDTH = 8'(`MTO_RM_PPS_WIDTH >> 2);
  localparam logic [7:0] W_PER_START_NS = 8'(`MTO_RM_PER_START_NS >> 2);
  localparam logic [7:0] W_PER_PERIOD = 8'(`MTO_RM_PER_PERIOD >> 2);
  localparam logic [7:0] W_PER_WIDTH = 8'(`MTO_RM_PER_WIDTH >> 2);
  localparam logic [7:0] W_CAND_CTRL = 8'(`MTO_RM_CAND_CTRL >> 2);

  covergroup cg_regs_commit with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins accepted = {0};
      bins refused = {1};
      bins applied = {2};
      bins handover = {3};
    }
  endgroup

  covergroup cg_regs_refused with function sample (logic [7:0] code);
    cp_field: coverpoint code {
      bins ref_port = {W_REF_PORT};
      bins fll_gain = {W_FLL_GAIN};
      bins freq_kp = {W_FREQ_KP};
      bins freq_ki = {W_FREQ_KI};
      bins time_kp = {W_TIME_KP};
      bins time_ki = {W_TIME_KI};
      bins align_gain = {W_ALIGN_GAIN};
      bins ffw_dmax = {W_FFW_DMAX};
      bins slew_max = {W_SLEW_MAX};
      bins align_max = {W_ALIGN_MAX};
      bins lock_cnt = {W_LOCK_CNT};
      bins reseed_cnt = {W_RESEED_CNT};
      bins dly_filt = {W_DLY_FILT};
      bins dgl_win = {W_DGL_WIN};
      bins step_ns = {W_STEP_NS};
      bins pps_width = {W_PPS_WIDTH};
      bins per_start_ns = {W_PER_START_NS};
      bins per_period = {W_PER_PERIOD};
      bins per_width = {W_PER_WIDTH};
      bins cand_port = {W_CAND_CTRL};
      bins rx_lat = {8'h40, 8'h44, 8'h48, 8'h4C, 8'h50, 8'h54, 8'h58, 8'h5C};
      bins tx_lat = {8'h41, 8'h45, 8'h49, 8'h4D, 8'h51, 8'h55, 8'h59, 8'h5D};
    }
  endgroup

  cg_regs_commit  cov_commit = new();
  cg_regs_refused cov_refused = new();

  // Sample each request and each applied commit
  always_ff @(posedge clk) begin
    if (!rst && commit_go) begin
      cov_commit.sample(range_bad ? 1 : 0);
      if (range_bad) cov_refused.sample(range_code);
    end
    if (!rst && commit_applied) cov_commit.sample(commit_handover ? 3 : 2);
  end

endmodule

module mto_regs_irq_cov (
    input logic        clk,
    input logic        rst,
    input logic [31:0] raw,
    input logic [31:0] fifo_raw
);

  covergroup cg_regs_irq with function sample (int source);
    cp_source: coverpoint source {
      bins lock = {0};
      bins unlock = {1};
      bins align = {2};
      bins unalign = {3};
      bins holdover = {4};
      bins holdover_exit = {5};
      bins switchover = {6};
      bins commit_applied = {7};
      bins commit_refused = {8};
      bins stale_fup = {9};
      bins stale_dresp = {10};
      bins gap = {11};
      bins dly_outlier = {12};
      bins ofs_outlier = {13};
      bins ffw_wait = {14};
      bins ref_range = {15};
      bins rx_nonempty = {16};
      bins rx_overflow = {17};
      bins tx_nonempty = {18};
      bins tx_overflow = {19};
    }
  endgroup

  cg_regs_irq cov_irq = new();

  // Sample every source that sets its status bit
  always_ff @(posedge clk) begin
    if (!rst) begin
      for (int k = 0; k < 16; k++) if (raw[k]) cov_irq.sample(k);
      if (|fifo_raw[7:0]) cov_irq.sample(16);
      if (|fifo_raw[15:8]) cov_irq.sample(17);
      if (|fifo_raw[23:16]) cov_irq.sample(18);
      if (|fifo_raw[31:24]) cov_irq.sample(19);
    end
  end

endmodule

bind mto_regs mto_regs_cov u_regs_cov (
    .clk            (clk),
    .rst            (rst),
    .commit_go      (commit_go),
    .range_bad      (range_bad),
    .range_code     (range_code),
    .commit_applied (commit_applied),
    .commit_handover(commit_handover)
);

bind mto_regs_irq mto_regs_irq_cov u_regs_irq_cov (
    .clk     (clk),
    .rst     (rst),
    .raw     (raw),
    .fifo_raw(fifo_raw)
);
