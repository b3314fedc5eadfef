// Cycle-level reference model of dr_duc
package duc_model_pkg;

  typedef struct {
    longint i;
    longint q;
  } cplx_t;

  localparam int FIFO_DEPTH = 8;
  localparam int PREFILL = 4;
  localparam int CLEAR_CYCLES = 12;
  localparam int DEBT_MAX = 255;
  localparam int LIVE_LATENCY = 12;
  localparam int NCO_LATENCY = 9;

  // First halves of the symmetric filters
  localparam int HB_HALF[12] = '{-13, 38, -89, 179, -327, 557, -904, 1423, -2227, 3601, -6597, 20739};
  localparam int X3_HALF[11] = '{33, 234, 567, 454, -925, -3158, -3447, 1838, 13116, 25226, 30492};

  // Pull slots per rate code (0, 1, 2) and carrier
  function automatic bit pull_slot(int rate, int carrier, int slot);
    case (rate)
      1: begin
        int first[4] = '{1, 2, 3, 5};
        return (slot % 6) == first[carrier];
      end
      2: begin
        int only[4] = '{0, 1, 2, 4};
        return slot == only[carrier];
      end
      default: begin
        int first[4] = '{2, 0, 1, 0};
        return (slot % 3) == first[carrier];
      end
    endcase
  endfunction

  function automatic int latency(int rate);
    case (rate)
      1: return 29;
      2: return 36;
      default: return 22;
    endcase
  endfunction

  function automatic int factor(int rate);
    case (rate)
      1: return 12;
      2: return 24;
      default: return 6;
    endcase
  endfunction

  function automatic int passes(int rate);
    case (rate)
      1: return 2;
      2: return 3;
      default: return 1;
    endcase
  endfunction

  function automatic longint sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic int hb_coeff(int j);
    return j < 12 ? HB_HALF[j] : HB_HALF[23-j];
  endfunction

  function automatic int x3_coeff(int i);
    return i <= 10 ? X3_HALF[i] : X3_HALF[20-i];
  endfunction

  function automatic longint round_half_up(real value);
    return longint'($floor(value + 0.5));
  endfunction

  // One half-band pass with its own history
  class halfband_model;
    cplx_t history[$];

    function new();
      cplx_t zero = '{0, 0};
      repeat (24) history.push_back(zero);
    endfunction

    // Returns y[2n] and y[2n+1] for the new input x[n]
    function void run(cplx_t x, output cplx_t even, output cplx_t odd);
      longint acc_i = 0;
      longint acc_q = 0;
      history.push_front(x);
      void'(history.pop_back());
      for (int j = 0; j < 24; j++) begin
        acc_i += longint'(hb_coeff(j)) * history[j].i;
        acc_q += longint'(hb_coeff(j)) * history[j].q;
      end
      even.i = sat16((acc_i + (1 << 14)) >>> 15);
      even.q = sat16((acc_q + (1 << 14)) >>> 15);
      odd = history[11];
    endfunction
  endclass

  class x3_model;
    cplx_t history[$];

    function new();
      cplx_t zero = '{0, 0};
      repeat (7) history.push_back(zero);
    endfunction

    function void run(cplx_t w, output cplx_t z[3]);
      history.push_front(w);
      void'(history.pop_back());
      for (int r = 0; r < 3; r++) begin
        longint acc_i = 0;
        longint acc_q = 0;
        for (int j = 0; j < 7; j++) begin
          acc_i += longint'(x3_coeff(3 * j + r)) * history[j].i;
          acc_q += longint'(x3_coeff(3 * j + r)) * history[j].q;
        end
        z[r].i = sat16((acc_i + (1 << 14)) >>> 15);
        z[r].q = sat16((acc_q + (1 << 14)) >>> 15);
      end
    endfunction
  endclass

  typedef enum {OFF, FILL, RUN} feed_state_e;

  typedef struct {
    cplx_t value;
    int    run;
  } entry_t;

  class carrier_model;
    int           index;
    feed_state_e  state;
    int unsigned  fifo[$];
    int           debt;
    bit           last_missed;
    bit           enable_q;
    int           rate_q;
    bit           first_cycle;
    longint       run_start;
    int           run_id;
    int           run_rate;
    halfband_model hb[3];
    x3_model       x3;
    entry_t        output_map[longint];

    // Per-cycle history of liveness for the output rule
    bit            live_at[longint];
    int            run_at[longint];

    function new(int index);
      this.index = index;
      reset();
    endfunction

    function void reset();
      state = OFF;
      fifo.delete();
      debt = 0;
      last_missed = 0;
      enable_q = 0;
      rate_q = 0;
      first_cycle = 1;
      run_id = 0;
      output_map.delete();
      live_at.delete();
      run_at.delete();
    endfunction

    function void begin_run(longint t, int rate);
      fifo.delete();
      debt = 0;
      last_missed = 0;
      state = FILL;
      run_start = t;
      run_id++;
      run_rate = rate;
      for (int k = 0; k < 3; k++) hb[k] = new();
      x3 = new();
    endfunction

    // Interpolate one pulled sample and file the outputs by output cycle
    function void interpolate(longint pull_cycle, cplx_t x);
      cplx_t stage[$];
      cplx_t next[$];
      cplx_t even;
      cplx_t odd;
      cplx_t z[3];
      int    m;
      stage.push_back(x);
      for (int p = 0; p < passes(run_rate); p++) begin
        next.delete();
        foreach (stage[k]) begin
          hb[p].run(stage[k], even, odd);
          next.push_back(even);
          next.push_back(odd);
        end
        stage = next;
      end
      m = 0;
      foreach (stage[k]) begin
        x3.run(stage[k], z);
        for (int r = 0; r < 3; r++) begin
          longint key = 2 * (pull_cycle + latency(run_rate) + m / 2) + (m % 2);
          output_map[key] = '{z[r], run_id};
          m++;
        end
      end
    endfunction

    // One cycle of the feed: returns tready, takes the handshake decision
    function bit ready(bit enable, int rate, bit strobe_q);
      return enable && !starts(enable, rate, strobe_q) && fifo.size() < FIFO_DEPTH;
    endfunction

    function bit starts(bit enable, int rate, bit strobe_q);
      int code = rate == 3 ? 0 : rate;
      return enable && (!enable_q || first_cycle || code != rate_q || (strobe_q && last_missed));
    endfunction

    function void step(longint t, int slot, bit enable, int rate, int gain, bit strobe_q,
                       bit valid, int unsigned data, output bit underflow_now);
      int  code = rate == 3 ? 0 : rate;
      bit  start = starts(enable, rate, strobe_q);
      bit  tready = ready(enable, rate, strobe_q);
      cplx_t x;
      bit  pulled;
      bit  handshake;
      int  debt_start;
      underflow_now = 0;

      live_at[t] = enable && !start;
      if (!enable) begin
        state = OFF;
        fifo.delete();
        debt = 0;
        last_missed = 0;
      end else if (start) begin
        begin_run(t, code);
      end
      run_at[t] = run_id;

      // Pull, using the FIFO and debt as they stood at the start of the cycle
      debt_start = debt;
      handshake = valid && tready;
      if (enable && !start && pull_slot(code, index, slot)) begin
        pulled = 0;
        x = '{0, 0};
        if (state == RUN) begin
          if (fifo.size() > 0) pulled = 1;
          else underflow_now = 1;
          last_missed = underflow_now;
        end else if (state == FILL) begin
          if (t - run_start >= CLEAR_CYCLES && fifo.size() >= PREFILL) begin
            pulled = 1;
            state = RUN;
          end
        end
        if (pulled) begin
          int unsigned word = fifo.pop_front();
          longint si = longint'($signed(word[15:0]));
          longint sq = longint'($signed(word[31:16]));
          x.i = sat16((si * gain + (1 << 13)) >>> 14);
          x.q = sat16((sq * gain + (1 << 13)) >>> 14);
        end
        interpolate(t, x);
      end

      // Handshake: a sample accepted while debt stands is discarded
      if (handshake) begin
        if (debt_start > 0 || underflow_now) begin
          if (!underflow_now) debt--;
        end else begin
          fifo.push_back(data);
        end
      end
      if (underflow_now && !handshake && debt < DEBT_MAX) debt++;

      enable_q = enable;
      rate_q = code;
      first_cycle = 0;
    endfunction

    function cplx_t take(longint t, int lane);
      longint key = 2 * t + lane;
      longint u = t - LIVE_LATENCY;
      cplx_t zero = '{0, 0};
      cplx_t value = zero;
      if (live_at.exists(u) && live_at[u] && output_map.exists(key) &&
          output_map[key].run == run_at[u])
        value = output_map[key].value;
      if (lane == 1) begin
        if (output_map.exists(key - 1)) output_map.delete(key - 1);
        if (output_map.exists(key)) output_map.delete(key);
        if (live_at.exists(u - 1)) begin
          live_at.delete(u - 1);
          run_at.delete(u - 1);
        end
      end
      return value;
    endfunction
  endclass

  class duc_model;
    int           carriers;
    carrier_model car[4];
    longint       t;
    bit           strobe_q;
    bit [31:0]    phase[4];
    bit [31:0]    phase_at[4][longint];
    bit [31:0]    step_at[4][longint];
    bit           sync_pending[4];
    bit           car_enable_prev[4];
    int           cos_table[512];
    int           sin_table[512];

    function new(int carriers);
      this.carriers = carriers;
      for (int c = 0; c < 4; c++) car[c] = new(c);
      for (int k = 0; k < 512; k++) begin
        real angle = 2.0 * 3.14159265358979323846 * (real'(k) + 0.5) / 4096.0;
        cos_table[k] = int'(round_half_up(32767.0 * $cos(angle)));
        sin_table[k] = int'(round_half_up(32767.0 * $sin(angle)));
      end
      reset();
    endfunction

    function void reset();
      t = 0;
      strobe_q = 0;
      for (int c = 0; c < 4; c++) begin
        car[c].reset();
        phase[c] = 0;
        phase_at[c].delete();
        step_at[c].delete();
        sync_pending[c] = 0;
        car_enable_prev[c] = 0;
      end
    endfunction

    function void rotation(bit [31:0] value, output longint cosine, output longint sine);
      int p = int'(value[31:20]);
      int o = p >> 9;
      int i = p & 511;
      int m = 511 - i;
      case (o)
        0: begin cosine = cos_table[i]; sine = sin_table[i]; end
        1: begin cosine = sin_table[m]; sine = cos_table[m]; end
        2: begin cosine = -sin_table[i]; sine = cos_table[i]; end
        3: begin cosine = -cos_table[m]; sine = sin_table[m]; end
        4: begin cosine = -cos_table[i]; sine = -sin_table[i]; end
        5: begin cosine = -sin_table[m]; sine = -cos_table[m]; end
        6: begin cosine = sin_table[i]; sine = -cos_table[i]; end
        default: begin cosine = cos_table[m]; sine = -sin_table[m]; end
      endcase
    endfunction

    function cplx_t mix(cplx_t z, bit [31:0] value);
      longint cosine;
      longint sine;
      cplx_t  result;
      rotation(value, cosine, sine);
      result.i = (z.i * cosine - z.q * sine + (1 << 14)) >>> 15;
      result.q = (z.i * sine + z.q * cosine + (1 << 14)) >>> 15;
      return result;
    endfunction

    function bit ready(int c, bit enable, int rate);
      return car[c].ready(enable, rate, strobe_q);
    endfunction

    // Advance one cycle. Inputs are those of cycle t, outputs those of cycle t.
    function void step(bit enable[4], int rate[4], int gain[4], bit [31:0] nco_step[4],
                       bit commit, bit sync_enable, bit [31:0] sync_phase[4],
                       bit frame_strobe, bit valid[4], int unsigned data[4], bit window_q,
                       output longint lane_i[2], output longint lane_q[2],
                       output bit saturated, output bit underflow_now[4],
                       output bit [31:0] phase_now[4]);
      longint sum_i;
      longint sum_q;
      bit [31:0] lane_phase;

      for (int c = 0; c < carriers; c++) begin
        phase_now[c] = phase[c];
        phase_at[c][t] = phase[c];
        step_at[c][t] = nco_step[c];
      end

      // Output of this cycle
      saturated = 0;
      for (int n = 0; n < 2; n++) begin
        sum_i = 0;
        sum_q = 0;
        for (int c = 0; c < carriers; c++) begin
          cplx_t z = car[c].take(t, n);
          longint u = t - NCO_LATENCY;
          if (phase_at[c].exists(u)) begin
            lane_phase = phase_at[c][u] + (n == 1 ? step_at[c][u] : 32'd0);
            z = mix(z, lane_phase);
          end else begin
            z = '{0, 0};
          end
          sum_i += z.i;
          sum_q += z.q;
        end
        lane_i[n] = sat16(sum_i);
        lane_q[n] = sat16(sum_q);
        if (lane_i[n] != sum_i || lane_q[n] != sum_q) saturated |= window_q;
        if (!window_q) begin
          lane_i[n] = 0;
          lane_q[n] = 0;
        end
      end

      // Feeds
      for (int c = 0; c < carriers; c++) begin
        bit under;
        car[c].step(t, int'(t % 12), enable[c], rate[c], gain[c], strobe_q, valid[c], data[c],
                    under);
        underflow_now[c] = under;
      end

      // NCO accumulators
      for (int c = 0; c < carriers; c++) begin
        bit load = sync_pending[c];
        sync_pending[c] = commit && sync_enable && enable[c] && !car_enable_prev[c];
        if (load) phase[c] = sync_phase[c] + (nco_step[c] << 2);
        else phase[c] = phase[c] + (nco_step[c] << 1);
        car_enable_prev[c] = enable[c];
        if (phase_at[c].exists(t - 64)) begin
          phase_at[c].delete(t - 64);
          step_at[c].delete(t - 64);
        end
      end

      strobe_q = frame_strobe;
      t++;
    endfunction
  endclass

endpackage
