// Receive window, switch points and committed receive settings of every path,
// stepped beside the TDD timer model. Cycles are those at dr_rx_path.
class dr_rx_window_model;

  localparam longint SWITCH_LEAD = 556;
  localparam longint RESYNC_DELAY = 3;
  localparam int OFFSET_MAX = 468;

  typedef struct {
    longint                  cycle;
    dr_tdd_model::timer_table_t table_;
    dr_rx_timing_t           timing;
  } switch_point_t;

  int unsigned    paths;

  // Committed receive settings, loaded at the end of a taking cycle
  dr_rx_cfg_t     committed[DR_MAX_PATHS];
  bit             commit_since_switch[DR_MAX_PATHS];

  // Switch points waiting for their cycle
  switch_point_t  pending[DR_MAX_PATHS][$];
  longint         cancel_from;

  // Receive table and window state of every path
  bit             live[DR_MAX_PATHS];
  dr_tdd_model::timer_table_t receive_table[DR_MAX_PATHS];
  dr_rx_timing_t  receive_timing[DR_MAX_PATHS];
  longint         position[DR_MAX_PATHS];
  bit             epoch[DR_MAX_PATHS];
  longint         switches[DR_MAX_PATHS];

  function new(int unsigned path_count);
    paths = path_count;
    reset();
  endfunction

  function void reset();
    cancel_from = -1;
    for (int p = 0; p < DR_MAX_PATHS; p++) begin
      committed[p] = '0;
      commit_since_switch[p] = 0;
      pending[p].delete();
      live[p] = 0;
      receive_table[p] = '{table_: '0, path_enable: '0};
      receive_timing[p] = '0;
      position[p] = 0;
      epoch[p] = 0;
      switches[p] = 0;
    end
  endfunction

  static function longint offset_of(dr_rx_timing_t timing);
    longint value;
    value = longint'(timing.offset);
    return (value > OFFSET_MAX) ? OFFSET_MAX : value;
  endfunction

  // Receive window flag at period position r of a path
  function bit open_at(int p, longint r);
    dr_tdd_cfg_t table_;
    longint period;
    bit used;
    table_ = receive_table[p].table_;
    period = (table_.period != 0) ? longint'(table_.period) : longint'(table_.frame_length);
    if (!live[p]) return 0;
    if (receive_timing[p].continuous) return 1;
    used = 0;
    for (int w = 0; w < DR_WINDOWS; w++) begin
      dr_window_t window;
      longint length;
      longint low;
      longint extent;
      window = table_.window[w];
      if (!window.enable || window.start == window.stop || !receive_table[p].path_enable[p]) continue;
      used = 1;
      length = (window.start < window.stop) ? longint'(window.stop) - longint'(window.start) :
          longint'(window.stop) - longint'(window.start) + period;
      low = longint'(window.start) - longint'(receive_timing[p].guard_rx_tx);
      low = ((low % period) + period) % period;
      extent = length + longint'(receive_timing[p].guard_tx_rx) + longint'(receive_timing[p].guard_rx_tx);
      if (extent >= period || ((((r - low) % period) + period) % period) < extent) return 0;
    end
    return 1;
  endfunction

  // Timer cycle t, in place of tdd.cycle. load_rx is the shadow receive
  // settings of every path in t. The outputs are the receive sideband and
  // rx_switch of every path in cycle t.
  function void step(longint t, dr_tdd_model tdd, bit frame_strobe,
                     dr_tdd_model::timer_table_t load, dr_rx_cfg_t load_rx[DR_MAX_PATHS],
                     output bit taken, output bit applied,
                     output dr_rx_side_t side[DR_MAX_PATHS], output bit rx_switch[DR_MAX_PATHS]);
    bit boundary;
    bit was_sync;
    bit resync;

    // Sideband of this cycle, from the switch points due now
    for (int p = 0; p < paths; p++) begin
      side[p] = '0;
      rx_switch[p] = 0;
      while (pending[p].size() > 0 && pending[p][0].cycle < t) void'(pending[p].pop_front());
      if (pending[p].size() > 0 && pending[p][0].cycle == t &&
          (cancel_from < 0 || t < cancel_from)) begin
        switch_point_t point;
        point = pending[p].pop_front();
        live[p] = 1;
        receive_table[p] = point.table_;
        receive_timing[p] = point.timing;
        position[p] = 0;
        side[p].frame_start = 1;
        switches[p]++;
        if (commit_since_switch[p]) begin
          rx_switch[p] = 1;
          epoch[p] = !epoch[p];
          commit_since_switch[p] = 0;
        end
      end
      // The continuous bit in effect since t + 2 keeps the path live
      if (cancel_from >= 0 && t >= cancel_from && !receive_timing[p].continuous) live[p] = 0;
      side[p].window = open_at(p, position[p]);
      side[p].epoch = epoch[p];
    end
    if (cancel_from >= 0 && t >= cancel_from) begin
      for (int p = 0; p < paths; p++) pending[p].delete();
      cancel_from = -1;
    end

    // Timer, with the resynchronizations it makes
    boundary = tdd.boundary();
    was_sync = tdd.sync;
    resync = (!was_sync && frame_strobe) ||
             (was_sync && frame_strobe && tdd.count != dr_tdd_model::LOOKAHEAD);
    tdd.cycle(t, frame_strobe, load, taken, applied);
    if (taken && boundary && !tdd.sync) resync = 1;
    if (taken) begin
      for (int p = 0; p < paths; p++) begin
        commit_since_switch[p] = 1;
      end
    end

    // Switch point of this boundary, at the offset committed before it
    if (boundary && !resync) begin
      for (int p = 0; p < paths; p++) begin
        switch_point_t point;
        point.cycle = t + SWITCH_LEAD + offset_of(committed[p].timing);
        point.table_ = tdd.timer_table;
        point.timing = taken ? load_rx[p].timing : committed[p].timing;
        pending[p].push_back(point);
      end
    end
    if (taken) for (int p = 0; p < paths; p++) committed[p] = load_rx[p];
    // A second resynchronization before the first has acted does not move it
    if (resync && cancel_from < 0) cancel_from = t + RESYNC_DELAY;

    // Period position for the next cycle
    for (int p = 0; p < paths; p++) begin
      longint period;
      period = (receive_table[p].table_.period != 0) ? longint'(receive_table[p].table_.period) :
          longint'(receive_table[p].table_.frame_length);
      position[p]++;
      if (period > 0 && position[p] >= period) position[p] = 0;
    end
  endfunction

endclass
