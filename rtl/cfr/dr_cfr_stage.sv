// One CFR stage: the peak detector followed by the generators and delay line
module dr_cfr_stage
  import dr_pkg::*;
  import dr_cfr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter int unsigned STAGE = 0,
    parameter int unsigned LATENCY = DR_CFR_STAGE_LATENCY
) (
    input  logic              clk,
    input  logic              rst_n,
    input  dr_cfr_cfg_t       cfg,
    input  dr_pair_t          in,
    output dr_pair_t          out,
    input  logic              bank_clear,
    input  logic              bank_done,
    input  logic              bank_ok,
    output logic              bank_ready,
    output logic              bank_draining,
    output logic              write_bank,
    output dr_cfr_table_req_t table_req,
    input  dr_cfr_table_rsp_t table_rsp,
    output logic              pulse_valid,
    output logic              dropped,
    input  logic              root_free,
    output logic              root_req_valid,
    output dr_cfr_root_req_t  root_req,
    input  logic              root_rsp_valid,
    input  dr_cfr_root_rsp_t  root_rsp
);

  localparam int unsigned ASSIGN_DELAY = LATENCY - DR_CFR_LEAD - DR_CFR_GEN_TAIL;

  dr_pair_t                          main_pair;
  logic                              main_enable;
  logic         [CFG.generators-1:0] generator_free;
  logic         [CFG.generators-1:0] assign_onehot;
  dr_cfr_peak_t                      assign_peak;

  dr_cfr_det #(
      .CFG          (CFG),
      .STAGE        (STAGE),
      .ASSIGN_DELAY (ASSIGN_DELAY),
      .RSQRT_LATENCY(DR_CFR_RSQRT_LATENCY)
  ) u_det (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .in            (in),
      .bank_clear    (bank_clear),
      .bank_done     (bank_done),
      .bank_ok       (bank_ok),
      .bank_ready    (bank_ready),
      .bank_draining (bank_draining),
      .write_bank    (write_bank),
      .pulse_valid   (pulse_valid),
      .main_pair     (main_pair),
      .main_enable   (main_enable),
      .generator_free(generator_free),
      .assign_onehot (assign_onehot),
      .assign_peak   (assign_peak),
      .dropped       (dropped),
      .root_free     (root_free),
      .root_req_valid(root_req_valid),
      .root_req      (root_req),
      .root_rsp_valid(root_rsp_valid),
      .root_rsp      (root_rsp)
  );

  dr_cfr_gen #(
      .CFG    (CFG),
      .LATENCY(LATENCY)
  ) u_gen (
      .clk           (clk),
      .rst_n         (rst_n),
      .main_pair     (main_pair),
      .main_enable   (main_enable),
      .assign_onehot (assign_onehot),
      .assign_peak   (assign_peak),
      .generator_free(generator_free),
      .table_req     (table_req),
      .table_rsp     (table_rsp),
      .out           (out)
  );

endmodule
