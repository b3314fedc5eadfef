// Frame timer and receive windows of every path, stepped one cycle at a time
// from the TDD timer section of the interface specification

// Window table and path enables as software commits them
typedef struct {
  longint                frame_length;
  longint                period;
  bit                    window_enable[DR_WINDOWS];
  longint                window_start[DR_WINDOWS];
  longint                window_stop[DR_WINDOWS];
  bit [DR_MAX_PATHS-1:0] path_enable;
} dr_calc_table_t;

// Receive settings that decide the window and the carrier runs
typedef struct {
  bit continuous;
  longint         guard_tx_rx;
  longint         guard_rx_tx;
  longint         offset;
  bit             last_enable;
  dr_rate_e       last_rate;
} dr_calc_rx_t;

// A switch point waiting for its cycle
typedef struct {
  longint         cycle;
  dr_calc_table_t pattern;
  dr_calc_rx_t    rx;
} dr_calc_switch_t;

// What a path does at one of its switch points
typedef struct {
  longint         cycle;
  bit             rx_switch;
  dr_calc_table_t pattern;
  dr_calc_rx_t    rx;
} dr_calc_switch_done_t;

class dr_rx_window_calc;
  localparam longint LOOKAHEAD = 554;
  localparam longint DECISION_LEAD = 555;
  localparam longint FRAME_MIN = 1024;
  localparam longint SWITCH_LEAD = 556;
  // Every arm requests a pulse build, and the decision counts it busy for
  // 554 cycles after the arm takes effect
  localparam longint BUILD_CYCLES = 555;
  localparam longint RESYNC_DELAY = 3;
  localparam longint OFFSET_MAX = 468;

  int                   paths;

  // Timer
  longint               timer_cycle                                = 0;
  bit                   sync;
  longint               count;
  dr_calc_table_t       timer_table;
  dr_calc_table_t       shadow_table;
  dr_calc_rx_t          shadow_rx     [DR_MAX_PATHS];
  dr_calc_rx_t          committed_rx  [DR_MAX_PATHS];
  bit                   armed;
  bit                   arm_waiting;
  longint               arm_cycle;
  longint               strobes       [           $];

  // Events the registers report
  longint               takes         [           $];
  longint               mismatches    [           $];
  longint               missing       [           $];
  longint               deferrals     [           $];
  longint               late_arms     [           $];

  // Receive side of every path
  longint               rx_cycle                                   = 0;
  dr_calc_switch_t      pending       [DR_MAX_PATHS]          [$];
  longint               close_at      [DR_MAX_PATHS]          [$];
  bit                   receive_live  [DR_MAX_PATHS];
  bit                   commit_pending[DR_MAX_PATHS];
  bit                   epoch         [DR_MAX_PATHS];
  longint               position      [DR_MAX_PATHS];
  dr_calc_table_t       rx_table      [DR_MAX_PATHS];
  dr_calc_rx_t          rx_active     [DR_MAX_PATHS];
  dr_calc_switch_done_t switches      [DR_MAX_PATHS]          [$];
  longint               cancelled     [DR_MAX_PATHS];
  longint               held_open     [DR_MAX_PATHS];

  // Window and frame-start field per path and cycle at dr_rx_path
  bit                   window        [DR_MAX_PATHS][longint];
  bit                   frame_start   [DR_MAX_PATHS][longint];
  bit                   epoch_at      [DR_MAX_PATHS][longint];

  function new(int paths);
    this.paths  = paths;
    timer_table = '{default: 0};
    foreach (committed_rx[p]) committed_rx[p] = idle_rx();
    foreach (shadow_rx[p]) shadow_rx[p] = idle_rx();
    foreach (rx_active[p]) rx_active[p] = idle_rx();
    foreach (rx_table[p]) rx_table[p] = '{default: 0};
  endfunction

  static function dr_calc_rx_t idle_rx();
    dr_calc_rx_t value;
    value.continuous = 0;
    value.guard_tx_rx = 0;
    value.guard_rx_tx = 0;
    value.offset = 0;
    value.last_enable = 0;
    value.last_rate = DR_RATE_122M88;
    return value;
  endfunction

  // Offsets from 469 to 511 act as 468
  static function longint effective_offset(longint offset);
    return offset > OFFSET_MAX ? OFFSET_MAX : offset;
  endfunction

  // Software side
  function void frame_strobe(longint cycle);
    strobes.push_back(cycle);
  endfunction

  // COMMIT_ARMED reads 1 from the cycle after the write is taken
  function void arm(longint cycle, dr_calc_table_t pattern, dr_calc_rx_t rx[DR_MAX_PATHS]);
    if (cycle < timer_cycle)
      dr_report::error($sformatf("calc: arm at %0d, timer already at %0d", cycle, timer_cycle));
    shadow_table = pattern;
    shadow_rx = rx;
    arm_waiting = 1;
    arm_cycle = cycle;
  endfunction

  function bit commit_open();
    return armed || arm_waiting;
  endfunction

  // Cycles up to which the timer may be stepped, given the strobes heard
  function void advance(longint last);
    while (timer_cycle <= last) begin
      step_timer();
      timer_cycle++;
    end
    while (rx_cycle <= last) begin
      step_receive();
      rx_cycle++;
    end
  endfunction

  // Next boundary if nothing moves the timer, -1 while not synchronized
  function longint next_boundary();
    if (!sync) return -1;
    return timer_cycle + (timer_table.frame_length - 1 - count);
  endfunction

  local function bit take_commit(longint t);
    if (!armed) return 0;
    if (t < arm_cycle + BUILD_CYCLES) begin
      if (t > arm_cycle) deferrals.push_back(t);
      return 0;
    end
    timer_table = shadow_table;
    foreach (committed_rx[p]) begin
      committed_rx[p]   = shadow_rx[p];
      commit_pending[p] = 1;
    end
    armed = 0;
    takes.push_back(t);
    return 1;
  endfunction

  // No switch point from t + 3 on happens, and every TDD path closes then
  local function void resynchronize(longint t);
    for (int p = 0; p < paths; p++) begin
      for (int i = pending[p].size() - 1; i >= 0; i--)
      if (pending[p][i].cycle >= t + RESYNC_DELAY) begin
        pending[p].delete(i);
        cancelled[p]++;
      end
      close_at[p].push_back(t + RESYNC_DELAY);
    end
  endfunction

  local function void step_timer();
    longint t = timer_cycle;
    bit strobe = 0;
    bit predicted;
    longint offsets[DR_MAX_PATHS];

    while (strobes.size() != 0 && strobes[0] < t) void'(strobes.pop_front());
    if (strobes.size() != 0 && strobes[0] == t) begin
      strobe = 1;
      void'(strobes.pop_front());
    end

    // Arm, and the late table check
    if (arm_waiting && arm_cycle == t) begin
      arm_waiting = 0;
      armed = 1;
      if (sync && count <= LOOKAHEAD) late_arms.push_back(t);
    end

    if (!sync) begin
      if (strobe) begin
        void'(take_commit(t));
        count = DECISION_LEAD;
        sync  = timer_table.frame_length >= FRAME_MIN;
        resynchronize(t);
      end
      return;
    end

    predicted = count == LOOKAHEAD;
    if (predicted && !strobe) missing.push_back(t);

    if (count == timer_table.frame_length - 1) begin
      for (int p = 0; p < paths; p++) offsets[p] = effective_offset(committed_rx[p].offset);
      if (take_commit(t) && timer_table.frame_length < FRAME_MIN) begin
        sync = 0;
        resynchronize(t);
        return;
      end
      for (int p = 0; p < paths; p++) begin
        dr_calc_switch_t point;
        point.cycle = t + SWITCH_LEAD + offsets[p];
        point.pattern = timer_table;
        point.rx = committed_rx[p];
        pending[p].push_back(point);
      end
      count = 0;
    end else begin
      count++;
    end

    // A mismatch in a boundary cycle still leaves its decision standing
    if (strobe && !predicted) begin
      mismatches.push_back(t);
      count = DECISION_LEAD;
      resynchronize(t);
    end
  endfunction

  // Period position inside a guarded window of the table
  static function bit guarded(dr_calc_table_t pattern, int p, dr_calc_rx_t rx, longint r,
                              output bit used);
    longint length;
    longint modulus;
    guarded = 0;
    used = 0;
    modulus = pattern.period != 0 ? pattern.period : pattern.frame_length;
    if (!pattern.path_enable[p]) return 0;
    for (int w = 0; w < DR_WINDOWS; w++) begin
      longint low;
      longint span;
      if (!pattern.window_enable[w] || pattern.window_start[w] == pattern.window_stop[w]) continue;
      used = 1;
      if (pattern.window_start[w] < pattern.window_stop[w])
        length = pattern.window_stop[w] - pattern.window_start[w];
      else length = pattern.window_stop[w] - pattern.window_start[w] + modulus;
      low  = pattern.window_start[w] - rx.guard_rx_tx;
      low  = ((low % modulus) + modulus) % modulus;
      span = length + rx.guard_tx_rx + rx.guard_rx_tx;
      if (span >= modulus || ((((r - low) % modulus) + modulus) % modulus) < span) guarded = 1;
    end
  endfunction

  local function void step_receive();
    longint m = rx_cycle;
    for (int p = 0; p < paths; p++) begin
      bit is_start = 0;
      bit used;
      bit in_guard;
      longint modulus;

      // A path held open for continuous reception stays live, and its
      // switch point in m was cancelled with the others
      while (close_at[p].size() != 0 && close_at[p][0] <= m) begin
        if (close_at[p][0] == m && !rx_active[p].continuous) receive_live[p] = 0;
        else if (close_at[p][0] == m && receive_live[p]) held_open[p]++;
        void'(close_at[p].pop_front());
      end

      position[p]++;
      if (pending[p].size() != 0 && pending[p][0].cycle == m) begin
        dr_calc_switch_done_t done;
        dr_calc_switch_t point = pending[p].pop_front();
        receive_live[p] = 1;
        rx_table[p] = point.pattern;
        done.cycle = m;
        rx_active[p] = point.rx;
        done.rx_switch = commit_pending[p];
        if (commit_pending[p]) epoch[p] ^= 1;
        commit_pending[p] = 0;
        done.rx = rx_active[p];
        done.pattern = point.pattern;
        switches[p].push_back(done);
        position[p] = 0;
        is_start = 1;
      end
      modulus = rx_table[p].period != 0 ? rx_table[p].period : rx_table[p].frame_length;
      if (modulus != 0 && position[p] >= modulus) position[p] = 0;

      in_guard = guarded(rx_table[p], p, rx_active[p], position[p], used);
      window[p][m] = receive_live[p] && (rx_active[p].continuous || !used || !in_guard);
      frame_start[p][m] = is_start;
      epoch_at[p][m] = epoch[p];
    end
  endfunction

  // Drops the history before a cycle
  function void forget(longint earlier);
    for (int p = 0; p < paths; p++) begin
      longint oldest;
      while (window[p].first(
          oldest
      ) && oldest < earlier) begin
        window[p].delete(oldest);
        frame_start[p].delete(oldest);
        epoch_at[p].delete(oldest);
      end
    end
  endfunction
endclass
