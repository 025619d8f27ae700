.. =============================================================================
.. interface.rst : Headway-LSU ports, protocols and registers
.. =============================================================================

==========================================
Headway-LSU Interface Specification
==========================================

1. Block
========

Headway-LSU is the load-store unit of a 64-bit out-of-order RISC-V core. It
takes up to four memory operations a cycle from rename and dispatch, executes
loads on two load pipes and store addresses on two store pipes, and writes
committed stores to the L1D through a committed store buffer (CSB) of 16 line
entries. Loads may run ahead of older stores whose addresses are unknown. When
such a guess is wrong the LSU asks the ROB to flush from the load.

The block has one clock (``clk_i``) and one active-low reset (``rst_ni``),
released synchronously to ``clk_i``. It may be asserted asynchronously only
while the L1D is also in reset (Section 6). Every port is sampled and driven
on the rising edge of ``clk_i``.

The memory model is chosen by the top-level parameter ``MemModel`` of type
``hw_lsu_pkg::mem_model_e``, ``MM_RVWMO`` (the default) or ``MM_RVTSO``. The
two builds differ only in the rules of Section 8.

The sizes in the table below are package parameters of ``hw_lsu_pkg``. The
five depths can be set by the defines ``HW_LSU_LQ_DEPTH``,
``HW_LSU_SQ_DEPTH``, ``HW_LSU_CSB_DEPTH``, ``HW_LSU_SSIT_DEPTH`` and
``HW_LSU_LFST_DEPTH`` for tests and proofs at small sizes. Every figure of
this specification is given at the defaults.

=============== ======= ==================================================
Parameter       Default Meaning
=============== ======= ==================================================
``LQ_DEPTH``    64      load queue entries
``SQ_DEPTH``    48      store queue entries
``CSB_DEPTH``   16      committed store buffer entries of 64 bytes
``SSIT_DEPTH``  2048    store set ID table entries
``LFST_DEPTH``  64      last fetched store table entries
``ROB_ID_W``    9       ROB identifier width
``PREG_W``      8       physical register tag width
``PA_W``        56      physical address width
``VA_W``        64      virtual address width
=============== ======= ==================================================

1.1 Operations and queue entries
--------------------------------

Each operation takes the queue entries and uses the issue ports given in the
table below. The LQ and SQ are allocated in program order, and an entry is
named by a pointer of index and wrap bit (``lq_ptr_t``, ``sq_ptr_t``).

============== ========= ========= ===================================
Operation      LQ entry  SQ entry  Issued on
============== ========= ========= ===================================
Load           yes       no        load issue
Store          no        yes       store address and store data
LR             yes       no        load issue
SC, AMO        yes       yes       store address and store data
FENCE, FENCE.I yes       no        not issued
============== ========= ========= ===================================

1.2 Timing notation
-------------------

The cycle in which a load issue handshake completes is L0. L1 to L4 are the
four cycles after it. For a store address the issue cycle is S0. The cycle in
which a dispatch group is accepted is D0.

2. Ports
========

The ports are listed in the table below, in the order of the module
declaration. Payload types are packed structs of ``hw_lsu_pkg``, and an
array of ports is shown by its range. Every output is driven from a flop,
except ``replay_valid_o`` and ``replay_rob_id_o`` (Section 3.6) and
``l1d_fill_ready_o``, which is the AND of two flops.

.. list-table:: Ports
   :header-rows: 1
   :widths: 18 30 7 45

   * - Group
     - Port
     - Dir
     - Type
   * - Clock, reset
     - ``clk_i``
     - in
     - ``logic``
   * -
     - ``rst_ni``
     - in
     - ``logic``
   * - Dispatch
     - ``disp_valid_i``
     - in
     - ``logic [3:0]``
   * -
     - ``disp_slot_i``
     - in
     - ``disp_slot_t [3:0]``
   * -
     - ``disp_ready_o``
     - out
     - ``logic``
   * -
     - ``lq_tail_o``
     - out
     - ``lq_ptr_t``
   * -
     - ``sq_tail_o``
     - out
     - ``sq_ptr_t``
   * - Load issue
     - ``ld_issue_valid_i``
     - in
     - ``logic [1:0]``
   * -
     - ``ld_issue_i``
     - in
     - ``ld_issue_t [1:0]``
   * -
     - ``ld_issue_ready_o``
     - out
     - ``logic [1:0]``
   * - Store address issue
     - ``st_issue_valid_i``
     - in
     - ``logic [1:0]``
   * -
     - ``st_issue_i``
     - in
     - ``st_issue_t [1:0]``
   * -
     - ``st_issue_ready_o``
     - out
     - ``logic [1:0]``
   * - Store data
     - ``st_data_valid_i``
     - in
     - ``logic [1:0]``
   * -
     - ``st_data_i``
     - in
     - ``st_data_t [1:0]``
   * - Load writeback
     - ``ld_wake_valid_o``
     - out
     - ``logic [1:0]``
   * -
     - ``ld_wake_pdst_o``
     - out
     - ``preg_t [1:0]``
   * -
     - ``ld_wb_valid_o``
     - out
     - ``logic [1:0]``
   * -
     - ``ld_wb_o``
     - out
     - ``wb_t [1:0]``
   * -
     - ``ld_cancel_valid_o``
     - out
     - ``logic [1:0]``
   * -
     - ``ld_cancel_pdst_o``
     - out
     - ``preg_t [1:0]``
   * -
     - ``late_wb_valid_o``
     - out
     - ``logic``
   * -
     - ``late_wb_o``
     - out
     - ``wb_t``
   * - Completion
     - ``st_cmpl_valid_o``
     - out
     - ``logic [1:0]``
   * -
     - ``st_cmpl_rob_id_o``
     - out
     - ``rob_id_t [1:0]``
   * -
     - ``head_cmpl_valid_o``
     - out
     - ``logic``
   * -
     - ``head_cmpl_o``
     - out
     - ``head_cmpl_t``
   * - ROB
     - ``rob_head_id_i``
     - in
     - ``rob_id_t``
   * -
     - ``ld_retire_cnt_i``
     - in
     - ``logic [2:0]``
   * -
     - ``st_retire_cnt_i``
     - in
     - ``logic [1:0]``
   * -
     - ``flush_valid_i``
     - in
     - ``logic``
   * -
     - ``flush_rob_id_i``
     - in
     - ``rob_id_t``
   * -
     - ``replay_valid_o``
     - out
     - ``logic``
   * -
     - ``replay_rob_id_o``
     - out
     - ``rob_id_t``
   * -
     - ``head_busy_o``
     - out
     - ``logic``
   * - DTLB
     - ``dtlb_req_valid_o``
     - out
     - ``logic [3:0]``
   * -
     - ``dtlb_req_o``
     - out
     - ``dtlb_req_t [3:0]``
   * -
     - ``dtlb_rsp_i``
     - in
     - ``dtlb_rsp_t [3:0]``
   * -
     - ``dtlb_refill_i``
     - in
     - ``logic``
   * - L1D load
     - ``l1d_ld_req_valid_o``
     - out
     - ``logic [1:0]``
   * -
     - ``l1d_ld_req_o``
     - out
     - ``l1d_ld_req_t [1:0]``
   * -
     - ``l1d_ld_tag_valid_o``
     - out
     - ``logic [1:0]``
   * -
     - ``l1d_ld_tag_o``
     - out
     - ``l1d_ld_tag_t [1:0]``
   * -
     - ``l1d_ld_rsp_valid_i``
     - in
     - ``logic [1:0]``
   * -
     - ``l1d_ld_rsp_i``
     - in
     - ``l1d_ld_rsp_t [1:0]``
   * -
     - ``l1d_mshr_free_i``
     - in
     - ``logic``
   * -
     - ``l1d_idle_i``
     - in
     - ``logic``
   * - L1D miss data
     - ``l1d_fill_valid_i``
     - in
     - ``logic``
   * -
     - ``l1d_fill_i``
     - in
     - ``l1d_fill_t``
   * -
     - ``l1d_fill_ready_o``
     - out
     - ``logic``
   * - L1D write
     - ``l1d_wr_valid_o``
     - out
     - ``logic``
   * -
     - ``l1d_wr_o``
     - out
     - ``l1d_wr_t``
   * -
     - ``l1d_wr_ready_i``
     - in
     - ``logic``
   * -
     - ``l1d_wr_done_valid_i``
     - in
     - ``logic``
   * -
     - ``l1d_wr_done_id_i``
     - in
     - ``csb_idx_t``
   * - L1D write prefetch
     - ``l1d_pf_valid_o``
     - out
     - ``logic [1:0]``
   * -
     - ``l1d_pf_line_o``
     - out
     - ``line_addr_t [1:0]``
   * - L1D atomic
     - ``l1d_amo_valid_o``
     - out
     - ``logic``
   * -
     - ``l1d_amo_o``
     - out
     - ``l1d_amo_req_t``
   * -
     - ``l1d_amo_ready_i``
     - in
     - ``logic``
   * -
     - ``l1d_amo_rsp_valid_i``
     - in
     - ``logic``
   * -
     - ``l1d_amo_rsp_i``
     - in
     - ``l1d_amo_rsp_t``
   * - L1D invalidation
     - ``l1d_inv_valid_i``
     - in
     - ``logic``
   * -
     - ``l1d_inv_line_i``
     - in
     - ``line_addr_t``
   * - Registers
     - ``reg_req_valid_i``
     - in
     - ``logic``
   * -
     - ``reg_req_i``
     - in
     - ``reg_req_t``
   * -
     - ``reg_rsp_valid_o``
     - out
     - ``logic``
   * -
     - ``reg_rsp_rdata_o``
     - out
     - ``xdata_t``

