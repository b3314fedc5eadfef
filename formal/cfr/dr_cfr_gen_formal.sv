// Reduced dr_cfr_gen with peaks constrained as the detector makes them
module dr_cfr_gen_formal
  import dr_pkg::*;
  import dr_cfr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input dr_pair_t          main_pair,
    input logic              main_enable,
    input logic              peak_valid,
    input dr_cfr_peak_t      assign_peak,
    input dr_cfr_table_rsp_t table_rsp
);

  localparam dr_cfg_t CFG = '{
      paths: 1,
      carriers: 1,
      generators: 3,
      pulse_taps: 255,
      branches: 1,
      lut_bins: 128,
      coeffs: 1,
      capture_depth: 1024,
      memory_depth: 1,
      rx_chains: 0
  };
  localparam int unsigned SPACING_W = 8;

  logic              [CFG.generators-1:0] generator_free;
  logic              [CFG.generators-1:0] assign_onehot;
  logic              [CFG.generators-1:0] lowest_free;
  dr_pair_t                               out;
  dr_cfr_table_req_t                      table_req;

  always_comb begin
    lowest_free = '0;
    for (int g = CFG.generators - 1; g >= 0; g--) begin
      if (generator_free[g]) lowest_free = CFG.generators'(1) << g;
    end
  end

  assign assign_onehot = peak_valid ? lowest_free : '0;

  dr_cfr_gen #(
      .CFG    (CFG),
      .LATENCY(119)
  ) u_gen (
      .clk           (clk),
      .rst_n         (rst_n),
      .main_pair     (main_pair),
      .main_enable   (main_enable),
      .assign_onehot (assign_onehot),
      .assign_peak   (assign_peak),
      .generator_free(generator_free),
      .table_req     (table_req),
      .table_rsp     (table_rsp),
      .out           (out)
  );

  // Peaks come at a fixed delay after their pair, so two peaks more than 16
  // samples apart reach the generators at least 17 samples apart too
  logic [SPACING_W-1:0] since_q;
  logic                 last_lane_q;
  logic                 seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q     <= '0;
      last_lane_q <= 1'b0;
      seen_q      <= 1'b0;
    end else if (peak_valid) begin
      since_q     <= SPACING_W'(1);
      last_lane_q <= assign_peak.lane;
      seen_q      <= 1'b1;
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  // The run starts in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) assume (!rst_n);
    if (rst_n && peak_valid && seen_q) begin
      assume (2 * int'(since_q) + int'(assign_peak.lane) - int'(last_lane_q) >= 17);
    end
  end

endmodule
