// Covergroups on events that show only inside the design, bound into the
// top-level coverage builds

// The groups bound into every path take their values as sample() arguments,
// because a bound covergroup that samples its own module variables reads
// them from one instance only in this Verilator release (5.052), and would
// count path 1's values for every path.

// Peaks of both stages per TX window. A window is closed when its last pair
// leaves dr_cfr. Stage 1 assigns or drops the peak of a pair 167 cycles after
// the pair entered, well inside the 264-cycle latency, so every peak of a
// window is counted before the window leaves.
module dr_group_cfr
  import dr_pkg::*;
#(
    parameter int unsigned GENERATORS = 6
) (
    input logic                      clk,
    input logic                      rst_n,
    input dr_side_t                  out_side,
    input logic     [           1:0] dropped,
    input logic     [GENERATORS-1:0] free_first,
    input logic     [GENERATORS-1:0] free_second
);
  logic        [GENERATORS-1:0] free_first_before;
  logic        [GENERATORS-1:0] free_second_before;
  logic                         window_before;
  logic                         sequence_before;
  logic                         window_end;
  logic                         assigned_first;
  logic                         assigned_second;
  int unsigned                  peak_count;
  int unsigned                  dropped_first;
  int unsigned                  dropped_second;
  logic                         all_busy;

  covergroup cg_cfr_window with function sample (
      int unsigned window_peaks,
      logic window_busy,
      int unsigned window_drops_first,
      int unsigned window_drops_second
  );
    cp_peaks: coverpoint window_peaks {
      bins none = {0};
      bins few = {[1 : 5]};
      bins several = {[6 : 11]};
      bins burst = {[12 : 23]};
      bins storm = {[24 : $]};
    }
    cp_peaks_all_busy: coverpoint window_peaks iff (window_busy) {
      bins burst = {[12 : 23]};
      bins storm = {[24 : $]};
    }
    cp_dropped_first: coverpoint window_drops_first {
      bins none = {0};
      bins one = {1};
      bins few = {[2 : 7]};
      bins many = {[8 : $]};
    }
    cp_dropped_second: coverpoint window_drops_second {
      bins none = {0};
      bins one = {1};
      bins few = {[2 : 7]};
      bins many = {[8 : $]};
    }
  endgroup

  cg_cfr_window window_group = new();

  // A generator taking a peak leaves the free set
  assign assigned_first = |(free_first_before & ~free_first);
  assign assigned_second = |(free_second_before & ~free_second);
  assign window_end = window_before && (!out_side.window || out_side.window_seq != sequence_before);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_first_before <= '1;
      free_second_before <= '1;
      window_before <= 0;
      sequence_before <= 0;
      peak_count <= 0;
      dropped_first <= 0;
      dropped_second <= 0;
      all_busy <= 0;
    end else begin
      free_first_before <= free_first;
      free_second_before <= free_second;
      window_before <= out_side.window;
      sequence_before <= out_side.window_seq;
      if (window_end) window_group.sample(peak_count, all_busy, dropped_first, dropped_second);
      peak_count <= (window_end ? 0 : peak_count) + assigned_first + assigned_second +
          dropped[0] + dropped[1];
      dropped_first <= (window_end ? 0 : dropped_first) + dropped[0];
      dropped_second <= (window_end ? 0 : dropped_second) + dropped[1];
      all_busy <= (window_end ? 0 : all_busy) || (free_first == '0 && free_second == '0);
    end
  end
endmodule

