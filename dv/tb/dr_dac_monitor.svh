// Records the DAC port of every path at every edge
class dr_dac_monitor;
  virtual dr_dac_if vifs     [$];
  virtual dr_sys_if sys;
  dr_listener       listeners[$];

  // Optional record per path, kept only for paths marked in keep
  bit               keep     [$];
  dr_dac_sample_t   record   [$] [$];

  local int         dump_file[$];

  function new(virtual dr_sys_if sys);
    this.sys = sys;
  endfunction

  function void add_path(virtual dr_dac_if vif);
    dr_dac_sample_t empty[$];
    vifs.push_back(vif);
    keep.push_back(0);
    record.push_back(empty);
    dump_file.push_back(0);
  endfunction

  // Writes one line per valid cycle: cycle, then I and Q of lane 0 and lane 1
  function bit dump_open(int path, string file_name);
    dump_file[path] = $fopen(file_name, "w");
    return dump_file[path] != 0;
  endfunction

  function void dump_close(int path);
    if (dump_file[path] != 0) $fclose(dump_file[path]);
    dump_file[path] = 0;
  endfunction

  function void clear(int path);
    record[path].delete();
  endfunction

  local function void write_line(int file, dr_dac_sample_t sample);
    logic signed [15:0] codes[4];
    codes[0] = sample.data[0][15:0];
    codes[1] = sample.data[0][31:16];
    codes[2] = sample.data[1][15:0];
    codes[3] = sample.data[1][31:16];
    $fdisplay(file, "%0d %0d %0d %0d %0d", sample.cycle, codes[0], codes[1], codes[2], codes[3]);
  endfunction

  task run();
    forever begin
      @(posedge sys.clk);
      foreach (vifs[path]) begin
        dr_dac_sample_t sample;
        sample.cycle = sys.cycle;
        sample.valid = vifs[path].valid;
        sample.data  = vifs[path].data;
        if (keep[path]) record[path].push_back(sample);
        if (dump_file[path] != 0 && sample.valid === 1'b1) write_line(dump_file[path], sample);
        foreach (listeners[j]) listeners[j].dac_sample(path, sample);
      end
    end
  endtask
endclass
