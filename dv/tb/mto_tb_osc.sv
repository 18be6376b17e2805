// Steerable board oscillator

`timescale 1fs / 1fs

module mto_tb_osc #(
    parameter int DDMTD_LOG2N = 14
) (
    output logic        clk,
    output logic        hclk,
    input  logic        m_ffw_valid,
    output logic        m_ffw_ready,
    output logic [63:0] clk_rise_time,
    input  logic [39:0] m_ffw_data
);
  import mto_tb_pkg::*;

  localparam longint PLL_DELAY_FS = 64'd150_000_000;
  localparam longint WANDER_STEP_FS = 64'd1_000_000_000;

  tb_config cfg;
  tb_rng rng;

  // Frequency terms, as fractions of nominal
  real offset;
  real wander;
  longint ffw_applied;
  longint ffw_accepted;
  int ffw_transfers;

  // Truth for other plant parts
  longint clk_rise_fs;
  assign clk_rise_time = clk_rise_fs;
  longint clk_rise_count;

  // Frequency error against nominal at the current time
  function automatic real frac_freq();
    return offset + cfg.drift_per_s * real'($time) * 1.0e-15 + wander +
           real'(ffw_applied) * 2.0 ** (-48);
  endfunction

  // Set up the terms
  initial begin
    cfg = get_config();
    rng = new(longint'(cfg.seed) * 64'd7 + 64'd3);
    offset = real'(cfg.offset_ppm) * 1.0e-6;
    wander = 0.0;
    ffw_applied = 0;
    ffw_accepted = 0;
    ffw_transfers = 0;
    clk_rise_fs = 0;
    clk_rise_count = 0;
  end

  // Generate clk and hclk from one phase accumulator
  initial begin
    real ratio;
    real phase;
    real t_exact;
    longint half_clk;
    longint half_hclk;
    real next_clk;
    real next_hclk;
    real target;
    real cycles_per_fs;

    ratio = 1.0 - 2.0 ** (-DDMTD_LOG2N);
    clk = 0;
    hclk = 0;
    phase = 0.0;
    t_exact = 500_000.0;
    half_clk = 0;
    half_hclk = 0;
    #1;
    forever begin
      next_clk = real'(half_clk + 1) * 0.5;
      next_hclk = real'(half_hclk + 1) * 0.5 / ratio;
      target = next_clk < next_hclk ? next_clk : next_hclk;
      cycles_per_fs = F_NOM_HZ * (1.0 + frac_freq()) * 1.0e-15;
      t_exact += (target - phase) / cycles_per_fs;
      phase = target;
      #(longint'(t_exact) - $time);
      if (next_clk <= next_hclk) begin
        half_clk++;
        if (!clk) begin
          clk_rise_fs = $time;
          clk_rise_count++;
        end
        clk = ~clk;
      end
      if (next_hclk <= next_clk) begin
        half_hclk++;
        hclk = ~hclk;
      end
    end
  end

  // Add random-walk wander
  initial begin
    #1;
    forever begin
      #(WANDER_STEP_FS);
      wander += cfg.wander_step * rng.gauss();
    end
  end

  // Accept the FFW after a random ready latency and apply it after the PLL delay
  initial begin
    longint due_fs[$];
    longint value [$];
    m_ffw_ready = 0;
    fork
      forever begin
        @(posedge clk);
        if (m_ffw_ready) begin
          m_ffw_ready <= 0;
          if (m_ffw_valid) begin
            ffw_accepted = longint'(signed'(m_ffw_data));
            ffw_transfers++;
            due_fs.push_back($time + PLL_DELAY_FS);
            value.push_back(ffw_accepted);
          end
        end else if (m_ffw_valid) begin
          repeat (1 + rng.below(6)) @(posedge clk);
          m_ffw_ready <= 1;
        end
      end
      forever begin
        @(negedge clk);
        while (due_fs.size() > 0 && due_fs[0] <= $time) begin
          ffw_applied = value.pop_front();
          void'(due_fs.pop_front());
        end
      end
    join
  end

endmodule
