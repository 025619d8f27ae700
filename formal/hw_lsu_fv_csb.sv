// =============================================================================
// hw_lsu_fv_csb.sv : CSB write order and entry proof harness
// =============================================================================

module hw_lsu_fv_csb
  import hw_lsu_pkg::*;
#(
    parameter  mem_model_e  MemModel   = MM_RVWMO,
    parameter  bit          CheckBound = 1'b0,
    localparam int unsigned LinePickW  = 2
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input csb_insert_t  [CSB_INSERT_W-1:0]                insert_raw_i,
    input logic         [CSB_INSERT_W-1:0][LinePickW-1:0] line_pick_i,
    input csb_search1_t [    LD_PIPES-1:0]                search1_i,
    input ld_l2_t       [    LD_PIPES-1:0]                search2_i,
    input logic         [   CSB_DEPTH-1:0]                load_wait_i,
    input logic                                           drain_req_i,
    input logic                                           l1d_wr_ready_i,
    input logic                                           l1d_done_valid_i,
    input csb_idx_t                                       l1d_done_id_i
);

  localparam logic Tso = (MemModel == MM_RVTSO);

  // Stores name one of four lines. The CSB compares lines only for
  // equality, so four lines give every relation among four entries.
  csb_insert_t [CSB_INSERT_W-1:0] insert_i;

  always_comb begin
    for (int k = 0; k < CSB_INSERT_W; k++) begin
      insert_i[k]      = insert_raw_i[k];
      insert_i[k].line = line_addr_t'(line_pick_i[k]);
    end
  end

  // verilog_format: off
  localparam int unsigned VisibleLimit = 80;
  localparam int unsigned LifeW        = 7;
  // verilog_format: on

  typedef logic [CSB_DEPTH-1:0] entry_vec_t;
  typedef logic [LifeW-1:0] life_t;

  logic        [CSB_INSERT_W-1:0] accept;
  csb_result_t [    LD_PIPES-1:0] result;
  entry_vec_t                     valid;
  logic                           empty;
  logic        [     CSB_IDX_W:0] count;
  logic                           wr_valid;
  l1d_wr_t                        wr;
  logic                           l1d_idle;
  logic                           online;

  hw_lsu_csb #(
      .MemModel(MemModel)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .insert_i        (insert_i),
      .accept_o        (accept),
      .search1_i       (search1_i),
      .search2_i       (search2_i),
      .result_o        (result),
      .load_wait_i     (load_wait_i),
      .drain_req_i     (drain_req_i),
      .valid_o         (valid),
      .empty_o         (empty),
      .count_o         (count),
      .l1d_wr_valid_o  (wr_valid),
      .l1d_wr_o        (wr),
      .l1d_wr_ready_i  (l1d_wr_ready_i),
      .l1d_done_valid_i(l1d_done_valid_i),
      .l1d_done_id_i   (l1d_done_id_i),
      .l1d_idle_i      (l1d_idle),
      .l1d_online_o    (online)
  );

  // Entries written by each insert port and entries allocated, read from
  // inside the CSB because no port names them
  entry_vec_t target0;
  entry_vec_t target1;
  entry_vec_t alloc;

  assign target0 = u_dut.target0;
  assign target1 = u_dut.target1;
  assign alloc   = u_dut.alloc_vec;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // L1D write side model
  // ===========================================================================

  // Writes accepted and not yet answered, with their lines and acceptance
  // order, so that done responses keep the order of the writes to one line
  entry_vec_t                                owed_q;
  line_addr_t [CSB_DEPTH-1:0]                owed_line_q;
  logic       [CSB_DEPTH-1:0][CSB_DEPTH-1:0] owed_before_q;
  logic                                      wr_fire;

  assign wr_fire  = wr_valid && l1d_wr_ready_i;

  // The L1D is idle exactly when no write is owed
  assign l1d_idle = (owed_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q        <= '0;
      owed_line_q   <= '0;
      owed_before_q <= '0;
    end else begin
      if (l1d_done_valid_i) begin
        owed_q[l1d_done_id_i] <= 1'b0;
      end
      if (wr_fire) begin
        owed_q[wr.id]      <= 1'b1;
        owed_line_q[wr.id] <= wr.line;
        for (int j = 0; j < CSB_DEPTH; j++) begin
          owed_before_q[wr.id][j] <= owed_q[j] && !(l1d_done_valid_i && (l1d_done_id_i == csb_idx_t'(j)));
        end
      end
    end
  end

  always_comb begin
    // A done answers an owed write, in a later cycle than its acceptance
    if (l1d_done_valid_i) begin
      assume (owed_q[l1d_done_id_i]);
    end
    // Done responses of one line come in acceptance order
    for (int j = 0; j < CSB_DEPTH; j++) begin
      if (l1d_done_valid_i && owed_before_q[l1d_done_id_i][j] && owed_q[j]
          && (owed_line_q[j] == owed_line_q[l1d_done_id_i])) begin
        assume (1'b0);
      end
    end
    // Committed stores come in order, the second slot only with the first
    if (insert_i[1].valid) begin
      assume (insert_i[0].valid);
    end
  end

  // ===========================================================================
  // Reference entry state
  // ===========================================================================

  // held_q: the entry holds stores whose write has not been accepted.
  // later_q[e][f]: entry e holds a store younger than some store of entry f.
  entry_vec_t                                live_q;
  entry_vec_t                                held_q;
  line_addr_t [CSB_DEPTH-1:0]                line_q;
  logic       [CSB_DEPTH-1:0][CSB_DEPTH-1:0] later_q;
  entry_vec_t                                done_vec;

  always_comb begin
    done_vec = '0;
    if (online && l1d_done_valid_i) begin
      done_vec[l1d_done_id_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      held_q  <= '0;
      line_q  <= '0;
      later_q <= '0;
    end else begin
      live_q <= (live_q & ~done_vec) | alloc;
      for (int e = 0; e < CSB_DEPTH; e++) begin
        if (wr_fire && (wr.id == csb_idx_t'(e))) begin
          held_q[e] <= 1'b0;
        end
        if (target0[e] || target1[e]) begin
          held_q[e] <= 1'b1;
        end
        if (alloc[e]) begin
          line_q[e] <= (target1[e] && !target0[e]) ? insert_i[1].line : insert_i[0].line;
        end
        for (int f = 0; f < CSB_DEPTH; f++) begin
          if (alloc[e]) begin
            later_q[e][f] <= 1'b0;
            later_q[f][e] <= 1'b0;
          end
        end
      end
      // A store is younger than every held store and than the first slot
      for (int e = 0; e < CSB_DEPTH; e++) begin
        for (int f = 0; f < CSB_DEPTH; f++) begin
          if ((e != f) && (target0[e] || target1[e])
              && ((held_q[f] && !alloc[f]) || (target1[e] && target0[f]))) begin
            later_q[e][f] <= 1'b1;
          end
        end
      end
    end
  end

  // Cycles since allocation in which the write channel did not stall and
  // the L1D was online, counted until the write is accepted
  life_t [CSB_DEPTH-1:0] life_q;
  logic                  blocked;

  assign blocked = (wr_valid && !l1d_wr_ready_i) || !online;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      life_q <= '0;
    end else begin
      for (int e = 0; e < CSB_DEPTH; e++) begin
        if (alloc[e]) begin
          life_q[e] <= blocked ? life_t'(0) : life_t'(1);
        end else if (live_q[e] && held_q[e] && !blocked && (life_q[e] != '1)) begin
          life_q[e] <= life_q[e] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [CSB_IDX_W:0] popcount;

  always_comb begin
    popcount = '0;
    for (int e = 0; e < CSB_DEPTH; e++) begin
      popcount = popcount + (CSB_IDX_W + 1)'(valid[e]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // Property 4: every accepted store goes to exactly one entry
      if (accept[0]) begin
        assert ((target0 != '0) && ((target0 & (target0 - 1'b1)) == '0));
      end else begin
        assert (target0 == '0);
      end
      if (accept[1]) begin
        assert ((target1 != '0) && ((target1 & (target1 - 1'b1)) == '0));
      end else begin
        assert (target1 == '0);
      end

      // Property 4: a store is never written into an entry that has been sent
      // or that is free, and allocation takes only free entries
      for (int e = 0; e < CSB_DEPTH; e++) begin
        if ((target0[e] || target1[e]) && !alloc[e]) begin
          assert (live_q[e] && held_q[e]);
        end
        if (alloc[e]) begin
          assert (!live_q[e]);
        end
      end

      // Property 4: entries leave only through their done response
      assert (valid == live_q);
      assert (count == popcount);
      assert (empty == (live_q == '0));

      // Property 4: each entry's write is sent once, with its own line
      if (wr_valid) begin
        assert (live_q[wr.id] && held_q[wr.id]);
        assert (wr.line == line_q[wr.id]);
      end

      // Property 5: a write is accepted within 80 cycles that neither stall
      // nor fall while the L1D is offline
      if (CheckBound) begin
        for (int e = 0; e < CSB_DEPTH; e++) begin
          if (live_q[e] && held_q[e]) begin
            assert (32'(life_q[e]) <= VisibleLimit);
          end
        end
      end

      // Property 3: a line write passes no held store older than its own,
      // among all entries in RVTSO and among the entries of its line in
      // RVWMO. The bound tasks leave it to the PDR tasks, because their
      // induction carries no invariant for it.
      if (wr_fire && !CheckBound) begin
        for (int f = 0; f < CSB_DEPTH; f++) begin
          if (held_q[f] && (csb_idx_t'(f) != wr.id) && (Tso || (line_q[f] == line_q[wr.id]))) begin
            assert (!later_q[wr.id][f]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Bound strengthening
  // ===========================================================================

  // An entry is held back, ready and unsent, or sent and waiting in the
  // write or spill register. Its work is the number of held entries that
  // must be accepted before it or with it. Once ready it needs at most one
  // bubble and one accepting cycle per unit of work, and while held back its
  // life is no longer than its age count, which ends the hold at 63.
  localparam int unsigned ReadyLimit = 69;

  entry_vec_t held_back;
  entry_vec_t ready_wait;
  entry_vec_t in_flight;
  logic [CSB_IDX_W:0] sent_work;
  logic [CSB_DEPTH-1:0][CSB_IDX_W:0] ready_work;

  always_comb begin
    sent_work = '0;
    for (int e = 0; e < CSB_DEPTH; e++) begin
      held_back[e]  = live_q[e] && held_q[e] && !u_dut.ready[e] && !u_dut.sent_q[e];
      ready_wait[e] = live_q[e] && held_q[e] && u_dut.ready[e] && !u_dut.sent_q[e];
      in_flight[e]  = live_q[e] && held_q[e] && u_dut.sent_q[e];
      sent_work     = sent_work + (CSB_IDX_W + 1)'(in_flight[e]);
    end
    for (int e = 0; e < CSB_DEPTH; e++) begin
      ready_work[e] = sent_work;
      for (int f = 0; f < CSB_DEPTH; f++) begin
        if (live_q[f] && held_q[f] && !u_dut.sent_q[f] && ((f == e) || u_dut.older[e][f])) begin
          ready_work[e] = ready_work[e] + 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < CSB_DEPTH; e++) begin : g_bound
    always_ff @(posedge clk_i) begin
      if (CheckBound && !init_q && rst_ni) begin
        if (held_back[e]) begin
          assert (32'(life_q[e]) <= 32'(u_dut.u_hold.age_q[Tso?0 : e]));
          for (int f = 0; f < CSB_DEPTH; f++) begin
            if (Tso && (f != e) && live_q[f]) begin
              assert (u_dut.older[e][f]);
            end
          end
        end
        for (int f = 0; f < CSB_DEPTH; f++) begin
          if (!Tso && (f != e) && held_back[f] && live_q[e] && held_q[e] && u_dut.older[e][f]) begin
            assert (32'(life_q[e]) <= 32'(u_dut.u_hold.age_q[f]));
          end
        end
        if (ready_wait[e]) begin
          assert (32'(life_q[e]) + 32'(ready_work[e]) + ((sent_work == '0) ? 1 : 0)
                  <= ReadyLimit + 1);
        end
        if (in_flight[e]) begin
          assert ((wr_valid && (wr.id == csb_idx_t'(e)))
                  || (u_dut.spill_valid_q && (u_dut.spill_idx_q == csb_idx_t'(e))));
          if (u_dut.spill_valid_q && (u_dut.spill_idx_q == csb_idx_t'(e))) begin
            assert (32'(life_q[e]) + 2 <= ReadyLimit + 1);
          end else begin
            assert (32'(life_q[e]) + 1 <= ReadyLimit + 1);
          end
        end
      end
    end
  end

  // Write path, entry state and age order behind the bound
  always_ff @(posedge clk_i) begin
    if (CheckBound && !init_q && rst_ni) begin
      if (u_dut.spill_valid_q) begin
        assert (wr_valid);
        assert (in_flight[u_dut.spill_idx_q]);
      end
      if (wr_valid) begin
        assert (in_flight[wr.id]);
      end
      assert (sent_work == (CSB_IDX_W + 1)'(wr_valid) + (CSB_IDX_W + 1)'(u_dut.spill_valid_q));
      assert ((u_dut.open_q & ~(live_q & ~u_dut.sent_q)) == '0);
      assert ((u_dut.sent_q & ~live_q) == '0);
      if (wr_valid || (owed_q != '0)) begin
        assert (online);
      end
      for (int e = 0; e < CSB_DEPTH; e++) begin
        if (live_q[e]) begin
          assert (u_dut.entry_line[e] == line_q[e]);
          assert (held_q[e] || u_dut.sent_q[e]);
        end
        assert (owed_q[e] == (live_q[e] && !held_q[e]));
        if (!live_q[e]) begin
          assert (!held_q[e]);
        end
        for (int f = 0; f < CSB_DEPTH; f++) begin
          for (int g = 0; g < CSB_DEPTH; g++) begin
            if (live_q[e] && live_q[f] && live_q[g] && (e != g)
                && u_dut.older[e][f] && u_dut.older[f][g]) begin
              assert (u_dut.older[e][g]);
            end
          end
          if ((e != f) && u_dut.open_q[e] && u_dut.open_q[f]) begin
            assert (!Tso && (line_q[e] != line_q[f]));
          end
        end
      end
    end
  end

endmodule
