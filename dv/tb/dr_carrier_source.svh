// Carrier stream source for one path and carrier

typedef enum {
  DR_SOURCE_STEADY,
  DR_SOURCE_BURSTY
} dr_source_mode_e;

// Sample k is due at start + (k - lead) * period plus a random offset inside
// its own period. Backpressure makes it late, and the source catches up
// afterwards because the schedule is absolute. In bursty mode a group of
// samples is sometimes held back and then sent back to back, and single
// samples are sometimes dropped, both of which make the carrier underflow.
class dr_carrier_source;
  virtual dr_axis_if            vif;
  virtual dr_sys_if             sys;
  int                           path;
  int                           carrier;

  dr_source_mode_e              mode                 = DR_SOURCE_STEADY;
  int unsigned                  period               = 3;
  int unsigned                  lead                 = 2;
  int unsigned                  hold_percent         = 2;
  int unsigned                  hold_max_periods     = 8;
  int unsigned                  drop_percent         = 2;
  bit                           loop                 = 1;

  bit                    [31:0] samples         [$];
  int unsigned                  sent;
  int unsigned                  dropped;

  local bit                     running;
  local bit                     offering;
  local longint unsigned        position;
  local longint unsigned        start_cycle;
  local longint unsigned        due_cycle;
  local longint unsigned        hold_until;

  function new(virtual dr_axis_if vif, virtual dr_sys_if sys, int path, int carrier);
    this.vif = vif;
    this.sys = sys;
    this.path = path;
    this.carrier = carrier;
  endfunction

  // Period in cycles of a carrier rate code (0 122.88, 1 61.44, 2 30.72 MS/s)
  static function int unsigned rate_period(int unsigned rate);
    return 3 << rate;
  endfunction

  function void set_samples(const ref bit [31:0] values[$]);
    samples = values;
  endfunction

  function void start();
    running = 1;
    position = 0;
    sent = 0;
    dropped = 0;
    start_cycle = sys.cycle + 1;
    hold_until = 0;
    schedule();
  endfunction

  // Finishes the beat on the bus, then goes quiet
  function void stop();
    running = 0;
  endfunction

  function bit finished();
    return !loop && position >= samples.size() && !offering;
  endfunction

  local function void schedule();
    longint signed nominal = longint'(start_cycle) + (longint'(position) - longint'(lead)) * period;
    if (nominal < longint'(start_cycle)) nominal = start_cycle;
    due_cycle = longint'(nominal) + $urandom_range(period - 1, 0);
    if (mode == DR_SOURCE_BURSTY) begin
      if (due_cycle >= hold_until && $urandom_range(99, 0) < hold_percent)
        hold_until = due_cycle + period * $urandom_range(hold_max_periods, 1);
      if (due_cycle < hold_until) due_cycle = hold_until;
    end
  endfunction

  task run();
    vif.tvalid <= 0;
    vif.tdata  <= '0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  local function void step();
    if (offering && vif.tvalid && vif.tready) begin
      offering = 0;
      sent++;
      position++;
      schedule();
    end

    if (!offering && running && samples.size() != 0 && sys.cycle + 1 >= due_cycle) begin
      if (!loop && position >= samples.size()) running = 0;
      if (running && mode == DR_SOURCE_BURSTY && $urandom_range(99, 0) < drop_percent) begin
        dropped++;
        position++;
        schedule();
      end else if (running) begin
        offering = 1;
      end
    end

    if (offering) begin
      vif.tvalid <= 1;
      vif.tdata  <= samples[position%samples.size()];
    end else begin
      vif.tvalid <= 0;
    end
  endfunction
endclass
