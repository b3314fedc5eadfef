// Receive timing of the TDD timer through dr_dfe, against dr_rx_window_calc

// Window table of one commit. The frame length stays fixed for the run and
// the period is a divisor of it, or 0 for a pattern that never repeats.
class dr_rand_rx_tdd_table extends dr_rand_item;
  rand bit          [21:0] frame_length;
  rand bit          [21:0] period;
  rand bit          [21:0] modulus;
  rand int unsigned        repeats;
  rand bit          [ 3:0] ramp_log2;
  rand bit                 window_enable[DR_WINDOWS];
  rand bit          [21:0] window_start [DR_WINDOWS];
  rand bit          [21:0] window_length[DR_WINDOWS];
  rand bit          [21:0] window_stop  [DR_WINDOWS];
  rand bit          [ 7:0] path_enable;

  int unsigned             paths                      = 2;

  // Targets in 64ths of the period, drawn before each randomize() because
  // the solver here puts most of its solutions on the bounds
  int unsigned             repeats_hint;
  int unsigned             start_hint   [DR_WINDOWS];
  int unsigned             length_hint  [DR_WINDOWS];
  bit                      enable_hint  [DR_WINDOWS];
  bit                      empty_hint   [DR_WINDOWS];
  bit               [ 7:0] path_hint;

  constraint c_frame {frame_length inside {1024, 1536, 2048, 2400, 3072};}

  constraint c_period {
    // Frames of 1,024 and 2,048 cycles have no third, and then fall back to one
    repeats_hint != 3 -> repeats == repeats_hint;
    repeats_hint == 3 -> repeats inside {1, 3};
    repeats == 0 -> period == 0;
    repeats == 1 -> period == frame_length;
    repeats == 2 -> period * 2 == frame_length;
    repeats == 3 -> period * 3 == frame_length;
    repeats == 4 -> period * 4 == frame_length;
    repeats == 0 -> modulus == frame_length;
    repeats != 0 -> modulus == period;
  }

  constraint c_ramp {ramp_log2 <= 9;}

  // A window runs from its start for its length and wraps at the end of the
  // period. Stop equals the period when it ends exactly there.
  constraint c_windows {
    foreach (window_start[w]) {
      window_enable[w] == enable_hint[w];
      window_start[w] < modulus;
      window_length[w] < modulus;
      int'(window_start[w]) * 64 >= int'(start_hint[w]) * int'(modulus);
      int'(window_start[w]) * 64 < int'(start_hint[w] + 1) * int'(modulus);
      empty_hint[w] -> window_length[w] == 0;
      !empty_hint[w] ->
      window_length[w] != 0 &&
          int'(window_length[w]) * 64 >= int'(length_hint[w]) * int'(modulus) &&
          int'(window_length[w]) * 64 < int'(length_hint[w] + 1) * int'(modulus);
      window_start[w] + window_length[w] <= modulus ->
      window_stop[w] == window_start[w] + window_length[w];
      window_start[w] + window_length[w] > modulus ->
      window_stop[w] == window_start[w] + window_length[w] - modulus;
    }
  }

  constraint c_paths {path_enable == path_hint;}

  function new(string name = "rx tdd table");
    super.new(name);
  endfunction

  function void pre_randomize();
    int unsigned enabled = 0;
    repeats_hint = $urandom_range(4, 0);
    for (int w = 0; w < DR_WINDOWS; w++) begin
      enable_hint[w] = $urandom_range(3, 0) != 0;
      empty_hint[w]  = $urandom_range(9, 0) == 0;
      start_hint[w]  = $urandom_range(63, 0);
      length_hint[w] = $urandom_range(5, 0) == 0 ? $urandom_range(62, 0) : $urandom_range(12, 0);
      enabled += enable_hint[w];
    end
    if (enabled < 2) begin
      enable_hint[0] = 1;
      enable_hint[2] = 1;
    end
    path_hint = 8'($urandom_range((1 << paths) - 1, 0));
    if ($urandom_range(3, 0) != 0) path_hint[$urandom_range(paths-1, 0)] = 1;
  endfunction

  function dr_calc_table_t pack();
    dr_calc_table_t value;
    value.frame_length = frame_length;
    value.period = period;
    foreach (window_start[w]) begin
      value.window_enable[w] = window_enable[w];
      value.window_start[w]  = window_start[w];
      value.window_stop[w]   = window_stop[w];
    end
    value.path_enable = path_enable;
    return value;
  endfunction

  virtual function string convert2string();
    string text;
    text = $sformatf(
        "%s: frame %0d, period %0d, ramp_log2 %0d, path enables 0x%02h",
        name,
        frame_length,
        period,
        ramp_log2,
        path_enable
    );
    foreach (window_start[w])
    if (window_enable[w])
      text = {text, $sformatf(", window %0d from %0d to %0d", w, window_start[w], window_stop[w])};
    return text;
  endfunction
endclass

