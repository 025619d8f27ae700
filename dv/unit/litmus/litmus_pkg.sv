// =============================================================================
// litmus_pkg.sv : two-hart litmus models and bench
// =============================================================================

package litmus_pkg;

  import hw_lsu_pkg::*;
  import tb_pkg::*;

  // ===========================================================================
  // Sizes and operations
  // ===========================================================================

  localparam int unsigned LITMUS_HARTS     = 2;
  localparam int unsigned LITMUS_THREADS   = 4;
  localparam int unsigned LITMUS_LOCS      = 3;
  localparam int unsigned LITMUS_CELLS     = 2 * LITMUS_LOCS;
  localparam int unsigned LITMUS_TRACE_MAX = 4000;

  typedef enum int {
    LK_LOAD,
    LK_STORE,
    LK_LR,
    LK_SC,
    LK_AMO,
    LK_FENCE
  } litmus_kind_e;

  typedef struct {
    litmus_kind_e kind;
    int           loc;
    mem_size_e    size;
    longint       value;
    bit           aq;
    bit           rl;
    logic [3:0]   pred;
    logic [3:0]   succ;
    bit           tso;
    int           reg_idx;
    int           value_reg;  // SC data is this register plus value, -1 for a constant
    bit           fault;
    bit           filler;     // store to bytes that no thread reads, left out of the model
    int           delta;      // bytes from the location, for a filler
  } litmus_op_t;

  // Size and place of a location, the same for every access to it
  typedef struct packed {
    mem_size_e size;
    int        offset;  // bytes from its doubleword-aligned slot
  } litmus_loc_t;

  // ===========================================================================
  // Iteration trace
  // ===========================================================================

  string litmus_events[$];
  bit    litmus_trace_on;

  function automatic void litmus_note(string text);
    string line;
    line = $sformatf("TRACE %0d: %s", tb_cycle, text);
    if (litmus_trace_on) $display("%s", line);
    if (litmus_events.size() < LITMUS_TRACE_MAX) litmus_events.push_back(line);
  endfunction

  function automatic void litmus_clear();
    litmus_events.delete();
  endfunction

  function automatic void litmus_dump();
    if (litmus_trace_on) return;
    foreach (litmus_events[i]) $display("%s", litmus_events[i]);
  endfunction

  typedef class litmus_shape;
  typedef class litmus_model;
  typedef class litmus_memory;
  typedef class litmus_hart;
  typedef class litmus_bench;

  `include "litmus_model.svh"
  `include "litmus_memory.svh"
  `include "litmus_hart.svh"
  `include "litmus_bench.svh"

endpackage
