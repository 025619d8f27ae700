// =============================================================================
// tb_lq_if.sv : load queue unit testbench signals
// =============================================================================

interface tb_lq_if
  import hw_lsu_pkg::*;
(
    input logic clk_i
);

  logic                               rst_ni;

  // Allocation
  disp_alloc_t [DISP_WIDTH-1:0]       alloc;
  ssp_d1_t     [DISP_WIDTH-1:0]       ssp_d1;
  lq_ptr_t                            tail;
  lq_ptr_t                            head;
  lq_cnt_t                            free;
  lq_cnt_t                            count;

  // ROB
  rob_id_t                            rob_head_id;
  logic        [2:0]                  retire_cnt;
  logic                               flush_valid;
  rob_id_t                            flush_rob_id;

  // Load pipes
  lq_replay_t  [LD_PIPES-1:0]         replay;
  logic        [LD_PIPES-1:0]         issue_ready;
  lq_ptr_t     [LD_PIPES-1:0]         rd_ptr;
  lq_rd_t      [LD_PIPES-1:0]         rd;
  logic        [LQ_DEPTH-1:0]         owed;
  lq_barrier_t                        barrier;
  ld_l2_t      [LD_PIPES-1:0]         l2;
  logic        [LD_PIPES-1:0]         l2_wait;
  ld_take_t    [LD_PIPES-1:0]         l3_take;
  fwd_result_t [LD_PIPES-1:0]         l3_fwd;
  ld_l4_t      [LD_PIPES-1:0]         l4;
  logic        [LD_PIPES-1:0]         l4_pass;

  // Wake sources
  sq_ptr_t                            sq_head;
  sq_view_t    [SQ_DEPTH-1:0]         sq_view;
  logic        [CSB_DEPTH-1:0]        csb_valid;
  logic        [CSB_DEPTH-1:0]        csb_wait;
  logic                               st_addr_pulse;
  logic                               dtlb_refill;
  logic                               mshr_free;
  logic                               l1d_online;

  // Searches
  st_search_t  [ST_PIPES-1:0]         st_search;
  logic                               inv_valid;
  line_addr_t                         inv_line;

  // Miss data and late writeback
  logic                               fill_valid;
  l1d_fill_t                          fill;
  logic                               fill_ready;
  late_req_t                          late_req;
  logic                               late_gnt;
  logic                               late_wb_valid;
  wb_t                                late_wb;

  // Squash and ordering
  lq_squash_t                         squash;
  lq_head_t                           head_view;
  logic                               head_done;

endinterface
