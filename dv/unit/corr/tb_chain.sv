// dr_corr feeding dr_solve, with the testbench playing dr_align and the
// run command of dr_loop. The solution is checked against lstsq.
module tb_chain;
  import dr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned MAX_SAMPLES = 8192;

  logic clk;
  logic rst_n;
  logic req_valid;
  logic req_ready;
  dr_corr_req_t req;
  logic pass_valid;
  logic pass_ready;
  logic pair_valid;
  logic pair_ready;
  dr_align_pair_t pair;
  logic solve_valid;
  logic solve_ready;
  dr_solve_req_t solve_req;
  logic rsp_valid;
  logic rsp_ready;
  dr_corr_rsp_t rsp;
  logic run_valid;
  dr_solve_req_t run;
  logic solver_req_valid;
  logic solver_req_ready;
  dr_solve_req_t solver_req;
  logic solution_valid;
  logic solution_ready;
  dr_solve_rsp_t solution;
  logic [31:0] solve_cycles;

  // The run beat is offered only after dr_corr has answered
  assign solver_req_valid = run_valid || solve_valid;
  assign solver_req = run_valid ? run : solve_req;
  assign solve_ready = solver_req_ready && !run_valid;

  dr_solve #(
      .CFG  (DR_CFG_DEFAULT),
      .req_t(dr_solve_req_t),
      .rsp_t(dr_solve_rsp_t)
  ) solver (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (solver_req_valid),
      .req_ready   (solver_req_ready),
      .req         (solver_req),
      .rsp_valid   (solution_valid),
      .rsp_ready   (solution_ready),
      .rsp         (solution),
      .solve_cycles(solve_cycles)
  );

  dr_corr #(
      .CFG    (DR_CFG_DEFAULT),
      .req_t  (dr_corr_req_t),
      .rsp_t  (dr_corr_rsp_t),
      .pair_t (dr_align_pair_t),
      .solve_t(dr_solve_req_t)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req        (req),
      .pass_valid (pass_valid),
      .pass_ready (pass_ready),
      .pair_valid (pair_valid),
      .pair_ready (pair_ready),
      .pair       (pair),
      .solve_valid(solve_valid),
      .solve_ready(solve_ready),
      .solve_req  (solve_req),
      .rsp_valid  (rsp_valid),
      .rsp_ready  (rsp_ready),
      .rsp        (rsp)
  );

  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("FAIL");
      $fatal(1);
    end
  end

  // Case data
  dr_iq_t reference[MAX_SAMPLES];
  dr_iq_t observation[MAX_SAMPLES];
  int sample_count;
  logic gaps;
  int result_file;
  int passes;
  logic solution_done;
  logic [31:0] rho_bits;
  logic [31:0] floor_bits;

  // dr_align stand-in: one full replay per pass request
  initial begin
    pass_ready = 1'b0;
    pair_valid = 1'b0;
    pair = '0;
    forever begin
      @(negedge clk);
      if (rst_n && pass_valid) begin
        if (gaps) repeat ($urandom_range(0, 2)) @(negedge clk);
        pass_ready = 1'b1;
        @(negedge clk);
        pass_ready = 1'b0;
        passes++;
        for (int n = 0; n < sample_count && rst_n; n++) begin
          pair.actuator_input = reference[n];
          pair.observation = observation[n];
          pair.last = (n == sample_count - 1);
          pair_valid = 1'b1;
          while (!pair_ready && rst_n) @(negedge clk);
          @(negedge clk);
          pair_valid = 1'b0;
          if (gaps && $urandom_range(0, 5) == 0) @(negedge clk);
        end
        pair_valid = 1'b0;
      end
    end
  end

  // Solution beats
  initial begin
    solution_ready = 1'b1;
    forever begin
      @(negedge clk);
      if (rst_n && solution_valid && solution_ready) begin
        $fdisplay(result_file, "x %0d %0d %0d %08x %08x", solution.index, solution.failed,
                  solution.overflow, solution.value.re, solution.value.im);
        if (solution.last) solution_done = 1'b1;
      end
    end
  end

  initial begin
    string case_path;
    string result_path;
    string word;
    int case_file;
    int count;
    int fields[29];
    int values[4];
    longint unsigned start_cycle;
    longint unsigned run_cycle;
    longint unsigned corr_cycles;

    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    rsp_ready = 1'b0;
    run_valid = 1'b0;
    run = '0;
    gaps = 1'b0;
    rho_bits = 32'h358637bd;
    floor_bits = 32'h2edbe6ff;
    sample_count = 0;
    passes = 0;

    if (!$value$plusargs(
            "cases=%s", case_path
        ) || !$value$plusargs(
            "results=%s", result_path
        )) begin
      $display("missing +cases= or +results=");
      $display("FAIL");
      $fatal(1);
    end
    case_file   = $fopen(case_path, "r");
    result_file = $fopen(result_path, "w");
    if (case_file == 0 || result_file == 0) begin
      $display("cannot open %s or %s", case_path, result_path);
      $display("FAIL");
      $fatal(1);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    forever begin
      count = $fscanf(case_file, "%s", word);
      if (count != 1 || word == "end") break;
      for (int field = 0; field < 29; field++) begin
        count = $fscanf(case_file, "%d", fields[field]);
        if (count != 1) begin
          $display("bad case header");
          $display("FAIL");
          $fatal(1);
        end
      end
      sample_count = fields[2];
      gaps = (fields[3] != 0);
      for (int n = 0; n < sample_count; n++) begin
        count = $fscanf(case_file, "%d %d %d %d", values[0], values[1], values[2], values[3]);
        if (count != 4) begin
          $display("bad sample line in case %0d", fields[0]);
          $display("FAIL");
          $fatal(1);
        end
        reference[n]   = '{i: DR_SAMPLE_W'(values[0]), q: DR_SAMPLE_W'(values[1])};
        observation[n] = '{i: DR_SAMPLE_W'(values[2]), q: DR_SAMPLE_W'(values[3])};
      end

      req = '0;
      req.structure.enable = fields[1][DR_MAX_BRANCHES-1:0];
      for (int branch = 0; branch < DR_MAX_BRANCHES; branch++) begin
        req.order[branch] = DR_ORDER_W'(fields[4+branch]);
        req.structure.sample_delay[branch] = DR_DELAY_W'(fields[12+branch]);
        req.structure.bin_delay[branch] = DR_DELAY_W'(fields[20+branch]);
      end
      passes = 0;
      solution_done = 1'b0;
      req_valid = 1'b1;
      while (!req_ready) @(negedge clk);
      start_cycle = cycle + 1;
      @(negedge clk);
      req_valid = 1'b0;

      rsp_ready = 1'b1;
      while (!rsp_valid) @(negedge clk);
      corr_cycles = cycle + 1 - start_cycle;
      run = '0;
      run.op = DR_SOLVE_RUN;
      run.size = rsp.size;
      run.matrix_exp = rsp.matrix_exp;
      run.vector_exp = rsp.vector_exp;
      run.rho = rho_bits;
      run.pivot_floor = floor_bits;
      @(negedge clk);
      rsp_ready = 1'b0;

      run_valid = 1'b1;
      while (!solver_req_ready) @(negedge clk);
      run_cycle = cycle + 1;
      @(negedge clk);
      run_valid = 1'b0;
      while (!solution_done) @(negedge clk);
      $fdisplay(result_file, "result %0d %0d %0d %0d", fields[0], run.size, corr_cycles,
                cycle - run_cycle);
      $display("case %0d: K = %0d, correlation %0d cycles, solve %0d cycles", fields[0], run.size,
               corr_cycles, cycle - run_cycle);
    end

    $fclose(case_file);
    $fclose(result_file);
    $display("simulation finished");
    $finish;
  end

endmodule
