// Pulse table shared by both CFR stages, one read port per stage
module dr_cfr_table
  import dr_pkg::*;
  import dr_cfr_pkg::*;
#(
    parameter type table_req_t = dr_cfr_table_req_t,
    parameter type table_rsp_t = dr_cfr_table_rsp_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              write_valid,
    input  dr_cfr_write_t                     write,
    input  logic                              write_bank,
    input  table_req_t    [DR_CFR_STAGES-1:0] req,
    output table_rsp_t    [DR_CFR_STAGES-1:0] rsp
);

  localparam int unsigned INDEX_W = 7;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned OFFSET_W = 3;
  localparam int unsigned DEPTH = 2 * DR_CFR_BANK_ENTRIES;
  localparam int unsigned TAP_BITS = $bits(dr_iq_t);

  logic [INDEX_W-1:0] write_index;
  logic               write_odd;

  assign write_index = write.tap[INDEX_W:1];
  assign write_odd   = write.tap[0];

  // Write decode, one cycle ahead of the RAMs
  // We register the decoded write and apply it a cycle late, because the
  // builder's enable starts at the detector's bank state and cannot also fan
  // out to every RAM in one cycle. The last write of a build lands 47 cycles
  // before any generator can read that bank.
  logic   [       DR_CFR_BANKS-1:0] even_write_q;
  logic   [       DR_CFR_BANKS-1:0] odd_write_q;
  logic   [DR_CFR_TABLE_ADDR_W-1:0] write_addr_q;
  dr_iq_t                           write_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_write_q <= '0;
      odd_write_q  <= '0;
    end else begin
      for (int b = 0; b < DR_CFR_BANKS; b++) begin
        even_write_q[b] <= write_valid && !write_odd &&
            write_index[INDEX_W-1:OFFSET_W] == BANK_W'(b);
        odd_write_q[b] <= write_valid && write_odd && write_index[INDEX_W-1:OFFSET_W] == BANK_W'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    write_addr_q  <= {write_bank, write_index[OFFSET_W-1:0]};
    write_value_q <= write.value;
  end

  for (genvar b = 0; b < DR_CFR_BANKS; b++) begin : g_bank
    logic [DR_CFR_STAGES-1:0]                          even_en;
    logic [DR_CFR_STAGES-1:0]                          odd_en;
    logic [DR_CFR_STAGES-1:0][DR_CFR_TABLE_ADDR_W-1:0] even_addr;
    logic [DR_CFR_STAGES-1:0][DR_CFR_TABLE_ADDR_W-1:0] odd_addr;
    logic [DR_CFR_STAGES-1:0][           TAP_BITS-1:0] even_data;
    logic [DR_CFR_STAGES-1:0][           TAP_BITS-1:0] odd_data;

    for (genvar s = 0; s < DR_CFR_STAGES; s++) begin : g_stage
      assign even_en[s]          = req[s].even_en[b];
      assign even_addr[s]        = req[s].even_addr[b];
      assign odd_en[s]           = req[s].odd_en[b];
      assign odd_addr[s]         = req[s].odd_addr[b];
      assign rsp[s].even_data[b] = even_data[s];
      assign rsp[s].odd_data[b]  = odd_data[s];
    end

    dr_ram_2r1w #(
        .DEPTH(DEPTH),
        .WIDTH(TAP_BITS)
    ) u_even (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (even_write_q[b]),
        .wr_addr(write_addr_q),
        .wr_data(write_value_q),
        .rd_en  (even_en),
        .rd_addr(even_addr),
        .rd_data(even_data)
    );

    dr_ram_2r1w #(
        .DEPTH(DEPTH),
        .WIDTH(TAP_BITS)
    ) u_odd (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (odd_write_q[b]),
        .wr_addr(write_addr_q),
        .wr_data(write_value_q),
        .rd_en  (odd_en),
        .rd_addr(odd_addr),
        .rd_data(odd_data)
    );
  end

`ifndef SYNTHESIS
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({even_write_q, odd_write_q}))
  else $error("dr_cfr_table: more than one pulse RAM written in a cycle");
`endif

endmodule
