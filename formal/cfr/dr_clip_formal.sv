// Clipper with samples and thresholds held below 2^SIZE_W in magnitude
module dr_clip_formal
  import dr_pkg::*;
  import dr_cfr_pkg::*;
#(
    parameter int unsigned SIZE_W = 6
) (
    input logic        clk,
    input logic        rst_n,
    input dr_cfr_cfg_t cfg,
    input dr_pair_t    in
);

  localparam int signed LIMIT = 2 ** (SIZE_W - 1);

  /* verilator lint_off PINCONNECTEMPTY */
  dr_clip dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .in   (in),
      .out  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    assume (cfg.clip_threshold < (DR_SAMPLE_W'(1) << SIZE_W));
    for (int l = 0; l < DR_LANES; l++) begin
      assume ($signed(in.lane[l].i) >= -LIMIT && $signed(in.lane[l].i) < LIMIT);
      assume ($signed(in.lane[l].q) >= -LIMIT && $signed(in.lane[l].q) < LIMIT);
    end
  end

endmodule
