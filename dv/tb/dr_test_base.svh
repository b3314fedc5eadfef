// Base of every top-level test
//
// tb_top calls startup, run and final_check in that order and then prints
// the verdict. A test registers itself in its group's register_tests
// function with dr_test_registry::add.
virtual class dr_test_base;
  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  dr_env           env;
  longint unsigned cycle_limit = 200_000;

  pure virtual task run();

  // Eight cycles in reset from time zero, then the ports are quiet until the
  // test starts
  virtual task startup();
    env.wait_cycles(8);
    env.reset_release();
    env.wait_out_of_reset();
  endtask

  virtual function void final_check();
  endfunction

  // Checks
  function void check(bit condition, string message);
    dr_report::check(condition, message);
  endfunction

  function void check_equal(logic [63:0] seen, logic [63:0] expected, string what);
    dr_report::check_equal(seen, expected, what);
  endfunction

  function void info(string message);
    dr_report::info(message);
  endfunction

  static function string resp_name(bit [1:0] resp);
    case (resp)
      2'b00:   return "OKAY";
      2'b01:   return "EXOKAY";
      2'b10:   return "SLVERR";
      default: return "DECERR";
    endcase
  endfunction

  // Register access by name, with the response checked
  function bit [17:0] reg_addr(string name, int path = 0, int element = 0);
    return dr_reg_map::address(name, path, element);
  endfunction

  task reg_write(string name, bit [31:0] value, int path = 0, int element = 0,
                 bit [1:0] expected_resp = OKAY);
    bit [1:0] resp;
    env.axil.write(reg_addr(name, path, element), value, resp);
    if (resp != expected_resp)
      dr_report::error($sformatf(
                       "write %s path %0d [%0d]: response %s, expected %s",
                       name,
                       path,
                       element,
                       resp_name(
                           resp
                       ),
                       resp_name(
                           expected_resp
                       )
                       ));
  endtask

  task reg_read(input string name, output bit [31:0] value, input int path = 0,
                input int element = 0, input bit [1:0] expected_resp = OKAY);
    bit [1:0] resp;
    env.axil.read(reg_addr(name, path, element), value, resp);
    if (resp != expected_resp)
      dr_report::error($sformatf(
                       "read %s path %0d [%0d]: response %s, expected %s",
                       name,
                       path,
                       element,
                       resp_name(
                           resp
                       ),
                       resp_name(
                           expected_resp
                       )
                       ));
  endtask

  task reg_check(string name, bit [31:0] expected, bit [31:0] mask = '1, int path = 0,
                 int element = 0);
    bit [31:0] value;
    reg_read(name, value, path, element);
    if ((value & mask) !== (expected & mask))
      dr_report::error($sformatf(
                       "%s path %0d [%0d]: read 0x%08h, expected 0x%08h under mask 0x%08h",
                       name,
                       path,
                       element,
                       value,
                       expected,
                       mask
                       ));
  endtask

  // Commit helpers
  task arm_commit();
    reg_write("CTRL", 32'h1 << dr_reg_map::CTRL_COMMIT_ARM);
  endtask

  // Polls STATUS until the armed bit clears, fails after max_cycles
  task wait_commit_applied(longint unsigned max_cycles);
    bit [31:0] status;
    longint unsigned deadline = env.sys.cycle + max_cycles;
    do begin
      reg_read("STATUS", status);
      if (env.sys.cycle > deadline) begin
        dr_report::error($sformatf("commit not applied within %0d cycles", max_cycles));
        return;
      end
    end while (status[dr_reg_map::STATUS_ARMED]);
  endtask
endclass
