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

    // The first TX_GAIN commit rescales G_ref from a zero gain, which clears
    // it, so the reference gain is written only after that commit.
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
