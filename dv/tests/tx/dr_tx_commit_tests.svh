// Retunes, CFR from the first commit, late arm and window-table changes

class dr_tx_retune_test extends dr_tx_test_base;

  int unsigned stages = 0;

  function new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    basic_table(frame_length / 2, 64, frame_length / 2 - 64, 3);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, stages);
      if (stages != 0) set_cfr(p, stages, 16'd9000, 16'd10000, 16'd16000);
      random_carriers(p);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    // New steps and gains, the rates stay
    wait_until(strobe_cycle(1) + 100);
    for (int p = 0; p < env.paths; p++)
      for (int c = 0; c < env.carriers; c++) begin
        bit [31:0] value;
        reg_read("CAR_CFG", value, p, c);
        value[31:16] = 16'($urandom_range(16'h4000, 16'h1800));
        reg_write("CAR_CFG", value, p, c);
        reg_write("CAR_NCO", random_step(), p, c);
      end
    arm_commit();
    wait_until(strobe_cycle(3) + 400);
    check(model.tdd.commits_applied == 2,
          $sformatf("model applied %0d commits", model.tdd.commits_applied));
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
    basic_table(frame_length / 4, 40, frame_length / 4 - 40, 2);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 0);
      random_carriers(p);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(1) + 50);
    check_events(0, 0, "after the first commit");

    // Armed between the boundary and its strobe
    for (int p = 0; p < env.paths; p++) reg_write("CAR_NCO", random_step(), p, 0);
    reg_write("TDD_RAMP", 32'd5);
    wait_until(boundary_before(2) + 60);
    arm_commit();
    wait_until(strobe_cycle(2) + 50);
    check(model.tdd.late_arms == 1, $sformatf("model saw %0d late arms", model.tdd.late_arms));
    check_events(0, 1, "after the late arm");
    wait_until(strobe_cycle(3) + 100);
    check(model.tdd.decisions.size() == 2,
          $sformatf("model took %0d decisions", model.tdd.decisions.size()));

    // Armed 250 cycles before a boundary, so the pulse build is still busy
    for (int p = 0; p < env.paths; p++) reg_write("CAR_NCO", random_step(), p, 1);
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
    set_tdd(frame_length, frame_length, 4);
    set_window(0, 1, frame_length - 300, 200);
    set_window(1, 1, 2000, 2600);
    reg_write("PATH_ENABLE", 32'((1 << env.paths) - 1));
    for (int p = 0; p < env.paths; p++) begin
      set_tx_gain(p, 16'h4000);
      set_path_ctrl(p, 0, 0);
      random_carriers(p, 1);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    // Second table from the frame at strobe 2
    wait_until(strobe_cycle(1) + 100);
    reg_write("TDD_RAMP", 32'd6);
    set_window(0, 1, 0, 1000);
    set_window(1, 1, 1500, 1564);
    set_window(2, 1, 3000, 3700);
    set_window(3, 1, 3650, 4000);
    arm_commit();

    // Third table with a new period and no ramp
    wait_until(strobe_cycle(2) + 100);
    reg_write("TDD_RAMP", 32'd0);
    reg_write("TDD_PERIOD", 32'd2048);
    set_window(0, 1, 0, 700);
    set_window(1, 0, 0, 0);
    set_window(2, 0, 0, 0);
    set_window(3, 1, 1800, 100);
    arm_commit();
    wait_until(strobe_cycle(4) + 400);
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
  endtask

endclass
