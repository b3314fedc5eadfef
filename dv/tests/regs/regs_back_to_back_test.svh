// Back-to-back and stalled AXI4-Lite traffic against the register model
class regs_back_to_back_test extends dr_regs_test_base;
  int unsigned batch_size = 64;

  // Writes whose address and data were taken in different cycles
  int unsigned split_writes;

  virtual task run();
    // Full rate, then random valid delays and response stalls
    env.axil.max_valid_delay = 0;
    env.axil.ready_percent   = 100;
    run_batches(4, 1);
    env.axil.max_valid_delay = 3;
    env.axil.ready_percent   = 50;
    run_batches(8, 0);
    env.axil.max_valid_delay = 1;
    env.axil.ready_percent   = 80;
    run_batches(8, 0);
    info($sformatf("%0d writes had address and data taken in different cycles", split_writes));
    check(split_writes >= 16, "too few writes with address and data in different cycles");
  endtask

  // Registers that hold what is written and have no side effect
  local function void plain_registers(output bit [17:0] addrs[$]);
    addrs.delete();
    foreach (dr_reg_map::defs[i]) begin
      dr_reg_def_t def = dr_reg_map::defs[i];
      if (def.access != DR_ACCESS_RW || def.name == "CTRL" || def.engine) continue;
      for (int p = 0; p < (def.per_path ? env.paths : 1); p++)
      for (int e = 0; e < def.count; e++) addrs.push_back(dr_reg_map::address(def.name, p, e));
    end
  endfunction

  local function bit [17:0] pick_read_address(const ref bit [17:0] plain[$]);
    case ($urandom_range(
        9, 0
    ))
      0: return dr_reg_map::address("ID");
      1: return dr_reg_map::address("BUILD");
      2: return 18'h00020 + 4 * $urandom_range(55, 0);
      3:
      return dr_reg_map::PATH_BASE + dr_reg_map::PATH_STRIDE * env.paths + 4 * $urandom_range(3, 0);
      default: return plain[$urandom_range(plain.size()-1, 0)];
    endcase
  endfunction

  // Legal values only, out-of-range settings are not the subject here
  local function bit [31:0] random_value(bit [17:0] addr);
    dr_reg_def_t def;
    int path;
    int element;
    bit [31:0] value = $urandom();
    void'(model.decode(addr, def, path, element));
    case (def.name)
      "TDD_RAMP": value[3:0] = value[3:0] % 9;
      "PATH_CTRL": value[2:1] = value[2:1] % 3;
      "CAR_CFG": value[2:1] = value[2:1] % 3;
      "CFR1_CFG", "CFR2_CFG": value[21:16] = 16 + value[21:16] % 17;
      default: ;
    endcase
    return value;
  endfunction

  local task run_batches(int unsigned batches, bit full_rate);
    bit [17:0] plain[$];
    plain_registers(plain);
    repeat (batches) begin
      bit          [17:0] write_addrs[$];
      bit                 written    [bit [17:0]];
      dr_axil_item        writes     [$];
      dr_axil_item        reads      [$];
      bit          [31:0] expected   [$];
      bit          [31:0] masks      [$];

      // Writes go to one half of the plain registers, reads to the rest, so
      // the order between the two channels does not matter
      repeat (batch_size) begin
        bit [17:0] addr = plain[$urandom_range(plain.size()-1, 0)];
        write_addrs.push_back(addr);
        written[addr] = 1;
      end
      foreach (write_addrs[i]) begin
        bit [31:0] value = random_value(write_addrs[i]);
        writes.push_back(env.axil.post_write(write_addrs[i], value));
      end
      repeat (batch_size) begin
        bit [17:0] addr;
        bit [31:0] value;
        bit [31:0] mask;
        do addr = pick_read_address(plain); while (written.exists(addr));
        model.predict_read(addr, value, mask);
        reads.push_back(env.axil.post_read(addr));
        expected.push_back(value);
        masks.push_back(mask);
      end
      env.axil.wait_idle();

      foreach (writes[i]) begin
        check(!writes[i].aborted, "write aborted");
        if (writes[i].addr_cycle != writes[i].data_cycle) split_writes++;
        check_write(writes[i].addr, writes[i].data, writes[i].resp);
      end
      foreach (reads[i]) begin
        bit [1:0] resp = model.response(reads[i].addr);
        if (reads[i].resp != resp)
          dr_report::error($sformatf(
                           "read 0x%05h: response %s, expected %s",
                           reads[i].addr,
                           resp_name(
                               reads[i].resp
                           ),
                           resp_name(
                               resp
                           )
                           ));
        if ((reads[i].data & masks[i]) != (expected[i] & masks[i]))
          dr_report::error(
              $sformatf(
              "read 0x%05h: 0x%08h, expected 0x%08h", reads[i].addr, reads[i].data, expected[i]));
      end

      // One transfer per cycle on each channel when nothing stalls
      if (full_rate) begin
        for (int i = 1; i < writes.size(); i++) begin
          check(writes[i].data_cycle == writes[i].addr_cycle, $sformatf(
                "write %0d data accepted at %0d, its address at %0d",
                i,
                writes[i].data_cycle,
                writes[i].addr_cycle
                ));
          check(writes[i].addr_cycle == writes[i-1].addr_cycle + 1, $sformatf(
                "write %0d address accepted at %0d, previous at %0d",
                i,
                writes[i].addr_cycle,
                writes[i-1].addr_cycle
                ));
          check(writes[i].resp_cycle == writes[i-1].resp_cycle + 1, $sformatf(
                "write %0d response at %0d, previous at %0d",
                i,
                writes[i].resp_cycle,
                writes[i-1].resp_cycle
                ));
        end
        for (int i = 1; i < reads.size(); i++) begin
          check(reads[i].addr_cycle == reads[i-1].addr_cycle + 1, $sformatf(
                "read %0d address accepted at %0d, previous at %0d",
                i,
                reads[i].addr_cycle,
                reads[i-1].addr_cycle
                ));
          check(
              reads[i].resp_cycle == reads[i-1].resp_cycle + 1, $sformatf(
              "read %0d data at %0d, previous at %0d", i, reads[i].resp_cycle, reads[i-1].resp_cycle
              ));
        end
      end
    end

    // Everything reads back as the model expects
    begin
      bit [17:0] addrs[$];
      bit [31:0] data;
      all_addresses(addrs);
      foreach (addrs[i]) checked_read(addrs[i], data);
    end
  endtask
endclass
