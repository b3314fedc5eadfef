// Four OFDM carriers through path 0 with CFR on, DAC written for dv/py/cfr.py
class cfr_metrics_test extends dr_test_base;
  localparam longint unsigned FRAME = 2048;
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

  string folder = ".";
  longint setup[string];

  function new();
    cycle_limit = 500_000;
  endfunction

  local function void read_setup();
    string key;
    longint value;
    int file = $fopen({folder, "/setup.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/setup.txt, run dv/py/cfr.py generate first", folder);
    while ($fscanf(file, "%s %d", key, value) == 2) setup[key] = value;
    $fclose(file);
    foreach (REQUIRED[i])
    if (!setup.exists(REQUIRED[i])) $fatal(1, "%s/setup.txt has no %s", folder, REQUIRED[i]);
  endfunction

  local function void read_carrier(int carrier, output bit [31:0] samples[$]);
    bit [31:0] word;
    string name = $sformatf("%s/carrier%0d.hex", folder, carrier);
    int file = $fopen(name, "r");
    if (file == 0) $fatal(1, "cannot open %s", name);
    while ($fscanf(file, "%h", word) == 1) samples.push_back(word);
    $fclose(file);
    if (samples.size() == 0) $fatal(1, "%s holds no samples", name);
  endfunction

  virtual task run();
    bit cfr_off = $test$plusargs("CFR_OFF");
    longint unsigned first_strobe;
    longint unsigned nonzero = 0;
    longint unsigned start;

    void'($value$plusargs("CFR_DIR=%s", folder));
    read_setup();

    // One window covering the whole period, no ramps
    reg_write("TDD_FRAME_LENGTH", FRAME);
    reg_write("TDD_PERIOD", FRAME);
    reg_write("TDD_RAMP", 0);
    reg_write("WIN_START", 32'h8000_0000, 0, 0);
    reg_write("WIN_STOP", FRAME, 0, 0);
    reg_write("PATH_ENABLE", 32'h1);

    // Carriers, CFR and output gain of path 0
    for (int c = 0; c < setup["carriers"]; c++) begin
      bit [31:0] samples[$];
      read_carrier(c, samples);
      reg_write("CAR_CFG", (setup["gain"] << 16) | (setup["rate"] << 1) | 1, 0, c);
      reg_write("CAR_NCO", setup[$sformatf("nco%0d", c)], 0, c);
      env.sources[0][c].set_samples(samples);
      env.sources[0][c].period = dr_carrier_source::rate_period(setup["rate"]);
      env.sources[0][c].lead   = 4;
      env.sources[0][c].start();
    end
    reg_write("PATH_CTRL", cfr_off ? 0 : 2 << 1, 0);
    reg_write("CFR1_CFG", (setup["half_window"] << 16) | setup["threshold"], 0);
    reg_write("CFR2_CFG", (setup["half_window"] << 16) | setup["threshold"], 0);
    reg_write("CLIP_CFG", cfr_off ? 32'h7fff : setup["clip"], 0);
    reg_write("TX_GAIN", 32'h4000_4000, 0);
    reg_write("PROTECT_THRESHOLD", 0, 0);

    arm_commit();
    begin
      bit [31:0] status;
      do reg_read("STATUS", status); while (status[11:4] != 0);
    end
    env.strobe.start(FRAME, 50);
    first_strobe = env.strobe.next_strobe();
    wait_commit_applied(FRAME);

    // Windows open one frame after the first strobe, then the path fills
    while (env.sys.cycle < first_strobe + FRAME + DR_LAT_DUC_TO_DAC + LATENCY_MARGIN)
      @(posedge env.sys.clk);

    if (!env.dac_monitor.dump_open(0, {folder, "/dac_path0.txt"}))
      $fatal(1, "cannot write %s/dac_path0.txt", folder);
    env.dac_monitor.keep[0] = 1;
    start = env.sys.cycle;
    while (env.sys.cycle < start + setup["cycles"]) begin
      env.wait_cycles(1000);
      foreach (env.dac_monitor.record[0][i]) begin
        dr_dac_sample_t sample = env.dac_monitor.record[0][i];
        if (sample.valid !== 1'b1)
          dr_report::error($sformatf("dac_valid[0] low at edge %0d", sample.cycle));
        if (sample.data != 0) nonzero++;
      end
      env.dac_monitor.clear(0);
    end
    env.dac_monitor.dump_close(0);
    check(nonzero > setup["cycles"] / 2, $sformatf("only %0d nonzero DAC cycles", nonzero));
    info($sformatf("wrote %0d DAC cycles of path 0 to %s/dac_path0.txt", setup["cycles"], folder));
  endtask
endclass
