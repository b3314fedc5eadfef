// Proofs start in reset. Included inside a module's FORMAL block, which must
// have clk and rst_n in scope.
logic formal_started = 1'b0;

always_ff @(posedge clk) formal_started <= 1'b1;

always_comb begin
  if (!formal_started) assume (!rst_n);
end
