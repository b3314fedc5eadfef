// dr_align unit testbench. It plays the capture buffers behind the read port
// and dr_corr on the pass side, and logs what dr_align reports and streams.
module tb_align;
  import dr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned DEPTH = 8192;
  localparam int unsigned LAG_PASSES = 18;
  localparam int unsigned LAG_FILL = 7;

  `include "case_files.svh"

  logic rst_n;
  logic req_valid;
  logic req_ready;
  dr_align_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  dr_align_rsp_t rsp;
  logic rd_valid;
  dr_cap_rd_req_t rd_req;
  dr_cap_rd_rsp_t rd_rsp;
  logic pass_valid;
  logic pass_ready;
  logic pair_valid;
  logic pair_ready;
  dr_align_pair_t pair;

  dr_align #(
      .CFG     (DR_CFG_DEFAULT),
      .req_t   (dr_align_req_t),
      .rsp_t   (dr_align_rsp_t),
      .rd_req_t(dr_cap_rd_req_t),
      .rd_rsp_t(dr_cap_rd_rsp_t),
      .pair_t  (dr_align_pair_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req       (req),
      .rsp_valid (rsp_valid),
      .rsp_ready (rsp_ready),
      .rsp       (rsp),
      .rd_valid  (rd_valid),
      .rd_req    (rd_req),
      .rd_rsp    (rd_rsp),
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pair_valid(pair_valid),
      .pair_ready(pair_ready),
      .pair      (pair)
  );

  // Capture buffers, read data DR_CAP_RD_LAT cycles after the address
  dr_iq_t reference[DEPTH];
  dr_iq_t observation[DEPTH];
  logic read_pending[DR_CAP_RD_LAT];
  dr_cap_rd_req_t read_address[DR_CAP_RD_LAT];
  longint unsigned reads;

  always @(posedge clk) begin
    read_pending[0] <= rst_n && rd_valid;
    read_address[0] <= rd_req;
    for (int i = 1; i < DR_CAP_RD_LAT; i++) begin
      read_pending[i] <= read_pending[i-1];
      read_address[i] <= read_address[i-1];
    end
    if (read_pending[DR_CAP_RD_LAT-2]) begin
      rd_rsp.reference   <= reference[read_address[DR_CAP_RD_LAT-2].reference];
      rd_rsp.observation <= observation[read_address[DR_CAP_RD_LAT-2].observation];
    end else begin
      rd_rsp <= dr_cap_rd_rsp_t'({$urandom, $urandom});
    end
    if (rst_n && rd_valid) reads <= reads + 1;
  end

  int result_file;

  // No pass may start while a request waits or before its response is taken
  logic waiting;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else begin
      if (req_valid && req_ready) waiting <= 1'b1;
      if (rsp_valid && rsp_ready) waiting <= 1'b0;
      if (pass_valid && pass_ready && (req_valid || waiting)) begin
        fail_now("pass taken while a request waits for its response");
      end
    end
  end

  // Reset with every port checked for silence, then a request in the first
  // cycle after reset
  task automatic reset_now(int number);
    rst_n = 1'b0;
    req_valid = 1'b0;
    pass_valid = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (req_ready || rsp_valid || pass_ready || pair_valid || rd_valid) begin
        fail_now($sformatf("case %0d: a port is active during reset", number));
      end
    end
    $fdisplay(result_file, "reset %0d", number);
    rst_n = 1'b1;
  endtask

  // Fields go through typed variables first, because Verilator prints a
  // struct field inside $signed() with the neighbouring field above it
  task automatic log_pair(dr_align_pair_t value);
    dr_real_t parts[4];
    parts = '{value.actuator_input.i, value.actuator_input.q, value.observation.i,
              value.observation.q};
    $fdisplay(result_file, "p %0d %0d %0d %0d %0d", parts[0], parts[1], parts[2], parts[3],
              value.last);
  endtask

  // Signals are driven and sampled at the falling edge, so a transfer seen
  // there happens at the next rising edge
  task automatic run_pass(int number, bit stall);
    longint unsigned handshake;
    longint unsigned first;
    longint unsigned last;
    int count;
    bit seen_last;
    pass_valid = 1'b1;
    while (!pass_ready) @(negedge clk);
    handshake = cycle;
    @(negedge clk);
    pass_valid = 1'b0;
    count = 0;
    seen_last = 1'b0;
    first = 0;
    last = 0;
    $fdisplay(result_file, "pass %0d", number);
    while (!seen_last) begin
      pair_ready = stall ? ($urandom_range(0, 3) != 0) : 1'b1;
      #0;
      if (pair_valid && pair_ready) begin
        if (count == 0) first = cycle;
        last = cycle;
        count++;
        seen_last = pair.last;
        log_pair(pair);
      end
      @(negedge clk);
    end
    pair_ready = 1'b0;
    $fdisplay(result_file, "timing %0d %0d %0d", first - handshake, last - first + 1, stall);
  endtask

  initial begin
    string word;
    int case_file;
    int count;
    int fields[6];
    int values[4];
    int length;
    longint unsigned lag_reads;
    longint unsigned start_cycle;
    longint unsigned lag_end;
    longint unsigned rsp_cycle;
    logic signed [DR_LAG_W-1:0] lag;
    real truth[4];

    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    rsp_ready = 1'b0;
    pass_valid = 1'b0;
    pair_ready = 1'b0;
    reads = 0;

    open_case_files(case_file, result_file);

    for (int n = 0; n < DEPTH; n++) begin
      reference[n]   = dr_iq_t'($urandom);
      observation[n] = dr_iq_t'($urandom);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    forever begin
      count = $fscanf(case_file, "%s", word);
      if (count != 1 || word == "end") break;
      for (int field = 0; field < 6; field++) begin
        if ($fscanf(case_file, "%d", fields[field]) != 1) fail_now("bad case header");
      end
      length = 1 << fields[1];
      for (int n = 0; n < length; n++) begin
        count = $fscanf(case_file, "%d %d %d %d", values[0], values[1], values[2], values[3]);
        if (count != 4) fail_now($sformatf("bad sample line in case %0d", fields[0]));
        reference[n]   = '{i: DR_SAMPLE_W'(values[0]), q: DR_SAMPLE_W'(values[1])};
        observation[n] = '{i: DR_SAMPLE_W'(values[2]), q: DR_SAMPLE_W'(values[3])};
      end
      if ($fscanf(case_file, "%s %d %f %f %f %d", word, values[0], truth[0], truth[1], truth[2],
                  values[1]) != 6) begin
        fail_now("bad truth line");
      end

      req.length_log2 = DR_CAP_LEN_W'(fields[1]);
      req.ref_gain = dr_float_t'(fields[2]);

      // A reset case is reset in the middle of the alignment and requested
      // again in the first cycle after reset
      if (fields[5] != 0) begin
        req_valid = 1'b1;
        while (!req_ready) @(negedge clk);
        @(negedge clk);
        req_valid = 1'b0;
        repeat (fields[5]) @(negedge clk);
        reset_now(fields[0]);
      end

      // In the backpressure cases dr_corr asks for a pass in the same cycle as
      // the request, and must wait for the response
      pass_valid = (fields[4] != 0) && (fields[3] > 0);
      req_valid  = 1'b1;
      while (!req_ready) @(negedge clk);
      start_cycle = cycle;
      lag_reads = reads + longint'(LAG_PASSES) * longint'(length / 2 + LAG_FILL);
      @(negedge clk);
      req_valid = 1'b0;

      lag_end = 0;
      while (!rsp_valid) begin
        @(negedge clk);
        if (lag_end == 0 && reads >= lag_reads) lag_end = cycle;
      end
      rsp_cycle = cycle;
      repeat ($urandom_range(0, 3)) begin
        @(negedge clk);
        if (!rsp_valid) fail_now("rsp_valid dropped before rsp_ready");
      end
      rsp_ready = 1'b1;
      lag = rsp.lag;
      $fdisplay(result_file, "response %0d %0d %0d %0d %0d %0d %0d %0d %0d", fields[0],
                rsp.failed, lag, rsp.fraction, rsp.gain.re, rsp.gain.im, rsp.magnitude,
                lag_end - start_cycle, rsp_cycle - lag_end);
      @(negedge clk);
      rsp_ready = 1'b0;

      for (int index = 0; index < fields[3]; index++) begin
        run_pass(fields[0], fields[4] != 0 && index % 2 == 1);
      end
      $display("case %0d done at cycle %0d", fields[0], cycle);
    end

    close_case_files(case_file, result_file);
  end

endmodule
