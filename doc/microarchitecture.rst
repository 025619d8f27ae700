.. =============================================================================
.. microarchitecture.rst : Headway-LSU pipelines, queues and ordering rules
.. =============================================================================

=============================================
Headway-LSU Microarchitecture Specification
=============================================

1. Design
=========

Headway-LSU executes the loads, stores, atomics and fences of a 64-bit
out-of-order RISC-V core. Up to four memory operations a cycle are allocated
in program order into a 64-entry load queue (LQ) and a 48-entry store queue
(SQ). Two load pipes execute loads. Two store pipes translate store
addresses, and store data arrives on two ports of its own. A load may run
ahead of older stores whose addresses are still unknown, and a store-set
predictor holds back only the loads that have conflicted with a store before.
When a store address resolves and a younger overlapping load has already
read memory, the LSU asks the ROB to flush from that load.

Retired stores move from the SQ head into the committed store buffer (CSB),
whose 16 line entries write the L1D one masked 64-byte line a cycle. Fences,
atomics and faults are handled at the ROB head by the ordering unit. The
``MemModel`` parameter selects the RVWMO or the RVTSO build, and the two
builds differ only in the rules of Section 9.

Ports, parameters and registers are given in the *Headway-LSU Interface
Specification*. This document describes how the block meets that
specification, in the terms and identifiers of the package ``hw_lsu_pkg``.
The search, wait and ordering rules were model-checked, and the rules that
the models found are listed in *Headway-LSU Protocol Models*, Section 3.

The figure below shows the units and their main connections. Blocks carry
the module names without the ``hw_lsu_`` prefix. The links of the ordering
unit to the queue heads, the CSB search and the invalidation input are left
out.

::

                          rename, dispatch
                                 | 4 slots
                                 v
                   +----------------------------+
                   | dispatch  D0               |
                   | ssp       D1   SSIT, LFST  |
                   +----------------------------+
                         |                |
    load issue           v                v         store issue   store data
        |         +------------+   +------------+        |              |
        |         | lq    (64) |   | sq    (48) |<-------|--------------+
        |         +------------+   +------------+        |
        |           |   ^    ^         |     |  ^        |
        |  replay   |   |L4  |         |view |  |S1      |
        v           v   |    |         v     |  |write   v
    +---------------------+  |     +-------+ |  |   +-----------------+
    | ld_pipe  x2         |  |     | fwd   | |  +---| st_pipe  x2     |
    | L0 to L4            |<-|---->|       | |      | S0 to S3        |
    +---------------------+  |     +-------+ |      +-----------------+
          ^                  |  S2 search    |               |
          |                  +---------------|---------------+
          |                                  v 2 stores a cycle
          |                           +------------+    +------------+
          |                           | csb   (16) |    | order      |<--> ROB
          |                           +------------+    +------------+
          | load request, response           | write          | atomic
          v                                  v                v
    ======================================================================
                                     L1D

2. Units and modules
====================

Each module is kept in a file of its own name, in the directory given in the
table below.

====================== ============= ==========================================
Module                 Directory     Job
====================== ============= ==========================================
``hw_lsu``             ``rtl``       unit wiring and event collection
``hw_lsu_dispatch``    ``rtl/top``   D0 allocation and the dispatch ready
``hw_lsu_csr``         ``rtl/top``   control, status and event counters
``hw_lsu_ssp``         ``rtl/ssp``   SSIT, LFST, training and clearing
``hw_ram_1rw``         ``rtl/ram``   one-port RAM wrapper
``hw_onehot_mux``      ``rtl/lib``   AND-OR multiplexer under a one-hot select
``hw_find_first``      ``rtl/lib``   first set bit from the bottom or the top
``hw_lsu_lq``          ``rtl/lq``    LQ pointers, owed bits, miss data, late
                                     port
``hw_lsu_lq_entry``    ``rtl/lq``    state of one LQ entry
``hw_lsu_lq_wake``     ``rtl/lq``    wake conditions and barrier pointer
``hw_lsu_lq_select``   ``rtl/lq``    replay select and load issue ready
``hw_lsu_lq_search``   ``rtl/lq``    violation and invalidation search,
                                     squash select
``hw_lsu_lq_pick``     ``rtl/lq``    oldest requests in the LQ ring
``hw_lsu_sq``          ``rtl/sq``    SQ tail and walk-back, read ports,
                                     completion, replay after a DTLB miss
``hw_lsu_sq_entry``    ``rtl/sq``    state of one SQ entry, set-resolve
``hw_lsu_sq_drain``    ``rtl/sq``    SQ commit and head pointers, CSB
                                     inserts
``hw_lsu_sq_split``    ``rtl/sq``    CSB inserts of a split store's halves
``hw_lsu_sq_pick``     ``rtl/sq``    oldest two requests in the SQ ring
``hw_lsu_fwd``         ``rtl/sq``    forwarding for both load pipes
``hw_lsu_fwd_pipe``    ``rtl/sq``    two-stage SQ search of one load pipe
``hw_lsu_csb``         ``rtl/csb``   CSB entries, merge, drain, online
                                     interlock
``hw_lsu_csb_hold``    ``rtl/csb``   CSB hold-back counters and ready flags
``hw_lsu_csb_search``  ``rtl/csb``   two-stage CSB search of one load pipe
``hw_lsu_ld_pipe``     ``rtl/pipe``  one load pipe, L0 to L4
``hw_lsu_st_pipe``     ``rtl/pipe``  one store address pipe, S0 to S3
``hw_lsu_flush_kill``  ``rtl/pipe``  flush kill of pipe stages and held
                                     candidates
``hw_lsu_dtlb_port``   ``rtl/pipe``  DTLB request and response of one pipe
``hw_lsu_order``       ``rtl/order`` fences, atomics, reservation and fault
                                     reports at the ROB head
``hw_lsu_order_split`` ``rtl/order`` half sequence of a split access at the
                                     ROB head
====================== ============= ==========================================

The package ``hw_lsu_pkg`` holds every type that crosses a unit boundary and
the shared helper functions. The assertion macros are kept in
``hw_assert.svh``, which every module includes.

A queue entry is named by a pointer of index and wrap bit (``lq_ptr_t``,
``sq_ptr_t``). Its age is its distance from the queue head (``lq_age``,
``sq_age``), and the entry with the smaller age is the older one. Because
``SQ_DEPTH`` is not a power of two, SQ pointers are advanced with
``sq_ptr_add``. ROB ids are compared by their distance from the ROB head
(``rob_age``), and a flush kills an operation when ``rob_killed`` is true for
its ROB id. The oldest of a set of requests in a queue is found by splitting
the ring at the head index and searching both halves with a parallel prefix,
so no select walks the queue entry by entry.

3. Pipelines
============

3.1 Dispatch
------------

Dispatch takes two cycles, as shown in the table below.

===== ========================================================================
Stage Work
===== ========================================================================
D0    Group accepted. LQ and SQ entries allocated at the tails, recorded tails
      written, tails advanced. PC hashed (``ssit_hash``) and each slot's own
      SSIT copy read.
D1    SSIT data out. LFST read and written in slot order. Dependence and
      predecessor written into the LQ and SQ entries at the end of the stage.
===== ========================================================================

Slot *i* takes the entry at the tail advanced by the number of earlier valid
slots that take an entry of the same queue. Each slot records ``lq_tail``, the
first LQ entry younger than itself, which bounds a store's violation search.
Each slot also records ``sq_tail``, the SQ entry that a store in its own slot
would take. The stores of earlier slots in the group are therefore older than
the slot, and its own SQ entry is not.

The dispatch ready is a flop. It is set for the next cycle only when no flush
is shown, the predictor does not hold dispatch, and at least four free LQ
entries and four free SQ entries remain after this cycle's allocation. A
flush blocks allocation in its own cycle and clears the ready for the next,
which is the walk-back cycle. The dependence is written at the end of D1, so
the first issue of a load, no earlier than two cycles after D0, reads it.

