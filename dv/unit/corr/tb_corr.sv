// dr_corr unit testbench. It plays dr_align, replaying the pairs of a case
// for every pass request, and logs what dr_corr sends towards dr_solve.
module tb_corr;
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

  // Beats towards dr_solve, with backpressure in the gap cases
  initial begin
    solve_ready = 1'b0;
    forever begin
      @(negedge clk);
      solve_ready = gaps ? ($urandom_range(0, 2) != 0) : 1'b1;
      if (rst_n && solve_valid && solve_ready) begin
        $fdisplay(result_file, "%s %0d %0d %0d %0d", (solve_req.op == DR_SOLVE_VECTOR) ? "v" : "m",
                  solve_req.row, solve_req.col, solve_req.value.re, solve_req.value.im);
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

    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    rsp_ready = 1'b0;
    gaps = 1'b0;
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
      // A reset case runs into a reset first, then again in full
      for (int attempt = (fields[28] != 0) ? 0 : 1; attempt < 2; attempt++) begin
        passes = 0;
        req_valid = 1'b1;
        while (!req_ready) @(negedge clk);
        start_cycle = cycle + 1;
        @(negedge clk);
        req_valid = 1'b0;

        if (attempt == 0) begin
          repeat (fields[28]) @(negedge clk);
          rst_n = 1'b0;
          repeat (2) begin
            @(negedge clk);
            if (req_ready || pass_valid || pair_ready || solve_valid || rsp_valid) begin
              $display("case %0d: a port is active during reset", fields[0]);
              $display("FAIL");
              $fatal(1);
            end
          end
          $fdisplay(result_file, "abort");
          rst_n = 1'b1;
          continue;
        end

        rsp_ready = 1'b1;
        while (!rsp_valid) @(negedge clk);
        $fdisplay(result_file, "result %0d %0d %0d %0d %0d %0d %0d %0d", fields[0], rsp.size,
                  rsp.matrix_exp, rsp.vector_exp, rsp.error_energy, rsp.reference_energy,
                  cycle + 1 - start_cycle, gaps);
        $display("case %0d: K = %0d, N = %0d, %0d passes, %0d cycles", fields[0], rsp.size,
                 sample_count, passes, cycle + 1 - start_cycle);
        @(negedge clk);
        rsp_ready = 1'b0;
      end
    end

    $fclose(case_file);
    $fclose(result_file);
    $display("simulation finished");
    $finish;
  end

endmodule
