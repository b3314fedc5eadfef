// Random reconfiguration at every frame: carriers on and off, rate changes,
// retunes, CFR settings, gains, window tables and actuator sets

class dr_tx_random_test extends dr_tx_test_base;

  int unsigned frames = 6;
  bit          active_bank[DR_MAX_PATHS];
  dr_rand_tdd  tdd;
  dr_rand_path path_cfg[$];
  dr_rate_e    source_rate[DR_MAX_PATHS][DR_MAX_CARRIERS];

  function new();
    cycle_limit = 400_000;
  endfunction

  // The simulator ignores dist weights in an inline constraint and holds a
  // class dist as hard, so the weights of the enables are drawn here. A
  // window is on three times in five and a path seven times in eight.
  task random_table(int frame);
    longint frame_cycles;
    bit [DR_WINDOWS-1:0] windows_on;
    frame_cycles = frame_length;
    for (int w = 0; w < DR_WINDOWS; w++) windows_on[w] = $urandom_range(4, 0) < 3;
    tdd.require(tdd.randomize() with {
      frame_length == frame_cycles;
      repeats inside {1, 2, 4};
      foreach (window_enable[w]) window_enable[w] == windows_on[w];
    }, $sformatf("for frame %0d", frame));
    apply_tdd(tdd);
  endtask

  // A running source keeps its stream while its carrier keeps its rate, so
  // retunes and gain changes meet a carrier in mid-stream
  task random_path(int p, int frame);
    dr_rand_path cfg;
    bit path_on;
    cfg = path_cfg[p];
    path_on = $urandom_range(7, 0) != 0;
    cfg.require(cfg.randomize() with {
      enable == path_on;
      foreach (threshold[s]) threshold[s] inside {[4000 : 14000]};
      clip <= 20000;
      tx_gain inside {[16'h2000 : 16'h5000]};
      backoff_gain == 16'h1000;
    }, $sformatf("for frame %0d", frame));
    apply_path(p, cfg);
    for (int c = 0; c < env.carriers; c++) begin
      dr_rand_carrier carrier;
      carrier = cfg.carriers[c];
      if (!carrier.enable) continue;
      if (env.sources[p][c].samples.size() != 0 && source_rate[p][c] == carrier.rate) continue;
      fill_source(p, c, carrier.rate, 1024, amplitude);
      env.sources[p][c].start();
      source_rate[p][c] = carrier.rate;
    end
  endtask

  task load_set(int p, bit bank);
    dr_rand_dpd dpd;
    dpd = path_cfg[p].dpd;
    dpd.require(dpd.randomize() with {branches[0] == 1;});
    dpd.print();
    load_random_set(p, bank, dpd.branches, dpd.sample_delays, dpd.bin_delays);
  endtask

  virtual task run();
    tdd = new();
    for (int p = 0; p < env.paths; p++) begin
      dr_rand_path cfg;
      cfg = new_path_cfg(p);
      cfg.carrier_gain_low  = 16'h1000;
      cfg.carrier_gain_high = 16'h4000;
      path_cfg.push_back(cfg);
    end

    random_table(0);
    for (int p = 0; p < env.paths; p++) begin
      random_path(p, 0);
      load_set(p, 1);
      dpd_commit(p, 1, 0);
      active_bank[p] = 1;
    end
    write_path_enables(path_cfg);
    arm_commit();
    start_strobes(3000);
    for (int k = 1; k < frames; k++) begin
      wait_until(strobe_cycle(k) + 100);
      if ($urandom_range(1, 0)) random_table(k);
      for (int p = 0; p < env.paths; p++) begin
        if ($urandom_range(1, 0)) random_path(p, k);
        if ($urandom_range(2, 0) == 0) begin
          load_set(p, !active_bank[p]);
          dpd_commit(p, !active_bank[p], 1);
          active_bank[p] = !active_bank[p];
        end
      end
      write_path_enables(path_cfg);
      arm_commit();
    end
    wait_until(strobe_cycle(frames) + 400);
    quiesce_and_check_counters();
  endtask

endclass
