// =============================================================================
// tb_program.svh : program order of memory operations and its generators
// =============================================================================

class tb_program;

  tb_op_t      ops         [$];
  vaddr_t      hot_lines   [$];
  vpn_t        fault_pages [$];
  tb_random    rng;
  vaddr_t      pc_base;
  int unsigned loop_length;

  // Store-set trace: the store that each aliasing load reads, by program index
  int          alias_store [int];

  // Wrong-path and flush-cycle slots are taken from here before random ones
  tb_op_t      planted     [$];

  typedef enum int {
    ROLE_LOAD,
    ROLE_STORE,
    ROLE_BLOCKER,
    ROLE_ALIAS_STORE,
    ROLE_ALIAS_LOAD
  } role_e;

  // Lines used in every mapped page, so that pages alias on their offsets
  localparam int unsigned HotLineIdx[5] = '{0, 1, 7, 33, 63};
  localparam vpn_t VpnBase = 52'h0_0004_0123_4;
  localparam ppn_t PpnBase = 44'h0_0abc_0000;

  function new(tb_random rng);
    this.rng    = rng;
    pc_base     = 64'h0000_0000_8000_0000;
    loop_length = rng.range(24, 200);
  endfunction

  // ===========================================================================
  // Address space
  // ===========================================================================

  function vaddr_t page_va(int unsigned page);
    return {VpnBase + vpn_t'(page * 17), 12'h000};
  endfunction

  // Data pages with 4K aliases, and a synonym of page 0 as the last page
  function void map_data_pages(tb_page_table pt, int unsigned pages, bit synonym);
    hot_lines.delete();
    for (int unsigned p = 0; p < pages; p++) begin
      vaddr_t va;
      ppn_t   ppn;
      va  = page_va(p);
      ppn = PpnBase + ppn_t'(5 * p);
      if (synonym && p == pages - 1 && p != 0) ppn = PpnBase;
      pt.set_page(va[VA_W-1:PAGE_OFS_W], ppn);
      foreach (HotLineIdx[i]) hot_lines.push_back(va + vaddr_t'(HotLineIdx[i] * LINE_BYTES));
    end
  endfunction

  // Pages that fault until the trap handler repairs them
  function void map_fault_pages(tb_page_table pt);
    vaddr_t va;
    fault_pages.delete();
    va = page_va(40);
    pt.set_page(va[VA_W-1:PAGE_OFS_W], PpnBase + 44'd200, 0, 0, 0);
    fault_pages.push_back(va[VA_W-1:PAGE_OFS_W]);
    va = page_va(41);
    pt.set_page(va[VA_W-1:PAGE_OFS_W], PpnBase + 44'd201, 1, 0, 0);
    fault_pages.push_back(va[VA_W-1:PAGE_OFS_W]);
    va = page_va(42);
    pt.set_page(va[VA_W-1:PAGE_OFS_W], PpnBase + 44'd202, 1, 1, 1);
    fault_pages.push_back(va[VA_W-1:PAGE_OFS_W]);
    va = page_va(43);
    fault_pages.push_back(va[VA_W-1:PAGE_OFS_W]);
  endfunction

  // Linear region of pages starting at page index first
  function void map_region(tb_page_table pt, int unsigned first, int unsigned pages);
    for (int unsigned p = first; p < first + pages; p++) begin
      vaddr_t va;
      va = {VpnBase + vpn_t'(p), 12'h000};
      pt.set_page(va[VA_W-1:PAGE_OFS_W], PpnBase + 44'd1000 + 44'(p));
    end
  endfunction

  function vaddr_t region_va(int unsigned first, int unsigned byte_offset);
    return {VpnBase + vpn_t'(first), 12'h000} + vaddr_t'(byte_offset);
  endfunction

  // ===========================================================================
  // Single operations
  // ===========================================================================

  function tb_op_t blank(mem_op_e op);
    tb_op_t o;
    int     slot;
    slot          = ops.size() % int'(loop_length);
    o.op          = op;
    o.amo         = AMO_SWAP;
    o.size        = SIZE_D;
    o.is_unsigned = 1'b0;
    o.aq          = 1'b0;
    o.rl          = 1'b0;
    o.fence_pred  = '0;
    o.fence_succ  = '0;
    o.fence_tso   = 1'b0;
    o.va          = '0;
    o.data        = '0;
    o.pc          = pc_base + 64'(4 * slot);
    o.gap         = 0;
    o.hold        = 0;
    o.issue_delay = 0;
    return o;
  endfunction

  function void add(tb_op_t o);
    ops.push_back(o);
  endfunction

  function void add_load(vaddr_t va, mem_size_e size, bit is_unsigned = 0);
    tb_op_t o;
    o             = blank(OP_LOAD);
    o.va          = va;
    o.size        = size;
    o.is_unsigned = is_unsigned;
    add(o);
  endfunction

  function void add_store(vaddr_t va, mem_size_e size, xdata_t data);
    tb_op_t o;
    o      = blank(OP_STORE);
    o.va   = va;
    o.size = size;
    o.data = data;
    add(o);
  endfunction

  function void add_fence(logic [3:0] pred, logic [3:0] succ, bit tso = 0);
    tb_op_t o;
    o            = blank(OP_FENCE);
    o.fence_pred = pred;
    o.fence_succ = succ;
    o.fence_tso  = tso;
    add(o);
  endfunction

  function void add_fence_i();
    add(blank(OP_FENCE_I));
  endfunction

  function void add_lr(vaddr_t va, mem_size_e size, bit aq = 0, bit rl = 0);
    tb_op_t o;
    o      = blank(OP_LR);
    o.va   = va;
    o.size = size;
    o.aq   = aq;
    o.rl   = rl;
    add(o);
  endfunction

  function void add_sc(vaddr_t va, mem_size_e size, xdata_t data, bit aq = 0, bit rl = 0);
    tb_op_t o;
    o      = blank(OP_SC);
    o.va   = va;
    o.size = size;
    o.data = data;
    o.aq   = aq;
    o.rl   = rl;
    add(o);
  endfunction

  function void add_amo(amo_op_e amo, vaddr_t va, mem_size_e size, xdata_t data, bit aq = 0,
                        bit rl = 0);
    tb_op_t o;
    o      = blank(OP_AMO);
    o.amo  = amo;
    o.va   = va;
    o.size = size;
    o.data = data;
    o.aq   = aq;
    o.rl   = rl;
    add(o);
  endfunction

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  function mem_size_e random_size();
    return mem_size_e'(rng.range(0, 3));
  endfunction

  // Naturally aligned address in a hot line
  function vaddr_t random_va(mem_size_e size);
    vaddr_t va;
    va = hot_lines[rng.range(0, hot_lines.size()-1)] + vaddr_t'(rng.range(0, 63));
    return va & ~(vaddr_t'(tb_bytes(size)) - 64'd1);
  endfunction

  function tb_op_t random_access();
    tb_op_t o;
    if (planted.size() > 0) return planted.pop_front();
    o             = blank(rng.chance(60) ? OP_LOAD : OP_STORE);
    o.size        = random_size();
    o.va          = random_va(o.size);
    o.is_unsigned = rng.chance(50);
    o.data        = rng.next();
    return o;
  endfunction

  function void add_random_fence();
    case (rng.range(
        0, 5
    ))
      0:       add_fence_i();
      1:       add_fence(4'b0011, 4'b0011, 1);
      default: add_fence(4'(rng.range(1, 15)), 4'(rng.range(1, 15)));
    endcase
  endfunction

  function void add_random_atomic();
    mem_size_e size;
    vaddr_t    va;
    size = rng.chance(50) ? SIZE_W : SIZE_D;
    va   = random_va(size);
    if (rng.chance(50)) begin
      add_lr(va, size, rng.chance(50), rng.chance(30));
      repeat (rng.range(0, 3)) add(random_access());
      if (rng.chance(80)) add_sc(va, size, rng.next(), rng.chance(30), rng.chance(50));
    end else begin
      add_amo(amo_op_e'(rng.range(0, 8)), va, size, rng.next(), rng.chance(50), rng.chance(50));
    end
  endfunction

  // Mixed traffic with the given shares of fences and atomics
  function void gen_random(int unsigned count, int unsigned fence_pct, int unsigned atomic_pct,
                           int unsigned gap_max);
    int unsigned first;
    first = ops.size();
    while (ops.size() < first + count) begin
      int unsigned pick;
      pick = rng.range(0, 99);
      if (pick < fence_pct) add_random_fence();
      else if (pick < fence_pct + atomic_pct) add_random_atomic();
      else add(random_access());
    end
    for (int unsigned i = first; i < ops.size(); i++) ops[i].gap = rng.range(0, gap_max);
  endfunction

  // Stores followed closely by loads of the same doubleword, contained or
  // partly overlapping
  function void gen_pairs(int unsigned count, int unsigned gap_max);
    int unsigned first;
    first = ops.size();
    for (int unsigned i = 0; i < count; i++) begin
      mem_size_e st_size;
      mem_size_e ld_size;
      vaddr_t    dword;
      st_size = random_size();
      ld_size = random_size();
      dword   = random_va(SIZE_D);
      add_store(dword + vaddr_t'(rng.range(0, 7)) & ~(vaddr_t'(tb_bytes(st_size)) - 64'd1), st_size,
                rng.next());
      repeat (rng.range(0, 2)) add(random_access());
      add_load(dword + vaddr_t'(rng.range(0, 7)) & ~(vaddr_t'(tb_bytes(ld_size)) - 64'd1), ld_size,
               rng.chance(50));
    end
    for (int unsigned i = first; i < ops.size(); i++) ops[i].gap = rng.range(0, gap_max);
  endfunction

  // Accesses to the fault pages among ordinary traffic
  function void gen_faults(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      tb_op_t o;
      o = random_access();
      o.va = {fault_pages[rng.range(0, fault_pages.size()-1)], 12'h000} +
          vaddr_t'(8 * rng.range(0, 511));
      o.size = SIZE_D;
      add(o);
      repeat (rng.range(1, 4)) add(random_access());
    end
  endfunction

  // ===========================================================================
  // Store-set trace
  // ===========================================================================

  // A loop body of body_loads loads and half as many stores, run for the given
  // iterations with the same PCs each time. Each of the pairs segments starts
  // with a blocker store and an aliasing store, both with late addresses, and
  // holds one load of the aliasing store's doubleword a few operations later.
  // Every other load reads a region that no store writes. The blocker keeps
  // the aliasing store in the SQ for a while after its address resolves.
  function void gen_store_sets(tb_page_table pt, int unsigned iterations,
                               int unsigned body_loads, int unsigned pairs,
                               int unsigned store_late, int unsigned blocker_late);
    role_e       body       [$];
    int unsigned pair_of    [$];
    int unsigned loads_done;
    int unsigned stores_done;
    int unsigned segment_loads;
    int unsigned segment_stores;

    map_region(pt, 0, 4);
    map_region(pt, 8, 4);
    map_region(pt, 16, 4);
    segment_loads  = body_loads / pairs - 1;
    segment_stores = body_loads / 2 / pairs - 2;

    // Body layout, fixed for every iteration
    for (int unsigned k = 0; k < pairs; k++) begin
      role_e       plain [$];
      int unsigned distance;
      for (int unsigned i = 0; i < segment_loads; i++) plain.push_back(ROLE_LOAD);
      for (int unsigned i = 0; i < segment_stores; i++) plain.push_back(ROLE_STORE);
      for (int i = plain.size() - 1; i > 0; i--) begin
        int    j;
        role_e swap;
        j        = int'(rng.range(0, i));
        swap     = plain[i];
        plain[i] = plain[j];
        plain[j] = swap;
      end
      distance = rng.range(1, 6);
      plain.insert(distance, ROLE_ALIAS_LOAD);
      body.push_back(ROLE_BLOCKER);
      body.push_back(ROLE_ALIAS_STORE);
      pair_of.push_back(k);
      pair_of.push_back(k);
      foreach (plain[i]) begin
        body.push_back(plain[i]);
        pair_of.push_back(k);
      end
    end

    // Iterations, with the aliasing doubleword moving through its own slice
    loads_done  = 0;
    stores_done = 0;
    for (int unsigned it = 0; it < iterations; it++) begin
      int store_idx;
      foreach (body[pos]) begin
        tb_op_t      o;
        int unsigned k;
        vaddr_t      pair_va;
        k       = pair_of[pos];
        pair_va = region_va(16, k * 1024 + (it % 128) * 8);
        case (body[pos])
          ROLE_LOAD: begin
            o = blank(OP_LOAD);
            o.size = (loads_done % 3 == 1) ? SIZE_W : SIZE_D;
            o.va = region_va(0, (loads_done * 8) % 16384);
            o.is_unsigned = loads_done[1];
            loads_done++;
          end
          ROLE_ALIAS_LOAD: begin
            o = blank(OP_LOAD);
            o.size = mem_size_e'(3 - k % 4);
            o.va = (pair_va + vaddr_t'((k * 2) % 8)) & ~(vaddr_t'(tb_bytes(o.size)) - 64'd1);
            o.is_unsigned = k[0];
            alias_store[ops.size()] = store_idx;
          end
          default: begin
            o = blank(OP_STORE);
            o.size = SIZE_D;
            o.data = rng.next();
            o.va = region_va(8, (stores_done * 8) % 16384);
            stores_done++;
            if (body[pos] == ROLE_BLOCKER) o.issue_delay = blocker_late;
            if (body[pos] == ROLE_ALIAS_STORE) begin
              o.va          = pair_va;
              o.issue_delay = store_late;
              store_idx     = ops.size();
            end
          end
        endcase
        o.pc = pc_base + 64'(4 * pos);
        add(o);
      end
    end
  endfunction

endclass
