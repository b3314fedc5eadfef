// Loads a value into a counter flop of the design for the saturation test
package dr_counter_preset_pkg;
  typedef enum int {
    PRESET_UNDERFLOW,
    PRESET_CFR_DROPPED,
    PRESET_CAP_REJECTED
  } dr_preset_e;

  bit pending = 0;
  dr_preset_e target;
  bit [31:0] value;
endpackage

// CNT_UNDERFLOW[1] and CNT_CFR_DROPPED[0] of path 0, and CNT_EVENT[6]
module dr_counter_preset (
    input logic clk
);
  timeunit 1ps; timeprecision 1ps;
  import dr_counter_preset_pkg::*;

  // Forced just after a falling edge and released 1 ps later. The flop keeps
  // the value and the next rising edge counts on from it.
  initial
    forever begin
      @(negedge clk);
      if (pending) begin
        case (target)
          PRESET_UNDERFLOW:
          force tb_top.dut.u_regs.g_path_counters[0].g_counter[1].u_counter.count = value;
          PRESET_CFR_DROPPED:
          force tb_top.dut.u_regs.g_path_counters[0].g_counter[5].u_counter.count = value;
          default: force tb_top.dut.u_adapt.u_regs.g_event_counter[6].u_counter.count = value;
        endcase
        #1ps;
        case (target)
          PRESET_UNDERFLOW: release tb_top.dut.u_regs.g_path_counters[0].g_counter[1].u_counter.count;
          PRESET_CFR_DROPPED:
          release tb_top.dut.u_regs.g_path_counters[0].g_counter[5].u_counter.count;
          default: release tb_top.dut.u_adapt.u_regs.g_event_counter[6].u_counter.count;
        endcase
        pending = 0;
      end
    end
endmodule

bind tb_top dr_counter_preset counter_preset (.clk(sys.clk));
