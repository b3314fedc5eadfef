// Fixed-point helpers shared by the unit models
class dr_model_math;

  static function longint round_shift(longint value, int shift);
    if (shift <= 0) return value <<< (-shift);
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  static function longint saturate(longint value, int width);
    longint high;
    longint low;
    high = (64'sd1 <<< (width - 1)) - 1;
    low = -(64'sd1 <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  static function bit saturates(longint value, int width);
    return value != saturate(value, width);
  endfunction

  static function longint sat16(longint value);
    return saturate(value, 16);
  endfunction

  static function longint power(dr_iq_t sample);
    longint re;
    longint im;
    re = longint'(sample.i);
    im = longint'(sample.q);
    return re * re + im * im;
  endfunction

  static function dr_iq_t make_iq(longint re, longint im);
    dr_iq_t sample;
    sample.i = dr_real_t'(re);
    sample.q = dr_real_t'(im);
    return sample;
  endfunction

  // Reciprocal square root as dr_rsqrt defines it: P' = P * 4^s in
  // [2^30, 2^32) and Y the largest integer with Y^2 * P' <= 2^76.
  static function void rsqrt(input logic [31:0] p, output logic [23:0] y, output logic [3:0] s,
                             output bit zero);
    logic [127:0] scaled;
    logic [127:0] limit;
    logic [127:0] trial;
    logic [24:0] candidate;
    zero = (p == 0);
    s = 0;
    if (zero) begin
      y = 24'h800000;
      return;
    end
    scaled = 128'(p);
    while (scaled < (128'd1 << 30)) begin
      scaled = scaled << 2;
      s = s + 1;
    end
    limit = 128'd1 << 76;
    candidate = 0;
    for (int b = 23; b >= 0; b--) begin
      trial = 128'(candidate | (25'd1 << b));
      if (trial * trial * scaled <= limit) candidate = candidate | (25'd1 << b);
    end
    y = candidate[23:0];
  endfunction

endclass
