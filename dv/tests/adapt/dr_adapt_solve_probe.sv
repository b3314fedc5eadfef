// Request and response ports of dr_solve, counted for the engine clamp test.
// It comes after the test package in the file list and logs into its class.
module dr_adapt_solve_probe
  import dr_adapt_tests_pkg::dr_adapt_solve_log;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  req_valid,
    input logic                  req_ready,
    input dr_pkg::dr_solve_req_t req,
    input logic                  rsp_valid,
    input logic                  rsp_ready,
    input dr_pkg::dr_solve_rsp_t rsp
);
  // Edge count as dr_sys_if keeps it
  longint edges;

  initial begin
    edges = 0;
    dr_adapt_solve_log::probes++;
  end

  always @(posedge clk) begin
    edges <= edges + 1;
    if (rst_n === 1'b1 && req_valid === 1'b1 && req_ready === 1'b1)
      dr_adapt_solve_log::request(edges, int'(req.op), int'(req.row), int'(req.col), int'(req.size));
    if (rst_n === 1'b1 && rsp_valid === 1'b1 && rsp_ready === 1'b1)
      dr_adapt_solve_log::response(edges, int'(rsp.index), rsp.last, rsp.failed, rsp.overflow);
  end
endmodule

bind dr_solve dr_adapt_solve_probe solve_probe (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req      (req),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
    .rsp      (rsp)
);
