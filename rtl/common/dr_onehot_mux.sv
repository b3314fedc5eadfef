// AND-OR multiplexer steered by a one-hot select. Each select bit gates one
// word only, so a select flop drives WIDTH inputs rather than half the tree.
// An all-zero select gives zero.
module dr_onehot_mux #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned COUNT = 2
) (
    input  logic [COUNT-1:0]            select,
    input  logic [COUNT-1:0][WIDTH-1:0] in_data,
    output logic [WIDTH-1:0]            out_data
);

  always_comb begin
    out_data = '0;
    for (int k = 0; k < COUNT; k++) begin
      out_data |= in_data[k] & {WIDTH{select[k]}};
    end
  end

endmodule
