// Actuator branch structure: enables and the delays m_k and l_k
class dr_rand_dpd extends dr_rand_item;
  rand bit [ 7:0] branches;
  rand bit [31:0] sample_delays;
  rand bit [31:0] bin_delays;

  function new(string name = "dpd");
    super.new(name);
  endfunction

  virtual function string convert2string();
    return $sformatf("%s branches 0x%02h, sample delays 0x%08h, bin delays 0x%08h", name, branches,
                     sample_delays, bin_delays);
  endfunction
endclass
