// Unit test of dr_rsqrt against exact integer math
module tb_dr_rsqrt;

  localparam int unsigned LATENCY = 20;
  localparam int unsigned RANDOM_COUNT = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  typedef struct packed {
    logic [31:0] power;
    logic [31:0] cycle;
  } tag_t;

  `include "tb_clock.svh"

  logic               rst_n = 1'b0;
  logic               in_valid;
  logic        [31:0] in_power;
  tag_t               in_tag;
  logic               out_valid;
  logic        [23:0] out_y;
  logic        [ 3:0] out_shift;
  logic               out_zero;
  tag_t               out_tag;

  int unsigned        sent = 0;
  int unsigned        checked = 0;
  int unsigned        errors = 0;
  logic        [31:0] stimulus     [$];

  dr_rsqrt #(
      .tag_t(tag_t)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_power (in_power),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .out_y    (out_y),
      .out_shift(out_shift),
      .out_zero (out_zero),
      .out_tag  (out_tag)
  );

  // Largest Y with Y^2 * P' <= 2^76, bit by bit in 128-bit arithmetic
  function automatic void reference(input logic [31:0] power, output logic [23:0] y,
                                    output logic [3:0] shift, output logic zero);
    logic [127:0] norm;
    logic [127:0] candidate;
    logic [127:0] limit;
    limit = 128'd1 << 76;
    zero  = (power == 0);
    shift = 0;
    y     = 0;
    if (zero) begin
      y = 24'h80_0000;
      return;
    end
    norm = 128'(power);
    while (norm < (128'd1 << 30)) begin
      norm  = norm << 2;
      shift = shift + 1;
    end
    for (int b = 23; b >= 0; b--) begin
      candidate = 128'(y | (24'd1 << b));
      if (candidate * candidate * norm <= limit) begin
        y = candidate[23:0];
      end
    end
  endfunction

  // Checker
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      logic [23:0] y;
      logic [ 3:0] shift;
      logic        zero;
      reference(out_tag.power, y, shift, zero);
      if (out_y !== y || out_shift !== shift || out_zero !== zero) begin
        errors <= errors + 1;
        if (errors < 10) begin
          $display("mismatch P=%h got y=%h s=%0d z=%0d want y=%h s=%0d z=%0d", out_tag.power,
                   out_y, out_shift, out_zero, y, shift, zero);
        end
      end
      if (cycle - out_tag.cycle != LATENCY) begin
        errors <= errors + 1;
        $display("latency %0d for P=%h", cycle - out_tag.cycle, out_tag.power);
      end
      checked <= checked + 1;
    end
  end

  // Stimulus changes on the falling edge
  task automatic drive(input logic [31:0] power);
    in_valid     = 1'b1;
    in_power     = power;
    in_tag.power = power;
    in_tag.cycle = cycle;
    sent++;
    @(negedge clk);
    in_valid = 1'b0;
    in_power = $urandom;
  endtask

  initial begin
    in_valid = 1'b0;
    in_power = '0;
    in_tag   = '0;

    // Edge values
    stimulus.push_back(32'd0);
    stimulus.push_back(32'hFFFF_FFFF);
    stimulus.push_back(32'hFFFF_FFFE);
    for (int k = 0; k < 16; k++) begin
      stimulus.push_back(32'd1 << (2 * k));
      stimulus.push_back((32'd1 << (2 * k)) + 1);
      stimulus.push_back((32'd2 << (2 * k)) - 1);
      stimulus.push_back((32'hFFFF_FFFF) >> (2 * k));
      stimulus.push_back((32'hFFFF_FFFE) >> (2 * k));
      if (k > 0) begin
        stimulus.push_back((32'd1 << (2 * k)) - 1);
      end
    end
    for (int index = 64; index < 256; index++) begin
      stimulus.push_back(32'(index) << 24);
      stimulus.push_back((32'(index) << 24) - 1);
      stimulus.push_back((32'(index) << 24) + 32'h0080_0000);
    end
    for (int i = 0; i < RANDOM_COUNT; i++) begin
      stimulus.push_back($urandom >> ($urandom % 32));
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Back-to-back for the edges, random gaps after
    foreach (stimulus[i]) begin
      drive(stimulus[i]);
      if (i > 200 && ($urandom % 4) == 0) begin
        repeat ($urandom % 3) @(negedge clk);
      end
    end
    repeat (LATENCY + 5) @(negedge clk);

    // Reset in mid-traffic drops everything in flight
    fork
      begin
        for (int i = 0; i < 10; i++) begin
          drive($urandom);
        end
      end
    join
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    if (out_valid !== 1'b0) begin
      errors++;
      $display("out_valid high during reset");
    end
    rst_n = 1'b1;
    repeat (LATENCY + 5) @(negedge clk);
    drive(32'h1234_5678);
    repeat (LATENCY + 5) @(negedge clk);

    $display("sent %0d, checked %0d, errors %0d", sent, checked, errors);
    finish_test(errors == 0 && checked == sent - 10 && checked > RANDOM_COUNT);
  end

endmodule
