// Random actuator traffic: LUT writes, structures and commits on every path

typedef enum {
  DR_DPD_OP_LUT,
  DR_DPD_OP_STRUCTURE,
  DR_DPD_OP_STRUCTURE_COMMIT,
  DR_DPD_OP_COMMIT_IN_GAP,
  DR_DPD_OP_COMMIT_AT_STROBE,
  DR_DPD_OP_ENABLE
} dr_dpd_op_e;

// One operation: its kind, path, bank, LUT address and the entries it writes
class dr_rand_dpd_op extends dr_rand_item;
  localparam int unsigned LUT_ENTRIES = 128;

  rand dr_dpd_op_e         kind;
  rand int unsigned        path;
  rand bit                 bank;
  rand bit          [ 2:0] branch;
  rand bit          [ 6:0] bin;
  rand int unsigned        writes;

  // The entries are drawn as free 16-bit fields and folded into the range by
  // entry(). Verilator's solver returns sparse bit patterns, mostly near zero
  // or all ones, for a field under a range constraint, and it is slow.
  rand bit          [15:0] re_draw[LUT_ENTRIES];
  rand bit          [15:0] im_draw[LUT_ENTRIES];

  // Entries lie in -spread to +spread on both parts
  int unsigned             spread = 1200;

  // A dist of a class constraint is a hard choice in Verilator, which an
  // inline constraint cannot override, so a draw of one kind turns this off
  constraint c_kind {
    kind dist {
      DR_DPD_OP_LUT := 4,
      DR_DPD_OP_STRUCTURE := 2,
      DR_DPD_OP_STRUCTURE_COMMIT := 1,
      DR_DPD_OP_COMMIT_IN_GAP := 1,
      DR_DPD_OP_COMMIT_AT_STROBE := 1,
      DR_DPD_OP_ENABLE := 1
    };
  }

  constraint c_path {path < DR_MAX_PATHS;}

  constraint c_writes {writes inside {[1 : LUT_ENTRIES]};}

  function new(string name = "dpd_op");
    super.new(name);
  endfunction

  // LUT_ADDR as the register section packs it
  function bit [31:0] lut_addr();
    return {19'd0, bank, 1'b0, branch, 1'b0, bin};
  endfunction

  function int fold(bit [15:0] draw);
    return int'(draw % (2 * spread + 1)) - int'(spread);
  endfunction

  function bit [31:0] entry(int index, int re_offset = 0);
    return {16'(fold(im_draw[index])), 16'(fold(re_draw[index]) + re_offset)};
  endfunction

  virtual function string convert2string();
    return $sformatf("%s %s on path %0d, bank %0d, branch %0d, bin %0d, %0d writes", name,
                     kind.name(), path, bank, branch, bin, writes);
  endfunction
endclass

// Random LUT, structure and commit traffic with DPD enables changing at the
// commits, scored at the DAC and on every actuator response
class dr_tx_dpd_random_test extends dr_tx_actuator_base;

  localparam int unsigned TRAFFIC_WRITES = 4;

  int unsigned operations = 250;

  function new();
    cycle_limit = 900_000;
  endfunction

  // An immediate swap only in the gap between the two windows of a frame
  task commit_now_in_gap(int p, bit bank);
    longint gap;
    gap = longint'(env.strobe.next_strobe()) - frame_length / 2;
    if (gap < longint'(env.sys.cycle) + 20) gap += frame_length;
    wait_until(gap - 20);
    dpd_commit(p, bank, 0);
  endtask

  // Every branch of a bank, so no enabled branch can read an unwritten entry.
  // Branch 0 sits near unity gain.
  task load_drawn_set(int p, bit wanted_bank);
    dr_rand_dpd_op set;
    set = new($sformatf("path %0d bank %0d set", p, wanted_bank));
    set.c_kind.constraint_mode(0);
    for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
      bit [31:0] entries[128];
      set.require(set.randomize() with {
        kind == DR_DPD_OP_LUT;
        path == p;
        bank == wanted_bank;
        branch == 3'(k);
        bin == 0;
        writes == dr_rand_dpd_op::LUT_ENTRIES;
      });
      foreach (entries[b]) entries[b] = set.entry(b, (k == 0) ? 16384 : 0);
      load_lut(p, wanted_bank, k, entries);
    end
    write_structure(p, wanted_bank, 8'h01, 0, 0);
  endtask

  virtual task run();
    dr_rand_path   cfgs[$];
    dr_rand_dpd_op op;

    apply_tdd(draw_table(frame_length / 2, 256, frame_length / 2 - 256, 3));
    for (int p = 0; p < env.paths; p++) begin
      cfgs.push_back(draw_path(p, 0, 0, 0, 0, 0, 1));
      apply_path(p, cfgs[p]);
      fill_sources(p, cfgs[p], 4096);
      load_drawn_set(p, 1);
      dpd_commit(p, 1, 0);
      load_drawn_set(p, 0);
    end
    write_path_enables(cfgs);
    arm_commit();
    start_strobes(3000);
    wait_until(first_strobe + 2);
    start_all_sources();

    op = new("operation");
    for (int n = 0; n < operations; n++) begin
      int p;
      op.require(op.randomize() with {
        path < env.paths;
        writes <= TRAFFIC_WRITES;
      });
      op.print();
      p = op.path;
      wait_clear_of_strobe();
      case (op.kind)
        DR_DPD_OP_LUT: begin
          reg_write("LUT_ADDR", op.lut_addr(), p);
          for (int k = 0; k < op.writes; k++) begin
            wait_clear_of_strobe();
            raw_write(reg_addr("LUT_DATA", p), op.entry(k));
          end
        end
        DR_DPD_OP_STRUCTURE: random_structure(p, op.bank);
        DR_DPD_OP_STRUCTURE_COMMIT: begin
          // A structure write again makes a bank valid after LUT writes
          bit bank;
          bank = !model.path[p].dpd.active_bank;
          random_structure(p, bank);
          dpd_commit(p, bank, 1);
        end
        DR_DPD_OP_COMMIT_IN_GAP: commit_now_in_gap(p, op.bank);
        DR_DPD_OP_COMMIT_AT_STROBE: dpd_commit(p, op.bank, 1);
        default: begin
          dr_rand_txout settings;
          settings = new($sformatf("path %0d output", p));
          settings.require(settings.randomize());
          wait_early_in_frame();
          set_path_ctrl(p, settings.dpd_enable, 0);
          arm_commit();
        end
      endcase
    end
    wait_until(env.strobe.next_strobe() + frame_length + 400);
    check(listener.checked_responses >= env.paths * 2 * 1025 + operations,
          "actuator responses checked");
  endtask

endclass
