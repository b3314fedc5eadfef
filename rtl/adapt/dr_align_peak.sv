// Peak search over the integer-lag correlations. The sums of each pass are
// taken one lag at a time, in lag order, and |R|^2 is compared exactly in a
// floating form (a square of 15-bit parts and an even shift). The 13 sums
// around the best lag are kept for the fractional search.
module dr_align_peak
  import dr_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned ACC_W = 45,
    parameter int unsigned PASSES = 18,
    parameter int signed LAG_FIRST = -70,
    parameter int signed LAG_MIN = -64,
    parameter int signed LAG_MAX = 64,
    parameter int unsigned WINDOW = 13
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  start,
    input  logic                                  dump_valid,
    input  logic        [   LANES-1:0][ACC_W-1:0] dump_re,
    input  logic        [   LANES-1:0][ACC_W-1:0] dump_im,
    output logic                                  done,
    output logic signed [DR_LAG_W-1:0]            best_lag,
    output logic        [  WINDOW-1:0][ACC_W-1:0] window_re,
    output logic        [  WINDOW-1:0][ACC_W-1:0] window_im
);

  localparam int unsigned MAG_W = ACC_W - 1;
  localparam int unsigned PART_W = 15;
  localparam int unsigned SQUARE_W = 2 * PART_W;
  localparam int unsigned POWER_W = SQUARE_W + 1;
  localparam int unsigned SHIFT_W = $clog2(MAG_W);
  localparam int unsigned LENGTH_W = $clog2(POWER_W + 1);
  localparam int unsigned EXP_W = SHIFT_W + 2;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned PASS_W = $clog2(PASSES);
  localparam int unsigned SIDE = WINDOW / 2;
  localparam int unsigned COUNT_W = $clog2(SIDE + 1);

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [DR_LAG_W-1:0] lag_t;

  typedef struct packed {
    logic              last;
    logic              in_range;
    logic [LANE_W-1:0] lane;
    lag_t              lag;
  } element_t;

  function automatic logic [MAG_W-1:0] magnitude(acc_t value);
    magnitude = value[ACC_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  function automatic logic [SHIFT_W-1:0] top_bit(logic [MAG_W-1:0] value);
    top_bit = '0;
    for (int i = 0; i < MAG_W; i++) begin
      if (value[i]) top_bit = SHIFT_W'(i);
    end
  endfunction

  function automatic logic [LENGTH_W-1:0] bit_length(logic [POWER_W-1:0] value);
    bit_length = '0;
    for (int i = 0; i < POWER_W; i++) begin
      if (value[i]) bit_length = LENGTH_W'(i + 1);
    end
  endfunction

  // Hold one pass of sums
  acc_t held_re[LANES];
  acc_t held_im[LANES];
  logic [PASS_W-1:0] pass_count;
  logic [LANE_W-1:0] lane;
  logic walking;
  lag_t pass_lag;

  always_ff @(posedge clk) begin
    if (dump_valid) begin
      for (int i = 0; i < LANES; i++) begin
        held_re[i] <= acc_t'(dump_re[i]);
        held_im[i] <= acc_t'(dump_im[i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_count <= '0;
      lane       <= '0;
      walking    <= 1'b0;
      pass_lag   <= '0;
    end else if (start) begin
      pass_count <= '0;
      lane       <= '0;
      walking    <= 1'b0;
      pass_lag   <= lag_t'(LAG_FIRST);
    end else if (dump_valid) begin
      walking <= 1'b1;
      lane    <= '0;
    end else if (walking) begin
      lane <= lane + 1'b1;
      if (lane == LANE_W'(LANES - 1)) begin
        walking    <= 1'b0;
        pass_count <= pass_count + 1'b1;
        pass_lag   <= pass_lag + lag_t'(LANES);
      end
    end
  end

  // Element pipeline: magnitudes, shift, parts, squares, power
  logic e1_valid;
  logic e2_valid;
  logic e3_valid;
  logic e4_valid;
  logic e5_valid;
  element_t e1;
  element_t e2;
  element_t e3;
  element_t e4;
  element_t e5;
  lag_t current_lag;

  assign current_lag = pass_lag + lag_t'(lane);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
      e2_valid <= 1'b0;
      e3_valid <= 1'b0;
      e4_valid <= 1'b0;
      e5_valid <= 1'b0;
    end else begin
      e1_valid <= walking && !start;
      e2_valid <= e1_valid;
      e3_valid <= e2_valid;
      e4_valid <= e3_valid;
      e5_valid <= e4_valid;
    end
  end

  logic [MAG_W-1:0] mag_re_e1;
  logic [MAG_W-1:0] mag_im_e1;
  logic [MAG_W-1:0] mag_re_e2;
  logic [MAG_W-1:0] mag_im_e2;
  logic [SHIFT_W-1:0] shift_e2;
  logic [SHIFT_W-1:0] shift_e3;
  logic [PART_W-1:0] part_re_e3;
  logic [PART_W-1:0] part_im_e3;
  logic [SHIFT_W-1:0] shift_e4;
  logic [SQUARE_W-1:0] square_re_e4;
  logic [SQUARE_W-1:0] square_im_e4;
  logic [SHIFT_W-1:0] shift_e5;
  logic [POWER_W-1:0] power_e5;
  logic [SHIFT_W-1:0] top_e1;

  assign top_e1 = top_bit(mag_re_e1 | mag_im_e1);

  always_ff @(posedge clk) begin
    e1 <= '{
        last: (pass_count == PASS_W'(PASSES - 1)) && (lane == LANE_W'(LANES - 1)),
        in_range: current_lag >= lag_t'(LAG_MIN) && current_lag <= lag_t'(LAG_MAX),
        lane: lane,
        lag: current_lag
    };
    mag_re_e1 <= magnitude(held_re[lane]);
    mag_im_e1 <= magnitude(held_im[lane]);

    e2 <= e1;
    mag_re_e2 <= mag_re_e1;
    mag_im_e2 <= mag_im_e1;
    shift_e2 <= (top_e1 > SHIFT_W'(PART_W - 1)) ? top_e1 - SHIFT_W'(PART_W - 1) : '0;

    e3 <= e2;
    shift_e3 <= shift_e2;
    part_re_e3 <= PART_W'(mag_re_e2 >> shift_e2);
    part_im_e3 <= PART_W'(mag_im_e2 >> shift_e2);

    e4 <= e3;
    shift_e4 <= shift_e3;
    square_re_e4 <= part_re_e3 * part_re_e3;
    square_im_e4 <= part_im_e3 * part_im_e3;

    e5 <= e4;
    shift_e5 <= shift_e4;
    power_e5 <= POWER_W'(square_re_e4) + POWER_W'(square_im_e4);
  end

  // |R|^2 = power * 4^shift, written as a bit length and a left-aligned power
  logic [LENGTH_W-1:0] length_e5;
  logic e6_valid;
  element_t e6;
  logic [EXP_W-1:0] exponent_e6;
  logic [POWER_W-1:0] aligned_e6;

  assign length_e5 = bit_length(power_e5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e6_valid <= 1'b0;
    end else begin
      e6_valid <= e5_valid;
    end
  end

  always_ff @(posedge clk) begin
    e6 <= e5;
    exponent_e6 <= EXP_W'({shift_e5, 1'b0}) + EXP_W'(length_e5);
    aligned_e6 <= power_e5 << (LENGTH_W'(POWER_W) - length_e5);
  end

  // Best lag, history and window
  logic have_best;
  logic [EXP_W-1:0] best_exponent;
  logic [POWER_W-1:0] best_aligned;
  logic better;
  logic [COUNT_W-1:0] pending;
  acc_t history_re[WINDOW];
  acc_t history_im[WINDOW];
  acc_t next_re[WINDOW];
  acc_t next_im[WINDOW];
  assign better = e6.in_range && (!have_best
      || {exponent_e6, aligned_e6} > {best_exponent, best_aligned});

  always_comb begin
    for (int i = 0; i < WINDOW - 1; i++) begin
      next_re[i] = history_re[i+1];
      next_im[i] = history_im[i+1];
    end
    next_re[WINDOW-1] = held_re[e6.lane];
    next_im[WINDOW-1] = held_im[e6.lane];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_best <= 1'b0;
      pending   <= '0;
      done      <= 1'b0;
    end else if (start) begin
      have_best <= 1'b0;
      pending   <= '0;
      done      <= 1'b0;
    end else begin
      done <= e6_valid && e6.last;
      if (e6_valid) begin
        if (better) begin
          have_best <= 1'b1;
          pending   <= COUNT_W'(SIDE);
        end else if (pending != '0) begin
          pending <= pending - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int i = 0; i < WINDOW; i++) begin
        history_re[i] <= '0;
        history_im[i] <= '0;
      end
    end else if (e6_valid) begin
      for (int i = 0; i < WINDOW; i++) begin
        history_re[i] <= next_re[i];
        history_im[i] <= next_im[i];
      end
      if (better) begin
        best_exponent <= exponent_e6;
        best_aligned  <= aligned_e6;
        best_lag      <= e6.lag;
      end
      if (!better && pending == COUNT_W'(1)) begin
        for (int i = 0; i < WINDOW; i++) begin
          window_re[i] <= next_re[i];
          window_im[i] <= next_im[i];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // The last pass reaches far enough past LAG_MAX to close any window
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pending == '0);
  // Sums of a pass are walked before the next pass arrives
  assert property (@(posedge clk) disable iff (!rst_n) dump_valid |-> !walking && !e6_valid);
`endif

endmodule
