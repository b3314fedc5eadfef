// Transmit scoring with the actuator fed from the port monitor of each path

class dr_adapt_listener extends dr_tx_listener;

  typedef struct {
    longint         cycle;
    bit             bank;
    bit             at_strobe;
    dr_dpd_struct_t structure;
    dr_iq_t         lut[DR_MAX_BRANCHES][128];
    bit [DR_MAX_BRANCHES-1:0] unwritten;
  } set_t;

  // Every request at the actuator port, with the model's verdict, kept
  // while log_requests is set
  typedef struct {
    longint      cycle;
    dr_dpd_req_t req;
    bit          refused;
  } port_request_t;

  bit            log_requests = 0;
  port_request_t requests_seen[DR_MAX_PATHS][$];

  // Accepted commits per path, with the set that the committed bank held
  set_t        commits         [DR_MAX_PATHS]          [$];
  longint      port_requests   [DR_MAX_PATHS];
  longint      port_refusals   [DR_MAX_PATHS];
  longint      lut_writes      [DR_MAX_PATHS];
  longint      port_errors;

  // LUT entries written since the run started, per path, bank, branch and
  // bin. A reset does not clear them, so only tests without a reset use them.
  local bit    lut_written     [DR_MAX_PATHS][2][DR_MAX_BRANCHES][128];

  // Refusal predicted for the response due in a cycle
  local bit    expected_rsp    [DR_MAX_PATHS][longint];

  // Actuator input of one path, one entry per cycle from reference_start
  int          reference_path                               = -1;
  longint      reference_start;
  dr_pair_t    reference       [           $];
  int unsigned reference_limit                              = 1_500_000;
  local int    reference_file;

  function new(dr_tx_model model, dr_scoreboard scoreboard, int unsigned paths);
    super.new(model, scoreboard, paths);
    foreach (port_requests[p]) begin
      port_requests[p] = 0;
      port_refusals[p] = 0;
      lut_writes[p] = 0;
    end
    port_errors = 0;
    reference_file = 0;
  endfunction

  // Writes the actuator input of the recorded path, one line of cycle,
  // window flag and four sample codes per cycle
  function bit reference_dump_open(string file_name);
    reference_file = $fopen(file_name, "w");
    return reference_file != 0;
  endfunction

  function void reference_dump_close();
    if (reference_file != 0) $fclose(reference_file);
    reference_file = 0;
  endfunction

  function int commit_count(int path);
    return commits[path].size();
  endfunction

  local function void port_request(dr_dpd_port_pkg::dr_dpd_port_item_t item);
    bit refused;
    dr_dpd_model dpd;
    dpd = model.path[item.path].dpd;
    refused = dpd.request(item.req);
    port_requests[item.path]++;
    if (log_requests)
      requests_seen[item.path].push_back('{cycle: item.cycle, req: item.req, refused: refused});
    if (refused) port_refusals[item.path]++;
    if (item.req.op == DR_DPD_OP_LUT && !refused) begin
      lut_writes[item.path]++;
      lut_written[item.path][item.req.bank][item.req.branch][item.req.bin] = 1;
    end
    if (expected_rsp[item.path].exists(item.cycle + 1)) begin
      port_errors++;
      dr_report::error(
          $sformatf(
          "path %0d: two actuator requests answered in cycle %0d", item.path, item.cycle + 1));
    end
    expected_rsp[item.path][item.cycle+1] = refused;
    if (item.req.op == DR_DPD_OP_COMMIT && !refused) begin
      set_t set;
      set.cycle = item.cycle;
      set.bank = item.req.bank;
      set.at_strobe = item.req.at_strobe;
      set.structure = dpd.structure[item.req.bank];
      foreach (set.lut[k, b]) set.lut[k][b] = dpd.lut[item.req.bank][k][b];
      set.unwritten = 0;
      foreach (set.lut[k, b])
      if (!lut_written[item.path][item.req.bank][k][b]) set.unwritten[k] = 1;
      commits[item.path].push_back(set);
    end
  endfunction

  local function void port_response(dr_dpd_port_pkg::dr_dpd_port_item_t item);
    if (!expected_rsp[item.path].exists(item.cycle)) begin
      port_errors++;
      dr_report::error(
          $sformatf(
          "path %0d: actuator response in cycle %0d without a request", item.path, item.cycle));
      return;
    end
    if (item.rsp.refused !== expected_rsp[item.path][item.cycle]) begin
      port_errors++;
      dr_report::error($sformatf(
                       "path %0d: actuator response in cycle %0d has refused %b, model expects %0b",
                       item.path,
                       item.cycle,
                       item.rsp.refused,
                       expected_rsp[item.path][item.cycle]
                       ));
    end
    expected_rsp[item.path].delete(item.cycle);
  endfunction

  virtual function void after_step(longint n);
    while (dr_dpd_port_pkg::items.size() > 0 && dr_dpd_port_pkg::items[0].cycle <= n) begin
      dr_dpd_port_pkg::dr_dpd_port_item_t item;
      item = dr_dpd_port_pkg::items.pop_front();
      if (item.path >= int'(paths)) continue;
      if (item.response) port_response(item);
      else port_request(item);
    end

    // Responses are due exactly one cycle after their request
    for (int p = 0; p < int'(paths); p++)
    if (expected_rsp[p].exists(n - 1)) begin
      port_errors++;
      dr_report::error($sformatf("path %0d: no actuator response in cycle %0d", p, n - 1));
      expected_rsp[p].delete(n - 1);
    end

    if (reference_path >= 0) begin
      dr_pair_t pair;
      pair = model.path[reference_path].actuator_input;
      if (reference.size() == 0) reference_start = n;
      reference.push_back(pair);
      if (reference.size() > reference_limit) begin
        void'(reference.pop_front());
        reference_start++;
      end
      if (reference_file != 0)
        $fdisplay(
            reference_file,
            "%0d %0d %0d %0d %0d %0d",
            n,
            pair.side.window,
            int'(pair.lane[0].i),
            int'(pair.lane[0].q),
            int'(pair.lane[1].i),
            int'(pair.lane[1].q)
        );
    end
  endfunction

  // Actuator input recorded for a cycle, zero when it is not held
  function dr_pair_t reference_at(longint cycle);
    longint index;
    index = cycle - reference_start;
    if (index < 0 || index >= reference.size()) return '0;
    return reference[index];
  endfunction

endclass
