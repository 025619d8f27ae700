.. =============================================================================
.. model.rst : Headway-LSU Murphi message and pipeline models
.. =============================================================================

============================
Headway-LSU Protocol Models
============================

The ordering and replay rules of the LSU are model-checked in Murphi before
their RTL is trusted. Two models are kept in ``model/``, both at the smallest
size at which requests collide. The message model (``hw_lsu_msg.m``) runs two
harts against a coherent L1D and checks the memory order that each build
promises. The pipeline model (``hw_lsu_pipe.m``) runs one hart cycle by cycle
through the load pipe, the store address pipe and the three queues, and checks
that the searches, waits and replays never lose a store, an entry or a wake
event. Both are checked with rumur, and ``make model`` runs them outside CI.

1. Message model
----------------

1.1 Structure
~~~~~~~~~~~~~

Each hart has an LSU with its ROB head, its store queue, a four-entry
committed store buffer and a reservation, and a private L1D that holds a copy
of either line and a queue of accepted writes. Memory is one word per line,
and every store writes a value that names the store, so each load result says
which write it read. The build is chosen by the constant ``BUILD_TSO``. The
model sends the messages in the table below. A message that its receiver does
not expect stops the run with an assertion.

.. list-table:: Messages of the message model
   :header-rows: 1

   * - Message
     - From, to
     - Expected when
   * - Load request, hit data
     - LSU, L1D, LSU
     - Load issued and not forwarded
   * - Miss, miss data
     - L1D, LSU
     - The index owes a response (one outstanding request per ID)
   * - CSB write
     - LSU, L1D
     - No write with the entry's ID is outstanding, and no older store of the line (RVWMO) or of any line (RVTSO) is still unsent
   * - Done
     - L1D, LSU
     - The entry is sent, and no older entry of its line is valid
   * - LR or SC request, response
     - LSU, L1D, LSU
     - The operation is at the ROB head and was sent
   * - Invalidation or eviction
     - L1D, LSU
     - Always

The CSB follows the merge and send rules of the two builds. A store merges
into the unsent entry of its line in RVWMO and into the youngest entry, if it
is unsent and of its line, in RVTSO, and otherwise allocates an entry. A new
entry is held back until a release rule makes it ready. That rule can fire in
any state, and it stands for the idle, age, full-mask, load-wait and drain
conditions of the hold-back, whose counters would multiply the states. The
conditions that follow from the queue alone are exact. An allocation makes
every older entry ready in RVTSO, and every entry is ready once fewer than
two are free. The send candidate is the oldest ready entry in RVWMO, passing older
entries that are held back, and the oldest unsent entry once it is ready in
RVTSO. Selection and acceptance by the L1D are one step.

The L1D keeps its accepted writes in acceptance order. It performs a write in
any later step, writes of one line in acceptance order and, in RVTSO, all
writes in acceptance order, and it returns the done response of a performed
write when no older write of its line is left. The other hart loses its copy
when a write is performed and its LSU sees the invalidation then. Miss data
is read from memory in one step and delivered in a later one, so
invalidations can fall between the two. A line with a performed write whose
done response has not been delivered is neither invalidated nor evicted, and
the other hart cannot perform a write to it. A line whose write is accepted
but not yet performed can be invalidated or evicted.

1.2 Programs
~~~~~~~~~~~~

The programs in the table below are the start states of one run per build.
Each hart runs one to three operations on the addresses x and y.

