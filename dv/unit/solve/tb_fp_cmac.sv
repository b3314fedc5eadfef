// dr_fp_cmac testbench, bit-exact against fp_model.py
module tb_fp_cmac;
  import dr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 500_000;

  `include "case_files.svh"

  typedef logic [31:0] tag_t;

  logic rst_n;
  logic in_valid;
  dr_cfloat_t a;
  dr_cfloat_t b;
  dr_cfloat_t c;
  logic conj_a;
  logic conj_b;
  logic negate;
  tag_t in_tag;
  logic out_valid;
  dr_cfloat_t result;
  logic overflow;
  tag_t out_tag;

  dr_fp_cmac #(
      .tag_t(tag_t)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a),
      .b        (b),
      .c        (c),
      .conj_a   (conj_a),
      .conj_b   (conj_b),
      .negate   (negate),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .result   (result),
      .overflow (overflow),
      .out_tag  (out_tag)
  );

  int result_file;
  int outputs;

  // Results, sampled between edges
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      $fdisplay(result_file, "%0d %08x %08x %0d", out_tag, result.re, result.im, overflow);
      outputs++;
    end
  end

  initial begin
    int vector_file;
    int count;
    int index;
    logic [31:0] operand[6];
    int flag[3];

    outputs = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    {a, b, c, conj_a, conj_b, negate, in_tag} = '0;
    open_case_files(vector_file, result_file);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    index = 0;
    forever begin
      count = $fscanf(
          vector_file,
          "%h %h %h %h %h %h %d %d %d",
          operand[0],
          operand[1],
          operand[2],
          operand[3],
          operand[4],
          operand[5],
          flag[0],
          flag[1],
          flag[2]
      );
      if (count != 9) break;
      @(negedge clk);
      in_valid = 1'b1;
      a = {operand[1], operand[0]};
      b = {operand[3], operand[2]};
      c = {operand[5], operand[4]};
      conj_a = flag[0][0];
      conj_b = flag[1][0];
      negate = flag[2][0];
      in_tag = index;
      index++;
      if ($urandom_range(0, 7) == 0) begin
        @(negedge clk);
        in_valid = 1'b0;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (20) @(negedge clk);
    $fclose(result_file);
    $display("%0d vectors driven, %0d results", index, outputs);
    $finish;
  end

endmodule
