// Reset synchronizer, asynchronous assert and synchronous release
module dr_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_sync = chain[STAGES-1];

`ifndef SYNTHESIS
  a_held :
  assert property (@(posedge clk) !rst_n |=> !rst_n_sync);

  // Release needs STAGES clean edges
  a_release_delay :
  assert property (@(posedge clk) $rose(rst_n_sync) |-> $past(rst_n, 1) && $past(rst_n, 2));
`endif

endmodule