.. list-table:: Programs of the message model
   :header-rows: 1

   * - Program
     - Hart 0
     - Hart 1
     - Outcome not allowed
   * - ``T_MP``
     - st x, st y
     - ld y, ld x
     - RVTSO: y new, x old
   * - ``T_MP_3``
     - st x, st y
     - ld y, ld x, ld y
     - RVTSO: first y new, x old. Both: first y new, last y old
   * - ``T_MP_FENCE``
     - st x, fence w,w, st y
     - ld y, fence r,r, ld x
     - y new, x old
   * - ``T_SB``
     - st x, ld y
     - st y, ld x
     - None
   * - ``T_SB_FENCE``
     - st x, fence rw,rw, ld y
     - st y, fence rw,rw, ld x
     - Both old
   * - ``T_LB``
     - ld x, st y
     - ld y, st x
     - RVTSO: both new
   * - ``T_CORR``
     - st x, st x
     - ld x, ld x
     - Second load older than the first
   * - ``T_LR_LOAD``
     - st x
     - lr x, ld x
     - lr new, ld old
   * - ``T_LR_SC``
     - st x
     - lr x, sc x
     - SC succeeds across the store
   * - ``T_LR_SC_2``
     - lr x, sc x
     - lr x, sc x
     - Both succeed on the initial value
   * - ``T_2_2W``
     - st x, st y
     - st y, st x
     - RVTSO: first stores of both harts last
   * - ``T_STALE_FWD``
     - st x, ld y, ld x
     - st x, fence w,w, st y
     - RVTSO: y new, own x after the other x
   * - ``T_DRAIN``
     - st x, st y, st x
     - ld y, ld x
     - RVTSO: y new, x old
   * - ``T_DRAIN_WW``
     - st x, st y, st x
     - st x, st y
     - RVTSO: hart 0 y last, hart 1 x last

1.3 Properties
~~~~~~~~~~~~~~

The properties in the table below are checked in every reachable state or at
the end of every run. The order check places each read inside the lifetime
of the value that it returned, as early as the order rules of the build allow
(all load and store pairs except store to load in RVTSO, the same address and
fences in RVWMO). A read forwarded from a store that was not yet performed is
left out, as the RISC-V unprivileged specification allows in its chapters on
the RVWMO memory consistency model and on the Ztso extension.

.. list-table:: Properties of the message model
   :header-rows: 1

   * - Property
     - Kind
   * - Reservation valid only while no other hart has written its line since the LR was accepted
     - Invariant
   * - Outcome of each program inside its allowed set
     - End of run
   * - Reads placed in an order that the build allows
     - End of run
   * - A read sees its own earlier store or a later write
     - End of run
   * - A successful SC directly follows, in the order of its address, the write that its LR read
     - End of run
   * - RVTSO stores performed in program order, RVWMO stores in order per address and across FENCE w,w
     - Assertion at each write
   * - CSB writes of one line sent in program order of their stores, and all of them in RVTSO
     - Assertion at each write
   * - Done responses of one line delivered in allocation order of their entries
     - Assertion at each done
   * - No L1D write with an outstanding ID or no store, and no atomic request while writes are outstanding
     - Assertion at each request
   * - Every committed store held by exactly one CSB entry, and every sent entry by exactly one L1D write
     - Invariant
   * - No store written twice or freed unwritten, and every store written by the end
     - Assertion, end of run
   * - Every operation retires and the CSB drains, from every state
     - Liveness

2. Pipeline model
-----------------

2.1 Structure
~~~~~~~~~~~~~

The pipeline model has one load pipe (L0 to L4), one store address pipe (S0
to S3), the store data port, and an LQ, SQ and CSB of two entries each, with
wrap bits on the LQ and SQ pointers. It has one MSHR, one DTLB miss, one line
with two halves, and one store set with its LFST entry. The ROB retires up to
two operations a cycle. Every rule fires once per clock and computes the next
state from the current one, so all stages move together. The stalls and
bypasses are those of the architecture: the L2 bypass of the violation search,
the two-cycle reuse delay of SQ and CSB entries, the response-owed bit, the
dispatch hold in the flush and walk-back cycles, and replay priority over
scheduler issue.

The testbench side chooses one event from each group in the table below in
every cycle. A choice is offered only where it applies, for example miss data
only while the MSHR is busy.

.. list-table:: Events chosen in each cycle
   :header-rows: 1

   * - Group
     - Choices
   * - Load issue
     - None, or the scheduler issues either LQ entry that has passed D1
   * - Store
     - None, address issue of either SQ entry, or data of either SQ entry
   * - L1D
     - None, CSB write accepted, done response, write by another hart with its invalidation, miss data read and held, miss data delivered
   * - Control
     - None, DTLB miss of the load in L1, DTLB refill pulse, flush from a chosen operation

