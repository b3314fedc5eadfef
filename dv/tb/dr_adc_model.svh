// Receive ADC of one path behind its step attenuator
//
// The analog input is the sum of wanted tones, a blocker that switches on and
// off, the path's own DAC output as transmit leakage and a little noise. It
// is attenuated by the code that rx_atten showed `latency` cycles earlier,
// rounded, clipped to 16 bits with adc_overrange, and driven two samples per
// cycle. adc_valid drops for a few cycles now and then, and the data is then
// garbage, which the chain must replace by zeros.
class dr_adc_model;
  localparam real TWO_PI = 6.283185307179586;
  localparam real PHASE_SCALE = TWO_PI / 4294967296.0;
  localparam int FULL_SCALE = 32767;

  typedef struct {
    bit [31:0] step;
    bit [31:0] phase;
    real       amplitude;
  } tone_t;

  virtual dr_adc_if                  vif;
  virtual dr_dac_if                  dac;
  int                                path;

  // Stimulus, set by the test at any time
  tone_t                             tones               [$];
  tone_t                             blocker;
  bit                                blocker_enable;
  int unsigned                       blocker_on_cycles        = 4000;
  int unsigned                       blocker_off_cycles       = 4000;
  int unsigned                       noise_amplitude;
  real                               leakage_gain;
  int unsigned                       leakage_delay;
  int unsigned                       drop_per_mille;
  int unsigned                       drop_max                 = 1;
  bit                                silent;

  // A code that rx_atten shows at edge k attenuates the samples taken at
  // edge k + latency
  int unsigned                       latency                  = 0;

  // What the model did
  longint unsigned                   samples;
  longint unsigned                   overranges;
  longint unsigned                   drops;
  longint unsigned                   dropped_cycles;
  longint unsigned                   blocker_cycles;

  local bit              [5:0]       codes               [$];
  local bit              [1:0][31:0] dac_history         [$];
  local int unsigned                 drop_left;
  local longint unsigned             blocker_phase_cycle;

  function new(virtual dr_adc_if vif, virtual dr_dac_if dac, int path);
    this.vif = vif;
    this.dac = dac;
    this.path = path;
    blocker_enable = 0;
    leakage_gain = 0.0;
    silent = 1;
  endfunction

  // Attenuation of a code, 0.5 dB a step
  static function real attenuation(bit [5:0] code);
    return 10.0 ** (-real'(code) / 40.0);
  endfunction

  static function bit [31:0] khz_step(int khz);
    return dr_rand_carrier::khz_to_step(khz, 0);
  endfunction

  function void add_tone(int khz, real amplitude);
    tone_t tone;
    tone.step = khz_step(khz);
    tone.phase = $urandom();
    tone.amplitude = amplitude;
    tones.push_back(tone);
  endfunction

  function void set_blocker(bit enable, int khz, real amplitude, int unsigned on_cycles,
                            int unsigned off_cycles);
    blocker_enable = enable;
    blocker.step = khz_step(khz);
    blocker.phase = $urandom();
    blocker.amplitude = amplitude;
    blocker_on_cycles = on_cycles;
    blocker_off_cycles = off_cycles;
    blocker_phase_cycle = 0;
  endfunction

  // Everything but the tones from a drawn stimulus
  function void apply(dr_rand_adc stimulus);
    noise_amplitude = stimulus.noise_amplitude;
    set_blocker(stimulus.blocker_enable, stimulus.blocker_khz, stimulus.blocker_amplitude,
                stimulus.blocker_on_cycles, stimulus.blocker_off_cycles);
    leakage_gain = real'(stimulus.leakage_percent) / 100.0;
    drop_per_mille = stimulus.drop_per_mille;
    drop_max = stimulus.drop_max;
  endfunction

  function bit blocker_on();
    longint unsigned cycle;
    if (!blocker_enable) return 0;
    cycle = blocker_phase_cycle % (blocker_on_cycles + blocker_off_cycles);
    return cycle < blocker_on_cycles;
  endfunction

  // Quiet until the test starts the model
  task run();
    vif.data = '0;
    vif.valid = 0;
    vif.overrange = 0;
    forever begin
      @(posedge vif.clk);
      #1ps;
      step();
    end
  endtask

  // Runs just after an edge, when rx_atten and dac_data already show the
  // values the next edge samples, and sets the ADC port for that edge
  local function void step();
    bit [5:0] code;
    real gain;
    bit clipped;
    bit [1:0][31:0] leak;

    codes.push_back(vif.atten);
    while (codes.size() > latency + 1) void'(codes.pop_front());
    code = codes[0];
    dac_history.push_back(dac.valid === 1'b1 ? dac.data : '0);
    while (dac_history.size() > leakage_delay + 1) void'(dac_history.pop_front());
    leak = dac_history[0];

    if (silent || vif.rst_n !== 1'b1) begin
      vif.data = '0;
      vif.valid = 0;
      vif.overrange = 0;
      return;
    end

    if (drop_left == 0 && drop_per_mille != 0 && $urandom_range(999, 0) < drop_per_mille) begin
      drop_left = $urandom_range(drop_max, 1);
      drops++;
    end
    if (drop_left != 0) begin
      drop_left--;
      dropped_cycles++;
      vif.valid = 0;
      vif.overrange = 0;
      vif.data = {$urandom(), $urandom()};
      advance_phases();
      return;
    end

    gain = attenuation(code);
    clipped = 0;
    if (blocker_on()) blocker_cycles++;
    for (int lane = 0; lane < 2; lane++) begin
      real i;
      real q;
      front_end(lane, leak[lane], i, q);
      vif.data[lane] = {quantize(q * gain, clipped), quantize(i * gain, clipped)};
    end
    vif.valid = 1;
    vif.overrange = clipped;
    if (clipped) overranges++;
    samples += 2;
    blocker_phase_cycle++;
  endfunction

  // Input of one lane before the attenuator, advancing every phase by a sample
  local function void front_end(int lane, bit [31:0] leak, output real i, output real q);
    i = 0.0;
    q = 0.0;
    foreach (tones[t]) begin
      real angle = real'(tones[t].phase) * PHASE_SCALE;
      i += tones[t].amplitude * $cos(angle);
      q += tones[t].amplitude * $sin(angle);
      tones[t].phase += tones[t].step;
    end
    if (blocker_on()) begin
      real angle = real'(blocker.phase) * PHASE_SCALE;
      i += blocker.amplitude * $cos(angle);
      q += blocker.amplitude * $sin(angle);
    end
    blocker.phase += blocker.step;
    i += leakage_gain * real'($signed(leak[15:0]));
    q += leakage_gain * real'($signed(leak[31:16]));
    if (noise_amplitude != 0) begin
      i += real'($signed($urandom_range(2 * noise_amplitude, 0)) - $signed(noise_amplitude));
      q += real'($signed($urandom_range(2 * noise_amplitude, 0)) - $signed(noise_amplitude));
    end
  endfunction

  local function void advance_phases();
    for (int lane = 0; lane < 2; lane++) begin
      foreach (tones[t]) tones[t].phase += tones[t].step;
      blocker.phase += blocker.step;
    end
    blocker_phase_cycle++;
  endfunction

  local static function bit [15:0] quantize(real value, inout bit clipped);
    int code;
    code = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (code > FULL_SCALE) begin
      clipped = 1;
      return 16'(FULL_SCALE);
    end
    if (code < -FULL_SCALE - 1) begin
      clipped = 1;
      return 16'(-FULL_SCALE - 1);
    end
    return 16'(code);
  endfunction
endclass
