// Every loop event at the top, with its interrupt bit, mask and counters

// Paths 0 and 1 adapt in turn, so every visit shows on obs_select. Each
// visit runs under the settings of its stage, which decide the outcome of
// its judgement without looking at the NMSE: a ceiling below any NMSE forces
// a rollback or an identity reload, a pivot floor above any pivot fails the
// solve, and a power floor above any capture rejects it. We predict the
// events of every visit from the judgement rules and compare them with the
// status bits and counters read when the next visit starts.
class dr_adapt_events_test extends dr_adapt_protect_base;
  typedef enum {
    STAGE_ADAPT,
    STAGE_CEILING,
    STAGE_FLOOR,
    STAGE_REJECT
  } stage_e;

  typedef enum {
    LOAD_IDENTITY,
    LOAD_UPDATE,
    LOAD_ROLLBACK
  } load_e;

  localparam bit [31:0] ENGINE_BITS = 32'h00ff_0000;
  localparam int unsigned SETTLE_CYCLES = 2000;

  // Stage of every visit. The last visit is stopped in its alignment, so
  // its update is dropped.
  stage_e plan[$];

  // Judgement state of each path, and the commit index of its active and
  // last good set
  bit visited[DR_MAX_PATHS];
  bit newer[DR_MAX_PATHS];
  bit identity[DR_MAX_PATHS];
  bit good_identity[DR_MAX_PATHS];
  int active_commit[DR_MAX_PATHS];
  int good_commit[DR_MAX_PATHS];

  // Prediction for the visit in progress
  int expected_events[DR_ADAPT_EVENTS];
  int expected_iterations;
  int expected_divergences;
  int expected_rejects;
  int expected_fails;
  load_e expected_loads[$];
  int expected_good;

  // Counter reads of the visit in progress, and converged bits before it
  bit [7:0] converged_before;
  int event_total[DR_ADAPT_EVENTS];
  int converged_events;
  int outcome_visits[DR_ADAPT_EVENTS];

  // Every engine event must have come up in some visit
  bit require_every_event = 1;

  // IRQ_ENABLE as last written, and the cycle of that write
  bit [31:0] irq_enable;
  longint irq_enable_cycle;

  function new();
    super.new();
    transmit_mask = 8'h03;
    adapt_mask = 8'h07;
    retries = 1;
    settle = SETTLE_CYCLES;
    converge_count = 2;
    cycle_limit = 2_500_000;
    repeat (6) plan.push_back(STAGE_ADAPT);
    repeat (4) plan.push_back(STAGE_CEILING);
    repeat (2) plan.push_back(STAGE_FLOOR);
    repeat (2) plan.push_back(STAGE_REJECT);
    repeat (3) plan.push_back(STAGE_ADAPT);
    foreach (visited[p]) begin
      visited[p] = 0;
      newer[p] = 0;
      identity[p] = 0;
      good_identity[p] = 0;
      active_commit[p] = -1;
      good_commit[p] = -1;
    end
    foreach (event_total[e]) begin
      event_total[e] = 0;
      outcome_visits[e] = 0;
    end
    converged_events = 0;
    irq_enable = 0;
    irq_enable_cycle = 64'h7fff_ffff_ffff;
  endfunction

  virtual task startup();
    super.startup();
    fork
      watch_irq();
    join_none
  endtask

  // With every bit masked, irq stays low whatever the loop raises
  local task watch_irq();
    forever begin
      @(posedge env.sys.clk);
      if (irq_enable == 0 && longint'(env.sys.cycle) > irq_enable_cycle + 4 &&
          env.sys.irq !== 1'b0) begin
        dr_report::error(
            $sformatf("irq is %b in cycle %0d with IRQ_ENABLE zero", env.sys.irq, env.sys.cycle));
        irq_enable_cycle = longint'(env.sys.cycle) + 1_000_000;
      end
    end
  endtask

  task write_irq_enable(bit [31:0] value);
    irq_enable_cycle = longint'(env.sys.cycle) + 1_000_000;
    reg_write("IRQ_ENABLE", value);
    irq_enable = value;
    irq_enable_cycle = env.sys.cycle;
  endtask

  task write_stage(stage_e stage);
    adapt_write(dr_adapt_map::NMSE_CEILING, dr_adapt_map::to_float(
                stage == STAGE_CEILING ? 1.0e-12 : nmse_ceiling));
    adapt_write(dr_adapt_map::SOLVE_FLOOR, dr_adapt_map::to_float(
                stage == STAGE_FLOOR ? 1000.0 : pivot_floor));
    adapt_write(dr_adapt_map::CAP_POWER_FLOOR, stage == STAGE_REJECT ? 32'hffff_ffff : power_floor);
  endtask

  // Commit index that a load of the visit will have
  function int expect_load(int p, load_e kind);
    expect_load = adapt.commit_count(p) + expected_loads.size();
    expected_loads.push_back(kind);
    if (kind == LOAD_ROLLBACK) expected_good = good_commit[p];
  endfunction

  // Events, counters and loads that the specification gives the visit
  function void predict(int p, stage_e stage, bit last);
    foreach (expected_events[e]) expected_events[e] = 0;
    expected_iterations = 0;
    expected_divergences = 0;
    expected_rejects = 0;
    expected_fails = 0;
    expected_loads.delete();
    expected_good = -1;

    // The identity load of the first visit comes before its settle, so it
    // is already on the port when the visit shows on obs_select
    if (!visited[p]) begin
      visited[p] = 1;
      check(adapt.commit_count(p) == 1, $sformatf(
            "path %0d: %0d commits before its first settle, expected the identity load",
            p,
            adapt.commit_count(
                p
            )
            ));
      if (adapt.commit_count(p) == 1) check_identity_set(p, 0);
      newer[p] = 0;
      identity[p] = 1;
      good_identity[p] = 1;
      active_commit[p] = adapt.commit_count(p) - 1;
      good_commit[p] = active_commit[p];
    end

    if (stage == STAGE_REJECT) begin
      expected_events[dr_adapt_map::EVENT_CAP_REJECTED] = 1 + retries;
      expected_events[dr_adapt_map::EVENT_RETRIES_EXHAUSTED] = 1;
      expected_rejects = 1 + retries;
      return;
    end

    // Rollback and identity reload need the ceiling. A rollback brings the
    // identity flag of the last good set back with it.
    if (stage == STAGE_CEILING && newer[p]) begin
      expected_events[dr_adapt_map::EVENT_DIVERGED] = 1;
      expected_events[dr_adapt_map::EVENT_ROLLED_BACK] = 1;
      expected_divergences = 1;
      active_commit[p] = expect_load(p, LOAD_ROLLBACK);
      newer[p] = 0;
      identity[p] = good_identity[p];
      return;
    end
    if (stage == STAGE_CEILING && !identity[p]) begin
      expected_events[dr_adapt_map::EVENT_IDENTITY] = 1;
      active_commit[p] = expect_load(p, LOAD_IDENTITY);
      good_commit[p] = active_commit[p];
      identity[p] = 1;
      good_identity[p] = 1;
      return;
    end

    // Accepted: the active set becomes last good, then the solve
    good_identity[p] = identity[p];
    good_commit[p] = active_commit[p];
    newer[p] = 0;
    if (stage == STAGE_FLOOR) begin
      expected_events[dr_adapt_map::EVENT_SOLVE_FAILED] = 1;
      expected_fails = 1;
      return;
    end
    if (last) return;
    expected_events[dr_adapt_map::EVENT_ITER_DONE] = 1;
    expected_iterations = 1;
    active_commit[p] = expect_load(p, LOAD_UPDATE);
    newer[p] = 1;
    identity[p] = 0;
  endfunction

  function void check_identity_set(int p, int index);
    dr_adapt_listener::set_t set;
    set = adapt.commits[p][index];
    check(set.structure.enable == branch_enable, $sformatf(
          "identity set %0d of path %0d has branch enables 0x%02h", index, p, set.structure.enable
          ));
    for (int k = 0; k < DR_MAX_BRANCHES; k++)
    if (branch_enable[k])
      for (int b = 0; b < 128; b++)
      if (set.lut[k][b] != (k == 0 ? 32'h0000_4000 : 32'h0)) begin
        dr_report::error($sformatf(
                         "identity set %0d of path %0d: branch %0d bin %0d is 0x%08h",
                         index,
                         p,
                         k,
                         b,
                         set.lut[k][b]
                         ));
        return;
      end
  endfunction

  function void check_same_set(int p, int index, int good_index);
    dr_adapt_listener::set_t set;
    dr_adapt_listener::set_t good;
    set  = adapt.commits[p][index];
    good = adapt.commits[p][good_index];
    check(set.structure == good.structure, $sformatf(
          "rollback %0d of path %0d has another structure than set %0d", index, p, good_index));
    for (int k = 0; k < DR_MAX_BRANCHES; k++)
    if (good.structure.enable[k])
      for (int b = 0; b < 128; b++)
      if (set.lut[k][b] != good.lut[k][b]) begin
        dr_report::error($sformatf(
                         "rollback %0d of path %0d: branch %0d bin %0d is 0x%08h, the last good set %0d holds 0x%08h",
                         index,
                         p,
                         k,
                         b,
                         set.lut[k][b],
                         good_index,
                         good.lut[k][b]
                         ));
        return;
      end
  endfunction

  // Status bits, counters and loads of a finished visit of path p, whose
  // commits started at index first_commit
  task check_visit(int visit, int p, stage_e stage, int first_commit);
    dr_axil_item reads[$];
    bit [31:0] status;
    bit [31:0] engine;
    bit [31:0] adapt_status;
    bit [31:0] value;
    bit converged_now;
    string what;
    what = $sformatf("visit %0d (path %0d, %s)", visit, p, stage.name());

    // Counters, read together so that the next visit cannot add to them
    for (int e = 0; e < DR_ADAPT_EVENTS; e++)
      reads.push_back(env.axil.post_read(dr_adapt_map::CNT_EVENT + 18'(4 * e)));
    for (int q = 0; q < env.paths; q++)
      if (transmit_mask[q]) begin
        reads.push_back(env.axil.post_read(dr_adapt_map::path_reg(dr_adapt_map::CNT_ITER, q)));
        reads.push_back(env.axil.post_read(dr_adapt_map::path_reg(dr_adapt_map::CNT_DIVERGE, q)));
        reads.push_back(env.axil.post_read(dr_adapt_map::path_reg(dr_adapt_map::CNT_CAP_REJECT, q)
                        ));
        reads.push_back(env.axil.post_read(dr_adapt_map::path_reg(dr_adapt_map::CNT_SOLVE_FAIL, q)
                        ));
      end
    reads.push_back(env.axil.post_read(reg_addr("IRQ_STATUS")));
    reads.push_back(env.axil.post_read(dr_adapt_map::ADAPT_STATUS));
    env.axil.wait_idle();
    foreach (reads[i])
      check(reads[i].resp == OKAY, $sformatf(
            "%s: counter read %0d answered %s", what, i, resp_name(reads[i].resp)));
    status = reads[$-1].data;
    adapt_status = reads[$].data;
    engine = status & ENGINE_BITS;

    // Converged is not predicted, because it depends on the NMSE. It must
    // come exactly when the path's converged bit sets.
    converged_now = adapt_status[8+p];
    for (int e = 0; e < DR_ADAPT_EVENTS; e++) begin
      int seen;
      int expected;
      seen = int'(reads[e].data);
      event_total[e] += seen;
      expected = expected_events[e];
      if (e == dr_adapt_map::EVENT_CONVERGED) begin
        expected = converged_now && !converged_before[p];
        converged_events += seen;
        check(seen == 0 || expected_iterations == 1 || expected_fails == 1 || stage == STAGE_ADAPT,
              $sformatf("%s: converged without an accepted capture", what));
      end
      if (seen > 0) outcome_visits[e]++;
      check(seen == expected, $sformatf(
            "%s: CNT_EVENT[%0d] counted %0d, expected %0d", what, e, seen, expected));
      check(engine[16+e] == (expected > 0), $sformatf(
            "%s: IRQ_STATUS bit %0d is %0b, expected %0b", what, 16 + e, engine[16+e], expected > 0
            ));
    end
    converged_before = adapt_status[15:8];
    begin
      int index;
      index = DR_ADAPT_EVENTS;
      for (int q = 0; q < env.paths; q++)
      if (transmit_mask[q]) begin
        bit mine;
        mine = q == p;
        check_equal(reads[index].data, mine ? expected_iterations : 0, {what, " CNT_ITER"});
        check_equal(reads[index+1].data, mine ? expected_divergences : 0, {what, " CNT_DIVERGE"});
        check_equal(reads[index+2].data, mine ? expected_rejects : 0, {what, " CNT_CAP_REJECT"});
        check_equal(reads[index+3].data, mine ? expected_fails : 0, {what, " CNT_SOLVE_FAIL"});
        index += 4;
      end
    end
    if (stage == STAGE_REJECT) begin
      adapt_read(dr_adapt_map::ADAPT_LAST_REJECT, value);
      check_equal(value[6:0], {1'b0, 3'(p), 1'b0, 3'(DR_CAP_LOW_POWER)}, {what, " ADAPT_LAST_REJECT"
                  });
    end

    // Loads, with the identity and rollback sets checked entry by entry
    check(adapt.commit_count(p) - first_commit == expected_loads.size(), $sformatf(
          "%s: %0d commits, expected %0d",
          what,
          adapt.commit_count(
              p
          ) - first_commit,
          expected_loads.size()
          ));
    if (adapt.commit_count(p) - first_commit == expected_loads.size())
      foreach (expected_loads[i]) begin
        if (expected_loads[i] == LOAD_IDENTITY) check_identity_set(p, first_commit + i);
        if (expected_loads[i] == LOAD_ROLLBACK) check_same_set(p, first_commit + i, expected_good);
      end

    // Each raised bit drives irq alone when enabled, and clears on a write
    // of one
    for (int e = 0; e < DR_ADAPT_EVENTS; e++) begin
      if (!engine[16+e]) continue;
      write_irq_enable(32'h1 << (16 + e));
      run_cycles(4);
      check(env.sys.irq === 1'b1, $sformatf(
            "%s: irq low with IRQ_STATUS bit %0d enabled", what, 16 + e));
      reg_write("IRQ_STATUS", 32'h1 << (16 + e));
      run_cycles(4);
      check(env.sys.irq === 1'b0, $sformatf(
            "%s: irq high after IRQ_STATUS bit %0d was cleared", what, 16 + e));
    end
    write_irq_enable(0);
    reg_check("IRQ_STATUS", 0, ENGINE_BITS);
  endtask

  virtual task run();
    int seen;
    int p;
    int first_commit;
    stage_e stage;

    configure_paths();
    configure_all_engine();
    write_irq_enable(0);
    reg_write("IRQ_STATUS", 32'hffff_ffff);
    write_stage(plan[0]);
    start_paths();
    converged_before = 0;
    start_loop(adapt_mask);

    seen = 0;
    for (int visit = 0; visit < plan.size(); visit++) begin
      longint deadline;
      deadline = env.sys.cycle + 600_000;
      while (visit_path.size() == seen && longint'(env.sys.cycle) < deadline) run_cycles(20);
      if (visit_path.size() == seen) begin
        dr_report::error($sformatf("visit %0d did not start within 600,000 cycles", visit));
        return;
      end

      // The visit before this one has ended
      if (visit > 0) check_visit(visit - 1, p, stage, first_commit);
      note($sformatf("visit %0d on path %0d, %s", visit, visit_path[$], plan[visit].name()));
      seen = visit_path.size();
      p = visit_path[seen-1];
      stage = plan[visit];
      first_commit = adapt.commit_count(p);
      predict(p, stage, visit == plan.size() - 1);
      if (visit + 1 < plan.size() && plan[visit+1] != stage) write_stage(plan[visit+1]);
    end

    // The last visit is stopped before its solve ends
    wait_visit_phase(p, 3, 400_000);
    stop_loop();
    wait_idle_loop(400_000);
    check_visit(plan.size() - 1, p, stage, first_commit);
    check(visit_path.size() == seen, "a visit started after the loop was stopped");

    note($sformatf(
         "visits with each event: %0d diverged, %0d identity reloads, %0d solve failures, %0d exhausted retries, %0d converged, %0d iterations, %0d rejects, %0d rollbacks",
         outcome_visits[0],
         outcome_visits[1],
         outcome_visits[2],
         outcome_visits[3],
         outcome_visits[4],
         outcome_visits[5],
         outcome_visits[6],
         outcome_visits[7]
         ));
    if (require_every_event)
      for (int e = 0; e < DR_ADAPT_EVENTS; e++)
        check(outcome_visits[e] > 0, $sformatf("no visit raised engine event %0d", e));
  endtask
endclass
