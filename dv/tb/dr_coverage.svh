// Functional coverage of what software wrote and committed
//
// The listener keeps its own copy of the shadow registers from the writes
// that were answered OKAY. A commit is sampled at the first frame strobe
// after an accepted arm, which is the strobe that applies it unless the arm
// came too late or the pulse build deferred it.
class dr_coverage extends dr_listener;
  localparam int unsigned RATES = 3;

  typedef enum int {
    MIX_FAST,
    MIX_MEDIUM,
    MIX_SLOW,
    MIX_TWO_RATES,
    MIX_THREE_RATES
  } rate_mix_e;

  int unsigned          paths;
  int unsigned          carriers;
  int unsigned          branches;
  dr_regs_model         registers;
  bit                   armed;

  // Last committed carrier settings, to tell a retune
  bit                   committed;
  bit          [31:0]   committed_cfg     [DR_MAX_PATHS][DR_MAX_CARRIERS];
  bit          [31:0]   committed_nco     [DR_MAX_PATHS][DR_MAX_CARRIERS];
  bit                   committed_path    [DR_MAX_PATHS];

  // Sampled values
  int                   path;
  rate_mix_e            rate_mix;
  int                   active_carriers;
  int                   stages;
  int                   half_window;
  bit          [15:0]   threshold_first;
  bit          [15:0]   threshold_second;
  bit          [15:0]   clip_threshold;
  bit                   retune;
  bit                   nco_sync;
  int                   ramp_log2;
  int                   windows;
  int                   branches_on;
  int                   bin_delay;
  bit                   loop_structure;

  covergroup cg_carriers;
    cp_path: coverpoint path {bins path[] = {[0 : DR_MAX_PATHS - 1]};}
    cp_mix: coverpoint rate_mix {
      bins fast = {MIX_FAST};
      bins middle = {MIX_MEDIUM};
      bins slow = {MIX_SLOW};
      bins two_rates = {MIX_TWO_RATES};
      bins three_rates = {MIX_THREE_RATES};
    }
    cp_count: coverpoint active_carriers {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
    x_mix_count: cross cp_mix, cp_count;
  endgroup

  // Thresholds are magnitudes with full scale at 0x8000, and a stage's
  // settings count only while the stage is on
  covergroup cg_cfr;
    cp_stages: coverpoint stages {
      bins off = {0};
      bins one = {1};
      bins two = {[2 : 3]};
    }
    cp_threshold_first: coverpoint threshold_first iff (stages >= 1) {
      bins low = {[0 : 16'h1fff]};
      bins middle = {[16'h2000 : 16'h3fff]};
      bins high = {[16'h4000 : 16'hffff]};
    }
    cp_threshold_second: coverpoint threshold_second iff (stages >= 2) {
      bins low = {[0 : 16'h1fff]};
      bins middle = {[16'h2000 : 16'h3fff]};
      bins high = {[16'h4000 : 16'hffff]};
    }
    cp_half_window: coverpoint half_window iff (stages >= 1) {
      bins minimum = {[0 : 16]};
      bins between = {[17 : 31]};
      bins maximum = {[32 : 63]};
    }
    cp_clip: coverpoint clip_threshold {
      bins off = {0};
      bins low = {[1 : 16'h1fff]};
      bins middle = {[16'h2000 : 16'h3fff]};
      bins high = {[16'h4000 : 16'hffff]};
    }
  endgroup

  covergroup cg_retune;
    cp_retune: coverpoint retune {bins kept = {0}; bins retuned = {1};}
    cp_sync: coverpoint nco_sync {bins free = {0}; bins synced = {1};}
    x_retune_sync: cross cp_retune, cp_sync;
  endgroup

  covergroup cg_tdd;
    cp_ramp: coverpoint ramp_log2 {
      bins none = {0};
      bins brief = {[1 : 3]};
      bins mid = {[4 : 6]};
      bins long = {[7 : 8]};
      bins above = {[9 : 15]};
    }
    cp_windows: coverpoint windows {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins four = {4};
    }
    x_ramp_windows: cross cp_ramp, cp_windows;
  endgroup

  // One sample per enabled branch of a structure the actuator took, or of
  // the structure the loop was given
  covergroup cg_dpd_structure;
    cp_branches: coverpoint branches_on {
      bins one = {1};
      bins few = {[2 : 3]};
      bins many = {[4 : 7]};
      bins all = {8};
    }
    cp_bin_delay: coverpoint bin_delay {
      bins zero = {0};
      bins brief = {[1 : 7]};
      bins long = {[8 : 14]};
      bins most = {15};
    }
    cp_source: coverpoint loop_structure {bins software = {0}; bins loop = {1};}
    x_branches_delay: cross cp_branches, cp_bin_delay;
  endgroup

  function new(int unsigned paths, int unsigned carriers, int unsigned generators,
               int unsigned branches);
    this.paths = paths;
    this.carriers = carriers;
    this.branches = branches;
    registers = new(paths, dr_reg_map::build_value(paths, carriers, generators, branches));
    cg_carriers = new();
    cg_cfr = new();
    cg_retune = new();
    cg_tdd = new();
    cg_dpd_structure = new();
  endfunction

  local function bit [31:0] value(string name, int path = 0, int element = 0);
    return registers.shadow[dr_reg_map::address(name, path, element)];
  endfunction

  virtual function void reset(bit asserted, longint unsigned cycle);
    if (!asserted) return;
    registers.reset();
    armed = 0;
    committed = 0;
  endfunction

  virtual function void axil_done(dr_axil_item item);
    dr_reg_def_t def;
    int          reg_path;
    int          element;
    if (!item.write || item.aborted || item.resp != 2'b00) return;
    registers.write(item.addr, item.data);
    if (!registers.decode(item.addr, def, reg_path, element)) return;

    case (def.name)
      "CTRL": if (item.data[dr_reg_map::CTRL_COMMIT_ARM]) armed = 1;
      "STRUCT_WRITE":
      sample_structure(item.data[7:0], value("STRUCT_BIN_DELAY", reg_path), 0);
      "ADAPT_CTRL": if (item.data[0]) sample_loop_structures(item.data[15:8]);
      "ADAPT_BRANCH", "ADAPT_BIN_DELAY": begin
        bit [31:0] control = value("ADAPT_CTRL");
        if (control[0] && control[8+element])
          sample_structure(value("ADAPT_BRANCH", 0, element), value("ADAPT_BIN_DELAY", 0, element),
                           1);
      end
      default: ;
    endcase
  endfunction

  virtual function void frame_strobe(longint unsigned cycle);
    if (!armed) return;
    armed = 0;
    sample_commit();
  endfunction

  local function void sample_structure(bit [7:0] enables, bit [31:0] delays, bit from_loop);
    branches_on = 0;
    for (int k = 0; k < branches; k++) branches_on += enables[k];
    loop_structure = from_loop;
    for (int k = 0; k < branches; k++) begin
      if (!enables[k]) continue;
      bin_delay = delays[4*k+:4];
      cg_dpd_structure.sample();
    end
  endfunction

  local function void sample_loop_structures(bit [7:0] adapting);
    for (int p = 0; p < paths; p++)
    if (adapting[p])
      sample_structure(value("ADAPT_BRANCH", 0, p), value("ADAPT_BIN_DELAY", 0, p), 1);
  endfunction

  local function void sample_commit();
    bit [31:0] path_enable = value("PATH_ENABLE");

    // Window table, where a ramp means nothing without a window
    ramp_log2 = value("TDD_RAMP") & 32'hf;
    windows = 0;
    for (int w = 0; w < 4; w++) windows += value("WIN_START", 0, w) >> 31;
    if (windows != 0) cg_tdd.sample();

    for (int p = 0; p < paths; p++) begin
      bit [31:0] control = value("PATH_CTRL", p);
      bit [RATES-1:0] rates_seen = '0;
      path = p;

      // Carriers and retunes
      active_carriers = 0;
      retune = 0;
      for (int c = 0; c < carriers; c++) begin
        bit [31:0] cfg = value("CAR_CFG", p, c);
        bit [31:0] nco = value("CAR_NCO", p, c);
        if (!cfg[0]) continue;
        active_carriers++;
        if (cfg[2:1] < RATES) rates_seen[cfg[2:1]] = 1;
        if (committed && committed_path[p] && committed_cfg[p][c][0] && committed_nco[p][c] != nco)
          retune = 1;
      end
      if (path_enable[p] && active_carriers != 0) begin
        case ($countones(rates_seen))
          1: rate_mix = rates_seen[0] ? MIX_FAST : rates_seen[1] ? MIX_MEDIUM : MIX_SLOW;
          2: rate_mix = MIX_TWO_RATES;
          default: rate_mix = MIX_THREE_RATES;
        endcase
        if (rates_seen != 0) cg_carriers.sample();
        nco_sync = control[4];
        cg_retune.sample();
      end

      // Crest factor reduction
      if (path_enable[p]) begin
        stages = control[2:1];
        threshold_first = value("CFR1_CFG", p) & 32'hffff;
        threshold_second = value("CFR2_CFG", p) & 32'hffff;
        clip_threshold = value("CLIP_CFG", p) & 32'hffff;
        half_window = (value("CFR1_CFG", p) >> 16) & 32'h3f;
        cg_cfr.sample();
      end

      committed_path[p] = path_enable[p];
      for (int c = 0; c < carriers; c++) begin
        committed_cfg[p][c] = value("CAR_CFG", p, c);
        committed_nco[p][c] = value("CAR_NCO", p, c);
      end
    end
    committed = 1;
  endfunction
endclass
