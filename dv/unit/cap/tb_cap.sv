// Unit bench of dr_cap against the transaction-level model
module tb_cap;
  timeunit 1ns; timeprecision 1ps;
  import dr_pkg::*;
  import dr_model_pkg::*;

  // Three paths keep the build small and give the tap mux a count that is
  // not a power of two
  localparam dr_cfg_t CFG = tb_unit_pkg::unit_cfg(3, 1'b0);
  localparam int P = CFG.paths;
  localparam int DEPTH = CFG.capture_depth;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam longint WATCHDOG = 64'sd12_000_000;

  // Injected events, one bit each, on the path of the capture
  localparam int unsigned HIT_OVERRANGE = 1 << 0;
  localparam int unsigned HIT_INVALID = 1 << 1;
  localparam int unsigned HIT_FULL0 = 1 << 2;
  localparam int unsigned HIT_FULL1 = 1 << 3;
  localparam int unsigned HIT_PROTECT = 1 << 4;
  localparam int unsigned HIT_GAIN = 1 << 5;
  localparam int unsigned HIT_BANK = 1 << 6;
  localparam int unsigned HIT_CLOSE = 1 << 7;
  localparam int unsigned HIT_DOWN = 1 << 8;
  localparam int unsigned HIT_TOGGLE = 1 << 9;

  // One capture request and how the testbench treats it
  class capture_setting;
    rand bit          [DR_PATH_W-1:0] path;
    rand bit          [          3:0] length_log2;
    rand int unsigned                 trigger_offset;
    rand int unsigned                 loop_delay;
    rand int unsigned                 floor_percent;
    rand int unsigned                 response_wait;
    rand int unsigned                 gap;
    rand int unsigned                 ramp_log2;
    rand int                          spare;
    randc bit         [          3:0] disturb;
    rand int unsigned                 disturb_rate;
    rand bit                          read_back;
    rand bit                          early_offer;

    constraint c_path {path < P;}

    constraint c_length {
      length_log2 inside {[10 : 13]};
      length_log2 dist {
        10 := 6,
        11 := 3,
        12 := 2,
        13 := 1
      };
    }

    constraint c_offset {
      trigger_offset dist {
        0 := 3,
        [1 : 4] := 2,
        [5 : 200] := 4,
        [201 : 2000] := 1
      };
    }

    constraint c_delay {
      loop_delay < 1024;
      loop_delay dist {
        0 := 2,
        [1 : 9] := 4,
        [10 : 200] := 3,
        [201 : 1023] := 1
      };
    }

    constraint c_floor {
      floor_percent dist {
        0 := 5,
        [1 : 80] := 2,
        [81 : 130] := 2
      };
    }

    constraint c_response {
      response_wait dist {
        0 := 4,
        [1 : 3] := 3,
        [4 : 40] := 2
      };
    }

    // Gaps of 0 and 1 open the window before the first cycle that counts
    constraint c_window {
      gap dist {
        0 := 1,
        1 := 1,
        [2 : 4] := 3,
        [5 : 300] := 5
      };
      ramp_log2 <= 8;
      spare dist {
        -1 := 1,
        0 := 1,
        [1 : 400] := 8,
        [-300 : -2] := 1
      };
    }

    // Each of the ten disturbances comes once in every 16 draws
    constraint c_disturb {
      disturb <= 15;
      disturb_rate inside {[20 : 1500]};
    }
  endclass

  // Free-running TX windows of one path
  class window_setting;
    rand int unsigned gap;
    rand int unsigned length;
    rand int unsigned ramp_log2;

    constraint c_shape {
      gap dist {
        0 := 1,
        [1 : 8] := 2,
        [9 : 600] := 6
      };
      length inside {[300 : 9000]};
      ramp_log2 <= 8;
    }
  endclass

  class path_stream;
    typedef struct {
      bit          open;
      int unsigned cycles;
      int unsigned ramp_log2;
    } segment_t;

    segment_t      plan        [$];
    window_setting draw;
    bit            open;
    bit            window_seq;
    bit            epoch;
    int unsigned   left;
    int unsigned   length;
    int unsigned   position;
    int unsigned   ramp_log2;
    int unsigned   ramp_cycles;
    int unsigned   amplitude;

    function new();
      draw = new();
      open = 0;
      window_seq = 0;
      epoch = 0;
      left = 0;
      amplitude = 12000;
    endfunction

    static function int unsigned ramp_of(int unsigned log2);
      return log2 == 0 ? 0 : 1 << (log2 - 1);
    endfunction

    // From the next cycle on: closed for gap cycles, then one window
    function void restart(int unsigned gap, int unsigned cycles, int unsigned log2);
      plan.delete();
      if (gap > 0) plan.push_back('{0, gap, 0});
      plan.push_back('{1, cycles, log2});
      left = 0;
    endfunction

    function void append(bit is_open, int unsigned cycles, int unsigned log2);
      plan.push_back('{is_open, cycles, log2});
    endfunction

    function dr_side_t next();
      dr_side_t side;
      if (left == 0) begin
        segment_t segment;
        if (plan.size() == 0) begin
          if (!draw.randomize()) $fatal(1, "window randomize failed");
          if (draw.gap > 0) plan.push_back('{0, draw.gap, 0});
          plan.push_back('{1, draw.length, draw.ramp_log2});
        end
        segment = plan.pop_front();
        if (segment.open) window_seq = !window_seq;
        open = segment.open;
        left = segment.cycles;
        length = segment.cycles;
        position = 0;
        ramp_log2 = segment.open ? segment.ramp_log2 : 0;
        ramp_cycles = ramp_of(ramp_log2);
      end
      side = '0;
      side.window = open;
      side.window_seq = window_seq;
      side.epoch = epoch;
      if (open) begin
        side.ramp_log2 = 4'(ramp_log2);
        if (position < ramp_cycles) begin
          side.ramp = DR_RAMP_UP;
          side.ramp_step = 7'(position);
        end else if (position >= length - ramp_cycles) begin
          side.ramp = DR_RAMP_DOWN;
          side.ramp_step = 7'(position - (length - ramp_cycles));
        end
      end
      position++;
      left--;
      return side;
    endfunction
  endclass

  // Coverage of finished captures, reads and resets
  covergroup cg_capture with function sample (
      int unsigned status,
      int unsigned length_log2,
      int unsigned delay_kind,
      int unsigned offset_kind,
      bit ramp,
      bit toggled,
      int unsigned path,
      int unsigned place,
      bit tie,
      int unsigned wait_kind
  );
    cp_status: coverpoint status {bins code[] = {[0 : 7]};}
    cp_length: coverpoint length_log2 {bins length[] = {[10 : 13]};}
    cp_delay: coverpoint delay_kind {
      bins zero = {0}; bins odd = {1}; bins even = {2}; bins long_odd = {3}; bins long_even = {4};
    }
    cp_parity: coverpoint delay_kind {bins even = {0, 2, 4}; bins odd = {1, 3};}
    cp_offset: coverpoint offset_kind {bins zero = {0}; bins short = {1}; bins long = {2};}
    cp_ramp: coverpoint ramp;
    cp_toggled: coverpoint toggled;
    cp_path: coverpoint path {bins path[] = {[0 : P - 1]};}
    cp_place: coverpoint place {bins first = {1}; bins last = {2}; bins middle = {3};}
    cp_tie: coverpoint tie;
    cp_wait: coverpoint wait_kind {bins at_once = {0}; bins short = {1}; bins long = {2};}
    x_status_parity: cross cp_status, cp_parity;
  endgroup

  covergroup cg_read with function sample (
      bit software, bit refused, bit observation, int unsigned region
  );
    cp_port: coverpoint software;
    cp_refused: coverpoint refused iff (software);
    cp_buffer: coverpoint observation;
    cp_region: coverpoint region {bins bottom = {0}; bins middle = {1}; bins top = {2};}
    x_software: cross cp_refused, cp_buffer iff (software);
    x_region: cross cp_port, cp_buffer, cp_region;
  endgroup

  covergroup cg_reset with function sample (int unsigned phase);
    cp_phase: coverpoint phase {
      bins idle = {0};
      bins wait_edge = {1};
      bins armed = {2};
      bins run = {3};
      bins drain = {4};
      bins respond = {5};
      bins software_read = {6};
    }
  endgroup

  // Ports
  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   req_valid;
  logic                                   req_ready;
  dr_cap_req_t                            req;
  logic                                   rsp_valid;
  logic                                   rsp_ready;
  dr_cap_rsp_t                            rsp;
  dr_pair_t       [          P-1:0]       capture_tap;
  logic           [          P-1:0]       protect;
  logic           [          P-1:0]       gain_change;
  dr_dpd_status_t [          P-1:0]       dpd_status;
  logic           [   DR_LANES-1:0][31:0] obs_data;
  logic                                   obs_valid;
  logic                                   obs_overrange;
  logic                                   rd_valid;
  dr_cap_rd_req_t                         rd_req;
  dr_cap_rd_rsp_t                         rd_rsp;
  logic                                   hold;
  logic                                   sw_valid;
  logic                                   sw_ready;
  logic           [DR_CAP_ADDR_W:0]       sw_addr;
  logic                                   sw_rsp_valid;
  logic                                   sw_rsp_error;
  logic           [           31:0]       sw_rsp_data;
  logic                                   busy;

  always #1 clk = ~clk;

  dr_cap #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req          (req),
      .rsp_valid    (rsp_valid),
      .rsp_ready    (rsp_ready),
      .rsp          (rsp),
      .capture_tap  (capture_tap),
      .protect      (protect),
      .gain_change  (gain_change),
      .dpd_status   (dpd_status),
      .obs_data     (obs_data),
      .obs_valid    (obs_valid),
      .obs_overrange(obs_overrange),
      .rd_valid     (rd_valid),
      .rd_req       (rd_req),
      .rd_rsp       (rd_rsp),
      .hold         (hold),
      .sw_valid     (sw_valid),
      .sw_ready     (sw_ready),
      .sw_addr      (sw_addr),
      .sw_rsp_valid (sw_rsp_valid),
      .sw_rsp_error (sw_rsp_error),
      .sw_rsp_data  (sw_rsp_data),
      .busy         (busy)
  );

  dr_cap_model                      model;
  capture_setting                   setting;
  path_stream                       streams                  [P];
  cg_capture                        capture_coverage;
  cg_read                           read_coverage;
  cg_reset                          reset_coverage;

  string                            test_name;
  int                               errors = 0;
  longint                           cycle = 0;

  // Stimulus state driven by the scenarios between cycles
  bit                               offer = 0;
  dr_cap_req_t                      offer_req;
  bit                               offer_planned = 0;
  int unsigned                      plan_gap;
  int unsigned                      plan_length;
  int unsigned                      plan_ramp_log2;
  longint                           planned_request;
  longint                           planned_start;
  longint                           planned_last;
  int unsigned                      response_wait = 0;
  int unsigned                      response_waited = 0;
  bit                               hold_level = 1;
  bit                               hold_free = 0;
  int unsigned                      disturb = 0;
  int unsigned                      disturb_rate = 1;
  bit                               noise = 1;
  int unsigned                      reset_left = 0;
  bit             [          P-1:0] bank = '0;
  int unsigned                      hits                     [longint];
  int unsigned                      hit_path = 0;
  dr_iq_t                           fixed_reference          [longint];
  bit             [DR_CAP_ADDR_W:0] sw_plan                  [$];
  dr_cap_rd_req_t                   rd_plan                  [$];

  // Counts for the end of the run
  int unsigned                      status_count             [8];
  int unsigned                      captures = 0;
  int unsigned                      ties = 0;
  int unsigned                      sw_checked = 0;
  int unsigned                      sw_refused = 0;
  int unsigned                      rd_checked = 0;
  int unsigned                      resets = 0;
  int unsigned                      toggled_edges = 0;
  int unsigned                      late_windows = 0;
  int unsigned                      first_cycle_requests = 0;

  function void fail(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("cycle %0d: %s", cycle, message);
  endfunction

  function automatic dr_iq_t random_iq(int unsigned amplitude);
    dr_iq_t sample;
    sample.i = dr_real_t'($signed($urandom_range(2 * amplitude)) - $signed(amplitude));
    sample.q = dr_real_t'($signed($urandom_range(2 * amplitude)) - $signed(amplitude));
    return sample;
  endfunction

  function automatic int unsigned region_of(int unsigned address);
    if (address == 0) return 0;
    if (address == DEPTH - 1) return 2;
    return 1;
  endfunction

  // Inputs of one cycle
  task automatic drive();
    int unsigned hit;
    dr_side_t    side;

    // Window plan of a capture whose request is taken in this cycle
    if (offer && offer_planned && model.ready_now()) begin
      streams[offer_req.path].restart(plan_gap, plan_length, plan_ramp_log2);
      planned_request = cycle;
      planned_start = cycle + plan_gap + path_stream::ramp_of(plan_ramp_log2) +
          offer_req.trigger_offset;
      planned_last = planned_start + (offer_req.loop_delay + 1) / 2 +
          (1 << (offer_req.length_log2 - 1)) - 1;
      offer_planned = 0;
    end

    hit = hits.exists(cycle) ? hits[cycle] : 0;
    if (disturb != 0 && model.busy_now() && $urandom_range(disturb_rate - 1) == 0) hit |= disturb;
    if (hit & HIT_TOGGLE) streams[hit_path].window_seq = !streams[hit_path].window_seq;
    if (hit & HIT_BANK) bank[hit_path] = !bank[hit_path];

    for (int p = 0; p < P; p++) begin
      side = streams[p].next();
      if (p == hit_path && (hit & HIT_CLOSE)) begin
        side.window = 1'b0;
        side.ramp   = DR_RAMP_NONE;
      end
      if (p == hit_path && (hit & HIT_DOWN)) side.ramp = DR_RAMP_DOWN;
      capture_tap[p].side = side;
      for (int lane = 0; lane < DR_LANES; lane++) begin
        longint index;
        index = 2 * cycle + lane;
        if (p == hit_path && fixed_reference.exists(index))
          capture_tap[p].lane[lane] = fixed_reference[index];
        else capture_tap[p].lane[lane] = random_iq(streams[p].amplitude);
      end
      protect[p] = (p == hit_path) ? ((hit & HIT_PROTECT) != 0) : (noise && $urandom_range(7) == 0);
      gain_change[p] = (p == hit_path) ?
          ((hit & HIT_GAIN) != 0) : (noise && $urandom_range(15) == 0);
      if (p != hit_path && noise && $urandom_range(31) == 0) bank[p] = !bank[p];
      dpd_status[p] = '{
          active_bank: bank[p],
          bank_valid: 2'($urandom),
          bank_pending: 2'($urandom),
          pair_wait: 1'($urandom)
      };
    end

    // Observation, never at full scale unless injected
    for (int lane = 0; lane < DR_LANES; lane++) begin
      dr_iq_t sample;
      sample = random_iq(32766);
      if (sample.i == -16'sd32766 && $urandom_range(1)) sample.i = -16'sd32767;
      if ((lane == 0 && (hit & HIT_FULL0)) || (lane == 1 && (hit & HIT_FULL1))) begin
        case ($urandom_range(
            3
        ))
          0: sample.i = 16'sh7fff;
          1: sample.i = 16'sh8000;
          2: sample.q = 16'sh7fff;
          default: sample.q = 16'sh8000;
        endcase
      end
      obs_data[lane] = sample;
    end
    obs_valid = (hit & HIT_INVALID) == 0;
    obs_overrange = (hit & HIT_OVERRANGE) != 0;

    // Request, response and reads
    req_valid = offer;
    req = offer ? offer_req :
        make_request($urandom_range(P - 1), $urandom_range(10, 13), $urandom, $urandom, $urandom);
    if (model.responding()) begin
      rsp_ready = response_waited >= response_wait;
      response_waited++;
    end else begin
      rsp_ready = $urandom_range(1);
      response_waited = 0;
    end
    hold = hold_level || (hold_free && $urandom_range(1));
    sw_valid = sw_plan.size() > 0;
    sw_addr = sw_valid ? sw_plan[0] : (DR_CAP_ADDR_W + 1)'($urandom);
    rd_valid = rd_plan.size() > 0;
    rd_req.reference = rd_valid ? rd_plan[0].reference : DR_CAP_ADDR_W'($urandom);
    rd_req.observation = rd_valid ? rd_plan[0].observation : DR_CAP_ADDR_W'($urandom);
  endtask

  // Outputs of the cycle against the model, then the model takes the inputs
  task automatic check();
    dr_cap_model::port_t   in;
    dr_cap_model::expect_t expected;
    bit                    software_read;

    in.rst_n = rst_n;
    in.req_valid = req_valid;
    in.req = req;
    in.rsp_ready = rsp_ready;
    in.tap = '0;
    in.protect = '0;
    in.gain_change = '0;
    in.active_bank = '0;
    for (int p = 0; p < P; p++) begin
      in.tap[p] = capture_tap[p];
      in.protect[p] = protect[p];
      in.gain_change[p] = gain_change[p];
      in.active_bank[p] = dpd_status[p].active_bank;
    end
    for (int lane = 0; lane < DR_LANES; lane++) in.obs[lane] = obs_data[lane];
    in.obs_valid = obs_valid;
    in.obs_overrange = obs_overrange;
    in.rd_valid = rd_valid;
    in.rd_req = rd_req;
    in.hold = hold;
    in.sw_valid = sw_valid;
    in.sw_addr = sw_addr;
    software_read = rst_n && model.sw_ready_now() && sw_valid;
    model.step(in, expected);

    if (req_ready !== expected.req_ready)
      fail($sformatf("req_ready %b, model %b", req_ready, expected.req_ready));
    if (busy !== expected.busy) fail($sformatf("busy %b, model %b", busy, expected.busy));
    if (rsp_valid !== expected.rsp_valid)
      fail($sformatf("rsp_valid %b, model %b", rsp_valid, expected.rsp_valid));
    else if (expected.rsp_valid && rsp !== expected.rsp)
      fail($sformatf(
           "rsp status %0d bank %b power %0d, model %0d %b %0d",
           rsp.status,
           rsp.bank,
           rsp.reference_power,
           expected.rsp.status,
           expected.rsp.bank,
           expected.rsp.reference_power
           ));
    if (sw_ready !== expected.sw_ready)
      fail($sformatf("sw_ready %b, model %b", sw_ready, expected.sw_ready));
    if (sw_rsp_valid !== expected.sw_rsp_valid) begin
      fail($sformatf("sw_rsp_valid %b, model %b", sw_rsp_valid, expected.sw_rsp_valid));
    end else if (expected.sw_rsp_valid) begin
      if (sw_rsp_error !== expected.sw_rsp_error)
        fail($sformatf("sw_rsp_error %b, model %b", sw_rsp_error, expected.sw_rsp_error));
      if (expected.sw_known) begin
        if (sw_rsp_data !== expected.sw_rsp_data)
          fail($sformatf("sw_rsp_data %h, model %h", sw_rsp_data, expected.sw_rsp_data));
        sw_checked++;
      end
      sw_refused += expected.sw_rsp_error;
    end
    if (expected.rd_rsp_valid) begin
      if (expected.rd_reference_known && rd_rsp.reference !== expected.rd_rsp.reference)
        fail($sformatf("rd_rsp reference %h, model %h", rd_rsp.reference, expected.rd_rsp.reference
             ));
      if (expected.rd_observation_known && rd_rsp.observation !== expected.rd_rsp.observation)
        fail($sformatf(
             "rd_rsp observation %h, model %h", rd_rsp.observation, expected.rd_rsp.observation));
      rd_checked += expected.rd_reference_known + expected.rd_observation_known;
    end

    // Plans move on when the model takes a transfer
    if (software_read) begin
      read_coverage.sample(1, hold, sw_addr[DR_CAP_ADDR_W], region_of(sw_addr[DR_CAP_ADDR_W-1:0]));
      void'(sw_plan.pop_front());
    end
    if (rst_n && rd_valid) begin
      read_coverage.sample(0, 0, 0, region_of(rd_req.reference));
      read_coverage.sample(0, 0, 1, region_of(rd_req.observation));
      void'(rd_plan.pop_front());
    end
    if (offer && model.phase != dr_cap_model::IDLE && model.current.request == cycle) offer = 0;

    while (model.finished.size() > 0) note_capture(model.finished.pop_front());
  endtask

  function void note_capture(dr_cap_model::capture_t done);
    int unsigned delay_kind;
    int unsigned offset_kind;
    int unsigned place;
    int unsigned wait_kind;
    longint range_first;
    longint range_last;
    int unsigned count;

    captures++;
    status_count[done.status]++;
    if (done.toggled) toggled_edges++;
    if (done.edge_seen && done.on_edge > done.request + 300) late_windows++;

    // Position of the reject in the range of the winning cause
    place = 0;
    range_first = done.start;
    range_last = done.last;
    case (done.status)
      DR_CAP_OVERRANGE, DR_CAP_OBS_INVALID: range_first = done.start + done.loop_delay / 2;
      DR_CAP_WINDOW_END: begin
        range_first = done.on_edge;
        range_last  = done.start + (1 << (done.length_log2 - 1)) - 1;
      end
      DR_CAP_BANK_CHANGE: range_first = done.start + 1;
      default: ;
    endcase
    if (done.status != DR_CAP_OK && done.status != DR_CAP_LOW_POWER && done.edge_seen) begin
      if (done.decided == range_first) place = 1;
      else if (done.decided == range_last) place = 2;
      else place = 3;
    end
    count = $countones(done.causes);
    if (count > 1) ties++;

    if (done.loop_delay == 0) delay_kind = 0;
    else if (done.loop_delay <= 64) delay_kind = done.loop_delay % 2 ? 1 : 2;
    else delay_kind = done.loop_delay % 2 ? 3 : 4;
    offset_kind = done.trigger_offset == 0 ? 0 : done.trigger_offset <= 8 ? 1 : 2;
    wait_kind   = done.taken == done.response ? 0 : done.taken - done.response <= 3 ? 1 : 2;
    capture_coverage.sample(done.status, done.length_log2, delay_kind, offset_kind,
                            done.edge_seen && done.ramp_end > done.on_edge, done.toggled, done.path,
                            place, count > 1, wait_kind);
  endfunction

  // The cycle process drives, checks in the middle of the low phase and
  // moves to the next falling edge. Scenarios wait for its event and set up
  // the next cycle before it drives, because it drives a little after the
  // edge. A reset is asserted between the edges.
  event cycle_done;
  bit   running = 0;

  initial begin
    wait (running);
    forever begin
      #0.05;
      drive();
      if (reset_left > 0) begin
        #0.2 rst_n = 1'b0;
        #0.25;
      end else begin
        #0.45;
      end
      check();
      @(negedge clk);
      cycle++;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end
      if (cycle > WATCHDOG) $fatal(1, "watchdog at cycle %0d", cycle);
      ->cycle_done;
    end
  end

  task automatic tick();
    @(cycle_done);
  endtask

  task automatic ticks(longint count);
    repeat (count) tick();
  endtask

  task automatic wait_idle();
    while (!model.ready_now()) tick();
  endtask

  // Request a capture. With a plan, the path's window is laid out from the
  // cycle the request is taken: gap cycles closed, then a window that covers
  // the capture and spare cycles more before its ramp-down.
  task automatic request(dr_cap_req_t value, bit planned, int unsigned gap, int unsigned ramp_log2,
                         int spare);
    int unsigned ramp;
    ramp = path_stream::ramp_of(ramp_log2);
    offer_req = value;
    offer = 1;
    hit_path = value.path;
    hits.delete();
    if (planned) begin
      plan_gap = gap;
      plan_ramp_log2 = ramp_log2;
      plan_length = 2 * ramp + value.trigger_offset + (1 << (value.length_log2 - 1)) + spare;
      offer_planned = 1;
    end
    hold_level = 1;
    hold_free  = 0;
    while (offer) tick();
  endtask

  // A window held open across the request, toggled toggle cycles after it
  task automatic request_toggled(dr_cap_req_t value, int unsigned toggle);
    offer_req = value;
    offer = 1;
    hit_path = value.path;
    hits.delete();
    hits[cycle+toggle] = HIT_TOGGLE;
    hold_level = 1;
    hold_free = 0;
    while (offer) tick();
  endtask

  task automatic finish_capture(int unsigned wait_cycles);
    response_wait = wait_cycles;
    while (model.phase != dr_cap_model::IDLE) tick();
    response_wait = 0;
  endtask

  // Read both buffers through the alignment port, then release the buffers
  task automatic read_back(int unsigned count, bit shuffle);
    int unsigned order[$];
    for (int unsigned a = 0; a < count; a++) order.push_back(a);
    if (shuffle) order.shuffle();
    hold_level = 1;
    ticks(2);
    foreach (order[k]) begin
      dr_cap_rd_req_t value;
      value.reference   = DR_CAP_ADDR_W'(order[k]);
      value.observation = DR_CAP_ADDR_W'(shuffle ? order[count-1-k] : order[k]);
      rd_plan.push_back(value);
    end
    while (rd_plan.size() > 0) tick();
    ticks(3);
  endtask

  // Software reads with the buffers free, hold toggling at random
  task automatic software_reads(int unsigned count, int unsigned limit, bit toggle);
    hold_level = 0;
    hold_free  = toggle;
    repeat (count) sw_plan.push_back({1'($urandom), DR_CAP_ADDR_W'($urandom_range(limit - 1))});
    while (sw_plan.size() > 0) tick();
    ticks(4);
    hold_free = 0;
  endtask

  function automatic dr_cap_req_t make_request(int unsigned path, int unsigned length_log2,
                                               int unsigned offset, int unsigned delay,
                                               logic [31:0] power_floor);
    dr_cap_req_t value;
    value.path = DR_PATH_W'(path);
    value.length_log2 = DR_CAP_LEN_W'(length_log2);
    value.trigger_offset = DR_TIME_W'(offset);
    value.loop_delay = DR_LOOP_DELAY_W'(delay);
    value.power_floor = power_floor;
    return value;
  endfunction

  function automatic dr_cap_req_t drawn_request();
    return make_request(setting.path, setting.length_log2, setting.trigger_offset,
                        setting.loop_delay, 0);
  endfunction

  // A full capture of path 0, so that every address of both buffers is known
  task automatic prime();
    request(make_request(0, 13, 3, 0, 0), 1, 2, 2, 20);
    finish_capture(0);
    if (status_count[DR_CAP_OK] == 0) fail("the priming capture was not accepted");
  endtask

  task automatic check_outcome(dr_cap_status_e status, string what);
    dr_cap_model::capture_t last;
    last = model.current;
    if (last.status != status)
      fail($sformatf(
           "%s: the model gives status %0d, the scenario aims at %0d", what, last.status, status));
  endtask

  // Directed capture with one injected event relative to its start
  task automatic injected(int unsigned path, int unsigned length_log2, int unsigned delay,
                          int unsigned events, longint at, bit from_last, dr_cap_status_e status,
                          string what);
    dr_cap_req_t value;
    value = make_request(path, length_log2, $urandom_range(0, 6), delay, 0);
    request(value, 1, $urandom_range(2, 6), $urandom_range(0, 4), 200);
    hits[(from_last?planned_last : planned_start)+at] = events;
    finish_capture($urandom_range(0, 2));
    check_outcome(status, what);
    read_back(1 << length_log2, 0);
  endtask

  // Trigger, window and delay rules
  task automatic scenario_trigger();
    dr_cap_req_t value;

    // Earliest on-edge, no ramp, no offset, every length
    for (int unsigned length = 10; length <= 13; length++) begin
      value = make_request(length % P, length, 0, length - 10, 0);
      request(value, 1, 2, 0, 0);
      finish_capture(0);
      check_outcome(DR_CAP_OK, "earliest on-edge");
      if (model.current.start != model.current.request + 2) fail("capture did not start at h + 2");
      read_back(1 << length, 1);
    end

    // A window that opens in h + 1 is not used, the next one is
    value = make_request(1, 10, 5, 3, 0);
    request(value, 1, 1, 2, 40);
    streams[1].append(0, 100, 0);
    streams[1].append(1, 800, 3);
    finish_capture(0);
    check_outcome(DR_CAP_OK, "window opened in h + 1");
    if (model.current.on_edge != model.current.request + 1 + 561 + 100)
      fail("the capture did not take the second window");
    read_back(1024, 0);

    // A window held open across the request, toggled in h + 1 and in h + 2
    for (int unsigned toggle = 1; toggle <= 2; toggle++) begin
      wait_idle();
      streams[2].restart(0, 100000, 0);
      ticks(20);
      value = make_request(2, 10, 7, 1, 0);
      request_toggled(value, toggle);
      if (toggle == 1) begin
        tick();
        streams[2].restart(50, 700, 1);
      end
      finish_capture(0);
      check_outcome(DR_CAP_OK, "toggled window");
      if (toggle == 2 && model.current.on_edge != model.current.request + 2)
        fail("a toggle in h + 2 was not taken as the on-edge");
      if (toggle == 1 && model.current.on_edge == model.current.request + 1)
        fail("a toggle in h + 1 was taken");
      streams[2].restart(30, 1000, 2);
      read_back(1024, 1);
    end

    // Every ramp length and a spread of offsets and delays
    for (int unsigned log2 = 0; log2 <= 8; log2++) begin
      int unsigned offsets[3] = '{0, 1, 37};
      foreach (offsets[k]) begin
        value =
            make_request((log2 + k) % P, 10 + (log2 + k) % 2, offsets[k], (log2 * 7 + k) % 12, 0);
        request(value, 1, 2 + k, log2, k);
        finish_capture(k);
        check_outcome(DR_CAP_OK, "ramp and offset");
      end
    end
    read_back(2048, 0);

    // Window ends: during the ramp, during the offset, at the last reference
    // pair and one cycle after it
    value = make_request(0, 10, 20, 4, 0);
    request(value, 1, 3, 5, 0);
    hits[planned_request+3+8] = HIT_CLOSE;
    finish_capture(1);
    check_outcome(DR_CAP_WINDOW_END, "closed in the ramp");
    if (model.current.started || model.current.decided != model.current.on_edge + 8)
      fail("the ramp close was not rejected in its cycle");

    value = make_request(1, 11, 50, 9, 0);
    request(value, 1, 4, 3, 0);
    hits[planned_start-1] = HIT_CLOSE;
    finish_capture(0);
    check_outcome(DR_CAP_WINDOW_END, "closed in the offset");

    for (int unsigned spare = 0; spare <= 1; spare++) begin
      for (int unsigned log2 = 0; log2 <= 4; log2 += 4) begin
        value = make_request(2, 10 + spare, 6, 301 + spare, 0);
        request(value, 1, 2, log2, spare == 0 ? -1 : 0);
        finish_capture(0);
        check_outcome(spare == 0 ? DR_CAP_WINDOW_END : DR_CAP_OK, "window end at the last pair");
        read_back(1 << (10 + spare), 1);
      end
    end

    // A new window without a gap, and a ramp-down inside the capture
    injected(0, 11, 2, HIT_TOGGLE, 100, 0, DR_CAP_WINDOW_END, "toggle in the run");
    injected(1, 10, 0, HIT_DOWN, 0, 0, DR_CAP_WINDOW_END, "ramp-down at the start");
    injected(2, 10, 3, HIT_CLOSE, 511, 0, DR_CAP_WINDOW_END, "close at the last pair");
    injected(2, 10, 3, HIT_CLOSE, 512, 0, DR_CAP_OK, "close after the last pair");

    // Long loop delays
    for (int k = 0; k < 3; k++) begin
      int unsigned delays[3] = '{1023, 1022, 513};
      value = make_request(k, 10 + k, 11, delays[k], 0);
      request(value, 1, 2, 1, 5);
      finish_capture(0);
      check_outcome(DR_CAP_OK, "long loop delay");
      read_back(1 << (10 + k), 0);
    end
  endtask

  // Every reject cause at the edges of its range, and causes in one cycle
  task automatic scenario_rejects();
    int unsigned delays[4] = '{0, 1, 6, 33};
    foreach (delays[k]) begin
      int unsigned d;
      int unsigned path;
      int unsigned length;
      longint first_observed;
      d = delays[k];
      path = k % P;
      length = 10 + k % 2;
      first_observed = d / 2;

      // Observation causes from S + floor(D / 2) to C
      injected(path, length, d, HIT_OVERRANGE, first_observed, 0, DR_CAP_OVERRANGE,
               "overrange at the first observed cycle");
      injected(path, length, d, HIT_OVERRANGE, first_observed - 1, 0, DR_CAP_OK,
               "overrange before the range");
      injected(path, length, d, HIT_OVERRANGE, 0, 1, DR_CAP_OVERRANGE, "overrange at C");
      injected(path, length, d, HIT_OVERRANGE, 1, 1, DR_CAP_OK, "overrange after C");
      injected(path, length, d, HIT_INVALID, first_observed, 0, DR_CAP_OBS_INVALID,
               "invalid at the first observed cycle");
      injected(path, length, d, HIT_INVALID, first_observed - 1, 0, DR_CAP_OK,
               "invalid before the range");
      injected(path, length, d, HIT_INVALID, 0, 1, DR_CAP_OBS_INVALID, "invalid at C");
      injected(path, length, d, HIT_INVALID | HIT_OVERRANGE, 40, 0, DR_CAP_OBS_INVALID,
               "overrange without valid");

      // Full scale counts only on lanes that carry a sample
      injected(path, length, d, HIT_FULL0, first_observed, 0, d % 2 ? DR_CAP_OK : DR_CAP_OVERRANGE,
               "full scale on lane 0 of the first cycle");
      injected(path, length, d, HIT_FULL1, first_observed, 0, DR_CAP_OVERRANGE,
               "full scale on lane 1 of the first cycle");
      injected(path, length, d, HIT_FULL1, 0, 1, d % 2 ? DR_CAP_OK : DR_CAP_OVERRANGE,
               "full scale on lane 1 of C");
      injected(path, length, d, HIT_FULL0, 0, 1, DR_CAP_OVERRANGE, "full scale on lane 0 of C");
      injected(path, length, d, HIT_FULL0 | HIT_FULL1, first_observed - 1, 0, DR_CAP_OK,
               "full scale before the range");

      // Path causes from S to C, the bank from S + 1
      injected(path, length, d, HIT_PROTECT, 0, 0, DR_CAP_PROTECT, "protect at S");
      injected(path, length, d, HIT_PROTECT, -1, 0, DR_CAP_OK, "protect before S");
      injected(path, length, d, HIT_PROTECT, 0, 1, DR_CAP_PROTECT, "protect at C");
      injected(path, length, d, HIT_PROTECT, 1, 1, DR_CAP_OK, "protect after C");
      injected(path, length, d, HIT_GAIN, 0, 0, DR_CAP_GAIN_CHANGE, "gain change at S");
      injected(path, length, d, HIT_GAIN, -1, 0, DR_CAP_OK, "gain change before S");
      injected(path, length, d, HIT_GAIN, 0, 1, DR_CAP_GAIN_CHANGE, "gain change at C");
      injected(path, length, d, HIT_BANK, 0, 0, DR_CAP_OK, "bank change at S");
      injected(path, length, d, HIT_BANK, 1, 0, DR_CAP_BANK_CHANGE, "bank change at S + 1");
      injected(path, length, d, HIT_BANK, 0, 1, DR_CAP_BANK_CHANGE, "bank change at C");
      injected(path, length, d, HIT_BANK, 1, 1, DR_CAP_OK, "bank change after C");

      // Two or more causes in one cycle, the lowest code wins
      injected(path, length, d, HIT_OVERRANGE | HIT_PROTECT | HIT_GAIN, 200, 0, DR_CAP_OVERRANGE,
               "overrange with protect and gain");
      injected(path, length, d, HIT_INVALID | HIT_CLOSE, 100, 0, DR_CAP_OBS_INVALID,
               "invalid with window end");
      injected(path, length, d, HIT_DOWN | HIT_PROTECT | HIT_BANK, 50, 0, DR_CAP_WINDOW_END,
               "window end with protect and bank");
      injected(path, length, d, HIT_PROTECT | HIT_GAIN, 0, 1, DR_CAP_PROTECT,
               "protect with gain at C");
      injected(path, length, d, HIT_GAIN | HIT_BANK, 9, 0, DR_CAP_GAIN_CHANGE,
               "gain with bank change");
    end
  endtask

  // Reference samples of one capture at fixed values, by sample index
  function void fix_reference(longint start, int unsigned first, int unsigned count, dr_iq_t value);
    for (int unsigned n = first; n < first + count; n++) fixed_reference[2*start+n] = value;
  endfunction

  task automatic power_capture(int unsigned length_log2, int unsigned zeros, dr_iq_t loaded,
                               logic [31:0] power_floor, bit zeros_at_end, dr_cap_status_e status,
                               string what);
    dr_cap_req_t value;
    int unsigned samples;
    samples = 1 << length_log2;
    value   = make_request(length_log2 % P, length_log2, 4, length_log2 % 3, power_floor);
    request(value, 1, 3, 2, 10);
    fixed_reference.delete();
    fix_reference(planned_start, 0, samples, loaded);
    if (zeros_at_end) fix_reference(planned_start, samples - zeros, zeros, '0);
    else fix_reference(planned_start, 0, zeros, '0);
    finish_capture(1);
    check_outcome(status, what);
    fixed_reference.delete();
  endtask

  task automatic scenario_power();
    dr_iq_t loaded;
    dr_iq_t largest;
    logic [31:0] quarter[4];

    // 200 and then 25 empty samples against 400,000 (I = 600, Q = 200)
    loaded = dr_model_math::make_iq(600, 200);
    power_capture(10, 200, loaded, 300_000, 0, DR_CAP_LOW_POWER, "200 empty samples");
    if (model.current.status == DR_CAP_LOW_POWER && model.response.reference_power != 321_875)
      fail("the model misses the example mean of 321,875");
    power_capture(10, 25, loaded, 300_000, 0, DR_CAP_OK, "25 empty samples");

    // A floor at the quarter mean passes, one code above it fails
    for (int unsigned length = 10; length <= 13; length++) begin
      power_capture(length, 0, loaded, 400_000, 0, DR_CAP_OK, "mean at the floor");
      power_capture(length, 0, loaded, 400_001, 0, DR_CAP_LOW_POWER, "mean one below the floor");
      power_capture(length, 1 << (length - 2), loaded, 1, 1, DR_CAP_LOW_POWER,
                    "empty last quarter");
      power_capture(length, 1 << (length - 2), loaded, 0, 0, DR_CAP_OK, "empty quarter, no floor");
    end

    // Each quarter alone one sample short of the floor
    for (int q = 0; q < 4; q++) begin
      dr_cap_req_t value;
      value = make_request(1, 10, 2, 1, 400_000);
      request(value, 1, 2, 0, 3);
      fixed_reference.delete();
      fix_reference(planned_start, 0, 1024, loaded);
      fix_reference(planned_start, q * 256 + 17, 1, dr_model_math::make_iq(600, 199));
      finish_capture(0);
      check_outcome(DR_CAP_LOW_POWER, "one quarter short");
      fixed_reference.delete();
    end

    // The largest mean, every sample at (-32768, -32768)
    largest = dr_model_math::make_iq(-32768, -32768);
    power_capture(13, 0, largest, 32'h8000_0000, 0, DR_CAP_OK, "largest mean at the floor");
    if (model.response.reference_power != 32'h8000_0000) fail("the model misses the largest mean");
    power_capture(11, 0, largest, 32'hffff_ffff, 0, DR_CAP_LOW_POWER, "largest floor");
    read_back(2048, 0);
  endtask

  // Software reads against hold, and alignment reads
  task automatic scenario_reads();
    dr_cap_req_t value;

    // Ends and middle of both buffers, free and refused, in consecutive cycles
    hold_level = 0;
    for (int k = 0; k < 4; k++) begin
      int unsigned addresses[4] = '{0, 1, DEPTH / 2, DEPTH - 1};
      sw_plan.push_back({1'b0, DR_CAP_ADDR_W'(addresses[k])});
      sw_plan.push_back({1'b1, DR_CAP_ADDR_W'(addresses[k])});
    end
    while (sw_plan.size() > 0) tick();
    hold_level = 1;
    for (int k = 0; k < 2; k++) begin
      int unsigned addresses[2] = '{0, DEPTH - 1};
      sw_plan.push_back({1'b0, DR_CAP_ADDR_W'(addresses[k])});
      sw_plan.push_back({1'b1, DR_CAP_ADDR_W'(addresses[k])});
    end
    while (sw_plan.size() > 0) tick();
    ticks(4);
    software_reads(400, DEPTH, 1);

    // Refused while a capture runs, free from the cycle the response rises
    for (int k = 0; k < 6; k++) begin
      value = make_request(k % P, 10 + k % 4, k * 3, k * 5, 0);
      request(value, 1, 2 + k, k, 4);
      repeat (300) sw_plan.push_back({1'($urandom), DR_CAP_ADDR_W'($urandom)});
      while (!model.responding()) tick();
      sw_plan.delete();
      hold_level = 0;
      response_wait = k;
      repeat (k + 3) sw_plan.push_back({1'($urandom), DR_CAP_ADDR_W'($urandom_range(1023))});
      while (model.phase != dr_cap_model::IDLE || sw_plan.size() > 0) tick();
      response_wait = 0;
      ticks(4);
      software_reads(200, 1 << (10 + k % 4), 1);
      read_back(1 << (10 + k % 4), k % 2);
    end

    // Alignment reads at random addresses with gaps, and long stalls of the
    // response
    for (int k = 0; k < 4; k++) begin
      value = make_request(k % P, 11, 5, 2 * k + 1, 0);
      request(value, 1, 3, 2, 4);
      finish_capture(40 * k);
      hold_level = 1;
      ticks(2);
      repeat (600) begin
        dr_cap_rd_req_t read;
        read.reference   = DR_CAP_ADDR_W'($urandom);
        read.observation = DR_CAP_ADDR_W'($urandom);
        rd_plan.push_back(read);
        while (rd_plan.size() > 0) tick();
        if ($urandom_range(2) == 0) ticks($urandom_range(1, 4));
      end
      ticks(1);
      software_reads(100, DEPTH, 0);
    end
  endtask

  // Resets in every phase, each followed by a request in the first cycle
  task automatic reset_now(int unsigned length);
    int unsigned phase;
    case (model.phase)
      dr_cap_model::IDLE: phase = 0;
      dr_cap_model::WAIT: phase = 1;
      dr_cap_model::ARMED: phase = 2;
      dr_cap_model::RUN: phase = 3;
      dr_cap_model::DRAIN: phase = 4;
      default: phase = 5;
    endcase
    if (phase == 0 && model.sw_reads.size() > 0) phase = 6;
    reset_coverage.sample(phase);
    resets++;
    reset_left = length;
    hold_level = 1;
    while (reset_left > 0) tick();
  endtask

  task automatic request_after_reset(int unsigned path);
    dr_cap_req_t value;
    longint first;
    value = make_request(path, 10, 3, 1, 0);
    first = cycle;
    request(value, 1, 2, 1, 5);
    if (model.current.request != first + 1)
      fail($sformatf(
           "request offered in the first cycle after reset taken in %0d, not %0d",
           model.current.request,
           first + 1
           ));
    else first_cycle_requests++;
    finish_capture(0);
    check_outcome(DR_CAP_OK, "capture after reset");
  endtask

  task automatic scenario_reset();
    dr_cap_req_t value;

    // Idle, then during the wait, the ramp, the run, the drain and the response
    reset_now(1);
    request_after_reset(0);
    for (int k = 0; k < 6; k++) begin
      value = make_request(k % P, 10, 40, 3, 0);
      request(value, 1, k == 0 ? 300 : 4, 5, 4);
      case (k)
        0: ticks(1);
        1: begin
          while (model.phase != dr_cap_model::ARMED) tick();
          ticks(3);
        end
        2: while (model.phase != dr_cap_model::RUN) tick();
        3: begin
          while (model.phase != dr_cap_model::RUN) tick();
          ticks(300);
        end
        4: while (model.phase != dr_cap_model::DRAIN) tick();
        default: begin
          response_wait = 100;
          while (!model.responding()) tick();
          ticks(2);
        end
      endcase
      response_wait = 0;
      reset_now(1 + k % 3);
      request_after_reset((k + 1) % P);
      read_back(1024, 1);
    end

    // A reset in the middle of the writes, then the old data is read back
    value = make_request(2, 13, 0, 7, 0);
    request(value, 1, 2, 0, 0);
    ticks(1000 + $urandom_range(50));
    reset_now(2);
    read_back(DEPTH, 0);

    // Software reads in flight are dropped
    for (int unsigned gap = 0; gap < 3; gap++) begin
      hold_level = 0;
      sw_plan.push_back({1'b1, DR_CAP_ADDR_W'(100 + gap)});
      while (sw_plan.size() > 0) tick();
      ticks(gap);
      reset_now(1);
      request_after_reset(gap % P);
    end

    // Alignment reads in flight, then reads again after the reset
    hold_level = 1;
    ticks(2);
    repeat (10) rd_plan.push_back(dr_cap_rd_req_t'($urandom));
    ticks(5);
    rd_plan.delete();
    reset_now(1);
    ticks(3);
    read_back(256, 1);
    software_reads(64, DEPTH, 1);
  endtask

  // Resets in the writes of a capture, each followed by a full read-back
  task automatic scenario_reset_write();
    for (int k = 0; k < 6; k++) begin
      dr_cap_req_t value;
      value = make_request(k % P, 13, k, k * 3, 0);
      request(value, 1, 2, k % 3, 0);
      while (model.phase != dr_cap_model::RUN) tick();
      ticks($urandom_range(1, 4000));
      $display("reset in cycle %0d, capture of path %0d from S = %0d with D = %0d", cycle, k % P,
               model.current.start, model.current.loop_delay);
      reset_now(1 + k % 2);
      read_back(DEPTH, k % 2);
    end
  endtask

  // No on-edge within 2^22 cycles, and one in the last cycle that counts
  task automatic scenario_timeout();
    dr_cap_req_t value;

    // Window held open from before the request, so it never makes an on-edge
    streams[1].restart(0, 1 << 23, 0);
    ticks(10);
    value = make_request(1, 10, 0, 0, 0);
    request(value, 0, 0, 0, 0);
    noise = 0;
    finish_capture(0);
    check_outcome(DR_CAP_WINDOW_END, "time-out");
    if (model.current.decided != model.current.request + dr_cap_model::TIMEOUT + 1)
      fail("the time-out was not in h + 2^22 + 1");

    // Closed until h + 2^22 + 1, which is the last cycle that counts
    value = make_request(2, 10, 2, 1, 0);
    request(value, 1, dr_cap_model::TIMEOUT + 1, 1, 5);
    finish_capture(0);
    check_outcome(DR_CAP_OK, "on-edge in the last cycle");
    read_back(1024, 0);
    noise = 1;
  endtask

  // Random captures, disturbances and reads
  task automatic scenario_random(int unsigned count);
    repeat (count) begin
      dr_cap_req_t value;
      longint power;
      if (!setting.randomize()) $fatal(1, "setting randomize failed");
      value = drawn_request();
      power = 2 * longint'(streams[setting.path].amplitude) ** 2 / 3;
      value.power_floor = 32'(power * setting.floor_percent / 100);
      disturb = 0;
      case (setting.disturb)
        1: disturb = HIT_OVERRANGE;
        2: disturb = HIT_INVALID;
        3: disturb = HIT_FULL0;
        4: disturb = HIT_FULL1;
        5: disturb = HIT_PROTECT;
        6: disturb = HIT_GAIN;
        7: disturb = HIT_BANK;
        8: disturb = HIT_CLOSE;
        9: disturb = HIT_DOWN;
        10: disturb = HIT_TOGGLE;
        default: ;
      endcase
      disturb_rate  = setting.disturb_rate;
      response_wait = setting.response_wait;
      request(value, $urandom_range(3) != 0, setting.gap, setting.ramp_log2, setting.spare);
      while (!model.responding()) tick();
      disturb = 0;

      // The next request may wait at the port for this response to be taken
      if (setting.early_offer) continue;
      finish_capture(setting.response_wait);
      if (setting.read_back) read_back(1 << setting.length_log2, $urandom_range(1));
      if ($urandom_range(3) == 0) software_reads($urandom_range(1, 40), DEPTH, 1);
      streams[setting.path].amplitude = $urandom_range(300, 32767);
    end
  endtask

  function void require(bit condition, string what);
    if (!condition) fail($sformatf("the run did not reach: %s", what));
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    model   = new();
    setting = new();
    foreach (streams[p]) streams[p] = new();
    capture_coverage = new();
    read_coverage = new();
    reset_coverage = new();
    foreach (status_count[k]) status_count[k] = 0;
    capture_tap = '0;
    protect = '0;
    gain_change = '0;
    dpd_status = '0;
    obs_data = '0;
    obs_valid = 1'b0;
    obs_overrange = 1'b0;
    req_valid = 1'b0;
    req = '0;
    rsp_ready = 1'b0;
    rd_valid = 1'b0;
    rd_req = '0;
    hold = 1'b1;
    sw_valid = 1'b0;
    sw_addr = '0;

    // Reset from the start, checked like any other reset
    @(negedge clk);
    reset_left = 3;
    running = 1;
    while (reset_left > 0) tick();
    prime();
    read_back(DEPTH, 0);

    case (test_name)
      "trigger": scenario_trigger();
      "rejects": scenario_rejects();
      "power": scenario_power();
      "reads": scenario_reads();
      "reset": scenario_reset();
      "reset_write": scenario_reset_write();
      "timeout": scenario_timeout();
      default: scenario_random(150);
    endcase
    wait_idle();
    ticks(10);

    $display("%s: %0d cycles, %0d captures, %0d resets", test_name, cycle, captures, resets);
    $display("  status counts %0d ok, %0d overrange, %0d invalid, %0d window end, %0d protect,",
             status_count[0], status_count[1], status_count[2], status_count[3], status_count[4]);
    $display("  %0d low power, %0d gain change, %0d bank change, %0d ties", status_count[5],
             status_count[6], status_count[7], ties);
    $display("  %0d software answers checked, %0d refused, %0d alignment samples checked",
             sw_checked, sw_refused, rd_checked);

    require(rd_checked >= 2 * DEPTH, "a full read-back");
    case (test_name)
      "trigger": require(toggled_edges >= 1 && late_windows >= 1, "toggled and late windows");
      "rejects": begin
        for (int code = 1; code <= 7; code++)
        if (code != DR_CAP_LOW_POWER)
          require(status_count[code] > 0, $sformatf("status %0d", code));
        require(ties > 0, "two causes in one cycle");
      end
      "power": require(status_count[DR_CAP_LOW_POWER] >= 6, "low-power rejects");
      "reads": require(sw_checked > 500 && sw_refused > 100, "software reads");
      "reset": require(resets >= 10 && first_cycle_requests >= 8, "resets");
      "reset_write": require(resets >= 6, "resets in the writes");
      "timeout": require(status_count[DR_CAP_WINDOW_END] == 1, "one time-out");
      default: begin
        for (int code = 0; code <= 7; code++)
        require(status_count[code] > 0, $sformatf("status %0d", code));
      end
    endcase

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("%0d mismatches", errors);
      $display("FAIL");
    end
    $finish;
  end

endmodule
