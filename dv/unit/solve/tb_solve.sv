// dr_solve unit testbench, driven from a case file written by solve_cases.py
module tb_solve;
  import dr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned SOLVE_TIMEOUT = 200_000;

  `include "case_files.svh"

  logic rst_n;
  logic req_valid;
  logic req_ready;
  dr_solve_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  dr_solve_rsp_t rsp;
  logic [31:0] solve_cycles;

  dr_solve #(
      .CFG  (DR_CFG_DEFAULT),
      .req_t(dr_solve_req_t),
      .rsp_t(dr_solve_rsp_t)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req         (req),
      .rsp_valid   (rsp_valid),
      .rsp_ready   (rsp_ready),
      .rsp         (rsp),
      .solve_cycles(solve_cycles),
      .root_valid  (1'b0),
      .root_value  ('0),
      .root_done   (),
      .root_inverse()
  );

  // Response side
  logic backpressure;
  int unsigned beats_seen;
  logic last_seen;
  longint unsigned last_cycle;
  int result_file;
  int errors;

  initial begin
    rsp_ready = 1'b0;
    forever begin
      @(negedge clk);
      rsp_ready = backpressure ? ($urandom_range(0, 3) != 0) : 1'b1;
      if (rst_n && rsp_valid && rsp_ready) begin
        $fdisplay(result_file, "x %0d %0d %0d %0d %08x %08x", rsp.index, rsp.last, rsp.failed,
                  rsp.overflow, rsp.value.re, rsp.value.im);
        beats_seen++;
        if (rsp.last) begin
          last_seen  = 1'b1;
          last_cycle = cycle + 1;
        end
      end
    end
  end

  // One request beat, offered at a falling edge and taken at the next rising edge
  task automatic send(input dr_solve_req_t beat);
    req = beat;
    req_valid = 1'b1;
    while (!req_ready) @(negedge clk);
    @(negedge clk);
    req_valid = 1'b0;
    if (backpressure && $urandom_range(0, 4) == 0) @(negedge clk);
  endtask

  initial begin
    string word;
    int case_file;
    int count;
    int case_id;
    int size;
    int matrix_exp;
    int vector_exp;
    int expect_fail;
    int fail_index;
    int use_backpressure;
    int reset_after;
    int entries;
    int row;
    int col;
    longint value_re;
    longint value_im;
    logic [31:0] rho_bits;
    logic [31:0] floor_bits;
    longint unsigned run_cycle;
    int file_position;
    dr_solve_req_t beat;

    errors = 0;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    backpressure = 1'b0;
    beats_seen = 0;
    last_seen = 1'b0;

    open_case_files(case_file, result_file);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      count = $fscanf(case_file, "%s", word);
      if (count != 1 || word == "end") break;
      if (word != "case") begin
        $display("unexpected token %s in the case file", word);
        errors++;
        break;
      end
      count = $fscanf(
          case_file,
          "%d %d %d %d %h %h %d %d %d %d %d",
          case_id,
          size,
          matrix_exp,
          vector_exp,
          rho_bits,
          floor_bits,
          expect_fail,
          fail_index,
          use_backpressure,
          reset_after,
          entries
      );
      if (count != 11) begin
        $display("bad case header");
        errors++;
        break;
      end
      file_position = $ftell(case_file);

      // A reset case runs once into a reset, then again in full
      for (int attempt = (reset_after != 0) ? 0 : 1; attempt < 2; attempt++) begin
        backpressure = (use_backpressure != 0);
        void'($fseek(case_file, file_position, 0));
        for (int entry = 0; entry < entries; entry++) begin
          count = $fscanf(case_file, "%s", word);
          beat  = '0;
          if (word == "m") begin
            count += $fscanf(case_file, "%d %d %d %d", row, col, value_re, value_im);
            beat.op = DR_SOLVE_MATRIX;
          end else begin
            count += $fscanf(case_file, "%d %d %d", row, value_re, value_im);
            col = 0;
            beat.op = DR_SOLVE_VECTOR;
          end
          if (count != 5 && !(word == "v" && count == 4)) begin
            $display("bad entry in case %0d", case_id);
            errors++;
          end
          beat.row = DR_COEFF_W'(row);
          beat.col = DR_COEFF_W'(col);
          beat.value.re = DR_BFP_W'(value_re);
          beat.value.im = DR_BFP_W'(value_im);
          send(beat);
        end

        beat = '0;
        beat.op = DR_SOLVE_RUN;
        beat.size = DR_SIZE_W'(size);
        beat.matrix_exp = DR_BFP_EXP_W'(matrix_exp);
        beat.vector_exp = DR_BFP_EXP_W'(vector_exp);
        beat.rho = rho_bits;
        beat.pivot_floor = floor_bits;
        beats_seen = 0;
        last_seen = 1'b0;
        req = beat;
        req_valid = 1'b1;
        while (!req_ready) @(negedge clk);
        run_cycle = cycle + 1;
        @(negedge clk);
        req_valid = 1'b0;

        if (attempt == 0) begin
          // Reset in mid-solve: no response may appear, and the next case
          // offers its first beat in the first cycle after release.
          repeat (reset_after) begin
            @(negedge clk);
            if (rsp_valid) begin
              $display("case %0d: response before the reset", case_id);
              errors++;
            end
          end
          rst_n = 1'b0;
          repeat (2) begin
            @(negedge clk);
            if (req_ready || rsp_valid) begin
              $display("case %0d: ready or valid during reset", case_id);
              errors++;
            end
          end
          rst_n = 1'b1;
          continue;
        end

        while (!last_seen && cycle < run_cycle + SOLVE_TIMEOUT) @(negedge clk);
        if (!last_seen) begin
          $display("case %0d: no response within %0d cycles", case_id, SOLVE_TIMEOUT);
          errors++;
          break;
        end
        $fdisplay(result_file, "result %0d %0d %0d %0d", case_id, last_cycle - run_cycle,
                  beats_seen, use_backpressure);
        $display("case %0d: K = %0d, %0d cycles from run to last beat, %0d beats", case_id, size,
                 last_cycle - run_cycle, beats_seen);
      end
    end

    $fclose(case_file);
    $fclose(result_file);
    repeat (4) @(negedge clk);
    if (errors != 0) begin
      $display("%0d testbench errors", errors);
      $display("FAIL");
      $fatal(1);
    end else begin
      $display("simulation finished");
    end
    $finish;
  end

endmodule
