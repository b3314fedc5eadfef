// Darter-DFE top-level testbench
module tb_top #(
    parameter int unsigned PATHS = 2,
    parameter int unsigned RX_CHAINS = 0
);
  timeunit 1ps; timeprecision 1ps;

  import dr_pkg::*;
  import dr_tb_pkg::*;

  localparam dr_cfg_t CFG = '{
      paths: PATHS,
      carriers: DR_CFG_DEFAULT.carriers,
      generators: DR_CFG_DEFAULT.generators,
      pulse_taps: DR_CFG_DEFAULT.pulse_taps,
      branches: DR_CFG_DEFAULT.branches,
      lut_bins: DR_CFG_DEFAULT.lut_bins,
      coeffs: DR_CFG_DEFAULT.coeffs,
      capture_depth: DR_CFG_DEFAULT.capture_depth,
      memory_depth: DR_CFG_DEFAULT.memory_depth,
      rx_chains: RX_CHAINS
  };
  localparam int unsigned CARRIERS = CFG.carriers;

  // 368.64 MHz, rounded to whole picoseconds
  localparam int unsigned HALF_PERIOD_PS = dr_env::CLOCK_PERIOD_PS / 2;

  dr_sys_if sys ();
  dr_axil_if axil (
      .clk  (sys.clk),
      .rst_n(sys.rst_n)
  );
  dr_obs_if obs (
      .clk  (sys.clk),
      .rst_n(sys.rst_n)
  );

  logic [PATHS-1:0][  CARRIERS-1:0]       car_tvalid;
  logic [PATHS-1:0][  CARRIERS-1:0]       car_tready;
  logic [PATHS-1:0][  CARRIERS-1:0][31:0] car_tdata;
  logic [PATHS-1:0][           1:0][31:0] dac_data;
  logic [PATHS-1:0]                       dac_valid;

  // Receive ports, driven and taken by the receive testbench when it is built
  logic [PATHS-1:0][           1:0][31:0] adc_data;
  logic [PATHS-1:0]                       adc_valid;
  logic [PATHS-1:0]                       adc_overrange;
  logic [PATHS-1:0][DR_ATTEN_W-1:0]       rx_atten;
  logic [PATHS-1:0][  CARRIERS-1:0]       rx_tvalid;
  logic [PATHS-1:0][  CARRIERS-1:0]       rx_tready;
  logic [PATHS-1:0][  CARRIERS-1:0][31:0] rx_tdata;
  logic [PATHS-1:0][  CARRIERS-1:0][ 1:0] rx_tuser;

  initial begin
    sys.clk = 0;
    forever #(HALF_PERIOD_PS * 1ps) sys.clk = ~sys.clk;
  end

  // Per-path and per-carrier interfaces
  for (genvar p = 0; p < PATHS; p++) begin : gen_path
    dr_dac_if dac (
        .clk  (sys.clk),
        .rst_n(sys.rst_n)
    );
    assign dac.data  = dac_data[p];
    assign dac.valid = dac_valid[p];
    initial dr_tb_pkg::dac_vifs[p] = dac;

    for (genvar c = 0; c < CARRIERS; c++) begin : gen_carrier
      dr_axis_if car (
          .clk  (sys.clk),
          .rst_n(sys.rst_n)
      );
      assign car_tvalid[p][c] = car.tvalid;
      assign car_tdata[p][c]  = car.tdata;
      assign car.tready       = car_tready[p][c];
      initial dr_tb_pkg::car_vifs[p*CARRIERS+c] = car;
    end
  end

`ifdef DR_TESTS_RX
  for (genvar p = 0; p < PATHS; p++) begin : gen_rx_path
    dr_adc_if adc (
        .clk  (sys.clk),
        .rst_n(sys.rst_n)
    );
    assign adc_data[p]      = adc.data;
    assign adc_valid[p]     = adc.valid;
    assign adc_overrange[p] = adc.overrange;
    assign adc.atten        = rx_atten[p];
    initial dr_rx_tb_pkg::adc_vifs[p] = adc;

    for (genvar c = 0; c < CARRIERS; c++) begin : gen_rx_carrier
      dr_rx_axis_if rx (
          .clk  (sys.clk),
          .rst_n(sys.rst_n)
      );
      assign rx.tvalid       = rx_tvalid[p][c];
      assign rx.tdata        = rx_tdata[p][c];
      assign rx.tuser        = rx_tuser[p][c];
      assign rx_tready[p][c] = rx.tready;
      initial dr_rx_tb_pkg::rx_vifs[p*CARRIERS+c] = rx;
    end
  end
`else
  assign adc_data      = '0;
  assign adc_valid     = '0;
  assign adc_overrange = '0;
  assign rx_tready     = '0;
