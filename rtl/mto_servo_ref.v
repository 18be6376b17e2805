// Servo reference port sampling and judgement

`include "mto_defs.vh"

module mto_servo_ref #(
    parameter NUM_PORTS = 4
) (
    input wire clk,
    input wire rst,

    input wire        epoch,
    input wire        commit,
    input wire        pll_mode,
    input wire        cfg_servo_en,
    input wire [ 2:0] cfg_ref_port,
    input wire        cfg_time_en,
    input wire [15:0] cfg_exch_timeout,
    input wire        commit_handover,

    input wire [  `MTO_PH_W*NUM_PORTS-1:0] ph,
    input wire [            NUM_PORTS-1:0] ph_ok,
    input wire [            NUM_PORTS-1:0] ph_sample,
    input wire [`MTO_FDET_W*NUM_PORTS-1:0] s_fdet,
    input wire [            NUM_PORTS-1:0] s_fdet_valid,
    input wire [            NUM_PORTS-1:0] in_range,
    input wire [            NUM_PORTS-1:0] stopped,
    input wire [            NUM_PORTS-1:0] link,
    input wire [                     31:0] tod_res,
    input wire                             s_ofs_valid,
    input wire [           `MTO_OFS_W-1:0] s_ofs,

    output wire [  `MTO_PH_W-1:0] smp_ph,
    output wire [  `MTO_PH_W-1:0] smp_ph_new,
    output wire                   smp_ph_ok_old,
    output wire                   smp_ph_ok,
    output wire                   smp_ref_ok,
    output wire                   smp_link_ok,
    output wire [           31:0] smp_res,
    output wire [`MTO_FDET_W-1:0] smp_fdet,
    output wire                   smp_fdet_new,
    output wire [ `MTO_OFS_W-1:0] smp_ofs,
    output wire                   smp_ofs_new,
    output wire                   ref_lost,
    output wire                   ref_change,
    output wire                   switchover
);

  localparam P = NUM_PORTS;
  localparam PH_W = `MTO_PH_W;
  localparam FDET_W = `MTO_FDET_W;
  localparam OFS_W = `MTO_OFS_W;
  localparam PORT_W = (P > 1) ? $clog2(P) : 1;
  localparam [3:0] PORTS = P[3:0];

  // Eight empty epochs span two beat periods anywhere in range
  localparam PH_GAP_W = 4;
  localparam [PH_GAP_W-1:0] PH_GAP_LOST = 4'd8;
  localparam OFS_GAP_W = 16;

  // Read an out-of-range reference port as port 0

  wire [PORT_W-1:0] ref_port = ({1'b0, cfg_ref_port} < PORTS) ? cfg_ref_port[PORT_W-1:0] :
                                                               {PORT_W{1'b0}};

  wire [FDET_W-1:0] ref_fdet = s_fdet[FDET_W*ref_port+:FDET_W];
  wire ref_fdet_valid = s_fdet_valid[ref_port];
  wire [P-1:0] usable = link & ~stopped & in_range;
  wire [P-1:0] linked = link & ~stopped;

  // Hold the newest fdet, offset and phase samples of the epoch

  reg [FDET_W-1:0] fdet_hold_reg;
  reg fdet_new_reg;
  reg [OFS_W-1:0] ofs_hold_reg;
  reg ofs_new_reg;
  reg [P-1:0] ph_seen_reg;
  reg handover_reg;

  always @(posedge clk) begin
    if (rst) begin
      fdet_hold_reg <= {FDET_W{1'b0}};
      fdet_new_reg  <= 1'b0;
      ofs_hold_reg  <= {OFS_W{1'b0}};
      ofs_new_reg   <= 1'b0;
      ph_seen_reg   <= {P{1'b0}};
      handover_reg  <= 1'b0;
    end else begin
      ph_seen_reg <= (ph_seen_reg | ph_sample) & {P{!epoch}};
      if (ref_fdet_valid) begin
        fdet_hold_reg <= ref_fdet;
      end
      fdet_new_reg <= (fdet_new_reg || ref_fdet_valid) && !epoch;
      if (s_ofs_valid) begin
        ofs_hold_reg <= s_ofs;
      end
      ofs_new_reg  <= (ofs_new_reg || s_ofs_valid) && !epoch;
      handover_reg <= (handover_reg || commit_handover) && !epoch;
    end
  end

  // Sample in the epoch cycle

  reg [       2:0] smp_port_cfg_reg;
  reg [PORT_W-1:0] smp_port_reg;
  reg [P*PH_W-1:0] smp_ph_reg;
  reg [     P-1:0] smp_ph_ok_reg;
  reg [     P-1:0] smp_usable_reg;
  reg [     P-1:0] smp_linked_reg;
  reg [     P-1:0] smp_ph_seen_reg;
  reg [      31:0] smp_res_reg;
  reg [FDET_W-1:0] smp_fdet_reg;
  reg              smp_fdet_new_reg;
  reg [ OFS_W-1:0] smp_ofs_reg;
  reg              smp_ofs_new_reg;

  always @(posedge clk) begin
    if (rst) begin
      smp_port_cfg_reg <= 3'd0;
      smp_port_reg     <= {PORT_W{1'b0}};
      smp_ph_reg       <= {(P * PH_W) {1'b0}};
      smp_ph_ok_reg    <= {P{1'b0}};
      smp_usable_reg   <= {P{1'b0}};
      smp_linked_reg   <= {P{1'b0}};
      smp_ph_seen_reg  <= {P{1'b0}};
      smp_res_reg      <= 32'd0;
      smp_fdet_reg     <= {FDET_W{1'b0}};
      smp_fdet_new_reg <= 1'b0;
      smp_ofs_reg      <= {OFS_W{1'b0}};
      smp_ofs_new_reg  <= 1'b0;
    end else if (epoch) begin
      smp_port_cfg_reg <= cfg_ref_port;
      smp_port_reg     <= ref_port;
      smp_ph_reg       <= ph;
      smp_ph_ok_reg    <= ph_ok;
      smp_usable_reg   <= usable;
      smp_linked_reg   <= linked;
      smp_ph_seen_reg  <= ph_seen_reg | ph_sample;
      smp_res_reg      <= tod_res;
      smp_fdet_reg     <= ref_fdet_valid ? ref_fdet : fdet_hold_reg;
      smp_fdet_new_reg <= fdet_new_reg || ref_fdet_valid;
      smp_ofs_reg      <= s_ofs_valid ? s_ofs : ofs_hold_reg;
      smp_ofs_new_reg  <= ofs_new_reg || s_ofs_valid;
    end
  end

  // Judge the new port from cycle E + 2 on a switchover, from the registered
  // commit_handover. A commit that clears servo_en is no switchover and keeps
  // the old port for its update.

  wire switch_now = cfg_servo_en && pll_mode && handover_reg;
  wire [PORT_W-1:0] judge_port = switch_now ? ref_port : smp_port_reg;

  assign smp_ph        = smp_ph_reg[PH_W*smp_port_reg+:PH_W];
  assign smp_ph_new    = smp_ph_reg[PH_W*ref_port+:PH_W];
  assign smp_ph_ok     = smp_ph_ok_reg[judge_port];
  assign smp_ph_ok_old = smp_ph_ok_reg[smp_port_reg];
  assign smp_ref_ok    = smp_usable_reg[judge_port];
  assign smp_link_ok   = smp_linked_reg[judge_port];
  assign smp_res       = smp_res_reg;
  assign smp_fdet      = smp_fdet_reg;
  assign smp_fdet_new  = smp_fdet_new_reg;
  assign smp_ofs       = smp_ofs_reg;
  assign smp_ofs_new   = smp_ofs_new_reg;
  assign ref_change    = cfg_ref_port != smp_port_cfg_reg;
  assign switchover    = switch_now;

  // Count gaps and judge reference loss

  reg  [ PH_GAP_W-1:0] ph_gap_reg;
  reg  [OFS_GAP_W-1:0] ofs_gap_reg;
  reg  [ PH_GAP_W-1:0] ph_gap_new_reg;
  reg  [OFS_GAP_W-1:0] ofs_gap_new_reg;
  reg                  ph_lost_reg;
  reg                  ofs_lost_reg;

  wire                 ph_seen = smp_ph_seen_reg[judge_port];

  always @(posedge clk) begin
    if (rst) begin
      ph_gap_new_reg  <= {PH_GAP_W{1'b0}};
      ofs_gap_new_reg <= {OFS_GAP_W{1'b0}};
      ph_lost_reg     <= 1'b0;
      ofs_lost_reg    <= 1'b0;
    end else begin
      // Count gaps of this epoch
      if (!pll_mode || ph_seen) begin
        ph_gap_new_reg <= {PH_GAP_W{1'b0}};
      end else if (&ph_gap_reg) begin
        ph_gap_new_reg <= ph_gap_reg;
      end else begin
        ph_gap_new_reg <= ph_gap_reg + 1'b1;
      end
      if (!pll_mode || smp_ofs_new_reg || !cfg_time_en) begin
        ofs_gap_new_reg <= {OFS_GAP_W{1'b0}};
      end else if (&ofs_gap_reg) begin
        ofs_gap_new_reg <= ofs_gap_reg;
      end else begin
        ofs_gap_new_reg <= ofs_gap_reg + 1'b1;
      end

      // Judge loss causes other than ref_ok
      ph_lost_reg <= ph_gap_new_reg >= PH_GAP_LOST;
      ofs_lost_reg <= cfg_time_en && (cfg_exch_timeout != {OFS_GAP_W{1'b0}}) &&
                      (ofs_gap_new_reg >= cfg_exch_timeout);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ph_gap_reg  <= {PH_GAP_W{1'b0}};
      ofs_gap_reg <= {OFS_GAP_W{1'b0}};
    end else if (commit) begin
      ph_gap_reg  <= ph_gap_new_reg;
      ofs_gap_reg <= ofs_gap_new_reg;
    end
  end

  assign ref_lost = !smp_ref_ok || ph_lost_reg || ofs_lost_reg;

endmodule
