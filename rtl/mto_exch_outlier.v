// Exchange outlier gate state

module mto_exch_outlier #(
    parameter COUNT_W = 8
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               clear,
    input  wire               reseed,
    input  wire [COUNT_W-1:0] reseed_cnt,
    input  wire               s_sample_valid,
    input  wire               beyond,
    output wire               take_seed,
    output wire               take_inside,
    output wire               reject,
    output wire               restart
);

  localparam [COUNT_W:0] COUNT_ONE = 1;

  reg                seed_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire [  COUNT_W:0] count_inc = {1'b0, count_reg} + COUNT_ONE;

  // Sort the sample
  assign take_seed   = s_sample_valid && seed_reg;
  assign take_inside = s_sample_valid && !seed_reg && !beyond;
  assign reject      = s_sample_valid && !seed_reg && beyond;
  assign restart     = reject && (count_inc >= {1'b0, reseed_cnt});

  // Seed on the next sample after a reseed or a run of rejects
  always @(posedge clk) begin
    if (rst || clear) begin
      seed_reg  <= 1'b1;
      count_reg <= {COUNT_W{1'b0}};
    end else if (reseed || restart) begin
      seed_reg  <= 1'b1;
      count_reg <= {COUNT_W{1'b0}};
    end else if (reject) begin
      count_reg <= count_inc[COUNT_W-1:0];
    end else if (s_sample_valid) begin
      seed_reg  <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end
  end

endmodule
