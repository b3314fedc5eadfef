// Base of the adaptation tests: four OFDM carriers on the adapting path, the
// amplifier and receiver models on, the actuator model fed from the port

virtual class dr_adapt_test_base extends dr_tx_test_base;

  localparam longint FRAME = 16_384;
  localparam longint WINDOW_STOP = 15_872;
  localparam int unsigned RAMP_LOG2 = 4;

  // Loop settle time after a commit before the set is on the DAC, in cycles
  localparam longint SET_TO_DAC = 64;

  dr_adapt_listener adapt;
  string            folder = ".";
  longint           stimulus[string];
  int               path = 0;

  // Transmit drive, TX_GAIN code
  bit        [15:0] drive_gain = 16'h4000;

  // Engine settings
  real              step_size = 1.0;
  real              rho = 1.0e-6;
  real              pivot_floor = 1.0e-7;
  real              nmse_margin = 2.0;
  real              nmse_ceiling = 0.1;
  real              nmse_target = 3.16e-4;
  int unsigned      length_log2 = 13;
  int unsigned      trigger = 256;
  int unsigned      loop_delay = 88;
  bit        [31:0] power_floor = 32'd100_000;
  int unsigned      retries = 3;
  int unsigned      settle = 64;
  int unsigned      converge_count = 2;
  int unsigned      track_interval = 20_000;

  // 32 coefficients: branch k takes u(n - m_k) and r(n - l_k)
  bit        [ 7:0] branch_enable = 8'h3F;
  bit        [31:0] sample_delays = 32'h0010_3210;
  bit        [31:0] bin_delays = 32'h0001_3210;
  bit        [31:0] orders = 32'h0044_4668;

  // Register counters are read-to-clear, so every read adds to these
  longint           iterations[DR_MAX_PATHS];
  longint           divergences[DR_MAX_PATHS];
  longint           rejects[DR_MAX_PATHS];
  longint           solve_fails[DR_MAX_PATHS];
  longint           events[DR_ADAPT_EVENTS];
  bit        [31:0] irq_seen;

  // Observation port as the design saw it
  bit               obs_recording;
  longint           obs_start;
  logic [1:0][31:0] obs_words[$];
  bit               obs_valid[$];
  int unsigned      obs_limit = 1_500_000;

  function new();
    frame_length = FRAME;
    cycle_limit = 3_000_000;
    foreach (iterations[p]) begin
      iterations[p] = 0;
      divergences[p] = 0;
      rejects[p] = 0;
      solve_fails[p] = 0;
    end
    foreach (events[e]) events[e] = 0;
    irq_seen = 0;
  endfunction

  virtual function dr_tx_listener make_listener();
    adapt = new(model, scoreboard, env.paths);
    return adapt;
  endfunction

  virtual task startup();
    void'($value$plusargs("ADAPT_DIR=%s", folder));
    super.startup();
    model.actuator_from_port = 1;
    dr_dpd_port_pkg::enabled = 1;
    if (dr_dpd_port_pkg::monitors != env.paths)
      dr_report::error($sformatf("%0d actuator port monitors bound, the build has %0d paths",
                                 dr_dpd_port_pkg::monitors, env.paths));
    fork
      record_observation();
    join_none
  endtask

  virtual function void final_check();
    super.final_check();
    for (int p = 0; p < env.paths; p++)
      info($sformatf("path %0d: actuator port requests %0d, refused %0d, LUT writes %0d, commits %0d",
                     p, adapt.port_requests[p], adapt.port_refusals[p], adapt.lut_writes[p],
                     adapt.commit_count(p)));
    check(adapt.port_errors == 0, $sformatf("%0d actuator port errors", adapt.port_errors));
  endfunction

  // Observation port, sampled like every other monitor
  local task record_observation();
    forever begin
      @(posedge env.sys.clk);
      if (!obs_recording) continue;
      if (obs_words.size() == 0) obs_start = env.sys.cycle;
      obs_words.push_back(env.obs.vif.data);
      obs_valid.push_back(env.obs.vif.valid === 1'b1);
      if (obs_words.size() > obs_limit) begin
        void'(obs_words.pop_front());
        void'(obs_valid.pop_front());
        obs_start++;
      end
    end
  endtask

  // Stimulus written by dv/py/cfr.py generate
  function void read_stimulus();
    string key;
    longint value;
    int file;
    file = $fopen({folder, "/setup.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/setup.txt, run dv/py/cfr.py generate first", folder);
    while ($fscanf(file, "%s %d", key, value) == 2) stimulus[key] = value;
    $fclose(file);
    foreach (stimulus[name])
      if (name == "") $fatal(1, "%s/setup.txt is malformed", folder);
    if (!stimulus.exists("carriers") || !stimulus.exists("threshold") || !stimulus.exists("clip"))
      $fatal(1, "%s/setup.txt lacks carriers, threshold or clip", folder);
  endfunction

  function void read_carrier(int carrier, output bit [31:0] samples[$]);
    bit [31:0] word;
    string name;
    int file;
    name = $sformatf("%s/carrier%0d.hex", folder, carrier);
    file = $fopen(name, "r");
    if (file == 0) $fatal(1, "cannot open %s", name);
    while ($fscanf(file, "%h", word) == 1) samples.push_back(word);
    $fclose(file);
    if (samples.size() == 0) $fatal(1, "%s holds no samples", name);
  endfunction

  // Four carriers and CFR on one path. The path's window is open for
  // WINDOW_STOP cycles of every frame.
  task configure_transmit(int p, bit cfr_on = 1);
    read_stimulus();
    set_tdd(FRAME, FRAME, RAMP_LOG2);
    set_window(0, 1, 0, WINDOW_STOP);
    reg_write("PATH_ENABLE", 32'(1 << p));
    for (int c = 0; c < stimulus["carriers"]; c++) begin
      bit [31:0] samples[$];
      read_carrier(c, samples);
      reg_write("CAR_CFG", 32'((stimulus["gain"] << 16) | (stimulus["rate"] << 1) | 1), p, c);
      reg_write("CAR_NCO", 32'(stimulus[$sformatf("nco%0d", c)]), p, c);
      env.sources[p][c].set_samples(samples);
      env.sources[p][c].period = dr_carrier_source::rate_period(stimulus["rate"]);
      env.sources[p][c].lead = 4;
    end
    set_path_ctrl(p, 1, cfr_on ? 2 : 0);
    reg_write("CFR1_CFG", 32'((16 << 16) | stimulus["threshold"]), p);
    reg_write("CFR2_CFG", 32'((16 << 16) | stimulus["threshold"]), p);
    reg_write("CLIP_CFG", cfr_on ? 32'(stimulus["clip"]) : 32'h7fff, p);
    reg_write("TX_GAIN", {16'h1000, drive_gain}, p);
    reg_write("PROTECT_THRESHOLD", 0, p);
    env.obs.enabled = 1;
  endtask

  // Commits the transmit settings and starts the carriers at the first strobe
  task start_transmit();
    arm_commit();
    start_strobes(50);
    wait_until(first_strobe + 2);
    for (int c = 0; c < env.carriers; c++)
      if (env.sources[path][c].samples.size() != 0) env.sources[path][c].start();
    wait_commit_applied(2 * FRAME);
    obs_recording = 1;
  endtask

  // Engine settings and the basis of one path
  task configure_engine(int p);
    adapt_write(dr_adapt_map::ADAPT_STEP, dr_adapt_map::to_float(step_size));
    adapt_write(dr_adapt_map::SOLVE_RHO, dr_adapt_map::to_float(rho));
    adapt_write(dr_adapt_map::SOLVE_FLOOR, dr_adapt_map::to_float(pivot_floor));
    adapt_write(dr_adapt_map::CAP_LENGTH, length_log2);
    adapt_write(dr_adapt_map::CAP_TRIGGER, trigger);
    adapt_write(dr_adapt_map::CAP_LOOP_DELAY, loop_delay);
    adapt_write(dr_adapt_map::CAP_POWER_FLOOR, power_floor);
    adapt_write(dr_adapt_map::CAP_RETRIES, retries);
    adapt_write(dr_adapt_map::SWITCH_SETTLE, settle);
    adapt_write(dr_adapt_map::NMSE_MARGIN, dr_adapt_map::to_float(nmse_margin));
    adapt_write(dr_adapt_map::NMSE_CEILING, dr_adapt_map::to_float(nmse_ceiling));
    adapt_write(dr_adapt_map::NMSE_TARGET, dr_adapt_map::to_float(nmse_target));
    adapt_write(dr_adapt_map::CONVERGE_COUNT, converge_count);
    adapt_write(dr_adapt_map::TRACK_INTERVAL, track_interval);
    write_basis(p);
    reg_write("IRQ_ENABLE", 32'h00ff_0000 | 32'(1 << p));
  endtask

  task write_basis(int p);
    adapt_write(dr_adapt_map::path_reg(dr_adapt_map::ADAPT_BRANCH, p), branch_enable);
    adapt_write(dr_adapt_map::path_reg(dr_adapt_map::ADAPT_SAMPLE_DELAY, p), sample_delays);
    adapt_write(dr_adapt_map::path_reg(dr_adapt_map::ADAPT_BIN_DELAY, p), bin_delays);
    adapt_write(dr_adapt_map::path_reg(dr_adapt_map::ADAPT_ORDER, p), orders);
  endtask

  function int coefficient_count();
    int count;
    count = 0;
    for (int k = 0; k < DR_MAX_BRANCHES; k++) if (branch_enable[k]) count += orders[4*k+:4];
    return count;
  endfunction

  task start_loop(bit [7:0] paths_mask);
    adapt_write(dr_adapt_map::ADAPT_CTRL, {16'd0, paths_mask, 8'd1});
  endtask

  task stop_loop();
    adapt_write(dr_adapt_map::ADAPT_CTRL, 0);
  endtask

  // Engine register access with the response checked
  task adapt_write(bit [17:0] address, bit [31:0] value, bit [1:0] expected = OKAY);
    bit [1:0] resp;
    env.axil.write(address, value, resp);
    if (resp != expected)
      dr_report::error($sformatf("write 0x%05h: response %s, expected %s", address,
                                 resp_name(resp), resp_name(expected)));
  endtask

  task adapt_read(input bit [17:0] address, output bit [31:0] value);
    bit [1:0] resp;
    env.axil.read(address, value, resp);
    if (resp != OKAY)
      dr_report::error($sformatf("read 0x%05h: response %s", address, resp_name(resp)));
  endtask

  task path_read(input bit [17:0] offset, input int p, output bit [31:0] value);
    adapt_read(dr_adapt_map::path_reg(offset, p), value);
  endtask

  // Reads every counter of a path and the engine's interrupts, and adds the
  // read-to-clear values to the running totals
  task poll_counters(int p);
    bit [31:0] value;
    path_read(dr_adapt_map::CNT_ITER, p, value);
    iterations[p] += value;
    path_read(dr_adapt_map::CNT_DIVERGE, p, value);
    divergences[p] += value;
    path_read(dr_adapt_map::CNT_CAP_REJECT, p, value);
    rejects[p] += value;
    path_read(dr_adapt_map::CNT_SOLVE_FAIL, p, value);
    solve_fails[p] += value;
    for (int e = 0; e < DR_ADAPT_EVENTS; e++) begin
      adapt_read(dr_adapt_map::CNT_EVENT + 18'(4 * e), value);
      events[e] += value;
    end
    reg_read("IRQ_STATUS", value);
    irq_seen |= value & 32'h00ff_0000;
    if (value[23:16] != 0) reg_write("IRQ_STATUS", value & 32'h00ff_0000);
  endtask

  // Waits until the path has completed count iterations in total
  task wait_iterations(int p, longint count, longint max_cycles);
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    while (iterations[p] < count) begin
      if (longint'(env.sys.cycle) > deadline) begin
        dr_report::error($sformatf("path %0d: %0d of %0d iterations within %0d cycles", p,
                                   iterations[p], count, max_cycles));
        return;
      end
      run_cycles(2000);
      poll_counters(p);
    end
  endtask

  function real path_nmse_db(bit [31:0] bits);
    return dr_adapt_map::to_db(dr_adapt_map::from_float(bits));
  endfunction

  // Start of the next window on the DAC at least margin cycles from now
  function longint next_window_start(longint margin = 0);
    longint start;
    start = first_strobe;
    while (start < longint'(env.sys.cycle) + margin) start += FRAME;
    return start;
  endfunction

  // Dumps one window interior of the path: amplifier input and output from
  // the receiver model and the actuator input from the reference model
  task dump_window(string tag);
    longint start;
    int commits;
    start = next_window_start(16);
    wait_until(start + SET_TO_DAC);
    commits = adapt.commit_count(path);
    adapt.reference_path = path;
    if (!env.obs.dump_open(path, $sformatf("%s/pa_%s.txt", folder, tag)))
      $fatal(1, "cannot write %s/pa_%s.txt", folder, tag);
    if (!adapt.reference_dump_open($sformatf("%s/ref_%s.txt", folder, tag)))
      $fatal(1, "cannot write %s/ref_%s.txt", folder, tag);
    wait_until(start + WINDOW_STOP - 4 * SET_TO_DAC);
    env.obs.dump_close(path);
    adapt.reference_dump_close();
    check(adapt.commit_count(path) == commits,
          $sformatf("a commit on path %0d fell inside the dump %s", path, tag));
  endtask

  // Interrupt bit of an engine event seen since the start
  function bit irq_event(int e);
    return irq_seen[dr_adapt_map::IRQ_ADAPT_SHIFT+e];
  endfunction

endclass
