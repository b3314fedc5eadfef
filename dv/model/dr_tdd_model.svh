// TDD timer and sideband of every path
class dr_tdd_model;

  localparam int unsigned LOOKAHEAD = 554;
  localparam int unsigned DECISION_LEAD = 555;
  localparam int unsigned FRAME_MIN = 1024;
  localparam int unsigned RAMP_LIMIT = 8;

  typedef struct {
    dr_tdd_cfg_t         table_;
    logic [DR_MAX_PATHS-1:0] path_enable;
  } timer_table_t;

  int unsigned  paths;

  // Timer state
  bit           sync;
  bit           live;
  longint       count;
  longint       period_count;
  timer_table_t timer_table;

  // Flags and ramp length per DAC cycle
  bit           flag[DR_MAX_PATHS][longint];
  int unsigned  ramp_log2_at[longint];

  // Sideband state per path in DAC time
  bit           in_window[DR_MAX_PATHS];
  longint       window_start[DR_MAX_PATHS];
  int unsigned  window_log2[DR_MAX_PATHS];
  bit           window_seq[DR_MAX_PATHS];
  bit           flag_previous[DR_MAX_PATHS];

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
    ramp_log2_at.delete();
    for (int p = 0; p < DR_MAX_PATHS; p++) begin
      flag[p].delete();
      in_window[p] = 0;
      window_start[p] = 0;
      window_log2[p] = 0;
      window_seq[p] = 0;
      flag_previous[p] = 0;
    end
  endfunction

  local function bit flag_at(int p, longint k);
    return flag[p].exists(k) ? flag[p][k] : 1'b0;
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

    mismatch = frame_strobe && count != LOOKAHEAD;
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
