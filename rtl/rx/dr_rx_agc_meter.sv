// Block peak and mean power of the counted ADC samples. A sample pair enters
// one cycle after the ADC port and its block verdict leaves five cycles
// later, so the verdict of input cycle t is ready in cycle t + 6. A clear
// drops the block in progress and every pair still in the pipeline.
module dr_rx_agc_meter
  import dr_pkg::*;
#(
    localparam int unsigned BLOCK_LOG2_W = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic   [BLOCK_LOG2_W-1:0] block_log2,
    input  logic   [  DR_POWER_W-1:0] high_threshold,
    input  logic   [  DR_POWER_W-1:0] low_threshold,
    input  dr_iq_t [    DR_LANES-1:0] sample,
    input  logic                      counted,
    output logic                      block_end,
    output logic                      block_high,
    output logic                      block_quiet
);

  localparam int unsigned BLOCK_LOG2_MIN = 4;
  localparam int unsigned BLOCK_LOG2_MAX = (1 << BLOCK_LOG2_W) - 1;
  localparam int unsigned SQUARE_W = 2 * DR_SAMPLE_W;
  localparam int unsigned PAIR_SUM_W = DR_POWER_W + 1;
  localparam int unsigned COUNT_W = BLOCK_LOG2_MAX;
  localparam int unsigned BLOCK_SUM_W = DR_POWER_W + BLOCK_LOG2_MAX;
  localparam int unsigned QUIET_LIMIT_W = DR_POWER_W + BLOCK_LOG2_MAX + 1;

  // Block length, at least 16 samples
  logic [ BLOCK_LOG2_W-1:0] log2_used;
  logic [      COUNT_W-1:0] block_cycles;
  logic [QUIET_LIMIT_W-1:0] quiet_limit;

  assign log2_used = (block_log2 < BLOCK_LOG2_W'(BLOCK_LOG2_MIN)) ?
      BLOCK_LOG2_W'(BLOCK_LOG2_MIN) : block_log2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_cycles <= '0;
      quiet_limit  <= '0;
    end else begin
      block_cycles <= COUNT_W'(1) << (log2_used - 1'b1);
      quiet_limit  <= QUIET_LIMIT_W'(low_threshold) << log2_used;
    end
  end

  // Squares
  logic [DR_LANES-1:0][1:0][SQUARE_W-1:0] square;
  logic                                   counted_square;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square         <= '0;
      counted_square <= 1'b0;
    end else begin
      for (int lane = 0; lane < DR_LANES; lane++) begin
        square[lane][0] <= sample[lane].i * sample[lane].i;
        square[lane][1] <= sample[lane].q * sample[lane].q;
      end
      counted_square <= counted && !clear;
    end
  end

  // Sample powers
  logic [DR_LANES-1:0][DR_POWER_W-1:0] sample_power;
  logic                                counted_power;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_power  <= '0;
      counted_power <= 1'b0;
    end else begin
      for (int lane = 0; lane < DR_LANES; lane++) begin
        sample_power[lane] <= DR_POWER_W'(square[lane][0]) + DR_POWER_W'(square[lane][1]);
      end
      counted_power <= counted_square && !clear;
    end
  end

  // Pair peak and sum
  logic [DR_POWER_W-1:0] pair_peak;
  logic [PAIR_SUM_W-1:0] pair_sum;
  logic                  counted_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_peak    <= '0;
      pair_sum     <= '0;
      counted_pair <= 1'b0;
    end else begin
      pair_peak <= (sample_power[0] > sample_power[1]) ? sample_power[0] : sample_power[1];
      pair_sum <= PAIR_SUM_W'(sample_power[0]) + PAIR_SUM_W'(sample_power[1]);
      counted_pair <= counted_power && !clear;
    end
  end

  // Block accumulation. A zero count means the next pair opens a block, and
  // the totals of a finished block stay put for the cycle its end is flagged.
  logic [    COUNT_W-1:0] count;
  logic [ DR_POWER_W-1:0] peak;
  logic [BLOCK_SUM_W-1:0] sum;
  logic                   finished;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count    <= '0;
      peak     <= '0;
      sum      <= '0;
      finished <= 1'b0;
    end else if (clear) begin
      count    <= '0;
      finished <= 1'b0;
    end else if (counted_pair) begin
      if (count == '0) begin
        peak <= pair_peak;
        sum  <= BLOCK_SUM_W'(pair_sum);
      end else begin
        peak <= (pair_peak > peak) ? pair_peak : peak;
        sum  <= sum + BLOCK_SUM_W'(pair_sum);
      end
      if (count + 1'b1 == block_cycles) begin
        count    <= '0;
        finished <= 1'b1;
      end else begin
        count    <= count + 1'b1;
        finished <= 1'b0;
      end
    end else begin
      finished <= 1'b0;
    end
  end

  // Verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_end   <= 1'b0;
      block_high  <= 1'b0;
      block_quiet <= 1'b0;
    end else begin
      block_end   <= finished && !clear;
      block_high  <= peak > high_threshold;
      block_quiet <= QUIET_LIMIT_W'(sum) < quiet_limit;
    end
  end

`ifndef SYNTHESIS
  a_count_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) block_cycles == '0 || count < block_cycles);

  // A block is at least eight counted cycles long
  a_end_apart :
  assert property (@(posedge clk) disable iff (!rst_n) block_end |=> !block_end);

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {block_end, block_high, block_quiet}
  ));
`endif

endmodule
