// Block floating point entries to solver floats, three stages
module dr_solve_intake
  import dr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  dr_solve_op_e                  in_op,
    input  logic         [DR_COEFF_W-1:0] in_row,
    input  logic         [DR_COEFF_W-1:0] in_col,
    input  dr_bfp_t                       in_value,
    output logic                          out_valid,
    output logic                          out_vector,
    output logic         [DR_COEFF_W-1:0] out_row,
    output logic         [DR_COEFF_W-1:0] out_col,
    output dr_cfloat_t                    out_value,
    output logic                          busy
);

  typedef struct packed {
    logic                  vector;
    logic [DR_COEFF_W-1:0] row;
    logic [DR_COEFF_W-1:0] col;
  } where_t;

  // The imaginary part of a diagonal entry is dropped
  logic diagonal;
  logic [1:0][DR_BFP_W-1:0] parts;
  dr_float_t [1:0] floats;

  assign diagonal = (in_op == DR_SOLVE_MATRIX) && (in_row == in_col);
  assign parts = {diagonal ? DR_BFP_W'(0) : in_value.im, in_value.re};

  dr_fp_from_int #(
      .IN_W (DR_BFP_W),
      .LANES(2)
  ) u_convert (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_value (parts),
      .out_valid(out_valid),
      .out_value(floats),
      .busy     (busy)
  );

  assign out_value = '{im: floats[1], re: floats[0]};

  // Entry position beside the conversion
  where_t where_in;
  where_t where_out;

  assign where_in = '{vector: in_op == DR_SOLVE_VECTOR, row: in_row, col: in_col};

  dr_delay #(
      .T    (where_t),
      .DEPTH(3)
  ) u_where (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (where_in),
      .out_data(where_out)
  );

  assign out_vector = where_out.vector;
  assign out_row = where_out.row;
  assign out_col = where_out.col;

`ifndef SYNTHESIS
  // Every entry comes out after exactly three cycles
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##3 out_valid);
`endif

endmodule
