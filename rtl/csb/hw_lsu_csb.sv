// =============================================================================
// hw_lsu_csb.sv : committed store buffer with line merging
// =============================================================================

`include "hw_assert.svh"

module hw_lsu_csb
  import hw_lsu_pkg::*;
#(
    parameter mem_model_e MemModel = MM_RVWMO
) (
    input logic clk_i,
    input logic rst_ni,

    // Committed stores from the SQ
    input  csb_insert_t [CSB_INSERT_W-1:0] insert_i,
    output logic        [CSB_INSERT_W-1:0] accept_o,

    // Load search, L1 and L2 in, L3 out
    input  csb_search1_t [LD_PIPES-1:0] search1_i,
    input  ld_l2_t       [LD_PIPES-1:0] search2_i,
    output csb_result_t  [LD_PIPES-1:0] result_o,

    // Hold-back ends
    input logic [CSB_DEPTH-1:0] load_wait_i,
    input logic                 drain_req_i,

    // Occupancy
    output logic [CSB_DEPTH-1:0] valid_o,
    output logic                 empty_o,
    output logic [  CSB_IDX_W:0] count_o,

    // L1D write channel
    output logic     l1d_wr_valid_o,
    output l1d_wr_t  l1d_wr_o,
    input  logic     l1d_wr_ready_i,
    input  logic     l1d_done_valid_i,
    input  csb_idx_t l1d_done_id_i,
    input  logic     l1d_idle_i,
    output logic     l1d_online_o
);

  // verilog_format: off
  localparam int unsigned LineBits   = LINE_BYTES * 8;
  localparam int unsigned DwPerLine  = LINE_BYTES / 8;
  localparam logic        Tso        = (MemModel == MM_RVTSO);
  localparam int unsigned ReuseDelay = 4;
  // verilog_format: on

  typedef logic [CSB_DEPTH-1:0] entry_vec_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [LineBits-1:0] line_data_t;

  function automatic csb_idx_t onehot_to_idx(entry_vec_t onehot);
    onehot_to_idx = '0;
    for (int i = 0; i < CSB_DEPTH; i++) begin
      if (onehot[i]) begin
        onehot_to_idx |= csb_idx_t'(i);
      end
    end
  endfunction

  // ===========================================================================
  // Entry state
  // ===========================================================================

  entry_vec_t                                valid_q;
  entry_vec_t                                open_q;
  entry_vec_t                                sent_q;
  entry_vec_t                                ready;
  entry_vec_t [ReuseDelay-1:0]               freed_q;
  logic       [CSB_DEPTH-1:0][CSB_DEPTH-1:0] older;
  logic                                      online_q;

  line_addr_t [CSB_DEPTH-1:0] entry_line;
  line_mask_t [CSB_DEPTH-1:0] entry_mask;
  line_data_t [CSB_DEPTH-1:0] entry_data;

  // ===========================================================================
  // Drain select
  // ===========================================================================

  entry_vec_t unsent;
  entry_vec_t ready_unsent;
  entry_vec_t send_sel;
  entry_vec_t selected;
  csb_idx_t   send_idx;
  logic       select;
  logic       wr_valid_q;
  logic       spill_valid_q;

  assign unsent       = valid_q & ~sent_q;
  assign ready_unsent = unsent & ready;

  // RVWMO passes older entries that are still held back, RVTSO waits for them
  always_comb begin
    for (int i = 0; i < CSB_DEPTH; i++) begin
      if (Tso) begin
        send_sel[i] = ready_unsent[i] && !(|(unsent & older[i]));
      end else begin
        send_sel[i] = ready_unsent[i] && !(|(ready_unsent & older[i]));
      end
    end
  end

  assign select   = online_q && !spill_valid_q && (send_sel != '0);
  assign selected = select ? send_sel : '0;
  assign send_idx = onehot_to_idx(send_sel);

  // ===========================================================================
  // Insert
  // ===========================================================================

  entry_vec_t                    mergeable;
  entry_vec_t [CSB_INSERT_W-1:0] line_hit;
  entry_vec_t                    free;
  entry_vec_t                    free_low;
  entry_vec_t                    free_high;
  logic                          any_free;
  logic                          two_free;
  logic                          same_line;
  logic                          merge0;
  logic                          merge1;
  logic                          join1;
  logic                          alloc1;

  // An entry selected in this cycle is already on its way to the write
  // register, so a store to its line must allocate a new entry.
  assign mergeable = valid_q & open_q & ~selected;

  always_comb begin
    for (int k = 0; k < CSB_INSERT_W; k++) begin
      for (int i = 0; i < CSB_DEPTH; i++) begin
        line_hit[k][i] = mergeable[i] && (entry_line[i] == insert_i[k].line);
      end
    end
  end

  // Keep a freed entry out of the free vector for four cycles. A load that
  // matched it in the done cycle parks on it three cycles later, and both its
  // wake and its load_wait_i bit must see the old entry gone.
  always_comb begin
    free = ~valid_q;
    for (int d = 0; d < ReuseDelay; d++) begin
      free &= ~freed_q[d];
    end
  end

  hw_find_first #(
      .Width(CSB_DEPTH)
  ) u_free_low (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (free),
      .first_o(free_low)
  );

  hw_find_first #(
      .Width  (CSB_DEPTH),
      .FromTop(1'b1)
  ) u_free_high (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .vec_i  (free),
      .first_o(free_high)
  );

  assign any_free = |free;
  assign two_free = any_free && (free_low != free_high);

  assign same_line = insert_i[0].line == insert_i[1].line;
  assign merge0    = |line_hit[0];

  // A second store of another line cannot merge past the first one in RVTSO
  assign join1  = same_line;
  assign merge1 = !Tso && !same_line && |line_hit[1];
  assign alloc1 = !join1 && !merge1;

  assign accept_o[0] = insert_i[0].valid && (merge0 || any_free);
  assign accept_o[1] = accept_o[0]
                    && insert_i[1].valid
                    && (!alloc1 || (merge0 ? any_free : two_free));

  entry_vec_t target0;
  entry_vec_t target1;
  entry_vec_t new0;
  entry_vec_t new1;
  entry_vec_t alloc_vec;

  always_comb begin
    new0    = '0;
    new1    = '0;
    target0 = '0;
    target1 = '0;
    if (accept_o[0]) begin
      new0    = merge0 ? '0 : free_low;
      target0 = merge0 ? line_hit[0] : free_low;
    end
    if (accept_o[1]) begin
      if (alloc1) begin
        new1 = merge0 ? free_low : free_high;
      end
      target1 = join1 ? target0 : merge1 ? line_hit[1] : new1;
    end
  end

  assign alloc_vec = new0 | new1;

  // ===========================================================================
  // Entry payload
  // ===========================================================================

  // Store data is doubleword aligned, so it is copied to every doubleword of
  // the line and the byte mask picks the right one.
  line_mask_t [CSB_INSERT_W-1:0] insert_mask;
  line_data_t [CSB_INSERT_W-1:0] insert_data;

  always_comb begin
    for (int k = 0; k < CSB_INSERT_W; k++) begin
      insert_mask[k] = line_mask_t'(insert_i[k].mask) << (8 * insert_i[k].dw_in_line);
      insert_data[k] = {DwPerLine{insert_i[k].data}};
    end
  end

  for (genvar e = 0; e < CSB_DEPTH; e++) begin : g_entry
    line_addr_t line_q;
    line_mask_t mask_q;
    line_data_t data_q;
    line_mask_t write0;
    line_mask_t write1;

    assign write0 = target0[e] ? insert_mask[0] : '0;
    assign write1 = target1[e] ? insert_mask[1] : '0;

    always_ff @(posedge clk_i) begin
      if (alloc_vec[e]) begin
        line_q <= new1[e] ? insert_i[1].line : insert_i[0].line;
      end
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (alloc_vec[e] || write0[b] || write1[b]) begin
          mask_q[b] <= write0[b] || write1[b];
        end
      end
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (write1[b]) begin
          data_q[8*b+:8] <= insert_data[1][8*b+:8];
        end else if (write0[b]) begin
          data_q[8*b+:8] <= insert_data[0][8*b+:8];
        end
      end
    end

    assign entry_line[e] = line_q;
    assign entry_mask[e] = mask_q;
    assign entry_data[e] = data_q;
  end

  // ===========================================================================
  // Entry control
  // ===========================================================================

  entry_vec_t done_vec;
  entry_vec_t youngest_new;

  // Done responses that arrive before the L1D is online belong to writes made
  // before the reset, so they are dropped.
  always_comb begin
    done_vec = '0;
    if (online_q && l1d_done_valid_i) begin
      done_vec[l1d_done_id_i] = 1'b1;
    end
  end

  assign youngest_new = (new1 != '0) ? new1 : new0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      open_q  <= '0;
      sent_q  <= '0;
      freed_q <= '0;
    end else begin
      valid_q    <= (valid_q & ~done_vec) | alloc_vec;
      sent_q     <= (sent_q | selected) & ~done_vec & ~alloc_vec;
      freed_q    <= {freed_q[ReuseDelay-2:0], done_vec};
      if (Tso && (alloc_vec != '0)) begin
        open_q <= youngest_new;
      end else begin
        open_q <= (open_q & ~selected) | alloc_vec;
      end
    end
  end

  // Age matrix: older[i][j] is set when entry j was allocated before entry i.
  // One flop is kept per pair of entries and the mirror bit is its inverse.
  // The two differ from a full matrix only in pairs with a free entry, which
  // no selection or search looks at.
  for (genvar i = 0; i < CSB_DEPTH; i++) begin : g_age_row
    assign older[i][i] = 1'b0;

    for (genvar j = i + 1; j < CSB_DEPTH; j++) begin : g_age_pair
      logic j_older_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          j_older_q <= 1'b0;
        end else if (alloc_vec[i]) begin
          j_older_q <= valid_q[j] || (new1[i] && new0[j]);
        end else if (alloc_vec[j]) begin
          j_older_q <= !valid_q[i];
        end
      end

      assign older[i][j] = j_older_q;
      assign older[j][i] = !j_older_q;
    end
  end

  // ===========================================================================
  // Hold-back
  // ===========================================================================

  entry_vec_t written;

  assign written = target0 | target1;

  hw_lsu_csb_hold #(
      .MemModel(MemModel)
  ) u_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_q),
      .mask_i     (entry_mask),
      .alloc_i    (alloc_vec),
      .new0_i     (new0),
      .new1_i     (new1),
      .written_i  (written),
      .two_free_i (two_free),
      .load_wait_i(load_wait_i),
      .drain_req_i(drain_req_i),
      .ready_o    (ready)
  );

  // ===========================================================================
  // Write output stage
  // ===========================================================================

  // The spill register holds a selection made while the write register was
  // stalled. Selection waits for it to empty, so it never depends on the
  // write channel's ready.
  l1d_wr_t  wr_q;
  csb_idx_t spill_idx_q;
  csb_idx_t wr_src;
  logic     wr_free;
  logic     wr_load;

  assign wr_free = !wr_valid_q || l1d_wr_ready_i;
  assign wr_load = wr_free && (spill_valid_q || select);
  assign wr_src  = spill_valid_q ? spill_idx_q : send_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q    <= 1'b0;
      spill_valid_q <= 1'b0;
    end else begin
      if (wr_load) begin
        wr_valid_q <= 1'b1;
      end else if (l1d_wr_ready_i) begin
        wr_valid_q <= 1'b0;
      end
      spill_valid_q <= !wr_free && (spill_valid_q || select);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_load) begin
      wr_q.id   <= wr_src;
      wr_q.line <= entry_line[wr_src];
      wr_q.data <= entry_data[wr_src];
      wr_q.mask <= entry_mask[wr_src];
    end
    if (select && !wr_free) begin
      spill_idx_q <= send_idx;
    end
  end

  assign l1d_wr_valid_o = wr_valid_q;
  assign l1d_wr_o       = wr_q;

  // ===========================================================================
  // L1D idle interlock
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      online_q <= 1'b0;
    end else if (l1d_idle_i) begin
      online_q <= 1'b1;
    end
  end

  assign l1d_online_o = online_q;

  // ===========================================================================
  // Load search
  // ===========================================================================

  for (genvar p = 0; p < LD_PIPES; p++) begin : g_search
    hw_lsu_csb_search u_search (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .search1_i    (search1_i[p]),
        .search2_i    (search2_i[p]),
        .result_o     (result_o[p]),
        .entry_valid_i(valid_q),
        .entry_line_i (entry_line),
        .entry_mask_i (entry_mask),
        .entry_data_i (entry_data),
        .entry_older_i(older)
    );
  end

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  always_comb begin
    count_o = '0;
    for (int i = 0; i < CSB_DEPTH; i++) begin
      count_o += (CSB_IDX_W + 1)'(valid_q[i]);
    end
  end

  assign valid_o = valid_q;
  assign empty_o = (valid_q == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HW_ASSERT_HANDSHAKE(a_wr_handshake, l1d_wr_valid_o, l1d_wr_ready_i, l1d_wr_o)
  `HW_ASSERT_KNOWN(a_wr_valid_known, l1d_wr_valid_o)
  `HW_ASSERT_KNOWN(a_accept_known, accept_o)
  `HW_ASSERT_NEVER(a_wr_offline, l1d_wr_valid_o && !online_q)
  `HW_ASSERT_NEVER(a_accept_order, accept_o[1] && !accept_o[0])
  `HW_ASSERT_NEVER(a_insert_order, insert_i[1].valid && !insert_i[0].valid)
  `HW_ASSERT_NEVER(a_open_live, |(open_q & ~unsent))
  `HW_ASSERT_NEVER(a_sent_live, |(sent_q & ~valid_q))
  `HW_ASSERT_NEVER(a_alloc_busy, |(alloc_vec & ~free))
  `HW_ASSERT_NEVER(a_merge_sent, |(written & ~alloc_vec & (sent_q | selected)))
  `HW_ASSERT_NEVER(a_spill_alone, spill_valid_q && !wr_valid_q)
  `HW_ASSERT_ONEHOT0(a_send_onehot, send_sel)
  `HW_ASSERT_ONEHOT0(a_target0_onehot, target0)
  `HW_ASSERT_ONEHOT0(a_target1_onehot, target1)
  if (Tso) begin : g_assert_tso
    `HW_ASSERT_ONEHOT0(a_one_open, open_q)
    `HW_ASSERT_NEVER(a_held_open, |(valid_q & ~ready & ~open_q))
  end else begin : g_assert_wmo
    `HW_ASSERT_NEVER(a_open_unsent, open_q != unsent)
  end

  `HW_COVER(c_spill, spill_valid_q)
  `HW_COVER(c_held_back, (unsent != '0) && (ready_unsent == '0))

`ifndef SYNTHESIS
  // Write acceptance and the visibility bound, per entry. The bound is the
  // specified figure, kept apart from the hold-back age limit so that a change
  // of the hold-back cannot move it. Every cycle from allocation on in which
  // the write channel stalls or the L1D is offline extends it by one cycle.
  localparam int unsigned VisibleLimit = 80;

  entry_vec_t  accepted_q;
  int unsigned life_q    [CSB_DEPTH];
  int unsigned stalled_q [CSB_DEPTH];
  logic        wr_fire;
  logic        wr_blocked;

  assign wr_fire    = l1d_wr_valid_o && l1d_wr_ready_i;
  assign wr_blocked = (l1d_wr_valid_o && !l1d_wr_ready_i) || !online_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      for (int i = 0; i < CSB_DEPTH; i++) begin
        life_q[i]    <= 0;
        stalled_q[i] <= 0;
      end
    end else begin
      for (int i = 0; i < CSB_DEPTH; i++) begin
        if (alloc_vec[i]) begin
          accepted_q[i] <= 1'b0;
          life_q[i]     <= 1;
          stalled_q[i]  <= wr_blocked ? 1 : 0;
        end else if (valid_q[i] && !accepted_q[i]) begin
          accepted_q[i] <= wr_fire && (wr_q.id == csb_idx_t'(i));
          life_q[i]     <= life_q[i] + 1;
          stalled_q[i]  <= stalled_q[i] + (wr_blocked ? 1 : 0);
        end
      end
    end
  end

  logic visible_late;

  always_comb begin
    visible_late = 1'b0;
    for (int i = 0; i < CSB_DEPTH; i++) begin
      visible_late |= valid_q[i] && !accepted_q[i]
                   && (life_q[i] > VisibleLimit + stalled_q[i]);
    end
  end

  // New entries, which no load can wait on yet
  entry_vec_t fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= alloc_vec;
    end
  end

  // Order invariants over entry pairs
  logic fifo_error;
  logic line_send_error;
  logic open_line_error;
  logic accept_order_error;
  logic done_line_error;

  always_comb begin
    fifo_error         = 1'b0;
    line_send_error    = 1'b0;
    open_line_error    = 1'b0;
    accept_order_error = 1'b0;
    done_line_error    = 1'b0;
    for (int i = 0; i < CSB_DEPTH; i++) begin
      for (int j = 0; j < CSB_DEPTH; j++) begin
        if (i != j && valid_q[i] && valid_q[j]) begin
          fifo_error |= sent_q[i] && !sent_q[j] && !older[j][i];
          line_send_error |= sent_q[i] && !sent_q[j] && older[i][j]
                          && (entry_line[i] == entry_line[j]);
          open_line_error |= open_q[i] && open_q[j] && (entry_line[i] == entry_line[j]);
          accept_order_error |= wr_fire && (wr_q.id == csb_idx_t'(i)) && older[i][j]
                             && !accepted_q[j];
          done_line_error |= online_q && l1d_done_valid_i && (l1d_done_id_i == csb_idx_t'(i))
                          && older[i][j] && (entry_line[i] == entry_line[j]);
        end
      end
    end
  end

  // RVWMO selection that passes an entry still held back
  logic pass_held;

  always_comb begin
    pass_held = 1'b0;
    for (int i = 0; i < CSB_DEPTH; i++) begin
      pass_held |= selected[i] && |(unsent & ~ready & older[i]);
    end
  end

  // A write passes no unaccepted older entry of its line, and is sent once
  logic line_pass;

  always_comb begin
    line_pass = 1'b0;
    for (int j = 0; j < CSB_DEPTH; j++) begin
      line_pass |= valid_q[j] && !accepted_q[j] && older[wr_q.id][j]
                && (csb_idx_t'(j) != wr_q.id) && (entry_line[j] == entry_line[wr_q.id]);
    end
  end

  `HW_ASSERT(a_write_line_order, wr_fire |-> !line_pass)
  `HW_ASSERT(a_write_once, wr_fire |-> (valid_q[wr_q.id] && !accepted_q[wr_q.id]))

  `HW_ASSERT_NEVER(a_done_unsent,
                   online_q && l1d_done_valid_i
                   && !(valid_q[l1d_done_id_i] && accepted_q[l1d_done_id_i]))
  `HW_ASSERT_NEVER(a_done_line_order, done_line_error)
  `HW_ASSERT_NEVER(a_visibility, visible_late)
  `HW_ASSERT_NEVER(a_wait_fresh, |(load_wait_i & fresh_q))
  `HW_ASSERT_NEVER(a_line_send_order, line_send_error)
  `HW_ASSERT_NEVER(a_open_line_unique, open_line_error)
  if (Tso) begin : g_order_tso
    `HW_ASSERT_NEVER(a_send_order, fifo_error)
    `HW_ASSERT_NEVER(a_tso_accept_order, accept_order_error)
  end else begin : g_order_wmo
    `HW_COVER(c_pass_held, pass_held)
  end
`endif

endmodule
