// Top-level receive tests

// Random carrier mixes, gain control and windows on every path, with a
// second commit that re-rates and retunes them
class dr_rx_basic_test extends dr_rx_test_base;
  int unsigned frames = 6;

  function new();
    cycle_limit = 150_000;
  endfunction

  function dr_rand_rx_path draw_free(int p);
    dr_rand_rx_path cfg;
    cfg = new($sformatf("rx path %0d", p));
    cfg.index = p;
    cfg.paths = env.paths;
    cfg.require(cfg.randomize() with {enable == 1;});
    return cfg;
  endfunction

  task configure(int round);
    rx_cfg.delete();
    for (int p = 0; p < env.paths; p++) begin
      dr_rand_rx_path cfg;
      dr_rand_adc stimulus;
      cfg = draw_free(p);
      cfg.print();
      rx_cfg.push_back(cfg);
      apply_rx(p, cfg.pack());
      stimulus = draw_stimulus($sformatf("path %0d adc, round %0d", p, round));
      stimulate(p, cfg, stimulus);
    end
    rx.draw_sinks(70, 100);
  endtask

  virtual task run();
    apply_tdd(draw_tdd(2));
    configure(0);
    arm_commit();
    start_strobes(2000);
    wait_until(strobe_cycle(2) + 100);
    configure(1);
    commit_between(2);
    wait_until(strobe_cycle(frames - 1));
    quiesce(frames - 1);
    for (int p = 0; p < env.paths; p++) begin
      compare_counters(p);
      check_status(p);
    end
  endtask
endclass

// All eight paths with the receive chains on
class dr_rx_p8_test extends dr_rx_basic_test;
  function new();
    cycle_limit = 60_000;
    frame_length = 2048;
    frames = 5;
    minimum_beats = 2000;
  endfunction
endclass

