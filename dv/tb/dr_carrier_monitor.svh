// Reports every accepted carrier beat with its handshake edge
class dr_carrier_monitor;
  virtual dr_axis_if vifs     [$];
  int                paths;
  int                carriers;
  virtual dr_sys_if  sys;
  dr_listener        listeners[$];
  longint unsigned   beats;

  function new(virtual dr_sys_if sys, int paths, int carriers);
    this.sys = sys;
    this.paths = paths;
    this.carriers = carriers;
  endfunction

  task run();
    forever begin
      @(posedge sys.clk);
      foreach (vifs[i]) begin
        if (vifs[i].tvalid === 1'b1 && vifs[i].tready === 1'b1) begin
          dr_carrier_beat_t beat;
          beat.path = i / carriers;
          beat.carrier = i % carriers;
          beat.cycle = sys.cycle;
          beat.data = vifs[i].tdata;
          beats++;
          foreach (listeners[j]) listeners[j].carrier_beat(beat);
        end
      end
    end
  endtask
endclass
