// Loop and path enables cleared during the identity load of a visit, on the
// two-path build

// Which enable one case clears, and where in the identity load
class dr_rand_enable_clear extends dr_rand_item;
  rand int unsigned path;
  rand bit          clear_loop;
  rand int unsigned offset;

  constraint c_clear {
    path < 2;
    offset inside {[8 : 60_000]};
  }

  function new(string name = "enable clear");
    super.new(name);
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: path %0d, %s enable cleared %0d cycles after the lock rose",
        name,
        path,
        clear_loop ? "loop" : "path",
        offset
    );
  endfunction
endclass

// Path p adapts with eight branches, so that its identity load runs for
// thousands of cycles. In each case the path becomes adapting, and while
// the loop loads the identity set (ADAPT_STATUS phase 1, dpd_lock high)
// either the loop enable or the path's bit is cleared. The visit must run
// on through settle, capture, alignment, correlation, judgement and solve,
// and end with no update. The first case is the first visit after reset,
// the four others come after a full visit, each with the path bit cleared
// and set again.
class dr_adapt_enable_load_test extends dr_adapt_test_base;

  localparam int unsigned CASES = 5;
  localparam longint VISIT_CYCLES = 400_000;
  localparam longint POLL_CYCLES = 100;

  // Evaluation of the identity load alone, 144 cycles per power of the
  // interface specification, which bounds the first load from below
  localparam longint CYCLES_PER_POWER = 144;

  // Room left after the clearing write for its response and a status read
  localparam longint WRITE_MARGIN = 64;

  longint load_cycles[$];
  bit loop_seen;
  bit path_seen;
  longint previous_capture;

  // Every run fills the group: the first case clears the loop enable,
  // the others clear the path bit at least once, and the cases go through
  // the thirds of the load in turn
  covergroup cg_clear with function sample (bit clear_loop, int third);
    cp_enable: coverpoint clear_loop;
    cp_third: coverpoint third {bins early = {0}; bins middle = {1}; bins late = {2};}
  endgroup

  function new();
    super.new();
    branch_enable = 8'hFF;
    orders = 32'h1111_1114;
    sample_delays = 32'h7654_3210;
    bin_delays = 32'h0000_0000;
    length_log2 = 10;
    frame = 4096;
    window_stop = 3584;
    settle = 300;
    retries = 3;
    cycle_limit = 4_000_000;
    previous_capture = -1;
    loop_seen = 0;
    path_seen = 0;
    cg_clear = new();
  endfunction

  function int powers();
    int count;
    count = 0;
    for (int k = 0; k < DR_MAX_BRANCHES; k++)
    if (branch_enable[k]) count += (orders[4*k+:4] == 0) ? 1 : int'(orders[4*k+:4]);
    return count;
  endfunction

  function bit [31:0] ctrl(bit loop_on, bit path_on);
    return {16'd0, 8'(path_on << path), 7'd0, loop_on};
  endfunction

  // Offsets up to the shortest load seen, or for the first load up to its
  // evaluation
  function longint offset_limit();
    longint limit;
    limit = CYCLES_PER_POWER * powers();
    if (load_cycles.size() != 0) begin
      limit = load_cycles[0];
      foreach (load_cycles[i]) if (load_cycles[i] < limit) limit = load_cycles[i];
    end
    return limit - WRITE_MARGIN;
  endfunction

  // Case 0 clears the loop enable, as the first visit after reset. Of the
  // others, the last one clears whichever enable the cases between have
  // not, and the offset of case k lies in third k mod 3 of the range.
  function dr_rand_enable_clear draw_case(int index);
    dr_rand_enable_clear draw;
    longint limit;
    longint low;
    longint high;
    bit force_loop;
    bit force_path;
    limit = offset_limit();
    low = (index % 3) * limit / 3 + 8;
    high = (index % 3 + 1) * limit / 3;
    force_loop = index == 0 || (index == CASES - 1 && !loop_seen);
    force_path = index == CASES - 1 && !path_seen;
    draw = new($sformatf("case %0d", index));
    draw.require(draw.randomize() with {
                 index != 0 -> path == local:: path;
                 force_loop -> clear_loop == 1;
                 force_path -> clear_loop == 0;
                 offset inside {[low : high]};
                 });
    draw.print();
    if (index != 0) begin
      loop_seen |= draw.clear_loop;
      path_seen |= !draw.clear_loop;
    end
    return draw;
  endfunction

  // Counters of the path and every engine event since the last read
  task read_counters(output bit [31:0] path_counts[4],
                     output bit [31:0] event_counts[DR_ADAPT_EVENTS]);
    path_read(dr_adapt_map::CNT_ITER, path, path_counts[0]);
    path_read(dr_adapt_map::CNT_DIVERGE, path, path_counts[1]);
    path_read(dr_adapt_map::CNT_CAP_REJECT, path, path_counts[2]);
    path_read(dr_adapt_map::CNT_SOLVE_FAIL, path, path_counts[3]);
    for (int e = 0; e < DR_ADAPT_EVENTS; e++)
      adapt_read(dr_adapt_map::CNT_EVENT + 18'(4 * e), event_counts[e]);
  endtask

  task clear_interrupts();
    bit [31:0] value;
    reg_read("IRQ_STATUS", value);
    if (value[23:16] != 0) reg_write("IRQ_STATUS", value & 32'h00ff_0000);
  endtask

  // Polls ADAPT_STATUS until busy clears, keeping every phase read
  task wait_idle(longint max_cycles, output int polled[$], output longint idle_cycle);
    bit [31:0] status;
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    polled.delete();
    idle_cycle = -1;
    while (idle_cycle < 0 && longint'(env.sys.cycle) < deadline) begin
      adapt_read(dr_adapt_map::ADAPT_STATUS, status);
      if (!status[0]) idle_cycle = env.sys.cycle;
      else begin
        if (polled.size() == 0 || polled[$] != int'(status[6:4]))
          polled.push_back(int'(status[6:4]));
        run_cycles(POLL_CYCLES);
      end
    end
  endtask

  // Phase changes at the ports of dr_loop from the cycle first on, with
  // repeats merged, up to and with the first idle phase
  function void phases_from(longint first, output int phases[$]);
    int index;
    phases.delete();
    index = dr_phase_log::change_index(first);
    if (index < 0) return;
    for (int i = index; i < dr_phase_log::changes.size(); i++) begin
      int value;
      value = dr_phase_log::changes[i].value;
      if (phases.size() == 0 || phases[$] != value) phases.push_back(value);
      if (value == dr_adapt_map::PHASE_IDLE) break;
    end
  endfunction

  static function string list_string(const ref int values[$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", values[i])};
    return text;
  endfunction

  // The visit after the clear: housekeeping and settle, capture, alignment,
  // correlation, judgement, solve, and an optional last update phase with
  // no load
  function bit full_visit_phases(const ref int phases[$]);
    int expected[$];
    expected = '{1, 2, 3, 4, 6, 5};
    if (phases.size() < expected.size() + 1) return 0;
    foreach (expected[i]) if (phases[i] != expected[i]) return 0;
    if (phases.size() == expected.size() + 1) return phases[$] == dr_adapt_map::PHASE_IDLE;
    return phases.size() == expected.size() + 2 && phases[expected.size()] == 6 &&
        phases[$] == dr_adapt_map::PHASE_IDLE;
  endfunction

  // Polled phases in the order of the visit, with 2 to 5 all seen
  function bit polled_in_order(const ref int polled[$]);
    int last;
    bit [7:0] seen;
    last = -1;
    seen = 0;
    foreach (polled[i]) begin
      int r;
      case (polled[i])
        1, 2, 3, 4: r = polled[i] - 1;
        6: r = (last == 5) ? 6 : 4;
        5: r = 5;
        default: return 0;
      endcase
      if (r < last) return 0;
      last = r;
      seen[polled[i]] = 1;
    end
    return seen[5:2] == 4'hF;
  endfunction

  function bit identity_set(dr_adapt_listener::set_t set);
    if (set.structure.enable != branch_enable) return 0;
    for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
      if (!branch_enable[k]) continue;
      for (int b = 0; b < 128; b++) begin
        dr_iq_t expected;
        expected.i = (k == 0) ? 16'h4000 : 16'h0000;
        expected.q = 16'h0000;
        if (set.lut[k][b] != expected) return 0;
      end
    end
    return 1;
  endfunction

  // One case: the path becomes adapting with ctrl_on, and the drawn enable
  // is cleared inside the identity load that follows
  task run_case(int index, dr_rand_enable_clear draw, bit [31:0] ctrl_on);
    bit [31:0] path_counts[4];
    bit [31:0] event_counts[DR_ADAPT_EVENTS];
    bit [31:0] nmse_before;
    bit [31:0] nmse_after;
    bit [31:0] gain_after;
    bit [31:0] adapt_status;
    bit [31:0] status;
    bit [31:0] irq;
    bit [31:0] reference_words[$];
    bit [31:0] observation_words[$];
    int phases[$];
    int polled[$];
    int commits_before;
    int lock_rises;
    string what;
    longint start;
    longint rise;
    longint fall;
    longint idle_cycle;
    longint reference_at;
    dr_axil_item item;

    what = $sformatf("case %0d (%s enable)", index, draw.clear_loop ? "loop" : "path");
    cg_clear.sample(draw.clear_loop, index % 3);

    read_counters(path_counts, event_counts);
    clear_interrupts();
    path_read(dr_adapt_map::PATH_NMSE, path, nmse_before);
    commits_before = adapt.commit_count(path);

    // The path becomes adapting, and its visit starts with the identity load
    start = env.sys.cycle;
    adapt_write(dr_adapt_map::ADAPT_CTRL, ctrl_on);
    wait_lock(path, 1, start, VISIT_CYCLES, rise);
    if (rise < 0) begin
      dr_report::error($sformatf("%s: no identity load within %0d cycles", what, VISIT_CYCLES));
      return;
    end
    wait_until(rise + longint'(draw.offset));
    adapt_read(dr_adapt_map::ADAPT_STATUS, status);
    check(
        status[0] && status[6:4] == 1 && int'(status[3:1]) == path, $sformatf(
        "%s: ADAPT_STATUS 0x%08h before the clear, expected phase 1 on path %0d", what, status, path
        ));
    item = env.axil.post_write(dr_adapt_map::ADAPT_CTRL, ctrl(!draw.clear_loop, draw.clear_loop));
    env.axil.wait_done(item);
    check(item.resp == OKAY, $sformatf(
          "%s: ADAPT_CTRL write answered %s", what, resp_name(item.resp)));

    // The write must land inside the load
    wait_idle(VISIT_CYCLES, polled, idle_cycle);
    fall = dr_lock_log::bit_change(path, 0, rise);
    check(fall > longint'(item.resp_cycle), $sformatf(
          "%s: the identity load ended in cycle %0d, before the write answered in cycle %0d",
          what,
          fall,
          item.resp_cycle
          ));
    if (fall > rise) load_cycles.push_back(fall - rise);
    info($sformatf(
         "%s: lock from cycle %0d to %0d, ADAPT_CTRL 0x%08h written in cycles %0d to %0d, idle in %0d",
         what,
         rise,
         fall,
         ctrl(
             !draw.clear_loop, draw.clear_loop
         ),
         item.addr_cycle,
         item.resp_cycle,
         idle_cycle
         ));
    if (idle_cycle < 0) begin
      dr_report::error($sformatf(
                       "%s: the loop still busy %0d cycles after the clear", what, VISIT_CYCLES));
      return;
    end
    run_cycles(20);

    // Phases of the visit, at the ports of dr_loop and in ADAPT_STATUS
    phases_from(rise, phases);
    info($sformatf("%s: phases %s, polled %s", what, list_string(phases), list_string(polled)));
    check(full_visit_phases(phases), $sformatf(
          "%s: the visit went through phases %s, expected 1 2 3 4 6 5 and idle",
          what,
          list_string(
              phases
          )
          ));
    check(polled_in_order(polled), $sformatf(
          "%s: ADAPT_STATUS showed phases %s, expected 1 to 5 in the order of the visit",
          what,
          list_string(
              polled
          )
          ));

    // One load, the identity set, and nothing after it
    lock_rises = 0;
    foreach (dr_lock_log::changes[i]) begin
      longint at;
      at = dr_lock_log::changes[i].cycle;
      if (at > start && at <= idle_cycle && dr_lock_log::bit_at(
              path, at
          ) && !dr_lock_log::bit_at(
              path, at - 1
          ))
        lock_rises++;
    end
    check(lock_rises == 1, $sformatf(
          "%s: %0d loads on path %0d, expected the identity load alone", what, lock_rises, path));
    check(adapt.commit_count(path) == commits_before + 1, $sformatf(
          "%s: %0d commits on path %0d, expected one",
          what,
          adapt.commit_count(
              path
          ) - commits_before,
          path
          ));
    if (adapt.commit_count(path) > commits_before)
      check(identity_set(adapt.commits[path][commits_before]), $sformatf(
            "%s: the committed set is not the identity set", what));

    // Judged and solved, no update
    read_counters(path_counts, event_counts);
    info($sformatf(
         "%s: CNT_ITER %0d, CNT_DIVERGE %0d, CNT_CAP_REJECT %0d, CNT_SOLVE_FAIL %0d",
         what,
         path_counts[0],
         path_counts[1],
         path_counts[2],
         path_counts[3]
         ));
    check(path_counts[0] == 0 && path_counts[1] == 0 && path_counts[3] == 0, $sformatf(
          "%s: %0d iterations, %0d divergences, %0d solve failures, expected none",
          what,
          path_counts[0],
          path_counts[1],
          path_counts[3]
          ));
    check(path_counts[2] <= retries, $sformatf(
          "%s: %0d rejected captures, CAP_RETRIES is %0d", what, path_counts[2], retries));
    foreach (event_counts[e]) begin
      bit [31:0] expected;
      expected = (e == dr_adapt_map::EVENT_CAP_REJECTED) ? path_counts[2] : 0;
      check(event_counts[e] == expected, $sformatf(
            "%s: CNT_EVENT[%0d] counted %0d, expected %0d", what, e, event_counts[e], expected));
    end
    reg_read("IRQ_STATUS", irq);
    check(!irq[dr_adapt_map::IRQ_ADAPT_SHIFT+dr_adapt_map::EVENT_ITER_DONE], $sformatf(
          "%s: iteration-done interrupt set", what));
    path_read(dr_adapt_map::PATH_NMSE, path, nmse_after);
    path_read(dr_adapt_map::PATH_REF_GAIN, path, gain_after);
    path_read(dr_adapt_map::PATH_ADAPT_STATUS, path, adapt_status);
    info($sformatf(
         "%s: PATH_NMSE %.2f dB, before %.2f dB, PATH_REF_GAIN %f",
         what,
         path_nmse_db(
             nmse_after
         ),
         path_nmse_db(
             nmse_before
         ),
         dr_adapt_map::from_float(
             gain_after
         )
         ));
    check(nmse_after != nmse_before && dr_adapt_map::from_float(nmse_after) > 0.0, $sformatf(
          "%s: PATH_NMSE still 0x%08h, the visit judged no capture", what, nmse_after));
    check(dr_adapt_map::from_float(gain_after) > 0.0, $sformatf(
          "%s: PATH_REF_GAIN is zero after an aligned capture", what));
    check(!adapt_status[2], $sformatf(
          "%s: PATH_ADAPT_STATUS 0x%08h shows a newer set", what, adapt_status));

    // The buffers hold this visit's capture
    check_buffers(1 << length_log2, reference_words, observation_words, reference_at);
    if (reference_at >= 0) begin
      check(reference_at / 2 > longint'(item.resp_cycle) && reference_at / 2 < idle_cycle,
            $sformatf(
            "%s: the buffers hold a capture from cycle %0d, not one taken after the clear",
            what,
            reference_at / 2
            ));
      check(reference_at > previous_capture, $sformatf(
            "%s: the buffers hold the capture from sample %0d, the previous one was from %0d",
            what,
            reference_at,
            previous_capture
            ));
      previous_capture = reference_at;
    end
    check(adapt.commit_count(path) == commits_before + 1, $sformatf(
          "%s: a commit on path %0d during the buffer reads", what, path));
  endtask

  // Runs the loop until one update has committed on the path
  task full_visit();
    bit [31:0] value;
    longint deadline;
    int commits;
    commits = adapt.commit_count(path);
    path_read(dr_adapt_map::CNT_ITER, path, value);
    adapt_write(dr_adapt_map::ADAPT_CTRL, ctrl(1, 1));
    deadline = env.sys.cycle + 2 * VISIT_CYCLES;
    value = 0;
    while (value == 0 && longint'(env.sys.cycle) < deadline) begin
      run_cycles(1000);
      path_read(dr_adapt_map::CNT_ITER, path, value);
    end
    check(value != 0, $sformatf("no update on path %0d within %0d cycles", path, 2 * VISIT_CYCLES));
    info($sformatf("full visit: %0d commits on path %0d", adapt.commit_count(path) - commits, path
         ));
  endtask

  virtual task run();
    int polled[$];
    longint idle_cycle;
    dr_rand_enable_clear first;

    if (dr_phase_log::probes != 1 || dr_lock_log::probes != 1) begin
      dr_report::error($sformatf(
                       "%0d phase and %0d lock probes bound, expected one each",
                       dr_phase_log::probes,
                       dr_lock_log::probes
                       ));
      return;
    end

    first = draw_case(0);
    path  = first.path;
    configure_transmit(path);
    configure_engine(path);
    start_transmit();
    adapt.reference_path = path;

    // First visit after reset
    run_case(0, first, ctrl(1, 1));

    // A full visit, then the path cleared and set again before each case
    full_visit();
    for (int k = 1; k < CASES; k++) begin
      adapt_write(dr_adapt_map::ADAPT_CTRL, ctrl(1, 0));
      wait_idle(VISIT_CYCLES, polled, idle_cycle);
      check(idle_cycle >= 0, $sformatf("case %0d: the loop stayed busy with the path cleared", k));
      run_cycles(200);
      run_case(k, draw_case(k), ctrl(1, 1));
    end
    stop_loop();
  endtask

endclass
