// =============================================================================
// tb_sq_csb.svh : committed store buffer stand-in and its search
// =============================================================================

class tb_csb_entry;

  bit                            valid;
  bit                            sent;
  longint                        seq;
  line_addr_t                    line;
  logic       [LINE_BYTES*8-1:0] data;
  logic       [  LINE_BYTES-1:0] mask;
  longint                        done_cycle;
  longint                        freed_cycle;

  function xdata_t dword(logic [2:0] dw_in_line);
    return data[64*int'(dw_in_line)+:64];
  endfunction

  function byte_mask_t dword_mask(logic [2:0] dw_in_line);
    return mask[8*int'(dw_in_line)+:8];
  endfunction

endclass

class tb_sq_csb;

  tb_csb_entry entry     [CSB_DEPTH];
  mem_model_e  mem_model;
  tb_random    rng;
  longint      seq;
  int unsigned send_pct;
  bit          stall;

  function new(mem_model_e mem_model, tb_random rng);
    this.mem_model = mem_model;
    this.rng       = rng;
    for (int i = 0; i < CSB_DEPTH; i++) entry[i] = new();
    send_pct = 60;
    reset();
  endfunction

  function void reset();
    for (int i = 0; i < CSB_DEPTH; i++) begin
      entry[i].valid       = 1'b0;
      entry[i].freed_cycle = -100;
    end
    seq   = 0;
    stall = 1'b0;
  endfunction

  // A freed entry is kept out of allocation for two cycles
  function bit allocatable(int i);
    return !entry[i].valid && tb_cycle - entry[i].freed_cycle > 2;
  endfunction

  function int room();
    int n;
    n = 0;
    for (int i = 0; i < CSB_DEPTH; i++) n += int'(allocatable(i));
    return n;
  endfunction

  function bit empty();
    for (int i = 0; i < CSB_DEPTH; i++) if (entry[i].valid) return 1'b0;
    return 1'b1;
  endfunction

  function int youngest();
    int best;
    best = -1;
    for (int i = 0; i < CSB_DEPTH; i++) begin
      if (entry[i].valid && (best < 0 || entry[i].seq > entry[best].seq)) best = i;
    end
    return best;
  endfunction

  // ===========================================================================
  // Insert, merge and drain
  // ===========================================================================

  function void insert(csb_insert_t ins);
    int target;
    int young;
    target = -1;
    if (mem_model == MM_RVWMO) begin
      for (int i = 0; i < CSB_DEPTH; i++) begin
        if (entry[i].valid && !entry[i].sent && entry[i].line == ins.line) target = i;
      end
    end else begin
      young = youngest();
      if (young >= 0 && !entry[young].sent && entry[young].line == ins.line) target = young;
    end
    if (target < 0) begin
      for (int i = 0; i < CSB_DEPTH && target < 0; i++) if (allocatable(i)) target = i;
      if (target < 0) begin
        tb_error("CSB stand-in overflow: the SQ inserted without an accept");
        return;
      end
      entry[target].valid = 1'b1;
      entry[target].sent  = 1'b0;
      entry[target].seq   = seq++;
      entry[target].line  = ins.line;
      entry[target].mask  = '0;
      entry[target].data  = '0;
    end
    for (int b = 0; b < 8; b++) begin
      if (ins.mask[b]) begin
        entry[target].mask[8*int'(ins.dw_in_line)+b]       = 1'b1;
        entry[target].data[64*int'(ins.dw_in_line)+8*b+:8] = ins.data[8*b+:8];
      end
    end
  endfunction

  // Send the oldest unsent entry now and then, and free entries at their done
  function void step();
    int oldest;
    for (int i = 0; i < CSB_DEPTH; i++) begin
      if (entry[i].valid && entry[i].sent && entry[i].done_cycle <= tb_cycle) begin
        entry[i].valid       = 1'b0;
        entry[i].freed_cycle = tb_cycle;
      end
    end
    if (stall || !rng.chance(send_pct)) return;
    oldest = -1;
    for (int i = 0; i < CSB_DEPTH; i++) begin
      if (entry[i].valid && !entry[i].sent && (oldest < 0 || entry[i].seq < entry[oldest].seq)) begin
        oldest = i;
      end
    end
    if (oldest < 0) return;
    entry[oldest].sent       = 1'b1;
    entry[oldest].done_cycle = tb_cycle + longint'(rng.range(1, 6));
  endfunction

  // ===========================================================================
  // Two-stage search
  // ===========================================================================

  // Stage 1 compares the line within the page and the bytes
  function void search1(tb_sq_op load, output bit hits[CSB_DEPTH]);
    for (int i = 0; i < CSB_DEPTH; i++) begin
      hits[i] = entry[i].valid
             && entry[i].line[PAGE_OFS_W-LINE_OFS_W-1:0] == load.offset[PAGE_OFS_W-1:LINE_OFS_W]
             && (entry[i].dword_mask(load.offset[5:3]) & load.mask()) != '0;
    end
  endfunction

  // Stage 2 compares the page and picks the youngest, an entry freed since
  // stage 1 staying in the match
  function csb_result_t search2(tb_sq_op load, bit hits[CSB_DEPTH]);
    csb_result_t result;
    int          best;
    best = -1;
    for (int i = 0; i < CSB_DEPTH; i++) begin
      if (hits[i] && entry[i].line[LINE_ADDR_W-1:PAGE_OFS_W-LINE_OFS_W] == load.ppn
          && (best < 0 || entry[i].seq > entry[best].seq)) begin
        best = i;
      end
    end
    result = '0;
    if (best >= 0) begin
      result.hit    = 1'b1;
      result.covers = (load.mask() & ~entry[best].dword_mask(load.offset[5:3])) == '0;
      result.idx    = csb_idx_t'(best);
      result.data   = entry[best].dword(load.offset[5:3]);
    end
    return result;
  endfunction

endclass
