// Gain steps, TDD on-edges and the power floor on the eight-path build

// Adds the actuator input energy of every path over a chosen range, and the
// DAC words of the recorded path beside its actuator input
class dr_adapt_gain_listener extends dr_adapt_listener;

  longint             measure_from[DR_MAX_PATHS];
  longint             measure_to  [DR_MAX_PATHS];
  real                input_energy[DR_MAX_PATHS];

  // One entry per entry of reference
  logic   [1:0][31:0] dac_words   [           $];

  function new(dr_tx_model model, dr_scoreboard scoreboard, int unsigned paths);
    super.new(model, scoreboard, paths);
    foreach (measure_from[p]) begin
      measure_from[p] = -1;
      measure_to[p]   = -1;
      input_energy[p] = 0.0;
    end
  endfunction

  virtual function void after_step(longint n);
    super.after_step(n);
    for (int p = 0; p < int'(paths); p++)
    if (n >= measure_from[p] && n < measure_to[p]) begin
      dr_pair_t pair;
      pair = model.path[p].actuator_input;
      for (int lane = 0; lane < DR_LANES; lane++) begin
        real i;
        real q;
        i = real'(pair.lane[lane].i);
        q = real'(pair.lane[lane].q);
        input_energy[p] += (i * i + q * q) / 1073741824.0;
      end
    end
    if (reference_path >= 0) begin
      dac_words.push_back(dac[reference_path].exists(n) ? dac[reference_path][n].data : '0);
      while (dac_words.size() > reference.size()) void'(dac_words.pop_front());
    end
  endfunction

  function logic [1:0][31:0] dac_at(longint cycle);
    longint index;
    index = cycle - reference_start;
    if (index < 0 || index >= dac_words.size()) return '0;
    return dac_words[index];
  endfunction

  // A cycle whose pair opens a window at the actuator input
  function bit on_edge(longint cycle);
    dr_pair_t pair;
    dr_pair_t earlier;
    pair = reference_at(cycle);
    earlier = reference_at(cycle - 1);
    return pair.side.window && (!earlier.side.window || earlier.side.window_seq != pair.side.window_seq);
  endfunction

endclass

// Every path transmits four carriers, and the paths in adapting also adapt
virtual class dr_adapt_eight_base extends dr_adapt_test_base;

  localparam longint LAT_TO_DAC = DR_LAT_DPD + DR_LAT_TXOUT;

  dr_adapt_gain_listener       meter;
  bit                    [7:0] adapting;
  longint                      period;
  longint                      window_start = 0;

  // Eight coefficients, 1,024-sample captures and 4,096-cycle frames keep
  // an iteration near 17,000 cycles, because the eight-path build runs
  // only a few hundred cycles a second
  function new();
    super.new();
    branch_enable = 8'h07;
    sample_delays = 32'h0000_0010;
    bin_delays = 32'h0000_0110;
    orders = 32'h0000_0224;
    length_log2 = 10;
    frame = 4096;
    period = 4096;
    window_stop = 3584;
    track_interval = 2000;
    cycle_limit = 1_500_000;
  endfunction

  virtual function dr_tx_listener make_listener();
    meter = new(model, scoreboard, env.paths);
    adapt = meter;
    return meter;
  endfunction

  // Each path starts the carrier files at its own offset
  task configure_paths();
    bit [31:0] files[DR_MAX_CARRIERS][$];
    if (env.paths != 8) begin
      dr_report::error($sformatf("the test needs the eight-path build, this one has %0d", env.paths
                       ));
      dr_report::finish();
    end
    read_stimulus();
    for (int c = 0; c < stimulus["carriers"]; c++) read_carrier(c, files[c]);
    frame_length = frame;
    set_tdd(frame, period, RAMP_LOG2);
    set_window(0, 1, window_start, window_stop);
    reg_write("PATH_ENABLE", 32'((1 << env.paths) - 1));
    for (int p = 0; p < env.paths; p++) begin
      for (int c = 0; c < stimulus["carriers"]; c++) begin
        bit [31:0] samples[$];
        int offset;
        offset = p * files[c].size() / env.paths;
        foreach (files[c][n]) samples.push_back(files[c][(n+offset)%files[c].size()]);
        reg_write(
            "CAR_CFG",
            32'(((stimulus["gain"] >> carrier_gain_shift) << 16) | (stimulus["rate"] << 1) | 1), p,
            c);
        reg_write("CAR_NCO", 32'(stimulus[$sformatf("nco%0d", c)]), p, c);
        env.sources[p][c].set_samples(samples);
        env.sources[p][c].period = dr_carrier_source::rate_period(stimulus["rate"]);
        env.sources[p][c].lead   = 4;
      end
      set_path_ctrl(p, adapting[p], 2);
      reg_write("CFR1_CFG", 32'((16 << 16) | stimulus["threshold"]), p);
      reg_write("CFR2_CFG", 32'((16 << 16) | stimulus["threshold"]), p);
      reg_write("CLIP_CFG", 32'(stimulus["clip"]), p);
      reg_write("TX_GAIN", {16'h1000, drive_gain}, p);
      reg_write("PROTECT_THRESHOLD", 0, p);
    end
    env.obs.enabled = 1;
  endtask

  task start_paths();
    int first;
    arm_commit();
    start_strobes(50);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_commit_applied(2 * frame);
    first = -1;
    for (int p = 0; p < env.paths; p++) if (adapting[p] && first < 0) first = p;
    configure_engine(first);
    for (int p = 0; p < env.paths; p++) if (adapting[p]) write_basis(p);
  endtask

  // Path counters of every adapting path, then the engine's events once
  task poll_paths();
    bit [31:0] value;
    for (int p = 0; p < env.paths; p++) begin
      if (!adapting[p]) continue;
      path_read(dr_adapt_map::CNT_ITER, p, value);
      iterations[p] += value;
      path_read(dr_adapt_map::CNT_DIVERGE, p, value);
      divergences[p] += value;
      path_read(dr_adapt_map::CNT_CAP_REJECT, p, value);
      rejects[p] += value;
      path_read(dr_adapt_map::CNT_SOLVE_FAIL, p, value);
      solve_fails[p] += value;
    end
    for (int e = 0; e < DR_ADAPT_EVENTS; e++) begin
      adapt_read(dr_adapt_map::CNT_EVENT + 18'(4 * e), value);
      events[e] += value;
    end
    reg_read("IRQ_STATUS", value);
    irq_seen |= value & 32'h00ff_0000;
    if (value[23:16] != 0) reg_write("IRQ_STATUS", value & 32'h00ff_0000);
  endtask

  // Waits until every path in mask has completed count iterations
  task wait_all_iterations(bit [7:0] mask, longint count, longint max_cycles);
    longint deadline;
    bit done;
    deadline = env.sys.cycle + max_cycles;
    forever begin
      done = 1;
      for (int p = 0; p < env.paths; p++) if (mask[p] && iterations[p] < count) done = 0;
      if (done) return;
      if (longint'(env.sys.cycle) > deadline) begin
        for (int p = 0; p < env.paths; p++)
        if (mask[p] && iterations[p] < count)
          dr_report::error($sformatf(
                           "path %0d: %0d of %0d iterations within %0d cycles",
                           p,
                           iterations[p],
                           count,
                           max_cycles
                           ));
        return;
      end
      run_cycles(4000);
      poll_paths();
    end
  endtask

  // Waits until ADAPT_STATUS shows every path in mask converged
  task wait_converged(bit [7:0] mask, longint max_cycles);
    bit [31:0] status;
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    forever begin
      read_status(status);
      if ((status[15:8] & mask) == mask) return;
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf(
                         "paths 0x%02h not converged within %0d cycles, ADAPT_STATUS 0x%08h",
                         mask,
                         max_cycles,
                         status
                         ));
        return;
      end
      run_cycles(2000);
    end
  endtask

  function longint frame_start(int k);
    return first_strobe + k * frame;
  endfunction

  // Index of the first frame that starts at or after a cycle
  function int frame_after(longint cycle);
    int k;
    k = 0;
    while (frame_start(k) < cycle) k++;
    return k;
  endfunction

  task read_status(output bit [31:0] status);
    adapt_read(dr_adapt_map::ADAPT_STATUS, status);
  endtask

  // Gain from the actuator input to the amplifier output of a path, in dB,
  // over DAC cycles start to stop
  task path_gain(int p, longint start, longint stop, output real gain_db);
    real output_before;
    meter.input_energy[p] = 0.0;
    meter.measure_from[p] = start - LAT_TO_DAC;
    meter.measure_to[p]   = stop - LAT_TO_DAC;
    wait_until(start);
    output_before = env.obs.output_energy[p];
    wait_until(stop);
    gain_db =
        dr_adapt_map::to_db((env.obs.output_energy[p] - output_before) / meter.input_energy[p]);
    meter.measure_from[p] = -1;
  endtask

endclass

// TX_GAIN steps of +1 dB on path 2 and -6 dB on path 5 after convergence,
// in one commit, while every path transmits. The window runs across the
// frame strobe and the trigger puts each capture over it. The commit is
// placed under a capture of path 5, so that capture spans it, while path 2
// sees the change only between its visits.
class dr_adapt_gain_step_test extends dr_adapt_eight_base;
  localparam int SMALL = 2;
  localparam int LARGE = 5;
  localparam bit [15:0] SMALL_GAIN = 16'h47CF;
  localparam bit [15:0] LARGE_GAIN = 16'h2000;
  localparam int unsigned SETTLE_ITERATIONS = 3;
  localparam int unsigned RECOVERY_ITERATIONS = 4;
  localparam real REF_GAIN_TOLERANCE = 1.0e-6;

  // Twice 20 log10(1 + sqrt(NMSE)) at an NMSE of -35 dB, once for the
  // measurement before the step and once for the one after
  localparam real POWER_TOLERANCE_DB = 0.31;

  // Measurement span inside the window, away from the strobe
  localparam longint MEASURE_FROM = 2112;
  localparam longint MEASURE_TO = 4064;

  real gain_before[DR_MAX_PATHS];
  real gain_after[DR_MAX_PATHS];
  bit [31:0] ref_gain_before[DR_MAX_PATHS];
  longint step_iterations[DR_MAX_PATHS];
  longint step_divergences[DR_MAX_PATHS];
  longint step_identity;
  longint step_rolled_back;
  int recovered_after[DR_MAX_PATHS];
  longint step_strobe;

  // Visits as obs_select showed them, with the cycle of each settle
  int visit_path[$];
  longint visit_cycle[$];

  // Loop events counted by each poll from the step on. A poll covers the
  // cycles after the previous one up to its own end.
  typedef struct {
    longint first;
    longint last;
    longint iterations[DR_MAX_PATHS];
    longint divergences[DR_MAX_PATHS];
    longint solve_fails[DR_MAX_PATHS];
    longint identity;
    longint rolled_back;
  } poll_t;
  poll_t polls[$];
  poll_t totals;

  function new();
    super.new();
    adapting = 8'(1 << SMALL | 1 << LARGE);
    window_start = frame / 2;
    window_stop = frame / 2 - 512;

    // First reference sample 256 cycles before the strobe. The tap is 32
    // cycles ahead of the DAC and the ramp-up takes 8 cycles.
    trigger = int'(frame / 2 - 256 + LAT_TO_DAC - 8);
  endfunction

  virtual task startup();
    super.startup();
    fork
      watch_visits();
    join_none
  endtask

  // Both adapting paths are visited in turn, so every visit moves obs_select
  local task watch_visits();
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
    end
  endtask

  // poll_paths, with what it counted kept per poll
  task poll_events();
    poll_t counted;
    poll_paths();
    counted.first = totals.last + 1;
    counted.last  = env.sys.cycle;
    foreach (counted.iterations[p]) begin
      counted.iterations[p]  = iterations[p] - totals.iterations[p];
      counted.divergences[p] = divergences[p] - totals.divergences[p];
      counted.solve_fails[p] = solve_fails[p] - totals.solve_fails[p];
      totals.iterations[p]   = iterations[p];
      totals.divergences[p]  = divergences[p];
      totals.solve_fails[p]  = solve_fails[p];
    end
    counted.identity = events[dr_adapt_map::EVENT_IDENTITY] - totals.identity;
    counted.rolled_back = events[dr_adapt_map::EVENT_ROLLED_BACK] - totals.rolled_back;
    totals.identity = events[dr_adapt_map::EVENT_IDENTITY];
    totals.rolled_back = events[dr_adapt_map::EVENT_ROLLED_BACK];
    totals.last = counted.last;
    polls.push_back(counted);
  endtask

  // Latest visit, of path p or of any path when p is negative, whose
  // settle came at or before a cycle, or -1
  function int visit_before(int p, longint cycle);
    int found;
    found = -1;
    foreach (visit_cycle[i])
    if (visit_cycle[i] <= cycle && (p < 0 || visit_path[i] == p)) found = i;
    return found;
  endfunction

  // Every judgement after the step against the rule that the first one of
  // a path after its G_ref rescale never rolls back. A judgement comes a
  // capture and an alignment after its settle, many polls later, so the
  // events of a poll belong to the visit that had settled when the poll
  // interval began. The engine-wide identity and rollback counts go to the
  // visit of either path, the per-path counts to the visit of that path.
  function void check_first_judgements();
    int rejected_visit;
    rejected_visit = visit_before(-1, step_strobe);
    check(rejected_visit >= 0 && visit_path[rejected_visit] == LARGE, $sformatf(
          "the visit under the gain step was not one of path %0d", LARGE));
    if (rejected_visit < 0) return;

    for (int p = 0; p < env.paths; p++) begin
      longint judged[int];
      longint rolled[int];
      longint diverged[int];
      int first;
      if (!adapting[p]) continue;
      judged.delete();
      rolled.delete();
      diverged.delete();

      foreach (polls[k]) begin
        int own;
        int any;
        own = visit_before(p, polls[k].first);
        any = visit_before(-1, polls[k].first);
        if (own >= 0) begin
          if (!judged.exists(own)) begin
            judged[own] = 0;
            rolled[own] = 0;
            diverged[own] = 0;
          end
          judged[own] += polls[k].iterations[p] + polls[k].divergences[p] + polls[k].solve_fails[p];
          diverged[own] += polls[k].divergences[p];
        end
        if (any >= 0 && visit_path[any] == p && (polls[k].identity + polls[k].rolled_back) > 0)
        begin
          if (!judged.exists(any)) begin
            judged[any] = 0;
            rolled[any] = 0;
            diverged[any] = 0;
          end
          judged[any] += polls[k].identity;
          rolled[any] += polls[k].rolled_back;
        end
      end

      // One judgement per visit, else a visit went by unseen on obs_select
      first = -1;
      foreach (judged[v]) begin
        if (v <= rejected_visit) continue;
        check(judged[v] <= 1 && rolled[v] == diverged[v], $sformatf(
              "path %0d: the visit that settled in cycle %0d shows %0d judgements and %0d rollbacks against %0d divergences",
              p,
              visit_cycle[v],
              judged[v],
              rolled[v],
              diverged[v]
              ));
        if (first < 0 && judged[v] > 0) first = v;
      end
      check(first >= 0, $sformatf("path %0d: no judgement seen after the rescale", p));
      if (first < 0) continue;
      info($sformatf(
           "path %0d: first judgement after the rescale in the visit from cycle %0d, %0d divergences, %0d rollbacks",
           p,
           visit_cycle[first],
           diverged[first],
           rolled[first]
           ));
      check(diverged[first] == 0 && rolled[first] == 0, $sformatf(
            "path %0d: the first judgement after the G_ref rescale (visit from cycle %0d) rolled back",
            p,
            visit_cycle[first]
            ));
    end
  endfunction

  task measure_gain(int p, output real gain_db);
    int k;
    k = frame_after(env.sys.cycle + 16);
    path_gain(p, frame_start(k) + MEASURE_FROM, frame_start(k) + MEASURE_TO, gain_db);
  endtask

  function real commanded_db(int p);
    if (p == SMALL) return 20.0 * $log10(real'(SMALL_GAIN) / 16384.0);
    return 20.0 * $log10(real'(LARGE_GAIN) / 16384.0);
  endfunction

  // Waits for a frame in which the loop has armed a capture of path 5
  // before the window opens, then commits both gains at the next strobe
  task step_gains();
    bit [31:0] status;
    bit [31:0] value;
    longint rejected;
    int k;
    bit found;
    found = 0;
    k = frame_after(env.sys.cycle + 100);

    // Every visit arms its capture at the same frame position, because
    // the iteration takes a fixed number of cycles, so the status is read
    // all the way up to the window. The arm still goes in well before the
    // decision, because it also starts a pulse build that would defer the
    // commit by a frame.
    for (int attempt = 0; attempt < 30 && !found; attempt++) begin
      wait_until(frame_start(k) + frame / 4);
      poll_events();
      rejected = rejects[LARGE];
      while (!found && longint'(env.sys.cycle) < frame_start(
          k
      ) + frame / 2 - 64) begin
        read_status(status);
        found = status[0] && status[3:1] == LARGE && status[6:4] == dr_adapt_map::PHASE_CAPTURE;
      end
      if (!found) k++;
    end
    if (!found) begin
      dr_report::error("no capture of path 5 armed ahead of a window");
      return;
    end
    set_tx_gain(SMALL, SMALL_GAIN);
    set_tx_gain(LARGE, LARGE_GAIN);
    arm_commit();
    wait_commit_applied(frame);
    check(longint'(env.sys.cycle) < frame_start(k + 1) + 200, $sformatf(
          "the gain commit missed the strobe of frame %0d", k + 1));
    step_strobe = frame_start(k + 1);
    info($sformatf("TX_GAIN of paths 2 and 5 from the strobe in cycle %0d", step_strobe));

    // The capture ends about 300 cycles after the strobe
    wait_until(frame_start(k + 1) + 1000);
    poll_events();
    foreach (step_iterations[p]) begin
      step_iterations[p]  = iterations[p];
      step_divergences[p] = divergences[p];
    end
    step_identity = events[dr_adapt_map::EVENT_IDENTITY];
    step_rolled_back = events[dr_adapt_map::EVENT_ROLLED_BACK];
    check(rejects[LARGE] > rejected, "the capture of path 5 across the gain step was accepted");
    adapt_read(dr_adapt_map::ADAPT_LAST_REJECT, value);
    check_equal(value[2:0], DR_CAP_GAIN_CHANGE, "ADAPT_LAST_REJECT status after the gain step");
    check_equal(value[6:4], LARGE, "ADAPT_LAST_REJECT path after the gain step");
  endtask

  // Reads PATH_NMSE of each path after each of its iterations, until both
  // have had RECOVERY_ITERATIONS since the step
  task wait_recovery();
    longint seen[DR_MAX_PATHS];
    longint deadline;
    bit done;
    foreach (seen[p]) begin
      seen[p] = step_iterations[p];
      recovered_after[p] = -1;
    end
    deadline = env.sys.cycle + 400_000;
    do begin
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf(
                         "paths 2 and 5: %0d and %0d of %0d iterations after the step",
                         seen[SMALL] - step_iterations[SMALL],
                         seen[LARGE] - step_iterations[LARGE],
                         RECOVERY_ITERATIONS
                         ));
        return;
      end
      run_cycles(2000);
      poll_events();
      done = 1;
      for (int p = 0; p < env.paths; p++) begin
        if (!adapting[p]) continue;
        if (iterations[p] > seen[p]) begin
          bit [31:0] nmse;
          path_read(dr_adapt_map::PATH_NMSE, p, nmse);
          seen[p] = iterations[p];
          info($sformatf(
               "path %0d: NMSE %.1f dB, %0d iterations after the step",
               p,
               path_nmse_db(
                   nmse
               ),
               seen[p] - step_iterations[p]
               ));
          if (recovered_after[p] < 0 && dr_adapt_map::from_float(nmse) < nmse_target)
            recovered_after[p] = int'(seen[p] - step_iterations[p]);
        end
        if (seen[p] - step_iterations[p] < RECOVERY_ITERATIONS) done = 0;
      end
    end while (!done);
  endtask

  task check_ref_gain(int p);
    bit [31:0] value;
    real expected;
    real seen;
    path_read(dr_adapt_map::PATH_REF_GAIN, p, value);
    expected = dr_adapt_map::from_float(ref_gain_before[p]) / $pow(10.0, commanded_db(p) / 20.0);
    seen = dr_adapt_map::from_float(value);
    info($sformatf("path %0d: PATH_REF_GAIN %g, old over new gain gives %g", p, seen, expected));
    check(
        seen > expected * (1.0 - REF_GAIN_TOLERANCE) &&
              seen < expected * (1.0 + REF_GAIN_TOLERANCE),
        $sformatf("path %0d: PATH_REF_GAIN %g, old over new gain gives %g", p, seen, expected));
  endtask

  virtual task run();
    bit [31:0] value;
    real change_db;
    int stepped[2] = '{SMALL, LARGE};

    configure_paths();
    start_paths();
    start_loop(adapting);
    wait_all_iterations(adapting, SETTLE_ITERATIONS, 300_000);
    wait_converged(adapting, 200_000);
    foreach (stepped[i]) begin
      int p;
      p = stepped[i];
      measure_gain(p, gain_before[p]);
      path_read(dr_adapt_map::PATH_REF_GAIN, p, ref_gain_before[p]);
      info($sformatf(
           "path %0d: gain %.3f dB, PATH_REF_GAIN %g before the step",
           p,
           gain_before[p],
           dr_adapt_map::from_float(
               ref_gain_before[p]
           )
           ));
    end

    step_gains();
    wait_recovery();
    foreach (stepped[i]) begin
      int p;
      p = stepped[i];
      check_ref_gain(p);
      measure_gain(p, gain_after[p]);
      change_db = gain_after[p] - gain_before[p];
      info($sformatf(
           "path %0d: gain %.3f dB after, change %.3f dB, commanded %.3f dB",
           p,
           gain_after[p],
           change_db,
           commanded_db(
               p
           )
           ));
      check(change_db - commanded_db(p) <= POWER_TOLERANCE_DB && change_db - commanded_db(p
            ) >= -POWER_TOLERANCE_DB, $sformatf(
            "path %0d: amplifier output moved %.3f dB for a step of %.3f dB",
            p,
            change_db,
            commanded_db(
                p
            )
            ));
      info($sformatf(
           "path %0d: NMSE below target %0d iterations after the step, %0d divergences",
           p,
           recovered_after[p],
           divergences[p] - step_divergences[p]
           ));
      check(recovered_after[p] > 0, $sformatf(
            "path %0d: NMSE not below NMSE_TARGET within %0d iterations of the step",
            p,
            RECOVERY_ITERATIONS
            ));
    end

    check_first_judgements();
    check_no_divergence();
  endtask

  // With G_ref rescaled the step looks to the loop like a new drive level.
  // The first judgement after it is never a rollback, and every later one
  // judges an update solved at the new gain, so a divergence or rollback
  // after the step means the loop misjudged the gain change. An identity
  // reload needs an NMSE at NMSE_CEILING (-10 dB), which a set that
  // measured below NMSE_TARGET a step of at most 6 dB earlier cannot reach
  // with the right G_ref.
  task check_no_divergence();
    longint identity;
    longint rolled_back;
    poll_events();
    identity = events[dr_adapt_map::EVENT_IDENTITY] - step_identity;
    rolled_back = events[dr_adapt_map::EVENT_ROLLED_BACK] - step_rolled_back;
    info($sformatf(
         "after the step: divergences path 2 %0d, path 5 %0d, rollbacks %0d, identity reloads %0d",
         divergences[SMALL] - step_divergences[SMALL],
         divergences[LARGE] - step_divergences[LARGE],
         rolled_back,
         identity
         ));
    for (int p = 0; p < env.paths; p++)
      if (adapting[p])
        check(
            divergences[p] == step_divergences[p], $sformatf(
            "path %0d: %0d divergences after the gain step", p, divergences[p] - step_divergences[p]
            ));
    check(rolled_back == 0, $sformatf("%0d rollbacks after the gain step", rolled_back));
    check(identity == 0, $sformatf("%0d identity reloads after the gain step", identity));
  endtask
endclass

// Loop commits on path 3 steered to land in, or just before, the four-cycle
// gap between windows, with memory taps of up to 15 samples. The first DAC
// samples after each such on-edge are computed here from the committed set
// and the actuator input, with every tap before the on-edge read as zero.
class dr_adapt_tdd_commit_test extends dr_adapt_eight_base;
  localparam int TARGET = 3;
  localparam int OTHER = 6;
  localparam longint GAP = 4;
  localparam int unsigned MAX_COMMITS = 8;

  // Swap offsets from the first new-bank input to the on-edge
  localparam longint IN_GAP = 2;
  localparam longint BEFORE_GAP = 8;

  // Cycles checked on either side of the on-edge
  localparam longint CHECK_BEFORE = 12;
  localparam longint CHECK_AFTER = 16;

  int in_gap_hits;
  int before_gap_hits;
  int stale_edges;
  longint compared;

  function new();
    super.new();
    adapting = 8'(1 << TARGET | 1 << OTHER);
    window_stop = frame - GAP;

    // Branch 1 u(n - 7), branch 2 r(n - 9), branch 3 u(n - 15) r(n - 15)
    branch_enable = 8'h0F;
    sample_delays = 32'h0000_F070;
    bin_delays = 32'h0000_F900;
    orders = 32'h0000_2222;
  endfunction

  static function int unsigned ramp_weight(dr_side_t side, int lane);
    int unsigned l;
    int unsigned j;
    int unsigned u;
    l = side.ramp_log2;
    if (l < 1 || l > 8 || side.ramp == DR_RAMP_NONE) return 32768;
    j = 2 * side.ramp_step + lane;
    if (side.ramp == DR_RAMP_UP) u = ((2 * j + 1) << (8 - l)) % 512;
    else u = ((2 * (1 << l) - 1 - 2 * j) << (8 - l)) % 512;
    return int'($floor(
        32768.0 * (1.0 - $cos(3.14159265358979323846 * real'(u) / 512.0)) / 2.0 + 0.5
    ));
  endfunction

  static function int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  // Gated actuator input sample s (2 * cycle + lane), zero outside windows
  function dr_iq_t sample_at(longint s);
    dr_pair_t pair;
    pair = meter.reference_at(s / 2);
    if (!pair.side.window) return '0;
    return pair.lane[s%2];
  endfunction

  static function int bin_of(dr_iq_t x);
    longint power;
    int b;
    power = longint'(x.i) * longint'(x.i) + longint'(x.q) * longint'(x.q);
    b = 0;
    while (b < 127 && longint'(b + 1) * longint'(b + 1) * 65536 <= power) b++;
    return b;
  endfunction

  // DAC word of sample s, from the set, the window rules and the gain
  function bit [31:0] expected_dac(longint s, longint window_first, dr_adapt_listener::set_t set,
                                   bit [15:0] gain);
    dr_pair_t pair;
    longint sum_re;
    longint sum_im;
    int y_i;
    int y_q;
    int g_i;
    int g_q;
    int unsigned weight;
    pair = meter.reference_at(s / 2);
    if (!pair.side.window) return 0;
    sum_re = 0;
    sum_im = 0;
    for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
      dr_iq_t a;
      dr_iq_t entry;
      longint tap;
      if (!set.structure.enable[k]) continue;
      tap = s - set.structure.sample_delay[k];
      a = tap >= window_first ? sample_at(tap) : '0;
      tap = s - set.structure.bin_delay[k];
      entry = set.lut[k][tap>=window_first?bin_of(sample_at(tap)) : 0];
      sum_re += longint'(a.i) * longint'(entry.i) - longint'(a.q) * longint'(entry.q);
      sum_im += longint'(a.i) * longint'(entry.q) + longint'(a.q) * longint'(entry.i);
    end
    y_i = sat16((sum_re + 8192) >>> 14);
    y_q = sat16((sum_im + 8192) >>> 14);
    g_i = sat16((longint'(y_i) * longint'(gain) + 8192) >>> 14);
    g_q = sat16((longint'(y_q) * longint'(gain) + 8192) >>> 14);
    weight = ramp_weight(pair.side, int'(s % 2));
    return {
      16'((longint'(g_q) * longint'(weight) + 16384) >>> 15),
      16'((longint'(g_i) * longint'(weight) + 16384) >>> 15)
    };
  endfunction

  // Compares the DAC around the on-edge in cycle opening with the set that
  // every pair from cycle first_new on was computed with
  function void check_edge(longint opening, longint first_new, dr_adapt_listener::set_t set);
    longint previous_first;
    bit stale;

    // Start of the window before the gap
    previous_first = opening - GAP - 1;
    while (previous_first > opening - 2 * frame && !meter.on_edge(previous_first)) previous_first--;
    stale = 0;
    for (longint c = opening - GAP - 8; c < opening - GAP; c++)
    for (int lane = 0; lane < DR_LANES; lane++) if (sample_at(2 * c + lane) != 0) stale = 1;
    if (stale) stale_edges++;

    for (longint c = opening - CHECK_BEFORE; c < opening + CHECK_AFTER; c++) begin
      logic [1:0][31:0] seen;
      if (c < first_new) continue;
      seen = meter.dac_at(c + LAT_TO_DAC);
      for (int lane = 0; lane < DR_LANES; lane++) begin
        bit [31:0] wanted;
        wanted = expected_dac(2 * c + lane, 2 * (c >= opening ? opening : previous_first), set,
                              drive_gain);
        compared++;
        if (seen[lane] !== wanted)
          dr_report::error($sformatf(
                           "path %0d: DAC lane %0d in cycle %0d is 0x%08h, the window rules give 0x%08h (on-edge %0d)",
                           TARGET,
                           lane,
                           c + LAT_TO_DAC,
                           seen[lane],
                           wanted,
                           opening
                           ));
      end
    end
  endfunction

  virtual task run();
    int next_commit;
    int update_commits;
    int unsigned length;
    bit [31:0] iteration_cycles;

    configure_paths();
    meter.reference_path = TARGET;
    start_paths();
    start_loop(adapting);
    wait_commit(TARGET, 1, 200_000);
    next_commit = adapt.commit_count(TARGET);

    update_commits = 0;
    while (update_commits < MAX_COMMITS && (in_gap_hits == 0 || before_gap_hits == 0)) begin
      dr_adapt_listener::set_t set;
      longint first_new;
      longint opening;
      longint offset;
      longint wanted;
      longint move;
      longint latest;

      wait_commit(TARGET, next_commit + 1, 200_000);
      if (adapt.commit_count(TARGET) <= next_commit) return;
      set = adapt.commits[TARGET][next_commit];
      next_commit++;
      update_commits++;

      // The first pair from the new bank entered the actuator four cycles
      // before the commit was accepted
      first_new = set.cycle - 4;
      wait_until(first_new + frame + LAT_TO_DAC + CHECK_AFTER + 4);
      opening = first_new;
      while (!meter.on_edge(opening) && opening < first_new + frame + 1) opening++;
      offset = opening - first_new;
      info($sformatf(
           "commit %0d accepted in cycle %0d, %0d cycles before the on-edge",
           next_commit,
           set.cycle,
           offset
           ));
      if (offset <= GAP) in_gap_hits++;
      else if (offset <= GAP + CHECK_BEFORE) before_gap_hits++;
      if (offset <= GAP + CHECK_BEFORE) check_edge(opening, first_new, set);

      // The next commit lands where the trigger moves it, because the
      // iteration takes nearly the same number of cycles every time
      adapt_read(dr_adapt_map::ITER_CYCLES, iteration_cycles);
      info($sformatf("ITER_CYCLES %0d", iteration_cycles));
      wanted = in_gap_hits == 0 ? IN_GAP : BEFORE_GAP;
      move   = ((offset - wanted) % frame + frame) % frame;
      if (move > frame / 2) move -= frame;
      length = 1 << length_log2;
      latest = frame - GAP - 8 - 16 - (length / 2 + loop_delay / 2 + 1);
      if (longint'(trigger) + move > latest) move -= frame;
      if (longint'(trigger) + move < 0) move += frame;
      if (longint'(trigger) + move >= 0 && longint'(trigger) + move <= latest)
        trigger = int'(longint'(trigger) + move);
      else begin
        // Out of reach with this capture length, so the next commit just
        // measures the other one
        length_log2 = length_log2 == 10 ? 11 : 10;
        adapt_write(dr_adapt_map::CAP_LENGTH, length_log2);
      end
      adapt_write(dr_adapt_map::CAP_TRIGGER, trigger);
      info($sformatf("next capture: trigger %0d, length %0d", trigger, 1 << length_log2));
    end

    info($sformatf(
         "commits in the gap %0d, just before it %0d, on-edges with stale taps %0d, DAC samples compared %0d",
         in_gap_hits,
         before_gap_hits,
         stale_edges,
         compared
         ));
    check(in_gap_hits > 0, "no loop commit landed in a gap");
    check(before_gap_hits > 0, "no loop commit landed just before a gap");
    check(stale_edges > 0, "no checked on-edge had signal in the cycles before its gap");
    poll_paths();
    check(iterations[OTHER] > 0, "the other path did not adapt");
  endtask
endclass

// Path 4 of two adapting paths goes silent after convergence. Its captures
// fail the power floor and change nothing on the path, while path 1 goes on
// adapting. Then one capture of path 4 starts loaded and ends silent,
// with a mean above the floor and its last quarter below it.
class dr_adapt_floor_p8_test extends dr_adapt_eight_base;
  localparam int TARGET = 4;
  localparam longint SILENT_CYCLES = 60_000;

  bit [31:0] saved[DR_MAX_CARRIERS][$];
  longint source_to_tap;

  function new();
    super.new();
    adapting = 8'(1 << 1 | 1 << TARGET);

    // Leaves time to silence the carriers for the middle of a capture
    trigger  = 512;
  endfunction

  function void silence(bit on);
    for (int c = 0; c < env.carriers; c++) begin
      bit [31:0] samples[$];
      samples = saved[c];
      if (on) foreach (samples[n]) samples[n] = 0;
      env.sources[TARGET][c].set_samples(samples);
    end
  endfunction

  function real tap_power(longint cycle);
    dr_pair_t pair;
    real power;
    pair  = meter.reference_at(cycle);
    power = 0.0;
    for (int lane = 0; lane < DR_LANES; lane++)
    power += real'(pair.lane[lane].i) * real'(pair.lane[lane].i) +
        real'(pair.lane[lane].q) * real'(pair.lane[lane].q);
    return power;
  endfunction

  // Mean reference power of samples first to first + count - 1 in the power
  // code, truncated
  function longint mean_power(longint first_cycle, longint cycles);
    real sum;
    sum = 0.0;
    for (longint c = first_cycle; c < first_cycle + cycles; c++) sum += tap_power(c);
    return longint'($floor(sum / real'(2 * cycles)));
  endfunction

  virtual task run();
    bit [31:0] status;
    bit [31:0] value;
    bit [31:0] nmse_before;
    bit [31:0] ref_gain_before;
    bit [31:0] adapt_status_before;
    longint others_before[DR_MAX_PATHS];
    longint silenced_at;
    longint diverged;
    longint rejected;
    longint failed;
    int commits;
    bit active;
    bit straddled;

    configure_paths();
    meter.reference_path = TARGET;
    for (int c = 0; c < env.carriers; c++) saved[c] = env.sources[TARGET][c].samples;
    start_paths();
    start_loop(adapting);
    wait_all_iterations(adapting, 3, 300_000);

    // Silence right after a commit of the path
    wait_commit(TARGET, adapt.commit_count(TARGET) + 1, 200_000);
    silence(1);
    silenced_at = env.sys.cycle;
    commits = adapt.commit_count(TARGET);
    active = model.path[TARGET].dpd.active_bank;
    poll_paths();
    path_read(dr_adapt_map::PATH_NMSE, TARGET, nmse_before);
    path_read(dr_adapt_map::PATH_REF_GAIN, TARGET, ref_gain_before);
    path_read(dr_adapt_map::PATH_ADAPT_STATUS, TARGET, adapt_status_before);
    diverged = divergences[TARGET];
    rejected = rejects[TARGET];
    failed   = solve_fails[TARGET];
    foreach (others_before[p]) others_before[p] = iterations[p];
    run_cycles(SILENT_CYCLES);
    poll_paths();

    // Nothing on the path moved
    check(rejects[TARGET] > rejected, "no capture rejected while path 4 was silent");
    adapt_read(dr_adapt_map::ADAPT_LAST_REJECT, value);
    check_equal(value[2:0], DR_CAP_LOW_POWER, "ADAPT_LAST_REJECT status");
    check_equal(value[6:4], TARGET, "ADAPT_LAST_REJECT path");
    check(irq_event(dr_adapt_map::EVENT_CAP_REJECTED), "no capture-rejected interrupt");
    check(adapt.commit_count(TARGET) == commits, "a commit on the silent path");
    check(model.path[TARGET].dpd.active_bank == active,
          "the active bank of the silent path changed");
    check(divergences[TARGET] == diverged, "a divergence on the silent path");
    check(solve_fails[TARGET] == failed, "a solve on the silent path");
    path_read(dr_adapt_map::PATH_NMSE, TARGET, value);
    check_equal(value, nmse_before, "PATH_NMSE of the silent path");
    path_read(dr_adapt_map::PATH_REF_GAIN, TARGET, value);
    check_equal(value, ref_gain_before, "PATH_REF_GAIN of the silent path");
    path_read(dr_adapt_map::PATH_ADAPT_STATUS, TARGET, value);
    check_equal(value[2:0], adapt_status_before[2:0], "PATH_ADAPT_STATUS of the silent path");
    for (int p = 0; p < env.paths; p++)
      if (adapting[p] && p != TARGET)
        check(iterations[p] > others_before[p], $sformatf(
              "path %0d did not adapt while path 4 was silent", p));
    info($sformatf(
         "silent path: %0d captures rejected, path 1: %0d iterations",
         rejects[TARGET] - rejected,
         iterations[1] - others_before[1]
         ));

    // Delay from the carrier sources to the actuator input, from the last
    // loaded cycle at the tap
    source_to_tap = 0;
    for (longint c = silenced_at; c < silenced_at + 4000; c++)
      if (tap_power(c) > 0.0) source_to_tap = c - silenced_at;
    info($sformatf("carriers reach the actuator input %0d cycles after the source", source_to_tap));
    check(source_to_tap > 0 && source_to_tap < 4000,
          "the silence never reached the actuator input");

    // Carriers back, then a capture whose second half is silent
    silence(0);
    wait_all_iterations(8'(1 << TARGET), iterations[TARGET] + 1, 200_000);
    straddled = 0;
    for (int attempt = 0; attempt < 20 && !straddled; attempt++) begin
      int k;
      longint start;
      longint length;
      longint quarters[4];
      longint whole;
      longint rejected_before;
      bit armed;
      k = frame_after(env.sys.cycle + 1100);
      wait_until(frame_start(k) - 1000);
      poll_paths();
      rejected_before = rejects[TARGET];

      // The window opens at the tap LAT_TO_DAC cycles before the strobe
      length = 1 << length_log2;
      start  = frame_start(k) - LAT_TO_DAC + 8 + trigger;

      // Every visit arms at the same frame position, so the status is read
      // until shortly before the capture would start
      armed = 0;
      while (!armed && longint'(env.sys.cycle) < start - 64) begin
        read_status(status);
        armed = status[0] && status[3:1] == TARGET && status[6:4] == dr_adapt_map::PHASE_CAPTURE;
      end
      if (!armed) begin
        wait_until(frame_start(k) + 16);
        continue;
      end
      wait_until(start + length / 4 - source_to_tap);
      silence(1);
      wait_until(start + length + 600);
      silence(0);
      for (int q = 0; q < 4; q++) quarters[q] = mean_power(start + q * length / 8, length / 8);
      whole = mean_power(start, length / 2);
      info($sformatf(
           "straddling capture from cycle %0d: mean power %0d, quarters %0d %0d %0d %0d, floor %0d",
           start,
           whole,
           quarters[0],
           quarters[1],
           quarters[2],
           quarters[3],
           power_floor
           ));
      straddled = whole >= power_floor && quarters[0] >= power_floor && quarters[3] < power_floor;
      if (!straddled) continue;

      // An empty quarter rejects the capture, however loaded the rest is
      run_cycles(300);
      poll_paths();
      read_status(status);
      check(rejects[TARGET] > rejected_before, $sformatf(
            "the capture with an empty last quarter was accepted, ADAPT_STATUS 0x%08h", status));
      adapt_read(dr_adapt_map::ADAPT_LAST_REJECT, value);
      check_equal(value[2:0], DR_CAP_LOW_POWER, "ADAPT_LAST_REJECT after the straddling capture");
      check_equal(value[6:4], TARGET, "ADAPT_LAST_REJECT path after the straddling capture");
    end
    check(straddled, "no capture of path 4 straddled the start of the silence");
    wait_all_iterations(8'(1 << TARGET), iterations[TARGET] + 1, 200_000);
  endtask
endclass
