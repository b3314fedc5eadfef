// Reset in mid-traffic and an access on every port right after it
class regs_reset_test extends dr_regs_test_base;
  localparam longint unsigned FRAME_LENGTH = 4000;

  local bit traffic_on;

  virtual task run();
    for (int round = 0; round < 3; round++) begin
      info($sformatf("round %0d", round));
      configure_path();
      run_round();
    end
  endtask

  // One carrier on path 0, windows closed, committed at the first strobe
  local task configure_path();
    bit [31:0] samples[$];
    repeat (64) samples.push_back($urandom());
    set_reg("PATH_ENABLE", 32'h1);
    set_reg("TDD_FRAME_LENGTH", FRAME_LENGTH);
    set_reg("TDD_PERIOD", FRAME_LENGTH);
    set_reg("CAR_CFG", 32'h4000_0001, 0, 0);
    set_reg("CAR_NCO", $urandom(), 0, 0);
    set_reg("TX_GAIN", 32'h2000_4000, 0);
    env.sources[0][0].set_samples(samples);
    env.sources[0][0].period = 3;
    env.sources[0][0].start();
    arm_commit();
    wait_builds_idle(50_000);
    env.strobe.start(FRAME_LENGTH, 40);
    wait_commit_applied(FRAME_LENGTH);
    model.commit_applied();
  endtask

  local task background_traffic();
    bit [17:0] plain[$];
    foreach (dr_reg_map::defs[i]) begin
      dr_reg_def_t def = dr_reg_map::defs[i];
      if (def.access == DR_ACCESS_RW &&
          def.name inside {"TX_GAIN", "CLIP_CFG", "METER_CFG", "LUT_ADDR"})
        for (int p = 0; p < env.paths; p++) plain.push_back(dr_reg_map::address(def.name, p));
    end
    while (traffic_on) begin
      bit [17:0] addr = plain[$urandom_range(plain.size()-1, 0)];
      dr_axil_item write_item = env.axil.post_write(addr, $urandom() & 32'h0000_0fff);
      dr_axil_item read_item = env.axil.post_read(dr_reg_map::address("ID"));
      env.axil.wait_done(write_item);
      env.axil.wait_done(read_item);
      if (!write_item.aborted) check_write(write_item.addr, write_item.data, write_item.resp);
      if (!read_item.aborted) check_read(read_item.addr, read_item.data, read_item.resp);
    end
  endtask

  local task run_round();
    dr_axil_item early_write;
    dr_axil_item early_read;
    longint unsigned beats;
    longint unsigned first_edge;
    bit [17:0] addrs[$];
    bit [31:0] data;

    env.axil.max_valid_delay = 1;
    env.axil.ready_percent = 80;
    traffic_on = 1;
    fork
      background_traffic();
    join_none
    env.wait_cycles($urandom_range(600, 100));

    // Reset at a random point with traffic on every port
    env.reset_assert();
    info($sformatf("reset asserted at %0t after edge %0d", $realtime, env.sys.cycle));
    traffic_on = 0;
    env.dac_monitor.keep[0] = 0;
    env.wait_cycles(2);
    early_write = env.axil.post_write(reg_addr("CLIP_CFG", 0), 32'h0000_1234);
    early_read  = env.axil.post_read(reg_addr("ID"));
    env.wait_cycles($urandom_range(6, 1));
    env.reset_release();
    @(posedge env.sys.clk);
    first_edge = env.reset_checker.last_release + dr_reset_checker::RELEASE_EDGES;
    model.reset();
    env.dac_monitor.clear(0);
    env.dac_monitor.keep[0] = 1;
    beats = env.carrier_monitor.beats;

    // Transfers offered through reset complete normally
    env.axil.wait_done(early_write);
    env.axil.wait_done(early_read);
    check(!early_write.aborted && !early_read.aborted, "transfer offered in reset was aborted");
    check_write(early_write.addr, early_write.data, early_write.resp);
    check_read(early_read.addr, early_read.data, early_read.resp);
    check(early_write.addr_cycle == first_edge && early_read.addr_cycle == first_edge,
          "transfer offered through reset not accepted in the first cycle with the ports ready");
    info($sformatf(
         "reset released at edge %0d, write accepted at %0d, read at %0d",
         env.reset_checker.last_release,
         early_write.addr_cycle,
         early_read.addr_cycle
         ));
    env.axil.wait_idle();

    // Every register is back at its reset value
    all_addresses(addrs);
    foreach (addrs[i]) checked_read(addrs[i], data);

    // Carriers are disabled again, the DAC is valid and silent
    env.wait_cycles(200);
    check(env.carrier_monitor.beats == beats, "carrier beat accepted after reset without a commit");
    // dac_valid rises in the first cycle in which the ports may accept, and
    // stays high
    begin
      longint unsigned rise = 0;
      foreach (env.dac_monitor.record[0][i]) begin
        dr_dac_sample_t sample = env.dac_monitor.record[0][i];
        if (sample.cycle < first_edge) continue;
        if (rise == 0 && sample.valid === 1'b1) rise = sample.cycle;
        if (rise != 0 && sample.valid !== 1'b1)
          dr_report::error($sformatf(
                           "dac_valid[0] low at edge %0d after rising at %0d", sample.cycle, rise));
        if (sample.valid === 1'b1 && sample.data !== '0)
          dr_report::error(
              $sformatf(
              "dac_data[0] 0x%016h at edge %0d before any commit", sample.data, sample.cycle));
      end
      check(rise == first_edge, $sformatf(
            "dac_valid[0] rose at edge %0d, ports ready from edge %0d", rise, first_edge));
      info($sformatf("dac_valid[0] rose at edge %0d, ports ready from edge %0d", rise, first_edge));
    end
    env.dac_monitor.keep[0] = 0;
    env.dac_monitor.clear(0);
    env.sources[0][0].stop();
    env.strobe.stop();
  endtask
endclass
