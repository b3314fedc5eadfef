// Cycle model of the actuator, written from its interface specification

class dpd_model;

  localparam int LATENCY = 24;
  localparam int SELECT_OFFSET = 5;
  localparam int BINS = 128;

  int branches;

  // Bank state
  bit active;
  bit valid[2];
  bit pending[2];
  dr_dpd_struct_t structure[2];
  int lut_i[2][8][BINS];
  int lut_q[2][8][BINS];
  bit lut_known[2][8][BINS];

  // Gated samples by sample number since reset
  int sample_i[longint];
  int sample_q[longint];
  bit sample_window[longint];
  bit sample_seq[longint];
  int sample_bin[longint];
  longint sample_start[longint];
  dr_side_t pair_side[longint];
  bit previous_window;
  bit previous_seq;
  longint window_first;

  // Expectations by cycle
  dr_pair_t expect_out[longint];
  bit expect_saturation[longint];
  bit expect_response[longint];
  bit expect_refused[longint];

  longint cycle;
  int unknown_outputs;

  // Event counts
  int refused_count[4];
  int accepted_count[4];
  int swaps;
  int saturated_pairs;
  int edge_pairs;

  function new(int branches);
    this.branches = branches;
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < 8; k++) begin
        for (int e = 0; e < BINS; e++) begin
          lut_known[b][k][e] = 0;
        end
      end
    end
    reset();
  endfunction

  // LUT contents are not reset
  function void reset();
    active = 0;
    valid = '{0, 0};
    pending = '{0, 0};
    structure[0] = '0;
    structure[1] = '0;
    sample_i.delete();
    sample_q.delete();
    sample_window.delete();
    sample_seq.delete();
    sample_bin.delete();
    sample_start.delete();
    pair_side.delete();
    previous_window = 0;
    previous_seq = 0;
    window_first = 0;
    expect_out.delete();
    expect_saturation.delete();
    expect_response.delete();
    expect_refused.delete();
    cycle = 0;
  endfunction

  static function int bin_of(int i, int q);
    longint power;
    power = longint'(i) * i + longint'(q) * q;
    for (int k = BINS - 1; k > 0; k--) begin
      if ((longint'(k) * k) * 65536 <= power) return k;
    end
    return 0;
  endfunction

  static function int clip16(longint value, ref bit clipped);
    if (value > 32767) begin
      clipped = 1;
      return 32767;
    end
    if (value < -32768) begin
      clipped = 1;
      return -32768;
    end
    return int'(value);
  endfunction

  // A tap is used only inside the window of sample n, from its first sample on
  function bit usable(longint n, longint d);
    return sample_window[n] && (n - d >= sample_start[n]);
  endfunction

  // Output of the pair that entered in cycle t, with the state of this cycle
  function void compute(longint t, bit bypass);
    dr_pair_t result;
    bit use_lut;
    bit saturated;
    bit unknown;
    dr_dpd_struct_t s;
    use_lut = !bypass && valid[active];
    s = structure[active];
    saturated = 0;
    unknown = 0;
    result = '0;
    result.side = pair_side[t];
    for (int lane = 0; lane < 2; lane++) begin
      longint n;
      longint sum_re;
      longint sum_im;
      bit clipped;
      n = 2 * t + lane;
      if (!use_lut) begin
        result.lane[lane].i = 16'(sample_i[n]);
        result.lane[lane].q = 16'(sample_q[n]);
        continue;
      end
      sum_re = 0;
      sum_im = 0;
      for (int k = 0; k < branches; k++) begin
        longint ai;
        longint aq;
        longint li;
        longint lq;
        int bin;
        if (!s.enable[k]) continue;
        if (!usable(n, s.sample_delay[k])) continue;
        ai  = sample_i[n-s.sample_delay[k]];
        aq  = sample_q[n-s.sample_delay[k]];
        bin = usable(n, s.bin_delay[k]) ? sample_bin[n-s.bin_delay[k]] : 0;
        if (!lut_known[active][k][bin]) unknown = 1;
        li = lut_i[active][k][bin];
        lq = lut_q[active][k][bin];
        sum_re += ai * li - aq * lq;
        sum_im += ai * lq + aq * li;
      end
      clipped = 0;
      result.lane[lane].i = 16'(clip16((sum_re + 8192) >>> 14, clipped));
      result.lane[lane].q = 16'(clip16((sum_im + 8192) >>> 14, clipped));
      if (clipped) saturated = 1;
    end
    if (!result.side.window) begin
      result.lane = '0;
      saturated   = 0;
    end
    if (unknown && result.side.window) unknown_outputs++;
    if (use_lut && saturated) saturated_pairs++;
    expect_out[t+LATENCY] = result;
    expect_saturation[t+LATENCY] = use_lut && saturated;
  endfunction

  function bit refuse(dr_dpd_req_t req);
    bit idle_target;
    idle_target = (req.bank != active) && !pending[req.bank];
    case (req.op)
      DR_DPD_OP_LUT: return !idle_target || (int'(req.branch) >= branches);
      DR_DPD_OP_STRUCT: return !idle_target;
      DR_DPD_OP_COMMIT: return (req.bank == active) || !valid[req.bank] || pending[0] || pending[1];
      default: return 1;
    endcase
  endfunction

  // One cycle: the pair on in, the level inputs, and an accepted request
  function void step(dr_pair_t in, bit bypass, bit frame_strobe, bit accept, dr_dpd_req_t req);
    bit refused;
    bit apply_strobe;
    bit next_active;

    // Samples of this cycle
    pair_side[cycle] = in.side;
    if (in.side.window && (!previous_window || in.side.window_seq != previous_seq))
      window_first = 2 * cycle;
    previous_window = in.side.window;
    previous_seq = in.side.window_seq;
    for (int lane = 0; lane < 2; lane++) begin
      longint n;
      n = 2 * cycle + lane;
      sample_i[n] = in.side.window ? int'(in.lane[lane].i) : 0;
      sample_q[n] = in.side.window ? int'(in.lane[lane].q) : 0;
      sample_window[n] = in.side.window;
      sample_seq[n] = in.side.window_seq;
      sample_bin[n] = bin_of(sample_i[n], sample_q[n]);
      sample_start[n] = window_first;
    end

    // Side and gate of the output of this pair
    if (cycle >= SELECT_OFFSET) begin
      longint t;
      t = cycle - SELECT_OFFSET;
      compute(t, bypass);
      if (sample_window[2*t] && sample_start[2*t] == 2 * t) edge_pairs++;
    end

    // Requests and strobe against the state of this cycle
    refused = refuse(req);
    apply_strobe = frame_strobe && (pending[0] || pending[1]);
    next_active = apply_strobe ? pending[1] : active;
    if (apply_strobe) begin
      pending = '{0, 0};
      swaps++;
    end
    if (accept) begin
      expect_response[cycle+1] = 1;
      expect_refused[cycle+1]  = refused;
      if (refused) refused_count[req.op]++;
      else accepted_count[req.op]++;
      if (!refused) begin
        case (req.op)
          DR_DPD_OP_LUT: begin
            for (int b = 0; b < 2; b++) begin
              if (b == req.bank) begin
                lut_i[b][req.branch][req.bin] = int'(req.value.i);
                lut_q[b][req.branch][req.bin] = int'(req.value.q);
                lut_known[b][req.branch][req.bin] = 1;
                valid[b] = 0;
              end
            end
          end
          DR_DPD_OP_STRUCT: begin
            structure[req.bank] = req.structure;
            valid[req.bank] = 1;
          end
          DR_DPD_OP_COMMIT: begin
            if (req.at_strobe) begin
              pending[req.bank] = 1;
            end else begin
              next_active = req.bank;
              swaps++;
            end
          end
          default: ;
        endcase
      end
    end
    active = next_active;

    // Drop history that no tap can reach
    for (longint n = 2 * cycle - 64; n < 2 * cycle - 62; n++) begin
      if (sample_i.exists(n)) begin
        sample_i.delete(n);
        sample_q.delete(n);
        sample_window.delete(n);
        sample_seq.delete(n);
        sample_bin.delete(n);
        sample_start.delete(n);
      end
    end
    if (pair_side.exists(cycle - 32)) pair_side.delete(cycle - 32);
    if (expect_out.exists(cycle - 2)) begin
      expect_out.delete(cycle - 2);
      expect_saturation.delete(cycle - 2);
    end
    cycle++;
  endfunction

  function dr_dpd_status_t status();
    dr_dpd_status_t s;
    s.active_bank  = active;
    s.bank_valid   = {valid[1], valid[0]};
    s.bank_pending = {pending[1], pending[0]};
    return s;
  endfunction

endclass
