// Schedule checks shared by the x3 and half-band engines of dr_ddc
module dr_ddc_schedule_check
  import dr_pkg::*;
#(
    parameter int unsigned UNITS         = 3,
    parameter int unsigned CARRIERS      = DR_MAX_CARRIERS,
    // Also require two ops per carrier in every three cycles
    parameter bit          TWO_PER_THREE = 1'b0
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [UNITS-1:0]                   issue_valid,
    input logic [UNITS-1:0][DR_CARRIER_W-1:0] issue_carrier
);

`ifndef SYNTHESIS
  // Ops issued per carrier in this cycle
  logic [3:0] ops_now[CARRIERS];

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      ops_now[c] = '0;
      for (int u = 0; u < UNITS; u++) begin
        ops_now[c] += 4'(issue_valid[u] && int'(issue_carrier[u]) == c);
      end
    end
  end

  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier
    a_one_op_per_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) ops_now[c] <= 4'd1);

    if (TWO_PER_THREE) begin : g_rate
      a_two_per_three :
      assert property (@(posedge clk) disable iff (!rst_n)
          ops_now[c] == 4'd0 |=> ops_now[c] == 4'd1 ##1 ops_now[c] == 4'd1);
    end
  end
`endif

endmodule
