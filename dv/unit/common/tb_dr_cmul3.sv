// Unit test of dr_cmul3 against direct 64-bit products
module tb_dr_cmul3;

  localparam int unsigned LATENCY = 3;
  localparam int unsigned VECTORS = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic rst_n = 1'b0;
  int unsigned checked = 0;
  int unsigned errors = 0;

  `include "tb_clock.svh"

  // Product sizes of the actuator and an uneven pair
  logic signed [15:0] a16_re, a16_im, b16_re, b16_im;
  logic signed [32:0] p16_re, p16_im;
  logic signed [17:0] a18_re, a18_im;
  logic signed [11:0] b12_re, b12_im;
  logic signed [30:0] p18_re, p18_im;

  dr_cmul3 #(
      .A_W(16),
      .B_W(16)
  ) dut_16 (
      .clk  (clk),
      .rst_n(rst_n),
      .a_re (a16_re),
      .a_im (a16_im),
      .b_re (b16_re),
      .b_im (b16_im),
      .p_re (p16_re),
      .p_im (p16_im)
  );

  dr_cmul3 #(
      .A_W(18),
      .B_W(12)
  ) dut_18 (
      .clk  (clk),
      .rst_n(rst_n),
      .a_re (a18_re),
      .a_im (a18_im),
      .b_re (b12_re),
      .b_im (b12_im),
      .p_re (p18_re),
      .p_im (p18_im)
  );

  typedef struct {
    longint re;
    longint im;
  } product_t;

  product_t expect_16[$];
  product_t expect_18[$];

  function automatic longint pick(int width, int unsigned mode);
    longint top;
    top = (longint'(1) << (width - 1));
    case (mode)
      0: return -top;
      1: return top - 1;
      2: return 0;
      3: return -1;
      default: return longint'($urandom) % top;
    endcase
  endfunction

  // Edge values often, so the extremes meet each other
  function automatic longint draw(int width);
    int unsigned mode;
    mode = $urandom % 12;
    return pick(width, mode);
  endfunction

  task automatic apply();
    longint ar, ai, br, bi;
    ar = draw(16);
    ai = draw(16);
    br = draw(16);
    bi = draw(16);
    a16_re = 16'(ar);
    a16_im = 16'(ai);
    b16_re = 16'(br);
    b16_im = 16'(bi);
    expect_16.push_back('{re: ar * br - ai * bi, im: ar * bi + ai * br});
    ar = draw(18);
    ai = draw(18);
    br = draw(12);
    bi = draw(12);
    a18_re = 18'(ar);
    a18_im = 18'(ai);
    b12_re = 12'(br);
    b12_im = 12'(bi);
    expect_18.push_back('{re: ar * br - ai * bi, im: ar * bi + ai * br});
  endtask

  initial begin
    apply();
    expect_16.delete();
    expect_18.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < VECTORS + LATENCY; i++) begin
      if (i >= LATENCY) begin
        product_t want_16;
        product_t want_18;
        want_16 = expect_16.pop_front();
        want_18 = expect_18.pop_front();
        if (longint'(p16_re) != want_16.re || longint'(p16_im) != want_16.im ||
            longint'(p18_re) != want_18.re || longint'(p18_im) != want_18.im) begin
          errors++;
          if (errors < 10) begin
            $display("mismatch at vector %0d: %0d %0d (want %0d %0d), %0d %0d (want %0d %0d)",
                     i - LATENCY, p16_re, p16_im, want_16.re, want_16.im, p18_re, p18_im,
                     want_18.re, want_18.im);
          end
        end
        checked++;
      end
      apply();
      @(negedge clk);
    end
    $display("checked %0d, errors %0d", checked, errors);
    finish_test(errors == 0 && checked == VECTORS);
  end

endmodule