The widths of the scalar types at the default sizes are given in the table
below. The fields of each payload struct are given with its protocol in
Sections 3 to 5.

=============== ===== ==================================================
Type            Bits  Contents
=============== ===== ==================================================
``rob_id_t``    9     ROB identifier
``preg_t``      8     physical register tag
``lq_ptr_t``    7     wrap bit and 6-bit LQ index
``sq_ptr_t``    7     wrap bit and 6-bit SQ index
``csb_idx_t``   4     CSB entry index
``line_addr_t`` 50    physical line address, bits 55 to 6
``xdata_t``     64    register value or doubleword
=============== ===== ==================================================

A valid/ready channel transfers in a cycle in which both are high. Valid
never depends on ready, and a valid that is not taken stays high with its
payload unchanged.

3. Core-side protocols
======================

3.1 Dispatch
------------

A group of up to four slots is offered with ``disp_valid_i``. Slot 0 is the
oldest. Slots whose valid is low are skipped, and the valid slots need not be
contiguous. The group is accepted in every cycle in which ``disp_ready_o`` is
high, and the slots are then allocated (D0).

Each slot carries the fields in the table below (``disp_slot_t``).

=============== =====================================================
Field           Meaning
=============== =====================================================
``op``          load, store, LR, SC, AMO, FENCE or FENCE.I
``amo``         AMO function (AMO only)
``size``        1, 2, 4 or 8 bytes
``is_unsigned`` zero-extend the loaded value (loads only)
``aq``, ``rl``  acquire and release bits (LR, SC, AMO)
``fence_pred``  predecessor set, bits I, O, R, W from bit 3 to bit 0
``fence_succ``  successor set, same order
``fence_tso``   FENCE.TSO
``rob_id``      ROB identifier
``pdst``        destination register tag (loads, LR, SC, AMO)
``pc``          program counter, used by the store-set predictor
=============== =====================================================

Slot *i* takes the LQ entry ``lq_tail_o`` plus the number of valid slots
before it that take an LQ entry, and likewise for the SQ. The tails move past
the allocated entries in D0, so the next group sees the new values in the
following cycle.

``disp_ready_o`` is a flop. It is high in a cycle exactly when the cycle
before showed no flush and no predictor hold and left at least four LQ
entries and four SQ entries free after its own allocations. An entry counts
as free from the cycle after it leaves its queue, but an entry that a flush
kills counts as free only from the second cycle after the flush, so a flush
that finds a queue nearly full keeps the ready low for two cycles. The
predictor holds dispatch for one cycle per table write each time it trains
(one or two writes), and a training read costs one more low cycle only when
the group of its cycle reads more than two table copies. Slots presented in
a cycle with ``flush_valid_i`` are never allocated, whatever
``disp_ready_o`` shows, because every such slot is younger than the flush
point. For the same reason a dispatch group or an issue killed by a flush
may be withdrawn from the flush cycle on.

The scheduler may issue an operation no earlier than two cycles after D0.

3.2 Load issue
--------------

A load or LR is issued once on either load pipe with ``ld_issue_i`` = {LQ
pointer, base register value, 12-bit signed offset}. The address is base plus
the sign-extended offset. ``ld_issue_ready_o[p]`` is a flop. It is lowered for
one cycle whenever the LQ needs pipe *p* to replay a waiting load or to run a
part of a crossing load at the ROB head, and it is low during reset. Outside
reset it is never low in more than three consecutive cycles, so an issue
offered on either pipe is taken within four cycles, however often waiting
loads become ready. The LSU replays loads internally, so a load is never
issued twice.

3.3 Store address and store data
--------------------------------

A store, SC or AMO is issued once on either store pipe with ``st_issue_i`` =
{SQ pointer, base, 12-bit signed offset}. ``st_issue_ready_o[p]`` is a flop.
It is low in every cycle in which the SQ replays a store into pipe *p* after a
DTLB miss or runs a part of a crossing store at the ROB head, and during
reset. Outside reset it is never low in more than three consecutive cycles,
so an issue offered on either pipe is taken within four cycles, however
often stores miss the DTLB.

The store data is given once on either store data port, ``st_data_i`` = {SQ
pointer, 64-bit register value}. It is always accepted, may come before or
after the address, and uses the low bytes of the value for narrow stores.
Data for a store that the flush of its cycle kills is accepted and dropped.

3.4 Load writeback
------------------

Every load that may write back in L4 raises a speculative wakeup
(``ld_wake_valid_o``, ``ld_wake_pdst_o``) in L2. Exactly two cycles after each
wakeup the same pipe shows either a writeback (``ld_wb_valid_o``, ``ld_wb_o``
= {pdst, ROB id, data}) or a cancel (``ld_cancel_valid_o`` with the same
pdst). A cancel tells the scheduler to replay the consumers that it issued on
the wakeup. A writeback on a load pipe port is always preceded by its wakeup.
A load that hits in the L1D, or that is fully contained in one older store
with data present, writes back in L4, four cycles after issue.

Loads that finish later (miss data), loads that cross a doubleword, and the
results of LR, SC and AMO use the late port (``late_wb_valid_o``,
``late_wb_o``). The late port has no wakeup and is always accepted. Loaded
data is zero- or sign-extended to 64 bits. The result of an SC is 0 on success
and 1 on failure. An AMO returns the old value of its memory location,
sign-extended for a word AMO.

A load that is not flushed writes back exactly once, on a pipe port or on the
late port. A writeback also completes the operation in the ROB.

3.5 Completion
--------------

A store is reported complete on ``st_cmpl_valid_o[k]`` with its ROB id when
its address and data are both present, its violation search has finished and
it needs no work at the ROB head. A store that crosses a doubleword is
reported on the same port, once its two parts have been translated and searched
at the ROB head. Up to two stores are reported a cycle.

Operations finished at the ROB head are reported on ``head_cmpl_valid_o`` with
``head_cmpl_o`` = {ROB id, exception flag, cause, tval}. These are FENCE and
FENCE.I (without exception) and every operation that faults. The LSU reports
an operation there only while its ROB id equals ``rob_head_id_i``. The ROB
takes the trap and flushes from the faulting operation. The exception causes
are the RISC-V codes in the table below, and ``tval`` is the virtual address
of the byte that faulted.

========================== ==== =============================================
Cause                      Code Raised by
========================== ==== =============================================
Load address misaligned    4    LR not naturally aligned
Load access fault          5    DTLB access fault on a load or LR
Store address misaligned   6    SC or AMO not naturally aligned
Store access fault         7    DTLB access fault on a store, SC or AMO
Load page fault            13   DTLB page fault on a load or LR
Store page fault           15   DTLB page fault on a store, SC or AMO
========================== ==== =============================================

