// =============================================================================
// hw_lsu_ssp.sv : Store-set predictor with SSIT and LFST
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_ssp
  import hw_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pred_mode_e                     mode_i,
    input logic       [CTRL_PERIOD_W-1:0] clear_period_i,

    input disp_alloc_t [DISP_WIDTH-1:0] alloc_i,
    input rob_id_t                      rob_head_id_i,
    input logic                         flush_valid_i,
    input rob_id_t                      flush_rob_id_i,
    input sq_ptr_t                      sq_head_i,
    input sq_view_t    [  SQ_DEPTH-1:0] sq_view_i,

    input logic       train_valid_i,
    input ssp_train_t train_i,

    output ssp_d1_t [DISP_WIDTH-1:0] d1_o,
    output logic                     hold_o
);

  // SQ index space rounded up to a power of two, the top entries never live
  localparam int unsigned SqSlots = 2 ** SQ_IDX_W;

  typedef enum logic [1:0] {
    TRAIN_IDLE   = 2'd0,
    TRAIN_DECIDE = 2'd1,
    TRAIN_WRITE2 = 2'd2
  } train_state_e;

  typedef struct packed {
    logic    valid;
    sq_ptr_t sq_ptr;
  } lfst_entry_t;

  typedef struct packed {
    lq_ptr_t   lq_ptr;
    sq_ptr_t   sq_ptr;
    rob_id_t   rob_id;
    ssit_idx_t ssit_idx;
  } d1_slot_t;

  // SSIT
  logic         [   DISP_WIDTH-1:0] alloc_read;
  logic         [   DISP_WIDTH-1:0] read_req;
  ssit_idx_t    [   DISP_WIDTH-1:0] read_idx;
  logic         [   DISP_WIDTH-1:0] ram_req;
  ssit_idx_t    [   DISP_WIDTH-1:0] ram_addr;
  ssid_t        [   DISP_WIDTH-1:0] ram_rdata;
  logic                             write_en;
  ssit_idx_t                        write_idx;
  ssid_t                            write_ssid;
  logic         [   SSIT_DEPTH-1:0] ssit_valid_q;
  logic         [   SSIT_DEPTH-1:0] ssit_valid_d;

  // D1 stage
  logic         [   DISP_WIDTH-1:0] d1_lq_we_q;
  logic         [   DISP_WIDTH-1:0] d1_sq_we_q;
  logic         [   DISP_WIDTH-1:0] d1_load_q;
  d1_slot_t     [   DISP_WIDTH-1:0] d1_slot_q;
  logic         [   DISP_WIDTH-1:0] d1_in_set;
  logic         [   DISP_WIDTH-1:0] d1_killed;
  logic         [   DISP_WIDTH-1:0] d1_store_in_set;
  logic         [   DISP_WIDTH-1:0] d1_live_lq;
  logic         [   DISP_WIDTH-1:0] d1_live_sq;
  logic         [   DISP_WIDTH-1:0] d1_dep;
  logic         [   DISP_WIDTH-1:0] d1_pred;
  logic         [   DISP_WIDTH-1:0] set_found;
  sq_ptr_t      [   DISP_WIDTH-1:0] set_store;

  // LFST
  lfst_entry_t  [   LFST_DEPTH-1:0] lfst_q;
  lfst_entry_t  [   LFST_DEPTH-1:0] lfst_d;
  logic         [   LFST_DEPTH-1:0] lfst_live;
  logic         [      SqSlots-1:0] sq_unresolved;
  logic         [   LFST_DEPTH-1:0] lfst_wrap_ok;

  // Training
  train_state_e                     train_state_q;
  train_state_e                     train_state_d;
  logic         [   DISP_WIDTH-1:0] copy_free;
  logic         [   DISP_WIDTH-1:0] load_copy;
  logic         [   DISP_WIDTH-1:0] store_copy;
  logic         [   DISP_WIDTH-1:0] load_copy_q;
  logic         [   DISP_WIDTH-1:0] store_copy_q;
  logic                             train_waiting;
  logic                             train_read;
  logic                             pend_valid_q;
  logic                             pend_take;
  logic                             pend_accept;
  ssp_train_t                       pend_q;
  ssp_train_t                       work_q;
  ssid_t                            next_ssid_q;
  ssid_t                            second_ssid_q;
  logic                             decide;
  logic                             load_in_set;
  logic                             store_in_set;
  ssid_t                            load_ssid;
  ssid_t                            store_ssid;
  logic                             first_write;
  ssit_idx_t                        first_idx;
  ssid_t                            first_ssid;
  logic                             second_write;
  logic                             new_set;

  // Periodic clear
  logic         [CTRL_PERIOD_W-1:0] clear_count_q;
  logic                             clear_now;

  // ===========================================================================
  // D0: SSIT read
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < DISP_WIDTH; i++) begin
      alloc_read[i] = alloc_i[i].sq_we || (alloc_i[i].lq_we && (alloc_i[i].slot.op == OP_LOAD));
    end
  end

  // Training reads the first two copies that dispatch leaves idle. Every copy holds the same
  // contents, so any two serve.
  assign copy_free = ~alloc_read;

  hw_find_first #(
      .Width(DISP_WIDTH)
  ) u_load_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (copy_free),
      .first_o(load_copy)
  );

  hw_find_first #(
      .Width(DISP_WIDTH)
  ) u_store_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (copy_free & ~load_copy),
      .first_o(store_copy)
  );

  assign train_waiting = (train_state_q == TRAIN_IDLE) && pend_valid_q;
  assign train_read    = train_waiting && (|store_copy);

  always_comb begin
    for (int i = 0; i < DISP_WIDTH; i++) begin
      read_req[i] = alloc_read[i];
      read_idx[i] = alloc_i[i].ssit_idx;
      if (train_read && load_copy[i]) begin
        read_req[i] = 1'b1;
        read_idx[i] = pend_q.load_idx;
      end
      if (train_read && store_copy[i]) begin
        read_req[i] = 1'b1;
        read_idx[i] = pend_q.store_idx;
      end
    end
  end

  for (genvar i = 0; i < DISP_WIDTH; i++) begin : g_ssit
    assign ram_req[i]  = read_req[i] || write_en;
    assign ram_addr[i] = write_en ? write_idx : read_idx[i];

    hw_ram_1rw #(
        .Depth(SSIT_DEPTH),
        .Width(SSID_W)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[i]),
        .we_i   (write_en),
        .addr_i (ram_addr[i]),
        .wdata_i(write_ssid),
        .rdata_o(ram_rdata[i])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_lq_we_q <= '0;
      d1_sq_we_q <= '0;
      d1_load_q  <= '0;
    end else begin
      for (int i = 0; i < DISP_WIDTH; i++) begin
        d1_lq_we_q[i] <= alloc_i[i].lq_we;
        d1_sq_we_q[i] <= alloc_i[i].sq_we;
        d1_load_q[i]  <= alloc_i[i].slot.op == OP_LOAD;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DISP_WIDTH; i++) begin
      d1_slot_q[i].lq_ptr   <= alloc_i[i].lq_ptr;
      d1_slot_q[i].sq_ptr   <= alloc_i[i].sq_ptr;
      d1_slot_q[i].rob_id   <= alloc_i[i].slot.rob_id;
      d1_slot_q[i].ssit_idx <= read_idx[i];
    end
  end

  // ===========================================================================
  // D1: LFST lookup in slot order
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < DISP_WIDTH; i++) begin
      d1_in_set[i] = ssit_valid_q[d1_slot_q[i].ssit_idx];
      d1_killed[i] = flush_valid_i &&
          rob_killed(d1_slot_q[i].rob_id, flush_rob_id_i, rob_head_id_i);
      d1_store_in_set[i] = d1_sq_we_q[i] && d1_in_set[i];
    end
  end

  // The latest earlier store of the same set in the group overrides the table
  always_comb begin
    for (int i = 0; i < DISP_WIDTH; i++) begin
      set_found[i] = lfst_live[ram_rdata[i]];
      set_store[i] = lfst_q[ram_rdata[i]].sq_ptr;
      for (int j = 0; j < i; j++) begin
        if (d1_store_in_set[j] && (ram_rdata[j] == ram_rdata[i])) begin
          set_found[i] = 1'b1;
          set_store[i] = d1_slot_q[j].sq_ptr;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DISP_WIDTH; i++) begin
      d1_live_lq[i] = d1_lq_we_q[i] && !d1_killed[i];
      d1_live_sq[i] = d1_sq_we_q[i] && !d1_killed[i];
      d1_dep[i]     = d1_live_lq[i] && d1_load_q[i] && d1_in_set[i] && set_found[i];
      d1_pred[i]    = d1_live_sq[i] && d1_in_set[i] && set_found[i];
    end
  end

  always_comb begin
    for (int i = 0; i < DISP_WIDTH; i++) begin
      d1_o[i].lq_we      = d1_live_lq[i];
      d1_o[i].lq_ptr     = d1_slot_q[i].lq_ptr;
      d1_o[i].dep_valid  = d1_dep[i] && (mode_i == PRED_STORE_SET);
      d1_o[i].dep_sq     = set_store[i];
      d1_o[i].sq_we      = d1_live_sq[i];
      d1_o[i].sq_ptr     = d1_slot_q[i].sq_ptr;
      d1_o[i].pred_valid = d1_pred[i];
      d1_o[i].pred_sq    = set_store[i];
    end
  end

  // ===========================================================================
  // LFST update and cleaning
  // ===========================================================================

  // An entry stays only while the store it names is live and not set-resolved
  always_comb begin
    sq_unresolved = '0;
    for (int s = 0; s < SQ_DEPTH; s++) begin
      sq_unresolved[s] = sq_view_i[s].valid && !sq_view_i[s].set_resolved;
    end
  end

  // A live entry below the head index has wrapped once more than the head
  always_comb begin
    for (int e = 0; e < LFST_DEPTH; e++) begin
      lfst_wrap_ok[e] = (lfst_q[e].sq_ptr.wrap == sq_head_i.wrap)
                     == (lfst_q[e].sq_ptr.idx >= sq_head_i.idx);
      lfst_live[e] = lfst_q[e].valid && lfst_wrap_ok[e] && sq_unresolved[lfst_q[e].sq_ptr.idx];
    end
  end

  // A clear acts on the old contents and this cycle's stores still enter
  always_comb begin
    for (int e = 0; e < LFST_DEPTH; e++) begin
      lfst_d[e].valid  = lfst_live[e] && !clear_now;
      lfst_d[e].sq_ptr = lfst_q[e].sq_ptr;
      for (int i = 0; i < DISP_WIDTH; i++) begin
        if (d1_store_in_set[i] && !d1_killed[i] && (ram_rdata[i] == SSID_W'(e))) begin
          lfst_d[e].valid  = 1'b1;
          lfst_d[e].sq_ptr = d1_slot_q[i].sq_ptr;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfst_q <= '0;
    end else begin
      lfst_q <= lfst_d;
    end
  end

  // ===========================================================================
  // Training
  // ===========================================================================

  // One request waits while another trains, later ones are dropped
  assign pend_take    = train_read;
  assign pend_accept  = train_valid_i && (!pend_valid_q || pend_take);

  // The copies read for training are idle in D1, so their valid lookup is free
  assign decide       = train_state_q == TRAIN_DECIDE;
  assign load_in_set  = |(load_copy_q & d1_in_set);
  assign store_in_set = |(store_copy_q & d1_in_set);

  hw_onehot_mux #(
      .Entries(DISP_WIDTH),
      .Width  (SSID_W)
  ) u_load_ssid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (ram_rdata),
      .select_i(load_copy_q),
      .data_o  (load_ssid)
  );

  hw_onehot_mux #(
      .Entries(DISP_WIDTH),
      .Width  (SSID_W)
  ) u_store_ssid (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .data_i  (ram_rdata),
      .select_i(store_copy_q),
      .data_o  (store_ssid)
  );

  always_comb begin
    first_write  = 1'b0;
    first_idx    = work_q.load_idx;
    first_ssid   = next_ssid_q;
    second_write = 1'b0;
    new_set      = 1'b0;

    if (!load_in_set && !store_in_set) begin
      // New set for both
      first_write  = 1'b1;
      second_write = work_q.load_idx != work_q.store_idx;
      new_set      = 1'b1;
    end else if (!store_in_set) begin
      // Store joins the load's set
      first_write = 1'b1;
      first_idx   = work_q.store_idx;
      first_ssid  = load_ssid;
    end else if (!load_in_set) begin
      // Load joins the store's set
      first_write = 1'b1;
      first_ssid  = store_ssid;
    end else if (load_ssid < store_ssid) begin
      // Both take the smaller number
      first_write = 1'b1;
      first_idx   = work_q.store_idx;
      first_ssid  = load_ssid;
    end else if (store_ssid < load_ssid) begin
      first_write = 1'b1;
      first_ssid  = store_ssid;
    end
  end

  always_comb begin
    train_state_d = train_state_q;
    unique case (train_state_q)
      TRAIN_IDLE:   train_state_d = train_read ? TRAIN_DECIDE : TRAIN_IDLE;
      TRAIN_DECIDE: train_state_d = second_write ? TRAIN_WRITE2 : TRAIN_IDLE;
      TRAIN_WRITE2: train_state_d = TRAIN_IDLE;
      default:      train_state_d = TRAIN_IDLE;
    endcase
  end

  assign write_en = (decide && first_write) || (train_state_q == TRAIN_WRITE2);
  assign write_idx = (train_state_q == TRAIN_WRITE2) ? work_q.store_idx : first_idx;
  assign write_ssid = (train_state_q == TRAIN_WRITE2) ? second_ssid_q : first_ssid;

  // Dispatch ready is a flop, so hold leads each write by a cycle. A waiting request holds
  // whether or not its read found two idle copies, so that a failed read succeeds in the
  // next cycle, when dispatch uses no copy.
  assign hold_o = train_waiting || (decide && second_write);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_state_q <= TRAIN_IDLE;
      pend_valid_q  <= 1'b0;
      next_ssid_q   <= '0;
    end else begin
      train_state_q <= train_state_d;
      pend_valid_q  <= pend_accept || (pend_valid_q && !pend_take);
      if (decide && new_set) begin
        next_ssid_q <= next_ssid_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_copy_q  <= '0;
      store_copy_q <= '0;
    end else if (pend_take) begin
      load_copy_q  <= load_copy;
      store_copy_q <= store_copy;
    end
  end


  always_ff @(posedge clk_i) begin
    if (pend_accept) begin
      pend_q <= train_i;
    end
    if (pend_take) begin
      work_q <= pend_q;
    end
    if (decide) begin
      second_ssid_q <= first_ssid;
    end
  end

  // ===========================================================================
  // SSIT valid bits and periodic clear
  // ===========================================================================

  assign clear_now = (clear_period_i != '0) && (clear_count_q >= clear_period_i - 1'b1);

  always_comb begin
    ssit_valid_d = clear_now ? '0 : ssit_valid_q;
    if (write_en) begin
      ssit_valid_d[write_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ssit_valid_q  <= '0;
      clear_count_q <= '0;
    end else begin
      ssit_valid_q  <= ssit_valid_d;
      clear_count_q <= (clear_now || (clear_period_i == '0)) ? '0 : clear_count_q + 1'b1;
    end
  end

  // Struct fields the predictor does not need
  logic unused_inputs;
  assign unused_inputs = ^{alloc_i, sq_view_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_NEVER(a_write_during_dispatch, write_en && |alloc_read)
  `HW_ASSERT_NEVER(a_train_read_busy_copy, train_read && |((load_copy | store_copy) & alloc_read))
  `HW_ASSERT_NEVER(
      a_decide_copy_in_d1,
      decide && |((load_copy_q | store_copy_q) & ((d1_lq_we_q & d1_load_q) | d1_sq_we_q)))
  `HW_ASSERT(a_hold_before_write, write_en |-> $past(hold_o))
  `HW_ASSERT(a_read_after_hold, (train_waiting && $past(hold_o)) |-> train_read)
  `HW_ASSERT(a_pending_kept, (pend_valid_q && !pend_take) |=> (pend_valid_q && $stable(pend_q)))
  `HW_ASSERT_ONEHOT0(a_load_copy_onehot, load_copy)
  `HW_ASSERT_ONEHOT0(a_store_copy_onehot, store_copy)
  `HW_ASSERT_KNOWN(a_hold_known, hold_o)
  `HW_ASSERT_KNOWN(a_d1_we_known, {d1_lq_we_q, d1_sq_we_q})

  for (genvar i = 0; i < DISP_WIDTH; i++) begin : g_assert
    `HW_ASSERT_NEVER(a_dep_not_load, d1_o[i].dep_valid && !d1_load_q[i])
    `HW_ASSERT_NEVER(a_pred_not_store, d1_o[i].pred_valid && !d1_o[i].sq_we)
  end

  `HW_COVER(c_train_dropped, train_valid_i && !pend_accept)
  `HW_COVER(c_train_read_with_dispatch, train_read && |alloc_read)
  `HW_COVER(c_train_read_retried, train_waiting && !train_read)
  `HW_COVER(c_train_two_writes, decide && second_write)
  `HW_COVER(c_train_merge, decide && load_in_set && store_in_set && first_write)
  `HW_COVER(c_group_dependence,
            d1_o[1].dep_valid && d1_store_in_set[0] && (ram_rdata[0] == ram_rdata[1]))
  `HW_COVER(c_clear, clear_now)

endmodule