// Receive timing of one path and the settings of its carrier 3
class dr_rand_rx_tdd_path extends dr_rand_item;
  rand bit                           continuous;
  rand bit       [DR_RX_GUARD_W-1:0] guard_tx_rx;
  rand bit       [DR_RX_GUARD_W-1:0] guard_rx_tx;
  rand int                           offset;
  rand bit                           last_enable;
  rand dr_rate_e                     last_rate;

  // Set before randomize
  int                                frame_length         = 2048;
  bit                                first_commit;

  // Targets drawn before each randomize(), as for the table
  bit                                continuous_hint;
  int                                guard_hint      [2];
  int                                offset_hint;
  bit                                last_hint;
  int unsigned                       rate_hint;

  constraint c_continuous {continuous == continuous_hint;}

  constraint c_guards {
    int'(guard_tx_rx) inside {[guard_hint[0] - 4 : guard_hint[0] + 4]};
    int'(guard_rx_tx) inside {[guard_hint[1] - 4 : guard_hint[1] + 4]};
  }

  // The full register range, with the switch point before the next boundary
  constraint c_offset {
    offset inside {[-512 : 511]};
    offset <= 468 -> offset + 557 <= frame_length;
    offset > 468 -> frame_length >= 1025;
    offset inside {[offset_hint - 8 : offset_hint + 8]};
  }

  // The first commit runs carrier 3 at 30.72 MS/s, whose single schedule
  // slot fixes the schedule phase for the later runs
  constraint c_last {
    first_commit -> last_enable && last_rate == DR_RATE_30M72;
    !first_commit -> last_enable == last_hint && last_rate == dr_rate_e'(rate_hint);
  }

  function new(string name = "rx tdd path");
    super.new(name);
  endfunction

  function void pre_randomize();
    int top;
    continuous_hint = $urandom_range(3, 0) == 0;
    foreach (guard_hint[g])
    guard_hint[g] = $urandom_range(5, 0) == 0 ? $urandom_range(1019, 151) : $urandom_range(150, 4);
    top = frame_length > 1024 ? 511 : frame_length - 557;
    offset_hint = $urandom_range(7, 0) == 0 && top > 476 ? $urandom_range(top - 8, 469) :
        $urandom_range(top + 512 - 8, 8) - 512;
    last_hint = $urandom_range(3, 0) != 0;
    rate_hint = $urandom_range(2, 0);
  endfunction

  function dr_calc_rx_t pack();
    dr_calc_rx_t value;
    value.continuous = continuous;
    value.guard_tx_rx = guard_tx_rx;
    value.guard_rx_tx = guard_rx_tx;
    value.offset = offset;
    value.last_enable = last_enable;
    value.last_rate = last_rate;
    return value;
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: continuous %0b, guards %0d and %0d, offset %0d, carrier 3 %0s at %0s",
        name,
        continuous,
        guard_tx_rx,
        guard_rx_tx,
        offset,
        last_enable ? "on" : "off",
        last_rate.name()
    );
  endfunction
endclass

typedef enum {
  DR_TDD_STEP_COMMIT,
  DR_TDD_STEP_COMMIT_MISMATCH,
  DR_TDD_STEP_MISMATCH,
  DR_TDD_STEP_DOUBLE,
  DR_TDD_STEP_MISSING,
  DR_TDD_STEP_LATE_COMMIT
} dr_tdd_step_e;

// One step of the run: what happens to the commits and the strobes
class dr_rand_rx_tdd_step extends dr_rand_item;
  randc dr_tdd_step_e kind;
  rand int unsigned   arm_position;
  rand int            strobe_shift;
  rand int unsigned   settle_frames;

  int unsigned        frame_length   = 2048;

  constraint c_arm {arm_position < frame_length;}

  // The moved strobe stays clear of the decision that precedes it
  constraint c_shift {
    strobe_shift inside {[-500 : 700]};
    strobe_shift != 0;
  }

  constraint c_settle {settle_frames inside {[0 : 1]};}

  function new(string name = "rx tdd step");
    super.new(name);
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: %s, arm at frame position %0d, strobe moved by %0d, then %0d frames",
        name,
        kind.name(),
        arm_position,
        strobe_shift,
        settle_frames
    );
  endfunction
endclass

typedef enum int {
  DR_RX_KIND_PLAIN,
  DR_RX_KIND_WRAPPING,
  DR_RX_KIND_GUARD_WRAPPING,
  DR_RX_KIND_WHOLE_PERIOD,
  DR_RX_KIND_EMPTY,
  DR_RX_KIND_NONE_USED,
  DR_RX_KIND_CONTINUOUS
} dr_rx_window_kind_e;

