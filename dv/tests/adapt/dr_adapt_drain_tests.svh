// Loop loads abandoned on a pending bank and the drain that holds dpd_lock,
// on the two-path build

// Basis of one path, with the powers that set its drain
class dr_rand_drain_basis extends dr_rand_item;
  rand bit          [ 7:0] branch_enable;
  rand bit          [31:0] orders;
  rand bit          [31:0] sample_delays;
  rand bit          [31:0] bin_delays;
  rand int unsigned        coefficients;
  rand int unsigned        powers;
  rand int unsigned        branches;
  rand bit                 order_zero;
  rand bit                 high_order;

  // A branch of order zero is evaluated once, so it counts as one power.
  // Branch 0 carries the identity set, which needs a term and no delays.
  constraint c_basis {
    branch_enable[0] == 1;
    orders[3:0] != 0;
    sample_delays[3:0] == 0;
    bin_delays[3:0] == 0;
    coefficients == (branch_enable[0] ? int'(orders[3:0]) : 0) +
        (branch_enable[1] ? int'(orders[7:4]) : 0) + (branch_enable[2] ? int'(orders[11:8]) : 0) +
        (branch_enable[3] ? int'(orders[15:12]) : 0) + (branch_enable[4] ? int'(orders[19:16]) : 0) +
        (branch_enable[5] ? int'(orders[23:20]) : 0) + (branch_enable[6] ? int'(orders[27:24]) : 0) +
        (branch_enable[7] ? int'(orders[31:28]) : 0);
    powers == (branch_enable[0] ? (orders[3:0] == 0 ? 1 : int'(orders[3:0])) : 0) +
        (branch_enable[1] ? (orders[7:4] == 0 ? 1 : int'(orders[7:4])) : 0) +
        (branch_enable[2] ? (orders[11:8] == 0 ? 1 : int'(orders[11:8])) : 0) +
        (branch_enable[3] ? (orders[15:12] == 0 ? 1 : int'(orders[15:12])) : 0) +
        (branch_enable[4] ? (orders[19:16] == 0 ? 1 : int'(orders[19:16])) : 0) +
        (branch_enable[5] ? (orders[23:20] == 0 ? 1 : int'(orders[23:20])) : 0) +
        (branch_enable[6] ? (orders[27:24] == 0 ? 1 : int'(orders[27:24])) : 0) +
        (branch_enable[7] ? (orders[31:28] == 0 ? 1 : int'(orders[31:28])) : 0);
    coefficients inside {[1 : DR_COEFF_MAX]};
  }

  // Summary fields that the test constrains across the two paths
  constraint c_summary {
    branches == int'(branch_enable[0]) + int'(branch_enable[1]) + int'(branch_enable[2]) +
        int'(branch_enable[3]) + int'(branch_enable[4]) + int'(branch_enable[5]) +
        int'(branch_enable[6]) + int'(branch_enable[7]);
    order_zero == ((branch_enable[1] && orders[7:4] == 0) || (branch_enable[2] && orders[11:8] == 0) ||
                   (branch_enable[3] && orders[15:12] == 0) ||
                   (branch_enable[4] && orders[19:16] == 0) ||
                   (branch_enable[5] && orders[23:20] == 0) ||
                   (branch_enable[6] && orders[27:24] == 0) ||
                   (branch_enable[7] && orders[31:28] == 0));
    high_order == ((orders[3:0] >= 4) || (branch_enable[1] && orders[7:4] >= 4) ||
                   (branch_enable[2] && orders[11:8] >= 4) ||
                   (branch_enable[3] && orders[15:12] >= 4) ||
                   (branch_enable[4] && orders[19:16] >= 4) ||
                   (branch_enable[5] && orders[23:20] >= 4) ||
                   (branch_enable[6] && orders[27:24] >= 4) ||
                   (branch_enable[7] && orders[31:28] >= 4));
  }

  function new(string name = "drain basis");
    super.new(name);
  endfunction

  function int order(int k);
    return int'(orders[4*k+:4]);
  endfunction

  function int top_order();
    int top;
    top = 0;
    for (int k = 0; k < DR_MAX_BRANCHES; k++)
    if (branch_enable[k] && order(k) > top) top = order(k);
    return top;
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: branches 0x%02h, orders 0x%08h (%0d coefficients, %0d powers), sample delays 0x%08h, bin delays 0x%08h",
        name,
        branch_enable,
        orders,
        coefficients,
        powers,
        sample_delays,
        bin_delays
    );
  endfunction
endclass

// Where one refusal goes: after how many updates of the path, where in the
// gap between the end of the solve and the lock, and how many software
// accesses meet the drain
class dr_rand_drain_refusal extends dr_rand_item;
  rand int unsigned path;
  rand int unsigned updates_before;
  rand int unsigned placement;
  rand bit          after_fall;
  rand int unsigned drain_accesses;

  constraint c_refusal {
    updates_before inside {[1 : 2]};
    placement inside {[0 : 1000]};
    drain_accesses inside {[1 : 3]};
  }

  function new(string name = "refusal");
    super.new(name);
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s on path %0d after %0d updates, placed at %0d/1000 of the gap, %0d accesses in the drain, edge access %s the fall",
        name,
        path,
        updates_before,
        placement,
        drain_accesses,
        after_fall ? "after" : "before"
    );
  endfunction
endclass

// Both paths adapt. On each path in turn, software commits the idle bank for
// the frame strobe between the end of a solve and the lock of its update,
// with the strobes held back. The loop must abandon the load before any
// request, hold dpd_lock for the drain of the specification, and leave the
// other path alone. After the strobe the path reloads its own set.
class dr_adapt_drain_test extends dr_adapt_protect_base;

  // Drain of the interface specification: 144 cycles per power and a
  // fixed part for the start of the load and the pipeline behind it
  localparam longint CYCLES_PER_POWER = 144;
  localparam longint FIXED_MIN = 12;
  localparam longint FIXED_MAX = 32;

  // The loop reads dpd_status through registers, so a commit judged right
  // after the last solve beat could still keep the update from loading. The
  // pending flag must also be in place a few cycles before the lock rises.
  localparam longint AFTER_SOLVE = 8;
  localparam longint BEFORE_RISE = 3;

  localparam longint JUDGE_DELAY = dr_adapt_sw_lock_test::JUDGE_DELAY;
  localparam longint RESPONSE_DELAY = dr_adapt_sw_lock_test::RESPONSE_DELAY;

  // Solve ends of a path looked at before the refusal is given up
  localparam int unsigned ATTEMPTS = 6;
  localparam longint VISIT_CYCLES = 400_000;

  typedef enum int {
    LOCK_REFUSED,
    ACTUATOR_REFUSED,
    TAKEN,
    BROKEN
  } outcome_e;

  typedef struct {
    int          path;
    string       label;
    dr_dpd_req_t req;
    bit [17:0]   address;
    bit [31:0]   data;
    longint      handshake;
    longint      data_cycle;
    longint      bvalid_cycle;
    bit [1:0]    resp;
    bit [2:0]    refused_bits;
  } access_t;

  dr_rand_drain_basis   basis        [           2];
  dr_rand_drain_refusal plan         [           2];

  // Fixed part of each drain as measured
  longint               fixed_part   [           2];

  // Judgement cycles of the software accesses at each actuator port
  longint               software_at  [DR_MAX_PATHS] [$];

  bit                   hold_strobes;
  int                   phase_cursor;
  longint               post_lag;

  // Visits seen when each refusal was placed
  int                   visits_placed[           2];

  // Two bins each, because draw() puts the two refusals of every run on
  // opposite sides of each boundary
  covergroup cg_drain with function sample (
      int branches,
      int powers,
      bit order_zero,
      int top_order,
      int path,
      int placement,
      bit after_fall
  );
    cp_branches: coverpoint branches {bins few = {[1 : 3]}; bins many = {[4 : 8]};}
    cp_powers: coverpoint powers {bins low = {[1 : 12]}; bins high = {[13 : $]};}
    cp_order_zero: coverpoint order_zero;
    cp_top_order: coverpoint top_order {bins low = {[1 : 3]}; bins high = {[4 : 7]};}
    cp_path: coverpoint path {bins path[] = {[0 : 1]};}
    cp_placement: coverpoint placement {bins early = {[0 : 499]}; bins late = {[500 : 1000]};}
    cp_edge: coverpoint after_fall;
  endgroup

  function new();
    super.new();
    transmit_mask = 8'h03;
    adapt_mask = 8'h03;
    settle = 200;
    cycle_limit = 2_000_000;
    hold_strobes = 0;
    phase_cursor = 0;
    post_lag = 1;
    cg_drain = new();
  endfunction

  virtual task startup();
    super.startup();
    fork
      hold_back_strobes();
    join_none
  endtask

  // Leaves out every strobe while hold_strobes is set, so that a pending
  // commit stays pending
  local task hold_back_strobes();
    forever begin
      @(posedge env.sys.clk);
      if (hold_strobes && longint'(env.strobe.next_strobe()) <= longint'(env.sys.cycle) + 2)
        env.strobe.skip_next();
    end
  endtask

  // Settings

  // The second path lies on the other side of every coverpoint boundary,
  // so each run fills the covergroup. One of the two has at least 13
  // powers, on which a drain off by one cycle per power moves by 13 cycles
  // or more.
  // A basis of three branches or fewer takes an order of 4 or more, because
  // three branches at order 3 or less cannot reach 13 powers.
  function void draw();
    dr_rand_drain_basis   first;
    dr_rand_drain_refusal refusal;
    first = new("path 0 basis");
    first.require(first.randomize() with {
                  coefficients <= 20;
                  (orders & 32'h8888_8888) == 0;
                  high_order == (branches <= 3);
                  });
    basis[0] = first;
    basis[0].print();
    basis[1] = new("path 1 basis");
    basis[1].require(basis[1].randomize() with {
                     coefficients <= 20;
                     (orders & 32'h8888_8888) == 0;
                     (branches >= 4) != (first.branches >= 4);
                     (powers >= 13) != (first.powers >= 13);
                     order_zero != first.order_zero;
                     high_order == (branches <= 3);
                     });
    basis[1].print();
    refusal = new("first refusal");
    refusal.require(refusal.randomize() with {path < 2;});
    plan[0] = refusal;
    plan[1] = new("second refusal");
    plan[1].require(plan[1].randomize() with {
                    path == 1 - refusal.path;
                    (placement >= 500) != (refusal.placement >= 500);
                    after_fall != refusal.after_fall;
                    });
    plan[0].print();
    plan[1].print();
  endfunction

  task configure_bases();
    for (int p = 0; p < 2; p++) begin
      branch_enable = basis[p].branch_enable;
      orders = basis[p].orders;
      sample_delays = basis[p].sample_delays;
      bin_delays = basis[p].bin_delays;
      if (p == 0) configure_engine(0);
      else write_basis(p);
    end
  endtask

  // Probe logs

  // Path of the visit under way in a cycle, from obs_select
  function int visit_at(longint cycle);
    int found;
    found = -1;
    foreach (visit_cycle[i]) if (visit_cycle[i] <= cycle) found = visit_path[i];
    return found;
  endfunction

  // Next end of a solve (phase 5 to 6) on a visit of path p from now on,
  // or -1. Older ones are passed over.
  task wait_solve_end(int p, longint max_cycles, output longint cycle);
    longint deadline;
    longint start;
    start = env.sys.cycle - 1;
    deadline = env.sys.cycle + max_cycles;
    cycle = -1;
    while (longint'(env.sys.cycle) < deadline) begin
      while (phase_cursor < dr_phase_log::changes.size()) begin
        dr_change_t change;
        int previous;
        change   = dr_phase_log::changes[phase_cursor];
        previous = phase_cursor == 0 ? 0 : dr_phase_log::changes[phase_cursor-1].value;
        phase_cursor++;
        if (change.cycle >= start && change.value == dr_adapt_map::PHASE_UPDATE &&
            previous == dr_adapt_map::PHASE_SOLVE && visit_at(
                change.cycle
            ) == p) begin
          cycle = change.cycle;
          return;
        end
      end
      @(posedge env.sys.clk);
    end
  endtask

  // Software accesses

  // A random LUT write, structure write or commit on a path, with the plain
  // registers it needs written first. lut_bank >= 0 asks for a LUT write to
  // that bank.
  task prepare(input int p, input string label, output access_t access, input int lut_bank = -1);
    dr_rand_dpd_op op;
    op = new(label);
    op.c_kind.constraint_mode(0);
    if (lut_bank >= 0)
      op.require(
          op.randomize() with {
          path == p;
          writes == 1;
          kind == dr_tx_tests_pkg::DR_DPD_OP_LUT;
          bank == 1'(lut_bank);
          });
    else
      op.require(op.randomize() with {
                 path == p;
                 writes == 1;
                 kind dist {
                   dr_tx_tests_pkg::DR_DPD_OP_LUT := 4,
                   DR_DPD_OP_STRUCTURE := 2,
                   DR_DPD_OP_COMMIT_IN_GAP := 1,
                   DR_DPD_OP_COMMIT_AT_STROBE := 1
                 };
                 });
    access = '{
        path: p,
        label: label,
        req: '0,
        address: 0,
        data: 0,
        handshake: 0,
        data_cycle: 0,
        bvalid_cycle: 0,
        resp: 0,
        refused_bits: 0
    };
    access.req.bank = op.bank;
    case (op.kind)
      dr_tx_tests_pkg::DR_DPD_OP_LUT: begin
        reg_write("LUT_ADDR", op.lut_addr(), p);
        access.address = reg_addr("LUT_DATA", p);
        access.data = op.entry(0, op.branch == 0 ? 16384 : 0);
        access.req.op = dr_pkg::DR_DPD_OP_LUT;
        access.req.branch = op.branch;
        access.req.bin = op.bin;
        access.req.value = access.data;
      end
      DR_DPD_OP_STRUCTURE: begin
        dr_rand_dpd dpd;
        dpd = new({label, " structure"});
        dpd.require(dpd.randomize() with {branches[0] == 1;});
        reg_write("STRUCT_SAMPLE_DELAY", dpd.sample_delays, p);
        reg_write("STRUCT_BIN_DELAY", dpd.bin_delays, p);
        access.address = reg_addr("STRUCT_WRITE", p);
        access.data = {23'd0, op.bank, dpd.branches};
        access.req.op = dr_pkg::DR_DPD_OP_STRUCT;
        access.req.structure.enable = dpd.branches;
        access.req.structure.sample_delay = dpd.sample_delays;
        access.req.structure.bin_delay = dpd.bin_delays;
      end
      default: begin
        access.address = reg_addr("DPD_COMMIT", p);
        access.req.op = dr_pkg::DR_DPD_OP_COMMIT;
        access.req.at_strobe = op.kind == DR_DPD_OP_COMMIT_AT_STROBE;
        access.data = {30'd0, access.req.at_strobe, op.bank};
      end
    endcase
  endtask

  function access_t commit_access(int p, bit bank, string label);
    access_t access;
    access = '{
        path: p,
        label: label,
        req: '0,
        address: reg_addr("DPD_COMMIT", p),
        data: {30'd0, 1'b1, bank},
        handshake: 0,
        data_cycle: 0,
        bvalid_cycle: 0,
        resp: 0,
        refused_bits: 0
    };
    access.req.op = dr_pkg::DR_DPD_OP_COMMIT;
    access.req.bank = bank;
    access.req.at_strobe = 1;
    return access;
  endfunction

  // Sends an access so that the arbiter judges it in cycle judged, or at
  // once when judged is negative, then reads and clears DPD_REFUSED
  task send(inout access_t access, input longint judged);
    dr_axil_item item;
    bit [31:0] refused;
    if (judged >= 0) begin
      longint target;
      target = judged - JUDGE_DELAY - post_lag;
      if (longint'(env.sys.cycle) > target)
        info($sformatf("%s: aimed at cycle %0d, posted late", access.label, judged));
      wait_until(target);
    end
    item = env.axil.post_write(access.address, access.data);
    env.axil.wait_done(item);
    access.handshake = longint'(item.addr_cycle);
    access.data_cycle = longint'(item.data_cycle);
    access.bvalid_cycle = longint'(item.bvalid_cycle);
    access.resp = item.resp;
    post_lag = access.handshake - longint'(item.issue_cycle);
    software_at[access.path].push_back(access.handshake + JUDGE_DELAY);
    reg_read("DPD_REFUSED", refused, access.path);
    access.refused_bits = refused[2:0];
    if (refused[2:0] != 0) reg_write("DPD_REFUSED", refused, access.path);
  endtask

  // The access against the lock in its judgement cycle and against the
  // requests at the actuator port
  function outcome_e judge(access_t access);
    longint judged;
    bit locked;
    bit found;
    bit actuator_refused;
    bit [2:0] bit_of_kind;
    string what;

    judged = access.handshake + JUDGE_DELAY;
    locked = dr_lock_log::bit_at(access.path, judged);
    what = $sformatf(
        "%s: path %0d write 0x%08h to 0x%05h, handshake in cycle %0d, lock %0b in cycle %0d",
        access.label,
        access.path,
        access.data,
        access.address,
        access.handshake,
        locked,
        judged
    );
    bit_of_kind = access.req.op == dr_pkg::DR_DPD_OP_LUT ? 3'b001 :
        access.req.op == dr_pkg::DR_DPD_OP_STRUCT ? 3'b010 : 3'b100;

    if (access.data_cycle != access.handshake) begin
      dr_report::error(
          $sformatf("%s: data taken in cycle %0d, not with the address", what, access.data_cycle));
      return BROKEN;
    end
    if (access.bvalid_cycle != access.handshake + RESPONSE_DELAY) begin
      dr_report::error($sformatf(
                       "%s: bvalid in cycle %0d, expected %0d",
                       what,
                       access.bvalid_cycle,
                       access.handshake + RESPONSE_DELAY
                       ));
      return BROKEN;
    end

    found = 0;
    actuator_refused = 0;
    foreach (adapt.requests_seen[access.path][i]) begin
      dr_adapt_listener::port_request_t seen;
      seen = adapt.requests_seen[access.path][i];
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
      if (found) dr_report::error($sformatf("%s: reached the actuator under the lock", what));
      else if (access.resp != SLVERR)
        dr_report::error($sformatf("%s: answered %s under the lock", what, resp_name(access.resp)));
      else if (access.refused_bits != bit_of_kind)
        dr_report::error(
            $sformatf(
            "%s: DPD_REFUSED reads 0x%0h, expected 0x%0h", what, access.refused_bits, bit_of_kind));
      else begin
        info($sformatf("%s, refused by the lock", what));
        return LOCK_REFUSED;
      end
      return BROKEN;
    end

    if (!found) begin
      dr_report::error($sformatf("%s: not at the actuator port in the judgement cycle", what));
      return BROKEN;
    end
    if (access.resp != (actuator_refused ? SLVERR : OKAY)) begin
      dr_report::error($sformatf(
                       "%s: answered %s, the actuator %s it",
                       what,
                       resp_name(
                           access.resp
                       ),
                       actuator_refused ? "refused" : "took"
                       ));
      return BROKEN;
    end
    if (access.refused_bits != (actuator_refused ? bit_of_kind : 3'b000)) begin
      dr_report::error($sformatf(
                       "%s: DPD_REFUSED reads 0x%0h after the actuator %s it",
                       what,
                       access.refused_bits,
                       actuator_refused ? "refused" : "took"
                       ));
      return BROKEN;
    end
    info($sformatf(
         "%s, reached the actuator, which %s it", what, actuator_refused ? "refused" : "took"));
    return actuator_refused ? ACTUATOR_REFUSED : TAKEN;
  endfunction

  // Requests at the port of a path in cycles first to last that no software
  // access of the test made, so the loop's
  function int loop_requests(int p, longint first, longint last);
    int count;
    count = 0;
    foreach (adapt.requests_seen[p][i]) begin
      longint at;
      bit ours;
      at = adapt.requests_seen[p][i].cycle;
      if (at < first || at > last) continue;
      ours = 0;
      foreach (software_at[p][j]) if (software_at[p][j] == at) ours = 1;
      if (!ours) count++;
    end
    return count;
  endfunction

  // Cycles from the end of a solve to the lock of its update on a path, as
  // the visits so far showed them, or -1
  function longint rise_offset(int p);
    longint offset;
    offset = -1;
    foreach (dr_phase_log::changes[i]) begin
      longint solved;
      longint rise;
      if (i == 0) continue;
      if (dr_phase_log::changes[i].value != dr_adapt_map::PHASE_UPDATE ||
          dr_phase_log::changes[i-1].value != dr_adapt_map::PHASE_SOLVE)
        continue;
      solved = dr_phase_log::changes[i].cycle;
      if (visit_at(solved) != p) continue;
      rise = dr_lock_log::bit_change(p, 1, solved);
      if (rise < 0 || rise - solved > 2000) continue;
      if (offset >= 0 && rise - solved != offset)
        info($sformatf(
             "path %0d: lock rose %0d cycles after the solve in cycle %0d, %0d before",
             p,
             rise - solved,
             solved,
             offset
             ));
      if (offset < 0 || rise - solved < offset) offset = rise - solved;
    end
    return offset;
  endfunction

  // Solve ends on visits of a path before cycle limit
  function int solves_before(int p, longint limit);
    int count;
    count = 0;
    foreach (dr_phase_log::changes[i]) begin
      if (i == 0 || dr_phase_log::changes[i].cycle >= limit) continue;
      if (dr_phase_log::changes[i].value == dr_adapt_map::PHASE_UPDATE &&
          dr_phase_log::changes[i-1].value == dr_adapt_map::PHASE_SOLVE &&
          visit_at(
              dr_phase_log::changes[i].cycle
          ) == p)
        count++;
    end
    return count;
  endfunction

  // One refusal

  // Waits for a solve end of the path that can take the refusal and places
  // the commit of the idle bank in the gap before the lock
  task place(int index, output longint solved, output bit placed);
    dr_rand_drain_refusal refusal;
    int p;
    longint rise;
    longint fall;
    access_t access;
    outcome_e outcome;

    refusal = plan[index];
    p = refusal.path;
    placed = 0;
    for (int attempt = 0; attempt < int'(refusal.updates_before) + ATTEMPTS; attempt++) begin
      longint offset;
      longint gap;
      longint judged;
      bit idle;

      wait_solve_end(p, VISIT_CYCLES, solved);
      if (solved < 0) begin
        dr_report::error($sformatf("path %0d: no solve ended within %0d cycles", p, VISIT_CYCLES));
        return;
      end
      offset = rise_offset(p);
      idle   = !model.path[p].dpd.active_bank;
      if (solves_before(
              p, solved
          ) < int'(refusal.updates_before) || offset < 0 || !model.path[p].dpd.bank_valid[idle] ||
              model.path[p].dpd.bank_pending[0] || model.path[p].dpd.bank_pending[1]) begin
        wait_lock(p, 1, solved, 4000, rise);
        continue;
      end

      gap = offset - AFTER_SOLVE - BEFORE_RISE;
      if (gap < 0) begin
        dr_report::error($sformatf(
                         "path %0d: the lock rises %0d cycles after the solve, too soon to place a commit",
                         p,
                         offset
                         ));
        return;
      end
      judged = solved + AFTER_SOLVE + gap * longint'(refusal.placement) / 1000;
      hold_strobes = 1;
      visits_placed[index] = visit_path.size();
      access = commit_access(p, idle, $sformatf("refusal %0d commit", index));
      send(access, judged);
      run_cycles(4);
      outcome = judge(access);
      rise = dr_lock_log::bit_change(p, 1, solved);
      if (outcome == TAKEN && model.path[p].dpd.bank_pending[idle] &&
          (rise < 0 || rise > access.handshake + JUDGE_DELAY)) begin
        info($sformatf(
             "path %0d: bank %0d pending from the commit judged in cycle %0d, %0d cycles after the solve ended in cycle %0d, lock expected %0d after it",
             p,
             idle,
             access.handshake + JUDGE_DELAY,
             access.handshake + JUDGE_DELAY - solved,
             solved,
             offset
             ));
        placed = 1;
        return;
      end

      // Too late, so the load goes ahead and the next solve is tried. A
      // commit that became pending after the lock waits for its strobe.
      info($sformatf(
           "path %0d: the commit of bank %0d judged in cycle %0d, %0d after the solve, came too late",
           p,
           idle,
           access.handshake + JUDGE_DELAY,
           access.handshake + JUDGE_DELAY - solved
           ));
      hold_strobes = 0;
      wait_lock(p, 0, solved, VISIT_CYCLES, fall);
      if (model.path[p].dpd.bank_pending[idle]) env.strobe.wait_strobe();
    end
    dr_report::error($sformatf("path %0d: no update could be refused", p));
  endtask

  task refuse(int index, output bit placed);
    dr_rand_drain_refusal refusal;
    dr_rand_drain_basis set;
    int p;
    int q;
    int commits_before;
    int lock_refused;
    int reached;
    longint solved;
    longint rise;
    longint fall;
    longint other_rise;
    longint drain_min;
    longint drain_max;
    longint first_low;
    longint last_high;
    longint edge_cycle;
    longint judged;
    access_t access;
    outcome_e outcome;

    refusal = plan[index];
    p = refusal.path;
    q = 1 - p;
    set = basis[p];
    place(index, solved, placed);
    if (!placed) return;
    commits_before = adapt.commit_count(p);

    // The update still starts its load
    wait_lock(p, 1, solved, 4000, rise);
    if (rise < 0) begin
      dr_report::error($sformatf(
                       "path %0d: no load after the solve that ended in cycle %0d", p, solved));
      hold_strobes = 0;
      placed = 0;
      return;
    end

    // The lock is high from rise to last_high at least and low from
    // first_low on at the latest
    drain_min = CYCLES_PER_POWER * longint'(set.powers) + FIXED_MIN;
    drain_max = CYCLES_PER_POWER * longint'(set.powers) + FIXED_MAX;
    last_high = rise + drain_min - 1;
    first_low = rise + drain_max;
    edge_cycle = refusal.after_fall ? first_low : last_high;
    lock_refused = 0;
    reached = 0;

    // Requests to the path inside the drain, the first at once and the rest
    // at random as long as they fit before the edge. The other path takes
    // one after the first.
    begin
      longint targets[$];
      targets.push_back(-1);
      for (int i = 1; i < int'(refusal.drain_accesses); i++)
      targets.push_back(rise + longint'($urandom_range(int'(drain_min) - 40, 0)));
      targets.sort();
      foreach (targets[i]) begin
        if (i > 0 && longint'(env.sys.cycle) + 80 > edge_cycle) break;
        prepare(p, $sformatf("refusal %0d drain access %0d", index, i), access);
        send(access, targets[i] < longint'(env.sys.cycle) + 16 ? -1 : targets[i]);
        run_cycles(4);
        judged  = access.handshake + JUDGE_DELAY;
        outcome = judge(access);
        if (outcome == LOCK_REFUSED) lock_refused++;
        if (judged <= last_high)
          check(outcome == LOCK_REFUSED, $sformatf(
                "%s: judged in cycle %0d, inside the drain, and not refused by the lock",
                access.label,
                judged
                ));
        if (i > 0) continue;

        prepare(q, $sformatf("refusal %0d access to path %0d", index, q), access,
                int'(!model.path[q].dpd.active_bank));
        send(access, -1);
        run_cycles(4);
        judged = access.handshake + JUDGE_DELAY;
        check(judge(access) == TAKEN, $sformatf(
              "%s was not taken during the drain of path %0d", access.label, p));
        if (judged > last_high) info($sformatf("%s came after the drain", access.label));
      end
    end

    // The edge of the drain
    prepare(p, $sformatf("refusal %0d edge access", index), access);
    send(access, edge_cycle);
    wait_lock(p, 0, rise, drain_max + 4000, fall);
    run_cycles(8);
    judged  = access.handshake + JUDGE_DELAY;
    outcome = judge(access);
    if (outcome == LOCK_REFUSED) lock_refused++;
    else if (outcome != BROKEN) reached++;
    if (judged <= last_high)
      check(outcome == LOCK_REFUSED, $sformatf(
            "%s: judged in cycle %0d, inside the drain, and not refused by the lock",
            access.label,
            judged
            ));
    if (judged >= first_low)
      check(outcome == ACTUATOR_REFUSED, $sformatf(
            "%s: judged in cycle %0d, after the drain, and did not reach the actuator",
            access.label,
            judged
            ));
    if (fall < 0) begin
      dr_report::error($sformatf("path %0d: the lock that rose in cycle %0d never fell", p, rise));
      hold_strobes = 0;
      placed = 0;
      return;
    end

    // The drain against the specification
    fixed_part[index] = fall - rise - CYCLES_PER_POWER * longint'(set.powers);
    note($sformatf(
         "path %0d: dpd_lock high from cycle %0d to %0d, %0d cycles for %0d powers, fixed part %0d",
         p,
         rise,
         fall - 1,
         fall - rise,
         set.powers,
         fixed_part[index]
         ));
    check(fall - rise >= drain_min && fall - rise <= drain_max, $sformatf(
          "path %0d: the abandoned load held dpd_lock for %0d cycles, expected %0d to %0d for %0d powers",
          p,
          fall - rise,
          drain_min,
          drain_max,
          set.powers
          ));

    // After the drain every request reaches the actuator, which refuses it
    // while the bank is pending
    repeat ($urandom_range(
        2, 1
    )) begin
      run_cycles($urandom_range(200, 10));
      prepare(p, $sformatf("refusal %0d access after the drain", index), access);
      send(access, -1);
      run_cycles(4);
      outcome = judge(access);
      check(outcome == ACTUATOR_REFUSED, $sformatf(
            "%s: expected to reach the actuator and be refused as pending", access.label));
      if (outcome == ACTUATOR_REFUSED) reached++;
    end
    check(lock_refused > 0, $sformatf("path %0d: no access was refused inside the drain", p));
    check(reached > 0, $sformatf("path %0d: no access reached the actuator after the drain", p));

    // Nothing from the loop, on the refused path or the other one
    check(loop_requests(p, rise, env.sys.cycle) == 0, $sformatf(
          "path %0d: %0d loop requests at the actuator after the pending commit",
          p,
          loop_requests(
              p, rise, env.sys.cycle
          )
          ));
    check(adapt.commit_count(p) == commits_before, $sformatf(
          "path %0d: the abandoned load committed", p));
    other_rise = dr_lock_log::bit_change(q, 1, rise);
    check(other_rise < 0 || other_rise >= fall, $sformatf(
          "path %0d: its lock rose during the drain of path %0d", q, p));
    check(loop_requests(q, rise, fall) == 0, $sformatf(
          "path %0d: loop requests during the drain of path %0d", q, p));

    cg_drain.sample(int'(set.branches), int'(set.powers), set.order_zero, set.top_order(), p,
                    int'(refusal.placement), refusal.after_fall);
  endtask

  // After a refusal the other path is visited, the strobe swaps in the
  // software bank, software writes the path again and the loop reloads its
  // own set
  task recover(int index);
    int p;
    int q;
    int visits;
    int other_commits;
    int commits;
    int last_loop;
    bit taken;
    longint deadline;
    dr_adapt_listener::set_t loop_set;
    dr_adapt_listener::set_t restored;
    access_t access;
    outcome_e outcome;

    p = plan[index].path;
    q = 1 - p;
    commits = adapt.commit_count(p);
    other_commits = adapt.commit_count(q);

    // The loop commits immediately, software commit of the refusal does not
    last_loop = -1;
    foreach (adapt.commits[p][i]) if (!adapt.commits[p][i].at_strobe) last_loop = i;
    if (last_loop < 0) begin
      dr_report::error($sformatf("path %0d: no loop commit before the refusal", p));
      return;
    end
    loop_set = adapt.commits[p][last_loop];

    // The next visit passes over the pending path
    visits   = visits_placed[index];
    deadline = env.sys.cycle + VISIT_CYCLES;
    while (visit_path.size() <= visits && longint'(env.sys.cycle) < deadline) run_cycles(20);
    if (visit_path.size() <= visits) begin
      dr_report::error($sformatf("no visit after the refusal on path %0d", p));
      hold_strobes = 0;
      return;
    end
    check(visit_path[visits] == q, $sformatf(
          "the visit after the refusal on path %0d went to path %0d", p, visit_path[visits]));

    // The strobe
    hold_strobes = 0;
    env.strobe.wait_strobe();
    run_cycles(8);
    check(
        model.path[p].dpd.active_bank == !loop_set.bank && !model.path[p].dpd.bank_pending[0] &&
              !model.path[p].dpd.bank_pending[1],
        $sformatf("path %0d: bank %0d not active after the strobe", p, !loop_set.bank));
    check(loop_requests(p, visit_cycle[visits], env.sys.cycle) == 0, $sformatf(
          "path %0d: loop requests while its bank was pending", p));

    // A write to the bank that the loop left is taken once nothing is
    // pending. The loop may lock the path again for its reload, so the
    // write waits for the lock to be low.
    taken = 0;
    for (int attempt = 0; attempt < 3 && !taken; attempt++) begin
      deadline = env.sys.cycle + VISIT_CYCLES;
      while (dr_lock_log::bit_at(
          p, env.sys.cycle - 1
      ) && longint'(env.sys.cycle) < deadline)
      run_cycles(1);
      prepare(p, $sformatf("refusal %0d access after the strobe", index), access,
              int'(loop_set.bank));
      send(access, -1);
      run_cycles(4);
      outcome = judge(access);
      taken   = outcome == TAKEN;
      check(outcome == TAKEN || outcome == LOCK_REFUSED, $sformatf(
            "%s: neither taken nor refused by the lock", access.label));
    end
    check(taken, $sformatf("path %0d: no write taken after the strobe", p));

    // The other path commits, then the loop puts its own set back
    wait_commit(p, commits + 1, 2 * VISIT_CYCLES);
    if (adapt.commit_count(p) <= commits) return;
    check(adapt.commit_count(q) > other_commits, $sformatf(
          "path %0d: no commit between the refusal on path %0d and its reload", q, p));
    restored = adapt.commits[p][commits];
    check(!restored.at_strobe && restored.structure == loop_set.structure, $sformatf(
          "path %0d: the set came back with another structure", p));
    for (int k = 0; k < DR_MAX_BRANCHES; k++)
      if (loop_set.structure.enable[k])
        for (int b = 0; b < 128; b++)
          if (restored.lut[k][b] != loop_set.lut[k][b]) begin
            dr_report::error($sformatf(
                             "path %0d: branch %0d bin %0d of the reloaded set is 0x%08h, the loop's set held 0x%08h",
                             p,
                             k,
                             b,
                             restored.lut[k][b],
                             loop_set.lut[k][b]
                             ));
            return;
          end
    note($sformatf("path %0d: the loop reloaded its set in cycle %0d", p, restored.cycle));
  endtask

  virtual task run();
    bit placed;

    if (dr_lock_log::probes != 1 || dr_phase_log::probes != 1) begin
      dr_report::error($sformatf(
                       "%0d lock probes and %0d phase probes bound, expected one each",
                       dr_lock_log::probes,
                       dr_phase_log::probes
                       ));
      return;
    end
    if (env.paths != 2) begin
      dr_report::error($sformatf("the test needs the two-path build, this one has %0d", env.paths));
      return;
    end
    draw();
    configure_paths();
    configure_bases();
    start_paths();
    adapt.log_requests = 1;
    env.axil.max_valid_delay = 0;
    env.axil.ready_percent = 100;
    start_loop(adapt_mask);

    for (int index = 0; index < 2; index++) begin
      refuse(index, placed);
      if (!placed) return;
      recover(index);
    end
    note($sformatf(
         "fixed part of the drain: %0d cycles on path %0d (%0d powers), %0d on path %0d (%0d powers)",
         fixed_part[0],
         plan[0].path,
         basis[plan[0].path].powers,
         fixed_part[1],
         plan[1].path,
         basis[plan[1].path].powers
         ));
    stop_loop();
    wait_idle_loop(VISIT_CYCLES);
  endtask

endclass
