// Output stage settings: meter window, gains and the CFR half windows
class dr_rand_txout extends dr_rand_item;
  rand bit          [ 3:0] meter_log2;
  rand bit          [15:0] tx_gain;
  rand bit          [15:0] backoff_gain;
  rand bit                 dpd_enable;
  rand int unsigned        half_window [DR_CFR_STAGES];

  // METER_CFG is four bits wide, and windows past 16 blocks act as 16
  constraint c_meter {meter_log2 inside {[0 : 15]};}

  // The 6-bit CFR*_CFG field, which also holds values outside 16 to 32
  constraint c_half_window {foreach (half_window[s]) half_window[s] inside {[0 : 63]};}

  function new(string name = "txout");
    super.new(name);
  endfunction

  virtual function string convert2string();
    return $sformatf("%s meter_log2 %0d gain 0x%04h backoff 0x%04h dpd %0b half windows %0d %0d",
                     name, meter_log2, tx_gain, backoff_gain, dpd_enable, half_window[0],
                     half_window[1]);
  endfunction
endclass
