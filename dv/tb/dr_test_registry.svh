// Tests selected by +TEST=<name>

typedef class dr_test_base;

virtual class dr_test_creator_base;
  pure virtual function dr_test_base create();
endclass

class dr_test_creator #(
    type T = dr_test_base
) extends dr_test_creator_base;
  virtual function dr_test_base create();
    T test = new();
    return test;
  endfunction
endclass

class dr_test_registry;
  static dr_test_creator_base creators[string];

  static function void add(string name, dr_test_creator_base creator);
    if (creators.exists(name)) $fatal(1, "test %s registered twice", name);
    creators[name] = creator;
  endfunction

  static function dr_test_base create(string name);
    if (!creators.exists(name)) return null;
    return creators[name].create();
  endfunction

  static function void list();
    foreach (creators[name]) $display("  %s", name);
  endfunction
endclass
