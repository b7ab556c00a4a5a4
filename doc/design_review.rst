Design review
=============

The architecture plan was reviewed before design work by reviewers who had only the requirements and
the plan, and a second time later from the same two documents. Each row gives the failing case they
showed, its severity, the change made or the reason for none, and the test or run that covers it.
The tests named are run by ``make test``.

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
     - top test redirect_latency (fails, listed as a known issue); unit test fetch_sel (restart order)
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
     - unit test ftq (redirect on the youngest of 16; second redirect on a redirect-opened 16th entry)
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
