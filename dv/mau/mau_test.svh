// Test base class and registry

typedef class mau_env;

class mau_test;
  string name;

  // Change knobs after they are randomized
  virtual function void configure(mau_env env);
  endfunction

  // Stimulus thread
  virtual task run(mau_env env);
    env.wait_idle();
  endtask

  // Override any input after the models have driven it
  virtual function void drive(mau_env env, ref mau_in_t in);
  endfunction

  // Extra checks and figures each cycle
  virtual function void observe(mau_env env, mau_in_t in, mau_out_t out);
  endfunction

  // Extra verdict at the end
  virtual function void final_check(mau_env env);
  endfunction
endclass

class mau_test_registry;
  static mau_test tests[string];

  static function bit add(string name, mau_test test);
    test.name = name;
    tests[name] = test;
    return 1'b1;
  endfunction

  static function mau_test get(string name);
    if (!tests.exists(name)) return null;
    return tests[name];
  endfunction
endclass

// Registers a test class under a +TEST name
`define mau_register_test(CLASS, NAME) \
  static bit m_registered = mau_test_registry::add(NAME, CLASS::m_make()); \
  static function mau_test m_make(); \
    CLASS test = new(); \
    return test; \
  endfunction
