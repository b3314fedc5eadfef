// Capture unit model, stepped once per cycle with the port values
class dr_cap_model;

  localparam longint TIMEOUT = 64'sd1 << 22;
  localparam int unsigned REJECT_RESPONSE = 2;
  localparam int unsigned DONE_RESPONSE = 6;
  localparam int unsigned SW_LATENCY = 3;
  localparam int unsigned RD_LATENCY = DR_CAP_RD_LAT;


  typedef enum {
    IDLE,
    WAIT,
    ARMED,
    RUN,
    DRAIN,
    RESPOND
  } phase_e;

  // Port values of one cycle
  typedef struct {
    bit                          rst_n;
    bit                          req_valid;
    dr_cap_req_t                 req;
    bit                          rsp_ready;
    dr_pair_t [DR_MAX_PATHS-1:0] tap;
    logic [DR_MAX_PATHS-1:0]     protect;
    logic [DR_MAX_PATHS-1:0]     gain_change;
    logic [DR_MAX_PATHS-1:0]     active_bank;
    dr_iq_t [DR_LANES-1:0]       obs;
    bit                          obs_valid;
    bit                          obs_overrange;
    bit                          rd_valid;
    dr_cap_rd_req_t              rd_req;
    bit                          hold;
    bit                          sw_valid;
    logic [DR_CAP_ADDR_W:0]      sw_addr;
  } port_t;

  // Outputs of one cycle. A read answer whose sample the model does not
  // know (never written, or written in the cycles around a reset) has its
  // known flag clear.
  typedef struct {
    bit             req_ready;
    bit             busy;
    bit             rsp_valid;
    dr_cap_rsp_t    rsp;
    bit             sw_ready;
    bit             sw_rsp_valid;
    bit             sw_rsp_error;
    logic [31:0]    sw_rsp_data;
    bit             sw_known;
    bit             rd_rsp_valid;
    dr_cap_rd_rsp_t rd_rsp;
    bit             rd_reference_known;
    bit             rd_observation_known;
  } expect_t;

  // One capture and the cycles of its timeline, for the testbench's
  // coverage and reports
  typedef struct {
    int unsigned    path;
    int unsigned    length_log2;
    int unsigned    loop_delay;
    longint         trigger_offset;
    longint         request;
    longint         on_edge;
    longint         ramp_end;
    longint         start;
    longint         last;
    bit             toggled;
    bit             edge_seen;
    bit             started;
    dr_cap_status_e status;
    longint         decided;
    int unsigned    causes;
    longint         response;
    longint         taken;
  } capture_t;

  typedef struct {
    longint      due;
    bit          error;
    bit          known;
    logic [31:0] data;
  } sw_read_t;

  typedef struct {
    longint         due;
    dr_cap_rd_rsp_t data;
    bit             reference_known;
    bit             observation_known;
  } rd_read_t;

  // Buffers, with the pair cycle of each write
  dr_iq_t      reference[int];
  dr_iq_t      observation[int];
  longint      reference_when[int];
  longint      observation_when[int];

  // A reset in cycle r may stop the writes of the pairs of r - 2 and r - 1
  localparam int unsigned RESET_WRITE_SPAN = 2;

  longint      now;
  bit          in_reset;
  int unsigned live_cycles;
  phase_e      phase;

  // Request and its timeline
  dr_cap_req_t req;
  int unsigned samples;
  dr_side_t    previous_side;
  bit          sequence_on_edge;
  bit          ramp_seen;
  bit          bank_at_start;
  bit          pending_valid;
  int          pending_address;
  dr_iq_t      pending_sample;
  longint      power_sum;
  longint      quarter_sum           [4];
  dr_cap_rsp_t response;
  longint      response_cycle;
  capture_t    current;

  sw_read_t    sw_reads              [$];
  rd_read_t    rd_reads              [$];

  // Finished captures, popped by the testbench
  capture_t    finished              [$];

  function new();
    reference.delete();
    observation.delete();
    reference_when.delete();
    observation_when.delete();
    now = 0;
    in_reset = 1;
    live_cycles = 0;
    abandon();
  endfunction

  local function void abandon();
    phase = IDLE;
    pending_valid = 0;
    sw_reads.delete();
    rd_reads.delete();
  endfunction

  // Samples whose writes were not issued before the reset cycle
  local function void forget_recent();
    int addresses[$];
    foreach (reference_when[a])
    if (reference_when[a] >= now - RESET_WRITE_SPAN) addresses.push_back(a);
    foreach (addresses[k]) begin
      reference.delete(addresses[k]);
      reference_when.delete(addresses[k]);
    end
    addresses.delete();
    foreach (observation_when[a])
    if (observation_when[a] >= now - RESET_WRITE_SPAN) addresses.push_back(a);
    foreach (addresses[k]) begin
      observation.delete(addresses[k]);
      observation_when.delete(addresses[k]);
    end
  endfunction

  function bit ready_now();
    return !in_reset && live_cycles >= 1 && phase == IDLE;
  endfunction

  function bit sw_ready_now();
    return !in_reset && live_cycles >= 1;
  endfunction

  function bit busy_now();
    return !in_reset && phase inside {WAIT, ARMED, RUN, DRAIN};
  endfunction

  function bit responding();
    return !in_reset && phase == RESPOND;
  endfunction

  // Cycles of the capture in progress, valid once the ramp has ended
  function bit start_known();
    return phase inside {ARMED, RUN} && ramp_seen;
  endfunction

  local function void store_reference(int address, dr_iq_t sample, longint cycle);
    reference[address] = sample;
    reference_when[address] = cycle;
  endfunction

  local function void store_observation(int address, dr_iq_t sample, longint cycle);
    observation[address] = sample;
    observation_when[address] = cycle;
  endfunction

  local function bit full_scale(dr_iq_t sample);
    return sample.i == 16'sh7fff || sample.i == 16'sh8000 || sample.q == 16'sh7fff ||
        sample.q == 16'sh8000;
  endfunction

  local function void finish(dr_cap_status_e status, longint cycle, int unsigned causes,
                             int unsigned delay);
    response.status = status;
    response.bank   = (current.started) ? bank_at_start : 1'b0;
    if (status != DR_CAP_OK && status != DR_CAP_LOW_POWER) response.reference_power = '0;
    response_cycle = cycle + delay;
    current.status = status;
    current.decided = cycle;
    current.causes = causes;
    current.response = response_cycle;
    pending_valid = 0;
    phase = DRAIN;
  endfunction

  local function void arm(dr_cap_req_t request);
    req = request;
    samples = 1 << request.length_log2;
    power_sum = 0;
    foreach (quarter_sum[q]) quarter_sum[q] = 0;
    ramp_seen = 0;
    pending_valid = 0;
    response = '0;
    current = '{status: DR_CAP_OK, default: 0};
    current.path = request.path;
    current.length_log2 = request.length_log2;
    current.loop_delay = request.loop_delay;
    current.trigger_offset = request.trigger_offset;
    current.request = now;
    current.on_edge = -1;
    current.start = -1;
    current.last = -1;
    current.taken = -1;
    phase = WAIT;
  endfunction

  // Reject causes of cycle c as a mask over the status codes
  local function int unsigned causes_of(port_t in, dr_side_t side);
    int unsigned causes;
    longint c;
    longint first_observed;
    longint s;
    c = now;
    s = current.start;
    causes = 0;
    if (!ramp_seen || c <= s + samples / 2 - 1) begin
      if (!side.window || side.window_seq != sequence_on_edge || side.ramp == DR_RAMP_DOWN)
        causes |= 1 << DR_CAP_WINDOW_END;
    end
    if (phase != RUN) return causes;
    first_observed = s + req.loop_delay / 2;
    if (c >= first_observed && c <= current.last) begin
      if (!in.obs_valid) begin
        causes |= 1 << DR_CAP_OBS_INVALID;
      end else begin
        bit scale;
        scale = in.obs_overrange;
        for (int lane = 0; lane < DR_LANES; lane++) begin
          longint n;
          n = 2 * (c - s) + lane - req.loop_delay;
          if (n >= 0 && n < samples && full_scale(in.obs[lane])) scale = 1;
        end
        if (scale) causes |= 1 << DR_CAP_OVERRANGE;
      end
    end
    if (c <= current.last) begin
      if (in.protect[req.path]) causes |= 1 << DR_CAP_PROTECT;
      if (in.gain_change[req.path]) causes |= 1 << DR_CAP_GAIN_CHANGE;
      if (c >= s + 1 && in.active_bank[req.path] != bank_at_start)
        causes |= 1 << DR_CAP_BANK_CHANGE;
    end
    return causes;
  endfunction

  // Writes of one accepted cycle of the run
  local function void take_pair(port_t in);
    longint k;
    longint c;
    c = now;
    k = c - current.start;
    if (k <= samples / 2 - 1) begin
      for (int lane = 0; lane < DR_LANES; lane++) begin
        int n;
        longint p;
        n = int'(2 * k) + lane;
        store_reference(n, in.tap[req.path].lane[lane], c);
        p = dr_model_math::power(in.tap[req.path].lane[lane]);
        power_sum += p;
        quarter_sum[n/(samples/4)] += p;
      end
    end
    for (int lane = 0; lane < DR_LANES; lane++) begin
      longint n;
      n = 2 * k + lane - req.loop_delay;
      if (n < 0 || n >= samples) continue;
      if (req.loop_delay % 2 == 0) begin
        store_observation(int'(n), in.obs[lane], c);
      end else if (n % 2 == 0) begin
        // Odd delay, the even sample waits for its partner in the next cycle
        pending_valid   = 1;
        pending_address = int'(n);
        pending_sample  = in.obs[lane];
      end else begin
        if (pending_valid) store_observation(pending_address, pending_sample, c);
        pending_valid = 0;
        store_observation(int'(n), in.obs[lane], c);
      end
    end
  endfunction

  local function void judge();
    bit low;
    low = 0;
    foreach (quarter_sum[q])
    if (quarter_sum[q] / longint'(samples / 4) < longint'(req.power_floor)) low = 1;
    response.reference_power = DR_POWER_W'(power_sum / longint'(samples));
    finish(low ? DR_CAP_LOW_POWER : DR_CAP_OK, now, low ? (1 << DR_CAP_LOW_POWER) : 0,
           DONE_RESPONSE);
  endfunction

  // Trigger, checks and writes of one cycle of an armed capture
  local function void capture(port_t in);
    dr_side_t side;
    int unsigned causes;
    side = in.tap[req.path].side;

    if (phase == WAIT) begin
      if (now == current.request + 1) begin
        previous_side = side;
        return;
      end
      if (side.window && (!previous_side.window || previous_side.window_seq != side.window_seq))
      begin
        current.on_edge = now;
        current.edge_seen = 1;
        current.toggled = previous_side.window;
        sequence_on_edge = side.window_seq;
        phase = ARMED;
      end else begin
        previous_side = side;
        if (now == current.request + TIMEOUT + 1)
          finish(DR_CAP_WINDOW_END, now, 1 << DR_CAP_WINDOW_END, REJECT_RESPONSE);
        return;
      end
    end

    if (!ramp_seen && side.ramp != DR_RAMP_UP) begin
      ramp_seen = 1;
      current.ramp_end = now;
      current.start = now + longint'(req.trigger_offset);
      current.last = current.start + (req.loop_delay + 1) / 2 + samples / 2 - 1;
    end
    if (ramp_seen && now == current.start) begin
      phase = RUN;
      current.started = 1;
      bank_at_start = in.active_bank[req.path];
    end

    causes = causes_of(in, side);
    if (causes != 0) begin
      dr_cap_status_e status;
      status = DR_CAP_OK;
      for (int code = 7; code >= 1; code--) if (causes[code]) status = dr_cap_status_e'(code);
      finish(status, now, causes, REJECT_RESPONSE);
      return;
    end

    if (phase == RUN) begin
      take_pair(in);
      if (now == current.last) judge();
    end
  endfunction

  // Outputs of the cycle, then the cycle's inputs. The first call after
  // rst_n rises is the first cycle after reset.
  function void step(port_t in, output expect_t out);
    out = '{default: 0};

    if (!in.rst_n) begin
      if (!in_reset) forget_recent();
      in_reset = 1;
      live_cycles = 0;
      abandon();
      now++;
      return;
    end
    in_reset = 0;

    // Outputs from the state of earlier cycles
    out.req_ready = live_cycles >= 1 && phase == IDLE;
    out.sw_ready = live_cycles >= 1;
    out.busy = phase inside {WAIT, ARMED, RUN, DRAIN};
    out.rsp_valid = phase == RESPOND;
    if (out.rsp_valid) out.rsp = response;
    if (sw_reads.size() > 0 && sw_reads[0].due == now) begin
      sw_read_t read;
      read = sw_reads.pop_front();
      out.sw_rsp_valid = 1;
      out.sw_rsp_error = read.error;
      out.sw_rsp_data = read.data;
      out.sw_known = read.known;
    end
    if (rd_reads.size() > 0 && rd_reads[0].due == now) begin
      rd_read_t read;
      read = rd_reads.pop_front();
      out.rd_rsp_valid = 1;
      out.rd_rsp = read.data;
      out.rd_reference_known = read.reference_known;
      out.rd_observation_known = read.observation_known;
    end

    // Handshakes of the cycle
    if (phase == RESPOND && in.rsp_ready) begin
      current.taken = now;
      finished.push_back(current);
      phase = IDLE;
    end
    if (out.req_ready && in.req_valid) arm(in.req);
    else if (phase inside {WAIT, ARMED, RUN}) capture(in);

    // Reads see the buffers as they are, because the hold rule keeps
    // capture writes away from them
    if (out.sw_ready && in.sw_valid) begin
      sw_read_t read;
      int address;
      bit select;
      read.due = now + SW_LATENCY;
      address = int'(in.sw_addr[DR_CAP_ADDR_W-1:0]);
      select = in.sw_addr[DR_CAP_ADDR_W];
      read.error = in.hold;
      read.data = '0;
      read.known = 1;
      if (!in.hold) begin
        read.known = select ? observation.exists(address) : reference.exists(address);
        if (read.known) read.data = select ? observation[address] : reference[address];
      end
      sw_reads.push_back(read);
    end
    if (in.rd_valid) begin
      rd_read_t read;
      int address;
      read.due = now + RD_LATENCY;
      read.data = '0;
      address = int'(in.rd_req.reference);
      read.reference_known = reference.exists(address);
      if (read.reference_known) read.data.reference = reference[address];
      address = int'(in.rd_req.observation);
      read.observation_known = observation.exists(address);
      if (read.observation_known) read.data.observation = observation[address];
      rd_reads.push_back(read);
    end

    if (phase == DRAIN && now + 1 == response_cycle) phase = RESPOND;
    live_cycles++;
    now++;
  endfunction

endclass
