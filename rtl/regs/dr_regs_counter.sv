// Saturating event counter, cleared by a read
module dr_regs_counter #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             increment,
    input  logic             clear,
    output logic [WIDTH-1:0] count
);

  logic [WIDTH-1:0] base;

  // An increment in the cycle of the clearing read is kept
  assign base = clear ? '0 : count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (increment && base != '1) begin
      count <= base + 1'b1;
    end else begin
      count <= base;
    end
  end

`ifndef SYNTHESIS
  a_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) count == '1 && !clear |=> count == '1);
`endif

endmodule
