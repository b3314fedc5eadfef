// Beats at the ports of dr_solve, filled by dr_adapt_solve_probe. One record
// per DR_SOLVE_RUN, holding the entry beats ahead of it and the response.
class dr_adapt_solve_log;
  typedef struct {
    longint cycle;
    int     size;
    int     matrix_beats;
    int     matrix_entries;
    int     vector_beats;
    int     misplaced;
    int     response_beats;
    bit     failed;
    bit     last_seen;
  } solve_t;

  static int probes = 0;
  static solve_t solves[$];
  static int stray_responses = 0;

  // Entries since the last run
  static int matrix_beats = 0;
  static int vector_beats = 0;
  static int misplaced = 0;
  static bit matrix_seen[int];

  static function void request(longint cycle, int op, int row, int col, int size);
    solve_t record;
    case (op)
      0: begin
        matrix_beats++;
        if (row < col) misplaced++;
        matrix_seen[64*row+col] = 1;
      end
      1: begin
        vector_beats++;
        if (col != 0) misplaced++;
      end
      2: begin
        record = '{
            cycle: cycle,
            size: size,
            matrix_beats: matrix_beats,
            matrix_entries: matrix_seen.num(),
            vector_beats: vector_beats,
            misplaced: misplaced,
            response_beats: 0,
            failed: 0,
            last_seen: 0
        };
        solves.push_back(record);
        matrix_beats = 0;
        vector_beats = 0;
        misplaced = 0;
        matrix_seen.delete();
      end
      default: misplaced++;
    endcase
  endfunction

  static function void response(longint cycle, int index, bit last, bit failed, bit overflow);
    if (solves.size() == 0 || solves[$].last_seen) begin
      stray_responses++;
      return;
    end
    if (index != solves[$].response_beats && !failed && !overflow) solves[$].misplaced++;
    solves[$].response_beats++;
    if (failed || overflow) solves[$].failed = 1;
    if (last) solves[$].last_seen = 1;
  endfunction
endclass

