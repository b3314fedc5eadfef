// Pair mode on pair 0: the pair swap and pair protection, seen from the DAC

// One software set for one path of a pair swap. Branch 0 indexes by its own
// power, one other branch by the partner's and one by the joint power.
class dr_rand_pair_set extends dr_rand_item;
  rand bit [ 2:0] partner_branch;
  rand bit [ 2:0] joint_branch;
  rand bit [ 7:0] extra_branches;
  rand bit [15:0] extra_sources;
  rand bit [31:0] sample_delays;
  rand bit [31:0] bin_delays;
  rand bit        first_path;
  rand bit        at_strobe_first;
  rand bit        at_strobe_second;
  rand bit        hold_strobe;

  constraint branches_c {
    partner_branch != 0;
    joint_branch != 0;
    partner_branch != joint_branch;
  }

  constraint delays_c {
    (sample_delays & 32'h7777_7777) == sample_delays;
    (bin_delays & 32'h3333_3333) == bin_delays;
  }

  function new(string name = "pair set");
    super.new(name);
  endfunction

  function bit [7:0] enables();
    return extra_branches | 8'h01 | (8'h01 << partner_branch) | (8'h01 << joint_branch);
  endfunction

  // Sources of the extra branches stay random, reserved code 3 included
  function bit [15:0] sources();
    bit [15:0] word;
    word = extra_sources;
    word[1:0] = DR_SOURCE_OWN;
    word[2*partner_branch+:2] = DR_SOURCE_PARTNER;
    word[2*joint_branch+:2] = DR_SOURCE_JOINT;
    return word;
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s branches 0x%02h, sources 0x%04h, sample delays 0x%08h, bin delays 0x%08h, first path %0d, at_strobe %0b then %0b, held over a strobe %0b",
        name,
        enables(),
        sources(),
        sample_delays,
        bin_delays,
        first_path,
        at_strobe_first,
        at_strobe_second,
        hold_strobe
    );
  endfunction
endclass

// Two DC bands against one pair threshold
class dr_rand_pair_power extends dr_rand_item;
  rand bit          [15:0] level_even;
  rand bit          [15:0] level_odd;
  rand bit          [15:0] backoff_gain;
  rand bit                 clear_path;

  // Threshold as a share of the summed window power, in 1/256
  rand int unsigned        share;

  constraint level_c {
    level_even inside {[16'd3000 : 16'd7000]};
    level_odd inside {[16'd3000 : 16'd7000]};
    level_even <= level_odd + level_odd / 8;
    level_odd <= level_even + level_even / 8;
  }

  constraint gain_c {
    backoff_gain inside {[16'h0400 : 16'h0c00]};
    share inside {[160 : 216]};
  }

  function new(string name = "pair power");
    super.new(name);
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s levels %0d and %0d, backoff gain 0x%04h, threshold share %0d/256, clear on path %0d",
        name,
        level_even,
        level_odd,
        backoff_gain,
        share,
        clear_path
    );
  endfunction
endclass

virtual class dr_tx_pair_base extends dr_tx_actuator_base;

  task read_status(int p, output bit [31:0] value);
    reg_read("PATH_STATUS", value, p);
  endtask

endclass

