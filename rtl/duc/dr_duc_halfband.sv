// Time-shared half-band interpolator for every pass of every carrier
//
// Three identical units each take one operation per cycle from a fixed
// 12-slot table, so every carrier owns the same slots whatever the other
// carriers do. An operation shifts one sample into the history of its carrier
// and level and, six cycles later, leaves the output pair (filtered sample,
// then the delayed centre sample) in that level's hold register.
module dr_duc_halfband
  import dr_pkg::*;
  import dr_duc_pkg::*;
  import dr_duc_tables_pkg::*;
#(
    parameter int unsigned CARRIERS = DR_MAX_CARRIERS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic     [  SLOT_W-1:0]      slot,
    input  dr_rate_e [CARRIERS-1:0]      rate,
    input  logic     [CARRIERS-1:0]      clear,
    input  dr_iq_t   [CARRIERS-1:0]      sample,
    output dr_iq_t   [CARRIERS-1:0][1:0] pair
);

  localparam int unsigned TAPS = HB_TAPS;
  localparam int unsigned HALF = TAPS / 2;
  localparam int unsigned PART = 4;
  localparam int unsigned PARTS = HALF / PART;
  localparam int unsigned STAGES = 5;
  localparam unit_table_t UNIT_TABLE = build_unit_table();
  localparam level_masks_t OP_MASKS[DR_MAX_CARRIERS] = '{
      op_masks(0),
      op_masks(1),
      op_masks(2),
      op_masks(3)
  };
  localparam level_masks_t SECOND_MASKS[DR_MAX_CARRIERS] = '{
      second_masks(0),
      second_masks(1),
      second_masks(2),
      second_masks(3)
  };

  typedef logic signed [PREADD_W-1:0] preadd_t;
  typedef logic signed [HB_PRODUCT_W-1:0] product_t;
  typedef logic signed [HB_SUM_W-1:0] sum_t;

  typedef struct packed {
    logic                    valid;
    logic [DR_CARRIER_W-1:0] carrier;
    logic [1:0]              level;
  } tag_t;

  dr_iq_t history[CARRIERS][LEVELS][HB_CONTEXT];
  dr_iq_t hold[CARRIERS][LEVELS][2];
  dr_iq_t level_in[CARRIERS][LEVELS];
  logic issue[CARRIERS][LEVELS];

  // Level inputs and history shift
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      for (int l = 0; l < LEVELS; l++) begin
        issue[c][l] = OP_MASKS[c][l][slot];
        if (l == int'(first_level(rate[c]))) level_in[c][l] = sample[c];
        else if (l > int'(first_level(rate[c])))
          level_in[c][l] = hold[c][l-1][SECOND_MASKS[c][l][slot]];
        else level_in[c][l] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      for (int l = 0; l < LEVELS; l++) begin
        if (clear[c]) begin
          for (int k = 0; k < HB_CONTEXT; k++) history[c][l][k] <= '0;
        end else if (issue[c][l]) begin
          history[c][l][0] <= level_in[c][l];
          for (int k = 1; k < HB_CONTEXT; k++) history[c][l][k] <= history[c][l][k-1];
        end
      end
    end
  end

  // Units
  tag_t     tag      [UNITS] [STAGES];
  dr_iq_t   taps     [UNITS] [  TAPS];
  dr_iq_t   centre   [UNITS] [STAGES];
  preadd_t  folded_i [UNITS] [  HALF];
  preadd_t  folded_q [UNITS] [  HALF];
  product_t product_i[UNITS] [  HALF];
  product_t product_q[UNITS] [  HALF];
  sum_t     part_i   [UNITS] [ PARTS];
  sum_t     part_q   [UNITS] [ PARTS];
  sum_t     total_i  [UNITS];
  sum_t     total_q  [UNITS];
  tag_t     issue_tag[UNITS];

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      issue_tag[u].valid = UNIT_TABLE[slot][u].valid &&
          int'(UNIT_TABLE[slot][u].carrier) < CARRIERS;
      issue_tag[u].carrier = UNIT_TABLE[slot][u].carrier;
      issue_tag[u].level = UNIT_TABLE[slot][u].level;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int u = 0; u < UNITS; u++) for (int s = 0; s < STAGES; s++) tag[u][s] <= '0;
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        tag[u][0] <= issue_tag[u];
        for (int s = 1; s < STAGES; s++) tag[u][s] <= tag[u][s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      // Tap select
      if (issue_tag[u].valid) begin
        taps[u][0] <= level_in[issue_tag[u].carrier][issue_tag[u].level];
        for (int k = 1; k < TAPS; k++)
        taps[u][k] <= history[issue_tag[u].carrier][issue_tag[u].level][k-1];
        centre[u][0] <= history[issue_tag[u].carrier][issue_tag[u].level][HB_DELAY-1];
      end

      // Symmetric pre-add
      for (int j = 0; j < HALF; j++) begin
        folded_i[u][j] <= PREADD_W'(taps[u][j].i) + PREADD_W'(taps[u][TAPS-1-j].i);
        folded_q[u][j] <= PREADD_W'(taps[u][j].q) + PREADD_W'(taps[u][TAPS-1-j].q);
      end

      // Multiply
      for (int j = 0; j < HALF; j++) begin
        product_i[u][j] <= folded_i[u][j] * HB_COEFF[j];
        product_q[u][j] <= folded_q[u][j] * HB_COEFF[j];
      end

      // Adder tree, two levels per stage
      for (int p = 0; p < PARTS; p++) begin
        part_i[u][p] <= (sum_t'(product_i[u][PART*p]) + sum_t'(product_i[u][PART*p+1])) +
            (sum_t'(product_i[u][PART*p+2]) + sum_t'(product_i[u][PART*p+3]));
        part_q[u][p] <= (sum_t'(product_q[u][PART*p]) + sum_t'(product_q[u][PART*p+1])) +
            (sum_t'(product_q[u][PART*p+2]) + sum_t'(product_q[u][PART*p+3]));
      end
      total_i[u] <= (part_i[u][0] + part_i[u][1]) + (part_i[u][2] + (sum_t'(1) <<< (HB_SHIFT - 1)));
      total_q[u] <= (part_q[u][0] + part_q[u][1]) + (part_q[u][2] + (sum_t'(1) <<< (HB_SHIFT - 1)));

      for (int s = 1; s < STAGES; s++) centre[u][s] <= centre[u][s-1];
    end
  end

  // Hold registers, written by the round stage of whichever unit ran the op
  always_ff @(posedge clk) begin
    for (int c = 0; c < CARRIERS; c++) begin
      for (int l = 0; l < LEVELS; l++) begin
        if (clear[c]) begin
          hold[c][l][0] <= '0;
          hold[c][l][1] <= '0;
        end else begin
          for (int u = 0; u < UNITS; u++) begin
            if (tag[u][STAGES-1].valid && int'(tag[u][STAGES-1].carrier) == c &&
                int'(tag[u][STAGES-1].level) == l) begin
              hold[c][l][0].i <= dr_saturate(64'(total_i[u]) >>> HB_SHIFT);
              hold[c][l][0].q <= dr_saturate(64'(total_q[u]) >>> HB_SHIFT);
              hold[c][l][1]   <= centre[u][STAGES-1];
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      pair[c][0] = hold[c][LEVEL_3][0];
      pair[c][1] = hold[c][LEVEL_3][1];
    end
  end

`ifndef SYNTHESIS
  // Schedule slots never collide
  logic [3:0] ops_now;
  logic [3:0] units_now;
  always_comb begin
    ops_now   = '0;
    units_now = '0;
    for (int c = 0; c < CARRIERS; c++) for (int l = 0; l < LEVELS; l++) ops_now += 4'(issue[c][l]);
    for (int u = 0; u < UNITS; u++) units_now += 4'(issue_tag[u].valid);
  end

  a_slots_fit :
  assert property (@(posedge clk) disable iff (!rst_n) ops_now == units_now);
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) slot < SLOT_W'(SCHEDULE));
`endif

endmodule
