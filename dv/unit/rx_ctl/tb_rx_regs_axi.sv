// Receive pages over AXI4-Lite through dr_regs, with and without receive chains

module rx_regs_axi_harness
  import dr_pkg::*, tb_unit_pkg::*;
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
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Stand-ins the receive bench leaves idle
  logic [P-1:0] build_busy = '0;
  logic [P-1:0] dpd_req_ready = '0;
  logic [P-1:0] dpd_rsp_valid = '0;
  dr_dpd_rsp_t [P-1:0] dpd_rsp = '0;
  logic [P-1:0][CFG.carriers-1:0] underflow = '0;
  logic [P-1:0] protect_event = '0;

  // Receive pages behind dr_regs
  logic rx_req_ready;
  logic rx_rsp_valid;
  dr_reg_rsp_t rx_rsp;
  dr_rx_timing_t [P-1:0] rx_timing;
  dr_rx_event_t [P-1:0] rx_events = '0;
  dr_rx_status_t [P-1:0] rx_status = '0;

  `include "tb_regs_core.svh"
  `include "tb_rx_pages.svh"

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR rx_chains=%0d: %s", CFG.rx_chains, message);
  endfunction

  task automatic expect_write(input logic [17:0] addr, input logic [31:0] data,
                              input logic [1:0] expected);
    logic [1:0] resp;
    int done_cycle;
    axil_write(addr, data, resp, done_cycle);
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

  // Every field through AXI4-Lite, the errors, a commit with a held write,
  // and a counter read
  task automatic test_chains();
    logic [31:0] values[P][RX_SHADOW_COUNT];
    logic [17:0] bad[$];
    logic [1:0] resp;
    int start_cycle;
    int done_cycle;

    for (int p = 0; p < P; p++) begin
      foreach (RX_SHADOW_OFFSETS[i]) begin
        values[p][i] = $urandom();
        expect_write(rx_page(p, RX_SHADOW_OFFSETS[i]), values[p][i], OKAY);
      end
    end
    for (int p = 0; p < P; p++) begin
      foreach (RX_SHADOW_OFFSETS[i])
      expect_read(rx_page(p, RX_SHADOW_OFFSETS[i]), values[p][i] & RX_SHADOW_MASKS[i], OKAY);
    end

    // Unmapped offsets, missing paths, the reserved half and an unaligned address
    bad = '{
        18'h0A00C,
        18'h0A018,
        18'h0A0D4,
        18'h0A0DC,
        rx_page(P, 8'h00),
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
    expect_write(rx_page(0, 8'h54), 32'hDEAD_BEEF, SLVERR);
    wstrb = 4'hF;
    expect_read(rx_page(0, 8'h54), values[0][12], OKAY);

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
    start_cycle = cycle;
    axil_write(rx_page(1, 8'h54), 32'h0BAD_CAFE, resp, done_cycle);
    if (resp !== OKAY) fail("held page write answered an error");
    if (done_cycle - start_cycle < 500)
      fail($sformatf("page write after the take answered after %0d cycles", done_cycle - start_cycle
           ));
    repeat (4) @(posedge clk);
    if (rx_cfg[1].agc.high_threshold !== values[1][12]) fail("held write reached cfg");
    expect_read(rx_page(1, 8'h54), 32'h0BAD_CAFE, OKAY);

    // Counter and interrupt bit through AXI4-Lite
    @(negedge clk);
    rx_events[1].fifo_drop[2] = 1'b1;
    repeat (5) @(negedge clk);
    rx_events[1].fifo_drop[2] = 1'b0;
    expect_read(rx_page(1, 8'hE8), 32'd5, OKAY);
    expect_read(rx_page(1, 8'hE8), 32'd0, OKAY);
    expect_read(rx_page(1, 8'h84), 32'h0000_0400, OKAY);
    expect_write(rx_page(1, 8'h88), 32'h0000_0400, OKAY);
    repeat (2) @(posedge clk);
    if (rx_irq !== 1'b1) fail("receive interrupt not raised");
    expect_write(rx_page(1, 8'h84), 32'h0000_0400, OKAY);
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
  import tb_unit_pkg::unit_cfg;

  localparam dr_cfg_t CFG_RX = unit_cfg(2, 1);
  localparam dr_cfg_t CFG_NONE = unit_cfg(2, 0);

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
