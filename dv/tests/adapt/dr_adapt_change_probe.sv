// Loop phase and dpd_lock at the ports of dr_adapt, logged for the adaptation tests
package dr_adapt_probe_pkg;
  typedef enum int {
    PROBE_LOCK,
    PROBE_PHASE
  } dr_probe_e;

  typedef struct {
    longint cycle;
    int     value;
  } dr_change_t;

  // Log of one probed port, with one entry for every cycle whose value
  // differs from the cycle before
  class dr_change_log #(
      dr_probe_e PORT = PROBE_LOCK
  );
    static dr_change_t changes[$];
    static int probes = 0;

    // The probe calls these rather than writing the members, because the
    // simulator refuses stores through a class parameter set by the module.
    static function void add_probe();
      probes++;
    endfunction

    static function void add_change(longint cycle, int value);
      changes.push_back('{cycle: cycle, value: value});
    endfunction

    // Index of the last change at or before cycle, or -1 before the first
    static function int change_index(longint cycle);
      int low;
      int high;
      if (changes.size() == 0 || changes[0].cycle > cycle) return -1;
      low  = 0;
      high = changes.size() - 1;
      while (low < high) begin
        int middle;
        middle = (low + high + 1) / 2;
        if (changes[middle].cycle <= cycle) low = middle;
        else high = middle - 1;
      end
      return low;
    endfunction

    static function int value_at(longint cycle);
      int index;
      index = change_index(cycle);
      return index < 0 ? 0 : changes[index].value;
    endfunction

    // One bit of the logged value, such as the lock of one path
    static function bit bit_at(int position, longint cycle);
      bit [31:0] value;
      value = value_at(cycle);
      return value[position];
    endfunction

    // First cycle after after in which the bit changes to level, or -1
    static function longint bit_change(int position, bit level, longint after);
      foreach (changes[i]) begin
        longint at;
        at = changes[i].cycle;
        if (at <= after) continue;
        if (bit_at(position, at) == level && bit_at(position, at - 1) != level) return at;
      end
      return -1;
    endfunction
  endclass

  typedef dr_change_log#(PROBE_LOCK) dr_lock_log;
  typedef dr_change_log#(PROBE_PHASE) dr_phase_log;
endpackage

module dr_adapt_change_probe #(
    parameter dr_adapt_probe_pkg::dr_probe_e PORT  = dr_adapt_probe_pkg::PROBE_LOCK,
    parameter int unsigned                   WIDTH = 8
) (
    input logic             clk,
    input logic [WIDTH-1:0] value
);
  // Edge count as dr_sys_if keeps it, read before the update as the class
  // monitors read it
  longint             edges;
  logic   [WIDTH-1:0] previous;

  initial begin
    edges    = 0;
    previous = '0;
    dr_adapt_probe_pkg::dr_change_log#(PORT)::add_probe();
  end

  always @(posedge clk) begin
    edges <= edges + 1;
    if (value != previous && !$isunknown(value)) begin
      dr_adapt_probe_pkg::dr_change_log#(PORT)::add_change(edges, int'(value));
      previous = value;
    end
  end
endmodule

bind dr_adapt dr_adapt_change_probe #(
    .PORT (dr_adapt_probe_pkg::PROBE_LOCK),
    .WIDTH(CFG.paths)
) lock_probe (
    .clk  (clk),
    .value(dpd_lock)
);

bind dr_adapt dr_adapt_change_probe #(
    .PORT (dr_adapt_probe_pkg::PROBE_PHASE),
    .WIDTH($bits(dr_pkg::dr_adapt_phase_e))
) phase_probe (
    .clk  (clk),
    .value(loop_status.phase)
);
