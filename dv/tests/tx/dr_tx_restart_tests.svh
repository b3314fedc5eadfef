// Pulse builds restarted by carrier writes while the commit is armed

// One chain of build requests: the arm, or nothing in the frame after a
// deferral, then 2 to 6 carrier writes while armed. gap[0] counts from the
// arm, or from the deferring decision, and gap[i] from the write before.
class dr_rand_restart_chain extends dr_rand_item;
  localparam int unsigned MOST = 6;
  localparam int unsigned FIRST_WRITE = 33;
  localparam int unsigned LAST_WRITE = 550;
  localparam int unsigned BUILD_FREE = 555;

  // Where the first carrier write restarts the build that the arm started.
  // The arm's build starts two cycles after the arm, and a write's restart
  // two cycles after the write, so a gap of 33 restarts in the cycle of
  // the first tap write and a gap of 550 in that of the last.
  typedef enum int {
    PHASE_EARLY,
    PHASE_FIRST_WRITE,
    PHASE_WRITING,
    PHASE_LAST_WRITE
  } phase_e;

  rand int unsigned        count;
  rand phase_e             phase;
  rand int unsigned        spacing    [MOST];
  rand int unsigned        gap        [MOST];
  rand int unsigned        target     [MOST];
  rand int unsigned        path       [MOST];
  rand int unsigned        pick       [MOST];
  rand int unsigned        carrier    [MOST];
  rand bit                 nco        [MOST];
  rand int unsigned        kind       [MOST];
  rand bit          [15:0] gain       [MOST];
  rand int                 freq_khz   [MOST];
  rand int unsigned        fine       [MOST];
  rand int unsigned        focus;
  rand int unsigned        focus_path;
  rand int unsigned        offset;
  rand bit                 deferred;
  rand int unsigned        lead;
  rand bit                 zero_gains;
  rand bit                 dip;
  rand int unsigned        dip_draw;

  // Set before randomize. A chain that restores starts with both enabled
  // carriers of path 0 back at a gain above zero.
  int unsigned             paths              = 2;
  bit                      follow_up          = 0;
  bit                      restore            = 0;

  constraint c_count {count inside {[2 : MOST]};}

  // Mostly back to back or a few cycles apart, sometimes up to 40
  constraint c_spacing {
    foreach (gap[i]) {
      spacing[i] < 10;
      i > 0 && spacing[i] < 5 -> gap[i] == 1;
      i > 0 && spacing[i] inside {[5 : 7]} -> gap[i] inside {[2 : 4]};
      i > 0 && spacing[i] >= 8 -> gap[i] inside {[5 : 40]};
    }
  }

  constraint c_first {
    follow_up -> gap[0] inside {[8 : 600]};
    !follow_up && phase == PHASE_EARLY -> gap[0] inside {[1 : FIRST_WRITE - 1]};
    !follow_up && phase == PHASE_FIRST_WRITE -> gap[0] == FIRST_WRITE;
    !follow_up && phase == PHASE_WRITING -> gap[0] inside {[FIRST_WRITE + 1 : LAST_WRITE - 1]};
    !follow_up && phase == PHASE_LAST_WRITE -> gap[0] == LAST_WRITE;
  }

  // Three chains in four restart one path only, so that several restarts
  // meet in one build, and the others write path 0 four times in five.
  // Carriers 0 and 1 (the enabled ones) are written four times in nine
  // each, and CAR_CFG, which moves the centre sum D of the pulse, twice as
  // often as CAR_NCO.
  constraint c_target {
    focus < 4;
    focus_path < paths;
    foreach (target[i]) {
      focus != 0 -> path[i] == focus_path;
      kind[i] < 3;
      nco[i] == (kind[i] == 0);
      target[i] < 5;
      focus == 0 -> path[i] == ((target[i] == 4 && paths > 1) ? 1 : 0);
      pick[i] < 9;
      pick[i] < 4 -> carrier[i] == 0;
      pick[i] inside {[4 : 7]} -> carrier[i] == 1;
      pick[i] == 8 -> carrier[i] inside {[2 : 3]};
    }
  }

  constraint c_nco {
    foreach (freq_khz[i]) {
      freq_khz[i] inside {[-150_000 : 150_000]};
      fine[i] < dr_rand_carrier::FINE_CODES;
    }
  }

  // A zero-gain chain ends on both enabled carriers of path 0 at gain zero,
  // so its build has D = 0 and leaves the bank invalid. A dip sets both to
  // zero with the first two writes and back with the next two, so a build
  // with D = 0 is restarted.
  constraint c_gain {
    foreach (gain[i]) {
      if (zero_gains && i + 2 >= count && i < count) {
        path[i] == 0;
        !nco[i];
        gain[i] == 0;
        carrier[i] == ((i + 2 == count) ? 0 : 1);
      } else
      if ((dip || restore) && i < 2) {
        path[i] == 0;
        !nco[i];
        carrier[i] == i;
        restore -> gain[i] inside {[16'h2000 : 16'h4000]};
        dip -> gain[i] == 0;
      } else
      if (dip && i >= 2 && i < 4) {
        path[i] == 0;
        !nco[i];
        carrier[i] == i - 2;
        gain[i] inside {[16'h2000 : 16'h4000]};
      } else {
        gain[i] inside {[16'h2000 : 16'h4000]};
      }
    }
    dip_draw < 4;
    dip == (dip_draw == 0);
    dip -> count >= 4 && !zero_gains && !restore;
    restore -> !zero_gains;
    follow_up -> !zero_gains && !dip && !deferred;
  }

  constraint c_place {
    offset inside {[450 : 1500]};
    lead inside {[1 : BUILD_FREE - 1]};
  }

  function new(string name = "restart chain");
    super.new(name);
  endfunction

  // The solver's answer against the rules the schedule relies on
  function bit obeys();
    if (count < 2 || count > MOST) return 0;
    if (follow_up && (gap[0] < 8 || gap[0] > 600)) return 0;
    if (!follow_up) begin
      case (phase)
        PHASE_EARLY:       if (gap[0] < 1 || gap[0] >= FIRST_WRITE) return 0;
        PHASE_FIRST_WRITE: if (gap[0] != FIRST_WRITE) return 0;
        PHASE_WRITING:     if (gap[0] <= FIRST_WRITE || gap[0] >= LAST_WRITE) return 0;
        default:           if (gap[0] != LAST_WRITE) return 0;
      endcase
    end
    for (int i = 1; i < count; i++) if (gap[i] < 1 || gap[i] > 40) return 0;
    for (int i = 0; i < count; i++) if (path[i] >= paths || carrier[i] >= DR_MAX_CARRIERS) return 0;
    if (deferred && (lead < 1 || lead >= BUILD_FREE)) return 0;
    if (zero_gains)
      for (int i = count - 2; i < count; i++)
      if (path[i] != 0 || nco[i] || gain[i] != 0 || carrier[i] != ((i + 2 == count) ? 0 : 1))
        return 0;
    return 1;
  endfunction

  // Cycles from the first request to the last
  function int unsigned span();
    span = 0;
    for (int i = 0; i < count; i++) span += gap[i];
  endfunction

  function bit [31:0] step(int i);
    return dr_rand_carrier::khz_to_step(freq_khz[i], fine[i]);
  endfunction

  virtual function string convert2string();
    string text;
    text = $sformatf("%s: %0d carrier writes", name, count);
    if (deferred) text = {text, $sformatf(", the last %0d cycles before the decision", lead)};
    if (zero_gains) text = {text, ", ending at gain zero"};
    if (dip) text = {text, ", through gain zero"};
    if (follow_up)
      text = {text, $sformatf(", first %0d cycles after the deferring decision", gap[0])};
    else text = {text, $sformatf(", first %0d cycles after the arm (%s)", gap[0], phase.name())};
    for (int i = 0; i < count; i++) begin
      string value;
      string register;
      if (nco[i]) begin
        register = "CAR_NCO";
        value = $sformatf("%0d kHz (0x%08h)", freq_khz[i], step(i));
      end else begin
        register = "CAR_CFG";
        value = $sformatf("gain 0x%04h", gain[i]);
      end
      text = {
        text,
        $sformatf("\n      +%0d path %0d %s[%0d] %s", gap[i], path[i], register, carrier[i], value)
      };
    end
    return text;
  endfunction
