// Four OFDM carriers per path with CFR on, DAC against the model and written for cfr.py
class dr_tx_cfr_metrics_test extends dr_tx_test_base;
  localparam longint FRAME = 2048;
  localparam int unsigned LATENCY_MARGIN = 2000;

  localparam string REQUIRED[7] = '{
      "carriers",
      "rate",
      "gain",
      "threshold",
      "half_window",
      "clip",
      "cycles"
  };

  // Stimulus folder and settings of each path that carries a draw
  string folder[$];
  longint setup[][string];

  function new();
    cycle_limit = 500_000;
  endfunction

  local function void read_setup(int p);
    string key;
    longint value;
    int file = $fopen({folder[p], "/setup.txt"}, "r");
    if (file == 0)
      $fatal(1, "cannot open %s/setup.txt, run dv/py/cfr.py generate first", folder[p]);
    while ($fscanf(file, "%s %d", key, value) == 2) setup[p][key] = value;
    $fclose(file);
    foreach (REQUIRED[i])
    if (!setup[p].exists(REQUIRED[i])) $fatal(1, "%s/setup.txt has no %s", folder[p], REQUIRED[i]);
  endfunction

  local function void read_carrier(int p, int carrier, output bit [31:0] samples[$]);
    bit [31:0] word;
    string name = $sformatf("%s/carrier%0d.hex", folder[p], carrier);
    int file = $fopen(name, "r");
    if (file == 0) $fatal(1, "cannot open %s", name);
    while ($fscanf(file, "%h", word) == 1) samples.push_back(word);
    $fclose(file);
    if (samples.size() == 0) $fatal(1, "%s holds no samples", name);
  endfunction

  local task configure_path(int p, bit cfr_off);
    for (int c = 0; c < setup[p]["carriers"]; c++) begin
      bit [31:0] samples[$];
      read_carrier(p, c, samples);
      reg_write("CAR_CFG", 32'((setup[p]["gain"] << 16) | (setup[p]["rate"] << 1) | 1), p, c);
      reg_write("CAR_NCO", 32'(setup[p][$sformatf("nco%0d", c)]), p, c);
      env.sources[p][c].set_samples(samples);
      env.sources[p][c].period = dr_carrier_source::rate_period(setup[p]["rate"]);
      env.sources[p][c].lead   = 4;
      env.sources[p][c].start();
    end
    reg_write("PATH_CTRL", cfr_off ? 0 : 2 << 1, p);
    reg_write("CFR1_CFG", 32'((setup[p]["half_window"] << 16) | setup[p]["threshold"]), p);
    reg_write("CFR2_CFG", 32'((setup[p]["half_window"] << 16) | setup[p]["threshold"]), p);
    reg_write("CLIP_CFG", cfr_off ? 32'h7fff : 32'(setup[p]["clip"]), p);
    reg_write("TX_GAIN", 32'h4000_4000, p);
    reg_write("PROTECT_THRESHOLD", 0, p);
  endtask

  virtual task run();
    bit cfr_off = $test$plusargs("CFR_OFF");
    string path1_folder;
    longint unsigned first_strobe;
    longint unsigned nonzero[$];
    longint unsigned cycles = 0;
    longint unsigned start;

    // Path 0 always carries a draw, path 1 only when given its own folder
    folder.push_back(".");
    void'($value$plusargs("CFR_DIR=%s", folder[0]));
    if ($value$plusargs("CFR_DIR1=%s", path1_folder)) begin
      if (env.paths < 2) $fatal(1, "CFR_DIR1 needs a build with two paths");
      folder.push_back(path1_folder);
    end
    setup = new[folder.size()];
    foreach (folder[p]) begin
      read_setup(p);
      if (setup[p]["cycles"] > cycles) cycles = setup[p]["cycles"];
      nonzero.push_back(0);
    end

    // One window covering the whole period, no ramps
    reg_write("TDD_FRAME_LENGTH", FRAME);
    reg_write("TDD_PERIOD", FRAME);
    reg_write("TDD_RAMP", 0);
    reg_write("WIN_START", 32'h8000_0000, 0, 0);
    reg_write("WIN_STOP", FRAME, 0, 0);
    reg_write("PATH_ENABLE", 32'((1 << folder.size()) - 1));
    foreach (folder[p]) configure_path(p, cfr_off);

    arm_commit();
    begin
      bit [31:0] status;
      do reg_read("STATUS", status); while (status[11:4] != 0);
    end
    env.strobe.start(FRAME, 50);
    first_strobe = env.strobe.next_strobe();
    wait_commit_applied(FRAME);

    // Windows open one frame after the first strobe, then the paths fill
    while (env.sys.cycle < first_strobe + FRAME + DR_LAT_DUC_TO_DAC + LATENCY_MARGIN)
      @(posedge env.sys.clk);

    foreach (folder[p]) begin
      if (!env.dac_monitor.dump_open(p, {folder[p], "/dac.txt"}))
        $fatal(1, "cannot write %s/dac.txt", folder[p]);
      env.dac_monitor.keep[p] = 1;
    end
    start = env.sys.cycle;
    while (env.sys.cycle < start + cycles) begin
      env.wait_cycles(1000);
      foreach (folder[p]) begin
        foreach (env.dac_monitor.record[p][i]) begin
          dr_dac_sample_t sample = env.dac_monitor.record[p][i];
          if (sample.valid !== 1'b1)
            dr_report::error($sformatf("dac_valid[%0d] low at edge %0d", p, sample.cycle));
          if (sample.data != 0) nonzero[p]++;
        end
        env.dac_monitor.clear(p);
      end
    end
    foreach (folder[p]) begin
      env.dac_monitor.dump_close(p);
      check(nonzero[p] > cycles / 2, $sformatf(
            "only %0d nonzero DAC cycles on path %0d", nonzero[p], p));
      info($sformatf("wrote %0d DAC cycles of path %0d to %s/dac.txt", cycles, p, folder[p]));
    end
  endtask
endclass