The other hart writes once, the DTLB misses once and one flush is taken in a
run. Miss data is delivered no earlier than the second cycle after the miss
response. Dispatch presents the next operation in every cycle.

2.2 Programs
~~~~~~~~~~~~

The programs in the table below start with the line either present or absent
in the L1D. Loads and stores cover the low half, the high half or both.

.. list-table:: Programs of the pipeline model
   :header-rows: 1

   * - Program
     - Operations
     - Races aimed at
   * - ``T_RAW``
     - st both, ld low
     - Violation search and L2 bypass, forwarding, data wait
   * - ``T_RAW_PART``
     - st low, ld both
     - Partial overlap in the SQ and the CSB
   * - ``T_REUSE``
     - st both, ld low, st high
     - SQ to CSB move and SQ entry reuse against the two-stage search
   * - ``T_LL``
     - ld both, ld both
     - Invalidation, miss data, owed responses, the ROB-head exemption
   * - ``T_SPLIT``
     - split st, ld high
     - Split store between its head search and the CSB
   * - ``T_BRANCH_SET``
     - wrong path: st in the set; right path: ld in the set, st in the set
     - Dispatch in a flush cycle, stale LFST entries

``T_REUSE`` has no invalidation, DTLB miss or flush, to keep the run short.

2.3 Properties
~~~~~~~~~~~~~~

A load is checked against the value that its bytes must have. That is the
value of the youngest older store in program order if that store is not yet
performed in the L1D, or else memory's value. The load is right if its result
equals that value either in the cycle of search stage 1 or in L3, because each
end of the search window is a valid ordering point. The check is made on the
result in L3 or when miss data is read, and it is asserted when the load
retires, so a wrong value that a squash removes is allowed. The properties are
listed in the table below.

.. list-table:: Properties of the pipeline model
   :header-rows: 1

   * - Property
     - Kind
   * - A retiring load has the value of the youngest older store or of memory
     - Assertion at retirement
   * - A retiring load was not bound before a write by the other hart, unless it was the ROB head or retired in the cycle of that write
     - Assertion at retirement
   * - No operation held by two LQ or SQ entries
     - Invariant
   * - No entry for an operation that is retired or not dispatched
     - Invariant
   * - Every operation in flight has an entry
     - Invariant
   * - No load waits on a store younger than itself
     - Invariant
   * - Miss data only for an index that owes a response, and never taken by a killed load
     - Assertion
   * - Every operation retires and the queues drain, from every state
     - Liveness

3. Rules found by the models
----------------------------

The rules in this section were found by the models against the architecture
as written, or had to be chosen where it leaves a choice. A rule that a
failing run found is behind a constant in the model, and setting the constant
to false reproduces the failing case.

3.1 Late-port results in RVWMO
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the RVWMO build, a load result written on the late port runs the same
marked-load check as a load in L2. Miss data and LR results are included. The
oldest younger marked load to an overlapping doubleword is squashed. Without
it, two loads of x can both miss, the younger one take the old value and be
marked by a store of the other hart, and the older one, exempt at the ROB
head, take the new value from its miss data (``T_CORR``). An LR performed at
the head after a younger load of its address has read the old value gives the
same pair (``T_LR_LOAD``). Both outcomes break same-address load order.
Constants ``LATE_CHECKS_MARKS`` and ``LR_CHECKS_MARKS``.

3.2 Reservation set on acceptance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The LR reservation is set in the cycle the L1D accepts the LR request, and an
invalidation of the line in any later cycle clears it. Set at the response, it
misses an invalidation between the L1D read and the response, and an SC then
succeeds across the other hart's store (``T_LR_SC``). The L1D of the model
takes an SC in the cycle it is presented and performs it, so the reservation
is the only guard. Constant ``RESV_AT_ACCEPT``.

