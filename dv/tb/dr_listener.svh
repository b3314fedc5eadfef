// Observers of the environment's traffic, override the hooks you need

typedef struct {
  int              path;
  int              carrier;
  longint unsigned cycle;
  logic [31:0]     data;
} dr_carrier_beat_t;

typedef struct {
  longint unsigned  cycle;
  logic             valid;
  logic [1:0][31:0] data;
} dr_dac_sample_t;

class dr_axil_item;
  bit                     write;
  bit              [17:0] addr;
  bit              [31:0] data;
  bit              [ 3:0] strb         = 4'hf;
  bit              [ 1:0] resp;
  bit                     done;
  bit                     aborted;
  bit                     addr_sent;
  bit                     data_sent;
  longint unsigned        issue_cycle;
  longint unsigned        addr_cycle;
  longint unsigned        data_cycle;
  longint unsigned        bvalid_cycle;
  longint unsigned        resp_cycle;
endclass

class dr_listener;
  // Accepted carrier beat, cycle of the handshake edge
  virtual function void carrier_beat(dr_carrier_beat_t beat);
  endfunction

  // DAC port of a path sampled at an edge
  virtual function void dac_sample(int path, dr_dac_sample_t sample);
  endfunction

  // Cycle in which the block sees a strobe, one after the port
  virtual function void frame_strobe(longint unsigned cycle);
  endfunction

  // rst_n seen low or high again at an edge
  virtual function void reset(bit asserted, longint unsigned cycle);
  endfunction

  // Write whose address and data have both been taken, at that edge
  virtual function void axil_write_accepted(dr_axil_item item);
  endfunction

  // Completed AXI4-Lite transfer, including aborted ones
  virtual function void axil_done(dr_axil_item item);
  endfunction
endclass
