// Adaptation engine settings and the basis of one path
class dr_rand_engine extends dr_rand_item;
  rand int unsigned        capture_log2;
  rand bit          [21:0] trigger_offset;
  rand bit          [ 9:0] loop_delay;
  rand bit          [31:0] power_floor;
  rand bit          [ 3:0] retries;
  rand bit          [15:0] settle;
  rand bit          [ 7:0] converge_count;
  rand bit          [31:0] track_interval;

  // Step size in millionths, NMSE target and ceiling in billionths, and the
  // margin ratio in millionths, so that the solver works on integers
  rand int unsigned        mu_ppm;
  rand int unsigned        target_ppb;
  rand int unsigned        ceiling_ppb;
  rand int unsigned        margin_ppm;

  rand bit          [ 7:0] branch_enable;
  rand bit          [31:0] sample_delays;
  rand bit          [31:0] bin_delays;
  rand bit          [31:0] orders;
  rand int unsigned        coefficients;

  constraint c_capture {capture_log2 inside {[10 : 13]};}

  constraint c_loop {
    mu_ppm inside {[1 : 1_000_000]};
    ceiling_ppb inside {[1 : 2_000_000_000]};
    target_ppb < ceiling_ppb;
    margin_ppm inside {[1_000_000 : 1_000_000_000]};
  }

  // Orders of the enabled branches add up to at most 32
  constraint c_basis {
    coefficients == (branch_enable[0] ? int'(orders[3:0]) : 0) +
        (branch_enable[1] ? int'(orders[7:4]) : 0) + (branch_enable[2] ? int'(orders[11:8]) : 0) +
        (branch_enable[3] ? int'(orders[15:12]) : 0) + (branch_enable[4] ? int'(orders[19:16]) : 0) +
        (branch_enable[5] ? int'(orders[23:20]) : 0) + (branch_enable[6] ? int'(orders[27:24]) : 0) +
        (branch_enable[7] ? int'(orders[31:28]) : 0);
    coefficients <= DR_COEFF_MAX;
  }

  // Codes that the engine clamps, drawn only by tests that turn these on in
  // place of c_capture or c_basis
  constraint c_capture_clamped {capture_log2 inside {[0 : 9], [14 : 15]};}

  constraint c_basis_clamped {
    coefficients == (branch_enable[0] ? int'(orders[3:0]) : 0) +
        (branch_enable[1] ? int'(orders[7:4]) : 0) + (branch_enable[2] ? int'(orders[11:8]) : 0) +
        (branch_enable[3] ? int'(orders[15:12]) : 0) + (branch_enable[4] ? int'(orders[19:16]) : 0) +
        (branch_enable[5] ? int'(orders[23:20]) : 0) + (branch_enable[6] ? int'(orders[27:24]) : 0) +
        (branch_enable[7] ? int'(orders[31:28]) : 0);
    coefficients > DR_COEFF_MAX;
  }

  function new(string name = "engine");
    super.new(name);
    c_capture_clamped.constraint_mode(0);
    c_basis_clamped.constraint_mode(0);
  endfunction

  // Swaps the legal capture or basis constraint for its clamped one
  function void draw_clamped(bit capture, bit basis);
    c_capture.constraint_mode(!capture);
    c_capture_clamped.constraint_mode(capture);
    c_basis.constraint_mode(!basis);
    c_basis_clamped.constraint_mode(basis);
  endfunction

  function real mu();
    return real'(mu_ppm) / 1.0e6;
  endfunction

  function real nmse_target();
    return real'(target_ppb) / 1.0e9;
  endfunction

  function real nmse_ceiling();
    return real'(ceiling_ppb) / 1.0e9;
  endfunction

  function real nmse_margin();
    return real'(margin_ppm) / 1.0e6;
  endfunction

  static function int unsigned to_ppm(real value);
    return int'(value * 1.0e6);
  endfunction

  static function int unsigned to_ppb(real value);
    return int'(value * 1.0e9);
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: capture 2^%0d, trigger %0d, loop delay %0d, power floor %0d, retries %0d, settle %0d, mu %g, NMSE target %g ceiling %g margin %g, converge %0d, track %0d, branches 0x%02h, orders 0x%08h (%0d coefficients), sample delays 0x%08h, bin delays 0x%08h",
        name, capture_log2, trigger_offset, loop_delay, power_floor, retries, settle, mu(),
        nmse_target(), nmse_ceiling(), nmse_margin(), converge_count, track_interval, branch_enable,
        orders, coefficients, sample_delays, bin_delays);
  endfunction
endclass
