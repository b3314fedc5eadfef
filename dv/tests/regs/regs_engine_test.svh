// Adaptation engine registers, holes, interrupt bits 16 to 23 and CNT_EVENT
class regs_engine_test extends dr_regs_test_base;
  localparam longint unsigned FRAME = 8192;
  localparam int unsigned RETRIES = 1;
  localparam int unsigned EVENT_RETRIES_EXHAUSTED = 3;
  localparam int unsigned EVENT_CAPTURE_REJECTED = 6;
  localparam bit [31:0] PRESET_COUNT = 32'h0001_2345;

  function new();
    cycle_limit = 400_000;
  endfunction

  virtual task run();
    full_rate();
    model.adapt_built = 1;
    reset_values();

    // CNT_EVENT[6] gets a count, so its clearing read has something to clear
    preset(dr_counter_preset_pkg::PRESET_CAP_REJECTED, PRESET_COUNT);
    access_types();
    holes();
    coefficient_index();
    engine_events();
  endtask

  // Elements of a register that this build has
  function int elements(dr_reg_def_t def);
    if (def.count == DR_MAX_PATHS && def.stride == 18'h40) return env.paths;
    return def.count;
  endfunction

  // Values inside the documented range of a field
  function bit [31:0] legal_value(string name, bit [31:0] value);
    case (name)
      "CAP_LENGTH": value[3:0] = 10 + value[3:0] % 4;
      "ADAPT_ORDER": for (int k = 0; k < DR_MAX_BRANCHES; k++) value[4*k+:4] = value[4*k+:4] % 5;
      // The loop stays off, only the path enables are written
      "ADAPT_CTRL": value[0] = 1'b0;
      default: ;
    endcase
    return value;
  endfunction

  local task reset_values();
    foreach (dr_reg_map::defs[i]) begin
      dr_reg_def_t def = dr_reg_map::defs[i];
      if (!def.engine) continue;
      for (int e = 0; e < elements(def); e++) begin
        bit [31:0] data;
        reg_read(def.name, data, 0, e);
        check_equal(data, 0, $sformatf("%s [%0d] after reset", def.name, e));
      end
    end
  endtask

  local task access_types();
    foreach (dr_reg_map::defs[i]) begin
      dr_reg_def_t def = dr_reg_map::defs[i];
      if (!def.engine) continue;
      for (int e = 0; e < elements(def); e++) check_access(def, e);
    end
  endtask

  local task check_access(dr_reg_def_t def, int element);
    string what = $sformatf("%s [%0d]", def.name, element);
    bit [31:0] original;
    bit [31:0] value;
    bit [31:0] data;

    case (def.access)
      DR_ACCESS_RW: begin
        for (int round = 0; round < 3; round++) begin
          value = round == 0 ? 32'hffff_ffff : round == 1 ? 32'h0 : $urandom();
          value = legal_value(def.name, value);
          reg_write(def.name, value, 0, element);
          reg_check(def.name, value, model.field_mask(def), 0, element);
        end
        reg_read(def.name, data, 0, element);
        if ((data & ~model.field_mask(def)) != 0)
          dr_report::error($sformatf("%s: reserved bits read 0x%08h", what,
                                     data & ~model.field_mask(def)));
        reg_write(def.name, 32'h0, 0, element);
      end
      DR_ACCESS_RO: begin
        reg_read(def.name, original, 0, element);
        reg_write(def.name, ~original, 0, element);
        reg_read(def.name, data, 0, element);
        check_equal(data, original, {what, " after a write to a read-only register"});
      end
      DR_ACCESS_W1P: begin
        reg_read(def.name, data, 0, element);
        check_equal(data, 0, {what, " reads zero"});
      end
      DR_ACCESS_RC: begin
        reg_read(def.name, data, 0, element);
        if (def.name == "CNT_EVENT" && element == EVENT_CAPTURE_REJECTED)
          check_equal(data, PRESET_COUNT, {what, " with its preset count"});
        reg_write(def.name, 32'h1234_5678, 0, element);
        reg_read(def.name, data, 0, element);
        check_equal(data, 0, {what, " after a write"});
      end
      default: ;
    endcase
  endtask

  // Every address of the engine range that names no register
  local task holes();
    bit [17:0] mapped[bit [17:0]];
    int unsigned count;
    foreach (dr_reg_map::defs[i]) begin
      dr_reg_def_t def = dr_reg_map::defs[i];
      if (!def.engine) continue;
      for (int e = 0; e < def.count; e++) mapped[dr_reg_map::address(def.name, 0, e)] = 1;
    end
    count = 0;
    for (
        bit [17:0] addr = dr_reg_map::ADAPT_BASE;
        addr < dr_reg_map::ADAPT_BASE + 18'h1000;
        addr += 4
    ) begin
      bit [31:0] data;
      bit [ 1:0] resp;
      if (mapped.exists(addr)) continue;

      // Per-path registers of paths the build lacks are left out
      if (addr >= 18'h09100 + 18'h40 * env.paths && addr < 18'h09300) continue;
      env.axil.write(addr, 32'hffff_ffff, resp);
      check(resp == SLVERR, $sformatf("write to hole 0x%05h answers %s", addr, resp_name(resp)));
      env.axil.read(addr, data, resp);
      check(resp == SLVERR && data == 0, $sformatf(
            "read of hole 0x%05h answers %s with 0x%08h", addr, resp_name(resp), data));
      count++;
    end
    info($sformatf("%0d holes in the engine range", count));
  endtask

  // COEFF_LOAD bit 0 takes the coefficient and moves to the next index
  local task coefficient_index();
    for (int p = 0; p < env.paths; p++) begin
      reg_write("COEFF_ADDR", {21'd0, 3'(p), 3'd0, 5'd7});
      reg_write("COEFF_RE", 32'h3f80_0000);
      reg_write("COEFF_IM", 32'h0);
      reg_write("COEFF_LOAD", 32'h1);
      reg_check("COEFF_ADDR", {21'd0, 3'(p), 3'd0, 5'd8}, 32'h0000_071f);
      reg_check("COEFF_LOAD", 0);
    end
    reg_write("COEFF_ADDR", 0);
  endtask

  // The loop on path 0 with the observation receiver off: every capture is
  // rejected for obs_valid low, and after the retries the visit ends
  local task engine_events();
    bit [31:0] engine_bits = dr_reg_map::IRQ_ENGINE_BITS;
    bit [31:0] rejected = 32'h1 << (dr_reg_map::IRQ_ENGINE + EVENT_CAPTURE_REJECTED);
    bit [31:0] exhausted = 32'h1 << (dr_reg_map::IRQ_ENGINE + EVENT_RETRIES_EXHAUSTED);
    bit [31:0] status;
    bit [31:0] value;
    bit [31:0] rejects;
    bit [31:0] visits;
    bit [31:0] path_rejects;
    bit [31:0] samples[$];
    longint unsigned deadline;

    // A transmitting path with DPD on
    repeat (16) samples.push_back({16'h0000, 16'd6000});
    set_reg("TDD_FRAME_LENGTH", FRAME);
    set_reg("TDD_PERIOD", FRAME);
    set_reg("WIN_START", 32'h8000_0040, 0, 0);
    set_reg("WIN_STOP", FRAME - 64, 0, 0);
    set_reg("PATH_ENABLE", 32'h1);
    set_reg("PATH_CTRL", 32'h1, 0);
    set_reg("CAR_CFG", 32'h4000_0001, 0, 0);
    set_reg("TX_GAIN", 32'h0000_4000, 0);
    env.sources[0][0].set_samples(samples);
    env.sources[0][0].period = 3;
    env.sources[0][0].start();
    arm_commit();
    wait_builds_idle(50_000);
    env.strobe.start(FRAME, 50);
    wait_commit_applied(FRAME);
    model.commit_applied();
    reg_write("IRQ_STATUS", 32'hffff_ffff);
    reg_write("IRQ_ENABLE", 0);

    // Short captures, one retry
    reg_write("CAP_LENGTH", 32'd10);
    reg_write("CAP_TRIGGER", 32'd16);
    reg_write("CAP_RETRIES", RETRIES);
    reg_write("SWITCH_SETTLE", 32'd16);
    reg_write("ADAPT_BRANCH", 32'h1, 0, 0);
    reg_write("ADAPT_ORDER", 32'h1, 0, 0);
    reg_write("ADAPT_CTRL", 32'h0000_0101);

    // Wait for the first exhausted retries, then stop the loop
    deadline = env.sys.cycle + 6 * FRAME;
    do begin
      env.wait_cycles(200);
      reg_read("IRQ_STATUS", status);
    end while (!(status & exhausted) && env.sys.cycle < deadline);
    check((status & exhausted) != 0, "no capture retries exhausted within six frames");
    check((status & rejected) != 0, "no capture rejected");
    check(env.sys.irq == 0, "irq high with every enable clear");
    reg_write("ADAPT_CTRL", 32'h0);
    deadline = env.sys.cycle + 4 * FRAME;
    do begin
      env.wait_cycles(100);
      reg_read("ADAPT_STATUS", value);
    end while (value[0] && env.sys.cycle < deadline);
    check(!value[0], "loop still busy after the loop enable was cleared");

    // Only the two events of a rejected capture were raised
    reg_read("IRQ_STATUS", status);
    check_equal(status & engine_bits, rejected | exhausted, "engine bits of IRQ_STATUS");
    reg_check("ADAPT_LAST_REJECT", {25'd0, 3'd0, 1'b0, 3'(DR_CAP_OBS_INVALID)}, 32'h0000_0077);

    // Enable masks: irq follows each bit only while it is enabled
    reg_write("IRQ_ENABLE", rejected);
    env.wait_cycles(4);
    check(env.sys.irq == 1, "irq low with capture rejected set and enabled");
    reg_write("IRQ_ENABLE", exhausted);
    env.wait_cycles(4);
    check(env.sys.irq == 1, "irq low with retries exhausted set and enabled");
    reg_write("IRQ_STATUS", exhausted);
    env.wait_cycles(4);
    check(env.sys.irq == 0, "irq high after its only enabled bit was cleared");
    reg_check("IRQ_STATUS", rejected, engine_bits);
    reg_write("IRQ_STATUS", engine_bits);
    reg_check("IRQ_STATUS", 0, engine_bits);
    reg_write("IRQ_ENABLE", 0);

    // CNT_EVENT counts every event of its bit and clears on read. Each visit
    // has RETRIES + 1 rejects, and the last visit may have been cut short.
    reg_read("CNT_EVENT", rejects, 0, EVENT_CAPTURE_REJECTED);
    reg_read("CNT_EVENT", visits, 0, EVENT_RETRIES_EXHAUSTED);
    reg_read("CNT_CAP_REJECT", path_rejects, 0, 0);
    info($sformatf("capture rejects %0d, exhausted retries %0d", rejects, visits));
    check(visits >= 1, "CNT_EVENT of retries exhausted is zero");
    check(rejects >= visits * (RETRIES + 1) && rejects <= (visits + 1) * (RETRIES + 1), $sformatf(
          "%0d rejects for %0d exhausted retries", rejects, visits));
    check_equal(path_rejects, rejects, "CNT_CAP_REJECT of path 0 against CNT_EVENT");
    for (int e = 0; e < 8; e++) begin
      if (e == EVENT_CAPTURE_REJECTED || e == EVENT_RETRIES_EXHAUSTED) continue;
      reg_check("CNT_EVENT", 0, '1, 0, e);
    end
    reg_check("CNT_EVENT", 0, '1, 0, EVENT_CAPTURE_REJECTED);
    reg_check("CNT_EVENT", 0, '1, 0, EVENT_RETRIES_EXHAUSTED);
    reg_check("CNT_CAP_REJECT", 0, '1, 0, 0);
    env.strobe.stop();
    env.sources[0][0].stop();
  endtask
endclass
