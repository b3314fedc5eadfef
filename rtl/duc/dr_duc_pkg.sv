// DUC schedule, sizes and helpers
package dr_duc_pkg;

  import dr_pkg::*;

  localparam int unsigned SCHEDULE = 12;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned UNITS = 3;

  // Half-band levels by the period of their input in cycles
  localparam int unsigned LEVELS = 3;
  localparam int unsigned LEVEL_12 = 0;
  localparam int unsigned LEVEL_6 = 1;
  localparam int unsigned LEVEL_3 = 2;

  // Carrier FIFO
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_AW = 3;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned PREFILL = 4;
  localparam int unsigned CLEAR_CYCLES = 12;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned DEBT_W = 8;

  // Filter sizes
  localparam int unsigned HB_CONTEXT = 23;
  localparam int unsigned X3_CONTEXT = 8;

  // Wide products and sums
  localparam int unsigned PREADD_W = DR_SAMPLE_W + 1;
  localparam int unsigned HB_PRODUCT_W = PREADD_W + 16;
  localparam int unsigned HB_SUM_W = HB_PRODUCT_W + 4;
  localparam int unsigned X3_PRODUCT_W = DR_SAMPLE_W + 16;
  localparam int unsigned X3_SUM_W = X3_PRODUCT_W + 3;
  localparam int unsigned MIX_W = DR_SAMPLE_W + 1;
  localparam int unsigned COMBINE_W = MIX_W + 2;

  // Cycles from the tap select of the x3 filter to the mixer round stage
  localparam int unsigned MIX_BUDGET = 4;

  // Level-12 slot of each carrier, every other slot follows from it
  localparam logic [SLOT_W-1:0] CARRIER_OFFSET[DR_MAX_CARRIERS] = '{4'd3, 4'd4, 4'd5, 4'd7};

  typedef logic signed [DR_SAMPLE_W-1:0] sample_t;

  function automatic int unsigned first_level(input dr_rate_e rate);
    case (rate)
      DR_RATE_30M72: return LEVEL_12;
      DR_RATE_61M44: return LEVEL_6;
      default: return LEVEL_3;
    endcase
  endfunction

  function automatic int unsigned wrap(input int unsigned value, input int unsigned period);
    return value % period;
  endfunction

  function automatic logic is_op_slot(input int unsigned slot, input int unsigned carrier,
                                      input int unsigned level);
    int unsigned offset = int'(CARRIER_OFFSET[carrier%DR_MAX_CARRIERS]);
    case (level)
      LEVEL_12: return slot == offset;
      LEVEL_6:  return wrap(slot, 6) == wrap(offset + 1, 6);
      default:  return wrap(slot, 3) == wrap(offset + 2, 3);
    endcase
  endfunction

  // The first level runs three cycles after the pull, once the gain is applied
  function automatic logic is_pull_slot(input int unsigned slot, input int unsigned carrier,
                                        input dr_rate_e rate);
    return is_op_slot(wrap(slot + 3, SCHEDULE), carrier, first_level(rate));
  endfunction

  // Which element of the upper level's output pair an op reads
  function automatic logic reads_second(input int unsigned slot, input int unsigned carrier,
                                        input int unsigned level);
    int unsigned offset = int'(CARRIER_OFFSET[carrier%DR_MAX_CARRIERS]);
    logic        second = wrap(slot, 6) != wrap(offset + 2, 6);
    if (level == LEVEL_6) second = slot != wrap(offset + 7, SCHEDULE);
    return second;
  endfunction

  // x3 filter phase: 0 in the cycle after the pair arrives
  function automatic int unsigned x3_phase(input int unsigned slot, input int unsigned carrier);
    return wrap(slot + SCHEDULE - int'(CARRIER_OFFSET[carrier%DR_MAX_CARRIERS]), 3);
  endfunction

  // Slot decodes as constant masks, so no modulo is built on the counter
  typedef logic [SCHEDULE-1:0] slot_mask_t;
  typedef slot_mask_t [LEVELS-1:0] level_masks_t;
  typedef slot_mask_t [2:0] rate_masks_t;

  function automatic level_masks_t op_masks(input int unsigned carrier);
    level_masks_t masks = '0;
    for (int unsigned level = 0; level < LEVELS; level++)
    for (int unsigned slot = 0; slot < SCHEDULE; slot++)
    masks[level][slot] = is_op_slot(slot, carrier, level);
    return masks;
  endfunction

  function automatic level_masks_t second_masks(input int unsigned carrier);
    level_masks_t masks = '0;
    for (int unsigned level = 0; level < LEVELS; level++)
    for (int unsigned slot = 0; slot < SCHEDULE; slot++)
    masks[level][slot] = reads_second(slot, carrier, level);
    return masks;
  endfunction

  function automatic rate_masks_t pull_masks(input int unsigned carrier);
    rate_masks_t masks = '0;
    for (int unsigned slot = 0; slot < SCHEDULE; slot++) begin
      masks[DR_RATE_122M88][slot] = is_pull_slot(slot, carrier, DR_RATE_122M88);
      masks[DR_RATE_61M44][slot]  = is_pull_slot(slot, carrier, DR_RATE_61M44);
      masks[DR_RATE_30M72][slot]  = is_pull_slot(slot, carrier, DR_RATE_30M72);
    end
    return masks;
  endfunction

  // x3 phases 0 and 1 as masks, phase 2 is the cycle of the history shift
  function automatic rate_masks_t x3_masks(input int unsigned carrier);
    rate_masks_t masks = '0;
    for (int unsigned slot = 0; slot < SCHEDULE; slot++)
    masks[x3_phase(slot, carrier)][slot] = 1'b1;
    return masks;
  endfunction

  // Half-band unit assignment: ops of a slot fill the units in level order
  typedef struct packed {
    logic                    valid;
    logic [DR_CARRIER_W-1:0] carrier;
    logic [1:0]              level;
  } unit_op_t;

  typedef unit_op_t [SCHEDULE-1:0][UNITS-1:0] unit_table_t;

  function automatic unit_table_t build_unit_table();
    unit_table_t table_out;
    int unsigned unit;
    table_out = '0;
    for (int unsigned slot = 0; slot < SCHEDULE; slot++) begin
      unit = 0;
      for (int unsigned level = 0; level < LEVELS; level++) begin
        for (int unsigned carrier = 0; carrier < DR_MAX_CARRIERS; carrier++) begin
          if (is_op_slot(slot, carrier, level) && unit < UNITS) begin
            table_out[slot][unit].valid   = 1'b1;
            table_out[slot][unit].carrier = DR_CARRIER_W'(carrier);
            table_out[slot][unit].level   = 2'(level);
            unit++;
          end
        end
      end
    end
    return table_out;
  endfunction

endpackage
