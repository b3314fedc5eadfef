// Frame strobe, one cycle every frame_length cycles
//
// A strobe "at cycle n" is sampled high by the design at edge n. move_next
// shifts only the next strobe and the later ones follow it, skip_next leaves
// one out. double_next adds a strobe in the cycle after the next one, and the
// later strobes follow the added one.
class dr_strobe_gen;
  virtual dr_sys_if      sys;
  dr_listener            listeners      [$];

  longint unsigned       frame_length;
  longint unsigned       strobes        [$];

  local bit              running;
  local longint unsigned next_cycle;
  local bit              skip_pending;
  local bit              double_pending;
  local longint unsigned driven_cycle;

  function new(virtual dr_sys_if sys);
    this.sys = sys;
  endfunction

  // First strobe first_delay edges from now (at least 2)
  function void start(longint unsigned frame_length, longint unsigned first_delay = 2);
    this.frame_length = frame_length;
    next_cycle = sys.cycle + (first_delay < 2 ? 2 : first_delay);
    running = 1;
  endfunction

  function void stop();
    running = 0;
  endfunction

  function longint unsigned next_strobe();
    return next_cycle;
  endfunction

  function void move_next(longint signed delta);
    next_cycle = longint'(next_cycle) + delta;
  endfunction

  function void skip_next();
    skip_pending = 1;
  endfunction

  function void double_next();
    double_pending = 1;
  endfunction

  task wait_strobe();
    int unsigned count = strobes.size();
    while (strobes.size() == count) @(posedge sys.clk);
  endtask

  task run();
    sys.frame_strobe <= 0;
    forever begin
      @(posedge sys.clk);
      step();
    end
  endtask

  local function void step();
    longint unsigned cycle = sys.cycle;

    if (driven_cycle == cycle && cycle != 0) begin
      strobes.push_back(cycle);
      foreach (listeners[i]) listeners[i].frame_strobe(cycle);
    end

    if (running && cycle + 1 >= next_cycle) begin
      if (skip_pending) begin
        skip_pending = 0;
        sys.frame_strobe <= 0;
      end else begin
        sys.frame_strobe <= 1;
        driven_cycle = cycle + 1;
      end
      next_cycle = cycle + 1 + frame_length;
      if (double_pending && driven_cycle == cycle + 1) begin
        double_pending = 0;
        next_cycle = cycle + 2;
      end
    end else begin
      sys.frame_strobe <= 0;
    end
  endfunction
endclass
