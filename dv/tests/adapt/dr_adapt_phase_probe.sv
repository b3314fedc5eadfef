// Loop phase at the ports of dr_loop, logged for the capture-read test
package dr_phase_probe_pkg;
  typedef struct {
    longint cycle;
    int     phase;
  } dr_phase_change_t;

  // One entry for every cycle whose phase differs from the cycle before
  dr_phase_change_t changes[$];
  int probes = 0;

  `include "dr_adapt_probe_search.svh"

  function automatic int phase_at(longint cycle);
    int index;
    index = change_index(cycle);
    return index < 0 ? 0 : changes[index].phase;
  endfunction
endpackage

module dr_phase_probe (
    input logic                     clk,
    input dr_pkg::dr_adapt_status_t status
);
  // Edge count as dr_sys_if keeps it, read before the update as the class
  // monitors read it
  longint edges;
  int     previous;

  initial begin
    edges    = 0;
    previous = 0;
    dr_phase_probe_pkg::probes++;
  end

  always @(posedge clk) begin
    edges <= edges + 1;
    if (int'(status.phase) != previous && !$isunknown(status.phase)) begin
      dr_phase_probe_pkg::changes.push_back('{cycle: edges, phase: int'(status.phase)});
      previous = int'(status.phase);
    end
  end
endmodule

bind dr_adapt dr_phase_probe phase_probe (
    .clk   (clk),
    .status(loop_status)
);