endclass

// Counts the DAC lane samples of every TX window per commit epoch, and how
// many of them differ from the model and by how much
class dr_restart_listener extends dr_tx_listener;

  typedef struct {
    int     path;
    int     epoch;
    longint first;
    bit     window_seq;
    longint lanes;
    longint wrong;
    int     largest;
  } segment_t;

  segment_t segments      [           $];
  segment_t current       [DR_MAX_PATHS];
  bit       open          [DR_MAX_PATHS];
  int       epoch         [DR_MAX_PATHS];

  // First DAC cycle of every applied commit. The model's sideband outside a
  // window is zero, so the epoch bit at the DAC cannot tell the epochs.
  longint   epoch_start   [           $];
  int       applied_seen;

  // Peaks of both stages of each path when each epoch reached the DAC, and
  // the model's pulse flag of stage 0 then
  longint   peaks_at_epoch[DR_MAX_PATHS] [$];
  bit       valid_at_epoch[DR_MAX_PATHS] [$];

  function new(dr_tx_model model, dr_scoreboard scoreboard, int unsigned paths);
    super.new(model, scoreboard, paths);
    for (int p = 0; p < DR_MAX_PATHS; p++) begin
      open[p]  = 0;
      epoch[p] = 0;
    end
    applied_seen = 0;
  endfunction

  virtual function void after_step(longint n);
    if (model.tdd.commits_applied == applied_seen) return;
    applied_seen = model.tdd.commits_applied;
    epoch_start.push_back(n + dr_tdd_model::EPOCH_DELAY + DR_LAT_DUC_TO_DAC);
  endfunction

  function longint peaks(int p);
    return model.path[p].stage[0].assigned + model.path[p].stage[1].assigned;
  endfunction

  local function void close(int p);
    if (open[p]) segments.push_back(current[p]);
    open[p] = 0;
  endfunction

  // Closes the open segments at the end of the run
  function void flush();
    for (int p = 0; p < DR_MAX_PATHS; p++) close(p);
  endfunction

  virtual function void sample_scored(int p, longint n, dr_pair_t expected, logic [1:0][31:0] seen);
    if (epoch[p] < epoch_start.size() && epoch_start[epoch[p]] <= n) begin
      close(p);
      epoch[p]++;
      peaks_at_epoch[p].push_back(peaks(p));
      valid_at_epoch[p].push_back(model.path[p].stage[0].pulse_valid());
    end
    if (open[p] && (!expected.side.window || expected.side.window_seq != current[p].window_seq))
      close(p);
    if (!expected.side.window) return;
    if (!open[p]) begin
      open[p] = 1;
      current[p] = '{
          path: p,
          epoch: epoch[p],
          first: n,
          window_seq: expected.side.window_seq,
          lanes: 0,
          wrong: 0,
          largest: 0
      };
    end
    for (int lane = 0; lane < DR_LANES; lane++) begin
      dr_iq_t observed;
      int error;
      observed = seen[lane];
      error = int'(observed.i) - int'(expected.lane[lane].i);
      if (error < 0) error = -error;
      if (int'(observed.q) - int'(expected.lane[lane].q) > error)
        error = int'(observed.q) - int'(expected.lane[lane].q);
      if (int'(expected.lane[lane].q) - int'(observed.q) > error)
        error = int'(expected.lane[lane].q) - int'(observed.q);
      if ($isunknown(seen[lane])) error = 65536;
      current[p].lanes++;
      if (error != 0) current[p].wrong++;
      if (error > current[p].largest) current[p].largest = error;
    end
  endfunction
