// Receive side of the whole block: receive pages, commit, window and paths
//
// The timer and the transmit registers come from the transmit model, whose
// paths are never stepped, and the receive window model steps the timer in
// their place. The top level registers the ADC inputs once, so dr_rx_path
// sees the pair of port cycle k in cycle k + 1, with the sideband and
// rx_switch that dr_tdd gives it in that cycle.
class dr_rx_chain_model;
  localparam longint RESET_RELEASE = 2;

  typedef struct {
    bit [1:0][31:0] data;
    bit             valid;
    bit             overrange;
  } adc_t;

  dr_cfg_t                               cfg;
  int unsigned                           paths;
  int unsigned                           carriers;

  dr_tx_model                            tx;
  dr_rx_window_model                     window;
  dr_rx_path_model                       path        [DR_MAX_PATHS];

  // Shadow receive pages of dr_regs. The committed copy is the window
  // model's, and the active one that of each path model.
  dr_rx_cfg_t                            shadow      [DR_MAX_PATHS];

  bit                                    running;
  longint                                origin;

  // Port values of the last cycles, and the sideband given to each path
  adc_t                                  adc_at      [DR_MAX_PATHS][longint];
  dr_rx_side_t                           side_at     [DR_MAX_PATHS][longint];
  logic              [             31:0] nco_previous[DR_MAX_PATHS]          [DR_MAX_CARRIERS];

  // Outputs of the cycle last stepped, and what the units saw in it
  bit                [   DR_ATTEN_W-1:0] atten       [DR_MAX_PATHS];
  bit                                    tvalid      [DR_MAX_PATHS]          [DR_MAX_CARRIERS];
  logic              [             31:0] tdata       [DR_MAX_PATHS]          [DR_MAX_CARRIERS];
  logic              [DR_RX_TUSER_W-1:0] tuser       [DR_MAX_PATHS]          [DR_MAX_CARRIERS];
  dr_rx_event_t                          events      [DR_MAX_PATHS];
  dr_rx_status_t                         status      [DR_MAX_PATHS];
  dr_rx_side_t                           unit_side   [DR_MAX_PATHS];
  dr_rx_cfg_t                            active      [DR_MAX_PATHS];
  bit                                    switched    [DR_MAX_PATHS];

  // Event counts since reset, as the counters would hold them unread
  longint                                overranges  [DR_MAX_PATHS];
  longint                                valid_drops [DR_MAX_PATHS];
  longint                                attacks     [DR_MAX_PATHS];
  longint                                releases    [DR_MAX_PATHS];
  longint                                overloads   [DR_MAX_PATHS];
  longint                                fifo_drops  [DR_MAX_PATHS]          [DR_MAX_CARRIERS];
  longint                                saturations [DR_MAX_PATHS]          [DR_MAX_CARRIERS];
  int unsigned                           switches    [DR_MAX_PATHS];

  function new(dr_cfg_t build_cfg);
    cfg = build_cfg;
    paths = cfg.paths;
    carriers = cfg.carriers;
    tx = new(cfg);
    running = 0;
    clear();
  endfunction

  local function void clear();
    window = new(paths);
    for (int p = 0; p < DR_MAX_PATHS; p++) begin
      shadow[p] = '0;
      active[p] = '0;
      adc_at[p].delete();
      side_at[p].delete();
      atten[p] = '0;
      events[p] = '0;
      status[p] = '0;
      unit_side[p] = '0;
      switched[p] = 0;
      overranges[p] = 0;
      valid_drops[p] = 0;
      attacks[p] = 0;
      releases[p] = 0;
      overloads[p] = 0;
      switches[p] = 0;
      for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
        nco_previous[p][c] = '0;
        tvalid[p][c] = 0;
        tdata[p][c] = '0;
        tuser[p][c] = '0;
        fifo_drops[p][c] = 0;
        saturations[p][c] = 0;
      end
    end
    for (int p = 0; p < paths; p++) path[p] = new(carriers);
  endfunction

  function void reset_asserted();
    running = 0;
  endfunction

  // rst_n first seen high at release_cycle. The synchronizer holds the
  // design two more edges, so cycle 0 of every unit is release_cycle + 2.
  function void reset_released(longint release_cycle);
    tx.reset_released(release_cycle);
    clear();
    origin  = release_cycle + RESET_RELEASE;
    running = 1;
  endfunction

  function bit expected_valid(longint n);
    return running && n >= origin;
  endfunction

  // Register write that took effect at the end of cycle n
  function void write(bit [17:0] address, bit [31:0] data, longint n);
    if (dr_rx_regs::is_page(address)) begin
      int p;
      p = int'((address - dr_rx_regs::PAGE_BASE) / dr_rx_regs::PAGE_STRIDE);
      if (p < paths) dr_rx_regs::write(shadow[p], 12'(address[7:0]), data);
      return;
    end
    void'(tx.write(address, data, n));
  endfunction

  // One edge n of the whole receive side, with the port values sampled at it
  function void step(longint n, bit frame_strobe, dr_rx_ports_t ports);
    bit taken;
    bit applied;
    dr_tdd_model::timer_table_t load;
    dr_rx_cfg_t committed_before[DR_MAX_PATHS];
    dr_rx_side_t side_now[DR_MAX_PATHS];
    bit switch_now[DR_MAX_PATHS];
    logic [31:0] nco_now[DR_MAX_PATHS][DR_MAX_CARRIERS];

    // Timer, commit decision and receive window. dr_regs copies the shadow
    // pages at the end of a taking cycle, so cfg of dr_rx_path still shows
    // the copy from before it in that cycle.
    for (int p = 0; p < paths; p++) committed_before[p] = window.committed[p];
    load = '{table_: tx.shadow_table, path_enable: tx.shadow_enable};
    window.step(n, tx.tdd, frame_strobe, load, shadow, taken, applied, side_now, switch_now);

    for (int p = 0; p < paths; p++) begin
      adc_t value;
      adc_t registered;
      dr_iq_t samples[DR_LANES];
      logic [31:0] sync_phase[DR_MAX_CARRIERS];
      bit ready[DR_MAX_CARRIERS];
      bit valid_out[DR_MAX_CARRIERS];
      logic [31:0] data_out[DR_MAX_CARRIERS];
      logic [DR_RX_TUSER_W-1:0] user_out[DR_MAX_CARRIERS];
      logic [DR_ATTEN_W-1:0] code;
      logic [31:0] phase_out[DR_MAX_CARRIERS];
      int source;

      value.data = ports.adc_data[p];
      value.valid = ports.adc_valid[p];
      value.overrange = ports.adc_overrange[p];
      adc_at[p][n] = value;
      registered = adc_at[p].exists(n - 1) ? adc_at[p][n-1] : '{default: '0};
      samples[0] = registered.data[0];
      samples[1] = registered.data[1];
      side_at[p][n] = side_now[p];

      // What the units work with in this cycle
      switched[p] = path[p].ddc_commit;
      unit_side[p] = path[p].side_held;
      active[p] = path[p].active;
      if (switched[p]) switches[p]++;

      source = int'(active[p].ddc.nco_sync_path);
      for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
        sync_phase[c] = (source < paths) ? nco_previous[source][c] : 32'd0;
        ready[c] = ports.tready[p][c];
      end
      path[p].step(committed_before[p], switch_now[p], side_now[p], samples, registered.valid,
                   registered.overrange, sync_phase, ready, code, valid_out, data_out, user_out,
                   events[p], status[p], phase_out);
      atten[p] = code;
      for (int c = 0; c < DR_MAX_CARRIERS; c++) begin
        tvalid[p][c]  = valid_out[c];
        tdata[p][c]   = data_out[c];
        tuser[p][c]   = user_out[c];
        nco_now[p][c] = phase_out[c];
        if (events[p].fifo_drop[c]) fifo_drops[p][c]++;
        if (events[p].saturation[c]) saturations[p][c]++;
      end
      if (events[p].adc_overrange) overranges[p]++;
      if (events[p].valid_drop) valid_drops[p]++;
      if (events[p].attack) attacks[p]++;
      if (events[p].release_step) releases[p]++;
      if (events[p].overload) overloads[p]++;

      if (adc_at[p].exists(n - 4)) adc_at[p].delete(n - 4);
      if (side_at[p].exists(n - 4)) side_at[p].delete(n - 4);
    end
    for (int p = 0; p < paths; p++)
    for (int c = 0; c < DR_MAX_CARRIERS; c++) nco_previous[p][c] = nco_now[p][c];
  endfunction
endclass
