// =============================================================================
// tb_page_table.svh : virtual to physical pages and their permissions
// =============================================================================

class tb_page_table;

  tb_pte_t map[vpn_t];

  function void set_page(vpn_t vpn, ppn_t ppn, bit readable = 1, bit writable = 1,
                         bit access_fault = 0);
    tb_pte_t pte;
    pte.valid        = 1'b1;
    pte.readable     = readable;
    pte.writable     = writable;
    pte.access_fault = access_fault;
    pte.ppn          = ppn;
    map[vpn]         = pte;
  endfunction

  function tb_pte_t lookup(vpn_t vpn);
    if (map.exists(vpn)) return map[vpn];
    return '0;
  endfunction

  function paddr_t translate(vaddr_t va);
    return tb_pa(lookup(va[VA_W-1:PAGE_OFS_W]).ppn, va);
  endfunction

  // Exception an access raises, with alignment checked by the caller
  function bit fault(vaddr_t va, bit is_store, output exc_cause_e cause);
    tb_pte_t pte;
    pte = lookup(va[VA_W-1:PAGE_OFS_W]);
    if (!pte.valid || (is_store ? !pte.writable : !pte.readable)) begin
      cause = is_store ? EXC_STORE_PAGE : EXC_LOAD_PAGE;
      return 1;
    end
    if (pte.access_fault) begin
      cause = is_store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
      return 1;
    end
    cause = EXC_LOAD_PAGE;
    return 0;
  endfunction

  // The trap handler makes the page readable, writable and accessible
  function void repair(vpn_t vpn);
    tb_pte_t pte;
    pte = lookup(vpn);
    if (!pte.valid) pte.ppn = ppn_t'(vpn) ^ ppn_t'(44'h5_0000_0000);
    pte.valid        = 1'b1;
    pte.readable     = 1'b1;
    pte.writable     = 1'b1;
    pte.access_fault = 1'b0;
    map[vpn]         = pte;
  endfunction

endclass
