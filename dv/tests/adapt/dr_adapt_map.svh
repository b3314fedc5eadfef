// Adaptation engine registers and the solver float format

class dr_adapt_map;
  localparam bit [17:0] ADAPT_CTRL = 18'h09000;
  localparam bit [17:0] ADAPT_STATUS = 18'h09004;
  localparam bit [17:0] ADAPT_STEP = 18'h09008;
  localparam bit [17:0] SOLVE_RHO = 18'h0900C;
  localparam bit [17:0] SOLVE_FLOOR = 18'h09010;
  localparam bit [17:0] CAP_LENGTH = 18'h09014;
  localparam bit [17:0] CAP_TRIGGER = 18'h09018;
  localparam bit [17:0] CAP_LOOP_DELAY = 18'h0901C;
  localparam bit [17:0] CAP_POWER_FLOOR = 18'h09020;
  localparam bit [17:0] CAP_RETRIES = 18'h09024;
  localparam bit [17:0] SWITCH_SETTLE = 18'h09028;
  localparam bit [17:0] NMSE_MARGIN = 18'h0902C;
  localparam bit [17:0] NMSE_CEILING = 18'h09030;
  localparam bit [17:0] NMSE_TARGET = 18'h09034;
  localparam bit [17:0] CONVERGE_COUNT = 18'h09038;
  localparam bit [17:0] TRACK_INTERVAL = 18'h0903C;
  localparam bit [17:0] SOLVE_CYCLES = 18'h09040;
  localparam bit [17:0] ITER_CYCLES = 18'h09044;
  localparam bit [17:0] ADAPT_LAST_REJECT = 18'h09048;
  localparam bit [17:0] CNT_EVENT = 18'h09080;
  localparam bit [17:0] COEFF_ADDR = 18'h09400;
  localparam bit [17:0] COEFF_RE = 18'h09404;
  localparam bit [17:0] COEFF_IM = 18'h09408;
  localparam bit [17:0] COEFF_LOAD = 18'h0940C;

  // Path blocks at 0x09100 + 0x40 * p
  localparam bit [17:0] PATH_BASE = 18'h09100;
  localparam bit [17:0] PATH_STRIDE = 18'h00040;
  localparam bit [17:0] ADAPT_BRANCH = 18'h00;
  localparam bit [17:0] ADAPT_SAMPLE_DELAY = 18'h04;
  localparam bit [17:0] ADAPT_BIN_DELAY = 18'h08;
  localparam bit [17:0] ADAPT_ORDER = 18'h0C;
  localparam bit [17:0] PATH_NMSE = 18'h10;
  localparam bit [17:0] PATH_REF_GAIN = 18'h14;
  localparam bit [17:0] PATH_ADAPT_STATUS = 18'h18;
  localparam bit [17:0] CNT_ITER = 18'h1C;
  localparam bit [17:0] CNT_DIVERGE = 18'h20;
  localparam bit [17:0] CNT_CAP_REJECT = 18'h24;
  localparam bit [17:0] CNT_SOLVE_FAIL = 18'h28;

  localparam bit [17:0] REF_BUFFER = 18'h10000;
  localparam bit [17:0] OBS_BUFFER = 18'h18000;

  // Loop events, bit 16 + e of IRQ_STATUS and CNT_EVENT[e]
  localparam int unsigned EVENT_DIVERGED = 0;
  localparam int unsigned EVENT_IDENTITY = 1;
  localparam int unsigned EVENT_SOLVE_FAILED = 2;
  localparam int unsigned EVENT_RETRIES_EXHAUSTED = 3;
  localparam int unsigned EVENT_CONVERGED = 4;
  localparam int unsigned EVENT_ITER_DONE = 5;
  localparam int unsigned EVENT_CAP_REJECTED = 6;
  localparam int unsigned EVENT_ROLLED_BACK = 7;
  localparam int unsigned IRQ_ADAPT_SHIFT = 16;

  // ADAPT_STATUS phases
  localparam int unsigned PHASE_IDLE = 0;
  localparam int unsigned PHASE_CAPTURE = 2;
  localparam int unsigned PHASE_SOLVE = 5;
  localparam int unsigned PHASE_UPDATE = 6;

  static function bit [17:0] path_reg(bit [17:0] offset, int path);
    return PATH_BASE + PATH_STRIDE * path + offset;
  endfunction

  // dr_float_t from a real, rounded to nearest. Below the smallest normal
  // the result is zero, above the largest it saturates.
  static function bit [31:0] to_float(real value);
    bit sign;
    int exponent;
    real magnitude;
    longint significand;
    if (value == 0.0) return 0;
    sign = value < 0.0;
    magnitude = sign ? -value : value;
    exponent = 0;
    while (magnitude >= 2.0) begin
      magnitude /= 2.0;
      exponent++;
    end
    while (magnitude < 1.0) begin
      magnitude *= 2.0;
      exponent--;
    end
    significand = longint'(magnitude * 8388608.0);
    if (significand >= 64'd16777216) begin
      significand /= 2;
      exponent++;
    end
    exponent += 127;
    if (exponent < 1) return 0;
    if (exponent > 255) return {sign, 8'hff, 23'h7fffff};
    return {sign, 8'(exponent), 23'(significand)};
  endfunction

  static function real from_float(bit [31:0] bits);
    real value;
    int  exponent;
    if (bits[30:23] == 0) return 0.0;
    value = 1.0 + real'(bits[22:0]) / 8388608.0;
    exponent = int'(bits[30:23]) - 127;
    while (exponent > 0) begin
      value *= 2.0;
      exponent--;
    end
    while (exponent < 0) begin
      value /= 2.0;
      exponent++;
    end
    return bits[31] ? -value : value;
  endfunction

  static function real to_db(real ratio);
    if (ratio <= 0.0) return -999.0;
    return 10.0 * $log10(ratio);
  endfunction
endclass