3.2 Load pipe
-------------

The two load pipes are identical. Each runs the stages in the table below.

===== ========================================================================
Stage Work
===== ========================================================================
L0    Select the LQ replay if one is offered, otherwise the scheduler issue.
      Read the entry's fields from the LQ. AGU, or the page and offset kept
      in the entry for a replay. Split check and the misalignment check of
      an LR. Barrier compare.
L1    DTLB lookup unless the entry is translated. L1D request with the page
      offset and the LQ index as ID. Search stage 1 in the SQ and the CSB.
      Seen bits start.
L2    Physical page and kill to the L1D. Search stage 2. Speculative wakeup.
      For a translated load the physical address and byte mask are written
      to the LQ entry at the end of the stage, and the entry's
      search-finished flag is set.
L3    L1D response and forwarding result. Outcome chosen.
L4    Writeback or cancel from flops. Outcome written to the LQ entry.
===== ========================================================================

The L1D request is made only for a load (not an LR) that is not split and not
younger than the barrier, while the L1D is online and the response-owed bit
of the load's index is clear. It is killed in L2 when, in L1, the lookup
missed or faulted or the load was flushed. The wakeup in L2 is
raised for a load that reached L2 translated without a fault, is neither
split nor an LR, and is not held by the barrier. Every load woken in L2 that
does not write back in L4 shows a cancel in L4, including a load that a flush
killed in L2 or L3.

An issue or replay is selected from state of the previous cycle, so L0 kills
the operation on a flush of the previous cycle as well as of the current one.
Each later stage kills on a flush of its own cycle. The L2 pass is shown to
the forwarding unit, the CSB search and the LQ without that stage's kill,
because every one of them drops a killed load in a later stage. The L4
outcome goes to the LQ with the kill of its cycle applied, for the entry
update, and the valid of the L4 pass also goes to the LQ without that kill,
for the violation search (Section 7.1).

The outcome of L3 is chosen in the priority order below.

#. A fault, found in L0 or in the DTLB lookup. The cause is recorded, and the
   load parks with ``WAIT_HEAD`` for the ordering unit to report it.
#. DTLB miss. Park with ``WAIT_TLB``.
#. Split access or LR. Park with ``WAIT_HEAD``.
#. Younger than the barrier. Park with ``WAIT_BARRIER``.
#. The forwarding unit reports ``FWD_WAIT``. Park with its reason.
#. The forwarding unit reports ``FWD_DATA``. Done with the forwarded
   doubleword.
#. L1D hit. Done with the L1D doubleword.
#. L1D miss. Park with ``WAIT_MISS``.
#. Otherwise (refused, owed index or L1D offline). Park with ``WAIT_MSHR``.

An invalidation of the load's line while the load is in L2 or L3 turns a done
or ``WAIT_MISS`` outcome into an immediate replay, except for the load at the
ROB head. A miss response sets the owed bit of the index even when the load
has been flushed, because the L1D owes the miss data all the same. The
loaded value is extracted and extended by ``load_format`` in L3 and written
back from flops in L4.

The violation search needs to know in S3 whether the L3 pass took data, which
is when the outcome above is done or ``WAIT_MISS`` and no invalidation has
dropped it (Section 7.2). The load pipe sends this flag on ``l3_take_o``
(``ld_take_t``) as three terms, and the pass took data when A | (B & R) is
true. The terms are given in the table below. R is the only term taken from
the L1D response of the pipe, and A and B come from the pipe's flops, the
forwarding result, the invalidation input, and the flush and ROB head of the
cycle. The terms are kept apart because the L1D response arrives at half the
cycle and the replay request that S3 forms from it must reach the ROB ports
in the same cycle. An invalidation counts against a pass here when it
matches the load's line in L2 or L3 and the load is not at the ROB head in
its L3 cycle.

==== ========================= ================================================
Term Fields of ``ld_take_t``   True when
==== ========================= ================================================
A    ``!valid | take``         L3 holds no live load pass (none, killed by the
                               flush of L3, or a split load half), or rule 6
                               chooses the outcome and no invalidation counts
                               against the pass
B    ``take_rsp``              none of rules 1 to 6 applies, the L1D response
                               is due (request sent and not killed in L2) and
                               no invalidation counts against the pass
R    ``rsp``                   the L1D response of the pipe is valid with
                               status ``L1D_HIT`` or ``L1D_MISS``
==== ========================= ================================================

3.3 Store address pipe
----------------------

The two store address pipes run the stages in the table below.

===== ========================================================================
Stage Work
===== ========================================================================
S0    Select the SQ replay or the scheduler issue. Read the entry's fields
      from the SQ. AGU, or the virtual address kept in the entry for a
      replay. Split check, and the misalignment check of an SC or AMO.
S1    DTLB lookup. Page, offset, byte mask and flags written into the SQ
      entry at the end of the stage. Prefetch line chosen.
S2    Violation search in the LQ. Write-permission prefetch shown from flops.
S3    Violation search marked finished in the SQ entry.
===== ========================================================================

On a DTLB hit the SQ entry receives the physical page and its address
becomes valid. On a miss or a fault the entry keeps the virtual page, and only
a hit goes on to the violation search. Every S1 write with a hit raises the
store address pulse, which wakes loads waiting in conservative mode. A store
that missed waits in the SQ and is replayed into a store pipe after a DTLB
refill pulse, including one that arrives in its S1 cycle. The SQ chooses up
to two such stores a cycle, oldest first, and lowers the store issue ready of
a pipe in the cycle in which it replays into that pipe. It closes a pipe
after three such cycles in a row, as the LQ does (Section 8.3).

The prefetch is skipped while the L1D is offline and when its line equals the
last line prefetched by the same pipe. A part of a split store at the ROB head
prefetches only when it asks for it (Section 9.6). Store data is written into
the SQ entry in the cycle it arrives, on either data port.

3.4 Commit and CSB drain
------------------------

Retirement frees up to four LQ entries from the LQ head and marks up to two
SQ entries committed a cycle. The two oldest committed SQ entries are offered
to the CSB each cycle in order, and an accepted entry leaves the SQ. The
second is accepted only with the first. A committed SC or AMO leaves alone
and without a CSB insert, because the L1D has already performed it. A
committed split store leaves alone with one insert per half (Section 9.6).

The retire counts arrive at 2,000 ps (*Headway-LSU Interface Specification*,
Section 3.6), so each reaches its flops through a few gates only. The LQ
decodes its count into the entry valid flops and adds it to the head pointer.
The SQ marks the entries at its one-hot commit select, adds its count to the
commit pointer and rotates the select. The RVTSO invalidation squash takes
the LQ count from a flop (Section 9.2). No other logic reads a retire count
in its own cycle.

A store merges into a CSB entry of its line or takes a free entry, by the
rules of the *Headway-LSU Interface Specification*, Section 8.2. The CSB
keeps the allocation order of its entries in an age matrix. A new entry is
held back so that later stores can merge into it, and it becomes a send
candidate once it is ready (Section 9.1). The CSB accept does not depend on
the write channel's ready.

The write output stage has two registers. The write register drives the
write channel, and the spill register holds the index of one selected entry.
The send candidate is selected in every cycle in which the L1D is online and
the spill register is empty. It is loaded into the write register when that
register is empty or its write is accepted, and into the spill register
otherwise. A waiting spill index moves into the write register first, so
writes leave in selection order. With a ready L1D the spill register stays
empty and one write leaves every cycle, with no bubble between entries. The
selection is made from flops only, so the write channel's ready drives just
the load enables of the two registers.

The merge compare leaves out the entry selected in the same cycle, because
a store written into it then would miss the write register and be lost. The
entry's data and mask therefore stay fixed while its index waits in the spill
register. An entry is freed by the done response that carries its ID.

