// One transmit path: enables, carriers, CFR, actuator structure and gains
class dr_rand_path extends dr_rand_item;
  rand bit               enable;
  rand bit        [ 3:0] carrier_enable;
  rand dr_rate_e         rate           [DR_MAX_CARRIERS];
  rand int unsigned      cfr_stages;
  rand bit        [15:0] threshold      [DR_CFR_STAGES];
  rand int unsigned      half_window    [DR_CFR_STAGES];
  rand bit        [15:0] clip;
  rand bit               dpd_enable;
  rand bit               sync_enable;
  rand int unsigned      sync_path;
  rand bit        [15:0] tx_gain;
  rand bit        [15:0] backoff_gain;

  // Filled by post_randomize
  dr_rand_carrier        carriers       [$];
  dr_rand_dpd            dpd;

  // Set before randomize: the build, the band and the carrier gains
  int unsigned           index;
  int unsigned           paths = 2;
  int                    band_khz = 250_000;
  bit             [15:0] carrier_gain_low = 16'h0000;
  bit             [15:0] carrier_gain_high = 16'hFFFF;

  constraint c_rates {foreach (rate[c]) rate[c] inside {DR_RATE_122M88, DR_RATE_61M44, DR_RATE_30M72};}

  constraint c_cfr {
    cfr_stages inside {[0 : DR_CFR_STAGES]};
    foreach (half_window[s]) half_window[s] inside {[16 : 32]};
  }

  constraint c_sync {sync_path < paths;}

  function new(string name = "path");
    super.new(name);
  endfunction

  // Places the enabled carriers in random order from the low band edge up,
  // each in the stretch the placed ones leave, with room kept for the rest.
  // The retuned frequencies are placed the same way, so neither set overlaps.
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
      carrier = new($sformatf("path %0d carrier %0d", index, c));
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
        gain inside {[carrier_gain_low : carrier_gain_high]};
        retune_gain inside {[carrier_gain_low : carrier_gain_high]};
      });
      if (carrier_enable[c]) begin
        low = carrier.freq_khz + dr_rand_carrier::half_band_khz(rate[c]);
        retune_low = carrier.retune_khz + dr_rand_carrier::half_band_khz(rate[c]);
      end
      carriers[c] = carrier;
    end

    dpd = new($sformatf("path %0d actuator", index));
    dpd.require(dpd.randomize());
  endfunction

  // PATH_CTRL as the register section packs it
  function bit [31:0] ctrl_word();
    return {24'd0, 3'(sync_path), sync_enable, 1'b0, 2'(cfr_stages), dpd_enable};
  endfunction

  function bit [31:0] cfr_word(int stage);
    return {10'd0, 6'(half_window[stage]), threshold[stage]};
  endfunction

  virtual function string convert2string();
    string text;
    text = $sformatf(
        "%s: enable %0b, CFR stages %0d, thresholds %0d and %0d, half windows %0d and %0d, clip %0d, DPD %0b, NCO sync %0b from path %0d, gain 0x%04h, backoff 0x%04h",
        name, enable, cfr_stages, threshold[0], threshold[1], half_window[0], half_window[1], clip,
        dpd_enable, sync_enable, sync_path, tx_gain, backoff_gain);
    foreach (carriers[c]) if (carriers[c] != null) text = {text, "\n      ", carriers[c].convert2string()};
    if (dpd != null) text = {text, "\n      ", dpd.convert2string()};
    return text;
  endfunction
endclass
