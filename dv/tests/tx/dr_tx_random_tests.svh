// Random reconfiguration at every frame: carriers on and off, rate changes,
// CFR settings, gains, window tables and actuator sets

class dr_tx_random_test extends dr_tx_test_base;

  int unsigned frames = 6;
  bit          active_bank[DR_MAX_PATHS];

  function new();
    cycle_limit = 400_000;
  endfunction

  task random_table();
    longint period;
    period = frame_length >> $urandom_range(2, 0);
    set_tdd(frame_length, period, $urandom_range(8, 0));
    for (int w = 0; w < DR_WINDOWS; w++) begin
      longint start;
      longint stop;
      start = $urandom_range(period - 1, 0);
      stop = $urandom_range(period - 1, 0);
      set_window(w, $urandom_range(99, 0) < 60, start, stop);
    end
  endtask

  task random_path(int p);
    set_path_ctrl(p, $urandom_range(3, 0) != 0, $urandom_range(3, 0), $urandom_range(1, 0),
                  $urandom_range(env.paths - 1, 0));
    set_cfr(p, $urandom_range(3, 0), 16'($urandom_range(14000, 4000)),
            16'($urandom_range(14000, 4000)), 16'($urandom_range(20000, 0)),
            $urandom_range(40, 10));
    set_tx_gain(p, 16'($urandom_range(16'h5000, 16'h2000)));
    for (int c = 0; c < env.carriers; c++) begin
      int choice;
      dr_rate_e rate;
      choice = $urandom_range(9, 0);
      if (choice == 0) begin
        set_carrier(p, c, 0, DR_RATE_122M88, 0, random_step());
        continue;
      end
      if (choice > 3 && env.sources[p][c].samples.size() != 0) continue;
      rate = random_rate();
      set_carrier(p, c, 1, rate, 16'($urandom_range(16'h4000, 16'h1000)), random_step());
      fill_source(p, c, rate, 1024, amplitude);
      env.sources[p][c].start();
    end
  endtask

  virtual task run();
    random_table();
    reg_write("PATH_ENABLE", 32'((1 << env.paths) - 1));
    for (int p = 0; p < env.paths; p++) begin
      random_path(p);
      load_random_set(p, 1, 8'h01 | 8'($urandom), $urandom, $urandom);
      dpd_commit(p, 1, 0);
      active_bank[p] = 1;
    end
    arm_commit();
    start_strobes(3000);
    for (int k = 1; k < frames; k++) begin
      wait_until(strobe_cycle(k) + 100);
      if ($urandom_range(1, 0)) random_table();
      for (int p = 0; p < env.paths; p++) begin
        if ($urandom_range(1, 0)) random_path(p);
        if ($urandom_range(2, 0) == 0) begin
          load_random_set(p, !active_bank[p], 8'h01 | 8'($urandom), $urandom, $urandom);
          dpd_commit(p, !active_bank[p], 1);
          active_bank[p] = !active_bank[p];
        end
      end
      arm_commit();
    end
    wait_until(strobe_cycle(frames) + 400);
    quiesce_and_check_counters();
  endtask

endclass
