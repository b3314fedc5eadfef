// Receive carriers, gain control, window timing, ADC stimulus and sink pacing

// Gain control settings of one path
class dr_rand_agc extends dr_rand_item;
  localparam int unsigned BLOCK_LOG2_MAX = 10;

  rand bit                  manual;
  rand bit [DR_ATTEN_W-1:0] manual_code;
  rand bit [           3:0] block_log2;
  rand bit [DR_POWER_W-1:0] high_threshold;
  rand bit [DR_POWER_W-1:0] low_threshold;
  rand bit [DR_ATTEN_W-1:0] attack_step;
  rand bit [DR_ATTEN_W-1:0] release_step;
  rand bit [           7:0] quiet_blocks;
  rand bit [           7:0] analog_latency;

  // Codes below 4 act as 4, and are drawn to check that
  constraint c_block {block_log2 <= BLOCK_LOG2_MAX;}

  // Powers are I^2 + Q^2 of the raw ADC sample, so a full-scale sine is about
  // 2^30. The low threshold sits well under the high one to avoid a loop that
  // attacks and releases on the same level.
  constraint c_thresholds {
    high_threshold inside {[32'h0100_0000 : 32'h3000_0000]};
    low_threshold >= 32'h0001_0000;
    low_threshold <= high_threshold / 16;
  }

  constraint c_steps {
    attack_step inside {[1 : 12]};
    release_step inside {[1 : 6]};
    release_step <= attack_step;
  }

  // A count of 0 acts as 1
  constraint c_quiet {quiet_blocks <= 16;}

  // One draw in four is manual. A selector stands in for dist, which
  // the solver here cannot combine with an inline equality.
  rand bit [1:0] mode_draw;
  constraint c_manual {manual == (mode_draw == 0);}

  function new(string name = "agc");
    super.new(name);
  endfunction

  function dr_agc_cfg_t pack();
    dr_agc_cfg_t value;
    value.manual = manual;
    value.manual_code = manual_code;
    value.block_log2 = block_log2;
    value.high_threshold = high_threshold;
    value.low_threshold = low_threshold;
    value.attack_step = attack_step;
    value.release_step = release_step;
    value.quiet_blocks = quiet_blocks;
    value.analog_latency = analog_latency;
    return value;
  endfunction

  virtual function string convert2string();
    if (manual)
      return $sformatf(
          "%s: manual at code %0d, analog latency %0d", name, manual_code, analog_latency
      );
    return $sformatf(
        "%s: blocks of 2^%0d, high 0x%08h, low 0x%08h, attack %0d, release %0d after %0d quiet blocks, analog latency %0d",
        name,
        block_log2,
        high_threshold,
        low_threshold,
        attack_step,
        release_step,
        quiet_blocks,
        analog_latency
    );
  endfunction
endclass

// Receive window timing of one path
class dr_rand_rx_timing extends dr_rand_item;
  localparam int OFFSET_LIMIT = 256;

  rand bit                     continuous;
  rand bit [DR_RX_GUARD_W-1:0] guard_tx_rx;
  rand bit [DR_RX_GUARD_W-1:0] guard_rx_tx;
  rand int                     offset;

  constraint c_guards {
    guard_tx_rx inside {[0 : 200]};
    guard_rx_tx inside {[0 : 200]};
  }

  constraint c_offset {offset inside {[-OFFSET_LIMIT : OFFSET_LIMIT]};}

  rand bit [1:0] mode_draw;
  constraint c_continuous {continuous == (mode_draw == 0);}

  function new(string name = "rx timing");
    super.new(name);
  endfunction

  function dr_rx_timing_t pack();
    dr_rx_timing_t value;
    value.continuous = continuous;
    value.guard_tx_rx = guard_tx_rx;
    value.guard_rx_tx = guard_rx_tx;
    value.offset = DR_RX_OFFSET_W'(offset);
    return value;
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: continuous %0b, guards %0d and %0d, offset %0d",
        name,
        continuous,
        guard_tx_rx,
        guard_rx_tx,
        offset
    );
  endfunction
