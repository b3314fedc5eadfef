// Upconverter model, one path
class dr_duc_model;

  typedef enum {
    CARRIER_OFF,
    CARRIER_FILL,
    CARRIER_RUN
  } carrier_state_e;

  typedef struct {
    int     run;
    dr_iq_t lane[DR_LANES];
  } scheduled_t;

  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FILL_LEVEL = 4;
  localparam int unsigned FILL_CYCLES = 12;
  localparam int unsigned SCHEDULE = 12;
  localparam int unsigned NCO_DELAY = 9;
  localparam int unsigned ENABLE_DELAY = 12;
  localparam int unsigned DEBT_MAX = 255;
  localparam int unsigned HB_TAPS = 24;
  localparam int unsigned HB_DELAY = 11;
  localparam int unsigned X3_TAPS = 7;

  static int halfband[HB_TAPS];
  static int x3[21];
  static int table_cos[512];
  static int table_sin[512];
  static bit tables_ready = 0;

  int unsigned carriers;
  bit          verbose;

  // Per-carrier state
  carrier_state_e state[DR_MAX_CARRIERS];
  dr_iq_t         fifo[DR_MAX_CARRIERS][$];
  int unsigned    debt[DR_MAX_CARRIERS];
  bit             last_pull_missed[DR_MAX_CARRIERS];
  longint         run_start[DR_MAX_CARRIERS];
  int             run_id[DR_MAX_CARRIERS];
  dr_iq_t         hb_history[DR_MAX_CARRIERS][3][$];
  dr_iq_t         x3_history[DR_MAX_CARRIERS][$];
  scheduled_t     scheduled[DR_MAX_CARRIERS][longint];
  int             run_at[DR_MAX_CARRIERS][longint];
  longint         underflows[DR_MAX_CARRIERS];
  longint         discards[DR_MAX_CARRIERS];

  // Accumulators and the steps and phases of past cycles
  logic [31:0]    accumulator[DR_MAX_CARRIERS];
  bit             sync_pending[DR_MAX_CARRIERS];
  logic [31:0]    phase_at[DR_MAX_CARRIERS][longint];
  logic [31:0]    step_at[DR_MAX_CARRIERS][longint];

  dr_duc_cfg_t    cfg_previous;
  bit             strobe_previous;
  bit             first_cycle;
  longint         schedule_origin;
  dr_side_t       side_previous;
  longint         combiner_saturations;

  function new(int unsigned carrier_count = DR_MAX_CARRIERS);
    carriers = carrier_count;
    verbose = 0;
    build_tables();
    reset(0);
  endfunction

  static function void build_tables();
    int hb_half[12] = '{-13, 38, -89, 179, -327, 557, -904, 1423, -2227, 3601, -6597, 20739};
    int x3_half[11] = '{33, 234, 567, 454, -925, -3158, -3447, 1838, 13116, 25226, 30492};
    if (tables_ready) return;
    for (int j = 0; j < 12; j++) begin
      halfband[j] = hb_half[j];
      halfband[23-j] = hb_half[j];
    end
    for (int i = 0; i <= 10; i++) begin
      x3[i] = x3_half[i];
      x3[20-i] = x3_half[i];
    end
    for (int i = 0; i < 512; i++) begin
      real angle;
      angle = 2.0 * 3.141592653589793 * (i + 0.5) / 4096.0;
      table_cos[i] = int'($floor(32767.0 * $cos(angle) + 0.5));
      table_sin[i] = int'($floor(32767.0 * $sin(angle) + 0.5));
    end
    tables_ready = 1;
  endfunction

  // The schedule counter is zero in cycle origin
  function void reset(longint origin);
    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      state[c] = CARRIER_OFF;
      fifo[c].delete();
      debt[c] = 0;
      last_pull_missed[c] = 0;
      run_start[c] = 0;
      run_id[c] = 0;
      scheduled[c].delete();
      run_at[c].delete();
      accumulator[c] = 0;
      sync_pending[c] = 0;
      phase_at[c].delete();
      step_at[c].delete();
      underflows[c] = 0;
      discards[c] = 0;
      clear_filters(c);
    end
    cfg_previous = '0;
    strobe_previous = 0;
    first_cycle = 1;
    schedule_origin = origin;
    side_previous = '0;
    combiner_saturations = 0;
  endfunction

  local function void clear_filters(int c);
    for (int pass = 0; pass < 3; pass++) begin
      hb_history[c][pass].delete();
      repeat (HB_TAPS) hb_history[c][pass].push_back('0);
    end
    x3_history[c].delete();
    repeat (X3_TAPS) x3_history[c].push_back('0);
  endfunction

  static function bit is_pull_slot(int c, dr_rate_e rate, int unsigned s);
    case (rate)
      DR_RATE_61M44: begin
        int unsigned first[4] = '{1, 2, 3, 5};
        return (s % 6) == first[c];
      end
      DR_RATE_30M72: begin
        int unsigned slot[4] = '{0, 1, 2, 4};
        return s == slot[c];
      end
      default: return (s % 3) == ((c == 0) ? 2 : (c == 2) ? 1 : 0);
    endcase
  endfunction

  static function int unsigned passes(dr_rate_e rate);
    return (rate == DR_RATE_61M44) ? 2 : (rate == DR_RATE_30M72) ? 3 : 1;
  endfunction

  static function int unsigned latency(dr_rate_e rate);
    return (rate == DR_RATE_61M44) ? 29 : (rate == DR_RATE_30M72) ? 36 : 22;
  endfunction

  static function void nco(logic [31:0] phase, output longint cosine, output longint sine);
    logic [11:0] top;
    int unsigned octant;
    int unsigned i;
    int unsigned mirror;
    top = phase[31:20];
    octant = top[11:9];
    i = top[8:0];
    mirror = 511 - i;
    case (octant)
      0: begin cosine = table_cos[i]; sine = table_sin[i]; end
      1: begin cosine = table_sin[mirror]; sine = table_cos[mirror]; end
      2: begin cosine = -table_sin[i]; sine = table_cos[i]; end
      3: begin cosine = -table_cos[mirror]; sine = table_sin[mirror]; end
      4: begin cosine = -table_cos[i]; sine = -table_sin[i]; end
      5: begin cosine = -table_sin[mirror]; sine = -table_cos[mirror]; end
      6: begin cosine = table_sin[i]; sine = -table_cos[i]; end
      default: begin cosine = table_cos[mirror]; sine = -table_sin[mirror]; end
    endcase
  endfunction

  // One half-band pass over one input sample, two outputs
  local function void halfband_pass(int c, int pass, dr_iq_t x, output dr_iq_t even,
                                    output dr_iq_t odd);
    longint sum_i;
    longint sum_q;
    hb_history[c][pass].push_front(x);
    void'(hb_history[c][pass].pop_back());
    sum_i = 0;
    sum_q = 0;
    for (int j = 0; j < HB_TAPS; j++) begin
      sum_i += longint'(halfband[j]) * longint'(hb_history[c][pass][j].i);
      sum_q += longint'(halfband[j]) * longint'(hb_history[c][pass][j].q);
    end
    even = dr_model_math::make_iq(dr_model_math::sat16(dr_model_math::round_shift(sum_i, 15)),
                                  dr_model_math::sat16(dr_model_math::round_shift(sum_q, 15)));
    odd = hb_history[c][pass][HB_DELAY];
  endfunction

  local function void x3_pass(int c, dr_iq_t w, output dr_iq_t z[3]);
    x3_history[c].push_front(w);
    void'(x3_history[c].pop_back());
    for (int r = 0; r < 3; r++) begin
      longint sum_i;
      longint sum_q;
      sum_i = 0;
      sum_q = 0;
      for (int j = 0; j < X3_TAPS; j++) begin
        sum_i += longint'(x3[3*j+r]) * longint'(x3_history[c][j].i);
        sum_q += longint'(x3[3*j+r]) * longint'(x3_history[c][j].q);
      end
      z[r] = dr_model_math::make_iq(dr_model_math::sat16(dr_model_math::round_shift(sum_i, 15)),
                                    dr_model_math::sat16(dr_model_math::round_shift(sum_q, 15)));
    end
  endfunction

  // Interpolates one pulled sample and places its outputs
  local function void interpolate(int c, dr_rate_e rate, dr_iq_t x, longint pull_cycle);
    dr_iq_t stream[$];
    dr_iq_t next[$];
    dr_iq_t z[$];
    stream.push_back(x);
    for (int pass = 0; pass < passes(rate); pass++) begin
      next.delete();
      foreach (stream[n]) begin
        dr_iq_t even;
        dr_iq_t odd;
        halfband_pass(c, pass, stream[n], even, odd);
        next.push_back(even);
        next.push_back(odd);
      end
      stream = next;
    end
    foreach (stream[n]) begin
      dr_iq_t phases[3];
      x3_pass(c, stream[n], phases);
      foreach (phases[r]) z.push_back(phases[r]);
    end
    foreach (z[i]) begin
      longint cycle;
      cycle = pull_cycle + latency(rate) + i / 2;
      if (!scheduled[c].exists(cycle) || scheduled[c][cycle].run != run_id[c]) begin
        scheduled[c][cycle].run = run_id[c];
        scheduled[c][cycle].lane[0] = '0;
        scheduled[c][cycle].lane[1] = '0;
      end
      scheduled[c][cycle].lane[i%2] = z[i];
    end
  endfunction

  // The start rule, for the cycle that the next step will model. Rate code 3
  // reads as code 0. A strobe restarts a carrier whose last pull in RUN
  // underflowed, even when a discard in that cycle left the debt at zero.
  function bit starts(int c, dr_carrier_cfg_t carrier);
    int unsigned code;
    int unsigned code_previous;
    code = (carrier.rate == 3) ? 0 : int'(carrier.rate);
    code_previous = (cfg_previous.carrier[c].rate == 3) ? 0 : int'(cfg_previous.carrier[c].rate);
    return carrier.enable && (!cfg_previous.carrier[c].enable || first_cycle ||
                              code != code_previous || (strobe_previous && last_pull_missed[c]));
  endfunction

  // s_axis_tready of a carrier in that cycle
  function bit ready(int c, dr_duc_cfg_t cfg);
    return cfg.carrier[c].enable && !starts(c, cfg.carrier[c]) && fifo[c].size() < FIFO_DEPTH;
  endfunction

  function logic [31:0] phase_of(int c, longint cycle);
    return phase_at[c].exists(cycle) ? phase_at[c][cycle] : 32'd0;
  endfunction

  // One cycle. beat_valid and beat_data are the handshakes of this cycle
  // (the caller only passes accepted beats), sync_phase the source path
  // accumulators of the previous cycle.
  function dr_pair_t step(longint t, dr_duc_cfg_t cfg, bit commit, bit frame_strobe,
                          bit beat_valid[DR_MAX_CARRIERS], dr_iq_t beat_data[DR_MAX_CARRIERS],
                          logic [31:0] sync_phase[DR_MAX_CARRIERS], dr_side_t side);
    int unsigned s;
    dr_pair_t out;
    longint sum_i[DR_LANES];
    longint sum_q[DR_LANES];
    bit clipped;

    s = int'((t - schedule_origin) % SCHEDULE);

    for (int c = 0; c < carriers; c++) begin
      dr_carrier_cfg_t carrier;
      bit start;
      bit pull;
      bit underflow;
      bit discard;
      int unsigned debt_start;
      carrier = cfg.carrier[c];
      underflow = 0;
      discard = 0;

      // Start of a run
      start = starts(c, carrier);
      if (!carrier.enable) begin
        state[c] = CARRIER_OFF;
        fifo[c].delete();
        debt[c] = 0;
        last_pull_missed[c] = 0;
      end else if (start) begin
        if (verbose) $display("duc model: carrier %0d starts in cycle %0d (debt %0d)", c, t, debt[c]);
        state[c] = CARRIER_FILL;
        fifo[c].delete();
        debt[c] = 0;
        last_pull_missed[c] = 0;
        run_start[c] = t;
        run_id[c]++;
        clear_filters(c);
      end
      run_at[c][t] = (carrier.enable && !start) ? run_id[c] : -1;
      debt_start = debt[c];

      // Pull slot, against the FIFO as it was at the start of the cycle
      pull = carrier.enable && !start && is_pull_slot(c, carrier.rate, s);
      if (pull) begin
        dr_iq_t x;
        longint gi;
        longint gq;
        x = '0;
        if (state[c] == CARRIER_RUN) begin
          if (fifo[c].size() == 0) begin
            if (verbose) $display("duc model: carrier %0d underflows in cycle %0d", c, t);
            underflows[c]++;
            underflow = 1;
          end else begin
            x = fifo[c].pop_front();
            if (verbose) $display("duc model: carrier %0d pulls in cycle %0d, level %0d", c, t, fifo[c].size());
          end
          last_pull_missed[c] = underflow;
        end else if (t - run_start[c] >= FILL_CYCLES && fifo[c].size() >= FILL_LEVEL) begin
          if (verbose) $display("duc model: carrier %0d runs from cycle %0d", c, t);
          x = fifo[c].pop_front();
          state[c] = CARRIER_RUN;
        end
        gi = dr_model_math::round_shift(longint'(x.i) * longint'(carrier.gain), 14);
        gq = dr_model_math::round_shift(longint'(x.q) * longint'(carrier.gain), 14);
        x = dr_model_math::make_iq(dr_model_math::sat16(gi), dr_model_math::sat16(gq));
        interpolate(c, carrier.rate, x, t);
      end

      // Accepted beat, after the pull so it cannot be pulled in its own cycle.
      // An underflow in the same cycle counts as debt, so the late sample that
      // missed this pull is the one discarded.
      if (beat_valid[c]) begin
        if (!carrier.enable || start) begin
          $display("dr_duc_model: beat on carrier %0d in cycle %0d while not ready", c, t);
        end else if (debt_start > 0 || underflow) begin
          if (verbose) $display("duc model: carrier %0d discards in cycle %0d", c, t);
          discard = 1;
          discards[c]++;
        end else begin
          if (verbose) $display("duc model: carrier %0d writes in cycle %0d, level %0d", c, t, fifo[c].size() + 1);
          fifo[c].push_back(beat_data[c]);
          if (fifo[c].size() > FIFO_DEPTH)
            $display("dr_duc_model: carrier %0d FIFO overflow in cycle %0d", c, t);
        end
      end
      if (underflow && !discard && debt[c] < DEBT_MAX) debt[c]++;
      if (discard && !underflow) debt[c]--;

      // Accumulator and the values the mixer will read
      phase_at[c][t] = accumulator[c];
      step_at[c][t] = carrier.nco_step;
    end

    // Mixer and combiner
    for (int lane = 0; lane < DR_LANES; lane++) begin
      sum_i[lane] = 0;
      sum_q[lane] = 0;
    end
    for (int c = 0; c < carriers; c++) begin
      longint source_cycle;
      source_cycle = t - ENABLE_DELAY;
      if (run_at[c].exists(source_cycle) && run_at[c][source_cycle] >= 0 &&
          scheduled[c].exists(t) && scheduled[c][t].run == run_at[c][source_cycle] &&
          phase_at[c].exists(t - NCO_DELAY)) begin
        logic [31:0] phase;
        for (int lane = 0; lane < DR_LANES; lane++) begin
          longint cosine;
          longint sine;
          dr_iq_t z;
          phase = phase_at[c][t-NCO_DELAY] + (lane ? step_at[c][t-NCO_DELAY] : 32'd0);
          nco(phase, cosine, sine);
          z = scheduled[c][t].lane[lane];
          sum_i[lane] += dr_model_math::round_shift(longint'(z.i) * cosine - longint'(z.q) * sine,
                                                    15);
          sum_q[lane] += dr_model_math::round_shift(longint'(z.i) * sine + longint'(z.q) * cosine,
                                                    15);
        end
      end
    end

    out.side = side_previous;
    clipped = 0;
    for (int lane = 0; lane < DR_LANES; lane++) begin
      clipped |= dr_model_math::saturates(sum_i[lane], 16) ||
                 dr_model_math::saturates(sum_q[lane], 16);
      out.lane[lane] = side_previous.window ?
          dr_model_math::make_iq(dr_model_math::sat16(sum_i[lane]),
                                 dr_model_math::sat16(sum_q[lane])) : '0;
    end
    if (clipped && side_previous.window) combiner_saturations++;

    // Next accumulator values, with the sync load one cycle after the commit
    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      bit load;
      load = sync_pending[c];
      if (load) accumulator[c] = sync_phase[c] + 4 * cfg.carrier[c].nco_step;
      else accumulator[c] = accumulator[c] + 2 * cfg.carrier[c].nco_step;
      sync_pending[c] = commit && cfg.carrier[c].enable && !cfg_previous.carrier[c].enable &&
                        cfg.nco_sync_enable;
    end

    // Drop what no later cycle reads
    for (int c = 0; c < carriers; c++) begin
      longint old;
      old = t - 64;
      if (scheduled[c].exists(old)) scheduled[c].delete(old);
      if (run_at[c].exists(old)) run_at[c].delete(old);
      if (phase_at[c].exists(old)) phase_at[c].delete(old);
      if (step_at[c].exists(old)) step_at[c].delete(old);
    end

    cfg_previous = cfg;
    strobe_previous = frame_strobe;
    first_cycle = 0;
    side_previous = side;
    return out;
  endfunction

endclass
