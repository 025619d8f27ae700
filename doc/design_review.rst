.. =============================================================================
.. design_review.rst : architecture review findings and their fixes
.. =============================================================================

==================================
Headway-LSU Design Review Findings
==================================

The architecture plan was reviewed before design work began. The reviewers
had no part in the plan and were given only the requirements and the plan.
They worked concrete cases through it step by step, and each finding below is
a failing case that they could show. A second reading of the plan found the
cases DR-15 to DR-20. Every later change to the architecture is reviewed in
the same way and adds its rows here.

The findings, their fixes and the tests that cover them are listed in the
table below. Sections named in the fix column are those of the *Headway-LSU
Microarchitecture Specification*.

.. list-table:: Design review findings
   :header-rows: 1
   :widths: 7 38 10 30 15

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - The store violation search matched only loads that had taken data. A
       load in L3 or L4, or one waiting for miss data, when an older store's
       address resolved was missed and retired with a stale value.
     - High
     - The search covers every LQ entry whose search has finished, and the
       loads in L2. Section "Violations and recovery".
     - ``dv test corner_same_cycle_resolve``
   * - DR-2
     - A wake event between the L1 to L3 read and the L4 park was lost. Store
       data written in the load's L3, or a CSB entry freed after its L1, left
       the load parked for good at the ROB head.
     - High
     - Wake conditions other than pulses are levels, evaluated every cycle
       after the park. Pulses are carried in seen bits from L1 to L4. SQ
       waits also end when the store leaves. Section "Waits and replays".
     - ``dv test dr2_wake_window``
   * - DR-3
     - An L1D request ID was reused while a response was owed. A killed
       load's miss data matched a load two allocations later in the same
       index, a load that replayed after a miss took the first and stale
       response, and after a reset old responses matched new loads.
     - High
     - A response-owed bit per LQ index blocks requests from that index until
       its miss data arrives. After reset nothing is sent and every response
       is dropped until the L1D is idle. Sections "Storage" and "Flow control
       and reset".
     - ``dv test dr3_stale_fill``, ``dv test model_owed_reuse``
   * - DR-4
     - A load waiting for miss data was outside the invalidation search. In
       RVTSO message passing the younger load's miss data waited behind the
       late port, its line was invalidated, the stale value was written back,
       and flag=1, data=0 was observed.
     - High
     - The invalidation search covers every search-finished entry, including
       loads waiting for miss data. A matching load that has not written back
       drops its data and replays. Section "Memory order".
     - ``dv test model_inval_miss_wait``
   * - DR-5
     - The stores of one set were not ordered. A load waited for the younger
       store of its set, that store resolved early, and the older aliasing
       store resolved late and squashed the load on every instance, which
       training cannot change.
     - Medium (target 3)
     - Each store records its LFST predecessor and is set-resolved only after
       it. Section "Store-set prediction".
     - ``dv test dr5_set_order``
   * - DR-6
     - A flush compared the ROB ids of committed stores still in the SQ.
       Their retired ids had wrapped and looked younger than the flush point,
       and committed stores were killed.
     - High
     - Committed SQ entries are never compared with a flush. Section
       "Violations and recovery".
     - ``dv test dr6_committed_flush``
   * - DR-7
     - An AMO or SC at the ROB head was performed by the L1D, then an
       interrupt flushed the head. The result was lost and the refetched AMO
       was performed a second time.
     - High
     - The LSU raises head busy while an atomic may be performed, and the ROB
       never flushes the head while it is high (DR-15 gives its extent).
       Section "Memory order".
     - ``dv test dr7_head_flush``
   * - DR-8
     - A split store's second half was seen by no search between its LQ
       search at the head and its CSB insert. A younger load issued in that
       window read the stale line.
     - High
     - A load that finds an older split store in the SQ waits until it leaves
       the SQ. Section "Disambiguation and forwarding".
     - ``dv test model_split_wait``
   * - DR-9
     - The dispatch ready is registered, so wrong-path slots presented in a
       flush cycle were allocated and survived the walk-back.
     - High
     - Slots presented in a flush cycle are not allocated. Section
       "Pipelines".
     - ``dv test dr9_dispatch_flush``
   * - DR-10
     - A stale LFST entry named an SQ index whose store had left, or had been
       killed in the cycle of the D1 write, so a load waited on a younger
       store and deadlocked.
     - High
     - A dependence counts only while the named entry is an older live store.
       Writes from killed or unallocated slots are dropped, and entries are
       cleared on set-resolve, leave and kill. Section "Store-set prediction".
     - ``dv test dr10_stale_lfst``
   * - DR-11
     - The L1D write channel stalls on a write miss and performs writes in
       order, so one write miss is outstanding at a time. An 8-byte
       sequential stream with a 12-cycle miss retires about 0.67 stores a
       cycle against target 2.
     - High (target 2)
     - Each store pipe sends a write-permission prefetch for its line in S2,
       so misses overlap while writes stay in order. Section "Pipelines".
     - ``dv test dr11_store_miss``
   * - DR-12
     - The rule that a load overlapping more than one CSB entry waits also
       blocked contained forwards, for example after RVTSO stores to x, y, x,
       or on an RVWMO line with one entry being written and one open.
     - Medium (target 4)
     - The CSB keeps allocation order, and the youngest overlapping entry
       forwards when it covers the load. Section "Disambiguation and
       forwarding".
     - ``dv test dr12_csb_youngest``
   * - DR-13
     - On the target 1 mix, stores to distinct lines need 0.95 line writes a
       cycle, 95% of the single write port. Any bubble between writes stalls
       dispatch.
     - Medium (target 1)
     - The CSB sends a write every cycle with no bubble between entries. The
       target's mix is unchanged. Section "Pipelines".
     - ``dv test dr13_line_writes``
   * - DR-14
     - A first training changes two SSIT entries, two cycles of a one-port
       RAM, but dispatch was held for one.
     - Low
     - Dispatch is held for each write cycle of a training. The read uses
       SSIT copies that dispatch leaves idle, and costs one more held cycle
       only when fewer than two are idle. Section "Store-set prediction".
     - ``dv test dr14_training_hold``
   * - DR-15
     - Head busy fell at the atomic's writeback, before it retired. An
       interrupt in between flushed the head and the AMO was performed twice.
       An invalidation squash could also replay an atomic already performed.
     - High
     - Head busy rises one cycle before the request is shown and falls when
       the operation retires. Performed atomics are outside the invalidation
       squash. Section "Memory order".
     - ``dv test review_amo_retire``
   * - DR-16
     - A split store that crosses a page kept only one translated page, so
       its second half was written to the wrong page at the ROB head.
     - High
     - The virtual page is kept until the store reaches the ROB head, where
       the second page is translated. Section "Memory order".
     - Not yet covered (split store across a page)
   * - DR-17
     - A DTLB refill pulse during the L1 to L3 window of an operation that
       missed was lost, and the operation waited for a pulse that never
       came.
     - High
     - Each pipe carries seen bits for the refill, free-MSHR and store
       address pulses to L4, and a seen pulse makes the entry ready at once.
       Section "Waits and replays".
     - ``dv test review_refill_in_l2``
   * - DR-18
     - The load at the ROB head was dropped and replayed on every
       invalidation of its line, with no limit, so repeated invalidations
       stopped it for good.
     - High
     - The head load is exempt from the drop and replay and from the RVTSO
       squash, and it uses its outstanding miss data. Section "Memory order".
     - ``dv test review_head_inval``
   * - DR-19
     - A CSB entry's line was invalidated before its write's done response,
       and a load forwarded the entry's stale bytes after the invalidation.
       A load in L2 at the invalidation was outside the search.
     - High
     - The L1D sends a write's done response at least one cycle before a
       later invalidation or eviction of its line (*Interface
       Specification*, section "L1D writes"). Loads in L2 and L3 are checked
       by their pipe. Section "Memory order".
     - ``dv test review_done_before_inval``
   * - DR-20
     - An SC with ``aq`` was not a barrier, so a younger load could read
       memory before the SC was performed.
     - High
     - An SC with ``aq`` is a barrier, and holds younger loads until its
       response, success or failure. Section "Memory order".
     - ``dv test review_sc_aq``
   * - DR-21
     - The violation search squashed a load in L2 that parked in L3 for a
       reason found only there (store data not written, partial SQ or CSB
       overlap, MSHRs busy, a barrier), and an LR or split load parked for
       the ROB head. Each such squash cost a full flush, and when the parking
       load was the oldest match it also hid the next-oldest violator.
     - Medium (target 3)
     - LRs and split loads leave the search. The loads in L2 and L3 are kept
       apart from the LQ candidates until S3, where a pass that took no data
       is dropped before the oldest candidate is chosen. Section "Violations
       and recovery".
     - Not yet covered (directed test per park reason, squash count against
       the reference model)
   * - DR-22
     - A load younger than a barrier sent its L1D request, which was then
       killed in L2. Held loads used L1D request slots, and a load replayed
       again and again behind a long fence kept doing so.
     - Low
     - The barrier compare is made in L0 and a held load sends no request.
       Section "Memory order".
     - Not yet covered (count of killed requests while a barrier is active)
   * - DR-23
     - The rule for when a DTLB request may be raised was not written down,
       so a request for a pipe slot that held no live operation could not be
       told from a correct one, at the ports or in the pipes.
     - Low
     - A request is raised only for an operation issued or replayed into L0
       or S0 in the cycle before and not killed by then. Each pipe asserts
       it (*Interface Specification*, section "DTLB").
     - Pipe assertion ``a_tlb_request_live``
   * - DR-24
     - The RVWMO marked-load check compared only the page offset and the byte
       mask, so a load of another page with the same offset squashed a marked
       load without need.
     - Low
     - The check compares the full physical doubleword address, like the
       store violation search in the same cycle. Section "Memory order".
     - Not yet covered (marked load and an older load of another page)
   * - DR-25
     - The CSB accepted the first insert of a committed split store and
       refused the second. The SQ offered both again, so the first half was
       written twice, and a store of another hart to those bytes between the
       two writes was lost.
     - High
     - The SQ records that the first half was taken and then offers the
       second half alone. Section "Memory order".
     - Not yet covered (split store drain with one free CSB entry)
   * - DR-26
     - A split load at the ROB head read its first half, and the second page
       then faulted. The first half had already reached the L1D.
     - Medium
     - The second half is sent first. The first page was translated without
       a fault by the load's first pass. Section "Memory order".
     - Not yet covered (split load with a faulting second page)
