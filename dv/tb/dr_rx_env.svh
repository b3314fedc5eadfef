// Receive side of the environment: ADC models, stream sinks and the monitor
class dr_rx_env;
  dr_env         env;
  int            paths;
  int            carriers;

  dr_adc_model   adcs     [$];
  dr_rx_sink     sinks    [$] [$];
  dr_rx_monitor  monitor;
  dr_rx_coverage coverage;

  function new(dr_env env);
    this.env = env;
    paths = env.paths;
    carriers = env.carriers;
    monitor = new(env.sys, carriers);
    coverage = new();
    for (int p = 0; p < paths; p++) begin
      dr_adc_model adc;
      dr_rx_sink   row [$];
      adc = new(adc_vifs[p], dac_vifs[p], p);
      adcs.push_back(adc);
      monitor.adc_vifs.push_back(adc_vifs[p]);
      for (int c = 0; c < carriers; c++) begin
        dr_rx_sink sink = new(rx_vifs[p*carriers+c], p, c);
        row.push_back(sink);
        monitor.stream_vifs.push_back(rx_vifs[p*carriers+c]);
      end
      sinks.push_back(row);
    end
  endfunction

  // A receive listener also hears the strobes, resets and register writes
  function void add_listener(dr_rx_listener listener);
    monitor.listeners.push_back(listener);
    env.add_listener(listener);
  endfunction

  task start();
    fork
      monitor.run();
    join_none
    foreach (adcs[p]) begin
      automatic dr_adc_model adc = adcs[p];
      fork
        adc.run();
      join_none
    end
    foreach (sinks[p, c]) begin
      automatic dr_rx_sink sink = sinks[p][c];
      fork
        sink.run();
      join_none
    end
  endtask

  // Every sink paced by its own draw
  function void draw_sinks(int unsigned ready_low = 50, int unsigned ready_high = 100);
    foreach (sinks[p, c]) sinks[p][c].draw(ready_low, ready_high);
  endfunction
endclass