3.3 Split stores noted in search stage 1
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The older-split-store check is made in search stage 1 (L1), from the same SQ
state as the overlap compare, and its result is carried to L3. A check in
stage 2 misses a split store that leaves the SQ for the CSB in the load's L1
cycle, because the CSB search in L1 does not yet hold it (``T_SPLIT``).
Constant ``SPLIT_AT_S1``.

3.4 Miss data in the L4 cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Miss data must not be lost when it arrives in the load's L4 cycle, before the
LQ entry is in WAIT_MISS. The entry drops it, clears the owed bit, and then
parks in WAIT_MISS for data that never comes (``T_LL``). The L1D contract of
the *Headway-LSU Interface Specification*, Section 4.2, prevents this,
because miss data comes no earlier than the second cycle after the miss
response (constant ``FILL_GAP``). The
model also keeps a second guard: L4 parks a load in WAIT_MISS only while its
index still owes a response and no miss data for it arrives that cycle, and
otherwise makes it ready to replay (``MISS_RETEST``). The model fails only
with both removed.

3.5 Invalidation in the writeback cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A load in L4 with a result is written back in that cycle and is treated as
done by an invalidation in the same cycle. It is a candidate for the RVTSO
squash and gets no drop flag. Dropping it instead leaves a written-back value
that no replay can take back. Constant ``L4_IS_DONE``.

3.6 Loads retiring during an invalidation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RVTSO squash acts one cycle after the invalidation search, so it must not
name a load that retires in the search cycle. Every load that the ROB retires
in that cycle is left out of the squash and may retire, because its value was
current until the invalidation. The ROB-head exemption alone is not enough
once more than one load retires a cycle, because the second load is squashed
after it has retired and the ROB is asked to replay a retired operation (``T_LL``).
Constant ``RETIRING_EXEMPT``.

3.7 Split store completion
~~~~~~~~~~~~~~~~~~~~~~~~~~

A split store is reported complete no earlier than the cycle after the LQ
search of its second half at the ROB head. If the search and the completion
fall in the same cycle, a younger load that the search finds can retire with
the store, before the replay request acts (``T_SPLIT``). Constant
``SPLIT_SEARCH_FIRST``.

3.8 Wait reasons for the MSHR
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A load that sent no L1D request because its index owes a response waits for
the owed bit to clear. A load refused by the L1D waits for the free-MSHR pulse.
The two are kept apart, because a refused load whose index owes nothing would
otherwise wake at once and replay in every cycle until an MSHR frees.

3.9 Merging into the entry being written
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A store from the SQ never merges into a CSB entry that is loaded into the
write stage in the same cycle. It allocates a new entry instead. The entry is
still open at the start of that cycle, so a merge would be lost from the write.
Constant ``MERGE_SKIPS_WRITE``.

3.10 CSB drain
~~~~~~~~~~~~~~

The drain rules of both builds, with the hold-back, the out-of-order send of
RVWMO and an L1D that holds writes, found no failing case (``T_DRAIN`` and
``T_DRAIN_WW``). The top-level test ``model_drain_pass`` runs ``T_DRAIN`` on
one hart, with the write of x missing in the L1D, and checks the loads and
memory against the reference model and the order of the first writes of the
two lines against the build. Two points that the architecture left open were
decided.

An invalidation or eviction of a line whose write the L1D has accepted but
not yet performed can be shown before that write's done response. The rule
that a done response comes first counts from the cycle in which the write is
performed. The model passes with this reading, which the *Headway-LSU
Interface Specification*, Section 4.4, now states.

In RVTSO only the youngest entry can be held back, because an allocation
makes every older entry ready. The oldest ready entry is then the oldest
unsent entry, and the model cannot tell the send rules of the two builds
apart in RVTSO. An RVTSO copy that passes held-back entries still passes
``T_DRAIN``, and it fails on both drain programs once the readiness on a
younger allocation is also removed.

Edited copies of the model fail as expected when a store can merge into a
sent entry (a store is freed unwritten), when the L1D performs or answers the
writes of one line out of acceptance order (store order and done order
assertions), and when the RVTSO L1D performs writes out of acceptance order.

3.11 Rules confirmed
~~~~~~~~~~~~~~~~~~~~

