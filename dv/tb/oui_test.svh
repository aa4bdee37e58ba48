// Test base class

virtual class oui_test;

  string name;

  function new(string name);
    this.name = name;
  endfunction

  // build the scenario
  virtual function void configure(oui_env env);
  endfunction

  // act during the stream
  virtual task body(oui_env env);
  endtask

  // check after the drain
  virtual task check(oui_env env);
  endtask

endclass
