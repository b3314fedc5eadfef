// Unit test of dr_delay and dr_reset_sync
module tb_dr_delay;

  localparam int unsigned CYCLES = 5000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  typedef logic [9:0] word_t;

  logic        rst_n = 1'b1;
  int unsigned errors = 0;
  int unsigned checked = 0;

  `include "tb_clock.svh"

  word_t in_data;
  word_t out_0;
  word_t out_1;
  word_t out_5;
  word_t out_5_reset;
  logic  rst_n_sync;

  dr_delay #(
      .T    (word_t),
      .DEPTH(0)
  ) dut_0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_data),
      .out_data(out_0)
  );

  dr_delay #(
      .T    (word_t),
      .DEPTH(1)
  ) dut_1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_data),
      .out_data(out_1)
  );

  dr_delay #(
      .T    (word_t),
      .DEPTH(5)
  ) dut_5 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_data),
      .out_data(out_5)
  );

  dr_delay #(
      .T    (word_t),
      .DEPTH(5),
      .RESET(1'b1)
  ) dut_5_reset (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_data),
      .out_data(out_5_reset)
  );

  dr_reset_sync dut_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // Input history, newest first, and cycles since reset release
  word_t       history       [$];
  int unsigned since_release;

  task automatic expect_equal(input string name, input word_t got, input word_t want);
    checked++;
    if (got !== want) begin
      errors++;
      if (errors < 10) begin
        $display("%s: %h, want %h at cycle %0d", name, got, want, cycle);
      end
    end
  endtask

  // Checks just before the rising edge
  task automatic check();
    expect_equal("depth 0", out_0, in_data);
    if (history.size() >= 1) expect_equal("depth 1", out_1, history[0]);
    if (history.size() >= 5) expect_equal("depth 5", out_5, history[4]);
    if (rst_n) begin
      expect_equal("depth 5 reset", out_5_reset, (since_release >= 5) ? history[4] : '0);
    end else begin
      expect_equal("depth 5 in reset", out_5_reset, '0);
    end
    expect_equal("sync", word_t'(rst_n_sync), word_t'(rst_n && since_release >= 2));
  endtask

  task automatic step();
    check();
    @(posedge clk);
    history.push_front(in_data);
    if (rst_n) since_release++;
    #2;
    in_data = word_t'($urandom);
    #2;
  endtask

  initial begin
    in_data = '0;
    since_release = 0;

    // A real falling edge, so the asynchronous resets act before the first clock
    #1;
    rst_n = 1'b0;
    #1;
    repeat (3) step();
    rst_n = 1'b1;
    for (int c = 0; c < CYCLES; c++) begin
      step();

      // Reset pulses at random points, some shorter than a cycle
      if (($urandom % 200) == 0) begin
        #1;
        rst_n = 1'b0;
        #1;
        if (rst_n_sync !== 1'b0 || out_5_reset !== '0) begin
          errors++;
          $display("reset not asynchronous at cycle %0d", cycle);
        end
        since_release = 0;
        if (($urandom % 2) == 0) begin
          step();
        end
        rst_n = 1'b1;
      end
    end
    $display("checked %0d, errors %0d", checked, errors);
    finish_test(errors == 0 && checked > CYCLES * 4);
  end

endmodule
