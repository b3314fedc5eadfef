// Consumer of one receive carrier stream
//
// tready follows a dr_rand_ready pacing, drawn again whenever the test asks.
// hold forces it low, as a consumer that stops reading would.
class dr_rx_sink;
  virtual dr_rx_axis_if vif;
  int                   path;
  int                   carrier;

  dr_rand_ready         pace;
  bit                   hold;
  longint unsigned      beats;
  longint unsigned      held_cycles;

  local int unsigned    stall_left;

  function new(virtual dr_rx_axis_if vif, int path, int carrier);
    this.vif = vif;
    this.path = path;
    this.carrier = carrier;
    pace = new($sformatf("path %0d carrier %0d tready", path, carrier));
    pace.mode = DR_READY_ALWAYS;
    pace.ready_percent = 100;
  endfunction

  // New pacing, narrowed by the caller's bounds
  function void draw(int unsigned ready_low = 50, int unsigned ready_high = 100,
                     bit allow_always = 1);
    pace.require(
        pace.randomize() with {
        ready_percent inside {[ready_low : ready_high]};
        !allow_always -> mode != DR_READY_ALWAYS;
        });
    stall_left = 0;
  endfunction

  function void always_ready();
    pace.mode  = DR_READY_ALWAYS;
    stall_left = 0;
  endfunction

  task run();
    vif.tready <= 0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  local function void step();
    bit ready;
    if (vif.tvalid === 1'b1 && vif.tready === 1'b1) beats++;
    if (hold) held_cycles++;

    case (pace.mode)
      DR_READY_ALWAYS: ready = 1;
      DR_READY_RANDOM: ready = $urandom_range(99, 0) < pace.ready_percent;
      default: begin
        if (stall_left == 0 && $urandom_range(99, 0) < pace.stall_percent)
          stall_left = $urandom_range(pace.stall_max, 1);
        if (stall_left != 0) begin
          stall_left--;
          ready = 0;
        end else ready = $urandom_range(99, 0) < pace.ready_percent;
      end
    endcase

    // A consumer may drive tready in reset too, and the design must ignore it
    vif.tready <= ready && !hold;
  endfunction
endclass