An access that crosses a doubleword is performed as two parts at the ROB
head, the part in the first doubleword and the part in the next. Its
``tval`` is the address of its first byte that faults. That is the access
address when the page of the first byte faults, whether or not the second
page faults too, and when the access lies in one page. It is the first byte
of the second page only when the first page translates and the second page
faults. A store that faults never reaches the CSB, and a load that faults
never writes back. Both pages of a crossing load are translated before
either part reads the L1D, and at the ROB head a crossing store translates
its first part before its second, both on DTLB port 2. A crossing load
writes back only after every older store has been written to the L1D.

3.6 ROB
-------

``rob_head_id_i`` is the ROB id of the oldest operation not yet retired. ROB
ids are ordered by their distance from it, and the ids of live operations span
fewer than ``2**ROB_ID_W`` values.

``ld_retire_cnt_i`` (0 to 4) retires that many of the oldest LQ-holding
operations, and ``st_retire_cnt_i`` (0 to 2) that many of the oldest
SQ-holding operations that are not yet retired, in the cycle it is shown. The
ROB retires only completed operations. A retired store is committed: it is
never flushed and it reaches the L1D through the CSB.

An operation may retire in any cycle after the one in which its writeback
(Section 3.4) or its completion (Section 3.5) is shown. The two kinds below
may also retire in the cycle in which that output is shown, because the
outputs are driven from flops and the ROB can count them combinationally.

* A store reported on ``st_cmpl_valid_o``.
* A load that does not cross a doubleword, in the cycle in which its miss
  data is written back on the late port.

Every other writeback or completion is counted from the next cycle. These
are a writeback on a load pipe port, a late-port result of a crossing load,
LR, SC or AMO, and a report on ``head_cmpl_valid_o``. The LSU marks the LQ
entry of such an operation finished only at the end of the cycle in which
the output is shown, and a retirement in that cycle fails the LQ assertion
``a_retire_undone``. A ROB that cannot tell a load's miss data from the
result of a crossing load counts every late-port writeback from the next
cycle.

``flush_valid_i`` with ``flush_rob_id_i`` kills every operation whose ROB id is
equal to or younger than ``flush_rob_id_i``, in that cycle. Committed stores
are never killed. A killed load writes back in no later cycle. Because the
writeback ports are driven from flops, a writeback, cancel or completion shown
in the flush cycle itself can belong to a killed operation, and the core must
ignore it. A load killed in L2 or L3 still shows the cancel that follows its
wakeup.

``replay_valid_o`` with ``replay_rob_id_o`` asks the ROB to flush from that
load, inclusive, because the load may have read a stale value. The ROB
flushes from a load named by ``replay_valid_o`` before it retires the load
and within *F* = 8 cycles of the request, unless an older flush kills the
load first. For a request shown in cycle *C* the flush that kills the load is
shown by cycle *C* + 8. A load that a request names is not counted by
``ld_retire_cnt_i`` in the cycle of the request. In that cycle the ROB
retires only operations older than the load, and it flushes from the load as
for any other request. The LSU shows at most one request a cycle, always the
oldest load found in that cycle. The request is decided in the cycle in which
it is shown, from the L1D load response and the flush of that cycle, so
``replay_valid_o`` and ``replay_rob_id_o`` are not driven from flops. A
request never names a load that the flush of the same cycle kills. The flush
for a request shown in cycle *C* is never formed from that request in cycle
*C*, so it comes in cycles *C* + 1 to *C* + 8.

The L1D response, the request and the retire counts of one cycle form a
combinational path through the L1D, the LSU and the ROB. The 2,500 ps cycle
is shared along it as in the table below, and the SDC of the block times the
LSU's two shares with these figures.

========================== ========= =======================================
Share                      Ends at   Work
========================== ========= =======================================
L1D                        1,250 ps  load response valid and payload
LSU                        1,750 ps  ``replay_valid_o``, ``replay_rob_id_o``
ROB                        2,000 ps  ``ld_retire_cnt_i``, ``st_retire_cnt_i``
LSU                        2,500 ps  retirement, at the LSU's flops
========================== ========= =======================================

``head_busy_o`` is high while an atomic operation at the ROB head has been or
may be performed by the L1D and has not yet retired. It rises one cycle before
the atomic request is presented and falls after the operation retires. While
it is high the ROB must not flush the head operation, so interrupts wait.
An SC whose reservation is lost in the cycle in which ``head_busy_o`` rises
presents no request, and ``head_busy_o`` falls in the next cycle.

4. Memory-side contracts
========================

4.1 DTLB
--------

Ports 0 and 1 belong to the load pipes and ports 2 and 3 to the store pipes.
A request (``dtlb_req_o`` = {virtual page, store flag}) is made in L1 or S1,
and the response ``dtlb_rsp_i`` = {hit, physical page, page fault, access
fault} is returned combinationally in the same cycle. ``hit`` low is a miss,
for which the DTLB starts a walk on its own. With ``hit`` high, a fault flag
reports a fault, and otherwise the physical page is valid. A page fault takes
priority over an access fault.

A request is raised only for a live operation. That is an operation issued
or replayed into L0 (S0) of the same pipe in the previous cycle, from the
scheduler or from a live LQ (SQ) entry, and not killed by the flush of that
cycle or of the cycle before. The request is driven from a flop, so a flush
in the request cycle itself does not withdraw it. A translated load replay
and an LR, SC or AMO found misaligned raise no request.

``dtlb_refill_i`` is a one-cycle pulse that is sent when a walk finishes,
successfully or with a fault. A lookup from the next cycle on sees the result.
Every miss is followed by a refill pulse, and operations that missed are woken
by any pulse.

4.2 L1D loads
-------------

The load channel of each pipe follows the stages in the table below.

===== ============================ =========================================
Stage Signals                      Meaning
===== ============================ =========================================
L1    ``l1d_ld_req_valid_o``,      request with the page offset and the LQ
      ``l1d_ld_req_o``             index as its ID
L2    ``l1d_ld_tag_valid_o``,      physical page and kill for the request
      ``l1d_ld_tag_o``             of the previous cycle
L3    ``l1d_ld_rsp_valid_i``,      response for every request not killed:
      ``l1d_ld_rsp_i``             hit with the 8 bytes of the aligned
                                   doubleword, miss, or refused
===== ============================ =========================================

Every request is followed by exactly one tag transfer in the next cycle on the
same pipe, unless a reset prevents it, and such a request counts as killed. A
killed request gets no response and takes no MSHR. A hit returns the memory
contents as of the request's L1 cycle. A miss takes an MSHR and is answered
later by exactly one miss-data transfer with the same ID, any number of cycles
later but no earlier than the second cycle after the miss response. Miss data
may arrive in any order. A refused request (every MSHR busy) owes nothing.
``l1d_mshr_free_i`` pulses when an MSHR is freed. ``l1d_idle_i`` is high when
no request of this LSU is outstanding in the L1D, so that no miss data, write
done or atomic response is owed.

The LSU never sends a request whose ID has miss data still owed, and never
one for a load that is younger than an incomplete barrier (an older FENCE
with R in its successor set, FENCE.TSO or FENCE.I, an LR, SC or AMO with
``aq``, and in the RVTSO build every LR, SC and AMO). A request is killed
only after a DTLB miss or fault or a flush of the load.

4.3 L1D miss data
-----------------

``l1d_fill_valid_i`` with ``l1d_fill_i`` = {ID, 8 bytes}. The LSU holds
``l1d_fill_ready_o`` low in every cycle in which the ordering logic holds a
result for the late port (an LR, SC or AMO result, or the data of a load that
crosses a doubleword), whether or not a flush kills that result, and during
reset. Miss data for a load that has been killed or has already finished is
accepted and dropped.

4.4 L1D writes
--------------

The CSB sends at most one line write a cycle, ``l1d_wr_o`` = {CSB entry ID,
line address, 64 data bytes, 64-bit byte mask}. Only masked bytes are
written, and the mask is never empty. Every accepted write is answered by
exactly one done response (``l1d_wr_done_valid_i``, ``l1d_wr_done_id_i``) in a
later cycle, and the response frees the CSB entry. A write is performed by the
cycle of its done response, and a load request made after that cycle returns
the written bytes.

The order in which the L1D performs writes depends on the build, as given in
the table below.

