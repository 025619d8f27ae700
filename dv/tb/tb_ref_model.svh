// =============================================================================
// tb_ref_model.svh : architectural memory and expected results at retirement
// =============================================================================

class tb_ref_model;

  typedef struct {
    longint                  seq;
    longint                  cycle;
    logic [LINE_BYTES-1:0]   mask;
    logic [LINE_BYTES*8-1:0] data;
  } commit_t;

  tb_memory     mem;
  tb_page_table pt;
  mem_model_e   mem_model;
  logic         resv_valid;
  line_addr_t   resv_line;

  // Committed stores not yet seen in an L1D write, per line, in program order
  commit_t      unwritten       [line_addr_t][$];
  longint       commit_seq;
  int unsigned  order_checks;

  // Set when nothing in the test can take a reservation away
  bit           sc_must_succeed;

  int unsigned  loads_checked;
  int unsigned  stores_applied;
  int unsigned  sc_success;
  int unsigned  sc_failure;
  int unsigned  amos_checked;

  function new(tb_page_table pt);
    this.pt = pt;
    mem     = new();
    reset_state();
  endfunction

  function void reset_state();
    resv_valid = 1'b0;
    resv_line  = '0;
    unwritten.delete();
  endfunction

  // ===========================================================================
  // Expected exception
  // ===========================================================================

  static function bit is_store_like(mem_op_e op);
    return op == OP_STORE || op == OP_SC || op == OP_AMO;
  endfunction

  // A crossing access whose first page translates can still fault on its
  // second page, and then reports the first byte of that page as tval
  function bit expected_fault(tb_op_t o, output exc_cause_e cause, output vaddr_t tval);
    vaddr_t last;
    vaddr_t second;
    tval  = o.va;
    cause = EXC_LOAD_PAGE;
    if (o.op == OP_FENCE || o.op == OP_FENCE_I) return 0;
    if ((o.op == OP_LR || o.op == OP_SC || o.op == OP_AMO) && !tb_aligned(o.va, o.size)) begin
      cause = (o.op == OP_LR) ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
      return 1;
    end
    if (pt.fault(o.va, is_store_like(o.op), cause)) return 1;

    last = o.va + vaddr_t'(tb_bytes(o.size)) - 64'd1;
    if (last[VA_W-1:PAGE_OFS_W] == o.va[VA_W-1:PAGE_OFS_W]) return 0;
    second = {last[VA_W-1:PAGE_OFS_W], 12'h000};
    if (!pt.fault(second, is_store_like(o.op), cause)) return 0;
    tval = second;
    return 1;
  endfunction

  // ===========================================================================
  // Byte translation
  // ===========================================================================

  // Each byte goes through the page table on its own, so both pages of a
  // crossing access are read and written at their own physical addresses
  function xdata_t read_access(vaddr_t va, int unsigned size);
    xdata_t value;
    value = '0;
    for (int unsigned i = 0; i < size; i++) begin
      value[8*i+:8] = mem.read_byte(pt.translate(va + vaddr_t'(i)));
    end
    return value;
  endfunction

  function void write_access(vaddr_t va, xdata_t data, int unsigned size);
    for (int unsigned i = 0; i < size; i++) begin
      mem.write_byte(pt.translate(va + vaddr_t'(i)), data[8*i+:8]);
    end
  endfunction

  // ===========================================================================
  // Retirement
  // ===========================================================================

  function xdata_t amo_result(amo_op_e amo, xdata_t old, xdata_t operand, mem_size_e size);
    xdata_t a;
    xdata_t b;
    a = tb_extend(old, size, 1'b0);
    b = tb_extend(operand, size, 1'b0);
    case (amo)
      AMO_SWAP: return operand;
      AMO_ADD:  return old + operand;
      AMO_XOR:  return old ^ operand;
      AMO_AND:  return old & operand;
      AMO_OR:   return old | operand;
      AMO_MIN:  return ($signed(a) < $signed(b)) ? old : operand;
      AMO_MAX:  return ($signed(a) > $signed(b)) ? old : operand;
      AMO_MINU: return (tb_extend(old, size, 1) < tb_extend(operand, size, 1)) ? old : operand;
      AMO_MAXU: return (tb_extend(old, size, 1) > tb_extend(operand, size, 1)) ? old : operand;
      default: begin
        tb_error($sformatf("AMO function %0d is not defined", amo));
        return old;
      end
    endcase
  endfunction

  function void check_value(tb_rob_entry_t e, xdata_t expected, string what);
    if (e.wb_data !== expected) begin
      tb_error($sformatf(
               "%s rob %0d prog %0d va %h size %0d: written back %h, expected %h",
               what,
               e.rob_id,
               e.prog_idx,
               e.op.va,
               tb_bytes(
                   e.op.size
               ),
               e.wb_data,
               expected
               ));
    end
  endfunction

  function void retire(tb_rob_entry_t e);
    paddr_t      pa;
    int unsigned size;
    exc_cause_e  cause;
    vaddr_t      tval;
    xdata_t      old;

    if (expected_fault(e.op, cause, tval)) begin
      tb_error($sformatf(
               "rob %0d prog %0d va %h retired without its exception %0d",
               e.rob_id,
               e.prog_idx,
               e.op.va,
               cause
               ));
      return;
    end
    pa   = pt.translate(e.op.va);
    size = tb_bytes(e.op.size);

    case (e.op.op)
      OP_LOAD: begin
        check_value(e, tb_extend(read_access(e.op.va, size), e.op.size, e.op.is_unsigned), "load");
        loads_checked++;
      end
      OP_LR: begin
        check_value(e, tb_extend(mem.read_value(pa, size), e.op.size, 1'b0), "LR");
        resv_valid = 1'b1;
        resv_line  = pa[PA_W-1:LINE_OFS_W];
        loads_checked++;
      end
      OP_STORE: begin
        write_access(e.op.va, e.op.data, size);
        commit_store(e.op.va, e.op.data, size);
        stores_applied++;
      end
      OP_SC: begin
        bit reserved;
        reserved = resv_valid && resv_line == pa[PA_W-1:LINE_OFS_W];
        if (e.wb_data == 64'd0) begin
          if (!reserved) begin
            tb_error($sformatf(
                     "SC rob %0d prog %0d va %h succeeded without a reservation",
                     e.rob_id,
                     e.prog_idx,
                     e.op.va
                     ));
          end
          mem.write_value(pa, e.op.data, size);
          sc_success++;
        end else if (e.wb_data == 64'd1) begin
          if (reserved && sc_must_succeed) begin
            tb_error($sformatf(
                     "SC rob %0d prog %0d va %h failed with its reservation held",
                     e.rob_id,
                     e.prog_idx,
                     e.op.va
                     ));
          end
          sc_failure++;
        end else begin
          tb_error($sformatf("SC rob %0d result %h is neither 0 nor 1", e.rob_id, e.wb_data));
        end
        resv_valid = 1'b0;
      end
      OP_AMO: begin
        old = mem.read_value(pa, size);
        check_value(e, tb_extend(old, e.op.size, 1'b0), "AMO");
        mem.write_value(pa, amo_result(e.op.amo, old, e.op.data, e.op.size), size);
        amos_checked++;
      end
      default: ;
    endcase
  endfunction

  // A flush that kills the ROB head operation takes the reservation away
  function void head_flushed();
    resv_valid = 1'b0;
  endfunction

  // ===========================================================================
  // Store visibility order
  // ===========================================================================

  // A store opens one record per line it touches, and the halves of a
  // crossing store share its sequence number
  function void commit_store(vaddr_t va, xdata_t data, int unsigned size);
    line_addr_t previous;
    previous = '0;
    for (int unsigned i = 0; i < size; i++) begin
      paddr_t     byte_pa;
      line_addr_t line;
      commit_t    c;
      byte_pa = pt.translate(va + vaddr_t'(i));
      line    = byte_pa[PA_W-1:LINE_OFS_W];
      if (i == 0 || line != previous) begin
        c.seq   = commit_seq;
        c.cycle = tb_cycle;
        c.mask  = '0;
        c.data  = '0;
        unwritten[line].push_back(c);
      end
      unwritten[line][$].mask[byte_pa[LINE_OFS_W-1:0]]      = 1'b1;
      unwritten[line][$].data[8*byte_pa[LINE_OFS_W-1:0]+:8] = data[8*i+:8];
      previous = line;
    end
    if (tb_trace) begin
      $display("TRACE %0d: commit %0d va %h pa %h size %0d", tb_cycle, commit_seq, va,
               pt.translate(va), size);
    end
    commit_seq++;
  endfunction

  function longint oldest_unwritten(line_addr_t skip, output line_addr_t oldest_line);
    longint oldest;
    oldest      = -1;
    oldest_line = '0;
    foreach (unwritten[line]) begin
      if (line == skip || unwritten[line].size() == 0) continue;
      if (oldest < 0 || unwritten[line][0].seq < oldest) begin
        oldest      = unwritten[line][0].seq;
        oldest_line = line;
      end
    end
    return oldest;
  endfunction

  // An L1D write must carry the oldest unwritten committed stores of its
  // line, merged, and under RVTSO also the oldest of all lines. Equal data can
  // make several prefixes match, so the longest one that keeps the order is
  // taken. A store retired in or after the cycle in which the write was
  // accepted cannot be in it and ends the prefix, because with equal data it
  // would be taken for written. A write that leaves the line as it was is
  // accepted, because a merged store can make a later entry of the same line
  // redundant.
  function void check_write(line_addr_t line, logic [LINE_BYTES-1:0] mask,
                            logic [LINE_BYTES*8-1:0] data, tb_memory current, longint accepted);
    logic       [  LINE_BYTES-1:0] union_mask;
    logic       [LINE_BYTES*8-1:0] merged;
    int                            match;
    int                            ordered_match;
    bit                            redundant;
    longint                        other;
    line_addr_t                    other_line;

    order_checks++;
    match         = -1;
    ordered_match = -1;
    union_mask    = '0;
    merged        = '0;
    other         = (mem_model == MM_RVTSO) ? oldest_unwritten(line, other_line) : -1;
    if (unwritten.exists(line)) begin
      foreach (unwritten[line][k]) begin
        if (unwritten[line][k].cycle >= accepted) break;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (unwritten[line][k].mask[b]) merged[8*b+:8] = unwritten[line][k].data[8*b+:8];
        end
        union_mask = union_mask | unwritten[line][k].mask;
        if (union_mask == mask && (merged & byte_bits(mask)) == (data & byte_bits(mask))) begin
          match = k;
          // The two halves of a store that crosses a line share one number
          if (other < 0 || unwritten[line][k].seq <= other) ordered_match = k;
        end
      end
    end

    if (tb_trace)
      $display("TRACE %0d: write line %h mask %h matches %0d", tb_cycle, line, mask, match);
    if (match < 0) begin
      redundant = 1'b1;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (mask[b] && current.read_byte({line, 6'(b)}) != data[8*b+:8]) redundant = 1'b0;
      end
      if (!redundant) begin
        tb_error($sformatf(
                 "L1D write to line %h mask %h is not the oldest committed stores of the line",
                 line,
                 mask
                 ));
      end
      return;
    end

    if (ordered_match < 0) begin
      tb_error($sformatf(
               "RVTSO: L1D write to line %h mask %h carries committed store %0d (first %0d) ahead of store %0d to line %h",
               line,
               mask,
               unwritten[line][match].seq,
               unwritten[line][0].seq,
               other,
               other_line
               ));
    end else begin
      match = ordered_match;
    end
    for (int k = 0; k <= match; k++) void'(unwritten[line].pop_front());
    if (unwritten[line].size() == 0) unwritten.delete(line);
  endfunction

  static function logic [LINE_BYTES*8-1:0] byte_bits(logic [LINE_BYTES-1:0] mask);
    logic [LINE_BYTES*8-1:0] bits;
    for (int b = 0; b < LINE_BYTES; b++) bits[8*b+:8] = {8{mask[b]}};
    return bits;
  endfunction

  // ===========================================================================
  // Memory image
  // ===========================================================================

  // Compare every byte that either side has written
  function int unsigned compare_image(tb_memory other, string when);
    int unsigned mismatches;
    mismatches = 0;
    foreach (mem.bytes[pa]) begin
      if (other.read_byte(pa) !== mem.bytes[pa]) begin
        mismatches++;
        if (mismatches <= 4) begin
          tb_error(
              $sformatf(
              "%s: memory byte %h is %h, expected %h", when, pa, other.read_byte(pa), mem.bytes[pa]
              ));
        end
      end
    end
    foreach (other.bytes[pa]) begin
      if (!mem.bytes.exists(pa) && other.bytes[pa] !== tb_init_byte(pa)) begin
        mismatches++;
        if (mismatches <= 4) begin
          tb_error(
              $sformatf(
              "%s: memory byte %h is %h, expected %h", when, pa, other.bytes[pa], tb_init_byte(pa)
              ));
        end
      end
    end
    if (mismatches > 4) tb_error($sformatf("%s: %0d memory bytes differ", when, mismatches));
    return mismatches;
  endfunction

endclass
