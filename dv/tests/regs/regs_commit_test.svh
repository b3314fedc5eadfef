// Shadow commit at the frame strobe, held writes, deferred and late arms
class regs_commit_test extends dr_regs_test_base;
  localparam longint unsigned FRAME = 2048;
  localparam longint unsigned FRAME_NEXT = 3072;

  local bit epoch;

  virtual task run();
    full_rate();
    first_commit();
    held_writes();
    frame_length_change();
    deferred_arm();
    late_arm();
  endtask

  local function bit [17:0] status_addr();
    return reg_addr("STATUS");
  endfunction

  local function bit [17:0] irq_addr();
    return reg_addr("IRQ_STATUS");
  endfunction

  // Reads STATUS, or IRQ_STATUS, in every cycle from edge first on. One
  // register per probe, so that the probe sees the apply cycle itself.
  local task probe_status(longint unsigned first, int unsigned count, output dr_axil_item items[$],
                          input bit irq_register = 0);
    bit [17:0] addrs[$];
    addrs.push_back(irq_register ? irq_addr() : status_addr());
    wait_until(first);
    probe_reads(addrs, count, items);
  endtask

  // The commit applied in cycle apply: COMMIT_ARMED, COMMIT_TAKEN and EPOCH
  // change in that cycle, COMMIT_APPLIED reads 1 from it
  local function void check_apply(const ref dr_axil_item items[$], input longint unsigned apply);
    int unsigned before_count;
    int unsigned after_count;
    if ($test$plusargs("PROBE_DUMP"))
      foreach (items[i])
      info($sformatf(
           "read 0x%05h sampled in cycle %0d: 0x%08h",
           items[i].addr,
           items[i].addr_cycle + 1,
           items[i].data
           ));
    foreach (items[i]) begin
      longint unsigned sampled = items[i].addr_cycle + 1;
      bit after = sampled >= apply;
      string what = $sformatf("read sampled in cycle %0d, commit applied in %0d", sampled, apply);
      if (after) after_count++;
      else before_count++;
      if (items[i].addr == status_addr()) begin
        check_equal(items[i].data[dr_reg_map::STATUS_ARMED], !after, {"COMMIT_ARMED, ", what});
        if (after)
          check_equal(items[i].data[dr_reg_map::STATUS_TAKEN], 0, {"COMMIT_TAKEN, ", what});
        check_equal(items[i].data[dr_reg_map::STATUS_EPOCH], after ? !epoch : epoch, {
                    "EPOCH, ", what});
      end else begin
        check_equal(items[i].data[dr_reg_map::IRQ_COMMIT_APPLIED], after, {"COMMIT_APPLIED, ", what
                    });
      end
    end
    check(before_count != 0 && after_count != 0, $sformatf("probe missed the apply cycle %0d", apply
          ));
    epoch = !epoch;
  endfunction

  local task clear_events();
    reg_write("EVENT_STATUS", 32'hf);
    reg_write("IRQ_STATUS", 32'hffff_ffff);
    reg_check("EVENT_STATUS", 0);
    reg_check("IRQ_STATUS", 0, dr_reg_map::IRQ_TRANSMIT_BITS);
  endtask

  // Unsynchronized timer: decided at the first strobe, applied two cycles later
  local task first_commit();
    dr_axil_item items[$];
    longint unsigned strobe;
    dr_rand_tdd tdd;

    // Windows are drawn at random, nothing here depends on them
    tdd = new();
    tdd.require(tdd.randomize() with {
      frame_length == FRAME;
      period == FRAME;
    });
    set_tdd(tdd);
    set_reg("PATH_ENABLE", 32'h1);
    set_reg("PAIR_CTRL", 32'hf);
    check_pair_status(0);
    reg_check("STATUS", 0, 32'hf);
    arm_commit();
    reg_check("CTRL", 1);
    wait_builds_idle(50_000);
    reg_check("STATUS", 32'h1, 32'hf);

    env.strobe.start(FRAME, 200);
    strobe = env.strobe.next_block_strobe();
    probe_status(strobe - 10, 30, items);
    foreach (items[i]) begin
      longint unsigned sampled = items[i].addr_cycle + 1;
      if (items[i].addr == status_addr())
        check_equal(items[i].data[dr_reg_map::STATUS_SYNCED], sampled >= strobe + 1, $sformatf(
                    "SYNCHRONIZED sampled in cycle %0d, first strobe %0d", sampled, strobe));
    end
    check_apply(items, strobe + 2);
    model.commit_applied();
    reg_check("CTRL", 0);
    reg_check("EVENT_STATUS", 0);
    check_pair_status(1);
    clear_events();

    // Unpaired again from the next commit on
    set_reg("PAIR_CTRL", 32'h0);
  endtask

  // PATH_STATUS bit 8 of every path, with pair mode committed on every pair
  // that the build has or on none
  local task check_pair_status(bit committed);
    for (int p = 0; p < env.paths; p++)
      reg_check("PATH_STATUS", committed && p < (env.paths & ~1) ? 32'h100 : 32'h0, 32'h100, p);
  endtask

  // Shadow writes from the decision cycle on wait for the apply cycle
  local task held_writes();
    longint unsigned strobe = env.strobe.next_block_strobe();
    longint unsigned decision = strobe - DECISION_LEAD;
    longint unsigned apply = strobe + 1;
    dr_axil_item writes[$];
    dr_axil_item late_length;
    dr_axil_item taken_probe[$];
    dr_axil_item apply_probe[$];
    int unsigned held_count;

    arm_commit();
    wait_builds_idle(50_000);
    check(env.sys.cycle + 20 < decision, "builds finished too late for the held-write check");

    fork
      begin
        wait_until(decision - 5);
        for (int i = 0; i < 6; i++)
        writes.push_back(env.axil.post_write(reg_addr("WIN_STOP", 0, 3), 32'h100 + i));
        foreach (writes[i]) env.axil.wait_done(writes[i]);
      end
      begin
        wait_until(decision + 20);
        late_length = env.axil.post_write(reg_addr("TDD_FRAME_LENGTH"), FRAME_NEXT);
        env.axil.wait_done(late_length);
      end
      probe_status(decision - 4, 12, taken_probe);
      probe_status(strobe - 6, 16, apply_probe, 1);
    join

    // Around the decision only COMMIT_TAKEN moves
    foreach (taken_probe[i]) begin
      longint unsigned sampled = taken_probe[i].addr_cycle + 1;
      if (taken_probe[i].addr != status_addr()) continue;
      if (sampled <= decision)
        check_equal(taken_probe[i].data[dr_reg_map::STATUS_TAKEN], 0, $sformatf(
                    "COMMIT_TAKEN sampled in cycle %0d, decision in %0d", sampled, decision));
      else if (sampled >= decision + 2)
        check_equal(taken_probe[i].data[dr_reg_map::STATUS_TAKEN], 1, $sformatf(
                    "COMMIT_TAKEN sampled in cycle %0d, decision in %0d", sampled, decision));
      check_equal(taken_probe[i].data[dr_reg_map::STATUS_ARMED], 1,
                  "COMMIT_ARMED before the strobe");
    end
    check_apply(apply_probe, apply);
    model.commit_applied();

    // A write taking effect in cycle h + 1 before the decision is normal,
    // one taking effect in the decision cycle or later waits for the apply
    foreach (writes[i]) begin
      longint unsigned handshake = writes[i].addr_cycle;
      check_equal(writes[i].resp, OKAY, "held write response");
      if (handshake + 1 < decision) begin
        check_equal(writes[i].resp_cycle, handshake + 2, $sformatf(
                    "response of a write accepted in cycle %0d", handshake));
      end else begin
        held_count++;
        check(writes[i].resp_cycle > apply, $sformatf(
              "write accepted in cycle %0d answered in %0d, before the apply cycle %0d",
              handshake,
              writes[i].resp_cycle,
              apply
              ));
      end
      model.write(writes[i].addr, writes[i].data);
    end
    check(held_count != 0 && held_count != writes.size(),
          "held-write probe missed the decision cycle");
    check(late_length.resp_cycle > apply,
          "TDD_FRAME_LENGTH write inside the held span answered early");
    model.write(late_length.addr, late_length.data);
    reg_check("WIN_STOP", 32'h105, '1, 0, 3);
    reg_check("TDD_FRAME_LENGTH", FRAME_NEXT);
    clear_events();
  endtask

  // The held frame length belongs to the next commit: strobes keep the old
  // spacing without a mismatch, then the next commit moves the prediction
  local task frame_length_change();
    longint unsigned strobe = env.strobe.next_block_strobe();
    longint unsigned decision = strobe - DECISION_LEAD;
    dr_axil_item items[$];

    wait_until(strobe + 8);
    reg_check("EVENT_STATUS", 0);

    strobe   = env.strobe.next_block_strobe();
    decision = strobe - DECISION_LEAD;
    arm_commit();
    wait_builds_idle(50_000);
    wait_until(decision + 2);
    env.strobe.frame_length = FRAME_NEXT;
    probe_status(strobe - 6, 16, items);
    check_apply(items, strobe + 1);
    model.commit_applied();

    strobe = env.strobe.next_block_strobe();
    wait_until(strobe + 8);
    reg_check("EVENT_STATUS", 0);
    reg_check("STATUS", 32'h4, 32'h4);
    clear_events();
  endtask

  // Arm two to five cycles before the decision: the build that the arm
  // starts is busy for at least four cycles, so the commit is deferred
  local task deferred_arm();
    longint unsigned strobe = env.strobe.next_block_strobe();
    longint unsigned decision = strobe - DECISION_LEAD;
    dr_axil_item arm;
    dr_axil_item items[$];
    longint unsigned handshake;

    wait_until(decision - 6);
    arm = env.axil.post_write(reg_addr("CTRL"), 32'h1);
    env.axil.wait_done(arm);
    handshake = arm.addr_cycle;
    check(handshake + 5 >= decision && handshake + 2 <= decision, $sformatf(
          "arm accepted in cycle %0d, outside the deferral span before %0d", handshake, decision));
    wait_until(strobe + 8);
    reg_check("EVENT_STATUS", 32'h1 << dr_reg_map::EVENT_COMMIT_DEFERRED);
    reg_check("IRQ_STATUS", 32'h1 << dr_reg_map::IRQ_COMMIT_DEFERRED,
              dr_reg_map::IRQ_TRANSMIT_BITS);
    reg_check("STATUS", 32'h1, 32'h3);
    clear_events();

    strobe = env.strobe.next_block_strobe();
    probe_status(strobe - 6, 16, items, 1);
    check_apply(items, strobe + 1);
    model.commit_applied();
    reg_check("EVENT_STATUS", 0);
    clear_events();
  endtask

  // Arm in the decision cycle or after it: the commit waits a frame and
  // TABLE_LATE is set
  local task late_arm();
    longint unsigned strobe = env.strobe.next_block_strobe();
    longint unsigned decision = strobe - DECISION_LEAD;
    dr_axil_item arm;
    dr_axil_item items[$];

    wait_until(decision - 2);
    arm = env.axil.post_write(reg_addr("CTRL"), 32'h1);
    env.axil.wait_done(arm);
    check(
        arm.addr_cycle + 1 >= decision && arm.addr_cycle + 2 <= strobe, $sformatf(
        "arm accepted in cycle %0d, outside the late span of decision %0d", arm.addr_cycle, decision
        ));
    wait_until(strobe + 8);
    reg_check("EVENT_STATUS", 32'h1 << dr_reg_map::EVENT_TABLE_LATE);
    reg_check("IRQ_STATUS", 32'h1 << dr_reg_map::IRQ_TABLE_LATE, dr_reg_map::IRQ_TRANSMIT_BITS);
    reg_check("STATUS", 32'h1, 32'h3);
    clear_events();

    strobe = env.strobe.next_block_strobe();
    probe_status(strobe - 6, 16, items);
    check_apply(items, strobe + 1);
    model.commit_applied();
    reg_check("EVENT_STATUS", 0);
  endtask
endclass
