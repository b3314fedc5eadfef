// Actuator bank rules, saturation, window edges and traffic, seen from the DAC

virtual class dr_tx_actuator_base extends dr_tx_test_base;

  // A write to an actuator register is decided when the actuator accepts it
  // and scored by the model when its response arrives. Keep such writes away
  // from strobes, so that a swap at the strobe cannot fall between the two.
  task wait_clear_of_strobe(longint margin = 80);
    forever begin
      longint now;
      longint next;
      now  = longint'(env.sys.cycle);
      next = longint'(env.strobe.next_strobe());
      if (next - now >= margin && now - (next - frame_length) >= margin) return;
      @(posedge env.sys.clk);
    end
  endtask

  // Shadow writes and an arm placed early in a frame, well clear of the
  // pulse build that the model only times to within 100 cycles
  task wait_early_in_frame();
    longint previous;
    previous = longint'(env.strobe.next_strobe()) - frame_length;
    if (longint'(env.sys.cycle) > previous + 300) previous += frame_length;
    wait_until(previous + 100);
  endtask

  // The identity set in branch 0, every other branch off
  task load_identity(int p, bit bank, int sample_delay = 0);
    bit [31:0] entries[128];
    foreach (entries[b]) entries[b] = UNITY_GAIN;
    load_lut(p, bank, 0, entries);
    write_structure(p, bank, 8'h01, 32'(sample_delay), 0);
  endtask

  // A structure of random enables (branch 0 always on) and delays
  task random_structure(int p, bit bank);
    dr_rand_dpd dpd;
    dpd = new($sformatf("path %0d bank %0d structure", p, bank));
    dpd.require(dpd.randomize() with {branches[0] == 1;});
    dpd.print();
    write_structure(p, bank, dpd.branches, dpd.sample_delays, dpd.bin_delays);
  endtask

endclass

// Out of reset: bypass, refusals with nothing loaded, the first load and
// the rule that a LUT write after the structure invalidates the bank
class dr_tx_dpd_first_load_test extends dr_tx_actuator_base;

  function new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    bit [31:0] entry[128];
    foreach (entry[b]) entry[b] = 32'h0100_3f00;

    // Both banks invalid and bank 0 active: writes to bank 0 and both
    // commits are refused
    for (int p = 0; p < env.paths; p++) begin
      load_lut(p, 0, 0, entry);
      write_structure(p, 0, 8'h01, 0, 0);
      dpd_commit(p, 1, 0);
      dpd_commit(p, 0, 0);
      dpd_commit(p, 1, 1);
      check_path_status(p);
    end

    // DPD enabled on path 0 only, with no valid bank both paths pass
    basic_table(frame_length, 256, frame_length - 256, 3);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, p == 0, 0);
      random_carriers(p);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(1) + 300);

    // Identity into bank 1, then one more LUT write, so the commit is refused
    for (int p = 0; p < env.paths; p++) begin
      load_identity(p, 1);
      reg_write("LUT_ADDR", {19'd0, 1'b1, 1'b0, 3'd0, 1'b0, 7'd9}, p);
      raw_write(reg_addr("LUT_DATA", p), UNITY_GAIN);
      env.wait_cycles(2);
      check(!model.path[p].dpd.bank_valid[1], "model keeps bank 1 valid after a LUT write");
      dpd_commit(p, 1, 1);
      check_path_status(p);
      write_structure(p, 1, 8'h01, 0, 0);
      dpd_commit(p, 1, 1);
    end
    wait_until(strobe_cycle(2) + 300);
    for (int p = 0; p < env.paths; p++) check_path_status(p);

    // Swap the DPD enables at the next commit, so each path sees both
    for (int p = 0; p < env.paths; p++) set_path_ctrl(p, p != 0, 0);
    arm_commit();
    wait_until(strobe_cycle(4) + 300);
    check(listener.checked_responses >= env.paths * 260, "actuator responses checked");
  endtask

endclass

// Full-scale input through large entries saturates the actuator output
class dr_tx_dpd_saturation_test extends dr_tx_actuator_base;

  function new();
    cycle_limit = 200_000;
    amplitude   = 14000;
  endfunction

  virtual task run();
    basic_table(frame_length, 128, frame_length - 128, 2);
    for (int p = 0; p < env.paths; p++) begin
      bit [31:0] entries[128];
      set_path_ctrl(p, 1, 0);
      random_carriers(p, 1);
      foreach (entries[b]) entries[b] = {16'($urandom_range(32767, 0)), 16'sh7fff - 16'(b)};
      load_lut(p, 1, 0, entries);
      foreach (entries[b]) entries[b] = {16'sh6000, 16'sh5000};
      load_lut(p, 1, 1, entries);
      write_structure(p, 1, 8'h03, 32'h0000_0020, 0);
      dpd_commit(p, 1, 0);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(2) + 400);
    for (int p = 0; p < env.paths; p++)
      check(model.path[p].dpd.saturations > 0, $sformatf("path %0d: no actuator saturation", p));
    quiesce_and_check_counters();
  endtask

endclass

// A 15-sample memory tap and windows one cycle apart: every window starts
// from zero taps, however short the gap before it
class dr_tx_dpd_edges_test extends dr_tx_actuator_base;

  function new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    dr_rand_tdd tdd;
    longint frame_cycles;
    frame_cycles = frame_length;
    tdd = new();
    tdd.require(tdd.randomize() with {
      frame_length == frame_cycles;
      repeats == 2;
      ramp_log2 == 0;
      foreach (window_enable[w]) window_enable[w] == 1;
      foreach (window_start[w]) window_stop[w] - window_start[w] inside {[20 : 60]};
      window_start[0] == 100;
      window_start[1] == window_stop[0] + 1;
      window_start[2] == window_stop[1] + 1;
      window_start[3] == window_stop[2] + 1;
    });
    apply_tdd(tdd);
    reg_write("PATH_ENABLE", 32'((1 << env.paths) - 1));
    for (int p = 0; p < env.paths; p++) begin
      set_tx_gain(p, 16'h4000);
      set_path_ctrl(p, 1, 0);
      random_carriers(p, 1);
      load_identity(p, 1, 15);
      dpd_commit(p, 1, 0);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(3) + 400);
  endtask

endclass

// A commit with at_strobe that reaches the actuator in the cycle of a frame
// strobe waits for the next strobe, and the swap at that strobe is seen at
// the DAC in the middle of a window
class dr_tx_dpd_strobe_commit_test extends dr_tx_actuator_base;

  function new();
    cycle_limit = 200_000;
  endfunction

  virtual task run();
    longint lead;
    int landed;
    env.axil.max_valid_delay = 0;
    env.axil.ready_percent   = 100;

    // One window that runs through every strobe, so the swap is seen at the DAC
    set_tdd(frame_length, frame_length, 3);
    set_window(0, 1, 0, frame_length);
    reg_write("PATH_ENABLE", 32'((1 << env.paths) - 1));
    for (int p = 0; p < env.paths; p++) set_tx_gain(p, 16'h4000);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 1, 0);
      random_carriers(p);
      load_identity(p, 1);
      dpd_commit(p, 1, 0);
      load_random_set(p, 0, 8'h03, 32'h0000_0010, 32'h0000_0001);
    end

    // Cycles from posting a write to its handshake, measured on a quiet write
    begin
      dr_axil_item item;
      longint posted;
      @(posedge env.sys.clk);
      posted = env.sys.cycle;
      item   = env.axil.post_write(reg_addr("LUT_ADDR", 0), 0);
      env.axil.wait_done(item);
      lead = longint'(item.addr_cycle) - posted;
    end

    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    // The actuator takes the request two cycles after the handshake
    landed = 0;
    for (int k = 1; k <= 4 && landed == 0; k++) begin
      dr_axil_item item;
      bit active_before;
      bit active;
      longint strobe;
      bit [31:0] status;
      strobe = strobe_cycle(k);
      active_before = model.path[0].dpd.active_bank;
      wait_until(strobe - dr_tx_listener::SLOT_TO_ACTUATOR - lead);
      item = env.axil.post_write(reg_addr("DPD_COMMIT", 0), {30'd0, 1'b1, !active_before});
      env.axil.wait_done(item);
      info($sformatf("commit handshake at %0d, strobe at %0d", item.addr_cycle, strobe));
      if (longint'(item.addr_cycle) + dr_tx_listener::SLOT_TO_ACTUATOR != strobe) continue;
      landed++;

      wait_until(strobe + 100);
      reg_read("PATH_STATUS", status, 0);
      check(status[0] == active_before && status[3+!active_before], $sformatf(
            "PATH_STATUS 0x%02h: commit in the strobe cycle not pending", status[7:0]));
      wait_until(strobe_cycle(k + 1) + 100);
      reg_read("PATH_STATUS", status, 0);
      active = status[0];
      check(active == !active_before && status[4:3] == 0, $sformatf(
            "PATH_STATUS 0x%02h: pending commit not applied at the next strobe", status[7:0]));
    end
    check(landed > 0, "no commit reached the actuator in a strobe cycle");
    wait_until(env.strobe.next_strobe() + 400);
  endtask

endclass

// Reset with a commit pending and a load in flight, then a reload
class dr_tx_dpd_reset_test extends dr_tx_actuator_base;

  function new();
    cycle_limit = 200_000;
  endfunction

  task configure();
    basic_table(frame_length, 128, frame_length - 128, 2);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 1, 0);
      random_carriers(p);
      load_random_set(p, 1, 8'h05, 32'h0000_0300, 32'h0000_0102);
      dpd_commit(p, 1, 0);
    end
    arm_commit();
  endtask

  virtual task run();
    configure();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_until(strobe_cycle(1) + 300);

    // Bank 0 loaded and pending, then more LUT writes posted and cut by reset
    for (int p = 0; p < env.paths; p++) begin
      load_random_set(p, 0, 8'h03, 32'h0000_0040, 32'h0000_0004);
      dpd_commit(p, 0, 1);
      env.wait_cycles(2);
      check(model.path[p].dpd.bank_pending[0], $sformatf("path %0d: bank 0 not pending", p));
    end
    reg_write("LUT_ADDR", 32'h0000_0000, 0);
    repeat (16) void'(env.axil.post_write(reg_addr("LUT_DATA", 0), UNITY_GAIN));
    env.wait_cycles(20);
    env.reset(5);
    env.wait_out_of_reset();
    for (int p = 0; p < env.paths; p++) check_path_status(p);

    // Everything from scratch
    configure();
    wait_until(strobe_cycle(4) + 400);
    for (int p = 0; p < env.paths; p++) check_path_status(p);
  endtask

endclass
