// Wiener-Hammerstein power amplifier: input filter, Saleh AM/AM and AM/PM,
// output filter, all at the composite rate with full scale at 1.0
class dr_pa_model;
  dr_complex_t       input_taps    [$];
  dr_complex_t       output_taps   [$];
  real               am_am_alpha        = 1.0;
  real               am_am_beta         = 0.6;
  real               am_pm_alpha        = 0.35;
  real               am_pm_beta         = 0.6;

  local dr_complex_t input_history [$];
  local dr_complex_t output_history[$];

  // Each path gets its own slightly different amplifier
  function new(int path = 0);
    real spread = 0.02 * path;
    input_taps = '{
        dr_complex(0.93),
        dr_complex(0.10 + spread, -0.05),
        dr_complex(-0.04, 0.02 + spread)
    };
    output_taps = '{dr_complex(0.96), dr_complex(-0.07, 0.04), dr_complex(0.02 - spread, -0.01)};
    am_am_beta += spread;
    am_pm_alpha -= spread;
    reset();
  endfunction

  function void reset();
    input_history.delete();
    output_history.delete();
    foreach (input_taps[k]) input_history.push_back(dr_complex(0.0));
    foreach (output_taps[k]) output_history.push_back(dr_complex(0.0));
  endfunction

  // Static nonlinearity of the middle block
  function dr_complex_t saleh(dr_complex_t u);
    real r = dr_cabs(u);
    real angle = $atan2(u.im, u.re);
    real magnitude = am_am_alpha * r / (1.0 + am_am_beta * r * r);
    real shift = am_pm_alpha * r * r / (1.0 + am_pm_beta * r * r);
    return dr_polar(magnitude, angle + shift);
  endfunction

  function dr_complex_t step(dr_complex_t x);
    void'(input_history.pop_back());
    input_history.push_front(x);
    void'(output_history.pop_back());
    output_history.push_front(saleh(dr_fir(input_taps, input_history)));
    return dr_fir(output_taps, output_history);
  endfunction

  // Parameters as "name value" lines, for the NumPy check
  function void write_parameters(int file);
    foreach (input_taps[k])
    $fdisplay(file, "input_tap%0d %.17g %.17g", k, input_taps[k].re, input_taps[k].im);
    foreach (output_taps[k])
    $fdisplay(file, "output_tap%0d %.17g %.17g", k, output_taps[k].re, output_taps[k].im);
    $fdisplay(file, "am_am %.17g %.17g", am_am_alpha, am_am_beta);
    $fdisplay(file, "am_pm %.17g %.17g", am_pm_alpha, am_pm_beta);
  endfunction
endclass
