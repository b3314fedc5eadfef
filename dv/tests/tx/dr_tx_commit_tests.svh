// Retunes, CFR from the first commit, late arm and window-table changes

class dr_tx_retune_test extends dr_tx_test_base;

  int unsigned stages = 0;

  function new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    dr_rand_path cfgs[$];
    longint assigned[DR_MAX_PATHS];
    apply_tdd(draw_table(frame_length / 2, 64, frame_length / 2 - 64, 3));
    for (int p = 0; p < env.paths; p++) begin
      if (stages != 0) cfgs.push_back(draw_path(p, stages, 16'd9000, 16'd10000, 16'd16000));
      else cfgs.push_back(draw_path(p));
      apply_path(p, cfgs[p]);
      fill_sources(p, cfgs[p]);
    end
    write_path_enables(cfgs);
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    // New steps and gains, the rates stay
    wait_until(strobe_cycle(1) + 100);
    for (int p = 0; p < env.paths; p++)
      for (int c = 0; c < env.carriers; c++) apply_carrier(p, c, cfgs[p].carriers[c], 1);
    arm_commit();

    // Peaks after the retune, so that the new pulse is played
    wait_until(strobe_cycle(2) + 1000);
    for (int p = 0; p < env.paths; p++) assigned[p] = model.path[p].stage[0].assigned;
    wait_until(strobe_cycle(3) + 400);
    check(model.tdd.commits_applied == 2,
          $sformatf("model applied %0d commits", model.tdd.commits_applied));
    if (stages != 0)
      for (int p = 0; p < env.paths; p++)
        check(model.path[p].stage[0].assigned > assigned[p],
              $sformatf("path %0d: no peak in stage 1 after the retune", p));
  endtask

endclass

class dr_tx_cfr_retune_test extends dr_tx_retune_test;
  function new();
    stages = 2;
  endfunction
endclass

// CFR and clipper on from the first commit after reset
class dr_tx_cfr_first_test extends dr_tx_test_base;

  function new();
    cycle_limit = 150_000;
  endfunction

  virtual task run();
    basic_table(frame_length, 16, frame_length - 16, 4);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 2);
      set_cfr(p, 2, 16'd8000, 16'd9000, 16'd14000, 16 + p);
      random_carriers(p);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(2) + 400);
    for (int p = 0; p < env.paths; p++) begin
      check(model.path[p].stage[0].assigned > 0, $sformatf("path %0d: no peak in stage 1", p));
      check_path_status(p);
    end
  endtask

endclass

// An arm after the boundary waits one more frame and sets TABLE_LATE
class dr_tx_late_arm_test extends dr_tx_test_base;

  function new();
    cycle_limit = 250_000;
  endfunction

  virtual task run();
    dr_rand_path cfgs[$];
    dr_rand_tdd tdd;
    tdd = draw_table(frame_length / 4, 40, frame_length / 4 - 40, 2);
    apply_tdd(tdd);
    for (int p = 0; p < env.paths; p++) begin
      cfgs.push_back(draw_path(p));
      apply_path(p, cfgs[p]);
      fill_sources(p, cfgs[p]);
    end
    write_path_enables(cfgs);
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(1) + 50);
    check_events(0, 0, "after the first commit");

    // Armed between the boundary and its strobe
    for (int p = 0; p < env.paths; p++) reg_write("CAR_NCO", cfgs[p].carriers[0].retune_step(), p, 0);
    tdd = draw_table(frame_length / 4, 40, frame_length / 4 - 40, 5);
    apply_tdd(tdd);
    wait_until(boundary_before(2) + 60);
    arm_commit();
    wait_until(strobe_cycle(2) + 50);
    check(model.tdd.late_arms == 1, $sformatf("model saw %0d late arms", model.tdd.late_arms));
    check_events(0, 1, "after the late arm");
    wait_until(strobe_cycle(3) + 100);
    check(model.tdd.decisions.size() == 2,
          $sformatf("model took %0d decisions", model.tdd.decisions.size()));

    // Armed 250 cycles before a boundary, so the pulse build is still busy
    for (int p = 0; p < env.paths; p++) reg_write("CAR_NCO", cfgs[p].carriers[1].retune_step(), p, 1);
    wait_until(boundary_before(4) - 250);
    arm_commit();
    wait_until(strobe_cycle(4) + 50);
    check_events(1, 0, "after the arm during a build");
    check(model.tdd.commits_applied == 2, "deferred commit applied too early");
    wait_until(strobe_cycle(5) + 400);
    check(model.tdd.commits_applied == 3,
          $sformatf("model applied %0d commits", model.tdd.commits_applied));
  endtask

endclass

