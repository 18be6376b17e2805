// Exchange functional coverage

module mto_exch_dreq_cov (
    input logic       clk,
    input logic       rst,
    input logic       clear,
    input logic [3:0] valid,
    input logic [3:0] write,
    input logic [3:0] req_hit,
    input logic [3:0] resp_hit,
    input logic       evict_inc,
    input logic       expire_inc
);

  covergroup cg_exch_dreq with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins answered_alone = {0};
      bins answered_in_order = {1};
      bins answered_out_of_order = {2};
      bins overwritten = {3};
      bins evicted = {4};
      bins expired = {5};
    }
  endgroup

  cg_exch_dreq cov_dreq = new();

  // Keep the write order of the entries
  int unsigned stamp[4];
  int unsigned writes;

  function automatic int answer_kind(int hit);
    int kind = 0;
    for (int j = 0; j < 4; j++) begin
      if (j != hit && valid[j]) begin
        if (stamp[j] < stamp[hit]) return 2;
        kind = 1;
      end
    end
    return kind;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst && !clear) begin
      for (int i = 0; i < 4; i++) if (resp_hit[i]) cov_dreq.sample(answer_kind(i));
      if (|req_hit) cov_dreq.sample(3);
      if (evict_inc) cov_dreq.sample(4);
      if (expire_inc) cov_dreq.sample(5);
    end
    for (int i = 0; i < 4; i++) begin
      if (write[i]) stamp[i] <= writes + 1;
    end
    if (|write) writes <= writes + 1;
  end

endmodule

bind mto_exch_dreq mto_exch_dreq_cov u_dreq_cov (
    .clk       (clk),
    .rst       (rst),
    .clear     (clear),
    .valid     (valid_reg),
    .write     (write),
    .req_hit   (req_hit),
    .resp_hit  (resp_hit),
    .evict_inc (evict_inc),
    .expire_inc(expire_inc)
);
