// NCO phase of each path's synchronization source, one register behind it
module dr_nco_sync_select
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT
) (
    input logic clk,

    input  logic [CFG.paths-1:0][      DR_PATH_W-1:0]       source,
    input  logic [CFG.paths-1:0][DR_MAX_CARRIERS-1:0][31:0] nco_phase,
    output logic [CFG.paths-1:0][DR_MAX_CARRIERS-1:0][31:0] nco_sync_phase
);

  // A source path that the build does not have gives zero
  always_ff @(posedge clk) begin
    for (int p = 0; p < CFG.paths; p++) begin
      nco_sync_phase[p] <= '0;
      for (int s = 0; s < CFG.paths; s++) begin
        if (source[p] == DR_PATH_W'(s)) begin
          nco_sync_phase[p] <= nco_phase[s];
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < CFG.paths; p++) begin : g_check
    for (genvar s = 0; s < CFG.paths; s++) begin : g_source
      a_source_phase :
      assert property (@(posedge clk) source[p] == DR_PATH_W'(s) |=> nco_sync_phase[p] == $past(
          nco_phase[s]
      ));
    end

    a_missing_source :
    assert property (@(posedge clk) int'(source[p]) >= CFG.paths |=> nco_sync_phase[p] == '0);
  end
`endif

endmodule