The models also fail, as expected, when any of the following rules of the
architecture is taken out: the L2 bypass of the violation search (constant
``L2_BYPASS``), the invalidation of miss-waiting loads (``INV_DROPS_MISS``),
the response-owed bit (``OWED_BIT``), the seen bits for the refill and
free-MSHR pulses (``SEEN_BITS``), the done response ahead of a later
invalidation of the line (``DONE_BEFORE_INV``), the wait behind an older split
store (``SPLIT_WAIT``), the dispatch hold in a flush cycle
(``FLUSH_HOLDS_D0``) and the two-cycle reuse delay (``REUSE_DELAY``).

The model treats a released entry's contents as lost once the reuse delay
ends. With that reading two cycles is the least delay that works, because the
L3 read comes two cycles after the search-stage-1 compare. The RTL keeps a
freed CSB entry out of allocation for four cycles, for the registered load
wait of the hold-back, so the model's two cycles is the weaker case.

The stale-LFST protections overlap in the model. With the age check of a
dependence (``LFST_AGE_CHECK``) removed alone, the clearing of LFST entries
whose store is gone (``LFST_CLEAN``) still prevents a wait on a younger
store. With the clearing, the dropped D1 writes of killed stores
(``LFST_DROP_KILL``) and the age check all removed, a load waits on a younger
store (``T_BRANCH_SET``).

The ROB-head exemption (``HEAD_EXEMPT``) is not shown to be needed in either
model. It protects forward progress under repeated invalidations, and the
liveness check asks only that some path completes.

4. Results
----------

The results in the table below were measured with ``make model`` on a shared
eight-thread host, with rumur 2025.02.02 and its verifiers generated with
``--pack-state off``, ``--deadlock-detection off`` (the liveness property
replaces the deadlock check) and ``--threads 3``. The message model counts
all programs of one build, and the times are the verifiers' own. The whole
target took 3 min 13 s, most of it compiling the generated C. On the same
host under a heavier load the three verifiers took 58 s, 22 s and 242 s.

.. list-table:: Model results
   :header-rows: 1

   * - Model
     - Build
     - States
     - Rules fired
     - Time
     - Result
   * - Message
     - RVWMO
     - 182,369
     - 673,696
     - 12 s
     - Pass
   * - Message
     - RVTSO
     - 83,758
     - 337,338
     - 6 s
     - Pass
   * - Pipeline
     - RVTSO
     - 115,830
     - 535,458
     - 59 s
     - Pass

5. What the models leave out
----------------------------

The message model leaves out the pipelines, address speculation, store-set
prediction, AMOs, split accesses, MSHR limits and the L1D write channel's
back-pressure. The CSB has no byte masks, because a line is one word, and no
reuse delay. Its hold-back has no counters, so the bound on the time to
acceptance is not checked, and the write and spill registers are folded into
the acceptance, so the L1D going offline is not modelled. With at most three
stores a hart, at most three of the four CSB entries are in use at once.
Hart 1 runs two operations in the drain programs. A third load (ld x, ld y,
ld x against the stores of ``T_DRAIN``) took the RVWMO run past five minutes
on a loaded host, so two reads of x across both entries of x are not
checked. Store data is always present, and a load with an older SC to
its address waits. LR and SC carry no ``.aq`` or ``.rl`` bits, and RVTSO
treats them as both. IRIW needs four harts and is not run.

The pipeline model has one load pipe and one store pipe, so the choice of the
oldest violator across two pipes, same-cycle issue in both load pipes and the
four-slot dispatch group are not covered. It retires at most two operations a
cycle where the ROB retires up to four loads. It models the RVTSO build
only, and the RVWMO marking of done loads is checked in the message model
alone.
It has no fences, atomics or faults, no conservative or speculative predictor
mode, no predictor training, and no split-store second-half address (the
second half lands in the same doubleword). At most one event of each group is
taken in a cycle, so for example a CSB write and its done response never share
a cycle, and store address and store data never arrive in the same cycle.
Addresses are physical from the start, and a DTLB miss only delays a load. The
write stage of the CSB is folded into the write acceptance.