4. Storage
==========

4.1 Structures
--------------

The table below lists the storage of the block. Every structure that is
searched each cycle is kept in flops, and a flop array over 4,096 bits is
written as one register per entry so that synthesis infers no memory.

================= ======= ====================================================
Structure         Entries Kept in
================= ======= ====================================================
LQ                64      flops
SQ                48      flops
CSB               16      flops, line address, 64 data bytes, 64-bit byte
                          mask and a ready flag per entry, one age bit per
                          pair of entries, hold-back counters (Section 9.1)
LFST              64      flops, a valid bit and an SQ pointer per entry
SSIT              2,048   four one-port RAM copies of 6-bit set IDs, valid
                          bits in 2,048 flops
Response-owed     64      flops, one bit per LQ index
================= ======= ====================================================

4.2 Load queue entry
--------------------

Each LQ entry holds the fields in the table below.

============ =================================================================
Group        Fields
============ =================================================================
Operation    valid, op, AMO function, size, unsigned, ``aq``, ``rl``, fence
             bits, ROB id, destination tag, SSIT index, barrier
Order        ``sq_tail`` recorded in D0, dependence pointer and valid from D1
Address      page, page offset, byte mask, translated
State        wait reason (``ld_wait_e``), ready, in pipe, done,
             search-finished, blocked
Result       exception, split, forwarding valid
Link         waited-for SQ or CSB entry, fault cause or forwarding store
Invalidation drop flag, RVWMO mark
============ =================================================================

The page and offset fields hold the physical address, written at the end of
L2, once the load is translated. After a DTLB miss or a fault the translated
flag is cleared and the fields hold the virtual address that L4 returns. A
replay therefore needs no other copy of the address, and a fault is reported
with its virtual address. A split load is never marked translated and keeps
its virtual address from L4 as well (Section 9.6). The blocked flag records
that the last pass found the index owed or the L1D offline in L1.

Allocation reaches the entries on four lanes, one for each index modulo
four. The entries of one dispatch group follow the tail without a gap, so no
two slots of a group share a lane, and each slot is steered to its lane once
instead of in every entry.

The link field is written by every L4 outcome. A parked load needs only the
SQ or CSB entry that it waits for, or its cause when it faulted, and a done
load only its forwarding store, so one field serves all three. Its type
``lq_link_t`` is as wide as the widest of an SQ pointer, a CSB index and an
exception cause (7 bits at full size), and it is written and read only
through the ``link_from_`` and ``link_to_`` functions of ``hw_lsu_pkg``. The
LQ chooses the value once per pipe before it reaches the entries.

4.3 Store queue entry
---------------------

Each SQ entry holds the fields in the table below.

============ =================================================================
Group        Fields
============ =================================================================
Operation    valid, committed, op, size, ROB id, wrap bit, ``lq_tail``, SSIT
             index, predecessor pointer and valid from D1
Address      page (virtual until translated, physical after, always
             virtual for a split store), page offset, split, exception and
             cause, DTLB wait and ready, address valid
Data         data valid, 64-bit data as written
State        in pipe, search finished (S3), completion reported, done at the
             head, split done, set-resolved
============ =================================================================

Every entry is shown to the LQ, the forwarding unit and the predictor as an
``sq_view_t``, with the data shifted to its place in the doubleword. The view
never shows the data of an SC or AMO as valid, because that data is an
operand and not the value of memory. A load that overlaps such an entry
therefore waits until the entry leaves. The byte mask of the view is not
stored. It is formed from the page offset and the size, because the mask
that S1 writes is always the bytes of the store's first doubleword, which
the assertion ``a_s1_mask`` checks.

The entries are read through the one-hot ports of the table below. Each
port carries only the fields that its user takes.

================= ===================== =====================================
Port              Select                Fields
================= ===================== =====================================
Head              SQ head               op, split, size, page offset,
                                        physical page, data as written
Next              entry after the head  op, split, and the view's page,
                                        doubleword index, mask and data
Replay, two       replay pick           index and wrap bit
Store pipe, two   ``rd_ptr_i``          the fields of ``sq_rd_t``
Completion, two   completion pick       ROB id
Commit            oldest uncommitted    the fields of ``sq_head_t``
================= ===================== =====================================

The head port returns the data as written. ``hw_lsu_sq_drain`` places it
in the doubleword and forms its mask once, for the CSB insert and for the
halves of a split store.

Besides the entries, the SQ holds one split page register with the two
physical pages of the split store that the ordering unit last finished, and
a flag that records that the CSB has taken the first half of the split store
at the SQ head. Both are kept in ``hw_lsu_sq_split``.

A store checks its predecessor for set-resolve (Section 6.3) without an age
subtraction. A valid entry at or above the head index carries the head's
wrap bit and one below it carries the other. The predecessor is therefore
older when its pointer has the wrap bit that its index implies and its
index comes first in the order from the head. The valid and set-resolved
bits are combined into one vector, and each entry selects one bit of it.

4.4 Response-owed bits
----------------------

The L1D request ID of a load is its LQ index. Each index has a response-owed
bit, set by a miss response and cleared when miss data with that ID arrives,
whether or not the load that missed is still there. While the bit is set, no
load in that index sends an L1D request, and a load that reaches L3 parks with
``WAIT_MSHR``. Miss latency is unbounded, so a killed load's miss data can
arrive after its index has been allocated twice more, and a generation bit
would not tell the responses apart.

4.5 Reuse delay
---------------

An SQ entry that leaves the SQ, and a CSB entry that is freed, keeps its
contents and is not allocated again for at least two cycles. A load that
matched the entry in search stage 1 therefore still reads the same store in L2
and L3. The SQ counts a departed entry as free from the next cycle, and the
registered dispatch ready adds the second cycle.

The CSB keeps each freed entry out of its free vector for four cycles, and a
store can allocate it in the fifth cycle after its done response at the
earliest. A load whose L1 is in the done cycle *t* can park with
``WAIT_CSB`` on the entry at the end of L4 (cycle *t* + 3). Its first wake
check is made in *t* + 4 and its bit of ``load_wait_i`` is still high in
*t* + 5, one cycle after the wake. Both must see the old entry gone. A wake
check that found a new entry of the same index would make the load wait on
it, and a wait bit seen by a new entry would end its hold-back early.

4.6 SSIT RAM
------------

Each of the four SSIT copies is a ``hw_ram_1rw`` of ``SSIT_DEPTH`` words of
``SSID_W`` bits, one copy per dispatch slot, and is mapped to
``fakeram7_2048x39`` on ASAP7 when ``HW_ASAP7_MACROS`` is defined. With that
define an array of another shape over 4,096 bits stops elaboration, because
the flow takes no memory that is not a macro. Without the define the wrapper
holds a behavioral model of any size. A copy is read in D0
and its data is used in D1 only, because the macro's output is not held
after an idle cycle. A training read uses two copies that the dispatch group
leaves idle (Section 6.4), and a training write writes all four copies in the
same cycle. The valid bits are flops so that a clear takes one cycle, and RAM
contents are never used without them.

5. Disambiguation and forwarding
================================

5.1 Older stores
----------------

A load's older stores are the SQ entries from the SQ head up to, but not
including, the ``sq_tail`` that it recorded, and every CSB entry. A store
whose address is not yet valid is ignored by the search, which is the
speculation that the violation search of Section 7 checks.

5.2 Two-stage search
--------------------

Each load pipe has its own SQ search slice (``hw_lsu_fwd_pipe``), which runs
in the stages of the table below.

===== ========================================================================
Stage Work
===== ========================================================================
L1    Age mask from the SQ head and the load's ``sq_tail``. Compare of the
      doubleword index within the page (address bits 11 to 3) and the byte
      mask with every older entry whose address is valid and that is not
      split. Any older store with an unknown address, and the youngest
      older split store, are noted. The matches are registered in two halves,
      below and above the ``sq_tail`` index.
