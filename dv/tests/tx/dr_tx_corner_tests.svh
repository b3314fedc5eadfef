// Settings that the random tests draw too rarely: long and clamped ramps with
// one to four windows, short ramps with three windows, high CFR thresholds,
// peak bursts in short windows, single-rate carrier mixes, eight-branch
// structures and bank swaps around the on-edge

class dr_tx_corner_tables_test extends dr_tx_test_base;

  localparam int unsigned LONG_FRAMES = 12;
  localparam int unsigned SHORT_FRAMES = 3;
  localparam int unsigned BURST_FRAMES = 4;
  localparam int unsigned BURST_PEAK = 12000;

  dr_rand_tdd  tdd;
  dr_rand_path path_cfg[$];
  dr_rate_e    source_rate[DR_MAX_PATHS][DR_MAX_CARRIERS];
  int unsigned source_peak[DR_MAX_PATHS];

  function new();
    cycle_limit = 400_000;
  endfunction

  // A ramp code from ramp_low to ramp_high with the given number of windows.
  // A code above 8 is drawn as 8 and written as it stands, because the timer
  // uses it as 8.
  task ramp_table(int frame, int unsigned ramp_low, int unsigned ramp_high, int unsigned windows);
    longint frame_cycles;
    bit [DR_WINDOWS-1:0] windows_on;
    int unsigned drawn_low;
    int unsigned drawn_high;
    windows_on = DR_WINDOWS'((1 << windows) - 1);
    windows_on = DR_WINDOWS'({windows_on, windows_on} >> $urandom_range(DR_WINDOWS - 1, 0));
    frame_cycles = frame_length;
    drawn_low = (ramp_low > dr_rand_tdd::RAMP_LOG2_MAX) ? dr_rand_tdd::RAMP_LOG2_MAX : ramp_low;
    drawn_high = (ramp_high > dr_rand_tdd::RAMP_LOG2_MAX) ? dr_rand_tdd::RAMP_LOG2_MAX : ramp_high;
    tdd.require(tdd.randomize() with {
      frame_length == frame_cycles;
      repeats inside {1, 2};
      ramp_log2 inside {[drawn_low : drawn_high]};
      foreach (window_enable[w]) window_enable[w] == windows_on[w];
    }, $sformatf("for frame %0d", frame));
    apply_tdd(tdd);
    if (ramp_low > dr_rand_tdd::RAMP_LOG2_MAX) begin
      info($sformatf("ramp code %0d written for %0d", ramp_low, tdd.ramp_log2));
      reg_write("TDD_RAMP", 32'(ramp_low));
    end
  endtask

  // Eight periods a frame, each with one or two short windows. The first
  // burst table takes both windows and a ramp code of 1 to 3.
  task burst_table(int frame);
    longint frame_cycles;
    bit first;
    frame_cycles = frame_length;
    first = frame == LONG_FRAMES + SHORT_FRAMES;
    tdd.require(tdd.randomize() with {
      frame_length == frame_cycles;
      repeats == 8;
      ramp_log2 inside {[0 : 3]};
      first -> window_enable[1] == 1 && ramp_log2 != 0;
      window_enable[0] == 1;
      window_enable[2] == 0;
      window_enable[3] == 0;
      foreach (window_start[w])
      window_enable[w] -> window_start[w] < window_stop[w] &&
          window_stop[w] - window_start[w] inside {[64 : 320]};
    }, $sformatf("for frame %0d", frame));
    apply_tdd(tdd);
  endtask

  // Path 0 takes high thresholds, the widest half window and one rate
  task corner_path(int frame);
    dr_rand_path cfg;
    bit [3:0] enables;
    dr_rate_e single_rate;
    cfg = path_cfg[0];
    case (frame % 3)
      0: begin
        enables = 4'b0011 << $urandom_range(2, 0);
        single_rate = DR_RATE_122M88;
      end
      1: begin
        enables = ~(4'b0001 << $urandom_range(3, 0));
        single_rate = DR_RATE_30M72;
      end
      default: begin
        enables = 4'($urandom_range(15, 1));
        single_rate = DR_RATE_61M44;
      end
    endcase
    cfg.require(cfg.randomize() with {
      enable == 1;
      carrier_enable == enables;
      foreach (rate[c]) rate[c] == single_rate;
      cfr_stages == 2;
      foreach (threshold[s]) threshold[s] >= 16'h4000;
      half_window[0] == 32;
      clip == 0 || clip >= 16'h4000;
      dpd_enable == 0;
      tx_gain inside {[16'h2000 : 16'h4000]};
      backoff_gain == 16'h1000;
    }, $sformatf("for frame %0d", frame));
    update_path(0, cfg, amplitude);
  endtask

  // Path 1 takes four loud 122.88 MS/s carriers and low thresholds, so that
  // the generators of both stages fill inside a window
  task burst_path(int frame);
    dr_rand_path cfg;
    cfg = path_cfg[1];
    cfg.require(cfg.randomize() with {
      enable == 1;
      carrier_enable == 4'hF;
      foreach (rate[c]) rate[c] == DR_RATE_122M88;
      cfr_stages == 2;
      threshold[0] inside {[1500 : 4000]};
      threshold[1] inside {[1200 : 3000]};
      foreach (half_window[s]) half_window[s] inside {[16 : 20]};
      clip inside {[16000 : 20000]};
      dpd_enable == 0;
      sync_enable == 0;
      tx_gain inside {[16'h2000 : 16'h4000]};
      backoff_gain == 16'h1000;
    }, $sformatf("for frame %0d", frame));
    update_path(1, cfg, BURST_PEAK);
  endtask

  // A running source keeps its stream while its carrier keeps its rate
  task update_path(int p, dr_rand_path cfg, int unsigned peak);
    apply_path(p, cfg);
    for (int c = 0; c < env.carriers; c++) begin
      dr_rand_carrier carrier;
      carrier = cfg.carriers[c];
      if (!carrier.enable) continue;
      if (env.sources[p][c].samples.size() != 0 && source_rate[p][c] == carrier.rate &&
          source_peak[p] == peak)
        continue;
      fill_source(p, c, carrier.rate, 1024, peak);
      env.sources[p][c].start();
      source_rate[p][c] = carrier.rate;
    end
    source_peak[p] = peak;
  endtask

  // Long ramps with one to four windows, then three windows with no ramp,
  // a ramp code of 1 to 3 and one of 4 to 6, then the burst tables
  task configure(int frame);
    int unsigned long_codes[3];
    int unsigned short_low[3];
    int unsigned short_high[3];
    long_codes = '{7, 8, $urandom_range(15, 9)};
    short_low  = '{0, 1, 4};
    short_high = '{0, 3, 6};
    if (frame < LONG_FRAMES)
      ramp_table(frame, long_codes[frame/4], long_codes[frame/4], frame % 4 + 1);
    else if (frame < LONG_FRAMES + SHORT_FRAMES)
      ramp_table(frame, short_low[frame-LONG_FRAMES], short_high[frame-LONG_FRAMES], 3);
    else burst_table(frame);
    corner_path(frame);
    if (env.paths > 1) burst_path(frame);
    write_path_enables(path_cfg);
    arm_commit();
  endtask

  virtual task run();
    int unsigned frames;
    tdd = new();
    for (int p = 0; p < env.paths; p++) begin
      dr_rand_path cfg;
      cfg = new_path_cfg(p);
      cfg.carrier_gain_low  = 16'h1000;
      cfg.carrier_gain_high = 16'h4000;
      path_cfg.push_back(cfg);
    end
    for (int p = 2; p < env.paths; p++) path_cfg[p].enable = 0;
    frames = LONG_FRAMES + SHORT_FRAMES + BURST_FRAMES;

    configure(0);
    start_strobes(3000);
    for (int k = 1; k < frames; k++) begin
      wait_until(strobe_cycle(k) + 100);
      configure(k);
    end
    wait_until(strobe_cycle(frames) + 400);

    // Peaks in the burst frames on path 1, and high thresholds on path 0
    if (env.paths > 1)
      check(model.path[1].stage[0].assigned > 0 && model.path[1].stage[1].assigned > 0 &&
            model.path[1].stage[1].dropped > 0,
            "path 1: no peaks assigned in both stages, or none dropped in stage 2");
    quiesce_and_check_counters();
  endtask

endclass

// Eight-branch sets with bin delays 0, 15 and 8 to 14 in both banks, then
// bank swaps placed on and just after the on-edge of a window: at the frame
// strobe on the on-edge pair and on pairs 1 to 7, and immediate swaps on
// pairs 1 to 7 of later windows. Last, an immediate swap on the on-edge pair
// into a one-branch set with bin delay 15
class dr_tx_corner_swaps_test extends dr_tx_actuator_base;

  // Pairs from the actuator input to the DAC, and from a swap decision to
  // the actuator input of the first pair that it serves
  localparam longint ACTUATOR_TO_DAC = DR_LAT_DPD + DR_LAT_TXOUT;
  localparam longint SWAP_REACH = 4;
  localparam longint PERIOD_CYCLES = 1024;

  dr_rand_tdd  tdd;
  longint      lead;
  int unsigned swaps;
  int unsigned set_writes;

  function new();
    cycle_limit = 250_000;
  endfunction

  // Eight periods, one window each that opens at start
  task swap_table(longint start);
    longint frame_cycles;
    longint open_at;
    frame_cycles = frame_length;
    open_at = start;
    tdd.require(tdd.randomize() with {
      frame_length == frame_cycles;
      repeats == 8;
      ramp_log2 inside {[0 : 4]};
      window_enable[0] == 1;
      window_start[0] == open_at;
      window_stop[0] inside {[open_at + 256 : open_at + 640]};
      window_enable[1] == 0;
      window_enable[2] == 0;
      window_enable[3] == 0;
    });
    apply_tdd(tdd);
  endtask

  // Each enabled branch takes 128 LUT writes and the set one STRUCT_WRITE
  task load_drawn(int p, bit bank, dr_rand_dpd dpd);
    dpd.print();
    load_random_set(p, bank, dpd.branches, dpd.sample_delays, dpd.bin_delays);
    set_writes += $countones(dpd.branches) * 128 + 1;
  endtask

  task load_eight(int p, bit bank);
    dr_rand_dpd dpd;
    dpd = new($sformatf("path %0d bank %0d", p, bank));
    dpd.require(dpd.randomize() with {
      branches == 8'hFF;
      bin_delays[3:0] == 0;
      bin_delays[7:4] == 15;
      bin_delays[11:8] inside {[8 : 14]};
    });
    load_drawn(p, bank, dpd);
  endtask

  task load_single(int p, bit bank);
    dr_rand_dpd dpd;
    dpd = new($sformatf("path %0d bank %0d", p, bank));
    dpd.require(dpd.randomize() with {
      branches != 0;
      (branches & (branches - 8'd1)) == 0;
      foreach (branches[k]) branches[k] -> bin_delays[4*k+:4] == 15;
    });
    load_drawn(p, bank, dpd);
  endtask

  // Frame position, at the DAC, of the window opening served first by a
  // swap decided at the strobe and taking effect pairs later
  function longint strobe_swap_start(int unsigned pairs);
    return ACTUATOR_TO_DAC - SWAP_REACH - longint'(pairs);
  endfunction

  task swap_at_strobe(int k, int unsigned pairs);
    bit banks[DR_MAX_PATHS];
    wait_until(strobe_cycle(k) + 100);
    swap_table(strobe_swap_start(pairs));
    arm_commit();
    for (int p = 0; p < env.paths; p++) begin
      banks[p] = !model.path[p].dpd.active_bank;
      wait_clear_of_strobe();
      dpd_commit(p, banks[p], 1);
    end
    wait_until(strobe_cycle(k + 1) + 100);
    for (int p = 0; p < env.paths; p++) begin
      check(model.path[p].dpd.active_bank == banks[p],
            $sformatf("path %0d: strobe swap %0d pairs into the window not made", p, pairs));
      check_path_status(p);
    end
    swaps += env.paths;
  endtask

  // An immediate swap taking effect pairs into window j of frame k
  task swap_in_window(int k, int j, int p, int unsigned pairs);
    dr_axil_item item;
    longint opening;
    longint decided;
    bit bank;
    opening = strobe_cycle(k) + longint'(tdd.window_start[0]) + j * PERIOD_CYCLES - ACTUATOR_TO_DAC;
    decided = opening + SWAP_REACH + longint'(pairs);
    bank = !model.path[p].dpd.active_bank;
    wait_until(decided - dr_tx_listener::SLOT_TO_ACTUATOR - lead);
    item = env.axil.post_write(reg_addr("DPD_COMMIT", p), {30'd0, 1'b0, bank});
    env.axil.wait_done(item);
    info($sformatf("path %0d: immediate swap to bank %0d accepted at %0d for %0d", p, bank,
                   item.addr_cycle + dr_tx_listener::SLOT_TO_ACTUATOR, decided));
    check(longint'(item.addr_cycle) + dr_tx_listener::SLOT_TO_ACTUATOR == decided,
          $sformatf("path %0d: immediate swap accepted at %0d, aimed at %0d", p,
                    item.addr_cycle + dr_tx_listener::SLOT_TO_ACTUATOR, decided));
    wait_until(env.sys.cycle + 50);
    check(model.path[p].dpd.active_bank == bank, $sformatf("path %0d: immediate swap not made", p));
    swaps++;
  endtask

  virtual task run();
    dr_rand_path cfgs[$];
    env.axil.max_valid_delay = 0;
    env.axil.ready_percent   = 100;
    tdd = new();
    swap_table(200);
    for (int p = 0; p < env.paths; p++) begin
      cfgs.push_back(draw_path(p, 0, 0, 0, 0, 0, 1));
      apply_path(p, cfgs[p]);
      fill_sources(p, cfgs[p], 4096);
      load_eight(p, 1);
      dpd_commit(p, 1, 0);
      load_eight(p, 0);
    end
    write_path_enables(cfgs);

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

    // On the on-edge pair, then a few pairs in, at the strobe
    swap_at_strobe(0, 0);
    swap_at_strobe(1, $urandom_range(7, 1));

    // Immediate swaps one to seven pairs into the later windows of a frame
    for (int j = 1; j < 8; j++) swap_in_window(2, j, j % env.paths, j);

    // Single branch on the on-edge pair of the next frame's first window.
    // Its decision falls a few cycles before strobe 3, where nothing is armed.
    load_single(0, !model.path[0].dpd.active_bank);
    swap_in_window(3, 0, 0, 0);
    wait_until(strobe_cycle(3) + longint'(tdd.window_stop[0]) + 400);

    foreach (cfgs[p]) check_path_status(p);
    check(listener.checked_responses >= set_writes + swaps,
          $sformatf("only %0d actuator responses checked", listener.checked_responses));
  endtask

endclass
