// Crest factor reduction of one path.
// Two identical peak-cancellation stages run in series and a polar hard
// clipper follows. The pulse builder writes the same pulse into the idle bank
// of both stages. Both detectors and the builder share one dr_rsqrt. The
// builder goes first, so a build keeps its fixed timing, and stage 0 owns the
// even cycles and stage 1 the odd ones. Each stage takes DR_CFR_STAGE_LATENCY
// and the clipper pads the rest of 2 * DR_LAT_CFR_STAGE + DR_LAT_CLIP.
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


  logic                                  bank_clear;
  logic                                  bank_done;
  logic                                  bank_ok;
  logic              [DR_CFR_STAGES-1:0] bank_ready;
  logic              [DR_CFR_STAGES-1:0] bank_draining;
  logic                                  write_valid;
  dr_cfr_write_t                         write;
  logic              [DR_CFR_STAGES-1:0] write_bank;
  dr_cfr_table_req_t [DR_CFR_STAGES-1:0] table_req;
  dr_cfr_table_rsp_t [DR_CFR_STAGES-1:0] table_rsp;
  dr_pair_t                              first_out;
  dr_pair_t                              second_out;

  // Shared reciprocal square root
  logic                                  root_slot_q;
  logic              [DR_CFR_STAGES-1:0] stage_req_valid;
  dr_cfr_root_req_t  [DR_CFR_STAGES-1:0] stage_req;
  logic                                  build_req_valid;
  dr_cfr_root_req_t                      build_req;
  logic                                  root_in_valid;
  dr_cfr_root_req_t                      root_in;
  logic                                  root_rsp_valid;
  dr_cfr_root_rsp_t                      root_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) root_slot_q <= 1'b0;
    else root_slot_q <= ~root_slot_q;
  end

  assign root_in_valid = stage_req_valid != '0 || build_req_valid;

  always_comb begin
    root_in = build_req;
    for (int s = 0; s < DR_CFR_STAGES; s++) begin
      if (stage_req_valid[s]) root_in = stage_req[s];
    end
  end

  dr_rsqrt #(
      .tag_t(dr_cfr_root_tag_t)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (root_in_valid),
      .in_power (root_in.power),
      .in_tag   (root_in.tag),
      .out_valid(root_rsp_valid),
      .out_y    (root_rsp.y),
      .out_shift(root_rsp.shift),
      .out_zero (root_rsp.zero),
      .out_tag  (root_rsp.tag)
  );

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
      .write          (write),
      .root_req_valid (build_req_valid),
      .root_req       (build_req),
      .root_rsp_valid (root_rsp_valid),
      .root_rsp       (root_rsp)
  );

  dr_cfr_stage #(
      .CFG    (CFG),
      .STAGE  (0),
      .LATENCY(DR_CFR_STAGE_LATENCY)
  ) u_stage_first (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .in            (in),
      .out           (first_out),
      .bank_clear    (bank_clear),
      .bank_done     (bank_done),
      .bank_ok       (bank_ok),
      .bank_ready    (bank_ready[0]),
      .bank_draining (bank_draining[0]),
      .write_bank    (write_bank[0]),
      .table_req     (table_req[0]),
      .table_rsp     (table_rsp[0]),
      .pulse_valid   (pulse_valid[0]),
      .dropped       (dropped[0]),
      .root_free     (root_slot_q == 1'b0 && !build_req_valid),
      .root_req_valid(stage_req_valid[0]),
      .root_req      (stage_req[0]),
      .root_rsp_valid(root_rsp_valid),
      .root_rsp      (root_rsp)
  );

  dr_cfr_stage #(
      .CFG    (CFG),
      .STAGE  (1),
      .LATENCY(DR_CFR_STAGE_LATENCY)
  ) u_stage_second (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .in            (first_out),
      .out           (second_out),
      .bank_clear    (bank_clear),
      .bank_done     (bank_done),
      .bank_ok       (bank_ok),
      .bank_ready    (bank_ready[1]),
      .bank_draining (bank_draining[1]),
      .write_bank    (write_bank[1]),
      .table_req     (table_req[1]),
      .table_rsp     (table_rsp[1]),
      .pulse_valid   (pulse_valid[1]),
      .dropped       (dropped[1]),
      .root_free     (root_slot_q == 1'b1 && !build_req_valid),
      .root_req_valid(stage_req_valid[1]),
      .root_req      (stage_req[1]),
      .root_rsp_valid(root_rsp_valid),
      .root_rsp      (root_rsp)
  );

  // Both stages write the same bank, see a_table_bank
  dr_cfr_table u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(write_valid),
      .write      (write),
      .write_bank (write_bank[0]),
      .req        (table_req),
      .rsp        (table_rsp)
  );

  dr_clip #(
      .CFG    (CFG),
      .LATENCY(DR_CFR_CLIP_LATENCY)
  ) u_clip (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .in   (second_out),
      .out  (out)
  );

`ifndef SYNTHESIS
  // The builder writes only while both stages have swapped the same number of
  // times, so their idle banks agree
  a_table_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid |-> write_bank[0] == write_bank[1])
  else $error("dr_cfr: stages disagree on the pulse bank being written");

  a_root_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({stage_req_valid, build_req_valid}))
  else $error("dr_cfr: two users asked for the shared reciprocal in one cycle");
`endif

endmodule