endclass

// Carrier writes while the commit is armed, each restarting the pulse build
// of its path. Both paths run carrier 0 at 122.88 MS/s and carrier 1 at
// 61.44 MS/s with both CFR stages on and the clipper off, with a frame of
// 4,096 cycles and one window. After the first commit a directed round
// repeats the reported case on path 0: the arm in cycle w, a CAR_CFG write
// of carrier 0 from gain 0x4000 to 0x2800 in w + 12 and a CAR_NCO write of
// carrier 1 in w + 13. Thirteen drawn rounds follow, one chain each. Twice
// over, each restart-count bin is taken once at the next boundary and once
// deferred, by a last write 1 to 554 cycles before the decision, after
// which a second chain restarts the build in the frame that follows. One
// more round ends with both carriers of path 0 at gain zero, so that the
// round after it builds after a build with D = 0. Every DAC sample is
// compared with the model, and every epoch must have had a window checked.
class dr_tx_build_restart_test extends dr_tx_test_base;

  localparam int unsigned CELLS = 6;
  localparam int unsigned PASSES = 2;
  localparam int unsigned DRAWN_ROUNDS = CELLS * PASSES + 1;
  localparam int unsigned STATUS_AT = 300;

  typedef struct {
    longint    effect;
    bit [17:0] address;
    bit [31:0] data;
    string     what;
  } request_t;

  dr_restart_listener        windows;
  dr_rand_path               cfgs            [           $];
  bit                 [31:0] car_cfg         [DR_MAX_PATHS] [DR_MAX_CARRIERS];
  longint                    post_lead;
  int unsigned               commits;
  int unsigned               rounds;
  int unsigned               chains;
  int unsigned               restarts;
  int unsigned               deferred_rounds;

  covergroup cg_restart with function sample (
      int writes, int phase, bit led_by_arm, bit deferred, bit after_failure
  );
    cp_restarts: coverpoint writes {
      bins two = {2}; bins three_four = {[3 : 4]}; bins five_six = {[5 : 6]};
    }
    cp_phase: coverpoint phase iff (led_by_arm) {
      bins early = {dr_rand_restart_chain::PHASE_EARLY};
      bins first_write = {dr_rand_restart_chain::PHASE_FIRST_WRITE};
      bins writing = {dr_rand_restart_chain::PHASE_WRITING};
      bins last_write = {dr_rand_restart_chain::PHASE_LAST_WRITE};
    }
    cp_deferred: coverpoint deferred;
    cp_after_failure: coverpoint after_failure;
    x_restarts_deferred: cross cp_restarts, cp_deferred;
  endgroup

  covergroup cg_restart_gap with function sample (int gap, bit nco);
    cp_gap: coverpoint gap {bins back_to_back = {1}; bins few = {[2 : 4]}; bins apart = {[5 : 40]};}
    cp_kind: coverpoint nco {bins car_cfg = {0}; bins car_nco = {1};}
  endgroup

  function new();
    frame_length = 4096;
    cycle_limit = 130_000;
    cg_restart = new();
    cg_restart_gap = new();
  endfunction

  virtual function dr_tx_listener make_listener();
    windows = new(model, scoreboard, env.paths);
    return windows;
  endfunction

  // Configuration

  function dr_rand_path draw_restart_path(int p, bit reported);
    dr_rand_path cfg;
    cfg = new_path_cfg(p);
    cfg.carrier_gain_low = 16'h2000;
    cfg.carrier_gain_high = 16'h4000;
    cfg.require(cfg.randomize() with {
                enable == 1;
                carrier_enable == 4'b0011;
                rate[0] == DR_RATE_122M88;
                rate[1] == DR_RATE_61M44;
                cfr_stages == 2;
                threshold[0] inside {[7000 : 9500]};
                threshold[1] inside {[6500 : 9000]};
                clip == 0;
                dpd_enable == 0;
                sync_enable == 0;
                tx_gain == 16'h4000;
                backoff_gain == 16'h1000;
                reported -> threshold[0] == 9000 && threshold[1] == 8000;
                reported -> half_window[0] == 16 && half_window[1] == 20;
                });

    // The reported gains. The carriers drew theirs in post_randomize.
    if (reported) begin
      cfg.carriers[0].gain = 16'h4000;
      cfg.carriers[1].gain = 16'h3000;
    end
    return cfg;
  endfunction

  // One window per frame, most of the frame long
  function dr_rand_tdd draw_restart_table();
    dr_rand_tdd tdd;
    longint frame_cycles;
    tdd = new();
    frame_cycles = frame_length;
    tdd.require(tdd.randomize() with {
                frame_length == frame_cycles;
                period == frame_cycles;
                ramp_log2 inside {[0 : 4]};
                window_enable[0] == 1;
                window_start[0] inside {[16 : 400]};
                window_stop[0] inside {[3600 : 4080]};
                window_enable[1] == 0;
                window_enable[2] == 0;
                window_enable[3] == 0;
                });
    return tdd;
  endfunction

  // Writes

  // Posts each request so that it takes effect at the end of its cycle,
  // back to back where the cycles follow each other, then checks that each
  // did
  task post_requests(request_t requests[$]);
    dr_axil_item items[$];
    foreach (requests[i]) begin
      wait_until(requests[i].effect - 1 - post_lead);
      check(longint'(env.sys.cycle) == requests[i].effect - 1 - post_lead, $sformatf(
            "%s posted at %0d, late for cycle %0d",
            requests[i].what,
            env.sys.cycle,
            requests[i].effect
            ));
      items.push_back(env.axil.post_write(requests[i].address, requests[i].data));
    end
    foreach (items[i]) begin
      env.axil.wait_done(items[i]);
      check(items[i].resp == OKAY, $sformatf("%s answered %0d", requests[i].what, items[i].resp));
      check(
          longint'(items[i].addr_cycle) + 1 == requests[i].effect &&
                items[i].data_cycle == items[i].addr_cycle,
          $sformatf(
          "%s took effect at %0d, aimed at %0d",
          requests[i].what,
          items[i].addr_cycle + 1,
          requests[i].effect
          ));
    end
  endtask

  // The carrier writes of a chain from its first request in cycle first
  function void add_chain(ref request_t requests[$], dr_rand_restart_chain chain, longint first);
    longint effect;
    effect = first;
    for (int i = 0; i < chain.count; i++) begin
      request_t request;
      int p;
      int c;
      p = int'(chain.path[i]);
      c = int'(chain.carrier[i]);
      effect += chain.gap[i];
      request.effect = effect;
      if (chain.nco[i]) begin
        request.address = reg_addr("CAR_NCO", p, c);
        request.data = chain.step(i);
      end else begin
        car_cfg[p][c][31:16] = chain.gain[i];
        request.address = reg_addr("CAR_CFG", p, c);
        request.data = car_cfg[p][c];
      end
      request.what = $sformatf(
          "restart %0d of chain %0d (path %0d %s[%0d])",
          i,
          chains,
          p,
          chain.nco[i] ? "CAR_NCO" : "CAR_CFG",
          c
      );
      requests.push_back(request);
      restarts++;
      if (i > 0) cg_restart_gap.sample(int'(chain.gap[i]), chain.nco[i]);
    end
    chains++;
  endfunction

  // New CFR settings for a drawn round, before its arm
  task draw_cfr_settings();
    for (int p = 0; p < env.paths; p++) begin
      dr_rand_path cfg;
      cfg = new_path_cfg(p);
      cfg.require(cfg.randomize() with {
                  threshold[0] inside {[7000 : 9500]};
                  threshold[1] inside {[6500 : 9000]};
                  });
      info($sformatf(
           "path %0d: thresholds %0d and %0d, half windows %0d and %0d",
           p,
           cfg.threshold[0],
           cfg.threshold[1],
           cfg.half_window[0],
           cfg.half_window[1]
           ));
      reg_write("CFR1_CFG", cfg.cfr_word(0), p);
      reg_write("CFR2_CFG", cfg.cfr_word(1), p);
    end
  endtask

  // One round from frame k: a chain led by the arm, taken at the next
  // boundary, or deferred and restarted again by a second chain in the
  // frame after. Returns the frame of the next round.
  task run_round(int k, dr_rand_restart_chain chain, bit after_failure, output int next);
    request_t requests[$];
    request_t arm;
    longint decision;
    longint arm_cycle;
    int unsigned applied;
    int unsigned decided;

    decision = boundary_before(k + 1);
    if (chain.deferred) arm_cycle = decision - longint'(chain.lead) - longint'(chain.span());
    else arm_cycle = strobe_cycle(k) + longint'(chain.offset);
    info($sformatf(
         "round %0d from frame %0d makes epoch %0d, arm in cycle %0d, decision in %0d",
         rounds,
         k,
         commits + 1,
         arm_cycle,
         decision
         ));
    chain.print();
    check(chain.obeys(), $sformatf("round %0d: the chain breaks its constraints", rounds));
    arm.effect = arm_cycle;
    arm.address = reg_addr("CTRL");
    arm.data = 32'h1 << dr_reg_map::CTRL_COMMIT_ARM;
    arm.what = $sformatf("arm of chain %0d", chains);
    requests.push_back(arm);
    add_chain(requests, chain, arm_cycle);
    cg_restart.sample(int'(chain.count), int'(chain.phase), 1, chain.deferred, after_failure);

    if (chain.deferred) begin
      dr_rand_restart_chain follow;
      follow = new("follow-up chain");
      follow.paths = env.paths;
      follow.follow_up = 1;
      follow.require(follow.randomize());
      follow.print();
      check(follow.obeys(), $sformatf("round %0d: the follow-up breaks its constraints", rounds));
      add_chain(requests, follow, decision);
      cg_restart.sample(int'(follow.count), 0, 0, 0, 1);
    end

    applied = model.tdd.commits_applied;
    decided = model.tdd.decisions.size();
    post_requests(requests);

    // Applied once, at the strobe after the decision that took it
    if (chain.deferred) k++;
    wait_until(strobe_cycle(k + 1) + STATUS_AT);
    commits++;
    check(model.tdd.commits_applied == applied + 1, $sformatf(
          "round %0d: the model applied %0d commits, expected one",
          rounds,
          model.tdd.commits_applied - applied
          ));
    if (chain.deferred) begin
      deferred_rounds++;
      check(
          model.tdd.decisions.size() == decided + 2 && model.tdd.decisions[$-1].deferred &&
                model.tdd.decisions[$-1].cycle == decision && model.tdd.decisions[$].taken &&
                model.tdd.decisions[$].cycle == decision + frame_length,
          $sformatf(
          "round %0d: the model did not defer the commit at %0d and take it a frame later",
          rounds,
          decision
          ));
    end else begin
      check(
          model.tdd.decisions.size() == decided + 1 && model.tdd.decisions[$].taken &&
                model.tdd.decisions[$].cycle == decision,
          $sformatf("round %0d: the model did not take the commit at %0d", rounds, decision));
    end
    check_events(chain.deferred, 0, $sformatf("round %0d", rounds));
    for (int p = 0; p < env.paths; p++) check_path_status(p);
    rounds++;
    next = k + 1;
  endtask

  // Run

  virtual task run();
    dr_rand_restart_chain chain;
    int k;
    int cells[$];
    int phases[$];
    int zero_round;
    int longest;

    env.axil.max_valid_delay = 0;
    env.axil.ready_percent   = 100;
    apply_tdd(draw_restart_table());
    for (int p = 0; p < env.paths; p++) begin
      cfgs.push_back(draw_restart_path(p, p == 0));
      apply_path(p, cfgs[p]);
      fill_sources(p, cfgs[p]);
      for (int c = 0; c < env.carriers; c++)
      car_cfg[p][c] = {
        cfgs[p].carriers[c].gain, 13'd0, 2'(cfgs[p].carriers[c].rate), cfgs[p].carriers[c].enable
      };
    end
    write_path_enables(cfgs);

    // Cycles from posting a write to its handshake on a quiet bus
    begin
      dr_axil_item item;
      longint posted;
      @(posedge env.sys.clk);
      posted = env.sys.cycle;
      item   = env.axil.post_write(reg_addr("IRQ_ENABLE"), 0);
      env.axil.wait_done(item);
      post_lead = longint'(item.addr_cycle) - posted;
    end

    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();
    commits = 1;
    wait_until(strobe_cycle(1) + STATUS_AT);
    check(model.tdd.commits_applied == 1, "the first commit was not applied");
    check_events(0, 0, "after the first commit");

    // The reported case
    chain = new("reported chain");
    chain.paths = env.paths;
    chain.require(chain.randomize() with {
                  count == 2;
                  gap[0] == 12;
                  gap[1] == 1;
                  path[0] == 0;
                  carrier[0] == 0;
                  nco[0] == 0;
                  gain[0] == 16'h2800;
                  path[1] == 0;
                  carrier[1] == 1;
                  nco[1] == 1;
                  deferred == 0;
                  zero_gains == 0;
                  dip == 0;
                  phase == dr_rand_restart_chain::PHASE_EARLY;
                  });
    run_round(1, chain, 0, k);

    // Drawn rounds. Cells 0 to 5 give each restart-count bin once taken at
    // the next boundary and once deferred, and the zero-gain round goes
    // before one of them. Each build phase is drawn at least once, and the
    // rest favour restarts before the first tap write.
    for (int pass = 0; pass < PASSES; pass++) begin
      int order[$];
      for (int index = 0; index < CELLS; index++) order.push_back(index);
      order.shuffle();
      cells = {cells, order};
    end
    zero_round = $urandom_range(CELLS * PASSES - 1, 0);
    cells.insert(zero_round, -1);
    for (int phase = 0; phase < 4; phase++) phases.push_back(phase);
    for (int extra = 4; extra < DRAWN_ROUNDS; extra++) begin
      int pick;
      pick = $urandom_range(5, 0);
      phases.push_back(pick > 3 ? 0 : pick);
    end
    phases.shuffle();
    longest = -1;
    foreach (cells[r]) if (cells[r] == 2 && longest < 0) longest = r;

    foreach (cells[r]) begin
      int low;
      int high;
      bit defer;
      bit zero;
      bit spread;
      dr_rand_restart_chain::phase_e wanted_phase;
      zero = cells[r] < 0;
      wanted_phase = dr_rand_restart_chain::phase_e'(phases[r]);
      defer = !zero && cells[r] >= 3;
      low = zero ? 2 : (cells[r] % 3 == 0) ? 2 : (cells[r] % 3 == 1) ? 3 : 5;
      high = zero ? 6 : (cells[r] % 3 == 0) ? 2 : (cells[r] % 3 == 1) ? 4 : 6;
      spread = r == longest;
      wait_until(strobe_cycle(k) + STATUS_AT + 20);
      draw_cfr_settings();
      chain = new($sformatf("chain of round %0d", rounds));
      chain.paths = env.paths;
      chain.restore = r > 0 && cells[r-1] < 0;
      chain.require(chain.randomize() with {
                    count inside {[low : high]};
                    deferred == defer;
                    zero_gains == zero;
                    phase == wanted_phase;
                    spread -> spacing[1] < 5 && spacing[2] inside {[5 : 7]} && spacing[3] >= 8;
                    });
      run_round(k, chain, r > 0 && cells[r-1] < 0, k);
    end

    // The last epoch's window reaches the DAC
    wait_until(strobe_cycle(k + 1) + 8);
  endtask

  virtual function void final_check();
    int checked;
    int differing;
    int windows_of[DR_MAX_PATHS][int];
    longint lanes_of[DR_MAX_PATHS][int];
    longint wrong_of[DR_MAX_PATHS][int];
    int largest_of[DR_MAX_PATHS][int];

    super.final_check();
    windows.flush();
    foreach (windows.segments[i]) begin
      dr_restart_listener::segment_t segment;
      int p;
      int e;
      segment = windows.segments[i];
      if (segment.lanes == 0) continue;
      p = segment.path;
      e = segment.epoch;
      checked++;
      if (segment.wrong != 0) differing++;
      if (!windows_of[p].exists(e)) begin
        windows_of[p][e] = 0;
        lanes_of[p][e]   = 0;
        wrong_of[p][e]   = 0;
        largest_of[p][e] = 0;
      end
      windows_of[p][e]++;
      lanes_of[p][e] += segment.lanes;
      wrong_of[p][e] += segment.wrong;
      if (segment.largest > largest_of[p][e]) largest_of[p][e] = segment.largest;
    end
    for (int p = 0; p < env.paths; p++)
    for (int e = 0; e <= windows.epoch[p]; e++)
    if (windows_of[p].exists(e))
      info($sformatf(
           "path %0d epoch %0d: %0d window parts, %0d lane samples, %0d differ, by up to %0d LSB",
           p,
           e,
           windows_of[p][e],
           lanes_of[p][e],
           wrong_of[p][e],
           largest_of[p][e]
           ));
    info($sformatf(
         "commits %0d in %0d rounds (%0d deferred), chains %0d, carrier writes while armed %0d",
         commits,
         rounds,
         deferred_rounds,
         chains,
         restarts
         ));
    info($sformatf("window parts checked %0d, with a difference %0d", checked, differing));

    check(checked > 0, "no TX window was checked");
    check(rounds == DRAWN_ROUNDS + 1, $sformatf(
          "only %0d of %0d rounds ran", rounds, DRAWN_ROUNDS + 1));
    check(model.tdd.commits_applied == commits, $sformatf(
          "the model applied %0d commits, the test made %0d", model.tdd.commits_applied, commits));

    // Every epoch reached the DAC with a window on path 0, and had peaks
    // there while its pulse was valid
    check(windows.epoch[0] == int'(commits), $sformatf(
          "path 0 saw %0d epochs at the DAC, expected %0d", windows.epoch[0], commits));
    for (int e = 1; e <= windows.epoch[0]; e++) begin
      check(windows_of[0].exists(e), $sformatf("no window of epoch %0d was checked on path 0", e));
      if (e >= 2 && e < windows.epoch[0] && windows.valid_at_epoch[0][e-1])
        check(windows.peaks_at_epoch[0][e] > windows.peaks_at_epoch[0][e-1], $sformatf(
              "path 0 had no CFR peak in epoch %0d, so its pulse was not played", e));
    end
  endfunction

endclass
