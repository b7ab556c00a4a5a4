Design review
=============

The architecture plan was reviewed before design work by reviewers who had only the requirements and
the plan, a second time later from the same two documents, and a third time when the pipeline was
revised for the clock, from the requirements and the revised architecture. Each row gives the failing case they
showed, its severity, the change made or the reason for none, and the test or run that covers it.
The tests named are run by ``make test``, and the formal proofs by ``make formal``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Both windows of a missing line, or two threads on one line, reach allocation in one cycle and
       get two MSHRs
     - serious
     - Misses of both ports are compared with each other and with fills in flight, victims chosen
       together
     - unit test icache (two misses on one line from one thread and from two threads)
   * - R2
     - A call retires while P3 writes a checkpoint naming its node, and a later restore follows a freed
       node
     - serious
     - The node rewrite also applies to every pointer written in that cycle
     - unit tests path_ras and ftq (call retiring while P3 checkpoints its node, then a restore)
   * - R3
     - Two restarts in one cycle miss the latency bound with a five-stage fetch pipeline
     - serious
     - Four-stage fetch pipeline, one claim order for restarts, delivery up to the first transfer while
       the length is late
     - top tests redirect_latency and all_threads_redirected; unit test fetch_sel (restart order)
   * - R4
     - A second redirect leaves the first's queued restart, so the thread has two predictions
     - serious
     - One pending-restart register per thread, overwritten by a later redirect
     - unit tests thread_ctl and ftq (second redirect before the first restart got P1)
   * - R5
     - A redirect on the youngest of 16 live entries has no entry to open
     - serious
     - The youngest entry of a full FTQ is not fetched unless a redirect opened it; the remaining case
       waits for a retirement and is stated in the specification
     - unit test ftq (redirect on the youngest of 16; second redirect on a redirect-opened 16th entry;
       the held restart's index reads as not valid until it opens); top tests predecode_long and
       full_queue_restarts
   * - R6
     - A younger window that hits overtakes an older one that missed
     - serious
     - A miss, walk or fault kills the thread's younger windows and rewinds its fetch pointer
     - unit tests icache (kill of the younger window) and fetch_sel (epochs on stalls)
   * - R7
     - A fall-through end inside a 32-bit instruction leaves the instruction in no entry
     - serious
     - The entry grows by one parcel and the next starts one parcel later
     - unit test align (fall-through end inside a 32-bit instruction)
   * - R8
     - A redirect to the last parcel of a window delays a 32-bit instruction there
     - serious
     - A restart may issue two windows before its prediction, both in one cycle in that case
     - unit test fetch_sel (last-parcel restart issues both windows)
   * - R9
     - Clearing an enable squashed entries that the back end still held
     - serious
     - Clearing an enable only stops new predictions and fetches
     - top test register_traffic (enables cleared and set in mid-traffic)
   * - R10
     - Predicting only into threads with two free entries starves the predictor
     - serious
     - Eligibility needs one free entry
     - unit test pred_sel (eligibility); top tests four_hot_loops and short_streams (predictor use)
   * - R11
     - Forced training writes during a predictor-bound phase cost counted cycles
     - serious
     - A forced access takes only a slot with at most two eligible threads and no restart
     - unit test pred_sel (forced training with two and three eligible threads)
   * - R12
     - A thread with a full aligner never ages, and restarts outrank aged threads without limit
     - serious
     - The wait counter runs under the requirement's condition, aged threads go first for lanes, a
       14-cycle wait beats restarts, the limit is clamped to 1 to 11
     - unit test fetch_sel (random traffic, wait bound checked every cycle); top test four_hot_loops
   * - R13
     - fence.i during a fill, then a new miss on the line, gives two MSHRs for one line
     - minor
     - The miss joins the dropped MSHR, which requests the line again on the same ID
     - unit test icache (fence.i during a fill, then a miss on the line)
   * - R14
     - Predictor SRAM rows are unknown after reset
     - minor
     - A valid flop per row, cleared by reset
     - unit test stream_pred (prediction in the first cycle after reset)
   * - R15
     - The critical half returns OKAY and the other half an error after the first was written
     - minor
     - Fill and fault are decided per half line
     - unit test icache (critical half OKAY, other half error)
   * - R16
     - A thread joins a walk of another thread, or one stopped by sfence.vma
     - minor
     - A miss joins a walk only for the same thread and page, never a stopped walk
     - unit test itlb (join rules)
   * - R17
     - A predecode redirect drops the jump and older slots waiting for ready
     - minor
     - A predecode redirect keeps the redirecting instruction and everything older
     - unit tests predecode and deliver (predecode redirect keeps older slots)
   * - R18
     - Training joined a trap-ended entry with the handler's first entry
     - minor
     - Join only sequential continuations; trap and trap return end a stream
     - unit test stream_pred (trap-ended entries never join)
   * - R19
     - Cache tags in flops made the cache unit too large to place whole
     - minor
     - Tags are memory macros
     - unit test ram_sp (macro placement); make elab
   * - R20
     - A stream merged by training changes the history seen at prediction
     - minor
     - None: it costs accuracy only and corrects itself
     - not applicable

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A branch delivered before its stream's length arrives carries predicted-taken 0, and the
       prediction then follows the taken path without a redirect
     - serious
     - While the length is missing, only instructions before the first control transfer are delivered
     - unit tests predecode (hold while the length is unknown) and align (end among delivered instructions); top tests traps_and_paging, self_modifying and two_asids
   * - S2
     - A restart's second window, not needed by the stream, faults and stops the thread for good
     - serious
     - A speculative window that misses or faults is dropped without a wait or fault, and fetched
       again only if the length reaches it or the entry is one parcel with a taken end on the window
       before it. A fault of that window under a 16-bit end is cleared by a redirect at the end
     - unit tests ftq (dropped speculative window, one-parcel taken entry), icache (speculative
       drops) and align (one-parcel taken entry)
   * - S3
     - An entry whose first instruction traps has no defined way to leave the FTQ
     - serious
     - The back end retires the entry named by a trap redirect, with length 0 allowed, and training
       ignores it
     - unit test ftq (trap with length 0, then its retirement)
   * - S4
     - An ITLB miss joins a walk started under another ASID
     - serious
     - Each walk keeps its satp; a miss joins only with the same satp and the result installs with it
     - unit test itlb (miss under another ASID does not join); top test two_asids
   * - S5
     - Two banks by VA bit 5 limit a legal loop (windows holding 1, 8 and 1 instructions) to 5.0
       instructions per cycle
     - serious
     - Four banks by VA bits 6 and 5, each with its own tags and data, two reads per cycle
     - top test four_hot_loops (includes the loop at an address ending in 0x1C)
   * - S6
     - Newer back-end restarts overtake a waiting predecode restart again and again
     - serious
     - Restarts claim by age; back end first only among restarts of the same age
     - unit test thread_ctl (older predecode restart before a newer back-end one)

Pipeline revision review
------------------------

The revised pipeline picks every RAM user one cycle ahead and lets restarts override the pick in the
access cycle. Of the revision, the one-cycle-ahead picks of the predictor slot and of the fetch
windows with the per-bank override by restarts on the squash bus, the F2 decode stage and the end
checks in F3 are built. The override of P1 and F0 by a back-end redirect in its arrival cycle
(cycle 0) is not. Rows T1, T7 and T12 belong to that override and do not apply to the design as
built, and a row whose fix belongs to it in part says so in its last column.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A back-end redirect arrives while its thread's old prediction is in P3. The one-cycle-ahead
       pick, made from registers, picks the thread again for the next cycle, and the deliver stage
       registers old-path lanes in the redirect's cycle
     - serious
     - The port redirect's thread is a late input to the pick's final eligibility mask and to the
       deliver stage's accept, and its P1 and P2 work is cleared in the redirect's cycle
     - does not apply to the design as built: no restart overrides P1 in cycle 0. The clear of the
       thread's P1 and P2 work is built and covered by the formal proof of one prediction per thread
       and unit test pred_sel (redirect while the thread is in P3)
   * - T2
     - A predecode redirect of a thread is raised, or waits on the squash bus, in the cycle its
       thread's back-end redirect arrives, and then steers the thread or claims its slot
     - serious
     - A back-end redirect on the port cancels in its own cycle every restart of its thread (the
       predecode raise of that cycle, the squash-bus restart and the picked restart), for P1 and for
       the fetch ports, and takes the claim position
     - Built for P1 and for the fetch ports. F0 resolves the claims once for each thread that the
       redirect may name, and the redirect selects the result. Unit tests pred_sel (back-end redirect
       beside predecode restarts of its own and another thread, picked restart of a redirected
       thread), thread_ctl (back-end and predecode redirect of one thread in one cycle) and fetch_sel
       (cancelled bus restart leaves its bank to another thread, cancelled pick neither issued nor
       rewound, random cancels against a model of the claims). The claim position belongs to the
       override in cycle 0 and does not apply
   * - T3
     - The younger of a thread's two picked windows loses its bank to a restart, the older issues, the
       epoch advance then drops the older one in F1 and the thread rewinds past it
     - serious
     - A thread's younger window issues only right behind its older one, so the older never loses
       its bank while the younger issues. A lost window rewinds the thread to the oldest window not
       issued and kills the pick made behind it, with no epoch advance. F2 checks the epoch too
     - Built. Unit tests fetch_sel (younger window lost to a bus restart while the older issues,
       both lost to two bus restarts, pick behind them killed) and ftq (lost pick rewinds in random
       traffic)
   * - T4
     - Two restarts override in a cycle with both ports picked, and four bank reads share two
       response ports
     - serious
     - A restart takes the port of a pick that is neither urgent nor a pending restart, and the port
       of the younger window of an urgent thread, which are then lost. A restart without a port stays
       pending and is picked. An assertion holds the issue to two claims per cycle
     - Built. Unit test fetch_sel (two bus restarts in one bank, pair restart behind an urgent pick,
       random traffic against a model of the claims); top tests redirect_latency and
       all_threads_redirected
   * - T5
     - A restart's speculative second window misses and is only dropped, while the next window,
       picked after the length arrived, passes and is buffered after the first
     - serious
     - A speculative window that misses or faults advances the epoch and rewinds like any stall. The
       pick made in that cycle is killed, and the window is passed over if the known length
       excludes it
     - Built. Unit tests fetch_sel (pick of a stall cycle killed, dropped windows in random
       traffic) and ftq (dropped speculative window, dropped window passed over)
   * - T6
     - The aligner's free count, registered a cycle earlier, does not include the picks made in that
       cycle, so four windows arrive for two free buffers
     - serious
     - The room subtracts the windows in the pick register and those issued in the last two cycles
       from the registered free count
     - Built. Unit test fetch_sel (room against picked and issued windows, aligner occupancy checked
       in random traffic)
   * - T7
     - A restart overrides P1 for a thread whose 16 entries are live and writes over the oldest
       entry, which is not retired
     - serious
     - The override needs a free entry by registered state. A restart without one waits for a
       retirement, as stated for a full queue in the specification
     - does not apply to the design as built: no restart overrides P1 in cycle 0. The bus override
       takes its room from the squash register. Unit test ftq and top tests predecode_long and
       full_queue_restarts cover the full-queue restart
   * - T8
     - A restart after ``fence.i`` joins a fill issued before the fence, and a window read before the
       squash passes F1 by epoch alone
     - serious
     - None for the fill: ``fence.i`` already drops fills in flight and a later miss joins the dropped
       MSHR, which requests the line again (R13). The epoch of a thread advances at the end of every
       redirect's arrival cycle
     - unit test icache (fence.i during a fill, then a miss on the line); top test fence_fill. The
       epoch rule belongs to the override in the redirect's arrival cycle and is not built
   * - T9
     - ``sfence.vma`` of one thread misses a walk that another thread started before the page table
       changed
     - minor
     - None: ITLB entries and walks belong to one thread, a miss joins a walk only for the same
       thread, page and satp, and ``sfence.vma`` stops the thread's own walks from installing (R16, S4)
     - unit test itlb (join rules)
   * - T10
     - Three threads keep one bank busy every cycle, and a fill write for that bank never gets a slot
     - serious
     - A fill write that has waited four cycles outranks every pick but an urgent or restart one.
       Restarts on the bus go ahead of it too, because a restart that waits for it misses its
       latency bound, so once aged it waits only for urgent picks and restarts' windows in its bank
     - Built. Unit tests fetch_sel (aged fill behind a restart and ahead of an aged thread in one
       bank, and an assertion in random traffic that an aged fill write yields only to an urgent
       pick or a restart) and fetch_bound (aged fill write behind a lone restart and a bus
       restart, then written in the first cycle without one)
   * - T11
     - Three restarts pending at once that need one bank put the last target on the port in cycle 7
     - minor
     - None: the target's condition is three other threads fetching at full rate. The bounds with
       three and four restarts pending are stated separately in the specification
     - top test all_threads_redirected
   * - T12
     - The port-to-address path crosses thread control, the FTQ, the selection units and the cache,
       and unit runs time each piece against the full port budget
     - serious
     - The port decode, a per-thread copy of the history folds, the XOR and the override select sit in
       the unit that owns the macros. The whole-design synthesis times the path whole
     - does not apply to the design as built: no restart overrides P1 or F0 in cycle 0. The port's
       cancel reaches the fetch claims, only as a select among claims resolved from registers, and
       is timed by ``make synth``
   * - T13
     - With the class register and the pick register, a third thread urgent in one bank waits 18
       cycles
     - serious
     - The urgent wait is lowered from 14 to 11 cycles, the largest value at which the formal proof
       of the bound of 16 passes. A thread leaves the urgent class in its squash cycle and while
       a pick of it in the register is not dropped
     - Built. Formal proof of the fetch wait bound and its invariants; unit tests fetch_wait (the
       failing trace of the proof at an urgent wait of 12, replayed) and fetch_sel (wait bound of
       16 checked every cycle in random traffic); top tests four_hot_loops and fetch_fairness
   * - T14
     - Three eligible threads take every predictor slot and the update queue never drains
     - minor
     - None: a forced access takes only a slot with at most two eligible threads (R11), and dropped
       updates are counted in ``TRAIN_DROPS``. The read and the write of one update take separate
       slots, and the hazard logic covers a second update of the same set
     - unit tests pred_sel and stream_pred
   * - T15
     - The storage table says the macros come in 64-row shapes only, while the predictor uses 256-row
       and 2048-row macros
     - minor
     - The storage section names the shapes used
     - not applicable

Restart length in the first cut review
--------------------------------------

This review covers the restart length taken from P3 in the cycle of the first cut and the offer of
the re-cut cycle, from the requirements and the revised architecture. Each test named was also run
against a copy of the aligner with the fault planted, and failed there.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A restart that loses P1 to a back-end restart of the same cycle gets its P3 write in the
       cycle of its first cut. If only the length came from the write, the check of a taken end in
       its first window would read a cleared or stale end type and target
     - serious
     - None: the cut takes the length, end type and target of the write, and a squash clears the
       entry's fields
     - unit test align (c.li and ``beq`` ending taken on a reused entry, and a one-parcel ``ret``
       before a faulting window, restart delays 1 to 6)
   * - L2
     - The architecture said the re-cut writes the instructions F4 sees in the re-cut cycle with
       the same checks, but a ``jal`` held before the length becomes a redirect and a held branch
       becomes clear
     - minor
     - The architecture is reworded. None in the RTL: the stored ``hold`` ends the accepted prefix,
       so F4 takes nothing in that cycle whose check changes
     - unit test align (``jal`` at parcels 2 and 3 of a 12-parcel entry redirects after the re-cut,
       a branch in mid-entry is delivered not taken)
   * - L3
     - A second back-end redirect of the same entry in the cycle of the first restart's P3 write, or
       in its re-cut cycle, lets the new restart take the old length
     - serious
     - None: P3 writes no result of a thread squashed in that cycle, the predictor drops the
       thread's P2 and P3, and the aligner's squash clears the entry, the queue and a pending re-cut
     - unit test align (two back-end redirects of one entry up to two cycles after the first P3
       write, which is also driven to the aligner in the squash cycle)
   * - L4
     - With the back end not ready, two cuts queue 16 instructions before the length comes. One
       in-place rewrite of eight would leave the end unchecked and instructions past it queued
     - serious
     - None in the RTL: the re-cut moves the queue tail back to what it writes and drops the rest,
       and the cut goes on from there in the following cycles. An entry keeps its windows until its
       length is known. The architecture now says so
     - unit test align (back end not ready 2 or 3 cycles after the length, taken, fall-through and
       inside-instruction ends at parcel 12)
   * - L5
     - A restart's fall-through end inside a 32-bit instruction needs the next entry to choose
       between an extension and a stale end
     - minor
     - None: the straddling instruction waits until the next entry is read, as stated in the
       architecture
     - unit test align (end inside a 32-bit instruction before a one-parcel entry, restart delays 1
       to 6)
   * - L6
     - The compare of the queued instructions with the entry end in the re-cut cycle lengthens the
       path to the group
     - minor
     - None: the compare reads only the queue and entry registers, and the group outputs keep
       +1379 ps. The worst path of ``mnu_align`` runs from the window head into the queue writes, at
       -458.2 ps against -426.2 ps before the change, within the allowance of -476 ps
     - ``make synth UNIT=mnu_align``

Predecode redirect in F3
------------------------

These rows come from a walk-through of concrete cases against the revised architecture, made when
the predecode redirect moved from F4 to F3. Each test named is a directed case of the aligner test
unless another unit is named.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Two threads raise a predecode redirect in one cycle. With one redirect per fetch port taken
       only for the threads chosen in F4, the redirect of a thread that F4 did not choose waited a
       cycle
     - serious
     - Each thread raises its own redirect in F3 and thread control takes one per thread. The new
       restarts of one cycle are ordered back end first, then by thread, lowest first
     - unit tests align (jump, wrong end, mispredicted branch type and non-transfer end in four
       threads at once, with two raises in one cycle required) and thread_ctl (predecode
       redirects of all four threads in one cycle, and of three beside a back-end redirect of the
       fourth)
   * - D2
     - A back-end squash of the same thread arrives in the cycle that cuts the redirecting
       instruction. The cut of that cycle is dropped, but its redirect would still open a restart
     - serious
     - No redirect is raised in a squash cycle of the thread. Thread control also drops a
       predecode redirect of a thread in its squash cycle or with its back-end redirect on the port
     - back-end squash in the raise cycle of the same thread, with the cut of that cycle holding
       the jump. Unit test thread_ctl (back-end and predecode redirect of one thread in one cycle)
   * - D3
     - A back-end squash of another thread arrives in the raise cycle
     - minor
     - None: the raise and its squash belong to the thread alone, and both restarts are ordered as
       in D1
     - back-end squashes of another thread around the raise cycle, one of them meeting it
   * - D4
     - The squash of a redirect raised in F3 clears the queue, and with it the redirecting
       instruction and the older ones cut with it, which F4 has not seen yet
     - serious
     - A predecode squash keeps the queue up to the redirecting instruction, or up to the one in
       front of an overlong instruction, less the take of the squash cycle. The group is offered in
       that cycle. A back-end squash still clears the queue
     - every directed F3 case (kept instructions delivered before the target's), random phases
       with every predecode squash taken from the F3 raise
   * - D5
     - The back end holds the kept instructions while the restart's length arrives. The re-cut
       would start from the oldest queued instruction, which belongs to the old entry, and the
       first cut would never take the P3 length because the queue is not empty
     - serious
     - The cut of the restart entry waits until the kept instructions have left the queue, and the
       re-cut cycle counts only once it may cut
     - kept instructions held by the back end (back end not ready for 6 to 10 cycles after the
       raise, while the restart's length arrives)
   * - D6
     - An overlong instruction is cut in the raise cycle. Keeping it in the queue would deliver it in
       the old entry, past parcel 128
     - serious
     - The kept count stops in front of the overlong instruction, and the close carries its PC as
       the target
     - fall-through end inside a 32-bit instruction of a 128-parcel entry, in the F3 mode
   * - D7
     - A stale overdue end is found in the re-cut cycle, which writes from the queue head. A kept
       count taken from the queue tail would keep instructions the re-cut drops
     - serious
     - The kept count starts from the base that the cut writes at, which is the head in the re-cut
       cycle
     - restart end among instructions taken before the length showed, in the F3 mode
   * - D8
     - A predecode redirect raised in F3 is a cycle older than before, so it is older than a
       back-end redirect of another thread that arrives in its squash cycle. Its restart window and
       speculative second window then take both fetch ports in the back-end restart's first fetch
       cycle, and that target reaches the port in cycle 7 with two restarts pending
     - serious
     - Restarts are ordered by deadline in thread control. A predecode restart is due one cycle
       after its squash, so a back-end restart squashed in that cycle ties with it and goes first.
       A restart pair's second window can still take slot B from a restart that is due, which
       fetch selection must refuse
     - unit test thread_ctl (back-end restart squashed one and two cycles after a predecode one),
       top test all_threads_redirected seed 122
   * - D9
     - The raise and the walk ran through thread control into the squash register in one cycle
     - serious
     - The aligner registers the raise, and thread control drives the predecode squash, the pending
       restart and both orders from that register in the squash cycle
     - unit tests align (port one cycle after the raise, equal to it) and thread_ctl (model takes
       the registered redirect in its squash cycle)
   * - D10
     - The overlong instruction of a 128-parcel entry with a fall-through end inside it waited for
       the next entry's read before it was cut, so its close was raised a cycle late
     - minor
     - An entry of 128 parcels never extends, so the cut does not wait for the next entry
     - aligner test of the verification branch (overlong close under a predicted fall-through end)
   * - D11
     - Chained delays under deadline order. Two predecode restarts of one cycle meet in one bank, the
       higher thread loses, and in the next cycle a back-end restart with the same deadline takes
       the bank again. The predecode cost is 5 with never more than two restarts pending at once
     - serious
     - None in this change. The class table counts restarts pending at once, and indexing it by the
       restarts that rank ahead during the pending period changes the requirement's figures and
       every top-level monitor. Either outcome of the tie misses a bound of the row for two (a
       back-end latency of 7 or a predecode cost of 5)
     - not reached by any listed seed or by 60 further seeds of predecode_cost
   * - D12
     - The fetch pick ranks protected restart picks above bus restarts, and P1 override case 2 put a
       passed-over restart ahead of every bus restart, while restarts claim by deadline
     - serious
     - P1 override keeps case 2 ahead of the bus restarts, and the Interface specification now says
       so for a bus restart of the same deadline. The fetch pick's order belongs to fetch selection,
       which must rank a back-end bus restart ahead of a protected predecode restart pick of the same
       deadline. That part is not built (see F3 under Review of the fetch pick and predecode
       redirect revisions)
     - top tests of the raise (reference model in deadline order)
   * - D13
     - Rules that the fetch revision replaced stay in this text: an urgent wait of 14 cycles in
       Redirect timing, and a back-end redirect that cancels P1 restarts but not fetch-port claims
     - minor
     - Fixed at the merge with the fetch revision. Redirect timing gives the urgent wait of 11, and
       the cancel covers P1 and the fetch ports
     - none
   * - D14
     - Predecode bus restarts of four threads can hold an aged fill write in their bank for as long
       as their chains of unpredicted jumps run
     - minor
     - None in this change. The fill write's place in the fetch order belongs to fetch selection,
       which can put an aged fill write ahead of predecode bus restarts, since those have a cycle in
       hand
     - none

One-cycle-ahead fetch pick review
---------------------------------

The fetch pick and issue of ``mnu_fetch_sel`` and ``mnu_fetch_issue``, with the FTQ's fetch pointer,
were reviewed from the RTL and the specification. Cycle 0 is the cycle of the redirect on
``redirect_i``, so cycle 1 is its squash cycle. Each case was checked against the RTL, and the rows
say which faults the RTL had and which are not fixed. The RTL was unchanged by this review. When
the pick was taken into the design, A2 was fixed as proposed and A1 was given its place in the
specification. Their rows say so.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Fault present. A back-end redirect of thread 0 and a predecode redirect of thread 1 with
       targets in bank 0 are both on the squash bus in cycle 1. The back-end claim goes first and
       thread 1's bus claim does not fit beside it. The pick of cycle 1 assumes this, ranks thread 1
       in the Restart class and picks its restart window, which issues in cycle 2, so the target is
       on the port in cycle 7 (cost 5). A lone back-end restart meets the same delay when an urgent
       pick holds its bank, because protected picks rank above bus restarts. Behind three urgent
       threads in its bank, the first window issues three cycles after the squash cycle, and the
       target is on the port in cycle 9 against the bound of 6 for a lone restart
     - serious
     - Fixed for the urgent picks. The back-end restart on the bus now goes ahead of the urgent
       pick of a thread that is not insistent (F1 under Review of the fetch pick and predecode
       redirect revisions), so a lone back-end restart beside one urgent pick, and one behind
       three urgent threads, fetches its first window in its squash cycle. Not fixed for the shared
       bank. A single-ported bank cannot serve two windows in one cycle, so the predecode restart
       behind a back-end restart of its squash cycle misses the required predecode cost of 4 and
       stays listed in Known issues. Not fixed for predecode restarts either, which still wait for
       every urgent pick in their bank, so a lone one behind two urgent threads misses the cost of 4
     - unit tests fetch_bound (lone restart beside one and three urgent picks) and fetch_bound_late
       (two restarts in one bank, and a lone predecode restart behind three urgent threads, both
       failing and listed)
   * - A2
     - Fault present, and worse than reported. Bus restarts of threads 1 and 2 take bank 0 in four
       cycles in a row, so the fill write in bank 0 ages. A lone back-end restart of thread 0 into
       bank 0 then loses its bus claim to the aged fill write, and the pick of the squash cycle also
       ranks the aged fill write above the Restart class, so thread 0 is picked only in the next
       cycle and its first window issues two cycles after its squash cycle
     - serious
     - Fixed as proposed: a bus restart takes its bank ahead of an aged fill write, and the Restart
       class ranks above the aged fill write in the pick. Every restart that passes the fill write
       needs a redirect, so the fill write still gets its bank. The specification gives its bound
       (Selection policies, Classes and order)
     - unit test fetch_bound (lone restart and a bus restart into the bank of an aged fill write,
       which is written in the first cycle without one)
   * - A3
     - No fault. A pick of a thread that is squashed in its issue cycle is dropped before the claims
       are ranked, because ``mnu_fetch_sel`` clears every pick of a thread whose squash register is
       set, and a dropped pick is not reported as lost. In cycle 0 the redirect on the port cancels
       the thread's claims, and in cycle 1 its squash drops the pick made in cycle 0, whether Others,
       urgent or restart. The bus restart then takes its bank with the new epoch, and the fetch
       pointer moves past the bus window and the pick of cycle 1
     - serious
     - None needed
     - unit test fetch_review (stale pick as Others, urgent and restart)
   * - A4
     - No fault, although the architecture's remark that the port redirect cannot add claims is
       loose. A cancel can let a bus restart issue that the pick assumed to wait, or stop one that it
       assumed to issue. For a thread squashed in the pick cycle, the pick is killed in the next
       cycle whenever its bus restart's real outcome differs from the assumed one, and the FTQ then
       moves the fetch pointer only past the windows that did issue. In the reported pattern the
       pick ranks the pair above thread 2, so thread 2's second window is not picked at all. With an
       urgent thread in the pair's bank, it is picked, then killed, and thread 2 is picked again from
       its restart window
     - serious
     - None needed in the RTL. The specification now gives the assumed outcome and the update of the
       fetch pointer. Rewording the architecture's remark is proposed
     - unit test fetch_review (three bus restarts with a second redirect of thread 0)
   * - A5
     - No fault. Slot B goes to another thread or to slot A's own second window, and the second
       window needs a room of 2. The room subtracts the windows picked in the cycle before and the
       windows issued in the two cycles before. An entry of one parcel with a taken end on a
       window's last parcel offers the next window as its second, so with room 1 the two windows are
       fetched in different cycles. Whether the aligner accepts that was not checked in this review
     - serious
     - None needed in the pick
     - unit test fetch_review (room 1, 2 and 3, and the windows in flight)
   * - A6
     - The fetch side is present. With a back-end restart of thread 0 and predecode restarts of
       threads 1 and 2 (targets in banks 0, 0 and 2), threads 0 and 2 issue in cycle 1 and thread 1
       in cycle 2, while P1 serves them in cycles 1, 2 and 3. The effect on the aligner's re-cut and
       the cost of 6 were not checked, because this review did not read ``mnu_align``
     - serious
     - Not fixed and not confirmed. The reported options (a cut that stops in front of a transfer
       while the length is unknown, or P1 in the order of the F0 grants) are proposed for the
       aligner's and the predictor slot's owners
     - unit test fetch_review (three restarts in banks 0, 0 and 2), F0 order only
   * - A7
     - Fault in the documents. A retirement on ``retire_i`` in cycle r releases a held restart in
       cycle r + 1, the pick sees the released entry in that cycle, and the window issues in cycle
       r + 2, one cycle later than the old specification said
     - minor
     - The specification now gives cycle r + 2 (Redirect timing). None in the RTL
     - none, no test checks the cycle
   * - A8
     - No fault in the RTL, but the rules were missing. An entry whose length is unknown offers only
       its first two windows, a dropped speculative window stops the offers until the length is
       written, and the pointer then offers that window again if the length reaches it. A picked
       window is speculative when its entry's length was not known in its pick cycle
     - minor
     - The specification now states these rules (Selection policies, Windows of a thread)
     - unit test ftq (window split of a restart, dropped speculative window)

Review of the fetch pick and predecode redirect revisions
---------------------------------------------------------

The revised specifications and architectures of the fetch pick and of the predecode redirect raised
in F3 were reviewed together, from the requirements and the two revisions. The rows below are the
findings on the fetch side. F3, F4 and F5 concern the two revisions once they are merged.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - An urgent pick ranks above bus restarts in F0, so it takes the bank of a back-end restart
       squashed in the next cycle while the other threads fetch at full rate. The target is on the
       port in cycle 7 with one restart pending, against the bound of 6
     - serious
     - Built as proposed. The back-end bus restart goes ahead of the urgent pick of a thread that is
       not insistent, and a thread turns insistent when its urgent pick is lost, so its next urgent
       pick leads every claim (Fetch issue). The pick register carries a lead bit per pick, and the
       insistent flag is registered per thread in fetch selection. The lost pick costs the urgent
       thread two cycles, and the fetch wait bound is now proved at an urgent wait of 8 (9 fails).
       A thread whose registered pick is not dropped still leaves the urgent class. A back-end
       restart that meets an insistent pick in its bank is still a cycle late (R1 under Review of
       the insistent urgent pick)
     - unit tests fetch_bound (lone restart beside an urgent pick, urgent pick lost and then
       insistent, back-end restart beside a thread served at the urgent wait) and fetch_sel; formal
       proof of the fetch wait bound; cover points ``cover_F1_backend_over_urgent`` and
       ``cover_F1_insistent_granted``
   * - F2
     - A restart can be delayed by older restarts that are never pending together with it, so
       the count of restarts pending at once undercounts
     - serious
     - Not changed on the fetch side. The class table and its count are shared with the predecode
       revision and the top-level measurement, and are left to the merge of the two
     - none
   * - F3
     - Under the deadline order of the predecode revision, a protected predecode restart pick must
       rank below a back-end bus restart of an equal or earlier deadline, while F0 ranks every
       protected pick first
     - serious
     - Resolved in the specification. A restart pick keeps its bank ahead of the back-end bus
       restart, also when it is a predecode restart picked in its squash cycle, because a lost pick
       costs its thread two cycles and a lost bus claim one (R2 under Review of the insistent urgent
       pick). The specification states this exception to the deadline order (Restarts), and
       ``mnu_fetch_issue`` builds it. The fetch wait proof no longer assumes that a protected pick
       always issues. It proves that a lead pick issues and that an urgent pick is lost only to a
       back-end bus restart
     - unit test fetch_bound (restart pick ahead of a back-end bus restart of the same deadline,
       overdue restart pick ahead of a back-end bus restart); formal proof of the fetch wait bound
   * - F4
     - The two revisions keep each other's replaced rules: the urgent wait, the cancel of the fetch
       claims, the number of predecode redirects a cycle and the restart order
     - minor
     - Fixed at the merge. The specification has one Restarts section in deadline order and one
       Redirect timing section with the urgent wait of 11, the cancel on P1 and the fetch ports, up
       to four predecode redirects a cycle and a nominal predecode cost of 3
     - none
   * - F5
     - After the merge, chains of predecode redirects can hold an aged fill write without any
       back-end redirect
     - minor
     - At the merge. On the fetch side alone, every restart needs a redirect, which Known issues
       lists as the fill write's weakness
     - none
   * - F6
     - Pick 1 read as slot A's second window when slot B holds the fill write
     - minor
     - The specification now says that pick 1 is slot A's second window only when slot B was
       filled by rule 1 or 3, as the RTL does
     - unit test fetch_sel (random traffic against the model)
   * - F7
     - In the cycle of a ``THREAD_ENABLE`` write, ``obs_fetchable`` is set while the wait count
       does not yet count the cycle
     - minor
     - None. The bound monitor of the proof counts that cycle, and ``a_wait_tracked`` allows
       thread control's count to lag it by one, so the 16-cycle bound is proved with it
     - formal proof of the fetch wait bound

Review of the insistent urgent pick
-----------------------------------

The revised claim order of the fetch issue (the back-end bus restart ahead of an urgent pick once,
and restart claims in deadline order) was reviewed from the requirements and the revised
architecture and interface documents only, with every case worked by hand from the written rules.
No RTL, test or model was read. The rows give the findings and what was done. The revision that was
built differs from the reviewed text in the rank of restart picks (R2).

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - An insistent urgent pick still takes the bank of a lone back-end restart. Thread 0, urgent
       in bank 1, loses its pick to a back-end restart of thread 1 and turns insistent. A back-end
       restart of thread 2 into bank 1 two cycles later loses its bus claim to thread 0's next pick
       and reaches the port in cycle 7 with one restart pending, against the bound of 6
     - serious
     - Not fixed. Without the insistent rank a stream of back-end redirects into one bank could
       hold an urgent thread for ever, so the fetch wait bound needs it. Known issues lists it as a
       missed target. Indexing the table by the claims that rank ahead of a restart, as proposed,
       would change the bounds of the table, which the specification does not allow
     - unit tests fetch_bound (the insistent pick issues ahead of the back-end restart) and
       fetch_bound_late (back-end restart behind an insistent pick, failing and listed)
   * - R2
     - With restart picks ranked by deadline, a predecode restart picked in its squash cycle loses
       its bank to a back-end restart squashed in the next cycle. The lost pick costs two cycles,
       because the pick made while it issued is killed, and the predecode cost becomes 6 with two
       restarts pending
     - serious
     - Every restart pick now ranks ahead of the back-end bus restart, as before this revision,
       because a bus restart that loses is picked in the same cycle and costs one cycle. The
       back-end restart in this sequence reaches the port in cycle 7 with two restarts pending, one
       cycle late: three restarts need one bank within two cycles, which a single-ported bank cannot
       serve. Known issues lists it with D11. Letting the pick re-pick a lost window at once from
       the assumed outcome was not built
     - unit tests fetch_bound (restart pick ahead of a back-end bus restart of the same deadline)
       and fetch_bound_late (the back-end restart a cycle late, failing and listed)
   * - R3
     - A chain of back-end restarts into one bank, each pending with only one other, can delay a
       restart twice, so counting restarts pending at once undercounts
     - serious
     - Not fixed, the same weakness as D11 and F2, listed in Known issues
     - none
   * - R4
     - A restart pair is split when an urgent thread takes slot A of the pick, so the pair's second
       window issues two cycles after its first and a 32-bit target instruction on the window's
       last parcel reaches the port in cycle 8 with three restarts pending (bound 7)
     - serious
     - Not fixed. Listed in Known issues. Picking a pair only whole, ahead of an urgent thread that
       is not insistent, was proposed
     - none
   * - R5
     - A thread whose only fetchable window is in the pick register does not wait in that window's
       issue cycle, so when the window loses its bank the wait count returns to 0, and repeated
       bus restarts into that bank could hold the thread without it ever turning urgent
     - serious
     - Fixed in the specification and the RTL. A thread with a pick in the register that is not
       dropped waits, and counts as fetchable for ``obs_fetchable``, when it is running and
       enabled for the next cycle, as a candidate must be. Without that condition an enable
       cleared and set again in consecutive cycles would keep ``obs_fetchable`` high while the
       wait count restarts
     - formal proof of the fetch wait bound; unit test fetch_sel (a one-window thread whose pick
       loses its bank)
   * - R6
     - The fetch wait bound fails at an urgent wait of 11 under the new order: an urgent thread can
       lose once and wait behind two other urgent threads, one of them insistent
     - serious
     - The urgent wait is the largest value at which make formal proves the bound (Aging)
     - formal proof of the fetch wait bound; unit test fetch_wait (the failing trace one above it)
   * - R7
     - ``obs_fetchable`` and the wait count read the thread enable one cycle apart
     - minor
     - None, as for F7: the proof's monitor counts that cycle
     - formal proof of the fetch wait bound
   * - R8
     - The rows for three and four pending restarts relax a predecode cost that the requirements
       give without condition. Four predecode redirects into one bank cost 3, 4, 5 and 6
     - minor
     - Listed in Known issues as a deviation. A single-ported bank serves one window a cycle
     - top tests predecode_cost and same_bank_restarts (class bounds)
   * - R9
     - The predictor slot keeps a picked restart ahead of a back-end restart squashed in the cycle
       of the pick's use, against the stated shared deadline order
     - minor
     - The specification states the exception for P1 and for the fetch ports (Restarts)
     - none
   * - R10
     - The insistent flag was open to two readings: a loss in the cycle that ends the wait, a lost
       younger window, and its reset value
     - minor
     - The specification defines the urgent pick, lets the end of the wait win and clears the flag
       at reset (Fetch issue)
     - unit test fetch_bound
   * - R11
     - The architecture said that the back-end redirect on the port can cancel claims but not add
       them, while a cancel can also make a claim lose beside a two-window bus restart
     - minor
     - Reworded (Fetch pipeline). The interface's drop rule already covered it
     - unit test fetch_review

Review of the deliver hold and the 512 GB ITLB entry
----------------------------------------------------

Two revisions were reviewed from the requirements and the revised architecture and interface
documents only: the deliver choice that holds a refused thread on the port for up to eight offers and
then pauses it, and the ITLB entry of a 512 GB Sv48 leaf that keeps the leaf's own size for
``sfence.vma``. The deliver cases were also stepped through a cycle model of the written rules. No
RTL or test was read. The rows give the findings and what was done.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A back end whose ready returns once every 10 to 64 cycles gets at most one slot. After a
       ready in cycle *m* ends the pause, the thread is offered in *m* + 2 to *m* + 9 and paused from
       *m* + 10, where the next ready falls, so the old starvation returns above a period of 8
     - serious
     - A hold that ends without a transfer doubles the next hold, from 8 up to 128 offers, and the
       pause after it is seven times the hold, so a hold long enough to meet the ready's period comes
       within a few tries while a back end that holds its ready low still takes one cycle in eight.
       Only one thread at a time is held past its eighth offer, taken in turn from a pointer, so two
       slow threads are both served. Three slow threads at once can still leave one unserved (Known
       issues), and a period above 129 is not served
     - unit test deliver (one thread ready once in 1 to 128 cycles, two slow threads beside ready
       ones), top tests ready_one_in_12 and ready_one_in_30
   * - V2
     - Two threads whose back ends hold ready low keep a restarting thread off the port for seven
       cycles, because held threads ranked above a restart's first group, so a back-end redirect
       reaches the port in cycle 13
     - serious
     - A thread with its first group after a restart, and an aged thread, rank above held threads.
       A held thread that loses its place to one of them keeps its count
     - unit test deliver (restart beside two held threads), top test ready_stall_redirects
       (redirect latency beside two stalled back ends)
   * - V3
     - The rule for which threads can be chosen left out a held thread whose slots are all on the
       port, which could hang a thread whose last slot is a fault slot, and did not say that an
       eighth refusal in cycle *n* starts the pause from *n* + 1
     - moderate
     - The architecture states that a held thread can always be chosen and that the choice of cycle
       *n* takes an eighth refusal in that cycle as the start of the pause
     - unit test deliver (a lone refused slot held, the pause from the next cycle)
   * - V4
     - The share of the port that a stalled back end takes does not hold when the back end also
       redirects the thread, because a back-end squash ends the pause
     - minor
     - The interface states the share for a back end that holds its ready low and does not redirect
       the thread
     - unit test deliver (stalled thread share)
   * - T1
     - The documents did not name the cycle in which a fence invalidates entries, so a walk answer
       registered in the cycle before could be read as installing in the same cycle as the
       invalidation and surviving the fence
     - moderate
     - The architecture names the cycles: the fence invalidates and stops walks in the same cycle,
       and no answer registered before it installs for the fenced thread
     - unit test itlb (walk answer in the cycle before a fence)
   * - T2
     - The architecture said that a new entry replaces only entries of its owner, so a global and a
       non-global entry of one thread could both hit one address
     - minor
     - The text now gives the replace rule as built, which is the lookup's match rule (same thread
       and mode, and the same ASID or either entry global)
     - unit test itlb (global and non-global entries of one page)

Review of the doubling hold and the shared long hold
----------------------------------------------------

The deliver choice as revised after the rows above (a hold that doubles after a hold without a
transfer, a pause of seven holds, one long hold at a time taken from a turn pointer, and the bounds
table of the interface specification) was reviewed again from the requirements and the revised
documents only, with a cycle model of the written rules. No RTL or test was read.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Two threads ready once in 23 cycles beside threads ready once in 8. The thread that reaches
       its eighth offer first keeps the long hold, the other is cut at its eighth offer every time
       and its ready pulses fall in its pauses, so it transfers once in 6,000 cycles. The pointer only
       broke ties between threads that reached the eighth offer in one cycle
     - serious
     - A thread cut at its eighth offer asks for the long hold, and the pointer grants it to the next
       asking thread when the current long hold ends. The RTL before this fix already let a thread
       at its eighth offer take the long hold in pointer order, so only the written rule had the
       fault, and the new cases pass on both
     - unit test deliver (the failing case and eight other pairs of periods; on a copy of the RTL
       without the request, the second thread starves)
   * - W2
     - A restarting thread whose first slots are refused stays in the restart rank, so two such
       threads hold both positions and a third thread's redirect reaches the port in cycle 11. Two
       aged threads in cycle 5 do the same
     - serious
     - A restart's first group ranks above held threads only until its first placement, and a
       refused one then ranks as a held thread. Aged threads still rank first, as before this
       revision, because the fetch wait bound needs them to drain (Known issues)
     - unit test deliver (restart beside held restarting threads, and a restart passed over for a
       cycle keeps its rank)
   * - W3
     - A thread ready once in 9 to 12 cycles beside threads ready once in 8 is placed late, transfers
       on an early offer of its hold, and its hold returns to 8, so it gets one transfer in 2P or
       worse, against the stated once in P
     - moderate
     - Listed in Known issues. The bound of the interface specification is stated for the cases that
       the unit test checks
     - none
   * - W4
     - A back end ready one cycle in 130 or more never receives a slot
     - moderate
     - Listed in Known issues, as the interface specification already states. Holds longer than 128
       would let a stalled back end keep lanes for longer
     - none
   * - W5
     - The pause after a hold cut at its eighth offer took an undefined hold length, and the share
       of a stalled back end holds for one stalled thread only
     - minor
     - The interface specification gives a cut hold the pause of seven times the hold before the
       cut, and states the share per stalled thread, so k stalled threads take at most k eighths
     - unit test deliver (one, two and three stalled back ends beside ready threads)

Review of the long hold passed in turn
--------------------------------------

The revision that passes one long hold in turn among asking threads, ranks its holder above held
threads and lets levels rise to 2\ :sup:`24` offers was reviewed from the requirements and the
revised interface specification and architecture only, with a cycle model of the written rules.
No RTL or test was read. Rows X1 to X9 are its findings. Rows Y1 to Y7 were found while the RTL was
built, by the unit test ``deliver``, the top-level tests and the hold checker, which models the
rules from the deliver ports alone and is bound into every simulation.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - A thread ready once in 8 beside threads ready once in 16, 33 and 24 went 39 cycles without a
       transfer, against 32. The long hold passed to a thread in a pause, the round robin gave the
       free position to the waiting thread, and the holder then came back and took that position
     - serious
     - A held thread that loses its place keeps the rank of a held thread until it is placed again,
       whatever its ready does meanwhile
     - unit test deliver (both cases of the review, longest gap of a thread ready once in 8 at most
       30 cycles over seeds 1 to 11)
   * - X2
     - Levels rose only when a long hold ended without a transfer. Two slow threads of periods 129
       and 130 receive the long hold at offsets that drift by one cycle per turn, so the last level
       rise came after about *P* (*P* + 1) cycles, and one thread went 515 cycles without a transfer
       after the stated warm-up
     - serious
     - Each thread counts the cycles since its last ready, and at each ready the level rises to
       cover that gap and a short hold. A back end held low gives no readies, so its share is
       unchanged
     - unit test deliver (periods 129 and 130 beside ready threads)
   * - X3
     - The share of a back end held low was stated over any run that ends at a pause, and for *k*
       such threads over the same runs. A run that ends when the long hold ends a cut hold's pause,
       and two threads judged over one thread's runs, break it
     - minor
     - The row counts runs that end at a pause that ran its full length, for each thread over its
       own runs
     - unit test deliver (one, two and three threads held low), ``ready_held_low`` and its two
       variants
   * - X4
     - At level 0 a long hold had 8 offers, so a thread cut at its eighth offer that then received
       the long hold had none left. Read literally, its hold never ended and it stayed on the port
     - serious
     - The level starts at 1, so a long hold has at least 16 offers and a thread that takes or
       receives it after a short hold always has offers left. An assertion in the RTL checks it
     - unit test deliver, hold checker
   * - X5
     - A thread squashed or stopped in the cycle in which the long hold passes could receive it with
       no slot, and keep it
     - serious
     - The RTL already kept a thread in its back-end squash cycle from asking, and a thread stop is a
       back-end squash. The interface specification now says so. A holder always has slots, because
       an asking thread keeps its refused slots until it transfers or is squashed
     - RTL assertions (the holder never asks or pauses, and is placed whenever it can be offered)
   * - X6
     - The holder and one aged thread took both positions ahead of a restart's first group, so that
       redirect missed cycle 6
     - serious
     - Aged threads and a restart's first group rank above the holder
     - ``ready_stall_redirects`` (its four seeds had reached 10 and 11 cycles and meet 6, 7 and 8
       again)
   * - X7
     - The architecture argued that no finite state serves every period while a back end held low
       keeps one cycle in eight. An offer in the cycles that keep a thread's phase to its last ready,
       modulo 8, does both
     - minor
     - The argument is removed. The limit of 2\ :sup:`24` offers is a choice of this design and is
       listed in Known issues
     - none
   * - X8
     - The measured table of the Deliver section still held figures of the earlier design
     - minor
     - Measured again on the final RTL
     - unit test deliver
   * - X9
     - Open readings: the order inside a rank, the turn pointer, which cycles a pause covers, a cut
       and a pass in one cycle, a first refusal in the cycle of a pass, a squash in that cycle, and
       the row for periods above the longest hold
     - minor
     - Each is stated in the interface specification as the RTL does it
     - hold checker
   * - Y1
     - An aged thread placed in every cycle moved the turn pointer to the thread after it in every
       cycle, so when the long hold was free the same slow thread won the free position each time.
       Beside an aged thread, thread 2 of the pair 13 and 39 went 531 to 1,104 cycles without a
       transfer
     - serious
     - Only threads placed by the round robin move the turn pointer
     - unit test deliver (four pairs beside an aged thread), ``ready_two_slow`` and its three pairs
   * - Y2
     - A holder that transfers kept the first rank in that cycle's choice, so it came straight back.
       With the back ends ready in turn, two threads passed the long hold back and forth, the other
       two starved, and the port carried 2.00 slots per cycle
     - serious
     - A holder that transfers gives the long hold up in that cycle and ranks as any other thread
     - unit test deliver (ready in turn over four threads, 4.00 slots per cycle)
   * - Y3
     - A thread that took a free long hold at its own refusal ranked only as a held thread in that
       cycle's choice and lost its place to a held thread and a restart
     - moderate
     - A thread that takes a free long hold ranks as its holder in the choice of that cycle. A thread
       that receives it ranks as its holder from the next cycle, as the interface specification
       states
     - hold checker (``a_holder_next``) in the unit test and the top-level runs
   * - Y4
     - A displaced thread whose own ready came while it was off the port lost its count, and with it
       the rank of a held thread. A thread ready once in 8 beside slow threads of 12 and 64 went 34
       cycles without a transfer, against 32
     - serious
     - The rank of a displaced thread is kept in a register of its own until the thread is placed
       again (the fix of X1)
     - unit test deliver (slow 12 and 64 beside threads ready once in 8)
   * - Y5
     - A level below the period can still end a hold in a transfer, when the thread is placed just
       before a ready, and the next hold then fails. ``ready_one_in_130`` seed 60 missed its ready in
       cycle 3060, 1,560 cycles into the pattern, against a stated warm-up of 1,300
     - moderate
     - The warm-up of the slow rows is 2 *λ*\ (*P*) periods or windows. The level that follows the gap
       between readies (X2) now sets the level from the second ready
     - ``ready_one_in_130`` and the other slow tests, unit test deliver
   * - Y6
     - A thread chosen with a group of which the predecode accepts nothing, and with no slot in its
       skid buffer, takes a position but shows nothing. Beside it a held thread or the holder can be
       left off the port for a cycle
     - minor
     - Not changed, because keeping such a thread out of the choice would put the predecode's
       accepted count on the path of the ranking. Stated in the interface specification and listed
       in Known issues
     - hold checker (counts every thread with a group as holding a position)
   * - Y7
     - With the new ranking, seed 348 of ``urgent_two_threads`` no longer loses an urgent pick beside
       a back-end bus restart, which the test requires at least once
     - minor
     - The design is not at fault. The run is listed in Known issues, and the other three seeds and
       ``urgent_picks`` still reach the case
     - ``urgent_two_threads``

Review of the aligner's shared logic as a unit
----------------------------------------------

The aligner's shared logic (the epoch check of F2, the zeroed data of a faulting window, the FTQ
read-port and extension grants with the extension registers, and the one-hot free counts) was moved
out of ``mnu_align`` into ``mnu_align_share``, so that ``make pnr`` lays out every block, and its
port budget was made from its neighbours' committed budgets (``make budgets
BUDGET_NEW=mnu_align_share``). The change was reviewed from the requirements, the revised
architecture and the layout sections of the Synthesis notes, with no RTL read. The rows give its
findings.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - ``PNR_UNITS`` still named the thirteen units, so ``make pnr`` and ``make pnr-equiv`` neither
       laid out nor proved the new unit, and its budget was not committed
     - serious
     - The unit and its budget were added to the layout
     - ``make pnr``, ``make pnr-equiv``
   * - S2
     - A path that only passes through the new unit is held at both ends by committed budgets that
       were made when the logic had no ports, so its window holds the logic's own delay and little
       more, and a port buffer at each end does not fit
     - serious
     - Laid out with port buffers, the one-hot free-count decode missed by 25.0 ps at the slow
       corner. The unit's ports are left without buffers of their own, because the driving cell and
       load of its constraints already stand for its neighbours' port buffers. It meets at both
       corners. The budget script checks each border pair, not a path through the new unit
     - ``make pnr UNIT=mnu_align_share``
   * - S3
     - The Synthesis notes still said that the glue of ``mnu_align`` is not laid out and that the
       layout covers thirteen units
     - moderate
     - The notes, the README and the known issues were brought up to date
     - document review
   * - S4
     - The architecture named the epoch check an F1 check, the notes an F2 check
     - minor
     - The check runs in F2 on each arriving window against the thread's epoch of the F1 cycle. The
       architecture says so
     - document review
   * - S5
     - That the move changed no behaviour rested on simulation alone
     - moderate
     - ``mnu_align`` before and after the move, with its thread aligners and parcel decoders as
       black boxes, was proved equivalent by the equivalence checker, register by register, and
       three one-operator faults planted in a copy of the new unit were each found
     - the proof recorded in the Synthesis notes (Sign-off)
   * - S6
     - Every unit output is timed against one 10 fF load, while some outputs of the new unit reach
       four thread aligners, the parcel decoders and the FTQ. The nets between units are laid out by
       no run
     - moderate
     - Not changed. The nets between units are listed in Known issues
     - none
   * - S7
     - Neither document says which threads win the two extension ports when three or four threads
       cut a straddling instruction in one cycle, while the interface specification says the FTQ
       takes an extension one cycle after its cut
     - minor
     - Not changed, because the move kept the grant order as it was. Listed in Known issues
     - none

