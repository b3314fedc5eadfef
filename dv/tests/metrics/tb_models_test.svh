// Amplifier and observation receiver models, written out for dv/py/models.py
class tb_models_test extends dr_test_base;
  localparam int unsigned SAMPLES = 4096;

  virtual task run();
    dr_pa_model amplifier = new(1);
    dr_obs_model receiver = new(env.obs.vif);
    string folder = ".";
    int data_file;
    int parameter_file;
    real peak_gain = 0.0;
    real last_gain = 0.0;
    int unsigned overranges = 0;
    logic signed [15:0] i_code;
    logic signed [15:0] q_code;

    void'($value$plusargs("MODEL_DIR=%s", folder));
    receiver.delay = 5;
    receiver.fraction = 0.3;
    receiver.gain = 2.0;
    receiver.phase = 0.7;
    receiver.reset();
    data_file = $fopen({folder, "/models.txt"}, "w");
    parameter_file = $fopen({folder, "/models_setup.txt"}, "w");
    if (data_file == 0 || parameter_file == 0) $fatal(1, "cannot write to %s", folder);
    amplifier.write_parameters(parameter_file);
    $fdisplay(parameter_file, "receiver %0d %.17g %.17g %.17g %.17g", receiver.delay,
              receiver.fraction, receiver.gain, receiver.phase, receiver.overrange_level);
    $fclose(parameter_file);

    // A tone whose amplitude ramps from small signal into compression. The
    // amplifier output saturates near 0.65 of full scale, so the receiver
    // gain of 2 takes it into overrange.
    for (int n = 0; n < SAMPLES; n++) begin
      real amplitude = 0.02 + 1.5 * n / SAMPLES;
      dr_complex_t x = dr_polar(amplitude, 2.0 * 3.14159265358979 * 0.013 * n);
      dr_complex_t y = amplifier.step(x);
      bit over;
      logic [31:0] word = receiver.receive(y, over);
      if (n > 8) last_gain = dr_cabs(y) / amplitude;
      if (n > 8 && n < 64) peak_gain = last_gain;
      overranges += over;
      i_code = word[15:0];
      q_code = word[31:16];
      $fdisplay(data_file, "%.17g %.17g %.17g %.17g %0d %0d %0d", x.re, x.im, y.re, y.im, i_code,
                q_code, over);
    end
    $fclose(data_file);

    // The amplifier must compress and the receiver must report overrange
    check(last_gain < 0.8 * peak_gain, $sformatf(
          "amplifier gain %.3f at full drive against %.3f small-signal", last_gain, peak_gain));
    check(overranges != 0, "receiver never reported overrange");
    info($sformatf(
         "gain %.3f small-signal, %.3f at drive 1.5, %0d overranges",
         peak_gain,
         last_gain,
         overranges
         ));
  endtask
endclass
