// Clock, cycle count, watchdog and verdict of the shared-block unit benches

logic clk = 1'b0;
int unsigned cycle = 0;

always #5 clk = ~clk;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WATCHDOG_CYCLES) begin
    $display("watchdog expired after %0d cycles", cycle);
    $display("FAIL");
    $finish;
  end
end

function automatic void finish_test(bit passed);
  if (passed) $display("PASS");
  else $display("FAIL");
  $finish;
endfunction