endclass

// One receive path: carriers, gain control and window timing. The carriers
// are placed without overlap as on the transmit side, and reuse its carrier
// class because the receive carrier settings have the same fields.
class dr_rand_rx_path extends dr_rand_item;
  rand bit                 enable;
  rand bit          [ 3:0] carrier_enable;
  rand dr_rate_e           rate           [DR_MAX_CARRIERS];
  rand bit                 sync_enable;
  rand int unsigned        sync_path;

  // Filled by post_randomize
  dr_rand_carrier          carriers       [              $];
  dr_rand_agc              agc;
  dr_rand_rx_timing        timing;

  // Set before randomize
  int unsigned             index;
  int unsigned             paths                             = 2;
  int                      band_khz                          = 250_000;
  bit               [15:0] gain_low                          = 16'h2000;
  bit               [15:0] gain_high                         = 16'h4000;

  constraint c_rates {
    foreach (rate[c])
    rate[c] inside {DR_RATE_122M88, DR_RATE_61M44, DR_RATE_30M72};
  }

  rand bit [2:0] sync_draw;
  constraint c_sync {
    sync_path < paths;
    sync_draw < 5;
    sync_enable == (sync_draw == 0);
  }

  constraint c_count {carrier_enable != 0;}

  function new(string name = "rx path");
    super.new(name);
  endfunction

  function void post_randomize();
    int order[$];
    int low;
    int retune_low;
    int reserve;

    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      order.push_back(c);
      if (carrier_enable[c]) reserve += 2 * dr_rand_carrier::half_band_khz(rate[c]);
    end
    order.shuffle();
    carriers.delete();
    for (int c = 0; c < DR_MAX_CARRIERS; c++) carriers.push_back(null);

    low = -band_khz;
    retune_low = -band_khz;
    foreach (order[k]) begin
      int c;
      bit wanted_enable;
      dr_rate_e wanted_rate;
      dr_rand_carrier carrier;
      c = order[k];
      wanted_enable = carrier_enable[c];
      wanted_rate = rate[c];
      carrier = new($sformatf("rx path %0d carrier %0d", index, c));
      if (carrier_enable[c]) begin
        reserve -= 2 * dr_rand_carrier::half_band_khz(rate[c]);
        carrier.low_khz = low;
        carrier.high_khz = band_khz - reserve;
        carrier.retune_low_khz = retune_low;
        carrier.retune_high_khz = band_khz - reserve;
      end
      carrier.require(carrier.randomize() with {
                      enable == wanted_enable;
                      rate == wanted_rate;
                      gain inside {[gain_low : gain_high]};
                      retune_gain inside {[gain_low : gain_high]};
                      });
      if (carrier_enable[c]) begin
        low = carrier.freq_khz + dr_rand_carrier::half_band_khz(rate[c]);
        retune_low = carrier.retune_khz + dr_rand_carrier::half_band_khz(rate[c]);
      end
      carriers[c] = carrier;
    end

    agc = new($sformatf("rx path %0d gain control", index));
    agc.require(agc.randomize());
    timing = new($sformatf("rx path %0d window", index));
    timing.require(timing.randomize());
  endfunction

  function int unsigned carrier_count();
    return $countones(carrier_enable);
  endfunction

  function dr_ddc_cfg_t ddc(bit retuned = 0);
    dr_ddc_cfg_t value;
    value = '0;
    value.nco_sync_enable = sync_enable;
    value.nco_sync_path = DR_PATH_W'(sync_path);
    foreach (carriers[c]) begin
      value.carrier[c].enable = carriers[c].enable;
      value.carrier[c].rate = carriers[c].rate;
      value.carrier[c].gain = retuned ? carriers[c].retune_gain : carriers[c].gain;
      value.carrier[c].nco_step = retuned ? carriers[c].retune_step() : carriers[c].step();
    end
    return value;
  endfunction

  function dr_rx_cfg_t pack(bit retuned = 0);
    dr_rx_cfg_t value;
    value.enable = enable;
    value.timing = timing.pack();
    value.ddc = ddc(retuned);
    value.agc = agc.pack();
    return value;
  endfunction

  virtual function string convert2string();
    string text;
    text = $sformatf("%s: enable %0b, NCO sync %0b from path %0d", name, enable, sync_enable,
                     sync_path);
    foreach (carriers[c])
    if (carriers[c] != null) text = {text, "\n      ", carriers[c].convert2string()};
    if (agc != null) text = {text, "\n      ", agc.convert2string()};
    if (timing != null) text = {text, "\n      ", timing.convert2string()};
    return text;
  endfunction
