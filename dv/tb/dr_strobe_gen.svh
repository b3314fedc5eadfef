// Frame strobe, one cycle every frame_length cycles
//
// A strobe "at cycle n" is sampled high at the port at edge n. move_next
// shifts only the next strobe and the later ones follow it, skip_next leaves
// one out. double_next adds a strobe in the cycle after the next one, and the
// later strobes follow the added one.
//
// dr_dfe registers the port strobe once, so the listeners hear each strobe
// at n + 1, the cycle the block counts from. The register is held clear
// until the reset synchronizer has released, and a strobe sampled before
// that, or one whose register is cleared by a new reset, is never heard.
class dr_strobe_gen;
  localparam longint unsigned PORT_TO_BLOCK = 1;
  localparam int unsigned RELEASE_EDGES = 3;

  virtual dr_sys_if      sys;
  dr_listener            listeners      [$];

  longint unsigned       frame_length;
  longint unsigned       strobes        [$];
  longint unsigned       seen           [$];

  local bit              running;
  local longint unsigned next_cycle;
  local bit              skip_pending;
  local bit              double_pending;
  local longint unsigned driven_cycle;
  local bit              registered;
  local int unsigned     high_edges;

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

  // Cycle in which the block will see the next strobe
  function longint unsigned next_block_strobe();
    return next_cycle + PORT_TO_BLOCK;
  endfunction

  // Cycle in which the block sees a strobe driven at the port in port_cycle
  static function longint block_cycle(longint port_cycle);
    return port_cycle + longint'(PORT_TO_BLOCK);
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

    if (sys.rst_n !== 1'b1) high_edges = 0;
    else if (high_edges < RELEASE_EDGES) high_edges++;

    // Port register
    if (registered && sys.rst_n === 1'b1) begin
      seen.push_back(cycle);
      foreach (listeners[i]) listeners[i].frame_strobe(cycle);
    end
    registered = 0;
    if (driven_cycle == cycle && cycle != 0) begin
      strobes.push_back(cycle);
      registered = high_edges >= RELEASE_EDGES;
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
