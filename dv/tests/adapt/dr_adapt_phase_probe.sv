// Loop phase at the ports of dr_loop, logged for the capture-read test
package dr_phase_probe_pkg;
  typedef struct {
    longint cycle;
    int     phase;
  } dr_phase_change_t;

  // One entry for every cycle whose phase differs from the cycle before
  dr_phase_change_t changes[$];
  int probes = 0;

  function automatic int phase_at(longint cycle);
    int low;
    int high;
    if (changes.size() == 0 || changes[0].cycle > cycle) return 0;
    low  = 0;
    high = changes.size() - 1;
    while (low < high) begin
      int middle;
      middle = (low + high + 1) / 2;
      if (changes[middle].cycle <= cycle) low = middle;
      else high = middle - 1;
    end
    return changes[low].phase;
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
