// Time-shared half-band decimator for every pass of every carrier
//
// Every carrier keeps, per pass, a line of the inputs that its op takes as
// newest (even) and a line of the others (odd), filled as the x3 engine or
// the previous pass writes them. Three units take their ops from the DUC's
// 12-slot table, so every carrier owns the same slots whatever the other
// carriers do. An op folds the even line, multiplies by b, adds the odd
// centre tap as a shift and writes the result into the next pass's lines, or
// into the carrier's output register when the pass is the carrier's last.
module dr_ddc_halfband
  import dr_pkg::*;
  import dr_duc_pkg::SCHEDULE;
  import dr_duc_pkg::SLOT_W;
  import dr_duc_pkg::LEVELS;
  import dr_duc_pkg::UNITS;
  import dr_duc_pkg::unit_table_t;
  import dr_duc_pkg::build_unit_table;
  import dr_duc_tables_pkg::HB_COEFF;
  import dr_ddc_pkg::*;
#(
    parameter int unsigned CARRIERS = DR_MAX_CARRIERS
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [      SLOT_W-1:0] slot,
    input  dr_rate_e    [    CARRIERS-1:0] rate,
    input  logic        [    CARRIERS-1:0] clear,
    input  logic        [    CARRIERS-1:0] quiet,
    input  ddc_result_t [DDC_X3_UNITS-1:0] x3_result,
    output dr_rx_iq_t   [    CARRIERS-1:0] sample,
    output logic        [    CARRIERS-1:0] sample_valid
);

  localparam int unsigned EVEN = DDC_HB_EVEN;
  localparam int unsigned ODD = DDC_HB_ODD;
  localparam int unsigned FOLDS = DDC_HB_FOLDS;
  localparam int unsigned PART = 4;
  localparam int unsigned PARTS = FOLDS / PART;
  localparam int unsigned PASSES = DDC_PASSES;
  localparam unit_table_t UNIT_TABLE = build_unit_table();
  localparam level_masks_t EVEN_MASKS[DR_MAX_CARRIERS] = '{
      even_masks(0),
      even_masks(1),
      even_masks(2),
      even_masks(3)
  };

  typedef logic signed [DDC_FOLD_W-1:0] fold_t;
  typedef logic signed [DDC_PRODUCT_W-1:0] product_t;
  typedef logic signed [DDC_SUM_W-1:0] sum_t;

  // Assigned clips, so that coverage counts them (see mix_round in dr_ddc)
  function automatic wide_t clip(input sum_t value);
    sum_t  shifted = value >>> DDC_HB_SHIFT;
    wide_t clipped = DDC_WIDE_W'(shifted);
    if (shifted > sum_t'(2 ** (DDC_WIDE_W - 1) - 1)) clipped = {1'b0, {(DDC_WIDE_W - 1) {1'b1}}};
    if (shifted < -sum_t'(2 ** (DDC_WIDE_W - 1))) clipped = {1'b1, {(DDC_WIDE_W - 1) {1'b0}}};
    return clipped;
  endfunction

  // Units
  ddc_result_t issue        [   UNITS];
  ddc_result_t tag          [   UNITS] [DDC_STAGES];
  dr_rx_iq_t   even_in      [   UNITS] [      EVEN];
  dr_rx_iq_t   odd_in       [   UNITS];
  wide_t       taps         [   UNITS] [         2] [ EVEN];
  wide_t       centre       [   UNITS] [         2] [    2];
  fold_t       folded       [   UNITS] [         2] [FOLDS];
  product_t    product      [   UNITS] [         2] [FOLDS];
  sum_t        centre_term  [   UNITS] [         2];
  sum_t        centre_term_q[   UNITS] [         2];
  sum_t        part         [   UNITS] [         2] [PARTS];
  sum_t        total        [   UNITS] [         2];
  ddc_result_t unit_out     [   UNITS];

  dr_rx_iq_t   even_line    [CARRIERS] [    PASSES] [ EVEN];
  dr_rx_iq_t   odd_line     [CARRIERS] [    PASSES] [  ODD];

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      issue[u] = '0;
      issue[u].valid = UNIT_TABLE[slot][u].valid && int'(UNIT_TABLE[slot][u].carrier) < CARRIERS;
      issue[u].carrier = UNIT_TABLE[slot][u].carrier;
      issue[u].pass = DDC_PASS_W'(LEVELS - 1 - int'(UNIT_TABLE[slot][u].level));
      issue[u].even = EVEN_MASKS[UNIT_TABLE[slot][u].carrier][UNIT_TABLE[slot][u].level][slot];

      // Tap select
      for (int k = 0; k < EVEN; k++) even_in[u][k] = '0;
      odd_in[u] = '0;
      for (int c = 0; c < CARRIERS; c++) begin
        for (int p = 0; p < PASSES; p++) begin
          if (int'(issue[u].carrier) == c && int'(issue[u].pass) == p) begin
            for (int k = 0; k < EVEN; k++) even_in[u][k] = even_line[c][p][k];
            odd_in[u] = odd_line[c][p][ODD-1];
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

  always_ff @(posedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      if (issue[u].valid) begin
        for (int k = 0; k < EVEN; k++) begin
          taps[u][0][k] <= even_in[u][k].i;
          taps[u][1][k] <= even_in[u][k].q;
        end
        centre[u][0][0] <= odd_in[u].i;
        centre[u][1][0] <= odd_in[u].q;
      end

      for (int k = 0; k < 2; k++) begin
        // Symmetric pre-add
        for (int j = 0; j < FOLDS; j++)
        folded[u][k][j] <= DDC_FOLD_W'(taps[u][k][j]) + DDC_FOLD_W'(taps[u][k][EVEN-1-j]);
        centre[u][k][1] <= centre[u][k][0];

        // Multiply, and the centre tap with the rounding half as a shift
        for (int j = 0; j < FOLDS; j++) product[u][k][j] <= folded[u][k][j] * HB_COEFF[j];
        centre_term[u][k] <= (sum_t'(centre[u][k][1]) + sum_t'(1)) <<< (DDC_HB_SHIFT - 1);

        // Adder tree, two levels per stage
        for (int p = 0; p < PARTS; p++) begin
          part[u][k][p] <= (sum_t'(product[u][k][PART*p]) + sum_t'(product[u][k][PART*p+1])) +
              (sum_t'(product[u][k][PART*p+2]) + sum_t'(product[u][k][PART*p+3]));
        end
        centre_term_q[u][k] <= centre_term[u][k];
        total[u][k] <= (part[u][k][0] + part[u][k][1]) + (part[u][k][2] + centre_term_q[u][k]);
      end
    end
  end

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      unit_out[u] = tag[u][DDC_STAGES-1];
      unit_out[u].value.i = clip(total[u][0]);
      unit_out[u].value.q = clip(total[u][1]);
    end
  end

  // Line writes: pass 0 from the x3 engine, later passes from the units
  logic      write   [CARRIERS][PASSES];
  logic      to_even [CARRIERS][PASSES];
  dr_rx_iq_t incoming[CARRIERS][PASSES];

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      for (int p = 0; p < PASSES; p++) begin
        write[c][p] = 1'b0;
        to_even[c][p] = 1'b0;
        incoming[c][p] = '0;
      end
      for (int u = 0; u < DDC_X3_UNITS; u++) begin
        if (x3_result[u].valid && int'(x3_result[u].carrier) == c) begin
          write[c][0] = 1'b1;
          to_even[c][0] = x3_result[u].even;
          incoming[c][0] = x3_result[u].value;
        end
      end
      for (int u = 0; u < UNITS; u++) begin
        for (int p = 1; p < PASSES; p++) begin
          if (unit_out[u].valid && int'(unit_out[u].carrier) == c &&
              int'(unit_out[u].pass) == p - 1) begin
            write[c][p] = 1'b1;
            to_even[c][p] = unit_out[u].even;
            incoming[c][p] = unit_out[u].value;
          end
        end
      end
    end
  end

  // A quiet carrier takes zeros, because the value was read before its clear
  always_ff @(posedge clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      for (int p = 0; p < PASSES; p++) begin
        if (clear[c]) begin
          for (int k = 0; k < EVEN; k++) even_line[c][p][k] <= '0;
          for (int k = 0; k < ODD; k++) odd_line[c][p][k] <= '0;
        end else if (write[c][p] && to_even[c][p]) begin
          even_line[c][p][0] <= quiet[c] ? '0 : incoming[c][p];
          for (int k = 1; k < EVEN; k++) even_line[c][p][k] <= even_line[c][p][k-1];
        end else if (write[c][p]) begin
          odd_line[c][p][0] <= quiet[c] ? '0 : incoming[c][p];
          for (int k = 1; k < ODD; k++) odd_line[c][p][k] <= odd_line[c][p][k-1];
        end
      end
    end
  end

  // Output register, the last pass of the carrier's rate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        sample_valid[c] <= 1'b0;
        for (int u = 0; u < UNITS; u++) begin
          if (unit_out[u].valid && int'(unit_out[u].carrier) == c && unit_out[u].pass == final_pass(
                  rate[c]
              ))
            sample_valid[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      for (int u = 0; u < UNITS; u++) begin
        if (unit_out[u].valid && int'(unit_out[u].carrier) == c && unit_out[u].pass == final_pass(
                rate[c]
            ))
          sample[c] <= unit_out[u].value;
      end
    end
  end

`ifndef SYNTHESIS
  // Schedule slots never collide, and a carrier has one op per cycle at most
  logic [UNITS-1:0]                   issue_valid;
  logic [UNITS-1:0][DR_CARRIER_W-1:0] issue_carrier;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      issue_valid[u]   = issue[u].valid;
      issue_carrier[u] = issue[u].carrier;
    end
  end

  dr_ddc_schedule_check #(
      .UNITS   (UNITS),
      .CARRIERS(CARRIERS)
  ) u_schedule_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (issue_valid),
      .issue_carrier(issue_carrier)
  );

  for (genvar c = 0; c < CARRIERS; c++) begin : g_line_check
    a_lines_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear[c] |=> even_line[c][0][0] == '0 && odd_line[c][DDC_PASSES-1][ODD-1] == '0);
  end

  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) slot < SLOT_W'(SCHEDULE));
`endif

endmodule