======================== ============================ ========================
Rule                     RVWMO build                  RVTSO build
======================== ============================ ========================
Writes to one line       performed in acceptance      performed in acceptance
                         order                        order
Writes to different      performed in any order, and  performed in acceptance
lines                    a write that waits for its   order
                         line or an MSHR is held in
                         the L1D while later writes
                         go ahead
``l1d_wr_ready_i`` low   only when the L1D can hold   while a write waits for
                         no more writes               its line or an MSHR, and
                                                      when no more writes can
                                                      be held
======================== ============================ ========================

In both builds the L1D must also meet the two rules below.

* The done responses of the writes to one line are sent in the order in which
  the writes were accepted. The CSB checks this with an assertion.
* The done response of a write is sent at least one cycle before any later
  invalidation or eviction of its line is shown to the LSU. The rule counts
  from the cycle in which the write is performed, so a line whose write is
  accepted but not yet performed can be invalidated or evicted first.

The RVWMO build also works with an L1D that meets the RVTSO contract, at a
lower write rate when writes miss.

The CSB holds an entry back for a few cycles so that later stores can merge
into it, but the hold is bounded. Let cycle *A* be the cycle in which the CSB
accepts the store that allocates an entry, and let *S* be the number of
cycles from *A* until the write's acceptance in which the write channel
stalls (``l1d_wr_valid_o`` high and ``l1d_wr_ready_i`` low) or the L1D is
offline (``STATUS[24]`` low). The write of that entry is accepted no later
than cycle *A* + 80 + *S*, and the CSB checks this bound with an assertion.
Acceptance is not visibility. The write is performed by the cycle of its done
response, and the time from acceptance to the done response is bounded only
by the L1D.

``l1d_pf_valid_o`` with ``l1d_pf_line_o`` asks for write permission on a line
ahead of the write. It is a hint that the L1D may drop, with no response. Port
*k* belongs to store pipe *k*. A store, SC or AMO whose DTLB lookup in S1 hits
without a fault shows the prefetch of its line in S2 of that pass. A store
that crosses a doubleword does so when it is issued, or replayed after a DTLB
miss, for the line of its first byte. Its parts at the ROB head send no
prefetch, except a second part that lies in another line, which shows the
prefetch of its own line on port 0 in its S2, the cycle after its DTLB request
on port 2. A crossing store whose parts share a line therefore sends one
prefetch. A prefetch is not sent while the L1D is offline (``STATUS[24]``
low), nor when its line equals the last line prefetched on the same port. A
store that is later flushed, or that faults in its second page, may already
have sent the prefetch of a line that it translated.

4.5 L1D atomics
---------------

LR, SC and AMO operations are sent at the ROB head on the atomic channel,
``l1d_amo_o`` = {kind, AMO function, size, ``aq``, ``rl``, physical address,
store data}. The store data is the register value in its low bytes, not
shifted to the address. The LSU checks the reservation for an SC for the last
time in the cycle before it presents the request, so the L1D must fail an SC
whose line is invalidated or evicted while the request waits for ready. Every accepted
request gets exactly one response (``l1d_amo_rsp_valid_i``, ``l1d_amo_rsp_i``
= {8 bytes, SC failed}) at least one cycle later. For LR and AMO the data is
the aligned doubleword that holds the location before the operation. An
accepted SC or AMO is performed atomically, and ``sc_fail`` low says that the
SC was performed. At most one atomic request is outstanding.

4.6 Invalidations
-----------------

``l1d_inv_valid_i`` with ``l1d_inv_line_i`` reports that a line has left the
L1D, by an invalidation from another hart or by an eviction. It can arrive in
any cycle and has no response.

5. Registers
============

The registers are 64 bits wide and addressed by byte with an 8-bit address.
A request (``reg_req_i`` = {address, write flag, 64-bit data}) is taken in
every cycle outside reset in which ``reg_req_valid_i`` is high, and
``reg_rsp_valid_o`` with ``reg_rsp_rdata_o`` follows in the next cycle. A
write returns zero. An unmapped address, including one that is not a
multiple of 8, reads as zero and ignores writes, and so does every bit that
the table below does not name. The registers are listed in that table, and
``sw/hw_lsu_regs.h`` gives the same offsets and fields for software.

======= ===================== ====== =========================================
Offset  Name                  Access Contents
======= ===================== ====== =========================================
0x00    ``CTRL``              RW     [1:0] predictor mode (0 store-set, 1
                                     conservative, 2 speculative), [63:32]
                                     predictor clear period in cycles (0
                                     never clears)
0x08    ``STATUS``            RO     [7:0] LQ entries in use, [15:8] SQ
                                     entries in use, [23:16] CSB entries in
                                     use, [24] L1D online, [25] build (1 for
                                     RVTSO)
0x10    ``CNT_LOADS``         RW     loads written back on a load pipe
                                     port, and every result on the late
                                     port
0x18    ``CNT_STORES``        RW     stores reported complete
0x20    ``CNT_FORWARDS``      RW     loads written back with forwarded data
0x28    ``CNT_MISSES``        RW     L1D miss responses to loads, and to
                                     the parts of a load that crosses a
                                     doubleword, whose load no flush has
                                     killed by the end of the cycle after
                                     the response
0x30    ``CNT_PRED_WAITS``    RW     loads parked on a predicted dependence
0x38    ``CNT_FALSE_WAITS``   RW     false waits, defined below the table
0x40    ``CNT_VIOLATIONS``    RW     replay requests for store-load
                                     violations
0x48    ``CNT_INV_SQUASH``    RW     replay requests caused by invalidations
0x88    ``CNT_REPLAY[n]``     RW     loads parked with wait reason *n*, at
                                     0x80 + 8 *n* for *n* = 1 to 10 (0x88
                                     to 0xD0)
======= ===================== ====== =========================================

The wait reasons are numbered as in the table below.

=== =========================== ===========================================
n   Reason                      Wake event
=== =========================== ===========================================
1   predicted dependence        the named store is set-resolved or leaves
2   older address unknown       any store address is written
3   forwarding store, no data   that store's data is written or it leaves
4   partial overlap in the SQ   that store leaves the SQ
5   partial overlap in the CSB  that CSB entry is freed
6   barrier                     the barrier completes
7   DTLB miss                   a DTLB refill pulse
8   MSHRs busy                  a free-MSHR pulse or the owed miss data
9   miss                        the miss data arrives
10  executed at the ROB head    the ordering logic finishes it
=== =========================== ===========================================

A false wait is a wait of a load on its predicted dependence (wait reason 1)
in store-set mode, where the predicted store's bytes, once its address is
known, do not overlap the load's bytes. Two accesses overlap when they have
the same physical doubleword and at least one byte in common. A false wait is
counted once, when the load's first pass after the wait ends, and a load that
waits again after a flush is counted again.

A counter adds the number of its events in a cycle at the end of the next
cycle and wraps, so a read presented two cycles after an event returns it.
A read of ``STATUS`` presented two cycles after an event also shows it, and
one presented in the cycle after a flush can still count the killed LQ and
SQ entries.
``CNT_LOADS`` and ``CNT_FORWARDS`` do not count a writeback or late-port
result that the flush of its own cycle kills (Section 3.6). A
write sets a counter to the written value, and the events of the cycle before
the write are lost. A write of ``CTRL`` with the reserved mode value 3 leaves
the mode unchanged and still writes the clear period. After reset ``CTRL``
selects store-set mode and a clear period of zero, and every counter reads
zero. A mode change takes effect for loads dispatched after it. A load
dispatched before the change may follow either mode. Loads already waiting
still wake.

6. Reset
========

The block has one clock domain, so a reset affects all of it. While ``rst_ni``
is low every ready output and every valid output is low, and no input transfer
is accepted. While the L1D is out of reset, ``rst_ni`` must be asserted
synchronously to ``clk_i``. The valid outputs fall as soon as it asserts, and
an asynchronous edge could take a load, write or atomic valid away inside the
setup window of an L1D flop, which leaves the L1D's acceptance of that
transfer undefined. Reset empties the LQ, SQ and CSB, so that committed stores
not yet written to the L1D are lost. It clears the store-set predictor's SSIT
valid bits, LFST and training state, the LR reservation, the response-owed
bits and the event counters, and restores ``CTRL``. The SSIT RAM contents are
not cleared and are masked by the valid bits.