L2    Physical page compare on the matches and youngest select, preferring
      the half below the ``sq_tail`` index. Predicted dependence checked.
      A wait on the dependence, an unknown address or a split store is
      reported to the LQ at once (Section 7.1).
L3    Mask and data of the selected entry read from the SQ view.
      Containment checked and the result given to the pipe.
===== ========================================================================

No decision is taken on the page-offset compare alone, so a 4K alias never
forwards or waits. Its cost is the second search stage.

5.3 Containment
---------------

The selected store forwards (``FWD_DATA``) only when the load is naturally
aligned, every byte of the load is in the store's byte mask, and the store's
data is valid in L3. A contained load whose store has no data yet waits with
``WAIT_DATA``. A load that is not contained waits with ``WAIT_SQ`` until the
store leaves the SQ.

The result of L3 is chosen in the priority order below.

#. The predicted store is still an older SQ entry and is not set-resolved.
   ``WAIT_DEP`` on that store.
#. Conservative mode and an older store address is unknown. ``WAIT_ADDR``.
#. An older split store. ``WAIT_SQ`` on that store.
#. The youngest older overlapping SQ store. Forward, ``WAIT_DATA`` or
   ``WAIT_SQ`` as above.
#. The CSB result of Section 5.4.
#. ``FWD_NONE``, and the pipe uses the L1D response.

5.4 CSB forwarding
------------------

Each load pipe also has a CSB search slice (``hw_lsu_csb_search``). In L1 it
compares the line within the page and the byte mask with every valid entry,
and in L2 it compares the physical page and selects the youngest overlapping
entry through the age matrix. The result for L3 (hit, covers, entry index and
doubleword) is registered. When no SQ store overlaps the load, the youngest
overlapping CSB entry forwards its doubleword if its mask covers the load.
Otherwise the load waits with ``WAIT_CSB`` until that entry is freed. An
entry freed after stage 1 stays in the match, because its write may not be
visible to the load's own L1D read.

A store that moves from the SQ to the CSB is seen by a search in exactly one
of them. A load whose L1 is in or before the cycle in which the store leaves
the SQ matches it in the SQ and reads it there in L2 and L3 (Section 4.5). A
load whose L1 is later finds it in the CSB.

5.5 Split stores
----------------

A load that finds an older split store in the SQ waits until that store
leaves the SQ, whatever its address, because the store's second half is seen
by no search until the CSB takes it. The split store is noted in stage 1,
from the same SQ state as the overlap compare. A check in stage 2 would miss
a split store that leaves the SQ in the load's L1 cycle, which the CSB search
of that cycle does not yet hold.

6. Store-set prediction
=======================

6.1 Modes
---------

The predictor follows Chrysos and Emer, "Memory Dependence Prediction Using
Store Sets", ISCA 1998. The ``CTRL`` register selects one of the modes of
``pred_mode_e``, which act as in the table below.

===================== ========================================================
Mode                  Loads wait for
===================== ========================================================
``PRED_STORE_SET``    the store that the LFST named at dispatch
``PRED_CONSERVATIVE`` every older store address to be known
``PRED_SPECULATIVE``  nothing
===================== ========================================================

A load receives a dependence in D1 only in store-set mode, and the address
wait of conservative mode is decided in L2 of every SQ search. A dependence
taken in D1 is kept after a mode change. Stores record their predecessor in
every mode. Loads already waiting still wake, because their wake conditions
are read from the SQ.

6.2 Lookup at dispatch
----------------------

The SSIT is indexed by ``ssit_hash`` of the PC. Each valid entry holds a store
set ID (``ssid_t``). The LFST holds, for each store set, the SQ pointer of the
last dispatched store of that set. In D1 the slots are handled in program
order. A load (not an LR) with a valid SSIT entry takes the LFST entry of its
set as its dependence. A store, SC or AMO with a valid SSIT entry takes the
LFST entry of its set as its predecessor and then writes its own SQ pointer
there. An earlier store of the same set in the same group takes precedence
over the table, so a load behind such a store depends on it. LFST writes from
slots that were not allocated, or that a flush kills in the D1 cycle, are
dropped.

6.3 Set-resolved and LFST cleaning
----------------------------------

A store is set-resolved when its address and data are both valid, and it has
no predecessor, or its predecessor is no longer an older valid SQ entry, or
its predecessor is set-resolved. The SQ registers this every cycle, so each
link of a chain adds one cycle. The stores of one set therefore resolve in
program order for the loads that wait on them.

An LFST entry counts only while the SQ entry it names is valid, not
set-resolved, and has the wrap bit that the SQ head implies for that index.
The same check is used by the D1 lookup in the cycle it is made, and the
entry is cleared in the next. A dependence is used in the load pipe only
while the named entry is still an older, valid, unresolved store.

6.4 Training
------------

A violation trains the SSIT entries of the load's PC and the store's PC. When
both store pipes find the chosen load, the younger store trains. The request
is registered and then runs in the steps below.

#. Read. The entries of the load and the store are read from the first two
   SSIT copies that the dispatch group of that cycle does not read. The
   predictor raises its hold in the same cycle. If fewer than two copies are
   idle, the read is made again in the next cycle, in which the hold keeps
   every copy idle.
#. Decide and first write, in the cycle after the read. If neither entry has
   a set, the load's entry gets a new set number. If one has a set, the other
   joins it. If both have sets, the entry with the larger number takes the
   smaller one. Nothing is written when both already share a set.
#. Second write, only for a new set whose load and store have different SSIT
   entries, in which the store's entry gets the same number. The predictor
   raises its hold again in the decide cycle.

Each write cycle writes all four copies, and the registered dispatch ready is
low in every write cycle, so no slot reads the RAM then. The D1 stage of a
group dispatched in the read cycle runs in the decide cycle on copies of its
own. Dispatch is therefore held for one cycle per write, that is one cycle
when a set is joined or merged and two for a new set of two entries, plus one
cycle when the read found fewer than two idle copies. New set numbers come
from a counter that wraps at ``LFST_DEPTH``. One training request waits while
another runs, and a request that arrives while one is waiting is dropped.

6.5 Clearing
------------

Every ``CTRL`` clear period (zero disables it) all SSIT valid bits and every
LFST entry are cleared in one cycle. Stores that write the LFST in that cycle
still enter it.

6.6 False waits
---------------

The forwarding unit keeps one bit per LQ index. The bit is set when a pass of
that index parks with ``WAIT_DEP`` in L3, and it is read and cleared when the
next pass of the index reaches L2. That pass is the replay after the wait, or
the first pass of a new load in the index when the waiting load was killed,
which the pipe tells apart by its ``dep_waited`` flag. A load held by the
barrier parks with ``WAIT_BARRIER`` whatever the search finds, so the pipe
shows its pass to the search without its predicted store, and the bit stays
clear.

On the replay the predicted store is compared with the load as in the search
of Section 5.2, on the page offset and byte mask in L1 and on the physical
page in L2, but without the age and valid qualifiers. A store that has left
the SQ keeps its address in its entry until the entry is allocated again, so
the compare holds for it as well. The result is registered to L4, and the
false-wait event is raised there for a live pass with ``dep_waited`` when the
store did not overlap. The count is exact unless the store's entry has been
allocated to a later store before the replay reaches L2, which needs a replay
delayed beyond the reuse delay of Section 4.5. Such a wait is not counted
while the later store is still in the entry.

7. Violations and recovery
==========================

7.1 Search coverage
-------------------

