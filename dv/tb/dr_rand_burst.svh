// A CFR peak burst on one carrier: a group of impulses below the first
// threshold, then a louder group above it
class dr_rand_burst extends dr_rand_item;
  rand int unsigned peaks;
  rand int unsigned spacing;
  rand int unsigned offset;
  rand int unsigned low_percent;
  rand int unsigned high_percent;

  // Counts and distances in carrier samples, levels in percent of the first
  // threshold at the composite peak
  constraint c_groups {
    peaks inside {[1 : 12]};
    spacing inside {[2 : 32]};
    offset >= peaks * spacing;
    offset <= 256;
  }

  constraint c_levels {
    low_percent inside {[20 : 95]};
    high_percent inside {[105 : 200]};
  }

  function new(string name = "burst");
    super.new(name);
  endfunction

  virtual function string convert2string();
    return $sformatf(
        "%s: %0d impulses per group %0d samples apart, second group %0d samples later, levels %0d and %0d percent",
        name, peaks, spacing, offset, low_percent, high_percent);
  endfunction
endclass
