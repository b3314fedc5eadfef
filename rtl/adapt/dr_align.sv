// Alignment of the observation capture to the reference capture. We correlate
// lags -64 to +64 on eight complex MACs, measure the window energy of the
// observation at the lags around the peak on two more passes, refine the delay
// to 1/64 sample by interpolating both, and measure the least-squares gain on
// one more pass through the polyphase interpolator.
// Afterwards every pass that dr_corr asks for streams the reference with the
// interpolated observation times the normalized gain.
module dr_align
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type req_t = dr_align_req_t,
    parameter type rsp_t = dr_align_rsp_t,
    parameter type rd_req_t = dr_cap_rd_req_t,
    parameter type rd_rsp_t = dr_cap_rd_rsp_t,
    parameter type pair_t = dr_align_pair_t
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    req_valid,
    output logic    req_ready,
    input  req_t    req,
    output logic    rsp_valid,
    input  logic    rsp_ready,
    output rsp_t    rsp,
    output logic    rd_valid,
    output rd_req_t rd_req,
    input  rd_rsp_t rd_rsp,
    input  logic    pass_valid,
    output logic    pass_ready,
    output logic    pair_valid,
    input  logic    pair_ready,
    output pair_t   pair
);

  localparam int unsigned LANES = 8;
  localparam int unsigned PASSES = 18;
  localparam int unsigned ENERGY_PASSES = 2;
  localparam int signed LAG_FIRST = -70;
  localparam int signed LAG_MIN = -64;
  localparam int signed LAG_MAX = 64;
  localparam int unsigned WINDOW = DR_ALIGN_TAPS + 1;
  localparam int unsigned CENTER = DR_ALIGN_TAPS / 2 - 1;
  localparam int unsigned ADDR_W = DR_CAP_ADDR_W;
  localparam int unsigned SPAN_LOG2 = $clog2(CFG.capture_depth) - 1;
  localparam int unsigned ACC_W = 2 * DR_SAMPLE_W + 1 + SPAN_LOG2;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned STREAM_TAP_W = 16;
  localparam int unsigned TAP_DROP = DR_ALIGN_TAP_W - STREAM_TAP_W;
  localparam logic signed [DR_ALIGN_TAP_W-1:0] TAP_HALF = DR_ALIGN_TAP_W'(1 << (TAP_DROP - 1));
  localparam int unsigned MARGIN = 80;
  localparam int unsigned LAG_FILL = LANES - 1;
  localparam int unsigned TAP_FILL = DR_ALIGN_TAPS - 1;
  localparam int unsigned NEWEST = DR_ALIGN_TAPS - 1 - CENTER;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned OFFSET_W = ADDR_W + 1;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [DR_LAG_W-1:0] lag_t;

  typedef enum logic [3:0] {
    ST_WAKE,
    ST_IDLE,
    ST_LAG,
    ST_LAG_DRAIN,
    ST_ENERGY,
    ST_ENERGY_DRAIN,
    ST_FRAC,
    ST_GAIN,
    ST_GAIN_DRAIN,
    ST_SOLVE,
    ST_RESPOND,
    ST_SERVE,
    ST_STREAM,
    ST_STREAM_DRAIN
  } state_e;

  typedef enum logic [1:0] {
    PASS_LAG,
    PASS_ENERGY,
    PASS_GAIN,
    PASS_STREAM
  } pass_e;

  // Flags that ride with a read
  typedef struct packed {
    pass_e kind;
    logic sample;
    logic first;
    logic last;
  } read_tag_t;

  typedef struct packed {
    read_tag_t flags;
    dr_iq_t    reference_sample;
  } line_tag_t;

  typedef struct packed {
    logic   last;
    dr_iq_t reference_sample;
  } stream_tag_t;

  state_e state;
  logic [DR_CAP_LEN_W-1:0] length_log2;
  dr_float_t ref_gain;
  logic [$clog2(PASSES)-1:0] pass_index;
  addr_t position;
  addr_t start_position;
  addr_t end_position;
  offset_t offset;
  logic [CREDIT_W-1:0] outstanding;
  logic issue;
  logic last_read;
  logic credit;
  logic pop;
  logic peak_done;
  logic frac_done;
  logic gain_done;
  logic mac_valid;
  lag_t peak_lag;
  lag_t frac_lag;
  logic [DR_FRAC_LAG_W-1:0] frac_fraction;
  lag_t lag;
  logic [DR_FRAC_LAG_W-1:0] fraction;
  addr_t quarter;
  addr_t half;

  // Correlation window: the middle half of the capture
  assign quarter = addr_t'(1) << (req.length_log2 - DR_CAP_LEN_W'(2));
  assign half    = addr_t'(1) << (req.length_log2 - DR_CAP_LEN_W'(1));

  // Read issue
  assign credit = (outstanding < CREDIT_W'(FIFO_DEPTH));
  assign last_read = (position == end_position);

  always_comb begin
    issue = 1'b0;
    case (state)
      ST_LAG, ST_ENERGY, ST_GAIN: issue = 1'b1;
      ST_STREAM: issue = credit || (position < start_position);
      default: issue = 1'b0;
    endcase
  end

  assign rd_valid = issue;
  assign rd_req.reference = position;
  assign rd_req.observation = addr_t'(offset_t'(position) + offset);

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_WAKE;
      length_log2    <= DR_CAP_LEN_W'(ADDR_W);
      ref_gain       <= '0;
      pass_index     <= '0;
      position       <= '0;
      start_position <= '0;
      end_position   <= '0;
      offset         <= '0;
      lag            <= '0;
      fraction       <= '0;
    end else begin
      case (state)
        ST_WAKE:         state <= ST_IDLE;
        ST_IDLE, ST_SERVE: begin
          if (req_valid) begin
            state <= ST_LAG;
            length_log2 <= req.length_log2;
            ref_gain <= req.ref_gain;
            pass_index <= '0;
            start_position <= quarter;
            end_position <= quarter + half - 1'b1;
            position <= quarter - addr_t'(LAG_FILL);
            offset <= offset_t'(LAG_FIRST + LAG_FILL);
          end else if (state == ST_SERVE && pass_valid) begin
            state          <= ST_STREAM;
            start_position <= addr_t'(MARGIN);
            end_position   <= (addr_t'(1) << length_log2) - addr_t'(MARGIN + 1);
            position       <= addr_t'(MARGIN - TAP_FILL);
          end
        end
        ST_LAG: begin
          position <= position + 1'b1;
          if (last_read) begin
            position   <= start_position - addr_t'(LAG_FILL);
            offset     <= offset + offset_t'(LANES);
            pass_index <= pass_index + 1'b1;
            if (pass_index == $bits(pass_index)'(PASSES - 1)) state <= ST_LAG_DRAIN;
          end
        end
        ST_LAG_DRAIN: begin
          if (peak_done) begin
            state      <= ST_ENERGY;
            pass_index <= '0;
            position   <= start_position - addr_t'(LAG_FILL);
            offset     <= offset_t'(peak_lag) - offset_t'(WINDOW / 2) + offset_t'(LAG_FILL);
          end
        end
        ST_ENERGY: begin
          position <= position + 1'b1;
          if (last_read) begin
            position   <= start_position - addr_t'(LAG_FILL);
            offset     <= offset + offset_t'(LANES);
            pass_index <= pass_index + 1'b1;
            if (pass_index == $bits(pass_index)'(ENERGY_PASSES - 1)) state <= ST_ENERGY_DRAIN;
          end
        end
        ST_ENERGY_DRAIN: if (mac_valid) state <= ST_FRAC;
        ST_FRAC: begin
          if (frac_done) begin
            state          <= ST_GAIN;
            lag            <= frac_lag;
            fraction       <= frac_fraction;
            offset         <= offset_t'(frac_lag) + offset_t'(NEWEST);
            start_position <= addr_t'(MARGIN);
            end_position   <= (addr_t'(1) << length_log2) - addr_t'(MARGIN + 1);
            position       <= addr_t'(MARGIN - TAP_FILL);
          end
        end
        ST_GAIN: begin
          position <= position + 1'b1;
          if (last_read) state <= ST_GAIN_DRAIN;
        end
        ST_GAIN_DRAIN:   if (mac_valid) state <= ST_SOLVE;
        ST_SOLVE:        if (gain_done) state <= ST_RESPOND;
        ST_RESPOND:      if (rsp_ready) state <= ST_SERVE;
        ST_STREAM: begin
          if (issue) begin
            position <= position + 1'b1;
            if (last_read) state <= ST_STREAM_DRAIN;
          end
        end
        ST_STREAM_DRAIN: begin
          if (outstanding == '0) state <= ST_SERVE;
        end
        default:         state <= ST_IDLE;
      endcase
    end
  end

  assign req_ready  = (state == ST_IDLE) || (state == ST_SERVE);
  assign pass_ready = (state == ST_SERVE) && !req_valid;

  // Read tags, back with the data DR_CAP_RD_LAT cycles later
  pass_e read_kind;

  always_comb begin
    case (state)
      ST_LAG:    read_kind = PASS_LAG;
      ST_ENERGY: read_kind = PASS_ENERGY;
      ST_GAIN:   read_kind = PASS_GAIN;
      default:   read_kind = PASS_STREAM;
    endcase
  end

  logic      read_valid;
  read_tag_t read_tag;

  dr_delay #(
      .T    (logic),
      .DEPTH(DR_CAP_RD_LAT),
      .RESET(1'b1)
  ) u_read_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (issue),
      .out_data(read_valid)
  );

  dr_delay #(
      .T    (read_tag_t),
      .DEPTH(DR_CAP_RD_LAT)
  ) u_read_tag (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(
      '{
          kind: read_kind,
          sample : position >= start_position,
          first: position == start_position,
          last: last_read
      }
      ),
      .out_data(read_tag)
  );

  // Observation line, newest sample on top
  logic line_valid;
  line_tag_t line_tag;
  dr_iq_t [DR_ALIGN_TAPS-1:0] line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
    end else begin
      line_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      line[DR_ALIGN_TAPS-1] <= rd_rsp.observation;
      for (int k = 0; k < DR_ALIGN_TAPS - 1; k++) begin
        line[k] <= line[k+1];
      end
      line_tag <= '{flags: read_tag, reference_sample: rd_rsp.reference};
    end
  end

  // Interpolated observation
  logic [DR_ALIGN_TAPS-1:0][DR_ALIGN_TAP_W-1:0] rom_taps;
  logic [DR_ALIGN_TAPS-1:0][STREAM_TAP_W-1:0] taps;
  logic interp_valid;
  dr_iq_t interp_sample;
  line_tag_t interp_tag;

  // One tap table serves the fractional search and then the stream
  logic [DR_FRAC_LAG_W-1:0] search_phase;

  dr_align_taps u_taps (
      .phase(state == ST_FRAC ? search_phase : fraction),
      .taps (rom_taps)
  );

  // The stream uses the table rounded to 16-bit taps
  always_ff @(posedge clk) begin
    for (int k = 0; k < DR_ALIGN_TAPS; k++) begin
      taps[k] <= STREAM_TAP_W'(($signed(rom_taps[k]) + TAP_HALF) >>> TAP_DROP);
    end
  end

  dr_align_interp #(
      .tag_t(line_tag_t),
      .TAP_W(STREAM_TAP_W)
  ) u_interp (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (line_valid && line_tag.flags.sample),
      .in_line   (line),
      .taps      (taps),
      .in_tag    (line_tag),
      .out_valid (interp_valid),
      .out_sample(interp_sample),
      .out_tag   (interp_tag)
  );

  // MAC lanes: lags in the lag passes, gain sums in the gain pass
  logic mac_in_valid;
  logic mac_first;
  logic mac_last;
  dr_iq_t [LANES-1:0] mac_a;
  dr_iq_t [LANES-1:0] mac_b;
  logic [LANES-1:0][ACC_W-1:0] mac_re;
  logic [LANES-1:0][ACC_W-1:0] mac_im;
  logic gain_pass;

  assign gain_pass = interp_valid && (interp_tag.flags.kind == PASS_GAIN);

  always_comb begin
    if (gain_pass) begin
      mac_in_valid = interp_valid;
      mac_first    = interp_tag.flags.first;
      mac_last     = interp_tag.flags.last;
      mac_a        = {LANES{interp_sample}};
      mac_b        = {LANES{interp_sample}};
      mac_a[0]     = interp_tag.reference_sample;
    end else begin
      mac_in_valid = line_valid && line_tag.flags.sample
          && (line_tag.flags.kind == PASS_LAG || line_tag.flags.kind == PASS_ENERGY);
      mac_first = line_tag.flags.first;
      mac_last = line_tag.flags.last;
      mac_a = {LANES{line_tag.reference_sample}};
      mac_b = line[DR_ALIGN_TAPS-1-:LANES];
      if (line_tag.flags.kind == PASS_ENERGY) mac_a = line[DR_ALIGN_TAPS-1-:LANES];
    end
  end

  dr_align_mac #(
      .LANES(LANES),
      .ACC_W(ACC_W)
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mac_in_valid),
      .in_first (mac_first),
      .in_last  (mac_last),
      .in_a     (mac_a),
      .in_b     (mac_b),
      .out_valid(mac_valid),
      .out_re   (mac_re),
      .out_im   (mac_im)
  );

  // Integer peak and fractional search
  logic [WINDOW-1:0][ACC_W-1:0] window_re;
  logic [WINDOW-1:0][ACC_W-1:0] window_im;
  logic [WINDOW-1:0][ACC_W-1:0] energies;
  logic request;
  logic peak_start;

  assign request = req_valid && req_ready;

  // The search clears over a thousand flops at its start, so we give it the
  // request a cycle late from a register. Its first sums come much later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) peak_start <= 1'b0;
    else peak_start <= request;
  end

  dr_align_peak #(
      .LANES(LANES),
      .ACC_W(ACC_W),
      .PASSES(PASSES),
      .LAG_FIRST(LAG_FIRST),
      .LAG_MIN(LAG_MIN),
      .LAG_MAX(LAG_MAX),
      .WINDOW(WINDOW)
  ) u_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (peak_start),
      .dump_valid(mac_valid && (state == ST_LAG || state == ST_LAG_DRAIN)),
      .dump_re   (mac_re),
      .dump_im   (mac_im),
      .done      (peak_done),
      .best_lag  (peak_lag),
      .window_re (window_re),
      .window_im (window_im)
  );

  // Window energies of lags peak - 6 onwards, a pass of eight at a time
  always_ff @(posedge clk) begin
    if (mac_valid && state == ST_ENERGY) energies[LANES-1:0] <= mac_re;
    if (mac_valid && state == ST_ENERGY_DRAIN) begin
      energies[WINDOW-1:LANES] <= mac_re[WINDOW-LANES-1:0];
    end
  end

  dr_align_frac #(
      .ACC_W (ACC_W),
      .WINDOW(WINDOW)
  ) u_frac (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (state == ST_ENERGY_DRAIN && mac_valid),
      .peak_lag     (peak_lag),
      .window_re    (window_re),
      .window_im    (window_im),
      .window_energy(energies),
      .done         (frac_done),
      .lag          (frac_lag),
      .fraction     (frac_fraction),
      .phase        (search_phase),
      .phase_taps   (rom_taps)
  );

  // Gain
  logic gain_failed;
  dr_cfloat_t gain;
  dr_float_t magnitude;
  dr_real_t scale_re;
  dr_real_t scale_im;
  logic [SHIFT_W-1:0] scale_shift;
  logic [ACC_W-1:0] corr_re;
  logic [ACC_W-1:0] corr_im;
  logic [ACC_W-1:0] power;

  always_ff @(posedge clk) begin
    if (mac_valid && state == ST_GAIN_DRAIN) begin
      corr_re <= mac_re[0];
      corr_im <= mac_im[0];
      power   <= mac_re[1];
    end
  end

  dr_align_gain #(
      .ACC_W  (ACC_W),
      .SHIFT_W(SHIFT_W)
  ) u_gain (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (state == ST_GAIN_DRAIN && mac_valid),
      .corr_re    (corr_re),
      .corr_im    (corr_im),
      .power      (power),
      .ref_gain   (ref_gain),
      .done       (gain_done),
      .failed     (gain_failed),
      .gain       (gain),
      .magnitude  (magnitude),
      .scale_re   (scale_re),
      .scale_im   (scale_im),
      .scale_shift(scale_shift)
  );

  // Response
  assign rsp_valid = (state == ST_RESPOND);
  assign rsp = '{
          failed: gain_failed,
          lag: lag,
          fraction: fraction,
          gain: gain,
          magnitude: magnitude
      };

  // Pair stream
  logic scaled_valid;
  dr_iq_t scaled_sample;
  stream_tag_t scaled_tag;
  logic fifo_ready;
  pair_t fifo_in;

  dr_align_scale #(
      .tag_t  (stream_tag_t),
      .SHIFT_W(SHIFT_W)
  ) u_scale (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (interp_valid && interp_tag.flags.kind == PASS_STREAM),
      .in_sample (interp_sample),
      .in_tag    ('{last: interp_tag.flags.last, reference_sample: interp_tag.reference_sample}),
      .gain_re   (scale_re),
      .gain_im   (scale_im),
      .shift     (scale_shift),
      .out_valid (scaled_valid),
      .out_sample(scaled_sample),
      .out_tag   (scaled_tag)
  );

  assign fifo_in = '{
          last: scaled_tag.last,
          observation: scaled_sample,
          actuator_input: scaled_tag.reference_sample
      };

  dr_fifo #(
      .T    (pair_t),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scaled_valid),
      .in_ready (fifo_ready),
      .in_data  (fifo_in),
      .out_valid(pair_valid),
      .out_ready(pair_ready),
      .out_data (pair)
  );

  // Pairs in flight or waiting count against the FIFO
  assign pop = pair_valid && pair_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CREDIT_W'(issue && state == ST_STREAM
          && position >= start_position) - CREDIT_W'(pop);
    end
  end

`ifndef SYNTHESIS
  // Handshakes hold
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_valid && !pair_ready |=> pair_valid && $stable(
      pair
  ));
  // Credits keep the FIFO from ever refusing a pair
  assert property (@(posedge clk) disable iff (!rst_n) scaled_valid |-> fifo_ready);
  // Reads stay inside the capture
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> (32'(rd_req.reference) >> length_log2) == 0
      && (32'(rd_req.observation) >> length_log2) == 0);
  // The first energy pass is summed before the second one ends
  assert property (@(posedge clk) disable iff (!rst_n)
      mac_valid && state == ST_ENERGY |-> pass_index == $bits(
      pass_index
  )'(ENERGY_PASSES - 1));
  // Pairs only while a pass runs
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_valid |-> state == ST_STREAM || state == ST_STREAM_DRAIN);
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready |-> req.length_log2 >= 10 && 32'(req.length_log2) <= SPAN_LOG2 + 1);
`endif

endmodule
