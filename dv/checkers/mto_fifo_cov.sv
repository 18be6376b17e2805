// Record FIFO functional coverage

module mto_rec_fifo_cov #(
    parameter int DEPTH = 16
) (
    input logic       clk,
    input logic       rst,
    input logic       s_valid,
    input logic       pop,
    input logic [6:0] level,
    input logic       drop_inc
);

  covergroup cg_fifo_rec with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins push_empty = {0};
      bins pop_empty = {1};
      bins full = {2};
      bins overflow = {3};
      bins pop_full = {4};
      bins flush = {5};
    }
  endgroup

  cg_fifo_rec cov_rec = new();

  // Sample the edge cases of every cycle
  always_ff @(posedge clk) begin
    if (rst) begin
      if (level != 7'd0) cov_rec.sample(5);
    end else begin
      if (s_valid && level == 7'd0) cov_rec.sample(0);
      if (pop && level == 7'd0) cov_rec.sample(1);
      if (level == 7'(DEPTH)) cov_rec.sample(2);
      if (drop_inc) cov_rec.sample(3);
      if (pop && level == 7'(DEPTH)) cov_rec.sample(4);
    end
  end

endmodule

bind mto_rec_fifo mto_rec_fifo_cov #(
    .DEPTH(DEPTH)
) u_rec_fifo_cov (
    .clk     (clk),
    .rst     (rst),
    .s_valid (s_valid),
    .pop     (pop),
    .level   (level),
    .drop_inc(drop_inc)
);
