// =============================================================================
// tb_memory.svh : sparse byte memory with a fixed initial image
// =============================================================================

class tb_memory;

  logic [7:0] bytes[paddr_t];

  function logic [7:0] read_byte(paddr_t pa);
    if (bytes.exists(pa)) return bytes[pa];
    return tb_init_byte(pa);
  endfunction

  function void write_byte(paddr_t pa, logic [7:0] value);
    bytes[pa] = value;
  endfunction

  function xdata_t read_dword(paddr_t pa);
    xdata_t value;
    paddr_t base;
    base = {pa[PA_W-1:3], 3'b000};
    for (int i = 0; i < 8; i++) value[8*i+:8] = read_byte(base + paddr_t'(i));
    return value;
  endfunction

  // Little-endian write of the low bytes of a register value
  function void write_value(paddr_t pa, xdata_t value, int unsigned size);
    for (int unsigned i = 0; i < size; i++) write_byte(pa + paddr_t'(i), value[8*i+:8]);
  endfunction

  function xdata_t read_value(paddr_t pa, int unsigned size);
    xdata_t value;
    value = '0;
    for (int unsigned i = 0; i < size; i++) value[8*i+:8] = read_byte(pa + paddr_t'(i));
    return value;
  endfunction

  function void copy_from(tb_memory other);
    bytes = other.bytes;
  endfunction

endclass
