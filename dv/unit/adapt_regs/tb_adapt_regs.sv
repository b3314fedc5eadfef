// dr_adapt_regs against the engine register table, with stand-ins for dr_loop and dr_cap
module tb_adapt_regs #(
    parameter int PATHS = 8
);
  import dr_pkg::*;

  localparam dr_cfg_t CFG = '{
      paths: PATHS,
      carriers: 4,
      generators: 6,
      pulse_taps: 255,
      branches: 8,
      lut_bins: 128,
      coeffs: 32,
      capture_depth: 8192,
      memory_depth: 16,
      rx_chains: 0
  };
  localparam logic [17:0] BASE = 18'h09000;
  localparam logic [17:0] REF_BUFFER = 18'h10000;
  localparam logic [17:0] OBS_BUFFER = 18'h18000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic reg_req_valid = 1'b0;
  logic reg_req_ready;
  dr_reg_req_t reg_req = '0;
  logic reg_rsp_valid;
  dr_reg_rsp_t reg_rsp;
  dr_adapt_cfg_t cfg;
  logic cmd_valid;
  logic cmd_ready = 1'b0;
  dr_loop_cmd_t cmd;
  dr_adapt_status_t status = '0;
  logic buf_valid;
  logic buf_ready = 1'b0;
  logic [DR_CAP_ADDR_W:0] buf_addr;
  logic buf_rsp_valid = 1'b0;
  logic buf_rsp_error = 1'b0;
  logic [31:0] buf_rsp_data = '0;

  dr_adapt_regs #(
      .CFG(CFG)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_req_valid(reg_req_valid),
      .reg_req_ready(reg_req_ready),
      .reg_req      (reg_req),
      .reg_rsp_valid(reg_rsp_valid),
      .reg_rsp      (reg_rsp),
      .cfg          (cfg),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd          (cmd),
      .status       (status),
      .buf_valid    (buf_valid),
      .buf_ready    (buf_ready),
      .buf_addr     (buf_addr),
      .buf_rsp_valid(buf_rsp_valid),
      .buf_rsp_error(buf_rsp_error),
      .buf_rsp_data (buf_rsp_data)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // Stand-in dr_loop, taking commands after a random stall
  dr_loop_cmd_t commands[$];
  bit stall_commands = 1'b0;

  always @(posedge clk) begin
    if (cmd_valid && cmd_ready) commands.push_back(cmd);
    cmd_ready <= stall_commands ? ($urandom_range(3, 0) == 0) : 1'b1;
  end

  // Stand-in dr_cap software port, answering three cycles after a handshake.
  // It refuses a random quarter of the reads, as dr_cap does while the engine
  // holds the buffers: error set and data zero.
  function automatic logic [31:0] buffer_word(input logic [DR_CAP_ADDR_W:0] addr);
    return {~addr[7:0], 3'b101, addr, 7'h2a} ^ 32'h5a5a_0000;
  endfunction

  logic [DR_CAP_ADDR_W:0] buf_seen[$];
  bit buf_refused[$];
  logic [DR_CAP_ADDR_W:0] buf_pipe[2];
  logic [1:0] buf_pipe_valid = '0;
  logic [1:0] buf_pipe_refuse = '0;
  bit buf_refuse_next = 1'b0;

  always @(posedge clk) begin
    buf_ready <= $urandom_range(2, 0) != 0;
    buf_refuse_next <= $urandom_range(3, 0) == 0;
    buf_pipe_valid <= {buf_pipe_valid[0], buf_valid && buf_ready};
    buf_pipe_refuse <= {buf_pipe_refuse[0], buf_refuse_next};
    buf_pipe[0] <= buf_addr;
    buf_pipe[1] <= buf_pipe[0];
    if (buf_valid && buf_ready) begin
      buf_seen.push_back(buf_addr);
      buf_refused.push_back(buf_refuse_next);
    end
    buf_rsp_valid <= buf_pipe_valid[1];
    buf_rsp_error <= buf_pipe_refuse[1];
    buf_rsp_data  <= buf_pipe_refuse[1] ? '0 : buffer_word(buf_pipe[1]);
  end

  // One access: handshake, then wait for the single response
  task automatic access (input bit write, input logic [17:0] addr, input logic [31:0] data,
                         output bit error, output logic [31:0] rdata);
    int start;
    reg_req_valid <= 1'b1;
    reg_req.write <= write;
    reg_req.addr  <= addr;
    reg_req.wdata <= data;
    do @(posedge clk); while (!reg_req_ready);
    start = cycle;
    reg_req_valid <= 1'b0;
    do begin
      @(posedge clk);
      check(cycle - start < 200, $sformatf("no response to 0x%05h", addr));
    end while (!reg_rsp_valid && cycle - start < 200);
    error = reg_rsp.error;
    rdata = reg_rsp.rdata;
  endtask

  task automatic write_ok(input logic [17:0] addr, input logic [31:0] data);
    bit error;
    logic [31:0] rdata;
    access (1'b1, addr, data, error, rdata);
    check(!error, $sformatf("write 0x%05h answered SLVERR", addr));
  endtask

  task automatic read_expect(input logic [17:0] addr, input logic [31:0] expected);
    bit error;
    logic [31:0] rdata;
    access (1'b0, addr, '0, error, rdata);
    check(!error && rdata == expected, $sformatf(
          "read 0x%05h: 0x%08h error %0d, expected 0x%08h", addr, rdata, error, expected));
  endtask

  task automatic expect_slverr(input bit write, input logic [17:0] addr);
    bit error;
    logic [31:0] rdata;
    access (write, addr, 32'hffff_ffff, error, rdata);
    check(error && rdata == '0, $sformatf(
          "%s 0x%05h: error %0d data 0x%08h, expected SLVERR",
          write ? "write" : "read",
          addr,
          error,
          rdata
          ));
  endtask

  // Read-write registers with the bits that hold a value
  typedef struct {
    logic [17:0] addr;
    logic [31:0] mask;
  } rw_t;

  rw_t rw[$];

  function automatic logic [31:0] path_enable_mask();
    return 32'(((1 << PATHS) - 1) << 8);
  endfunction

  task automatic build_rw();
    rw.push_back('{BASE + 'h000, 32'h1 | path_enable_mask()});
    rw.push_back('{BASE + 'h008, '1});
    rw.push_back('{BASE + 'h00C, '1});
    rw.push_back('{BASE + 'h010, '1});
    rw.push_back('{BASE + 'h014, 32'hF});
    rw.push_back('{BASE + 'h018, 32'h3F_FFFF});
    rw.push_back('{BASE + 'h01C, 32'h3FF});
    rw.push_back('{BASE + 'h020, '1});
    rw.push_back('{BASE + 'h024, 32'hF});
    rw.push_back('{BASE + 'h028, 32'hFFFF});
    rw.push_back('{BASE + 'h02C, '1});
    rw.push_back('{BASE + 'h030, '1});
    rw.push_back('{BASE + 'h034, '1});
    rw.push_back('{BASE + 'h038, 32'hFF});
    rw.push_back('{BASE + 'h03C, '1});
    for (int p = 0; p < PATHS; p++) begin
      rw.push_back('{BASE + 'h100 + 'h40 * p, 32'hFF});
      rw.push_back('{BASE + 'h104 + 'h40 * p, '1});
      rw.push_back('{BASE + 'h108 + 'h40 * p, '1});
      rw.push_back('{BASE + 'h10C + 'h40 * p, '1});
    end
    rw.push_back('{BASE + 'h400, 32'h71F});
    rw.push_back('{BASE + 'h404, '1});
    rw.push_back('{BASE + 'h408, '1});
  endtask

  // The settings as the register table places them in dr_adapt_cfg_t
  function automatic logic [31:0] cfg_field(input logic [17:0] addr);
    logic [11:0] offset = addr[11:0];
    int p;
    case (offset)
      12'h000: return {16'h0, cfg.path_enable, 7'h0, cfg.loop_enable};
      12'h008: return cfg.step;
      12'h00C: return cfg.rho;
      12'h010: return cfg.pivot_floor;
      12'h014: return 32'(cfg.cap_length_log2);
      12'h018: return 32'(cfg.cap_trigger);
      12'h01C: return 32'(cfg.cap_loop_delay);
      12'h020: return cfg.cap_power_floor;
      12'h024: return 32'(cfg.cap_retries);
      12'h028: return 32'(cfg.switch_settle);
      12'h02C: return cfg.nmse_margin;
      12'h030: return cfg.nmse_ceiling;
      12'h034: return cfg.nmse_target;
      12'h038: return 32'(cfg.converge_count);
      12'h03C: return cfg.track_interval;
      default: ;
    endcase
    if (offset >= 12'h100 && offset < 12'h300) begin
      p = (offset - 12'h100) / 'h40;
      case ((offset - 12'h100) % 'h40)
        'h00: return 32'(cfg.basis[p].structure.enable);
        'h04: return cfg.basis[p].structure.sample_delay;
        'h08: return cfg.basis[p].structure.bin_delay;
        'h0C: return cfg.basis[p].order;
        default: ;
      endcase
    end
    return 32'hdead_beef;
  endfunction

  task automatic test_rw();
    logic [31:0] values[3];
    for (int round = 0; round < 3; round++) begin
      foreach (rw[i]) begin
        values[0] = '1;
        values[1] = '0;
        values[2] = $urandom;
        write_ok(rw[i].addr, values[round]);
        read_expect(rw[i].addr, values[round] & rw[i].mask);
        if (rw[i].addr[11:0] < 12'h400) begin
          check(cfg_field(rw[i].addr) == (values[round] & rw[i].mask), $sformatf(
                "setting of 0x%05h is 0x%08h", rw[i].addr, cfg_field(rw[i].addr)));
        end
      end
    end
  endtask

  // Read-only fields from the status
  task automatic test_status();
    logic [31:0] expected;
    bit error;
    logic [31:0] rdata;
    for (int round = 0; round < 4; round++) begin
      status.busy = $urandom;
      status.path = $urandom;
      status.phase = dr_adapt_phase_e'($urandom_range(6, 0));
      status.converged = $urandom;
      status.good_valid = $urandom;
      status.newer = $urandom;
      for (int p = 0; p < DR_MAX_PATHS; p++) begin
        status.nmse[p] = $urandom;
        status.ref_gain[p] = $urandom;
      end
      status.solve_cycles = $urandom;
      status.iter_cycles = $urandom;
      status.last_reject = dr_cap_status_e'($urandom);
      status.last_reject_path = $urandom;
      expected = {16'h0, status.converged, 1'b0, status.phase, status.path, status.busy};
      read_expect(BASE + 'h004, expected);
      read_expect(BASE + 'h040, status.solve_cycles);
      read_expect(BASE + 'h044, status.iter_cycles);
      read_expect(BASE + 'h048, {25'h0, status.last_reject_path, 1'b0, status.last_reject});
      for (int p = 0; p < PATHS; p++) begin
        read_expect(BASE + 'h110 + 'h40 * p, status.nmse[p]);
        read_expect(BASE + 'h114 + 'h40 * p, status.ref_gain[p]);
        read_expect(BASE + 'h118 + 'h40 * p, {
                    29'h0, status.newer[p], status.good_valid[p], status.converged[p]});
      end

      // Writes to read-only registers are ignored and answer OKAY
      access (1'b1, BASE + 'h004, '1, error, rdata);
      check(!error, "write to ADAPT_STATUS answered SLVERR");
      access (1'b1, BASE + 'h040, '1, error, rdata);
      check(!error, "write to SOLVE_CYCLES answered SLVERR");
      read_expect(BASE + 'h040, status.solve_cycles);
    end
    check(commands.size() == 0, "a read-only write made a command");
  endtask

  // Event counters, all paths and per path
  task automatic pulse(input int e, input int p);
    @(posedge clk);
    status.event_pulse <= dr_adapt_event_t'(1 << e);
    status.event_path  <= DR_PATH_W'(p);
    @(posedge clk);
    status.event_pulse <= '0;
  endtask

  task automatic test_counters();
    int event_count[DR_ADAPT_EVENTS];
    int path_count[DR_MAX_PATHS][4];
    int kind;
    int e;
    int p;
    // Counters start from zero after the reads of a fresh reset
    for (int i = 0; i < DR_ADAPT_EVENTS; i++) read_expect(BASE + 'h080 + 4 * i, '0);
    for (int i = 0; i < 300; i++) begin
      e = $urandom_range(DR_ADAPT_EVENTS - 1, 0);
      p = $urandom_range(PATHS - 1, 0);
      pulse(e, p);
      event_count[e]++;
      // iteration, divergence, capture reject and solve failure per path
      kind = (e == 5) ? 0 : (e == 0) ? 1 : (e == 6) ? 2 : (e == 2) ? 3 : -1;
      if (kind >= 0) path_count[p][kind]++;
    end
    // Two-event burst in back-to-back cycles on one path
    @(posedge clk);
    status.event_pulse <= '{iter_done: 1'b1, default: 1'b0};
    status.event_path  <= DR_PATH_W'(PATHS - 1);
    @(posedge clk);
    status.event_pulse <= '{solve_failed: 1'b1, iter_done: 1'b1, default: 1'b0};
    @(posedge clk);
    status.event_pulse <= '0;
    event_count[5] += 2;
    event_count[2] += 1;
    path_count[PATHS-1][0] += 2;
    path_count[PATHS-1][3] += 1;
    repeat (3) @(posedge clk);
    for (int i = 0; i < DR_ADAPT_EVENTS; i++) begin
      read_expect(BASE + 'h080 + 4 * i, event_count[i]);
      read_expect(BASE + 'h080 + 4 * i, '0);
    end
    for (int q = 0; q < PATHS; q++) begin
      for (int k = 0; k < 4; k++) begin
        read_expect(BASE + 'h11C + 'h40 * q + 4 * k, path_count[q][k]);
        read_expect(BASE + 'h11C + 'h40 * q + 4 * k, '0);
      end
    end
  endtask

  // Coefficient loads and reference gains become dr_loop commands
  task automatic test_commands();
    logic [31:0] re;
    logic [31:0] im;
    dr_loop_cmd_t c;
    int path;
    stall_commands = 1'b1;
    path = PATHS - 1;
    re = $urandom;
    im = $urandom;
    commands.delete();
    write_ok(BASE + 'h400, 32'(path << 8) | 32'd30);
    write_ok(BASE + 'h404, re);
    write_ok(BASE + 'h408, im);
    for (int i = 0; i < 3; i++) write_ok(BASE + 'h40C, 32'h1);
    read_expect(BASE + 'h400, 32'(path << 8) | 32'd1);
    read_expect(BASE + 'h40C, '0);
    check(commands.size() == 3, $sformatf("%0d commands for three loads", commands.size()));
    for (int i = 0; i < commands.size() && i < 3; i++) begin
      c = commands[i];
      check(
          c.op == DR_LOOP_CMD_COEFF && c.path == DR_PATH_W'(path) &&
                c.index == DR_COEFF_W'((30 + i) % 32) && c.value.re == re && c.value.im == im,
          $sformatf("load %0d made %p", i, c));
    end

    commands.delete();
    write_ok(BASE + 'h40C, 32'h2);
    check(
        commands.size() == 1 && commands[0].op == DR_LOOP_CMD_APPLY &&
              commands[0].path == DR_PATH_W'(path),
        "apply command");
    read_expect(BASE + 'h400, 32'(path << 8) | 32'd1);

    commands.delete();
    write_ok(BASE + 'h40C, 32'h3);
    check(
        commands.size() == 2 && commands[0].op == DR_LOOP_CMD_COEFF &&
              commands[0].index == 1 && commands[1].op == DR_LOOP_CMD_APPLY,
        "load and apply in one write");
    read_expect(BASE + 'h400, 32'(path << 8) | 32'd2);

    commands.delete();
    write_ok(BASE + 'h40C, 32'h0);
    check(commands.size() == 0, "COEFF_LOAD of zero made a command");

    for (int p = 0; p < PATHS; p++) begin
      re = $urandom | 32'h3;
      commands.delete();
      write_ok(BASE + 'h114 + 'h40 * p, re);
      check(
          commands.size() == 1 && commands[0].op == DR_LOOP_CMD_REF_GAIN &&
                commands[0].path == DR_PATH_W'(p) && commands[0].value.re == re,
          $sformatf("reference gain of path %0d", p));
      read_expect(BASE + 'h114 + 'h40 * p, status.ref_gain[p]);
    end
    stall_commands = 1'b0;
  endtask

  // Capture-buffer window
  task automatic test_buffers();
    int n;
    int refusals;
    logic [DR_CAP_ADDR_W:0] addr;
    bit error;
    logic [31:0] rdata;
    refusals = 0;
    for (int i = 0; i < 200; i++) begin
      n = (i < 4) ? ((i % 2) ? 8191 : 0) : $urandom_range(8191, 0);
      addr = {i[0], DR_CAP_ADDR_W'(n)};
      buf_seen.delete();
      buf_refused.delete();
      access (1'b0, (i[0] ? OBS_BUFFER : REF_BUFFER) + 18'(4 * n), '0, error, rdata);
      check(buf_seen.size() == 1 && buf_seen[0] == addr, $sformatf(
            "buffer read %0d reached dr_cap as %p", i, buf_seen));
      if (buf_refused.size() == 1 && buf_refused[0]) begin
        refusals++;
        check(error && rdata == '0, $sformatf(
              "refused buffer read %0d: 0x%08h error %0d, expected SLVERR and zero", i, rdata,
              error));
      end else begin
        check(!error && rdata == buffer_word(addr), $sformatf(
              "buffer read %0d: 0x%08h error %0d, expected 0x%08h", i, rdata, error,
              buffer_word(addr)));
      end
    end
    check(refusals > 0 && refusals < 200, $sformatf("%0d of 200 buffer reads refused", refusals));
    buf_seen.delete();
    expect_slverr(1'b1, REF_BUFFER);
    expect_slverr(1'b1, OBS_BUFFER + 18'h7ffc);
    expect_slverr(1'b0, REF_BUFFER + 18'h2);
    check(buf_seen.size() == 0, "a buffer write or unaligned read reached dr_cap");
  endtask

  // Addresses that map to nothing
  task automatic test_holes();
    logic [17:0] holes[$];
    holes = '{
        BASE + 'h04C,
        BASE + 'h07C,
        BASE + 'h0A0,
        BASE + 'h0FC,
        BASE + 'h12C,
        BASE + 'h13C,
        BASE + 'h300,
        BASE + 'h3FC,
        BASE + 'h410,
        BASE + 'hFFC,
        BASE + 'h002,
        BASE + 'h401
    };
    for (int p = PATHS; p < DR_MAX_PATHS; p++) begin
      holes.push_back(BASE + 'h100 + 'h40 * p);
      holes.push_back(BASE + 'h114 + 'h40 * p);
      holes.push_back(BASE + 'h11C + 'h40 * p);
    end
    commands.delete();
    foreach (holes[i]) begin
      expect_slverr(1'b0, holes[i]);
      expect_slverr(1'b1, holes[i]);
    end
    check(commands.size() == 0, "a write to a hole made a command");
    foreach (rw[i]) begin
      if (rw[i].addr[11:0] < 12'h400) begin
        check(cfg_field(rw[i].addr) == '0, $sformatf(
              "hole writes changed 0x%05h to 0x%08h", rw[i].addr, cfg_field(rw[i].addr)));
      end
    end
  endtask

  initial begin
    build_rw();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    foreach (rw[i]) read_expect(rw[i].addr, '0);
    check(cfg == '0, "settings not zero after reset");
    test_counters();
    test_status();
    test_commands();
    test_buffers();
    test_rw();
    foreach (rw[i]) write_ok(rw[i].addr, '0);
    test_holes();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #2_000_000;
    $display("ERROR time-out");
    $display("FAIL");
    $finish;
  end

endmodule
