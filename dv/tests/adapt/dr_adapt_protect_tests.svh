// PA protection against the loop on the eight-path build

// Every path in transmit_mask carries the four carriers and the loop adapts
// the paths in adapt_mask. We read the visits off obs_select and check the
// round robin against the model's protection and pending flags.
virtual class dr_adapt_protect_base extends dr_adapt_test_base;

  // A skip is judged only when the flags of the path held for this long
  // before the visit, which covers the loads between the idle point and the
  // settle
  localparam longint STABLE_CYCLES = 20_000;

  // Cycles from restoring a silenced path's carriers to the trip
  localparam longint SOURCE_TO_TRIP = 540;

  localparam bit [31:0] TRIP_THRESHOLD = 1;

  bit       [ 7:0] transmit_mask                                           = 8'hFF;
  bit       [ 7:0] adapt_mask                                              = 8'hFF;

  // Visits in order, with the cycle in which obs_select moved to the path
  int              visit_path        [           $];
  longint          visit_cycle       [           $];

  // Cycles in which the protection or pending flag of a path toggled
  longint          protect_toggles   [DR_MAX_PATHS] [              $];
  longint          pending_toggles   [DR_MAX_PATHS] [              $];
  local bit        protect_seen      [DR_MAX_PATHS];
  local bit        pending_seen      [DR_MAX_PATHS];

  int              skipped_disabled;
  int              skipped_protected;
  int              skipped_pending;
  int              skips_unjudged;

  bit       [31:0] saved_samples     [DR_MAX_PATHS] [DR_MAX_CARRIERS] [$];

  function new();
    super.new();

    // Eight coefficients and 1,024-sample captures, so that a visit takes
    // about 20,000 cycles with eight paths in the model
    small_basis();
    orders = 32'h0000_0224;
    length_log2 = 10;
    frame = 8192;
    window_stop = 7680;

    // Noise alone never makes a set look eight times worse, so every
    // divergence the tests see comes from protection or the ceiling
    nmse_margin = 8.0;
    track_interval = 0;
    foreach (protect_seen[p]) begin
      protect_seen[p] = 0;
      pending_seen[p] = 0;
    end
    skipped_disabled = 0;
    skipped_protected = 0;
    skipped_pending = 0;
    skips_unjudged = 0;
  endfunction

  virtual task startup();
    super.startup();
    fork
      watch_paths();
    join_none
  endtask

  virtual function void final_check();
    super.final_check();
    check_round_robin();
  endfunction

  local task watch_paths();
    bit valid_before;
    int select_before;
    valid_before  = 0;
    select_before = -1;
    forever begin
      @(posedge env.sys.clk);
      if (env.obs.vif.select_valid === 1'b1) begin
        int selected;
        selected = int'(env.obs.vif.select);
        if (!valid_before || selected != select_before) begin
          visit_path.push_back(selected);
          visit_cycle.push_back(longint'(env.sys.cycle));
        end
        select_before = selected;
        valid_before  = 1;
      end else begin
        valid_before = 0;
      end
      for (int p = 0; p < env.paths; p++) begin
        bit protect;
        bit pending;
        protect = model.path[p].txout.protect;
        pending = model.path[p].dpd.bank_pending[0] || model.path[p].dpd.bank_pending[1];
        if (protect != protect_seen[p]) protect_toggles[p].push_back(longint'(env.sys.cycle));
        if (pending != pending_seen[p]) pending_toggles[p].push_back(longint'(env.sys.cycle));
        protect_seen[p] = protect;
        pending_seen[p] = pending;
      end
    end
  endtask

  // Protection (or pending, with pending set) of a path in a cycle, from
  // its toggles
  function bit flag_at(int p, bit pending, longint cycle);
    bit state;
    state = 0;
    if (pending) begin
      foreach (pending_toggles[p][i]) if (pending_toggles[p][i] <= cycle) state = !state;
    end else begin
      foreach (protect_toggles[p][i]) if (protect_toggles[p][i] <= cycle) state = !state;
    end
    return state;
  endfunction

  // Either flag of a path toggled in cycles first + 1 to last
  function bit toggled_between(int p, longint first, longint last);
    foreach (protect_toggles[p][i])
    if (protect_toggles[p][i] > first && protect_toggles[p][i] <= last) return 1;
    foreach (pending_toggles[p][i])
    if (pending_toggles[p][i] > first && pending_toggles[p][i] <= last) return 1;
    return 0;
  endfunction

  function bit adapting(int p);
    return transmit_mask[p] && adapt_mask[p];
  endfunction

  // Every path passed over between two visits must have been unable to be
  // visited, and the visited path must have been able to
  function void check_round_robin();
    for (int i = 1; i < visit_path.size(); i++) begin
      int from;
      int to;
      longint at;
      from = visit_path[i-1];
      to   = visit_path[i];
      at   = visit_cycle[i];
      if (!toggled_between(to, at - STABLE_CYCLES, at))
        check(adapting(to) && !flag_at(to, 0, at) && !flag_at(to, 1, at), $sformatf(
              "path %0d visited in cycle %0d while it could not be visited", to, at));
      for (int r = (from + 1) % env.paths; r != to; r = (r + 1) % env.paths) begin
        if (!adapting(r)) skipped_disabled++;
        else if (toggled_between(r, at - STABLE_CYCLES, at)) skips_unjudged++;
        else if (flag_at(r, 0, at)) skipped_protected++;
        else if (flag_at(r, 1, at)) skipped_pending++;
        else
          dr_report::error($sformatf(
                           "visit in cycle %0d went from path %0d to %0d past path %0d, which could be visited",
                           at,
                           from,
                           to,
                           r
                           ));
      end
    end
    note($sformatf(
         "%0d visits, skips: %0d not adapting, %0d protected, %0d pending, %0d too close to a change",
         visit_path.size(),
         skipped_disabled,
         skipped_protected,
         skipped_pending,
         skips_unjudged
         ));
  endfunction

  // Carriers and CFR on every path of transmit_mask
  task configure_paths();
    read_stimulus();
    frame_length = frame;
    set_tdd(frame, frame, RAMP_LOG2);
    set_window(0, 1, 0, window_stop);
    reg_write("PATH_ENABLE", 32'(transmit_mask));
    for (int p = 0; p < env.paths; p++) begin
      for (int c = 0; c < stimulus["carriers"]; c++) begin
        bit [31:0] samples[$];
        read_carrier(c, samples);
        reg_write(
            "CAR_CFG",
            32'(((stimulus["gain"] >> carrier_gain_shift) << 16) | (stimulus["rate"] << 1) | 1), p,
            c);
        reg_write("CAR_NCO", 32'(stimulus[$sformatf("nco%0d", c)]), p, c);
        if (transmit_mask[p]) env.sources[p][c].set_samples(samples);
        env.sources[p][c].period = dr_carrier_source::rate_period(stimulus["rate"]);
        env.sources[p][c].lead   = 4;
      end
      set_path_ctrl(p, 1, 2);
      reg_write("CFR1_CFG", 32'((16 << 16) | stimulus["threshold"]), p);
      reg_write("CFR2_CFG", 32'((16 << 16) | stimulus["threshold"]), p);
      reg_write("CLIP_CFG", 32'(stimulus["clip"]), p);
      reg_write("TX_GAIN", {16'h1000, drive_gain}, p);
      reg_write("PROTECT_THRESHOLD", 0, p);
    end
    env.obs.enabled = 1;
  endtask

  task start_paths();
    arm_commit();
    start_strobes(50);
    wait_until(first_strobe + 2);
    for (int p = 0; p < env.paths; p++)
      if (transmit_mask[p])
        for (int c = 0; c < env.carriers; c++)
          if (env.sources[p][c].samples.size() != 0) env.sources[p][c].start();
    wait_commit_applied(2 * frame);
  endtask

  task configure_all_engine();
    configure_engine(0);
    for (int p = 1; p < env.paths; p++) write_basis(p);
  endtask

  // The carriers of a path play zeros until restored
  function void silence(int p);
    for (int c = 0; c < env.carriers; c++) begin
      bit [31:0] zeros[$];
      saved_samples[p][c] = env.sources[p][c].samples;
      zeros = saved_samples[p][c];
      foreach (zeros[n]) zeros[n] = 0;
      env.sources[p][c].set_samples(zeros);
    end
  endfunction

  function void restore(int p);
    for (int c = 0; c < env.carriers; c++) env.sources[p][c].set_samples(saved_samples[p][c]);
  endfunction

  task commit_threshold(int p, bit [31:0] threshold);
    reg_write("PROTECT_THRESHOLD", threshold, p);
    arm_commit();
    wait_commit_applied(2 * frame);
  endtask

  // Silences a path once the loop has its capture, then commits a threshold
  // that any signal exceeds. The path trips as soon as it is restored.
  task arm_trip(int p, longint max_cycles);
    wait_visit_phase(p, dr_adapt_map::PHASE_CAPTURE + 1, max_cycles);
    silence(p);
    run_cycles(2 * SOURCE_TO_TRIP);
    commit_threshold(p, TRIP_THRESHOLD);
    check(!model.path[p].txout.protect, $sformatf("path %0d tripped while silent", p));
  endtask

  // Restores the carriers in cycle inject and returns the cycle in which the
  // model latched protection, or -1
  task trip(int p, longint inject, output longint tripped);
    longint deadline;
    check(inject > longint'(env.sys.cycle), $sformatf(
          "trip of path %0d planned for cycle %0d, already past", p, inject));
    wait_until(inject);
    restore(p);
    deadline = inject + 8 * SOURCE_TO_TRIP;
    while (!model.path[p].txout.protect && longint'(env.sys.cycle) < deadline)
      @(posedge env.sys.clk);
    tripped = model.path[p].txout.protect ? longint'(env.sys.cycle) : -1;
    check(tripped >= 0, $sformatf("path %0d did not trip", p));
    note($sformatf(
         "path %0d tripped in cycle %0d, %0d cycles after its carriers came back",
         p,
         tripped,
         tripped - inject
         ));
  endtask

  // Clears protection for good: threshold off first, then the clear command
  task clear_protection(int p);
    commit_threshold(p, 0);
    reg_write("PATH_CMD", 32'h1, p);
    run_cycles(4);
    reg_check("PATH_STATUS", 0, 32'h20, p);
  endtask

  task read_status(output int p, output int phase);
    bit [31:0] status;
    adapt_read(dr_adapt_map::ADAPT_STATUS, status);
    p = int'(status[3:1]);
    phase = status[0] ? int'(status[6:4]) : dr_adapt_map::PHASE_IDLE;
  endtask

  // Waits until the loop works on path p in phase at least phase, or in
  // exactly that phase
  task wait_visit_phase(int p, int phase, longint max_cycles, bit exact = 0);
    longint deadline;
    int seen_path;
    int seen_phase;
    deadline = env.sys.cycle + max_cycles;
    forever begin
      read_status(seen_path, seen_phase);
      if (seen_path == p && (exact ? seen_phase == phase : seen_phase >= phase)) return;
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf(
                         "path %0d never in phase %0d within %0d cycles", p, phase, max_cycles));
        return;
      end
      run_cycles(20);
    end
  endtask

  // First and last polled cycle of each phase of the next visit of p that
  // reaches phase 6, or of the current one
  task phase_times(int p, output longint first[7], output longint last[7],
                   input longint max_cycles);
    longint deadline;
    int seen_path;
    int seen_phase;
    foreach (first[k]) begin
      first[k] = -1;
      last[k]  = -1;
    end
    deadline = env.sys.cycle + max_cycles;
    while (first[dr_adapt_map::PHASE_UPDATE] < 0 && longint'(env.sys.cycle) < deadline) begin
      read_status(seen_path, seen_phase);
      if (seen_path == p) begin
        if (first[seen_phase] < 0) first[seen_phase] = env.sys.cycle;
        last[seen_phase] = env.sys.cycle;
      end
      run_cycles(10);
    end
  endtask

  // Tap window of path p as the capture trigger sees it: the first on-edge
  // from cycle after on, and the end of its ramp-up
  function void find_trigger(int p, longint after, output longint on_edge, output longint ramp_end);
    dr_pair_t previous;
    on_edge  = -1;
    ramp_end = -1;
    previous = adapt.reference_at(after - 1);
    for (
        longint cycle = after; cycle < adapt.reference_start + adapt.reference.size(); cycle++
    ) begin
      dr_pair_t now;
      now = adapt.reference_at(cycle);
      if (on_edge < 0 && now.side.window &&
          (!previous.side.window || now.side.window_seq != previous.side.window_seq))
        on_edge = cycle;
      if (on_edge >= 0 && now.side.ramp != DR_RAMP_UP) begin
        ramp_end = cycle;
        return;
      end
      previous = now;
    end
  endfunction

  // Paths passed over while protected, so far
  function int protected_skips();
    int count;
    count = 0;
    for (int i = 1; i < visit_path.size(); i++)
    for (int r = (visit_path[i-1] + 1) % env.paths; r != visit_path[i]; r = (r + 1) % env.paths)
    if (flag_at(r, 0, visit_cycle[i])) count++;
    return count;
  endfunction

  // Progress lines reach the log while the run goes on
  function void note(string message);
    info(message);
    $fflush();
  endfunction

  // Running totals of every counter, read at the end
  task read_all_counters();
    for (int p = 0; p < env.paths; p++) poll_counters(p);
  endtask

endclass

// Protection trips on path A while the loop captures path B, and again on
// path C while it solves path D. A and C have an update that is newer than
// their last good set when they trip.
class dr_adapt_protect_other_test extends dr_adapt_protect_base;
  localparam int CAPTURE_TRIPPED = 1;
  localparam int CAPTURED = 2;
  localparam int SOLVE_TRIPPED = 3;
  localparam int SOLVED = 4;

  // Trip this many cycles into the capture of 1,024 cycles
  localparam longint CAPTURE_TRIP_OFFSET = 300;

  function new();
    super.new();
    cycle_limit = 3_000_000;
  endfunction

  // The commit of the rollback, after the iteration that the trip fell into
  task check_rollback(int p, int commits_before, longint tripped, longint after);
    dr_adapt_listener::set_t rolled;
    dr_adapt_listener::set_t good;
    bit [31:0] status;
    wait_commit(p, commits_before + 1, 400_000);
    if (adapt.commit_count(p) < commits_before + 1) return;
    rolled = adapt.commits[p][commits_before];
    good   = adapt.commits[p][commits_before-2];
    check(rolled.cycle > after, $sformatf(
          "path %0d rolled back in cycle %0d, before the iteration it should follow ended in %0d",
          p,
          rolled.cycle,
          after
          ));
    check(flag_at(p, 0, rolled.cycle), $sformatf(
          "rollback of path %0d committed while it was not protected", p));
    check(rolled.structure == good.structure, $sformatf(
          "rollback of path %0d carries another structure than the last good set", p));
    for (int k = 0; k < DR_MAX_BRANCHES; k++)
      if (good.structure.enable[k])
        for (int b = 0; b < 128; b++)
          if (rolled.lut[k][b] != good.lut[k][b]) begin
            dr_report::error($sformatf(
                             "path %0d: branch %0d bin %0d of the rollback is 0x%08h, the last good set holds 0x%08h",
                             p,
                             k,
                             b,
                             rolled.lut[k][b],
                             good.lut[k][b]
                             ));
            return;
          end
    path_read(dr_adapt_map::PATH_ADAPT_STATUS, p, status);
    check(!status[2], $sformatf("path %0d still newer than its last good set after the rollback", p
          ));
    check(status[1], $sformatf("path %0d has no valid last good set after the rollback", p));
    note($sformatf(
         "path %0d rolled back in cycle %0d, %0d cycles after its trip",
         p,
         rolled.cycle,
         rolled.cycle - tripped
         ));
  endtask

  // Read once the load of the update has ended
  task check_newer(int p);
    bit [31:0] status;
    run_cycles(100);
    path_read(dr_adapt_map::PATH_ADAPT_STATUS, p, status);
    check(status[2], $sformatf("path %0d is not newer than its last good set before its trip", p));
  endtask

  virtual task run();
    longint first[7];
    longint last[7];
    longint tripped;
    longint on_edge;
    longint ramp_end;
    longint capture_start;
    longint capture_last;
    longint predicted;
    longint inject;
    int commits_other;
    int commits_tripped;
    int seen_path;
    int seen_phase;
    bit [31:0] value;

    configure_paths();
    configure_all_engine();
    path_write(dr_adapt_map::ADAPT_BRANCH, SOLVED, 32'h3F);
    path_write(dr_adapt_map::ADAPT_SAMPLE_DELAY, SOLVED, 32'h0010_3210);
    path_write(dr_adapt_map::ADAPT_BIN_DELAY, SOLVED, 32'h0001_3210);
    path_write(dr_adapt_map::ADAPT_ORDER, SOLVED, 32'h0044_4668);
    start_paths();
    adapt.reference_path = CAPTURED;
    start_loop(adapt_mask);

    // Path 1 adapts once and is armed to trip
    arm_trip(CAPTURE_TRIPPED, 1_000_000);
    wait_commit(CAPTURE_TRIPPED, 2, 400_000);
    check_newer(CAPTURE_TRIPPED);

    // Trip in the middle of the capture of path 2. The tap sees each window
    // DR_LAT_DPD + DR_LAT_TXOUT cycles before the DAC does.
    wait_visit_phase(CAPTURED, dr_adapt_map::PHASE_CAPTURE, 200_000);
    commits_other = adapt.commit_count(CAPTURED);
    commits_tripped = adapt.commit_count(CAPTURE_TRIPPED);
    predicted = next_window_start(0) - (DR_LAT_DPD + DR_LAT_TXOUT) + (1 << (RAMP_LOG2 - 1)) +
        trigger;
    inject = predicted + CAPTURE_TRIP_OFFSET - SOURCE_TO_TRIP;
    trip(CAPTURE_TRIPPED, inject, tripped);
    read_status(seen_path, seen_phase);
    check(seen_path == CAPTURED && seen_phase == dr_adapt_map::PHASE_CAPTURE, $sformatf(
          "path 1 tripped while the loop was on path %0d in phase %0d", seen_path, seen_phase));
    find_trigger(CAPTURED, predicted - 2 * frame / 3, on_edge, ramp_end);
    capture_start = ramp_end + trigger;
    capture_last  = capture_start + (loop_delay + 1) / 2 + (1 << length_log2) / 2 - 1;
    note($sformatf("capture of path 2 from cycle %0d to %0d", capture_start, capture_last));
    check(on_edge >= 0 && tripped >= capture_start && tripped <= capture_last, $sformatf(
          "trip in cycle %0d outside the capture of path 2 (cycles %0d to %0d)",
          tripped,
          capture_start,
          capture_last
          ));
    reg_check("PATH_STATUS", 32'h20, 32'h20, CAPTURE_TRIPPED);

    // The iteration of path 2 completes and commits, then path 1 rolls back
    wait_commit(CAPTURED, commits_other + 1, 400_000);
    check_rollback(CAPTURE_TRIPPED, commits_tripped, tripped,
                   adapt.commits[CAPTURED][adapt.commit_count(CAPTURED)-1].cycle);
    poll_counters(CAPTURED);
    check(iterations[CAPTURED] == 1, $sformatf(
          "path 2 completed %0d iterations, expected 1", iterations[CAPTURED]));
    check(rejects[CAPTURED] == 0, "a capture of path 2 was rejected");

    // Path 3 adapts once and is armed to trip
    arm_trip(SOLVE_TRIPPED, 1_000_000);
    wait_commit(SOLVE_TRIPPED, 2, 400_000);
    check_newer(SOLVE_TRIPPED);

    // Trip early in the solve of path 4, whose 32 coefficients make the
    // solve last about 14,000 cycles. The judgement shows phase 6 before
    // the solve, so we wait for phase 5 itself.
    wait_visit_phase(SOLVED, 4, 400_000, 1);
    wait_visit_phase(SOLVED, dr_adapt_map::PHASE_SOLVE, 400_000, 1);
    commits_other   = adapt.commit_count(SOLVED);
    commits_tripped = adapt.commit_count(SOLVE_TRIPPED);
    fork
      trip(SOLVE_TRIPPED, longint'(env.sys.cycle) + 1, tripped);
      phase_times(SOLVED, first, last, 400_000);
    join
    note($sformatf(
         "path 4: solve polled from cycle %0d to %0d, path 3 tripped in %0d",
         first[5],
         last[5],
         tripped
         ));
    check(first[5] > 0 && tripped >= first[5] && tripped <= last[5], $sformatf(
          "trip in cycle %0d outside the solve of path 4 (polled from %0d to %0d)",
          tripped,
          first[5],
          last[5]
          ));
    wait_commit(SOLVED, commits_other + 1, 400_000);
    check_rollback(SOLVE_TRIPPED, commits_tripped, tripped,
                   adapt.commits[SOLVED][adapt.commit_count(SOLVED)-1].cycle);
    poll_counters(SOLVED);
    check(iterations[SOLVED] == 1, $sformatf(
          "path 4 completed %0d iterations, expected 1", iterations[SOLVED]));

    // Each tripped path is passed over once, then cleared and served again
    wait_visit_phase(CAPTURED, dr_adapt_map::PHASE_CAPTURE, 1_500_000);
    clear_protection(CAPTURE_TRIPPED);
    wait_visit_phase(SOLVED, dr_adapt_map::PHASE_CAPTURE, 1_000_000);
    clear_protection(SOLVE_TRIPPED);
    poll_counters(CAPTURE_TRIPPED);
    poll_counters(SOLVE_TRIPPED);
    wait_iterations(CAPTURE_TRIPPED, iterations[CAPTURE_TRIPPED] + 1, 1_500_000);
    wait_iterations(SOLVE_TRIPPED, iterations[SOLVE_TRIPPED] + 1, 1_500_000);

    // Counters and interrupts of the two trips
    stop_loop();
    wait_idle_loop(400_000);
    read_all_counters();
    for (int p = 0; p < env.paths; p++) begin
      longint expected;
      expected = p == CAPTURE_TRIPPED || p == SOLVE_TRIPPED;
      check(divergences[p] == expected, $sformatf(
            "path %0d: CNT_DIVERGE %0d, expected %0d", p, divergences[p], expected));
      check(rejects[p] == 0, $sformatf("path %0d: %0d captures rejected", p, rejects[p]));
      check(solve_fails[p] == 0, $sformatf("path %0d: %0d solves failed", p, solve_fails[p]));
      check(iterations[p] >= 1, $sformatf("path %0d completed no iteration", p));
    end
    check(events[dr_adapt_map::EVENT_DIVERGED] == 2, $sformatf(
          "CNT_EVENT of divergences %0d, expected 2", events[dr_adapt_map::EVENT_DIVERGED]));
    check(events[dr_adapt_map::EVENT_ROLLED_BACK] == 2, $sformatf(
          "CNT_EVENT of rollbacks %0d, expected 2", events[dr_adapt_map::EVENT_ROLLED_BACK]));
    check(irq_event(dr_adapt_map::EVENT_DIVERGED) && irq_event(dr_adapt_map::EVENT_ROLLED_BACK),
          "divergence or rollback interrupt missing");
    reg_read("IRQ_STATUS", value);
    check_equal(value[7:0], 8'((1 << CAPTURE_TRIPPED) | (1 << SOLVE_TRIPPED)),
                "protection bits of IRQ_STATUS");
    for (int p = 0; p < env.paths; p++)
      reg_check("CNT_PROTECT", (p == CAPTURE_TRIPPED || p == SOLVE_TRIPPED) ? 1 : 0, '1, p);
    check(protected_skips() >= 2, "the round robin passed over no protected path twice");
  endtask

endclass

// Protection trips on the path whose capture is running. Path 6 has its
// adaptation bit but is not enabled, path 7 transmits without adaptation,
// and a software set waits for a held-back strobe on path 4.
class dr_adapt_protect_captured_test extends dr_adapt_protect_base;
  localparam int BEFORE = 1;
  localparam int TRIPPED = 2;
  localparam int AFTER = 3;
  localparam int PENDING = 4;
  localparam int DISABLED = 6;
  localparam int NOT_ADAPTING = 7;
  localparam longint TRIP_OFFSET = 300;

  function new();
    super.new();
    transmit_mask = 8'hFF & ~8'(1 << DISABLED);
    adapt_mask = 8'hFF & ~8'(1 << NOT_ADAPTING);
    retries = 1;
    cycle_limit = 2_500_000;
  endfunction

  virtual task run();
    longint predicted;
    longint tripped;
    longint on_edge;
    longint ramp_end;
    longint capture_start;
    longint capture_last;
    int seen_path;
    int seen_phase;
    int visits;
    bit [31:0] value;
    bit bank;

    configure_paths();
    configure_all_engine();
    start_paths();
    adapt.reference_path = TRIPPED;
    start_loop(adapt_mask);

    // Path 2 goes silent with protection armed while path 1 is visited
    wait_visit_phase(BEFORE, dr_adapt_map::PHASE_CAPTURE + 1, 1_000_000);
    silence(TRIPPED);
    run_cycles(2 * SOURCE_TO_TRIP);
    commit_threshold(TRIPPED, TRIP_THRESHOLD);

    // Trip in the middle of the first capture of path 2
    wait_visit_phase(TRIPPED, dr_adapt_map::PHASE_CAPTURE, 400_000);
    predicted = next_window_start(0) - (DR_LAT_DPD + DR_LAT_TXOUT) + (1 << (RAMP_LOG2 - 1)) +
        trigger;
    trip(TRIPPED, predicted + TRIP_OFFSET - SOURCE_TO_TRIP, tripped);
    find_trigger(TRIPPED, predicted - 2 * frame / 3, on_edge, ramp_end);
    capture_start = ramp_end + trigger;
    capture_last  = capture_start + (loop_delay + 1) / 2 + (1 << length_log2) / 2 - 1;
    check(on_edge >= 0 && tripped >= capture_start && tripped <= capture_last, $sformatf(
          "trip in cycle %0d outside the capture of path 2 (cycles %0d to %0d)",
          tripped,
          capture_start,
          capture_last
          ));

    // The reject comes at the trip, well before the capture would end
    wait_until(tripped + 150);
    check(longint'(env.sys.cycle) < capture_last, "the reject was read after the capture's end");
    adapt_read(dr_adapt_map::ADAPT_LAST_REJECT, value);
    check_equal(value[2:0], DR_CAP_PROTECT, "ADAPT_LAST_REJECT status after the trip");
    check_equal(value[6:4], TRIPPED, "ADAPT_LAST_REJECT path after the trip");
    poll_counters(TRIPPED);
    check(rejects[TRIPPED] == 1, $sformatf("%0d rejects right after the trip", rejects[TRIPPED]));

    // The retry is rejected at once, the retries run out and the visit ends
    // with the identity set alone
    wait_visit_phase(AFTER, dr_adapt_map::PHASE_CAPTURE, 400_000);
    poll_counters(TRIPPED);
    check(rejects[TRIPPED] == 1 + retries, $sformatf(
          "%0d captures of path 2 rejected, expected %0d", rejects[TRIPPED], 1 + retries));
    check(events[dr_adapt_map::EVENT_RETRIES_EXHAUSTED] == 1, $sformatf(
          "CNT_EVENT of exhausted retries %0d, expected 1",
          events[dr_adapt_map::EVENT_RETRIES_EXHAUSTED]
          ));
    check(events[dr_adapt_map::EVENT_CAP_REJECTED] == 1 + retries, $sformatf(
          "CNT_EVENT of rejected captures %0d, expected %0d",
          events[dr_adapt_map::EVENT_CAP_REJECTED],
          1 + retries
          ));
    check(irq_event(dr_adapt_map::EVENT_CAP_REJECTED), "no capture-rejected interrupt");
    adapt_read(dr_adapt_map::ADAPT_LAST_REJECT, value);
    check_equal(value[2:0], DR_CAP_PROTECT, "ADAPT_LAST_REJECT status after the retry");
    check(iterations[TRIPPED] == 0 && adapt.commit_count(TRIPPED) == 1,
          "path 2 adapted although every capture was rejected");

    // A software set on path 4 waits for the strobe, which we hold back
    // until the loop has passed the path over
    wait_visit_phase(AFTER, dr_adapt_map::PHASE_CAPTURE + 1, 400_000);
    bank = !model.path[PENDING].dpd.active_bank;
    load_random_set(PENDING, bank, 8'h01, 0, 0);
    dpd_commit(PENDING, bank, 1);
    check(model.path[PENDING].dpd.bank_pending[bank], "software commit on path 4 not pending");
    visits = visit_path.size();
    for (int f = 0; f < 40 && visit_path.size() == visits; f++) begin
      env.strobe.skip_next();
      wait_until(env.strobe.next_strobe() + 1);
    end
    check(visit_path.size() > visits && visit_path[$] != PENDING,
          "the loop visited no path after path 3 while path 4 was pending");
    env.strobe.wait_strobe();
    run_cycles(100);
    check(model.path[PENDING].dpd.active_bank == bank, "software bank of path 4 not active");

    // Path 2 is passed over, then cleared, served and adapted
    wait_visit_phase(AFTER, dr_adapt_map::PHASE_CAPTURE, 1_500_000);
    check(protected_skips() >= 1, "path 2 was not passed over while protected");
    clear_protection(TRIPPED);
    wait_iterations(TRIPPED, 1, 1_500_000);
    wait_iterations(PENDING, 1, 1_000_000);

    stop_loop();
    wait_idle_loop(400_000);
    read_all_counters();
    for (int p = 0; p < env.paths; p++) begin
      check(divergences[p] == 0, $sformatf("path %0d: %0d divergences", p, divergences[p]));
      check(rejects[p] == (p == TRIPPED ? 1 + retries : 0), $sformatf(
            "path %0d: %0d captures rejected", p, rejects[p]));
      if (adapting(p)) check(iterations[p] >= 1, $sformatf("path %0d completed no iteration", p));
    end
    check(adapt.commit_count(DISABLED) == 0 && adapt.commit_count(NOT_ADAPTING) == 0,
          "the loop committed on a path that is not adapting");
    check(skipped_pending_so_far() >= 1, "path 4 was not passed over while pending");
  endtask

  function int skipped_pending_so_far();
    int count;
    count = 0;
    for (int i = 1; i < visit_path.size(); i++)
    for (int r = (visit_path[i-1] + 1) % env.paths; r != visit_path[i]; r = (r + 1) % env.paths)
    if (flag_at(r, 1, visit_cycle[i])) count++;
    return count;
  endfunction
endclass
