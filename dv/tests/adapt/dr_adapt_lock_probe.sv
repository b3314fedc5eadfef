// dpd_lock of every path at the ports of dr_adapt, logged for the lock tests
package dr_lock_probe_pkg;
  typedef struct {
    longint     cycle;
    logic [7:0] lock;
  } dr_lock_change_t;

  // One entry for every cycle whose locks differ from the cycle before
  dr_lock_change_t changes[$];
  int probes = 0;

  function automatic bit lock_at(int path, longint cycle);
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
    return changes[low].lock[path];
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
