// Cover points of the test plan, bound into the top-level coverage builds

module dr_cover_ports (
    input logic       clk,
    input logic       rst_n,
    input logic       irq,
    input logic       awvalid,
    input logic       awready,
    input logic       arvalid,
    input logic       arready,
    input logic       bvalid,
    input logic [1:0] bresp,
    input logic       rvalid,
    input logic       rready,
    input logic [1:0] rresp
);
  localparam logic [1:0] SLVERR = 2'b10;

  // Register interface
  axil_write_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) (awvalid && awready) [* 2]);
  axil_read_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) (arvalid && arready) [* 2]);
  axil_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bresp == SLVERR);
  axil_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && rresp == SLVERR);
  axil_read_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && !rready);
  irq_raised : cover property (@(posedge clk) disable iff (!rst_n) irq);

  // Reset under traffic, sampled without the reset disable on purpose
  reset_during_write : cover property (@(posedge clk) !rst_n && awvalid);
  reset_during_read : cover property (@(posedge clk) !rst_n && arvalid);
endmodule

module dr_cover_tdd (
    input logic clk,
    input logic rst_n,
    input logic commit_apply,
    input logic commit_deferred,
    input logic table_late,
    input logic strobe_mismatch,
    input logic strobe_missing
);
  commit_applied : cover property (@(posedge clk) disable iff (!rst_n) commit_apply);
  commit_deferred_seen : cover property (@(posedge clk) disable iff (!rst_n) commit_deferred);
  table_late_seen : cover property (@(posedge clk) disable iff (!rst_n) table_late);
  strobe_mismatch_seen : cover property (@(posedge clk) disable iff (!rst_n) strobe_mismatch);
  strobe_missing_seen : cover property (@(posedge clk) disable iff (!rst_n) strobe_missing);
endmodule

module dr_cover_tdd_rx
  import dr_pkg::*;
#(
    parameter int unsigned PATHS = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    resync,
    input dr_rx_side_t [PATHS-1:0] rx_side
);
  // A TDD path closes at most three cycles after a resynchronization, so a
  // window still open six cycles on, and in every cycle between, belongs to a
  // path held open for continuous reception
  localparam int unsigned HOLD_CYCLES = 6;

  logic [ PATHS-1:0] open_since;
  logic [       2:0] since_resync;
  logic              counting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_since   <= '0;
      since_resync <= '0;
      counting     <= 1'b0;
    end else if (resync) begin
      for (int p = 0; p < PATHS; p++) open_since[p] <= rx_side[p].window;
      since_resync <= '0;
      counting     <= 1'b1;
    end else if (counting) begin
      for (int p = 0; p < PATHS; p++) open_since[p] <= open_since[p] && rx_side[p].window;
      since_resync <= since_resync + 3'd1;
      counting     <= since_resync != 3'(HOLD_CYCLES - 1);
    end
  end

  for (genvar p = 0; p < PATHS; p++) begin : g_path
    continuous_live_across_resync :
    cover property (@(posedge clk) disable iff (!rst_n)
        counting && since_resync == 3'(HOLD_CYCLES - 1) && open_since[p] && rx_side[p].window);
  end
endmodule

module dr_cover_feed (
    input logic clk,
    input logic rst_n,
    input logic underflow
);
  carrier_underflow : cover property (@(posedge clk) disable iff (!rst_n) underflow);
endmodule

module dr_cover_cfr_det #(
    parameter int unsigned GENERATORS = 6
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [GENERATORS-1:0] generator_free,
    input logic                  dropped
);
  cfr_generators_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) generator_free == '0);
  cfr_peak_dropped : cover property (@(posedge clk) disable iff (!rst_n) dropped);
endmodule

module dr_cover_dpd (
    input logic clk,
    input logic rst_n,
    input logic rsp_valid,
    input logic refused,
    input logic saturation
);
  dpd_write_refused : cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && refused);
  dpd_saturation : cover property (@(posedge clk) disable iff (!rst_n) saturation);
endmodule

module dr_cover_protect (
    input logic clk,
    input logic rst_n,
    input logic protect_event,
    input logic protect_clear,
    input logic protect
);
  protect_trip : cover property (@(posedge clk) disable iff (!rst_n) protect_event);
  protect_cleared : cover property (@(posedge clk) disable iff (!rst_n) protect && protect_clear);
endmodule