// Transmit leakage overranges the ADC of path 0 in every transmit window,
// outside its receive window, and must never attack. Path 1 receives
// continuously while a blocker comes and goes, so it must attack and then
// release at block boundaries. The code sequence of both paths is compared
// with the model cycle by cycle, and then path 0 gets a blocker inside its
// windows, whose releases wait for the window close.
class dr_rx_agc_leakage_test extends dr_rx_test_base;
  localparam longint PERIOD = 2048;
  localparam longint TX_START = 400;
  localparam longint TX_STOP = 1000;

  function new();
    cycle_limit = 150_000;
  endfunction

  function dr_rand_rx_path draw_path(int p, bit continuous_on);
    dr_rand_rx_path cfg;
    cfg = new($sformatf("rx path %0d", p));
    cfg.index = p;
    cfg.paths = env.paths;
    cfg.require(cfg.randomize() with {
                enable == 1;
                carrier_enable inside {4'b0011, 4'b0101, 4'b1001, 4'b0111};
                });
    cfg.timing.require(cfg.timing.randomize() with {
                       continuous == continuous_on;
                       guard_tx_rx inside {[16 : 64]};
                       guard_rx_tx inside {[16 : 64]};
                       offset inside {[20 : 120]};
                       });
    cfg.agc.require(cfg.agc.randomize() with {
                    manual == 0;
                    block_log2 inside {[5 : 7]};
                    high_threshold inside {[32'h1000_0000 : 32'h2000_0000]};
                    low_threshold inside {[32'h0080_0000 : 32'h0100_0000]};
                    attack_step inside {[4 : 8]};
                    release_step inside {[1 : 3]};
                    quiet_blocks inside {[1 : 4]};
                    analog_latency inside {[4 : 24]};
                    });
    cfg.print();
    return cfg;
  endfunction

  virtual task run();
    dr_rand_rx_path tdd_path;
    dr_rand_rx_path continuous_path;
    dr_rand_adc stimulus;
    longint attacks_before;
    longint releases_before;

    frame_length = 2 * PERIOD;
    set_table(PERIOD, TX_START, TX_STOP);
    tdd_path = draw_path(0, 0);
    continuous_path = draw_path(1, 1);
    rx_cfg = '{tdd_path, continuous_path};
    apply_rx(0, tdd_path.pack());
    apply_rx(1, continuous_path.pack());

    // Path 0 transmits, and its ADC sees the DAC six times over, delayed by
    // the path's offset so that it lands in the transmit window in ADC time
    transmit_carrier(0, 0, DR_RATE_122M88, dr_rand_carrier::khz_to_step(20_000, 0), 12000);
    set_path_enable_tx();
    stimulus = draw_stimulus("path 0 adc");
    stimulus.require(stimulus.randomize() with {
                     wanted_amplitude inside {[500 : 2000]};
                     blocker_enable == 0;
                     leakage_percent == 600;
                     drop_per_mille == 0;
                     });
    stimulate(0, tdd_path, stimulus);
    rx.adcs[0].leakage_delay = tdd_path.timing.offset;

    stimulus = draw_stimulus("path 1 adc");
    stimulus.require(stimulus.randomize() with {
                     wanted_amplitude inside {[500 : 2000]};
                     blocker_enable == 1;
                     blocker_amplitude inside {[40_000 : 60_000]};
                     blocker_on_cycles inside {[4_000 : 6_000]};
                     blocker_off_cycles inside {[6_000 : 8_000]};
                     leakage_percent == 0;
                     drop_per_mille == 0;
                     });
    stimulate(1, continuous_path, stimulus);
    rx.draw_sinks(90, 100);

    arm_commit();
    start_strobes(2000);
    wait_until(strobe_cycle(1) + 2);
    env.sources[0][0].start();
    wait_until(strobe_cycle(7));

    check(listener.overrange_outside[0] > 100, $sformatf(
          "path 0: only %0d leakage overranges outside the receive window",
          listener.overrange_outside[0]
          ));
    check(model.attacks[0] == 0 && listener.code_changes[0] == 0, $sformatf(
          "path 0: %0d attacks and %0d code changes on leakage alone",
          model.attacks[0],
          listener.code_changes[0]
          ));
    check(model.attacks[1] >= 2 && model.releases[1] >= 2, $sformatf(
          "path 1: %0d attacks and %0d releases, expected at least two each",
          model.attacks[1],
          model.releases[1]
          ));
    check(listener.overrange_inside[0] == 0, $sformatf(
          "path 0: %0d overranges inside the receive window from leakage alone",
          listener.overrange_inside[0]
          ));

    // A blocker inside path 0's receive windows
    attacks_before  = model.attacks[0];
    releases_before = model.releases[0];
    rx.adcs[0].set_blocker(1, 60_000, 50_000.0, 700, 3400);
    wait_until(strobe_cycle(12));
    check(model.attacks[0] > attacks_before && model.releases[0] > releases_before, $sformatf(
          "path 0: %0d attacks and %0d releases with a blocker in the window",
          model.attacks[0] - attacks_before,
          model.releases[0] - releases_before
          ));

    // A high threshold under the wanted level drives path 1 to the largest
    // code, where every further attack is an overload with the status bit
    write_address(dr_rx_regs::address(1, dr_rx_regs::AGC_HIGH), 32'h0000_0010);
    write_address(
        dr_rx_regs::address(1, dr_rx_regs::AGC_STEP), {
        8'd0, continuous_path.agc.quiet_blocks, 2'd0, continuous_path.agc.release_step, 8'd12});
    commit_between(12);
    wait_until(strobe_cycle(15));
    check(model.overloads[1] != 0 && model.atten[1] == DR_ATTEN_MAX, $sformatf(
          "path 1: code %0d and %0d overloads under a threshold below the signal",
          model.atten[1],
          model.overloads[1]
          ));
    check_status(1);

    env.sources[0][0].stop();
    quiesce(15);
    for (int p = 0; p < env.paths; p++) begin
      compare_counters(p);
      check_status(p);
    end
  endtask

  task set_path_enable_tx();
    reg_write("PATH_ENABLE", 32'((1 << env.paths) - 1));
  endtask
endclass

// A new window table and new receive NCOs committed across a frame whose
// boundary falls inside an uplink slot, on a positive and a negative offset
class dr_rx_frame_switch_test extends dr_rx_test_base;
  function new();
    cycle_limit = 80_000;
  endfunction

  virtual task run();
    longint unsigned frame_starts[DR_MAX_PATHS][DR_MAX_CARRIERS];

    // Transmit in the middle of the frame, so that the receive window holds
    // the boundary
    set_table(frame_length, 1500, 2500);
    for (int p = 0; p < env.paths; p++) begin
      dr_rand_rx_path cfg;
      int low;
      int high;
      low = (p == 0) ? 40 : -300;
      high = (p == 0) ? 300 : -40;
      cfg = new($sformatf("rx path %0d", p));
      cfg.index = p;
      cfg.paths = env.paths;
      cfg.require(
      cfg.randomize() with {
      enable == 1;
      sync_enable == 0;
      });
      cfg.timing.require(
      cfg.timing.randomize() with {
      continuous == 0;
      offset inside {[low : high]};
                         });
      cfg.agc.require(
      cfg.agc.randomize() with {
      manual == 1;
      manual_code inside {[0 : 8]};
      });
      cfg.print();
      rx_cfg.push_back(cfg);
      apply_rx(p, cfg.pack());
      begin
        dr_rand_adc stimulus;
        stimulus = draw_stimulus($sformatf("path %0d adc", p));
        stimulus.require(stimulus.randomize() with {
                         blocker_enable == 0;
                         drop_per_mille == 0;
                         leakage_percent == 0;
                         });
        stimulate(p, cfg, stimulus);
        foreach (cfg.carriers[c])
        if (cfg.carriers[c].enable)
          rx.adcs[p].add_tone(cfg.carriers[c].retune_khz + 1500, real'(stimulus.wanted_amplitude));
      end
    end
    rx.draw_sinks(80, 100);
    arm_commit();
    start_strobes(2000);

    // Both changes are taken at the boundary of strobe 3
    wait_until(strobe_cycle(2) + 100);
    reg_write("WIN_START", {1'b1, 9'd0, 22'd900}, 0, 0);
    reg_write("WIN_STOP", 32'd1700, 0, 0);
    for (int p = 0; p < env.paths; p++)
      foreach (rx_cfg[p].carriers[c])
        if (rx_cfg[p].carriers[c].enable)
          set_rx_carrier(p, c, 1, rx_cfg[p].carriers[c].rate, rx_cfg[p].carriers[c].retune_gain,
                         rx_cfg[p].carriers[c].retune_step());
    commit_between(2);
    wait_until(strobe_cycle(3) - 100);
    frame_starts = scoreboard.frame_starts_per_stream;
    wait_until(strobe_cycle(5));

    for (int p = 0; p < env.paths; p++)
      check(model.switches[p] >= 2, $sformatf(
            "path %0d: %0d receive switch points with new settings", p, model.switches[p]));
    for (int p = 0; p < env.paths; p++)
      foreach (rx_cfg[p].carriers[c])
        if (rx_cfg[p].carriers[c].enable)
          check(scoreboard.frame_starts_per_stream[p][c] > frame_starts[p][c], $sformatf(
                "path %0d carrier %0d: no frame-start beat after the switch", p, c));
    check(scoreboard.window_beats != 0 && scoreboard.window_beats < scoreboard.beats, $sformatf(
          "%0d of %0d beats in the window, expected some in and some out",
          scoreboard.window_beats,
          scoreboard.beats
          ));
  endtask
endclass

// Carriers disabled and re-rated while their consumer holds tready low: the
// presented beat must stay until taken, the rest is dropped and counted, and
// the neighbouring carriers go on untouched
class dr_rx_disable_held_test extends dr_rx_test_base;
  function new();
    cycle_limit = 80_000;
  endfunction

  virtual task run();
    dr_rand_rx_path cfg;
    longint beats_at_release[DR_MAX_CARRIERS];
    longint drops_at_hold[DR_MAX_CARRIERS];

    set_table(frame_length, 1000, 1400);
    for (int p = 0; p < env.paths; p++) begin
      dr_rand_adc stimulus;
      cfg = new($sformatf("rx path %0d", p));
      cfg.index = p;
      cfg.paths = env.paths;
      cfg.require(cfg.randomize() with {
                  enable == 1;
                  carrier_enable == 4'hF;
                  rate[0] == DR_RATE_122M88;
                  rate[1] == DR_RATE_61M44;
                  sync_enable == 0;
                  });
      cfg.timing.require(cfg.timing.randomize() with {continuous == 1;});
      cfg.agc.require(cfg.agc.randomize() with {manual == 1;});
      cfg.print();
      rx_cfg.push_back(cfg);
      apply_rx(p, cfg.pack());
      stimulus = draw_stimulus($sformatf("path %0d adc", p));
      stimulus.require(stimulus.randomize() with {
                       blocker_enable == 0;
                       leakage_percent == 0;
                       drop_per_mille == 0;
                       });
      stimulate(p, cfg, stimulus);
    end
    rx.draw_sinks(90, 100);
    foreach (rx.sinks[0][c]) rx.sinks[0][c].always_ready();
    arm_commit();
    start_strobes(2000);
    wait_until(strobe_cycle(1) + 1000);

    // A slow carrier overflows under a hold of its own first
    rx.sinks[0][2].hold = 1;
    env.wait_cycles(400);
    rx.sinks[0][2].hold = 0;
    check(model.fifo_drops[0][2] != 0, "carrier 2 dropped nothing under a hold of 400 cycles");
    wait_until(strobe_cycle(2) + 100);

    // Hold carriers 0 and 1 of path 0 until their queues overflow, then
    // disable carrier 0 and move carrier 1 to 30.72 MS/s under the hold
    for (int c = 0; c < 2; c++) begin
      rx.sinks[0][c].hold = 1;
      drops_at_hold[c] = model.fifo_drops[0][c];
    end
    set_rx_carrier(0, 0, 0, DR_RATE_122M88, rx_cfg[0].carriers[0].gain,
                   rx_cfg[0].carriers[0].step());
    set_rx_carrier(0, 1, 1, DR_RATE_30M72, rx_cfg[0].carriers[1].gain,
                   rx_cfg[0].carriers[1].step());
    commit_between(2);
    wait_until(strobe_cycle(3) + 1500);
    check(
        model.fifo_drops[0][0] - drops_at_hold[0] >= 9 &&
          model.fifo_drops[0][1] - drops_at_hold[1] >= 9,
        $sformatf(
        "carriers 0 and 1 dropped %0d and %0d samples under the hold",
        model.fifo_drops[0][0] - drops_at_hold[0],
        model.fifo_drops[0][1] - drops_at_hold[1]
        ));
    check(rx.sinks[0][0].vif.tvalid === 1'b1 && rx.sinks[0][1].vif.tvalid === 1'b1,
          "the beats presented before the switch are no longer valid under the hold");
    for (int c = 0; c < 2; c++) begin
      beats_at_release[c] = rx.sinks[0][c].beats;
      rx.sinks[0][c].hold = 0;
    end
    wait_until(strobe_cycle(4));

    // The disabled carrier gives exactly its presented beat, the re-rated
    // one its beat and then the new run
    check(rx.sinks[0][0].beats == beats_at_release[0] + 1, $sformatf(
          "disabled carrier 0 gave %0d beats after the release, expected 1",
          rx.sinks[0][0].beats - beats_at_release[0]
          ));
    check(rx.sinks[0][1].beats > beats_at_release[1] + 10, $sformatf(
          "re-rated carrier 1 gave only %0d beats after the release",
          rx.sinks[0][1].beats - beats_at_release[1]
          ));
    quiesce(4);
    for (int p = 0; p < env.paths; p++) compare_counters(p);
  endtask
endclass

// Reset in mid-traffic on every stream, and a receive-page access and ready
// consumers in the first cycle after it
class dr_rx_reset_test extends dr_rx_test_base;
  function new();
    cycle_limit = 100_000;
  endfunction

  task configure(int round);
    set_table(frame_length, 600, 1200);
    rx_cfg.delete();
    for (int p = 0; p < env.paths; p++) begin
      dr_rand_rx_path cfg;
      dr_rand_adc stimulus;
      cfg = new($sformatf("rx path %0d round %0d", p, round));
      cfg.index = p;
      cfg.paths = env.paths;
      cfg.require(
      cfg.randomize() with {
      enable == 1;
      carrier_enable == 4'hF;
      });
      cfg.timing.require(cfg.timing.randomize() with {continuous == 1;});
      cfg.print();
      rx_cfg.push_back(cfg);
      apply_rx(p, cfg.pack());
      stimulus = draw_stimulus($sformatf("path %0d adc round %0d", p, round));
      stimulate(p, cfg, stimulus);
    end
    rx.draw_sinks(60, 100);
    arm_commit();
    start_strobes(1500);
  endtask

  virtual task run();
    for (int round = 0; round < 2; round++) begin
      longint beats_before;
      dr_axil_item write_item;
      dr_axil_item read_item;
      bit [17:0] gain_address;

      configure(round);
      beats_before = scoreboard.beats;
      wait_until(strobe_cycle(2) + $urandom_range(int'(frame_length) - 1, 0));
      check(scoreboard.beats - beats_before >= 200, $sformatf(
            "round %0d: only %0d beats before the reset", round, scoreboard.beats - beats_before));

      // Reset with every stream, the ADCs and the consumers running
      env.strobe.stop();
      env.reset_assert();
      info($sformatf("reset asserted at %0t after edge %0d", $realtime, env.sys.cycle));
      env.wait_cycles($urandom_range(8, 2));
      foreach (rx.sinks[p, c]) rx.sinks[p][c].always_ready();
      env.reset_release();
      env.wait_out_of_reset();

      // First cycle in which the ports may take a transfer
      gain_address = dr_rx_regs::address(0, dr_rx_regs::RX_CAR_CFG);
      write_item = env.axil.post_write(gain_address, 32'h1234_0003);
      read_item = env.axil.post_read(dr_rx_regs::address(env.paths - 1, dr_rx_regs::RX_STATUS));
      env.axil.wait_done(write_item);
      env.axil.wait_done(read_item);
      check(write_item.resp == OKAY, $sformatf(
            "write in the first cycle after reset: %s", resp_name(write_item.resp)));
      check(read_item.resp == OKAY && read_item.data == 0, $sformatf(
            "RX_STATUS in the first cycle after reset: %s, 0x%08h",
            resp_name(
                read_item.resp
            ),
            read_item.data
            ));
      begin
        bit [31:0] value;
        read_address(gain_address, value);
        check(value == 32'h1234_0003, $sformatf(
              "RX_CAR_CFG written in the first cycle after reset reads 0x%08h", value));
      end
    end
    configure(2);
    wait_until(strobe_cycle(4));
    quiesce(4);
    for (int p = 0; p < env.paths; p++) compare_counters(p);
  endtask
endclass

// The receive-window flag of every cycle at dr_rx_path, read back from the
// beats of carriers 0 to 2 at 122.88 MS/s, whose reference cycles take every
// schedule slot between them. Their sinks must be always ready, so that each
// beat is taken in the first cycle it is presented.
//
// Besides the model's flag, a test can state spans of cycles whose window
// flag it knows, spans without a frame start, and the switch points whose
// frame start each probe carrier must carry.
class dr_rx_window_listener extends dr_rx_model_listener;
  // From dr_rx_path to dr_ddc (6) and on to the first presented cycle (22)
  localparam longint BEAT_LAG = 28;
  localparam int unsigned PROBE_CARRIERS = 3;

  typedef struct {
    longint from;
    longint upto;
    bit     window;
    string  label;
    longint checked;
    longint wrong;
  } span_t;

  typedef struct {
    longint cycle;
    string  label;
    int     seen;
    int     carried;
  } switch_t;

  bit      model_flag      [DR_MAX_PATHS][longint];
  longint  compared        [DR_MAX_PATHS];
  longint  last_compared   [DR_MAX_PATHS];
  longint  gaps            [DR_MAX_PATHS];
  longint  flag_mismatches [DR_MAX_PATHS];
  longint  model_disagrees;
  longint  closed_runs     [DR_MAX_PATHS];
  bit      last_flag       [DR_MAX_PATHS];

  // Expectations of the test
  span_t   window_spans    [DR_MAX_PATHS][$];
  span_t   quiet_spans     [DR_MAX_PATHS][$];
  switch_t switch_points   [DR_MAX_PATHS][$];
  longint  silent_until    [DR_MAX_PATHS];
  longint  last_beat       [DR_MAX_PATHS][PROBE_CARRIERS];
  longint  early_beats     [DR_MAX_PATHS];
  longint  stray_starts    [DR_MAX_PATHS];

  function new(dr_rx_chain_model model, dr_rx_scoreboard scoreboard, dr_rx_coverage coverage,
               int unsigned paths, int unsigned carriers);
    super.new(model, scoreboard, coverage, paths, carriers);
    for (int p = 0; p < DR_MAX_PATHS; p++) begin
      last_compared[p] = -1;
      silent_until[p] = -1;
      for (int c = 0; c < PROBE_CARRIERS; c++) last_beat[p][c] = -1;
    end
  endfunction

  // The window flag of path p is the given value in every cycle from..upto
  function void expect_window(int p, longint from, longint upto, bit window, string label);
    window_spans[p].push_back('{from, upto, window, label, 0, 0});
  endfunction

  // No frame start in from..upto
  function void expect_quiet(int p, longint from, longint upto, string label);
    quiet_spans[p].push_back('{from, upto, 0, label, 0, 0});
  endfunction

  // A switch point in this cycle, so the first beat of every probe carrier
  // for it or a later cycle carries the frame start and is at most two
  // cycles late
  function void expect_switch(int p, longint cycle, string label);
    switch_points[p].push_back('{cycle, label, 0, 0});
  endfunction

  // No probe beat for a cycle before this one
  function void expect_silence(int p, longint upto);
    silent_until[p] = upto;
  endfunction

  local function void check_stated(int p, int c, longint m, bit window, bit frame_start);
    bit explained = 0;

    if (m < silent_until[p]) begin
      early_beats[p]++;
      if (early_beats[p] <= 5)
        $display("rx window: path %0d carrier %0d: beat for cycle %0d, none expected before %0d",
                 p, c, m, silent_until[p]);
    end

    foreach (window_spans[p][i]) begin
      if (m < window_spans[p][i].from || m > window_spans[p][i].upto) continue;
      window_spans[p][i].checked++;
      if (window != window_spans[p][i].window) begin
        window_spans[p][i].wrong++;
        if (window_spans[p][i].wrong <= 5)
          $display("rx window: path %0d cycle %0d: window %0b, expected %0b (%s)", p, m, window,
                   window_spans[p][i].window, window_spans[p][i].label);
      end
    end

    foreach (switch_points[p][i]) begin
      if (switch_points[p][i].cycle > m || switch_points[p][i].cycle <= last_beat[p][c]) continue;
      explained = 1;
      switch_points[p][i].seen++;
      if (frame_start && m - switch_points[p][i].cycle < 3) switch_points[p][i].carried++;
      else
        $display("rx window: path %0d carrier %0d: beat for cycle %0d, frame start %0b, switch point %0d (%s)",
                 p, c, m, frame_start, switch_points[p][i].cycle, switch_points[p][i].label);
    end

    if (frame_start && !explained)
      foreach (quiet_spans[p][i]) begin
        if (m < quiet_spans[p][i].from || m > quiet_spans[p][i].upto) continue;
        stray_starts[p]++;
        if (stray_starts[p] <= 5)
          $display("rx window: path %0d carrier %0d: frame start for cycle %0d (%s)", p, c, m,
                   quiet_spans[p][i].label);
      end
    last_beat[p][c] = m;
  endfunction

  virtual function void cycle_checked(longint n, dr_rx_ports_t now);
    for (int p = 0; p < paths; p++) begin
      longint m;
      m = n - BEAT_LAG;
      model_flag[p][n] = model.side_at[p][n].window;
      for (int c = 0; c < PROBE_CARRIERS; c++) begin
        bit expected;
        if (!(now.tvalid[p][c] && now.tready[p][c])) continue;
        check_stated(p, c, m, now.tuser[p][c][DR_RX_TUSER_WINDOW],
                     now.tuser[p][c][DR_RX_TUSER_FRAME_START]);
        if (!model_flag[p].exists(m)) continue;
        expected = model_flag[p][m];
        if (model.tvalid[p][c] && model.tuser[p][c][DR_RX_TUSER_WINDOW] != expected)
          model_disagrees++;
        if (now.tuser[p][c][DR_RX_TUSER_WINDOW] !== expected) begin
          flag_mismatches[p]++;
          if (flag_mismatches[p] <= 10)
            $display(
                "rx window: path %0d cycle %0d: window %0b, model %0b (carrier %0d beat in %0d)",
                p,
                m,
                now.tuser[p][c][DR_RX_TUSER_WINDOW],
                expected,
                c,
                n
            );
        end
        if (last_compared[p] >= 0 && m != last_compared[p] + 1) gaps[p]++;
        if (last_compared[p] >= 0 && last_flag[p] && !expected) closed_runs[p]++;
        last_compared[p] = m;
        last_flag[p] = expected;
        compared[p]++;
      end
      if (model_flag[p].exists(m - 4)) model_flag[p].delete(m - 4);
    end
  endfunction

  // Every stated span fully read and right, and every switch point carried
  function int unsigned stated_errors(int p);
    int unsigned errors = 0;
    foreach (window_spans[p][i]) begin
      span_t span = window_spans[p][i];
      $display("rx window: path %0d, %s: window %0b in cycles %0d to %0d, %0d read, %0d wrong",
               p, span.label, span.window, span.from, span.upto, span.checked, span.wrong);
      if (span.checked != span.upto - span.from + 1 || span.wrong != 0) errors++;
    end
    foreach (switch_points[p][i]) begin
      switch_t point = switch_points[p][i];
      $display("rx window: path %0d, %s: switch point %0d carried by %0d of %0d probe beats",
               p, point.label, point.cycle, point.carried, point.seen);
      if (point.seen != PROBE_CARRIERS || point.carried != PROBE_CARRIERS) errors++;
    end
    return errors + int'(early_beats[p] != 0) + int'(stray_starts[p] != 0);
  endfunction
endclass

// Where the strobes of dr_rx_strobe_resync_test land, and the offsets
class dr_rand_rx_resync_plan extends dr_rand_item;
  rand bit          held_path;
  rand int          offset         [2];
  rand int unsigned early_lead;
  rand int unsigned single_position;
  rand int unsigned pending_lead;
  rand int unsigned double_position;
  rand int unsigned short_frame;

  constraint c_offset {
    foreach (offset[p]) offset[p] inside {[-120 : 120]};
    offset[0] != offset[1];
  }

  // A strobe this many cycles after a decision lands before the switch
  // point of that decision on both paths
  constraint c_leads {
    early_lead inside {[40 : 400]};
    pending_lead inside {[40 : 400]};
    foreach (offset[p]) {
      early_lead + 40 <= 555 + offset[p];
      pending_lead + 40 <= 555 + offset[p];
    }
  }

  // Frame positions after every TDD receive window has opened again
  constraint c_positions {
    single_position inside {[2000 : 3400]};
    double_position inside {[2000 : 3400]};
  }

  constraint c_short {short_frame inside {[600 : 1000]};}

  function new(string name = "resync plan");
    super.new(name);
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: path %0d held open, offsets %0d and %0d, early mismatch %0d after the decision, single at %0d, pending mismatch %0d after the decision, double at %0d, short frame %0d",
        name,
        held_path,
        offset[0],
        offset[1],
        early_lead,
        single_position,
        pending_lead,
        double_position,
        short_frame
    );
  endfunction
endclass

// Strobe realignments with one path held open for continuous reception and
// the other in its TDD windows, every carrier running. The steps are in run().
// Each path's window flag is compared with the model in every cycle, and with
// the test's own expectation in the spans that the realignments decide.
class dr_rx_strobe_resync_test extends dr_rx_test_base;
  localparam longint DECISION_LEAD = 555;

  dr_rx_window_listener windows;
  dr_rand_rx_resync_plan plan;
  bit expected_epoch[2];

  function new();
    cycle_limit = 110_000;
  endfunction

  virtual function dr_rx_model_listener make_listener();
    windows = new(model, scoreboard, rx.coverage, env.paths, env.carriers);
    return windows;
  endfunction

  function dr_rand_rx_path draw_path(int p, int offset_value, bit continuous_on);
    dr_rand_rx_path cfg;
    cfg = new($sformatf("rx path %0d", p));
    cfg.index = p;
    cfg.paths = env.paths;
    cfg.require(cfg.randomize() with {
                enable == 1;
                carrier_enable == 4'hF;
                rate[0] == DR_RATE_122M88;
                rate[1] == DR_RATE_122M88;
                rate[2] == DR_RATE_122M88;
                });
    cfg.timing.require(cfg.timing.randomize() with {
                       continuous == continuous_on;
                       offset == offset_value;
                       });
    cfg.print();
    return cfg;
  endfunction

  // First switch point of a path after the last realignment in cycle t
  function longint switch_after(int p, longint t);
    return t + frame_length + 1 + longint'(plan.offset[p]);
  endfunction

  function longint latest_switch(longint t);
    return switch_after(0, t) > switch_after(1, t) ? switch_after(0, t) : switch_after(1, t);
  endfunction

  // Moves the next strobe, which must not have been driven yet, so that the
  // block sees it in cycle t
  function void strobe_at(longint t);
    env.strobe.move_next(t - longint'(env.strobe.next_block_strobe()));
  endfunction

  // What a realignment in t, and one in t + 1 for a double, must do
  function void expect_realignment(longint t, bit double_strobe, int tdd_path, string label);
    longint last;
    last = double_strobe ? t + 1 : t;
    windows.expect_window(tdd_path, t + 3, switch_after(tdd_path, last) - 1, 0,
                          {label, ", TDD path closed"});
    for (int p = 0; p < env.paths; p++) begin
      windows.expect_quiet(p, t + 3, switch_after(p, last) - 1, label);
      windows.expect_switch(p, switch_after(p, last), {label, ", first switch point"});
    end
  endfunction

  task check_epochs(string when);
    for (int p = 0; p < env.paths; p++) begin
      bit [31:0] value;
      read_address(dr_rx_regs::address(p, dr_rx_regs::RX_STATUS), value);
      check(value[dr_rx_regs::STATUS_EPOCH] == expected_epoch[p] &&
                model.window.epoch[p] == expected_epoch[p], $sformatf(
            "RX_STATUS of path %0d %s: epoch %0b, model %0b, expected %0b",
            p,
            when,
            value[dr_rx_regs::STATUS_EPOCH],
            model.window.epoch[p],
            expected_epoch[p]
            ));
    end
  endtask

  task check_timer(bit armed, bit taken, bit synchronized, string when);
    bit [31:0] value;
    reg_read("STATUS", value);
    check(value[dr_reg_map::STATUS_ARMED] == armed && value[dr_reg_map::STATUS_TAKEN] == taken &&
              value[dr_reg_map::STATUS_SYNCED] == synchronized, $sformatf(
          "STATUS %s reads armed %0b, taken %0b, synchronized %0b, expected %0b %0b %0b",
          when,
          value[dr_reg_map::STATUS_ARMED],
          value[dr_reg_map::STATUS_TAKEN],
          value[dr_reg_map::STATUS_SYNCED],
          armed,
          taken,
          synchronized
          ));
  endtask

  // Every register of a receive page with the continuous bit replaced
  task apply_rx_held(int p, bit continuous_on, bit retuned);
    dr_rx_cfg_t value;
    value = rx_cfg[p].pack(retuned);
    value.timing.continuous = continuous_on;
    apply_rx(p, value);
  endtask

  virtual task run();
    dr_rand_tdd tdd;
    int held;
    int other;
    longint t1;
    longint t2;
    longint t3;
    longint t4;
    longint pending_decision;
    longint short_decision;
    longint first;
    longint last_checked;
    bit [31:0] value;

    plan = new();
    plan.require(plan.randomize() with {
                 held_path == 0 -> offset[0] < 0 && offset[1] >= 0;
                 held_path == 1 -> offset[1] < 0 && offset[0] >= 0;
                 });
    plan.print();
    held  = int'(plan.held_path);
    other = 1 - held;

    // Transmit windows early in the frame, so that the TDD receive windows
    // are open at the moved strobes
    tdd = new("tdd");
    tdd.require(tdd.randomize() with {
                frame_length == 4096;
                repeats == 1;
                ramp_log2 inside {[0 : 4]};
                foreach (window_start[w]) window_enable[w] -> window_start[w] inside {[300 : 1200]};
                foreach (window_stop[w]) window_enable[w] -> window_stop[w] inside {[300 : 1200]};
                foreach (window_start[w]) window_enable[w] -> window_start[w] < window_stop[w];
                window_enable[0] == 1;
                });
    frame_length = tdd.frame_length;
    apply_tdd(tdd);

    for (int p = 0; p < env.paths; p++) begin
      dr_rand_rx_path cfg;
      dr_rand_adc stimulus;
      cfg = draw_path(p, plan.offset[p], p == held);
      rx_cfg.push_back(cfg);
      apply_rx(p, cfg.pack());
      stimulus = draw_stimulus($sformatf("path %0d adc", p));
      stimulus.require(stimulus.randomize() with {leakage_percent == 0;});
      stimulate(p, cfg, stimulus);
    end
    rx.draw_sinks(70, 100);
    foreach (rx.sinks[p, c])
      if (c < dr_rx_window_listener::PROBE_CARRIERS) rx.sinks[p][c].always_ready();
    arm_commit();
    start_strobes(2000);

    // Realignment cycles of the whole run
    t1 = first_strobe + frame_length - DECISION_LEAD + longint'(plan.early_lead);
    t2 = t1 + frame_length + longint'(plan.single_position);
    pending_decision = t2 + 2 * frame_length - DECISION_LEAD;
    t3 = pending_decision + longint'(plan.pending_lead);
    t4 = t3 + frame_length + longint'(plan.double_position);
    short_decision = t4 + 1 + 2 * frame_length - DECISION_LEAD;
    first = t4 + 1 + 3 * frame_length;
    last_checked = first + 2 * frame_length - 200;
    info($sformatf(
         "realignments at %0d, %0d, %0d (decision %0d), %0d and %0d, sync cleared at %0d, first strobe at %0d",
         t1, t2, t3, pending_decision, t4, t4 + 1, short_decision, first));

    // What they decide
    for (int p = 0; p < env.paths; p++) begin
      windows.expect_silence(p, switch_after(p, t1));
      windows.expect_switch(p, switch_after(p, t1), "not yet live, first switch point");
    end
    expect_realignment(t2, 0, other, "single mismatch");
    expect_realignment(t3, 0, other, "commit pending");
    expect_realignment(t4, 1, held, "double mismatch");
    for (int p = 0; p < env.paths; p++) begin
      windows.expect_quiet(p, short_decision + 3, switch_after(p, first) - 1, "sync cleared");
      windows.expect_switch(p, switch_after(p, first), "sync cleared, first switch point");
    end
    windows.expect_window(held, short_decision + 3, switch_after(held, first) - 1, 0,
                          "sync cleared, TDD path closed");
    windows.expect_window(held, switch_after(held, t1), switch_after(held, t3) - 1, 1,
                          "held open across two realignments");
    windows.expect_window(other, switch_after(other, t3), last_checked, 1,
                          "held open across two realignments and a sync loss");
    windows.expect_window(held, switch_after(held, first), last_checked, 1,
                          "held open after the sync loss");

    // Step 1: the first strobe takes the commit, and a mismatch after the
    // first decision cancels its switch point before either path is live
    wait_until(first_strobe + 100);
    strobe_at(t1);
    wait_until(first_strobe + frame_length + 300);
    check_epochs("after the cancelled switch point");
    wait_until(latest_switch(t1) + 200);
    foreach (expected_epoch[p]) expected_epoch[p] = 1;
    check_epochs("after the first switch point");

    // Step 2: one mismatching strobe late in the frame
    strobe_at(t2);

    // Step 3: the commit is taken at the decision before a mismatch, stays
    // pending, and turns the held path to TDD and the other to continuous
    // reception at the first switch point of the new timer
    wait_until(t2 + frame_length + 200);
    apply_rx_held(held, 0, 1);
    apply_rx_held(other, 1, 0);
    arm_commit();
    wait_until(t2 + frame_length + 1000);
    strobe_at(t3);
    wait_until(t3 + 3);
    check_timer(1, 1, 1, "after the pending mismatch");
    check_epochs("with the commit pending");
    wait_until(latest_switch(t3) + 200);
    foreach (expected_epoch[p]) expected_epoch[p] = 0;
    check_epochs("after the pending commit applied");

    // Step 4: two mismatching strobes in consecutive cycles
    strobe_at(t4);
    env.strobe.double_next();

    // Step 5: a commit whose frame length clears sync, then a first strobe
    // without a commit and one that takes a commit turning the TDD path to
    // continuous reception while it is not receive live
    wait_until(t4 + 1 + frame_length + 200);
    reg_write("TDD_FRAME_LENGTH", 32'(plan.short_frame));
    reg_write("TDD_PERIOD", 32'd0);
    for (int w = 0; w < DR_WINDOWS; w++) reg_write("WIN_START", 32'd0, 0, w);
    arm_commit();
    wait_until(short_decision + DECISION_LEAD + 40);
    check_timer(0, 0, 0, "after the first strobe that kept sync clear");
    apply_tdd(tdd);
    apply_rx_held(held, 1, 1);
    arm_commit();
    check_epochs("with two commits pending");
    wait_until(first + 3);
    check_timer(0, 0, 1, "after the first strobe");
    first_strobe = first;
    wait_until(latest_switch(first) + 200);
    foreach (expected_epoch[p]) expected_epoch[p] = 1;
    check_epochs("after the switch point of the first strobe");

    reg_read("EVENT_STATUS", value);
    check(value[dr_reg_map::EVENT_STROBE_MISMATCH], $sformatf(
          "EVENT_STATUS reads 0x%0h without the strobe mismatch bit", value));
    for (int p = 0; p < env.paths; p++)
      check(model.window.switches[p] >= 5, $sformatf(
            "path %0d: %0d switch points, expected one after each of five realignments",
            p,
            model.window.switches[p]
            ));

    quiesce(1);
    for (int p = 0; p < env.paths; p++) begin
      compare_counters(p);
      check_status(p);
    end
  endtask

  virtual function void final_check();
    super.final_check();
    for (int p = 0; p < env.paths; p++) begin
      info($sformatf(
           "path %0d: window flag of %0d cycles compared, %0d closings, %0d gaps",
           p,
           windows.compared[p],
           windows.closed_runs[p],
           windows.gaps[p]
           ));
      check(windows.compared[p] >= 8 * frame_length, $sformatf(
            "path %0d: the window flag of only %0d cycles was compared", p, windows.compared[p]));
      check(windows.gaps[p] == 0, $sformatf(
            "path %0d: %0d gaps in the cycles whose window flag was compared", p, windows.gaps[p]));
      check(windows.flag_mismatches[p] == 0, $sformatf(
            "path %0d: the window flag differs from the model in %0d cycles",
            p,
            windows.flag_mismatches[p]
            ));
      check(windows.stated_errors(p) == 0, $sformatf(
            "path %0d: the window or frame-start flag differs from what the realignments decide",
            p));
    end
    check(windows.model_disagrees == 0, $sformatf(
          "the model's own tuser disagrees with its window flag %0d times", windows.model_disagrees
          ));
  endfunction
endclass
