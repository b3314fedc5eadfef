// Observation switch and receiver: one amplifier model per path, the switch
// per obs_select, integer and fractional delay, complex gain, noise, 16-bit
// quantization and overrange
class dr_obs_model;
  virtual dr_obs_if  vif;
  virtual dr_dac_if  dac_vifs       [$];
  dr_pa_model        amplifiers     [$];

  int unsigned       delay               = 24;
  real               fraction            = 0.25;
  real               gain                = 0.8;
  real               phase               = 0.7;
  real               noise_rms           = 0.0;
  real               overrange_level     = 1.0;
  bit                enabled             = 0;

  int unsigned       samples;
  int unsigned       overranges;

  // Amplifier output energy of every path, summed over every cycle
  real               output_energy  [$];

  local dr_complex_t line           [$];
  local int          dump_file      [$];

  function new(virtual dr_obs_if vif);
    this.vif = vif;
    reset();
  endfunction

  function void add_path(virtual dr_dac_if dac_vif);
    dr_pa_model amplifier = new(dac_vifs.size());
    dac_vifs.push_back(dac_vif);
    amplifiers.push_back(amplifier);
    dump_file.push_back(0);
    output_energy.push_back(0.0);
  endfunction

  // Amplifier input and output of one path, one line per cycle with I and Q
  // of both input lanes, then of both output lanes
  function bit dump_open(int path, string file_name);
    dump_file[path] = $fopen(file_name, "w");
    return dump_file[path] != 0;
  endfunction

  function void dump_close(int path);
    if (dump_file[path] != 0) $fclose(dump_file[path]);
    dump_file[path] = 0;
  endfunction

  function void reset();
    line.delete();
    repeat (delay + 4) line.push_back(dr_complex(0.0));
  endfunction

  // Cubic Lagrange taps for a delay of 1 + fraction samples
  function void lagrange(output real taps[4]);
    real target = 1.0 + fraction;
    for (int k = 0; k < 4; k++) begin
      taps[k] = 1.0;
      for (int m = 0; m < 4; m++) if (m != k) taps[k] *= (target - m) / real'(k - m);
    end
  endfunction

  function real gaussian();
    real u1 = (real'($urandom_range(32'hfffffffe, 0)) + 1.0) / 4294967296.0;
    real u2 = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  // One switch output sample in, one receiver sample out, as a port word
  function logic [31:0] receive(dr_complex_t x, output bit over);
    real taps[4];
    dr_complex_t sum = dr_complex(0.0);
    dr_complex_t y;
    logic [31:0] word;
    longint i_code;
    longint q_code;

    void'(line.pop_back());
    line.push_front(x);
    lagrange(taps);
    for (int k = 0; k < 4; k++) sum = dr_cadd(sum, dr_cscale(line[delay+k], taps[k]));
    y = dr_cmul(sum, dr_polar(gain, phase));
    if (noise_rms > 0.0) y = dr_cadd(y, dr_complex(noise_rms * gaussian(), noise_rms * gaussian()));

    over = y.re >= overrange_level || y.re < -overrange_level ||
           y.im >= overrange_level || y.im < -overrange_level;
    i_code = longint'(y.re * 32768.0);
    q_code = longint'(y.im * 32768.0);
    if (i_code > 32767) i_code = 32767;
    if (i_code < -32768) i_code = -32768;
    if (q_code > 32767) q_code = 32767;
    if (q_code < -32768) q_code = -32768;
    word[15:0]  = 16'(i_code);
    word[31:16] = 16'(q_code);
    return word;
  endfunction

  task run();
    vif.data <= '0;
    vif.valid <= 0;
    vif.overrange <= 0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  // Every amplifier runs every cycle, the switch picks one output. The
  // receiver is valid while the switch position is valid.
  local function void step();
    dr_complex_t outputs[$][2];
    logic [1:0][31:0] words;
    bit over[2];
    int selected = vif.select;
    bit valid = vif.select_valid === 1'b1 && selected < amplifiers.size();

    if (!enabled) begin
      vif.data <= '0;
      vif.valid <= 0;
      vif.overrange <= 0;
      return;
    end

    foreach (amplifiers[p]) begin
      dr_complex_t pair[2];
      dr_complex_t drive[2];
      for (int lane = 0; lane < 2; lane++) begin
        dr_complex_t x = dac_vifs[p].valid === 1'b1 ? dr_from_word(
            dac_vifs[p].data[lane]
        ) : dr_complex(
            0.0
        );
        drive[lane] = x;
        pair[lane]  = amplifiers[p].step(x);
      end
      outputs.push_back(pair);
      for (int lane = 0; lane < 2; lane++)
      output_energy[p] += pair[lane].re * pair[lane].re + pair[lane].im * pair[lane].im;
      if (dump_file[p] != 0)
        $fdisplay(dump_file[p], "%.9g %.9g %.9g %.9g %.9g %.9g %.9g %.9g", drive[0].re,
                  drive[0].im, drive[1].re, drive[1].im, pair[0].re, pair[0].im, pair[1].re,
                  pair[1].im);
    end
    for (int lane = 0; lane < 2; lane++)
    words[lane] = receive(valid ? outputs[selected][lane] : dr_complex(0.0), over[lane]);
    if (valid) begin
      samples += 2;
      if (over[0] || over[1]) overranges++;
    end
    vif.data <= valid ? words : '0;
    vif.valid <= valid;
    vif.overrange <= valid && (over[0] || over[1]);
  endfunction
endclass
