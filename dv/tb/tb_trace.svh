// =============================================================================
// tb_trace.svh : ISA simulator memory trace and its replay program
// =============================================================================

class tb_isa_trace;

  typedef struct {
    tb_op_t op;
    xdata_t value;
    xdata_t written;
    bit     has_value;
    bit     writes;
  } record_t;

  record_t     records      [$];
  xdata_t      start_dwords [vaddr_t];
  ppn_t        page_map     [vpn_t];
  vaddr_t      lines        [$];
  string       path;
  int unsigned values;
  bit          has_sc;

  // Trace pages land on scattered frames, so that no address is its own PA
  localparam ppn_t        PpnBase    = 44'h0_0ddc_0000;
  localparam int unsigned PpnStride  = 7;
  localparam int unsigned HotLineMax = 64;

  // ===========================================================================
  // Reader
  // ===========================================================================

  static function bit size_of(int unsigned bytes, output mem_size_e size);
    case (bytes)
      1:       size = SIZE_B;
      2:       size = SIZE_H;
      4:       size = SIZE_W;
      8:       size = SIZE_D;
      default: return 0;
    endcase
    return 1;
  endfunction

  static function bit amo_of(string kind, output amo_op_e amo);
    case (kind)
      "amoswap": amo = AMO_SWAP;
      "amoadd":  amo = AMO_ADD;
      "amoxor":  amo = AMO_XOR;
      "amoand":  amo = AMO_AND;
      "amoor":   amo = AMO_OR;
      "amomin":  amo = AMO_MIN;
      "amomax":  amo = AMO_MAX;
      "amominu": amo = AMO_MINU;
      "amomaxu": amo = AMO_MAXU;
      default: begin
        amo = AMO_SWAP;
        return 0;
      end
    endcase
    return 1;
  endfunction

  // One operation line, with its fields checked against its kind
  function bit parse_op(string line, tb_program prog, output record_t r);
    string       kind;
    string       attr;
    vaddr_t      pc;
    int unsigned bytes;
    vaddr_t      address;
    xdata_t      data;
    xdata_t      value;
    xdata_t      written;
    logic [3:0]  pred;
    logic [3:0]  succ;

    if ($sscanf(line, "%s %h %d %s %h %h %h %h", kind, pc, bytes, attr, address, data, value,
                written) != 8) begin
      return 0;
    end
    r.value     = value;
    r.written   = written;
    r.op        = prog.blank(OP_LOAD);
    r.op.pc     = pc;
    r.op.va     = address;
    r.op.data   = data;
    r.has_value = 1'b1;
    r.writes    = 1'b0;

    // Fences
    if (kind == "fence" || kind == "fence.tso") begin
      if ($sscanf(attr, "%h.%h", pred, succ) != 2) return 0;
      r.op.op         = OP_FENCE;
      r.op.fence_pred = pred;
      r.op.fence_succ = succ;
      r.op.fence_tso  = kind == "fence.tso";
      r.op.va         = '0;
      r.has_value     = 1'b0;
      return 1;
    end
    if (kind == "fence.i") begin
      r.op.op     = OP_FENCE_I;
      r.op.va     = '0;
      r.has_value = 1'b0;
      return 1;
    end

    // Accesses
    if (!size_of(bytes, r.op.size)) return 0;
    if (!tb_aligned(address, r.op.size)) begin
      tb_error($sformatf("trace access at %h of %0d bytes is not naturally aligned", address, bytes
               ));
      return 0;
    end
    r.op.aq = attr == "aq" || attr == "aqrl";
    r.op.rl = attr == "rl" || attr == "aqrl";
    case (kind)
      "load": begin
        if (attr != "s" && attr != "u") return 0;
        r.op.op          = OP_LOAD;
        r.op.is_unsigned = attr == "u";
      end
      "store": begin
        r.op.op     = OP_STORE;
        r.has_value = 1'b0;
        r.writes    = 1'b1;
      end
      "lr":    r.op.op = OP_LR;
      "sc": begin
        r.op.op  = OP_SC;
        r.writes = r.value == 64'd0;
        has_sc   = 1'b1;
      end
      default: begin
        if (!amo_of(kind, r.op.amo)) return 0;
        r.op.op  = OP_AMO;
        r.writes = 1'b1;
      end
    endcase
    return 1;
  endfunction

  // Every line that is not blank or a comment must parse
  function bit read(string file_path, tb_program prog);
    int    fd;
    int    number;
    string line;
    path = file_path;
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("trace file %s cannot be opened", path));
      return 0;
    end
    number = 0;
    while ($fgets(line, fd) > 0) begin
      string   kind;
      vaddr_t  address;
      xdata_t  value;
      record_t r;
      number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "init") begin
        if ($sscanf(line, "%s %h %h", kind, address, value) != 3 || address[2:0] != 3'd0) begin
          tb_error($sformatf("%s line %0d not understood: %s", path, number, line));
          $fclose(fd);
          return 0;
        end
        start_dwords[address] = value;
      end else if (parse_op(line, prog, r)) begin
        records.push_back(r);
        if (r.has_value) values++;
      end else begin
        tb_error($sformatf("%s line %0d not understood: %s", path, number, line));
        $fclose(fd);
        return 0;
      end
    end
    $fclose(fd);
    if (records.size() == 0) begin
      tb_error($sformatf("trace file %s holds no operation", path));
      return 0;
    end
    return 1;
  endfunction

  // ===========================================================================
  // Address space and memory image
  // ===========================================================================

  function void map_page(tb_page_table pt, vaddr_t va);
    vpn_t vpn;
    vpn = va[VA_W-1:PAGE_OFS_W];
    if (page_map.exists(vpn)) return;
    page_map[vpn] = PpnBase + ppn_t'(PpnStride * page_map.size());
    pt.set_page(vpn, page_map[vpn]);
  endfunction

  // Trace addresses are kept as virtual addresses, so page offsets and 4K
  // aliases are those of the original run
  function void map(tb_page_table pt, tb_program prog);
    bit seen[vaddr_t];
    foreach (start_dwords[va]) map_page(pt, va);
    foreach (records[i]) begin
      vaddr_t line;
      if (records[i].op.op == OP_FENCE || records[i].op.op == OP_FENCE_I) continue;
      map_page(pt, records[i].op.va);
      line = {records[i].op.va[VA_W-1:LINE_OFS_W], LINE_OFS_W'(0)};
      if (!seen.exists(line)) lines.push_back(line);
      seen[line] = 1'b1;
    end

    // Wrong-path traffic picks its addresses among these lines
    prog.hot_lines.delete();
    for (int i = 0; i < lines.size() && i < HotLineMax; i++) prog.hot_lines.push_back(lines[i]);
  endfunction

  function void preload(tb_page_table pt, tb_memory mem);
    foreach (start_dwords[va]) mem.write_value(pt.translate(va), start_dwords[va], 8);
  endfunction

  // Initial image with every write of the trace applied in program order
  function tb_memory final_image(tb_page_table pt);
    tb_memory image;
    image = new();
    preload(pt, image);
    foreach (records[i]) begin
      if (records[i].writes) begin
        image.write_value(pt.translate(records[i].op.va), records[i].written,
                          tb_bytes(records[i].op.size));
      end
    end
    return image;
  endfunction

  // ===========================================================================
  // Replay program
  // ===========================================================================

  function void build(tb_program prog, tb_random rng, int unsigned gap_max);
    foreach (records[i]) begin
      tb_op_t o;
      o     = records[i].op;
      o.gap = rng.range(0, gap_max);
      prog.add(o);
    end
  endfunction

endclass
