// Parser functional coverage

`include "mto_defs.vh"

module mto_parser_cov (
    input logic                 clk,
    input logic                 rst,
    input logic                 m_sof,
    input logic [          2:0] m_sof_lane,
    input logic                 m_eof,
    input logic [          2:0] m_status,
    input logic [`MTO_PR_W-1:0] m_msg,
    input logic [         11:0] h_eth
);

  localparam int BARE = 0;
  localparam int RX = 1;
  localparam int TX = 2;

  // Every sample takes its values as arguments, because a covergroup that
  // reads module variables sees those of one instance only in Verilator
  covergroup cg_parser_status with function sample (int dir, logic [2:0] status);
    cp_dir: coverpoint dir {bins rx = {RX}; bins tx = {TX};}
    cp_status: coverpoint status {
      bins ok = {`MTO_PST_OK};
      bins not_ptp = {`MTO_PST_NOT_PTP};
      bins bad_fcs = {`MTO_PST_BAD_FCS};
      bins abort = {`MTO_PST_ABORT};
      bins runt = {`MTO_PST_RUNT};
      bins malformed = {`MTO_PST_MALFORMED};
    }
    x_status_dir: cross cp_status, cp_dir;
  endgroup

  covergroup cg_parser_msg with function sample (
      int dir, logic [3:0] msg_type, logic [1:0] encap, int vlan
  );
    cp_dir: coverpoint dir {bins rx = {RX}; bins tx = {TX};}
    cp_type: coverpoint msg_type {
      bins sync = {4'h0};
      bins delay_req = {4'h1};
      bins follow_up = {4'h8};
      bins delay_resp = {4'h9};
      bins other = {[4'h2 : 4'h7], [4'hA : 4'hF]};
    }
    cp_encap: coverpoint encap {
      bins eth = {`MTO_ENC_ETH};
      bins ipv4 = {`MTO_ENC_IPV4};
      bins ipv6 = {`MTO_ENC_IPV6};
    }
    cp_vlan: coverpoint vlan {bins none = {0}; bins one = {1}; bins two = {2};}
    x_type_encap: cross cp_type, cp_encap;
    x_vlan_encap: cross cp_vlan, cp_encap;
    x_encap_dir: cross cp_encap, cp_dir;
  endgroup

  covergroup cg_parser_sync with function sample (int dir, bit two_step);
    cp_dir: coverpoint dir {bins rx = {RX}; bins tx = {TX};}
    cp_step: coverpoint two_step {bins one_step = {1'b0}; bins two_step = {1'b1};}
    x_step_dir: cross cp_step, cp_dir;
  endgroup

  covergroup cg_parser_lane with function sample (int dir, logic [2:0] lane);
    cp_dir: coverpoint dir {bins rx = {RX}; bins tx = {TX};}
    cp_lane: coverpoint lane {bins lane0 = {3'd0}; bins lane4 = {3'd4};}
    x_lane_dir: cross cp_lane, cp_dir;
  endgroup

  cg_parser_status cov_status = new();
  cg_parser_msg    cov_msg = new();
  cg_parser_sync   cov_sync = new();
  cg_parser_lane   cov_lane = new();

  // Find the direction from the instance path
  function automatic int path_dir();
    string path = $sformatf("%m");
    for (int i = 0; i + 4 <= path.len(); i++) begin
      if (path.substr(i, i + 3) == "rxts") return RX;
      if (path.substr(i, i + 3) == "txts") return TX;
    end
    return BARE;
  endfunction

  int dir;
  initial dir = path_dir();

  // Carry the Ethernet header length from the frame end to m_eof, three
  // cycles later
  logic [11:0] h_eth_pipe[3];
  always_ff @(posedge clk) begin
    h_eth_pipe[0] <= h_eth;
    h_eth_pipe[1] <= h_eth_pipe[0];
    h_eth_pipe[2] <= h_eth_pipe[1];
  end

  int vlan;
  assign vlan = (int'(h_eth_pipe[2]) - 14) / 4;

  // Sample each frame end and start
  always_ff @(posedge clk) begin
    if (!rst && m_eof) begin
      cov_status.sample(dir, m_status);
      if (m_status == `MTO_PST_OK) begin
        cov_msg.sample(dir, m_msg[`MTO_PR_MSG_TYPE], m_msg[`MTO_PR_ENCAP], vlan);
        if (m_msg[`MTO_PR_MSG_TYPE] == 4'h0) begin
          cov_sync.sample(dir, m_msg[12+`MTO_FLAG_TWO_STEP]);
        end
      end
    end
    if (!rst && m_sof) cov_lane.sample(dir, m_sof_lane);
  end

endmodule

bind mto_ptp_parser mto_parser_cov u_parser_cov (
    .clk       (clk),
    .rst       (rst),
    .m_sof     (m_sof),
    .m_sof_lane(m_sof_lane),
    .m_eof     (m_eof),
    .m_status  (m_status),
    .m_msg     (m_msg),
    .h_eth     (h_eth_reg)
);
