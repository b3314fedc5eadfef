// Writes with byte strobes low answer SLVERR and change nothing
class regs_strobes_test extends dr_regs_test_base;
  localparam longint unsigned FRAME = 2048;
  localparam bit [3:0] FULL = 4'hf;

  virtual task run();
    full_rate();
    shadow_registers();
    commit_arm();
    read_only();
    refused_flags();
    actuator_pulses();
    interrupt_status();
    engine_registers();
    queued_writes();
  endtask

  // Every strobe pattern with at least one bit low, in turn
  local task partial_writes(string name, bit [31:0] data, int path = 0, int element = 0);
    for (int strobes = 0; strobes < FULL; strobes++) begin
      dr_axil_item item = env.axil.post_write(reg_addr(name, path, element), data, 4'(strobes));
      env.axil.wait_done(item);
      if (item.resp != SLVERR)
        dr_report::error($sformatf(
                         "%s path %0d [%0d] with wstrb 0x%0h: response %s, expected SLVERR",
                         name,
                         path,
                         element,
                         strobes,
                         resp_name(
                             item.resp
                         )
                         ));
    end
  endtask

  // Partial writes of the complement leave a RW register alone, then a full
  // write takes
  local task read_write_register(string name, bit [31:0] value, int path = 0, int element = 0);
    bit [31:0] fields = dr_reg_map::get(name).fields;
    reg_write(name, value, path, element);
    partial_writes(name, ~value, path, element);
    reg_check(name, value, fields, path, element);
    reg_write(name, ~value, path, element);
    reg_check(name, ~value, fields, path, element);
    reg_write(name, 0, path, element);
  endtask

  local task shadow_registers();
    read_write_register("TDD_FRAME_LENGTH", 32'h0012_3456);
    read_write_register("CAR_CFG", 32'h5a5a_0003, env.paths - 1, 2);
    read_write_register("TX_GAIN", 32'h00ff_ff00, 0);
    read_write_register("IRQ_ENABLE", 32'h0000_0a5a);
    read_write_register("LUT_ADDR", 32'h0000_0255, 0);
  endtask

  // A partial CTRL write must not arm the commit
  local task commit_arm();
    partial_writes("CTRL", 32'h1 << dr_reg_map::CTRL_COMMIT_ARM);
    reg_check("CTRL", 0, 32'h1 << dr_reg_map::CTRL_COMMIT_ARM);
    reg_check("STATUS", 0, 32'h1 << dr_reg_map::STATUS_ARMED);
  endtask

  // A read-only register answers OKAY to a full write only
  local task read_only();
    partial_writes("ID", 32'h0);
    reg_check("ID", dr_reg_map::ID_VALUE);
    reg_write("ID", 32'h0);
    reg_check("ID", dr_reg_map::ID_VALUE);
  endtask

  // A full LUT_DATA write aimed at the active bank 0 is refused and sets
  // DPD_REFUSED bit 0, which partial writes must not clear
  local task refused_flags();
    bit [31:0] refused_lut = 32'h1 << dr_reg_map::REFUSED_LUT;
    reg_write("LUT_ADDR", 32'h0000_0000, 0);
    reg_write("LUT_DATA", 32'h0000_4000, 0, 0, SLVERR);
    reg_check("DPD_REFUSED", refused_lut, 32'h7, 0);
    partial_writes("DPD_REFUSED", 32'h7, 0);
    reg_check("DPD_REFUSED", refused_lut, 32'h7, 0);
    reg_write("DPD_REFUSED", 32'h7, 0);
    reg_check("DPD_REFUSED", 0, 32'h7, 0);

    // A partial LUT_DATA write reaching the actuator would be refused here
    reg_write("LUT_ADDR", 32'h0000_0000, 0);
    partial_writes("LUT_DATA", 32'h0000_4000, 0);
    reg_check("DPD_REFUSED", 0, 32'h7, 0);
    reg_check("LUT_ADDR", 32'h0000_0000, '1, 0);
  endtask

  // LUT_DATA, STRUCT_WRITE and DPD_COMMIT on bank 1 of path 0. Their effects
  // show in LUT_ADDR and PATH_STATUS.
  local task actuator_pulses();
    bit [31:0] bank_one = 32'h1 << 12;
    reg_write("LUT_ADDR", bank_one | 32'd5, 0);
    partial_writes("LUT_DATA", 32'h0000_4000, 0);
    reg_check("LUT_ADDR", bank_one | 32'd5, '1, 0);
    reg_write("LUT_DATA", 32'h0000_4000, 0);
    reg_check("LUT_ADDR", bank_one | 32'd6, '1, 0);

    partial_writes("STRUCT_WRITE", 32'h0000_0100, 0);
    reg_check("PATH_STATUS", 32'h0, 32'h0000_0007, 0);
    reg_write("STRUCT_WRITE", 32'h0000_0100, 0);
    reg_check("PATH_STATUS", 32'h0000_0004, 32'h0000_0007, 0);

    partial_writes("DPD_COMMIT", 32'h0000_0001, 0);
    reg_check("PATH_STATUS", 32'h0000_0004, 32'h0000_0007, 0);
    reg_write("DPD_COMMIT", 32'h0000_0001, 0);
    reg_check("PATH_STATUS", 32'h0000_0005, 32'h0000_0007, 0);
    reg_check("DPD_REFUSED", 0, 32'h7, 0);
  endtask

  // The commit-applied bit of IRQ_STATUS survives partial writes of ones
  local task interrupt_status();
    bit [31:0] applied = 32'h1 << dr_reg_map::IRQ_COMMIT_APPLIED;
    set_reg("TDD_FRAME_LENGTH", FRAME);
    set_reg("TDD_PERIOD", FRAME);
    arm_commit();
    wait_builds_idle(50_000);
    env.strobe.start(FRAME, 100);
    wait_commit_applied(FRAME);
    model.commit_applied();
    reg_check("IRQ_STATUS", applied, applied);
    partial_writes("IRQ_STATUS", 32'hffff_ffff);
    reg_check("IRQ_STATUS", applied, applied);
    reg_write("IRQ_STATUS", applied);
    reg_check("IRQ_STATUS", 0, applied);
    env.strobe.stop();
  endtask

  local task engine_registers();
    read_write_register("ADAPT_STEP", 32'h3c23_d70a);
    read_write_register("CAP_TRIGGER", 32'h0015_a5a5);
    read_write_register("ADAPT_BRANCH", 32'h0000_0033, env.paths - 1);
  endtask

  // A partial write queued between full writes drops out of the stream
  // without disturbing the writes around it
  local task queued_writes();
    dr_axil_item items[$];
    bit [17:0] first = reg_addr("CLIP_CFG", 0);
    bit [17:0] second = reg_addr("CFR1_CFG", 0);
    bit [1:0] expected[$] = '{OKAY, SLVERR, OKAY, SLVERR, OKAY};

    items.push_back(env.axil.post_write(first, 32'h0000_1111));
    items.push_back(env.axil.post_write(first, 32'h0000_2222, 4'h1));
    items.push_back(env.axil.post_write(second, 32'h0010_3333));
    items.push_back(env.axil.post_write(second, 32'h0020_4444, 4'h3));
    items.push_back(env.axil.post_write(first, 32'h0000_5555));
    foreach (items[i]) env.axil.wait_done(items[i]);
    foreach (items[i])
      check(items[i].resp == expected[i], $sformatf(
            "queued write %0d: response %s, expected %s",
            i,
            resp_name(
                items[i].resp
            ),
            resp_name(
                expected[i]
            )
            ));
    reg_check("CLIP_CFG", 32'h0000_5555, '1, 0);
    reg_check("CFR1_CFG", 32'h0010_3333, '1, 0);
  endtask
endclass