In S2 each store address is compared with every valid LQ entry that has its
search-finished flag set and is no older than the store's ``lq_tail``. A
match needs the same physical doubleword and an overlapping byte mask. A load
that forwarded from the store itself or from a younger store read the right
value and is excluded, while a forwarding store that has left the SQ counts
as older. An entry in L4 records its forward only at the end of the stage,
so the forward of its pass is used for this test when the pass is done. The
loads in L2 of both load pipes are compared as well, because
they sampled the SQ before the store's address was visible and are not yet
recorded. A load that is no older than a store in S2 is neither at the ROB
head nor retired in that cycle, because the ROB retires in order and the
store has not yet been reported complete (Section 7.2). The compare therefore
has no retire or ROB head term.

The age test needs no subtraction per entry. The store's ``lq_tail`` is
decoded once into the ring of indices from it up to the LQ head, and an entry
is no older than the store when its index lies in that ring. The marked-load,
late-port and barrier tests use the same form.

Only a load that may have taken data can violate. An LR or a split load runs
only at the ROB head, after every older store has committed, so neither is a
candidate. A load that will search the SQ again is left out, because its next
search finds the store. These are the loads in L2 for which the forwarding
unit has already decided on a wait (``WAIT_DEP``, ``WAIT_ADDR`` or an older
split store), and the loads in L4 whose outcome is anything but done or
``WAIT_MISS``.

The search-finished flag is set at the end of L2 for a translated load. It is
cleared only when the load will pass through a pipe again, which is when it
parks with a wait reason other than ``WAIT_MISS`` or ``WAIT_HEAD``, is ready
at once, or has its miss data dropped. Loads in L3 and L4 that will not
search again, loads that wait for miss data, and loads that have written back
are therefore all covered.

S2 takes no ROB port, so that the ROB ports stay off the 64-entry pick. The
inputs of S2 that elsewhere carry the flush kill of their own cycle are shown
to it without that kill, as listed in the table below, and a candidate that
a flush kills is dropped in S3 (Section 7.2). The one exception is the
invalidation squash of the RVTSO build, which takes the ROB head compare for
its four oldest entries only (Section 9.2).

=============================== ===============================================
Input                           Shown to S2
=============================== ===============================================
Load in L2, each pipe           valid of the pass before the kill of L2
Store search, each store pipe   valid of S2 before the kill of S2
L4 outcome, each pipe           valid of the pass before the kill of L4, for
                                the park and forward masks of the violation
                                compare and for the done bits of the
                                invalidation squash
Ordering unit result (RVWMO)    result of an LR or split load held for the
                                late port (``late_req_t.busy``), before the
                                kill of the head operation (Section 9.2)
Miss data (RVWMO)               taken for an entry that waits with
                                ``WAIT_MISS``, before the kill of the entry
                                (Section 9.2)
Split load half (RVWMO)         half of a split load in L2 of pipe 0
                                (``l2_half_o``) for the marked-load compare,
                                before the kill of L2
=============================== ===============================================

Each of these inputs can add only candidates that the flush of that cycle
kills. A killed L4 pass can add its own entry through its done bit, and a
killed store, L2 load or late result can add only loads younger than itself.
The park and forward masks can only remove candidates.

7.2 Oldest violator
-------------------

The outcome of a load in L2 or L3 is not known in S2, so the matches are
split into the five candidates of the table below. Each is registered at the
end of S2 with its ROB id, both SSIT indices and its age order against the
others, and is dropped in S3 on the condition given.

================ ============================ ============================
Candidate        Source in S2                 Dropped in S3 when
================ ============================ ============================
LQ               oldest matching entry not in never, except a window
                 L3, or invalidation squash   slot of the RVTSO build that
                 of Section 9.2               retired in S2 (Section 9.2)
L2 of pipe *p*   the load in L2 of the pipe   its L3 pass takes no data
                                              (``l3_take_o``) or forwards
                                              from a store no older than
                                              every matched store
L3 of pipe *p*   the LQ entry in L3 of the    its L4 outcome is neither
                 pipe                         done nor ``WAIT_MISS``, or
                                              it forwarded from a store no
                                              older than every matched
                                              store
================ ============================ ============================

The load in L3 of a pipe was that pipe's L2 load one cycle earlier, so the
L3 candidate takes the ROB id and SSIT index registered for the L2
candidate, and only the LQ and L2 candidates read the entries. The entry
cannot be reallocated in between, because no entry is allocated in a flush
cycle or in the cycle after it, and a load in a pipe is not done, so it does
not retire. S3 reads no entry. Every field of a candidate is registered in
S2, so an entry that is freed in S2 and allocated again in S3 does not change
the request.

A pipe candidate has not yet recorded its forward in its entry. Each one
therefore carries the store pipes that it matched, and the SQ age of each
searching store is registered together with the SQ head of S2. The candidate
is dropped when its pass forwarded from an SQ store that is the same as or
younger than every store it matched, with both ages measured from that head.
The forward of an L2 candidate is taken from the forwarding result in L3
(``fwd_result``), and that of an L3 candidate from its L4 outcome. The compare
starts from registered values and runs beside the L1D response path.

An L3 pass takes no data when it parks for a replay or for the ROB head,
including a request that the L1D refuses and a hit or miss dropped by an
invalidation. A candidate whose ROB id is killed by the flush of the S3 cycle
or of the S2 cycle is dropped as well. The L3 candidate therefore reads its L4
outcome before the flush kill of L4 (``l4_pass_o``), because that kill drops
the same load and would lengthen the path to the request. Dropping a killed S2
winner late loses no violator, because the loads that a flush kills are
younger than every load it spares, so the S2 pick chooses a killed entry only
when every matching entry is killed. This holds for every input of Section 7.1
that is shown without its kill, because each one adds only candidates that the
flush of S2 kills. It does not hold for retirement or the ROB head, which
remove the oldest entries and not the youngest. A winner dropped for either
would hide the next-oldest candidate, so the RVTSO build keeps each entry that
they can remove as a candidate of its own until S3 (Section 9.2).

The flush of the S2 cycle is compared in S3 with the flush ROB id and the ROB
head registered in S2. Killed ROB ids are not reused before dispatch resumes,
and in the cycle after a flush the ROB head does not move past the flush
point, so that compare still names the same operations when the head
advances, loads retire and a new flush arrives in the S3 cycle.

The took-data flag of each L2 candidate is A | (B & R) of its pipe's L3 pass
(Section 3.2), and these two flags are the only inputs of S3 that depend on
the L1D response. S3 therefore forms its result for each of the four
combinations of the two flags. For each combination it forms the keep bit of
every candidate, the winner among the kept candidates by the registered age
order, and the request with its valid, ROB id, violation kind and training
indices. The four requests are then arranged again by the two R terms: for
each pair of R values, A and B of each pipe choose the combination that the
flags would take. R then only selects one of the four requests, so the L1D
response passes through R and a four-way select on its way to
``replay_valid_o`` and ``replay_rob_id_o``. Synthesis keeps that select
(``u_rsp_select``) as a module of its own. The flags of the LQ and L3
candidates, the forward compare and the flush of the cycle enter every
combination. The request is the same in every cycle as one formed from the
two flags directly.

The oldest remaining candidate is shown as the replay
request in S3, two cycles after the store address is written, so a parking
load that was the oldest match no longer hides the next-oldest violator.
When both store pipes match the chosen load, the younger store trains the
predictor. The request depends on the L1D response and the flush of the S3
cycle and is therefore not driven from a flop. A store's completion is shown
no earlier than S5, from a registered pick made after its S3 mark, so the ROB
cannot retire the violating load first.

7.3 Flush and walk-back
-----------------------

Every flush arrives on the ROB flush port, whether it comes from a replay
request, an exception or a branch. In the flush cycle every LQ entry and every
uncommitted SQ entry compares its ROB id with the flush point and is killed
when ``rob_killed`` is true. Committed SQ entries are never compared, because
their ROB ids have retired and can have wrapped. The killed vector is
registered, and in the next cycle each queue moves its tail back to the entry
where a killed entry follows a live one, which is the oldest killed entry.
When every entry was killed the tail moves back by the full depth. No entry is
allocated in the flush cycle or the walk-back cycle. An LFST entry that
names a killed store stops counting in the next cycle (Section 6.3).