`endif

  dr_dfe #(
      .CFG(CFG)
  ) dut (
      .clk              (sys.clk),
      .rst_n            (sys.rst_n),
      .frame_strobe     (sys.frame_strobe),
      .s_axil_awvalid   (axil.awvalid),
      .s_axil_awready   (axil.awready),
      .s_axil_awaddr    (axil.awaddr),
      .s_axil_wvalid    (axil.wvalid),
      .s_axil_wready    (axil.wready),
      .s_axil_wdata     (axil.wdata),
      .s_axil_wstrb     (axil.wstrb),
      .s_axil_bvalid    (axil.bvalid),
      .s_axil_bready    (axil.bready),
      .s_axil_bresp     (axil.bresp),
      .s_axil_arvalid   (axil.arvalid),
      .s_axil_arready   (axil.arready),
      .s_axil_araddr    (axil.araddr),
      .s_axil_rvalid    (axil.rvalid),
      .s_axil_rready    (axil.rready),
      .s_axil_rdata     (axil.rdata),
      .s_axil_rresp     (axil.rresp),
      .irq              (sys.irq),
      .s_axis_car_tvalid(car_tvalid),
      .s_axis_car_tready(car_tready),
      .s_axis_car_tdata (car_tdata),
      .dac_data         (dac_data),
      .dac_valid        (dac_valid),
      .obs_select       (obs.select),
      .obs_select_valid (obs.select_valid),
      .obs_data         (obs.data),
      .obs_valid        (obs.valid),
      .obs_overrange    (obs.overrange),
      .adc_data         (adc_data),
      .adc_valid        (adc_valid),
      .adc_overrange    (adc_overrange),
      .rx_atten         (rx_atten),
      .m_axis_rx_tvalid (rx_tvalid),
      .m_axis_rx_tready (rx_tready),
      .m_axis_rx_tdata  (rx_tdata),
      .m_axis_rx_tuser  (rx_tuser)
  );

  // Test selection and run
  initial begin
    string           name;
    dr_test_base     test;
    dr_env           env;
    longint unsigned limit;

    // rst_n falls just after time zero so that the reset has an edge
    sys.rst_n = 1;
    sys.frame_strobe = 0;
    obs.data = '0;
    obs.valid = 0;
    obs.overrange = 0;
    dr_tb_pkg::sys_vif = sys;
    dr_tb_pkg::axil_vif = axil;
    dr_tb_pkg::obs_vif = obs;

`ifdef DR_TESTS_REGS
    dr_regs_tests_pkg::register_tests();
`endif
`ifdef DR_TESTS_METRICS
    dr_metrics_tests_pkg::register_tests();
`endif
`ifdef DR_TESTS_TX
    dr_tx_tests_pkg::register_tests();
`endif
`ifdef DR_TESTS_ADAPT
    dr_adapt_tests_pkg::register_tests();
`endif
`ifdef DR_TESTS_RX
    dr_rx_tests_pkg::register_tests();
    dr_rx_tdd_tests_pkg::register_tests();
`endif

    if (!$value$plusargs("TEST=%s", name)) begin
      $display("no +TEST=<name> given, tests in this build:");
      dr_test_registry::list();
      dr_report::error("no test selected");
      dr_report::finish();
    end
    test = dr_test_registry::create(name);
    if (test == null) begin
      $display("tests in this build:");
      dr_test_registry::list();
      dr_report::error($sformatf("unknown test %s", name));
      dr_report::finish();
    end

    // Interface handles are set by the generate blocks at time zero
    #1ps;
    sys.rst_n = 0;
    env = new(CFG);
    test.env = env;
    limit = test.cycle_limit;
    void'($value$plusargs("CYCLE_LIMIT=%d", limit));
    dr_report::info($sformatf("test %s, %0d paths, cycle limit %0d", name, PATHS, limit));
    env.start();
    fork
      env.watchdog.run(limit);
    join_none

    test.startup();
    test.run();
    test.final_check();
    dr_report::finish();
  end
endmodule
