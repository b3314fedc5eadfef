// Reset values, access types and error responses of every register
class regs_access_test extends dr_regs_test_base;
  localparam longint unsigned FRAME = 2048;
  localparam bit [31:0] PRESET_COUNT = 32'h0001_2345;

  virtual task run();
    bit [17:0] addrs[$];
    bit [31:0] data;

    // Reset values
    all_addresses(addrs);
    foreach (addrs[i]) checked_read(addrs[i], data);
    expect_zero_after_reset(addrs);

    // Events behind the clearing registers
    raise_events();

    // Access types
    foreach (dr_reg_map::defs[i]) begin
      dr_reg_def_t def = dr_reg_map::defs[i];
      if (def.engine) continue;
      for (int p = 0; p < (def.per_path ? env.paths : 1); p++)
      for (int e = 0; e < def.count; e++) check_access(def, p, e);
    end

    // Unmapped addresses and ranges not built
    check_unmapped();

    // Nothing above changed a register the model does not expect
    foreach (addrs[i]) checked_read(addrs[i], data);
  endtask

  // Every status, interrupt and counter register reads zero out of reset
  local task expect_zero_after_reset(const ref bit [17:0] addrs[$]);
    dr_reg_def_t def;
    int path;
    int element;
    bit [31:0] data;
    bit [1:0] resp;
    foreach (addrs[i]) begin
      void'(model.decode(addrs[i], def, path, element));
      if (def.access == DR_ACCESS_RO && (def.name == "ID" || def.name == "BUILD")) continue;
      env.axil.read(addrs[i], data, resp);
      check_equal(data, def.reset, $sformatf(
                  "%s path %0d [%0d] after reset", def.name, path, element));
    end
  endtask

  // A moved strobe sets the strobe bits of EVENT_STATUS and IRQ_STATUS, and
  // the first commit sets IRQ_STATUS.COMMIT_APPLIED. A LUT write to the
  // active bank 0 is refused on every path. The two path counters get a
  // preset count, because no path is enabled to make their events.
  local task raise_events();
    longint unsigned strobe;
    bit [31:0] data;
    bit [1:0] resp;

    set_reg("TDD_FRAME_LENGTH", FRAME);
    set_reg("TDD_PERIOD", FRAME);
    arm_commit();
    wait_builds_idle(50_000);
    env.strobe.start(FRAME, 100);
    wait_commit_applied(FRAME);
    model.commit_applied();
    strobe = env.strobe.next_block_strobe();
    env.strobe.move_next(7);
    wait_until(strobe + 16);
    reg_read("EVENT_STATUS", data);
    check_equal(data & 32'hc, 32'hc, "EVENT_STATUS strobe bits after a moved strobe");

    for (int p = 0; p < env.paths; p++) begin
      reg_write("LUT_ADDR", 32'h0, p);
      env.axil.write(reg_addr("LUT_DATA", p), 32'h0000_4000, resp);
      check_equal(resp, 2'b10, $sformatf("LUT write to the active bank of path %0d", p));
      reg_write("LUT_ADDR", 32'h0, p);
    end

    preset(dr_counter_preset_pkg::PRESET_UNDERFLOW, PRESET_COUNT);
    preset(dr_counter_preset_pkg::PRESET_CFR_DROPPED, PRESET_COUNT);
  endtask

  local function bit preset_counter(string name, int path, int element);
    return path == 0 && ((name == "CNT_UNDERFLOW" && element == 1) ||
                         (name == "CNT_CFR_DROPPED" && element == 0));
  endfunction

  // Values legal for fields with a restricted range
  local function bit [31:0] legal_value(string name, bit [31:0] value);
    case (name)
      "TDD_RAMP": value[3:0] = value[3:0] % 9;
      "PATH_CTRL": value[2:1] = value[2:1] % 3;
      "CAR_CFG": value[2:1] = value[2:1] % 3;
      "CFR1_CFG", "CFR2_CFG": value[21:16] = 16 + value[21:16] % 17;
      default: ;
    endcase
    return value;
  endfunction

  local task check_access(dr_reg_def_t def, int path, int element);
    bit [17:0] addr = dr_reg_map::address(def.name, path, element);
    string what = $sformatf("%s path %0d [%0d]", def.name, path, element);
    bit [31:0] original;
    bit [31:0] value;
    bit [31:0] data;

    case (def.access)
      DR_ACCESS_RW: begin
        // CTRL arms a commit, which needs a strobe and is covered elsewhere
        if (def.name == "CTRL") return;
        for (int round = 0; round < 3; round++) begin
          value = round == 0 ? def.fields : round == 1 ? 32'h0 : $urandom();
          value = legal_value(def.name, value);
          checked_write(addr, value);
          checked_read(addr, data);
        end
        // Bits outside the fields read zero, except the engine's interrupt
        // enables, which the specification leaves open until it is built
        checked_write(addr, legal_value(def.name, 32'hffff_ffff));
        reg_read(def.name, data, path, element);
        value = ~def.fields;
        if (def.name == "IRQ_ENABLE") value &= ~32'h001f_0000;
        if ((data & value) != 0)
          dr_report::error($sformatf("%s: reserved bits read 0x%08h", what, data & value));
        checked_write(addr, 32'h0);
      end
      DR_ACCESS_RO: begin
        reg_read(def.name, original, path, element);
        reg_write(def.name, ~original, path, element);
        reg_read(def.name, data, path, element);
        check_equal(data, original, {what, " after a write to a read-only register"});
      end
      DR_ACCESS_W1C: begin
        reg_read(def.name, original, path, element);
        check(original != 0, {what, " holds no event before the clear"});
        reg_write(def.name, def.fields, path, element);
        reg_read(def.name, data, path, element);
        check_equal(data, 0, {what, " after clearing"});
      end
      DR_ACCESS_W1P: begin
        // Writes with side effects on the actuator are covered by the DPD tests
        if (def.name == "PATH_CMD") reg_write(def.name, def.fields, path, element);
        reg_read(def.name, data, path, element);
        check_equal(data, 0, {what, " reads zero"});
      end
      DR_ACCESS_RC: begin
        reg_read(def.name, data, path, element);
        if (preset_counter(def.name, path, element))
          check_equal(data, PRESET_COUNT, {what, " with its preset count"});
        reg_read(def.name, data, path, element);
        check_equal(data, 0, {what, " after a clearing read"});
        reg_write(def.name, 32'h1234_5678, path, element);
        reg_read(def.name, data, path, element);
        check_equal(data, 0, {what, " after a write"});
      end
      default: ;
    endcase
  endtask

  local task check_unmapped();
    bit [17:0] addrs[$];
    bit [31:0] data;

    // Holes in the global and path blocks
    addrs = {18'h00024, 18'h000fc, 18'h0010c, 18'h00130, 18'h001fc, 18'h00200, 18'h00ffc};
    for (int p = 0; p < env.paths; p++) begin
      bit [17:0] base = dr_reg_map::PATH_BASE + dr_reg_map::PATH_STRIDE * p;
      addrs.push_back(base + 18'h004);
      addrs.push_back(base + 18'h05c);
      addrs.push_back(base + 18'h08c);
      addrs.push_back(base + 18'h0b0);
      addrs.push_back(base + 18'h128);
      addrs.push_back(base + 18'h148);
      addrs.push_back(base + 18'hffc);
    end

    // Path blocks this build does not have
    for (int p = env.paths; p < DR_MAX_PATHS; p++) begin
      bit [17:0] base = dr_reg_map::PATH_BASE + dr_reg_map::PATH_STRIDE * p;
      addrs.push_back(base);
      addrs.push_back(base + 18'h010);
      addrs.push_back(base + 18'h080);
    end

    // Adaptation engine and capture buffers
    addrs.push_back(dr_reg_map::ADAPT_BASE);
    addrs.push_back(dr_reg_map::ADAPT_BASE + 18'hffc);
    addrs.push_back(dr_reg_map::REF_BUFFER_BASE);
    addrs.push_back(dr_reg_map::REF_BUFFER_BASE + 18'h7ffc);
    addrs.push_back(dr_reg_map::OBS_BUFFER_BASE);
    addrs.push_back(dr_reg_map::OBS_BUFFER_BASE + 18'h7ffc);

    foreach (addrs[i]) begin
      checked_write(addrs[i], $urandom());
      checked_read(addrs[i], data);
    end
  endtask
endclass