// Where a bank swap falls against the windows of the actuator input. The
// bank of cycle c serves the pair that entered five cycles earlier, and
// memory taps of up to 15 samples reach back seven pairs.
module dr_group_dpd
  import dr_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           frame_strobe,
    input dr_side_t       in_side,
    input dr_dpd_status_t status
);
  localparam int unsigned SWAP_DELAY = 5;
  localparam int unsigned GAP = 255;

  logic                      window_before;
  logic                      sequence_before;
  logic                      bank_before;
  logic                      strobe_swap;
  logic                      started;
  logic [               7:0] position;
  logic [SWAP_DELAY-1:0][7:0] position_history;

  covergroup cg_bank_swap with function sample (int unsigned swap_position, logic swap_at_strobe);
    cp_position: coverpoint swap_position {
      bins gap = {GAP};
      bins on_edge = {0};
      bins taps = {[1 : 7]};
      bins later = {[8 : GAP - 1]};
    }
    cp_kind: coverpoint swap_at_strobe {bins immediate = {0}; bins strobe = {1};}
    x_position_kind: cross cp_position, cp_kind;
  endgroup

  cg_bank_swap swap_group = new();

  // Pairs since the on-edge, saturating below the gap code
  always_comb begin
    if (!in_side.window) position = GAP;
    else if (!window_before || in_side.window_seq != sequence_before) position = 0;
    else if (position_history[0] >= GAP - 1) position = GAP - 1;
    else position = position_history[0] + 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_before <= 0;
      sequence_before <= 0;
      bank_before <= 0;
      strobe_swap <= 0;
      started <= 0;
      position_history <= {SWAP_DELAY{8'(GAP)}};
    end else begin
      window_before <= in_side.window;
      sequence_before <= in_side.window_seq;
      position_history <= {position_history[SWAP_DELAY-2:0], position};
      bank_before <= status.active_bank;
      strobe_swap <= frame_strobe && status.bank_pending != '0;
      started <= 1;
      if (started && status.active_bank != bank_before) begin
        swap_group.sample(position_history[SWAP_DELAY-1], strobe_swap);
      end
    end
  end
endmodule

// Loop events, capture outcomes and protection trips against the path
module dr_group_loop
  import dr_pkg::*;
#(
    parameter int unsigned PATHS = 8
) (
    input logic                         clk,
    input logic                         rst_n,
    input dr_adapt_status_t             status,
    input logic             [PATHS-1:0] protect,
    input logic                         cap_req_valid,
    input logic                         cap_req_ready,
    input dr_cap_req_t                  cap_req,
    input logic                         cap_rsp_valid,
    input logic                         cap_rsp_ready,
    input dr_cap_rsp_t                  cap_rsp
);
  typedef enum int {
    RELATION_OWN,
    RELATION_OTHER
  } relation_e;

  logic            [DR_PATH_W-1:0] capture_path;
  logic            [    PATHS-1:0] protect_before;
  int unsigned                     event_index;
  int unsigned                     path;
  dr_cap_status_e                  outcome;
  relation_e                       relation;
  dr_adapt_phase_e                 phase;

  covergroup cg_loop_event;
    cp_event: coverpoint event_index {
      bins diverged = {0};
      bins identity_reload = {1};
      bins solve_failed = {2};
      bins retries_exhausted = {3};
      bins converged = {4};
      bins iter_done = {5};
      bins cap_rejected = {6};
      bins rolled_back = {7};
    }
    cp_path: coverpoint path {bins path[] = {[0 : DR_MAX_PATHS - 1]};}
    x_event_path: cross cp_event, cp_path;
  endgroup

  covergroup cg_capture;
    cp_outcome: coverpoint outcome {
      bins accepted = {DR_CAP_OK};
      bins overrange = {DR_CAP_OVERRANGE};
      bins obs_invalid = {DR_CAP_OBS_INVALID};
      bins window_end = {DR_CAP_WINDOW_END};
      bins protect = {DR_CAP_PROTECT};
      bins low_power = {DR_CAP_LOW_POWER};
      bins gain_change = {DR_CAP_GAIN_CHANGE};
      bins bank_change = {DR_CAP_BANK_CHANGE};
    }
    cp_path: coverpoint path {bins path[] = {[0 : DR_MAX_PATHS - 1]};}
    x_outcome_path: cross cp_outcome, cp_path;
  endgroup

  // A trip while the loop works on a path, on the same one or another
  covergroup cg_protect_adapt;
    cp_relation: coverpoint relation {bins own = {RELATION_OWN}; bins other = {RELATION_OTHER};}
    cp_phase: coverpoint phase {
      bins settle_capture = {DR_PHASE_SETTLE, DR_PHASE_CAPTURE};
      bins align_solve = {DR_PHASE_ALIGN, DR_PHASE_CORRELATE, DR_PHASE_SOLVE};
      bins update = {DR_PHASE_UPDATE};
    }
    x_relation_phase: cross cp_relation, cp_phase;
  endgroup

  cg_loop_event event_group = new();
  cg_capture capture_group = new();
  cg_protect_adapt protect_group = new();

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_path   <= '0;
      protect_before <= '0;
    end else begin
      protect_before <= protect;
      if (cap_req_valid && cap_req_ready) capture_path <= cap_req.path;

      for (int e = 0; e < DR_ADAPT_EVENTS; e++) begin
        if (status.event_pulse[e]) begin
          event_index = e;
          path = status.event_path;
          event_group.sample();
        end
      end

      if (cap_rsp_valid && cap_rsp_ready) begin
        outcome = cap_rsp.status;
        path = capture_path;
        capture_group.sample();
      end

      for (int p = 0; p < PATHS; p++) begin
        if (protect[p] && !protect_before[p] && status.busy && status.phase != DR_PHASE_IDLE) begin
          relation = status.path == p ? RELATION_OWN : RELATION_OTHER;
          phase = status.phase;
          protect_group.sample();
        end
      end
    end
  end
endmodule

bind dr_cfr dr_group_cfr #(
    .GENERATORS(CFG.generators)
) group_cfr (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_side   (out.side),
    .dropped    (dropped),
    .free_first (u_stage_first.u_det.generator_free),
    .free_second(u_stage_second.u_det.generator_free)
);

bind dr_dpd_act dr_group_dpd group_dpd (
    .clk         (clk),
    .rst_n       (rst_n),
    .frame_strobe(frame_strobe),
    .in_side     (in.side),
    .status      (status)
);

bind dr_loop dr_group_loop #(
    .PATHS(CFG.paths)
) group_loop (
    .clk          (clk),
    .rst_n        (rst_n),
    .status       (status),
    .protect      (protect),
    .cap_req_valid(cap_req_valid),
    .cap_req_ready(cap_req_ready),
    .cap_req      (cap_req),
    .cap_rsp_valid(cap_rsp_valid),
    .cap_rsp_ready(cap_rsp_ready),
    .cap_rsp      (cap_rsp)
);
