// Test base class and registry

typedef class avc_env;

class avc_test;
  string name;

  // Change knobs after they are randomized
  virtual function void configure(avc_env env);
  endfunction

  // Stimulus thread; the default sends the random stream
  virtual task run(avc_env env);
    env.run_random();
  endtask

  // Override any input after the models have driven it
  virtual function void drive(avc_env env, ref avc_in_t in);
  endfunction

  // Extra checks after the reference model
  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
  endfunction

  // Extra verdict at the end, after the drain
  virtual function void final_check(avc_env env);
  endfunction
endclass

class avc_test_registry;
  static avc_test tests[string];

  static function bit add(string name, avc_test test);
    test.name = name;
    tests[name] = test;
    return 1'b1;
  endfunction

  static function avc_test get(string name);
    if (!tests.exists(name)) return null;
    return tests[name];
  endfunction
endclass

// Registers a test class under a +TEST name
`define avc_register_test(CLASS, NAME) \
  static bit m_registered = avc_test_registry::add(NAME, CLASS::m_make()); \
  static function avc_test m_make(); \
    CLASS test = new(); \
    return test; \
  endfunction
