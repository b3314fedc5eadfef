// Software loads through the actuator port, scored with the port-fed model

class dr_adapt_port_loads_test extends dr_adapt_test_base;

  function new();
    super.new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    frame_length = 8192;
    basic_table(frame_length, 128, frame_length - 128, 3);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 1, 0);
      random_carriers(p);
    end
    arm_commit();
    start_strobes(2000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(1) + 600);

    // Immediate swaps in the middle of windows, on both paths
    for (int round = 0; round < 6; round++) begin
      for (int p = 0; p < env.paths; p++) begin
        bit bank;
        bank = !model.path[p].dpd.active_bank;
        load_drawn_set(p, bank, round == 0);
        run_cycles($urandom_range(300, 1));
        dpd_commit(p, bank, 0);
      end
      run_cycles($urandom_range(2000, 200));
    end

    // A strobe swap, and writes refused while it is pending
    begin
      bit bank;
      bank = !model.path[0].dpd.active_bank;
      load_random_set(0, bank, 8'h07, 32'h0000_0321, 32'h0000_0123);
      dpd_commit(0, bank, 1);
      load_random_set(0, bank, 8'h01, 0, 0);
      wait_until(env.strobe.next_strobe() + 200);
      check(model.path[0].dpd.active_bank == bank, "strobe swap applied in the model");
      check_path_status(0);
    end
    run_cycles(1000);
    check(adapt.commit_count(0) >= 7, $sformatf("%0d commits seen on path 0", adapt.commit_count(0)
          ));
    check(adapt.port_refusals[0] > 0, "no refused request seen on path 0");
  endtask
endclass

// Immediate swaps inside windows, scored on every DAC sample across each swap
class dr_tx_dpd_immediate_swap_test extends dr_adapt_test_base;
  localparam int ROUNDS = 10;

  // Actuator input cycles on either side of the first pair from the new bank
  // that must lie in one window
  localparam longint MARGIN = 32;

  function new();
    super.new();
    cycle_limit = 400_000;
  endfunction

  // The first pair from the new bank enters the actuator four cycles before
  // the commit is accepted
  function bit inside_window(longint accepted);
    dr_pair_t first;
    first = adapt.reference_at(accepted - 4);
    if (!first.side.window) return 0;
    for (longint t = accepted - 4 - MARGIN; t <= accepted - 4 + MARGIN; t++) begin
      dr_pair_t pair;
      pair = adapt.reference_at(t);
      if (!pair.side.window || pair.side.window_seq != first.side.window_seq) return 0;
    end
    return 1;
  endfunction

  // Frame positions 1,000 to 6,300 keep the swap far from both window edges
  task wait_window_middle();
    while ((env.sys.cycle - first_strobe) % frame_length < 1000 ||
           (env.sys.cycle - first_strobe) % frame_length > 6000)
      run_cycles(50);
    run_cycles($urandom_range(300, 0));
  endtask

  virtual task run();
    int interior;

    frame_length = 8192;
    basic_table(frame_length, 128, frame_length - 128, 3);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 1, 0);
      random_carriers(p);
    end
    adapt.reference_path = 0;
    arm_commit();
    start_strobes(2000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(1) + 600);

    // First set, then random sets with memory taps on alternating banks
    for (int round = 0; round <= ROUNDS; round++) begin
      for (int p = 0; p < env.paths; p++) begin
        bit bank;
        bank = !model.path[p].dpd.active_bank;
        load_drawn_set(p, bank, round == 0);
        wait_window_middle();
        dpd_commit(p, bank, 0);
        run_cycles(64);
        check_path_status(p);
      end
    end
    run_cycles(2000);

    check(adapt.commit_count(0) == ROUNDS + 1, $sformatf(
          "%0d commits seen on path 0, %0d expected", adapt.commit_count(0), ROUNDS + 1));
    interior = 0;
    foreach (adapt.commits[0][k]) begin
      if (adapt.commits[0][k].at_strobe) continue;
      if (inside_window(adapt.commits[0][k].cycle)) interior++;
      else info($sformatf("commit at cycle %0d is near a window edge", adapt.commits[0][k].cycle));
    end
    check(interior == ROUNDS + 1, $sformatf(
          "%0d of %0d immediate swaps on path 0 inside a window", interior, ROUNDS + 1));
  endtask
endclass
