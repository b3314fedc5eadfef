// Underflows, late enables, NCO sync, peak bursts, PA protection and reset

// Bursty sources that hold samples back and drop some
class dr_tx_underflow_test extends dr_tx_test_base;

  function new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    longint underflows;
    basic_table(frame_length, 64, frame_length - 64, 4);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 0);
      random_carriers(p);
      for (int c = 0; c < env.carriers; c++) begin
        env.sources[p][c].mode = (c % 2 == 0) ? DR_SOURCE_BURSTY : DR_SOURCE_STEADY;
        env.sources[p][c].hold_percent = 3;
        env.sources[p][c].drop_percent = (p == 0) ? 1 : 0;
      end
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(4) + 400);
    underflows = 0;
    for (int p = 0; p < env.paths; p++)
      for (int c = 0; c < env.carriers; c++) underflows += model.path[p].duc.underflows[c];
    info($sformatf("model underflows %0d", underflows));
    check(underflows > 0, "no underflow happened");
    quiesce_and_check_counters();
  endtask

endclass

// A carrier enabled with an empty FIFO and fed at its nominal rate
class dr_tx_late_enable_test extends dr_tx_test_base;

  function new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    basic_table(frame_length, 64, frame_length - 64, 4);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 0);
      random_carriers(p);
      set_carrier(p, 3, 0, DR_RATE_122M88, 16'h4000, 32'h0800_0000);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    for (int p = 0; p < env.paths; p++)
      for (int c = 0; c < 3; c++) env.sources[p][c].start();

    // Carrier 3 starts with its source paced from the apply cycle
    wait_until(strobe_cycle(1) + 100);
    for (int p = 0; p < env.paths; p++) begin
      set_carrier(p, 3, 1, dr_rate_e'(p % 3), 16'h3000, 32'hF800_0000);
      fill_source(p, 3, dr_rate_e'(p % 3), 2048, amplitude);
      env.sources[p][3].lead = 0;
    end
    arm_commit();
    wait_until(strobe_cycle(2) + 1);
    for (int p = 0; p < env.paths; p++) env.sources[p][3].start();
    wait_until(strobe_cycle(3) + 400);
    for (int p = 0; p < env.paths; p++)
      check(model.path[p].duc.state[3] == dr_duc_model::CARRIER_RUN &&
            model.path[p].duc.underflows[3] < 4,
            $sformatf("path %0d carrier 3 not running, %0d underflows", p,
                      model.path[p].duc.underflows[3]));
  endtask

endclass

// Carrier 1 of path 1 enabled later with NCO sync to path 0
class dr_tx_nco_sync_test extends dr_tx_test_base;

  function new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    bit [31:0] step;
    step = random_step();
    basic_table(frame_length, 64, frame_length - 64, 4);
    random_carriers(0, 1);
    random_carriers(1, 1);
    set_carrier(0, 1, 1, DR_RATE_122M88, 16'h3000, step);
    set_carrier(1, 1, 0, DR_RATE_122M88, 16'h3000, step ^ 32'h0123_4567);
    set_path_ctrl(0, 0, 0);
    set_path_ctrl(1, 0, 0, 1, 0);
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    for (int c = 0; c < env.carriers; c++) begin
      env.sources[0][c].start();
      if (c != 1) env.sources[1][c].start();
    end

    // Let the source accumulator run ahead before the synchronized enable
    wait_until(strobe_cycle(1) + 100);
    set_carrier(1, 1, 1, DR_RATE_122M88, 16'h3000, step);
    arm_commit();
    wait_until(strobe_cycle(2) - 600);
    check(model.path[1].duc.accumulator[1] != model.path[0].duc.accumulator[1],
          "accumulators already equal before the synchronized enable");
    wait_until(strobe_cycle(2) + 1);
    env.sources[1][1].start();
    wait_until(strobe_cycle(3) + 400);
    check(model.path[1].duc.accumulator[1] == model.path[0].duc.accumulator[1],
          "model accumulators of carrier 1 differ between the paths");
  endtask

endclass

// Low thresholds so that peaks exhaust all twelve generators
class dr_tx_peak_burst_test extends dr_tx_test_base;

  function new();
    cycle_limit = 200_000;
    amplitude = 12000;
  endfunction

  virtual task run();
    basic_table(frame_length, 64, frame_length - 64, 4);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 2);
      set_cfr(p, 2, 16'd1500, 16'd1200, 16'd20000);
      random_carriers(p, 1);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(2) + 400);

    for (int p = 0; p < env.paths; p++)
      for (int s = 0; s < DR_CFR_STAGES; s++)
        check(model.path[p].stage[s].dropped > 0,
              $sformatf("path %0d stage %0d dropped no peak", p, s + 1));
    quiesce_and_check_counters();
  endtask

endclass

// Overpower on path 0 while path 1 keeps transmitting
class dr_tx_protect_test extends dr_tx_test_base;

  function new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    bit [31:0] status;
    basic_table(frame_length, 64, frame_length - 64, 4);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 0);
      random_carriers(p, 1);
      set_tx_gain(p, 16'h4000, 16'h0800);
      reg_write("PROTECT_THRESHOLD", (p == 0) ? 32'h0200_0000 : 32'd0, p);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(1) + 2000);
    check_path_status(0);
    reg_read("PATH_STATUS", status, 0);
    check(status[5], "path 0 protection not latched");
    if (env.paths > 1) begin
      reg_read("PATH_STATUS", status, 1);
      check(!status[5], "path 1 protection latched");
    end

    // Clear in the gap at a frame boundary, where the output is zero, so the
    // unspecified delay of the clear pulse does not matter. It trips again.
    wait_until(strobe_cycle(2) - 10);
    reg_write("PATH_CMD", 32'd1, 0);
    wait_until(strobe_cycle(2) + 2000);
    check(model.path[0].txout.protect_events >= 2, "path 0 did not trip again after the clear");
    wait_until(strobe_cycle(3) + 400);
    quiesce_and_check_counters();
    check(model.path[0].txout.protect_events >= 1, "model saw no protection event on path 0");
    if (env.paths > 1)
      check(model.path[1].txout.protect_events == 0, "model tripped path 1");
  endtask

endclass

// Counts protection clears that the DAC can see: the model's protect falls
// while the pair that takes the restored gain is inside a window
class dr_protect_clear_listener extends dr_tx_listener;

  bit     was_protected[DR_MAX_PATHS];
  int     visible_clears[DR_MAX_PATHS];
  longint last_clear[DR_MAX_PATHS];

  function new(dr_tx_model model, dr_scoreboard scoreboard, int unsigned paths);
    super.new(model, scoreboard, paths);
    foreach (visible_clears[p]) begin
      was_protected[p] = 0;
      visible_clears[p] = 0;
      last_clear[p] = -1;
    end
  endfunction

  virtual function void after_step(longint n);
    for (int p = 0; p < int'(paths); p++) begin
      dr_txout_model txout;
      txout = model.path[p].txout;
      if (was_protected[p] && !txout.protect) begin
        last_clear[p] = n;
        if (txout.held.side.window && txout.held.lane[0] != '0) visible_clears[p]++;
      end
      was_protected[p] = txout.protect;
    end
  endfunction

endclass

// Protection cleared with PATH_CMD in the middle of open windows on two
// paths. The full gain returns at the DAC until the path trips again, and
// every cycle around each clear is scored against the model.
class dr_tx_protect_clear_test extends dr_tx_test_base;

  localparam int CLEARS_PER_PATH = 6;

  dr_protect_clear_listener clear_listener;

  function new();
    cycle_limit = 300_000;
  endfunction

  virtual function dr_tx_listener make_listener();
    clear_listener = new(model, scoreboard, env.paths);
    return clear_listener;
  endfunction

  virtual task run();
    int paths;
    int done[DR_MAX_PATHS];
    int k;
    paths = (env.paths < 2) ? env.paths : 2;

    // The threshold sits between the backoff and the full output power, so a
    // clear always shows the full gain for a few cycles before the next trip
    basic_table(frame_length, 64, frame_length - 64, 4);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 0);
      random_carriers(p, 1, 8192);
      set_tx_gain(p, 16'h4000, 16'h0400);
      reg_write("PROTECT_THRESHOLD", (p < paths) ? 32'h0200_0000 : 32'd0, p);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    // Clears at random points well inside the window, alternating paths
    foreach (done[p]) done[p] = 0;
    k = 1;
    while (done[0] < CLEARS_PER_PATH || (paths > 1 && done[1] < CLEARS_PER_PATH)) begin
      longint frame_start;
      longint deadline;
      int p;
      p = (paths > 1 && done[1] < done[0]) ? 1 : 0;
      frame_start = strobe_cycle(k);
      if (longint'(env.sys.cycle) < frame_start + 400) wait_until(frame_start + 400);
      if (longint'(env.sys.cycle) > frame_start + frame_length - 600) begin
        k++;
        continue;
      end
      deadline = env.sys.cycle + 2000;
      while (!model.path[p].txout.protect && longint'(env.sys.cycle) < deadline)
        @(posedge env.sys.clk);
      check(model.path[p].txout.protect, $sformatf(
            "path %0d not protected before clear %0d", p, done[p]));
      run_cycles($urandom_range(200, 40));
      if (longint'(env.sys.cycle) > frame_start + frame_length - 600) begin
        k++;
        continue;
      end
      reg_write("PATH_CMD", 32'd1, p);
      done[p]++;
      run_cycles(100);
    end
    wait_until(env.sys.cycle + 500);
    for (int p = 0; p < paths; p++) check_path_status(p);
    quiesce_and_check_counters();
  endtask

  virtual function void final_check();
    super.final_check();
    for (int p = 0; p < ((env.paths < 2) ? env.paths : 2); p++) begin
      info($sformatf("path %0d: %0d clears seen at the DAC inside a window", p,
                     clear_listener.visible_clears[p]));
      check(clear_listener.visible_clears[p] >= CLEARS_PER_PATH, $sformatf(
            "path %0d: only %0d of %0d clears fell inside a window with signal", p,
            clear_listener.visible_clears[p], CLEARS_PER_PATH));
    end
  endfunction

endclass

// Reset asserted in mid-traffic, then a second run from scratch
class dr_tx_reset_test extends dr_tx_test_base;

  longint unsigned compared_before;
  longint unsigned nonzero_before;

  function new();
    cycle_limit = 200_000;
  endfunction

  task configure();
    basic_table(frame_length, 64, frame_length - 64, 4);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 1);
      set_cfr(p, 1, 16'd9000, 16'd9000, 16'd15000);
      random_carriers(p);
    end
    arm_commit();
  endtask

  virtual task run();
    configure();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(1) + 3000);

    // Reset with sources and strobes running
    env.reset(5);
    env.wait_out_of_reset();
    compared_before = scoreboard.compared;
    nonzero_before  = scoreboard.nonzero;
    configure();
    wait_until(strobe_cycle(4) + 400);

    // The second run must be scored with signal of its own, not only the first
    check(scoreboard.compared - compared_before >= minimum_compared,
          $sformatf("only %0d DAC values compared after the reset",
                    scoreboard.compared - compared_before));
    check(scoreboard.nonzero - nonzero_before >= minimum_nonzero,
          $sformatf("only %0d nonzero DAC values expected after the reset",
                    scoreboard.nonzero - nonzero_before));
  endtask

endclass
