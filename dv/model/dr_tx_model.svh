// Registers, commit and every path of the transmit side
class dr_tx_model;

  localparam longint DUC_TO_DAC = DR_LAT_DUC_TO_DAC;
  localparam longint RESET_RELEASE = 2;

  dr_cfg_t       cfg;
  int unsigned   paths;
  dr_path_model  path[DR_MAX_PATHS];
  dr_tdd_model   tdd;

  // Shadow and active register sets
  dr_path_cfg_t  shadow[DR_MAX_PATHS];
  dr_path_cfg_t  active[DR_MAX_PATHS];
  dr_tdd_cfg_t   shadow_table;
  logic [DR_MAX_PATHS-1:0] shadow_enable;
  logic [DR_MAX_PAIRS-1:0] shadow_pair;
  dr_path_cfg_t  committed[DR_MAX_PATHS];

  // Actuator front end per path
  logic [DR_BIN_W-1:0]    lut_bin[DR_MAX_PATHS];
  logic [DR_BRANCH_W-1:0] lut_branch[DR_MAX_PATHS];
  bit                     lut_bank[DR_MAX_PATHS];
  logic [31:0]            sample_delay[DR_MAX_PATHS];
  logic [31:0]            bin_delay[DR_MAX_PATHS];
  logic [31:0]            struct_source[DR_MAX_PATHS];
  dr_dpd_req_t            dpd_requests[DR_MAX_PATHS][$];

  // Set when a port monitor feeds every actuator request with request(),
  // so register writes only keep the LUT address
  bit                     actuator_from_port = 0;
  bit                     protect_clear[DR_MAX_PATHS];

  // A PATH_CMD clear reaches dr_txout one cycle after the write takes
  // effect, because the path registers it once
  bit                     protect_clear_written[DR_MAX_PATHS];

  // Pair pulse of the loop as it reaches both actuators of a pair, set by a
  // test for the next step only
  bit                     pair_pulse[DR_MAX_PAIRS];

  // Time
  bit            running;
  longint        origin;

  // Cycles from a build-starting write until the decision sees the build
  // finished: 551 in the CFR section, and two registers on the way to the
  // builder and two on the way back. Tests keep 100 cycles clear of it.
  longint        build_cycles = 555;

  function new(dr_cfg_t build_cfg);
    cfg = build_cfg;
    paths = cfg.paths;
    for (int p = 0; p < paths; p++) path[p] = new(p, cfg);
    tdd = new(paths);
    clear();
    running = 0;
  endfunction

  local function void clear();
    for (int p = 0; p < DR_MAX_PATHS; p++) begin
      shadow[p] = '0;
      active[p] = '0;
      committed[p] = '0;
      lut_bin[p] = 0;
      lut_branch[p] = 0;
      lut_bank[p] = 0;
      sample_delay[p] = 0;
      bin_delay[p] = 0;
      struct_source[p] = 0;
      dpd_requests[p].delete();
      protect_clear[p] = 0;
      protect_clear_written[p] = 0;
    end
    shadow_table = '0;
    shadow_enable = '0;
    shadow_pair = '0;
    foreach (pair_pulse[k]) pair_pulse[k] = 0;
    tdd.reset();
  endfunction

  // Reset asserted, and released with rst_n first seen high in release_cycle
  function void reset_asserted();
    running = 0;
  endfunction

  function void reset_released(longint release_cycle);
    clear();
    origin = release_cycle + RESET_RELEASE;
    for (int p = 0; p < paths; p++) path[p].reset(origin);
    running = 1;
  endfunction

  // The partner of a path, or -1 for the last path of an odd build
  function int partner_of(int p);
    return ((p ^ 1) < paths) ? (p ^ 1) : -1;
  endfunction

  function bit dac_expected_valid(longint cycle);
    return running && cycle > origin;
  endfunction

  // Register write that took effect at the end of cycle, returns the
  // expected response
  function bit [1:0] write(bit [17:0] address, bit [31:0] data, longint cycle);
    int p;
    bit [11:0] offset;
    if (address == 18'h008) begin
      if (data[0]) begin
        tdd.arm(cycle + 1);
        tdd.start_build(cycle, build_cycles);
      end
      return 2'b00;
    end
    if (address == 18'h01C) begin
      shadow_enable = data[7:0];
      return 2'b00;
    end
    if (address == 18'h020) begin
      for (int k = 0; k < DR_MAX_PAIRS; k++) shadow_pair[k] = data[k] && (2 * k + 1 < paths);
      return 2'b00;
    end
    if (address >= 18'h00100 && address < 18'h00200) begin
      case (address[7:0])
        8'h00: shadow_table.frame_length = data[21:0];
        8'h04: shadow_table.period = data[21:0];
        8'h08: shadow_table.ramp_log2 = data[3:0];
        default: begin
          if (address[7:0] >= 8'h10 && address[7:0] < 8'h30) begin
            int w;
            w = (address[7:0] - 8'h10) / 8;
            if (address[2]) shadow_table.window[w].stop = data[21:0];
            else begin
              shadow_table.window[w].enable = data[31];
              shadow_table.window[w].start = data[21:0];
            end
          end
        end
      endcase
      return 2'b00;
    end
    if (address < 18'h01000 || address >= 18'h09000) return 2'b00;
    p = (address - 18'h01000) / 18'h01000;
    offset = address[11:0];
    if (p >= paths) return 2'b10;
    case (offset) inside
      12'h000: begin
        shadow[p].dpd_enable = data[0];
        shadow[p].cfr.stages = data[2:1];
        shadow[p].duc.nco_sync_enable = data[4];
        shadow[p].duc.nco_sync_path = data[7:5];
      end
      [12'h010 : 12'h04C]: begin
        int c;
        c = (offset - 12'h010) / 16;
        if (offset[3:0] == 4'h0) begin
          shadow[p].duc.carrier[c].enable = data[0];
          shadow[p].duc.carrier[c].rate = dr_rate_e'(data[2:1]);
          shadow[p].duc.carrier[c].gain = data[31:16];
          if (tdd.armed) tdd.start_build(cycle, build_cycles);
        end else if (offset[3:0] == 4'h4) begin
          shadow[p].duc.carrier[c].nco_step = data;
          if (tdd.armed) tdd.start_build(cycle, build_cycles);
        end
      end
      12'h050, 12'h054: begin
        int s;
        s = (offset == 12'h050) ? 0 : 1;
        shadow[p].cfr.stage[s].threshold = data[15:0];
        shadow[p].cfr.stage[s].half_window = data[21:16];
      end
      12'h058: shadow[p].cfr.clip_threshold = data[15:0];
      12'h060: begin
        shadow[p].txout.gain = data[15:0];
        shadow[p].txout.backoff_gain = data[31:16];
      end
      12'h064: shadow[p].txout.protect_threshold = data;
      12'h068: shadow[p].txout.meter_log2 = data[3:0];
      12'h084: if (data[0]) protect_clear_written[p] = 1;
      12'h090: begin
        lut_bin[p] = data[6:0];
        lut_branch[p] = data[10:8];
        lut_bank[p] = data[12];
      end
      12'h094: begin
        dr_dpd_req_t req;
        req = '0;
        req.op = DR_DPD_OP_LUT;
        req.bank = lut_bank[p];
        req.branch = lut_branch[p];
        req.bin = lut_bin[p];
        req.value = data;
        lut_bin[p] = lut_bin[p] + 1;
        if (actuator_from_port) return 2'b00;
        return path[p].dpd.request(req) ? 2'b10 : 2'b00;
      end
      12'h098: sample_delay[p] = data;
      12'h09C: bin_delay[p] = data;
      12'h0A0: begin
        dr_dpd_req_t req;
        req = '0;
        req.op = DR_DPD_OP_STRUCT;
        req.bank = data[8];
        req.structure.enable = data[7:0];
        req.structure.sample_delay = sample_delay[p];
        req.structure.bin_delay = bin_delay[p];
        for (int k = 0; k < DR_MAX_BRANCHES; k++)
          req.structure.source[k] = dr_index_source_e'(struct_source[p][2*k+:2]);
        if (actuator_from_port) return 2'b00;
        return path[p].dpd.request(req) ? 2'b10 : 2'b00;
      end
      12'h0AC: struct_source[p] = {16'd0, data[15:0]};
      12'h0A4: begin
        dr_dpd_req_t req;
        req = '0;
        req.op = DR_DPD_OP_COMMIT;
        req.bank = data[0];
        req.at_strobe = data[1];
        if (actuator_from_port) return 2'b00;
        return path[p].dpd.request(req) ? 2'b10 : 2'b00;
      end
      default: ;
    endcase
    return 2'b00;
  endfunction

  // One cycle of every path, dac holds dac_data of cycle t
  function void step(longint t, bit frame_strobe, bit beat_valid[DR_MAX_PATHS][DR_MAX_CARRIERS],
                     dr_iq_t beat_data[DR_MAX_PATHS][DR_MAX_CARRIERS],
                     output dr_pair_t dac[DR_MAX_PATHS]);
    bit taken;
    bit commit;
    dr_tdd_model::timer_table_t load;
    bit pending_before[DR_MAX_PATHS][2];
    bit partner_pending[DR_MAX_PATHS];
    bit clear_next[DR_MAX_PATHS];
    longint unsigned partner_sum[DR_MAX_PATHS];

    // Commit decision and apply
    load = '{table_: shadow_table, path_enable: shadow_enable};
    tdd.cycle(t, frame_strobe, load, taken, commit);
    if (taken) begin
      for (int p = 0; p < paths; p++) begin
        committed[p] = shadow[p];
        committed[p].enable = shadow_enable[p];
        committed[p].pair = shadow_pair[p/2] && partner_of(p) >= 0;
        path[p].build_done(dr_cfr_builder::build(committed[p].duc));
      end
    end
    if (commit) for (int p = 0; p < paths; p++) active[p] = committed[p];

    // Window sums crossing between the paths of a pair
    for (int p = 0; p < paths; p++)
      partner_sum[p] = (partner_of(p) >= 0) ? path[partner_of(p)].txout.exchanged_sum() : 0;

    for (int p = 0; p < paths; p++) begin
      dr_side_t side;
      logic [31:0] sync_phase[DR_MAX_CARRIERS];
      int source;
      longint k;
      k = t + 1 + DUC_TO_DAC;
      side = tdd.sideband(p, k);
      source = int'(active[p].duc.nco_sync_path);
      for (int c = 0; c < DR_MAX_CARRIERS; c++)
        sync_phase[c] = (source < paths) ? path[source].duc.phase_of(c, t - 1) : 32'd0;
      for (int b = 0; b < 2; b++) pending_before[p][b] = path[p].dpd.bank_pending[b];
      dac[p] = path[p].step(t, active[p], commit, frame_strobe, beat_valid[p], beat_data[p],
                            sync_phase, side, protect_clear[p], partner_sum[p],
                            active[p & ~1].txout.protect_threshold);
    end

    // A clear of either path of a pair clears both
    for (int p = 0; p < paths; p++)
      clear_next[p] = protect_clear_written[p] ||
          (active[p].pair && partner_of(p) >= 0 && protect_clear_written[partner_of(p)]);
    for (int p = 0; p < paths; p++) begin
      protect_clear[p] = clear_next[p];
      protect_clear_written[p] = 0;
    end

    // Powers, pending flags and swaps, with the partner's flags of this cycle
    for (int p = 0; p < paths; p++)
      partner_pending[p] = (partner_of(p) >= 0) ? path[partner_of(p)].dpd.pair_pending : 0;
    for (int p = 0; p < paths; p++)
      path[p].dpd.end_cycle((partner_of(p) >= 0) ? path[partner_of(p)].dpd : null,
                            pending_before[p], partner_pending[p], frame_strobe,
                            pair_pulse[p/2]);
    foreach (pair_pulse[k]) pair_pulse[k] = 0;
  endfunction

endclass
