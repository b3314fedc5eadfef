// Capture-buffer reads against the loop phases, on the two-path build

// Path 0 adapts with eight coefficients and 1,024-sample captures. A first
// visit fills the buffers, which are read whole while the loop is idle and
// found in the testbench's record of the actuator input and the
// observation port. Each later visit is run from the loop enable to its
// idle point under a stream of buffer reads, one at a time, and every read
// is judged against the phase that the probe saw at the ports of dr_loop.
class dr_adapt_capture_read_test extends dr_adapt_test_base;

  // From the AR handshake in cycle h, dr_cap takes the read in h + 3 and
  // samples hold, which follows the loop phase of h + 2, and rvalid rises
  // in h + 9
  localparam longint TAKE_DELAY = 3;
  localparam longint READ_CYCLES = 9;

  localparam int unsigned MAX_VISITS = 8;

  // Longest time from posting a stream read to its response
  localparam longint READ_SPAN = 16;

  typedef struct {
    int          visit;
    bit          observation;
    int unsigned sample;
    longint      issue_cycle;
    longint      addr_cycle;
    longint      resp_cycle;
    bit [1:0]    resp;
    bit [31:0]   data;
    bit          placed;
  } read_t;

  read_t  reads          [$];
  int     visit;
  bit     streaming;
  bit     stream_done;
  bit     paused;
  bit     in_read;
  longint target;
  longint post_lag;
  int     scanned;

  // Take and release cycles from the loop phase change that comes before
  // them in every visit, learned from the first visit of the stream
  longint take_offset;
  longint release_offset;
  int     take_lead;
  int     release_lead;

  // Handshakes reached: T - 3, T - 2, R - 3 and R - 2
  bit     [3:0] reached;

  function new();
    super.new();
    small_basis();
    orders = 32'h0000_0224;
    length_log2 = 10;
    frame = 4096;
    window_stop = 3584;
    settle = 400;
    cycle_limit = 2_000_000;
    take_offset = -1;
    release_offset = -1;
    post_lag = 1;
    target = -1;
    reached = 0;
  endfunction

  static function bit held(int phase);
    return phase >= dr_adapt_map::PHASE_CAPTURE && phase <= 4;
  endfunction

  // Cycles in which the phase enters (take) or leaves (release) 2 to 4,
  // from first on
  function void hold_edges(longint first, output longint takes[$], output longint releases[$]);
    takes.delete();
    releases.delete();
    for (int i = 1; i < dr_phase_log::changes.size(); i++) begin
      dr_change_t change;
      bit was_held;
      bit now_held;
      change = dr_phase_log::changes[i];
      if (change.cycle < first) continue;
      was_held = held(dr_phase_log::changes[i-1].value);
      now_held = held(change.value);
      if (!was_held && now_held) takes.push_back(change.cycle);
      if (was_held && !now_held) releases.push_back(change.cycle);
    end
  endfunction

  // Latest change into a phase at or before a cycle, or -1
  function longint entered(int phase, longint cycle);
    longint found;
    found = -1;
    foreach (dr_phase_log::changes[i])
    if (dr_phase_log::changes[i].cycle <= cycle && dr_phase_log::changes[i].value == phase)
      found = dr_phase_log::changes[i].cycle;
    return found;
  endfunction

  // Places the next read on a take or a release predicted from the phase
  // change before it
  local function void scan_changes();
    while (scanned < dr_phase_log::changes.size()) begin
      dr_change_t change;
      change = dr_phase_log::changes[scanned];
      scanned++;
      if (change.value == 1 && take_offset >= 0 && take_lead > 0)
        target = change.cycle + take_offset - take_lead;
      if (change.value == 4 && release_offset >= 0 && release_lead > 0)
        target = change.cycle + release_offset - release_lead;
    end
  endfunction

  local task one_read(bit placed);
    dr_axil_item item;
    read_t r;
    r.visit = visit;
    r.observation = $urandom_range(1, 0);
    r.sample = $urandom_range((1 << length_log2) - 1, 0);
    r.placed = placed;
    in_read = 1;
    item = env.axil.post_read((r.observation ? dr_adapt_map::OBS_BUFFER :
                                               dr_adapt_map::REF_BUFFER) + 18'(4 * r.sample));
    env.axil.wait_done(item);
    in_read = 0;
    r.issue_cycle = longint'(item.issue_cycle);
    r.addr_cycle = longint'(item.addr_cycle);
    r.resp_cycle = longint'(item.resp_cycle);
    r.resp = item.resp;
    r.data = item.data;
    reads.push_back(r);
    if (placed) post_lag = r.addr_cycle - r.issue_cycle;
  endtask

  // Buffer reads back to back until streaming clears. A placed read waits
  // for its cycle with the port idle, so its handshake lands on the target.
  local task stream();
    stream_done = 0;
    while (streaming) begin
      scan_changes();
      if (paused) begin
        @(posedge env.sys.clk);
        continue;
      end
      if (target >= 0 && longint'(env.sys.cycle) + READ_SPAN >= target - post_lag) begin
        while (longint'(env.sys.cycle) < target - post_lag) @(posedge env.sys.clk);
        target = -1;
        one_read(1);
      end else begin
        one_read(0);
      end
    end
    stream_done = 1;
  endtask

  // Engine writes go between stream reads, so that no read has a forwarded
  // write ahead of it
  task stream_write(bit [17:0] address, bit [31:0] value);
    paused = 1;
    while (in_read) @(posedge env.sys.clk);
    adapt_write(address, value);
    paused = 0;
  endtask

  // Waits for a change into phase after cycle first, returns its cycle or -1
  task wait_phase(int phase, longint first, longint max_cycles, output longint cycle);
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    cycle = -1;
    while (cycle < 0 && longint'(env.sys.cycle) < deadline) begin
      for (int i = dr_phase_log::changes.size() - 1; i >= 0; i--) begin
        if (dr_phase_log::changes[i].cycle <= first) break;
        if (dr_phase_log::changes[i].value == phase) cycle = dr_phase_log::changes[i].cycle;
      end
      if (cycle < 0) run_cycles(20);
    end
  endtask

  // Both buffers whole, found in the records
  task read_whole(output bit [31:0] reference_words[$], output bit [31:0] observation_words[$],
                  output longint reference_at);
    check_buffers(1 << length_log2, reference_words, observation_words, reference_at);
  endtask

  // Every read of one visit against the hold that the probe saw, and
  // against the buffers before and after the visit outside it
  function void judge_visit(longint first, const ref bit [31:0] before_reference[$],
                            const ref bit [31:0] before_observation[$],
                            const ref bit [31:0] after_reference[$],
                            const ref bit [31:0] after_observation[$]);
    longint takes[$];
    longint releases[$];
    longint take;
    longint release_cycle;
    int refused;
    int old_words;
    int new_words;

    hold_edges(first, takes, releases);
    check(takes.size() == 1 && releases.size() == 1, $sformatf(
          "visit %0d: the loop took the buffers %0d times and released them %0d times",
          visit,
          takes.size(),
          releases.size()
          ));
    if (takes.size() != 1 || releases.size() != 1) return;
    take = takes[0];
    release_cycle = releases[0];
    info($sformatf(
         "visit %0d: buffers taken in cycle %0d and released in cycle %0d", visit, take, release_cycle
         ));

    refused = 0;
    old_words = 0;
    new_words = 0;
    foreach (reads[k]) begin
      read_t r;
      longint taken;
      bit refuse;
      bit [31:0] expected;
      string what;
      r = reads[k];
      if (r.visit != visit) continue;
      taken = r.addr_cycle + TAKE_DELAY;
      refuse = held(dr_phase_log::value_at(taken - 1));
      what = $sformatf(
          "visit %0d: %s sample %0d, handshake in cycle %0d",
          visit,
          r.observation ? "observation" : "reference",
          r.sample,
          r.addr_cycle
      );

      if (r.resp_cycle - r.addr_cycle != READ_CYCLES)
        dr_report::error($sformatf(
                         "%s: answered after %0d cycles, expected %0d",
                         what,
                         r.resp_cycle - r.addr_cycle,
                         READ_CYCLES
                         ));
      if (r.addr_cycle == take - 3) reached[0] = 1;
      if (r.addr_cycle == take - 2) reached[1] = 1;
      if (r.addr_cycle == release_cycle - 3) reached[2] = 1;
      if (r.addr_cycle == release_cycle - 2) reached[3] = 1;

      if (refuse) begin
        refused++;
        if (r.resp != SLVERR || r.data != 0)
          dr_report::error($sformatf(
                           "%s: %s with data 0x%08h while the buffers were held",
                           what,
                           resp_name(
                               r.resp
                           ),
                           r.data
                           ));
        continue;
      end
      if (taken <= take) begin
        expected = r.observation ? before_observation[r.sample] : before_reference[r.sample];
        old_words++;
      end else begin
        expected = r.observation ? after_observation[r.sample] : after_reference[r.sample];
        new_words++;
      end
      if (r.resp != OKAY || r.data != expected)
        dr_report::error($sformatf(
                         "%s: %s with 0x%08h, expected OKAY with 0x%08h from the %s capture",
                         what,
                         resp_name(
                             r.resp
                         ),
                         r.data,
                         expected,
                         taken <= take ? "previous" : "new"
                         ));
    end
    info($sformatf(
         "visit %0d: %0d reads refused, %0d of the previous capture, %0d of the new one",
         visit,
         refused,
         old_words,
         new_words
         ));
    check(refused > 0 && old_words > 0 && new_words > 0, $sformatf(
          "visit %0d: the stream missed the hold or one side of it", visit));

    // Offsets for the next visit
    take_offset = take - entered(1, take);
    release_offset = release_cycle - entered(4, release_cycle);
  endfunction

  virtual task run();
    bit [31:0] before_reference[$];
    bit [31:0] before_observation[$];
    bit [31:0] after_reference[$];
    bit [31:0] after_observation[$];
    longint before_at;
    longint after_at;
    bit updating;

    if (dr_phase_log::probes != 1) begin
      dr_report::error($sformatf("%0d loop phase probes bound, expected one",
                                 dr_phase_log::probes));
      return;
    end
    configure_transmit(path);
    configure_engine(path);
    start_transmit();
    adapt.reference_path = path;

    // The identity set, then a visit whose update is let through with the
    // loop enable cleared, so its capture stays in the buffers. The path
    // keeps its adaptation enable, because setting it again would reload
    // the identity set at the next visit.
    start_loop(8'(1 << path));
    wait_commit(path, 1, 600_000);
    if (adapt.commit_count(path) < 1) return;
    wait_phase_past_capture(600_000);
    wait_update_phase(400_000, updating);
    if (!updating) return;
    adapt_write(dr_adapt_map::ADAPT_CTRL, {16'd0, 8'(1 << path), 8'd0});
    wait_idle_loop(100_000);
    read_whole(before_reference, before_observation, before_at);
    if (before_at < 0) return;

    env.axil.max_valid_delay = 0;
    env.axil.ready_percent   = 100;
    for (visit = 0; visit < MAX_VISITS && (visit < 2 || reached != 4'b1111); visit++) begin
      longint first;
      longint solving;
      longint updated;
      longint idle;

      take_lead = !reached[0] ? 3 : !reached[1] ? 2 : 0;
      release_lead = !reached[2] ? 3 : !reached[3] ? 2 : 0;
      first = env.sys.cycle;
      scanned = dr_phase_log::changes.size();
      target = -1;
      streaming = 1;
      fork
        stream();
      join_none
      run_cycles(50);
      stream_write(dr_adapt_map::ADAPT_CTRL, {16'd0, 8'(1 << path), 8'd1});

      // Cleared while the update runs, so that the update commits and no
      // further visit starts
      wait_phase(dr_adapt_map::PHASE_SOLVE, first, 600_000, solving);
      if (solving >= 0) wait_phase(dr_adapt_map::PHASE_UPDATE, solving, 100_000, updated);
      check(solving >= 0 && updated >= 0, $sformatf("visit %0d reached no update", visit));
      stream_write(dr_adapt_map::ADAPT_CTRL, {16'd0, 8'(1 << path), 8'd0});
      if (solving >= 0 && updated >= 0)
        wait_phase(dr_adapt_map::PHASE_IDLE, updated, 100_000, idle);
      run_cycles(200);
      streaming = 0;
      while (!stream_done) @(posedge env.sys.clk);
      if (solving < 0 || updated < 0 || idle < 0) return;

      read_whole(after_reference, after_observation, after_at);
      if (after_at < 0) return;
      check(after_at > before_at, $sformatf(
            "visit %0d: the buffers hold the capture from sample %0d, the one before was from %0d",
            visit,
            after_at,
            before_at
            ));
      judge_visit(first, before_reference, before_observation, after_reference, after_observation);
      before_reference = after_reference;
      before_observation = after_observation;
      before_at = after_at;
    end

    info($sformatf("%0d reads over %0d visits, handshakes reached 0b%04b", reads.size(), visit,
                   reached));
    check(reached[0], "no read handshake three cycles before a take");
    check(reached[1], "no read handshake two cycles before a take");
    check(reached[2], "no read handshake three cycles before a release");
    check(reached[3], "no read handshake two cycles before a release");
  endtask

endclass
