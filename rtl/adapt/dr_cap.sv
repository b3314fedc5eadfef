// Capture unit of the adaptation engine. An armed capture waits for the next
// TX window on its path, counts the trigger offset from the end of the ramp-up
// and then writes the reference tap and, loop_delay samples later, the
// observation stream into two buffers at two samples per cycle. Every reject
// cause is checked per cycle and stops the capture at once, and a complete
// capture is judged on the mean reference power of each quarter before it
// answers. Software reads take a fixed three cycles and are refused while the
// engine holds the buffers.
module dr_cap
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type req_t = dr_cap_req_t,
    parameter type rsp_t = dr_cap_rsp_t,
    parameter type rd_req_t = dr_cap_rd_req_t,
    parameter type rd_rsp_t = dr_cap_rd_rsp_t
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   req_valid,
    output logic                                   req_ready,
    input  req_t                                   req,
    output logic                                   rsp_valid,
    input  logic                                   rsp_ready,
    output rsp_t                                   rsp,
    input  dr_pair_t       [  CFG.paths-1:0]       capture_tap,
    input  logic           [  CFG.paths-1:0]       protect,
    input  logic           [  CFG.paths-1:0]       gain_change,
    input  dr_dpd_status_t [  CFG.paths-1:0]       dpd_status,
    input  logic           [   DR_LANES-1:0][31:0] obs_data,
    input  logic                                   obs_valid,
    input  logic                                   obs_overrange,
    input  logic                                   rd_valid,
    input  rd_req_t                                rd_req,
    output rd_rsp_t                                rd_rsp,
    input  logic                                   hold,
    input  logic                                   sw_valid,
    output logic                                   sw_ready,
    input  logic           [DR_CAP_ADDR_W:0]       sw_addr,
    output logic                                   sw_rsp_valid,
    output logic                                   sw_rsp_error,
    output logic           [           31:0]       sw_rsp_data,
    output logic                                   busy
);

  localparam int unsigned DEPTH = CFG.capture_depth;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PAIR_W = ADDR_W - 1;
  localparam int unsigned LEN_MIN = 10;
  localparam int unsigned LEN_MAX = ADDR_W;
  localparam int unsigned COUNT_W = $clog2((DEPTH / 2) + (1 << (DR_LOOP_DELAY_W - 1)) + 1);
  localparam int unsigned SQUARE_W = 2 * DR_SAMPLE_W - 1;
  localparam int unsigned PAIR_POWER_W = SQUARE_W + 2;
  localparam int unsigned ACC_W = PAIR_POWER_W + PAIR_W;
  localparam int unsigned QUARTER_W = PAIR_W - 2;
  localparam int unsigned QUARTER_ACC_W = PAIR_POWER_W + QUARTER_W;
  localparam int unsigned DRAIN_CYCLES = 4;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES);
  localparam int unsigned SQUARES = 2 * DR_LANES;

  localparam dr_real_t FULL_SCALE_LOW = {1'b1, {(DR_SAMPLE_W - 1) {1'b0}}};
  localparam dr_real_t FULL_SCALE_HIGH = {1'b0, {(DR_SAMPLE_W - 1) {1'b1}}};

  if (ADDR_W != DR_CAP_ADDR_W || (1 << ADDR_W) != DEPTH) begin : g_depth_check
    $error("dr_cap needs a power-of-two capture depth of 2^DR_CAP_ADDR_W samples");
  end

  typedef enum logic [3:0] {
    S_IDLE,
    S_ARM,
    S_PRIME,
    S_WAIT,
    S_RAMP,
    S_OFFSET,
    S_RUN,
    S_DRAIN,
    S_RESPOND
  } state_e;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic logic [SQUARE_W-1:0] square_of(dr_real_t value);
    return SQUARE_W'(value * value);
  endfunction

  function automatic logic full_scale(dr_iq_t sample);
    return sample.i == FULL_SCALE_LOW || sample.i == FULL_SCALE_HIGH ||
        sample.q == FULL_SCALE_LOW || sample.q == FULL_SCALE_HIGH;
  endfunction

  // Control state
  state_e state;
  logic out_of_reset;
  logic [DR_PATH_W-1:0] path;
  logic [CFG.paths-1:0] path_select;
  logic [DR_CAP_LEN_W-1:0] length_log2;
  logic [DR_TIME_W-1:0] trigger_offset;
  logic [DR_LOOP_DELAY_W-1:0] loop_delay;
  logic [DR_POWER_W-1:0] power_floor;
  logic [QUARTER_ACC_W-1:0] quarter_floor;
  logic [QUARTER_W-1:0] quarter_last;
  count_t pair_last;
  count_t check_first;
  count_t write_first;
  count_t run_last;
  logic delay_odd;
  logic [DR_TIME_W-1:0] countdown;
  count_t run_count;
  logic [PAIR_W-1:0] observation_addr;
  logic window_seq;
  logic bank_tag;
  logic [DRAIN_W-1:0] drain_count;
  rsp_t rsp_q;

  logic req_fire;
  logic rsp_fire;

  // Requests wait one cycle after reset so none is taken in the release cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  assign req_ready = out_of_reset && (state == S_IDLE);
  assign req_fire = req_valid && req_ready;
  assign rsp_valid = (state == S_RESPOND);
  assign rsp_fire = rsp_valid && rsp_ready;
  assign rsp = rsp_q;
  assign busy = !(state inside {S_IDLE, S_RESPOND});

  // Tap and observation registers
  dr_pair_t tap;
  logic tap_protect;
  logic tap_gain_change;
  logic tap_bank;
  dr_iq_t [DR_LANES-1:0] observation;
  dr_iq_t observation_late;
  logic observation_valid;
  logic observation_overrange;
  logic [DR_LANES-1:0] observation_full;
  logic previous_window;
  logic previous_seq;

  // The tap mux is steered by a one-hot copy of the path, because each bit of
  // the binary path would fan out to hundreds of mux inputs.
  logic [$bits(dr_pair_t)-1:0] tap_word;

  dr_onehot_mux #(
      .WIDTH($bits(dr_pair_t)),
      .COUNT(CFG.paths)
  ) u_tap_mux (
      .select  (path_select),
      .in_data (capture_tap),
      .out_data(tap_word)
  );

  always_ff @(posedge clk) begin
    tap <= dr_pair_t'(tap_word);
    for (int lane = 0; lane < DR_LANES; lane++) begin
      observation[lane] <= dr_iq_t'(obs_data[lane]);
    end
    observation_late <= observation[DR_LANES-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_protect <= 1'b0;
      tap_gain_change <= 1'b0;
      tap_bank <= 1'b0;
      observation_valid <= 1'b0;
      observation_overrange <= 1'b0;
      observation_full <= '0;
      previous_window <= 1'b0;
      previous_seq <= 1'b0;
    end else begin
      tap_protect <= protect[path];
      tap_gain_change <= gain_change[path];
      tap_bank <= dpd_status[path].active_bank;
      observation_valid <= obs_valid;
      observation_overrange <= obs_overrange;
      for (int lane = 0; lane < DR_LANES; lane++) begin
        observation_full[lane] <= full_scale(dr_iq_t'(obs_data[lane]));
      end
      previous_window <= tap.side.window;
      previous_seq <= tap.side.window_seq;
    end
  end

  // Window tracking
  logic window_start;
  logic entering;
  logic ramp_done;
  logic window_bad;
  logic seq_expected;
  logic watching;

  assign window_start = tap.side.window && (!previous_window || tap.side.window_seq != previous_seq);
  assign entering = (state == S_WAIT) && window_start;
  assign ramp_done = (entering || state == S_RAMP) && (tap.side.ramp != DR_RAMP_UP);
  assign seq_expected = (state == S_WAIT) ? tap.side.window_seq : window_seq;
  assign window_bad = !tap.side.window || (tap.side.window_seq != seq_expected) ||
      (tap.side.ramp == DR_RAMP_DOWN);

  // Capture phases, counted in cycles from the first reference sample
  logic start;
  logic run;
  logic reference_phase;
  logic observation_check;
  logic lane_early_on;
  logic lane_late_on;
  logic run_end;

  assign start = (ramp_done && trigger_offset == '0) || (state == S_OFFSET && countdown == '0);
  assign run = start || (state == S_RUN);
  assign reference_phase = run && (run_count <= pair_last);
  assign observation_check = run && (run_count >= check_first);
  assign lane_early_on = run && (run_count >= write_first);
  assign lane_late_on = observation_check && !(delay_odd && run_count == run_last);
  assign run_end = run && (run_count == run_last);
  assign watching = entering || (state inside {S_RAMP, S_OFFSET}) || reference_phase;

  // Reject causes, lowest status code first within one cycle
  logic hit_overrange;
  logic hit_obs_invalid;
  logic hit_window_end;
  logic hit_protect;
  logic hit_gain_change;
  logic hit_bank_change;
  logic reject;
  dr_cap_status_e reject_status;

  assign hit_overrange = observation_check && observation_valid && (observation_overrange ||
      (lane_early_on && observation_full[0]) || (lane_late_on && observation_full[1]));
  assign hit_obs_invalid = observation_check && !observation_valid;
  // An armed capture gives up after 2^22 cycles without an on-edge, a little
  // more than a 10 ms frame, so a path without windows cannot stall the loop.
  assign hit_window_end = (watching && window_bad) || (state == S_WAIT && !window_start &&
      countdown == '0);
  assign hit_protect = run && tap_protect;
  assign hit_gain_change = run && tap_gain_change;
  assign hit_bank_change = (state == S_RUN) && (tap_bank != bank_tag);
  assign reject = hit_overrange || hit_obs_invalid || hit_window_end || hit_protect ||
      hit_gain_change || hit_bank_change;

  always_comb begin
    if (hit_overrange) reject_status = DR_CAP_OVERRANGE;
    else if (hit_obs_invalid) reject_status = DR_CAP_OBS_INVALID;
    else if (hit_window_end) reject_status = DR_CAP_WINDOW_END;
    else if (hit_protect) reject_status = DR_CAP_PROTECT;
    else if (hit_gain_change) reject_status = DR_CAP_GAIN_CHANGE;
    else reject_status = DR_CAP_BANK_CHANGE;
  end

  // Buffer writes
  logic reference_write;
  logic observation_write;
  dr_iq_t [DR_LANES-1:0] observation_pair;

  assign reference_write = reference_phase && !reject;
  assign observation_write = lane_early_on && !reject;

  // With an odd loop delay every even observation sample is the late lane of
  // the previous cycle.
  assign observation_pair[0] = delay_odd ? observation_late : observation[0];
  assign observation_pair[1] = delay_odd ? observation[0] : observation[1];

  // Reference power
  logic square_valid;
  logic [SQUARES-1:0][SQUARE_W-1:0] square;
  logic pair_power_valid;
  logic [PAIR_POWER_W-1:0] pair_power;
  logic [ACC_W-1:0] power_sum;
  logic [DR_POWER_W-1:0] power_mean;
  logic [QUARTER_W-1:0] quarter_count;
  logic [QUARTER_ACC_W-1:0] quarter_sum;
  logic [QUARTER_ACC_W-1:0] quarter_total;
  logic quarter_done;
  logic quarter_low;
  logic quarter_end;

  assign quarter_end = (quarter_count == quarter_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
      pair_power_valid <= 1'b0;
      quarter_count <= '0;
      quarter_done <= 1'b0;
      quarter_low <= 1'b0;
    end else begin
      square_valid <= reference_write;
      pair_power_valid <= square_valid;
      quarter_done <= pair_power_valid && quarter_end;
      if (start) begin
        quarter_count <= '0;
        quarter_low   <= 1'b0;
      end else begin
        if (pair_power_valid) quarter_count <= quarter_end ? '0 : quarter_count + QUARTER_W'(1);
        if (quarter_done && quarter_total < quarter_floor) quarter_low <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DR_LANES; lane++) begin
      square[2*lane]   <= square_of(tap.lane[lane].i);
      square[2*lane+1] <= square_of(tap.lane[lane].q);
    end
    pair_power <= (PAIR_POWER_W'(square[0]) + PAIR_POWER_W'(square[1])) +
        (PAIR_POWER_W'(square[2]) + PAIR_POWER_W'(square[3]));
    if (start) begin
      power_sum <= '0;
    end else if (pair_power_valid) begin
      power_sum <= power_sum + ACC_W'(pair_power);
    end
    power_mean <= DR_POWER_W'(power_sum >> length_log2);

    // Quarter sums against the floor scaled to a quarter
    if (start) begin
      quarter_sum <= '0;
    end else if (pair_power_valid) begin
      quarter_sum <= quarter_end ? '0 : quarter_sum + QUARTER_ACC_W'(pair_power);
    end
    quarter_total <= quarter_sum + QUARTER_ACC_W'(pair_power);
  end

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      path <= '0;
      path_select <= CFG.paths'(1);
      length_log2 <= DR_CAP_LEN_W'(LEN_MIN);
      trigger_offset <= '0;
      loop_delay <= '0;
      power_floor <= '0;
      quarter_floor <= '0;
      quarter_last <= '0;
      pair_last <= '0;
      check_first <= '0;
      write_first <= '0;
      run_last <= '0;
      delay_odd <= 1'b0;
      countdown <= '0;
      run_count <= '0;
      observation_addr <= '0;
      window_seq <= 1'b0;
      bank_tag <= 1'b0;
      drain_count <= '0;
      rsp_q <= '0;
    end else begin
      unique case (state)
        S_IDLE: begin
          if (req_fire) begin
            state <= S_ARM;
            path <= req.path;
            path_select <= CFG.paths'(1) << req.path;
            length_log2 <= req.length_log2;
            trigger_offset <= req.trigger_offset;
            loop_delay <= req.loop_delay;
            power_floor <= req.power_floor;
          end
        end

        // The tap mux follows the new path from here, so the window edge
        // detector needs two cycles before it can trust its previous flags.
        S_ARM: begin
          state <= S_PRIME;
          pair_last <= count_t'((1 << (length_log2 - 1)) - 1);
          quarter_last <= QUARTER_W'((1 << (length_log2 - 3)) - 1);
          quarter_floor <= QUARTER_ACC_W'(power_floor) << (length_log2 - 2);
          check_first <= count_t'(loop_delay) >> 1;
          write_first <= (count_t'(loop_delay) + count_t'(1)) >> 1;
          delay_odd <= loop_delay[0];
          countdown <= '1;
          run_count <= '0;
          observation_addr <= '0;
        end

        S_PRIME: begin
          state <= S_WAIT;
          run_last <= write_first + pair_last;
        end

        S_WAIT, S_RAMP, S_OFFSET, S_RUN: begin
          if (entering) window_seq <= tap.side.window_seq;
          if (ramp_done) countdown <= trigger_offset - DR_TIME_W'(1);
          else if (state inside {S_WAIT, S_OFFSET}) countdown <= countdown - DR_TIME_W'(1);
          if (start) bank_tag <= tap_bank;
          if (run) run_count <= run_count + count_t'(1);
          if (observation_write) observation_addr <= observation_addr + PAIR_W'(1);

          if (reject) begin
            state <= S_RESPOND;
            rsp_q.status <= reject_status;
            rsp_q.bank <= start ? tap_bank : ((state == S_RUN) ? bank_tag : 1'b0);
            rsp_q.reference_power <= '0;
          end else if (run_end) begin
            state <= S_DRAIN;
            drain_count <= '0;
          end else if (run) begin
            state <= S_RUN;
          end else if (ramp_done) begin
            state <= S_OFFSET;
          end else if (entering) begin
            state <= S_RAMP;
          end
        end

        // The last pair power reaches the mean four cycles after the end at
        // the latest, when the reference ends with the observation.
        S_DRAIN: begin
          drain_count <= drain_count + DRAIN_W'(1);
          if (drain_count == DRAIN_W'(DRAIN_CYCLES - 1)) begin
            state <= S_RESPOND;
            rsp_q.status <= quarter_low ? DR_CAP_LOW_POWER : DR_CAP_OK;
            rsp_q.bank <= bank_tag;
            rsp_q.reference_power <= power_mean;
          end
        end

        S_RESPOND: begin
          if (rsp_fire) state <= S_IDLE;
        end

        default: state <= S_IDLE;
      endcase
    end
  end

  // Software reads are taken in every cycle. While the engine holds the
  // buffers a read is refused at once and touches no bank, otherwise it goes
  // to its bank in the next cycle, where hold rules out a capture write or a
  // dr_align read.
  logic sw_take;
  logic sw_issue;
  logic sw_refused;
  logic [DR_CAP_ADDR_W:0] sw_issue_addr;
  logic sw_issue_observation;
  logic [1:0] sw_pipe_valid;
  logic [1:0] sw_pipe_error;
  logic [1:0] sw_pipe_observation;

  assign sw_ready = out_of_reset;
  assign sw_take = sw_valid && sw_ready;
  assign sw_issue_observation = sw_issue_addr[DR_CAP_ADDR_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_issue <= 1'b0;
      sw_refused <= 1'b0;
      sw_pipe_valid <= '0;
      sw_pipe_error <= '0;
    end else begin
      sw_issue <= sw_take && !hold;
      sw_refused <= sw_take && hold;
      sw_pipe_valid <= {sw_pipe_valid[0], sw_issue || sw_refused};
      sw_pipe_error <= {sw_pipe_error[0], sw_refused};
    end
  end

  always_ff @(posedge clk) begin
    if (sw_take) sw_issue_addr <= sw_addr;
    sw_pipe_observation <= {sw_pipe_observation[0], sw_issue_observation};
  end

  // Buffers
  logic reference_read;
  logic observation_read;
  logic [ADDR_W-1:0] reference_read_addr;
  logic [ADDR_W-1:0] observation_read_addr;
  dr_iq_t reference_data;
  dr_iq_t observation_data;

  assign reference_read = rd_valid || (sw_issue && !sw_issue_observation);
  assign observation_read = rd_valid || (sw_issue && sw_issue_observation);
  assign reference_read_addr = rd_valid ? rd_req.reference : sw_issue_addr[ADDR_W-1:0];
  assign observation_read_addr = rd_valid ? rd_req.observation : sw_issue_addr[ADDR_W-1:0];

  dr_cap_buffer #(
      .DEPTH(DEPTH)
  ) u_reference (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(reference_write),
      .write_addr (run_count[PAIR_W-1:0]),
      .write_data (tap.lane),
      .read_valid (reference_read),
      .read_addr  (reference_read_addr),
      .read_data  (reference_data)
  );

  dr_cap_buffer #(
      .DEPTH(DEPTH)
  ) u_observation (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(observation_write),
      .write_addr (observation_addr),
      .write_data (observation_pair),
      .read_valid (observation_read),
      .read_addr  (observation_read_addr),
      .read_data  (observation_data)
  );

  assign rd_rsp.reference = reference_data;
  assign rd_rsp.observation = observation_data;
  assign sw_rsp_valid = sw_pipe_valid[1];
  assign sw_rsp_error = sw_pipe_error[1];

  always_comb begin
    if (sw_pipe_error[1]) sw_rsp_data = '0;
    else if (sw_pipe_observation[1]) sw_rsp_data = observation_data;
    else sw_rsp_data = reference_data;
  end

`ifndef SYNTHESIS
  logic request_open;
  logic [1:0] sw_open;
  logic buffer_access;
  logic [1:0] hold_before;

  assign buffer_access = reference_write || observation_write || rd_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_before <= '0;
    else hold_before <= {hold_before[0], hold};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_open <= 1'b0;
      sw_open <= '0;
    end else begin
      if (req_fire) request_open <= 1'b1;
      else if (rsp_fire) request_open <= 1'b0;
      sw_open <= sw_open + 2'(sw_take) - 2'(sw_rsp_valid);
    end
  end

  // Handshakes
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));

  a_sw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_valid && !sw_ready |=> sw_valid && $stable(
      sw_addr
  ));

  // Exactly one response per request
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> !request_open);

  // The loop clamps the length when it takes its settings
  a_req_length_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_fire |-> 32'(req.length_log2) >= LEN_MIN && 32'(req.length_log2) <= LEN_MAX);

  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> request_open);

  a_sw_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) sw_rsp_valid |-> sw_open != '0);

  a_sw_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sw_take |-> ##3 sw_rsp_valid);

  a_sw_refused_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sw_rsp_error |-> sw_rsp_data == '0);

  // The engine's hold covers every capture write and dr_align read, the two
  // cycles before it and the one after, so an accepted software read never
  // meets either.
  a_hold_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_access |-> hold && (hold_before == 2'b11));

  a_hold_trails :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_access |=> hold);

  a_sw_never_meets :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_issue |-> !(rd_valid || (sw_issue_observation ? observation_write : reference_write)));

  // No buffer write outside a capture, and none against a dr_align read
  a_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reference_write || observation_write) |-> state inside {S_WAIT, S_OFFSET, S_RAMP, S_RUN});

  a_no_read_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> !(reference_write || observation_write));

  a_reference_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      reference_write |-> 32'(run_count) < (32'(1) << (length_log2 - 1)));

  a_observation_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      observation_write |-> 32'(observation_addr) < (32'(1) << (length_log2 - 1)));

  // A capture that ends writes a full observation buffer
  a_observation_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_end && !reject |-> 32'(observation_addr) + 1 == (32'(1) << (length_log2 - 1)));

  // Every quarter is closed before the floor is judged
  a_quarters_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == S_DRAIN && drain_count == DRAIN_W'(DRAIN_CYCLES - 1) |-> quarter_count == '0 &&
      !quarter_done);

  a_path_range :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> 32'(req.path) < CFG.paths);

  a_path_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) path_select == CFG.paths'(1) << path);

  a_power_only_when_judged :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !(rsp.status inside {DR_CAP_OK, DR_CAP_LOW_POWER}) |-> rsp.reference_power == '0);

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_valid, rsp_ready, rd_valid, sw_valid, hold}
  ));
`endif

endmodule