8. Waits and replays
====================

8.1 Wait reasons
----------------

A load that cannot finish in the pipe parks in its LQ entry with one wait
reason of ``ld_wait_e``, and becomes ready when the wake condition in the
table below holds. The numbers of the reasons and their counters are given in
the *Headway-LSU Interface Specification*, Section 5. In the table, store *X*
is older and live when its SQ entry is valid and older than the load's
``sq_tail``.

================ ==============================================================
Wait reason      Wake condition
================ ==============================================================
``WAIT_DEP``     store *X* is not older and live, or is set-resolved
``WAIT_ADDR``    store address pulse
``WAIT_DATA``    store *X* is not older and live, or its data is valid
``WAIT_SQ``      store *X* is not older and live
``WAIT_CSB``     the CSB entry is not valid
``WAIT_BARRIER`` no barrier, or the barrier is younger than the load
``WAIT_TLB``     DTLB refill pulse
``WAIT_MSHR``    free-MSHR pulse, or for a blocked entry the owed bit clear
                 while the L1D is online
``WAIT_MISS``    miss data for the load's index (Section 8.4)
``WAIT_HEAD``    the ordering unit marks the entry done
================ ==============================================================

Every condition except the pulses is a level, evaluated each cycle from the
entry's state. The same test is made on each L4 outcome with the wait reason
and SQ or CSB index of the pass, and it sets the entry's ready flag at the
end of L4. A load that parks on a condition that already holds is therefore
ready in the cycle after its L4 and is shown as a replay in the cycle after
that. The L4 test ends in the ready flop, so the replay pick still starts
from flops.

8.2 Seen bits and the L4 re-test
--------------------------------

The outcome is chosen from state read in L1 to L3, and the LQ records the
park only at the end of L4. A wake event in between must not be lost. The
level conditions are covered because the LQ evaluates them after the park.
The pulses (DTLB refill, free MSHR, store address written, and the L1D
coming online) are collected by seen bits that each load pipe starts in L1
and carries to L4. When the pulse that belongs to the chosen reason was
seen, up to and including the L4 cycle, the L4 outcome carries ``wake_now``
and the entry is ready at once.

8.3 Replay select
-----------------

Each cycle the LQ chooses up to two of the oldest ready entries that are not
done and not in a pipe, marks them in pipe and registers them as the replays
of the next cycle. The load issue ready of a pipe is lowered in the cycle in
which it receives a replay, so issue and replay never collide. Every pass
through a pipe ends in an L4 outcome unless a flush kills the load.

The select counts for each pipe the consecutive cycles in which its issue
ready has been low (``hw_issue_cap``, shared with the SQ, whose count is one
after reset because ready is low in the first cycle). A pipe whose count is three is closed and takes no replay.
Both pipes are filled only while both are open and their counts are not both
two, because otherwise both would be closed in the next cycle. One pipe is
therefore open in every cycle, and the oldest ready entry is picked in every
cycle. The pipes are filled as in the table below.

=========================================== ============ ============
Case                                        Pipe 0       Pipe 1
=========================================== ============ ============
Both pipes may be filled, no split half     oldest pick  second pick
Both pipes may be filled, split half        split half   oldest pick
Pipe 0 closed                               none         oldest pick
Pipe 0 open, both may not be filled         oldest pick  none
=========================================== ============ ============

A split half that arrives in a cycle in which both pipes may not be filled
waits. The SQ fills its store pipes after a DTLB miss by the same rules.

8.4 Miss data
-------------

Miss data for an index whose entry waits with ``WAIT_MISS`` is formatted by
``load_format`` and written back on the late port one cycle later, and the
entry is done. If the entry's drop flag is set, or an invalidation of its line
arrives in the same cycle, the entry becomes ready for a replay instead,
unless it is the load at the ROB head. Miss data for any other index only
clears the owed bit. A result of the ordering unit takes the late port
first, and the miss data ready is low, from flops, while the ordering unit
holds a result.

9. Memory order
===============

The rules that differ between the builds are listed in the *Headway-LSU
Interface Specification*, Section 8. This section describes how they are
built.

9.1 CSB merge and drain
-----------------------

The merge rules of both builds, and the terms unsent and sent, are those of
the *Headway-LSU Interface Specification*, Section 8.2. The send
candidate is chosen by the rule in the table below.

===================== ================================ =======================
Rule                  RVWMO build                      RVTSO build
===================== ================================ =======================
Send candidate        the oldest ready entry, passing  the oldest unsent
                      older entries that are still     entry, once it is
                      held back                        ready
===================== ================================ =======================

In the RVWMO build a store to a line whose entry is sent allocates a new
entry, so the entries of one line are selected in allocation order. The
write output stage keeps that order, and the L1D returns the done responses
of one line in acceptance order, so the entries of a line are also freed in
allocation order. Entries of different lines are freed in any order.

Each entry has a ready flag that is cleared at allocation. It is set at the
end of any cycle in which one of the conditions in the table below holds,
and it stays set until the entry is freed. A ready entry still takes stores
until it is selected.

============================================ ======= ==========================
Condition                                    Build   Entry ready from
============================================ ======= ==========================
Byte mask full                               both    second cycle after the
                                                     store that fills it
No store taken for four cycles               both    cycle *W* + 5
A younger entry allocated                    RVTSO   cycle after that
                                                     allocation
Age count at 63 (cycle *A* + 63)             both    cycle *A* + 64
Fewer than two entries free                  both    cycle after a cycle with
                                                     fewer than two free
A load waits on the entry (``load_wait_i``)  both    cycle after the bit is
                                                     seen high
Drain request (``drain_req_i``)              both    cycle after the request
                                                     is seen high
============================================ ======= ==========================

In the table *A* is the cycle in which the entry was allocated and *W* is the
cycle of its last store, counting the allocation as a store. The age count
is 1 in cycle *A* + 1, rises by one a cycle and stops at 63. The free count
excludes entries within their reuse delay (Section 4.5). The load wait and
drain request inputs are registered in the LQ and the ordering unit, so each
adds one more cycle from the event that raises it. In the RVTSO build an
entry is ready from the cycle after the next allocation, so only the
youngest entry is held back for longer. Only that entry takes stores, so the
RVTSO build has one idle and one age counter for the whole CSB, where the
RVWMO build has a pair per entry.

The acceptance bound of the *Headway-LSU Interface Specification*, Section
4.4, follows from the age condition, which holds in cycle *A* + 63. In cycle
*A* + 64 the entry is ready, and so is every older entry, of which there are
at most 15. If the write channel does not stall from cycle *A* on, the spill
register is empty from cycle *A* + 1, and a ready entry is selected in every
cycle. The older entries and then this one are therefore selected by cycle
*A* + 79, and its write is accepted in cycle *A* + 80.

Each cycle in which the write channel stalls or the L1D is offline costs one
selection slot and moves the bound by one cycle. An index selected in a stall
cycle waits in the spill register and is loaded in the first cycle after the
stall, while selection pauses for that cycle. The next selection is loaded in
the cycle after, so no further bubble follows. The assertion
``a_visibility`` counts these cycles per entry from its allocation until its
write is accepted.

9.2 Invalidations and evictions
-------------------------------

An invalidation or eviction is compared with the line of every valid LQ entry
whose search has finished, except the entry of the load at the ROB head. An
entry that is killed or retires in that cycle may set its flags, which its
allocation clears. A retiring entry has written back, so it can set only a
mark, and the retire count is left out of the compare. A matching load that
has not written back (it waits for miss data or is still in a pipe) sets its
drop flag, so its miss data is dropped and it is replayed. Loads in L2 and L3
are also checked by their pipe (Section 3.2). The head load is exempt and
uses its outstanding miss data, because no older load can observe the order,
and because a line that is invalidated again and again must not replay it
forever.

