// Fixed delay line in flops
module dr_delay #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 1,
    parameter bit RESET = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  T     in_data,
    output T     out_data
);

  if (DEPTH == 0) begin : g_wire
    assign out_data = in_data;
  end else begin : g_line
    T line[DEPTH];

    if (RESET) begin : g_reset
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int i = 0; i < DEPTH; i++) begin
            line[i] <= T'(0);
          end
        end else begin
          line[0] <= in_data;
          for (int i = 1; i < DEPTH; i++) begin
            line[i] <= line[i-1];
          end
        end
      end
    end else begin : g_plain
      always_ff @(posedge clk) begin
        line[0] <= in_data;
        for (int i = 1; i < DEPTH; i++) begin
          line[i] <= line[i-1];
        end
      end
    end

    assign out_data = line[DEPTH-1];
  end

`ifndef SYNTHESIS
  if (RESET && DEPTH > 0) begin : g_check
    a_out_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_data));
  end
`endif

endmodule
