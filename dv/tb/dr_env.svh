// Testbench environment around one dr_dfe instance

// Interface handles, filled in by tb_top before the test starts
virtual dr_sys_if sys_vif;
virtual dr_axil_if axil_vif;
virtual dr_obs_if obs_vif;
virtual dr_axis_if car_vifs[DR_MAX_PATHS * DR_MAX_CARRIERS];
virtual dr_dac_if dac_vifs[DR_MAX_PATHS];

class dr_env;
  localparam int unsigned CLOCK_PERIOD_PS = 2712;

  dr_cfg_t           cfg;
  int                paths;
  int                carriers;

  virtual dr_sys_if  sys;
  dr_axil_driver     axil;
  dr_carrier_source  sources         [$][$];
  dr_carrier_monitor carrier_monitor;
  dr_dac_monitor     dac_monitor;
  dr_strobe_gen      strobe;
  dr_watchdog        watchdog;
  dr_reset_checker   reset_checker;
  dr_obs_model       obs;
  dr_coverage        coverage;

  function new(dr_cfg_t cfg);
    this.cfg = cfg;
    paths = cfg.paths;
    carriers = cfg.carriers;
    sys = sys_vif;
    axil = new(axil_vif, sys);
    carrier_monitor = new(sys, paths, carriers);
    dac_monitor = new(sys);
    strobe = new(sys);
    watchdog = new(sys);
    reset_checker = new(sys, axil_vif);
    for (int p = 0; p < paths; p++) begin
      dr_carrier_source row[$];
      for (int c = 0; c < carriers; c++) begin
        dr_carrier_source source = new(car_vifs[p*carriers+c], sys, p, c);
        row.push_back(source);
        carrier_monitor.vifs.push_back(car_vifs[p*carriers+c]);
        reset_checker.car_vifs.push_back(car_vifs[p*carriers+c]);
      end
      sources.push_back(row);
      dac_monitor.add_path(dac_vifs[p]);
      reset_checker.dac_vifs.push_back(dac_vifs[p]);
    end
    obs = new(obs_vif);
    foreach (reset_checker.dac_vifs[p]) obs.add_path(reset_checker.dac_vifs[p]);
    coverage = new(paths, carriers, cfg.generators, cfg.branches);
    add_listener(coverage);
  endfunction

  // Hooks a listener to every monitor and driver
  function void add_listener(dr_listener listener);
    axil.listeners.push_back(listener);
    carrier_monitor.listeners.push_back(listener);
    dac_monitor.listeners.push_back(listener);
    strobe.listeners.push_back(listener);
    reset_checker.listeners.push_back(listener);
  endfunction

  task start();
    fork
      axil.run();
      carrier_monitor.run();
      dac_monitor.run();
      strobe.run();
      reset_checker.run();
      obs.run();
    join_none
    foreach (sources[p, c]) begin
      automatic dr_carrier_source source = sources[p][c];
      fork
        source.run();
      join_none
    end
  endtask

  task wait_cycles(longint unsigned count);
    repeat (count) @(posedge sys.clk);
  endtask

  // Asserts rst_n at a random point inside a cycle, as an asynchronous
  // source would, and leaves the release to reset_release.
  // +RESET_PHASE_PS=<n> fixes the point at n ps after an edge.
  task reset_assert();
    int unsigned phase = $urandom_range(CLOCK_PERIOD_PS - 1, 1);
    void'($value$plusargs("RESET_PHASE_PS=%d", phase));
    @(posedge sys.clk);
    #(phase * 1ps);
    sys.rst_n = 0;
  endtask

  // Releases rst_n a quarter period after an edge
  task reset_release();
    @(posedge sys.clk);
    #((CLOCK_PERIOD_PS / 4) * 1ps);
    sys.rst_n = 1;
  endtask

  task reset(int unsigned low_cycles = 4);
    reset_assert();
    repeat (low_cycles) @(posedge sys.clk);
    reset_release();
  endtask

  // Waits until the first edge at which the ports may accept transfers
  task wait_out_of_reset();
    while (sys.rst_n !== 1'b1) @(posedge sys.clk);
    repeat (dr_reset_checker::RELEASE_EDGES) @(posedge sys.clk);
  endtask
endclass
