// Gate-level check of dr_txout against the outputs of its RTL
`timescale 1ns / 1ps

module dr_txout_gls_tb;

  // Packed widths of dr_txout_cfg_t and dr_pair_t, as the netlist ports see them
  localparam int CFG_W = 68;
  localparam int PAIR_W = 80;
  localparam int OUT_W = 168;
  localparam int RESET_CYCLES = 4;
  localparam int CYCLES = 4000;

  reg               clk = 1'b0;
  reg               rst_n = 1'b0;
  reg  [ CFG_W-1:0] cfg;
  reg               protect_clear;
  reg               pair_mode;
  reg  [      31:0] pair_threshold;
  reg  [      35:0] partner_power;
  wire [      35:0] pair_power;
  reg  [PAIR_W-1:0] in;
  reg               meter_peak_clear;
  wire [      63:0] dac_data;
  wire              dac_valid;
  wire              protect;
  wire              protect_event;
  wire              saturation;
  wire [      31:0] meter_avg;
  wire [      31:0] meter_peak;
  wire [ OUT_W-1:0] outputs;

  dr_txout u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .protect_clear   (protect_clear),
      .pair_mode       (pair_mode),
      .pair_threshold  (pair_threshold),
      .pair_power      (pair_power),
      .partner_power   (partner_power),
      .in              (in),
      .dac_data        (dac_data),
      .dac_valid       (dac_valid),
      .protect         (protect),
      .protect_event   (protect_event),
      .saturation      (saturation),
      .meter_avg       (meter_avg),
      .meter_peak      (meter_peak),
      .meter_peak_clear(meter_peak_clear)
  );

  assign outputs = {
    dac_data, dac_valid, protect, protect_event, saturation, meter_avg, meter_peak, pair_power
  };

  always #1 clk = ~clk;

  // Stimulus from a xorshift generator, the same in both simulators
  reg [31:0] state = 32'h2545f491;
  reg [ 8:0] run;
  reg        window;

  function automatic [31:0] next(input [31:0] value);
    reg [31:0] x;
    x = value ^ (value << 13);
    x = x ^ (x >> 17);
    next = x ^ (x << 5);
  endfunction

  task automatic drive(input integer cycle);
    reg [63:0] samples;
    reg [15:0] side;
    state = next(state);
    samples[31:0] = state;
    state = next(state);
    samples[63:32] = state;
    // Quiet stretches keep the meters and protection from saturating for good
    if (state[31:30] == 2'b00) begin
      samples = {
        {4{samples[63]}},
        samples[63:52],
        {4{samples[47]}},
        samples[47:36],
        {4{samples[31]}},
        samples[31:20],
        {4{samples[15]}},
        samples[15:4]
      };
    end
    if (run == 0) begin
      state  = next(state);
      run    = {1'b0, state[7:0]} + 9'd16;
      window = ~window;
    end else begin
      run = run - 1'b1;
    end
    state = next(state);
    side = {window, state[0], state[1], state[3:2], state[7:4], state[14:8]};
    in = {side, samples};
    protect_clear = (cycle % 256) == 200;
    // Pair mode in the middle half, with a partner sum from the generator
    pair_mode = (cycle >= CYCLES / 4) && (cycle < 3 * CYCLES / 4);
    state = next(state);
    partner_power = {4'b0000, state};
    meter_peak_clear = (cycle % 300) == 150;
    if (cycle == CYCLES / 2) begin
      cfg = {16'h3000, 16'h1000, 32'h4000_0000, 4'd6};
    end
  endtask

  integer             file;
  integer             errors = 0;
  reg     [   4095:0] file_name;
  reg     [OUT_W-1:0] expected;

`ifndef GLS
  initial begin
    if ($bits(dr_pkg::dr_txout_cfg_t) != CFG_W || $bits(dr_pkg::dr_pair_t) != PAIR_W) begin
      $display("FAIL port widths differ from the package");
      $finish;
    end
  end
`endif

  initial begin
    integer cycle;
    run = 0;
    window = 1'b0;
    cfg = {16'h5a00, 16'h2000, 32'h2000_0000, 4'd4};
    pair_threshold = 32'h2800_0000;
    if (!$value$plusargs("expected=%s", file_name)) begin
      $display("FAIL no +expected= file");
      $finish;
    end
`ifdef GLS
    file = $fopen(file_name, "r");
`else
    file = $fopen(file_name, "w");
`endif
    if (file == 0) begin
      $display("FAIL cannot open %0s", file_name);
      $finish;
    end

    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      drive(cycle);
      if (cycle == RESET_CYCLES) rst_n = 1'b1;
      @(posedge clk);
      #0.5;
      if (rst_n) begin
`ifdef GLS
        if ($fscanf(file, "%h\n", expected) != 1) begin
          $display("FAIL expected file ends at cycle %0d", cycle);
          $finish;
        end
        if (^outputs === 1'bx) begin
          $display("cycle %0d: unknown output %h", cycle, outputs);
          errors = errors + 1;
        end else if (outputs !== expected) begin
          $display("cycle %0d: outputs %h, expected %h", cycle, outputs, expected);
          errors = errors + 1;
        end
        if (errors > 20) begin
          $display("FAIL more than 20 mismatches");
          $finish;
        end
`else
        $fwrite(file, "%h\n", outputs);
`endif
      end
      @(negedge clk);
    end

`ifdef GLS
    $display("%0d cycles compared, %0d mismatches", CYCLES - RESET_CYCLES, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
`else
    $display("%0d cycles written", CYCLES - RESET_CYCLES);
    $display("PASS");
`endif
    $fclose(file);
    $finish;
  end

endmodule
