// Actuator request port of every dr_path, logged for the adaptation tests
package dr_dpd_port_pkg;
  import dr_pkg::*;

  typedef struct {
    int          path;
    longint      cycle;
    bit          response;
    dr_dpd_req_t req;
    dr_dpd_rsp_t rsp;
  } dr_dpd_port_item_t;

  bit enabled = 0;
  dr_dpd_port_item_t items[$];
  int monitors = 0;

  // Index of the path from the scope of the bound monitor: the last
  // bracketed number in the name of the dr_path instance
  function automatic int path_of_scope(string scope);
    int close;
    int open;
    int value;
    close = -1;
    for (int k = scope.len() - 1; k >= 0; k--)
    if (scope[k] == "]") begin
      close = k;
      break;
    end
    if (close < 0) return -1;
    open = -1;
    for (int k = close - 1; k >= 0; k--)
    if (scope[k] == "[") begin
      open = k;
      break;
    end
    if (open < 0) return -1;
    value = scope.substr(open + 1, close - 1).atoi();
    return value;
  endfunction
endpackage

module dr_dpd_port_monitor (
    input logic                clk,
    input logic                rst_n,
    input logic                req_valid,
    input logic                req_ready,
    input dr_pkg::dr_dpd_req_t req,
    input logic                rsp_valid,
    input dr_pkg::dr_dpd_rsp_t rsp
);
  int     path;

  // Counts edges exactly as dr_sys_if does, so the logged cycle is the edge
  // number that the class monitors report. Read before the update, as they
  // read it.
  longint edges;

  initial begin
    edges = 0;
    path  = dr_dpd_port_pkg::path_of_scope($sformatf("%m"));
    if (path < 0) $fatal(1, "dr_dpd_port_monitor: no path index in %m");
    dr_dpd_port_pkg::monitors++;
  end

  always @(posedge clk) begin
    edges <= edges + 1;
    if (dr_dpd_port_pkg::enabled && rst_n === 1'b1) begin
      if (req_valid === 1'b1 && req_ready === 1'b1)
        dr_dpd_port_pkg::items.push_back('{path: path, cycle: edges, response: 0, req: req,
                                         rsp: '0});
      if (rsp_valid === 1'b1)
        dr_dpd_port_pkg::items.push_back('{path: path, cycle: edges, response: 1, req: '0,
                                         rsp: rsp});
    end
  end
endmodule

bind dr_path dr_dpd_port_monitor dpd_port_monitor (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(act_req_valid),
    .req_ready(act_req_ready),
    .req      (act_req),
    .rsp_valid(act_rsp_valid),
    .rsp      (act_rsp)
);
