// x3 polyphase interpolator with one history per carrier
//
// Each carrier's history takes the half-band output pair every three cycles.
// In the three cycles that follow, two of the six polyphase outputs are
// computed per cycle, so every carrier leaves two 737.28 MS/s samples per
// cycle. The prototype is symmetric, so branch 2 is branch 0 on reversed
// taps. Datapath 0 therefore always multiplies by the branch 0 coefficients
// and datapath 1 by those of branch 0 or 1, and the lanes are swapped back
// at the round stage. The live flag of the tap-select cycle travels along.
module dr_duc_x3
  import dr_pkg::*;
  import dr_duc_pkg::*;
  import dr_duc_tables_pkg::*;
#(
    parameter int unsigned CARRIERS = DR_MAX_CARRIERS
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic   [  SLOT_W-1:0]      slot,
    input  logic   [CARRIERS-1:0]      clear,
    input  logic   [CARRIERS-1:0]      live,
    input  dr_iq_t [CARRIERS-1:0][1:0] pair,
    output dr_iq_t [CARRIERS-1:0][1:0] lane,
    output logic   [CARRIERS-1:0]      lane_live
);

  localparam int unsigned TAPS = X3_TAPS / 3;
  localparam int unsigned STAGES = 4;
  localparam rate_masks_t X3_MASKS[DR_MAX_CARRIERS] = '{
      x3_masks(0),
      x3_masks(1),
      x3_masks(2),
      x3_masks(3)
  };

  typedef logic signed [X3_PRODUCT_W-1:0] product_t;
  typedef logic signed [X3_SUM_W-1:0] sum_t;

  dr_iq_t   history  [CARRIERS] [X3_CONTEXT];
  dr_iq_t   taps     [CARRIERS] [         2] [TAPS];
  logic     middle   [CARRIERS];
  logic     swap     [CARRIERS] [    STAGES];
  product_t product_i[CARRIERS] [         2] [TAPS];
  product_t product_q[CARRIERS] [         2] [TAPS];
  sum_t     half_i   [CARRIERS] [         2] [   2];
  sum_t     half_q   [CARRIERS] [         2] [   2];
  sum_t     total_i  [CARRIERS] [         2];
  sum_t     total_q  [CARRIERS] [         2];
  logic     live_pipe[CARRIERS] [    STAGES];

  function automatic logic signed [15:0] coefficient(input int unsigned tap, input logic branch_1);
    return X3_COEFF[3*tap+int'(branch_1)];
  endfunction

  always_ff @(posedge clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      // History takes the new pair after the last output of the previous one
      if (clear[c]) begin
        for (int k = 0; k < X3_CONTEXT; k++) history[c][k] <= '0;
      end else if (!X3_MASKS[c][0][slot] && !X3_MASKS[c][1][slot]) begin
        history[c][0] <= pair[c][1];
        history[c][1] <= pair[c][0];
        for (int k = 2; k < X3_CONTEXT; k++) history[c][k] <= history[c][k-2];
      end

      // Tap select. Lanes 0 and 1 take branches 0 and 1, then 2 and 0, then 1 and 2.
      case ({
        X3_MASKS[c][1][slot], X3_MASKS[c][0][slot]
      })
        2'b01: begin
          middle[c]  <= 1'b1;
          swap[c][0] <= 1'b0;
          for (int j = 0; j < TAPS; j++) begin
            taps[c][0][j] <= history[c][j+1];
            taps[c][1][j] <= history[c][j+1];
          end
        end
        2'b10: begin
          middle[c]  <= 1'b0;
          swap[c][0] <= 1'b1;
          for (int j = 0; j < TAPS; j++) begin
            taps[c][0][j] <= history[c][j];
            taps[c][1][j] <= history[c][TAPS-j];
          end
        end
        default: begin
          middle[c]  <= 1'b1;
          swap[c][0] <= 1'b1;
          for (int j = 0; j < TAPS; j++) begin
            taps[c][0][j] <= history[c][TAPS-1-j];
            taps[c][1][j] <= history[c][j];
          end
        end
      endcase
      for (int s = 1; s < STAGES; s++) swap[c][s] <= swap[c][s-1];

      for (int n = 0; n < 2; n++) begin
        // Multiply
        for (int j = 0; j < TAPS; j++) begin
          product_i[c][n][j] <= taps[c][n][j].i * coefficient(j, n == 1 && middle[c]);
          product_q[c][n][j] <= taps[c][n][j].q * coefficient(j, n == 1 && middle[c]);
        end

        // Adder tree, two levels per stage
        half_i[c][n][0] <= (sum_t'(product_i[c][n][0]) + sum_t'(product_i[c][n][1])) +
            (sum_t'(product_i[c][n][2]) + sum_t'(product_i[c][n][3]));
        half_i[c][n][1] <= (sum_t'(product_i[c][n][4]) + sum_t'(product_i[c][n][5])) +
            sum_t'(product_i[c][n][6]);
        half_q[c][n][0] <= (sum_t'(product_q[c][n][0]) + sum_t'(product_q[c][n][1])) +
            (sum_t'(product_q[c][n][2]) + sum_t'(product_q[c][n][3]));
        half_q[c][n][1] <= (sum_t'(product_q[c][n][4]) + sum_t'(product_q[c][n][5])) +
            sum_t'(product_q[c][n][6]);
        total_i[c][n] <= half_i[c][n][0] + half_i[c][n][1] + (sum_t'(1) <<< (X3_SHIFT - 1));
        total_q[c][n] <= half_q[c][n][0] + half_q[c][n][1] + (sum_t'(1) <<< (X3_SHIFT - 1));

        // Round, datapath 1 feeds lane 0 after the first cycle
        lane[c][n].i <= dr_saturate(64'(total_i[c][n^int'(swap[c][STAGES-1])]) >>> X3_SHIFT);
        lane[c][n].q <= dr_saturate(64'(total_q[c][n^int'(swap[c][STAGES-1])]) >>> X3_SHIFT);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        for (int s = 0; s < STAGES; s++) live_pipe[c][s] <= 1'b0;
        lane_live[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        live_pipe[c][0] <= live[c];
        for (int s = 1; s < STAGES; s++) live_pipe[c][s] <= live_pipe[c][s-1];
        lane_live[c] <= live_pipe[c][STAGES-1];
      end
    end
  end

`ifndef SYNTHESIS
  // A clear leaves the whole history at zero
  for (genvar c = 0; c < CARRIERS; c++) begin : g_clear_check
    a_history_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear[c] |=> history[c][0] == '0 && history[c][X3_CONTEXT-1] == '0);
  end
`endif

endmodule
