// Fails the test once it has run a given number of cycles
class dr_watchdog;
  virtual dr_sys_if sys;
  longint unsigned  limit;

  function new(virtual dr_sys_if sys);
    this.sys = sys;
  endfunction

  task run(longint unsigned limit);
    this.limit = limit;
    while (sys.cycle < limit) @(posedge sys.clk);
    dr_report::error($sformatf("watchdog: test still running after %0d cycles", limit));
    dr_report::finish();
  endtask
endclass
