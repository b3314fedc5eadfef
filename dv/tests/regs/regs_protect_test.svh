// PA protection through the registers: interrupt per path, latch, counter,
// clear command and the peak meter
class regs_protect_test extends dr_regs_test_base;
  localparam longint unsigned FRAME = 2048;
  localparam bit [31:0] THRESHOLD = 1_000_000;
  localparam bit [15:0] LEVEL = 8000;

  virtual task run();
    bit [31:0] samples[$];
    bit [31:0] value;
    longint unsigned first_strobe;
    bit two_paths = env.paths > 1;

    // A constant carrier on path 0, path 1 enabled and silent
    repeat (16) samples.push_back({16'h0, LEVEL});
    set_reg("TDD_FRAME_LENGTH", FRAME);
    set_reg("TDD_PERIOD", FRAME);
    set_reg("WIN_START", 32'h8000_0000, 0, 0);
    set_reg("WIN_STOP", FRAME, 0, 0);
    set_reg("PATH_ENABLE", two_paths ? 32'h3 : 32'h1);
    set_reg("CAR_CFG", 32'h4000_0001, 0, 0);
    for (int p = 0; p < (two_paths ? 2 : 1); p++) begin
      set_reg("TX_GAIN", 32'h0000_4000, p);
      set_reg("PROTECT_THRESHOLD", THRESHOLD, p);
    end
    reg_write("IRQ_ENABLE", 32'h1 << dr_reg_map::IRQ_PROTECT);
    env.sources[0][0].set_samples(samples);
    env.sources[0][0].period = 3;
    env.sources[0][0].lead   = 4;
    env.sources[0][0].start();
    arm_commit();
    wait_builds_idle(50_000);
    env.strobe.start(FRAME, 50);
    first_strobe = env.strobe.next_block_strobe();
    wait_commit_applied(FRAME);
    model.commit_applied();

    // Windows open one frame after the first strobe
    wait_until(first_strobe + 2 * FRAME + 400);
    reg_check("IRQ_STATUS", 32'h1,
              dr_reg_map::IRQ_TRANSMIT_BITS & ~(32'h1 << dr_reg_map::IRQ_COMMIT_APPLIED));
    reg_check("PATH_STATUS", 32'h20, 32'h20, 0);
    check_equal(env.sys.irq, 1, "irq with the path 0 protection bit enabled");
    reg_check("CNT_PROTECT", 1, '1, 0);
    reg_check("CNT_PROTECT", 0, '1, 0);
    reg_read("METER_PEAK", value, 0);
    check(value > THRESHOLD, $sformatf("METER_PEAK 0x%08h after a trip", value));
    if (two_paths) begin
      reg_check("PATH_STATUS", 0, 32'h20, 1);
      reg_check("CNT_PROTECT", 0, '1, 1);
    end
    silent_dac(0, 100);

    // Clearing while the carrier is still there trips again
    reg_write("IRQ_STATUS", 32'h1);
    reg_write("PATH_CMD", 32'h1, 0);
    env.wait_cycles(200);
    reg_check("PATH_STATUS", 32'h20, 32'h20, 0);
    reg_check("CNT_PROTECT", 1, '1, 0);
    reg_check("IRQ_STATUS", 32'h1, 32'h1);

    // Without the carrier the clear holds and irq drops. The last samples
    // need the path latency and the FIFO drain to leave the DAC.
    env.sources[0][0].stop();
    env.wait_cycles(DR_LAT_DUC_TO_DAC + 700);
    reg_write("PATH_CMD", 32'h1, 0);
    reg_write("IRQ_STATUS", 32'h1);
    env.wait_cycles(200);
    reg_check("PATH_STATUS", 0, 32'h20, 0);
    reg_check("IRQ_STATUS", 0, 32'h1);
    reg_check("CNT_PROTECT", 0, '1, 0);
    env.wait_cycles(4);
    check_equal(env.sys.irq, 0, "irq after the clear");
  endtask

  // The backoff gain is zero, so a protected path sends zeros
  local task silent_dac(int path, int unsigned cycles);
    env.dac_monitor.clear(path);
    env.dac_monitor.keep[path] = 1;
    env.wait_cycles(cycles);
    env.dac_monitor.keep[path] = 0;
    check(env.dac_monitor.record[path].size() >= cycles, $sformatf(
          "only %0d DAC cycles of path %0d recorded while protected",
          env.dac_monitor.record[path].size(), path));
    foreach (env.dac_monitor.record[path][i])
      if (env.dac_monitor.record[path][i].data != 0) begin
        dr_report::error($sformatf(
                         "path %0d DAC 0x%016h at edge %0d while protected",
                         path,
                         env.dac_monitor.record[path][i].data,
                         env.dac_monitor.record[path][i].cycle
                         ));
        break;
      end
    env.dac_monitor.clear(path);
  endtask
endclass
