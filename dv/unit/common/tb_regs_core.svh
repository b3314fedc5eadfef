// dr_regs and dr_tdd of a register unit bench, with an AXI4-Lite master
// driven at the falling edge. The including module declares clk, rst_n, CFG
// and P, and the stand-ins it drives: build_busy, the actuator port
// (dpd_req_ready, dpd_rsp_valid, dpd_rsp), the receive-page port
// (rx_req_ready, rx_rsp_valid, rx_rsp), underflow, protect_event and
// rx_timing.

  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // AXI4-Lite master
  logic frame_strobe = 1'b0;
  logic awvalid = 1'b0;
  logic awready;
  logic [17:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = 4'hF;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [17:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  // dr_regs outputs
  dr_path_cfg_t [P-1:0] path_cfg;
  dr_duc_cfg_t [P-1:0] shadow_carriers;
  logic commit;
  logic [P-1:0] build_start;
  dr_tdd_cfg_t shadow_table;
  logic [P-1:0] shadow_path_enable;
  logic commit_armed;
  logic builds_busy;
  logic [P-1:0] dpd_req_valid;
  dr_dpd_req_t dpd_req;
  logic [P-1:0] protect_clear;
  logic [P-1:0] meter_peak_clear;
  logic engine_req_valid;
  dr_reg_req_t engine_req;
  logic engine_rsp_valid;
  logic rx_req_valid;
  dr_reg_req_t rx_req;

  `include "tb_tdd.svh"

  // Engine stand-in, every access answers SLVERR a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_rsp_valid <= 1'b0;
    end else begin
      engine_rsp_valid <= engine_req_valid;
    end
  end

  dr_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_awaddr     (awaddr),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_bresp      (bresp),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_araddr     (araddr),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .irq               (irq),
      .path_cfg          (path_cfg),
      .shadow_carriers   (shadow_carriers),
      .commit            (commit),
      .build_start       (build_start),
      .build_busy        (build_busy),
      .shadow_table      (shadow_table),
      .shadow_path_enable(shadow_path_enable),
      .commit_armed      (commit_armed),
      .builds_busy       (builds_busy),
      .commit_take       (commit_take),
      .commit_apply      (commit_apply),
      .timer_sync        (timer_sync),
      .commit_deferred   (commit_deferred),
      .table_late        (table_late),
      .strobe_mismatch   (strobe_mismatch),
      .strobe_missing    (strobe_missing),
      .dpd_req_valid     (dpd_req_valid),
      .dpd_req_ready     (dpd_req_ready),
      .dpd_req           (dpd_req),
      .dpd_rsp_valid     (dpd_rsp_valid),
      .dpd_rsp           (dpd_rsp),
      .reg_req_valid     (engine_req_valid),
      .reg_req_ready     (1'b1),
      .reg_req           (engine_req),
      .reg_rsp_valid     (engine_rsp_valid),
      .reg_rsp           ('{error: 1'b1, rdata: '0}),
      .event_pulse       ('0),
      .rx_req_valid      (rx_req_valid),
      .rx_req_ready      (rx_req_ready),
      .rx_req            (rx_req),
      .rx_rsp_valid      (rx_rsp_valid),
      .rx_rsp            (rx_rsp),
      .dpd_status        ('0),
      .protect           ('0),
      .pulse_valid       ('0),
      .underflow         (underflow),
      .combiner_sat      ('0),
      .cfr_dropped       ('0),
      .dpd_sat           ('0),
      .tx_sat            ('0),
      .protect_event     (protect_event),
      .meter_avg         ('0),
      .meter_peak        ('0),
      .protect_clear     (protect_clear),
      .meter_peak_clear  (meter_peak_clear)
  );

  // One write, with the cycle in which bvalid was seen
  task automatic axil_write(input logic [17:0] addr, input logic [31:0] data,
                            output logic [1:0] resp, output int done_cycle);
    @(negedge clk);
    awvalid = 1;
    wvalid  = 1;
    awaddr  = addr;
    wdata   = data;
    bready  = 1;
    do @(posedge clk); while (!(awready && wready));
    @(negedge clk);
    awvalid = 0;
    wvalid  = 0;
    while (!bvalid) begin
      @(posedge clk);
      @(negedge clk);
    end
    resp = bresp;
    done_cycle = cycle;
    @(posedge clk);
    @(negedge clk);
    bready = 0;
  endtask

  task automatic axil_read(input logic [17:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1;
    araddr  = addr;
    rready  = 1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 0;
    while (!rvalid) begin
      @(posedge clk);
      @(negedge clk);
    end
    data = rdata;
    resp = rresp;
    @(posedge clk);
    @(negedge clk);
    rready = 0;
  endtask