A matching load that has written back, including one that writes back in the
same cycle, is handled by the build. Its done bit includes an L4 outcome of
that cycle, taken before the kill of L4 (Section 7.1). The
RVWMO build marks it. When an older load then reaches L2 with a translated
address, or writes a result on the late port (miss data or an LR result),
every younger marked load whose bytes it overlaps becomes a squash candidate.
That compare uses the physical doubleword address and the byte mask, in the
same cycle and of the same width as the store violation search, so a load of
another page never squashes a marked load. Each half of a split load is
compared in its L2 on its own doubleword and mask. Pipe 0 shows the half's
address on its L2 port with the valid low and raises ``l2_half_o``, which
enters only this compare, so the half uses the comparator of the pipe and
adds no compare to the 64-entry pick. The late result of a split load is
compared on both halves, because its LQ entry holds a virtual address. The
ordering unit sends the physical doubleword and byte mask of each half with
the result (``late_req_t``). The first half takes the compare of other late
results, and the second half has a compare of its own in each entry, which
is used only by split results. The first half is chosen for the shared
compare by the flop copy of the request's valid (``busy``), so the choice
adds no path from the flush inputs. A late result is compared only in the
cycle it is taken, and it also sees the loads that an invalidation marks
in that cycle. The head load keeps miss data that arrives with the
invalidation of its line, and a younger load marked in that cycle must not
keep the old value. Only loads are candidates, so an LR, SC or AMO that the
L1D has performed is never squashed. A matching LR reservation is cleared in
both builds (Section 9.5).

A marked-load candidate is younger than a load that has not retired, so it is
neither at the ROB head nor retiring, and the RVWMO compare has no retire or
ROB head term. The late result is shown to it before the flush of its cycle.
A result of the ordering unit counts in the cycle in which it is held for the
late port (``late_req_t.busy``). When the flush of that cycle kills it, the
head operation and every candidate younger than it are killed, and S3 drops
them. Miss data counts in the cycle in which it is taken for an entry that
waits with ``WAIT_MISS``, whether or not the flush kills the entry, unless
the entry drops it (drop flag set, or its line invalidated in that cycle).
The load at the ROB head never drops its data, and only the LQ head entry
can be that load, so miss data for the LQ head entry always counts. When
that entry is not at the ROB head and drops its data, the younger marked
loads that overlap it are reported early. They are the loads that the L2
compare of its replay would report.

The RVTSO build makes a matching load that has written back a squash
candidate at once, and the oldest candidate that is not at the ROB head and
does not retire in that cycle is reported (Section 7.2). These two
exclusions come from ROB ports and remove the oldest entries, so dropping a
single winner in S3 would hide the next candidate. They can apply only to
the four oldest entries from the LQ head, because at most four LQ entries
retire in a cycle and only the LQ head can be at the ROB head. S2 therefore
takes these four entries apart as window slots 0 to 3, counted from the LQ
head, and the 64-entry pick runs over the other entries with no ROB port.
Each slot is registered with the fields and age order of an LQ candidate,
and it is valid when its entry is a candidate that is not at the ROB head.
The retire count of S2 is registered beside the slots. In S3 slot *k* is
dropped when *k* is below that count, and the LQ candidate is the oldest
remaining slot, or the 64-entry pick when no slot remains. The retire count
thus reaches S3 from a flop, because it arrives too late in its own cycle
for the pick and the age compares (*Headway-LSU Interface Specification*,
Section 3.6). The exclusions apply to every candidate of the four entries,
which for a store violation removes nothing (Section 7.1).

The request is the same as that of a pick masked in S2 by the retire count
of S2, for the reasons below.

* Retirement frees the entries at the LQ head in order, so the entries that
  retire in S2 are exactly the slots below the count, numbered from the head
  of S2.
* The slots are older than every entry of the 64-entry pick and ordered among
  themselves, so the oldest remaining slot, else the pick, is the oldest
  candidate that neither retires nor is at the ROB head in S2.
* Every field and age bit of a slot is taken in S2. An entry that is freed
  and allocated again, or a head that moves, after S2 does not change it.
* The flush of S2 and of S3 is applied in S3 to the ROB id of the chosen
  candidate, as for every other candidate.
* The RVWMO build has no slots, and its LQ candidate is the 64-entry pick.

9.3 Barriers
------------

Each LQ entry records at allocation whether it is a barrier. A barrier is a
FENCE whose successor set contains R, a FENCE.TSO, a FENCE.I, and an LR, SC or
AMO with ``aq``. In the RVTSO build every LR, SC and AMO is a barrier. The LQ
registers its oldest barrier that is not done. A load that is younger than it
in L0 sends no L1D request, so it takes no L1D cycle and no MSHR, raises no
wakeup and parks with ``WAIT_BARRIER``. Every barrier older than a load is
allocated with or before it and is shown by the register from the second cycle
after allocation, which is no later than the load's first L0, so the compare
in L0 misses no barrier. A barrier is done when the ordering unit finishes it,
which for an SC is at its result whether it succeeded or failed.

9.4 Operations at the ROB head
------------------------------

``hw_lsu_order`` acts on the LQ head and on the oldest uncommitted SQ entry
when their ROB id equals the ROB head, one operation at a time. The address of
the operation (doubleword offset, line and page) is taken from the LQ head only
when that entry is at the ROB head and is a load or LR, and from the SQ entry
otherwise. The store buffers are drained when the SQ holds no committed store
and the CSB is empty.
Each operation is finished when the condition in the table below holds, its
result is reported as shown, and its LQ and SQ entries are then marked done.

=================== ========================================= ================
Operation at head   Condition                                 Result
=================== ========================================= ================
Any with a fault    none                                      completion with
                                                              cause, ``tval``
FENCE.I, FENCE.TSO, drained                                   completion
FENCE with W in
predecessors
Other FENCE         none                                      completion
LR                  translated, drained, L1D online           late port
AMO                 SQ entry has address and data, drained,   late port
                    L1D online
SC, reserved        as for an AMO                             late port
SC, not reserved    SQ entry has address and data             late port, 1
Split load          parked with ``WAIT_HEAD``, drained, L1D   late port
                    online, then two halves (Section 9.6)
Split store         SQ entry has address and data, no         SQ completion
                    committed store in the SQ, then two
                    halves (Section 9.6)
=================== ========================================= ================

An LR, AMO or SC that may reach the L1D is armed first. Head busy rises in
the arm cycle, the request is shown in the next, and head busy falls once the
ROB head has moved past the operation. A flush that kills the operation in
the arm cycle cancels it. For an SC the reservation is checked again in the
arm cycle, and an SC that has lost it fails locally, with head busy low
from the next cycle on, because it will never reach the L1D. The store data
is sent as written, and the ``aq`` and ``rl`` bits of the request are forced on in the
RVTSO build. The zero-extend bit of a slot is used for loads only, so the
result of an LR or AMO of a word is always sign-extended.

9.5 Reservation
---------------

The reservation is set on the line of an LR in the cycle in which the L1D
accepts the LR request, unless an invalidation of that line arrives in the
same cycle, so an invalidation before the LR's response still clears it. An
invalidation of the line, any SC, and a flush that kills the ROB head
operation clear it. An SC is sent only when the reservation is valid for its
line in that cycle, and an invalidation in the same cycle is applied first.
Otherwise the SC fails locally with result 1 and sends no L1D request.

9.6 Misaligned accesses
-----------------------

A load or store that crosses a doubleword is marked split in L0 or S0 and is
executed at the ROB head as two aligned halves. The first half holds the bytes
from the access address to the end of its doubleword, and the second half the
remaining bytes, from the start of the next doubleword. The second half lies
in the same line, in the next line, or in the next page when the access starts
in the last doubleword of a page. A misaligned LR raises
``EXC_LOAD_MISALIGNED`` and a misaligned SC or AMO raises
``EXC_STORE_MISALIGNED``, so an atomic is never split.

