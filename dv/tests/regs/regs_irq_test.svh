// Interrupt status, enables, the irq level and a clear meeting a set
class regs_irq_test extends dr_regs_test_base;
  localparam longint unsigned FRAME = 2048;
  localparam int unsigned ROUNDS = 12;

  virtual task run();
    full_rate();
    synchronize();
    irq_level();
    clear_meets_set();
  endtask

  local task synchronize();
    set_reg("TDD_FRAME_LENGTH", FRAME);
    set_reg("TDD_PERIOD", FRAME);
    arm_commit();
    wait_builds_idle(50_000);
    env.strobe.start(FRAME, 100);
    wait_commit_applied(FRAME);
    model.commit_applied();
    check_irq_pin(32'h1 << dr_reg_map::IRQ_COMMIT_APPLIED, 0);
    reg_write("IRQ_STATUS", 32'hffff_ffff);
    reg_check("IRQ_STATUS", 0, dr_reg_map::IRQ_TRANSMIT_BITS);
  endtask

  // irq is the OR of the enabled status bits, checked a few cycles after the
  // registers settle
  local task check_irq_pin(bit [31:0] status_expected, bit [31:0] enable);
    bit [31:0] status;
    reg_read("IRQ_STATUS", status);
    check_equal(status & (dr_reg_map::IRQ_TRANSMIT_BITS), status_expected, "IRQ_STATUS");
    env.wait_cycles(4);
    check_equal(env.sys.irq, |(status & enable), $sformatf(
                "irq with status 0x%08h and enable 0x%08h", status, enable));
  endtask

  // A moved strobe sets strobe mismatch and strobe missing
  local task irq_level();
    bit [31:0] both = 32'h1 << dr_reg_map::IRQ_STROBE_MISMATCH |
        32'h1 << dr_reg_map::IRQ_STROBE_MISSING;
    longint unsigned strobe = env.strobe.next_block_strobe();

    reg_write("IRQ_ENABLE", 0);
    env.strobe.move_next(7);
    wait_until(strobe + 16);
    reg_check("EVENT_STATUS", 32'hc);
    check_irq_pin(both, 0);

    reg_write("IRQ_ENABLE", 32'h1 << dr_reg_map::IRQ_STROBE_MISMATCH);
    check_irq_pin(both, 32'h1 << dr_reg_map::IRQ_STROBE_MISMATCH);
    reg_write("IRQ_STATUS", 32'h1 << dr_reg_map::IRQ_STROBE_MISMATCH);
    check_irq_pin(32'h1 << dr_reg_map::IRQ_STROBE_MISSING,
                  32'h1 << dr_reg_map::IRQ_STROBE_MISMATCH);
    reg_write("IRQ_ENABLE", 32'h1 << dr_reg_map::IRQ_STROBE_MISSING);
    check_irq_pin(32'h1 << dr_reg_map::IRQ_STROBE_MISSING, 32'h1 << dr_reg_map::IRQ_STROBE_MISSING);
    reg_write("IRQ_STATUS", 32'h1 << dr_reg_map::IRQ_STROBE_MISSING);
    check_irq_pin(0, 32'h1 << dr_reg_map::IRQ_STROBE_MISSING);

    // The commit-applied bit drives irq as well
    reg_write("IRQ_ENABLE", dr_reg_map::IRQ_TRANSMIT_BITS);
    arm_commit();
    wait_builds_idle(50_000);
    wait_commit_applied(2 * FRAME);
    model.commit_applied();
    check_irq_pin(32'h1 << dr_reg_map::IRQ_COMMIT_APPLIED, dr_reg_map::IRQ_TRANSMIT_BITS);
    reg_write("IRQ_STATUS", 32'hffff_ffff);
    reg_write("EVENT_STATUS", 32'hf);
    check_irq_pin(0, dr_reg_map::IRQ_TRANSMIT_BITS);
    reg_write("IRQ_ENABLE", 0);
  endtask

  // A write of one taking effect in the cycle of the set leaves the bit set.
  // The mismatch sets its bits at the end of the strobe cycle M, and a write
  // accepted in cycle h takes effect at the end of h + 1, so the bit must
  // read 1 afterwards exactly when h + 1 <= M.
  local task clear_meets_set();
    int unsigned same_cycle[2];
    for (int round = 0; round < ROUNDS; round++) begin
      bit use_event = round % 2;
      string name = use_event ? "EVENT_STATUS" : "IRQ_STATUS";
      int unsigned bit_index = use_event ? dr_reg_map::EVENT_STROBE_MISMATCH :
          dr_reg_map::IRQ_STROBE_MISMATCH;
      longint unsigned mismatch;
      dr_axil_item clear;
      bit [31:0] value;
      bit expected;

      env.strobe.move_next(5);
      mismatch = env.strobe.next_block_strobe();
      wait_until(mismatch - 3 + (round / 2) % 3 - 1);
      clear = env.axil.post_write(reg_addr(name), 32'h1 << bit_index);
      env.axil.wait_done(clear);
      wait_until(mismatch + 8);
      reg_read(name, value);
      expected = clear.addr_cycle + 1 <= mismatch;
      if (clear.addr_cycle + 1 == mismatch) same_cycle[use_event]++;
      check_equal(value[bit_index], expected, $sformatf(
                  "%s bit %0d, clear accepted in cycle %0d, mismatch strobe in %0d",
                  name,
                  bit_index,
                  clear.addr_cycle,
                  mismatch
                  ));
      reg_write("EVENT_STATUS", 32'hf);
      reg_write("IRQ_STATUS", 32'hffff_ffff);
    end
    check(same_cycle[0] != 0, "no IRQ_STATUS clear landed in the cycle of its set");
    check(same_cycle[1] != 0, "no EVENT_STATUS clear landed in the cycle of its set");
  endtask
endclass
