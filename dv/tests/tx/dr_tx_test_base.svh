// Base of the transmit-path tests, with the reference model in the loop
virtual class dr_tx_test_base extends dr_test_base;

  localparam bit [31:0] UNITY_GAIN = 32'h4000;
  localparam int CENTRE_LIMIT_KHZ = 150_000;

  dr_tx_model    model;
  dr_scoreboard  scoreboard;
  dr_tx_listener listener;
  longint        frame_length = 8192;
  longint        first_strobe;
  int unsigned   amplitude = 6000;
  int unsigned   minimum_compared = 1000;
  int unsigned   minimum_nonzero = 1000;

  // Share of the lane samples inside TX windows that must be nonzero. Every
  // source loops random samples, so a run with live carriers comes close to
  // one, and a run that goes silent for half its windows falls below.
  real           window_nonzero_share = 0.5;

  virtual task startup();
    string proto_file;
    int verbose_path;
    if (!$value$plusargs("CFR_PROTO=%s", proto_file)) proto_file = "doc/interface/cfr_proto.rst";
    if (!dr_cfr_builder::load_prototypes(proto_file))
      dr_report::error("CFR pulse prototypes not loaded, the model cannot build pulses");
    model = new(env.cfg);
    if ($value$plusargs("DUC_VERBOSE=%d", verbose_path)) model.path[verbose_path].duc.verbose = 1;
    scoreboard = new("tx scoreboard");
    void'($value$plusargs("REPORT_LIMIT=%d", scoreboard.report_limit));
    listener = make_listener();
    env.add_listener(listener);
    fork
      forever begin
        @(posedge env.sys.clk);
        listener.advance(env.sys.cycle);
      end
    join_none

    // With random initial state rst_n can start low with no falling edge, and
    // then no flop has been reset at the first clock edge. Make the edge.
    env.sys.rst_n = 1;
    #1ps;
    env.sys.rst_n = 0;
    super.startup();
  endtask

  virtual function dr_tx_listener make_listener();
    dr_tx_listener made = new(model, scoreboard, env.paths);
    return made;
  endfunction

  virtual function void final_check();
    listener.advance(env.sys.cycle);
    scoreboard.summary();
    info($sformatf("actuator responses checked %0d", listener.checked_responses));
    for (int p = 0; p < env.paths; p++)
      info($sformatf("path %0d: CFR peaks %0d and %0d, dropped %0d and %0d, samples corrected %0d and %0d, protection events %0d, underflows %0d, discards %0d",
                     p, model.path[p].stage[0].assigned, model.path[p].stage[1].assigned,
                     model.path[p].stage[0].dropped, model.path[p].stage[1].dropped,
                     model.path[p].stage[0].corrected, model.path[p].stage[1].corrected,
                     model.path[p].txout.protect_events,
                     model.path[p].duc.underflows[0] + model.path[p].duc.underflows[1] +
                     model.path[p].duc.underflows[2] + model.path[p].duc.underflows[3],
                     model.path[p].duc.discards[0] + model.path[p].duc.discards[1] +
                     model.path[p].duc.discards[2] + model.path[p].duc.discards[3]));
    info($sformatf("path cycles due %0d, missed %0d, lane samples in TX windows %0d",
                   listener.due_cycles, listener.missed_cycles, listener.window_lanes));
    check(scoreboard.compared >= minimum_compared,
          $sformatf("only %0d DAC values compared", scoreboard.compared));
    check(listener.missed_cycles == 0,
          $sformatf("%0d of %0d path cycles due for comparison had no DAC sample",
                    listener.missed_cycles, listener.due_cycles));
    check(scoreboard.nonzero >= minimum_nonzero,
          $sformatf("only %0d nonzero DAC samples expected", scoreboard.nonzero));
    check(real'(scoreboard.nonzero) >= window_nonzero_share * real'(listener.window_lanes),
          $sformatf("only %0d nonzero DAC samples expected of %0d lane samples in TX windows",
                    scoreboard.nonzero, listener.window_lanes));
    check(scoreboard.mismatches == 0,
          $sformatf("%0d DAC mismatches against the model", scoreboard.mismatches));
  endfunction

  // Register helpers
  task set_tdd(longint frame, longint period, int unsigned ramp_log2);
    reg_write("TDD_FRAME_LENGTH", 32'(frame));
    reg_write("TDD_PERIOD", 32'(period));
    reg_write("TDD_RAMP", 32'(ramp_log2));
  endtask

  task set_window(int w, bit enable, longint start, longint stop);
    reg_write("WIN_START", {enable, 9'd0, 22'(start)}, 0, w);
    reg_write("WIN_STOP", 32'(stop), 0, w);
  endtask

  task set_carrier(int p, int c, bit enable, dr_rate_e rate, bit [15:0] gain, bit [31:0] step);
    reg_write("CAR_CFG", {gain, 13'd0, 2'(rate), enable}, p, c);
    reg_write("CAR_NCO", step, p, c);
  endtask

  task set_path_ctrl(int p, bit dpd_enable, int stages, bit sync_enable = 0, int sync_path = 0);
    reg_write("PATH_CTRL", {24'd0, 3'(sync_path), sync_enable, 1'b0, 2'(stages), dpd_enable}, p);
  endtask

  task set_tx_gain(int p, bit [15:0] gain, bit [15:0] backoff = 16'h1000);
    reg_write("TX_GAIN", {backoff, gain}, p);
  endtask

  // Random carrier samples with the given peak amplitude
  function void fill_source(int p, int c, dr_rate_e rate, int unsigned count,
                            int unsigned peak);
    bit [31:0] values[$];
    for (int k = 0; k < count; k++) begin
      bit [15:0] i;
      bit [15:0] q;
      i = 16'($signed($urandom_range(2 * peak, 0)) - $signed(peak));
      q = 16'($signed($urandom_range(2 * peak, 0)) - $signed(peak));
      values.push_back({q, i});
    end
    env.sources[p][c].period = dr_carrier_source::rate_period(rate);
    env.sources[p][c].set_samples(values);
  endfunction

  // One carrier drawn with its centre inside +-150 MHz
  function dr_rand_carrier random_carrier(bit fast_only = 0);
    dr_rand_carrier carrier;
    carrier = new("random carrier");
    carrier.require(carrier.randomize() with {
      enable == 1;
      fast_only -> rate == DR_RATE_122M88;
      gain inside {[16'h1800 : 16'h4000]};
      freq_khz inside {[-CENTRE_LIMIT_KHZ : CENTRE_LIMIT_KHZ]};
    });
    return carrier;
  endfunction

  function bit [31:0] random_step();
    dr_rand_carrier carrier;
    carrier = random_carrier();
    return carrier.step();
  endfunction

  // Frame strobes at the port from first_delay edges on. first_strobe and
  // strobe_cycle() give the cycles in which the block sees them.
  function void start_strobes(longint first_delay);
    env.strobe.start(frame_length, first_delay);
    first_strobe = dr_strobe_gen::block_cycle(env.strobe.next_strobe());
  endfunction

  // Commit decision cycle of the frame that starts at strobe number k
  function longint boundary_before(int k);
    return first_strobe + k * frame_length - 555;
  endfunction

  task wait_until(longint cycle);
    while (longint'(env.sys.cycle) < cycle) @(posedge env.sys.clk);
  endtask

  task run_cycles(longint count);
    env.wait_cycles(count);
  endtask

  function longint strobe_cycle(int k);
    return first_strobe + k * frame_length;
  endfunction

  // Arms the next commit offset cycles after strobe k
  task arm_after_strobe(int k, longint offset);
    wait_until(strobe_cycle(k) + offset);
    arm_commit();
  endtask

  task set_cfr(int p, int stages, bit [15:0] threshold1, bit [15:0] threshold2,
               bit [15:0] clip, int half_window = 16);
    bit [31:0] ctrl;
    reg_read("PATH_CTRL", ctrl, p);
    ctrl[2:1] = 2'(stages);
    reg_write("PATH_CTRL", ctrl, p);
    reg_write("CFR1_CFG", {10'd0, 6'(half_window), threshold1}, p);
    reg_write("CFR2_CFG", {10'd0, 6'(half_window), threshold2}, p);
    reg_write("CLIP_CFG", {16'd0, clip}, p);
  endtask

  // Event bits the model predicts against EVENT_STATUS, then cleared
  task check_events(bit deferred, bit late, string when);
    bit [31:0] value;
    reg_read("EVENT_STATUS", value);
    check(value[dr_reg_map::EVENT_COMMIT_DEFERRED] == deferred,
          $sformatf("%s: EVENT_STATUS.COMMIT_DEFERRED reads %0b, expected %0b", when,
                    value[dr_reg_map::EVENT_COMMIT_DEFERRED], deferred));
    check(value[dr_reg_map::EVENT_TABLE_LATE] == late,
          $sformatf("%s: EVENT_STATUS.TABLE_LATE reads %0b, expected %0b", when,
                    value[dr_reg_map::EVENT_TABLE_LATE], late));
    reg_write("EVENT_STATUS", value);
  endtask

  // Carrier sources of every enabled carrier
  task start_all_sources();
    for (int p = 0; p < env.paths; p++)
      for (int c = 0; c < env.carriers; c++)
        if (env.sources[p][c].samples.size() != 0) env.sources[p][c].start();
  endtask

  // Random carriers on one path, sources filled but not started
  task random_carriers(int p, bit fast_only = 0, int unsigned count = 2048);
    for (int c = 0; c < env.carriers; c++) begin
      dr_rand_carrier carrier;
      carrier = random_carrier(fast_only);
      carrier.name = $sformatf("path %0d carrier %0d", p, c);
      set_carrier(p, c, 1, carrier.rate, carrier.gain, carrier.step());
      fill_source(p, c, carrier.rate, count, amplitude);
    end
  endtask

  // Actuator writes, whose responses the listener checks against the model
  task raw_write(bit [17:0] address, bit [31:0] data);
    bit [1:0] resp;
    env.axil.write(address, data, resp);
  endtask

  task load_lut(int p, bit bank, int branch, bit [31:0] entries[128]);
    reg_write("LUT_ADDR", {19'd0, bank, 1'b0, 3'(branch), 1'b0, 7'd0}, p);
    for (int b = 0; b < 128; b++) void'(env.axil.post_write(reg_addr("LUT_DATA", p), entries[b]));
    env.axil.wait_idle();
  endtask

  task write_structure(int p, bit bank, bit [7:0] enables, bit [31:0] sample_delays,
                       bit [31:0] bin_delays);
    reg_write("STRUCT_SAMPLE_DELAY", sample_delays, p);
    reg_write("STRUCT_BIN_DELAY", bin_delays, p);
    raw_write(reg_addr("STRUCT_WRITE", p), {23'd0, bank, enables});
  endtask

  task dpd_commit(int p, bit bank, bit at_strobe);
    raw_write(reg_addr("DPD_COMMIT", p), {30'd0, at_strobe, bank});
  endtask

  // Entries near unity for branch 0 and small ones for the others
  function void random_lut(int branch, output bit [31:0] entries[128]);
    int spread;
    spread = (branch == 0) ? 1500 : 1200;
    foreach (entries[b]) begin
      int re;
      int im;
      re = $urandom_range(2 * spread, 0) - spread + ((branch == 0) ? 16384 : 0);
      im = $urandom_range(2 * spread, 0) - spread;
      entries[b] = {16'(im), 16'(re)};
    end
  endfunction

  // Loads a random set with the given structure into a bank
  task load_random_set(int p, bit bank, bit [7:0] enables, bit [31:0] sample_delays,
                       bit [31:0] bin_delays);
    for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
      bit [31:0] entries[128];
      if (!enables[k]) continue;
      random_lut(k, entries);
      load_lut(p, bank, k, entries);
    end
    write_structure(p, bank, enables, sample_delays, bin_delays);
  endtask

  // Turns every carrier off at the next commit, lets the path drain and
  // compares the event counters with the model. The counters must not have
  // been read before.
  task quiesce_and_check_counters();
    int k;
    for (int p = 0; p < env.paths; p++)
      for (int c = 0; c < env.carriers; c++) set_carrier(p, c, 0, DR_RATE_122M88, 0, 0);
    arm_commit();
    wait_commit_applied(3 * frame_length);
    run_cycles(1000);
    for (int p = 0; p < env.paths; p++) begin
      compare_counter("CNT_COMBINER_SAT", p, 0, model.path[p].duc.combiner_saturations);
      for (int c = 0; c < env.carriers; c++)
        compare_counter("CNT_UNDERFLOW", p, c, model.path[p].duc.underflows[c]);
      for (int s = 0; s < DR_CFR_STAGES; s++)
        compare_counter("CNT_CFR_DROPPED", p, s, model.path[p].stage[s].dropped);
      compare_counter("CNT_DPD_SAT", p, 0, model.path[p].dpd.saturations);
      compare_counter("CNT_TX_SAT", p, 0, model.path[p].txout.saturations);
      compare_counter("CNT_PROTECT", p, 0, model.path[p].txout.protect_events);
    end
  endtask

  // PATH_STATUS against the model, at a point where nothing is changing
  task check_path_status(int p);
    bit [31:0] value;
    bit [7:0] expected;
    dr_path_model path;
    path = model.path[p];
    expected[0] = path.dpd.active_bank;
    expected[1] = path.dpd.bank_valid[0];
    expected[2] = path.dpd.bank_valid[1];
    expected[3] = path.dpd.bank_pending[0];
    expected[4] = path.dpd.bank_pending[1];
    expected[5] = path.txout.protect;
    expected[6] = path.stage[0].pulse_valid();
    expected[7] = path.stage[1].pulse_valid();
    reg_read("PATH_STATUS", value, p);
    if (value[7:0] !== expected)
      dr_report::error($sformatf("PATH_STATUS of path %0d reads 0x%02h, model expects 0x%02h", p,
                                 value[7:0], expected));
  endtask

  task compare_counter(string name, int p, int element, longint expected);
    bit [31:0] value;
    reg_read(name, value, p, element);
    if (expected != 0) info($sformatf("%s[%0d] of path %0d: %0d", name, element, p, value));
    if (longint'(value) != expected)
      dr_report::error($sformatf("%s[%0d] of path %0d reads %0d, model counts %0d", name, element,
                                 p, value, expected));
  endtask

  // Configurations drawn from the constrained-random classes
  function dr_rand_path new_path_cfg(int p);
    dr_rand_path cfg = new($sformatf("path %0d", p));
    cfg.index = p;
    cfg.paths = env.paths;
    return cfg;
  endfunction

  // An enabled path with all four carriers on and unity gain
  function dr_rand_path draw_path(int p, int stages = 0, bit [15:0] threshold1 = 0,
                                  bit [15:0] threshold2 = 0, bit [15:0] clip_level = 0,
                                  bit fast_only = 0, bit dpd_on = 0);
    dr_rand_path cfg;
    cfg = new_path_cfg(p);
    cfg.carrier_gain_low  = 16'h1800;
    cfg.carrier_gain_high = 16'h4000;
    cfg.require(cfg.randomize() with {
      enable == 1;
      carrier_enable == 4'hF;
      foreach (rate[c]) fast_only -> rate[c] == DR_RATE_122M88;
      cfr_stages == stages;
      threshold[0] == threshold1;
      threshold[1] == threshold2;
      half_window[0] == 16;
      half_window[1] == 16;
      clip == clip_level;
      dpd_enable == dpd_on;
      sync_enable == 0;
      tx_gain == 16'h4000;
      backoff_gain == 16'h1000;
    });
    return cfg;
  endfunction

  // One window per period, every other window off
  function dr_rand_tdd draw_table(longint period_cycles, longint start, longint stop,
                                  int unsigned ramp);
    dr_rand_tdd tdd;
    longint frame_cycles;
    tdd = new();
    frame_cycles = frame_length;
    tdd.require(tdd.randomize() with {
      frame_length == frame_cycles;
      period == period_cycles;
      ramp_log2 == ramp;
      window_enable[0] == 1;
      window_start[0] == start;
      window_stop[0] == stop;
      window_enable[1] == 0;
      window_enable[2] == 0;
      window_enable[3] == 0;
    });
    return tdd;
  endfunction

  task apply_tdd(dr_rand_tdd tdd);
    tdd.print();
    set_tdd(tdd.frame_length, tdd.period, tdd.ramp_log2);
    for (int w = 0; w < DR_WINDOWS; w++)
      set_window(w, tdd.window_enable[w], tdd.window_start[w], tdd.window_stop[w]);
  endtask

  // Control, CFR, gains and carriers of one path, sources not touched
  task apply_path(int p, dr_rand_path cfg);
    cfg.print();
    reg_write("PATH_CTRL", cfg.ctrl_word(), p);
    reg_write("CFR1_CFG", cfg.cfr_word(0), p);
    reg_write("CFR2_CFG", cfg.cfr_word(1), p);
    reg_write("CLIP_CFG", {16'd0, cfg.clip}, p);
    set_tx_gain(p, cfg.tx_gain, cfg.backoff_gain);
    for (int c = 0; c < env.carriers; c++) apply_carrier(p, c, cfg.carriers[c]);
  endtask

  task apply_carrier(int p, int c, dr_rand_carrier carrier, bit retuned = 0);
    if (retuned)
      set_carrier(p, c, carrier.enable, carrier.rate, carrier.retune_gain, carrier.retune_step());
    else set_carrier(p, c, carrier.enable, carrier.rate, carrier.gain, carrier.step());
  endtask

  // Fresh samples for every enabled carrier of the configuration
  function void fill_sources(int p, dr_rand_path cfg, int unsigned count = 2048);
    for (int c = 0; c < env.carriers; c++)
      if (cfg.carriers[c].enable) fill_source(p, c, cfg.carriers[c].rate, count, amplitude);
  endfunction

  task write_path_enables(dr_rand_path cfgs[$]);
    bit [31:0] value;
    value = 0;
    foreach (cfgs[p]) value[p] = cfgs[p].enable;
    reg_write("PATH_ENABLE", value);
  endtask

  // Window table with one window per period and the transmit gain at unity
  task basic_table(longint period, longint start, longint stop, int unsigned ramp_log2);
    set_tdd(frame_length, period, ramp_log2);
    set_window(0, 1, start, stop);
    reg_write("PATH_ENABLE", 32'((1 << env.paths) - 1));
    for (int p = 0; p < env.paths; p++) set_tx_gain(p, 16'h4000);
  endtask

endclass
