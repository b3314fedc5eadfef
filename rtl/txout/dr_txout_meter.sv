// Output power meters. The average is built from block sums kept in a ring
// of sixteen, and after each block the ring is summed one entry per cycle,
// which is plenty inside a 1,024-cycle block. The peak holds the largest
// sample power since the last clear.
module dr_txout_meter
  import dr_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  sample_valid,
    input  logic [  DR_POWER_W:0] pair_power,
    input  logic [DR_POWER_W-1:0] peak_power,
    input  logic [           3:0] meter_log2,
    output logic [DR_POWER_W-1:0] meter_avg,
    output logic [DR_POWER_W-1:0] meter_peak,
    input  logic                  meter_peak_clear
);

  localparam int unsigned BLOCK_LOG2 = 10;
  localparam int unsigned SAMPLE_LOG2 = BLOCK_LOG2 + 1;
  localparam int unsigned RING = 16;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned MAX_LOG2 = RING_W;
  localparam int unsigned BLOCK_SUM_W = DR_POWER_W + 1 + BLOCK_LOG2;
  localparam int unsigned WINDOW_SUM_W = BLOCK_SUM_W + RING_W;

  logic [  BLOCK_LOG2-1:0]                  block_count;
  logic [ BLOCK_SUM_W-1:0]                  block_sum;
  logic [        RING-1:0][BLOCK_SUM_W-1:0] ring;
  logic [      RING_W-1:0]                  ring_head;
  logic                                     block_done;

  logic                                     summing;
  logic                                     sum_ready;
  logic [      RING_W-1:0]                  sum_step;
  logic [        RING-1:0]                  sum_select;
  logic [             2:0]                  sum_log2;
  logic [WINDOW_SUM_W-1:0]                  window_sum;
  logic [ BLOCK_SUM_W-1:0]                  newest_sum;
  logic [ BLOCK_SUM_W-1:0]                  ring_read;
  logic [ BLOCK_SUM_W-1:0]                  older_sum;
  logic                                     older_add;

  assign block_done = sample_valid && (block_count == '1);
  assign newest_sum = block_sum + BLOCK_SUM_W'(pair_power);

  // Block sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count <= '0;
      block_sum   <= '0;
      ring        <= '0;
      ring_head   <= '0;
    end else if (sample_valid) begin
      block_count <= block_count + 1'b1;
      if (block_done) begin
        ring[ring_head] <= newest_sum;
        ring_head       <= ring_head + 1'b1;
        block_sum       <= '0;
      end else begin
        block_sum <= block_sum + BLOCK_SUM_W'(pair_power);
      end
    end
  end

  // Window sum, newest block first
  // The newest block goes straight into the sum, and each older one is read
  // from the ring a cycle before it is added. A one-hot select keeps the
  // fanout of the ring read small, and the update cycle stays as it was.
  dr_onehot_mux #(
      .WIDTH(BLOCK_SUM_W),
      .COUNT(RING)
  ) u_ring_mux (
      .select  (sum_select),
      .in_data (ring),
      .out_data(ring_read)
  );

  always_ff @(posedge clk) begin
    older_sum <= ring_read;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summing    <= 1'b0;
      sum_ready  <= 1'b0;
      sum_step   <= '0;
      sum_select <= '0;
      sum_log2   <= '0;
      older_add  <= 1'b0;
      window_sum <= '0;
      meter_avg  <= '0;
    end else begin
      sum_ready <= 1'b0;
      older_add <= 1'b0;
      if (block_done) begin
        summing    <= 1'b1;
        sum_step   <= '0;
        sum_select <= RING'(1) << (ring_head - 1'b1);
        sum_log2   <= (meter_log2 > 4'(MAX_LOG2)) ? 3'(MAX_LOG2) : meter_log2[2:0];
        window_sum <= WINDOW_SUM_W'(newest_sum);
      end else begin
        if (older_add) window_sum <= window_sum + WINDOW_SUM_W'(older_sum);
        if (summing) begin
          older_add  <= ((5'(sum_step) + 5'd1) >> sum_log2) == '0;
          sum_select <= {sum_select[0], sum_select[RING-1:1]};
          if (sum_step == '1) begin
            summing   <= 1'b0;
            sum_ready <= 1'b1;
          end
          sum_step <= sum_step + 1'b1;
        end
      end
      if (sum_ready) begin
        meter_avg <= DR_POWER_W'(window_sum >> (SAMPLE_LOG2 + 32'(sum_log2)));
      end
    end
  end

  // Peak, a clear keeps the sample of its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meter_peak <= '0;
    end else if (meter_peak_clear || (peak_power > meter_peak)) begin
      meter_peak <= peak_power;
    end
  end

`ifndef SYNTHESIS
  a_sum_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) block_done |-> !summing);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) summing |-> $onehot(sum_select));

  a_peak_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !meter_peak_clear |=> meter_peak >= $past(
      meter_peak
  ));
`endif

endmodule
