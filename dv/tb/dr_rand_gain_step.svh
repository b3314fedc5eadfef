// A TX_GAIN step on one path and the G_ref that the loop holds before it
class dr_rand_gain_step extends dr_rand_item;
  rand bit          [15:0] tx_gain;
  rand int unsigned        ref_gain_ppm;

  // A zero gain clears G_ref instead of rescaling it, so a test that wants
  // that case turns this constraint off
  constraint c_gain {tx_gain != 0;}

  constraint c_ref_gain {ref_gain_ppm inside {[250_000 : 4_000_000]};}

  function new(string name = "gain_step");
    super.new(name);
  endfunction

  function real ref_gain();
    return real'(ref_gain_ppm) / 1.0e6;
  endfunction

  virtual function string convert2string();
    return $sformatf("%s gain 0x%04h G_ref %g", name, tx_gain, ref_gain());
  endfunction
endclass
