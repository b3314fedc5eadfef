// One write port and two read ports, in flops only
module dr_ram_2r1w
  import dr_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned READS  = 2,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          wr_en,
    input  logic [ADDR_W-1:0]             wr_addr,
    input  logic [ WIDTH-1:0]             wr_data,
    input  logic [ READS-1:0]             rd_en,
    input  logic [ READS-1:0][ADDR_W-1:0] rd_addr,
    output logic [ READS-1:0][ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) storage[wr_addr] <= wr_data;
    for (int r = 0; r < READS; r++) begin
      if (rd_en[r]) rd_data[r] <= storage[rd_addr[r]];
    end
  end

`ifndef SYNTHESIS
  // The macros have one read port, so this wrapper only takes arrays small
  // enough to stay in flops
  initial begin
    assert (DEPTH * WIDTH <= DR_RAM_FLOP_MAX_BITS)
    else $fatal(1, "dr_ram_2r1w: %0d x %0d is too large for flops", DEPTH, WIDTH);
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(wr_en) && !$isunknown(rd_en));

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) (!wr_en || 32'(wr_addr) < DEPTH));

  for (genvar r = 0; r < READS; r++) begin : g_read_check
    a_read_range :
    assert property (@(posedge clk) disable iff (!rst_n) (!rd_en[r] || 32'(rd_addr[r]) < DEPTH));
  end
`endif

endmodule
