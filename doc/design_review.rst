.. =============================================================================
.. design_review.rst : architecture review findings and their fixes
.. =============================================================================

==================================
Headway-LSU Design Review Findings
==================================

The architecture plan was reviewed before design work began. The reviewers had
no part in the plan and were given only the requirements and the plan. They
worked concrete cases through it step by step, and each finding below is a
failing case that they could show. A second reading of the plan found the
cases DR-15 to DR-20. Every later change to the architecture is reviewed in
the same way and adds its rows here. The review of the change that lets the
CSB hold entries back and, in the RVWMO build, drain out of order found the
cases numbered from CSB-1 on. The review of the change that takes the ROB
ports off the S2 pick of the violation search, and in the RVTSO build picks
the four oldest LQ entries apart, found the cases numbered from S2-1 on. The
review of the RTL before release found the cases numbered from RR-1 on, and a
later reading of the released RTL the cases numbered from RL-1 on. The
review of the change that forms the S3 replay request for each outcome of the
two L3 load passes, and lets their took-data flags only select, found the
cases numbered from S3-1 on. A killed load reported as the violator, a killed
LQ candidate beside an older spared load in L2, L3 or L4 or in the LQ, and a
flush in S2 followed by a flush in S3 found no fault and are run by ``dv test
s2_flush_pick``. The RVTSO window with fewer than four valid entries, with a
retire count of four, with a candidate at the ROB head and across the LQ head
wrap found none apart from S2-1 and is run by ``dv test s2_inval_window``.
Head advance, retirement and a flush in one cycle, an entry freed in S2 and
allocated again in S3, a split load half in S3, miss data or a late result
killed in its cycle, an invalidation squash with a store violation in one
cycle, and two store pipes that match different loads were worked through the
rules only and found no fault. The review of the cap of three closed cycles
on each issue port, of the retire counts kept off the violation search and
of the head operation address taken from the LQ only at the ROB head found
no fault in the logic, so it adds no row, but it read the flush of a held
half against the logic only and missed two assertions that forbade it
(RL-4). The cases worked through were a split half
refused in two cycles in a row and then taken, a flush of the head operation
while its half is held and in the cycle in which the select takes it, the
oldest ready load sent to pipe 1 while pipe 0 is closed, the picks of the
select in any six cycles of full demand, and store replays after DTLB misses
beside a split store half, together with an RVTSO window slot that retires
in S2 or becomes the ROB head in S3, an entry retired in S2 and allocated
again across the LQ pointer wrap, a mark set in the retirement cycle, an L3
candidate killed in L4, and a split store, fault or atomic at the ROB head
behind a younger load or LR at the LQ head.

