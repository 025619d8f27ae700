// =============================================================================
// tb_lq_split_tests.svh : split loads against RVWMO marked loads
// =============================================================================

class tb_lq_split_tests extends tb_review_tests;

  function new(tb_test_base host);
    super.new(host);
  endfunction

  virtual function bit handles(string test);
    return test == "split_load_marks";
  endfunction

  virtual task automatic run_named(string test);
    case (test)
      "split_load_marks": split_load_marks();
      default:            tb_error($sformatf("unknown test '%s'", test));
    endcase
  endtask

  // Split load S waits behind a missing head load. A younger load Y of the
  // doubleword of S's second half reads the old value and is marked by
  // another hart's write, and S then reads the new bytes at the ROB head.
  task automatic split_load_marks();
    int     head_prog [3];
    int     split_prog[3];
    int     load_prog [3];
    vaddr_t x         [3];
    vaddr_t h         [3];
    directed_cfg();
    build_env();
    env.prog.map_data_pages(env.pt, 3, 0);
    for (int r = 0; r < 3; r++) begin
      h[r]          = env.prog.page_va(2) + vaddr_t'(r * 64);
      x[r]          = env.prog.page_va(1) + vaddr_t'(r * 64 + 16);
      head_prog[r]  = add_load(h[r]);
      split_prog[r] = add_load(x[r] - 64'd4);
      load_prog[r]  = add_load(x[r]);
    end
    start();

    for (int r = 0; r < 3 && !too_many_errors(); r++) begin
      tb_review_watch split;
      tb_review_watch ld;
      xdata_t         old_value;
      xdata_t         new_value;
      make_absent(h[r]);
      cfg.fill_min     = 400;
      cfg.fill_max     = 400;
      split            = watch(split_prog[r]);
      ld               = watch(load_prog[r]);
      env.disp.stop_at = load_prog[r] + 1;
      wait_fill_owed(head_prog[r], "head load");
      for (int i = 0; i < 80 && !ld.written; i++) tick();
      if (!ld.written) tb_error("younger load did not write back ahead of the split load");

      // The new value differs from the old one in every byte
      old_value = memory_dword(x[r]);
      new_value = ~old_value;
      external_write(x[r], new_value);
      ticks(3 + r);
      cfg.fill_min = 4;
      cfg.fill_max = 4;
      set_fill_ready(lq_of(head_prog[r]), tb_cycle + 2);
      finish_round("split load behind a head miss", 800);
      if (!retired_ok(split, "split load") || !retired_ok(ld, "younger load")) continue;

      // Bytes 4 to 7 of S are bytes 0 to 3 of the doubleword at x
      if (split.value[63:32] == new_value[31:0] && ld.value == old_value) begin
        tb_error($sformatf(
                 "split load returned the new bytes %h and the younger load the old value %h",
                 split.value[63:32],
                 ld.value
                 ));
      end
    end
    finish_program();
  endtask

endclass
