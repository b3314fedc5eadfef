// Closed loop on all eight paths, each with its own amplifier

// Also writes the actuator input of any path to its own file, so that one
// window can be dumped on every path at once
class dr_adapt_eight_listener extends dr_adapt_listener;
  local int path_files[DR_MAX_PATHS];

  function new(dr_tx_model model, dr_scoreboard scoreboard, int unsigned paths);
    super.new(model, scoreboard, paths);
    foreach (path_files[p]) path_files[p] = 0;
  endfunction

  function bit path_dump_open(int p, string file_name);
    path_files[p] = $fopen(file_name, "w");
    return path_files[p] != 0;
  endfunction

  function void path_dump_close(int p);
    if (path_files[p] != 0) $fclose(path_files[p]);
    path_files[p] = 0;
  endfunction

  virtual function void after_step(longint n);
    super.after_step(n);
    for (int p = 0; p < int'(paths); p++)
    if (path_files[p] != 0) begin
      dr_pair_t pair;
      pair = model.path[p].actuator_input;
      $fdisplay(path_files[p], "%0d %0d %0d %0d %0d %0d", n, pair.side.window, int'(pair.lane[0].i),
                int'(pair.lane[0].q), int'(pair.lane[1].i), int'(pair.lane[1].q));
    end
  endfunction
endclass

// Every path transmits and adapts. The loop must serve the paths in round
// robin, commit each update while the other seven paths stay bit-exact, and
// bring every amplifier within the targets in four of its own iterations.
// The paths use 16 coefficients and 2,048-sample captures to keep the run
// short, or 32 coefficients and 8,192-sample captures under +ADAPT_FULL.
class dr_adapt_eight_test extends dr_adapt_test_base;
  localparam int unsigned ITERATIONS = 4;

  longint visit_timeout = 400_000;
  bit full_size;

  // Carrier samples by which each path's stimulus is rotated against the
  // previous path, so that no two paths carry the same composite
  localparam int unsigned STIMULUS_SHIFT = 1_500;

  dr_adapt_eight_listener eight;
  bit [7:0] all_paths;

  // Visits as seen on obs_select, and the adaptation enables over time
  int visit_path[$];
  longint visit_cycle[$];
  bit [7:0] enable_mask[$];
  longint enable_cycle[$];

  function new();
    super.new();
    track_interval = 0;
    full_size = $test$plusargs("ADAPT_FULL");
    if (full_size) begin
      visit_timeout = 1_200_000;
      cycle_limit   = 30_000_000;
    end else begin
      small_basis();
      cycle_limit = 12_000_000;
    end
  endfunction

  // Flushed at once, so that a long run can be followed in its log
  function void progress(string message);
    info(message);
    $fflush();
  endfunction

  virtual function dr_tx_listener make_listener();
    eight = new(model, scoreboard, env.paths);
    adapt = eight;
    return eight;
  endfunction

  // Wiener-Hammerstein amplifier of each path. The input and output filters
  // reach two or three samples back, and their inverses are IIR, so no
  // finite set of basis terms fits a path exactly.
  function void set_amplifier(int p);
    dr_pa_model amplifier;
    amplifier = env.obs.amplifiers[p];
    case (p)
      0: begin
        amplifier.input_taps = '{
            dr_complex(0.93),
            dr_complex(0.10, -0.05),
            dr_complex(-0.04, 0.02)
        };
        amplifier.output_taps = '{
            dr_complex(0.96),
            dr_complex(-0.07, 0.04),
            dr_complex(0.02, -0.01)
        };
        amplifier.am_am_alpha = 1.00;
        amplifier.am_am_beta = 0.60;
        amplifier.am_pm_alpha = 0.35;
        amplifier.am_pm_beta = 0.60;
      end
      1: begin
        amplifier.input_taps = '{
            dr_complex(0.90),
            dr_complex(0.14, -0.03),
            dr_complex(-0.06, 0.04),
            dr_complex(0.0, 0.02)
        };
        amplifier.output_taps = '{dr_complex(0.95), dr_complex(-0.05, 0.06), dr_complex(0.03)};
        amplifier.am_am_alpha = 1.00;
        amplifier.am_am_beta = 0.45;
        amplifier.am_pm_alpha = 0.25;
        amplifier.am_pm_beta = 0.80;
      end
      2: begin
        amplifier.input_taps = '{dr_complex(0.96), dr_complex(-0.08, 0.06), dr_complex(0.03)};
        amplifier.output_taps = '{
            dr_complex(0.92),
            dr_complex(0.09, -0.05),
            dr_complex(-0.04, 0.03)
        };
        amplifier.am_am_alpha = 1.00;
        amplifier.am_am_beta = 0.75;
        amplifier.am_pm_alpha = 0.45;
        amplifier.am_pm_beta = 0.50;
      end
      3: begin
        amplifier.input_taps = '{
            dr_complex(0.88),
            dr_complex(0.16, 0.02),
            dr_complex(-0.05, -0.03)
        };
        amplifier.output_taps = '{
            dr_complex(0.97),
            dr_complex(-0.04, -0.03),
            dr_complex(0.02, 0.02),
            dr_complex(-0.01)
        };
        amplifier.am_am_alpha = 0.95;
        amplifier.am_am_beta = 0.55;
        amplifier.am_pm_alpha = 0.20;
        amplifier.am_pm_beta = 1.00;
      end
      4: begin
        amplifier.input_taps = '{
            dr_complex(0.94),
            dr_complex(0.06, -0.08),
            dr_complex(-0.03, 0.01)
        };
        amplifier.output_taps = '{
            dr_complex(0.94),
            dr_complex(-0.09, 0.02),
            dr_complex(0.04, -0.02)
        };
        amplifier.am_am_alpha = 1.05;
        amplifier.am_am_beta = 0.85;
        amplifier.am_pm_alpha = 0.30;
        amplifier.am_pm_beta = 0.40;
      end
      5: begin
        amplifier.input_taps = '{
            dr_complex(0.91),
            dr_complex(0.12, 0.05),
            dr_complex(0.03, -0.05),
            dr_complex(-0.02)
        };
        amplifier.output_taps = '{dr_complex(0.98), dr_complex(-0.06), dr_complex(0.01, 0.03)};
        amplifier.am_am_alpha = 1.00;
        amplifier.am_am_beta = 0.50;
        amplifier.am_pm_alpha = 0.50;
        amplifier.am_pm_beta = 0.90;
      end
      6: begin
        amplifier.input_taps = '{
            dr_complex(0.97),
            dr_complex(-0.05, -0.04),
            dr_complex(0.04, 0.02)
        };
        amplifier.output_taps = '{
            dr_complex(0.90),
            dr_complex(0.11, 0.03),
            dr_complex(-0.05, -0.02)
        };
        amplifier.am_am_alpha = 0.98;
        amplifier.am_am_beta = 0.70;
        amplifier.am_pm_alpha = 0.15;
        amplifier.am_pm_beta = 0.30;
      end
      default: begin
        amplifier.input_taps = '{
            dr_complex(0.89),
            dr_complex(0.13, -0.07),
            dr_complex(-0.02, 0.05)
        };
        amplifier.output_taps = '{
            dr_complex(0.95),
            dr_complex(-0.08, -0.04),
            dr_complex(0.03, 0.02)
        };
        amplifier.am_am_alpha = 1.02;
        amplifier.am_am_beta = 0.65;
        amplifier.am_pm_alpha = 0.40;
        amplifier.am_pm_beta = 0.70;
      end
    endcase
    amplifier.reset();
  endfunction

  // The same four carriers on every path, rotated per path
  task configure_paths();
    for (int p = 0; p < env.paths; p++) begin
      configure_transmit(p);
      for (int c = 0; c < env.carriers; c++) begin
        bit [31:0] samples[$];
        bit [31:0] rotated[$];
        samples = env.sources[p][c].samples;
        if (samples.size() == 0) continue;
        foreach (samples[n]) rotated.push_back(samples[(n+p*STIMULUS_SHIFT)%samples.size()]);
        env.sources[p][c].set_samples(rotated);
      end
    end
    reg_write("PATH_ENABLE", 32'(all_paths));
  endtask

  task start_paths();
    arm_commit();
    start_strobes(50);
    wait_until(first_strobe + 2);
    start_all_sources();
    wait_commit_applied(2 * frame);
  endtask

  task set_adapting(bit [7:0] mask);
    start_loop(mask);
    enable_mask.push_back(mask);
    enable_cycle.push_back(env.sys.cycle);
  endtask

  function bit [7:0] adapting_at(longint cycle);
    bit [7:0] mask;
    mask = 0;
    foreach (enable_cycle[k]) if (enable_cycle[k] <= cycle) mask = enable_mask[k];
    return mask;
  endfunction

  local task record_visits();
    int last;
    last = -1;
    forever begin
      @(posedge env.sys.clk);
      if (env.obs.vif.select_valid !== 1'b1 || $isunknown(env.obs.vif.select)) continue;
      if (int'(env.obs.vif.select) != last) begin
        last = int'(env.obs.vif.select);
        visit_path.push_back(last);
        visit_cycle.push_back(env.sys.cycle);
        progress($sformatf("visit %0d to path %0d in cycle %0d", visit_path.size(), last,
                           env.sys.cycle));
      end
    end
  endtask

  // One window of every path: amplifier input and output, actuator input
  task dump_all(string tag);
    longint start;
    int commits[DR_MAX_PATHS];
    start = next_window_start(16);
    wait_until(start + SET_TO_DAC);
    for (int p = 0; p < env.paths; p++) begin
      commits[p] = adapt.commit_count(p);
      if (!env.obs.dump_open(p, $sformatf("%s/pa_p%0d_%s.txt", folder, p, tag)))
        $fatal(1, "cannot write %s/pa_p%0d_%s.txt", folder, p, tag);
      if (!eight.path_dump_open(p, $sformatf("%s/ref_p%0d_%s.txt", folder, p, tag)))
        $fatal(1, "cannot write %s/ref_p%0d_%s.txt", folder, p, tag);
    end
    wait_until(start + window_stop - 4 * SET_TO_DAC);
    for (int p = 0; p < env.paths; p++) begin
      env.obs.dump_close(p);
      eight.path_dump_close(p);
      check(adapt.commit_count(p) == commits[p], $sformatf(
            "a commit on path %0d fell inside the dump %s", p, tag));
    end
  endtask

  // Path that a round robin over mask picks after previous
  function int next_in_round(int previous, bit [7:0] mask);
    for (int step = 1; step <= env.paths; step++) begin
      int candidate;
      candidate = (previous + step) % env.paths;
      if (mask[candidate]) return candidate;
    end
    return -1;
  endfunction

  function void check_order();
    int wrong;
    wrong = 0;
    for (int k = 1; k < visit_path.size(); k++) begin
      int expected;
      expected = next_in_round(visit_path[k-1], adapting_at(visit_cycle[k]));
      if (visit_path[k] != expected) begin
        wrong++;
        if (wrong <= 5)
          dr_report::error($sformatf(
                           "visit %0d in cycle %0d went to path %0d, round robin after path %0d expects %0d",
                           k,
                           visit_cycle[k],
                           visit_path[k],
                           visit_path[k-1],
                           expected
                           ));
      end
    end
    check(visit_path.size() >= ITERATIONS * env.paths, $sformatf(
          "%0d visits seen on obs_select, at least %0d expected",
          visit_path.size(),
          ITERATIONS * env.paths
          ));
  endfunction

  // Every commit lies inside a visit of its own path. The identity load
  // comes in the housekeeping of the path's first visit, which can be
  // before obs_select moves, so it may also come just before that visit.
  function void check_commits();
    for (int p = 0; p < env.paths; p++) begin
      foreach (adapt.commits[p][k]) begin
        longint cycle;
        int current;
        int following;
        cycle = adapt.commits[p][k].cycle;
        current = -1;
        following = -1;
        foreach (visit_cycle[v]) begin
          if (visit_cycle[v] <= cycle) current = v;
          else if (following < 0) following = v;
        end
        if (!((current >= 0 && visit_path[current] == p) ||
              (k == 0 && following >= 0 && visit_path[following] == p)))
          dr_report::error(
              $sformatf(
              "path %0d: commit %0d in cycle %0d is not in a visit of the path", p, k, cycle));
        check(!adapt.commits[p][k].at_strobe, $sformatf(
              "path %0d: commit %0d asked for the frame strobe", p, k));
      end
    end
  endfunction

  virtual task run();
    int file;
    bit [7:0] done;
    longint deadline;
    bit [31:0] value;

    all_paths = 8'((1 << env.paths) - 1);
    check(env.paths == DR_MAX_PATHS, $sformatf(
          "adapt_eight needs the eight-path build, this one has %0d paths", env.paths));
    for (int p = 0; p < env.paths; p++) set_amplifier(p);
    configure_paths();
    configure_engine(0);
    for (int p = 1; p < env.paths; p++) write_basis(p);
    start_paths();
    fork
      record_visits();
    join_none

    // No path has a set yet, so every actuator is in bypass
    dump_all("set0");
    set_adapting(all_paths);

    // A path leaves the round once it has its own four iterations, which its
    // next visit cannot change because that visit finds it disabled
    done = 0;
    deadline = env.sys.cycle + visit_timeout * (ITERATIONS + 1) * env.paths;
    while (done != all_paths && longint'(env.sys.cycle) < deadline) begin
      run_cycles(4000);
      for (int p = 0; p < env.paths; p++) begin
        if (done[p]) continue;
        path_read(dr_adapt_map::CNT_ITER, p, value);
        iterations[p] += value;
        // Only the full-size run reads the NMSE here, so that the reduced
        // run keeps the bus timing its figures were measured with
        if (full_size && value != 0) begin
          bit [31:0] nmse;
          path_read(dr_adapt_map::PATH_NMSE, p, nmse);
          progress($sformatf("path %0d: iteration %0d done by cycle %0d, NMSE register %.2f dB",
                             p, iterations[p], env.sys.cycle, path_nmse_db(nmse)));
        end
        if (iterations[p] >= ITERATIONS) begin
          done[p] = 1;
          set_adapting(all_paths & ~done);
          info($sformatf("path %0d: %0d iterations by cycle %0d", p, iterations[p], env.sys.cycle));
        end
      end
    end
    check(done == all_paths, $sformatf("paths 0x%02h have four iterations by the deadline", done));
    stop_loop();
    wait_idle_loop(visit_timeout);
    for (int p = 0; p < env.paths; p++) poll_counters(p);

    dump_all("set4");

    file = $fopen({folder, "/loop.txt"}, "w");
    if (file == 0) $fatal(1, "cannot write %s/loop.txt", folder);
    $fdisplay(file, "coefficients %0d", coefficient_count());
    $fdisplay(file, "capture_samples %0d", 1 << length_log2);
    adapt_read(dr_adapt_map::ITER_CYCLES, value);
    $fdisplay(file, "last_iter_cycles %0d", value);
    $fdisplay(file, "visits %0d", visit_path.size());
    for (int p = 0; p < env.paths; p++) begin
      path_read(dr_adapt_map::PATH_NMSE, p, value);
      $fdisplay(file, "iterations %0d %0d", p, iterations[p]);
      $fdisplay(file, "divergences %0d %0d", p, divergences[p]);
      $fdisplay(file, "path_nmse_db %0d %.2f", p, path_nmse_db(value));
    end
    $fclose(file);

    check_order();
    check_commits();
    for (int p = 0; p < env.paths; p++) begin
      check(iterations[p] == ITERATIONS, $sformatf(
            "path %0d completed %0d iterations, %0d expected", p, iterations[p], ITERATIONS));
      check(divergences[p] == 0, $sformatf("path %0d: %0d divergences", p, divergences[p]));
      check(adapt.commit_count(p) == ITERATIONS + 1, $sformatf(
            "path %0d: %0d commits, the identity set and %0d updates expected",
            p,
            adapt.commit_count(
                p
            ),
            ITERATIONS
            ));
    end
    check(events[dr_adapt_map::EVENT_ITER_DONE] == ITERATIONS * env.paths, $sformatf(
          "CNT_EVENT counts %0d iterations, %0d expected",
          events[dr_adapt_map::EVENT_ITER_DONE],
          ITERATIONS * env.paths
          ));
  endtask
endclass