Review of the urgent yield
--------------------------

The yield of an urgent thread to a back-end restart whose bus claim lost (Interface specification,
Classes and order) was reviewed from the revised specification and architecture, with every case
worked by hand from the written rules and no simulation. Cycle 0 is the cycle of a restart's redirect
on ``redirect_i``, so its squash cycle is cycle 1, and a window issued in cycle *k* puts its target
on the port in cycle *k* + 5. Bank X + 1 is the bank of the window after one in bank X. The rows
count restarts pending for fetch in one cycle, as the unit tests do. The RTL was not changed by
this review, and the cases that name a unit test were run on it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - Fault present, not caused by the yield. Threads 0 (back end) and 1 (predecode) are squashed
       into bank X in one cycle. Thread 0's bus restart takes the bank and thread 1 is picked as a
       Restart candidate. In the next cycle that pick issues, but thread 1 is still pending for
       fetch until the end of the cycle, so its next window, in bank X + 1, is picked in the
       Restart class and leads. The back-end restart of thread 2, squashed a cycle later into bank
       X + 1, is the only restart pending for fetch and loses its bus claim to that pick. It fetches
       a cycle after its squash cycle, and its target is on the port in cycle 7 against 6. A thread
       whose restart pick is in the pick register stays in the Restart class for one more pick,
       while one whose bus restart issues leaves it at once
     - serious
     - Not fixed, because the unit is being laid out. Treating a thread whose restart pick is in the
       pick register and not dropped as served in the pick, as proposed, was not built. Listed in
       Known issues
     - unit tests fetch_bound (the trace) and fetch_bound_late (the restart a cycle late, failing
       and listed)
   * - U2
     - A predecode restart loses its bus claim to a back-end restart in bank X, and the back end then
       redirects a thread into bank X in every cycle. Each back-end restart loses its squash cycle to
       the restart pick of the one before, so every redirect reaches the port in cycle 7 with two
       restarts pending
     - serious
     - Not fixed, the chain of R3. Listed in Known issues
     - not tested as a chain, because each link is the case of R2 that fetch_bound_late shows
   * - U3
     - With three restarts pending a predecode restart can cost 6 against 5, depending on how the
       restarts pending at once are counted
     - moderate
     - Not changed. The unit tests count restarts pending for fetch in one cycle, while the top-level
       harness counts a restart from its redirect or squash until its target transfers, and the
       class table does not say which. Listed in Known issues
     - not tested, because the review gave no sequence and its verdict depends on the count
   * - U4
     - Fault present. The yield moves the late cycle to the next back-end restart into the bank.
       Threads 0 and 1 are squashed into bank X, thread 0 wins and thread 1's restart pick issues in
       the next cycle, when the back-end restart of thread 2 is squashed into bank X and thread 3 in
       bank X reaches the urgent wait. Thread 3 yields, and thread 2 is picked and fetches a cycle
       after its squash cycle (target in cycle 7). Thread 3, now insistent, takes bank X in the pick
       of the next cycle ahead of the back-end restart of thread 0 squashed then, which fetches two
       cycles after its squash cycle (target in cycle 8). No cycle has more than two restarts
       pending for fetch. By the review's count without the yield the first restart is at 8 and the
       second at 6, so the worst stays 8. The specification's remark that the yielding restart
       meets the bound of three restarts pending held only for the traced seed 7043 of
       ``all_threads_redirected``
     - moderate
     - The remark was corrected in the specification and the architecture. No rule was changed.
       Listed in Known issues. The case without the yield was not simulated, because the RTL has no
       switch for it
     - unit tests fetch_bound (the trace) and fetch_bound_late (both restarts late, failing and
       listed)
   * - U5
     - A write that sets a thread's enable in cycle *m* makes the thread a candidate in cycle *m*
       (``obs_fetchable`` high, a measured waiting cycle), while the wait count takes the enable as
       written up to the cycle before and starts a cycle behind. With the bound tight, the worst
       wait after an enable write could be 17 cycles
     - moderate
     - The lag is present, as F7 and R7 found, and is not changed. The 17 cycles do not hold. The
       wait proof counts the write cycle, takes register writes as free inputs and proves the bound
       of 16 cycles at the urgent wait of 8 on the current RTL. In the directed case the thread
       turns urgent after 9 measured waiting cycles and is served after 10. Listed in Known issues
     - unit test fetch_wait (thread enabled by a register write); formal proof of the fetch wait
       bound
   * - U6
     - No fault. A yield and a lost urgent pick in one wait: the yield sets the insistent flag, and
       an insistent pick leads every claim, so it is never lost
     - minor
     - None needed
     - unit test fetch_bound (the yielding thread is insistent and its next pick leads); formal proof
       of the fetch wait bound
   * - U7
     - No fault. Two urgent threads in the bank of such a restart both yield and both turn
       insistent, and neither yields again in its wait
     - minor
     - None needed
     - formal proof of the fetch wait bound, with no directed case
   * - U8
     - No fault. A yield in the cycle in which the wait count returns to 0 leaves the flag clear,
       because the flag is kept only while the thread waits
     - minor
     - None needed
     - not tested directly. The yield sets the flag through the term that a lost pick uses, which
       fetch_bound checks in a cycle that ends the wait
   * - U9
     - No fault. A yield to a restart that is then killed costs the yielding thread one cycle, once
       in a wait
     - minor
     - None needed
     - formal proof of the fetch wait bound, with no directed case
   * - U10
     - No fault. A thread start yields as any back-end restart does, and a stop has no bus restart to
       yield to
     - minor
     - None needed
     - formal proof of the fetch wait bound, with no directed case
   * - U11
     - No fault. Predecode restarts into one bank cause no yield, because only a back-end restart does
     - minor
     - None needed
     - unit test fetch_sel (random traffic against the model), and the assertion that a thread yields
       only to a back-end restart, bound in every simulation
   * - U12
     - No fault for any ``AGING_LIMIT`` from 1 to 11
     - minor
     - None needed
     - formal proof of the fetch wait bound, whose register writes are free inputs

