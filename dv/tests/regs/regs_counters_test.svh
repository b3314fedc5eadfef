// Read-to-clear counters with increments in the cycle of the clearing read
class regs_counters_test extends dr_regs_test_base;
  localparam longint unsigned FRAME = 40_000;
  localparam int unsigned READS = 300;
  localparam int unsigned PULL_PERIOD = 3;

  virtual task run();
    bit [31:0] samples[$];

    // One 122.88 MS/s carrier on path 0
    repeat (96) samples.push_back($urandom() & 32'h0fff_0fff);
    set_reg("TDD_FRAME_LENGTH", FRAME);
    set_reg("TDD_PERIOD", FRAME);
    set_reg("PATH_ENABLE", 32'h1);
    set_reg("CAR_CFG", 32'h4000_0001, 0, 0);
    env.sources[0][0].set_samples(samples);
    env.sources[0][0].period = PULL_PERIOD;
    env.sources[0][0].lead   = 4;
    env.sources[0][0].start();
    arm_commit();
    wait_builds_idle(50_000);
    env.strobe.start(FRAME, 100);
    wait_commit_applied(FRAME);
    model.commit_applied();

    // A steady source never underflows, and the fill counts nothing
    env.wait_cycles(200);
    reg_check("CNT_UNDERFLOW", 0, '1, 0, 0);
    env.wait_cycles(1000);
    reg_check("CNT_UNDERFLOW", 0, '1, 0, 0);

    // Without a source every pull slot underflows
    env.sources[0][0].stop();
    env.wait_cycles(100);
    full_rate();
    back_to_back_reads();
    env.axil.max_valid_delay = 2;
    env.axil.ready_percent   = 40;
    stalled_reads();
  endtask

  // Reads in consecutive cycles see exactly one increment in every three
  local task back_to_back_reads();
    bit [17:0] addrs[$] = {reg_addr("CNT_UNDERFLOW", 0, 0)};
    dr_axil_item items[$];
    probe_reads(addrs, READS, items);
    for (int i = 1; i < items.size(); i++)
      check(items[i].addr_cycle == items[i-1].addr_cycle + 1, $sformatf(
            "counter read %0d accepted at %0d, previous at %0d",
            i,
            items[i].addr_cycle,
            items[i-1].addr_cycle
            ));
    for (int i = 1; i + PULL_PERIOD <= items.size(); i++) begin
      int unsigned sum = 0;
      for (int j = 0; j < PULL_PERIOD; j++) sum += items[i+j].data;
      check_equal(sum, 1, $sformatf("underflows seen by reads %0d to %0d", i, i + PULL_PERIOD - 1));
    end
  endtask

  // With stalls the reads still add up to one count per pull slot. A stalled
  // read samples somewhere between its address handshake and its response,
  // so the count is bounded from both ends.
  local task stalled_reads();
    bit [17:0] addrs[$] = {reg_addr("CNT_UNDERFLOW", 0, 0)};
    dr_axil_item items[$];
    longint unsigned total;
    longint signed low;
    longint signed high;
    dr_axil_item first;
    dr_axil_item last;

    probe_reads(addrs, READS / 3, items);
    for (int i = 1; i < items.size(); i++) total += items[i].data;
    first = items[0];
    last  = items[items.size()-1];
    low   = (longint'(last.addr_cycle + 1) - longint'(first.resp_cycle - 1)) / PULL_PERIOD - 1;
    high  = (longint'(last.resp_cycle - 1) - longint'(first.addr_cycle + 1)) / PULL_PERIOD + 1;
    check(longint'(total) >= low && longint'(total) <= high, $sformatf(
          "%0d underflows counted over %0d stalled reads, expected %0d to %0d",
          total,
          items.size(),
          low,
          high
          ));
  endtask
endclass
