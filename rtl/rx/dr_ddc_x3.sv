// Time-shared x3 decimator for four carriers
//
// Each carrier keeps the last 20 mixer samples, and the mixer register adds
// the newest two. A fixed 12-slot table gives every carrier two outputs per
// three cycles on three identical units, so eight of the nine unit slots are
// used. The prototype is symmetric, so each unit folds its 21 taps into 11
// products per component before the multiply.
module dr_ddc_x3
  import dr_pkg::*;
  import dr_duc_pkg::SCHEDULE;
  import dr_duc_pkg::SLOT_W;
  import dr_duc_tables_pkg::X3_COEFF;
  import dr_ddc_pkg::*;
#(
    parameter int unsigned CARRIERS = DR_MAX_CARRIERS
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic        [      SLOT_W-1:0]      slot,
    input  logic        [    CARRIERS-1:0]      clear,
    input  dr_rx_iq_t   [    CARRIERS-1:0][1:0] mixed,
    output ddc_result_t [DDC_X3_UNITS-1:0]      result
);

  localparam int unsigned UNITS = DDC_X3_UNITS;
  localparam int unsigned TAPS = DDC_X3_TAPS;
  localparam int unsigned FOLDS = DDC_X3_FOLDS;
  localparam int unsigned PARTS = 3;
  localparam x3_table_t X3_TABLE = build_x3_table();

  typedef logic signed [DDC_FOLD_W-1:0] fold_t;
  typedef logic signed [DDC_PRODUCT_W-1:0] product_t;
  typedef logic signed [DDC_SUM_W-1:0] sum_t;

  typedef struct packed {
    logic                    valid;
    logic [DR_CARRIER_W-1:0] carrier;
    logic                    second;
  } tag_t;

  dr_rx_iq_t history[CARRIERS][DDC_X3_HISTORY];

  // History, two samples per cycle
  always_ff @(posedge clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      if (clear[c]) begin
        for (int k = 0; k < DDC_X3_HISTORY; k++) history[c][k] <= '0;
      end else begin
        history[c][0] <= mixed[c][1];
        history[c][1] <= mixed[c][0];
        for (int k = 2; k < DDC_X3_HISTORY; k++) history[c][k] <= history[c][k-2];
      end
    end
  end

  // Issue and tap select
  tag_t      issue [UNITS];
  dr_rx_iq_t window[UNITS] [      TAPS];
  tag_t      tag   [UNITS] [DDC_STAGES];

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      issue[u].valid   = X3_TABLE[slot][u].valid && int'(X3_TABLE[slot][u].carrier) < CARRIERS;
      issue[u].carrier = X3_TABLE[slot][u].carrier;
      issue[u].second  = X3_TABLE[slot][u].second;
      for (int i = 0; i < TAPS; i++) window[u][i] = '0;
      for (int c = 0; c < CARRIERS; c++) begin
        if (int'(issue[u].carrier) == c) begin
          if (issue[u].second) begin
            window[u][0] = mixed[c][1];
            window[u][1] = mixed[c][0];
            for (int i = 2; i < TAPS; i++) window[u][i] = history[c][i-2];
          end else begin
            window[u][0] = mixed[c][0];
            for (int i = 1; i < TAPS; i++) window[u][i] = history[c][i-1];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int u = 0; u < UNITS; u++) for (int s = 0; s < DDC_STAGES; s++) tag[u][s] <= '0;
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        tag[u][0] <= issue[u];
        for (int s = 1; s < DDC_STAGES; s++) tag[u][s] <= tag[u][s-1];
      end
    end
  end

  // Units, component 0 is I and 1 is Q
  wide_t    taps   [UNITS][2] [   TAPS];
  fold_t    folded [UNITS][2] [  FOLDS];
  wide_t    centre [UNITS][2];
  product_t product[UNITS][2] [FOLDS+1];
  sum_t     part   [UNITS][2] [  PARTS];
  sum_t     total  [UNITS][2];

  always_ff @(posedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      if (issue[u].valid) begin
        for (int i = 0; i < TAPS; i++) begin
          taps[u][0][i] <= window[u][i].i;
          taps[u][1][i] <= window[u][i].q;
        end
      end

      for (int k = 0; k < 2; k++) begin
        // Symmetric pre-add
        for (int i = 0; i < FOLDS; i++)
        folded[u][k][i] <= DDC_FOLD_W'(taps[u][k][i]) + DDC_FOLD_W'(taps[u][k][TAPS-1-i]);
        centre[u][k] <= taps[u][k][FOLDS];

        // Multiply
        for (int i = 0; i < FOLDS; i++) product[u][k][i] <= folded[u][k][i] * X3_COEFF[i];
        product[u][k][FOLDS] <= centre[u][k] * X3_COEFF[FOLDS];

        // Adder tree, two levels per stage
        part[u][k][0] <= (sum_t'(product[u][k][0]) + sum_t'(product[u][k][1])) +
            (sum_t'(product[u][k][2]) + sum_t'(product[u][k][3]));
        part[u][k][1] <= (sum_t'(product[u][k][4]) + sum_t'(product[u][k][5])) +
            (sum_t'(product[u][k][6]) + sum_t'(product[u][k][7]));
        part[u][k][2] <= (sum_t'(product[u][k][8]) + sum_t'(product[u][k][9])) +
            sum_t'(product[u][k][10]);
        total[u][k] <= (part[u][k][0] + part[u][k][1]) +
            (part[u][k][2] + (sum_t'(1) <<< (DDC_X3_SHIFT - 1)));
      end
    end
  end

  // The sum of |g| is below 2^17, so the shifted total always fits
  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      result[u].valid = tag[u][DDC_STAGES-1].valid;
      result[u].carrier = tag[u][DDC_STAGES-1].carrier;
      result[u].pass = '0;
      result[u].even = tag[u][DDC_STAGES-1].second;
      result[u].value.i = DDC_WIDE_W'(total[u][0] >>> DDC_X3_SHIFT);
      result[u].value.q = DDC_WIDE_W'(total[u][1] >>> DDC_X3_SHIFT);
    end
  end

`ifndef SYNTHESIS
  // Every carrier gets exactly two outputs per three cycles
  logic [UNITS-1:0]                   issue_valid;
  logic [UNITS-1:0][DR_CARRIER_W-1:0] issue_carrier;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      issue_valid[u]   = issue[u].valid;
      issue_carrier[u] = issue[u].carrier;
    end
  end

  dr_ddc_schedule_check #(
      .UNITS        (UNITS),
      .CARRIERS     (CARRIERS),
      .TWO_PER_THREE(1'b1)
  ) u_schedule_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (issue_valid),
      .issue_carrier(issue_carrier)
  );

  for (genvar c = 0; c < CARRIERS; c++) begin : g_history_check
    a_history_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear[c] |=> history[c][0] == '0 && history[c][DDC_X3_HISTORY-1] == '0);
  end

  for (genvar u = 0; u < UNITS; u++) begin : g_result_check
    a_result_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        result[u].valid |-> 64'(total[u][0] >>> DDC_X3_SHIFT) == 64'(result[u].value.i) &&
        64'(total[u][1] >>> DDC_X3_SHIFT) == 64'(result[u].value.q));
  end
`endif

endmodule
