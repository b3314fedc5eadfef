// AXI4-Lite master with random valid delays and ready stalls
//
// Transfers are queued and run in order on each channel, several may be
// outstanding, and with max_valid_delay = 0 and ready_percent = 100 the
// channels carry one transfer every cycle. Responses return in order, which
// AXI4-Lite requires without IDs.
class dr_axil_driver;
  virtual dr_axil_if vif;
  virtual dr_sys_if  sys;
  dr_listener        listeners      [$];

  int unsigned       max_valid_delay     = 2;
  int unsigned       ready_percent       = 70;

  local dr_axil_item aw_queue       [$];
  local dr_axil_item w_queue        [$];
  local dr_axil_item ar_queue       [$];
  local dr_axil_item b_pending      [$];
  local dr_axil_item r_pending      [$];
  local dr_axil_item aw_item;
  local dr_axil_item w_item;
  local dr_axil_item ar_item;
  local int unsigned aw_wait;
  local int unsigned w_wait;
  local int unsigned ar_wait;
  local bit          reset_seen;

  function new(virtual dr_axil_if vif, virtual dr_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  // Blocking transfers
  task write(input bit [17:0] addr, input bit [31:0] data, output bit [1:0] resp);
    dr_axil_item item = post_write(addr, data);
    wait_done(item);
    resp = item.resp;
  endtask

  task read(input bit [17:0] addr, output bit [31:0] data, output bit [1:0] resp);
    dr_axil_item item = post_read(addr);
    wait_done(item);
    data = item.data;
    resp = item.resp;
  endtask

  // Non-blocking submission, wait with wait_done
  function dr_axil_item post_write(bit [17:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    dr_axil_item item = new();
    item.write = 1;
    item.addr = addr;
    item.data = data;
    item.strb = strb;
    item.issue_cycle = sys.cycle;
    aw_queue.push_back(item);
    w_queue.push_back(item);
    b_pending.push_back(item);
    return item;
  endfunction

  function dr_axil_item post_read(bit [17:0] addr);
    dr_axil_item item = new();
    item.write = 0;
    item.addr = addr;
    item.issue_cycle = sys.cycle;
    ar_queue.push_back(item);
    r_pending.push_back(item);
    return item;
  endfunction

  task wait_done(dr_axil_item item);
    while (!item.done) @(posedge vif.clk);
  endtask

  function bit busy();
    return b_pending.size() != 0 || r_pending.size() != 0;
  endfunction

  task wait_idle();
    while (busy()) @(posedge vif.clk);
  endtask

  task run();
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    vif.arvalid <= 0;
    vif.bready  <= 0;
    vif.rready  <= 0;
    vif.awaddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.araddr  <= '0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  local function void write_accepted(dr_axil_item item);
    foreach (listeners[i]) listeners[i].axil_write_accepted(item);
  endfunction

  local function void finish_item(dr_axil_item item);
    item.done = 1;
    foreach (listeners[i]) listeners[i].axil_done(item);
  endfunction

  // The slave forgets every transfer in flight when reset is asserted
  local function void abort_all();
    dr_axil_item all[$];
    all = {b_pending, r_pending};
    foreach (all[i]) begin
      all[i].aborted = 1;
      all[i].resp = 2'b11;
      finish_item(all[i]);
    end
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    b_pending.delete();
    r_pending.delete();
    aw_item = null;
    w_item  = null;
    ar_item = null;
  endfunction

  local function void step();
    longint unsigned cycle = sys.cycle;

    // Reset entry
    if (!vif.rst_n) begin
      if (!reset_seen) begin
        reset_seen = 1;
        abort_all();
        vif.awvalid <= 0;
        vif.wvalid  <= 0;
        vif.arvalid <= 0;
        return;
      end
    end else begin
      reset_seen = 0;
    end

    // Handshakes at this edge
    if (vif.awvalid && vif.awready && aw_item != null) begin
      aw_item.addr_sent  = 1;
      aw_item.addr_cycle = cycle;
      if (aw_item.data_sent) write_accepted(aw_item);
      aw_item = null;
    end
    if (vif.wvalid && vif.wready && w_item != null) begin
      w_item.data_sent  = 1;
      w_item.data_cycle = cycle;
      if (w_item.addr_sent) write_accepted(w_item);
      w_item = null;
    end
    if (vif.bvalid && b_pending.size() != 0 && b_pending[0].bvalid_cycle == 0)
      b_pending[0].bvalid_cycle = cycle;
    if (vif.arvalid && vif.arready && ar_item != null) begin
      ar_item.addr_sent = 1;
      ar_item.addr_cycle = cycle;
      ar_item = null;
    end
    if (vif.bvalid && vif.bready) begin
      if (b_pending.size() == 0) begin
        dr_report::error($sformatf(
                         "axil: write response at cycle %0d with no write outstanding", cycle));
      end else begin
        dr_axil_item item = b_pending.pop_front();
        if (!item.addr_sent || !item.data_sent)
          dr_report::error($sformatf(
                           "axil: write response at cycle %0d before address and data of 0x%05h",
                           cycle,
                           item.addr
                           ));
        if ($isunknown(vif.bresp))
          dr_report::error($sformatf("axil: bresp unknown at cycle %0d", cycle));
        item.resp = vif.bresp;
        item.resp_cycle = cycle;
        finish_item(item);
      end
    end
    if (vif.rvalid && vif.rready) begin
      if (r_pending.size() == 0) begin
        dr_report::error($sformatf("axil: read data at cycle %0d with no read outstanding", cycle));
      end else begin
        dr_axil_item item = r_pending.pop_front();
        if (!item.addr_sent)
          dr_report::error(
              $sformatf(
              "axil: read data at cycle %0d before the address of 0x%05h", cycle, item.addr));
        if ($isunknown(vif.rresp) || $isunknown(vif.rdata))
          dr_report::error(
              $sformatf("axil: read of 0x%05h returned unknown bits at cycle %0d", item.addr, cycle
              ));
        item.data = vif.rdata;
        item.resp = vif.rresp;
        item.resp_cycle = cycle;
        finish_item(item);
      end
    end

    // Next address and data beats
    if (aw_item == null && aw_queue.size() != 0) begin
      aw_item = aw_queue.pop_front();
      aw_wait = $urandom_range(max_valid_delay, 0);
    end
    if (w_item == null && w_queue.size() != 0) begin
      w_item = w_queue.pop_front();
      w_wait = $urandom_range(max_valid_delay, 0);
    end
    if (ar_item == null && ar_queue.size() != 0) begin
      ar_item = ar_queue.pop_front();
      ar_wait = $urandom_range(max_valid_delay, 0);
    end

    if (aw_item != null && aw_wait == 0) begin
      vif.awvalid <= 1;
      vif.awaddr  <= aw_item.addr;
    end else begin
      vif.awvalid <= 0;
      if (aw_item != null) aw_wait--;
    end
    if (w_item != null && w_wait == 0) begin
      vif.wvalid <= 1;
      vif.wdata  <= w_item.data;
      vif.wstrb  <= w_item.strb;
    end else begin
      vif.wvalid <= 0;
      if (w_item != null) w_wait--;
    end
    if (ar_item != null && ar_wait == 0) begin
      vif.arvalid <= 1;
      vif.araddr  <= ar_item.addr;
    end else begin
      vif.arvalid <= 0;
      if (ar_item != null) ar_wait--;
    end

    // Response stalls
    vif.bready <= ($urandom_range(99, 0) < ready_percent);
    vif.rready <= ($urandom_range(99, 0) < ready_percent);
  endfunction
endclass
