// TDD timer, commit decision and sideband of every path
class dr_tdd_model;

  localparam int unsigned LOOKAHEAD = 554;
  localparam int unsigned DECISION_LEAD = 555;
  localparam int unsigned FRAME_MIN = 1024;
  localparam int unsigned RAMP_LIMIT = 8;
  localparam longint BUILD_MIN = 4;
  localparam longint EPOCH_DELAY = 9;
  localparam longint DUC_TO_DAC = DR_LAT_DUC_TO_DAC;

  // EVENT_STATUS bits
  localparam int unsigned EVENT_DEFERRED = 0;
  localparam int unsigned EVENT_LATE = 1;
  localparam int unsigned EVENT_MISMATCH = 2;
  localparam int unsigned EVENT_MISSING = 3;

  typedef struct {
    dr_tdd_cfg_t         table_;
    logic [DR_MAX_PATHS-1:0] path_enable;
  } timer_table_t;

  typedef struct {
    longint cycle;
    bit     deferred;
    bit     taken;
  } decision_t;

  int unsigned  paths;

  // Timer state
  bit           sync;
  bit           live;
  longint       count;
  longint       period_count;
  timer_table_t timer_table;

  // Commit state
  bit           armed;
  longint       build_busy_until;
  longint       apply_cycle;
  bit           epoch;
  decision_t    decisions[$];
  int unsigned  commits_applied;

  // Events, sticky until cleared, and their counts
  bit [3:0]     events;
  int unsigned  deferrals;
  int unsigned  late_arms;
  int unsigned  mismatches;
  int unsigned  missing_strobes;

  // Flags and ramp length per DAC cycle
  bit           flag[DR_MAX_PATHS][longint];
  int unsigned  ramp_log2_at[longint];

  // Sideband state per path in DAC time
  bit           in_window[DR_MAX_PATHS];
  longint       window_start[DR_MAX_PATHS];
  int unsigned  window_log2[DR_MAX_PATHS];
  bit           window_seq[DR_MAX_PATHS];
  bit           flag_previous[DR_MAX_PATHS];
  bit           side_epoch;
  longint       epoch_toggles[$];

  function new(int unsigned path_count);
    paths = path_count;
    reset();
  endfunction

  function void reset();
    sync = 0;
    live = 0;
    count = 0;
    period_count = 0;
    timer_table = '{table_: '0, path_enable: '0};
    armed = 0;
    build_busy_until = -1;
    apply_cycle = -1;
    epoch = 0;
    decisions.delete();
    commits_applied = 0;
    events = '0;
    deferrals = 0;
    late_arms = 0;
    mismatches = 0;
    missing_strobes = 0;
    ramp_log2_at.delete();
    for (int p = 0; p < DR_MAX_PATHS; p++) begin
      flag[p].delete();
      in_window[p] = 0;
      window_start[p] = 0;
      window_log2[p] = 0;
      window_seq[p] = 0;
      flag_previous[p] = 0;
    end
    side_epoch = 0;
    epoch_toggles.delete();
  endfunction

  // A build started by a write in cycle t keeps every decision before
  // t + length waiting
  function void start_build(longint t, longint length);
    build_busy_until = t + (length > BUILD_MIN ? length : BUILD_MIN);
  endfunction

  // COMMIT_ARMED reads 1 from cycle t. Call before stepping t.
  function void arm(longint t);
    if (!armed && before_predicted_strobe()) begin
      late_arms++;
      events[EVENT_LATE] = 1;
    end
    armed = 1;
  endfunction

  function void clear_events(bit [3:0] mask);
    events &= ~mask;
  endfunction

  function bit taken_waiting();
    return apply_cycle >= 0;
  endfunction

  // STATUS bits 3:0 as read in the cycle after the last step
  function bit [3:0] status();
    return {epoch, sync, taken_waiting(), armed};
  endfunction

  local function bit flag_at(int p, longint k);
    return flag[p].exists(k) ? flag[p][k] : 1'b0;
  endfunction

  local function bit epoch_of_dac(longint k);
    bit value;
    value = side_epoch;
    foreach (epoch_toggles[i]) if (epoch_toggles[i] <= k) value = !value;
    return value;
  endfunction

  // Sideband of the pair on dac_data in cycle k, called once per cycle in
  // order. It looks up to 256 cycles past k.
  function dr_side_t sideband(int p, longint k);
    dr_side_t side;
    bit f;
    int unsigned ramp_length;
    f = flag_at(p, k);
    if (f && !flag_previous[p]) begin
      int unsigned log2;
      bit fits;
      log2 = ramp_log2_at.exists(k) ? ramp_log2_at[k] : 0;
      ramp_length = (log2 == 0) ? 0 : (1 << (log2 - 1));
      fits = 1;
      for (int j = 0; j < 2 * ramp_length; j++) if (!flag_at(p, k + j)) fits = 0;
      in_window[p] = fits;
      if (fits) begin
        window_start[p] = k;
        window_log2[p] = log2;
        window_seq[p] = !window_seq[p];
      end
    end
    if (!f) in_window[p] = 0;
    flag_previous[p] = f;

    side = '0;
    side.window_seq = window_seq[p];
    side.epoch = epoch_of_dac(k);
    if (in_window[p]) begin
      side.window = 1;
      side.ramp_log2 = 4'(window_log2[p]);
      ramp_length = (window_log2[p] == 0) ? 0 : (1 << (window_log2[p] - 1));
      if (k - window_start[p] < ramp_length) begin
        side.ramp = DR_RAMP_UP;
        side.ramp_step = 7'(k - window_start[p]);
      end else begin
        for (int j = 1; j <= ramp_length; j++)
          if (!flag_at(p, k + j)) begin
            side.ramp = DR_RAMP_DOWN;
            side.ramp_step = 7'(k - (k + j - ramp_length));
            break;
          end
      end
    end
    if (flag[p].exists(k - 4)) flag[p].delete(k - 4);
    if (p == 0 && ramp_log2_at.exists(k - 4)) ramp_log2_at.delete(k - 4);
    return side;
  endfunction

  function bit boundary();
    return sync && count == longint'(timer_table.table_.frame_length) - 1;
  endfunction

  function bit before_predicted_strobe();
    return sync && count <= DECISION_LEAD - 1;
  endfunction

  local function bit raw_flag();
    if (!sync || !live) return 0;
    for (int w = 0; w < DR_WINDOWS; w++) begin
      dr_window_t window;
      window = timer_table.table_.window[w];
      if (!window.enable) continue;
      if (window.start < window.stop && period_count >= window.start && period_count < window.stop)
        return 1;
      if (window.start > window.stop && (period_count >= window.start || period_count < window.stop))
        return 1;
    end
    return 0;
  endfunction

  // Timer cycle t with its commit decision. load is the shadow table and
  // path enables as they stand in t. taken tells the caller to latch its
  // own shadow copy, and applied marks the apply cycle X.
  function void cycle(longint t, bit frame_strobe, timer_table_t load, output bit taken,
                      output bit applied);
    bit decide;

    // Decision
    decide = boundary() || (!sync && frame_strobe);
    taken = 0;
    if (decide && armed && apply_cycle < 0) begin
      if (t < build_busy_until) begin
        deferrals++;
        events[EVENT_DEFERRED] = 1;
        decisions.push_back('{cycle: t, deferred: 1, taken: 0});
      end else begin
        taken = 1;
        decisions.push_back('{cycle: t, deferred: 0, taken: 1});
        apply_cycle = sync ? t + DECISION_LEAD + 1 : t + 2;
      end
    end
    step(t, frame_strobe, taken, load);

    // Apply
    applied = t == apply_cycle;
    if (applied) begin
      armed = 0;
      apply_cycle = -1;
      epoch = !epoch;
      commits_applied++;
      epoch_toggles.push_back(t + EPOCH_DELAY + DUC_TO_DAC);
    end
    while (epoch_toggles.size() > 0 && epoch_toggles[0] < t - 1000) begin
      side_epoch = !side_epoch;
      void'(epoch_toggles.pop_front());
    end
  endfunction

  // Timer cycle t: records the flags of DAC cycle t + LOOKAHEAD, then moves
  // the timer to t + 1. load is the table of a commit taken in this cycle.
  function void step(longint t, bit frame_strobe, bit taken, timer_table_t load);
    bit raw;
    bit mismatch;
    int unsigned log2;
    raw = raw_flag();
    log2 = timer_table.table_.ramp_log2;
    if (log2 > RAMP_LIMIT) log2 = RAMP_LIMIT;
    ramp_log2_at[t+LOOKAHEAD] = log2;
    for (int p = 0; p < paths; p++) flag[p][t+LOOKAHEAD] = raw && timer_table.path_enable[p];

    if (!sync) begin
      if (frame_strobe) begin
        if (taken) timer_table = load;
        count = DECISION_LEAD;
        period_count = 0;
        live = 0;
        sync = timer_table.table_.frame_length >= FRAME_MIN;
      end
      return;
    end

    // Strobe check
    mismatch = frame_strobe && count != LOOKAHEAD;
    if (mismatch) begin
      mismatches++;
      events[EVENT_MISMATCH] = 1;
    end
    if (!frame_strobe && count == LOOKAHEAD) begin
      missing_strobes++;
      events[EVENT_MISSING] = 1;
    end

    if (count == longint'(timer_table.table_.frame_length) - 1) begin
      count = 0;
      period_count = 0;
      live = 1;
      if (taken) begin
        timer_table = load;
        if (timer_table.table_.frame_length < FRAME_MIN) begin
          sync = 0;
          live = 0;
        end
      end
    end else begin
      count++;
      if (period_count == longint'(timer_table.table_.period) - 1) period_count = 0;
      else period_count++;
    end
    if (mismatch && sync) begin
      count = DECISION_LEAD;
      period_count = 0;
      live = 0;
    end
  endfunction

endclass
