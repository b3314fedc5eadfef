// Actuator loads, bank swaps and branch structure changes

class dr_tx_lut_test extends dr_tx_test_base;

  function new();
    cycle_limit = 250_000;
  endfunction

  // An immediate commit placed so that its swap falls in a window gap
  task commit_in_gap(int p, bit bank, longint period, longint stop);
    longint gap_middle;
    longint now;
    now = env.sys.cycle;
    gap_middle = first_strobe + stop + 256;
    while (gap_middle - 40 < now + 50) gap_middle += period;
    wait_until(gap_middle - 40);
    dpd_commit(p, bank, 0);
  endtask

  virtual task run();
    longint period;
    period = frame_length / 2;
    basic_table(period, 256, period - 256, 3);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 1, 0);
      random_carriers(p);
      load_random_set(p, 1, 8'h03, 32'h0000_0030, 32'h0000_0050);
      dpd_commit(p, 1, 0);
    end
    arm_commit();
    start_strobes(6000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(1) + 100);

    // Refused: the active bank, then the pending bank and a second commit
    load_random_set(0, 1, 8'h01, 0, 0);
    load_random_set(0, 0, 8'h07, 32'h0000_0520, 32'h0000_0301);
    dpd_commit(0, 0, 1);
    load_random_set(0, 0, 8'h01, 0, 0);
    dpd_commit(0, 1, 1);
    check(model.path[0].dpd.bank_pending[0], "bank 0 pending in the model");
    check_path_status(0);
    wait_until(strobe_cycle(2) + 100);
    check(model.path[0].dpd.active_bank == 0, "bank 0 active after the strobe");
    check_path_status(0);

    // Immediate swap back, inside a gap
    load_random_set(0, 1, 8'h83, 32'hF000_0001, 32'h1000_0002);
    commit_in_gap(0, 1, period, period - 256);
    if (env.paths > 1) begin
      load_random_set(1, 0, 8'h11, 32'h0009_0000, 32'h000F_0000);
      dpd_commit(1, 0, 1);
    end
    wait_until(strobe_cycle(3) + 400);
    check(listener.checked_responses > 600, "actuator responses checked");
  endtask

endclass

// Branch enables and delays change through the idle bank at each strobe
class dr_tx_branch_test extends dr_tx_test_base;

  function new();
    cycle_limit = 300_000;
  endfunction

  virtual task run();
    bit active;
    dr_rand_dpd dpd;
    basic_table(frame_length, 128, frame_length - 128, 5);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 1, 0);
      random_carriers(p);
      load_random_set(p, 1, 8'h01, 0, 0);
      dpd_commit(p, 1, 0);
    end
    arm_commit();
    start_strobes(6000);
    wait_until(first_strobe + 2);
    start_all_sources();
    active = 1;
    for (int k = 1; k <= 3; k++) begin
      wait_until(strobe_cycle(k) + 100);
      for (int p = 0; p < env.paths; p++) begin
        dpd = new($sformatf("path %0d bank %0d structure", p, !active));
        dpd.require(dpd.randomize() with {branches[0] == 1;});
        dpd.print();
        load_random_set(p, !active, dpd.branches, dpd.sample_delays, dpd.bin_delays);
      end
      for (int p = 0; p < env.paths; p++) dpd_commit(p, !active, 1);
      active = !active;
    end
    wait_until(strobe_cycle(4) + 400);

    // Every strobe commit swapped, so the bank of the last load is active
    for (int p = 0; p < env.paths; p++) begin
      check(model.path[p].dpd.active_bank == active,
            $sformatf("path %0d: bank %0d active after three strobe swaps", p,
                      model.path[p].dpd.active_bank));
      check_path_status(p);
    end
  endtask

endclass

// Two windows 64 samples apart with CFR peaks and actuator memory at the edges
class dr_tx_close_windows_test extends dr_tx_test_base;

  function new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    set_tdd(frame_length, frame_length / 2, 0);
    set_window(0, 1, 1000, 2000);
    set_window(1, 1, 2032, 3000);
    reg_write("PATH_ENABLE", 32'((1 << env.paths) - 1));
    for (int p = 0; p < env.paths; p++) begin
      set_tx_gain(p, 16'h4000);
      set_path_ctrl(p, 1, 2);
      set_cfr(p, 2, 16'd5000, 16'd6000, 16'd15000);
      random_carriers(p, 1);
      load_random_set(p, 1, 8'h07, 32'h0000_0F80, 32'h0000_0F0F);
      dpd_commit(p, 1, 0);
    end
    arm_commit();
    start_strobes(6000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(3) + 400);
    for (int p = 0; p < env.paths; p++)
      check(model.path[p].stage[0].edge_peaks >= 4,
            $sformatf("path %0d: %0d peaks within 16 cycles of a window edge", p,
                      model.path[p].stage[0].edge_peaks));
  endtask

endclass
