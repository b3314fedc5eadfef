// Output stage: ramps, gain saturation, the protection threshold and meters

// A new window table with every ramp length in turn, random window lengths
// and short gaps, and a few frames at a gain above unity
class dr_tx_ramps_test extends dr_tx_test_base;

  function new();
    cycle_limit = 300_000;
  endfunction

  // Four windows from cycle 64 on, some shorter than their two ramps. The
  // class keeps every window longer than its ramps and the ramp code at 8 or
  // below, so those two constraints are off here.
  task random_table(int unsigned ramp);
    dr_rand_tdd tdd;
    longint frame_cycles;
    frame_cycles = frame_length;
    tdd = new();
    tdd.c_windows.constraint_mode(0);
    tdd.c_ramp.constraint_mode(0);
    tdd.require(tdd.randomize() with {
      frame_length == frame_cycles;
      repeats == 1;
      ramp_log2 == ramp;
      foreach (window_enable[w]) window_enable[w] == 1;
      foreach (window_start[w]) window_stop[w] - window_start[w] inside {[1 : 600]};
      window_start[0] == 64;
      window_start[1] - window_stop[0] inside {[1 : 30]};
      window_start[2] - window_stop[1] inside {[1 : 30]};
      window_start[3] - window_stop[2] inside {[1 : 30]};
    });
    apply_tdd(tdd);
  endtask

  virtual task run();
    int unsigned ramps[10] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 12};
    reg_write("PATH_ENABLE", 32'((1 << env.paths) - 1));
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 0);
      set_tx_gain(p, 16'h4000);
      random_carriers(p);
    end
    random_table(ramps[0]);
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    for (int k = 1; k < 10; k++) begin
      wait_until(strobe_cycle(k) + 100);
      random_table(ramps[k]);
      if (k == 5 || k == 7)
        for (int p = 0; p < env.paths; p++) set_tx_gain(p, (k == 5) ? 16'hB000 : 16'h4000);
      arm_commit();
    end
    wait_until(strobe_cycle(11) + 400);
    for (int p = 0; p < env.paths; p++)
      check(model.path[p].txout.saturations > 0, $sformatf("path %0d: no output saturation", p));
    quiesce_and_check_counters();
  endtask

endclass

// A constant carrier on path 0, protection set one code above and one code
// below the largest mean power of 16 output samples
class dr_tx_protect_edge_test extends dr_tx_test_base;

  localparam int unsigned TRIES = 64;

  function new();
    cycle_limit = 400_000;
  endfunction

  task play_constant(int p, int level);
    bit [31:0] samples[$];
    repeat (16) samples.push_back({16'(level / 2), 16'(level)});
    env.sources[p][0].set_samples(samples);
  endtask

  task commit_threshold(int k, bit [31:0] threshold);
    wait_until(strobe_cycle(k) + 100);
    reg_write("PROTECT_THRESHOLD", threshold, 0);
    arm_commit();
  endtask

  virtual task run();
    longint unsigned largest;
    longint unsigned limit;
    int k;
    bit [31:0] status;

    basic_table(frame_length, 64, frame_length - 64, 0);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 0);
      set_carrier(p, 0, 1, DR_RATE_122M88, 16'h4000, 32'd0);
      env.sources[p][0].period = 3;
      play_constant(p, 9000);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    // The largest 16-sample power sum inside a window, in steady state. The
    // level is stepped until the sum is a multiple of 16, so that one setting
    // puts the mean power exactly at the threshold.
    k = 1;
    begin
      longint cursor;
      cursor = strobe_cycle(1) + 400;
      for (int attempt = 0; attempt < TRIES; attempt++) begin
        if (cursor + 1300 > strobe_cycle(k) + frame_length - 400) begin
          k++;
          cursor = strobe_cycle(k) + 400;
        end
        wait_until(cursor + 300);
        model.path[0].txout.window_sum_max = 0;
        wait_until(cursor + 1300);
        largest = model.path[0].txout.window_sum_max;
        cursor += 1300;
        if (largest % 16 == 0) break;
        play_constant(0, 9000 + 7 * (attempt + 1));
      end
    end
    k++;
    info($sformatf("largest 16-sample power %0d", largest));
    check(largest > 0 && largest % 16 == 0, "no level put the mean power exactly on a code");
    limit = (largest + 15) / 16;

    // At the smallest threshold that holds, nothing trips
    commit_threshold(k, 32'(limit));
    wait_until(strobe_cycle(k + 1) + 3000);
    check(model.path[0].txout.protect_events == 0, "model tripped at the threshold");
    check_path_status(0);

    // One code lower it trips
    commit_threshold(k + 1, 32'(limit - 1));
    wait_until(strobe_cycle(k + 2) + 3000);
    check(model.path[0].txout.protect_events == 1, "model did not trip one code lower");
    check_path_status(0);
    reg_read("PATH_STATUS", status, 0);
    check(status[5], "path 0 protection not latched one code below the mean power");

    // Back at the threshold and cleared in the gap, it holds
    commit_threshold(k + 2, 32'(limit));
    wait_until(strobe_cycle(k + 4) - 20);
    reg_write("PATH_CMD", 32'd1, 0);
    wait_until(strobe_cycle(k + 4) + 3000);
    check_path_status(0);
    check(!model.path[0].txout.protect, "model protection still latched after the clear");
    quiesce_and_check_counters();
  endtask

endclass

// Average and peak meters against the model, with random meter windows and
// gains, and protection that trips and is cleared in the gaps
class dr_tx_meters_test extends dr_tx_test_base;

  localparam int unsigned FRAMES = 8;
  localparam int unsigned MARGIN = 4;

  int unsigned avg_compared;
  int unsigned peaks_compared;

  function new();
    cycle_limit = 300_000;
  endfunction

  task random_settings(int p);
    dr_rand_txout settings;
    settings = new($sformatf("path %0d output", p));
    settings.require(settings.randomize() with {
      meter_log2 inside {[0 : 7]};
      tx_gain inside {[16'h1000 : 16'h6000]};
      backoff_gain == 16'h0800;
    });
    reg_write("METER_CFG", 32'(settings.meter_log2), p);
    set_tx_gain(p, settings.tx_gain, settings.backoff_gain);
  endtask

  // A read accepted at edge h samples the meter in cycle h + 1
  task compare_average(int p);
    dr_axil_item item;
    bit near_update;
    longint unsigned expected;
    item = env.axil.post_read(reg_addr("METER_AVG", p));
    env.axil.wait_done(item);
    expected = model.path[p].txout.meter_avg_at(longint'(item.addr_cycle) + 1 - model.origin,
                                                MARGIN, near_update);
    if (near_update) return;
    avg_compared++;
    if (longint'(item.data) != expected)
      dr_report::error($sformatf(
                       "METER_AVG of path %0d sampled in cycle %0d reads %0d, model %0d",
                       p,
                       item.addr_cycle + 1,
                       item.data,
                       expected
                       ));
  endtask

  // Read in the gap, where dac_data is zero, so the clear cannot lose a sample
  task compare_peak(int p);
    bit [31:0] value;
    longint unsigned expected;
    reg_read("METER_PEAK", value, p);
    expected = model.path[p].txout.take_peak();
    peaks_compared++;
    if (longint'(value) != expected)
      dr_report::error($sformatf("METER_PEAK of path %0d reads %0d, model %0d", p, value, expected
                       ));
  endtask

  virtual task run();
    basic_table(frame_length, 256, frame_length - 256, 4);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 0);
      random_carriers(p);
      random_settings(p);
      reg_write("PROTECT_THRESHOLD", (p == 0) ? 32'h0100_0000 : 32'd0, p);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(1) - 100);
    for (int p = 0; p < env.paths; p++) compare_peak(p);

    for (int k = 1; k <= FRAMES; k++) begin
      repeat (12) begin
        wait_until(longint'(env.sys.cycle) + $urandom_range(600, 50));
        compare_average($urandom_range(env.paths - 1, 0));
      end
      wait_until(strobe_cycle(k + 1) - 100);
      for (int p = 0; p < env.paths; p++) begin
        compare_peak(p);
        compare_average(p);
        random_settings(p);
      end
      reg_write("PATH_CMD", 32'd1, 0);
      arm_commit();
    end
    info($sformatf("meter reads compared: %0d average, %0d peak", avg_compared, peaks_compared));
    check(avg_compared >= FRAMES * 8, "too few average reads away from an update");
    check(model.path[0].txout.protect_events >= 2, "path 0 protection tripped less than twice");
    quiesce_and_check_counters();
  endtask

endclass