Review of the falling level and the holder new to the port
----------------------------------------------------------

The revision that sets the level from the last four gaps, counts on from 8 after a receipt in a cut
pause's last cycles and ranks a holder new to the port below held threads was reviewed from the
interface specification and the architecture, with a cycle model of the written rules. No RTL was
read, and the first text it read still let a holder new to the port move the turn pointer. Its
cases were then replayed on the RTL from reset in the unit test ``deliver``. In the cases,
"ready ≡ *a* mod *P*" means a ready in the cycles whose number since reset is *a* modulo *P*. Every
thread holds slots from reset, and no thread is aged or restarting.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Z1
     - Threads 0, 1 and 2 ready ≡ 0 mod 15, ≡ 6 mod 12 and ≡ 13 mod 24, thread 3 ≡ 5 mod 7. A
       holder new to the port moved the turn pointer back from 3 to 1, and thread 3 went 34 cycles
       without a transfer, against 32, repeating every 840 cycles
     - serious
     - Already fixed before the review: a holder new to the port leaves the turn pointer alone.
       Replayed on the RTL before the change of Z2, thread 3 went at most 27 cycles without a
       transfer, and no shift of the pattern by 0 to 839 cycles went further. After it, 20 cycles
     - unit test deliver (holder new to the port moves the turn)
   * - Z2
     - Threads 0, 1 and 2 ready ≡ 6 mod 19, ≡ 6 mod 24 and ≡ 3 mod 15, thread 3 ≡ 1 mod 5. After
       thread 3 transfers, a holder new to the port takes its position, the other keeps a held
       thread for 6 more offers, and then threads 0, 1 and 2 each stay 8 cycles by the round robin.
       Threads 1 and 2 had each stayed as holders, which used no turn. The model gave 35 cycles, and
       36 at worst over about 10,000 random cases. The architecture's argument left out the held
       remainder and the holder stays
     - serious
     - The RTL gave 24 cycles for the case, also with the pattern shifted by 0 to 399 cycles. The
       bound stays at 32. In the rest, a thread that asks
       for the long hold goes after the other threads while its back end looks slow (a last gap
       above 8 cycles or no ready for 8), so a slow thread that was cut no longer comes back by the
       round robin after each pause. The rule proposed, the ask alone, let a thread that had asked
       while slow wait 59 cycles after its back end turned to gaps of at most 8 (unit test seed 2).
       The case now gives 19 cycles. A search in a copy of the unit test, outside the suite, of
       1,500 sets from reset (one thread ready once in 2 to 8, three once in 9 to 30) and 300 sets
       beside random gaps gave at most 31 cycles, against 31 and 32 before the change. The
       architecture gives the argument again (Deliver)
     - unit test deliver (held remainder and holder stays, random gaps beside slow threads)
   * - Z3
     - Threads 0, 1 and 2 ready ≡ 10 mod 11, ≡ 6 mod 21 and ≡ 22 mod 24, thread 3 ≡ 3 mod 5. Thread
       1 receives the long hold in the cycle of its 8th refused offer. The specification's rank of a
       holder new to the port covers only a hold received off the port, and the architecture's
       displaced thread made it rank as the holder, which displaced thread 3 for 34 cycles (40 at
       worst). As a holder new to the port the model gave at most 30. The hold checker saw the
       design rank a displaced held thread that then received the hold with held threads, and a
       thread cut in the cycle of its receipt below them
     - moderate
     - One rule in both documents: a thread that receives the long hold in a cycle whose choice does
       not place it is a holder new to the port until it is placed. It ranks neither as a holder
       that lost its place nor as a displaced held thread. The RTL keeps it in a register of its
       own. Replayed, thread 3 went at most 24 cycles without a transfer before and after the
       change, and before it also with the pattern shifted by 0 to 399 cycles
     - unit test deliver (cut in the cycle of the receipt), hold checker
   * - Z4
     - "Between readies L only rises, by one at each hold that ends without a transfer" also reads
       as covering cut holds, which keep the level
     - minor
     - The specification says each long hold that uses all its offers, and that a cut hold keeps
       the level
     - document review
   * - Z5
     - For a gap of 16,777,209 cycles or more no level has a long hold of at least the gap and 8
     - minor
     - The specification sets the level to 21 then
     - document review
   * - Z6
     - The gap that the first ready after reset ends was not defined
     - minor
     - The specification counts it from reset, as the design and the hold checker do
     - document review, hold checker
   * - Z7
     - Whether a thread that transfers in the cycle in which the holder gives up the long hold can
       receive it was not stated
     - minor
     - It cannot, because the transfer ends its ask in that cycle. The specification says so
     - document review
   * - Z8
     - "High in exactly one cycle of every P" also covers a ready once in each aligned block of P
       cycles at varying offsets, whose gaps range up to 2P - 1 and which the level set from four
       gaps does not follow
     - minor
     - The slow rows now require readies exactly P cycles apart, and the specification says that
       the other pattern is not covered
     - document review
   * - Z9
     - No fault. Over its random cases the model found no level too low for a periodic pattern,
       no held-low share above one cycle in eight and no holder new to the port left without a
       transfer
     - none
     - None needed
     - unit test deliver (slow rows and held-low rows)

