// Crest factor reduction of one path.
// Two identical peak-cancellation stages run in series and a polar hard
// clipper follows. The pulse builder writes the same pulse into the idle bank
// of both stages. The clipper needs a full reciprocal square root and is much
// longer than DR_LAT_CLIP, so both stages give up part of their delay line to
// it and only the total 2 * DR_LAT_CFR_STAGE + DR_LAT_CLIP is fixed.
module dr_cfr
  import dr_pkg::*;
  import dr_cfr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  dr_cfr_cfg_t                     cfg,
    input  dr_duc_cfg_t                     shadow_carriers,
    input  logic                            build_start,
    output logic                            build_busy,
    input  dr_pair_t                        in,
    output dr_pair_t                        out,
    output logic        [DR_CFR_STAGES-1:0] dropped,
    output logic        [DR_CFR_STAGES-1:0] pulse_valid
);

  localparam int unsigned TOTAL = DR_CFR_STAGES * DR_LAT_CFR_STAGE + DR_LAT_CLIP;
  localparam int unsigned CLIP_PIPELINE = 6 + DR_CFR_RSQRT_LATENCY;
  localparam int unsigned STAGE_LATENCY = (TOTAL - CLIP_PIPELINE) / 2;
  localparam int unsigned CLIP_LATENCY = TOTAL - 2 * STAGE_LATENCY;

  logic                              bank_clear;
  logic                              bank_done;
  logic                              bank_ok;
  logic          [DR_CFR_STAGES-1:0] bank_ready;
  logic          [DR_CFR_STAGES-1:0] bank_draining;
  logic                              write_valid;
  dr_cfr_write_t                     write;
  dr_pair_t                          first_out;
  dr_pair_t                          second_out;

  dr_cfr_pulse #(
      .CFG(CFG)
  ) u_pulse (
      .clk            (clk),
      .rst_n          (rst_n),
      .shadow_carriers(shadow_carriers),
      .build_start    (build_start),
      .build_busy     (build_busy),
      .stage_ready    (bank_ready),
      .stage_draining (bank_draining),
      .bank_clear     (bank_clear),
      .bank_done      (bank_done),
      .bank_ok        (bank_ok),
      .write_valid    (write_valid),
      .write          (write)
  );

  dr_cfr_stage #(
      .CFG    (CFG),
      .STAGE  (0),
      .LATENCY(STAGE_LATENCY)
  ) u_stage_first (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .in           (in),
      .out          (first_out),
      .bank_clear   (bank_clear),
      .bank_done    (bank_done),
      .bank_ok      (bank_ok),
      .bank_ready   (bank_ready[0]),
      .bank_draining(bank_draining[0]),
      .write_valid  (write_valid),
      .write        (write),
      .pulse_valid  (pulse_valid[0]),
      .dropped      (dropped[0])
  );

  dr_cfr_stage #(
      .CFG    (CFG),
      .STAGE  (1),
      .LATENCY(STAGE_LATENCY)
  ) u_stage_second (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .in           (first_out),
      .out          (second_out),
      .bank_clear   (bank_clear),
      .bank_done    (bank_done),
      .bank_ok      (bank_ok),
      .bank_ready   (bank_ready[1]),
      .bank_draining(bank_draining[1]),
      .write_valid  (write_valid),
      .write        (write),
      .pulse_valid  (pulse_valid[1]),
      .dropped      (dropped[1])
  );

  dr_clip #(
      .CFG    (CFG),
      .LATENCY(CLIP_LATENCY)
  ) u_clip (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .in   (second_out),
      .out  (out)
  );

endmodule
