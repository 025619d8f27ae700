// =============================================================================
// tb_dtlb.svh : DTLB model with walks, refill pulses and faults
// =============================================================================

class tb_dtlb;

  typedef struct {
    vpn_t   vpn;
    longint done;
  } walk_t;

  tb_cfg         cfg;
  tb_random      rng;
  tb_page_table  pt;

  tb_tlb_entry_t slots       [TLB_SLOTS];
  walk_t         walks       [        $];
  vpn_t          installs    [        $];
  logic          refill_next;

  int unsigned   misses;
  int unsigned   refills;
  int unsigned   page_misses [vpn_t];

  function new(tb_cfg cfg, tb_random rng, tb_page_table pt);
    this.cfg = cfg;
    this.rng = rng;
    this.pt  = pt;
    foreach (slots[i]) slots[i] = '0;
    refill_next = 1'b0;
  endfunction

  function tb_tlb_entry_t entry_for(vpn_t vpn);
    tb_tlb_entry_t e;
    tb_pte_t       pte;
    pte            = pt.lookup(vpn);
    e.valid        = 1'b1;
    e.vpn          = vpn;
    e.ppn          = pte.ppn;
    e.readable     = pte.valid && pte.readable;
    e.writable     = pte.valid && pte.writable;
    e.access_fault = pte.access_fault;
    return e;
  endfunction

  function int unsigned occupancy();
    int unsigned count;
    count = 0;
    foreach (slots[i]) if (slots[i].valid) count++;
    return count;
  endfunction

  function void evict_one();
    int valid_slots[$];
    foreach (slots[i]) if (slots[i].valid) valid_slots.push_back(i);
    if (valid_slots.size() > 0) slots[valid_slots[rng.range(0, valid_slots.size()-1)]].valid = 1'b0;
  endfunction

  function void install(vpn_t vpn);
    invalidate(vpn);
    while (occupancy() >= cfg.tlb_capacity) evict_one();
    foreach (slots[i]) begin
      if (!slots[i].valid) begin
        slots[i] = entry_for(vpn);
        return;
      end
    end
  endfunction

  function void invalidate(vpn_t vpn);
    foreach (slots[i]) if (slots[i].valid && slots[i].vpn == vpn) slots[i].valid = 1'b0;
  endfunction

  function void prewarm();
    foreach (pt.map[vpn]) install(vpn);
  endfunction

  // ===========================================================================
  // Per cycle
  // ===========================================================================

  function void observe(tb_sample_t s);
    for (int p = 0; p < TLB_PORTS; p++) begin
      bit walking;
      if (!s.dtlb_req_valid[p] || s.dtlb_rsp[p].hit) continue;
      misses++;
      if (!page_misses.exists(s.dtlb_req[p].vpn)) page_misses[s.dtlb_req[p].vpn] = 0;
      page_misses[s.dtlb_req[p].vpn]++;
      walking = 0;
      foreach (walks[i]) if (walks[i].vpn == s.dtlb_req[p].vpn) walking = 1;
      if (!walking) begin
        walks.push_back('{vpn: s.dtlb_req[p].vpn,
                        done: tb_cycle + longint'(rng.range(cfg.walk_min, cfg.walk_max))});
      end
    end
  endfunction

  // A finished walk pulses the refill in the cycle it ends and its entry is
  // seen from the cycle after, which is the latest the contract allows
  function void decide();
    while (installs.size() > 0) install(installs.pop_front());
    refill_next = 1'b0;
    for (int i = walks.size() - 1; i >= 0; i--) begin
      if (walks[i].done <= tb_cycle + 1) begin
        installs.push_back(walks[i].vpn);
        walks.delete(i);
        refill_next = 1'b1;
        refills++;
      end
    end
    if (rng.chance_permille(cfg.tlb_evict_permille)) evict_one();
  endfunction

  function tb_tlb_view_t view();
    tb_tlb_view_t v;
    foreach (slots[i]) v[i] = slots[i];
    return v;
  endfunction

  function void drive(inout tb_drive_t d);
    d.dtlb_refill = refill_next;
  endfunction

endclass
