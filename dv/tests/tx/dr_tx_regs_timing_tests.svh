// Register timing against the model: build requests just before a commit
// decision, and clearing peak-meter reads in traffic

// A build request placed lead cycles before a decision
class dr_rand_near_request extends dr_rand_item;
  rand int unsigned lead;
  rand bit          carrier;
  rand int unsigned path;
  rand int unsigned carrier_index;

  int unsigned      paths          = 1;

  constraint c_lead {lead inside {[1 : 6]};}
  constraint c_target {
    path < paths;
    carrier_index < DR_MAX_CARRIERS;
  }

  function new(string name = "near request");
    super.new(name);
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: %s %0d cycles before the decision, path %0d carrier %0d",
        name,
        carrier ? "carrier write" : "arm",
        lead,
        path,
        carrier_index
    );
  endfunction
endclass

// Arms and carrier writes that take effect one to six cycles before the
// decision. Each must defer the commit to the next boundary, where it is
// taken with a valid pulse built from the new carrier settings, bit-exact
// at the DAC throughout.
class dr_tx_near_decision_test extends dr_tx_test_base;

  longint post_lead;
  int     deferred_cases;

  function new();
    frame_length = 4096;
    cycle_limit  = 160_000;
  endfunction

  // Posts a write so that it takes effect at the end of cycle effect
  task write_at(longint effect, bit [17:0] address, bit [31:0] data);
    dr_axil_item item;
    wait_until(effect - 1 - post_lead);
    item = env.axil.post_write(address, data);
    env.axil.wait_done(item);
    check(item.resp == OKAY, $sformatf("write 0x%05h answered %0d", address, item.resp));
    check(longint'(item.addr_cycle) + 1 == effect && item.data_cycle == item.addr_cycle, $sformatf(
          "write 0x%05h took effect at %0d, aimed at %0d", address, item.addr_cycle + 1, effect));
  endtask

  task run_case(int k, dr_rand_path cfgs[$], dr_rand_near_request request);
    longint decision;
    int unsigned applied;
    decision = boundary_before(k + 1);
    request.print();

    // New carrier settings for the commit, so a stale pulse would show
    wait_until(strobe_cycle(k) + 100);
    for (int p = 0; p < env.paths; p++)
      for (int c = 0; c < env.carriers; c++)
        apply_carrier(p, c, cfgs[p].carriers[c], (k / 2) % 2 == 1);
    if (request.carrier) begin
      arm_commit();
      write_at(decision - longint'(request.lead), reg_addr(
               "CAR_NCO", request.path, request.carrier_index),
               cfgs[request.path].carriers[request.carrier_index].retune_step() ^ 32'h0001_0000);
    end else begin
      write_at(decision - longint'(request.lead), reg_addr("CTRL"),
               32'h1 << dr_reg_map::CTRL_COMMIT_ARM);
    end
    applied = model.tdd.commits_applied;

    // Deferred at this boundary, taken at the next one
    wait_until(strobe_cycle(k + 1) + 100);
    check(model.tdd.commits_applied == applied, $sformatf(
          "lead %0d: model applied the commit at the near boundary", request.lead));
    check_events(1, 0, $sformatf("lead %0d", request.lead));
    wait_until(strobe_cycle(k + 2) + 100);
    check(model.tdd.commits_applied == applied + 1, $sformatf(
          "lead %0d: model did not apply the deferred commit", request.lead));
    check(
        model.tdd.decisions.size() >= 2 && model.tdd.decisions[$].taken &&
          model.tdd.decisions[$-1].deferred,
        $sformatf("lead %0d: model decisions do not end in a deferral and a take", request.lead));
    deferred_cases++;

    // The pulse is valid in every stage once the commit has been applied
    for (int p = 0; p < env.paths; p++) begin
      for (int s = 0; s < DR_CFR_STAGES; s++)
      check(model.path[p].stage[s].pulse_valid(), $sformatf(
            "lead %0d: model pulse of path %0d stage %0d not valid", request.lead, p, s));
      check_path_status(p);
    end
  endtask

  virtual task run();
    dr_rand_path cfgs[$];
    env.axil.max_valid_delay = 0;
    env.axil.ready_percent   = 100;
    apply_tdd(draw_table(frame_length / 2, 64, frame_length / 2 - 64, 3));
    for (int p = 0; p < env.paths; p++) begin
      cfgs.push_back(draw_path(p, 2, 16'd9000, 16'd10000, 16'd16000));
      apply_path(p, cfgs[p]);
      fill_sources(p, cfgs[p]);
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
    wait_until(strobe_cycle(1) + 50);
    check_events(0, 0, "after the first commit");

    // Every lead once with an arm and once with a carrier write
    for (int lead_wanted = 1; lead_wanted <= 6; lead_wanted++) begin
      for (int kind = 0; kind < 2; kind++) begin
        dr_rand_near_request request;
        request = new();
        request.paths = env.paths;
        request.require(
        request.randomize() with {
        lead == lead_wanted;
        carrier == (kind == 1);
        });
        run_case(1 + 2 * ((lead_wanted - 1) * 2 + kind), cfgs, request);
      end
    end
    check(deferred_cases == 12, $sformatf("only %0d near-decision cases ran", deferred_cases));
    for (int p = 0; p < env.paths; p++)
      check(model.path[p].stage[0].assigned > 0, $sformatf("path %0d: no peak in stage 1", p));
  endtask

endclass

// METER_PEAK read in traffic every few cycles. Each read must return the
// largest power from its predecessor's sample cycle up to the cycle before
// its own, so the samples on both sides of every read are checked.
class dr_tx_peak_clear_test extends dr_tx_test_base;

  localparam int unsigned READS = 400;

  function new();
    cycle_limit = 120_000;
  endfunction

  virtual task run();
    int unsigned compared;
    int unsigned nonzero;
    basic_table(frame_length, 256, frame_length - 256, 4);
    for (int p = 0; p < env.paths; p++) begin
      set_path_ctrl(p, 0, 0);
      random_carriers(p);
    end
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    // The first read clears what came before the record started
    for (int p = 0; p < env.paths; p++) model.path[p].txout.record_peaks = 1;
    wait_until(strobe_cycle(1) + 300);
    env.axil.ready_percent = 100;
    for (int p = 0; p < env.paths; p++) begin
      bit [31:0] value;
      dr_axil_item item;
      item = env.axil.post_read(reg_addr("METER_PEAK", p));
      env.axil.wait_done(item);
      void'(model.path[p].txout.peak_read_at(longint'(item.resp_cycle) - 1 - model.origin));
    end

    // Bursts of reads with random gaps, the data channel always ready, so a
    // read samples the meter in the cycle before its data is taken
    for (int burst = 0; burst < READS / 8; burst++) begin
      dr_axil_item items[$];
      int unsigned p;
      p = $urandom_range(env.paths - 1, 0);
      env.axil.max_valid_delay = burst % 4;
      repeat (8) items.push_back(env.axil.post_read(reg_addr("METER_PEAK", p)));
      foreach (items[i]) begin
        longint unsigned expected;
        env.axil.wait_done(items[i]);
        expected =
            model.path[p].txout.peak_read_at(longint'(items[i].resp_cycle) - 1 - model.origin);
        compared++;
        if (items[i].data != 0) nonzero++;
        if (longint'(items[i].data) != expected)
          dr_report::error($sformatf(
                           "METER_PEAK of path %0d sampled in cycle %0d reads %0d, model %0d",
                           p,
                           items[i].resp_cycle - 1,
                           items[i].data,
                           expected
                           ));
      end
      wait_until(longint'(env.sys.cycle) + $urandom_range(40, 1));
    end
    info($sformatf("METER_PEAK reads compared %0d, nonzero %0d", compared, nonzero));
    check(compared == READS, "not every peak read was compared");
    check(nonzero >= READS / 2, $sformatf("only %0d peak reads saw signal", nonzero));
    for (int p = 0; p < env.paths; p++) model.path[p].txout.record_peaks = 0;
  endtask

endclass
