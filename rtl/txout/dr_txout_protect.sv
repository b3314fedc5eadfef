// PA protection: running power sum over the last eight output pairs, latched
// trip against the programmed threshold. In pair mode the two paths of a pair
// swap their sums through one register each way and both trip on the total.
module dr_txout_protect
  import dr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [        DR_POWER_W:0] pair_power,
    input  logic [      DR_POWER_W-1:0] threshold,
    input  logic                        pair_mode,
    input  logic [      DR_POWER_W-1:0] pair_threshold,
    output logic [DR_PROTECT_SUM_W-1:0] window_sum,
    input  logic [DR_PROTECT_SUM_W-1:0] partner_sum,
    input  logic                        protect_clear,
    output logic                        protect,
    output logic                        protect_event
);

  localparam int unsigned PAIR_POWER_W = DR_POWER_W + 1;
  localparam int unsigned PAIRS = 8;
  localparam int unsigned SUM_W = DR_PROTECT_SUM_W;
  localparam int unsigned MEAN_SHIFT = 4;

  logic [PAIRS-1:0][PAIR_POWER_W-1:0] recent;

  // The running sum stays exact because the history is reset with it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent     <= '0;
      window_sum <= '0;
    end else begin
      recent     <= {recent[PAIRS-2:0], pair_power};
      window_sum <= window_sum + SUM_W'(pair_power) - SUM_W'(recent[PAIRS-1]);
    end
  end

  // Pair sum, the partner sum registered on arrival and our own delayed to match
  logic [SUM_W-1:0] own_sum_q;
  logic [SUM_W-1:0] partner_sum_q;
  logic [  SUM_W:0] both_sum;
  logic             own_trip;
  logic             pair_trip;
  logic             trip;
  logic             held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_sum_q     <= '0;
      partner_sum_q <= '0;
      both_sum      <= '0;
    end else begin
      own_sum_q     <= window_sum;
      partner_sum_q <= partner_sum;
      both_sum      <= (SUM_W + 1)'(own_sum_q) + (SUM_W + 1)'(partner_sum_q);
    end
  end

  // Trip on a mean power above the threshold, zero disables
  assign own_trip = (threshold != '0) && (window_sum > {threshold, MEAN_SHIFT'(0)});
  assign pair_trip = (pair_threshold != '0) &&
      (both_sum > (SUM_W + 1)'({pair_threshold, MEAN_SHIFT'(0)}));
  assign trip = pair_mode ? pair_trip : own_trip;

  // Protection latch
  assign held = protect && !protect_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      protect       <= 1'b0;
      protect_event <= 1'b0;
    end else begin
      protect       <= trip || held;
      protect_event <= trip && !held;
    end
  end

`ifndef SYNTHESIS
  a_event_sets :
  assert property (@(posedge clk) disable iff (!rst_n) protect_event |-> protect);

  a_latched :
  assert property (@(posedge clk) disable iff (!rst_n) protect && !protect_clear |=> protect);

  a_pair_sum_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n, 3
  ) |-> both_sum == (SUM_W + 1)'($past(
      window_sum, 2
  )) + (SUM_W + 1)'($past(
      partner_sum, 2
  )));
`endif

endmodule
