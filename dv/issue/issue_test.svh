// Test base class and registry

typedef class issue_env;

class issue_test;
  string name;

  // Change knobs after they are randomized
  virtual function void configure(issue_env env);
  endfunction

  // Stimulus thread
  virtual task run(issue_env env);
    env.wait_idle();
  endtask

  // Override any input after the models have driven it
  virtual function void drive(issue_env env, ref issue_in_t in);
  endfunction

  // Extra checks and figures each cycle
  virtual function void observe(issue_env env, issue_in_t in, issue_out_t out);
  endfunction

  // Extra verdict at the end
  virtual function void final_check(issue_env env);
  endfunction
endclass

class issue_test_registry;
  static issue_test tests[string];

  static function bit add(string name, issue_test test);
    test.name = name;
    tests[name] = test;
    return 1'b1;
  endfunction

  static function issue_test get(string name);
    if (!tests.exists(name)) return null;
    return tests[name];
  endfunction
endclass

// Registers a test class under a +TEST name
`define issue_register_test(CLASS, NAME) \
  static bit m_registered = issue_test_registry::add(NAME, CLASS::m_make()); \
  static function issue_test m_make(); \
    CLASS test = new(); \
    return test; \
  endfunction
