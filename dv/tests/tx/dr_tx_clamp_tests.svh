// Field values that software can write and the specification clamps. Path 0 gets the out-of-range code and path 1 the value it acts as,
// with the same carrier samples, so the two DAC streams must be identical,
// and both are also compared with the model.

class dr_tx_clamp_test extends dr_tx_test_base;

  function new();
    cycle_limit = 150_000;
  endfunction

  virtual task run();
    dr_rand_path cfg;
    dr_rand_path both[$];
    dr_rand_txout windows;
    bit [31:0] ctrl;
    int unsigned low_window;
    int unsigned high_window;

    // Ramp code 13 acts as 8
    apply_tdd(draw_table(frame_length / 2, 64, frame_length / 2 - 64, 8));
    reg_write("TDD_RAMP", 32'd13);

    // Both CFR stages on, carrier 0 at 122.88 MS/s for the rate code change
    cfg = new_path_cfg(0);
    cfg.carrier_gain_low  = 16'h1800;
    cfg.carrier_gain_high = 16'h4000;
    cfg.require(cfg.randomize() with {
      enable == 1;
      carrier_enable == 4'hF;
      rate[0] == DR_RATE_122M88;
      cfr_stages == 2;
      foreach (threshold[s]) threshold[s] inside {[7000 : 10000]};
      clip inside {[12000 : 16000]};
      dpd_enable == 0;
      sync_enable == 0;
      tx_gain == 16'h4000;
      backoff_gain == 16'h1000;
    });
    for (int p = 0; p < 2; p++) begin
      apply_path(p, cfg);
      both.push_back(cfg);
    end
    fill_sources(0, cfg);
    for (int c = 0; c < env.carriers; c++) begin
      env.sources[1][c].period = env.sources[0][c].period;
      env.sources[1][c].set_samples(env.sources[0][c].samples);
    end

    // Stage count 3 acts as 2, half windows below 16 as 16 and above 32 as 32
    windows = new("path 0 half windows");
    windows.require(windows.randomize() with {
      half_window[0] < 16;
      half_window[1] > 32;
    });
    low_window  = windows.half_window[0];
    high_window = windows.half_window[1];
    info($sformatf("path 0: CFR stages 3, half windows %0d and %0d", low_window, high_window));
    reg_write("PATH_CTRL", cfg.ctrl_word() | 32'h6, 0);
    reg_write("CFR1_CFG", {10'd0, 6'(low_window), cfg.threshold[0]}, 0);
    reg_write("CFR2_CFG", {10'd0, 6'(high_window), cfg.threshold[1]}, 0);
    reg_write("CFR1_CFG", {10'd0, 6'd16, cfg.threshold[0]}, 1);
    reg_write("CFR2_CFG", {10'd0, 6'd32, cfg.threshold[1]}, 1);
    write_path_enables(both);
    for (int p = 0; p < 2; p++) env.dac_monitor.keep[p] = 1;
    arm_commit();
    start_strobes(3000);

    // The sources start well before the carriers, so each has a backlog and
    // fills its FIFO one sample per cycle from the enable on. With sources
    // on time the random offsets inside a period can move the first pull of
    // one path and not of the other.
    wait_until(first_strobe - 200);
    for (int p = 0; p < 2; p++)
      for (int c = 0; c < env.carriers; c++) env.sources[p][c].start();

    // Rate code 3 acts as 122.88 MS/s in the upconverter. It adds nothing to
    // the CFR pulse, so both stages go off for this frame.
    wait_until(strobe_cycle(1) + 100);
    for (int p = 0; p < 2; p++) begin
      reg_read("PATH_CTRL", ctrl, p);
      ctrl[2:1] = 0;
      reg_write("PATH_CTRL", ctrl, p);
    end
    reg_write("CAR_CFG", {cfg.carriers[0].gain, 13'd0, 2'd3, 1'b1}, 0, 0);
    arm_commit();

    wait_until(strobe_cycle(3) + 400);
    check(model.tdd.commits_applied == 2,
          $sformatf("model applied %0d commits", model.tdd.commits_applied));
    compare_paths();
  endtask

  function void compare_paths();
    int unsigned nonzero;
    int unsigned differences;
    check(env.dac_monitor.record[0].size() == env.dac_monitor.record[1].size(),
          "DAC records of the two paths differ in length");
    foreach (env.dac_monitor.record[0][i]) begin
      dr_dac_sample_t first;
      dr_dac_sample_t second;
      if (i >= env.dac_monitor.record[1].size()) break;
      first  = env.dac_monitor.record[0][i];
      second = env.dac_monitor.record[1][i];
      if (first.valid !== second.valid || first.data !== second.data) begin
        differences++;
        if (differences <= 10)
          dr_report::error($sformatf(
                           "cycle %0d: path 0 DAC %0b 0x%016h, path 1 %0b 0x%016h", first.cycle,
                           first.valid, first.data, second.valid, second.data));
      end
      if (first.valid === 1'b1 && first.data != 0) nonzero++;
    end
    info($sformatf("paths 0 and 1 compared over %0d cycles, %0d nonzero, %0d differences",
                   env.dac_monitor.record[0].size(), nonzero, differences));
    check(differences == 0, $sformatf("%0d cycles differ between the paths", differences));
    check(nonzero >= 10_000, $sformatf("only %0d nonzero DAC cycles compared", nonzero));
  endfunction

endclass

// A frame length below FRAME_MIN, which the timer cannot synchronize to
class dr_tx_frame_min_test extends dr_tx_test_base;

  function new();
    cycle_limit = 150_000;
  endfunction

  virtual task run();
    dr_rand_path cfgs[$];
    apply_tdd(draw_table(frame_length / 2, 64, frame_length / 2 - 64, 3));
    for (int p = 0; p < env.paths; p++) begin
      cfgs.push_back(draw_path(p));
      apply_path(p, cfgs[p]);
      fill_sources(p, cfgs[p]);
      env.dac_monitor.keep[p] = 1;
    end
    write_path_enables(cfgs);
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    // The commit drops the timer out of sync at the boundary before strobe
    // 2, and the strobes after it cannot lock it again
    wait_until(strobe_cycle(1) + 100);
    reg_write("TDD_FRAME_LENGTH", 32'd1000);
    arm_commit();
    wait_until(strobe_cycle(2) + 100);
    check_synchronized(0, "after the commit of frame length 1000");

    // The right length again, decided at strobe 3 while the timer is out of
    // sync, so the windows come back from strobe 4 on
    reg_write("TDD_FRAME_LENGTH", 32'(frame_length));
    arm_commit();
    wait_until(strobe_cycle(3) + 100);
    check_synchronized(1, "after the commit of frame length 8192");
    wait_until(strobe_cycle(5) + 400);
    check(model.tdd.commits_applied == 3,
          $sformatf("model applied %0d commits", model.tdd.commits_applied));
    check_quiet(strobe_cycle(2), strobe_cycle(4) + 63);
  endtask

  task check_synchronized(bit expected, string when);
    bit [31:0] status;
    reg_read("STATUS", status);
    check(status[dr_reg_map::STATUS_SYNCED] == expected,
          $sformatf("%s: STATUS.SYNCHRONIZED reads %0b", when, status[dr_reg_map::STATUS_SYNCED]));
  endtask

  // Without sync every window stays closed, so the DAC carries zeros
  function void check_quiet(longint first, longint last);
    int unsigned nonzero;
    int unsigned seen;
    for (int p = 0; p < 2; p++)
      foreach (env.dac_monitor.record[p][i]) begin
        dr_dac_sample_t sample;
        sample = env.dac_monitor.record[p][i];
        if (longint'(sample.cycle) < first || longint'(sample.cycle) > last) continue;
        seen++;
        if (sample.data != 0) nonzero++;
      end
    info($sformatf("out of sync from cycle %0d to %0d: %0d DAC cycles, %0d nonzero", first, last,
                   seen, nonzero));
    check(seen > 0, "no DAC cycle recorded while the timer was out of sync");
    check(nonzero == 0, $sformatf("%0d nonzero DAC cycles while the timer was out of sync", nonzero));
  endfunction

endclass