The ready outputs are flops reset to zero. They rise at the first clock edge
after ``rst_ni`` is released, so dispatch, issue and miss data are accepted
from the cycle that follows that edge. The L1D can
still answer requests made before the reset, so after a reset the LSU sends no
L1D request of any kind and drops every L1D response until it has seen
``l1d_idle_i`` high. ``STATUS[24]`` shows when that has happened. Loads that
reach the L1D stage before then wait and are replayed.

7. Concurrent events
====================

Where requests meet on one address or resource in one cycle, the outcome is
given in the table below. Where the table says the order is free, either
result is correct and a test must accept both.

.. list-table:: Outcome of concurrent events
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Outcome
   * - A store address is written (S1) in the cycle a younger overlapping
       load is in L1
     - The load does not see the store in its search. The store's violation
       search in the next cycle finds the load in L2, and a replay request
       for it follows two cycles after the address write.
   * - A store address is written while a younger overlapping load is in
       L2, L3, L4 or waits for miss data, or has written back
     - A replay request for the oldest such load. A load that is already
       bound to park and search again (a predicted dependence, an unknown
       older address in conservative mode, an older split store, or any
       other replay park decided in L3 or L4) is left out, because its next
       search sees the store.
   * - A store address is written before a younger overlapping load reaches
       L1
     - The load forwards (contained, data present) or waits. No replay.
   * - A store moves from the SQ to the CSB while a load searches
     - The store is seen by the load's search in exactly one of the SQ and
       the CSB, and the load forwards or waits as for either.
   * - A committed store meets the unsent CSB entry of its line in the
       cycle in which that entry is selected for the write channel
     - The store does not merge. It allocates a new entry, which is written
       after the selected one, or is not accepted in that cycle when no
       entry is free.
   * - Two stores to one line are committed to the CSB in the same cycle
     - Both builds merge them into one entry, the unsent entry of the line if
       the first store can merge into it and a new entry otherwise. Where
       their bytes overlap the younger store's bytes are kept.
   * - A CSB entry is freed (done) while a load reads the L1D
     - A load whose L1 stage is in or before the done cycle sees the CSB
       entry. A load whose L1 stage is after it reads the written bytes
       from the L1D.
   * - An invalidation of a load's line while the load is in L2 or L3
     - The load does not write back in L4 (cancel) and is replayed, except
       the load at the ROB head, which writes back the data it read.
   * - An invalidation of a load's line while the load waits for miss data
     - The miss data is dropped when it arrives and the load is replayed,
       except the load at the ROB head, which uses that data.
   * - An invalidation of a line read by loads that have written back and
       are not retired
     - RVTSO: a replay request for the oldest such load that is not at the
       ROB head and does not retire in that cycle. RVWMO: the loads are
       marked, and a replay request follows for a marked load when an older
       load that overlaps its bytes executes later, in L2 or by a result on
       the late port (miss data or an LR result). The compare uses the
       physical doubleword and the byte mask. A late result in the cycle of
       the invalidation also sees the marks set in that cycle. The halves of
       a split load are compared in L2 like any load, and its late result
       is compared on the doubleword and bytes of each half. Miss data that
       the LSU drops counts as a late result when its load is the oldest
       operation that holds an LQ entry.
   * - An invalidation of a load's line while the load is in L4
     - The load counts as written back, as in the row above.
   * - A flush in the same cycle as dispatch
     - The slots are not allocated.
   * - A flush in the same cycle as retirement
     - Both take effect. Retirement applies to older operations only.
   * - A flush in the same cycle as a replay request
     - The ROB may ignore a request for a load that the flush kills.
   * - A flush in the same cycle as miss data for a killed load
     - The miss data is accepted and dropped.
   * - An invalidation of the line of an LR that the L1D has accepted and
       not yet answered
     - The reservation is set when the L1D accepts the LR, so the
       invalidation clears it and a later SC fails.
   * - An SC in the same cycle as an invalidation of its line
     - The invalidation comes first. The reservation is cleared and the SC
       fails without an L1D request.
   * - Store data and a younger load's L3 in the same cycle
     - The order is free. The load forwards or waits for the data.
   * - A DTLB refill pulse while an operation that missed is in the pipe
     - The operation is replayed. It never parks after the pulse.

8. Memory model
===============

8.1 Single hart
---------------

Every load returns, byte by byte, the value of the youngest store older in
program order to that byte, or the memory value if no older store wrote it. A
load is never given data from a younger store.

8.2 Store visibility
--------------------

Committed stores reach the L1D as line writes of CSB entries. An entry is
unsent from its allocation until it is selected for the write channel, and
sent from then until its done response frees it. A store merges only into an
unsent entry of its line, so a store to a line whose entry is selected in the
same cycle or earlier allocates a new entry. A new entry is held back for
merges and is selected only once it is ready, as defined in the
*Headway-LSU Microarchitecture Specification*, Section 9.1. Two stores
committed to one line in one cycle are covered in Section 7.

The two builds differ in the rules in the table below.

============================== ========================== ======================
Rule                           RVWMO build                RVTSO build
============================== ========================== ======================
CSB merge                      into the unsent entry of   into the youngest
                               the store's line, of which entry, if it is
                               there is at most one       unsent and of the
                                                          store's line
Second store of a cycle to     merges into the unsent     allocates a new entry
another line                   entry of its line, or
                               allocates
CSB send order                 oldest ready entry first,  first in, first out,
                               passing older entries      each entry once it is
                               that are still held back   ready
Write order to the L1D         any order across lines,    program order
                               program order per line
Invalidation of a line read by marked, squashed when an   the oldest such load
a load that has written back   older load that overlaps   is squashed
                               its bytes executes
``aq`` and ``rl``              as written                 always both
============================== ========================== ======================

A FENCE whose successor set contains R, FENCE.TSO, FENCE.I, and an LR, SC or
AMO with ``aq`` hold every younger load until they complete. A FENCE whose
predecessor set contains W, FENCE.TSO, FENCE.I, and every LR, SC and AMO sent
to the L1D wait at the ROB head until every older store has been written to
the L1D. An SC without a valid reservation fails at once, without a request.

8.3 Two harts
-------------

Two instances on a coherent memory give only the outcomes that the build's
memory model allows, RVWMO as in the RISC-V unprivileged specification,
chapter "RVWMO Memory Consistency Model", and RVTSO as in its "Ztso"
extension chapter.

9. Formal proofs and progress bound
===================================

9.1 Sizes
---------

The proofs run at the queue sizes in the table below, set through the size
defines of ``hw_lsu_pkg``. Every other parameter keeps its value from
Section 1.

===================== ===== =============================================
Define                Value Note
===================== ===== =============================================
``HW_LSU_LQ_DEPTH``   8
``HW_LSU_SQ_DEPTH``   9     not a power of two, as at full size
``HW_LSU_CSB_DEPTH``  4
``HW_LSU_SSIT_DEPTH`` 16    four RAMs of four entries, modeled as flops
``HW_LSU_LFST_DEPTH`` 4
===================== ===== =============================================

At these sizes both builds of the whole LSU elaborate in Yosys, and
``hw_ram_1rw`` builds the SSIT from flops because no macro is selected.
``make formal`` checks both before the proofs (the ``elab`` line of its
report). Both builds also pass the same check with an SQ of 4 or 8 entries,
but no proof has been run at those sizes.

9.2 Proofs
----------

