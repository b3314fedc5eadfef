// dr_corr with the testbench playing dr_align, shared by the dr_corr unit benches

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

// Case data
dr_iq_t reference[$];
dr_iq_t observation[$];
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

// Case files opened and the bench out of reset
task automatic start_cases(output int case_file);
  rst_n = 1'b0;
  req_valid = 1'b0;
  req = '0;
  rsp_ready = 1'b0;
  gaps = 1'b0;
  sample_count = 0;
  passes = 0;
  open_case_files(case_file, result_file);

  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  @(negedge clk);
endtask

// Next case into the stand-in and the request, 0 after the last
function automatic bit next_case(int case_file, output corr_case_t info);
  if (!read_corr_case(case_file, info, reference, observation)) return 0;
  sample_count = info.samples;
  gaps = info.gaps;
  req = info.request;
  return 1;
endfunction
