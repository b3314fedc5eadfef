// Counters loaded just below the top and driven past it by events
class regs_saturation_test extends dr_regs_test_base;
  localparam longint unsigned FRAME = 8192;
  localparam longint unsigned PERIOD = 2048;
  localparam bit [31:0] NEAR_TOP = 32'hFFFF_FFFD;
  localparam bit [31:0] TOP = 32'hFFFF_FFFF;
  localparam bit [15:0] THRESHOLD = 16'd1500;
  localparam int AMPLITUDE = 4000;
  localparam bit [31:0] NCO_STEPS[4] = '{32'h0000_0000, 32'h0000_0000, 32'h1000_0000, 32'hF000_0000};
  localparam int unsigned PULL_PERIOD = 3;
  localparam int unsigned EVENT_CAPTURE_REJECTED = 6;

  // Events the witness counter must see after the load, so that the loaded
  // counter passes the top and then stays there through several more
  localparam int unsigned PAST_TOP = 16;
  localparam int unsigned ENGINE_PAST_TOP = 4;
  localparam longint unsigned ENGINE_CYCLES = 250_000;

  function new();
    cycle_limit = 600_000;
  endfunction

  virtual task run();
    bit [31:0] samples[$];

    // Paths 0 and 1 carry the same four carriers with one CFR stage, so
    // path 1 counts the same peaks as path 0. Carriers 0, 2 and 3 sit at
    // different frequencies so that peaks come often, and carrier 1 is the
    // one stopped for underflows. DPD is on for path 0 so that the loop can
    // visit it, and with the receiver off every capture is rejected.
    repeat (96) begin
      int i;
      int q;
      i = $urandom_range(2 * AMPLITUDE) - AMPLITUDE;
      q = $urandom_range(2 * AMPLITUDE) - AMPLITUDE;
      samples.push_back({16'(q), 16'(i)});
    end
    set_reg("TDD_FRAME_LENGTH", FRAME);
    set_reg("TDD_PERIOD", PERIOD);
    set_reg("WIN_START", 32'h8000_0000, 0, 0);
    set_reg("WIN_STOP", PERIOD - 128, 0, 0);
    set_reg("PATH_ENABLE", 32'h3);
    for (int p = 0; p < 2; p++) begin
      set_reg("PATH_CTRL", p == 0 ? 32'h3 : 32'h2, p);
      set_reg("CFR1_CFG", {10'd0, 6'd16, THRESHOLD}, p);
      set_reg("CLIP_CFG", 32'h7fff, p);
      set_reg("TX_GAIN", 32'h0000_4000, p);
      for (int c = 0; c < env.carriers; c++) begin
        set_reg("CAR_CFG", 32'h4000_0001, p, c);
        set_reg("CAR_NCO", NCO_STEPS[c], p, c);
        env.sources[p][c].set_samples(samples);
        env.sources[p][c].period = PULL_PERIOD;
        env.sources[p][c].lead   = 4;
      end
    end
    for (int p = 0; p < 2; p++) for (int c = 0; c < env.carriers; c++) env.sources[p][c].start();
    arm_commit();
    wait_builds_idle(50_000);
    env.strobe.start(FRAME, 50);
    wait_commit_applied(FRAME);
    model.commit_applied();
    full_rate();

    // Windows open from the frame after the one that applied the commit
    env.strobe.wait_strobe();
    env.wait_cycles(100);

    dropped_peaks();
    engine_events();
    underflows();
  endtask

  // Two reads in consecutive cycles. The first must find the counter at the
  // top, and the second sees only the events of the cycle between, at most
  // one per cycle.
  task check_top(string name, int path, int element);
    bit [17:0] addrs[$];
    dr_axil_item items[$];
    addrs = {reg_addr(name, path, element)};
    probe_reads(addrs, 2, items);
    check_equal(items[0].data, TOP, $sformatf("%s path %0d [%0d] past the top", name, path, element
                ));
    check(items[1].data <= items[1].addr_cycle - items[0].addr_cycle, $sformatf(
          "%s path %0d [%0d]: 0x%08h right after the clearing read in cycle %0d",
          name,
          path,
          element,
          items[1].data,
          items[0].addr_cycle
          ));
  endtask

  local task dropped_peaks();
    bit [31:0] witness;
    preset(dr_counter_preset_pkg::PRESET_CFR_DROPPED, NEAR_TOP);
    reg_read("CNT_CFR_DROPPED", witness, 1, 0);
    env.wait_cycles(8000);
    reg_read("CNT_CFR_DROPPED", witness, 1, 0);
    info($sformatf("stage 1 of path 1 dropped %0d peaks", witness));
    check(witness >= PAST_TOP, $sformatf(
          "path 1 dropped %0d peaks, too few to take path 0 past the top", witness));
    check_top("CNT_CFR_DROPPED", 0, 0);
  endtask

  // CNT_CAP_REJECT of path 0 counts at the same edge as CNT_EVENT[6]
  local task engine_events();
    bit [31:0] value;
    longint witness;
    longint unsigned deadline;
    reg_write("IRQ_ENABLE", 0);
    reg_write("CAP_LENGTH", 32'd10);
    reg_write("CAP_TRIGGER", 32'd16);
    reg_write("CAP_RETRIES", 32'd1);
    reg_write("SWITCH_SETTLE", 32'd16);
    reg_write("ADAPT_BRANCH", 32'h1, 0, 0);
    reg_write("ADAPT_ORDER", 32'h1, 0, 0);
    reg_write("ADAPT_CTRL", 32'h0000_0101);

    preset(dr_counter_preset_pkg::PRESET_CAP_REJECTED, NEAR_TOP);
    reg_read("CNT_CAP_REJECT", value, 0, 0);
    witness  = 0;
    deadline = env.sys.cycle + ENGINE_CYCLES;
    while (witness < ENGINE_PAST_TOP && env.sys.cycle < deadline) begin
      env.wait_cycles(1000);
      reg_read("CNT_CAP_REJECT", value, 0, 0);
      witness += value;
    end
    info($sformatf("%0d captures rejected after the load", witness));
    check(witness >= ENGINE_PAST_TOP, $sformatf(
          "%0d captures rejected within %0d cycles, too few to pass the top", witness, ENGINE_CYCLES
          ));
    check_top("CNT_EVENT", 0, EVENT_CAPTURE_REJECTED);

    reg_write("ADAPT_CTRL", 32'h0);
    deadline = env.sys.cycle + 4 * PERIOD;
    do begin
      env.wait_cycles(100);
      reg_read("ADAPT_STATUS", value);
    end while (value[0] && env.sys.cycle < deadline);
    check(!value[0], "loop still busy after the loop enable was cleared");
  endtask

  // Carrier 1 stops right after a strobe, so that every pull slot of it
  // underflows (one in three cycles) until the next strobe restarts it.
  // Each round reads the saturated counter and then three times in
  // consecutive cycles, and the three must add up to one. Rounds go on
  // until an underflow has fallen both in the cycle of the clearing read
  // and outside it.
  local task underflows();
    bit [17:0] addrs[$];
    dr_axil_item items[$];
    int kept;
    int missed;
    int rounds;

    env.strobe.wait_strobe();
    for (int p = 0; p < 2; p++) env.sources[p][1].stop();
    env.wait_cycles(100);
    addrs  = {reg_addr("CNT_UNDERFLOW", 0, 1)};
    kept   = 0;
    missed = 0;
    rounds = 0;
    while ((kept == 0 || missed == 0) && rounds < 12) begin
      int unsigned sum;
      preset(dr_counter_preset_pkg::PRESET_UNDERFLOW, NEAR_TOP);

      // The first round holds the top for a thousand events. Each round
      // starts its reads one cycle later in the pull period than the one
      // before.
      env.wait_cycles(rounds == 0 ? 3000 : 30);
      while (env.sys.cycle % PULL_PERIOD != rounds % PULL_PERIOD) @(posedge env.sys.clk);
      probe_reads(addrs, 4, items);
      for (int i = 1; i < items.size(); i++)
        check(items[i].addr_cycle == items[i-1].addr_cycle + 1, $sformatf(
              "underflow read %0d accepted in cycle %0d, the one before in %0d",
              i,
              items[i].addr_cycle,
              items[i-1].addr_cycle
              ));
      check_equal(items[0].data, TOP, $sformatf("CNT_UNDERFLOW past the top in round %0d", rounds));
      sum = items[1].data + items[2].data + items[3].data;
      check_equal(sum, 1, $sformatf(
                  "underflows seen by the three reads after the clearing read in round %0d", rounds));
      if (items[1].data == 1) kept++;
      else missed++;
      rounds++;
    end
    info($sformatf("%0d rounds, %0d with an underflow in the cycle of the clearing read", rounds,
                   kept));
    check(kept > 0 && missed > 0, $sformatf(
          "the clearing read met an underflow in %0d of %0d rounds", kept, rounds));
  endtask
endclass