The findings, their fixes and the tests that cover them are listed in the
table below. Section numbers in the fix column without a document title are
those of the *Headway-LSU Microarchitecture Specification*.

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
       loads in L2. Section 7.1.
     - ``dv test corner_same_cycle_resolve``
   * - DR-2
     - A wake event between the L1 to L3 read and the L4 park was lost. Store
       data written in the load's L3, or a CSB entry freed after its L1, left
       the load parked for good at the ROB head.
     - High
     - Wake conditions other than pulses are levels, evaluated every cycle
       after the park. Pulses are carried in seen bits from L1 to L4. SQ
       waits also end when the store leaves. Section 8.
     - ``dv test dr2_wake_window``
   * - DR-3
     - An L1D request ID was reused while a response was owed. A killed
       load's miss data matched a load two allocations later in the same
       index, a load that replayed after a miss took the first and stale
       response, and after a reset old responses matched new loads.
     - High
     - A response-owed bit per LQ index blocks requests from that index until
       its miss data arrives. After reset nothing is sent and every response
       is dropped until the L1D is idle. Sections 4.4 and 10.
     - ``dv test dr3_stale_fill``, ``dv test model_owed_reuse``
   * - DR-4
     - A load waiting for miss data was outside the invalidation search. In
       RVTSO message passing the younger load's miss data waited behind the
       late port, its line was invalidated, the stale value was written back,
       and flag=1, data=0 was observed.
     - High
     - The invalidation search covers every search-finished entry, including
       loads waiting for miss data. A matching load that has not written back
       drops its data and replays. Section 9.2.
     - ``dv test model_inval_miss_wait``
   * - DR-5
     - The stores of one set were not ordered. A load waited for the younger
       store of its set, that store resolved early, and the older aliasing
       store resolved late and squashed the load on every instance, which
       training cannot change.
     - Medium (target 3)
     - Each store records its LFST predecessor and is set-resolved only after
       it. Section 6.3.
     - ``dv test dr5_set_order``
   * - DR-6
     - A flush compared the ROB ids of committed stores still in the SQ.
       Their retired ids had wrapped and looked younger than the flush point,
       and committed stores were killed.
     - High
     - Committed SQ entries are never compared with a flush. Section 7.3.
     - ``dv test dr6_committed_flush``
   * - DR-7
     - An AMO or SC at the ROB head was performed by the L1D, then an
       interrupt flushed the head. The result was lost and the refetched AMO
       was performed a second time.
     - High
     - The LSU raises head busy while an atomic may be performed, and the ROB
       never flushes the head while it is high (DR-15 gives its extent).
       Section 9.4.
     - ``dv test dr7_head_flush``
   * - DR-8
     - A split store's second half was seen by no search between its LQ
       search at the head and its CSB insert. A younger load issued in that
       window read the stale line.
     - High
     - A load that finds an older split store in the SQ waits until it leaves
       the SQ. Section 5.5.
     - ``dv test model_split_wait``
   * - DR-9
     - The dispatch ready is registered, so wrong-path slots presented in a
       flush cycle were allocated and survived the walk-back.
     - High
     - Slots presented in a flush cycle are not allocated. Section 3.1.
     - ``dv test dr9_dispatch_flush``
   * - DR-10
     - A stale LFST entry named an SQ index whose store had left, or had been
       killed in the cycle of the D1 write, so a load waited on a younger
       store and deadlocked.
     - High
     - A dependence counts only while the named entry is an older live store.
       Writes from killed or unallocated slots are dropped, and entries are
       cleared on set-resolve, leave and kill. Section 6.3.
     - ``dv test dr10_stale_lfst``
   * - DR-11
     - The L1D write channel stalls on a write miss and performs writes in
       order, so one write miss is outstanding at a time. An 8-byte
       sequential stream with a 12-cycle miss retires about 0.67 stores a
       cycle against target 2.
     - High (target 2)
     - Each store pipe sends a write-permission prefetch for its line in S2,
       so misses overlap while writes stay in order. Section 3.3.
     - ``dv test dr11_store_miss``
   * - DR-12
     - The rule that a load overlapping more than one CSB entry waits also
       blocked contained forwards, for example after RVTSO stores to x, y, x,
       or on an RVWMO line with one entry being written and one open.
     - Medium (target 4)
     - The CSB keeps allocation order, and the youngest overlapping entry
       forwards when it covers the load. Section 5.4.
     - ``dv test dr12_csb_youngest``
   * - DR-13
     - On the target 1 mix, stores to distinct lines need 0.95 line writes a
       cycle, 95% of the single write port. Any bubble between writes stalls
       dispatch.
     - Medium (target 1)
     - The CSB sends a write every cycle with no bubble between entries. The
       target's mix is unchanged. Section 3.4.
     - ``dv test dr13_line_writes``
   * - DR-14
     - A first training changes two SSIT entries, two cycles of a one-port
       RAM, but dispatch was held for one.
     - Low
     - Dispatch is held for each write cycle of a training. The read uses
       SSIT copies that dispatch leaves idle, and costs one more held cycle
       only when fewer than two are idle. Section 6.4.
     - ``dv test dr14_training_hold``
   * - DR-15
     - Head busy fell at the atomic's writeback, before it retired. An
       interrupt in between flushed the head and the AMO was performed twice.
       An invalidation squash could also replay an atomic already performed.
     - High
     - Head busy rises one cycle before the request is shown and falls when
       the operation retires. Performed atomics are outside the invalidation
       squash. Section 9.4.
     - ``dv test review_amo_retire``
   * - DR-16
     - A split store that crosses a page kept only one translated page, so
       its second half was written to the wrong page at the ROB head.
     - High
     - The virtual page is kept until the store reaches the ROB head, where
       the second page is translated. Section 9.6.
     - ``dv test dr16_split_store_page``, ``dv test split_across_page``
   * - DR-17
     - A DTLB refill pulse during the L1 to L3 window of an operation that
       missed was lost, and the operation waited for a pulse that never
       came.
     - High
     - Each pipe carries seen bits for the refill, free-MSHR and store
       address pulses to L4, and a seen pulse makes the entry ready at once.
       Section 8.2.
     - ``dv test review_refill_in_l2``
   * - DR-18
     - The load at the ROB head was dropped and replayed on every
       invalidation of its line, with no limit, so repeated invalidations
       stopped it for good.
     - High
     - The head load is exempt from the drop and replay and from the RVTSO
       squash, and it uses its outstanding miss data. Section 9.2.
     - ``dv test review_head_inval``
   * - DR-19
     - A CSB entry's line was invalidated before its write's done response,
       and a load forwarded the entry's stale bytes after the invalidation.
       A load in L2 at the invalidation was outside the search.
     - High
     - The L1D sends a write's done response at least one cycle before a later
       invalidation or eviction of its line (*Headway-LSU Interface
       Specification*, Section 4.4). Loads in L2 and L3 are checked by their
       pipe. Section 9.2.
     - ``dv test review_done_before_inval``
   * - DR-20
     - An SC with ``aq`` was not a barrier, so a younger load could read
       memory before the SC was performed.
     - High
     - An SC with ``aq`` is a barrier, and holds younger loads until its
       response, success or failure. Section 9.3.
     - ``dv test review_sc_aq``
   * - DR-21
     - The violation search squashed a load in L2 that parked in L3 for a
       reason found only there (store data not written, partial SQ or CSB
       overlap, MSHRs busy, a barrier), and an LR or split load parked for
       the ROB head. Each such squash cost a full flush, and when the parking
       load was the oldest match it also hid the next-oldest violator. A load
       in L2, L3 or L4 that forwarded from a store younger than the resolving
       store was squashed as well, because its forward was not yet recorded in
       its entry.
     - Medium (target 3)
     - LRs and split loads leave the search. The loads in L2 and L3 are kept
       apart from the LQ candidates until S3, where a pass that took no data
       or forwarded from a store no older than every store it matched is
       dropped before the oldest candidate is chosen. An entry in L4 is
       compared with the forward of its pass. Sections 7.1 and 7.2.
     - ``dv test squash_wait_data``, ``squash_partial``, ``squash_csb``,
       ``squash_mshr``, ``squash_barrier``, ``squash_lr``,
       ``squash_forward``, ``squash_random`` and
       ``lq/violation_parking_loads``
   * - DR-22
     - A load younger than a barrier sent its L1D request, which was then
       killed in L2. Held loads used L1D request slots, and a load replayed
       again and again behind a long fence kept doing so.
     - Low
     - The barrier compare is made in L0 and a held load sends no request.
       Section 9.3.
     - ``dv test barrier_requests``, ``dv test barrier_random``
   * - DR-23
     - The rule for when a DTLB request may be raised was not written down,
       so a request for a pipe slot that held no live operation could not be
       told from a correct one, at the ports or in the pipes.
     - Low
     - A request is raised only for an operation issued or replayed into L0
       or S0 in the cycle before and not killed by then. Each pipe asserts
       it (*Headway-LSU Interface Specification*, Section 4.1).
     - Pipe assertion ``a_tlb_request_live``, testbench check ``a_dtlb_live``
       under every test
   * - DR-24
     - The RVWMO marked-load check compared only the page offset and the byte
       mask, so a load of another page with the same offset squashed a marked
       load without need.
     - Low
     - The check compares the full physical doubleword address, like the
       store violation search in the same cycle. Section 9.2.
     - ``dv test lq/mark_other_page``
   * - DR-25
     - RVWMO: load A waits at the ROB head for miss data, and a younger load
       B of the same doubleword has written back. The line is invalidated in
       the cycle that A's miss data arrives. A keeps the new data as the head
       load, but B was marked only at the end of that cycle and missed the
       late-port compare, so B retired with the old value.
     - High
     - The late-port compare also takes the loads that the invalidation
       marks in the same cycle. Section 9.2.
     - ``dv test lq/inv_mark_late_result``
   * - CSB-1
     - RVWMO: a doubleword store is sent in entry E1, and a word store to the
       same line then allocates E2, which is also sent. The L1D performs E1
       and then E2 but returns the done of E2 first. E2 is freed, and a
       younger load of the doubleword forwards all eight bytes from E1, four
       of them stale.
     - High
     - The done responses of one line arrive in acceptance order (*Headway-LSU
       Interface Specification*, Section 4.4), and the CSB asserts it
       (``a_done_line_order``). Section 9.1.
     - assertion ``a_done_line_order`` in ``hw_lsu_csb``, ``dv test
       csb_two_entries``. The testbench L1D keeps this order, as the
       contract of both builds requires, so no test drives the assertion to
       fire.
   * - CSB-2
     - A sent entry stays valid after another hart takes and writes its
       line, so a younger load forwards the overwritten value (message
       passing, in which the reader has stored to the data location
       earlier).
     - High
     - Ruled out by the rule that a write's done response precedes any later
       invalidation of its line (*Headway-LSU Interface Specification*, Section
       4.4), as for DR-19.
     - ``dv test review_done_before_inval``
   * - CSB-3
     - An entry is selected in cycle 0 and loaded into the write output
       register. A committed store to its line merges into it in the same
       cycle, because only the entry being sent refused merges, and the
       store's bytes are never written.
     - High
     - An entry takes no store from the cycle in which it is selected until
       it is freed, and a store to its line allocates a new entry. Section 3.4.
     - assertion ``a_merge_sent`` in ``hw_lsu_csb``, ``dv test
       csb_select_merge``
   * - CSB-4
     - An entry is allocated in cycle *A* behind 15 older unsent entries,
       with a ready L1D. Its age condition "allocated 64 cycles ago" first
       holds in *A* + 64 and sets the ready flag at the end of that cycle,
       so the specification allows acceptance in *A* + 81. The RTL makes the
       entry ready in *A* + 64 and the bound is *A* + 80.
     - Low
     - The condition is given as the age count, which reaches 63 in cycle
       *A* + 63, so the table, the derivation and the RTL agree on ready
       from *A* + 64. Section 9.1.
     - assertion ``a_visibility`` in ``hw_lsu_csb``
   * - CSB-5
     - Both builds: the done of entry E arrives in cycle *t*, and a load
       whose L1 is in *t* matches E and parks with ``WAIT_CSB`` on it at the
       end of L4 (*t* + 3). With a reuse delay of two cycles a store
       allocates E again in *t* + 3. The load's first wake check in *t* + 4
       sees E valid and waits on the new entry, and its ``load_wait_i`` bit
       ends that entry's hold-back early.
     - Low
     - A freed CSB entry is kept out of the free vector for four cycles.
       Three cycles clear the wake check, but the registered wait bit is
       still high in *t* + 5. Section 4.5.
     - Not covered by a test. The assertion ``a_wait_fresh`` in
       ``hw_lsu_csb`` checks under every test that no wait bit is seen in the
       first cycle of a new entry, but the cover point
       ``c_csb5_reuse_with_waiter`` of the testbench is hit by no test.
   * - CSB-6
     - The visibility bound was stated only for a write channel that never
       stalls, and the assertion dropped an entry from the check after any
       stall. No run with back-pressure checked a bound, and acceptance by
       the L1D was taken for visibility, which the RVWMO contract does not
       give.
     - Low
     - The write of an entry allocated in cycle *A* is accepted by cycle *A* +
       80 plus the cycles from *A* on in which the write channel stalls or the
       L1D is offline. The time from acceptance to the done response is bounded
       only by the L1D. ``a_visibility`` counts those cycles per entry.
       *Headway-LSU Interface Specification*, Section 4.4, and Section 9.1.
     - assertion ``a_visibility`` in ``hw_lsu_csb``
   * - CSB-7
     - RVTSO: the interface allowed a store to merge into the youngest entry
       in the cycle in which that entry is selected, the merge that CSB-3
       showed to lose a store. Its CSB rules used "unsent" and "ready"
       without a definition and differed from the microarchitecture's, and
       the concurrent-event table had no row for the new meeting points.
     - Low
     - The merge rule, with "unsent" and a reference for "ready", is stated
       once in the *Headway-LSU Interface Specification*, Section 8.2,
       and the merge rows are dropped from Section 9.1. The
       concurrent-event table has rows for a store meeting its line's entry
       in the selection cycle and for two stores of one cycle to one line.
     - assertion ``a_merge_sent`` in ``hw_lsu_csb``, ``dv test
       model_merge_write_stage`` and ``dv test csb_select_merge``
   * - DR-26
     - The CSB accepted the first insert of a committed split store and
       refused the second. The SQ offered both again, so the first half was
       written twice, and a store of another hart to those bytes between the
       two writes was lost.
     - High
     - The SQ records that the first half was taken and then offers the
       second half alone. Section 9.6.
     - ``dv test dr26_split_store_one_free``
   * - DR-27
     - A split load at the ROB head read its first half, and the second page
       then faulted. The first half had already reached the L1D.
     - Medium
     - The second half is sent first, and the first half reads the L1D only
       after every page of the load has translated at the head without a
       fault. The second half translates the page of a load that lies in one
       page, and the probe of DR-28 translates the first page of a load that
       crosses a page. Section 9.6.
     - ``dv test dr27_split_load_no_l1d``, ``dv test split_fault_second_page``
   * - DR-28
     - A split load that crosses a page was at the ROB head when the DTLB
       entry of its first page had been replaced, and the new walk faulted.
       The second half, sent first, had already read the L1D.
     - Medium
     - A split load that crosses a page sends a probe of its first page
       with an empty byte mask, which reads nothing, before its second half.
       Its first half then carries the physical page and makes no DTLB
       lookup. A split store translates its first part before its second,
       and a second part in another line sends its own write prefetch.
       Section 9.6.
     - ``dv test order_split_load_first_page``, ``dv test
       order_split_store_first_page`` and ``dv test
       order_split_store_second_page``
   * - DR-29
     - A load or store that crosses a doubleword inside one page faulted at
       the ROB head in its second half, sent first, and reported the next
       doubleword as ``tval``, although its first byte lies in the same page.
     - Low
     - A fault names the next doubleword only when the second part lies in
       the next page. Section 9.6.
     - ``dv test order_split_load_same_page`` and ``dv test
       order_split_store_same_page``
   * - DR-30
     - An LR or AMO of a word dispatched with the zero-extend bit set
       returned its result zero-extended, although the bit is defined for
       loads only.
     - Low
     - The ordering unit uses the bit for split loads only. Section 9.4.
     - ``dv test order_atomic_unsigned``
   * - DR-31
     - RVWMO: split load S waits behind a head miss, and a younger load Y of
       the doubleword of S's second half has written back. Another hart writes
       that doubleword, and the invalidation marks Y. S then reads the new
       bytes at the ROB head, but its halves were never compared with the
       marked loads, so Y retired with the old value.
     - High
     - Each half of a split load is compared with the marked loads in L2 on
       its physical doubleword and byte mask, using the compare of pipe 0.
       The late-port result of a split load makes every younger marked load
       a squash candidate. Sections 9.2 and 9.6.
     - ``dv test split_load_marks``
   * - S2-1
     - RVTSO: the line of written-back loads X and Y is invalidated in
       cycle *T*, in which the ROB head, an older operation, retires. X is
       neither at the ROB head nor retiring in *T*, so S2 picks it. In
       *T* + 1 the ROB, whose retire count was decided before the request
       could be seen, retires X while ``replay_valid_o`` names it. The
       request is lost, and Y, which read its value ahead of an older load
       M that has not executed, is never reported. M then reads a flag
       written after the invalidated data and Y keeps the old data.
     - Medium
     - The interface rule that the ROB flushes a named load before it retires
       it can only be met by a path from ``replay_valid_o`` into
       ``ld_retire_cnt_i`` in the same cycle. The *Headway-LSU Interface
       Specification*, Section 3.6, now states that a load named in a cycle is
       not counted by ``ld_retire_cnt_i`` of that cycle. The testbench ROB cuts
       its retire counts in the request cycle at the named load and reports a
       request for a load that is not in flight. The protocol checker asserts
       that no load is retired in the cycle in which it is named. The flush that
       follows a request is bounded by S2-3. No RTL change.
     - ``dv test s2_inval_window``, whose write cases name X in the cycle in
       which the ROB would retire it and check that the ROB holds X, that
       the flush from X kills M and Y, and that M and Y retire with the new
       values in RVTSO
   * - S2-2
     - The table of inputs shown to S2 without their kill omits the split
       load half of pipe 0 (``l2_half_o``), which enters the marked-load
       compare. A design that keeps the L2 kill on it, as the pipe does
       elsewhere, puts the flush port back on the 64-entry pick that the
       change takes it off. Either choice is correct in function, because
       a split load runs at the ROB head, so a flush that kills its half
       kills every candidate.
     - Low
     - The row for the split load half in L2 of pipe 0, shown before the kill
       of L2, is added to the table of S2 inputs in Section 7.1. Documentation
       only, with no RTL change.
     - ``dv test split_load_marks``
   * - RR-1
     - The core resets while the L1D still owes the response of an accepted
       AMO. The response arrives after the reset, with ``l1d_idle_i`` low
       until then, as Sections 4.2 and 6 of the *Headway-LSU Interface
       Specification* allow. The ordering unit drops it correctly, but its
       assertion that every atomic response is taken was not gated by the
       L1D being online, as those of the CSB and the LQ are, so a legal run
       failed.
     - Low
     - The assertion takes only responses that arrive while the L1D is
       online. No change to the logic.
     - ``dv test reset_atomic_owed``, which resets twice while an AMO
       response is owed and then runs atomics after each reset
   * - RR-2
     - An SC whose reservation is lost in its arm cycle fails locally and
       sends no request, but head busy stayed high until the SC retired.
       The ROB could not take an interrupt on an SC that would never reach
       the L1D, and a flush of the head in the writeback state would have
       left head busy set. The comment of that state said that no operation
       there had raised head busy.
     - Low
     - The rule of the *Headway-LSU Interface Specification*, Section 3.6,
       ties head busy to an atomic that has been or may be performed, so
       head busy falls in the cycle after the local failure, and a flush in
       the writeback state clears it. Section 3.6 now states this case.
       Section 9.4.
     - ``dv test sc_inval_at_send``, which now checks that head busy falls
       in the cycle after the arm cycle of an SC that sent no request
   * - RR-3
     - A load behind an incomplete FENCE R,R still ran its SQ search in L1
       and L2. The search found its predicted store unresolved and set the
       dependence-wait record, while L3 parked the load with
       ``WAIT_BARRIER``. Its replay after the fence then counted a false
       wait although the load never waited with reason 1, so
       ``CNT_FALSE_WAITS`` counted too many.
     - Low
     - The load pipe shows a load held by the barrier to the search without
       its predicted store, so the record is set only by a pass that parks
       with ``WAIT_DEP``. Section 6.6.
     - ``dv test false_wait_barrier``, and ``dv test target3_store_sets``
       for the target figures
   * - RR-4
     - ``CNT_LOADS`` counted every pipe writeback, including that of a load
       killed by the flush of its own L4 cycle, which ``CNT_FORWARDS`` left
       out. ``CNT_MISSES`` took the L4 valid, which is low for the halves of
       a load that crosses a doubleword, so their misses were never counted.
     - Low
     - The *Headway-LSU Interface Specification*, Section 5, now states that
       a writeback or late-port result killed by the flush of its own cycle
       is not counted, and that the misses of the parts of a crossing load
       are. Both counters follow it.
     - ``dv test counters_flush_split``
   * - RR-5
     - The behavioural model of the SSIT RAM kept its last read data through
       idle and write cycles, while the ASAP7 macro drives unknown data in
       every cycle that does not follow a read. A use of stale SSIT data
       would have passed every simulation.
     - Medium
     - In simulation only, the model drives unknown data in every cycle that
       does not follow a read. Verilator turns it into one random value for
       the whole run (``--x-assign unique``). The synthesis and proof builds
       elaborate the model as before.
     - ``dv test target3_store_sets``, ``dv test predictor_modes``, ``dv
       test random_mix`` and the other store-set tests
   * - RR-6
     - The retire count ports had literal widths instead of widths derived
       from the retire limits of the package, and the top level had no
       assertions.
     - Low
     - The ports take their widths from ``LD_RETIRE_CNT_W`` and
       ``ST_RETIRE_CNT_W``. The top level asserts that a head completion
       names the ROB head (Section 3.5), that no L1D request of any kind is
       sent before the L1D is online (Section 6) and that miss data is not
       accepted while the ordering unit holds a late-port result
       (Section 4.3), all of the *Headway-LSU Interface Specification*.
     - Every top-level test
   * - S2-3
     - The interface gave no bound on the flush that follows a replay
       request. A ROB that delays it keeps the named load and every younger
       operation in flight, so no bound from dispatch to retirement can be
       stated, and a late flush is caught only by the hang check of the
       testbench ROB.
     - Low
     - The *Headway-LSU Interface Specification*, Section 3.6, states that the ROB
       flushes from a named load within *F* = 8 cycles of the request,
       unless an older flush kills the load first, and the progress bound
       section lists *F* with the other environment bounds. The protocol
       checker asserts it (``a_replay_flush_bound``). The testbench ROB
       flushes one to three cycles after a request by default, and a flush
       of the ROB head that ``head_busy_o`` would hold back no longer
       delays the flush of a younger named load, which
       ``review_amo_retire`` showed on RVWMO. The two tests that hold each
       flush until the load has written back waive the assertion and print
       why, and ``dr14_training_hold`` flushes exactly at the bound. No RTL
       change.
     - Every ``dv test`` of the top-level and litmus testbenches except
       ``squash_random`` and ``squash_cross_page``
   * - S2-4
     - RVWMO: a marked load named in the cycle in which the ROB would
       retire it was reached by no test, so the rule of S2-1 was run on
       RVTSO only.
     - Low
     - ``replay_retire_window`` runs it with an LR result and with miss
       data of an older load X on the marked doubleword. The request comes
       in the cycle in which X writes back on the late port, one cycle
       after the compare, so a ROB that retires an operation from the
       cycle after its writeback never means to retire the marked load in
       the request cycle. The test failed on RVWMO with the case not
       exercised until S2-6. The flush from the named load, the
       replay of the younger loads and their new values are checked and
       pass. On RVTSO the same test names the load through the
       invalidation squash and passes. No RTL change.
     - ``dv test replay_retire_window``
   * - S2-5
     - The assertion ``a_named_not_retired`` had never been seen to fail,
       so a checker that could not fire would have passed every test.
     - Low
     - The testbench setting ``retire_named`` of ``tb_cfg`` makes the
       testbench ROB retire the named load in the request cycle. A test
       that names one checker assertion as expected counts its failures
       instead of failing, and fails at its end unless that assertion
       fired. No other test names one. The test ran on RVTSO only until
       S2-6 made the RVWMO case reachable.
     - ``dv test replay_retire_broken``
   * - S2-6
     - RVWMO: the interface did not say whether the ROB may count a
       writeback or completion in the cycle in which it is shown. The
       testbench ROB counted it from the next cycle, so the marked load of
       S2-4 was never named in a cycle in which the ROB meant to retire it.
       A ROB that retires every kind in its own cycle breaks the LQ, which
       marks an entry finished one cycle after a pipe-port writeback, an
       ordering unit result or a head completion (``a_retire_undone``).
     - Low
     - The *Headway-LSU Interface Specification*, Section 3.6, now allows a
       store to retire in the cycle of its completion and a load that does
       not cross a doubleword in the cycle of its miss data on the late
       port, and counts every other writeback or completion from the next
       cycle. The testbench setting ``retire_at_completion`` of ``tb_cfg``
       lets the testbench ROB plan such operations before they complete.
       Its retire counts are cut combinationally at the first planned
       operation that shows no completion and at a named load. The SQ proof
       harness assumes the wider rule. No RTL change.
     - ``dv test replay_retire_window`` and ``replay_retire_broken`` on
       RVWMO, and the random and litmus tests run with
       ``+RETIRE_AT_COMPLETION``
   * - S3-1
     - No test reached the cases that the four prepared requests add. Two
       L2 candidates with different took-data flags in one S3 cycle, and an
       L2 or L3 candidate that wins because an older L2 candidate took no
       data, were counted on RVWMO with a copy of the RTL that counts them.
       They occurred in none of ``lq/violation_oldest``,
       ``lq/violation_in_flight``, ``lq/violation_parking_loads``,
       ``lq/random_traffic``, ``lq/random_flush``, ``squash_random``,
       ``squash_forward``, ``random_mix``, ``corner_same_cycle_resolve``
       and ``target3_store_sets``. Only the LQ candidate was seen to win
       past a dropped L2 candidate, once, in ``lq/violation_parking_loads``.
     - Low
     - The LQ unit test ``lq/violation_select`` sends loads through L2 and L3
       of both pipes beside a written-back load, all matching one store in
       the same cycle, with hits, misses, refusals and data waits in the L2
       passes. Each of the five candidates wins in at least one case, every
       select value is used, and a flush in S2 or S3 kills an L2 candidate
       in four cases. It passes on both builds. No RTL change.
     - ``dv test lq/violation_select``
   * - S3-2
     - The load pipe assertion ``a_take_live`` compares ``l3_take_o.valid``
       with ``l3_result.valid``, which are the same expression, so it can
       never fail. The split of the flag is checked by ``a_take_outcome``
       alone, which fails in ``model_inval_l4`` when the invalidation term
       is left out of ``take_rsp``.
     - Low
     - ``a_take_live`` is removed.
     - ``dv test model_inval_l4`` for ``a_take_outcome``
   * - S3-3
     - Term A of the took-data table in Section 3.2 held when one of rules 1
       to 6 gives done or ``WAIT_MISS``. Read as written, a load younger
       than the barrier whose forwarding result is ``FWD_DATA`` meets rule
       6, while the pipe takes rule 4 first and parks it with
       ``WAIT_BARRIER`` with ``take`` low. Rules 1 to 5 never give done or
       ``WAIT_MISS``, because the forwarding unit has no ``WAIT_MISS``
       reason, so the ``WAIT_MISS`` compare in ``take`` is never true.
     - Low
     - Row A now reads that rule 6 chooses the outcome, and ``take`` no
       longer compares the reason with ``WAIT_MISS``. Section 3.2.
     - ``dv test squash_random``, ``dv test model_inval_l4``
   * - S3-4
     - Section 3.2 said that an invalidation counts against a pass when it
       matches in L2 or L3 and the load is not at the ROB head, without
       naming the cycle of the head compare. A load in L2 whose line is
       invalidated while the older operation at the ROB head retires is the
       head in L3. The pipe compares the head in L3 only (``l3_at_head``),
       so the pass keeps its data, while the sentence can be read to drop
       it.
     - Low
     - The sentence now names the load's L3 cycle for the head compare.
       Section 3.2.
     - None, wording only
   * - S3-5
     - ``keep`` and ``win`` of the violation search are now read only by
       assertions and cover points, yet they are formed beside the request
       logic outside the ``ifndef SYNTHESIS`` block, unlike the other
       assertion helpers of the module and ``l3_took`` of the load pipe.
     - Low
     - Both are declared and selected from ``keep_by`` and ``win_by`` in
       the ``ifndef SYNTHESIS`` block of the assertions.
     - None, style only
   * - RL-1
     - A store that crosses a doubleword at the ROB head, with a younger LR
       at the LQ head (SD to 0x...105, LR.W, LBU of 0x...10C in one group).
       The ordering unit took the byte offset and line of the head
       operation from the LQ head whenever it held an LR, so the halves
       were searched with masks 0xF0 and 0x0F instead of 0xE0 and 0x1F, the
       LBU kept the old byte in RVWMO, an LR at byte 0 gave an empty mask
       (``a_store_probe``), and a fault of the first half reported a wrong
       ``tval``. A free LQ head entry whose op field read as LR did the
       same.
     - High
     - The offset, line, virtual doubleword, zero-extend flag and atomic
       address come from the LQ head only when it is at the ROB head and is
       a load or LR. Section 9.4.
     - ``dv test order_split_store_lr``, ``dv test split_store_refault_both``
   * - RL-2
     - Younger loads that an invalidation every third or fifth cycle keeps
       returning to the ready state fill both load pipes in nearly every
       cycle. The replay select lowered the issue ready of every pipe it
       filled without limit, so the oldest load, still in the scheduler,
       never issued and the ROB head stopped.
     - High
     - Each load and store issue port is low in at most three consecutive
       cycles, both load pipes are never closed together, and a split half
       is held until pipe 0 may take it. *Headway-LSU Interface
       Specification*, Sections 3.2, 3.3 and 9.5.1, and Section 8.3.
     - ``dv test issue_starve_hits``, ``dv test issue_starve_misses``,
       ``a_issue_open`` in every top-level test, ``make formal`` (lq_bound,
       lq_pipe)
   * - RL-3
     - The ROB forms its retire counts from the replay request of the same
       cycle, which is decided from the L1D response of that cycle, but the
       SDC gave the retire counts an arrival of 500 ps and the request a
       leave time of 2,000 ps. The loop through the LQ retire decode, head
       pointer, invalidation mask and RVTSO window was timed as if the
       counts came early.
     - Medium
     - The cycle is shared in the *Headway-LSU Interface Specification*,
       Section 3.6 (request by 1,750 ps, counts at 2,000 ps), and the SDC
       times both. The RVTSO window slots take the retire count from a flop
       in S3, and the invalidation hit no longer reads the retire mask.
       Sections 3.4 and 9.2.
     - ``make pnr`` (retire count paths +70.8 ps after global routing, the
       replay request fails, README Known issues, item 3)
   * - RL-4
     - An 8-byte load that crosses a doubleword waits at the ROB head while
       younger loads, replayed after invalidations every third cycle, fill
       both load pipes. Its first-half request is refused in one cycle and
       the ROB flushes from it in the next, with ``head_busy_o`` low. The
       hold assertions of the split sequencer passed ``valid && !kill_i``
       as the valid of the handshake macro, which repeats it in the
       consequent, so they demanded no kill in the cycle after a refusal
       and stopped the simulation. The ports were right.
     - Low
     - The handshake macro takes a drop condition that ends the obligation
       in its own cycle, and both assertions pass the kill there. The
       synthesized logic is unchanged.
     - ``dv test split_head_flush_wait``, ``dv test
       split_head_flush_wait_store``
   * - RL-5
     - A register write shown in the last reset cycle. The register block's
       assertion and the protocol checker compared the response valid with
       the past request valid alone, so both fired in the first cycle after
       the release, although the request is not taken in reset
       (*Headway-LSU Interface Specification*, Section 6) and no response
       followed.
     - Low
     - Both compare with the past request valid and the past reset level.
       The synthesized logic is unchanged.
     - ``dv test reg_request_in_reset``
   * - RL-6
     - A load or store issue offer killed by a flush is kept on its closed
       port in the flush cycle and dropped in the next, as Section 3.1 of
       the *Headway-LSU Interface Specification* allows. The protocol
       checker demanded the offer in the next cycle. The LSU took no killed
       issue.
     - Low
     - The checker's trigger leaves out a cycle with a flush request, as
       its dispatch check already did. The scheduler model can keep killed
       offers on the ports in the flush cycle.
     - ``dv test issue_in_flush``
   * - RL-7
     - The half fields of a pipe 1 replay are always zero, because split
       halves run in pipe 0 alone. Kept as a unit in synthesis, each pipe 1
       held the logic behind them, and the flow tied it to one tie cell per
       unit port, which drove 42 to 96 pins at up to 773 ps of slew.
     - Medium
     - Every pipe but pipe 0 drops the half fields (``TakesHalves``), and
       ``a_half_taken`` checks that no half reaches it. Section 9.6.
     - ``make pnr`` (no pin over the slew limit after global routing on
       either build), ``a_half_taken`` in every top-level test
   * - RL-8
     - ABC maps each kept unit as if all its inputs arrived at once, so the
       four-way select of the replay request by the L1D response flags was
       built as a chain of five gates with the flags near its start.
     - Medium
     - The requests are arranged by the response flags, and the select is
       an ``hw_onehot_mux`` instance that synthesis keeps as a module.
       Section 7.2.
     - ``make pnr`` (the RVTSO replay request meets its budget after global
       routing, README Known issues, item 3)
