// Base of the constrained-random configuration classes
virtual class dr_rand_item;
  string name;

  function new(string name);
    this.name = name;
  endfunction

  pure virtual function string convert2string();

  function void print();
    dr_report::info(convert2string());
  endfunction

  // Fails the test on a randomize() that found no solution. The object keeps
  // its previous values then, so the run must not go on with them.
  function void require(int randomized, string when = "");
    if (randomized == 1) return;
    dr_report::error($sformatf("randomize() of %s found no solution%s", name,
                               when == "" ? "" : {" ", when}));
    dr_report::info({"values before the call: ", convert2string()});
    dr_report::finish();
  endfunction
endclass
