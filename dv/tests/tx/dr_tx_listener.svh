// Feeds the reference model from the monitors and scores the DAC ports
class dr_tx_listener extends dr_listener;

  // Cycles from an actuator write entering the write slot to the actuator
  // taking it, through dr_regs and the register of the arbiter, when the
  // loop holds no lock
  localparam longint SLOT_TO_ACTUATOR = 2;

  typedef struct {
    bit          valid[DR_MAX_PATHS][DR_MAX_CARRIERS];
    dr_iq_t      data[DR_MAX_PATHS][DR_MAX_CARRIERS];
  } beats_t;

  dr_tx_model   model;
  dr_scoreboard scoreboard;
  int unsigned  paths;

  // Events per edge, consumed once the edge is complete
  beats_t           beats[longint];
  bit               strobes[longint];
  dr_dac_sample_t   dac[DR_MAX_PATHS][longint];
  bit               resets[longint];

  // Accepted writes in order, and actuator writes whose response is still due
  dr_axil_item      accepted[$];
  dr_axil_item      previous_write;
  dr_axil_item      unanswered[$];
  bit [1:0]         unanswered_expected[$];
  longint           next_cycle;

  // Paths scored, and the cycles from which and until which they are
  bit               scored[DR_MAX_PATHS];
  longint           score_from;
  longint           checked_responses;
  longint           response_errors;

  // Path cycles due for comparison, those without a DAC sample, and the
  // lane samples the model placed inside a TX window of a path that has a
  // carrier enabled
  longint           due_cycles;
  longint           missed_cycles;
  longint           window_lanes;

  function bit carrying(int p);
    for (int c = 0; c < DR_MAX_CARRIERS; c++) if (model.active[p].duc.carrier[c].enable) return 1;
    return 0;
  endfunction

  function new(dr_tx_model model, dr_scoreboard scoreboard, int unsigned paths);
    this.model = model;
    this.scoreboard = scoreboard;
    this.paths = paths;
    next_cycle = -1;
    score_from = 0;
    for (int p = 0; p < DR_MAX_PATHS; p++) scored[p] = p < paths;
  endfunction

  virtual function void carrier_beat(dr_carrier_beat_t beat);
    if (!beats.exists(longint'(beat.cycle))) beats[beat.cycle] = '{default: '0};
    beats[beat.cycle].valid[beat.path][beat.carrier] = 1;
    beats[beat.cycle].data[beat.path][beat.carrier] = beat.data;
  endfunction

  virtual function void dac_sample(int path, dr_dac_sample_t sample);
    dac[path][sample.cycle] = sample;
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

  local function bit is_actuator_write(bit [17:0] address);
    bit [11:0] offset;
    offset = address[11:0];
    return address >= 18'h01000 && address < 18'h09000 &&
           (offset == 12'h094 || offset == 12'h0A0 || offset == 12'h0A4);
  endfunction

  local function bit is_forwarded(bit [17:0] address);
    return address >= 18'h09000;
  endfunction

  // Cycle at whose end the write takes effect, or -1 while that is unknown.
  // A local write takes effect in the cycle before its bvalid rises, which
  // is h + 1 unless it waited. An actuator write enters the write slot at h,
  // or when the write before it leaves the slot (the cycle before that
  // write's bvalid), whichever is later, goes to the arbiter in the next
  // cycle and reaches the actuator in the cycle after. Its response comes
  // later.
  local function longint effect_cycle(dr_axil_item item);
    longint handshake;
    handshake = longint'(item.addr_cycle);
    if (item.data_cycle > item.addr_cycle) handshake = longint'(item.data_cycle);
    if (is_actuator_write(item.addr)) begin
      if (previous_write != null && !previous_write.aborted) begin
        if (previous_write.bvalid_cycle == 0) return -1;
        if (longint'(previous_write.bvalid_cycle) - 1 > handshake)
          handshake = longint'(previous_write.bvalid_cycle) - 1;
      end
      return handshake + SLOT_TO_ACTUATOR;
    end
    if (item.bvalid_cycle == 0) return -1;
    if (longint'(item.bvalid_cycle) < handshake + 2)
      dr_report::error($sformatf(
                       "write 0x%05h: bvalid at cycle %0d, less than two cycles after its handshake at %0d",
                       item.addr,
                       item.bvalid_cycle,
                       handshake
                       ));
    return longint'(item.bvalid_cycle) - 1;
  endfunction

  // Hands the model every write that took effect at the end of cycle n
  local function void apply_writes(longint n);
    while (accepted.size() > 0) begin
      dr_axil_item item;
      longint effect;
      bit [1:0] expected_resp;
      item = accepted[0];
      if (item.aborted || is_forwarded(item.addr)) begin
        previous_write = item;
        void'(accepted.pop_front());
        continue;
      end
      effect = effect_cycle(item);
      if (effect < 0 || effect > n) break;
      previous_write = item;
      void'(accepted.pop_front());
      expected_resp = model.write(item.addr, item.data, effect);
      if (is_actuator_write(item.addr) && !model.actuator_from_port) begin
        unanswered.push_back(item);
        unanswered_expected.push_back(expected_resp);
      end
    end
  endfunction

  local function void check_responses();
    while (unanswered.size() > 0 && (unanswered[0].done || unanswered[0].aborted)) begin
      dr_axil_item item;
      bit [1:0] expected_resp;
      item = unanswered.pop_front();
      expected_resp = unanswered_expected.pop_front();
      if (item.aborted) continue;
      checked_responses++;
      if (expected_resp != item.resp) begin
        response_errors++;
        dr_report::error($sformatf(
                         "actuator write 0x%05h data 0x%08h at cycle %0d: response %0d, model expects %0d",
                         item.addr,
                         item.data,
                         item.resp_cycle,
                         item.resp,
                         expected_resp
                         ));
      end
    end
  endfunction

  // Called after the model has stepped edge n, before its writes apply
  virtual function void after_step(longint n);
  endfunction

  // Called after the DAC pair of path p in cycle n has been scored
  virtual function void sample_scored(int p, longint n, dr_pair_t expected, logic [1:0][31:0] seen);
  endfunction

  // Runs the model over every edge before the current one. A write that
  // took effect at the end of cycle n - 1 is applied just before step n,
  // because its bvalid may only be seen at edge n.
  function void advance(longint current);
    if (next_cycle < 0) next_cycle = current;
    while (next_cycle < current) begin
      longint n;
      n = next_cycle;
      apply_writes(n - 1);
      if (resets.exists(n)) begin
        if (resets[n]) model.reset_asserted();
        else model.reset_released(n);
        resets.delete(n);
      end
      if (model.running && n >= model.origin) begin
        beats_t b;
        dr_pair_t out[DR_MAX_PATHS];
        b = beats.exists(n) ? beats[n] : '{default: '0};
        model.step(n, strobes.exists(n), b.valid, b.data, out);
        after_step(n);
        for (int p = 0; p < paths; p++) begin
          if (!scored[p] || n < score_from || !model.dac_expected_valid(n)) continue;
          due_cycles++;
          if (model.tdd.in_window[p] && carrying(p)) window_lanes += DR_LANES;
          if (!dac[p].exists(n)) begin
            missed_cycles++;
            continue;
          end
          begin
            dr_iq_t lanes[DR_LANES];
            lanes[0] = out[p].lane[0];
            lanes[1] = out[p].lane[1];
            scoreboard.compare_valid(p, n, 1'b1, dac[p][n].valid);
            scoreboard.compare(p, n, lanes, dac[p][n].data);
            sample_scored(p, n, out[p], dac[p][n].data);
          end
        end
      end
      if (beats.exists(n)) beats.delete(n);
      if (strobes.exists(n)) strobes.delete(n);
      for (int p = 0; p < paths; p++) if (dac[p].exists(n)) dac[p].delete(n);
      next_cycle++;
    end
    check_responses();
  endfunction

endclass
