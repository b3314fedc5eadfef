// Software actuator accesses against dpd_lock, on the two-path build

// Path 0 adapts with eight coefficients and 1,024-sample captures while
// software sends LUT writes, structure writes and commits drawn from the
// classes of tx_dpd_random. Some are placed from the probes so that the
// arbiter judges them in the cycle of a lock edge or the cycle before it,
// the rest fall at random inside and outside the lock. Every access is
// judged from the lock that the probe saw in the cycle of its judgement.
class dr_adapt_sw_lock_test extends dr_adapt_test_base;

  // From the AW and W handshake in cycle H the write enters the slot, goes
  // to the arbiter in H + 1, whose register takes it at the end of that
  // cycle, and is judged in H + 2. The arbiter answers in H + 3 and
  // bvalid rises in H + 5.
  localparam longint JUDGE_DELAY = 2;
  localparam longint RESPONSE_DELAY = 5;

  localparam int unsigned MAX_ROUNDS = 10;
  localparam int unsigned MIN_ROUNDS = 6;
  localparam longint ROUND_CYCLES = 200_000;

  typedef enum int {
    EDGE_NONE,
    EDGE_RISE_NEXT,
    EDGE_RISE_AFTER,
    EDGE_FALL_NEXT,
    EDGE_FALL_AFTER
  } edge_e;

  typedef struct {
    int                          round;
    dr_tx_tests_pkg::dr_dpd_op_e kind;
    bit [17:0]                   address;
    bit [31:0]                   data;
    dr_dpd_req_t                 req;
    edge_e                       aimed;
    longint                      handshake;
    longint                      data_cycle;
    longint                      bvalid_cycle;
    bit [1:0]                    resp;
    bit [2:0]                    refused_bits;
  } access_t;

  access_t           access_log     [$];
  int                round;
  longint            post_lag;

  // Cycles from a solve start to the lock rise of its load, and from the
  // rise to the fall, learned from the rounds before
  longint            rise_offset;
  longint            fall_offset;

  // Judged in the rise cycle, the cycle before it, the fall cycle and the
  // cycle before it
  bit          [3:0] reached;
  int unsigned       refused_count;
  int unsigned       accepted_count;

  function new();
    super.new();
    small_basis();
    orders = 32'h0000_0224;
    length_log2 = 10;
    frame = 4096;
    window_stop = 3584;
    settle = 400;
    cycle_limit = 3_000_000;
    rise_offset = -1;
    fall_offset = -1;
    reached = 0;
  endfunction

  // Lock of the path that the probe saw in a cycle
  function bit lock_at(longint cycle);
    return dr_lock_log::bit_at(path, cycle);
  endfunction

  // First change into phase after cycle after, or -1
  task wait_phase(int phase, longint after, longint max_cycles, output longint cycle);
    longint deadline;
    deadline = env.sys.cycle + max_cycles;
    cycle = -1;
    while (longint'(env.sys.cycle) < deadline) begin
      foreach (dr_phase_log::changes[i])
      if (dr_phase_log::changes[i].cycle > after &&
          dr_phase_log::changes[i].value == phase) begin
        cycle = dr_phase_log::changes[i].cycle;
        return;
      end
      @(posedge env.sys.clk);
    end
  endtask

  // One operation of tx_dpd_random as a single actuator access, with the
  // plain registers it needs written first. Returns the request that the
  // actuator must see if the access reaches it.
  task prepare(output access_t access);
    dr_rand_dpd_op op;
    op = new("access");
    op.c_kind.constraint_mode(0);
    op.require(op.randomize() with {
      path == local::path;
      writes == 1;
      kind dist {
        dr_tx_tests_pkg::DR_DPD_OP_LUT := 4,
        DR_DPD_OP_STRUCTURE := 2,
        DR_DPD_OP_COMMIT_IN_GAP := 1,
        DR_DPD_OP_COMMIT_AT_STROBE := 1
      };
    });
    access.round = round;
    access.aimed = EDGE_NONE;
    access.handshake = 0;
    access.data_cycle = 0;
    access.bvalid_cycle = 0;
    access.resp = 0;
    access.refused_bits = 0;
    access.data = 0;
    access.kind = op.kind;
    access.req = '0;
    access.req.bank = op.bank;
    case (op.kind)
      dr_tx_tests_pkg::DR_DPD_OP_LUT: begin
        reg_write("LUT_ADDR", op.lut_addr(), path);
        access.address = reg_addr("LUT_DATA", path);
        access.data = op.entry(0);
        access.req.op = dr_pkg::DR_DPD_OP_LUT;
        access.req.branch = op.branch;
        access.req.bin = op.bin;
        access.req.value = access.data;
      end
      DR_DPD_OP_STRUCTURE: begin
        dr_rand_dpd dpd;
        dpd = new("access structure");
        dpd.require(dpd.randomize() with {branches[0] == 1;});
        reg_write("STRUCT_SAMPLE_DELAY", dpd.sample_delays, path);
        reg_write("STRUCT_BIN_DELAY", dpd.bin_delays, path);
        access.address = reg_addr("STRUCT_WRITE", path);
        access.data = {23'd0, op.bank, dpd.branches};
        access.req.op = dr_pkg::DR_DPD_OP_STRUCT;
        access.req.structure.enable = dpd.branches;
        access.req.structure.sample_delay = dpd.sample_delays;
        access.req.structure.bin_delay = dpd.bin_delays;
      end
      default: begin
        access.address = reg_addr("DPD_COMMIT", path);
        access.req.op = dr_pkg::DR_DPD_OP_COMMIT;
        access.req.at_strobe = op.kind == DR_DPD_OP_COMMIT_AT_STROBE;
        access.data = {30'd0, access.req.at_strobe, op.bank};
      end
    endcase
  endtask

  // Every entry of both banks, drawn as tx_dpd_random draws its sets, so
  // that a structure drawn later never enables a branch with entries that
  // were not written since reset
  task preload_banks();
    dr_rand_dpd_op set;
    set = new("preload");
    set.c_kind.constraint_mode(0);
    for (int b = 1; b >= 0; b--) begin
      for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
        bit [31:0] entries[128];
        set.require(set.randomize() with {
          kind == dr_tx_tests_pkg::DR_DPD_OP_LUT;
          path == local::path;
          bank == 1'(b);
          branch == 3'(k);
          bin == 0;
          writes == dr_rand_dpd_op::LUT_ENTRIES;
        });
        foreach (entries[n]) entries[n] = set.entry(n, (k == 0) ? 16384 : 0);
        load_lut(path, 1'(b), k, entries);
      end
      write_structure(path, 1'(b), 8'h01, 0, 0);
      if (b == 1) dpd_commit(path, 1, 0);
    end
    run_cycles(8);
    check(model.path[path].dpd.bank_valid[0] && model.path[path].dpd.bank_valid[1] &&
              model.path[path].dpd.active_bank == 1,
          "the preloaded banks are not both valid with bank 1 active");
  endtask

  // Sends a prepared access with its handshake in cycle target, or at once
  // when target is negative, then reads and clears DPD_REFUSED
  task send(access_t access, longint target);
    dr_axil_item item;
    bit [31:0] refused;
    if (target >= 0) begin
      if (longint'(env.sys.cycle) > target - post_lag)
        info($sformatf(
             "round %0d: %s access aimed at cycle %0d posted late",
             round,
             access.aimed.name(),
             target
             ));
      while (longint'(env.sys.cycle) < target - post_lag) @(posedge env.sys.clk);
    end
    item = env.axil.post_write(access.address, access.data);
    env.axil.wait_done(item);
    access.handshake = longint'(item.addr_cycle);
    access.data_cycle = longint'(item.data_cycle);
    access.bvalid_cycle = longint'(item.bvalid_cycle);
    access.resp = item.resp;
    if (target >= 0) post_lag = access.handshake - longint'(item.issue_cycle);
    reg_read("DPD_REFUSED", refused, path);
    access.refused_bits = refused[2:0];
    if (refused[2:0] != 0) reg_write("DPD_REFUSED", refused, path);
    access_log.push_back(access);
  endtask

  // Handshake cycle that puts the judgement lead cycles before an edge
  function longint aim(longint edge_cycle, longint lead);
    return edge_cycle - lead - JUDGE_DELAY;
  endfunction

  // One load of the loop: an access on the rise, one inside the lock, one
  // on the fall and a few while the loop captures. Returns 0 when the
  // round saw no load.
  task run_round(output bit loaded);
    longint  solving;
    longint  rise;
    longint  fall;
    access_t access;
    edge_e   rise_case;
    edge_e   fall_case;

    loaded = 0;
    rise_case = !reached[0] ? EDGE_RISE_NEXT :
        !reached[1] ? EDGE_RISE_AFTER : ($urandom_range(1, 0) ? EDGE_RISE_NEXT : EDGE_RISE_AFTER);
    fall_case = !reached[2] ? EDGE_FALL_NEXT :
        !reached[3] ? EDGE_FALL_AFTER : ($urandom_range(1, 0) ? EDGE_FALL_NEXT : EDGE_FALL_AFTER);

    // Rise
    wait_phase(dr_adapt_map::PHASE_SOLVE, env.sys.cycle, ROUND_CYCLES, solving);
    if (solving < 0) return;
    prepare(access);
    if (rise_offset >= 0) begin
      access.aimed = rise_case;
      send(access, aim(solving + rise_offset, rise_case == EDGE_RISE_NEXT ? 0 : 1));
    end
    wait_lock(path, 1, solving, ROUND_CYCLES, rise);
    if (rise < 0) return;
    loaded = 1;
    if (rise_offset < 0) send(access, -1);
    if (rise_offset >= 0 && rise - solving != rise_offset)
      info($sformatf(
           "round %0d: lock rose %0d cycles after the solve start, %0d before",
           round,
           rise - solving,
           rise_offset
           ));
    rise_offset = rise - solving;

    // Inside the lock, then the fall
    if (fall_offset > 40) begin
      run_cycles($urandom_range(fall_offset / 4, 4));
      prepare(access);
      send(access, -1);
    end
    prepare(access);
    if (fall_offset >= 0) begin
      access.aimed = fall_case;
      send(access, aim(rise + fall_offset, fall_case == EDGE_FALL_NEXT ? 0 : 1));
    end
    wait_lock(path, 0, rise, ROUND_CYCLES, fall);
    if (fall < 0) return;
    if (fall_offset < 0) send(access, -1);
    if (fall_offset >= 0 && fall - rise != fall_offset)
      info($sformatf(
           "round %0d: lock fell %0d cycles after its rise, %0d before",
           round,
           fall - rise,
           fall_offset
           ));
    fall_offset = fall - rise;

    // Outside the lock
    repeat ($urandom_range(
        3, 1
    )) begin
      run_cycles($urandom_range(3000, 50));
      prepare(access);
      send(access, -1);
    end
  endtask

  // The access against the lock in its judgement cycle and against the
  // requests at the actuator port
  function void judge(access_t access);
    longint judged;
    bit locked;
    bit found;
    bit actuator_refused;
    bit [2:0] bit_of_kind;
    string what;

    judged = access.handshake + JUDGE_DELAY;
    locked = lock_at(judged);
    what = $sformatf(
        "round %0d: %s write 0x%08h, handshake in cycle %0d, lock %0b in cycle %0d",
        access.round,
        access.kind.name(),
        access.data,
        access.handshake,
        locked,
        judged
    );
    bit_of_kind = access.req.op == dr_pkg::DR_DPD_OP_LUT ? 3'b001 :
        access.req.op == dr_pkg::DR_DPD_OP_STRUCT ? 3'b010 : 3'b100;

    if (access.data_cycle != access.handshake) begin
      dr_report::error(
          $sformatf("%s: data taken in cycle %0d, not with the address", what, access.data_cycle));
      return;
    end

    info($sformatf("%s, aimed %s, answered %s in cycle %0d", what, access.aimed.name(),
                   resp_name(access.resp), access.bvalid_cycle));
    if (locked && !lock_at(judged - 1)) reached[0] = 1;
    if (!locked && lock_at(judged + 1)) reached[1] = 1;
    if (!locked && lock_at(judged - 1)) reached[2] = 1;
    if (locked && !lock_at(judged + 1)) reached[3] = 1;

    if (access.bvalid_cycle != access.handshake + RESPONSE_DELAY)
      dr_report::error($sformatf(
                       "%s: bvalid in cycle %0d, expected %0d",
                       what,
                       access.bvalid_cycle,
                       access.handshake + RESPONSE_DELAY
                       ));

    // The request at the port in the judgement cycle, if it is this one
    found = 0;
    actuator_refused = 0;
    foreach (adapt.requests_seen[path][i]) begin
      dr_adapt_listener::port_request_t seen;
      seen = adapt.requests_seen[path][i];
      if (seen.cycle != judged || seen.req.op != access.req.op || seen.req.bank != access.req.bank)
        continue;
      case (access.req.op)
        dr_pkg::DR_DPD_OP_LUT:
        if (seen.req.branch != access.req.branch || seen.req.bin != access.req.bin ||
            seen.req.value != access.req.value)
          continue;
        dr_pkg::DR_DPD_OP_STRUCT: if (seen.req.structure != access.req.structure) continue;
        default: if (seen.req.at_strobe != access.req.at_strobe) continue;
      endcase
      found = 1;
      actuator_refused = seen.refused;
    end

    if (locked) begin
      refused_count++;
      if (found) dr_report::error($sformatf("%s: reached the actuator under the lock", what));
      if (access.resp != SLVERR)
        dr_report::error($sformatf("%s: answered %s under the lock", what, resp_name(access.resp)));
      if (access.refused_bits != bit_of_kind)
        dr_report::error(
            $sformatf(
            "%s: DPD_REFUSED reads 0x%0h, expected 0x%0h", what, access.refused_bits, bit_of_kind));
      return;
    end

    accepted_count++;
    if (!found) begin
      dr_report::error($sformatf("%s: not at the actuator port in the judgement cycle", what));
      return;
    end
    if (access.resp != (actuator_refused ? SLVERR : OKAY))
      dr_report::error($sformatf(
                       "%s: answered %s, the actuator %s it",
                       what,
                       resp_name(
                           access.resp
                       ),
                       actuator_refused ? "refused" : "took"
                       ));
    if (access.refused_bits != (actuator_refused ? bit_of_kind : 3'b000))
      dr_report::error($sformatf(
                       "%s: DPD_REFUSED reads 0x%0h after the actuator %s it",
                       what,
                       access.refused_bits,
                       actuator_refused ? "refused" : "took"
                       ));
  endfunction

  virtual task run();
    bit loaded;
    int judged_count;

    if (dr_lock_log::probes != 1 || dr_phase_log::probes != 1) begin
      dr_report::error($sformatf(
                       "%0d lock probes and %0d phase probes bound, expected one each",
                       dr_lock_log::probes,
                       dr_phase_log::probes
                       ));
      return;
    end
    configure_transmit(path);
    configure_engine(path);
    preload_banks();
    start_transmit();
    adapt.log_requests = 1;
    env.axil.max_valid_delay = 0;
    env.axil.ready_percent = 100;
    post_lag = 1;

    // The identity set first, so that every later load is an update
    start_loop(8'(1 << path));
    wait_commit(path, 1, 600_000);
    if (adapt.commit_count(path) < 1) return;

    judged_count = 0;
    for (round = 0; round < MAX_ROUNDS && (round < MIN_ROUNDS || reached != 4'b1111); round++) begin
      run_round(loaded);
      check(loaded, $sformatf(
            "round %0d: no lock on path %0d within %0d cycles", round, path, ROUND_CYCLES));
      if (!loaded) break;

      // The listener runs one edge behind, so its port log is complete up
      // to the last access once a few cycles have passed
      run_cycles(8);
      while (judged_count < access_log.size()) begin
        judge(access_log[judged_count]);
        judged_count++;
      end
    end

    info($sformatf(
         "%0d accesses over %0d rounds, %0d refused by the lock, %0d reached the actuator, edges reached 0b%04b",
         access_log.size(),
         round,
         refused_count,
         accepted_count,
         reached
         ));
    check(reached[0], "no access judged in the cycle the lock rose");
    check(reached[1], "no access judged in the cycle before the lock rose");
    check(reached[2], "no access judged in the cycle the lock fell");
    check(reached[3], "no access judged in the cycle before the lock fell");
    check(refused_count > 0 && accepted_count > 0, "the accesses missed the lock or the idle time");
  endtask

endclass