Review of the late asker
------------------------

The rule that ranks a thread that asks for the long hold after the rest while its back end looks
slow was reviewed from the interface specification and the architecture by hand, with nothing run.
Its cases were then replayed on the RTL from reset in the unit test ``deliver``, seeds 1 to 5. In
the cases, thread 0 is slow at level 7 (a long hold of 1,024 offers) and holds the long hold from
before cycle *c* until its ready in *c* + 679. Threads 1 and 2 are ready in the cycles *c* + 8\ *m*.
Thread 3 was slow, was cut while thread 0 held the long hold, and still asks in the pause of that
cut hold at *c*. From *c* on its ready is high in the same cycles as that of threads 1 and 2. No
thread is aged or restarting unless a case says so.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - "``gap_q`` at 8 or more" in the architecture reads as if a back end ready exactly 8 cycles
       apart looks slow in each of its ready cycles. Thread 3 would then never be placed while
       threads 1 and 2 take the free position, with no transfer until thread 0's ready
     - serious if the RTL counted so
     - The RTL does not. ``gap_q`` is 0 in the cycle after a ready and 7 in the ready cycles of a
       back end ready every 8, so from *c* + 9 thread 3 is not ranked late. Its longest run
       without a transfer from *c* + 9 was 23 cycles, as for threads 1 and 2. The architecture now
       defines ``gap_q`` exactly
     - unit test deliver (late asker turns to a ready once in 8)
   * - K2
     - The change from slow to once in 8. In the choice of *c* + 8 thread 3 still goes after the
       others by its last gap, which its ready in *c* ended. Thread 1 is placed for *c* + 9 to
       *c* + 16, the turn pointer then sits at 2 and thread 2 is placed for *c* + 17 to *c* + 24.
       Thread 3 is placed for *c* + 25 to *c* + 32 and transfers in *c* + 32, so it holds slots in
       *c* to *c* + 31 with no transfer while its ready is high at least once in every 8 cycles.
       Row 1 stated no warm-up
     - moderate
     - The RTL does as traced, on every seed. With thread 2 on the port at *c* thread 3 transfers
       in *c* + 24. The registers cannot tell a slow back end whose ready came early from one that
       turned fast, and clearing the rank in the ready cycle would bring the ready of a thread off
       the port into the ranking. The RTL is kept. Row 1 is stated from the cycle after the
       thread's second ready for a thread that asks before it, and the known-issues list gives the
       case as a limit
     - unit test deliver (late asker turns to a ready once in 8), known-issues list
   * - K3
     - The specification left open whether "its last gap", read in a ready cycle, includes the
       gap that this ready ends
     - minor
     - It does not. The last gap is the gap that the latest ready before this cycle ended, and the
       specification says so
     - document review
   * - K4
     - The second way in. A thread ready once in 8 loses its place in the middle of a short hold
       to an aged or restarting thread, and its ready comes while it is off the port. It then asks
       off the port with a count of 0, is no longer displaced, and ranks late
     - moderate if the RTL cleared the mark
     - The RTL keeps ``displaced_q`` through the ready until the thread is placed again, and a
       displaced thread is never ranked late. With thread 3 aged for 24 cycles over thread 1's
       ready, thread 1 was displaced and asked at that ready, was not ranked late in any cycle
       after the aged stretch, and went at most 15 cycles without a transfer from its end
     - unit test deliver (thread ready once in 8 displaced from its short hold)
   * - K5
     - No fault. The review found no starvation of slow threads in rows 2 and 3, no fault in the
       held-low row or in the receipt of the long hold in a cut hold's pause, and checked the top
       period of 2\ :sup:`24` cycles
     - none
     - None needed
     - document review
