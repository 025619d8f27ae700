// =============================================================================
// tb_csb_tests.svh : committed store buffer drain tests
// =============================================================================

class tb_csb_tests extends tb_review_tests;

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
