// PA protection: running power sum over the last eight output pairs, latched
// trip against the programmed threshold
module dr_txout_protect
  import dr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [  DR_POWER_W:0] pair_power,
    input  logic [DR_POWER_W-1:0] threshold,
    input  logic                  protect_clear,
    output logic                  protect,
    output logic                  protect_event
);

  localparam int unsigned PAIR_POWER_W = DR_POWER_W + 1;
  localparam int unsigned PAIRS = 8;
  localparam int unsigned SUM_W = PAIR_POWER_W + $clog2(PAIRS);
  localparam int unsigned MEAN_SHIFT = 4;

  logic [PAIRS-1:0][PAIR_POWER_W-1:0] recent;
  logic [SUM_W-1:0]                   window_sum;
  logic                               trip;
  logic                               held;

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

  // Trip on a mean power above the threshold, zero disables
  assign trip = (threshold != '0) && (window_sum > {threshold, MEAN_SHIFT'(0)});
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
`endif

endmodule
