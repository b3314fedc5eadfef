// Dual-band amplifier model, written out for dv/py/dual.py
class tb_models_dual_test extends dr_test_base;
  localparam int unsigned SAMPLES = 4096;
  localparam int unsigned STAGE = 1024;
  localparam int unsigned SETTLE = 48;
  localparam real PI = 3.14159265358979323846;

  // Band sample as a port code pair, so the record holds what a DAC would see
  static function dr_complex_t code_of(dr_complex_t x, output int i_code, output int q_code);
    i_code = int'(x.re * 32768.0);
    q_code = int'(x.im * 32768.0);
    if (i_code > 32767) i_code = 32767;
    if (i_code < -32768) i_code = -32768;
    if (q_code > 32767) q_code = 32767;
    if (q_code < -32768) q_code = -32768;
    return dr_complex(i_code / 32768.0, q_code / 32768.0);
  endfunction

  static function real power(dr_complex_t x);
    return x.re * x.re + x.im * x.im;
  endfunction

  virtual task run();
    dr_dual_pa_model amplifier = new();
    string folder = ".";
    int data_file;
    int parameter_file;
    real input_power[4];
    real output_power[4];
    real leakage_power = 0.0;
    real alone_power;
    real gain[4];

    void'($value$plusargs("MODEL_DIR=%s", folder));
    data_file = $fopen({folder, "/dual.txt"}, "w");
    parameter_file = $fopen({folder, "/dual_setup.txt"}, "w");
    if (data_file == 0 || parameter_file == 0) $fatal(1, "cannot write to %s", folder);
    amplifier.write_parameters(parameter_file);
    $fclose(parameter_file);

    // Four stages of band A two-tone drive: small with band B off, small
    // with band B strong, then band A alone at medium and at full drive
    foreach (input_power[s]) begin
      input_power[s]  = 0.0;
      output_power[s] = 0.0;
    end
    for (int n = 0; n < SAMPLES; n++) begin
      int stage = n / STAGE;
      real level_a = stage < 2 ? 0.05 : (stage == 2 ? 0.25 : 0.6);
      real level_b = stage == 1 ? 0.45 : 0.0;
      dr_complex_t tone_a = dr_cadd(
          dr_polar(level_a, 2.0 * PI * 0.013 * n), dr_polar(level_a, 2.0 * PI * -0.027 * n + 0.4)
      );
      dr_complex_t tone_b = dr_polar(level_b, 2.0 * PI * 0.021 * n + 1.1);
      dr_complex_t band_a;
      dr_complex_t band_b;
      dr_complex_t observed_a;
      dr_complex_t observed_b;
      int codes[4];

      band_a = code_of(tone_a, codes[0], codes[1]);
      band_b = code_of(tone_b, codes[2], codes[3]);
      amplifier.step(band_a, band_b, observed_a, observed_b);
      $fdisplay(data_file, "%0d %0d %0d %0d %.17g %.17g %.17g %.17g", codes[0], codes[1], codes[2],
                codes[3], observed_a.re, observed_a.im, observed_b.re, observed_b.im);
      if (n % STAGE >= SETTLE) begin
        input_power[stage] += power(band_a);
        output_power[stage] += power(observed_a);
        if (stage != 1) leakage_power += power(observed_b);
      end
    end
    $fclose(data_file);

    foreach (gain[s]) gain[s] = $sqrt(output_power[s] / input_power[s]);
    info($sformatf(
         "band A gain %.4f alone, %.4f beside band B, %.4f and %.4f at higher drive",
         gain[0],
         gain[1],
         gain[2],
         gain[3]
         ));
    alone_power = output_power[0] + output_power[2] + output_power[3];
    info($sformatf(
         "receiver 1 sees %.1f dB of band A while band B is off",
         10.0 * $log10(
             leakage_power / alone_power + 1e-30
         )
         ));

    // Band B must compress band A through the shared amplifier, band A must
    // compress on its own, and receiver 1 must not see band A
    check(gain[1] < 0.97 * gain[0], "band B does not compress band A");
    check(gain[3] < 0.8 * gain[0], "band A does not compress at full drive");
    check(leakage_power < 1e-8 * alone_power, "receiver 1 sees band A");
  endtask
endclass