Each property is proven on the unit that decides it, with the unit's inputs
driven by a harness in ``formal/`` that assumes only the rules of Sections
3, 4, 6 and 8, narrowed by the environment bounds of Section 9.4. The harness
keeps its own reference state (a reference queue, the stores each CSB entry
holds, a chosen load's older stores) and compares the unit against it with
immediate assertions. A harness reads a few internal signals where no port
shows the state, and it names them. The proofs are listed in the table
below, with the figures of one ``make formal`` run. It took 4 min 32 s on
the 8-core machine with three proofs at a time (``FORMAL_JOBS=3``), while
other jobs kept the load average near 13, and the elaboration check before
the proofs took 5 s.

========== ======== =================== ============ ===== ======= ======
Proof      Property Module              Method       Depth Result  Time
========== ======== =================== ============ ===== ======= ======
fwd        1, 2     ``hw_lsu_fwd_pipe`` k-induction  6     pass    3 s
lq         4        ``hw_lsu_lq``       k-induction  3     pass    26 s
sq         4        ``hw_lsu_sq``       k-induction  3     pass    108 s
sq_bound   4, 5     ``hw_lsu_sq``       k-induction  3     pass    87 s
lq_bound   4, 5     ``hw_lsu_lq``       k-induction  3     pass    65 s
lq_wait    4, 5     ``hw_lsu_lq``       k-induction  3     pass    48 s
lq_pipe    4, 5     ``hw_lsu_lq``       k-induction  8     pass    120 s
order_wmo  5        ``hw_lsu_order``    PDR          none  pass    4 s
order_tso  5        ``hw_lsu_order``    PDR          none  pass    4 s
csb_wmo    3, 4     ``hw_lsu_csb``      PDR          none  pass    120 s
csb_tso    3, 4     ``hw_lsu_csb``      PDR          none  pass    60 s
bound_wmo  4, 5     ``hw_lsu_csb``      k-induction  3     pass    12 s
bound_tso  4, 5     ``hw_lsu_csb``      k-induction  3     pass    11 s
lq_cover   4        ``hw_lsu_lq``       cover        20    pass    12 s
sq_cover   4        ``hw_lsu_sq``       cover        24    pass    41 s
ord_cover  5        ``hw_lsu_order``    cover        20    pass    3 s
========== ======== =================== ============ ===== ======= ======

The properties are proven in the form below.

1. ``fwd``: a store named by the forwarding result is older than the load,
   counted from the SQ head of the load's L1 cycle, and forwarded SQ data is
   that store's data with its data valid.
2. ``fwd``: when an older store that is not split has its address written
   and overlapping the load's doubleword in L1, and its page equals the
   load's page in L2, the L3 result is never "no store" and never CSB data.
   A forward takes the youngest such store.
3. ``csb_wmo``, ``csb_tso``: when the L1D accepts the write of an entry, no
   other entry holds an unwritten store that is older than a store of the
   written entry. In RVTSO this covers every entry, and in RVWMO the entries
   of the same line.
4. ``lq``, ``sq``: the live entries are exactly the allocated entries that no
   flush killed and that have not retired (LQ) or drained to the CSB (SQ).
   The head, the commit point and the tail equal the reference, and the tail
   walks back to the oldest killed entry in the cycle after a flush. The SQ
   offers the CSB only committed stores from its head, in order.
   ``csb_wmo``, ``csb_tso``: every accepted store goes to exactly one entry,
   a store never joins an entry whose write was sent, an entry is allocated
   only when free and is freed only by its done response, its write is sent
   once and carries its line, and ``count_o`` and ``empty_o`` match the
   valid entries.
5. ``bound_wmo``, ``bound_tso``: the write of every CSB entry is accepted
   within the bound of Section 9.5. These tasks also prove the property 4
   assertions of the CSB harness by induction, and leave property 3 to
   the PDR tasks.
   ``sq_bound``: a committed store is taken by the CSB within the bound of
   Section 9.5, a store that the ROB retires is committed in the next cycle,
   and a store that a flush kills has left the SQ in the next cycle.
   ``lq_bound``: a finished load at the ROB head leaves the LQ within the
   bound of Section 9.5, and a retired load leaves in the next cycle. A
   parked load whose wake condition holds is ready in the next cycle, and
   the oldest ready load is offered for replay in the next cycle. Neither
   load issue ready is low in more than three consecutive cycles, and the
   replay select refuses a split half in at most two consecutive cycles.
   Both tasks also prove the property 4 assertions of their harness, on
   which their induction rests.
   ``lq_wait``: a ready load that is not the oldest is picked for replay
   within (*N*\ L - 1)(*K* + 1) cycles and offered in the cycle after its
   pick, where *N*\ L is the LQ depth and *K* the number of times each
   older load comes back ready while it waits (Section 9.4). A load parked
   on miss data has its index owed, so that the L1D owes its data, and it
   is ready or finished in the cycle after its miss data is taken.
   ``lq_pipe``: the same harness with a model of the two load pipes, which
   carry each replayed or issued load from L0 to L4 and return it to the LQ
   four cycles after its L0 with a free outcome, and without the bound on
   returns. A ready load that is not the oldest is picked within six
   cycles. The pipes' hold alone bounds the wait here, because a load
   picked in cycle *t* is ready again in *t* + 6 at the earliest, and under
   the issue port rule of Section 3.2 the select makes at least eight picks
   in any six cycles in which a load waits, which seven older loads cannot
   fill. At 64 entries 63 older loads can, so this result does not carry to
   the full LQ and the bound of ``lq_wait`` is the one that does. It is an
   unbounded proof at depth 8. Its induction also rests on the invariant
   that each pick made while the load waits takes an entry that was not
   picked before in that wait, and that such an entry is no candidate for
   the rest of the wait. Split loads are left out, because a half takes
   pipe 0.
   ``order_wmo``, ``order_tso``: a load, LR, SC, AMO, FENCE or FENCE.I that
   waits at the ROB head for the ordering unit is finished (its done pulse
   to the LQ) by the seventh cycle of its wait that is not an input wait.
   The input waits are the cycles in which the SQ or the CSB holds a
   committed store or the L1D is offline (for every operation but a fault
   and a FENCE without W in its predecessor set), in which the SQ head is
   not the SC or AMO with its address and data, and in which the atomic
   channel stalls or the response is owed. The count starts over when a
   flush kills the operation.

The PDR proofs are unbounded and need no depth. The k-induction proofs
carry extra assertions that tie the unit's state to the reference
(pointers, kill and walk-back flops, ROB ids and the completion flags of
the SQ entries), so that the induction closes at a small depth. They are
proven with the rest. The cover runs show that a full queue, a flush that
kills entries while committed stores wait, two drains in one cycle, a store
retired in the cycle of its completion and a retirement of four loads are
reachable under the assumptions, and that a
ready load waits behind an older one and a miss wait ends on miss data.
``ord_cover`` reaches the seven-cycle bound itself and the finish of an
AMO, an SC and a draining FENCE. A cover run passes when every cover
statement is reached.

Each property also has a concurrent assertion in the RTL that runs in
``make test``, listed in the table below.

======== ==================== ==============================================
Property Module               Assertions
======== ==================== ==============================================
1        ``hw_lsu_fwd_pipe``  ``a_fwd_from_older``, ``a_sel_is_older``
2        ``hw_lsu_fwd_pipe``  ``a_known_store_seen``
3        ``hw_lsu_csb``       ``a_write_line_order``, ``a_tso_accept_order``
4        ``hw_lsu_lq``        ``a_live_window``
4        ``hw_lsu_sq``        ``a_live_window``
4        ``hw_lsu_csb``       ``a_write_once``, ``a_done_unsent``
5        ``hw_lsu_csb``       ``a_visibility``
5        ``hw_lsu_sq``        ``a_commit_marks``, ``a_kill_frees``
5        ``hw_lsu_sq_drain``  ``a_committed_unoffered``
5        ``hw_lsu_lq``        ``a_retire_frees``
5        ``hw_lsu_lq_entry``  ``a_wake_unparks``
5        ``hw_lsu_lq_select`` ``a_oldest_offered``, ``a_older_picked``,
                              ``a_ready_open``, ``a_half_wait``
5        ``hw_lsu_lq``        ``a_miss_owed``
5        ``hw_lsu_lq_entry``  ``a_fill_unparks``
5        ``hw_lsu_order``     ``a_head_own_bound``
======== ==================== ==============================================

9.3 Assumptions
---------------

The harnesses assume the rules in the table below and nothing stronger.
Each is written beside its proof as a commented ``assume``.

======= ====== ============================================================
Section Proofs Rule
======= ====== ============================================================
6       all    Reset is low in the first cycle.
3.1     lq, sq Allocation is in order at the tail, not beyond the free
               entries, and never in a flush cycle or the cycle after it.
3.6     lq, sq A flush names a live operation or the one after the youngest.
3.6     lq, sq Retirement takes the oldest operations, at most four loads or
               two stores, only stores whose completion was shown in an
               earlier cycle or is shown in the same cycle, and in a flush
               cycle only operations older than the flush.
3.1     fwd    A live load's SQ tail lies between the SQ head and tail.
3.3     sq     Store address, store data and the end of a store's search
               name a live entry with its wrap bit, and the two pipes name
               different entries.
8.2     csb    Committed stores reach the CSB in program order, the second
               slot only with the first.
4.4     csb    A done response answers an accepted write in a later cycle,
               and the writes of one line are answered in acceptance order.
4.2     csb    ``l1d_idle_i`` is high exactly when no write is owed.
4.2     lq     Miss data names an index that is owed data.
3.6     order  The ROB retires an LQ operation or a faulting store at its
               head only after the LSU has finished it, and never flushes
               its head while ``head_busy_o`` is high.
4.5     order  An atomic response answers the accepted request.
======= ====== ============================================================

The forwarding proof also assumes that the load in L2 is the load that was
in L1 in the cycle before, with the same mask and doubleword, as the load
pipe of the *Microarchitecture Specification* provides. In the same way
``lq_bound`` and ``lq_wait`` assume that an L4 outcome names a live load
that the pipe carries, and ``lq_wait`` that a pass parks on miss data only
after a miss response, which sets the owed bit of an index that was not
owed. ``order_wmo`` and ``order_tso`` take the LQ and SQ heads as inputs
and assume what the LQ provides: the head keeps its fields while it waits,
its wait flag falls in the cycle after the done pulse, an LR waits there
only after a translated pass, a plain load only with a fault, only loads
and LRs fault in a load pipe, and the late port is granted in the cycle of
the request. The harnesses also assume that queue pointers name existing
entries.

9.4 Environment bounds
----------------------

To keep the proofs small the environment is narrowed as in the table below.
Each narrowing is a subset of the behaviour that Sections 3 and 4 allow.

======== ==============================================================
Proofs   Environment bound
======== ==============================================================
sq       Plain stores only (no SC or AMO), no DTLB miss, no fault, no
         store crossing a doubleword, no work at the ROB head, and a
         quiet store-set predictor.
lq, sq   The ROB holds only the unit's operations, in program order, so
         ROB ids follow the queue without gaps.
lq_bound The ROB retires or flushes a finished load at its head within
         *R* = 4 cycles.
lq_wait  While the tracked load is ready, each older load comes back
         ready at most *K* = 1 times. The tracked load is any entry.
lq_pipe  No split load. The scheduler issues a load once, and only when
         it is in no pipe.
order    No access crossing a doubleword, so the split sequencer is idle.
csb      Four line addresses. The merge and order logic of the CSB
         compares lines only for equality, so four lines give every
         relation among four entries.
fwd      One load pipe slice, with its dependence-wait record bit left
         free.
======== ==============================================================

The ``sq_bound``, ``lq_bound``, ``lq_wait`` and ``lq_pipe`` tasks run on
the harnesses of ``sq`` and ``lq`` and keep their narrowings. The LQ proofs leave every other input of
the LQ free (pipe results, miss data, invalidations, searches, wake
sources), which allows more than the specification.

9.5 Progress bound
------------------

Every operation that the LSU accepts at dispatch is retired or flushed
within a bound that is composed of the bounds that the units keep and of
the environment bounds in the table below. Each environment bound is a rule
on a neighbour of the LSU, and the composed bound holds only while every
one of them holds.

========= ==================================================================
Symbol    Environment bound
========= ==================================================================
*I*       The scheduler issues the address of an operation, and the data of
          a store, SC or AMO, within *I* cycles of its D0. The bound rests
          on issue ports that open at least one cycle in four (Sections 3.2
          and 3.3).
*W*       The DTLB answers in the cycle of the request (Section 4.1) and
          sends the refill pulse of a miss within *W* cycles of the miss.
*M*       The L1D answers a load request in L3 (Section 4.2) and sends the
          miss data of a miss within *M* cycles of the miss response.
*M*\ F    After a refused request, ``l1d_mshr_free_i`` pulses within
          *M*\ F cycles.
*G*\ W    ``l1d_wr_ready_i`` is high within *G*\ W cycles of a write being
          presented, so each write adds at most *G*\ W to *S*.
*D*       The done response of a write follows its acceptance within *D*
          cycles.
*G*\ A    ``l1d_amo_ready_i`` is high within *G*\ A cycles of an atomic
          request being presented.
*A*\ R    The atomic response follows the acceptance within *A*\ R cycles.
*R*       The ROB retires a completed operation within *R* cycles once
          every older operation has retired.
*F*       The ROB flushes from a load named by ``replay_valid_o`` within
          *F* = 8 cycles of the request, unless an older flush kills the
          load first.
========= ==================================================================

9.5.1 Unit bounds
~~~~~~~~~~~~~~~~~

The progress bound for committed stores in the CSB is the one of Section
4.4. The write of a CSB entry is accepted by cycle *A*\ C + 80 + *S*, where
*A*\ C is the cycle in which the CSB accepts the store that allocates the
entry and *S* counts the cycles from *A*\ C on in which the write channel
stalls or the L1D is offline. Every store in the entry is then performed by
the done response, which comes by cycle *A*\ C + 80 + *S* + *D*. With an L1D
that is online and never stalls the write channel, *S* is zero.

``bound_wmo`` and ``bound_tso`` prove the acceptance bound for every entry
in both builds. The harness counts, for each entry from *A*\ C on, the
cycles in which the channel neither stalls nor is offline, and asserts that
the count stays at or below 80 until the write is accepted. The induction
rests on invariants that follow an entry through its hold-back, its wait for
selection and the write and spill registers. While an entry is held back
its count is no larger than the hold-back age counter, which ends the hold
at 63. Once it is ready, its count plus the number of entries that must be
accepted before it or with it, plus one while no write is in flight, stays
at or below 70. The assertion ``a_visibility`` of ``hw_lsu_csb`` checks the
same bound in every ``make test`` run.

A store that the ROB retires in cycle *t* is committed in cycle *t* + 1, and
a store that a flush kills in cycle *t* has left the SQ by cycle *t* + 1.
The SQ offers its committed head store to CSB slot 0 in every cycle, so a
committed store waits only for the stores ahead of it. It is taken by the
CSB by cycle *t* + *N*\ S + *T*, where *N*\ S is the SQ depth and *T* counts
the cycles from *t* + 1 on in which CSB slot 0 is not ready. ``sq_bound``
counts, for each committed store, the cycles in which slot 0 is ready, and
asserts that the count stays below *N*\ S while the store is in the SQ. Its
induction rests on the invariant that the count plus the number of stores
ahead of the store stays below *N*\ S.

A load that the ROB retires in cycle *t* has left the LQ by cycle *t* + 1. A
finished load that reaches the ROB head in cycle *t* has therefore left the
LQ by cycle *t* + *R*. ``lq_bound`` proves this with *R* = 4, and the LQ's
own share, one cycle after retirement, does not depend on *R*.

A parked load with wait reason 1 to 8 whose wake condition holds in cycle
*t* is ready for replay in cycle *t* + 1, unless it has left the LQ,
entered a pipe or finished by then. The oldest ready load of a cycle is
picked in that cycle and offered for replay in the next, on pipe 0, or on
pipe 1 when a split half takes pipe 0 or the rule of Section 3.2 closes
pipe 0 (``lq_bound``). That rule costs it no cycle, because the select fills
both pipes only when one of them stays open in the next cycle. A split half
at the ROB head waits at most two cycles for pipe 0, in the load and the
store pipes alike.

A ready load that is not the oldest loses a cycle only to an older ready
load, which is picked in that cycle (``a_older_picked``). Each older load
can take one pick for the ready state that it holds when the waiting load
becomes ready and one for each of its returns to the ready state. If each
older load comes back ready at most *K* times while the load waits, the
load is picked within (*N*\ L - 1)(*K* + 1) cycles of becoming ready, where
*N*\ L is the LQ depth, and is offered in the cycle after. ``lq_wait``
proves this for *N*\ L = 8 and *K* = 1 with the invariant that the wait
plus the picks still open to older loads stays within the bound. How often
an older load comes back ready depends on the wake events and the pipe
outcomes, which the LQ does not decide, and the RTL has no rule that
limits it. A bound on *K* is therefore an environment bound. It is not
needed for the oldest load that has not finished, which is every load once
it is the oldest LSU operation that has not retired. If the scheduler has
not issued that load yet, it is issued within *I* (Section 9.5), however
often other loads come back ready.

A load parked on miss data (wait reason 9) always has the owed bit of its
index set, so the L1D owes it miss data, and it is ready or finished in the
cycle after its miss data is taken (``lq_wait``). The LQ holds
``l1d_fill_ready_o`` low only in a cycle in which the ordering unit holds a
result for the late port, which it grants in the request cycle, so the wait
ends within *M* + 1 cycles of the miss response plus one cycle for each
atomic or split result in that time. A load that is refused (wait reason
8) waits for an MSHR-free pulse, within *M*\ F.

A load or atomic that waits at the ROB head for the ordering unit (wait
reason 10), a FENCE and a FENCE.I are finished by the seventh cycle of the
wait that is not an input wait (``order_wmo``, ``order_tso``, Section 9.2).
The input waits are bounded by the environment. The store buffers drain
within *C* of the cycle in which the operation reaches the ROB head, the SQ
head holds an SC's or AMO's address and data within *I* + *W* + 2\ *P*, and
the atomic channel takes *G*\ A + *A*\ R. Here *C* is the drain of the SQ and
the CSB while no store commits and *P* the length of one pass, given below.

9.5.2 Dispatch to retirement or flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let *H* be the number of cycles that an operation takes from the cycle in
which it becomes the oldest LSU operation that has not retired to its
retirement or flush. *H* depends on the kind of the operation as given in
the table below, with *P* = 8 cycles for one pass (the pick, L0 to L4 and
the entry update) and *C* = 80 + *N*\ S (*G*\ W + *D*) for the drain of the
SQ and the CSB while no store commits.

================== ==========================================================
Operation          *H*
================== ==========================================================
Store              *I* + *W* + 2\ *P* + *R*
Load               *I* + *W* + *C* + *N*\ L (*M*\ F + *P*) + *M* + 4\ *P* +
                   2\ *R* + *F*
LR, SC, AMO        *I* + *W* + 2\ *P* + *C* + 7 + *G*\ A + *A*\ R + *R*
FENCE, FENCE.I     *C* + 7 + *R*
Split load         *I* + 2\ *W* + *C* + *N*\ L (*M*\ F + *P*) + 2\ *M* +
                   6 (*P* + 2) + 2\ *R* + *F*
Split store        *I* + 2\ *W* + *C* + 4 (*P* + 2) + *R*
================== ==========================================================

A load can pass through a DTLB miss, a wait on a store or a CSB entry that
drains within *C*, refusals while younger loads take the freed MSHRs, and
its miss, and it reaches the ROB head within *R*, after which an
invalidation no longer drops its data. Each younger load takes at most one
MSHR while the load waits, unless an invalidation drops its miss data, so
the load is refused at most *N*\ L times. A load that a replay request
names is flushed within *F*. The split sequencer sends each half of a split
load through pipe 0, so it adds a second translation, a second miss and two
passes. The wait of a half for pipe 0 (Section 9.5.1) is added to every pass
of a split access.

The ROB retires in order, and fewer than *N*\ L + *N*\ S LSU operations are
older than any operation. An operation of kind *X* that is accepted in D0
is therefore retired or flushed by cycle

    D0 + (*N*\ L + *N*\ S - 1) *H*\ max + *H*\ X,

where *H*\ max is the largest *H* of the table, that of a split load. The
links of this bound rest on the checks in the table below.

================================================= ==========================
Link                                              Basis
================================================= ==========================
CSB write within *A*\ C + 80 + *S*                ``bound_wmo``,
                                                  ``bound_tso``
Committed store to the CSB within *N*\ S + *T*    ``sq_bound``
Retired operation leaves its queue next cycle     ``lq_bound``, ``sq_bound``
Wake to ready, oldest ready offered next cycle    ``lq_bound``
Issue ports open one cycle in four, half waits    ``lq_bound``, reasoning on
of at most two cycles                             the same SQ select logic
Ready load behind older ones, miss wait           ``lq_wait``, ``lq_pipe``
Ordering unit within seven own cycles             ``order_wmo``,
                                                  ``order_tso``
Drain *C* while no store commits                  reasoning on the proven
                                                  SQ and CSB bounds
Pass length *P*, wake events seen during a pass,  reasoning on the load
store replay after a DTLB miss                    and store pipes
At most *N*\ L refusals of the oldest load        reasoning
Split sequencer                                   simulation only
Composition in retirement order                   reasoning, checked in
                                                  simulation
================================================= ==========================

Each proven link also has its assertion in the RTL (Section 9.2). The
testbench's protocol checker asserts the composed bound for every
operation from its D0 to its retirement or flush, with the symbols taken
from the testbench's knobs as in the table below. A channel that stalls at
random in a share of its cycles has no hard bound. The checker takes it as
ready within *G* = 64 cycles when the share is at most 50%, because a run of
64 stalls then has a chance below 10\ :sup:`-19` per cycle.

========= ==================================================================
Symbol    Testbench value
========= ==================================================================
*I*       2 + the larger of ``issue_delay_max`` and ``data_delay_max`` +
          *G* + *N*\ L + *N*\ S
*W*       ``walk_max`` + 1
*M*,      the larger of ``fill_max`` and, when ``fill_long_pct`` is not
*M*\ F    zero, ``fill_long_max``, + 1 + *G* + ``mshr_count``
*G*\ W,   *G*
*G*\ A
*D*       the larger of ``wr_hold_depth`` and ``wr_queue_depth``, times
          ``wr_max`` + ``line_fetch``
*A*\ R    ``amo_max``
*R*       *G* + ``rob_capacity``
*F*       8, which needs ``replay_delay_max`` of at most 8
========= ==================================================================

A test whose ``replay_delay_max`` exceeds 8 or whose ``retire_stall_pct``,
``issue_idle_pct``, ``fill_idle_pct``, ``wr_stall_pct`` or
``amo_stall_pct`` exceeds 50 is outside the bounds, and the checker says in
its log that the end-to-end bound is not checked in that test and why. At
the end of a checked test it prints the longest time from D0 to retirement
or flush next to the bound. With the default knobs the bound is 1,876,672
cycles, far above the length of any test, so the check finds only an
operation that never finishes. The testbench ROB's hang check (no
retirement for 4,000 cycles) is the tighter check in practice.

