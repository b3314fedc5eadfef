// Corner cases of the loop, on 16 coefficients and 2,048-sample captures

// Overrange in the middle of a capture
class dr_adapt_overrange_test extends dr_adapt_test_base;
  localparam longint BURST_START = 700;
  localparam longint BURST_CYCLES = 64;

  function new();
    super.new();
    small_basis();
  endfunction

  task wait_phase(int unsigned phase, longint max_cycles);
    bit [31:0] status;
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    do begin
      run_cycles(100);
      adapt_read(dr_adapt_map::ADAPT_STATUS, status);
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf("loop never in phase %0d within %0d cycles", phase, max_cycles));
        return;
      end
    end while (status[6:4] != phase);
  endtask

  virtual task run();
    bit [31:0] value;
    longint done;

    configure_transmit(path);
    configure_engine(path);
    start_transmit();
    start_loop(8'(1 << path));
    wait_commit(path, 1, 400_000);

    // The burst goes into the middle of the first window whose capture can
    // still be ahead, until a capture has been rejected
    for (int attempt = 0; attempt < 3 && rejects[path] == 0; attempt++) begin
      longint start;
      wait_phase(dr_adapt_map::PHASE_CAPTURE, 1_500_000);
      start = next_window_start(20 - BURST_START);
      wait_until(start + BURST_START);
      env.obs.overrange_level = 0.0;
      run_cycles(BURST_CYCLES);
      env.obs.overrange_level = 1.0;
      run_cycles(frame);
      poll_counters(path);
    end
    check(rejects[path] > 0, "no capture was rejected");
    adapt_read(dr_adapt_map::ADAPT_LAST_REJECT, value);
    check_equal(value[2:0], DR_CAP_OVERRANGE, "ADAPT_LAST_REJECT status");
    check_equal(value[6:4], path, "ADAPT_LAST_REJECT path");
    check(irq_event(dr_adapt_map::EVENT_CAP_REJECTED), "no capture-rejected interrupt");
    check(events[dr_adapt_map::EVENT_CAP_REJECTED] >= rejects[path],
          "CNT_EVENT of rejected captures below CNT_CAP_REJECT");

    // The retry succeeds and the iteration completes
    done = iterations[path];
    wait_iterations(path, done + 1, 1_200_000);
    check(!irq_event(dr_adapt_map::EVENT_RETRIES_EXHAUSTED), "retries were exhausted");
    check(divergences[path] == 0, $sformatf("%0d divergences", divergences[path]));
  endtask
endclass

// Carriers at -36 dB put nearly every sample in bin 0, so the basis powers
// collapse and the Gram matrix is singular to the pivot floor
class dr_adapt_low_drive_test extends dr_adapt_test_base;
  function new();
    super.new();
    small_basis();
    carrier_gain_shift = 6;
    power_floor = 0;

    // The regularization lifts every pivot by rho times the mean diagonal,
    // so the floor must sit above rho for a vanished column to fail
    pivot_floor = 1.0e-4;
  endfunction

  virtual task run();
    configure_transmit(path);
    configure_engine(path);
    start_transmit();
    start_loop(8'(1 << path));
    wait_commit(path, 1, 400_000);
    begin
      longint deadline;
      deadline = env.sys.cycle + 2_000_000;
      while (solve_fails[path] < 2 && longint'(env.sys.cycle) < deadline) begin
        run_cycles(5000);
        poll_counters(path);
      end
    end
    check(solve_fails[path] >= 2, $sformatf("%0d failed solves", solve_fails[path]));
    check(irq_event(dr_adapt_map::EVENT_SOLVE_FAILED), "no solve-failed interrupt");
    check(events[dr_adapt_map::EVENT_SOLVE_FAILED] >= solve_fails[path],
          "CNT_EVENT of failed solves below CNT_SOLVE_FAIL");
    check(iterations[path] == 0, $sformatf("%0d iterations completed", iterations[path]));
    check(adapt.commit_count(path) == 1, $sformatf(
          "%0d commits, only the identity set was expected", adapt.commit_count(path)));
  endtask
endclass

// The amplifier drifts after convergence and the loop follows it. The drift
// must make the last good set measure worse than its own record by more
// than the margin, so that the rule for judging the last good set is used.
class dr_adapt_drift_test extends dr_adapt_test_base;
  localparam int unsigned SETTLE_ITERATIONS = 4;
  localparam int unsigned DRIFT_ITERATIONS = 6;
  localparam longint POLL_CYCLES = 1000;

  // One judgement per change of PATH_NMSE, with what the polls counted
  // until the next one
  typedef struct {
    longint cycle;
    real    nmse;
    longint updates;
    longint divergences;
    longint rollbacks;
    longint reloads;
  } judgement_t;

  judgement_t judgements  [$];
  bit         watching;
  bit         watch_done;
  longint     drift_cycle;

  function new();
    super.new();
    small_basis();
  endfunction

  // The only task that reads registers while it runs. A rollback commit
  // leaves the active set no newer than the last good one until the next
  // visit has solved, which is many polls later.
  local task watch_judgements();
    bit [31:0] nmse_bits;
    bit [31:0] last_bits;
    bit [31:0] status;
    longint    updates;
    longint    diverged;
    longint    rolled;
    longint    reloaded;
    path_read(dr_adapt_map::PATH_NMSE, path, last_bits);
    while (watching) begin
      run_cycles(POLL_CYCLES);
      updates  = iterations[path];
      diverged = divergences[path];
      rolled   = events[dr_adapt_map::EVENT_ROLLED_BACK];
      reloaded = events[dr_adapt_map::EVENT_IDENTITY];
      poll_counters(path);
      path_read(dr_adapt_map::PATH_NMSE, path, nmse_bits);
      if (nmse_bits != last_bits) begin
        judgement_t judged;
        judged = '{longint'(env.sys.cycle), dr_adapt_map::from_float(nmse_bits), 0, 0, 0, 0};
        judgements.push_back(judged);
        last_bits = nmse_bits;
      end
      updates  = iterations[path] - updates;
      diverged = divergences[path] - diverged;
      rolled   = events[dr_adapt_map::EVENT_ROLLED_BACK] - rolled;
      reloaded = events[dr_adapt_map::EVENT_IDENTITY] - reloaded;
      if (updates + diverged + rolled + reloaded == 0) continue;
      if (judgements.size() == 0) begin
        dr_report::error("loop events counted before PATH_NMSE showed a judgement");
        continue;
      end
      judgements[$].updates += updates;
      judgements[$].divergences += diverged;
      judgements[$].rollbacks += rolled;
      judgements[$].reloads += reloaded;
      if (rolled > 0) begin
        path_read(dr_adapt_map::PATH_ADAPT_STATUS, path, status);
        check(!status[2], $sformatf(
              "PATH_ADAPT_STATUS 0x%08h shows a newer set right after a rollback", status));
      end
    end
    watch_done = 1;
  endtask

  task wait_updates(longint count, longint max_cycles);
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    while (iterations[path] < count) begin
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf(
                         "path %0d: %0d of %0d iterations within %0d cycles",
                         path,
                         iterations[path],
                         count,
                         max_cycles
                         ));
        return;
      end
      run_cycles(POLL_CYCLES);
    end
  endtask

  // Follows the judgement table through the judgements seen, keeping the
  // recorded NMSE of the last good set and whether the active set is newer,
  // and finds the first judgement after the drift of the last good set
  // itself that measured worse than its record by more than the margin
  function void check_judgements();
    real record;
    bit newer;
    int fault;
    longint rollbacks;
    record = 3.4e38;
    newer = 0;
    fault = -1;
    rollbacks = 0;
    foreach (judgements[j]) begin
      judgement_t judged;
      bit after_drift;
      string drift_note;
      string set_name;
      judged = judgements[j];
      after_drift = judged.cycle > drift_cycle;

      // Strings and not a conditional of literals, which Verilator pads
      // to the longer literal
      drift_note = "";
      if (after_drift) drift_note = " after the drift";
      set_name = "last good";
      if (newer) set_name = "newer";
      info($sformatf(
           "judgement in cycle %0d%s: NMSE %.2f dB, %s set, record %.2f dB, %0d updates, %0d rollbacks, %0d identity reloads",
           judged.cycle,
           drift_note,
           dr_adapt_map::to_db(
               judged.nmse
           ),
           set_name,
           dr_adapt_map::to_db(
               record
           ),
           judged.updates,
           judged.rollbacks,
           judged.reloads
           ));
      check(judged.divergences == judged.rollbacks, $sformatf(
            "judgement in cycle %0d: %0d divergences against %0d rollbacks",
            judged.cycle,
            judged.divergences,
            judged.rollbacks
            ));
      if (after_drift) rollbacks += judged.rollbacks;
      if (after_drift && fault < 0 && !newer && judged.nmse > nmse_margin * record) fault = j;
      if (judged.rollbacks > 0) begin
        newer = 0;
      end else begin
        record = judged.nmse;
        newer  = judged.reloads == 0 && judged.updates > 0;
      end
    end

    check(fault >= 0, $sformatf(
          "after the drift the last good set never measured worse than %.1f times its record",
          nmse_margin
          ));
    check(rollbacks <= 1, $sformatf("%0d rollbacks after the drift", rollbacks));
    if (fault < 0) return;
    info($sformatf(
         "last good set judged worse than its record in cycle %0d", judgements[fault].cycle));
    check(judgements[fault].rollbacks == 0 && judgements[fault].reloads == 0, $sformatf(
          "the last good set was rolled back or replaced by the identity set in cycle %0d",
          judgements[fault].cycle
          ));
    check(judgements[fault].updates > 0, $sformatf(
          "no update followed the judgement of the last good set in cycle %0d",
          judgements[fault].cycle
          ));
    check(judgements[$].nmse < nmse_target, $sformatf(
          "the last judgement measured %.2f dB, NMSE_TARGET is %.2f dB",
          dr_adapt_map::to_db(
              judgements[$].nmse
          ),
          dr_adapt_map::to_db(
              nmse_target
          )
          ));
  endfunction

  virtual task run();
    dr_pa_model amplifier;

    configure_transmit(path);
    configure_engine(path);
    start_transmit();
    watching   = 1;
    watch_done = 0;
    fork
      watch_judgements();
    join_none
    start_loop(8'(1 << path));
    wait_updates(SETTLE_ITERATIONS, 1_000_000 * SETTLE_ITERATIONS);
    dump_window("before");

    // More compression and phase shift, and a different input filter
    amplifier = env.obs.amplifiers[path];
    amplifier.am_am_beta += 0.2;
    amplifier.am_pm_alpha += 0.1;
    amplifier.input_taps[1] = dr_complex(0.14, -0.02);
    drift_cycle = env.sys.cycle;
    info("amplifier drifted");

    wait_updates(iterations[path] + DRIFT_ITERATIONS, 1_000_000 * DRIFT_ITERATIONS);
    dump_window("after");
    watching = 0;
    while (!watch_done) run_cycles(100);
    check_judgements();
    check(!irq_event(dr_adapt_map::EVENT_IDENTITY), "the identity set was reloaded");
  endtask
endclass

// Twenty iterations after convergence on 1,024-sample captures and eight
// coefficients. The gain from the actuator input to the amplifier output
// must hold within 0.1 dB.
class dr_adapt_long_test extends dr_adapt_test_base;
  localparam int unsigned CONVERGE_ITERATIONS = 4;
  localparam int unsigned HELD_ITERATIONS = 20;
  localparam real LIMIT_DB = 0.1;

  function new();
    super.new();
    frame = 8192;
    window_stop = 7680;
    branch_enable = 8'h07;
    sample_delays = 32'h0000_0010;
    bin_delays = 32'h0000_0110;
    orders = 32'h0000_0224;
    length_log2 = 10;
    track_interval = 2000;
    cycle_limit = 8_000_000;
  endfunction

  // Amplifier output power over actuator input power in one window interior
  task window_gain(output real gain_db);
    longint start;
    longint stop;
    real output_before;
    real input_energy;
    start = next_window_start(16) + SET_TO_DAC;
    stop  = start + window_stop - 4 * SET_TO_DAC;
    wait_until(start);
    output_before = env.obs.output_energy[path];
    wait_until(stop + 2);
    input_energy = 0.0;
    for (longint cycle = start; cycle < stop; cycle++) begin
      dr_pair_t pair;
      pair = adapt.reference_at(cycle - DR_LAT_DPD - DR_LAT_TXOUT);
      for (int lane = 0; lane < DR_LANES; lane++) begin
        real i;
        real q;
        i = real'(pair.lane[lane].i);
        q = real'(pair.lane[lane].q);
        input_energy += i * i + q * q;
      end
    end
    input_energy /= 1073741824.0;
    gain_db = dr_adapt_map::to_db((env.obs.output_energy[path] - output_before) / input_energy);
  endtask

  // Like wait_iterations, and logs every judged NMSE with the divergence
  // count, so a rollback can be told from the spread between captures
  task wait_judged(longint count, longint max_cycles);
    bit [31:0] nmse_bits;
    bit [31:0] last_bits;
    longint deadline;
    deadline  = env.sys.cycle + max_cycles;
    last_bits = '0;
    while (iterations[path] < count) begin
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf(
                         "path %0d: %0d of %0d iterations within %0d cycles",
                         path,
                         iterations[path],
                         count,
                         max_cycles
                         ));
        return;
      end
      run_cycles(1000);
      poll_counters(path);
      path_read(dr_adapt_map::PATH_NMSE, path, nmse_bits);
      if (nmse_bits != last_bits)
        info($sformatf(
             "judged NMSE %.2f dB, iterations %0d, divergences %0d",
             path_nmse_db(
                 nmse_bits
             ),
             iterations[path],
             divergences[path]
             ));
      last_bits = nmse_bits;
    end
  endtask

  virtual task run();
    real reference_db;
    real gain_db;
    real change;
    real worst;
    configure_transmit(path);
    configure_engine(path);
    start_transmit();
    adapt.reference_path = path;
    start_loop(8'(1 << path));
    wait_judged(CONVERGE_ITERATIONS, 1_000_000 * CONVERGE_ITERATIONS);
    window_gain(reference_db);
    info($sformatf("gain after %0d iterations %.3f dB", iterations[path], reference_db));
    worst = 0.0;
    for (int k = 1; k <= HELD_ITERATIONS; k++) begin
      wait_judged(CONVERGE_ITERATIONS + k, 500_000);
      window_gain(gain_db);
      info($sformatf("gain after %0d iterations %.3f dB", iterations[path], gain_db));
      change = gain_db - reference_db;
      if (change * change > worst * worst) worst = change;
    end
    info($sformatf("largest gain change %.3f dB", worst));
    check(worst <= LIMIT_DB && worst >= -LIMIT_DB, $sformatf(
          "gain moved by %.3f dB after convergence, limit %.1f dB", worst, LIMIT_DB));
    check(iterations[path] >= CONVERGE_ITERATIONS + HELD_ITERATIONS, "too few iterations");
    check(divergences[path] == 0, $sformatf("%0d divergences", divergences[path]));
  endtask
endclass

// A structure change while the loop runs. The first update with the new
// structure is written out with its capture for dv/py/adapt.py lstsq.
class dr_adapt_structure_test extends dr_adapt_test_base;
  function new();
    super.new();
    small_basis();
    cycle_limit = 4_000_000;
  endfunction

  // Waits for the first commit from commits_before on with the branch
  // enables of wanted, which is the remapped set, and returns its index
  task wait_remap(int commits_before, dr_dpd_struct_t wanted, longint max_cycles,
                  output int remapped);
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    remapped = -1;
    while (remapped < 0 && longint'(env.sys.cycle) <= deadline) begin
      run_cycles(8);
      for (int i = commits_before; i < adapt.commit_count(path); i++)
      if (adapt.commits[path][i].structure.enable == wanted.enable) begin
        remapped = i;
        break;
      end
    end
    check(remapped >= 0, $sformatf("no commit with the new structure within %0d cycles", max_cycles
          ));
  endtask

  // The capture of the update that followed the remapped set, both sets
  // and the settings of the solve, in the format of adapt_lstsq
  task dump_solve(int remapped);
    bit [31:0] reference_words[$];
    bit [31:0] observation_words[$];
    bit [31:0] gain_bits;
    longint reference_at;
    int file;
    dr_adapt_listener::set_t previous_set;
    dr_adapt_listener::set_t updated_set;

    check_buffers(1 << length_log2, reference_words, observation_words, reference_at);
    check(adapt.commit_count(path) == remapped + 2, $sformatf(
          "a commit on path %0d during the buffer reads", path));
    if (reference_at < 0) return;
    previous_set = adapt.commits[path][remapped];
    updated_set  = adapt.commits[path][remapped+1];
    check(reference_at / 2 > previous_set.cycle && reference_at / 2 < updated_set.cycle, $sformatf(
          "capture at cycle %0d is not between the remapped set at %0d and the update at %0d",
          reference_at / 2,
          previous_set.cycle,
          updated_set.cycle
          ));
    check(previous_set.structure == updated_set.structure,
          "the update has another structure than the remapped set");
    path_read(dr_adapt_map::PATH_REF_GAIN, path, gain_bits);

    file = $fopen({folder, "/lstsq.txt"}, "w");
    if (file == 0) $fatal(1, "cannot write %s/lstsq.txt", folder);
    $fdisplay(file, "step %.17g", dr_adapt_map::from_float(dr_adapt_map::to_float(step_size)));
    $fdisplay(file, "reference_gain %.17g", dr_adapt_map::from_float(gain_bits));
    $fdisplay(file, "rho %.17g", rho);
    $fdisplay(file, "structure %0d %0d %0d %0d", branch_enable, sample_delays, bin_delays, orders);
    $fdisplay(file, "loop_delay %0d", loop_delay);
    for (int k = 0; k < DR_MAX_BRANCHES; k++)
      for (int b = 0; b < 128; b++)
        $fdisplay(
            file,
            "lut %0d %0d %0d %0d %0d %0d",
            k,
            b,
            int'(previous_set.lut[k][b].i),
            int'(previous_set.lut[k][b].q),
            int'(updated_set.lut[k][b].i),
            int'(updated_set.lut[k][b].q)
        );
    foreach (reference_words[n])
      $fdisplay(
          file,
          "pair %0d %0d %0d %0d",
          int'($signed(
              reference_words[n][15:0]
          )),
          int'($signed(
              reference_words[n][31:16]
          )),
          int'($signed(
              observation_words[n][15:0]
          )),
          int'($signed(
              observation_words[n][31:16]
          ))
      );
    $fclose(file);
    info($sformatf("wrote the first solve after the structure change to %s/lstsq.txt", folder));
  endtask

  virtual task run();
    int commits_before;
    int remapped;
    dr_dpd_struct_t wanted;
    bit seen_new;
    bit updating;

    configure_transmit(path);
    configure_engine(path);
    start_transmit();
    adapt.reference_path = path;
    start_loop(8'(1 << path));
    wait_iterations(path, 2, 2_000_000);

    // Branch 3 on with u(n - 2) and r(n - 2), branch 2 moved to r(n - 2)
    branch_enable = 8'h0F;
    sample_delays = 32'h0000_2010;
    bin_delays = 32'h0000_2210;
    orders = 32'h0000_4448;
    commits_before = adapt.commit_count(path);
    write_basis(path);
    wanted = '0;
    wanted.enable = branch_enable;
    for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
      wanted.sample_delay[k] = sample_delays[4*k+:4];
      wanted.bin_delay[k] = bin_delays[4*k+:4];
    end

    // The visit that loads the remapped set goes on to its solve. The loop
    // enable is cleared in its update, so the update still commits and the
    // buffers keep its capture.
    wait_remap(commits_before, wanted, 1_200_000, remapped);
    if (remapped < 0) return;
    wait_phase_past_capture(1_200_000);
    wait_update_phase(600_000, updating);
    if (!updating) return;
    stop_loop();
    wait_commit(path, remapped + 2, 100_000);
    wait_idle_loop(100_000);
    check(adapt.commit_count(path) == remapped + 2, $sformatf(
          "%0d commits on path %0d after the remapped set, one update was expected",
          adapt.commit_count(
              path
          ) - remapped - 1,
          path
          ));
    if (adapt.commit_count(path) != remapped + 2) return;
    dump_solve(remapped);
    start_loop(8'(1 << path));

    poll_counters(path);
    wait_iterations(path, iterations[path] + 2, 2_000_000);
    seen_new = 0;
    for (int i = commits_before; i < adapt.commit_count(path); i++) begin
      dr_dpd_struct_t seen;
      seen = adapt.commits[path][i].structure;
      if (seen.enable == wanted.enable) begin
        seen_new = 1;
        for (int k = 0; k < DR_MAX_BRANCHES; k++)
        if (wanted.enable[k]) begin
          check_equal(seen.sample_delay[k], wanted.sample_delay[k], $sformatf(
                      "sample delay of branch %0d in commit %0d", k, i));
          check_equal(seen.bin_delay[k], wanted.bin_delay[k], $sformatf(
                      "bin delay of branch %0d in commit %0d", k, i));
        end
      end else begin
        check(!seen_new, $sformatf("commit %0d went back to the old structure", i));
      end
    end
    check(seen_new, "no commit with the new structure");
    check(divergences[path] == 0, $sformatf("%0d divergences", divergences[path]));
  endtask
endclass

// A software set committed for the frame strobe while the loop runs
class dr_adapt_pending_test extends dr_adapt_test_base;
  localparam int unsigned HELD_FRAMES = 16;

  function new();
    super.new();
    small_basis();
  endfunction

  virtual task run();
    bit [1:0] resp;
    bit [31:0] value;
    longint requests;
    longint refusals;
    int loop_commits;
    bit bank;
    dr_adapt_listener::set_t loop_set;
    dr_adapt_listener::set_t next_set;

    configure_transmit(path);
    configure_engine(path);
    start_transmit();
    start_loop(8'(1 << path));
    wait_commit(path, 2, 1_500_000);

    // A software write while the loop loads the idle bank is refused
    requests = adapt.port_requests[path];
    reg_write("LUT_ADDR", {19'd0, !model.path[path].dpd.active_bank, 12'd0}, path);
    begin
      longint deadline;
      deadline = env.sys.cycle + 1_500_000;
      while (adapt.port_requests[path] == requests && longint'(env.sys.cycle) < deadline)
      @(posedge env.sys.clk);
    end
    env.axil.write(reg_addr("LUT_DATA", path), 32'h0000_4000, resp);
    check(resp == SLVERR, $sformatf("LUT_DATA during the loop's load answered %s", resp_name(resp)
          ));
    reg_read("DPD_REFUSED", value, path);
    check(value[dr_reg_map::REFUSED_LUT], "DPD_REFUSED.LUT not set");
    reg_write("DPD_REFUSED", value, path);

    // After that commit, a software set waits for a strobe that is held back
    wait_commit(path, 3, 1_500_000);
    loop_commits = adapt.commit_count(path);
    loop_set = adapt.commits[path][loop_commits-1];
    run_cycles(20);
    bank = !model.path[path].dpd.active_bank;
    load_random_set(path, bank, 8'h01, 0, 0);
    dpd_commit(path, bank, 1);
    check(model.path[path].dpd.bank_pending[bank], "software commit not pending");
    requests = adapt.port_requests[path];
    refusals = adapt.port_refusals[path];
    for (int f = 0; f < HELD_FRAMES; f++) begin
      env.strobe.skip_next();
      wait_until(env.strobe.next_strobe() + 1);
    end
    check(adapt.port_requests[path] - requests == adapt.port_refusals[path] - refusals, $sformatf(
          "%0d loop requests accepted while a swap was pending",
          (adapt.port_requests[path] - requests) - (adapt.port_refusals[path] - refusals)
          ));
    check(adapt.commit_count(path) == loop_commits + 1, "a commit while the swap was pending");

    // The strobe swaps in the software set, then the loop puts its own back
    env.strobe.wait_strobe();
    run_cycles(100);
    check(model.path[path].dpd.active_bank == bank, "software bank not active after the strobe");
    check_path_status(path);
    wait_commit(path, loop_commits + 2, 1_500_000);
    if (adapt.commit_count(path) < loop_commits + 2) return;
    next_set = adapt.commits[path][loop_commits+1];
    check(next_set.structure == loop_set.structure,
          "the loop's set came back with another structure");
    for (int k = 0; k < DR_MAX_BRANCHES; k++)
      if (loop_set.structure.enable[k])
        for (int b = 0; b < 128; b++)
          if (next_set.lut[k][b] != loop_set.lut[k][b]) begin
            dr_report::error($sformatf(
                             "branch %0d bin %0d of the restored set is 0x%08h, the loop's set held 0x%08h",
                             k,
                             b,
                             next_set.lut[k][b],
                             loop_set.lut[k][b]
                             ));
            return;
          end
  endtask
endclass

// A near-empty symbol after convergence is rejected by the power floor and
// the converged set stays
class dr_adapt_empty_symbol_test extends dr_adapt_test_base;
  localparam longint SILENT_CYCLES = 150_000;

  function new();
    super.new();
    small_basis();
  endfunction

  virtual task run();
    bit [31:0] saved[DR_MAX_CARRIERS][$];
    bit [31:0] silence[$];
    bit [31:0] value;
    int commits;
    bit active;
    longint diverged;
    longint rejected;

    configure_transmit(path);
    configure_engine(path);
    start_transmit();
    start_loop(8'(1 << path));
    wait_iterations(path, 3, 3_000_000);

    // Silence right after a commit, so the next capture is the first silent one
    wait_commit(path, adapt.commit_count(path) + 1, 1_000_000);
    for (int c = 0; c < env.carriers; c++) begin
      saved[c] = env.sources[path][c].samples;
      silence  = saved[c];
      foreach (silence[n]) silence[n] = 0;
      env.sources[path][c].set_samples(silence);
    end
    commits = adapt.commit_count(path);
    active  = model.path[path].dpd.active_bank;
    poll_counters(path);
    diverged = divergences[path];
    rejected = rejects[path];
    run_cycles(SILENT_CYCLES);
    poll_counters(path);
    check(rejects[path] > rejected, "no capture rejected while the carriers were silent");
    adapt_read(dr_adapt_map::ADAPT_LAST_REJECT, value);
    check_equal(value[2:0], DR_CAP_LOW_POWER, "ADAPT_LAST_REJECT status");
    check(adapt.commit_count(path) == commits, "a commit while the carriers were silent");
    check(model.path[path].dpd.active_bank == active, "the active bank changed");
    check(divergences[path] == diverged, "a divergence while the carriers were silent");

    for (int c = 0; c < env.carriers; c++) env.sources[path][c].set_samples(saved[c]);
    wait_iterations(path, iterations[path] + 1, 1_500_000);
    check(divergences[path] == diverged, "a divergence after the carriers came back");
  endtask
endclass
