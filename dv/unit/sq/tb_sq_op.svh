// =============================================================================
// tb_sq_op.svh : one memory operation and one load search pass
// =============================================================================

typedef enum {
  KIND_LOAD,
  KIND_STORE,
  KIND_AMO
} tb_kind_e;

class tb_sq_op;

  int unsigned id;
  tb_kind_e    kind;
  rob_id_t     rob_id;
  mem_size_e   size;
  vpn_t        vpn;
  ppn_t        ppn;
  page_ofs_t   offset;
  xdata_t      data;
  ssit_idx_t   ssit_idx;
  lq_ptr_t     lq_tail;

  // DTLB behavior
  int unsigned misses;
  bit          fault;
  exc_cause_e  cause;

  // Store state
  sq_ptr_t     sq_ptr;
  bit          pred_valid;
  sq_ptr_t     pred_sq;
  tb_sq_op     pred_op;
  longint      d0_cycle          = -1;
  bit          issued;
  bit          addr_done;
  bit          data_sent;
  bit          completed;
  bit          head_done;
  bit          committed;
  int unsigned drains;
  bit          left;
  bit          killed;
  longint      killed_cycle;
  bit          lost;
  longint      head_since        = -1;

  // Load state
  sq_ptr_t     sq_tail;
  bit          dep_valid;
  sq_ptr_t     dep_sq;
  bit          in_pipe;
  bit          done;
  int unsigned passes;
  longint      next_issue;
  fwd_result_t results      [$];

  function bit is_store();
    return kind != KIND_LOAD;
  endfunction

  function bit split();
    return tb_crosses(offset[2:0], size);
  endfunction

  function byte_mask_t mask();
    return tb_mask(offset[2:0], size);
  endfunction

  function logic [DW_IN_PAGE_W-1:0] dw_idx();
    return offset[PAGE_OFS_W-1:DWORD_OFS_W];
  endfunction

  function xdata_t placed();
    return tb_place(data, offset[2:0]);
  endfunction

  function string describe();
    string text;
    text = $sformatf(
        "%s #%0d rob %0d ppn %h ofs %h size %0d",
        kind == KIND_LOAD ? "load" : (kind == KIND_AMO ? "amo" : "store"),
        id,
        rob_id,
        ppn,
        offset,
        tb_bytes(
            size
        )
    );
    if (is_store()) text = {text, " sq ", tb_ptr_str(sq_ptr)};
    else text = {text, " sq_tail ", tb_ptr_str(sq_tail)};
    return text;
  endfunction

endclass

// One pass of a load through search stages 1 and 2 and the L3 result
class tb_sq_pass;

  tb_sq_op     load;
  int unsigned pipe;
  longint      l1_cycle;
  bit          killed;
  bit          translated;

  // Stage 1, from the SQ state of the L1 cycle
  bit          unknown_addr;
  bit          split_valid;
  sq_ptr_t     split_ptr;
  bit          select_valid;
  sq_ptr_t     select_ptr;
  byte_mask_t  select_mask;
  tb_sq_op     select_op;

  // Stage 2
  bit          dep_wait;
  bit          l2_wait;
  csb_result_t csb;

  function new(tb_sq_op load, int unsigned pipe, longint l1_cycle);
    this.load     = load;
    this.pipe     = pipe;
    this.l1_cycle = l1_cycle;
    translated    = 1'b1;
  endfunction

endclass
