// Visit order, obs_select_valid, the identity flag and captures during a
// G_ref rescale, on the two-path build

// Paths 0 and 1 adapt, so consecutive visits alternate on obs_select. The
// counters read at the start of each visit tell what the previous one did.
virtual class dr_adapt_rules_base extends dr_adapt_protect_base;

  // obs_select_valid as the port showed it, one entry per change
  longint valid_cycle[$];
  bit     valid_level[$];

  function new();
    super.new();
    transmit_mask = 8'h03;
    adapt_mask = 8'h03;
    retries = 1;
    settle = 2000;
    cycle_limit = 2_000_000;
  endfunction

  virtual task startup();
    super.startup();
    fork
      watch_valid();
    join_none
  endtask

  local task watch_valid();
    logic level;
    level = 1'b0;
    forever begin
      @(posedge env.sys.clk);
      if (env.obs.vif.select_valid !== level) begin
        level = env.obs.vif.select_valid;
        valid_cycle.push_back(longint'(env.sys.cycle));
        valid_level.push_back(level === 1'b1);
        if ($isunknown(level))
          dr_report::error($sformatf("obs_select_valid is %b in cycle %0d", level, env.sys.cycle));
      end
    end
  endtask

  // obs_select_valid in a cycle, from its changes
  function bit valid_at(longint cycle);
    bit level;
    level = 0;
    foreach (valid_cycle[i]) if (valid_cycle[i] <= cycle) level = valid_level[i];
    return level;
  endfunction

  function bit valid_fell_between(longint first, longint last);
    foreach (valid_cycle[i])
    if (valid_cycle[i] > first && valid_cycle[i] <= last && !valid_level[i]) return 1;
    return 0;
  endfunction

  // Waits for visit number index (from 0) to show on obs_select
  task wait_visit(int index, longint max_cycles);
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    while (visit_path.size() <= index && longint'(env.sys.cycle) < deadline) run_cycles(20);
    if (visit_path.size() <= index)
      dr_report::error($sformatf("visit %0d did not start within %0d cycles", index, max_cycles));
  endtask

  // Counters of one path since the last read
  task read_path_counters(input int p, output bit [31:0] iter, output bit [31:0] diverge,
                          output bit [31:0] reject);
    bit [31:0] fails;
    path_read(dr_adapt_map::CNT_ITER, p, iter);
    path_read(dr_adapt_map::CNT_DIVERGE, p, diverge);
    path_read(dr_adapt_map::CNT_CAP_REJECT, p, reject);
    path_read(dr_adapt_map::CNT_SOLVE_FAIL, p, fails);
    check(fails == 0, $sformatf("path %0d: %0d solve failures", p, fails));
  endtask

  // Every engine event counter since the last read
  task read_events(output bit [31:0] counts[DR_ADAPT_EVENTS]);
    for (int e = 0; e < DR_ADAPT_EVENTS; e++)
      adapt_read(dr_adapt_map::CNT_EVENT + 18'(4 * e), counts[e]);
  endtask

  task clear_counters();
    bit [31:0] counts  [DR_ADAPT_EVENTS];
    bit [31:0] iter;
    bit [31:0] diverge;
    bit [31:0] reject;
    read_events(counts);
    for (int p = 0; p < env.paths; p++) read_path_counters(p, iter, diverge, reject);
  endtask

endclass

// The first visits after reset, the loop enable cleared in the middle of a
// visit and set again, and visits that end on rejected captures
class dr_adapt_visit_order_test extends dr_adapt_rules_base;

  virtual task run();
    longint enable_cycle;
    longint clear_cycle;
    longint idle_cycle;
    int commits_before;
    int expected_path;
    bit [31:0] iter;
    bit [31:0] diverge;
    bit [31:0] reject;
    bit [31:0] counts[DR_ADAPT_EVENTS];

    configure_paths();
    configure_all_engine();
    start_paths();

    // Low from reset until the first settle
    check(valid_cycle.size() == 0, "obs_select_valid rose before the loop was enabled");
    enable_cycle = env.sys.cycle;
    start_loop(adapt_mask);

    // First visits go to the lowest path, then alternate
    wait_visit(3, 400_000);
    if (visit_path.size() < 4) return;
    check(valid_cycle.size() == 1, $sformatf(
          "obs_select_valid changed %0d times in the first four visits, expected one rise",
          valid_cycle.size()
          ));
    check(valid_cycle[0] > enable_cycle && valid_cycle[0] == visit_cycle[0], $sformatf(
          "obs_select_valid rose in cycle %0d, the first visit showed in %0d",
          valid_cycle[0],
          visit_cycle[0]
          ));
    for (int i = 0; i < 4; i++)
      check(visit_path[i] == i % 2, $sformatf(
            "visit %0d after reset went to path %0d, expected %0d", i, visit_path[i], i % 2));

    // The enable cleared in the alignment of path 0. The switch holds while
    // ADAPT_STATUS reads busy and is released a few cycles after it reads idle.
    wait_visit(4, 400_000);
    if (visit_path.size() < 5) return;
    check(visit_path[4] == 0, $sformatf("visit 4 went to path %0d", visit_path[4]));
    wait_visit_phase(0, 3, 400_000, 1);
    commits_before = adapt.commit_count(0);
    adapt_write(dr_adapt_map::ADAPT_CTRL, {16'd0, adapt_mask, 8'd0});
    clear_cycle = env.sys.cycle;
    idle_cycle  = -1;
    while (idle_cycle < 0 && longint'(env.sys.cycle) < clear_cycle + 400_000) begin
      dr_axil_item item;
      item = env.axil.post_read(dr_adapt_map::ADAPT_STATUS);
      env.axil.wait_done(item);
      check(item.resp == OKAY, "ADAPT_STATUS read failed");
      if (item.data[0]) begin
        check(!valid_fell_between(clear_cycle - 8, longint'(item.addr_cycle)), $sformatf(
              "obs_select_valid fell before cycle %0d, while ADAPT_STATUS still read busy",
              item.addr_cycle
              ));
        check(env.obs.vif.select === 3'd0, "obs_select left path 0 during its visit");
      end else begin
        idle_cycle = item.resp_cycle;
      end
      run_cycles(30);
    end
    check(idle_cycle >= 0, "the loop stayed busy after its enable was cleared");
    if (idle_cycle < 0) return;
    run_cycles(8);
    check(!valid_at(idle_cycle + 2), $sformatf(
          "obs_select_valid still high two cycles after ADAPT_STATUS read idle in cycle %0d",
          idle_cycle
          ));

    // No visit and no update while the enable is clear. The solve ended
    // after the clear, so the update of path 0 was dropped.
    run_cycles(30_000);
    check(visit_path.size() == 5, "a visit started while the loop enable was clear");
    check(!valid_at(env.sys.cycle - 1), "obs_select_valid rose while the loop enable was clear");
    check(adapt.commit_count(0) == commits_before, $sformatf(
          "path 0 committed %0d sets after the enable was cleared in its alignment",
          adapt.commit_count(
              0
          ) - commits_before
          ));
    read_path_counters(0, iter, diverge, reject);
    read_path_counters(1, iter, diverge, reject);

    // Set again, the loop goes on from the path after its last visit
    start_loop(adapt_mask);
    wait_visit(7, 400_000);
    if (visit_path.size() < 8) return;
    for (int i = 5; i < 8; i++)
      check(visit_path[i] == i % 2, $sformatf(
            "visit %0d after the enable was set again went to path %0d, expected %0d",
            i,
            visit_path[i],
            i % 2
            ));
    check(valid_at(visit_cycle[5]) && !valid_at(visit_cycle[5] - 1), $sformatf(
          "obs_select_valid did not rise with the visit of cycle %0d", visit_cycle[5]));

    // Captures that all fail the power floor end each visit on exhausted
    // retries, and each such visit still counts as the last one
    adapt_write(dr_adapt_map::CAP_POWER_FLOOR, 32'hffff_ffff);
    wait_visit(9, 400_000);
    clear_counters();
    for (int i = 10; i < 14; i++) begin
      wait_visit(i, 400_000);
      if (visit_path.size() <= i) return;
      expected_path = i % 2;
      check(visit_path[i] == expected_path, $sformatf(
            "visit %0d went to path %0d, expected %0d after a rejected visit",
            i,
            visit_path[i],
            expected_path
            ));
      read_events(counts);
      read_path_counters(visit_path[i-1], iter, diverge, reject);
      check(reject == 1 + retries && iter == 0 && diverge == 0, $sformatf(
            "visit %0d of path %0d: %0d rejects, %0d iterations, %0d divergences",
            i - 1,
            visit_path[i-1],
            reject,
            iter,
            diverge
            ));
      check(counts[dr_adapt_map::EVENT_RETRIES_EXHAUSTED] == 1, $sformatf(
            "visit %0d: retries_exhausted counted %0d times",
            i - 1,
            counts[dr_adapt_map::EVENT_RETRIES_EXHAUSTED]
            ));
      read_path_counters(visit_path[i], iter, diverge, reject);
    end
    adapt_write(dr_adapt_map::CAP_POWER_FLOOR, power_floor);
    check(!valid_fell_between(visit_cycle[5], env.sys.cycle),
          "obs_select_valid fell between visits while the loop enable was set");
    stop_loop();
    wait_idle_loop(400_000);
  endtask

endclass

// Every judgement runs under a ceiling below any NMSE. The identity set is
// accepted and solved, the update is rolled back onto the identity set,
// and the next capture is accepted and solved again, with no identity reload.
class dr_adapt_identity_rollback_test extends dr_adapt_events_test;

  function new();
    super.new();
    require_every_event = 0;
    plan.delete();
    repeat (8) plan.push_back(STAGE_CEILING);
  endfunction

  virtual task run();
    super.run();
    check(outcome_visits[dr_adapt_map::EVENT_ROLLED_BACK] >= 3, $sformatf(
          "%0d visits rolled back, expected at least 3",
          outcome_visits[dr_adapt_map::EVENT_ROLLED_BACK]
          ));
    check(outcome_visits[dr_adapt_map::EVENT_ITER_DONE] >= 4, $sformatf(
          "%0d visits committed an update, expected at least 4",
          outcome_visits[dr_adapt_map::EVENT_ITER_DONE]
          ));
  endtask

endclass

// TX_GAIN of path 0 changes while the loop works on it: first at a strobe
// under its capture, then during a long settle step. Each window runs over
// the frame strobe and the capture trigger puts every capture across it.
class dr_adapt_rescale_capture_test extends dr_adapt_rules_base;

  localparam int unsigned LONG_SETTLE = 20_000;
  localparam longint WINDOW_LEAD = 600;

  function new();
    super.new();
    trigger = 300;
  endfunction

  function longint strobe_after(longint cycle);
    longint strobe;
    strobe = first_strobe;
    while (strobe <= cycle) strobe += frame;
    return strobe;
  endfunction

  // Commits a new TX_GAIN on path 0 at the next strobe that can take it
  task commit_gain(bit [15:0] gain);
    reg_write("TX_GAIN", {16'h1000, gain}, 0);
    arm_commit();
  endtask

  // The state that a visit ended by a pending rescale leaves alone
  task snapshot(output bit [31:0] nmse, output bit [31:0] cycles, output bit [31:0] ref_gain,
                output int commits);
    path_read(dr_adapt_map::PATH_NMSE, 0, nmse);
    adapt_read(dr_adapt_map::ITER_CYCLES, cycles);
    path_read(dr_adapt_map::PATH_REF_GAIN, 0, ref_gain);
    commits = adapt.commit_count(0);
  endtask

  task check_unjudged(string what, bit [31:0] nmse, bit [31:0] cycles, int commits);
    bit [31:0] value;
    path_read(dr_adapt_map::PATH_NMSE, 0, value);
    check(value == nmse, $sformatf("%s: PATH_NMSE changed from 0x%08h to 0x%08h", what, nmse, value
          ));
    adapt_read(dr_adapt_map::ITER_CYCLES, value);
    check(value == cycles, $sformatf("%s: ITER_CYCLES changed from %0d to %0d", what, cycles, value
          ));
    check(adapt.commit_count(0) == commits, $sformatf(
          "%s: path 0 committed %0d sets", what, adapt.commit_count(0) - commits));
  endtask

  task check_ref_gain(string what, bit [31:0] previous, real ratio);
    bit [31:0] value;
    real expected;
    real seen;
    path_read(dr_adapt_map::PATH_REF_GAIN, 0, value);
    expected = dr_adapt_map::from_float(previous) * ratio;
    seen = dr_adapt_map::from_float(value);
    info($sformatf("%s: PATH_REF_GAIN 0x%08h, now 0x%08h", what, previous, value));
    check(seen > expected * 0.99999 && seen < expected * 1.00001, $sformatf(
          "%s: PATH_REF_GAIN %f, expected %f", what, seen, expected));
  endtask

  // The next visit of path 0 after a rescale is judged with the new G_ref.
  // That first judgement restarts the record of the path, so it accepts the
  // set and never rolls back, and its NMSE must stay well below the ceiling
  // that the old G_ref would cross.
  task check_next_visit(string what, int index);
    bit [31:0] counts  [DR_ADAPT_EVENTS];
    bit [31:0] iter;
    bit [31:0] diverge;
    bit [31:0] reject;
    bit [31:0] nmse;
    clear_counters();
    wait_visit(index + 1, 400_000);
    if (visit_path.size() <= index + 1) return;
    check(visit_path[index] == 0, $sformatf(
          "%s: visit %0d went to path %0d", what, index, visit_path[index]));
    read_events(counts);
    read_path_counters(0, iter, diverge, reject);
    path_read(dr_adapt_map::PATH_NMSE, 0, nmse);
    info($sformatf(
         "%s: next visit of path 0 judged %.2f dB, %0d iterations, %0d divergences",
         what,
         path_nmse_db(
             nmse
         ),
         iter,
         diverge
         ));
    check(reject == 0 && iter == 1 && diverge == 0, $sformatf(
          "%s: the next visit of path 0 made %0d iterations, %0d divergences, %0d rejects",
          what,
          iter,
          diverge,
          reject
          ));
    check(counts[dr_adapt_map::EVENT_IDENTITY] == 0, $sformatf(
          "%s: the next visit of path 0 reloaded the identity set", what));
    check(
        dr_adapt_map::from_float(nmse) < nmse_ceiling, $sformatf(
        "%s: the next visit of path 0 judged %.2f dB, above NMSE_CEILING", what, path_nmse_db(nmse)
        ));
  endtask

  virtual task run();
    bit [31:0] nmse;
    bit [31:0] cycles;
    bit [31:0] ref_gain;
    bit [31:0] value;
    bit [31:0] counts[DR_ADAPT_EVENTS];
    bit [31:0] iter;
    bit [31:0] diverge;
    bit [31:0] reject;
    int commits;
    int index;
    bit placed;

    configure_paths();
    set_window(0, 1, frame - WINDOW_LEAD, 1500);
    configure_all_engine();
    start_paths();
    start_loop(adapt_mask);

    // Two rounds fix G_ref and put an update on both paths
    wait_visit(4, 600_000);
    if (visit_path.size() < 5) return;

    // Case 1: the commit lands under the capture of path 0
    placed = 0;
    for (int attempt = 0; attempt < 6 && !placed; attempt++) begin
      bit ready;
      index = visit_path.size();
      wait_visit(index, 400_000);
      if (visit_path.size() <= index || visit_path[$] != 0) continue;
      index = visit_path.size() - 1;

      // Armed for the window of the next strobe, and that window not open yet
      ready = 0;
      while (visit_path.size() == index + 1 && !ready) begin
        int seen_path;
        int seen_phase;
        longint next;
        read_status(seen_path, seen_phase);
        next = strobe_after(env.sys.cycle);
        if (seen_path == 0 && seen_phase > dr_adapt_map::PHASE_CAPTURE) break;
        ready = seen_path == 0 && seen_phase == dr_adapt_map::PHASE_CAPTURE &&
            longint'(env.sys.cycle) > next - frame + 400 && longint'(env.sys.cycle) < next - 900;
        if (!ready) run_cycles(50);
      end
      if (!ready) continue;
      clear_counters();
      snapshot(nmse, cycles, ref_gain, commits);
      commit_gain(16'h2000);
      placed = 1;
    end
    check(placed, "no capture of path 0 could be put under a commit");
    if (!placed) return;
    wait_visit(index + 1, 400_000);
    if (visit_path.size() <= index + 1) return;
    read_events(counts);
    read_path_counters(0, iter, diverge, reject);
    check(reject == 1 && iter == 0 && diverge == 0, $sformatf(
          "gain change under the capture: %0d rejects, %0d iterations, %0d divergences",
          reject,
          iter,
          diverge
          ));
    for (int e = 0; e < DR_ADAPT_EVENTS; e++)
      check(counts[e] == (e == dr_adapt_map::EVENT_CAP_REJECTED), $sformatf(
            "gain change under the capture: CNT_EVENT[%0d] counted %0d", e, counts[e]));
    adapt_read(dr_adapt_map::ADAPT_LAST_REJECT, value);
    check_equal(value[6:0], {1'b0, 3'd0, 1'b0, 3'(DR_CAP_GAIN_CHANGE)},
                "ADAPT_LAST_REJECT after the gain change");
    check_unjudged("gain change under the capture", nmse, cycles, commits);
    check_ref_gain("cut to 0x2000", ref_gain, 2.0);
    check(visit_path[index+1] == 1, "the visit after the rejected one did not go to path 1");
    check_next_visit("after the cut", index + 2);

    // Case 2: the commit lands in a long settle step of path 0
    adapt_write(dr_adapt_map::SWITCH_SETTLE, LONG_SETTLE);
    index = visit_path.size();
    wait_visit(index, 400_000);
    if (visit_path[$] != 0) begin
      index++;
      wait_visit(index, 400_000);
    end
    if (visit_path.size() <= index || visit_path[index] != 0) begin
      dr_report::error("no visit of path 0 for the settle case");
      return;
    end
    adapt_write(dr_adapt_map::SWITCH_SETTLE, settle);
    clear_counters();
    snapshot(nmse, cycles, ref_gain, commits);
    commit_gain(16'h4000);
    while (visit_path.size() == index + 1 && longint'(env.sys.cycle) < visit_cycle[index] + 60_000)
    begin
      int seen_path;
      int seen_phase;
      read_status(seen_path, seen_phase);
      check(
          !(seen_path == 0 && seen_phase >= dr_adapt_map::PHASE_CAPTURE), $sformatf(
          "path 0 reached phase %0d although its rescale was pending at the settle end", seen_phase
          ));
      if (seen_path == 0 && seen_phase >= dr_adapt_map::PHASE_CAPTURE) break;
      run_cycles(200);
    end
    wait_visit(index + 1, 100_000);
    if (visit_path.size() <= index + 1) return;
    check(visit_cycle[index+1] - visit_cycle[index] >= LONG_SETTLE, $sformatf(
          "the settle visit of path 0 ended after %0d cycles, before its settle time",
          visit_cycle[index+1] - visit_cycle[index]
          ));
    read_events(counts);
    read_path_counters(0, iter, diverge, reject);
    check(reject == 0 && iter == 0 && diverge == 0, $sformatf(
          "gain change in the settle: %0d rejects, %0d iterations, %0d divergences",
          reject,
          iter,
          diverge
          ));
    foreach (counts[e])
      check(counts[e] == 0, $sformatf(
            "gain change in the settle: CNT_EVENT[%0d] counted %0d", e, counts[e]));
    check_unjudged("gain change in the settle", nmse, cycles, commits);
    check_ref_gain("raised to 0x4000", ref_gain, 0.5);
    check_next_visit("after the raise", index + 2);
    stop_loop();
    wait_idle_loop(400_000);
  endtask

endclass
