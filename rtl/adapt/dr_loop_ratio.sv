// Float ratio x = numerator / denominator of two integers for dr_loop, as
// numerator * (1 / sqrt(denominator))^2, followed by one more product: the
// NMSE limit (scale * factor) or the rescaled reference gain (x * scale).
// The products run on the MAC of dr_loop_regen through its scalar port, and
// the root is the one of dr_solve, which is idle whenever a ratio is needed.
module dr_loop_ratio
  import dr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                        start,
    input  logic                        scale_ratio,
    input  logic      [DR_ENERGY_W-1:0] numerator,
    input  logic      [DR_ENERGY_W-1:0] denominator,
    input  dr_float_t                   scale,
    input  dr_float_t                   factor,
    output logic                        busy,
    output logic                        done,
    output dr_float_t                   ratio,
    output dr_float_t                   product,

    output logic       scalar_valid,
    output dr_cfloat_t scalar_a,
    output dr_cfloat_t scalar_b,
    input  logic       scalar_done,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dr_cfloat_t scalar_result,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      root_start,
    output dr_float_t root_in,
    input  logic      root_done,
    input  dr_float_t root_out
);

  localparam int unsigned WIDE_W = DR_ENERGY_W;

  typedef enum logic [2:0] {
    R_IDLE,
    R_DENOMINATOR,
    R_NUMERATOR,
    R_ROOT,
    R_SQUARE,
    R_RATIO,
    R_PRODUCT
  } ratio_e;

  ratio_e state;
  logic waiting;
  logic mode_scale;
  logic [WIDE_W-1:0] numerator_q;
  dr_float_t scale_q;
  dr_float_t factor_q;
  dr_float_t numerator_float;

  assign busy = (state != R_IDLE);

  // Integer to float, with a zero on top because the energies are unsigned
  logic convert_start;
  logic [WIDE_W-1:0] convert_in;
  logic convert_done;
  dr_float_t convert_out;
  logic convert_busy;

  dr_fp_from_int #(
      .IN_W (WIDE_W + 1),
      .LANES(1)
  ) u_convert (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (convert_start),
      .in_value ({1'b0, convert_in}),
      .out_valid(convert_done),
      .out_value(convert_out),
      .busy     (convert_busy)
  );

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= R_IDLE;
      waiting <= 1'b0;
      mode_scale <= 1'b0;
      numerator_q <= '0;
      scale_q <= '0;
      factor_q <= '0;
      numerator_float <= '0;
      ratio <= '0;
      product <= '0;
      done <= 1'b0;
      convert_start <= 1'b0;
      convert_in <= '0;
      root_start <= 1'b0;
      root_in <= '0;
      scalar_valid <= 1'b0;
      scalar_a <= '0;
      scalar_b <= '0;
    end else begin
      done <= 1'b0;
      convert_start <= 1'b0;
      root_start <= 1'b0;
      scalar_valid <= 1'b0;

      unique case (state)
        // The operands follow the inputs for as long as we are idle, so their
        // enables do not wait for start, which reaches over 200 flops.
        R_IDLE: begin
          mode_scale <= scale_ratio;
          numerator_q <= numerator;
          scale_q <= scale;
          factor_q <= factor;
          convert_in <= (denominator == '0) ? WIDE_W'(1) : denominator;
          if (start) begin
            convert_start <= 1'b1;
            state <= R_DENOMINATOR;
          end
        end

        R_DENOMINATOR: begin
          if (convert_done) begin
            root_in <= convert_out;
            convert_start <= 1'b1;
            convert_in <= numerator_q;
            state <= R_NUMERATOR;
          end
        end

        R_NUMERATOR: begin
          if (convert_done) begin
            numerator_float <= convert_out;
            root_start <= 1'b1;
            state <= R_ROOT;
          end
        end

        R_ROOT: begin
          if (root_done) begin
            scalar_valid <= 1'b1;
            scalar_a <= '0;
            scalar_b <= '0;
            scalar_a.re <= root_out;
            scalar_b.re <= root_out;
            state <= R_SQUARE;
          end
        end

        R_SQUARE, R_RATIO, R_PRODUCT: begin
          if (!waiting) begin
            waiting <= 1'b1;
          end else if (scalar_done) begin
            waiting <= 1'b0;
            unique case (state)
              R_SQUARE: begin
                scalar_valid <= 1'b1;
                scalar_a.re <= scalar_result.re;
                scalar_b.re <= numerator_float;
                state <= R_RATIO;
              end
              R_RATIO: begin
                ratio <= scalar_result.re;
                scalar_valid <= 1'b1;
                scalar_a.re <= mode_scale ? scalar_result.re : scale_q;
                scalar_b.re <= mode_scale ? scale_q : factor_q;
                state <= R_PRODUCT;
              end
              default: begin
                product <= scalar_result.re;
                done <= 1'b1;
                state <= R_IDLE;
              end
            endcase
          end
        end

        default: state <= R_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_convert_idle :
  assert property (@(posedge clk) disable iff (!rst_n) convert_start |-> !convert_busy);

  a_one_scalar :
  assert property (@(posedge clk) disable iff (!rst_n) scalar_valid |=> !scalar_valid);

  a_positive_root :
  assert property (@(posedge clk) disable iff (!rst_n)
      root_start |-> root_in.exponent != '0 && !root_in.sign);
`endif

endmodule
