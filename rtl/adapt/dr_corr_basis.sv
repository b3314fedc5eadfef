// Basis generator for dr_corr.
// Each pair gives the bin of |u|, the powers of the bin centre by a chain of
// small multiplies, and the error e = u - y. Sample and power histories shift
// once per pair, and every slot t forms u(n - m) * r(n - l)^p from its own taps.
module dr_corr_basis
  import dr_pkg::*;
#(
    parameter int unsigned SLOTS = DR_COEFF_MAX,
    parameter type tag_t = logic
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               in_valid,
    input  dr_iq_t                                             in_reference,
    input  dr_iq_t                                             in_observation,
    input  tag_t                                               in_tag,
    input  logic        [DR_MAX_BRANCHES-1:0][ DR_DELAY_W-1:0] sample_delay,
    input  logic        [DR_MAX_BRANCHES-1:0][ DR_DELAY_W-1:0] bin_delay,
    input  logic        [          SLOTS-1:0][DR_BRANCH_W-1:0] slot_branch,
    input  logic        [          SLOTS-1:0][ DR_ORDER_W-1:0] slot_power,
    output logic                                               out_valid,
    output dr_iq_t      [          SLOTS-1:0]                  out_basis,
    output logic signed [                1:0][  DR_SAMPLE_W:0] out_error,
    output logic        [     DR_POWER_W-1:0]                  out_power,
    output tag_t                                               out_tag
);

  localparam int unsigned POWERS = (1 << DR_ORDER_W) - 1;
  localparam int unsigned HISTORY = 1 << DR_DELAY_W;
  localparam int unsigned BIN_STEPS = DR_BIN_W;
  localparam int unsigned POWER_W = DR_SAMPLE_W;
  localparam int unsigned CENTRE_W = DR_BIN_W + 1;
  localparam logic [POWER_W-1:0] POWER_ONE = POWER_W'(1 << (DR_SAMPLE_W - 1));
  localparam int unsigned BIN_EDGE_SHIFT = 16;

  typedef logic [POWER_W-1:0] power_t;
  typedef power_t [POWERS-1:0] power_vector_t;
  typedef logic signed [DR_SAMPLE_W:0] wide_t;

  typedef struct packed {
    tag_t                  tag;
    wide_t [1:0]           error;
    logic [DR_POWER_W-1:0] power;
  } tail_t;

  typedef struct packed {
    dr_iq_t actuator;
    tail_t  tail;
  } sample_t;

  // Squares
  logic valid_square;
  sample_t sample_square;
  logic [1:0][DR_POWER_W-1:0] square;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_square <= 1'b0;
    else valid_square <= in_valid;
  end

  always_ff @(posedge clk) begin
    square[0] <= DR_POWER_W'(in_reference.i * in_reference.i);
    square[1] <= DR_POWER_W'(in_reference.q * in_reference.q);
    sample_square.actuator <= in_reference;
    sample_square.tail.error[0] <= wide_t'(in_reference.i) - wide_t'(in_observation.i);
    sample_square.tail.error[1] <= wide_t'(in_reference.q) - wide_t'(in_observation.q);
    sample_square.tail.power <= '0;
    sample_square.tail.tag <= in_tag;
  end

  // Power |u|^2
  logic valid_sum;
  sample_t sample_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_sum <= 1'b0;
    else valid_sum <= valid_square;
  end

  always_ff @(posedge clk) begin
    sample_sum <= sample_square;
    sample_sum.tail.power <= square[0] + square[1];
  end

  // Bin search, one bit per stage: b is the largest value up to 127 with
  // b^2 * 2^16 <= |u|^2, which is the actuator's bin.
  logic [BIN_STEPS:0] valid_bin;
  sample_t sample_bin[BIN_STEPS+1];
  logic [DR_BIN_W-1:0] bin_value[BIN_STEPS+1];

  assign valid_bin[0]  = valid_sum;
  assign sample_bin[0] = sample_sum;
  assign bin_value[0]  = '0;

  for (genvar step = 0; step < BIN_STEPS; step++) begin : g_bin
    localparam int unsigned BIT = BIN_STEPS - 1 - step;
    logic [  DR_BIN_W-1:0] trial;
    logic [2*DR_BIN_W-1:0] trial_square;

    assign trial = bin_value[step] | DR_BIN_W'(1 << BIT);
    assign trial_square = trial * trial;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_bin[step+1] <= 1'b0;
      else valid_bin[step+1] <= valid_bin[step];
    end

    always_ff @(posedge clk) begin
      sample_bin[step+1] <= sample_bin[step];
      if ((DR_POWER_W'(trial_square) << BIN_EDGE_SHIFT) <= sample_bin[step].tail.power) begin
        bin_value[step+1] <= trial;
      end else begin
        bin_value[step+1] <= bin_value[step];
      end
    end
  end

  // Powers of the bin centre (2b + 1) / 256, each rounded half up from the
  // one before, so power p is exactly what the reference model computes.
  logic [POWERS-1:0] valid_power;
  sample_t sample_power[POWERS];
  power_vector_t power_chain[POWERS];
  logic [CENTRE_W-1:0] centre[POWERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_power[0] <= 1'b0;
    else valid_power[0] <= valid_bin[BIN_STEPS];
  end

  always_ff @(posedge clk) begin
    sample_power[0] <= sample_bin[BIN_STEPS];
    centre[0] <= {bin_value[BIN_STEPS], 1'b1};
    power_chain[0] <= '0;
    power_chain[0][0] <= POWER_ONE;
  end

  for (genvar power = 1; power < POWERS; power++) begin : g_power
    logic [POWER_W+CENTRE_W-1:0] product;

    assign product = power_chain[power-1][power-1] * centre[power-1]
        + (POWER_W + CENTRE_W)'(1 << (CENTRE_W - 1));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_power[power] <= 1'b0;
      else valid_power[power] <= valid_power[power-1];
    end

    always_ff @(posedge clk) begin
      sample_power[power] <= sample_power[power-1];
      centre[power] <= centre[power-1];
      power_chain[power] <= power_chain[power-1];
      power_chain[power][power] <= POWER_W'(product >> CENTRE_W);
    end
  end

  // Histories, shifted once per pair
  logic history_shift;
  dr_iq_t reference_history[HISTORY];
  power_vector_t power_history[HISTORY];
  tail_t sample_now;

  assign history_shift = valid_power[POWERS-1];

  always_ff @(posedge clk) begin
    if (history_shift) begin
      reference_history[0] <= sample_power[POWERS-1].actuator;
      power_history[0] <= power_chain[POWERS-1];
      for (int tap = 1; tap < HISTORY; tap++) begin
        reference_history[tap] <= reference_history[tap-1];
        power_history[tap] <= power_history[tap-1];
      end
      sample_now <= sample_power[POWERS-1].tail;
    end
  end

  logic valid_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_history <= 1'b0;
    else valid_history <= history_shift;
  end

  // Taps
  logic valid_tap;
  dr_iq_t [SLOTS-1:0] tap_reference;
  power_t [SLOTS-1:0] tap_power;
  tail_t sample_tap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_tap <= 1'b0;
    else valid_tap <= valid_history;
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      tap_reference[slot] <= reference_history[sample_delay[slot_branch[slot]]];
    end
    sample_tap <= sample_now;
  end

  // Slots are filled branch by branch from power 0, so slot t never holds a
  // power above t. The power select of each low slot is cut to that reach.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_tap
    localparam int unsigned REACH = (slot + 1 < POWERS) ? slot + 1 : POWERS;

    power_vector_t delayed;
    power_t picked;

    assign delayed = power_history[bin_delay[slot_branch[slot]]];

    always_comb begin
      picked = '0;
      for (int power = 0; power < REACH; power++) begin
        if (slot_power[slot] == DR_ORDER_W'(power)) picked = delayed[power];
      end
    end

    always_ff @(posedge clk) begin
      tap_power[slot] <= picked;
    end
  end

  // Products
  logic valid_product;
  logic signed [SLOTS-1:0][1:0][DR_SAMPLE_W+POWER_W:0] product;
  tail_t sample_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_product <= 1'b0;
    else valid_product <= valid_tap;
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      product[slot][0] <= tap_reference[slot].i * $signed({1'b0, tap_power[slot]});
      product[slot][1] <= tap_reference[slot].q * $signed({1'b0, tap_power[slot]});
    end
    sample_product <= sample_tap;
  end

  // Round to the sample format; |r^p| <= 1 keeps the result in range
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= valid_product;
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      out_basis[slot].i <= DR_SAMPLE_W'((product[slot][0]
          + (DR_SAMPLE_W + POWER_W + 1)'(1 << (POWER_W - 2))) >>> (POWER_W - 1));
      out_basis[slot].q <= DR_SAMPLE_W'((product[slot][1]
          + (DR_SAMPLE_W + POWER_W + 1)'(1 << (POWER_W - 2))) >>> (POWER_W - 1));
    end
    out_error <= sample_product.error;
    out_power <= sample_product.power;
    out_tag   <= sample_product.tag;
  end

`ifndef SYNTHESIS
  // Every pair comes out exactly once, after the fixed pipeline delay
  localparam int unsigned LATENCY = 2 + BIN_STEPS + POWERS + 4;
  logic [$clog2(LATENCY+1):0] pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= '0;
    else
      pending <= pending + ($clog2(
          LATENCY + 1
      ) + 1)'(in_valid) - ($clog2(
          LATENCY + 1
      ) + 1)'(out_valid);
  end

  assert property (@(posedge clk) disable iff (!rst_n) pending <= ($clog2(
      LATENCY + 1
  ) + 1)'(LATENCY));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> pending != '0 || in_valid);

  // No slot asks for a power beyond its reach
  for (genvar slot = 0; slot + 1 < POWERS; slot++) begin : g_reach_check
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_history |-> slot_power[slot] <= DR_ORDER_W'(slot));
  end
`endif

endmodule
