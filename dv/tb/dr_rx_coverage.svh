// Functional coverage of the receive chains
//
// Settings are sampled when a path's receive settings take effect, gain
// control steps and drops when the design makes them (as checked against the
// model), so a bin counts only what the scoreboard has confirmed.

typedef enum int {
  DR_RX_MIX_FAST,
  DR_RX_MIX_MEDIUM,
  DR_RX_MIX_SLOW,
  DR_RX_MIX_TWO_RATES,
  DR_RX_MIX_THREE_RATES
} dr_rx_mix_e;

typedef enum int {
  DR_RX_WINDOW_OPEN,
  DR_RX_WINDOW_CLOSING,
  DR_RX_WINDOW_CLOSED,
  DR_RX_WINDOW_CONTINUOUS
} dr_rx_window_e;

typedef enum int {
  DR_RX_STEP_ATTACK,
  DR_RX_STEP_RELEASE
} dr_rx_step_e;

typedef enum int {
  DR_RX_DROP_FULL,
  DR_RX_DROP_DISABLED,
  DR_RX_DROP_RERATED
} dr_rx_drop_e;

class dr_rx_coverage;
  localparam int ATTACK_OPEN = 0;
  localparam int ATTACK_CONTINUOUS = 1;
  localparam int RELEASE_CLOSE = 2;
  localparam int RELEASE_CONTINUOUS = 3;
  localparam int STEP_ELSEWHERE = 4;

  int            path;
  dr_rx_mix_e    mix;
  int            carrier_count;
  bit            manual;
  bit            continuous;
  dr_rx_step_e   step_kind;
  int            step_case;
  dr_rx_window_e window_state;
  int            carrier;
  dr_rx_drop_e   drop_cause;
  dr_rate_e      rate;
  int            drop_cycles;

  covergroup cg_carriers;
    cp_path: coverpoint path {bins path[] = {[0 : DR_MAX_PATHS - 1]};}
    cp_mix: coverpoint mix {
      bins fast = {DR_RX_MIX_FAST};
      bins middle = {DR_RX_MIX_MEDIUM};
      bins slow = {DR_RX_MIX_SLOW};
      bins two_rates = {DR_RX_MIX_TWO_RATES};
      bins three_rates = {DR_RX_MIX_THREE_RATES};
    }
    cp_count: coverpoint carrier_count {
      bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};
    }
    x_mix_count: cross cp_mix, cp_count;
  endgroup

  covergroup cg_mode;
    cp_manual: coverpoint manual {bins automatic_mode = {0}; bins manual_mode = {1};}
    cp_continuous: coverpoint continuous {bins tdd = {0}; bins continuous = {1};}
    x_mode: cross cp_manual, cp_continuous;
  endgroup

  // An attack lands inside an open window or in continuous reception, and a
  // release at the window close or at a block boundary with it held open.
  // The other pairs cannot happen, and the model comparison would catch one.
  covergroup cg_agc_steps;
    cp_case: coverpoint step_case {
      bins attack_open = {ATTACK_OPEN};
      bins attack_continuous = {ATTACK_CONTINUOUS};
      bins release_close = {RELEASE_CLOSE};
      bins release_continuous = {RELEASE_CONTINUOUS};
    }
  endgroup

  covergroup cg_fifo_drops;
    cp_carrier: coverpoint carrier {bins carrier[] = {[0 : DR_MAX_CARRIERS - 1]};}
    cp_cause: coverpoint drop_cause {
      bins full = {DR_RX_DROP_FULL};
      bins disabled = {DR_RX_DROP_DISABLED};
      bins rerated = {DR_RX_DROP_RERATED};
    }
    cp_full_rate: coverpoint rate iff (drop_cause == DR_RX_DROP_FULL) {
      bins fast = {DR_RATE_122M88}; bins middle = {DR_RATE_61M44}; bins slow = {DR_RATE_30M72};
    }
  endgroup

  covergroup cg_valid_drops;
    cp_length: coverpoint drop_cycles {
      bins single = {1}; bins short_drop = {[2 : 4]}; bins long_drop = {[5 : 1000]};
    }
    cp_window: coverpoint window_state {
      bins open = {DR_RX_WINDOW_OPEN};
      bins closed = {DR_RX_WINDOW_CLOSED};
      bins continuous = {DR_RX_WINDOW_CONTINUOUS};
    }
  endgroup

  function new();
    cg_carriers = new();
    cg_mode = new();
    cg_agc_steps = new();
    cg_fifo_drops = new();
    cg_valid_drops = new();
  endfunction

  static function dr_rx_mix_e rate_mix(dr_ddc_cfg_t cfg, output int count);
    bit seen[3];
    int kinds;
    dr_rate_e only;
    count = 0;
    for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
      if (!cfg.carrier[c].enable) continue;
      count++;
      if (!seen[cfg.carrier[c].rate]) kinds++;
      seen[cfg.carrier[c].rate] = 1;
      only = cfg.carrier[c].rate;
    end
    if (kinds == 3) return DR_RX_MIX_THREE_RATES;
    if (kinds == 2) return DR_RX_MIX_TWO_RATES;
    case (only)
      DR_RATE_122M88: return DR_RX_MIX_FAST;
      DR_RATE_61M44:  return DR_RX_MIX_MEDIUM;
      default:        return DR_RX_MIX_SLOW;
    endcase
  endfunction

  // Settings a path took at its switch point
  function void sample_settings(int p, dr_rx_cfg_t cfg);
    path = p;
    manual = cfg.agc.manual;
    continuous = cfg.timing.continuous;
    if (cfg.enable) cg_mode.sample();
    mix = rate_mix(cfg.ddc, carrier_count);
    if (cfg.enable && carrier_count != 0) cg_carriers.sample();
  endfunction

  function void sample_step(dr_rx_step_e kind, dr_rx_window_e state);
    step_kind = kind;
    window_state = state;
    if (kind == DR_RX_STEP_ATTACK && state == DR_RX_WINDOW_OPEN) step_case = ATTACK_OPEN;
    else if (kind == DR_RX_STEP_ATTACK && state == DR_RX_WINDOW_CONTINUOUS)
      step_case = ATTACK_CONTINUOUS;
    else if (kind == DR_RX_STEP_RELEASE && state == DR_RX_WINDOW_CLOSING) step_case = RELEASE_CLOSE;
    else if (kind == DR_RX_STEP_RELEASE && state == DR_RX_WINDOW_CONTINUOUS)
      step_case = RELEASE_CONTINUOUS;
    else step_case = STEP_ELSEWHERE;
    cg_agc_steps.sample();
  endfunction

  function void sample_drop(int c, dr_rx_drop_e cause, dr_rate_e carrier_rate);
    carrier = c;
    drop_cause = cause;
    rate = carrier_rate;
    cg_fifo_drops.sample();
  endfunction

  function void sample_valid_drop(int cycles, dr_rx_window_e state);
    drop_cycles  = cycles;
    window_state = state;
    cg_valid_drops.sample();
  endfunction
endclass
