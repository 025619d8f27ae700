// =============================================================================
// tb_sq_pkg.sv : store queue and forwarding unit testbench classes
// =============================================================================

package tb_sq_pkg;

  import hw_lsu_pkg::*;
  import tb_pkg::tb_cycle;
  import tb_pkg::tb_errors;
  import tb_pkg::tb_error;
  import tb_pkg::tb_info;
  import tb_pkg::tb_bytes;

  // ===========================================================================
  // Port bundles
  // ===========================================================================

  // Inputs of hw_lsu_sq and hw_lsu_fwd, except the S0 read pointer, which the
  // top muxes from the SQ replay as the store pipe does
  typedef struct packed {
    disp_alloc_t [DISP_WIDTH-1:0] alloc;
    ssp_d1_t [DISP_WIDTH-1:0]     ssp_d1;
    rob_id_t                      rob_head_id;
    logic [1:0]                   retire_cnt;
    logic                         flush_valid;
    rob_id_t                      flush_rob_id;
    logic [ST_PIPES-1:0]          st_issue_valid;
    sq_ptr_t [ST_PIPES-1:0]       st_issue_ptr;
    st_s1_t [ST_PIPES-1:0]        s1;
    sq_replay_t [ST_PIPES-1:0]    s3;
    logic [ST_PIPES-1:0]          data_valid;
    st_data_t [ST_PIPES-1:0]      data;
    logic                         dtlb_refill;
    logic [CSB_INSERT_W-1:0]      csb_accept;
    logic                         head_done;
    pred_mode_e                   mode;
    fwd_req_t [LD_PIPES-1:0]      fwd_req;
    ld_l2_t [LD_PIPES-1:0]        l2;
    csb_result_t [LD_PIPES-1:0]   csb_result;
  } tb_sq_drive_t;

  typedef struct packed {
    sq_ptr_t                        tail;
    sq_ptr_t                        head;
    sq_cnt_t                        free;
    sq_cnt_t                        count;
    st_replay_t [ST_PIPES-1:0]      replay;
    logic [ST_PIPES-1:0]            issue_ready;
    sq_rd_t [ST_PIPES-1:0]          rd;
    sq_view_t [SQ_DEPTH-1:0]        view;
    logic [CMPL_PORTS-1:0]          cmpl_valid;
    rob_id_t [CMPL_PORTS-1:0]       cmpl_rob_id;
    csb_insert_t [CSB_INSERT_W-1:0] csb_insert;
    sq_head_t                       head_view;
    logic                           committed_empty;
    logic [LD_PIPES-1:0]            l2_wait;
    logic [LD_PIPES-1:0]            false_wait;
    fwd_result_t [LD_PIPES-1:0]     result;
  } tb_sq_sample_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Written here rather than taken from the design package so that expected
  // values never share code with the design.

  // Bytes of the first doubleword
  function automatic byte_mask_t tb_mask(logic [2:0] ofs, mem_size_e size);
    logic [15:0] wide;
    wide = 16'((1 << tb_bytes(size)) - 1) << ofs;
    return wide[7:0];
  endfunction

  function automatic bit tb_crosses(logic [2:0] ofs, mem_size_e size);
    return int'(ofs) + int'(tb_bytes(size)) > 8;
  endfunction

  // A naturally aligned access has one of these masks
  function automatic bit tb_natural(byte_mask_t mask);
    case (mask)
      8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80: return 1'b1;
      8'h03, 8'h0c, 8'h30, 8'hc0:                             return 1'b1;
      8'h0f, 8'hf0, 8'hff:                                    return 1'b1;
      default:                                                return 1'b0;
    endcase
  endfunction

  // Register value placed at its bytes in the doubleword
  function automatic xdata_t tb_place(xdata_t value, logic [2:0] ofs);
    return value << (8 * int'(ofs));
  endfunction

  function automatic bit tb_bytes_equal(xdata_t a, xdata_t b, byte_mask_t mask);
    for (int i = 0; i < 8; i++) begin
      if (mask[i] && a[8*i+:8] != b[8*i+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic sq_ptr_t tb_ptr_add(sq_ptr_t ptr, int n);
    int idx;
    idx = int'(ptr.idx) + n;
    while (idx >= int'(SQ_DEPTH)) begin
      idx -= SQ_DEPTH;
      ptr.wrap = ~ptr.wrap;
    end
    while (idx < 0) begin
      idx += SQ_DEPTH;
      ptr.wrap = ~ptr.wrap;
    end
    ptr.idx = sq_idx_t'(idx);
    return ptr;
  endfunction

  function automatic int tb_age(sq_ptr_t ptr, sq_ptr_t head);
    int distance;
    distance = int'(ptr.idx) - int'(head.idx);
    if (ptr.wrap != head.wrap) distance += SQ_DEPTH;
    return distance;
  endfunction

  function automatic bit tb_rob_killed(rob_id_t id, rob_id_t flush_id, rob_id_t head);
    rob_id_t id_age;
    rob_id_t flush_age;
    id_age    = id - head;
    flush_age = flush_id - head;
    return id_age >= flush_age;
  endfunction

  function automatic string tb_ptr_str(sq_ptr_t ptr);
    return $sformatf("%0d.%0d", ptr.wrap, ptr.idx);
  endfunction

  `include "tb_random.svh"
  `include "tb_sq_op.svh"
  `include "tb_sq_model.svh"
  `include "tb_sq_csb.svh"
  `include "tb_sq_env.svh"
  `include "tb_sq_tests.svh"

endpackage
