// Receive ports of every path, sampled at each edge

typedef struct {
  longint unsigned                                  cycle;
  bit                                               rst_n;
  bit [DR_MAX_PATHS-1:0][1:0][31:0]                 adc_data;
  bit [DR_MAX_PATHS-1:0]                            adc_valid;
  bit [DR_MAX_PATHS-1:0]                            adc_overrange;
  bit [DR_MAX_PATHS-1:0][DR_ATTEN_W-1:0]            rx_atten;
  bit [DR_MAX_PATHS-1:0][DR_MAX_CARRIERS-1:0]       tvalid;
  bit [DR_MAX_PATHS-1:0][DR_MAX_CARRIERS-1:0]       tready;
  bit [DR_MAX_PATHS-1:0][DR_MAX_CARRIERS-1:0][31:0] tdata;
  bit [DR_MAX_PATHS-1:0][DR_MAX_CARRIERS-1:0][1:0]  tuser;
} dr_rx_ports_t;

// Observers of the receive ports
class dr_rx_listener extends dr_listener;
  virtual function void rx_ports(const ref dr_rx_ports_t ports);
  endfunction
endclass

// Also checks the reset rule of the receive ports: over the same quiet span as
// the transmit ports (reset and the synchronizer's release edges) no stream
// offers a beat and the attenuator code is 0.
class dr_rx_monitor;
  virtual dr_sys_if     sys;
  virtual dr_adc_if     adc_vifs            [$];
  virtual dr_rx_axis_if stream_vifs         [$];
  int                   carriers;
  dr_rx_listener        listeners           [$];

  longint unsigned      quiet_edges;
  longint unsigned      handshakes_in_reset;

  local int unsigned    release_left;

  function new(virtual dr_sys_if sys, int carriers);
    this.sys = sys;
    this.carriers = carriers;
  endfunction

  task run();
    forever begin
      @(posedge sys.clk);
      step();
    end
  endtask

  local function void step();
    dr_rx_ports_t ports;
    bit quiet;

    ports = '{default: '0};
    ports.cycle = sys.cycle;
    ports.rst_n = sys.rst_n === 1'b1;
    foreach (adc_vifs[p]) begin
      ports.adc_data[p] = adc_vifs[p].data;
      ports.adc_valid[p] = adc_vifs[p].valid === 1'b1;
      ports.adc_overrange[p] = adc_vifs[p].overrange === 1'b1;
      ports.rx_atten[p] = adc_vifs[p].atten;
    end
    foreach (stream_vifs[s]) begin
      int p = s / carriers;
      int c = s % carriers;
      ports.tvalid[p][c] = stream_vifs[s].tvalid === 1'b1;
      ports.tready[p][c] = stream_vifs[s].tready === 1'b1;
      ports.tdata[p][c]  = stream_vifs[s].tdata;
      ports.tuser[p][c]  = stream_vifs[s].tuser;
    end

    if (!ports.rst_n) begin
      release_left = dr_reset_checker::RELEASE_EDGES;
      quiet = 1;
    end else begin
      quiet = release_left != 0;
      if (release_left != 0) release_left--;
    end
    if (quiet && ports.cycle != 0) begin
      quiet_edges++;
      foreach (stream_vifs[s]) begin
        if (stream_vifs[s].tvalid !== 1'b0) begin
          if (ports.tready[s/carriers][s%carriers]) handshakes_in_reset++;
          dr_report::error($sformatf(
                           "reset: m_axis_rx_tvalid of path %0d carrier %0d not low at cycle %0d",
                           s / carriers,
                           s % carriers,
                           ports.cycle
                           ));
        end
      end
      foreach (adc_vifs[p])
      if (adc_vifs[p].atten !== '0)
        dr_report::error(
            $sformatf(
            "reset: rx_atten[%0d] reads %0d at cycle %0d", p, adc_vifs[p].atten, ports.cycle));
    end

    foreach (listeners[i]) listeners[i].rx_ports(ports);
  endfunction
endclass
