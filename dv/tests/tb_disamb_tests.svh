// =============================================================================
// tb_disamb_tests.svh : disambiguation, store sets and violation tests
// =============================================================================

class tb_disamb_tests extends tb_review_tests;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    case (test)
      default: return 0;
    endcase
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      default: tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

endclass
