// Carrier mixes through the whole path, every DAC sample checked

typedef enum {
  DR_MIX_FAST,
  DR_MIX_SLOW,
  DR_MIX_RANDOM
} dr_mix_e;

class dr_tx_carrier_test extends dr_tx_test_base;

  dr_mix_e     mix = DR_MIX_RANDOM;
  int unsigned frames = 3;
  int unsigned source_samples = 2048;

  function new();
    cycle_limit = 200_000;
  endfunction

  // Rates held by the mix, gains, steps and placement drawn by the path class
  task configure_carriers();
    dr_rand_path cfg;
    for (int p = 0; p < env.paths; p++) begin
      cfg = new_path_cfg(p);
      cfg.carrier_gain_low  = 16'h1800;
      cfg.carrier_gain_high = 16'h4000;
      cfg.require(cfg.randomize() with {
        enable == 1;
        carrier_enable == 4'hF;
        foreach (rate[c]) mix == DR_MIX_FAST -> rate[c] == DR_RATE_122M88;
        foreach (rate[c]) mix == DR_MIX_SLOW -> rate[c] == DR_RATE_30M72;
        cfr_stages == 0;
        clip == 0;
        dpd_enable == 0;
        sync_enable == 0;
        tx_gain == 16'h4000;
        backoff_gain == 16'h1000;
      });
      apply_path(p, cfg);
      fill_sources(p, cfg, source_samples);
    end
  endtask

  task start_sources();
    for (int p = 0; p < env.paths; p++)
      for (int c = 0; c < env.carriers; c++) env.sources[p][c].start();
  endtask

  virtual task run();
    basic_table(frame_length / 2, 32, frame_length / 2 - 32, 4);
    configure_carriers();
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_sources();
    wait_until(first_strobe + frames * frame_length + 400);
  endtask

endclass

class dr_tx_fast_carriers_test extends dr_tx_carrier_test;
  function new();
    mix = DR_MIX_FAST;
  endfunction
endclass

class dr_tx_slow_carriers_test extends dr_tx_carrier_test;
  function new();
    mix = DR_MIX_SLOW;
  endfunction
endclass

class dr_tx_mixed_carriers_test extends dr_tx_carrier_test;
  function new();
    mix = DR_MIX_RANDOM;
    frames = 4;
  endfunction
endclass
