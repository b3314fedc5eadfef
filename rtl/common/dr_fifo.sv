// Flop FIFO with valid/ready on both sides. The output is driven straight from
// the storage array, and a full FIFO takes no input even in a cycle that pops.
// The read side keeps a one-hot pointer, so each pointer flop selects one word
// instead of fanning out to half the read multiplexer.
module dr_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  T                                  storage       [DEPTH];
  logic [   DEPTH-1:0][$bits(T)-1:0] storage_words;
  logic [   PTR_W-1:0]               write_ptr;
  logic [   DEPTH-1:0]               read_select;
  logic [$bits(T)-1:0]               read_word;
  logic [ COUNT_W-1:0]               count;
  logic                              push;
  logic                              pop;

  assign in_ready  = (count != COUNT_W'(DEPTH));
  assign out_valid = (count != '0);
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign out_data  = T'(read_word);

  always_comb begin
    for (int i = 0; i < DEPTH; i++) storage_words[i] = storage[i];
  end

  dr_onehot_mux #(
      .WIDTH($bits(T)),
      .COUNT(DEPTH)
  ) u_read_mux (
      .select  (read_select),
      .in_data (storage_words),
      .out_data(read_word)
  );

  // Pointers and level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr   <= '0;
      read_select <= DEPTH'(1);
      count       <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_select <= (read_select << 1) | (read_select >> (DEPTH - 1));
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr] <= in_data;
    end
  end

`ifndef SYNTHESIS
  a_read_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(read_select));

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == COUNT_W'(DEPTH) && !pop |=> count == COUNT_W'(DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 && !push |=> count == '0);

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) (push == pop) |=> $stable(count));

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data));
`endif

endmodule
