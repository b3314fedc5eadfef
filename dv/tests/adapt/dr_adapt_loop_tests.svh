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

    check(iterations[path] >= ITERATIONS,
          $sformatf("path %0d completed %0d iterations", path, iterations[path]));
    check(divergences[path] == 0, $sformatf("%0d divergences", divergences[path]));
    check(irq_event(dr_adapt_map::EVENT_ITER_DONE), "no iteration-done interrupt");
    check(adapt.lut_writes[path] >= 128 * ITERATIONS,
          $sformatf("only %0d LUT writes on path %0d", adapt.lut_writes[path], path));
  endtask
endclass
