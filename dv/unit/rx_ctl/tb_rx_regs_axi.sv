// Receive pages over AXI4-Lite through dr_regs, with and without receive chains

module rx_regs_axi_harness
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT
) (
    input  logic clk,
    input  logic rst_n,
    output bit   done,
    output int   errors
);
  timeunit 1ns; timeprecision 1ps;

  localparam int P = CFG.paths;
  localparam logic [17:0] PAGE_BASE = 18'h0A000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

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

  dr_path_cfg_t [P-1:0] path_cfg;
  dr_duc_cfg_t [P-1:0] shadow_carriers;
  logic commit;
  logic [P-1:0] build_start;
  dr_tdd_cfg_t shadow_table;
  logic [P-1:0] shadow_path_enable;
  logic commit_armed;
  logic builds_busy;
  logic decision_slot;
  logic commit_take;
  logic commit_apply;
  logic timer_sync;
  logic commit_deferred;
  logic table_late;
  logic strobe_mismatch;
  logic strobe_missing;
  logic [P-1:0] dpd_req_valid;
  dr_dpd_req_t dpd_req;
  logic [P-1:0] protect_clear;
  logic [P-1:0] meter_peak_clear;
  dr_side_t [P-1:0] side;
  logic engine_req_valid;
  dr_reg_req_t engine_req;
  logic engine_rsp_valid;
  logic rx_req_valid;
  logic rx_req_ready;
  dr_reg_req_t rx_req;
  logic rx_rsp_valid;
  dr_reg_rsp_t rx_rsp;
  dr_rx_cfg_t [P-1:0] rx_cfg;
  dr_rx_event_t [P-1:0] rx_events = '0;
  dr_rx_timing_t [P-1:0] rx_timing;
  dr_rx_side_t [P-1:0] rx_side;
  logic [P-1:0] rx_switch;
  logic [P-1:0] rx_epoch;
  logic rx_irq;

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
      .build_busy        ('0),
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
      .dpd_req_ready     ('0),
      .dpd_req           (dpd_req),
      .dpd_rsp_valid     ('0),
      .dpd_rsp           ('0),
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
      .underflow         ('0),
      .combiner_sat      ('0),
      .cfr_dropped       ('0),
      .dpd_sat           ('0),
      .tx_sat            ('0),
      .protect_event     ('0),
      .meter_avg         ('0),
      .meter_peak        ('0),
      .protect_clear     (protect_clear),
      .meter_peak_clear  (meter_peak_clear)
  );

  dr_tdd #(
      .CFG(CFG)
  ) u_tdd (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_strobe      (frame_strobe),
      .frame_strobe_q    (),
      .shadow_table      (shadow_table),
      .shadow_path_enable(shadow_path_enable),
      .commit_armed      (commit_armed),
      .builds_busy       (builds_busy),
      .decision_slot     (decision_slot),
      .commit_take       (commit_take),
      .commit_apply      (commit_apply),
      .timer_sync        (timer_sync),
      .commit_deferred   (commit_deferred),
      .table_late        (table_late),
      .strobe_mismatch   (strobe_mismatch),
      .strobe_missing    (strobe_missing),
      .side              (side),
      .rx_timing         (rx_timing),
      .rx_side           (rx_side),
      .rx_switch         (rx_switch)
  );

  dr_regs_rx #(
      .CFG(CFG)
  ) u_regs_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (rx_req_valid),
      .req_ready    (rx_req_ready),
      .req          (rx_req),
      .rsp_valid    (rx_rsp_valid),
      .rsp          (rx_rsp),
      .decision_slot(decision_slot),
      .commit_armed (commit_armed),
      .builds_busy  (builds_busy),
      .commit_take  (commit_take),
      .commit_apply (commit_apply),
      .cfg          (rx_cfg),
      .events       (rx_events),
      .status       ('0),
      .epoch        (rx_epoch),
      .irq          (rx_irq)
  );

  always_comb begin
    for (int p = 0; p < P; p++) begin
      rx_timing[p] = rx_cfg[p].timing;
      rx_epoch[p]  = rx_side[p].epoch;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR rx_chains=%0d: %s", CFG.rx_chains, message);
  endfunction

  task automatic axil_write(input logic [17:0] addr, input logic [31:0] data,
                            output logic [1:0] resp, output int waited);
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
    waited  = 0;
    while (!bvalid) begin
      @(posedge clk);
      @(negedge clk);
      waited++;
    end
    resp = bresp;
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

  task automatic expect_write(input logic [17:0] addr, input logic [31:0] data,
                              input logic [1:0] expected);
    logic [1:0] resp;
    int waited;
    axil_write(addr, data, resp, waited);
    if (resp !== expected) fail($sformatf("write 0x%05h answered %0d", addr, resp));
  endtask

  task automatic expect_read(input logic [17:0] addr, input logic [31:0] value,
                             input logic [1:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    if (resp !== expected) fail($sformatf("read 0x%05h answered %0d", addr, resp));
    if (expected == OKAY && data !== value) begin
      fail($sformatf("read 0x%05h returned 0x%08h, expected 0x%08h", addr, data, value));
    end
  endtask

  localparam logic [7:0] OFFSETS[15] = '{
      8'h00,
      8'h04,
      8'h08,
      8'h10,
      8'h14,
      8'h20,
      8'h24,
      8'h30,
      8'h34,
      8'h40,
      8'h44,
      8'h50,
      8'h54,
      8'h58,
      8'h5C
  };
  localparam logic [31:0] MASKS[15] = '{
      32'h0000_00F3,
      32'h03FF_03FF,
      32'h0000_03FF,
      32'hFFFF_0007,
      32'hFFFF_FFFF,
      32'hFFFF_0007,
      32'hFFFF_FFFF,
      32'hFFFF_0007,
      32'hFFFF_FFFF,
      32'hFFFF_0007,
      32'hFFFF_FFFF,
      32'hFF0F_3F01,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_3F3F
  };

  function automatic logic [17:0] page(int p, logic [7:0] offset);
    return PAGE_BASE + 18'(p * 'h100) + 18'(offset);
  endfunction

  // Every field through AXI4-Lite, the errors, a commit with a held write,
  // and a counter read
  task automatic test_chains();
    logic [31:0] values[P][15];
    logic [17:0] bad[$];
    logic [1:0] resp;
    int waited;

    for (int p = 0; p < P; p++) begin
      foreach (OFFSETS[i]) begin
        values[p][i] = $urandom();
        expect_write(page(p, OFFSETS[i]), values[p][i], OKAY);
      end
    end
    for (int p = 0; p < P; p++) begin
      foreach (OFFSETS[i]) expect_read(page(p, OFFSETS[i]), values[p][i] & MASKS[i], OKAY);
    end

    // Unmapped offsets, missing paths, the reserved half and an unaligned address
    bad = '{
        18'h0A00C,
        18'h0A018,
        18'h0A0D4,
        18'h0A0DC,
        page(P, 8'h00),
        18'h0A800,
        18'h0AFFC,
        18'h0A002
    };
    foreach (bad[i]) begin
      expect_write(bad[i], 32'h1, SLVERR);
      expect_read(bad[i], 32'h0, SLVERR);
    end

    // A write with a byte strobe low answers SLVERR and changes nothing
    wstrb = 4'h7;
    expect_write(page(0, 8'h54), 32'hDEAD_BEEF, SLVERR);
    wstrb = 4'hF;
    expect_read(page(0, 8'h54), values[0][12], OKAY);

    // The settings reach cfg only through a commit, taken here at a first
    // strobe that also synchronizes the timer
    if (rx_cfg[0].agc.high_threshold !== '0) fail("cfg changed before a commit");
    expect_write(18'h00100, 32'd2000, OKAY);
    expect_write(18'h00008, 32'h1, OKAY);

    // The arm counts as a pulse build for a few cycles, which would defer
    // the commit
    repeat (10) @(negedge clk);
    frame_strobe = 1'b1;
    @(negedge clk);
    frame_strobe = 1'b0;
    repeat (4) @(posedge clk);
    for (int p = 0; p < P; p++) begin
      if (rx_cfg[p].agc.high_threshold !== values[p][12]) fail("committed AGC_HIGH");
      if (rx_cfg[p].timing.offset !== values[p][2][9:0]) fail("committed RX_OFFSET");
    end

    // A page write issued after the next take waits for the apply and stays
    // out of the committed settings
    expect_write(18'h00008, 32'h1, OKAY);
    do @(posedge clk); while (!commit_take);
    axil_write(page(1, 8'h54), 32'h0BAD_CAFE, resp, waited);
    if (resp !== OKAY) fail("held page write answered an error");
    if (waited < 500)
      fail($sformatf("page write after the take answered after %0d cycles", waited));
    repeat (4) @(posedge clk);
    if (rx_cfg[1].agc.high_threshold !== values[1][12]) fail("held write reached cfg");
    expect_read(page(1, 8'h54), 32'h0BAD_CAFE, OKAY);

    // Counter and interrupt bit through AXI4-Lite
    @(negedge clk);
    rx_events[1].fifo_drop[2] = 1'b1;
    repeat (5) @(negedge clk);
    rx_events[1].fifo_drop[2] = 1'b0;
    expect_read(page(1, 8'hE8), 32'd5, OKAY);
    expect_read(page(1, 8'hE8), 32'd0, OKAY);
    expect_read(page(1, 8'h84), 32'h0000_0400, OKAY);
    expect_write(page(1, 8'h88), 32'h0000_0400, OKAY);
    repeat (2) @(posedge clk);
    if (rx_irq !== 1'b1) fail("receive interrupt not raised");
    expect_write(page(1, 8'h84), 32'h0000_0400, OKAY);
    repeat (2) @(posedge clk);
    if (rx_irq !== 1'b0) fail("receive interrupt not cleared");
  endtask

  // Without receive chains the range reads zero and answers OKAY
  task automatic test_none();
    logic [17:0] addrs[$] = '{18'h0A000, 18'h0A054, 18'h0A0C0, 18'h0A800, 18'h0AFFC};
    foreach (addrs[i]) begin
      expect_write(addrs[i], 32'hFFFF_FFFF, OKAY);
      expect_read(addrs[i], 32'h0, OKAY);
    end
    expect_read(18'h09FFC, 32'h0, SLVERR);
  endtask

  initial begin
    errors = 0;
    done   = 0;
    @(posedge rst_n);
    repeat (4) @(posedge clk);
    if (CFG.rx_chains != 0) test_chains();
    else test_none();
    done = 1;
  end

endmodule

module tb_rx_regs_axi;
  timeunit 1ns; timeprecision 1ps;
  import dr_pkg::*;

  localparam dr_cfg_t CFG_RX = '{
      paths: 2,
      carriers: 4,
      generators: 6,
      pulse_taps: 255,
      branches: 8,
      lut_bins: 128,
      coeffs: 32,
      capture_depth: 8192,
      memory_depth: 16,
      rx_chains: 1
  };
  localparam dr_cfg_t CFG_NONE = '{
      paths: 2,
      carriers: 4,
      generators: 6,
      pulse_taps: 255,
      branches: 8,
      lut_bins: 128,
      coeffs: 32,
      capture_depth: 8192,
      memory_depth: 16,
      rx_chains: 0
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   done_rx;
  bit   done_none;
  int   errors_rx;
  int   errors_none;

  always #1 clk = !clk;

  rx_regs_axi_harness #(
      .CFG(CFG_RX)
  ) u_rx (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_rx),
      .errors(errors_rx)
  );

  rx_regs_axi_harness #(
      .CFG(CFG_NONE)
  ) u_none (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_none),
      .errors(errors_none)
  );

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      wait (done_rx && done_none);
      begin
        repeat (20000) @(posedge clk);
        $display("ERROR: timeout");
        errors_rx++;
      end
    join_any
    if (errors_rx + errors_none == 0) begin
      $display("PASS");
    end else begin
      $display("%0d errors", errors_rx + errors_none);
      $display("FAIL");
    end
    $finish;
  end

endmodule
