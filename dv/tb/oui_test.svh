// Test base class

virtual class oui_test;

  string name;

  function new(string name);
    this.name = name;
  endfunction

  // set knobs and build the scenario
  virtual function void configure(oui_env env);
  endfunction

  // act while the stream plays
  virtual task body(oui_env env);
  endtask

  // check once the DUT has drained
  virtual task check(oui_env env);
  endtask

endclass