// Software sets with partner and joint branches on both paths of pair 0.
// A commit on one path stays pending, over a strobe if drawn so, until the
// other path commits, and then both swap at the same frame strobe.
class dr_tx_pair_swap_test extends dr_tx_pair_base;

  localparam int ROUNDS = 4;

  function new();
    cycle_limit = 400_000;
  endfunction

  task expect_status(int p, bit active, bit [1:0] pending, string when);
    bit [31:0] status;
    read_status(p, status);
    check(status[8], $sformatf(
          "%s: path %0d PATH_STATUS 0x%03h, pair bit clear", when, p, status[8:0]));
    check(status[0] == active && status[4:3] == pending, $sformatf(
          "%s: path %0d PATH_STATUS 0x%03h, expected active bank %0d and pending 0b%02b",
          when,
          p,
          status[8:0],
          active,
          pending
          ));
  endtask

  task load_pair_set(int p, bit bank, dr_rand_pair_set set);
    bit [7:0] enables;
    enables = set.enables();
    for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
      bit [31:0] entries[128];
      if (!enables[k]) continue;
      random_lut(k, entries);
      load_lut(p, bank, k, entries);
    end
    reg_write("STRUCT_SOURCE", {16'd0, set.sources()}, p);
    write_structure(p, bank, enables, set.sample_delays, set.bin_delays);
  endtask

  virtual task run();
    bit active;
    env.axil.max_valid_delay = 0;
    env.axil.ready_percent   = 100;

    // One window through every strobe, so each swap lands mid-window
    set_tdd(frame_length, frame_length, 3);
    set_window(0, 1, 0, frame_length);
    reg_write("PATH_ENABLE", 32'((1 << env.paths) - 1));
    for (int p = 0; p < env.paths; p++) begin
      set_tx_gain(p, 16'h4000);
      set_path_ctrl(p, 1, 0);
      random_carriers(p);
      load_identity(p, 1);
      dpd_commit(p, 1, 0);
    end
    reg_write("PAIR_CTRL", 32'h1);
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(1) + 100);
    active = 1;
    for (int p = 0; p < 2; p++) expect_status(p, active, 2'b00, "after the pair commit");

    for (int round = 0; round < ROUNDS; round++) begin
      dr_rand_pair_set sets[2];
      int first;
      int second;
      bit idle;
      longint swap_strobe;
      idle = !active;
      for (int p = 0; p < 2; p++) begin
        sets[p] = new($sformatf("round %0d path %0d set", round, p));
        sets[p].require(sets[p].randomize() with {
                        first_path == (round % 2);
                        hold_strobe == ((round / 2) % 2);
                        });
        sets[p].print();
      end
      first  = sets[0].first_path;
      second = 1 - first;

      // First path alone, pending and held
      wait_early_in_frame();
      load_pair_set(first, idle, sets[first]);
      wait_clear_of_strobe();
      dpd_commit(first, idle, sets[0].at_strobe_first);
      run_cycles(10);
      expect_status(first, active, idle ? 2'b10 : 2'b01, $sformatf("round %0d, one commit", round));
      expect_status(second, active, 2'b00, $sformatf("round %0d, one commit", round));
      if (sets[0].hold_strobe) begin
        wait_until(env.strobe.next_strobe() + 100);
        expect_status(first, active, idle ? 2'b10 : 2'b01, $sformatf(
                      "round %0d, one commit over a strobe", round));
        expect_status(second, active, 2'b00, $sformatf("round %0d, one commit over a strobe", round
                      ));
      end

      // Second path, both pending until the strobe
      load_pair_set(second, idle, sets[second]);
      wait_clear_of_strobe(200);
      dpd_commit(second, idle, sets[0].at_strobe_second);
      swap_strobe = longint'(env.strobe.next_strobe());
      run_cycles(10);
      for (int p = 0; p < 2; p++)
      expect_status(p, active, idle ? 2'b10 : 2'b01, $sformatf("round %0d, both committed", round));
      check(longint'(env.sys.cycle) < swap_strobe - 20, $sformatf(
            "round %0d: status read too close to the strobe", round));
      wait_until(swap_strobe + 100);
      for (int p = 0; p < 2; p++)
      expect_status(p, idle, 2'b00, $sformatf("round %0d, after the strobe", round));
      active = idle;
    end
    wait_until(env.strobe.next_strobe() + 400);
  endtask

endclass

// Keeps every DAC pair of paths 0 and 1 as the design drove it
class dr_pair_protect_listener extends dr_tx_listener;

  dr_dac_sample_t seen[2][longint];

  function new(dr_tx_model model, dr_scoreboard scoreboard, int unsigned paths);
    super.new(model, scoreboard, paths);
  endfunction

  virtual function void dac_sample(int path, dr_dac_sample_t sample);
    super.dac_sample(path, sample);
    if (path < 2) seen[path][sample.cycle] = sample;
  endfunction

  function longint unsigned power(int p, longint cycle);
    longint unsigned sum;
    sum = 0;
    if (!seen[p].exists(cycle) || !seen[p][cycle].valid) return 0;
    for (int l = 0; l < DR_LANES; l++) begin
      longint i;
      longint q;
      i = longint'($signed(seen[p][cycle].data[l][15:0]));
      q = longint'($signed(seen[p][cycle].data[l][31:16]));
      sum += longint'(i * i + q * q);
    end
    return sum;
  endfunction

  function longint unsigned window(int p, longint t);
    longint unsigned sum;
    sum = 0;
    for (longint c = t - 7; c <= t; c++) sum += power(p, c);
    return sum;
  endfunction

endclass

// Two DC bands each below the threshold, first unpaired and then paired.
// The pair trips on the summed power, both paths back off in the same cycle
// within 16 cycles of the window, and a clear on one path clears both.
class dr_tx_pair_protect_test extends dr_tx_pair_base;

  localparam longint WINDOW_START = 64;
  localparam longint BACKOFF_LIMIT = 16;

  dr_pair_protect_listener pair_listener;

  function new();
    cycle_limit = 300_000;
    minimum_nonzero = 500;
  endfunction

  virtual function dr_tx_listener make_listener();
    pair_listener = new(model, scoreboard, env.paths);
    return pair_listener;
  endfunction

  task dc_band(int p, bit [15:0] level);
    bit [31:0] values[$];
    set_carrier(p, 0, 1, DR_RATE_122M88, 16'h4000, 32'd0);
    for (int c = 1; c < env.carriers; c++) set_carrier(p, c, 0, DR_RATE_122M88, 0, 0);
    repeat (64) values.push_back({16'd0, level});
    env.sources[p][0].period = dr_carrier_source::rate_period(DR_RATE_122M88);
    env.sources[p][0].set_samples(values);
  endtask

  task expect_protect(int p, bit expected, string when);
    bit [31:0] status;
    read_status(p, status);
    check(status[5] == expected, $sformatf(
          "%s: path %0d PATH_STATUS 0x%03h, protection %0b", when, p, status[8:0], expected));
  endtask

  // First window of the frame at strobe k whose pair sum trips, from the DAC
  // samples of the design, and the first backed-off pair of each path
  task check_trip_timing(int k, bit [31:0] threshold);
    longint trip;
    longint backoff[2];
    longint limit;
    longint unsigned full[2];
    longint gap;
    trip  = -1;
    limit = strobe_cycle(k) + 2000;

    // Start from the gap before the window
    gap   = strobe_cycle(k) - 200;
    while (gap < limit && pair_listener.window(0, gap) + pair_listener.window(1, gap) != 0) gap++;
    for (longint t = gap; t < limit && trip < 0; t++)
      if (pair_listener.window(0, t) + pair_listener.window(1, t) > 16 * longint'(threshold))
        trip = t;
    check(trip >= 0, $sformatf("frame %0d: the pair sum never exceeds the threshold", k));
    if (trip < 0) return;
    for (int p = 0; p < 2; p++) begin
      full[p] = pair_listener.power(p, trip);
      backoff[p] = -1;
      for (longint c = trip + 1; c < trip + 40 && backoff[p] < 0; c++)
      if (4 * pair_listener.power(p, c) < full[p]) backoff[p] = c;
      info($sformatf(
           "frame %0d: pair window over the threshold in cycle %0d, path %0d backs off in cycle %0d",
           k,
           trip,
           p,
           backoff[p]
           ));
      check(full[p] != 0, $sformatf("path %0d silent in the tripping window", p));
      check(
          backoff[p] > trip && backoff[p] - trip <= BACKOFF_LIMIT, $sformatf(
          "path %0d backs off %0d cycles after the window of cycle %0d", p, backoff[p] - trip, trip
          ));
    end
    check(backoff[0] == backoff[1], $sformatf(
          "paths back off in cycles %0d and %0d", backoff[0], backoff[1]));
  endtask

  virtual task run();
    dr_rand_pair_power cfg;
    longint unsigned peak[2];
    longint unsigned sum;
    bit [31:0] threshold;

    cfg = new();
    cfg.require(cfg.randomize());
    cfg.print();

    // No ramp, so the window sums step cleanly
    basic_table(frame_length, WINDOW_START, frame_length - WINDOW_START, 0);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 0);
      set_tx_gain(p, 16'h4000, cfg.backoff_gain);
      reg_write("PROTECT_THRESHOLD", 32'd0, p);
      if (p < 2) dc_band(p, (p == 0) ? cfg.level_even : cfg.level_odd);
      else random_carriers(p);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    // Threshold from the band powers of the model, above each band alone
    wait_until(strobe_cycle(1) + 2000);
    for (int p = 0; p < 2; p++) peak[p] = model.path[p].txout.window_sum_max;
    sum = peak[0] + peak[1];
    threshold = 32'((sum * cfg.share) / (256 * 16));
    info($sformatf("window peaks %0d and %0d, threshold 0x%08h", peak[0], peak[1], threshold));
    check(16 * longint'(threshold) > peak[0] && 16 * longint'(threshold) > peak[1],
          "threshold not above each band alone");
    for (int p = 0; p < 2; p++) reg_write("PROTECT_THRESHOLD", threshold, p);
    arm_commit();

    // Unpaired, neither band trips
    wait_until(strobe_cycle(2) + 2000);
    for (int p = 0; p < 2; p++) expect_protect(p, 0, "unpaired");
    reg_write("PAIR_CTRL", 32'h1);
    arm_commit();

    // Paired, the sum trips both
    wait_until(strobe_cycle(3) + 2000);
    for (int p = 0; p < 2; p++) expect_protect(p, 1, "paired");
    check_trip_timing(3, threshold);

    // Clear on one path in the gap, where the output is zero
    wait_until(strobe_cycle(4) - 40);
    reg_write("PATH_CMD", 32'd1, cfg.clear_path);
    for (int p = 0; p < 2; p++) expect_protect(p, 0, "after a clear on one path");
    check(longint'(env.sys.cycle) < strobe_cycle(4) + WINDOW_START,
          "status after the clear read too late");

    // The next window trips the pair again
    wait_until(strobe_cycle(4) + 2000);
    for (int p = 0; p < 2; p++) expect_protect(p, 1, "after the clear");
    check_trip_timing(4, threshold);
    for (int p = 0; p < 2; p++)
      check(model.path[p].txout.protect_events == 2, $sformatf(
            "model counts %0d protection events on path %0d", model.path[p].txout.protect_events, p
            ));
    wait_until(strobe_cycle(5) + 400);
    quiesce_and_check_counters();
  endtask

endclass
