// One capture buffer: even and odd samples in two single-port banks
module dr_cap_buffer
  import dr_pkg::*;
#(
    parameter  int unsigned DEPTH       = 8192,
    localparam int unsigned ADDR_W      = $clog2(DEPTH),
    localparam int unsigned BANK_DEPTH  = DEPTH / 2,
    localparam int unsigned BANK_ADDR_W = ADDR_W - 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     write_valid,
    input  logic   [BANK_ADDR_W-1:0] write_addr,
    input  dr_iq_t [   DR_LANES-1:0] write_data,
    input  logic                     read_valid,
    input  logic   [     ADDR_W-1:0] read_addr,
    output dr_iq_t                   read_data
);

  localparam int unsigned WORD_W = $bits(dr_iq_t);

  logic [DR_LANES-1:0] bank_en;
  logic [DR_LANES-1:0] bank_we;
  logic [DR_LANES-1:0][BANK_ADDR_W-1:0] bank_addr;
  dr_iq_t [DR_LANES-1:0] bank_wdata;
  dr_iq_t [DR_LANES-1:0] bank_rdata;
  logic issue_select;
  logic read_select;

  // Bank requests, registered in front of the macros
  for (genvar b = 0; b < DR_LANES; b++) begin : g_bank
    logic read_here;

    assign read_here = read_valid && (read_addr[0] == 1'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_en[b] <= 1'b0;
        bank_we[b] <= 1'b0;
      end else begin
        bank_en[b] <= write_valid || read_here;
        bank_we[b] <= write_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (write_valid || read_here) begin
        bank_addr[b] <= write_valid ? write_addr : read_addr[ADDR_W-1:1];
      end
      if (write_valid) begin
        bank_wdata[b] <= write_data[b];
      end
    end

    dr_ram_1rw #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // Output bank select follows the read by two cycles
  always_ff @(posedge clk) begin
    if (read_valid) begin
      issue_select <= read_addr[0];
    end
    read_select <= issue_select;
  end

  assign read_data = bank_rdata[read_select];

`ifndef SYNTHESIS
  a_write_read_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_valid && read_valid));

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({write_valid, read_valid}));

  a_write_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !$isunknown(write_addr));

  a_read_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> !$isunknown(read_addr));
`endif

endmodule
