// A commit taken at a first strobe with a frame length below FRAME_MIN, and a
// second strobe in the very next cycle. The timer stays out of sync, so the
// second strobe is a first strobe too while COMMIT_ARMED still reads 1. The
// commit must be applied once, in S0 + 2, and the second strobe must not take
// it again.
class dr_tx_first_strobe_take_test extends dr_tx_frame_min_test;
  localparam longint SHORT_FRAME = 1000;

  longint strobe0;
  longint later_strobe[$];

  virtual task run();
    dr_rand_path cfgs[$];
    dr_rand_carrier carrier;
    bit [31:0] retuned_step;
    bit written;

    apply_tdd(draw_table(frame_length / 2, 64, frame_length / 2 - 64, 3));
    for (int p = 0; p < env.paths; p++) begin
      cfgs.push_back(draw_path(p));
      apply_path(p, cfgs[p]);
      fill_sources(p, cfgs[p]);
      env.dac_monitor.keep[p] = 1;
    end
    write_path_enables(cfgs);
    reg_write("TDD_FRAME_LENGTH", 32'(SHORT_FRAME));
    reg_write("IRQ_STATUS", 32'hffff_ffff);
    arm_commit();
    reg_check("STATUS", 32'h1 << dr_reg_map::STATUS_ARMED,
              32'h1 << dr_reg_map::STATUS_ARMED | 32'h1 << dr_reg_map::STATUS_TAKEN |
              32'h1 << dr_reg_map::STATUS_SYNCED | 32'h1 << dr_reg_map::STATUS_EPOCH);

    start_strobes(3000);
    strobe0 = first_strobe;
    strobe_in_next_cycle();
    for (int k = 1; k <= 4; k++) later_strobe.push_back(strobe0 + 1 + k * frame_length);

    // A new NCO step for carrier 0 of path 0, written from the decision
    // cycle on, so it is held and then lands in the shadow. A second apply
    // would retune the carrier a frame early and shift its phase against
    // the model.
    carrier = cfgs[0].carriers[0];
    retuned_step = carrier.retune_step();
    check(retuned_step != carrier.step(), "the retuned step of carrier 0 equals its step");
    written = 0;
    wait_until(strobe0);
    fork
      begin
        reg_write("CAR_NCO", retuned_step, 0, 0);
        written = 1;
      end
    join_none
    wait_until(strobe0 + 2);
    start_all_sources();
    wait (written);
    wait_until(strobe0 + 200);
    check_strobes();
    check_status(0, 1, "after the first-strobe take");
    check_transmit_irq(32'h1 << dr_reg_map::IRQ_COMMIT_APPLIED, "after the first-strobe take");
    check_events(0, 0, "after the first-strobe take");
    reg_check("CAR_NCO", retuned_step, '1, 0, 0);

    // The next strobe finds the timer out of sync and nothing armed
    wait_until(later_strobe[0] + 100);
    check_status(0, 1, "one frame after the first-strobe take");
    check_transmit_irq(0, "one frame after the first-strobe take");
    check_events(0, 0, "one frame after the first-strobe take");

    // The full frame length again, taken at the next first strobe, which
    // locks the timer and brings the new step
    reg_write("TDD_FRAME_LENGTH", 32'(frame_length));
    arm_commit();
    wait_until(later_strobe[1] + 100);
    check_status(1, 0, "after the commit of the full frame length");
    check_transmit_irq(32'h1 << dr_reg_map::IRQ_COMMIT_APPLIED,
                       "after the commit of the full frame length");
    check_events(0, 0, "after the commit of the full frame length");
    wait_until(later_strobe[3] + 400);
    check(model.tdd.commits_applied == 2,
          $sformatf("model applied %0d commits", model.tdd.commits_applied));
    check_quiet(strobe0, later_strobe[2] + 63);
  endtask

  // Moves the port strobe after the one of strobe0 a cycle behind it. The
  // generator has driven the strobe of a cycle by the falling edge before it,
  // and the port runs one cycle ahead of the block.
  task strobe_in_next_cycle();
    longint port0;
    port0 = strobe0 - dr_strobe_gen::PORT_TO_BLOCK;
    wait_until(port0 - 1);
    @(negedge env.sys.clk);
    if (env.strobe.next_strobe() != port0 + frame_length) begin
      dr_report::error($sformatf("strobe generator: next strobe %0d in cycle %0d, expected %0d",
                                 env.strobe.next_strobe(), env.sys.cycle, port0 + frame_length));
      return;
    end
    env.strobe.move_next(1 - frame_length);
  endtask

  // The stimulus itself: the block sees strobes in strobe0 and strobe0 + 1
  // and none between
  function void check_strobes();
    longint seen[$];
    foreach (env.strobe.seen[i])
    if (longint'(env.strobe.seen[i]) <= strobe0 + 150) seen.push_back(env.strobe.seen[i]);
    check(seen.size() == 2 && seen[0] == strobe0 && seen[1] == strobe0 + 1, $sformatf(
          "strobes seen up to cycle %0d were %p, expected %0d and %0d", strobe0 + 150, seen,
          strobe0, strobe0 + 1));
  endfunction

  task check_status(bit synchronized, bit epoch, string when);
    bit [31:0] status;
    reg_read("STATUS", status);
    check(status[dr_reg_map::STATUS_ARMED] == 0 && status[dr_reg_map::STATUS_TAKEN] == 0,
          $sformatf("%s: STATUS reads 0x%08h, armed or taken still set", when, status));
    check(status[dr_reg_map::STATUS_SYNCED] == synchronized, $sformatf(
          "%s: STATUS.SYNCHRONIZED reads %0b, expected %0b", when,
          status[dr_reg_map::STATUS_SYNCED], synchronized));
    check(status[dr_reg_map::STATUS_EPOCH] == epoch, $sformatf(
          "%s: STATUS.EPOCH reads %0b, expected %0b (one toggle per applied commit)", when,
          status[dr_reg_map::STATUS_EPOCH], epoch));
  endtask

  // Transmit bits of IRQ_STATUS against the expected set, then cleared
  task check_transmit_irq(bit [31:0] expected, string when);
    bit [31:0] value;
    reg_read("IRQ_STATUS", value);
    check((value & dr_reg_map::IRQ_TRANSMIT_BITS) == expected, $sformatf(
          "%s: IRQ_STATUS transmit bits 0x%08h, expected 0x%08h", when,
          value & dr_reg_map::IRQ_TRANSMIT_BITS, expected));
    reg_write("IRQ_STATUS", value & dr_reg_map::IRQ_TRANSMIT_BITS);
  endtask
endclass
