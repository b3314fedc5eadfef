// Closed loop on one path, dumped for dv/py/adapt.py

class dr_adapt_closed_loop_test extends dr_adapt_test_base;
  localparam int unsigned ITERATIONS = 4;
  localparam longint ITERATION_TIMEOUT = 1_200_000;

  virtual task run();
    int file;
    bit [31:0] value;

    configure_transmit(path);
    configure_engine(path);
    start_transmit();
    file = $fopen({folder, "/loop.txt"}, "w");
    if (file == 0) $fatal(1, "cannot write %s/loop.txt", folder);
    $fdisplay(file, "coefficients %0d", coefficient_count());
    $fdisplay(file, "capture_samples %0d", 1 << length_log2);

    // The actuator is in bypass until the loop loads its identity set
    dump_window("set0");
    start_loop(8'(1 << path));

    for (int k = 1; k <= ITERATIONS; k++) begin
      wait_iterations(path, k, ITERATION_TIMEOUT);
      if (iterations[path] < k) break;
      adapt_read(dr_adapt_map::ITER_CYCLES, value);
      $fdisplay(file, "iter_cycles %0d %0d", k, value);
      adapt_read(dr_adapt_map::SOLVE_CYCLES, value);
      $fdisplay(file, "solve_cycles %0d %0d", k, value);
      path_read(dr_adapt_map::PATH_NMSE, path, value);
      $fdisplay(file, "path_nmse_db %0d %.2f", k, path_nmse_db(value));
      info($sformatf("iteration %0d: NMSE register %.2f dB", k, path_nmse_db(value)));
      dump_window($sformatf("set%0d", k));
      poll_counters(path);
    end
    $fdisplay(file, "iterations %0d", iterations[path]);
    $fdisplay(file, "divergences %0d", divergences[path]);
    $fclose(file);

    check(iterations[path] >= ITERATIONS, $sformatf(
          "path %0d completed %0d iterations", path, iterations[path]));
    check(divergences[path] == 0, $sformatf("%0d divergences", divergences[path]));
    check(irq_event(dr_adapt_map::EVENT_ITER_DONE), "no iteration-done interrupt");
    check(adapt.lut_writes[path] >= 128 * ITERATIONS, $sformatf(
          "only %0d LUT writes on path %0d", adapt.lut_writes[path], path));
  endtask
endclass

// The update of the second iteration against numpy.linalg.lstsq on the same
// capture, read back over AXI4-Lite
class dr_adapt_lstsq_test extends dr_adapt_test_base;
  localparam int unsigned ITERATION = 2;
  real reference_gain = 1.4;

  virtual task run();
    bit [31:0] reference_words[$];
    bit [31:0] observation_words[$];
    longint reference_at;
    int file;
    int unsigned count;
    bit updating;
    bit [31:0] gain_bits;
    dr_adapt_listener::set_t previous_set;
    dr_adapt_listener::set_t updated_set;

    configure_transmit(path);
    configure_engine(path);
    start_transmit();

    // The reference gain is written after the first TX_GAIN commit
    path_write(dr_adapt_map::PATH_REF_GAIN, path, dr_adapt_map::to_float(reference_gain));
    adapt.reference_path = path;
    start_loop(8'(1 << path));

    // The identity set, then one commit per iteration. The loop enable is
    // cleared once the second iteration has solved, so its update still
    // commits and no later capture overwrites the buffers.
    wait_commit(path, ITERATION, 1_200_000 * ITERATION);
    if (adapt.commit_count(path) < ITERATION) return;
    wait_phase_past_capture(1_200_000);
    wait_update_phase(600_000, updating);
    if (!updating) return;
    stop_loop();
    wait_commit(path, ITERATION + 1, 100_000);
    wait_idle_loop(100_000);
    check(adapt.commit_count(path) == ITERATION + 1, $sformatf(
          "%0d commits on path %0d after the loop was disabled", adapt.commit_count(path), path));
    if (adapt.commit_count(path) != ITERATION + 1) return;

    count = 1 << length_log2;
    check_buffers(count, reference_words, observation_words, reference_at);
    check(adapt.commit_count(path) == ITERATION + 1, $sformatf(
          "a commit on path %0d during the buffer reads", path));
    if (reference_at < 0) return;
    previous_set = adapt.commits[path][ITERATION-1];
    updated_set  = adapt.commits[path][ITERATION];
    check(reference_at / 2 > previous_set.cycle && reference_at / 2 < updated_set.cycle, $sformatf(
          "capture at cycle %0d is not between the commits at %0d and %0d",
          reference_at / 2,
          previous_set.cycle,
          updated_set.cycle
          ));
    check(previous_set.structure == updated_set.structure,
          "the structure changed between the two sets");
    path_read(dr_adapt_map::PATH_REF_GAIN, path, gain_bits);
    check(gain_bits == dr_adapt_map::to_float(reference_gain), $sformatf(
          "PATH_REF_GAIN reads 0x%08h, 0x%08h was written",
          gain_bits,
          dr_adapt_map::to_float(
              reference_gain
          )
          ));

    file = $fopen({folder, "/lstsq.txt"}, "w");
    if (file == 0) $fatal(1, "cannot write %s/lstsq.txt", folder);
    $fdisplay(file, "step %.17g", step_size);
    $fdisplay(file, "reference_gain %.17g", dr_adapt_map::from_float(dr_adapt_map::to_float(
                                                                     reference_gain)));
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
    info($sformatf("wrote the capture and both sets to %s/lstsq.txt", folder));
  endtask
endclass

// PATH_REF_GAIN written at reset, before the first TX_GAIN commit, must hold
// through that commit and set the gain the loop settles to
class dr_adapt_ref_gain_test extends dr_adapt_test_base;
  localparam int unsigned ITERATIONS = 4;
  localparam int unsigned MEASURE_CYCLES = 4096;
  localparam real LIMIT_DB = 0.3;
  localparam longint MARGIN = 80;

  // About 1.2 dB above the gain the loop measures for itself on this path
  real reference_gain = 1.6;

  virtual task run();
    bit [31:0] value;
    real gain;

    small_basis();
    configure_transmit(path);
    configure_engine(path);

    // TX_GAIN is still zero here
    path_write(dr_adapt_map::PATH_REF_GAIN, path, dr_adapt_map::to_float(reference_gain));
    start_transmit();
    run_cycles(1000);
    path_read(dr_adapt_map::PATH_REF_GAIN, path, value);
    check_equal(value, dr_adapt_map::to_float(reference_gain),
                "PATH_REF_GAIN after the first TX_GAIN commit");

    adapt.reference_path = path;
    start_loop(8'(1 << path));
    wait_iterations(path, ITERATIONS, 1_500_000);
    if (iterations[path] < ITERATIONS) return;

    path_read(dr_adapt_map::PATH_REF_GAIN, path, value);
    check_equal(value, dr_adapt_map::to_float(reference_gain), $sformatf(
                "PATH_REF_GAIN after %0d iterations", ITERATIONS));
    path_read(dr_adapt_map::PATH_NMSE, path, value);
    info($sformatf("NMSE register %.2f dB", path_nmse_db(value)));
    check(dr_adapt_map::from_float(value) < nmse_target, $sformatf(
          "NMSE %.2f dB is not below the target", path_nmse_db(value)));

    measure_gain(gain);
    info($sformatf("actuator input over observation %.4f, G_ref %.4f", gain, reference_gain));
    check(gain > 0.0 && 20.0 * $log10(gain / reference_gain) <= LIMIT_DB && 20.0 * $log10(
          gain / reference_gain) >= -LIMIT_DB, $sformatf(
          "the loop settled at a gain of %.4f, PATH_REF_GAIN is %.4f", gain, reference_gain));
    poll_counters(path);
    check(divergences[path] == 0, $sformatf("%0d divergences", divergences[path]));
  endtask

  // With the loop converged, g_hat * y is close to u and |g_hat| is G_ref, so
  // the rms ratio of the actuator input to the observation gives G_ref. The
  // observation is taken CAP_LOOP_DELAY samples later, and every cycle used
  // lies inside a window and out of its ramps with a margin for the lag.
  task measure_gain(output real gain);
    real reference_energy;
    real observation_energy;
    longint delay;
    longint first;
    longint last;
    int used;

    delay = longint'(loop_delay) / 2;
    first = longint'(env.sys.cycle);
    wait_until(next_window_start(16) + frame);
    reference_energy = 0.0;
    observation_energy = 0.0;
    used = 0;
    last = longint'(env.sys.cycle) - delay - MARGIN;
    for (longint c = first; c < last && used < MEASURE_CYCLES; c++) begin
      longint index;
      if (!in_flat_window(c - MARGIN) || !in_flat_window(c + delay + MARGIN)) continue;
      index = c + delay - obs_start;
      if (index < 0 || index >= obs_words.size() || !obs_valid[index]) continue;
      for (int lane = 0; lane < 2; lane++) begin
        dr_pair_t pair;
        dr_iq_t   observed;
        pair = adapt.reference_at(c);
        observed = dr_iq_t'(obs_words[index][lane]);
        reference_energy += real'(pair.lane[lane].i) ** 2 + real'(pair.lane[lane].q) ** 2;
        observation_energy += real'(observed.i) ** 2 + real'(observed.q) ** 2;
      end
      used++;
    end
    check(used == MEASURE_CYCLES, $sformatf("only %0d cycles to measure the gain on", used));
    gain = (observation_energy > 0.0) ? $sqrt(reference_energy / observation_energy) : 0.0;
  endtask

  function bit in_flat_window(longint cycle);
    dr_pair_t pair;
    pair = adapt.reference_at(cycle);
    return pair.side.window && pair.side.ramp == DR_RAMP_NONE;
  endfunction
endclass