The first pass of a split access looks up the first page in the DTLB, so a
fault of the first page is recorded there and reported at the head as for any
other access. A DTLB miss replays the pass as usual. A split load that
translates parks with ``WAIT_HEAD`` and keeps its virtual address in the LQ
entry. A split store writes its virtual page into the SQ entry, sets its
address valid and runs the violation search of its first doubleword with the
page just translated. Its entry keeps the virtual page because the second
page can only be found from it. The SQ reports a split store complete only
after the ordering unit has marked it split done.

At the head, the sequencer ``hw_lsu_order_split`` sends each part through the
replay slot of pipe 0, a load pipe for a load and a store pipe for a store.
The other pipes ignore the half fields of their replays (``TakesHalves``).
It raises a half request and holds it until the replay select of that queue
takes it (Section 8.3). The select gives the next cycle's pipe 0 slot to the
half and lowers that pipe's issue ready, and the oldest ready replay moves to
pipe 1. A flush of the head operation withdraws a request that is not yet
taken. A part carries its own page, doubleword and byte mask, and it is
translated in L1 or S1 unless it carries a physical page. It raises no wakeup
and changes no LQ or SQ entry state, except that a load part that misses sets
the response-owed bit of its index. Its outcome returns to the sequencer from
L4 (load) or S3 (store). A part that misses in the DTLB, or that the L1D
refuses, is sent again when the outcome returns.

The parts are sent in the order of the table below. Every page of a split
load is translated at the head without a fault before any part of it reads
the L1D. The first page is translated again there because the DTLB entry that
the first pass used may have been replaced since, and the new walk may fault.
A split store translates its first part before its second, so a fault of its
first page is always found first and gives the first faulting byte as
``tval``.

======= ========================= ================= ============================
Part    Sent for                  Byte mask         Page
======= ========================= ================= ============================
Probe   split load that crosses   empty             first, virtual
        a page
Second  split load                second doubleword second, virtual
First   split load                first doubleword  first, physical, from the
                                                    probe or from the second
                                                    part in one page
First   split store               first doubleword  first, virtual
Second  split store               second doubleword second, virtual
======= ========================= ================= ============================

A probe is translated in L1 and sends no L1D request and no search. The L1D
request of a second part whose page faults is killed in L2, as for any load
that faults. The first part of a load carries its physical page with the
``translated`` bit of ``lq_replay_t`` and makes no DTLB lookup, so no fault can
follow a read.

The first pass of a split store sends the write prefetch of its first line
like any store. At the head the second part of a store asks for the prefetch
of its own line with the ``prefetch`` bit of ``st_replay_t``, which the
sequencer sets only when the first doubleword is the last of its line. The
first part leaves the bit low, so every line of the store is asked for once,
and the skip rules of the store pipe (Section 3.3) still apply. A prefetch is
a hint, so one sent for a store that then faults in its other page does no
harm. The sequences of the two kinds are given in the table below.

============ ==================================================================
Operation    Sequence at the ROB head
============ ==================================================================
Split load   Waits until the store buffers are drained and the L1D is online,
             so no older store can forward. Each half reads its aligned
             doubleword from the L1D. A half that misses waits for the miss
             data of the load's LQ index, which the ordering unit takes
             directly. The bytes of both halves are joined, formatted by
             ``load_format`` and written back on the late port.
Split store  Waits for address and data and until the SQ holds no committed
             store. Each half is translated, and each runs the violation
             search of its doubleword in S2. The two physical pages are kept
             in the split page register of the SQ, and the entry is marked
             split done two cycles after the last search. The SQ then reports
             it complete like any other store.
============ ==================================================================

A part that faults ends the sequence with a head completion that carries the
cause of a load or a store. Its ``tval`` is the first byte of the second page
when the second part of a page crossing faults, and the access address when
the probe or the first part faults or the access lies in one page. The first
page of a load is translated by the probe before its second part, and that
of a store by its first part, so a second-page fault is reported only when
the first page translates.
A split store that faults sets nothing in the split page register and never
reaches the CSB. A flush that kills the head operation
ends the sequence in any state, and any half still in a pipe is killed there
by the same flush.

A committed split store leaves the SQ head with two CSB inserts, the first
half on insert port 0 and the second on port 1, and no other store leaves
with it. The two lines come from the split page register and the doubleword
index of each half, and both halves may fall in one line, where they merge.
When the CSB accepts only the first insert, the SQ records that and offers the
second half alone on port 0 from the next cycle, so the first half is written
exactly once. Only one split store can be committed at a time, because the
next one waits at the head until the SQ holds no committed store, so one
register of two physical pages is enough.

The halves of a split load are compared with the RVWMO marked loads in L2
(Section 9.2). The LQ entry of a split load keeps its virtual address, so
its result on the late port carries the physical doubleword and byte mask
of each half, from the two pages that the sequencer keeps and the access
address. A younger marked load becomes a squash candidate only when it
overlaps one of the halves, which covers a load marked between a half's L2
and its miss data. A load marked after a half that hit has read the L1D is
taken too, at the cost of a replay.

10. Flow control and reset
==========================

Back-pressure runs from the L1D write channel to the CSB output stage, then
to the SQ drain, then to the dispatch ready. Loads never block stores. Every
wait has a wake event that does not depend on a younger operation, and the
operation at the ROB head always makes progress.

Reset clears every queue, the owed bits, the predictor valid bits and the
LFST, the training state, the reservation and the counters. The L1D can still
answer requests made before the reset, so ``hw_lsu_csb`` keeps an online flop
that is low in reset and goes high in the cycle after ``l1d_idle_i`` is first
seen high. Until then no load request, write, prefetch or atomic is sent, and
every miss data transfer and write done response is dropped. A load that
reaches L3 while the L1D is offline parks with ``WAIT_MSHR`` and is replayed
when the flop sets. The CSB drops its entries at reset, so committed stores
not yet written are lost. It accepts stores from the first cycle after reset
and holds them until the L1D is online.

11. Budgets
===========

The design is built for the targets in the table below.

========================== ==================================================
Item                       Target
========================== ==================================================
Clock                      400 MHz (2,500 ps) at the ASAP7 slow corner
Issue port input delay     at most 30% of the cycle, the AGU fills the rest
                           of L0
Retire count input delay   at most 80% of the cycle (2,000 ps), a decode,
                           an add or a flop fills the rest
Replay request output      leaves by 70% of the cycle (1,750 ps)
L1D response input delay   at most 50% of the cycle, merge and format fill
                           the rest of L3
DTLB response input delay  at most 60% of the cycle, the translation check
                           and the address write fill the rest of L1 and S1
Deepest search             SQ search stage 2 over 48 entries (44-bit page
                           compare, priority select) in one cycle
Load hit, contained        4 cycles from issue to writeback
forward
Throughput                 2 loads, 2 store addresses, 2 store data,
                           4 dispatches, 2 store commits and 1 line write a
                           cycle, each sustained with no bubble
Violation report           2 cycles after the store address is written
CSB send select            oldest ready entry through the age matrix, from
                           flops, in one cycle and not behind the write
                           channel's ready
Sequential store stream    one line write per full line with a ready L1D
========================== ==================================================

12. Build status
================

Every feature of this specification is built. The split accesses of Section
9.6 are covered by the top-level tests ``crossing``, ``model_split_leave``,
``model_split_wait``, ``model_split_complete``, ``split_load_marks``, those
named ``split_*`` and ``order_split_*``, ``dr16_split_store_page``,
``dr26_split_store_one_free`` and ``dr27_split_load_no_l1d``. Among them are
page crossings, faults and DTLB misses of either page, a first page whose
DTLB entry was replaced and faults at the head, a flush between the halves,
an interrupt of the head while a half waits for pipe 0 and a split store
whose second half finds the CSB full.
