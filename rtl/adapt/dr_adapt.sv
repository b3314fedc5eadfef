// Adaptation engine: dr_loop sequences one path at a time through dr_cap,
// dr_align, dr_corr and dr_solve and loads the result into that path's
// actuator, while dr_adapt_regs holds the settings and counters. The capture
// taps, the observation port and the path status are registered once here,
// together, so the capture sees them aligned and the long wires from the
// paths end in a flop.
module dr_adapt
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type reg_req_t = dr_reg_req_t,
    parameter type reg_rsp_t = dr_reg_rsp_t,
    parameter type dpd_req_t = dr_dpd_req_t,
    parameter type dpd_rsp_t = dr_dpd_rsp_t,
    localparam int unsigned OBS_DATA_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Forwarded register and capture-buffer accesses
    input  logic     reg_req_valid,
    output logic     reg_req_ready,
    input  reg_req_t reg_req,
    output logic     reg_rsp_valid,
    output reg_rsp_t reg_rsp,

    // Paths
    input dr_pair_t       [CFG.paths-1:0] capture_tap,
    input dr_path_cfg_t   [CFG.paths-1:0] path_cfg,
    input dr_dpd_status_t [CFG.paths-1:0] dpd_status,
    input logic           [CFG.paths-1:0] protect,

    // Actuator requests of the loop
    output logic     [CFG.paths-1:0] dpd_req_valid,
    input  logic     [CFG.paths-1:0] dpd_req_ready,
    output dpd_req_t                 dpd_req,
    input  logic     [CFG.paths-1:0] dpd_rsp_valid,
    input  dpd_rsp_t [CFG.paths-1:0] dpd_rsp,
    output logic     [CFG.paths-1:0] dpd_lock,

    // Observation receiver
    output logic [DR_PATH_W-1:0]                 obs_select,
    output logic                                 obs_select_valid,
    input  logic [ DR_LANES-1:0][OBS_DATA_W-1:0] obs_data,
    input  logic                                 obs_valid,
    input  logic                                 obs_overrange,

    output dr_adapt_event_t event_pulse
);

  // Capture inputs, one register for all of them
  dr_pair_t [CFG.paths-1:0] tap_q;
  dr_dpd_status_t [CFG.paths-1:0] cap_status_q;
  logic [CFG.paths-1:0] cap_protect_q;
  logic [DR_LANES-1:0][OBS_DATA_W-1:0] obs_data_q;
  logic obs_valid_q;
  logic obs_overrange_q;

  always_ff @(posedge clk) begin
    tap_q <= capture_tap;
    obs_data_q <= obs_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_status_q <= '0;
      cap_protect_q <= '0;
      obs_valid_q <= 1'b0;
      obs_overrange_q <= 1'b0;
    end else begin
      cap_status_q <= dpd_status;
      cap_protect_q <= protect;
      obs_valid_q <= obs_valid;
      obs_overrange_q <= obs_overrange;
    end
  end

  // Path configuration and TX_GAIN changes
  dr_path_cfg_t [CFG.paths-1:0] path_cfg_q;
  logic [CFG.paths-1:0][DR_GAIN_W-1:0] gain_last;
  logic [CFG.paths-1:0][DR_GAIN_W-1:0] gain_prev;
  logic [CFG.paths-1:0] gain_change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_cfg_q  <= '0;
      gain_last   <= '0;
      gain_prev   <= '0;
      gain_change <= '0;
    end else begin
      path_cfg_q <= path_cfg;
      for (int p = 0; p < CFG.paths; p++) begin
        gain_last[p]   <= path_cfg_q[p].txout.gain;
        gain_change[p] <= path_cfg_q[p].txout.gain != gain_last[p];
        gain_prev[p]   <= gain_last[p];
      end
    end
  end

  // Registers
  dr_adapt_cfg_t adapt_cfg;
  logic cmd_valid;
  logic cmd_ready;
  dr_loop_cmd_t cmd;
  dr_adapt_status_t loop_status;
  dr_adapt_status_t status_q;
  logic buf_valid;
  logic buf_ready;
  logic [DR_CAP_ADDR_W:0] buf_addr;
  logic buf_rsp_valid;
  logic buf_rsp_error;
  logic [31:0] buf_rsp_data;
  logic cap_hold;

  // The engine holds the capture buffers from arming a capture to the end of
  // the correlation. cap_hold is registered beside status_q, so it moves in
  // the same cycle as the phase that ADAPT_STATUS reads.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      cap_hold <= 1'b0;
    end else begin
      status_q <= loop_status;
      cap_hold <= loop_status.phase inside {DR_PHASE_CAPTURE, DR_PHASE_ALIGN, DR_PHASE_CORRELATE};
    end
  end

  assign event_pulse = status_q.event_pulse;

  dr_adapt_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_req_valid(reg_req_valid),
      .reg_req_ready(reg_req_ready),
      .reg_req      (reg_req),
      .reg_rsp_valid(reg_rsp_valid),
      .reg_rsp      (reg_rsp),
      .cfg          (adapt_cfg),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd          (cmd),
      .status       (status_q),
      .buf_valid    (buf_valid),
      .buf_ready    (buf_ready),
      .buf_addr     (buf_addr),
      .buf_rsp_valid(buf_rsp_valid),
      .buf_rsp_error(buf_rsp_error),
      .buf_rsp_data (buf_rsp_data)
  );

  // Capture
  logic cap_req_valid;
  logic cap_req_ready;
  dr_cap_req_t cap_req;
  logic cap_rsp_valid;
  logic cap_rsp_ready;
  dr_cap_rsp_t cap_rsp;
  logic cap_rd_valid;
  dr_cap_rd_req_t cap_rd_req;
  dr_cap_rd_rsp_t cap_rd_rsp;
  logic cap_busy;

  dr_cap #(
      .CFG     (CFG),
      .req_t   (dr_cap_req_t),
      .rsp_t   (dr_cap_rsp_t),
      .rd_req_t(dr_cap_rd_req_t),
      .rd_rsp_t(dr_cap_rd_rsp_t)
  ) u_cap (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (cap_req_valid),
      .req_ready    (cap_req_ready),
      .req          (cap_req),
      .rsp_valid    (cap_rsp_valid),
      .rsp_ready    (cap_rsp_ready),
      .rsp          (cap_rsp),
      .capture_tap  (tap_q),
      .protect      (cap_protect_q),
      .gain_change  (gain_change),
      .dpd_status   (cap_status_q),
      .obs_data     (obs_data_q),
      .obs_valid    (obs_valid_q),
      .obs_overrange(obs_overrange_q),
      .rd_valid     (cap_rd_valid),
      .rd_req       (cap_rd_req),
      .rd_rsp       (cap_rd_rsp),
      .hold         (cap_hold),
      .sw_valid     (buf_valid),
      .sw_ready     (buf_ready),
      .sw_addr      (buf_addr),
      .sw_rsp_valid (buf_rsp_valid),
      .sw_rsp_error (buf_rsp_error),
      .sw_rsp_data  (buf_rsp_data),
      .busy         (cap_busy)
  );

  // Alignment
  logic align_req_valid;
  logic align_req_ready;
  dr_align_req_t align_req;
  logic align_rsp_valid;
  logic align_rsp_ready;
  dr_align_rsp_t align_rsp;
  logic pass_valid;
  logic pass_ready;
  logic pair_valid;
  logic pair_ready;
  dr_align_pair_t pair;

  dr_align #(
      .CFG     (CFG),
      .req_t   (dr_align_req_t),
      .rsp_t   (dr_align_rsp_t),
      .rd_req_t(dr_cap_rd_req_t),
      .rd_rsp_t(dr_cap_rd_rsp_t),
      .pair_t  (dr_align_pair_t)
  ) u_align (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (align_req_valid),
      .req_ready (align_req_ready),
      .req       (align_req),
      .rsp_valid (align_rsp_valid),
      .rsp_ready (align_rsp_ready),
      .rsp       (align_rsp),
      .rd_valid  (cap_rd_valid),
      .rd_req    (cap_rd_req),
      .rd_rsp    (cap_rd_rsp),
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pair_valid(pair_valid),
      .pair_ready(pair_ready),
      .pair      (pair)
  );

  // Correlation
  logic corr_req_valid;
  logic corr_req_ready;
  dr_corr_req_t corr_req;
  logic corr_rsp_valid;
  logic corr_rsp_ready;
  dr_corr_rsp_t corr_rsp;
  logic corr_solve_valid;
  logic corr_solve_ready;
  dr_solve_req_t corr_solve_req;

  dr_corr #(
      .CFG    (CFG),
      .req_t  (dr_corr_req_t),
      .rsp_t  (dr_corr_rsp_t),
      .pair_t (dr_align_pair_t),
      .solve_t(dr_solve_req_t)
  ) u_corr (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (corr_req_valid),
      .req_ready  (corr_req_ready),
      .req        (corr_req),
      .pass_valid (pass_valid),
      .pass_ready (pass_ready),
      .pair_valid (pair_valid),
      .pair_ready (pair_ready),
      .pair       (pair),
      .solve_valid(corr_solve_valid),
      .solve_ready(corr_solve_ready),
      .solve_req  (corr_solve_req),
      .rsp_valid  (corr_rsp_valid),
      .rsp_ready  (corr_rsp_ready),
      .rsp        (corr_rsp)
  );

  // Solver, fed by dr_corr's entries and then dr_loop's run beat
  logic run_valid;
  logic run_ready;
  dr_solve_req_t run_req;
  logic solve_req_valid;
  logic solve_req_ready;
  dr_solve_req_t solve_req;
  logic solve_rsp_valid;
  logic solve_rsp_ready;
  dr_solve_rsp_t solve_rsp;
  logic [31:0] solve_cycles;
  logic root_valid;
  dr_float_t root_value;
  logic root_done;
  dr_float_t root_inverse;

  assign solve_req_valid = corr_solve_valid || run_valid;
  assign solve_req = corr_solve_valid ? corr_solve_req : run_req;
  assign corr_solve_ready = solve_req_ready;
  assign run_ready = solve_req_ready && !corr_solve_valid;

  dr_solve #(
      .CFG  (CFG),
      .req_t(dr_solve_req_t),
      .rsp_t(dr_solve_rsp_t)
  ) u_solve (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (solve_req_valid),
      .req_ready   (solve_req_ready),
      .req         (solve_req),
      .rsp_valid   (solve_rsp_valid),
      .rsp_ready   (solve_rsp_ready),
      .rsp         (solve_rsp),
      .solve_cycles(solve_cycles),
      .root_valid  (root_valid),
      .root_value  (root_value),
      .root_done   (root_done),
      .root_inverse(root_inverse)
  );

  // Loop
  logic [DR_PATH_W-1:0] loop_obs_select;
  logic loop_obs_select_valid;

  dr_loop #(
      .CFG      (CFG),
      .dpd_req_t(dpd_req_t),
      .dpd_rsp_t(dpd_rsp_t)
  ) u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (adapt_cfg),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .status          (loop_status),
      .path_cfg        (path_cfg_q),
      .dpd_status      (dpd_status),
      .protect         (protect),
      .gain_change     (gain_change),
      .gain_prev       (gain_prev),
      .obs_select      (loop_obs_select),
      .obs_select_valid(loop_obs_select_valid),
      .cap_req_valid   (cap_req_valid),
      .cap_req_ready   (cap_req_ready),
      .cap_req         (cap_req),
      .cap_rsp_valid   (cap_rsp_valid),
      .cap_rsp_ready   (cap_rsp_ready),
      .cap_rsp         (cap_rsp),
      .align_req_valid (align_req_valid),
      .align_req_ready (align_req_ready),
      .align_req       (align_req),
      .align_rsp_valid (align_rsp_valid),
      .align_rsp_ready (align_rsp_ready),
      .align_rsp       (align_rsp),
      .corr_req_valid  (corr_req_valid),
      .corr_req_ready  (corr_req_ready),
      .corr_req        (corr_req),
      .corr_rsp_valid  (corr_rsp_valid),
      .corr_rsp_ready  (corr_rsp_ready),
      .corr_rsp        (corr_rsp),
      .run_valid       (run_valid),
      .run_ready       (run_ready),
      .run_req         (run_req),
      .solve_rsp_valid (solve_rsp_valid),
      .solve_rsp_ready (solve_rsp_ready),
      .solve_rsp       (solve_rsp),
      .solve_cycles    (solve_cycles),
      .root_valid      (root_valid),
      .root_value      (root_value),
      .root_done       (root_done),
      .root_inverse    (root_inverse),
      .dpd_req_valid   (dpd_req_valid),
      .dpd_req_ready   (dpd_req_ready),
      .dpd_req         (dpd_req),
      .dpd_rsp_valid   (dpd_rsp_valid),
      .dpd_rsp         (dpd_rsp),
      .dpd_lock        (dpd_lock)
  );

  // The switch leaves the chip, so it comes from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      obs_select <= '0;
      obs_select_valid <= 1'b0;
    end else begin
      obs_select <= loop_obs_select;
      obs_select_valid <= loop_obs_select_valid;
    end
  end

  logic unused;
  assign unused = cap_busy;

`ifndef SYNTHESIS
  // dr_corr's entries and dr_loop's run beat never meet
  a_solve_sources_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(corr_solve_valid && run_valid));

  a_hold_follows_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_hold == (status_q.phase inside {DR_PHASE_CAPTURE, DR_PHASE_ALIGN, DR_PHASE_CORRELATE}));

  a_loop_one_path :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dpd_req_valid));

  a_solve_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      solve_req_valid && !solve_req_ready |=> solve_req_valid && $stable(
      solve_req
  ));
`endif

endmodule
