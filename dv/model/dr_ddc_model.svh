// Downconverter model, one path
class dr_ddc_model;

  typedef struct {
    int          run;
    longint      reference;
    longint      write;
    bit          window;
    longint      i;
    longint      q;
  } sample_t;

  typedef struct {
    dr_iq_t      value;
    logic [1:0]  user;
    longint      write;
    bit          doomed;
  } entry_t;

  localparam int unsigned QUEUE_DEPTH = 9;
  localparam int unsigned SCHEDULE = 12;
  localparam int unsigned WIDE = DR_RX_WIDE_W;
  localparam int unsigned X3_SHIFT = 17;
  localparam int unsigned HB_SHIFT = 16;
  localparam int unsigned HB_CENTRE = 23;
  localparam longint HISTORY = 1400;

  int unsigned carriers;

  longint         now;

  // Per-carrier run, filter values by newest input index, and queue
  int             run_id[DR_MAX_CARRIERS];
  bit             running[DR_MAX_CARRIERS];
  longint         run_start[DR_MAX_CARRIERS];
  dr_rx_iq_t      mixed[DR_MAX_CARRIERS][longint];
  dr_rx_iq_t      stage[DR_MAX_CARRIERS][4][longint];
  sample_t        pending_write[DR_MAX_CARRIERS][$];
  entry_t         queue[DR_MAX_CARRIERS][$];
  bit             frame_pending[DR_MAX_CARRIERS];

  // Values of past cycles
  logic [DR_GAIN_W-1:0] gain_at[DR_MAX_CARRIERS][longint];
  dr_rx_side_t    side_at[longint];

  // NCO
  logic [31:0]    accumulator[DR_MAX_CARRIERS];
  bit             sync_pending[DR_MAX_CARRIERS];

  dr_ddc_cfg_t    cfg_previous;

  // Counts for the testbench
  longint         drops[DR_MAX_CARRIERS];
  longint         saturations[DR_MAX_CARRIERS];
  longint         written[DR_MAX_CARRIERS];

  function new(int unsigned carrier_count = DR_MAX_CARRIERS);
    carriers = carrier_count;
    dr_duc_model::build_tables();
    reset();
  endfunction

  // The first cycle after reset is cycle 0
  function void reset();
    now = 0;
    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      run_id[c] = 0;
      running[c] = 0;
      run_start[c] = 0;
      clear_contexts(c);
      pending_write[c].delete();
      queue[c].delete();
      frame_pending[c] = 0;
      gain_at[c].delete();
      accumulator[c] = 0;
      sync_pending[c] = 0;
      drops[c] = 0;
      saturations[c] = 0;
      written[c] = 0;
    end
    side_at.delete();
    cfg_previous = '0;
  endfunction

  local function void clear_contexts(int c);
    mixed[c].delete();
    for (int level = 0; level < 4; level++) stage[c][level].delete();
  endfunction

  static function dr_rate_e rate_of(dr_carrier_cfg_t carrier);
    return (carrier.rate == 3) ? DR_RATE_122M88 : carrier.rate;
  endfunction

  static function int unsigned latency(dr_rate_e rate);
    return (rate == DR_RATE_61M44) ? 30 : (rate == DR_RATE_30M72) ? 41 : 22;
  endfunction

  static function bit is_reference(int c, dr_rate_e rate, int unsigned s);
    case (rate)
      DR_RATE_61M44: begin
        int unsigned first[4] = '{2, 3, 4, 0};
        return (s % 6) == first[c];
      end
      DR_RATE_30M72: begin
        int unsigned slot[4] = '{8, 9, 10, 0};
        return s == slot[c];
      end
      default: return (s % 3) == ((c == 0) ? 2 : (c == 2) ? 1 : 0);
    endcase
  endfunction

  static function int unsigned passes(dr_rate_e rate);
    return dr_duc_model::passes(rate);
  endfunction

  static function dr_rx_iq_t make_wide(longint re, longint im);
    dr_rx_iq_t value;
    value.i = dr_rx_real_t'(dr_model_math::saturate(re, WIDE));
    value.q = dr_rx_real_t'(dr_model_math::saturate(im, WIDE));
    return value;
  endfunction

  // Mixer output u(n), zero before the run
  local function dr_rx_iq_t mixed_at(int c, longint n);
    if (!mixed[c].exists(n)) return '0;
    return mixed[c][n];
  endfunction

  // W, H1, H2 and H3 at newest input index n, with level 0 for W
  local function dr_rx_iq_t filtered(int c, int level, longint n);
    longint sum_i;
    longint sum_q;
    dr_rx_iq_t value;
    if (stage[c][level].exists(n)) return stage[c][level][n];
    sum_i = 0;
    sum_q = 0;
    if (level == 0) begin
      for (int i = 0; i < 21; i++) begin
        dr_rx_iq_t x;
        x = mixed_at(c, n - i);
        sum_i += longint'(dr_duc_model::x3[i]) * longint'(x.i);
        sum_q += longint'(dr_duc_model::x3[i]) * longint'(x.q);
      end
      value.i = dr_rx_real_t'((sum_i + (64'sd1 <<< (X3_SHIFT - 1))) >>> X3_SHIFT);
      value.q = dr_rx_real_t'((sum_q + (64'sd1 <<< (X3_SHIFT - 1))) >>> X3_SHIFT);
    end else begin
      longint spacing;
      dr_rx_iq_t centre;
      spacing = 3 << level;
      for (int j = 0; j < 24; j++) begin
        dr_rx_iq_t x;
        x = filtered(c, level - 1, n - spacing * j);
        sum_i += longint'(dr_duc_model::halfband[j]) * longint'(x.i);
        sum_q += longint'(dr_duc_model::halfband[j]) * longint'(x.q);
      end
      centre = filtered(c, level - 1, n - spacing * HB_CENTRE / 2);
      sum_i += longint'(centre.i) <<< 15;
      sum_q += longint'(centre.q) <<< 15;
      value = make_wide((sum_i + (64'sd1 <<< (HB_SHIFT - 1))) >>> HB_SHIFT,
                        (sum_q + (64'sd1 <<< (HB_SHIFT - 1))) >>> HB_SHIFT);
    end
    stage[c][level][n] = value;
    return value;
  endfunction

  local function void forget(int c, longint oldest);
    longint key;
    if (mixed[c].first(key))
      while (key < oldest) begin
        mixed[c].delete(key);
        if (!mixed[c].first(key)) break;
      end
    for (int level = 0; level < 4; level++)
      if (stage[c][level].first(key))
        while (key < oldest) begin
          stage[c][level].delete(key);
          if (!stage[c][level].first(key)) break;
        end
  endfunction

  function bit presented(int c, longint t);
    return queue[c].size() > 0 && !queue[c][0].doomed && queue[c][0].write + 2 <= t;
  endfunction

  // One cycle. The outputs are those of the cycle, from the state it starts
  // with, and tready is the consumer's ready of the same cycle.
  function void step(dr_ddc_cfg_t cfg, bit commit, dr_rx_pair_t in,
                     logic [31:0] sync_phase[DR_MAX_CARRIERS], bit tready[DR_MAX_CARRIERS],
                     output bit tvalid[DR_MAX_CARRIERS], output logic [31:0] tdata[DR_MAX_CARRIERS],
                     output logic [DR_RX_TUSER_W-1:0] tuser[DR_MAX_CARRIERS],
                     output bit fifo_drop[DR_MAX_CARRIERS], output bit saturation[DR_MAX_CARRIERS],
                     output logic [31:0] nco_phase[DR_MAX_CARRIERS]);
    longint t;
    int unsigned s;
    t = now;
    s = int'(t % SCHEDULE);
    side_at[t] = in.side;

    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      tvalid[c] = 0;
      tdata[c] = '0;
      tuser[c] = '0;
      fifo_drop[c] = 0;
      saturation[c] = 0;
      nco_phase[c] = accumulator[c];
    end

    for (int c = 0; c < carriers; c++) begin
      dr_carrier_cfg_t carrier;
      dr_carrier_cfg_t previous;
      bit start;
      bit stop;
      bit rate_change;
      int unsigned occupancy;
      bit taken;
      carrier = cfg.carrier[c];
      previous = cfg_previous.carrier[c];
      gain_at[c][t] = carrier.gain;
      rate_change = (t > 0) && rate_of(carrier) != rate_of(previous);
      start = carrier.enable && (t == 0 || !previous.enable || rate_change);
      stop = (t > 0) && previous.enable && (!carrier.enable || rate_change);

      // Stop: keep a presented beat, drain the rest
      if (stop) begin
        running[c] = 0;
        foreach (queue[c][k]) queue[c][k].doomed = !(k == 0 && presented(c, t));
        pending_write[c].delete();
      end
      if (start) begin
        run_id[c]++;
        running[c] = 1;
        run_start[c] = t;
        clear_contexts(c);
        pending_write[c].delete();
        frame_pending[c] = 0;
      end

      // Presented beat and its handshake
      occupancy = queue[c].size();
      tvalid[c] = presented(c, t);
      if (tvalid[c]) begin
        tdata[c] = queue[c][0].value;
        tuser[c] = queue[c][0].user;
      end
      taken = tvalid[c] && tready[c];

      // Drain of a stopped run, one per cycle in queue order
      begin
        int doomed_index;
        doomed_index = -1;
        foreach (queue[c][k])
          if (queue[c][k].doomed && doomed_index < 0) doomed_index = k;
        if (taken) void'(queue[c].pop_front());
        if (doomed_index >= 0) begin
          queue[c].delete(taken ? doomed_index - 1 : doomed_index);
          fifo_drop[c] = 1;
          drops[c]++;
        end
      end

      // Frame-start flag and the write of this cycle
      begin
        dr_rate_e rate;
        bit setting;
        longint marked;
        rate = rate_of(carrier);
        marked = t - latency(rate) + 2;
        setting = !start && side_at.exists(marked) && side_at[marked].frame_start;
        if (setting) frame_pending[c] = 1;
        while (pending_write[c].size() > 0 && pending_write[c][0].write < t)
          void'(pending_write[c].pop_front());
        if (pending_write[c].size() > 0 && pending_write[c][0].write == t) begin
          sample_t sample;
          sample = pending_write[c].pop_front();
          if (carrier.enable && running[c] && sample.run == run_id[c]) begin
            longint gain;
            longint qi;
            longint qq;
            gain = longint'(gain_at[c].exists(t - 2) ? gain_at[c][t-2] : carrier.gain);
            qi = dr_model_math::round_shift(sample.i * gain, 14);
            qq = dr_model_math::round_shift(sample.q * gain, 14);
            if (dr_model_math::saturates(qi, 16) || dr_model_math::saturates(qq, 16)) begin
              saturation[c] = 1;
              saturations[c]++;
            end
            if (occupancy < QUEUE_DEPTH) begin
              entry_t entry;
              entry.value = dr_model_math::make_iq(dr_model_math::sat16(qi),
                                                   dr_model_math::sat16(qq));
              entry.user = '0;
              entry.user[DR_RX_TUSER_WINDOW] = sample.window;
              entry.user[DR_RX_TUSER_FRAME_START] = frame_pending[c];
              entry.write = t;
              entry.doomed = 0;
              queue[c].push_back(entry);
              frame_pending[c] = 0;
              written[c]++;
            end else begin
              if (fifo_drop[c]) $display("dr_ddc_model: carrier %0d drain and drop in cycle %0d", c, t);
              fifo_drop[c] = 1;
              drops[c]++;
            end
          end
        end
      end
    end

    // Mixer for both lanes, then the decimated value of a reference cycle
    for (int c = 0; c < carriers; c++) begin
      dr_carrier_cfg_t carrier;
      carrier = cfg.carrier[c];
      for (int lane = 0; lane < DR_LANES; lane++) begin
        logic [31:0] phase;
        longint cosine;
        longint sine;
        longint xi;
        longint xq;
        phase = accumulator[c] + (lane ? carrier.nco_step : 32'd0);
        dr_duc_model::nco(phase, cosine, sine);
        xi = longint'(in.lane[lane].i);
        xq = longint'(in.lane[lane].q);
        if (running[c])
          mixed[c][2*t+lane] = make_wide(dr_model_math::round_shift(xi * cosine + xq * sine, 15),
                                         dr_model_math::round_shift(xq * cosine - xi * sine, 15));
      end
      if (running[c] && is_reference(c, rate_of(carrier), s)) begin
        sample_t sample;
        dr_rx_iq_t y;
        y = filtered(c, passes(rate_of(carrier)), 2 * t + 1);
        sample.run = run_id[c];
        sample.reference = t;
        sample.write = t + latency(rate_of(carrier)) - 2;
        sample.window = in.side.window;
        sample.i = longint'(y.i);
        sample.q = longint'(y.q);
        pending_write[c].push_back(sample);
      end
      if (t % 64 == 0) forget(c, 2 * t - HISTORY);
      if (gain_at[c].exists(t - 4)) gain_at[c].delete(t - 4);
    end
    if (side_at.exists(t - 64)) side_at.delete(t - 64);

    // NCO, with the sync load one cycle after the commit
    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      if (sync_pending[c]) accumulator[c] = sync_phase[c] + 4 * cfg.carrier[c].nco_step;
      else accumulator[c] = accumulator[c] + 2 * cfg.carrier[c].nco_step;
      sync_pending[c] = commit && cfg.carrier[c].enable && !cfg_previous.carrier[c].enable &&
                        cfg.nco_sync_enable;
    end

    cfg_previous = cfg;
    now++;
  endfunction

endclass