// Window kinds of the receive tables that took effect
class dr_rx_tdd_coverage;
  dr_rx_window_kind_e kind;
  bit                 rx_switch;
  bit                 period_zero;
  dr_tdd_step_e       step;

  covergroup cg_rx_windows;
    cp_kind: coverpoint kind {
      bins plain = {DR_RX_KIND_PLAIN};
      bins wrapping = {DR_RX_KIND_WRAPPING};
      bins guard_wrapping = {DR_RX_KIND_GUARD_WRAPPING};
      bins whole_period = {DR_RX_KIND_WHOLE_PERIOD};
      bins empty = {DR_RX_KIND_EMPTY};
      bins none_used = {DR_RX_KIND_NONE_USED};
      bins continuous = {DR_RX_KIND_CONTINUOUS};
    }
    cp_switch: coverpoint rx_switch {bins kept = {0}; bins switched = {1};}
    cp_period: coverpoint period_zero {bins repeating = {0}; bins frame = {1};}
  endgroup

  covergroup cg_rx_steps;
    cp_step: coverpoint step {
      bins commit = {DR_TDD_STEP_COMMIT};
      bins commit_mismatch = {DR_TDD_STEP_COMMIT_MISMATCH};
      bins mismatch = {DR_TDD_STEP_MISMATCH};
      bins double_strobe = {DR_TDD_STEP_DOUBLE};
      bins missing = {DR_TDD_STEP_MISSING};
      bins late = {DR_TDD_STEP_LATE_COMMIT};
    }
  endgroup

  int unsigned counts[int];

  function new();
    cg_rx_windows = new();
    cg_rx_steps   = new();
  endfunction

  function void sample_kind(dr_rx_window_kind_e value, bit switched, bit frame_period);
    kind = value;
    rx_switch = switched;
    period_zero = frame_period;
    cg_rx_windows.sample();
    if (counts.exists(int'(value))) counts[int'(value)]++;
    else counts[int'(value)] = 1;
  endfunction

  function void sample_step(dr_tdd_step_e value);
    step = value;
    cg_rx_steps.sample();
  endfunction

  // The kinds of every window of a table as one path uses it
  function void sample_table(int p, dr_calc_switch_done_t done);
    dr_calc_table_t pattern = done.pattern;
    longint modulus;
    bit any_used;
    modulus = pattern.period != 0 ? pattern.period : pattern.frame_length;
    if (done.rx.continuous) sample_kind(DR_RX_KIND_CONTINUOUS, done.rx_switch, pattern.period == 0);
    for (int w = 0; w < DR_WINDOWS; w++) begin
      longint length;
      longint low;
      if (!pattern.window_enable[w]) continue;
      if (pattern.window_start[w] == pattern.window_stop[w]) begin
        sample_kind(DR_RX_KIND_EMPTY, done.rx_switch, pattern.period == 0);
        continue;
      end
      if (!pattern.path_enable[p]) continue;
      any_used = 1;
      length = pattern.window_start[w] < pattern.window_stop[w] ?
          pattern.window_stop[w] - pattern.window_start[w] :
          pattern.window_stop[w] - pattern.window_start[w] + modulus;
      low = pattern.window_start[w] - done.rx.guard_rx_tx;
      if (length + done.rx.guard_tx_rx + done.rx.guard_rx_tx >= modulus)
        sample_kind(DR_RX_KIND_WHOLE_PERIOD, done.rx_switch, pattern.period == 0);
      else if (pattern.window_start[w] > pattern.window_stop[w])
        sample_kind(DR_RX_KIND_WRAPPING, done.rx_switch, pattern.period == 0);
      else if (low < 0 || pattern.window_stop[w] + done.rx.guard_tx_rx > modulus)
        sample_kind(DR_RX_KIND_GUARD_WRAPPING, done.rx_switch, pattern.period == 0);
      else sample_kind(DR_RX_KIND_PLAIN, done.rx_switch, pattern.period == 0);
    end
    if (!any_used) sample_kind(DR_RX_KIND_NONE_USED, done.rx_switch, pattern.period == 0);
  endfunction
endclass

// Compares the stream flags of every path with the calculation, cycle by
// cycle. Carriers 0 to 2 run at 122.88 MS/s with their sinks always ready,
// so between them their beats carry the window flag of every cycle at
// dr_rx_path. Carrier 3 follows the commits and shows where each receive
// switch point started or stopped its run.
class dr_rx_tdd_checker extends dr_rx_listener;
  // From dr_rx_path to dr_ddc, and from a reference cycle to its beat
  localparam longint PATH_TO_DDC = 6;
  localparam longint FAST_LATENCY = 22;
  localparam int PROBES = 3;

  dr_rx_window_calc  calc;
  dr_rx_tdd_coverage coverage;
  int                paths;

  // Settings for the next COMMIT_ARM write
  dr_calc_table_t    next_table;
  dr_calc_rx_t       next_rx       [DR_MAX_PATHS];

  dr_rx_ports_t      seen[longint];
  longint            checked                                = -1;

  // Probe carriers
  longint            last_beat     [DR_MAX_PATHS] [PROBES];
  longint            phase                                  = -1;

  // Carrier 3: active settings in ddc time, and the schedule phase mod 12
  typedef struct {
    longint   cycle;
    bit       enable;
    dr_rate_e rate;
    longint   run_start;
    bit       stop;
  } last_change_t;
  last_change_t last_changes    [DR_MAX_PATHS] [$];
  int           last_switch_seen[DR_MAX_PATHS];
  longint       last_phase      [DR_MAX_PATHS];
  longint       last_beat_rx    [DR_MAX_PATHS];

  // Tallies
  longint       compared        [DR_MAX_PATHS];
  longint       open_cycles     [DR_MAX_PATHS];
  longint       frame_starts    [DR_MAX_PATHS];
  longint       last_beats      [DR_MAX_PATHS];
  longint       last_runs       [DR_MAX_PATHS];
  longint       mismatches;
  int unsigned  report_limit                        = 20;

  function new(int paths, dr_rx_tdd_coverage coverage);
    this.paths = paths;
    this.coverage = coverage;
    calc = new(paths);
    for (int p = 0; p < DR_MAX_PATHS; p++) begin
      last_changes[p].push_back('{cycle: 0, enable: 0, rate: DR_RATE_122M88, run_start: 0,
                                stop: 0});
      last_phase[p]   = -1;
      last_beat_rx[p] = -1000;
      for (int c = 0; c < PROBES; c++) last_beat[p][c] = -1;
    end
  endfunction

  function void fail(string message);
    mismatches++;
    if (mismatches <= report_limit) dr_report::error(message);
  endfunction

  virtual function void frame_strobe(longint unsigned cycle);
    calc.frame_strobe(longint'(cycle));
  endfunction

  // COMMIT_ARM takes effect at the end of the cycle after its handshake
  virtual function void axil_write_accepted(dr_axil_item item);
    longint handshake;
    if (item.addr != dr_reg_map::address("CTRL") || !item.data[dr_reg_map::CTRL_COMMIT_ARM]) return;
    handshake = longint'(item.addr_cycle > item.data_cycle ? item.addr_cycle : item.data_cycle);
    calc.arm(handshake + 1, next_table, next_rx);
  endfunction

  virtual function void rx_ports(const ref dr_rx_ports_t ports);
    seen[longint'(ports.cycle)] = ports;
  endfunction

  static function longint latency(dr_rate_e rate);
    case (rate)
      DR_RATE_61M44: return 30;
      DR_RATE_30M72: return 41;
      default:       return 22;
    endcase
  endfunction

  static function longint spacing(dr_rate_e rate);
    case (rate)
      DR_RATE_61M44: return 6;
      DR_RATE_30M72: return 12;
      default:       return 3;
    endcase
  endfunction

  static function longint modulo(longint value, longint base);
    return ((value % base) + base) % base;
  endfunction

  // Schedule slot of each probe carrier at 122.88 MS/s, mod 3
  static function longint probe_slot(int c);
    return c == 0 ? 2 : (c == 1 ? 0 : 1);
  endfunction

  // Steps the calculation and checks every cycle whose ports it can judge
  function void advance(longint now);
    calc.advance(now - 2);
    for (int p = 0; p < paths; p++) follow_switches(p);
    if (checked < 0) begin
      longint first;
      if (!seen.first(first)) return;
      checked = first - 1;
    end
    while (checked + 1 <= now - 1 && seen.exists(
        checked + 1
    )) begin
      checked++;
      check_cycle(checked, seen[checked]);
      seen.delete(checked);
    end
    calc.forget(now - 200);
  endfunction

  // New switch points of a path: coverage, and carrier 3 changes in ddc time
  local function void follow_switches(int p);
    while (last_switch_seen[p] < calc.switches[p].size()) begin
      dr_calc_switch_done_t done;
      last_change_t earlier;
      last_change_t change;
      done = calc.switches[p][last_switch_seen[p]];
      last_switch_seen[p]++;
      coverage.sample_table(p, done);
      if (!done.rx_switch) continue;
      earlier = last_changes[p][$];
      change.cycle = done.cycle + PATH_TO_DDC;
      change.enable = done.rx.last_enable;
      change.rate = done.rx.last_rate;
      change.stop = earlier.enable && (!change.enable || change.rate != earlier.rate);
      if ((change.enable && !earlier.enable) || change.rate != earlier.rate) begin
        change.run_start = change.cycle;
        last_runs[p]++;
      end else change.run_start = earlier.run_start;
      last_changes[p].push_back(change);
      while (last_changes[p].size() > 4 && last_changes[p][1].cycle < done.cycle - 400)
      void'(last_changes[p].pop_front());
    end
  endfunction

  local function void check_cycle(longint t, dr_rx_ports_t now);
    for (int p = 0; p < paths; p++) begin
      for (int c = 0; c < PROBES; c++) check_probe(p, c, t, now);
      check_last(p, t, now);
    end
  endfunction

  // Realized switch point in (after, upto], or -1
  local function longint switch_between(int p, longint after, longint upto);
    foreach (calc.switches[p][i])
    if (calc.switches[p][i].cycle > after && calc.switches[p][i].cycle <= upto)
      return calc.switches[p][i].cycle;
    return -1;
  endfunction

  local function void check_probe(int p, int c, longint t, dr_rx_ports_t now);
    longint m;
    longint boundary;
    bit expected_window;
    bit expected_start;

    if (now.tvalid[p][c] && !now.tready[p][c])
      fail($sformatf("path %0d carrier %0d: beat held at %0d with tready low", p, c, t));
    if (!now.tvalid[p][c]) begin
      if (last_beat[p][c] >= 0 && t - last_beat[p][c] > 3)
        fail($sformatf("path %0d carrier %0d: no beat from %0d to %0d", p, c, last_beat[p][c], t));
      return;
    end

    m = t - PATH_TO_DDC - FAST_LATENCY;
    if (!calc.window[p].exists(m)) begin
      fail($sformatf(
           "path %0d carrier %0d: beat at %0d for cycle %0d, beyond the calculation", p, c, t, m));
      return;
    end

    // Schedule slots
    if (last_beat[p][c] >= 0 && t - last_beat[p][c] != 3)
      fail($sformatf("path %0d carrier %0d: beats at %0d and %0d", p, c, last_beat[p][c], t));
    if (phase < 0) phase = modulo(t - FAST_LATENCY - probe_slot(c), 3);
    else if (modulo(t - FAST_LATENCY - probe_slot(c), 3) != phase)
      fail($sformatf("path %0d carrier %0d: beat at %0d off the schedule slot", p, c, t));

    // The first beat belongs to the first switch point
    if (last_beat[p][c] < 0) begin
      boundary = switch_between(p, -1, m);
      if (boundary < 0 || m - boundary >= 3)
        fail($sformatf(
             "path %0d carrier %0d: first beat for cycle %0d, first switch point %0d",
             p,
             c,
             m,
             boundary
             ));
    end

    expected_window = calc.window[p][m];
    boundary = switch_between(
        p, last_beat[p][c] < 0 ? -1 : last_beat[p][c] - PATH_TO_DDC - FAST_LATENCY, m);
    expected_start = boundary >= 0;
    if (now.tuser[p][c][DR_RX_TUSER_WINDOW] != expected_window)
      fail($sformatf(
           "path %0d cycle %0d: window %0b, calculated %0b (carrier %0d beat at %0d)",
           p,
           m,
           now.tuser[p][c][DR_RX_TUSER_WINDOW],
           expected_window,
           c,
           t
           ));
    if (now.tuser[p][c][DR_RX_TUSER_FRAME_START] != expected_start)
      fail($sformatf(
           "path %0d carrier %0d: frame start %0b for cycle %0d, calculated %0b (switch point %0d)",
           p,
           c,
           now.tuser[p][c][DR_RX_TUSER_FRAME_START],
           m,
           expected_start,
           boundary
           ));
    compared[p]++;
    if (expected_window) open_cycles[p]++;
    if (expected_start && c == 0) frame_starts[p]++;
    last_beat[p][c] = t;
  endfunction

  // Active carrier 3 settings in a ddc cycle
  local function last_change_t last_at(int p, longint cycle);
    for (int i = last_changes[p].size() - 1; i >= 0; i--)
    if (last_changes[p][i].cycle <= cycle) return last_changes[p][i];
    return last_changes[p][0];
  endfunction

  // A sample of write cycle w is presented in w + 2 unless a stop in w + 1
  // discards it
  local function void check_last(int p, longint t, dr_rx_ports_t now);
    last_change_t active;
    last_change_t following;
    longint r;
    longint m;
    bit expected;
    bit offered;
    bit start_expected;
    longint boundary;

    active = last_at(p, t - 2);
    following = last_at(p, t - 1);
    r = t - latency(active.rate);
    offered = active.enable && r >= active.run_start &&
        (last_phase[p] < 0 || modulo(r - last_phase[p], spacing(active.rate)) == 0);
    expected = offered && !(following.cycle == t - 1 && following.stop);

    if (now.tvalid[p][3] && !now.tready[p][3])
      fail($sformatf("path %0d carrier 3: beat held at %0d with tready low", p, t));

    // The first run learns the schedule phase from its first beat
    if (last_phase[p] < 0) begin
      if (!now.tvalid[p][3]) return;
      if (!offered || r - active.run_start >= spacing(active.rate)) begin
        fail($sformatf(
             "path %0d carrier 3: first beat at %0d, run from %0d at %0s",
             p,
             t,
             active.run_start,
             active.rate.name()
             ));
        return;
      end
      last_phase[p] = modulo(r, spacing(active.rate));
      if (phase >= 0 && modulo(last_phase[p], 3) != phase)
        fail($sformatf("path %0d carrier 3: first beat at %0d off the probes' schedule", p, t));
    end

    if (now.tvalid[p][3] != expected) begin
      fail($sformatf(
           "path %0d carrier 3: beat %0b at %0d, calculated %0b (%0s from %0d, run from %0d)",
           p,
           now.tvalid[p][3],
           t,
           expected,
           active.enable ? active.rate.name() : "off",
           active.cycle,
           active.run_start
           ));
      return;
    end
    if (!expected) return;

    m = r - PATH_TO_DDC;
    boundary = switch_between(p, last_beat_rx[p], m);
    start_expected = boundary >= 0;
    if (now.tuser[p][3][DR_RX_TUSER_FRAME_START] != start_expected)
      fail($sformatf(
           "path %0d carrier 3: frame start %0b for cycle %0d, calculated %0b",
           p,
           now.tuser[p][3][DR_RX_TUSER_FRAME_START],
           m,
           start_expected
           ));
    if (calc.window[p].exists(m) && now.tuser[p][3][DR_RX_TUSER_WINDOW] != calc.window[p][m])
      fail($sformatf(
           "path %0d carrier 3: window %0b for cycle %0d, calculated %0b",
           p,
           now.tuser[p][3][DR_RX_TUSER_WINDOW],
           m,
           calc.window[p][m]
           ));
    last_beat_rx[p] = m;
    last_beats[p]++;
  endfunction
endclass

// Several receive windows per frame, receive offsets over the register range,
// continuous reception, path enables, commits at random frame positions and
// moved, doubled and missing strobes on two paths of the product
class dr_rx_tdd_timing_test extends dr_test_base;
  localparam bit [15:0] PROBE_GAIN = 16'd21831;
  localparam int unsigned STEPS = 18;

  dr_rx_env            rx;
  dr_rx_tdd_checker    timing;
  dr_rx_tdd_coverage   coverage;
  dr_rand_rx_tdd_table table_draw;
  dr_rand_rx_tdd_path  path_draw    [DR_MAX_PATHS];
  longint              frame_length;
  int unsigned         commits;
  longint              event_clear                  = 0;
  int unsigned         event_reads;
  int unsigned         epoch_reads;

  function new();
    cycle_limit = 300_000;
  endfunction

  virtual task startup();
    rx = new(env);
    coverage = new();
    timing = new(env.paths, coverage);
    rx.add_listener(timing);
    fork
      forever begin
        @(posedge env.sys.clk);
        timing.advance(longint'(env.sys.cycle));
      end
    join_none
    rx.start();
    env.sys.rst_n = 1;
    #1ps;
    env.sys.rst_n = 0;
    super.startup();
  endtask

  task write_address(bit [17:0] address, bit [31:0] value);
    bit [1:0] resp;
    env.axil.write(address, value, resp);
    if (resp != OKAY)
      dr_report::error($sformatf("write 0x%05h answered %s", address, resp_name(resp)));
  endtask

  task read_address(input bit [17:0] address, output bit [31:0] value);
    bit [1:0] resp;
    env.axil.read(address, value, resp);
    if (resp != OKAY)
      dr_report::error($sformatf("read 0x%05h answered %s", address, resp_name(resp)));
  endtask

  task wait_until(longint cycle);
    while (longint'(env.sys.cycle) < cycle) @(posedge env.sys.clk);
  endtask

  // Settings that stay for the whole run: probes, manual gain at code 0
  task set_fixed(int p);
    for (int c = 0; c < dr_rx_tdd_checker::PROBES; c++) begin
      write_address(dr_rx_regs::address(p, dr_rx_regs::RX_CAR_CFG + dr_rx_regs::CAR_STRIDE * c), {
                    PROBE_GAIN, 13'd0, 2'(DR_RATE_122M88), 1'b1});
      write_address(dr_rx_regs::address(p, dr_rx_regs::RX_CAR_NCO + dr_rx_regs::CAR_STRIDE * c),
                    32'h0100_0000 * (c + 1));
    end
    write_address(dr_rx_regs::address(p, dr_rx_regs::RX_CAR_NCO + dr_rx_regs::CAR_STRIDE * 3),
                  32'hF000_0000);
    write_address(dr_rx_regs::address(p, dr_rx_regs::AGC_CTRL), {
                  8'd4, 4'd0, 4'd6, 2'd0, 6'd0, 7'd0, 1'b1});
  endtask

  // Draws the next table and receive timing, writes the shadows and hands
  // them to the checker for the arm that follows
  task draw_commit(bit first);
    longint frame;
    frame = frame_length;
    table_draw.require(table_draw.randomize() with {frame_length == frame;});
    table_draw.print();
    reg_write("TDD_FRAME_LENGTH", 32'(table_draw.frame_length));
    reg_write("TDD_PERIOD", 32'(table_draw.period));
    reg_write("TDD_RAMP", 32'(table_draw.ramp_log2));
    for (int w = 0; w < DR_WINDOWS; w++) begin
      reg_write("WIN_START", {table_draw.window_enable[w], 9'd0, table_draw.window_start[w]}, 0, w);
      reg_write("WIN_STOP", 32'(table_draw.window_stop[w]), 0, w);
    end
    reg_write("PATH_ENABLE", 32'(table_draw.path_enable));
    timing.next_table = table_draw.pack();

    for (int p = 0; p < env.paths; p++) begin
      dr_rand_rx_tdd_path draw;
      draw = path_draw[p];
      draw.frame_length = int'(frame_length);
      draw.first_commit = first;
      draw.require(draw.randomize());
      draw.print();
      write_address(dr_rx_regs::address(p, dr_rx_regs::RX_CTRL), {30'd0, draw.continuous, 1'b1});
      write_address(dr_rx_regs::address(p, dr_rx_regs::RX_GUARD), {
                    6'd0, draw.guard_rx_tx, 6'd0, draw.guard_tx_rx});
      write_address(dr_rx_regs::address(p, dr_rx_regs::RX_OFFSET), 32'(draw.offset[9:0]));
      write_address(dr_rx_regs::address(p, dr_rx_regs::RX_CAR_CFG + dr_rx_regs::CAR_STRIDE * 3), {
                    PROBE_GAIN, 13'd0, 2'(draw.last_rate), draw.last_enable});
      timing.next_rx[p] = draw.pack();
    end
    commits++;
  endtask

  // Cycle of the next arm at a frame position, kept clear of the cycles in
  // which its outcome would turn on a cycle or two
  function longint arm_target(int unsigned position, bit want_late);
    longint boundary;
    longint target;
    boundary = timing.calc.next_boundary();
    target   = longint'(env.sys.cycle) + 40 + position;
    if (want_late) target = boundary + 40 + position % 400;
    for (int k = 0; k < 8; k++) begin
      bit clear = 1;
      for (
          longint b = boundary - 2 * frame_length; b <= target + 2 * frame_length; b += frame_length
      ) begin
        if (target + 555 > b - 20 && target + 555 < b + 20) clear = 0;
        if (target > b - 20 && target < b + 20) clear = 0;
        if (target > b + 555 - 20 && target < b + 555 + 20) clear = 0;
      end
      if (clear) break;
      target += 48;
    end
    return target;
  endfunction

  task arm_at(longint target);
    wait_until(target - 2);
    arm_commit();
  endtask

  // The strobe after the next decision moves, once the decision has passed
  task move_after_decision(int shift);
    int taken = timing.calc.takes.size();
    longint boundary;
    longint deadline = longint'(env.sys.cycle) + 4 * frame_length;
    while (timing.calc.takes.size() == taken && longint'(env.sys.cycle) < deadline)
      @(posedge env.sys.clk);
    if (timing.calc.takes.size() == taken) begin
      dr_report::error("the commit was not taken within four frames");
      return;
    end
    boundary = timing.calc.takes[$];
    wait_until(boundary + 4);
    env.strobe.move_next(shift);
    info($sformatf("commit taken at %0d, its strobe moved by %0d", boundary, shift));
  endtask

  // EVENT_STATUS, STATUS.SYNCHRONIZED and every receive epoch against the
  // calculation, read clear of every event that would make them ambiguous
  task check_registers();
    bit [31:0] value;
    longint issued;
    longint done;
    longint cleared;
    bit [3:0] expected;

    issued = longint'(env.sys.cycle);
    reg_read("EVENT_STATUS", value);
    done = longint'(env.sys.cycle);
    write_address(dr_reg_map::address("EVENT_STATUS"), 32'hF);
    cleared = longint'(env.sys.cycle);
    wait_until(cleared + 24);
    if (!near_event(
            event_clear - 20, event_clear + 20
        ) && !near_event(
            issued - 20, cleared + 20
        )) begin
      expected[dr_reg_map::EVENT_COMMIT_DEFERRED] =
          any_in(timing.calc.deferrals, event_clear, done);
      expected[dr_reg_map::EVENT_TABLE_LATE] = any_in(timing.calc.late_arms, event_clear, done);
      expected[dr_reg_map::EVENT_STROBE_MISMATCH] =
          any_in(timing.calc.mismatches, event_clear, done);
      expected[dr_reg_map::EVENT_STROBE_MISSING] = any_in(timing.calc.missing, event_clear, done);
      event_reads++;
      if (value[3:0] != expected)
        timing.fail($sformatf(
                    "EVENT_STATUS reads 0x%0h at %0d, calculated 0x%0h", value[3:0], done, expected
                    ));
    end
    event_clear = cleared;

    issued = longint'(env.sys.cycle);
    reg_read("STATUS", value);
    check(value[dr_reg_map::STATUS_SYNCED] == timing.calc.sync, $sformatf(
          "STATUS.SYNCHRONIZED reads %0b, calculated %0b",
          value[dr_reg_map::STATUS_SYNCED],
          timing.calc.sync
          ));

    for (int p = 0; p < env.paths; p++) begin
      bit expected_epoch;
      bit steady = 1;
      issued = longint'(env.sys.cycle);
      read_address(dr_rx_regs::address(p, dr_rx_regs::RX_STATUS), value);
      done = longint'(env.sys.cycle);
      wait_until(done + 4);
      for (longint k = issued - 4; k <= done; k++)
      if (!timing.calc.epoch_at[p].exists(
              k
          ) || timing.calc.epoch_at[p][k] != timing.calc.epoch_at[p][done-2])
        steady = 0;
      if (!steady) continue;
      expected_epoch = timing.calc.epoch_at[p][done-2];
      epoch_reads++;
      if (value[dr_rx_regs::STATUS_EPOCH] != expected_epoch)
        timing.fail($sformatf(
                    "RX_STATUS of path %0d: epoch %0b at %0d, calculated %0b",
                    p,
                    value[dr_rx_regs::STATUS_EPOCH],
                    done,
                    expected_epoch
                    ));
    end
  endtask

  static function bit any_in(const ref longint cycles[$], longint after, longint upto);
    foreach (cycles[i]) if (cycles[i] > after && cycles[i] <= upto) return 1;
    return 0;
  endfunction

  function bit near_event(longint after, longint upto);
    return any_in(timing.calc.deferrals, after, upto) || any_in(timing.calc.late_arms, after, upto)
        || any_in(timing.calc.mismatches, after, upto) || any_in(timing.calc.missing, after, upto);
  endfunction

  virtual task run();
    dr_rand_rx_tdd_step step;

    table_draw = new();
    table_draw.paths = env.paths;
    table_draw.require(table_draw.randomize());
    frame_length = table_draw.frame_length;
    for (int p = 0; p < env.paths; p++) begin
      path_draw[p] = new($sformatf("rx tdd path %0d", p));
      rx.adcs[p].noise_amplitude = 64;
      rx.adcs[p].silent = 0;
      set_fixed(p);
    end
    foreach (rx.sinks[p, c]) rx.sinks[p][c].always_ready();
    step = new();
    step.frame_length = int'(frame_length);

    // First commit at the first strobe
    draw_commit(1);
    arm_commit();
    env.strobe.start(frame_length, 800);
    wait_until(longint'(env.strobe.next_strobe()) + 2 * frame_length);

    for (int i = 0; i < STEPS; i++) begin
      longint target;
      step.require(step.randomize());
      step.print();
      coverage.sample_step(step.kind);
      case (step.kind)
        DR_TDD_STEP_COMMIT, DR_TDD_STEP_LATE_COMMIT: begin
          draw_commit(0);
          target = arm_target(step.arm_position, step.kind == DR_TDD_STEP_LATE_COMMIT);
          arm_at(target);
        end
        DR_TDD_STEP_COMMIT_MISMATCH: begin
          draw_commit(0);
          target = arm_target(step.arm_position, 0);
          arm_at(target);
          move_after_decision(step.strobe_shift);
        end
        DR_TDD_STEP_MISMATCH: begin
          wait_until(longint'(env.strobe.next_strobe()) - 600);
          env.strobe.move_next(step.strobe_shift);
        end
        DR_TDD_STEP_DOUBLE: begin
          if (step.strobe_shift > 0) env.strobe.move_next(step.strobe_shift % 200 + 1);
          env.strobe.double_next();
        end
        default: env.strobe.skip_next();
      endcase

      // Let the commit apply and the timer settle before the next step
      while (timing.calc.commit_open()) @(posedge env.sys.clk);
      wait_until(longint'(env.sys.cycle) + (step.settle_frames + 1) * frame_length);
      wait_until(longint'(env.strobe.next_strobe()) + 150);
      check_registers();
    end
  endtask

  virtual function void final_check();
    timing.advance(longint'(env.sys.cycle));
    for (int p = 0; p < env.paths; p++) begin
      info($sformatf(
           "path %0d: %0d probe beats compared (%0d in the window), %0d switch points (%0d cancelled), held open across %0d resynchronizations, %0d frame starts, carrier 3: %0d beats over %0d runs",
           p,
           timing.compared[p],
           timing.open_cycles[p],
           timing.calc.switches[p].size(),
           timing.calc.cancelled[p],
           timing.calc.held_open[p],
           timing.frame_starts[p],
           timing.last_beats[p],
           timing.last_runs[p]
           ));
      check(timing.compared[p] >= 20_000, $sformatf(
            "path %0d: only %0d probe beats compared", p, timing.compared[p]));
      check(timing.open_cycles[p] != 0 && timing.open_cycles[p] != timing.compared[p], $sformatf(
            "path %0d: the window was never both open and closed", p));
      check(timing.last_runs[p] >= 2, $sformatf(
            "path %0d: carrier 3 ran %0d times", p, timing.last_runs[p]));
    end
    info($sformatf(
         "%0d commits taken, %0d mismatching and %0d missing strobes, %0d deferred and %0d late, %0d event and %0d epoch reads compared",
         timing.calc.takes.size(),
         timing.calc.mismatches.size(),
         timing.calc.missing.size(),
         timing.calc.deferrals.size(),
         timing.calc.late_arms.size(),
         event_reads,
         epoch_reads
         ));
    foreach (coverage.counts[kind]) begin
      dr_rx_window_kind_e name = dr_rx_window_kind_e'(kind);
      info($sformatf("window kind %s: %0d", name.name(), coverage.counts[kind]));
    end
    check(timing.calc.mismatches.size() != 0, "no mismatching strobe");
    check(event_reads != 0 && epoch_reads != 0, "no status register compared");
    check(timing.mismatches == 0, $sformatf(
          "%0d differences between the ports and the calculation", timing.mismatches));
  endfunction
endclass