The protocol checker of the testbench asserts *F* (``a_replay_flush_bound``)
in every ``make test`` run of the top-level and litmus testbenches. Two
tests hold each violation flush until the named load has written back, so
that their monitor sees the pass that the load took its value from, and
they turn that assertion off with a printed reason: ``squash_random`` and
``squash_cross_page``.

9.6 Not proven
--------------

The items in the list below are outside the proofs.

* Property 5 from dispatch to retirement or flush as a whole. The
  composition in Section 9.5.2, the drain *C*, the pass length, the count
  of MSHR refusals and the split sequencer rest on reasoning and on the
  simulation check, not on a proof.
* A bound on how often an older load comes back ready (*K*), which the RTL
  does not limit, and the ready-load bound at the LQ depth of 64, which
  follows from the proof at 8 by the same counting but was not run.
* The miss-data wait as a cycle count. The proof covers the LQ's share (the
  owed index and the next-cycle exit), and the L1D's bound *M* is taken as
  given.
* The DTLB bound *W* takes the lookup after a refill to hit. Section 4.1
  does not require the DTLB to keep a refilled page until the operation
  that missed looks it up again, so a DTLB that evicts it first can delay
  any load, the oldest included, without bound.
* Accesses that cross a doubleword in the ordering unit proof.
* Properties 1 and 2 across units. The proof takes the SQ view of the
  forwarding unit as its input, so it does not show that an entry keeps its
  address while a load searches, that the CSB search finds older committed
  stores, or that the violation search catches a store whose address
  arrives after the load's L1.
* Property 3 in the L1D. The proof covers the order in which the CSB's
  writes are accepted, and the order in which the L1D performs them is the
  L1D's rule (Section 4.4).
* Split stores, SC, AMO and faults in the SQ proof.
* Sizes other than those of Section 9.1.
