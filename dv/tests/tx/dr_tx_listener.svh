// Feeds the reference model from the monitors and scores the DAC ports
class dr_tx_listener extends dr_listener;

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
  dr_axil_item      writes[longint][$];
  bit               resets[longint];
  longint           next_cycle;

  // Paths scored, and the cycles from which and until which they are
  bit               scored[DR_MAX_PATHS];
  longint           score_from;
  longint           checked_responses;
  longint           response_errors;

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

  virtual function void axil_done(dr_axil_item item);
    if (item.write && !item.aborted) writes[item.resp_cycle].push_back(item);
  endfunction

  local function bit is_actuator_write(bit [17:0] address);
    bit [11:0] offset;
    offset = address[11:0];
    return address >= 18'h01000 && address < 18'h09000 &&
           (offset == 12'h094 || offset == 12'h0A0 || offset == 12'h0A4);
  endfunction

  // Called after the model has stepped edge n, before its writes apply
  virtual function void after_step(longint n);
  endfunction

  // Runs the model over every edge before the current one
  function void advance(longint current);
    if (next_cycle < 0) next_cycle = current;
    while (next_cycle < current) begin
      longint n;
      n = next_cycle;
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
          if (!scored[p] || n < score_from || !dac[p].exists(n)) continue;
          if (model.dac_expected_valid(n)) begin
            dr_iq_t lanes[DR_LANES];
            lanes[0] = out[p].lane[0];
            lanes[1] = out[p].lane[1];
            scoreboard.compare_valid(p, n, 1'b1, dac[p][n].valid);
            scoreboard.compare(p, n, lanes, dac[p][n].data);
          end
        end
      end
      if (writes.exists(n)) begin
        foreach (writes[n][i]) begin
          bit [1:0] expected_resp;
          expected_resp = model.write(writes[n][i].addr, writes[n][i].data, n);
          if (is_actuator_write(writes[n][i].addr) && !model.actuator_from_port) begin
            checked_responses++;
            if (expected_resp != writes[n][i].resp) begin
              response_errors++;
              dr_report::error($sformatf(
                  "actuator write 0x%05h data 0x%08h at cycle %0d: response %0d, model expects %0d",
                  writes[n][i].addr, writes[n][i].data, n, writes[n][i].resp, expected_resp));
            end
          end
        end
        writes.delete(n);
      end
      if (beats.exists(n)) beats.delete(n);
      if (strobes.exists(n)) strobes.delete(n);
      for (int p = 0; p < paths; p++) if (dac[p].exists(n)) dac[p].delete(n);
      next_cycle++;
    end
  endfunction

endclass
