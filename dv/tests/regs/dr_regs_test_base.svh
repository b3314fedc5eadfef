// Shared helpers of the register tests
virtual class dr_regs_test_base extends dr_test_base;
  dr_regs_model model;

  virtual task startup();
    super.startup();
    model = new(
        env.paths,
        dr_reg_map::build_value(
            env.cfg.paths, env.cfg.carriers, env.cfg.generators, env.cfg.branches
        )
    );
  endtask

  // Named write that must answer OKAY, followed by the model
  task set_reg(string name, bit [31:0] value, int path = 0, int element = 0);
    reg_write(name, value, path, element);
    model.write(reg_addr(name, path, element), value);
  endtask

  // A drawn window table and path written through set_reg
  task set_tdd(dr_rand_tdd tdd);
    tdd.print();
    set_reg("TDD_FRAME_LENGTH", 32'(tdd.frame_length));
    set_reg("TDD_PERIOD", 32'(tdd.period));
    set_reg("TDD_RAMP", 32'(tdd.ramp_log2));
    for (int w = 0; w < DR_WINDOWS; w++) begin
      set_reg("WIN_START", tdd.start_word(w), 0, w);
      set_reg("WIN_STOP", 32'(tdd.window_stop[w]), 0, w);
    end
  endtask

  task set_path(int p, dr_rand_path cfg);
    cfg.print();
    set_reg("PATH_CTRL", cfg.ctrl_word(), p);
    set_reg("CFR1_CFG", cfg.cfr_word(0), p);
    set_reg("CFR2_CFG", cfg.cfr_word(1), p);
    set_reg("CLIP_CFG", 32'(cfg.clip), p);
    set_reg("TX_GAIN", {cfg.backoff_gain, cfg.tx_gain}, p);
    for (int c = 0; c < env.carriers; c++) begin
      dr_rand_carrier carrier;
      carrier = cfg.carriers[c];
      set_reg("CAR_CFG", {carrier.gain, 13'd0, 2'(carrier.rate), carrier.enable}, p, c);
      set_reg("CAR_NCO", carrier.step(), p, c);
    end
  endtask

  // Raw transfer checked against the model, the model follows OKAY writes
  task checked_write(bit [17:0] addr, bit [31:0] data);
    bit [1:0] resp;
    env.axil.write(addr, data, resp);
    check_write(addr, data, resp);
  endtask

  function void check_write(bit [17:0] addr, bit [31:0] data, bit [1:0] resp);
    bit [1:0] expected = model.response(addr, 1);
    if (resp != expected)
      dr_report::error(
          $sformatf(
          "write 0x%05h: response %s, expected %s", addr, resp_name(resp), resp_name(expected)));
    if (resp == OKAY) model.write(addr, data);
  endfunction

  task checked_read(bit [17:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    env.axil.read(addr, data, resp);
    check_read(addr, data, resp);
  endtask

  function void check_read(bit [17:0] addr, bit [31:0] data, bit [1:0] resp);
    bit [ 1:0] expected_resp = model.response(addr);
    bit [31:0] expected;
    bit [31:0] mask;
    model.predict_read(addr, expected, mask);
    if (resp != expected_resp)
      dr_report::error(
          $sformatf(
          "read 0x%05h: response %s, expected %s", addr, resp_name(resp), resp_name(expected_resp)
          ));
    if ((data & mask) != (expected & mask))
      dr_report::error(
          $sformatf(
          "read 0x%05h: 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, expected, mask));
  endfunction

  // Every register address of this build outside the engine
  function void all_addresses(output bit [17:0] addrs[$]);
    addrs.delete();
    foreach (dr_reg_map::defs[i]) begin
      dr_reg_def_t def = dr_reg_map::defs[i];
      if (def.engine) continue;
      for (int p = 0; p < (def.per_path ? env.paths : 1); p++)
      for (int e = 0; e < def.count; e++) addrs.push_back(dr_reg_map::address(def.name, p, e));
    end
  endfunction

  // Timer constants of the TDD section
  localparam longint unsigned DECISION_LEAD = 555;
  localparam longint unsigned FRAME_MIN = 1024;

  task wait_until(longint unsigned edge_number);
    while (env.sys.cycle < edge_number) @(posedge env.sys.clk);
  endtask

  // Full-rate reads of a list of addresses in turn, count reads in all. A
  // read accepted at edge h samples its register in cycle h + 1.
  task probe_reads(const ref bit [17:0] addrs[$], input int unsigned count,
                   output dr_axil_item items[$]);
    items.delete();
    for (int i = 0; i < count; i++) items.push_back(env.axil.post_read(addrs[i%addrs.size()]));
    foreach (items[i]) env.axil.wait_done(items[i]);
  endtask

  // Loads a value into one of the counters dr_counter_preset reaches
  task preset(dr_counter_preset_pkg::dr_preset_e target, bit [31:0] value);
    dr_counter_preset_pkg::target  = target;
    dr_counter_preset_pkg::value   = value;
    dr_counter_preset_pkg::pending = 1;
    while (dr_counter_preset_pkg::pending) @(posedge env.sys.clk);
  endtask

  function void full_rate();
    env.axil.max_valid_delay = 0;
    env.axil.ready_percent   = 100;
  endfunction

  // Waits until no pulse build is busy
  task wait_builds_idle(longint unsigned max_cycles);
    bit [31:0] status;
    longint unsigned deadline = env.sys.cycle + max_cycles;
    do begin
      reg_read("STATUS", status);
      if (env.sys.cycle > deadline) begin
        dr_report::error($sformatf("pulse builds still busy after %0d cycles", max_cycles));
        return;
      end
    end while (status[11:4] != 0);
  endtask
endclass
