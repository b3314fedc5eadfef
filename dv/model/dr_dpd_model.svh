// Actuator model, one path
class dr_dpd_model;

  localparam int unsigned LATENCY = DR_LAT_DPD;
  localparam int unsigned SELECT_AHEAD = 19;
  localparam int unsigned HISTORY = 20;

  typedef struct {
    dr_iq_t          x;
    int              bin;
    longint unsigned power;
    longint unsigned partner;
    bit              window;
    bit              window_seq;
  } tap_t;

  int unsigned branches;

  // Bank state
  dr_iq_t         lut[2][DR_MAX_BRANCHES][128];
  dr_dpd_struct_t structure[2];
  bit             active_bank;
  bit             bank_valid[2];
  bit             bank_pending[2];

  // Pair state, pair_mode is the pair input of the last cycle stepped
  bit             pair_mode;
  bit             pair_pending;
  bit             pair_wait;

  // A pending bank became active at the end of the cycle last stepped. The
  // requests of that cycle are judged against the state before the swap,
  // which still had a pending bank, so every one of them is refused.
  bit             swapped;

  // Gated samples, newest at the back
  tap_t           history[$];
  dr_pair_t       waiting[$];
  dr_pair_t       outputs[$];
  longint         saturations;

  function new(int unsigned branch_count = DR_MAX_BRANCHES);
    branches = branch_count;
    reset();
  endfunction

  function void reset();
    tap_t zero_tap;
    dr_pair_t zero_pair;
    zero_tap = '{x: '0, bin: 0, power: 0, partner: 0, window: 0, window_seq: 0};
    zero_pair = '0;
    active_bank = 0;
    bank_valid = '{0, 0};
    bank_pending = '{0, 0};
    pair_mode = 0;
    pair_pending = 0;
    pair_wait = 0;
    swapped = 0;
    foreach (structure[b]) structure[b] = '0;
    foreach (lut[b, k, i]) lut[b][k][i] = '0;
    history.delete();
    waiting.delete();
    outputs.delete();
    repeat (HISTORY) history.push_back(zero_tap);
    repeat (LATENCY - SELECT_AHEAD) waiting.push_back(zero_pair);
    repeat (SELECT_AHEAD) outputs.push_back(zero_pair);
    saturations = 0;
  endfunction

  // Largest k up to 127 with k^2 * 2^16 <= power
  static function int bin_of_power(longint unsigned power);
    int k;
    k = int'($floor($sqrt(real'(power) / 65536.0)));
    if (k > 127) k = 127;
    while (k > 0 && longint'(k) * k * 65536 > power) k--;
    while (k < 127 && longint'(k + 1) * (k + 1) * 65536 <= power) k++;
    return k;
  endfunction

  static function int bin_of(dr_iq_t x);
    return bin_of_power(dr_model_math::power(x));
  endfunction

  static function int source_bin(dr_index_source_e source, longint unsigned power,
                                 longint unsigned partner);
    case (source)
      DR_SOURCE_PARTNER: return bin_of_power(partner);
      DR_SOURCE_JOINT: return bin_of_power((power + partner) >> 1);
      default: return bin_of_power(power);
    endcase
  endfunction

  // Request accepted in the current cycle, returns 1 when refused
  function bit request(dr_dpd_req_t req);
    if (swapped) return 1;
    case (req.op)
      DR_DPD_OP_LUT: begin
        if (req.bank == active_bank || bank_pending[req.bank] || req.branch >= branches)
          return 1;
        lut[req.bank][req.branch][req.bin] = req.value;
        bank_valid[req.bank] = 0;
        return 0;
      end
      DR_DPD_OP_STRUCT: begin
        if (req.bank == active_bank || bank_pending[req.bank]) return 1;
        structure[req.bank] = req.structure;
        bank_valid[req.bank] = 1;
        return 0;
      end
      DR_DPD_OP_COMMIT: begin
        if (req.bank == active_bank || !bank_valid[req.bank] || bank_pending[0] ||
            bank_pending[1])
          return 1;
        if (req.at_strobe || pair_mode) bank_pending[req.bank] = 1;
        else active_bank = req.bank;
        return 0;
      end
      default: return 1;
    endcase
  endfunction

  // Frame strobe seen in the current cycle, applied after any request of it
  function void frame_strobe(bit pending_before[2]);
    for (int b = 0; b < 2; b++)
      if (pending_before[b]) begin
        active_bank = b[0];
        bank_pending[b] = 0;
      end
  endfunction

  local function dr_iq_t tap_sample(int newest, int delay, bit seq);
    tap_t tap;
    tap = history[newest - delay];
    if (!tap.window || tap.window_seq != seq) return '0;
    return tap.x;
  endfunction

  local function int tap_bin(int newest, int delay, bit seq, dr_index_source_e source);
    tap_t tap;
    tap = history[newest - delay];
    if (!tap.window || tap.window_seq != seq) return 0;
    if (source == DR_SOURCE_PARTNER || source == DR_SOURCE_JOINT)
      return source_bin(source, tap.power, tap.partner);
    return tap.bin;
  endfunction

  // Both lanes of one pair from the bank state of this cycle
  local function dr_pair_t compute(dr_pair_t in, bit bypass);
    dr_pair_t out;
    bit use_lut;
    bit clipped;
    int newest;
    out = in;
    clipped = 0;
    use_lut = !bypass && bank_valid[active_bank];
    for (int lane = 0; lane < DR_LANES; lane++) begin
      newest = history.size() - DR_LANES + lane;
      if (!in.side.window) begin
        out.lane[lane] = '0;
      end else if (!use_lut) begin
        out.lane[lane] = history[newest].x;
      end else begin
        longint sum_re;
        longint sum_im;
        dr_dpd_struct_t s;
        s = structure[active_bank];
        sum_re = 0;
        sum_im = 0;
        for (int k = 0; k < branches; k++) begin
          dr_iq_t a;
          dr_iq_t l;
          if (!s.enable[k]) continue;
          a = tap_sample(newest, int'(s.sample_delay[k]), in.side.window_seq);
          l = lut[active_bank][k][tap_bin(newest, int'(s.bin_delay[k]), in.side.window_seq,
                                          s.source[k])];
          sum_re += longint'(a.i) * longint'(l.i) - longint'(a.q) * longint'(l.q);
          sum_im += longint'(a.i) * longint'(l.q) + longint'(a.q) * longint'(l.i);
        end
        sum_re = dr_model_math::round_shift(sum_re, 14);
        sum_im = dr_model_math::round_shift(sum_im, 14);
        if (dr_model_math::saturates(sum_re, 16) || dr_model_math::saturates(sum_im, 16))
          clipped = 1;
        out.lane[lane] = dr_model_math::make_iq(dr_model_math::sat16(sum_re),
                                                dr_model_math::sat16(sum_im));
      end
    end
    if (!in.side.window) out = '0;
    if (clipped) saturations++;
    return out;
  endfunction

  // One cycle: takes the pair on in, returns the pair on out. Requests and
  // the strobe of this cycle are applied after the step.
  function dr_pair_t step(dr_pair_t in, bit bypass, bit pair = 0);
    dr_pair_t selected;
    pair_mode = pair;
    swapped = 0;

    // Gate and record the newest pair
    for (int lane = 0; lane < DR_LANES; lane++) begin
      tap_t tap;
      tap.window = in.side.window;
      tap.window_seq = in.side.window_seq;
      tap.x = in.side.window ? in.lane[lane] : '0;
      tap.power = dr_model_math::power(tap.x);
      tap.bin = bin_of_power(tap.power);
      tap.partner = 0;
      history.push_back(tap);
    end
    waiting.push_back(in);

    // Bank and path chosen five cycles after the pair entered
    selected = waiting.pop_front();
    outputs.push_back(compute_delayed(selected, bypass));
    while (history.size() > HISTORY + 2 * (LATENCY - SELECT_AHEAD)) history.pop_front();
    return outputs.pop_front();
  endfunction

  // The selected pair is older than the newest history entries
  local function dr_pair_t compute_delayed(dr_pair_t in, bit bypass);
    tap_t saved[$];
    dr_pair_t out;
    for (int i = 0; i < 2 * (LATENCY - SELECT_AHEAD); i++) saved.push_front(history.pop_back());
    out = compute(in, bypass);
    foreach (saved[i]) history.push_back(saved[i]);
    return out;
  endfunction

  // Partner power of the pair that entered three cycles ago. It crossed the
  // partner's output flop and our input flop, in pair mode or not. A missing
  // partner (the last path of an odd build) gives zero.
  function void exchange(dr_dpd_model partner);
    int first;
    first = history.size() - 4 * DR_LANES;
    for (int lane = 0; lane < DR_LANES; lane++)
      history[first + lane].partner =
          (partner != null) ? partner.history[first + lane].power : 0;
  endfunction

  // Pending flags and swaps at the end of a cycle. pending_before is the
  // bank state at the start of the cycle and partner_pending the partner's
  // pair_pending flop of the cycle. Out of pair mode this is the strobe rule.
  function void end_cycle(dr_dpd_model partner, bit pending_before[2], bit partner_pending,
                          bit strobe, bit pulse);
    bit pending;
    bit swap;
    exchange(partner);
    pending = pending_before[0] || pending_before[1];
    swap = pair_mode && pair_pending && partner_pending && (strobe || pulse);
    pair_wait = pair_mode && pending && !swap && !partner_pending;
    pair_pending = pair_mode && pending && !swap;
    if (swap || (!pair_mode && strobe)) begin
      frame_strobe(pending_before);
      swapped = pending;
    end
  endfunction

endclass
