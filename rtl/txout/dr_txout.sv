// Output stage of one path: gain, raised-cosine ramps and the window gate on
// the way to the DAC, with PA protection and power meters watching the final
// samples. The power of each output pair is taken three cycles before the
// DAC register, so protection acts on exactly what the DAC will see. In pair
// mode protection trips on the window sums of both paths of the pair.
module dr_txout
  import dr_pkg::*;
#(
    // Kept for the common unit interface, the output stage has no size option
    /* verilator lint_off UNUSEDPARAM */
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  dr_txout_cfg_t                              cfg,
    input  logic                                       protect_clear,
    input  logic                                       pair_mode,
    input  logic          [      DR_POWER_W-1:0]       pair_threshold,
    output logic          [DR_PROTECT_SUM_W-1:0]       pair_power,
    input  logic          [DR_PROTECT_SUM_W-1:0]       partner_power,
    input  dr_pair_t                                   in,
    output logic          [        DR_LANES-1:0][31:0] dac_data,
    output logic                                       dac_valid,
    output logic                                       protect,
    output logic                                       protect_event,
    output logic                                       saturation,
    output logic          [                31:0]       meter_avg,
    output logic          [                31:0]       meter_peak,
    input  logic                                       meter_peak_clear
);

  localparam int unsigned GAIN_SHIFT = 14;
  localparam int unsigned RAMP_SHIFT = 15;
  localparam int unsigned RAMP_LOG2_MAX = 8;
  localparam int unsigned RAMP_INDEX_W = RAMP_LOG2_MAX + 1;
  localparam int unsigned WEIGHT_W = 16;
  localparam logic [WEIGHT_W-1:0] WEIGHT_UNITY = WEIGHT_W'(1) << RAMP_SHIFT;
  localparam int unsigned GAIN_PRODUCT_W = DR_SAMPLE_W + DR_GAIN_W + 1;
  localparam int unsigned RAMP_PRODUCT_W = DR_SAMPLE_W + WEIGHT_W + 1;
  localparam int unsigned GAINED_W = GAIN_PRODUCT_W - GAIN_SHIFT;
  localparam int unsigned SQUARE_W = 2 * DR_SAMPLE_W;
  localparam int unsigned LAST = DR_LAT_TXOUT - 1;
  localparam int unsigned FINAL_STAGE = 5;

  localparam logic signed [GAIN_PRODUCT_W-1:0] GAIN_HALF = GAIN_PRODUCT_W'(1) << (GAIN_SHIFT - 1);
  localparam logic signed [RAMP_PRODUCT_W-1:0] RAMP_HALF = RAMP_PRODUCT_W'(1) << (RAMP_SHIFT - 1);
  localparam logic signed [GAINED_W-1:0] SAMPLE_MAX = GAINED_W'(2 ** (DR_SAMPLE_W - 1) - 1);
  localparam logic signed [GAINED_W-1:0] SAMPLE_MIN = -GAINED_W'(2 ** (DR_SAMPLE_W - 1));

  // Sideband and gain choice, reset so the gate is closed after reset
  dr_side_t [LAST:1] side_stage;
  logic     [LAST:2] backoff_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_stage    <= '0;
      backoff_stage <= '0;
    end else begin
      side_stage[1]    <= in.side;
      backoff_stage[2] <= protect;
      for (int s = 2; s <= LAST; s++) begin
        side_stage[s] <= side_stage[s-1];
      end
      for (int s = 3; s <= LAST; s++) begin
        backoff_stage[s] <= backoff_stage[s-1];
      end
    end
  end

  dr_iq_t [DR_LANES-1:0] sample;

  always_ff @(posedge clk) begin
    sample <= in.lane;
  end

  // Gain, backoff once protection is latched
  logic        [DR_GAIN_W-1:0]                          gain;
  logic signed [ DR_LANES-1:0][1:0][GAIN_PRODUCT_W-1:0] gain_product;

  assign gain = protect ? cfg.backoff_gain : cfg.gain;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      gain_product[lane][0] <= sample[lane].i * $signed({1'b0, gain});
      gain_product[lane][1] <= sample[lane].q * $signed({1'b0, gain});
    end
  end

  // Ramp weight lookup, the upper half of the table mirrors the lower
  localparam int unsigned HALF_INDEX_W = RAMP_INDEX_W - 1;
  localparam int unsigned STORED_W = 14;
  localparam logic [RAMP_INDEX_W-1:0] MIDDLE = RAMP_INDEX_W'(1) << HALF_INDEX_W;

  logic [DR_LANES-1:0][RAMP_INDEX_W-1:0] ramp_index;
  logic [DR_LANES-1:0][HALF_INDEX_W-1:0] half_index;
  logic [DR_LANES-1:0][    STORED_W-1:0] table_weight;
  logic                                  ramp_on;
  logic [DR_LANES-1:0][    STORED_W-1:0] stored_weight;
  logic [DR_LANES-1:0]                   upper_half;
  logic [DR_LANES-1:0]                   middle;
  logic                                  weight_on;
  logic [DR_LANES-1:0][    WEIGHT_W-1:0] weight;

  assign ramp_on = ((side_stage[1].ramp == DR_RAMP_UP) || (side_stage[1].ramp == DR_RAMP_DOWN)) &&
      (side_stage[1].ramp_log2 != '0) && (side_stage[1].ramp_log2 <= 4'(RAMP_LOG2_MAX));

  always_comb begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      logic [RAMP_INDEX_W:0] position;
      logic [RAMP_INDEX_W:0] odd;
      position = {2'b00, side_stage[1].ramp_step, 1'(lane)};
      if (side_stage[1].ramp == DR_RAMP_UP) begin
        odd = (position << 1) + 1'b1;
      end else begin
        odd = ((RAMP_INDEX_W + 1)'(1) << (side_stage[1].ramp_log2 + 1)) - 1'b1 - (position << 1);
      end
      ramp_index[lane] = RAMP_INDEX_W'(odd << (4'(RAMP_LOG2_MAX) - side_stage[1].ramp_log2));
      half_index[lane] = ramp_index[lane][RAMP_INDEX_W-1] ?
          HALF_INDEX_W'(-ramp_index[lane]) : ramp_index[lane][HALF_INDEX_W-1:0];
    end
  end

  for (genvar lane = 0; lane < DR_LANES; lane++) begin : g_ramp
    dr_txout_ramp u_ramp (
        .index (half_index[lane]),
        .weight(table_weight[lane])
    );
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      stored_weight[lane] <= table_weight[lane];
      upper_half[lane]    <= ramp_index[lane][RAMP_INDEX_W-1];
      middle[lane]        <= ramp_index[lane] == MIDDLE;
    end
    weight_on <= ramp_on;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      if (!weight_on) begin
        weight[lane] <= WEIGHT_UNITY;
      end else if (middle[lane]) begin
        weight[lane] <= WEIGHT_UNITY >> 1;
      end else if (upper_half[lane]) begin
        weight[lane] <= WEIGHT_UNITY - WEIGHT_W'(stored_weight[lane]);
      end else begin
        weight[lane] <= WEIGHT_W'(stored_weight[lane]);
      end
    end
  end

  // Round and saturate after the gain
  logic signed [DR_LANES-1:0][1:0][GAINED_W-1:0] rounded;
  dr_iq_t      [DR_LANES-1:0]                    gained;
  logic                                          gained_saturated;

  always_comb begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        rounded[lane][part] =
            GAINED_W'(($signed(gain_product[lane][part]) + GAIN_HALF) >>> GAIN_SHIFT);
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [DR_LANES-1:0][1:0] clipped;
    for (int lane = 0; lane < DR_LANES; lane++) begin
      logic signed [1:0][DR_SAMPLE_W-1:0] value;
      for (int part = 0; part < 2; part++) begin
        clipped[lane][part] = 1'b1;
        if ($signed(rounded[lane][part]) > SAMPLE_MAX) begin
          value[part] = SAMPLE_MAX[DR_SAMPLE_W-1:0];
        end else if ($signed(rounded[lane][part]) < SAMPLE_MIN) begin
          value[part] = SAMPLE_MIN[DR_SAMPLE_W-1:0];
        end else begin
          value[part]         = rounded[lane][part][DR_SAMPLE_W-1:0];
          clipped[lane][part] = 1'b0;
        end
      end
      gained[lane].i <= value[0];
      gained[lane].q <= value[1];
    end
    gained_saturated <= |clipped;
  end

  // Ramp
  logic signed [DR_LANES-1:0][1:0][RAMP_PRODUCT_W-1:0] ramp_product;
  logic                                                ramp_saturated;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      ramp_product[lane][0] <= gained[lane].i * $signed({1'b0, weight[lane]});
      ramp_product[lane][1] <= gained[lane].q * $signed({1'b0, weight[lane]});
    end
    ramp_saturated <= gained_saturated;
  end

  // Final samples, gated by the window
  dr_iq_t [LAST:FINAL_STAGE][DR_LANES-1:0] final_stage;
  logic   [LAST:FINAL_STAGE]               saturated_stage;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      logic signed [1:0][RAMP_PRODUCT_W-1:0] shifted;
      for (int part = 0; part < 2; part++) begin
        shifted[part] = ($signed(ramp_product[lane][part]) + RAMP_HALF) >>> RAMP_SHIFT;
      end
      final_stage[FINAL_STAGE][lane].i <= side_stage[FINAL_STAGE-1].window ?
          shifted[0][DR_SAMPLE_W-1:0] : '0;
      final_stage[FINAL_STAGE][lane].q <= side_stage[FINAL_STAGE-1].window ?
          shifted[1][DR_SAMPLE_W-1:0] : '0;
    end
    saturated_stage[FINAL_STAGE] <= ramp_saturated && side_stage[FINAL_STAGE-1].window;
    for (int s = FINAL_STAGE + 1; s <= LAST; s++) begin
      final_stage[s]     <= final_stage[s-1];
      saturated_stage[s] <= saturated_stage[s-1];
    end
  end

  // DAC port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dac_data   <= '0;
      dac_valid  <= 1'b0;
      saturation <= 1'b0;
    end else begin
      dac_data   <= side_stage[LAST].window ? final_stage[LAST] : '0;
      dac_valid  <= 1'b1;
      saturation <= side_stage[LAST].window && saturated_stage[LAST];
    end
  end

  // Output power, aligned with the DAC register
  logic   [  DR_LANES-1:0][           1:0][SQUARE_W-1:0] square;
  logic   [  DR_LANES-1:0][DR_POWER_W-1:0]               sample_power;
  logic   [  DR_POWER_W:0]                               cycle_power;
  logic   [DR_POWER_W-1:0]                               peak_power;
  dr_iq_t [  DR_LANES-1:0]                               metered;

  assign metered = side_stage[FINAL_STAGE].window ? final_stage[FINAL_STAGE] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square       <= '0;
      sample_power <= '0;
      cycle_power  <= '0;
      peak_power   <= '0;
    end else begin
      for (int lane = 0; lane < DR_LANES; lane++) begin
        square[lane][0] <= metered[lane].i * metered[lane].i;
        square[lane][1] <= metered[lane].q * metered[lane].q;
        sample_power[lane] <= DR_POWER_W'(square[lane][0]) + DR_POWER_W'(square[lane][1]);
      end
      cycle_power <= (DR_POWER_W + 1)'(sample_power[0]) + (DR_POWER_W + 1)'(sample_power[1]);
      peak_power  <= (sample_power[0] > sample_power[1]) ? sample_power[0] : sample_power[1];
    end
  end

  dr_txout_protect u_protect (
      .clk           (clk),
      .rst_n         (rst_n),
      .pair_power    (cycle_power),
      .threshold     (cfg.protect_threshold),
      .pair_mode     (pair_mode),
      .pair_threshold(pair_threshold),
      .window_sum    (pair_power),
      .partner_sum   (partner_power),
      .protect_clear (protect_clear),
      .protect       (protect),
      .protect_event (protect_event)
  );

  dr_txout_meter u_meter (
      .clk             (clk),
      .rst_n           (rst_n),
      .sample_valid    (dac_valid),
      .pair_power      (cycle_power),
      .peak_power      (peak_power),
      .meter_log2      (cfg.meter_log2),
      .meter_avg       (meter_avg),
      .meter_peak      (meter_peak),
      .meter_peak_clear(meter_peak_clear)
  );

`ifndef SYNTHESIS
  // Cycles since the window that tripped, until the DAC shows the backoff
  // gain. The event comes two cycles after that window, or four in pair mode.
  localparam logic [4:0] OWN_EVENT_DELAY = 5'd2;
  localparam logic [4:0] PAIR_EVENT_DELAY = 5'd4;
  localparam logic [4:0] BACKOFF_LIMIT = 5'd16;

  logic       dac_backoff;
  logic       pair_mode_q;
  logic [4:0] backoff_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dac_backoff  <= 1'b0;
      pair_mode_q  <= 1'b0;
      backoff_wait <= '0;
    end else begin
      dac_backoff <= backoff_stage[LAST];
      pair_mode_q <= pair_mode;
      if (!protect || dac_backoff) begin
        backoff_wait <= '0;
      end else if (protect_event) begin
        backoff_wait <= (pair_mode_q ? PAIR_EVENT_DELAY : OWN_EVENT_DELAY) + 1'b1;
      end else if (backoff_wait != '0) begin
        backoff_wait <= backoff_wait + 1'b1;
      end
    end
  end

  a_backoff_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) backoff_wait <= BACKOFF_LIMIT);

  a_gate :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      side_stage[LAST].window
  ) |-> dac_data == '0);

  a_valid_stays :
  assert property (@(posedge clk) disable iff (!rst_n) dac_valid |=> dac_valid);
`endif

endmodule
