// Servo lock status and holdover averages

`include "mto_defs.vh"

module mto_servo_lock (
    input wire clk,
    input wire rst,

    input wire        cfg_time_en,
    input wire [31:0] cfg_lock_ph_thr,
    input wire [31:0] cfg_unlock_ph_thr,
    input wire [31:0] cfg_lock_ofs_thr,
    input wire [31:0] cfg_unlock_ofs_thr,
    input wire [ 7:0] cfg_lock_cnt,
    input wire [31:0] cfg_align_thr,
    input wire [31:0] cfg_unalign_thr,
    input wire [31:0] cfg_trim_max,

    input wire                   commit,
    input wire                   go_free,
    input wire                   pll_update,
    input wire [  `MTO_PH_W-1:0] err,
    input wire [ `MTO_OFS_W-1:0] ofs_cur,
    input wire [           31:0] res,
    input wire [ `MTO_FFW_W-1:0] ffw_new,
    input wire [`MTO_TRIM_W-1:0] trim_next,

    output wire                   locked,
    output wire                   aligned,
    output wire [ `MTO_FFW_W-1:0] ffw_avg,
    output wire [`MTO_TRIM_W-1:0] trim_hold
);

  localparam PH_W = `MTO_PH_W;
  localparam FFW_W = `MTO_FFW_W;
  localparam TRIM_W = `MTO_TRIM_W;
  localparam OFS_W = `MTO_OFS_W;

  localparam [31:0] CAP_LIMIT = 32'h7FFF_FFFF;

  // Running averages move by 1/16 of the difference per locked epoch
  localparam AVG_LOG2 = 4;
  localparam [63:0] AVG_HALF = 64'd1 << (AVG_LOG2 - 1);

  // Form magnitudes and thresholds, settled long before the commit

  reg [   32:0] err_abs_reg;
  reg [   32:0] res_abs_reg;
  reg [OFS_W:0] ofs_abs_reg;
  reg           lock_in_ph_reg;
  reg           lock_out_ph_reg;
  reg           lock_in_ofs_reg;
  reg           lock_out_ofs_reg;
  reg           align_in_reg;
  reg           align_out_reg;

  always @(posedge clk) begin
    // Take magnitudes
    err_abs_reg <= err[PH_W-1] ? {1'b0, ~err} + 33'd1 : {1'b0, err};
    res_abs_reg <= res[31] ? {1'b0, ~res} + 33'd1 : {1'b0, res};
    ofs_abs_reg <= ofs_cur[OFS_W-1] ? {1'b0, ~ofs_cur} + 1'b1 : {1'b0, ofs_cur};
  end

  // Compare with thresholds
  always @(posedge clk) begin
    if (rst) begin
      lock_in_ph_reg   <= 1'b0;
      lock_out_ph_reg  <= 1'b0;
      lock_in_ofs_reg  <= 1'b0;
      lock_out_ofs_reg <= 1'b0;
      align_in_reg     <= 1'b0;
      align_out_reg    <= 1'b0;
    end else begin
      lock_in_ph_reg <= err_abs_reg < {1'b0, cfg_lock_ph_thr};
      lock_out_ph_reg <= err_abs_reg > {1'b0, cfg_unlock_ph_thr};
      lock_in_ofs_reg <= ofs_abs_reg < {33'd0, cfg_lock_ofs_thr};
      lock_out_ofs_reg <= ofs_abs_reg > {33'd0, cfg_unlock_ofs_thr};
      align_in_reg <= res_abs_reg < {1'b0, cfg_align_thr};
      align_out_reg <= res_abs_reg > {1'b0, cfg_unalign_thr};
    end
  end

  // Count lock and alignment

  reg  [7:0] lock_cnt_reg;
  reg  [7:0] align_cnt_reg;
  reg        locked_reg;
  reg        aligned_reg;

  wire       lock_out = lock_out_ph_reg || (cfg_time_en && lock_out_ofs_reg);
  wire       lock_in = lock_in_ph_reg && (!cfg_time_en || lock_in_ofs_reg);

  wire [7:0] lock_cnt_inc = (lock_cnt_reg == 8'hFF) ? 8'hFF : lock_cnt_reg + 1'b1;
  wire [7:0] align_cnt_inc = (align_cnt_reg == 8'hFF) ? 8'hFF : align_cnt_reg + 1'b1;

  reg  [7:0] lock_cnt_next;
  reg        locked_next;
  reg  [7:0] align_cnt_next;
  reg        aligned_next;

  always @* begin
    lock_cnt_next  = 8'd0;
    locked_next    = 1'b0;
    align_cnt_next = 8'd0;
    aligned_next   = 1'b0;
    if (pll_update) begin
      // Update lock
      if (lock_out) begin
        lock_cnt_next = 8'd0;
        locked_next   = 1'b0;
      end else if (lock_in) begin
        lock_cnt_next = lock_cnt_inc;
        locked_next   = locked_reg || (lock_cnt_inc >= cfg_lock_cnt);
      end else begin
        lock_cnt_next = 8'd0;
        locked_next   = locked_reg;
      end

      // Alignment status follows the new lock
      if (!locked_next || align_out_reg) begin
        align_cnt_next = 8'd0;
        aligned_next   = 1'b0;
      end else if (align_in_reg) begin
        align_cnt_next = align_cnt_inc;
        aligned_next   = aligned_reg || (align_cnt_inc >= cfg_lock_cnt);
      end else begin
        align_cnt_next = 8'd0;
        aligned_next   = aligned_reg;
      end
    end
  end

  // Form holdover values

  wire        [      30:0] trim_cap_mant = cfg_trim_max[31] ? CAP_LIMIT[30:0] : cfg_trim_max[30:0];
  wire signed [  TRIM_W:0] trim_cap = {2'd0, trim_cap_mant, 8'd0};

  reg         [ FFW_W-1:0] ffw_avg_reg;
  reg         [TRIM_W-1:0] trim_avg_reg;
  reg         [TRIM_W-1:0] trim_hold_reg;

  wire signed [  TRIM_W:0] trim_avg_wide = {trim_avg_reg[TRIM_W-1], trim_avg_reg};

  // Clamp trim average to the trim limit
  always @(posedge clk) begin
    if (trim_avg_wide > trim_cap) begin
      trim_hold_reg <= trim_cap[TRIM_W-1:0];
    end else if (trim_avg_wide < -trim_cap) begin
      trim_hold_reg <= -trim_cap[TRIM_W-1:0];
    end else begin
      trim_hold_reg <= trim_avg_reg;
    end
  end

  // Average the values that a phase-locked update commits
  reg  [TRIM_W-1:0] trim_next_reg;
  reg  [   FFW_W:0] ffw_avg_diff_reg;
  reg  [  TRIM_W:0] trim_avg_diff_reg;
  reg  [ FFW_W-1:0] ffw_avg_new_reg;
  reg  [TRIM_W-1:0] trim_avg_new_reg;

  wire [   FFW_W:0] ffw_avg_round = ffw_avg_diff_reg + AVG_HALF[FFW_W:0];
  wire [  TRIM_W:0] trim_avg_round = trim_avg_diff_reg + AVG_HALF[TRIM_W:0];

  always @(posedge clk) begin
    trim_next_reg <= trim_next;
    ffw_avg_diff_reg <= {ffw_new[FFW_W-1], ffw_new} - {ffw_avg_reg[FFW_W-1], ffw_avg_reg};
    trim_avg_diff_reg <= {trim_next_reg[TRIM_W-1], trim_next_reg} -
                         {trim_avg_reg[TRIM_W-1], trim_avg_reg};
    ffw_avg_new_reg <= ffw_avg_reg +
                       {{AVG_LOG2{ffw_avg_round[FFW_W]}}, ffw_avg_round[FFW_W-1:AVG_LOG2]};
    trim_avg_new_reg <= trim_avg_reg +
                        {{AVG_LOG2{trim_avg_round[TRIM_W]}}, trim_avg_round[TRIM_W-1:AVG_LOG2]};
  end

  // Commit lock state and averages

  always @(posedge clk) begin
    if (rst) begin
      lock_cnt_reg  <= 8'd0;
      align_cnt_reg <= 8'd0;
      locked_reg    <= 1'b0;
      aligned_reg   <= 1'b0;
      ffw_avg_reg   <= {FFW_W{1'b0}};
      trim_avg_reg  <= {TRIM_W{1'b0}};
    end else if (commit) begin
      lock_cnt_reg  <= lock_cnt_next;
      locked_reg    <= locked_next;
      align_cnt_reg <= align_cnt_next;
      aligned_reg   <= aligned_next;

      // Averages follow the loop until lock, then run slowly
      if (go_free) begin
        ffw_avg_reg  <= {FFW_W{1'b0}};
        trim_avg_reg <= {TRIM_W{1'b0}};
      end else if (pll_update && locked_next) begin
        ffw_avg_reg  <= ffw_avg_new_reg;
        trim_avg_reg <= trim_avg_new_reg;
      end else if (pll_update) begin
        ffw_avg_reg  <= ffw_new;
        trim_avg_reg <= trim_next_reg;
      end
    end
  end

  assign locked    = locked_reg;
  assign aligned   = aligned_reg;
  assign ffw_avg   = ffw_avg_reg;
  assign trim_hold = trim_hold_reg;

endmodule