// Capture length codes and branch orders that the engine clamps. The first
// visit captures with a code below 10 and a basis whose orders add up to more
// than 32, the second with a code above 13 and a legal basis. Each visit
// checks the register read-back, the sets the loop commits, the captured
// stretch in both buffers, the capture time, and the size, entries and beats
// of the solve.
class dr_adapt_engine_clamp_test extends dr_adapt_test_base;
  localparam int unsigned TAIL = 16;
  localparam longint VISIT_CYCLES = 1_200_000;

  virtual task run();
    dr_rand_engine engine;

    if (dr_adapt_solve_log::probes != 1)
      dr_report::error($sformatf("%0d solver probes bound, expected 1",
                                 dr_adapt_solve_log::probes));
    configure_transmit(path);
    engine = draw_clamped(0, 9, 1);
    write_settings(engine);
    start_transmit();
    adapt.reference_path = path;
    visit(engine, 10);

    engine = draw_clamped(14, 15, 0);
    write_settings(engine);
    visit(engine, 13);

    check(dr_adapt_solve_log::stray_responses == 0, $sformatf(
          "%0d solver responses without a run", dr_adapt_solve_log::stray_responses));
  endtask

  // Test settings with the capture code in [low, high] and, if basis_out is
  // set, orders that add up to more than 32. Branch 0 stays on with delays 0
  // and order 1 or more, so that the identity set transmits.
  function dr_rand_engine draw_clamped(int unsigned low, int unsigned high, bit basis_out);
    dr_rand_engine engine;
    int unsigned mu_value;
    int unsigned target_value;
    int unsigned ceiling_value;
    int unsigned margin_value;
    mu_value = dr_rand_engine::to_ppm(step_size);
    target_value = dr_rand_engine::to_ppb(nmse_target);
    ceiling_value = dr_rand_engine::to_ppb(nmse_ceiling);
    margin_value = dr_rand_engine::to_ppm(nmse_margin);
    engine = new(basis_out ? "engine, clamped capture and orders" : "engine, clamped capture");
    engine.draw_clamped(1, basis_out);
    engine.require(engine.randomize() with {
      capture_log2 inside {[low : high]};
      trigger_offset == trigger;
      loop_delay == local::loop_delay;
      power_floor == local::power_floor;
      retries == local::retries;
      settle == local::settle;
      converge_count == local::converge_count;
      track_interval == local::track_interval;
      mu_ppm == mu_value;
      target_ppb == target_value;
      ceiling_ppb == ceiling_value;
      margin_ppm == margin_value;
      branch_enable[0] == 1;
      orders[3:0] != 0;
      sample_delays[3:0] == 0;
      bin_delays[3:0] == 0;
      !basis_out -> coefficients inside {[1 : 4]};
    });
    engine.print();
    return engine;
  endfunction

  task write_settings(dr_rand_engine engine);
    bit [31:0] value;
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
    write_engine_basis(path, engine);

    // The registers hold the codes as written, the clamp is in the engine
    adapt_read(dr_adapt_map::CAP_LENGTH, value);
    check_equal(value, engine.capture_log2, "CAP_LENGTH read-back");
    path_read(dr_adapt_map::ADAPT_ORDER, path, value);
    check_equal(value, engine.orders, "ADAPT_ORDER read-back");
    path_read(dr_adapt_map::ADAPT_BRANCH, path, value);
    check_equal(value, engine.branch_enable, "ADAPT_BRANCH read-back");
  endtask

  // One visit on the path with the settings just written, stopped after its
  // capture, so the buffers keep that capture
  task visit(dr_rand_engine engine, int unsigned length_log2);
    int unsigned length;
    int unsigned slots;
    int first_change;
    int first_solve;
    int first_commit;
    bit [31:0] reference_words[$];
    bit [31:0] observation_words[$];
    longint reference_at;

    length = 1 << length_log2;
    slots = engine.coefficients > DR_COEFF_MAX ? DR_COEFF_MAX : engine.coefficients;
    first_change = dr_phase_log::changes.size();
    first_solve = dr_adapt_solve_log::solves.size();
    first_commit = adapt.commit_count(path);
    info($sformatf("CAP_LENGTH %0d, expected %0d samples, orders add up to %0d, expected %0d slots",
                   engine.capture_log2, length, engine.coefficients, slots));
    start_loop(8'(1 << path));

    // The housekeeping load is committed before the capture is armed
    wait_capture_phase(VISIT_CYCLES);
    run_cycles(100);
    check_commits(first_commit, engine.branch_enable);

    wait_phase_past_capture(VISIT_CYCLES);
    stop_loop();
    wait_idle_loop(VISIT_CYCLES);

    // Length captured: a stretch of N samples in both buffers
    check_buffers(length, reference_words, observation_words, reference_at);
    if (reference_at >= 0) begin
      if (length < env.cfg.capture_depth) check_tail(length, reference_at);
      capture_time(first_change, length, reference_at);
    end

    check_solve(first_solve, slots);
  endtask

  task wait_capture_phase(longint max_cycles);
    bit [31:0] status;
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    do begin
      run_cycles(50);
      adapt_read(dr_adapt_map::ADAPT_STATUS, status);
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf("no capture armed within %0d cycles", max_cycles));
        return;
      end
    end while (status[6:4] != dr_adapt_map::PHASE_CAPTURE);
  endtask

  // Every set the loop has committed in the visit enables the branches of
  // the basis, each with all 128 bins written, also a branch of order zero
  // or one whose slots were all dropped
  function void check_commits(int first_commit, bit [7:0] branches);
    check(adapt.commit_count(path) > first_commit, "the loop committed no set in the visit");
    for (int i = first_commit; i < adapt.commit_count(path); i++) begin
      dr_adapt_listener::set_t set;
      set = adapt.commits[path][i];
      check(set.structure.enable == branches, $sformatf(
            "commit in cycle %0d enables branches 0x%02h, the basis has 0x%02h", set.cycle,
            set.structure.enable, branches));
      check((set.unwritten & set.structure.enable) == 0, $sformatf(
            "commit in cycle %0d enables branches 0x%02h whose LUT has bins never written",
            set.cycle, set.unwritten & set.structure.enable));
    end
  endfunction

  // The samples after the first N are not the actuator input that follows
  task check_tail(int unsigned length, longint reference_at);
    dr_axil_item items[$];
    int unsigned continued;
    for (int n = 0; n < TAIL; n++)
      items.push_back(env.axil.post_read(dr_adapt_map::REF_BUFFER + 18'(4 * (length + n))));
    env.axil.wait_idle();
    continued = 0;
    foreach (items[n]) begin
      longint index;
      dr_pair_t pair;
      index = reference_at + length + n;
      pair  = adapt.reference_at(index / 2);
      check(items[n].resp == OKAY, $sformatf("reference buffer sample %0d answers %s", length + n,
                                             resp_name(items[n].resp)));
      if (items[n].data == 32'(pair.lane[index%2])) continued++;
    end
    check(continued < TAIL, $sformatf(
          "reference samples %0d to %0d continue the capture, more than %0d samples were taken",
          length, length + TAIL - 1, length));
  endtask

  // The capture response moves the loop from capture to alignment. The last
  // sample is in S + ceil(D / 2) + N / 2 - 1, where S is the cycle of the
  // first reference sample.
  function void capture_time(int first_change, int unsigned length, longint reference_at);
    longint capture_end;
    longint span;
    longint nominal;
    capture_end = -1;
    for (int i = first_change + 1; i < dr_phase_log::changes.size(); i++)
    if (dr_phase_log::changes[i].value == dr_adapt_map::PHASE_CAPTURE + 1 &&
        dr_phase_log::changes[i-1].value == dr_adapt_map::PHASE_CAPTURE)
      capture_end = dr_phase_log::changes[i].cycle;
    check(dr_phase_log::probes == 1 && capture_end >= 0,
          "no change from capture to alignment in the phase record");
    if (capture_end < 0) return;
    span = capture_end - reference_at / 2;
    nominal = (loop_delay + 1) / 2 + length / 2 - 1;
    info($sformatf("capture of %0d samples: first reference sample in cycle %0d, alignment from cycle %0d, %0d cycles, last sample after %0d",
                   length, reference_at / 2, capture_end, span, nominal));
    check(span >= nominal && span <= nominal + 64, $sformatf(
          "alignment starts %0d cycles after the first captured sample, the last sample of %0d is at %0d",
          span, length, nominal));
  endfunction

  // Exactly one solve in the visit, of the clamped size, with the entries of
  // that size and, unless it failed, one beat per slot
  function void check_solve(int first_solve, int unsigned slots);
    dr_adapt_solve_log::solve_t record;
    check(dr_adapt_solve_log::solves.size() == first_solve + 1, $sformatf(
          "%0d solves in the visit, expected 1", dr_adapt_solve_log::solves.size() - first_solve));
    if (dr_adapt_solve_log::solves.size() != first_solve + 1) return;
    record = dr_adapt_solve_log::solves[first_solve];
    info($sformatf("solve in cycle %0d: size %0d, %0d matrix beats (%0d entries), %0d vector beats, %0d response beats%s",
                   record.cycle, record.size, record.matrix_beats, record.matrix_entries,
                   record.vector_beats, record.response_beats, record.failed ? ", failed" : ""));
    check(record.size == slots, $sformatf("solve of size %0d, expected %0d", record.size, slots));
    check(record.matrix_beats == slots * (slots + 1) / 2 &&
              record.matrix_entries == slots * (slots + 1) / 2,
          $sformatf("%0d matrix beats on %0d entries, expected %0d", record.matrix_beats,
                    record.matrix_entries, slots * (slots + 1) / 2));
    check(record.vector_beats == slots, $sformatf("%0d vector beats, expected %0d",
                                                 record.vector_beats, slots));
    check(record.misplaced == 0, $sformatf("%0d beats out of place", record.misplaced));
    check(record.last_seen, "the solve gave no last beat");
    if (!record.failed)
      check(record.response_beats == slots, $sformatf("%0d response beats, expected %0d",
                                                     record.response_beats, slots));
  endfunction
endclass
