// DDC schedule, sizes and helpers
package dr_ddc_pkg;

  import dr_pkg::*;
  import dr_duc_pkg::SCHEDULE;
  import dr_duc_pkg::LEVELS;
  import dr_duc_pkg::LEVEL_3;
  import dr_duc_pkg::LEVEL_6;
  import dr_duc_pkg::CARRIER_OFFSET;

  // Half-band passes, numbered from the x3 output
  localparam int unsigned DDC_PASSES = 3;
  localparam int unsigned DDC_PASS_W = 2;

  // Engine sizes
  localparam int unsigned DDC_X3_UNITS = 3;
  localparam int unsigned DDC_X3_TAPS = 21;
  localparam int unsigned DDC_X3_FOLDS = 10;
  localparam int unsigned DDC_X3_HISTORY = 20;
  localparam int unsigned DDC_HB_EVEN = 24;
  localparam int unsigned DDC_HB_ODD = 12;
  localparam int unsigned DDC_HB_FOLDS = 12;
  localparam int unsigned DDC_STAGES = 5;

  // Widths and shifts
  localparam int unsigned DDC_WIDE_W = DR_RX_WIDE_W;
  localparam int unsigned DDC_FOLD_W = DDC_WIDE_W + 1;
  localparam int unsigned DDC_COEFF_W = 16;
  localparam int unsigned DDC_PRODUCT_W = DDC_FOLD_W + DDC_COEFF_W;
  localparam int unsigned DDC_SUM_W = DDC_PRODUCT_W + 2;
  localparam int unsigned DDC_MIX_SHIFT = 15;
  localparam int unsigned DDC_X3_SHIFT = 17;
  localparam int unsigned DDC_HB_SHIFT = 16;
  localparam int unsigned DDC_GAIN_SHIFT = 14;

  // Input cycle to the mixer output register
  localparam int unsigned DDC_MIX_LATENCY = 6;

  // Output queue, the presented beat included
  localparam int unsigned DDC_QUEUE_DEPTH = 9;

  // A start clears the contexts this many cycles later, when the first sample
  // of the run reaches the x3 history
  localparam int unsigned DDC_CLEAR_DELAY = DDC_MIX_LATENCY - 1;

  // Reference cycle to write cycle, the specified latency less two
  localparam int unsigned DDC_AGE_W = 6;
  localparam int unsigned DDC_WRITE_DELAY_122M88 = 20;
  localparam int unsigned DDC_WRITE_DELAY_61M44 = 28;
  localparam int unsigned DDC_WRITE_DELAY_30M72 = 39;

  typedef logic signed [DDC_WIDE_W-1:0] wide_t;

  typedef struct packed {
    logic                    valid;
    logic [DR_CARRIER_W-1:0] carrier;
    logic                    second;
  } x3_op_t;

  typedef x3_op_t [SCHEDULE-1:0][DDC_X3_UNITS-1:0] x3_table_t;

  // Result of an engine unit, written into a half-band line
  typedef struct packed {
    logic                    valid;
    logic [DR_CARRIER_W-1:0] carrier;
    logic [DDC_PASS_W-1:0]   pass;
    logic                    even;
    dr_rx_iq_t               value;
  } ddc_result_t;

  function automatic int unsigned write_delay(input dr_rate_e rate);
    case (rate)
      DR_RATE_30M72: return DDC_WRITE_DELAY_30M72;
      DR_RATE_61M44: return DDC_WRITE_DELAY_61M44;
      default: return DDC_WRITE_DELAY_122M88;
    endcase
  endfunction

  // Last half-band pass of each rate
  function automatic logic [DDC_PASS_W-1:0] final_pass(input dr_rate_e rate);
    case (rate)
      DR_RATE_30M72: return DDC_PASS_W'(2);
      DR_RATE_61M44: return DDC_PASS_W'(1);
      default: return DDC_PASS_W'(0);
    endcase
  endfunction

  // Local slot of a carrier, its schedule is carrier 0's shifted by its offset
  function automatic int unsigned local_slot(input int unsigned slot, input int unsigned carrier);
    return (slot + SCHEDULE - int'(CARRIER_OFFSET[carrier%DR_MAX_CARRIERS])) % SCHEDULE;
  endfunction

  // x3 outputs: the first of a carrier's pair ends on lane 0 at local slot 1
  // (mod 3), the second on lane 1 at local slot 2 (mod 3)
  function automatic x3_table_t build_x3_table();
    x3_table_t   table_out;
    int unsigned unit;
    table_out = '0;
    for (int unsigned slot = 0; slot < SCHEDULE; slot++) begin
      unit = 0;
      for (int unsigned carrier = 0; carrier < DR_MAX_CARRIERS; carrier++) begin
        for (int unsigned second = 0; second < 2; second++) begin
          if (local_slot(slot, carrier) % 3 == second + 1 && unit < DDC_X3_UNITS) begin
            table_out[slot][unit].valid   = 1'b1;
            table_out[slot][unit].carrier = DR_CARRIER_W'(carrier);
            table_out[slot][unit].second  = 1'(second);
            unit++;
          end
        end
      end
    end
    return table_out;
  endfunction

  // A half-band result goes to the even line of the next pass when the next
  // pass's op takes it as its newest input
  typedef logic [SCHEDULE-1:0] slot_mask_t;
  typedef slot_mask_t [LEVELS-1:0] level_masks_t;

  function automatic level_masks_t even_masks(input int unsigned carrier);
    level_masks_t masks = '0;
    for (int unsigned slot = 0; slot < SCHEDULE; slot++) begin
      masks[LEVEL_3][slot] = local_slot(slot, carrier) % 6 == 5;
      masks[LEVEL_6][slot] = local_slot(slot, carrier) == 1;
    end
    return masks;
  endfunction

endpackage