module dr_cover_cap
  import dr_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           rsp_valid,
    input logic           rsp_ready,
    input dr_cap_status_e status
);
  logic done;
  assign done = rsp_valid && rsp_ready;

  capture_accepted : cover property (@(posedge clk) disable iff (!rst_n) done && status == DR_CAP_OK);
  capture_overrange :
  cover property (@(posedge clk) disable iff (!rst_n) done && status == DR_CAP_OVERRANGE);
  capture_obs_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) done && status == DR_CAP_OBS_INVALID);
  capture_protect :
  cover property (@(posedge clk) disable iff (!rst_n) done && status == DR_CAP_PROTECT);
  capture_low_power :
  cover property (@(posedge clk) disable iff (!rst_n) done && status == DR_CAP_LOW_POWER);
  capture_gain_change :
  cover property (@(posedge clk) disable iff (!rst_n) done && status == DR_CAP_GAIN_CHANGE);
endmodule

module dr_cover_solve (
    input logic clk,
    input logic rst_n,
    input logic rsp_valid,
    input logic rsp_ready,
    input logic failed
);
  solve_failed_seen : cover property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp_ready && failed);
endmodule

module dr_cover_loop
  import dr_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input dr_adapt_event_t event_pulse
);
  // The eight engine events of IRQ_STATUS bits 16 to 23
  event_diverged : cover property (@(posedge clk) disable iff (!rst_n) event_pulse.diverged);
  event_identity_reload :
  cover property (@(posedge clk) disable iff (!rst_n) event_pulse.identity_reload);
  event_solve_failed : cover property (@(posedge clk) disable iff (!rst_n) event_pulse.solve_failed);
  event_retries_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) event_pulse.retries_exhausted);
  event_converged : cover property (@(posedge clk) disable iff (!rst_n) event_pulse.converged);
  event_iter_done : cover property (@(posedge clk) disable iff (!rst_n) event_pulse.iter_done);
  event_cap_rejected : cover property (@(posedge clk) disable iff (!rst_n) event_pulse.cap_rejected);
  event_rolled_back : cover property (@(posedge clk) disable iff (!rst_n) event_pulse.rolled_back);
endmodule

bind dr_dfe dr_cover_ports cover_ports (
    .clk    (clk),
    .rst_n  (rst_n),
    .irq    (irq),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .bvalid (s_axil_bvalid),
    .bresp  (s_axil_bresp),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready),
    .rresp  (s_axil_rresp)
);

bind dr_tdd dr_cover_tdd cover_tdd (
    .clk            (clk),
    .rst_n          (rst_n),
    .commit_apply   (commit_apply),
    .commit_deferred(commit_deferred),
    .table_late     (table_late),
    .strobe_mismatch(strobe_mismatch),
    .strobe_missing (strobe_missing)
);

bind dr_tdd_rx dr_cover_tdd_rx #(
    .PATHS(CFG.paths)
) cover_tdd_rx (
    .clk    (clk),
    .rst_n  (rst_n),
    .resync (resync),
    .rx_side(rx_side)
);

bind dr_duc_feed dr_cover_feed cover_feed (
    .clk      (clk),
    .rst_n    (rst_n),
    .underflow(underflow)
);

bind dr_cfr_det dr_cover_cfr_det #(
    .GENERATORS(CFG.generators)
) cover_cfr_det (
    .clk           (clk),
    .rst_n         (rst_n),
    .generator_free(generator_free),
    .dropped       (dropped)
);

bind dr_dpd_act dr_cover_dpd cover_dpd (
    .clk       (clk),
    .rst_n     (rst_n),
    .rsp_valid (rsp_valid),
    .refused   (rsp.refused),
    .saturation(saturation)
);

bind dr_txout_protect dr_cover_protect cover_protect (
    .clk          (clk),
    .rst_n        (rst_n),
    .protect_event(protect_event),
    .protect_clear(protect_clear),
    .protect      (protect)
);

bind dr_cap dr_cover_cap cover_cap (
    .clk      (clk),
    .rst_n    (rst_n),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
    .status   (rsp.status)
);

bind dr_solve dr_cover_solve cover_solve (
    .clk      (clk),
    .rst_n    (rst_n),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
    .failed   (rsp.failed)
);

bind dr_loop dr_cover_loop cover_loop (
    .clk        (clk),
    .rst_n      (rst_n),
    .event_pulse(status.event_pulse)
);