// New window table across a frame, with a window at frame position 0 and
// one that spans the frame boundary
class dr_tx_window_change_test extends dr_tx_test_base;

  function new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    dr_rand_path cfgs[$];
    dr_rand_tdd tdd;
    longint frame_cycles;
    frame_cycles = frame_length;
    tdd = new();
    tdd.require(tdd.randomize() with {
      frame_length == frame_cycles;
      period == frame_cycles;
      ramp_log2 == 4;
      window_enable[0] == 1;
      window_start[0] == frame_cycles - 300;
      window_stop[0] == 200;
      window_enable[1] == 1;
      window_start[1] == 2000;
      window_stop[1] == 2600;
      window_enable[2] == 0;
      window_start[2] == 0;
      window_stop[2] == 0;
      window_enable[3] == 0;
      window_start[3] == 0;
      window_stop[3] == 0;
    }, "for the first table");
    apply_tdd(tdd);
    for (int p = 0; p < env.paths; p++) begin
      cfgs.push_back(draw_path(p, 0, 0, 0, 0, 1));
      apply_path(p, cfgs[p]);
      fill_sources(p, cfgs[p]);
    end
    write_path_enables(cfgs);
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    // Second table from the frame at strobe 2
    wait_until(strobe_cycle(1) + 100);
    tdd.require(tdd.randomize() with {
      frame_length == frame_cycles;
      period == frame_cycles;
      ramp_log2 == 6;
      foreach (window_enable[w]) window_enable[w] == 1;
      window_start[0] == 0;
      window_stop[0] == 1000;
      window_start[1] == 1500;
      window_stop[1] == 1564;
      window_start[2] == 3000;
      window_stop[2] == 3700;
      window_start[3] == 3650;
      window_stop[3] == 4000;
    }, "for the second table");
    apply_tdd(tdd);
    arm_commit();

    // Third table with a new period and no ramp
    wait_until(strobe_cycle(2) + 100);
    tdd.require(tdd.randomize() with {
      frame_length == frame_cycles;
      period == 2048;
      ramp_log2 == 0;
      window_enable[0] == 1;
      window_start[0] == 0;
      window_stop[0] == 700;
      window_enable[1] == 0;
      window_start[1] == 0;
      window_stop[1] == 0;
      window_enable[2] == 0;
      window_start[2] == 0;
      window_stop[2] == 0;
      window_enable[3] == 1;
      window_start[3] == 1800;
      window_stop[3] == 100;
    }, "for the third table");
    apply_tdd(tdd);
    arm_commit();
    wait_until(strobe_cycle(4) + 400);

    // Both later tables must have been taken, or the run checked only the first
    check(model.tdd.commits_applied == 3,
          $sformatf("model applied %0d commits", model.tdd.commits_applied));
    check_events(0, 0, "after the third table");
  endtask

endclass

// A strobe moved off its prediction, then a missing one
class dr_tx_strobe_move_test extends dr_tx_test_base;

  function new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    basic_table(frame_length / 2, 100, frame_length / 2 - 100, 3);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 1);
      set_cfr(p, 1, 16'd9000, 16'd9000, 16'd0);
      random_carriers(p);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    // Strobe 2 is left out and strobe 3 comes 37 cycles late, then strobe 4 is
    // left out too
    wait_until(strobe_cycle(1) + 100);
    env.strobe.move_next(8192 + 37);
    wait_until(strobe_cycle(3) + 37 + 100);
    env.strobe.skip_next();
    wait_until(strobe_cycle(5) + 37 + 400);

    // Predicted strobes 2, 3 and 4 are missing, and the late strobe 3 is the
    // one mismatch, after which the timer follows the moved strobes
    check(model.tdd.mismatches == 1 && model.tdd.missing_strobes == 3,
          $sformatf("model saw %0d mismatches and %0d missing strobes", model.tdd.mismatches,
                    model.tdd.missing_strobes));
    check_strobe_events();
  endtask

  // Nothing clears the event bits in this test, so both registers hold every
  // event the model has seen since reset
  task check_strobe_events();
    bit [31:0] value;
    bit [ 3:0] expected;
    expected = model.tdd.events;
    reg_read("EVENT_STATUS", value);
    check(value[3:0] == expected, $sformatf("EVENT_STATUS reads 0x%0h, model expects 0x%0h",
                                            value[3:0], expected));
    reg_read("IRQ_STATUS", value);
    check(value[dr_reg_map::IRQ_COMMIT_DEFERRED+:4] == expected, $sformatf(
          "IRQ_STATUS bits 12 to 9 read 0x%0h, model expects 0x%0h",
          value[dr_reg_map::IRQ_COMMIT_DEFERRED+:4], expected));
  endtask

endclass
