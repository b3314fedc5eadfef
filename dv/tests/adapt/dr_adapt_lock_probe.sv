// dpd_lock of every path at the ports of dr_adapt, logged for the lock tests
package dr_lock_probe_pkg;
  typedef struct {
    longint     cycle;
    logic [7:0] lock;
  } dr_lock_change_t;

  // One entry for every cycle whose locks differ from the cycle before
  dr_lock_change_t changes[$];
  int probes = 0;

  `include "dr_adapt_probe_search.svh"

  function automatic bit lock_at(int path, longint cycle);
    int index;
    index = change_index(cycle);
    return index < 0 ? 1'b0 : changes[index].lock[path];
  endfunction
endpackage

module dr_lock_probe #(
    parameter int unsigned PATHS = 2
) (
    input logic             clk,
    input logic [PATHS-1:0] lock
);
  // Edge count as dr_sys_if keeps it, read before the update as the class
  // monitors read it
  longint       edges;
  logic   [7:0] previous;

  initial begin
    edges    = 0;
    previous = '0;
    dr_lock_probe_pkg::probes++;
  end

  always @(posedge clk) begin
    logic [7:0] now;
    edges <= edges + 1;
    now = 8'(lock);
    if (now != previous && !$isunknown(lock)) begin
      dr_lock_probe_pkg::changes.push_back('{cycle: edges, lock: now});
      previous = now;
    end
  end
endmodule

bind dr_adapt dr_lock_probe #(
    .PATHS(CFG.paths)
) lock_probe (
    .clk (clk),
    .lock(dpd_lock)
);
