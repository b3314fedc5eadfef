// Loop outcomes that hang on the state of one path, on every path

// Short settings for these tests: eight coefficients (branches 0 to 2 with
// orders 4, 2 and 2), 1,024-sample captures and 4,096-cycle frames with one
// window from position 0 to 3,584. The phase of dr_loop comes from the probe
// in dr_adapt, so a test can act in an exact phase without polling.
virtual class dr_adapt_path_base extends dr_adapt_protect_base;

  localparam bit [7:0] BRANCHES = 8'h07;
  localparam bit [31:0] ORDERS = 32'h0000_0224;
  localparam bit [31:0] SAMPLE_DELAYS = 32'h0000_0010;
  localparam bit [31:0] BIN_DELAYS = 32'h0000_0110;
  localparam bit [31:0] IDENTITY_ENTRY = 32'h0000_4000;

  dr_rand_engine engine;

  function new();
    super.new();
    frame = 4096;
    window_stop = 3584;
    orders = ORDERS;
    length_log2 = 10;
    retries = 0;
    engine = new("engine");
  endfunction

  // Every setting of the engine and the basis of every path
  task write_settings();
    engine.print();
    adapt_write(dr_adapt_map::ADAPT_STEP, dr_adapt_map::to_float(engine.mu()));
    adapt_write(dr_adapt_map::SOLVE_RHO, dr_adapt_map::to_float(rho));
    adapt_write(dr_adapt_map::SOLVE_FLOOR, dr_adapt_map::to_float(pivot_floor));
    adapt_write(dr_adapt_map::CAP_LENGTH, engine.capture_log2);
    adapt_write(dr_adapt_map::CAP_TRIGGER, engine.trigger_offset);
    adapt_write(dr_adapt_map::CAP_LOOP_DELAY, engine.loop_delay);
    adapt_write(dr_adapt_map::CAP_POWER_FLOOR, engine.power_floor);
    adapt_write(dr_adapt_map::CAP_RETRIES, engine.retries);
    adapt_write(dr_adapt_map::SWITCH_SETTLE, engine.settle);
    adapt_write(dr_adapt_map::NMSE_MARGIN, dr_adapt_map::to_float(engine.nmse_margin()));
    adapt_write(dr_adapt_map::NMSE_CEILING, dr_adapt_map::to_float(engine.nmse_ceiling()));
    adapt_write(dr_adapt_map::NMSE_TARGET, dr_adapt_map::to_float(engine.nmse_target()));
    adapt_write(dr_adapt_map::CONVERGE_COUNT, engine.converge_count);
    adapt_write(dr_adapt_map::TRACK_INTERVAL, engine.track_interval);
    for (int p = 0; p < env.paths; p++) write_engine_basis(p, engine);
    trigger = engine.trigger_offset;
    loop_delay = engine.loop_delay;
    retries = engine.retries;
    settle = engine.settle;
  endtask

  // Phase that dr_loop drives now, and in a past cycle
  function int phase_now();
    int count;
    count = dr_phase_log::changes.size();
    return count == 0 ? 0 : dr_phase_log::changes[count-1].value;
  endfunction

  function int phase_at(longint cycle);
    return dr_phase_log::value_at(cycle);
  endfunction

  // Cycle of the first change after cycle after to one of the phases in
  // the mask, or -1
  task wait_phases(bit [7:0] phases, longint after, longint max_cycles, output longint cycle);
    longint deadline;
    int scanned;
    deadline = env.sys.cycle + max_cycles;
    scanned = 0;
    cycle = -1;
    forever begin
      for (int i = scanned; i < dr_phase_log::changes.size(); i++) begin
        dr_change_t change;
        change = dr_phase_log::changes[i];
        if (change.cycle > after && phases[change.value]) begin
          cycle = change.cycle;
          return;
        end
      end
      scanned = dr_phase_log::changes.size();
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf(
                         "no change to phases 0x%02h within %0d cycles", phases, max_cycles));
        return;
      end
      @(posedge env.sys.clk);
    end
  endtask

  task wait_phase(int phase, longint after, longint max_cycles, output longint cycle);
    wait_phases(8'(1 << phase), after, max_cycles, cycle);
  endtask

  // The loop enable alone, so that every path stays adapting and keeps its
  // sets across a pause
  task pause_loop();
    adapt_write(dr_adapt_map::ADAPT_CTRL, {16'd0, adapt_mask, 8'd0});
  endtask

  // Waits for the visit after the first count of visit_path
  task wait_visit(int count, longint max_cycles, output int p);
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    p = -1;
    while (visit_path.size() <= count) begin
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf("visit %0d did not start within %0d cycles", count, max_cycles));
        return;
      end
      @(posedge env.sys.clk);
    end
    p = visit_path[count];
  endtask

  // Cycle in which the model latched protection of a path, waiting for it
  task wait_trip(int p, longint max_cycles, output longint tripped);
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    while (!model.path[p].txout.protect && longint'(env.sys.cycle) < deadline)
      @(posedge env.sys.clk);
    tripped = model.path[p].txout.protect ? longint'(env.sys.cycle) : -1;
    check(tripped >= 0, $sformatf("path %0d did not trip within %0d cycles", p, max_cycles));
  endtask

  task check_last_reject(int p, dr_cap_status_e cause, string what);
    bit [31:0] value;
    adapt_read(dr_adapt_map::ADAPT_LAST_REJECT, value);
    check_equal(value[6:0], {1'b0, 3'(p), 1'b0, 3'(cause)}, {what, " ADAPT_LAST_REJECT"});
  endtask

  function void check_identity(int p, int index, string what);
    dr_adapt_listener::set_t set;
    if (index < 0 || index >= adapt.commit_count(p)) begin
      dr_report::error($sformatf("%s: path %0d has no commit %0d", what, p, index));
      return;
    end
    set = adapt.commits[p][index];
    check(set.structure.enable == BRANCHES, $sformatf(
          "%s: set %0d of path %0d has branch enables 0x%02h", what, index, p, set.structure.enable
          ));
    for (int k = 0; k < DR_MAX_BRANCHES; k++)
    if (BRANCHES[k])
      for (int b = 0; b < 128; b++)
      if (set.lut[k][b] != (k == 0 ? IDENTITY_ENTRY : 32'h0)) begin
        dr_report::error($sformatf(
                         "%s: set %0d of path %0d, branch %0d bin %0d is 0x%08h",
                         what,
                         index,
                         p,
                         k,
                         b,
                         set.lut[k][b]
                         ));
        return;
      end
  endfunction

endclass

// Every path has one visit in each of seven stages, and each visit ends on
// one rejected capture: a trigger offset that runs the capture into the
// ramp-down, a power floor above any capture, a receiver that flags every
// sample overrange, a receiver that is off, a TX_GAIN commit under the
// capture, an immediate bank swap by software during the capture, and PA
// protection tripped during the settle step. After each visit
// ADAPT_LAST_REJECT names the path and cause. After each stage the counters
// show one reject per path and nothing else but the exhausted retry of
// CAP_RETRIES 0, and no rejected capture has changed a set. The gain stage
// runs with retries allowed, because a capture rejected while a G_ref
// rescale is pending is never retried and raises no retries_exhausted.
class dr_adapt_path_rejects_test extends dr_adapt_path_base;
  typedef enum {
    STAGE_WINDOW,
    STAGE_POWER,
    STAGE_OVERRANGE,
    STAGE_OBS_OFF,
    STAGE_GAIN,
    STAGE_BANK,
    STAGE_PROTECT
  } stage_e;

  localparam int unsigned TOGGLE_CYCLES = 150;

  // The gain stage opens each window 800 cycles before the strobe and
  // closes it 1,500 after. The tap sees it 32 cycles earlier than the DAC,
  // and a commit must be armed before the decision 555 cycles ahead of the
  // strobe.
  localparam longint GAIN_WINDOW_LEAD = 800;
  localparam longint GAIN_WINDOW_STOP = 1500;
  localparam longint TAP_TO_DAC = 32;
  localparam longint DECISION_LEAD = 555;
  localparam longint EDGE_GUARD = 64;
  localparam real REF_GAIN_TOLERANCE = 1.0e-6;

  // Commits of each path when its visit of the stage started, and the bank
  // of the last commit that the loop made. Software commits pass the same
  // actuator port, so the listener records them too.
  int commits_before[DR_MAX_PATHS];
  bit loop_bank[DR_MAX_PATHS];
  int stages_done;
  int exhausted_stages;
  int toggles[DR_MAX_PATHS];

  // New gain and starting G_ref of every path in the gain stage
  dr_rand_gain_step gain_steps[DR_MAX_PATHS];
  bit [31:0] ref_gain_before[DR_MAX_PATHS];

  function new();
    super.new();
    cycle_limit = 700_000;
    stages_done = 0;
    exhausted_stages = 0;
    foreach (toggles[p]) toggles[p] = 0;
    foreach (gain_steps[p]) gain_steps[p] = new($sformatf("gain_step%0d", p));
  endfunction

  function dr_cap_status_e cause_of(stage_e stage);
    case (stage)
      STAGE_WINDOW: return DR_CAP_WINDOW_END;
      STAGE_POWER: return DR_CAP_LOW_POWER;
      STAGE_OVERRANGE: return DR_CAP_OVERRANGE;
      STAGE_OBS_OFF: return DR_CAP_OBS_INVALID;
      STAGE_GAIN: return DR_CAP_GAIN_CHANGE;
      STAGE_BANK: return DR_CAP_BANK_CHANGE;
      default: return DR_CAP_PROTECT;
    endcase
  endfunction

  // Settings of a stage. The window holds 3,584 cycles and a capture of
  // 1,024 samples 512, so a trigger offset above 3,060 always reaches the
  // ramp-down. The mean power of a capture never exceeds 2^31. In the gain
  // stage a trigger offset of 400 to 600 starts the capture 224 to 424
  // cycles before the strobe, and it ends 127 to 335 cycles after it. The
  // settle time of the protection stage spans a frame and the commit
  // before it.
  task draw_stage(stage_e stage);
    int unsigned trigger_low;
    int unsigned trigger_high;
    bit [31:0] floor_low;
    bit [31:0] floor_high;
    int unsigned settle_low;
    int unsigned settle_high;
    int unsigned retries_low;
    int unsigned retries_high;
    trigger_low = stage == STAGE_WINDOW ? 3100 : 200;
    trigger_high = stage == STAGE_WINDOW ? 3400 : 400;
    if (stage == STAGE_GAIN) begin
      trigger_low  = 400;
      trigger_high = 600;
    end
    retries_low = stage == STAGE_GAIN ? 1 : 0;
    retries_high = stage == STAGE_GAIN ? 3 : 0;
    floor_low = stage == STAGE_POWER ? 32'h8000_0001 : 32'd10_000;
    floor_high = stage == STAGE_POWER ? 32'hffff_ffff : 32'd100_000;
    settle_low = stage == STAGE_PROTECT ? int'(frame) + 1500 : 400;
    settle_high = stage == STAGE_PROTECT ? int'(frame) + 2000 : 800;
    engine.require(engine.randomize() with {
      capture_log2 == 10;
      trigger_offset inside {[trigger_low : trigger_high]};
      loop_delay inside {[80 : 96]};
      power_floor inside {[floor_low : floor_high]};
      retries inside {[retries_low : retries_high]};
      settle inside {[settle_low : settle_high]};
      converge_count inside {[2 : 4]};
      track_interval == 0;
      mu_ppm inside {[500_000 : 1_000_000]};
      target_ppb inside {[100_000 : 1_000_000]};
      ceiling_ppb inside {[50_000_000 : 200_000_000]};
      margin_ppm == 8_000_000;
      branch_enable == BRANCHES;
      sample_delays == SAMPLE_DELAYS;
      bin_delays == BIN_DELAYS;
      orders == ORDERS;
    }, stage.name());
    write_settings();
  endtask

  // The idle bank of every path gets a set equal to the identity set, so
  // that software can swap banks without changing the output
  task load_idle_banks();
    bit [31:0] unit[128];
    bit [31:0] zero[128];
    foreach (unit[b]) begin
      unit[b] = IDENTITY_ENTRY;
      zero[b] = 0;
    end
    for (int p = 0; p < env.paths; p++) begin
      bit bank;
      bank = !model.path[p].dpd.active_bank;
      for (int k = 0; k < DR_MAX_BRANCHES; k++)
        if (BRANCHES[k]) begin
          if (k == 0) load_lut(p, bank, k, unit);
          else load_lut(p, bank, k, zero);
        end
      write_structure(p, bank, BRANCHES, SAMPLE_DELAYS, BIN_DELAYS);
      check(model.path[p].dpd.bank_valid[bank], $sformatf(
            "software load of bank %0d on path %0d left it invalid", bank, p));
    end
  endtask

  // Swaps the banks of a path every TOGGLE_CYCLES while the loop captures
  // it, so that a swap falls inside the capture whatever its trigger
  task toggle_banks(int p);
    longint started;
    wait_phase(dr_adapt_map::PHASE_CAPTURE, env.sys.cycle - 1, 4 * frame, started);
    if (started < 0) return;
    while (phase_now() == dr_adapt_map::PHASE_CAPTURE) begin
      dpd_commit(p, !model.path[p].dpd.active_bank, 0);
      toggles[p]++;
      for (int c = 0; c < TOGGLE_CYCLES && phase_now() == dr_adapt_map::PHASE_CAPTURE; c++)
        @(posedge env.sys.clk);
    end
  endtask

  // Threshold 1 committed during the settle step trips the path at the
  // first window after the strobe, before its capture is armed
  task trip_in_settle(int p);
    longint tripped;
    reg_write("PROTECT_THRESHOLD", TRIP_THRESHOLD, p);
    arm_commit();
    wait_trip(p, 2 * frame, tripped);
    if (tripped < 0) return;
    check(phase_at(tripped) == 1, $sformatf(
          "path %0d tripped in cycle %0d in phase %0d, expected its settle step",
          p,
          tripped,
          phase_at(
              tripped
          )
          ));
    note($sformatf("path %0d tripped in cycle %0d, in its own settle step", p, tripped));
  endtask

  function longint next_strobe(longint cycle);
    longint strobe;
    strobe = first_strobe;
    while (strobe <= cycle) strobe += frame;
    return strobe;
  endfunction

  // One window per frame across the strobe for the gain stage, or the
  // usual one from position 0
  task commit_window(bit across);
    if (across) set_window(0, 1, frame - GAIN_WINDOW_LEAD, GAIN_WINDOW_STOP);
    else set_window(0, 1, 0, window_stop);
    arm_commit();
    wait_commit_applied(2 * frame);
    run_cycles(frame);
  endtask

  // A new gain and a programmed G_ref for every path. The gain stays
  // within 6 dB below and 1 dB above the drive, so that the receiver model
  // never reaches overrange in the later stages.
  task draw_gain_steps();
    for (int p = 0; p < env.paths; p++) begin
      gain_steps[p].require(gain_steps[p].randomize() with {
        tx_gain inside {[16'h2000 : 16'h47CF]};
        tx_gain != drive_gain;
      });
      gain_steps[p].print();
      path_write(dr_adapt_map::PATH_REF_GAIN, p, dr_adapt_map::to_float(gain_steps[p].ref_gain()));
      path_read(dr_adapt_map::PATH_REF_GAIN, p, ref_gain_before[p]);
      check_equal(ref_gain_before[p], dr_adapt_map::to_float(gain_steps[p].ref_gain()),
                  $sformatf("PATH_REF_GAIN of path %0d as written", p));
    end
  endtask

  // Commits the new TX_GAIN of path p at the strobe inside the window that
  // its armed capture waits for
  task commit_gain_under_capture(int p, string what);
    longint armed;
    longint strobe;
    longint on_edge;
    wait_phase(dr_adapt_map::PHASE_CAPTURE, visit_cycle[visit_cycle.size()-1], 4 * frame, armed);
    if (armed < 0) return;
    strobe  = next_strobe(armed);
    on_edge = strobe - GAIN_WINDOW_LEAD - TAP_TO_DAC;
    if (armed > on_edge - EDGE_GUARD && armed < on_edge + EDGE_GUARD) begin
      dr_report::error($sformatf(
                       "%s: capture armed in cycle %0d, too close to the on-edge in %0d",
                       what, armed, on_edge));
      return;
    end
    if (armed > on_edge) strobe += frame;
    reg_write("TX_GAIN", {16'h1000, gain_steps[p].tx_gain}, p);
    arm_commit();
    check(longint'(env.sys.cycle) < strobe - DECISION_LEAD, $sformatf(
          "%s: gain commit armed in cycle %0d, after the decision for the strobe in %0d",
          what, env.sys.cycle, strobe));
    note($sformatf("%s: capture armed in cycle %0d, gain 0x%04h committed at the strobe in %0d",
                   what, armed, gain_steps[p].tx_gain, strobe));
  endtask

  // G_ref of every path rescaled by old over new gain at the idle point
  // after its visit
  task check_rescale();
    for (int p = 0; p < env.paths; p++) begin
      bit [31:0] value;
      real expected;
      real seen;
      path_read(dr_adapt_map::PATH_REF_GAIN, p, value);
      expected = dr_adapt_map::from_float(ref_gain_before[p]) * real'(drive_gain) /
          real'(gain_steps[p].tx_gain);
      seen = dr_adapt_map::from_float(value);
      check(seen > expected * (1.0 - REF_GAIN_TOLERANCE) &&
                seen < expected * (1.0 + REF_GAIN_TOLERANCE), $sformatf(
            "path %0d: PATH_REF_GAIN %g after the gain step, old over new gain gives %g",
            p, seen, expected));
    end
  endtask

  // One visit of every path, each ending on a reject of the stage's cause
  task run_stage(stage_e stage);
    dr_cap_status_e cause;
    bit reload[DR_MAX_PATHS];
    int seen;
    int previous;
    cause = cause_of(stage);
    for (int p = 0; p < env.paths; p++)
      reload[p] = stages_done > 0 && model.path[p].dpd.active_bank != loop_bank[p];

    // An overrange level of zero flags every sample the receiver returns
    if (stage == STAGE_OVERRANGE) env.obs.overrange_level = 0.0;
    if (stage == STAGE_OBS_OFF) env.obs.enabled = 0;

    // The first capture of the gain stage is armed well before an on-edge
    if (stage == STAGE_GAIN) wait_until(next_strobe(env.sys.cycle) + 16);

    start_loop(8'hFF);
    seen = visit_path.size();
    previous = -1;
    for (int v = 0; v < env.paths; v++) begin
      int p;
      string what;
      wait_visit(seen, 12 * frame, p);
      if (p < 0) return;
      seen++;
      what = $sformatf("%s visit of path %0d", stage.name(), p);
      note(what);
      check(p == v, $sformatf("%s: visit %0d went to path %0d", stage.name(), v, p));

      // The last visit runs to its end with the loop enable cleared
      if (v == env.paths - 1) pause_loop();
      if (previous >= 0) check_last_reject(previous, cause, $sformatf("after the %s visit of path %0d", stage.name(), previous));

      // A first visit loads the identity set, and a visit after a software
      // swap reloads the active set, both before the settle step
      if (stages_done == 0) begin
        check(adapt.commit_count(p) == 1, $sformatf(
              "%s: %0d commits before the settle, expected the identity load",
              what,
              adapt.commit_count(
                  p
              )
              ));
        check_identity(p, 0, what);
      end else begin
        check(adapt.commit_count(p) == commits_before[p] + int'(reload[p]), $sformatf(
              "%s: %0d commits before the settle, expected %0d",
              what,
              adapt.commit_count(
                  p
              ) - commits_before[p],
              reload[p]
              ));
        if (reload[p]) check_identity(p, adapt.commit_count(p) - 1, what);
      end
      if (adapt.commit_count(p) > 0 && (stages_done == 0 || reload[p]))
        loop_bank[p] = adapt.commits[p][adapt.commit_count(p)-1].bank;
      commits_before[p] = adapt.commit_count(p);

      // The loop commits nothing while it captures, so every commit of the
      // path in the capture is a software swap
      if (stage == STAGE_BANK) begin
        int swaps;
        swaps = toggles[p];
        toggle_banks(p);
        swaps = toggles[p] - swaps;
        check(adapt.commit_count(p) == commits_before[p] + swaps, $sformatf(
              "%s: %0d commits in the capture, expected the %0d software swaps",
              what, adapt.commit_count(p) - commits_before[p], swaps));
        commits_before[p] = adapt.commit_count(p);
      end
      if (stage == STAGE_GAIN) commit_gain_under_capture(p, what);
      if (stage == STAGE_PROTECT) trip_in_settle(p);
      previous = p;
    end
    wait_idle_loop(12 * frame);
    env.obs.overrange_level = 1.0;
    env.obs.enabled = 1;
    check_last_reject(previous, cause, $sformatf("after the %s visit of path %0d", stage.name(), previous));
    stages_done++;
    if (stage != STAGE_GAIN) exhausted_stages++;

    // One reject per path and stage, one exhausted retry per path in every
    // stage but the gain stage, and no set changed
    read_all_counters();
    for (int p = 0; p < env.paths; p++) begin
      string what;
      what = $sformatf("path %0d after %0d stages", p, stages_done);
      check(rejects[p] == stages_done, $sformatf("%s: %0d captures rejected", what, rejects[p]));
      check(iterations[p] == 0, $sformatf("%s: %0d iterations", what, iterations[p]));
      check(divergences[p] == 0, $sformatf("%s: %0d divergences", what, divergences[p]));
      check(solve_fails[p] == 0, $sformatf("%s: %0d solve failures", what, solve_fails[p]));
      check(adapt.commit_count(p) == commits_before[p], $sformatf(
            "%s: %0d commits after the settle step of a rejected visit",
            what,
            adapt.commit_count(
                p
            ) - commits_before[p]
            ));
    end
    for (int e = 0; e < DR_ADAPT_EVENTS; e++) begin
      longint expected;
      expected = 0;
      if (e == dr_adapt_map::EVENT_CAP_REJECTED) expected = stages_done * env.paths;
      if (e == dr_adapt_map::EVENT_RETRIES_EXHAUSTED) expected = exhausted_stages * env.paths;
      check(events[e] == expected, $sformatf(
            "after %0d stages CNT_EVENT[%0d] counted %0d, expected %0d",
            stages_done,
            e,
            events[e],
            expected
            ));
    end
  endtask

  virtual task run();
    bit [31:0] value;
    bit [31:0] nmse_before[DR_MAX_PATHS];
    bit [31:0] cycles_before;

    configure_paths();
    draw_stage(STAGE_WINDOW);
    reg_write("IRQ_STATUS", 32'hffff_ffff);
    start_paths();
    run_stage(STAGE_WINDOW);
    draw_stage(STAGE_POWER);
    run_stage(STAGE_POWER);
    draw_stage(STAGE_OVERRANGE);
    run_stage(STAGE_OVERRANGE);
    draw_stage(STAGE_OBS_OFF);
    run_stage(STAGE_OBS_OFF);

    // A rejected capture under a pending rescale leaves PATH_NMSE and
    // ITER_CYCLES alone, and G_ref follows the gain at the idle point
    commit_window(1);
    draw_gain_steps();
    for (int p = 0; p < env.paths; p++) path_read(dr_adapt_map::PATH_NMSE, p, nmse_before[p]);
    adapt_read(dr_adapt_map::ITER_CYCLES, cycles_before);
    draw_stage(STAGE_GAIN);
    run_stage(STAGE_GAIN);
    check_rescale();
    for (int p = 0; p < env.paths; p++) begin
      path_read(dr_adapt_map::PATH_NMSE, p, value);
      check_equal(value, nmse_before[p], $sformatf("PATH_NMSE of path %0d after the gain step", p));
    end
    adapt_read(dr_adapt_map::ITER_CYCLES, value);
    check_equal(value, cycles_before, "ITER_CYCLES after the gain steps");
    commit_window(0);

    // The loop is idle, so its bank state cannot move under the loads
    load_idle_banks();
    draw_stage(STAGE_BANK);
    run_stage(STAGE_BANK);
    for (int p = 0; p < env.paths; p++)
      check(toggles[p] > 0, $sformatf("no software swap on path %0d", p));
    draw_stage(STAGE_PROTECT);
    run_stage(STAGE_PROTECT);

    // Every path latched its own trip once and was never cleared
    for (int p = 0; p < env.paths; p++) begin
      reg_check("PATH_STATUS", 32'h20, 32'h20, p);
      reg_check("CNT_PROTECT", 1, '1, p);
    end
    reg_read("IRQ_STATUS", value);
    check_equal(value[7:0], 8'hFF, "protection bits of IRQ_STATUS");
    check(irq_event(dr_adapt_map::EVENT_CAP_REJECTED) &&
              irq_event(dr_adapt_map::EVENT_RETRIES_EXHAUSTED),
          "reject or retries-exhausted interrupt missing");
  endtask
endclass

// Every path adapts once from a software set, so that its active set is
// newer than its last good set and neither is the identity set. With the
// loop paused in the update of path 7, a threshold commit trips all eight
// paths at once. The loop, enabled again, rolls every path back to its
// software set at its idle point, although the paths are protected. Once
// they are cleared, an NMSE_CEILING below any NMSE makes the next capture of
// each path reload the identity set, and a pivot floor of 1,000 then fails
// the solve of the capture after that.
class dr_adapt_path_reload_test extends dr_adapt_path_base;

  // Branch 0 of the software set is c(0,0) alone, 0.9375 or 0x3C00 in every bin
  localparam real SOFTWARE_GAIN = 0.9375;
  localparam bit [31:0] SOFTWARE_ENTRY = 32'h0000_3C00;
  localparam real LOW_CEILING = 1.0e-12;

  // Commit indices of each path: identity, software set, update, rollback
  // and identity reload
  localparam int SOFTWARE = 1;
  localparam int UPDATE = 2;
  localparam int ROLLBACK = 3;
  localparam int RELOAD = 4;

  function new();
    super.new();
    retries = 1;
    cycle_limit = 900_000;
  endfunction

  task draw_reload();
    engine.require(engine.randomize() with {
      capture_log2 == 10;
      trigger_offset inside {[200 : 400]};
      loop_delay inside {[80 : 96]};
      power_floor inside {[1_000 : 20_000]};
      retries == 1;
      settle inside {[64 : 256]};
      converge_count inside {[2 : 4]};
      track_interval == 0;
      mu_ppm inside {[500_000 : 1_000_000]};
      target_ppb inside {[100_000 : 1_000_000]};
      ceiling_ppb inside {[50_000_000 : 200_000_000]};
      margin_ppm == 8_000_000;
      branch_enable == BRANCHES;
      sample_delays == SAMPLE_DELAYS;
      bin_delays == BIN_DELAYS;
      orders == ORDERS;
    });
    write_settings();
  endtask

  task write_software_set(int p);
    adapt_write(dr_adapt_map::COEFF_ADDR, 32'(p << 8));
    for (int t = 0; t < 8; t++) begin
      adapt_write(dr_adapt_map::COEFF_RE, t == 0 ? dr_adapt_map::to_float(SOFTWARE_GAIN) : 0);
      adapt_write(dr_adapt_map::COEFF_IM, 0);
      adapt_write(dr_adapt_map::COEFF_LOAD, 1);
    end
    adapt_write(dr_adapt_map::COEFF_LOAD, 2);
  endtask

  function void check_set(int p, int index, int good_index, string what);
    dr_adapt_listener::set_t set;
    dr_adapt_listener::set_t good;
    if (index >= adapt.commit_count(p) || good_index >= adapt.commit_count(p)) return;
    set  = adapt.commits[p][index];
    good = adapt.commits[p][good_index];
    check(set.structure == good.structure, $sformatf(
          "%s: set %0d of path %0d has another structure than set %0d", what, index, p, good_index
          ));
    for (int k = 0; k < DR_MAX_BRANCHES; k++)
    if (good.structure.enable[k])
      for (int b = 0; b < 128; b++)
      if (set.lut[k][b] != good.lut[k][b]) begin
        dr_report::error($sformatf(
                         "%s: path %0d branch %0d bin %0d of set %0d is 0x%08h, set %0d holds 0x%08h",
                         what,
                         p,
                         k,
                         b,
                         index,
                         set.lut[k][b],
                         good_index,
                         good.lut[k][b]
                         ));
        return;
      end
  endfunction

  function void check_software(int p, string what);
    dr_adapt_listener::set_t set;
    if (SOFTWARE >= adapt.commit_count(p)) return;
    set = adapt.commits[p][SOFTWARE];
    for (int k = 0; k < DR_MAX_BRANCHES; k++)
    if (BRANCHES[k])
      for (int b = 0; b < 128; b++)
      if (set.lut[k][b] != (k == 0 ? SOFTWARE_ENTRY : 32'h0)) begin
        dr_report::error($sformatf(
                         "%s: software set of path %0d, branch %0d bin %0d is 0x%08h",
                         what,
                         p,
                         k,
                         b,
                         set.lut[k][b]
                         ));
        return;
      end
  endfunction

  task check_status(int p, bit [2:0] expected, string what);
    bit [31:0] value;
    path_read(dr_adapt_map::PATH_ADAPT_STATUS, p, value);
    check_equal(value[2:1], expected[2:1], $sformatf("%s: PATH_ADAPT_STATUS of path %0d", what, p));
  endtask

  // One visit of every path in order. The last one is let through with the
  // loop enable cleared in its update, or in its judgement when no update
  // follows.
  task visit_all(bit update, string what);
    int seen;
    seen = visit_path.size();
    for (int v = 0; v < env.paths; v++) begin
      int p;
      wait_visit(seen, 20 * frame, p);
      if (p < 0) return;
      seen++;
      note($sformatf("%s visit of path %0d", what, p));
      check(p == v, $sformatf("%s visit %0d went to path %0d", what, v, p));
    end
    if (update) begin
      longint solving;
      longint updating;
      wait_phase(5, visit_cycle[seen-1], 20 * frame, solving);
      wait_phase(6, solving, 20 * frame, updating);
    end else begin
      longint correlating;
      wait_phase(4, visit_cycle[seen-1], 20 * frame, correlating);
    end
    pause_loop();
    wait_idle_loop(20 * frame);
  endtask

  virtual task run();
    bit [31:0] value;

    configure_paths();
    draw_reload();
    for (int p = 0; p < env.paths; p++) write_software_set(p);
    reg_write("IRQ_STATUS", 32'hffff_ffff);
    start_paths();

    // Identity load, software set and one update on every path
    start_loop(8'hFF);
    visit_all(1, "first");
    read_all_counters();
    for (int p = 0; p < env.paths; p++) begin
      string what;
      what = $sformatf("first visit of path %0d", p);
      check(adapt.commit_count(p) == UPDATE + 1, $sformatf(
            "%s: %0d commits, expected the identity set, the software set and the update",
            what,
            adapt.commit_count(
                p
            )
            ));
      check_identity(p, 0, what);
      check_software(p, what);
      check(iterations[p] == 1, $sformatf("%s: %0d iterations", what, iterations[p]));
      check_status(p, 3'b110, what);
    end

    // Every path trips while the loop is paused, and rolls back once the
    // loop runs again
    for (int p = 0; p < env.paths; p++) reg_write("PROTECT_THRESHOLD", TRIP_THRESHOLD, p);
    arm_commit();
    wait_commit_applied(2 * frame);
    run_cycles(200);
    for (int p = 0; p < env.paths; p++)
      check(model.path[p].txout.protect, $sformatf("path %0d did not trip", p));
    start_loop(8'hFF);
    for (int p = 0; p < env.paths; p++) wait_commit(p, ROLLBACK + 1, 10 * frame);
    wait_idle_loop(10 * frame);
    read_all_counters();
    for (int p = 0; p < env.paths; p++) begin
      string what;
      what = $sformatf("rollback of path %0d", p);
      check(adapt.commit_count(p) == ROLLBACK + 1, $sformatf(
            "%s: %0d commits, expected %0d", what, adapt.commit_count(p), ROLLBACK + 1));
      check_set(p, ROLLBACK, SOFTWARE, what);
      check(divergences[p] == 1, $sformatf("%s: %0d divergences", what, divergences[p]));
      check_status(p, 3'b010, what);
      reg_check("PATH_STATUS", 32'h20, 32'h20, p);
    end
    check(events[dr_adapt_map::EVENT_DIVERGED] == env.paths &&
              events[dr_adapt_map::EVENT_ROLLED_BACK] == env.paths, $sformatf(
          "CNT_EVENT counted %0d divergences and %0d rollbacks, expected %0d each",
          events[dr_adapt_map::EVENT_DIVERGED],
          events[dr_adapt_map::EVENT_ROLLED_BACK],
          env.paths
          ));

    // Cleared with a ceiling below any NMSE, every path reloads the identity
    // set at its next judgement
    pause_loop();
    adapt_write(dr_adapt_map::NMSE_CEILING, dr_adapt_map::to_float(LOW_CEILING));
    adapt_write(dr_adapt_map::NMSE_TARGET, 0);
    for (int p = 0; p < env.paths; p++) reg_write("PROTECT_THRESHOLD", 0, p);
    arm_commit();
    wait_commit_applied(2 * frame);
    for (int p = 0; p < env.paths; p++) begin
      reg_write("PATH_CMD", 32'h1, p);
      reg_check("PATH_STATUS", 0, 32'h20, p);
    end
    start_loop(8'hFF);
    visit_all(0, "second");
    read_all_counters();
    for (int p = 0; p < env.paths; p++) begin
      string what;
      what = $sformatf("second visit of path %0d", p);
      check(adapt.commit_count(p) == RELOAD + 1, $sformatf(
            "%s: %0d commits, expected the identity reload", what, adapt.commit_count(p) - ROLLBACK
            ));
      check_identity(p, RELOAD, what);
      path_read(dr_adapt_map::PATH_NMSE, p, value);
      check(dr_adapt_map::from_float(value) >= LOW_CEILING, $sformatf(
            "%s: PATH_NMSE %g below the ceiling", what, dr_adapt_map::from_float(value)));
      check_status(p, 3'b010, what);
      check(iterations[p] == 1, $sformatf("%s: %0d iterations", what, iterations[p]));
      check(divergences[p] == 1, $sformatf("%s: %0d divergences", what, divergences[p]));
      check(solve_fails[p] == 0, $sformatf("%s: %0d solve failures", what, solve_fails[p]));
    end
    check(events[dr_adapt_map::EVENT_IDENTITY] == env.paths, $sformatf(
          "%0d identity reloads, expected %0d", events[dr_adapt_map::EVENT_IDENTITY], env.paths));
    check(events[dr_adapt_map::EVENT_ITER_DONE] == env.paths, $sformatf(
          "%0d iterations in all, expected %0d", events[dr_adapt_map::EVENT_ITER_DONE], env.paths));
    check(irq_event(dr_adapt_map::EVENT_IDENTITY) && irq_event(dr_adapt_map::EVENT_ROLLED_BACK),
          "identity-reload or rollback interrupt missing");

    // The identity set is never reloaded over itself, so the next capture
    // is accepted, and a pivot floor of 1,000 fails its solve
    adapt_write(dr_adapt_map::SOLVE_FLOOR, dr_adapt_map::to_float(1000.0));
    start_loop(8'hFF);
    visit_all(0, "third");
    read_all_counters();
    for (int p = 0; p < env.paths; p++) begin
      string what;
      what = $sformatf("third visit of path %0d", p);
      check(solve_fails[p] == 1, $sformatf("%s: %0d solve failures", what, solve_fails[p]));
      check(adapt.commit_count(p) == RELOAD + 1, $sformatf(
            "%s: %0d commits after the identity reload", what, adapt.commit_count(p) - RELOAD - 1));
      check(iterations[p] == 1, $sformatf("%s: %0d iterations", what, iterations[p]));
      check(divergences[p] == 1, $sformatf("%s: %0d divergences", what, divergences[p]));
    end
    check(events[dr_adapt_map::EVENT_SOLVE_FAILED] == env.paths, $sformatf(
          "%0d solve failures in all, expected %0d", events[dr_adapt_map::EVENT_SOLVE_FAILED],
          env.paths));
    check(events[dr_adapt_map::EVENT_IDENTITY] == env.paths, $sformatf(
          "%0d identity reloads after the third visits, expected %0d",
          events[dr_adapt_map::EVENT_IDENTITY], env.paths));
    check(irq_event(dr_adapt_map::EVENT_SOLVE_FAILED), "solve-failed interrupt missing");
  endtask
endclass

// PA protection trips while the loop works on path 0, on path 1 (which
// transmits but does not adapt) and on path 0 itself, once in each of the
// settle and capture, the alignment to solve, and the update phases. Each
// trip is placed from the probe of the loop phase, and its cycle is checked
// against that phase.
class dr_adapt_protect_phases_test extends dr_adapt_path_base;
  localparam int OWN = 0;
  localparam int OTHER = 1;

  // Span of the last visit from the start of its correlation to the start
  // of its update, and the length of that update
  longint to_update;
  longint update_length;

  function new();
    super.new();
    transmit_mask = 8'h03;
    adapt_mask = 8'h01;
    length_log2 = 11;
    cycle_limit = 1_500_000;
    to_update = -1;
    update_length = -1;
  endfunction

  // 2,048-sample captures keep the alignment at about 20,000 cycles, longer
  // than a silence, a threshold commit and a trip together. The settle step
  // outlasts the trip delay.
  task draw_phases();
    engine.require(engine.randomize() with {
      capture_log2 == 11;
      trigger_offset inside {[200 : 400]};
      loop_delay inside {[80 : 96]};
      power_floor inside {[10_000 : 100_000]};
      retries == 0;
      settle inside {[3000 : 3500]};
      converge_count inside {[2 : 4]};
      track_interval == 0;
      mu_ppm inside {[500_000 : 1_000_000]};
      target_ppb inside {[100_000 : 1_000_000]};
      ceiling_ppb inside {[50_000_000 : 200_000_000]};
      margin_ppm == 8_000_000;
      branch_enable == BRANCHES;
      sample_delays == SAMPLE_DELAYS;
      bin_delays == BIN_DELAYS;
      orders == ORDERS;
    });
    write_settings();
  endtask

  // Start and end of the next visit after cycle after. A visit starts with
  // phase 1 and ends at the next change to phase 0 or 1.
  task wait_visit_start(longint after, output longint start);
    wait_phase(1, after, 40 * frame, start);
  endtask

  task wait_visit_end(longint start, output longint finish);
    wait_phases(8'h03, start, 40 * frame, finish);
  endtask

  // Correlation, solve, update and end of a visit, from the probe
  task visit_marks(longint start, output longint correlate, output longint solving,
                   output longint update, output longint finish);
    wait_phase(4, start, 40 * frame, correlate);
    wait_phase(5, correlate, 40 * frame, solving);
    wait_phase(6, solving, 40 * frame, update);
    wait_visit_end(update, finish);
  endtask

  task measure_visit(longint start);
    longint correlate;
    longint solving;
    longint update;
    longint finish;
    visit_marks(start, correlate, solving, update, finish);
    if (finish < 0) return;
    to_update = update - correlate;
    update_length = finish - update;
    note($sformatf(
         "visit from cycle %0d: correlation to update %0d cycles, update %0d cycles",
         start,
         to_update,
         update_length
         ));
  endtask

  // Trip cycle for the middle of the update of a visit whose correlation
  // started in cycle correlate. Outside the windows the DAC carries zeros
  // and nothing can trip, so we take the cycle nearest the middle that lies
  // well inside a window.
  function longint update_trip(longint correlate);
    longint middle;
    longint best;
    bit found;
    middle = correlate + to_update + update_length / 2;
    best = middle;
    found = 0;
    for (longint t = correlate + to_update + update_length / 8;
         t <= correlate + to_update + update_length * 7 / 8; t++) begin
      longint position;
      position = (t - first_strobe) % frame;
      if (position < 64 || position > window_stop - 64) continue;
      if (!found || (t > middle ? t - middle : middle - t) <
          (best > middle ? best - middle : middle - best)) begin
        best  = t;
        found = 1;
      end
    end
    return best;
  endfunction

  // Restores the silenced path in cycle inject and checks that the trip
  // fell into one of the phases in the mask, after cycle after
  task trip_in(int p, longint inject, bit [7:0] phases, longint after, string what,
               output longint tripped);
    wait_until(inject);
    restore(p);
    wait_trip(p, 8 * SOURCE_TO_TRIP, tripped);
    if (tripped < 0) return;
    check(tripped > after && phases[phase_at(tripped)], $sformatf(
          "%s: path %0d tripped in cycle %0d in phase %0d",
          what,
          p,
          tripped,
          phase_at(
              tripped
          )
          ));
    note($sformatf("%s: path %0d tripped in cycle %0d in phase %0d", what, p, tripped, phase_at(
         tripped)));
  endtask

  // Silent with the threshold committed, so that a restore trips the path
  task arm_silent(int p);
    silence(p);
    run_cycles(2 * SOURCE_TO_TRIP);
    commit_threshold(p, TRIP_THRESHOLD);
    check(!model.path[p].txout.protect, $sformatf("path %0d tripped while silent", p));
  endtask

  // Restore, clear and silence again, ready for the next trip of path 1
  task rearm_other();
    silence(OTHER);
    run_cycles(2 * SOURCE_TO_TRIP);
    clear_protection(OTHER);
    commit_threshold(OTHER, TRIP_THRESHOLD);
  endtask

  function void check_same_set(int index, int good_index, string what);
    dr_adapt_listener::set_t set;
    dr_adapt_listener::set_t good;
    if (index >= adapt.commit_count(OWN) || good_index < 0) begin
      dr_report::error($sformatf("%s: no commit %0d on path 0", what, index));
      return;
    end
    set  = adapt.commits[OWN][index];
    good = adapt.commits[OWN][good_index];
    check(set.structure == good.structure, $sformatf(
          "%s: set %0d has another structure than set %0d", what, index, good_index));
    for (int k = 0; k < DR_MAX_BRANCHES; k++)
    if (good.structure.enable[k])
      for (int b = 0; b < 128; b++)
      if (set.lut[k][b] != good.lut[k][b]) begin
        dr_report::error($sformatf(
                         "%s: branch %0d bin %0d of set %0d is 0x%08h, set %0d holds 0x%08h",
                         what,
                         k,
                         b,
                         index,
                         set.lut[k][b],
                         good_index,
                         good.lut[k][b]
                         ));
        return;
      end
  endfunction

  // Counters of path 0 against the running expectation
  task check_totals(longint iterations_expected, longint divergences_expected,
                    longint rejects_expected, string what);
    poll_counters(OWN);
    check(iterations[OWN] == iterations_expected, $sformatf(
          "%s: %0d iterations, expected %0d", what, iterations[OWN], iterations_expected));
    check(divergences[OWN] == divergences_expected, $sformatf(
          "%s: %0d divergences, expected %0d", what, divergences[OWN], divergences_expected));
    check(rejects[OWN] == rejects_expected, $sformatf(
          "%s: %0d rejects, expected %0d", what, rejects[OWN], rejects_expected));
    check(solve_fails[OWN] == 0, $sformatf("%s: %0d solve failures", what, solve_fails[OWN]));
  endtask

  virtual task run();
    longint start;
    longint finish;
    longint mark;
    longint correlate;
    longint solving;
    longint update;
    longint tripped;
    int commits;
    int update_index;

    configure_paths();
    draw_phases();
    start_paths();
    arm_silent(OTHER);
    start_loop(adapt_mask);

    // Path 1 trips in the settle step of path 0
    wait_visit_start(0, start);
    trip_in(OTHER, start + 1, 8'h06, start, "other, settle", tripped);
    rearm_other();
    wait_visit_end(start, finish);
    measure_visit(start);
    check_totals(1, 0, 0, "first visit, path 1 tripped in its settle step");

    // Path 1 trips in the alignment of path 0
    wait_visit_start(finish, start);
    wait_phase(3, start, 40 * frame, mark);
    trip_in(OTHER, mark + 1, 8'h38, mark, "other, alignment", tripped);
    rearm_other();
    wait_visit_end(start, finish);
    check_totals(2, 0, 0, "second visit, path 1 tripped in its alignment");

    // Path 1 trips in the middle of the update of path 0, placed from the
    // spans of the first visit, which are the same for every visit
    wait_visit_start(finish, start);
    wait_phase(4, start, 40 * frame, correlate);
    if (to_update > 0) begin
      trip_in(OTHER, update_trip(correlate) - SOURCE_TO_TRIP, 8'h40,
              correlate + to_update - 1, "other, update", tripped);
    end
    wait_visit_end(start, finish);
    clear_protection(OTHER);
    check_totals(3, 0, 0, "third visit, path 1 tripped in its update");

    // Path 0 goes silent with the threshold set once its capture is taken,
    // completes the visit with an update, and trips in its next settle step
    wait_visit_start(finish, start);
    wait_phase(3, start, 40 * frame, mark);
    arm_silent(OWN);
    wait_visit_end(start, finish);
    check_totals(4, 0, 0, "fourth visit, path 0 silenced");
    update_index = adapt.commit_count(OWN) - 1;

    // The capture is rejected, and at the idle point the newer set rolls
    // back to the last good set, at backoff
    wait_visit_start(finish, start);
    trip_in(OWN, start + 1, 8'h06, start, "own, settle", tripped);
    wait_commit(OWN, update_index + 2, 20 * frame);
    wait_idle_loop(20 * frame);
    finish = env.sys.cycle;
    check_last_reject(OWN, DR_CAP_PROTECT, "own trip in the settle step");
    check_totals(4, 1, 1, "own trip in the settle step");
    check(adapt.commit_count(OWN) == update_index + 2, $sformatf(
          "own trip in the settle step: %0d commits after the update, expected the rollback",
          adapt.commit_count(
              OWN
          ) - update_index - 1
          ));
    check_same_set(update_index + 1, update_index - 1, "rollback after the own trip");
    reg_check("PATH_STATUS", 32'h20, 32'h20, OWN);
    clear_protection(OWN);

    // Path 0 trips in its own alignment, and the update is dropped
    wait_visit_start(finish, start);
    wait_phase(3, start, 40 * frame, mark);
    commits = adapt.commit_count(OWN);
    arm_silent(OWN);
    trip_in(OWN, longint'(env.sys.cycle) + 1, 8'h38, mark, "own, alignment", tripped);
    wait_idle_loop(40 * frame);
    check(adapt.commit_count(OWN) == commits, $sformatf(
          "own trip in the alignment: %0d commits, expected none", adapt.commit_count(OWN) - commits
          ));
    check_totals(4, 1, 1, "own trip in the alignment");
    finish = env.sys.cycle;
    clear_protection(OWN);

    // Path 0 trips in the middle of its own update. The update was past its
    // step, so it commits, and the set was not yet newer at the trip, so
    // there is no rollback.
    wait_visit_start(finish, start);
    wait_phase(3, start, 40 * frame, mark);
    commits = adapt.commit_count(OWN);
    arm_silent(OWN);
    wait_phase(4, start, 40 * frame, correlate);
    if (to_update > 0)
      trip_in(OWN, update_trip(correlate) - SOURCE_TO_TRIP, 8'h40,
              correlate + to_update - 1, "own, update", tripped);
    wait_idle_loop(40 * frame);
    check(adapt.commit_count(OWN) == commits + 1, $sformatf(
          "own trip in the update: %0d commits, expected the update alone",
          adapt.commit_count(
              OWN
          ) - commits
          ));
    if (adapt.commit_count(OWN) == commits + 1)
      check(adapt.commits[OWN][commits].cycle > tripped, "the update committed before the trip");
    check_totals(5, 1, 1, "own trip in the update");
    finish = env.sys.cycle;
    clear_protection(OWN);

    // Served again once cleared. The enable is cleared in the update, which
    // then still commits.
    wait_visit_start(finish, start);
    wait_phase(5, start, 40 * frame, solving);
    wait_phase(6, solving, 40 * frame, update);
    pause_loop();
    wait_idle_loop(40 * frame);
    check_totals(6, 1, 1, "visit after the clear");

    for (int p = 0; p < env.paths; p++) reg_check("CNT_PROTECT", 3, '1, p);
    read_all_counters();
    check(events[dr_adapt_map::EVENT_DIVERGED] == 1 && events[dr_adapt_map::EVENT_ROLLED_BACK] == 1,
          $sformatf(
          "CNT_EVENT counted %0d divergences and %0d rollbacks, expected one each",
          events[dr_adapt_map::EVENT_DIVERGED],
          events[dr_adapt_map::EVENT_ROLLED_BACK]
          ));
    check(events[dr_adapt_map::EVENT_ITER_DONE] == 6, $sformatf(
          "CNT_EVENT counted %0d iterations, expected 6", events[dr_adapt_map::EVENT_ITER_DONE]));
  endtask
endclass
