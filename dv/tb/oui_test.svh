// Test base class

virtual class oui_test;

  string name;

  function new(string name);
    this.name = name;
  endfunction

  // knobs and scenario, before the stream is built
  virtual function void configure(oui_env env);
  endfunction

  // actions while the stream plays
  virtual task body(oui_env env);
  endtask

  // checks of its own once the DUT has drained
  virtual task check(oui_env env);
  endtask

endclass
