// One-step editor proof harness

`include "mto_defs.vh"

module fv_txts_edit (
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

  localparam int LAT = `MTO_TX_LAT;
  localparam int EDIT_TO_OUT = 4;
  localparam logic [7:0] TERM = `MTO_XGMII_TERM;

  logic [63:0] m_data;
  logic [ 7:0] m_ctrl;

  mto_txts_edit dut (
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
      .m_data         (m_data),
      .m_ctrl         (m_ctrl),
      .m_commit       ()
  );

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb if (first) assume (rst);

  // Keep the input words and the edited lanes
  logic [71:0] in_line[1:LAT];
  logic [ 7:0] edit_line[1:EDIT_TO_OUT];

  always_ff @(posedge clk) begin
    in_line[1] <= {s_ctrl, s_data};
    for (int k = 2; k <= LAT; k++) in_line[k] <= in_line[k-1];
    edit_line[1] <= dut.edit_lanes;
    for (int k = 2; k <= EDIT_TO_OUT; k++) edit_line[k] <= edit_line[k-1];
  end

  // Find the four octets in front of a terminate character
  wire [71:0] word = in_line[LAT];
  wire [71:0] word_after = in_line[LAT-1];
  wire [15:0] window_ctrl = {word_after[71:64], word[71:64]};
  wire [127:0] window_data = {word_after[63:0], word[63:0]};
  logic [7:0] fcs_lanes;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      fcs_lanes[k] = 1'b0;
      for (int j = 1; j <= 4; j++) begin
        if (window_ctrl[k+j] && window_data[8*(k+j)+:8] == TERM &&
            (window_ctrl[k+:1] == 1'b0) && ((window_ctrl >> (k + 1)) & ((16'd1 << (j - 1)) - 16'd1)) == 16'd0)
          fcs_lanes[k] = 1'b1;
      end
    end
  end

  logic [7:0] changed;
  always_comb begin
    for (int k = 0; k < 8; k++) changed[k] = (m_data[8*k+:8] != word[8*k+:8]);
  end

  // Count cycles out of reset, up to the latency
  logic [4:0] run;
  always_ff @(posedge clk) begin
    if (rst) run <= '0;
    else if (run != 5'd31) run <= run + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst && run >= LAT) begin
      // Control lanes pass unchanged after exactly LAT cycles
      a_ctrl : assert (m_ctrl == word[71:64]);

      // Data octets pass unchanged unless edited or in the FCS
      a_octet : assert ((changed & ~edit_line[EDIT_TO_OUT] & ~fcs_lanes) == 8'd0);
    end
  end

  // Reach an edited frame leaving with a changed FCS
  always_ff @(posedge clk) begin
    if (!rst && run >= LAT) begin
      c_edit : cover (edit_line[EDIT_TO_OUT] != 8'd0 && m_data != word[63:0]);
      c_fcs : cover (fcs_lanes != 8'd0 && m_data != word[63:0] && edit_line[EDIT_TO_OUT] == 8'd0);
    end
  end

endmodule
