// Edit-stage open flag reset value

`include "mto_defs.vh"

module fv_txts_edit_m43 (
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

  localparam int TAIL = `MTO_TX_LAT - 10;

  logic [63:0] gold_data;
  logic [ 7:0] gold_ctrl;
  logic        gold_commit;
  logic [63:0] gate_data;
  logic [ 7:0] gate_ctrl;
  logic        gate_commit;

  mto_txts_edit gold (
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
      .m_data         (gold_data),
      .m_ctrl         (gold_ctrl),
      .m_commit       (gold_commit)
  );

  mto_txts_edit_m43 gate (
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
      .m_data         (gate_data),
      .m_ctrl         (gate_ctrl),
      .m_commit       (gate_commit)
  );

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (rst);

  // Remember a reset in the last cycle
  logic after_rst;
  always_ff @(posedge clk) after_rst <= rst;

  // Collect the state of each copy. The open flag and the FCS lane line are
  // compared on their own below.
  function automatic logic [1023:0] crc_state(input logic [31:0] run, input logic tail_valid,
                                             input logic [31:0] tail_crc,
                                             input logic [23:0] tail_data,
                                             input logic [1:0] tail_bytes, input logic done_valid,
                                             input logic [31:0] done_crc);
    return 1024'({run, tail_valid, tail_crc, tail_data, tail_bytes, done_valid, done_crc});
  endfunction

  wire [1023:0] gold_orig = crc_state(
      gold.u_crc_orig.run_reg, gold.u_crc_orig.tail_valid_reg, gold.u_crc_orig.tail_crc_reg,
      gold.u_crc_orig.tail_data_reg, gold.u_crc_orig.tail_bytes_reg,
      gold.u_crc_orig.done_valid_reg, gold.u_crc_orig.done_crc_reg);
  wire [1023:0] gate_orig = crc_state(
      gate.u_crc_orig.run_reg, gate.u_crc_orig.tail_valid_reg, gate.u_crc_orig.tail_crc_reg,
      gate.u_crc_orig.tail_data_reg, gate.u_crc_orig.tail_bytes_reg,
      gate.u_crc_orig.done_valid_reg, gate.u_crc_orig.done_crc_reg);
  wire [1023:0] gold_new = crc_state(
      gold.u_crc_new.run_reg, gold.u_crc_new.tail_valid_reg, gold.u_crc_new.tail_crc_reg,
      gold.u_crc_new.tail_data_reg, gold.u_crc_new.tail_bytes_reg, gold.u_crc_new.done_valid_reg,
      gold.u_crc_new.done_crc_reg);
  wire [1023:0] gate_new = crc_state(
      gate.u_crc_new.run_reg, gate.u_crc_new.tail_valid_reg, gate.u_crc_new.tail_crc_reg,
      gate.u_crc_new.tail_data_reg, gate.u_crc_new.tail_bytes_reg, gate.u_crc_new.done_valid_reg,
      gate.u_crc_new.done_crc_reg);

  wire [1023:0] gold_front = 1024'({
    gold.front_open_reg, gold.front_cand_reg, gold.front_frame_reg, gold.front_lane4_reg,
    gold.front_en_reg, gold.front_idx_reg, gold.need_idx_reg, gold.need_lanes_reg,
    gold.commit_valid_reg, gold.commit_frame_reg, gold.commit_pulse_reg
  });
  wire [1023:0] gate_front = 1024'({
    gate.front_open_reg, gate.front_cand_reg, gate.front_frame_reg, gate.front_lane4_reg,
    gate.front_en_reg, gate.front_idx_reg, gate.need_idx_reg, gate.need_lanes_reg,
    gate.commit_valid_reg, gate.commit_frame_reg, gate.commit_pulse_reg
  });
  wire [1023:0] gold_job = 1024'({
    gold.job_base_reg, gold.job_ipv4_reg, gold.job_sec_reg, gold.job_ns_reg, gold.job_corr_reg
  });
  wire [1023:0] gate_job = 1024'({
    gate.job_base_reg, gate.job_ipv4_reg, gate.job_sec_reg, gate.job_ns_reg, gate.job_corr_reg
  });
  wire [1023:0] gold_edit = 1024'({
    gold.sof_line_reg, gold.lane4_line_reg, gold.edit_frame_reg, gold.edit_pos_reg,
    gold.fix_line_reg, gold.crc_valid_reg, gold.crc_first_reg, gold.crc_lane4_reg,
    gold.crc_last_reg, gold.fcs_carry_reg
  });
  wire [1023:0] gate_edit = 1024'({
    gate.sof_line_reg, gate.lane4_line_reg, gate.edit_frame_reg, gate.edit_pos_reg,
    gate.fix_line_reg, gate.crc_valid_reg, gate.crc_first_reg, gate.crc_lane4_reg,
    gate.crc_last_reg, gate.fcs_carry_reg
  });

  wire [3*TAIL-1:0] gold_lanes = gold.fcs_lane_line_reg;
  wire [3*TAIL-1:0] gate_lanes = gate.fcs_lane_line_reg;
  wire [TAIL-1:0] fix_line = gold.fix_line_reg;
  wire crc_tail = gold.crc_valid_reg && gold.crc_last_reg;
  logic [TAIL-1:0] lane_differs;

  always_comb begin
    for (int k = 0; k < TAIL; k++) lane_differs[k] = gold_lanes[3*k+:3] != gate_lanes[3*k+:3];
  end

  // Power up both copies in the same state
  always_comb begin
    if (first) begin
      assume (gold_orig == gate_orig && gold_new == gate_new);
      assume (gold_front == gate_front && gold_job == gate_job && gold_edit == gate_edit);
      assume (gold.head_reg == gate.head_reg && gold.tail_reg == gate.tail_reg);
      assume (gold.out_reg == gate.out_reg && gold.edit_open_reg == gate.edit_open_reg);
      assume (gold_lanes == gate_lanes);
    end
  end

  always_comb begin
    // Compare the outputs
    a_data : assert (gold_data == gate_data);
    a_ctrl : assert (gold_ctrl == gate_ctrl);
    a_commit : assert (gold_commit == gate_commit);

    // Keep every other register equal
    a_head : assert (gold.head_reg == gate.head_reg);
    a_tail : assert (gold.tail_reg == gate.tail_reg);
    a_out : assert (gold.out_reg == gate.out_reg);
    a_front : assert (gold_front == gate_front);
    a_job : assert (gold_job == gate_job);
    a_edit : assert (gold_edit == gate_edit);
    a_crc_orig : assert (gold_orig == gate_orig);
    a_crc_new : assert (gold_new == gate_new);

    // The open flag differs only in the cycle after a reset
    if (!first && !after_rst) a_open : assert (gold.edit_open_reg == gate.edit_open_reg);

    // The FCS lane line may differ in an entry that no fix and no CRC tail
    // will read
    a_fcs_lane : assert ((lane_differs & fix_line) == '0);
    if (crc_tail) a_crc_lane : assert (!lane_differs[0]);
  end

  // Reach the cycle that tells the copies apart, then an edited frame
  always_ff @(posedge clk) begin
    if (!first) begin
      c_open_differs : cover (gold.edit_open_reg != gate.edit_open_reg);
      c_fix : cover (gold.fix_line_reg[TAIL-1] && !rst);
      c_commit : cover (gold_commit && !rst && !after_rst);
    end
  end

endmodule