endclass

// Pacing of one stream's tready. The class is randomized once per phase of a
// test, and the sink draws each cycle's tready from it with $urandom,
// because randomize() is far too slow to call every cycle.
typedef enum {
  DR_READY_ALWAYS,
  DR_READY_RANDOM,
  DR_READY_BURSTY
} dr_ready_mode_e;

class dr_rand_ready extends dr_rand_item;
  rand dr_ready_mode_e mode;
  rand int unsigned    ready_percent;
  rand int unsigned    stall_percent;
  rand int unsigned    stall_max;

  rand bit [2:0] mode_draw;
  constraint c_mode {
    mode_draw < 5;
    mode_draw == 0 -> mode == DR_READY_ALWAYS;
    mode_draw inside {[1 : 2]} -> mode == DR_READY_RANDOM;
    mode_draw inside {[3 : 4]} -> mode == DR_READY_BURSTY;
  }

  // A consumer slower than its carrier on average would only measure the
  // FIFO, so the random modes keep up on average and the drop tests narrow
  // these bounds instead
  constraint c_pace {
    ready_percent inside {[50 : 100]};
    stall_percent inside {[1 : 10]};
    stall_max inside {[2 : 40]};
  }

  function new(string name = "tready");
    super.new(name);
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: %s, ready %0d%%, stalls %0d%% up to %0d cycles",
        name,
        mode.name(),
        ready_percent,
        stall_percent,
        stall_max
    );
  endfunction
endclass

// Stimulus of one path's ADC: wanted tones at the carriers, a blocker that
// comes and goes, the path's own transmit leakage and adc_valid drops.
// Amplitudes are in ADC codes before the attenuator (full scale 32767).
class dr_rand_adc extends dr_rand_item;
  rand int unsigned wanted_amplitude;
  rand int unsigned noise_amplitude;
  rand bit          blocker_enable;
  rand int          blocker_khz;
  rand int unsigned blocker_amplitude;
  rand int unsigned blocker_on_cycles;
  rand int unsigned blocker_off_cycles;
  rand int unsigned leakage_percent;
  rand int unsigned drop_per_mille;
  rand int unsigned drop_max;

  constraint c_wanted {
    wanted_amplitude inside {[300 : 6000]};
    noise_amplitude inside {[0 : 200]};
  }

  constraint c_blocker {
    blocker_khz inside {[-300_000 : 300_000]};
    blocker_amplitude inside {[8_000 : 60_000]};
    blocker_on_cycles inside {[2_000 : 20_000]};
    blocker_off_cycles inside {[2_000 : 40_000]};
  }

  // Leakage is the DAC output scaled in percent, so 400 overranges the ADC
  // with any transmit carrier above a quarter of full scale
  constraint c_leakage {leakage_percent inside {[0 : 800]};}

  constraint c_drops {
    drop_per_mille inside {[0 : 3]};
    drop_max inside {[1 : 12]};
  }

  function new(string name = "adc");
    super.new(name);
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: wanted %0d, noise %0d, blocker %0b at %0d kHz amplitude %0d on %0d off %0d cycles, leakage %0d%%, drops %0d per mille up to %0d cycles",
        name,
        wanted_amplitude,
        noise_amplitude,
        blocker_enable,
        blocker_khz,
        blocker_amplitude,
        blocker_on_cycles,
        blocker_off_cycles,
        leakage_percent,
        drop_per_mille,
        drop_max
    );
  endfunction
endclass
