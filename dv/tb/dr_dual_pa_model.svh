// Dual-band power amplifier and its two observation receivers' band filters
class dr_dual_pa_model;
  localparam int unsigned RATIO = 4;
  localparam int unsigned OFFSET_STEPS = 3;
  localparam int unsigned OFFSET_PERIOD = 16;
  localparam int unsigned FILTER_TAPS = 72;
  localparam int unsigned PHASE_TAPS = FILTER_TAPS / RATIO;
  localparam real FILTER_BETA = 8.0;
  localparam real FILTER_CUTOFF = 0.5 / RATIO;
  localparam int unsigned BESSEL_TERMS = 40;
  localparam int unsigned MEMORY_TAPS = 3;
  localparam int unsigned MEMORY_SPAN = RATIO * (MEMORY_TAPS - 1) + 1;
  localparam real PI = 3.14159265358979323846;

  real               filter_taps          [  FILTER_TAPS];
  dr_complex_t       rotation             [OFFSET_PERIOD];
  dr_complex_t       input_taps           [  MEMORY_TAPS];
  dr_complex_t       output_taps          [  MEMORY_TAPS];

  // Saleh nonlinearity
  real               am_am_alpha                                           = 1.0;
  real               am_am_beta                                            = 0.6;
  real               am_pm_alpha                                           = 0.35;
  real               am_pm_beta                                            = 0.6;

  // Delay lines are written twice, at i and i + length, so that every read
  // window is one contiguous run without a wrap
  local dr_complex_t band_line            [            2] [ 2*PHASE_TAPS];
  local dr_complex_t amplifier_input_line [2*MEMORY_SPAN];
  local dr_complex_t amplifier_output_line[2*MEMORY_SPAN];
  local dr_complex_t receiver_line        [            2] [2*FILTER_TAPS];
  local int unsigned band_position;
  local int unsigned memory_position;
  local int unsigned receiver_position;
  local int unsigned composite_phase;

  function new(int pair = 0);
    real spread = 0.02 * pair;
    input_taps  = '{dr_complex(0.93), dr_complex(0.10 + spread, -0.05), dr_complex(-0.04, 0.02)};
    output_taps = '{dr_complex(0.96), dr_complex(-0.07, 0.04), dr_complex(0.02 - spread, -0.01)};
    am_am_beta += spread;
    am_pm_alpha -= spread;
    design_filter();
    for (int n = 0; n < OFFSET_PERIOD; n++) begin
      real angle = 2.0 * PI * OFFSET_STEPS * n / OFFSET_PERIOD;
      rotation[n] = dr_complex($cos(angle), $sin(angle));
    end
    reset();
  endfunction

  function void reset();
    foreach (band_line[b, k]) band_line[b][k] = dr_complex(0.0);
    foreach (amplifier_input_line[k]) amplifier_input_line[k] = dr_complex(0.0);
    foreach (amplifier_output_line[k]) amplifier_output_line[k] = dr_complex(0.0);
    foreach (receiver_line[b, k]) receiver_line[b][k] = dr_complex(0.0);
    band_position = 0;
    memory_position = 0;
    receiver_position = 0;
    composite_phase = 0;
  endfunction

  static function real bessel_i0(real x);
    real term = 1.0;
    real total = 1.0;
    for (int j = 1; j < BESSEL_TERMS; j++) begin
      term *= (x / (2.0 * j)) * (x / (2.0 * j));
      total += term;
    end
    return total;
  endfunction

  // Kaiser-windowed sinc with unit DC gain, the interpolators' and the
  // receivers' prototype
  function void design_filter();
    real centre = (FILTER_TAPS - 1) / 2.0;
    real sum = 0.0;
    for (int k = 0; k < FILTER_TAPS; k++) begin
      real t = k - centre;
      real ratio = 2.0 * k / (FILTER_TAPS - 1) - 1.0;
      real window = bessel_i0(FILTER_BETA * $sqrt(1.0 - ratio * ratio)) / bessel_i0(FILTER_BETA);
      real angle = 2.0 * PI * FILTER_CUTOFF * t;
      filter_taps[k] = 2.0 * FILTER_CUTOFF * window * (t != 0.0 ? $sin(angle) / angle : 1.0);
    end
    foreach (filter_taps[k]) sum += filter_taps[k];
    foreach (filter_taps[k]) filter_taps[k] /= sum;
  endfunction

  function dr_complex_t saleh(dr_complex_t v);
    real power = v.re * v.re + v.im * v.im;
    real gain = am_am_alpha / (1.0 + am_am_beta * power);
    real shift = am_pm_alpha * power / (1.0 + am_pm_beta * power);
    return dr_cmul(dr_cscale(v, gain), dr_complex($cos(shift), $sin(shift)));
  endfunction

  local function dr_complex_t memory(const ref dr_complex_t taps[MEMORY_TAPS],
                                     const ref dr_complex_t line[2*MEMORY_SPAN]);
    dr_complex_t sum = dr_complex(0.0);
    for (int t = 0; t < MEMORY_TAPS; t++)
    sum = dr_cadd(sum, dr_cmul(taps[t], line[memory_position+RATIO*t]));
    return sum;
  endfunction

  // One amplifier sample at the composite rate
  local function void composite_step(dr_complex_t a, dr_complex_t b);
    dr_complex_t turn = rotation[composite_phase];
    dr_complex_t back = dr_complex(turn.re, -turn.im);
    dr_complex_t mixed = dr_cadd(dr_cmul(a, back), dr_cmul(b, turn));
    dr_complex_t z;

    memory_position = memory_position == 0 ? MEMORY_SPAN - 1 : memory_position - 1;
    amplifier_input_line[memory_position] = mixed;
    amplifier_input_line[memory_position+MEMORY_SPAN] = mixed;
    amplifier_output_line[memory_position] = saleh(memory(input_taps, amplifier_input_line));
    amplifier_output_line[memory_position+MEMORY_SPAN] = amplifier_output_line[memory_position];
    z = memory(output_taps, amplifier_output_line);

    receiver_position = receiver_position == 0 ? FILTER_TAPS - 1 : receiver_position - 1;
    receiver_line[0][receiver_position] = dr_cmul(z, turn);
    receiver_line[1][receiver_position] = dr_cmul(z, back);
    receiver_line[0][receiver_position+FILTER_TAPS] = receiver_line[0][receiver_position];
    receiver_line[1][receiver_position+FILTER_TAPS] = receiver_line[1][receiver_position];
    composite_phase = (composite_phase + 1) % OFFSET_PERIOD;
  endfunction

  // One sample of each band in, one sample of each receiver out, all at the
  // band rate with full scale at 1.0. Receiver 0 returns band A.
  function void step(dr_complex_t band_a, dr_complex_t band_b, output dr_complex_t observed_a,
                     output dr_complex_t observed_b);
    band_position = band_position == 0 ? PHASE_TAPS - 1 : band_position - 1;
    band_line[0][band_position] = band_a;
    band_line[1][band_position] = band_b;
    band_line[0][band_position+PHASE_TAPS] = band_a;
    band_line[1][band_position+PHASE_TAPS] = band_b;

    // Polyphase interpolation, gain RATIO to keep the band level
    for (int phase = 0; phase < RATIO; phase++) begin
      dr_complex_t interpolated[2];
      for (int b = 0; b < 2; b++) begin
        interpolated[b] = dr_complex(0.0);
        for (int q = 0; q < PHASE_TAPS; q++)
        interpolated[b] = dr_cadd(
            interpolated[b],
            dr_cscale(
                band_line[b][band_position+q], RATIO * filter_taps[RATIO*q+phase])
        );
      end
      composite_step(interpolated[0], interpolated[1]);
    end

    // Decimation, one output per receiver from the newest composite sample
    observed_a = dr_complex(0.0);
    observed_b = dr_complex(0.0);
    for (int k = 0; k < FILTER_TAPS; k++) begin
      observed_a =
          dr_cadd(observed_a, dr_cscale(receiver_line[0][receiver_position+k], filter_taps[k]));
      observed_b =
          dr_cadd(observed_b, dr_cscale(receiver_line[1][receiver_position+k], filter_taps[k]));
    end
  endfunction

  // Parameters as "name value" lines, for the NumPy twin
  function void write_parameters(int file);
    $fdisplay(file, "ratio %0d", RATIO);
    $fdisplay(file, "offset %0d %0d", OFFSET_STEPS, OFFSET_PERIOD);
    foreach (filter_taps[k]) $fdisplay(file, "filter_tap%0d %.17g", k, filter_taps[k]);
    foreach (input_taps[k])
    $fdisplay(file, "input_tap%0d %.17g %.17g", k, input_taps[k].re, input_taps[k].im);
    foreach (output_taps[k])
    $fdisplay(file, "output_tap%0d %.17g %.17g", k, output_taps[k].re, output_taps[k].im);
    $fdisplay(file, "am_am %.17g %.17g", am_am_alpha, am_am_beta);
    $fdisplay(file, "am_pm %.17g %.17g", am_pm_alpha, am_pm_beta);
  endfunction
endclass
