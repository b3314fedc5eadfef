// Checks that no port accepts or answers while the block is in reset
//
// The quiet span covers every edge at which rst_n is low, the edge at which
// it is first seen high and the two after it, which are the two cycles of the
// synchronizer's release.
class dr_reset_checker;
  localparam int unsigned RELEASE_EDGES = 3;

  virtual dr_sys_if  sys;
  virtual dr_axil_if axil;
  virtual dr_axis_if car_vifs     [$];
  virtual dr_dac_if  dac_vifs     [$];
  dr_listener        listeners    [$];

  longint unsigned   quiet_edges;
  longint unsigned   last_release;
  longint unsigned   last_assert;
  int unsigned       resets;

  local int unsigned release_left;
  local bit          in_reset;

  function new(virtual dr_sys_if sys, virtual dr_axil_if axil);
    this.sys  = sys;
    this.axil = axil;
  endfunction

  task run();
    forever begin
      @(posedge sys.clk);
      step();
    end
  endtask

  local function void step();
    longint unsigned cycle = sys.cycle;
    bit quiet;

    if (sys.rst_n !== 1'b1) begin
      if (!in_reset) begin
        in_reset = 1;
        resets++;
        last_assert = cycle;
        foreach (listeners[i]) listeners[i].reset(1, cycle);
      end
      release_left = RELEASE_EDGES;
      quiet = 1;
    end else begin
      if (in_reset) begin
        in_reset = 0;
        last_release = cycle;
        foreach (listeners[i]) listeners[i].reset(0, cycle);
      end
      quiet = release_left != 0;
      if (release_left != 0) release_left--;
    end
    if (!quiet) return;

    // Simulation models an asynchronous reset by its falling edge. A reset
    // net inside the design that starts low from the random initial state
    // has no such edge, and the flops behind it are only reset by edge 0
    // itself, so the check starts at edge 1.
    if (cycle == 0) return;

    quiet_edges++;
    if (axil.awready !== 1'b0) complain(cycle, "s_axil_awready");
    if (axil.wready !== 1'b0) complain(cycle, "s_axil_wready");
    if (axil.arready !== 1'b0) complain(cycle, "s_axil_arready");
    if (axil.bvalid !== 1'b0) complain(cycle, "s_axil_bvalid");
    if (axil.rvalid !== 1'b0) complain(cycle, "s_axil_rvalid");
    if (sys.irq !== 1'b0) complain(cycle, "irq");
    foreach (car_vifs[i])
    if (car_vifs[i].tready !== 1'b0) complain(cycle, $sformatf("s_axis_car_tready stream %0d", i));
    foreach (dac_vifs[i])
    if (dac_vifs[i].valid !== 1'b0) complain(cycle, $sformatf("dac_valid[%0d]", i));
  endfunction

  local function void complain(longint unsigned cycle, string name);
    dr_report::error($sformatf("reset: %s not low at cycle %0d (reset span)", name, cycle));
  endfunction
endclass
