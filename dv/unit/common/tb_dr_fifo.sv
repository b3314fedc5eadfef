// Unit test of dr_fifo against a queue, with random backpressure and resets
module tb_dr_fifo;

  localparam int unsigned TRANSFERS = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned FIFOS = 3;
  localparam int unsigned DEPTHS[FIFOS] = '{1, 3, 4};

  typedef logic [11:0] word_t;

  logic        rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned received     [FIFOS];
  int unsigned sent         [FIFOS];
  word_t       model        [FIFOS] [$];

  `include "tb_clock.svh"

  logic  in_valid [FIFOS];
  logic  in_ready [FIFOS];
  word_t in_data  [FIFOS];
  logic  out_valid[FIFOS];
  logic  out_ready[FIFOS];
  word_t out_data [FIFOS];

  for (genvar f = 0; f < FIFOS; f++) begin : g_fifo
    dr_fifo #(
        .T    (word_t),
        .DEPTH(DEPTHS[f])
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid[f]),
        .in_ready (in_ready[f]),
        .in_data  (in_data[f]),
        .out_valid(out_valid[f]),
        .out_ready(out_ready[f]),
        .out_data (out_data[f])
    );
  end

  // Sampled just before each rising edge, where the handshakes happen
  task automatic check_edge(input int unsigned f);
    logic expect_ready;
    logic expect_valid;
    expect_ready = (model[f].size() < DEPTHS[f]);
    expect_valid = (model[f].size() != 0);
    if (in_ready[f] !== expect_ready || out_valid[f] !== expect_valid) begin
      errors++;
      $display("fifo %0d: ready %b valid %b with %0d words", f, in_ready[f], out_valid[f],
               model[f].size());
    end
    if (out_valid[f] && out_ready[f]) begin
      if (model[f].size() == 0 || out_data[f] !== model[f][0]) begin
        errors++;
        $display("fifo %0d: popped %h", f, out_data[f]);
      end else begin
        void'(model[f].pop_front());
      end
      received[f]++;
    end
    if (in_valid[f] && in_ready[f]) begin
      model[f].push_back(in_data[f]);
      sent[f]++;
    end
  endtask

  // New stimulus after the edge, holding an offered word until it is taken
  task automatic next_stimulus(input int unsigned f, input int unsigned valid_percent,
                               input int unsigned ready_percent, input logic accepted);
    if (!in_valid[f] || accepted) begin
      in_valid[f] = ($urandom % 100) < valid_percent;
      in_data[f]  = word_t'($urandom);
    end
    out_ready[f] = ($urandom % 100) < ready_percent;
  endtask

  task automatic run(input int unsigned cycles, input int unsigned valid_percent,
                     input int unsigned ready_percent);
    logic accepted[FIFOS];
    for (int c = 0; c < cycles; c++) begin
      for (int f = 0; f < FIFOS; f++) begin
        accepted[f] = in_valid[f] && in_ready[f];
        check_edge(f);
      end
      @(posedge clk);
      #1;
      for (int f = 0; f < FIFOS; f++) begin
        next_stimulus(f, valid_percent, ready_percent, accepted[f]);
      end
      #3;
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    for (int f = 0; f < FIFOS; f++) begin
      model[f].delete();
      in_valid[f] = 1'b0;
    end
    #2;
    for (int f = 0; f < FIFOS; f++) begin
      if (out_valid[f] !== 1'b0) begin
        errors++;
        $display("fifo %0d: valid during reset", f);
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    for (int f = 0; f < FIFOS; f++) begin
      in_valid[f]  = 1'b0;
      in_data[f]   = '0;
      out_ready[f] = 1'b0;
      received[f]  = 0;
      sent[f]      = 0;
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Balanced, then filling, then draining
    run(TRANSFERS / 2, 50, 50);
    run(2000, 90, 20);
    run(2000, 20, 90);

    // Reset in mid-traffic, then traffic in the first cycle after it
    run(500, 70, 50);
    @(negedge clk);
    apply_reset();
    run(TRANSFERS / 2, 60, 60);

    for (int f = 0; f < FIFOS; f++) begin
      $display("fifo %0d depth %0d: sent %0d, received %0d", f, DEPTHS[f], sent[f], received[f]);
      if (received[f] < TRANSFERS / 4) begin
        errors++;
      end
    end
    if (errors != 0) $display("errors %0d", errors);
    finish_test(errors == 0);
  end

endmodule
