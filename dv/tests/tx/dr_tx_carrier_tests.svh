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
  dr_rate_e    rates[DR_MAX_PATHS][DR_MAX_CARRIERS];

  function new();
    cycle_limit = 200_000;
  endfunction

  function dr_rate_e pick_rate();
    case (mix)
      DR_MIX_FAST: return DR_RATE_122M88;
      DR_MIX_SLOW: return DR_RATE_30M72;
      default: return random_rate();
    endcase
  endfunction

  task configure_carriers();
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 0);
      for (int c = 0; c < env.carriers; c++) begin
        rates[p][c] = pick_rate();
        set_carrier(p, c, 1, rates[p][c], 16'($urandom_range(16'h4000, 16'h1800)),
                    random_step());
        fill_source(p, c, rates[p][c], source_samples, amplitude);
      end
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
