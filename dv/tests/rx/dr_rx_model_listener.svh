// Feeds the receive model from the monitors and scores the receive ports
class dr_rx_model_listener extends dr_rx_listener;
  localparam int unsigned EVENT_TO_INPUT = 7;

  dr_rx_chain_model                  model;
  dr_rx_scoreboard                   scoreboard;
  dr_rx_coverage                     coverage;
  int unsigned                       paths;
  int unsigned                       carriers;

  dr_rx_ports_t                      ports[longint];
  bit                                strobes[longint];
  bit                                resets[longint];
  dr_axil_item                       accepted         [           $];
  longint                            next_cycle;
  longint                            score_from;

  // Window bit of the last unit input cycles, for the coverage of steps
  bit                                window_history   [DR_MAX_PATHS] [              $];

  // Why a carrier's queue is draining, set at its switch point from the
  // settings it replaced
  dr_rx_drop_e                       drain_cause      [DR_MAX_PATHS] [DR_MAX_CARRIERS];
  longint                            drain_until      [DR_MAX_PATHS] [DR_MAX_CARRIERS];
  dr_rx_cfg_t                        last_active      [DR_MAX_PATHS];

  // adc_valid low stretch in progress at the ports
  int unsigned                       low_cycles       [DR_MAX_PATHS];

  bit                                overrange_pending[DR_MAX_PATHS];

  // +RX_TRACE_PATH, +RX_TRACE_FROM and +RX_TRACE_TO print the cycles of a path
  int                                trace_path;
  longint                            trace_from;
  longint                            trace_to;

  // Counts the tests look at
  longint                            overrange_outside[DR_MAX_PATHS];
  longint                            overrange_inside [DR_MAX_PATHS];
  int unsigned                       code_changes     [DR_MAX_PATHS];
  bit               [DR_ATTEN_W-1:0] last_code        [DR_MAX_PATHS];

  function new(dr_rx_chain_model model, dr_rx_scoreboard scoreboard, dr_rx_coverage coverage,
               int unsigned paths, int unsigned carriers);
    this.model = model;
    this.scoreboard = scoreboard;
    this.coverage = coverage;
    this.paths = paths;
    this.carriers = carriers;
    next_cycle = -1;
    score_from = 0;
    trace_path = -1;
    void'($value$plusargs("RX_TRACE_PATH=%d", trace_path));
    void'($value$plusargs("RX_TRACE_FROM=%d", trace_from));
    void'($value$plusargs("RX_TRACE_TO=%d", trace_to));
  endfunction

  // One line per cycle of a path, for handing a mismatch on
  local function void trace(int p, longint n, dr_rx_ports_t now);
    string text;
    text = $sformatf(
        "rx trace path %0d cycle %0d: adc %08h %08h valid %0b overrange %0b, side window %0b epoch %0b frame %0b, unit side window %0b, rx_atten %0d model %0d",
        p,
        n,
        now.adc_data[p][0],
        now.adc_data[p][1],
        now.adc_valid[p],
        now.adc_overrange[p],
        model.side_at[p][n].window,
        model.side_at[p][n].epoch,
        model.side_at[p][n].frame_start,
        model.unit_side[p].window,
        now.rx_atten[p],
        model.atten[p]
    );
    for (int c = 0; c < carriers; c++)
    text = {
      text,
      $sformatf(
          ", c%0d %0b%0b %08h/%02b model %0b %08h/%02b",
          c,
          now.tvalid[p][c],
          now.tready[p][c],
          now.tdata[p][c],
          now.tuser[p][c],
          model.tvalid[p][c],
          model.tdata[p][c],
          model.tuser[p][c]
      )
    };
    $display("%s", text);
  endfunction

  virtual function void rx_ports(const ref dr_rx_ports_t ports);
    this.ports[ports.cycle] = ports;
  endfunction

  virtual function void frame_strobe(longint unsigned cycle);
    strobes[cycle] = 1;
  endfunction

  virtual function void reset(bit asserted, longint unsigned cycle);
    resets[cycle] = asserted;
  endfunction

  virtual function void axil_write_accepted(dr_axil_item item);
    accepted.push_back(item);
  endfunction

  // A write takes effect in the cycle before its bvalid. Forwarded receive
  // page writes take effect earlier than that, so the tests keep them well
  // away from commit decisions, where the difference would show.
  local function void apply_writes(longint n);
    while (accepted.size() > 0) begin
      dr_axil_item item;
      item = accepted[0];
      if (item.aborted) begin
        void'(accepted.pop_front());
        continue;
      end
      if (item.bvalid_cycle == 0 || longint'(item.bvalid_cycle) - 1 > n) break;
      void'(accepted.pop_front());
      model.write(item.addr, item.data, longint'(item.bvalid_cycle) - 1);
    end
  endfunction

  local function dr_rx_window_e window_state(int p, int back);
    int size;
    size = window_history[p].size();
    if (model.active[p].timing.continuous) return DR_RX_WINDOW_CONTINUOUS;
    if (size < back + 2) return DR_RX_WINDOW_CLOSED;
    if (window_history[p][size-1-back-1] && !window_history[p][size-1-back])
      return DR_RX_WINDOW_CLOSING;
    return window_history[p][size-1-back] ? DR_RX_WINDOW_OPEN : DR_RX_WINDOW_CLOSED;
  endfunction

  local function void sample (int p, longint n, dr_rx_ports_t now);
    window_history[p].push_back(model.unit_side[p].window);
    while (window_history[p].size() > 16) void'(window_history[p].pop_front());

    if (model.switched[p]) begin
      coverage.sample_settings(p, model.active[p]);
      for (int c = 0; c < carriers; c++) begin
        dr_carrier_cfg_t previous;
        dr_carrier_cfg_t next;
        previous = last_active[p].ddc.carrier[c];
        next = model.active[p].ddc.carrier[c];
        if (!last_active[p].enable) previous.enable = 0;
        if (!model.active[p].enable) next.enable = 0;
        drain_until[p][c] = n + 40;
        if (previous.enable && !next.enable) drain_cause[p][c] = DR_RX_DROP_DISABLED;
        else if (previous.enable && previous.rate != next.rate)
          drain_cause[p][c] = DR_RX_DROP_RERATED;
        else drain_until[p][c] = n;
      end
      last_active[p] = model.active[p];
    end
    if (model.events[p].attack)
      coverage.sample_step(DR_RX_STEP_ATTACK, window_state(p, EVENT_TO_INPUT));
    if (model.events[p].release_step)
      coverage.sample_step(DR_RX_STEP_RELEASE, window_state(p, EVENT_TO_INPUT));
    for (int c = 0; c < carriers; c++)
    if (model.events[p].fifo_drop[c])
      coverage.sample_drop(c, n < drain_until[p][c] ? drain_cause[p][c] : DR_RX_DROP_FULL,
                           model.active[p].ddc.carrier[c].rate);

    if (!now.adc_valid[p]) low_cycles[p]++;
    else if (low_cycles[p] != 0) begin
      coverage.sample_valid_drop(int'(low_cycles[p]), window_state(p, 0));
      low_cycles[p] = 0;
    end

    // The sideband of a port cycle reaches dr_rx_path a cycle later, so an
    // overrange is placed against the window in the next step
    if (overrange_pending[p]) begin
      if (model.side_at[p][n].window) overrange_inside[p]++;
      else overrange_outside[p]++;
    end
    overrange_pending[p] = now.adc_overrange[p] && now.adc_valid[p];
    if (model.atten[p] != last_code[p]) code_changes[p]++;
    last_code[p] = model.atten[p];
  endfunction

  // Extra checks of a test, after the model has stepped edge n
  virtual function void cycle_checked(longint n, dr_rx_ports_t now);
  endfunction

  // Runs the model over every edge before the current one
  function void advance(longint current);
    if (next_cycle < 0) next_cycle = current;
    while (next_cycle < current) begin
      longint n;
      n = next_cycle;
      apply_writes(n - 1);
      if (resets.exists(n)) begin
        if (resets[n]) model.reset_asserted();
        else begin
          model.reset_released(n);
          for (int p = 0; p < DR_MAX_PATHS; p++) begin
            window_history[p].delete();
            last_code[p] = 0;
            last_active[p] = '0;
            overrange_pending[p] = 0;
          end
        end
        resets.delete(n);
      end
      if (ports.exists(n) && model.expected_valid(n)) begin
        model.step(n, strobes.exists(n), ports[n]);
        for (int p = 0; p < paths; p++) begin
          sample (p, n, ports[n]);
          if (p == trace_path && n >= trace_from && n <= trace_to) trace(p, n, ports[n]);
          if (n >= score_from)
            scoreboard.compare(p, n, model.atten[p], model.tvalid[p], model.tdata[p],
                               model.tuser[p], ports[n], carriers);
        end
        cycle_checked(n, ports[n]);
      end
      if (ports.exists(n)) ports.delete(n);
      if (strobes.exists(n)) strobes.delete(n);
      next_cycle++;
    end
  endfunction
endclass
