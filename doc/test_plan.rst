Test plan
=========

The block is verified at three levels. Unit testbenches drive one unit each against an independent
model in the testbench. The top-level harness runs four RISC-V programs on the whole block and checks
every slot against the Spike commit log of its thread. Formal proofs and one-line mutants check the
properties and tests themselves, and coverage shows what the simulations reached.

Checks
------

.. list-table::
   :header-rows: 1

   * - Command
     - What it checks
   * - ``make test-unit``
     - Every unit against its testbench model, with random phases, directed cases for the design
       review findings and reset in mid-traffic
   * - ``make test-top``
     - The whole block on the programs of ``dv/tests/cases`` and on generated random programs
       (``dv/tests/gen_random.py``), with back-end redirects, retirements,
       traps and fences, out-of-order L2 and L2 TLB answers, register traffic and the measured targets
   * - ``make formal``
     - FTQ pointer discipline, one prediction per thread in the predictor, the fetch wait bound and
       one MSHR per line, on reduced builds, and bound as assertions into the simulations. The wait
       bound comes with invariants proved on their own: wait counts and classes, the fetch and
       restart order, the urgent pick, the issue of lead picks, the loss of urgent picks only to a
       back-end restart and the insistent flag. The bound is proved at the urgent wait of 8
   * - ``make mutants``
     - That each unit test, started from the same random state as in ``make test``, kills the
       one-line faults of the mutant table
   * - ``make coverage``
     - Line and branch coverage of every RTL file (90% each and in total) and every cover point
       below, over the unit and top-level tests merged

Selection policies
------------------

The reference model of the top-level harness works out every pick of the predictor slot and of both
fetch slots from the rules of the specification (Selection policies) and compares it with
``pred_req``, ``fetch_req`` and ``fill_grant`` in every cycle, under whichever policies ``CTRL``
selects at the time. The fetch pick of each cycle is kept as the pick register, and in the next cycle
the model grants its claims beside the bus restarts, drops and loses picks as the specification
states, and compares the result with both ports and ``fill_grant``. It also checks
``obs_pred_eligible``, ``obs_fetchable`` and ``fetch_issue`` exactly. It reads the policy inputs at
the observation points (``fetch_stall`` among them) and keeps the round-robin pointers, wait counts,
fill age, pending restarts and register values itself. A failure names the cycle, the policy, the inputs and both
picks. The check runs in every top-level test. You can turn it off for one test with
``policy_check=0`` in its line of ``dv/tb/tests.list``, and no listed test does.

The model's self-test (``make ref-model-selftest``) feeds each prediction policy, its tie-break and
the cycle its count comes from, a parcel moved between two entries, a ``CTRL`` write, bus restarts,
a picked restart and a slot held empty for a passed-over one, forced training, and each fetch class
and policy. For the fetch pick it also feeds the one-cycle delay to the ports, a restart held in its
class until its issue cycle ends, the room of a thread whose pick of the cycle before is still
served, a stall and a lost pick that drop the next pick, an urgent thread ahead of older restarts,
an urgent thread that yields to a back-end restart whose bus claim lost, an aged fill write, a bus
restart over a policy pick, a bus restart cancelled by a back-end redirect, and a restart to the
last parcel of a window on the bus and as a pair of picks. It checks that a wrong pick fails in each
case.

The cases of the fetch issue below follow the claim ranks and the insistent thread of the Interface
specification (Fetch issue and Aging). In each the urgent thread waits without room for 11 cycles
first. Each case also runs with the ports of a wrong ranking in its deciding cycle and must fail
there. Every case that expects no error fails on the ranking before the revision, which put all
urgent and restart picks ahead of the bus restarts and pick 0 ahead of pick 1.

.. list-table::
   :header-rows: 1

   * - Case
     - Expected in F0
   * - A back-end bus restart in the bank of an urgent pick, with the urgent thread's younger window
       in pick 1
     - The bus restart issues alone, and the urgent pick is lost, so its thread turns insistent
   * - The insistent thread's next urgent pick in pick 1, a thread with a longer wait in pick 0, and a
       second back-end bus restart in the insistent pick's bank
     - The insistent pick on port 0, the other urgent pick on port 1, and the bus restart lost
   * - The insistent thread served, then urgent again 11 cycles later beside a third back-end bus
       restart in its bank
     - The flag ended with the wait count, so the bus restart wins again
   * - The urgent pick lost in a cycle with ``be_ready`` of its thread low, and the thread's next
       urgent pick beside a back-end bus restart
     - The wait and the flag end in the same cycle, so the bus restart wins
   * - The thread whose urgent pick is lost offers no first window in that cycle
     - It keeps waiting while its pick is held, and is urgent and insistent in the next pick
   * - A predecode restart picked in its squash cycle in pick 1, an urgent pick in pick 0, and a
       back-end bus restart of the next cycle in the restart's bank
     - The restart pick on port 0, the urgent pick on port 1, and the bus restart lost
   * - The same with a restart pending since the thread's start
     - The same

The model counts the urgent picks lost, the cycles in which an urgent pick is lost while a back-end
bus restart issues, the urgent picks of an insistent thread that issue, and the urgent threads that
yield to a back-end restart. Every top-level run prints them on the model's line of urgent fetch
picks.

The top-level tests ``urgent_picks`` and ``urgent_two_threads`` keep one or two threads last under
ICOUNT while the back end redirects and restarts the others, and write ``AGING_LIMIT`` to 11, above
the urgent wait, so a served urgent thread falls back to the class Others. With ``cut_urgent=1`` the
back end also cuts a thread whose next target lies in the bank of a thread that has waited the
urgent wait, in the cycle of that thread's urgent pick, so the cut's bus restart meets the urgent
pick in F0. A test fails when the model counted less than it names:

.. list-table::
   :header-rows: 1

   * - Option
     - Counted by the reference model
   * - ``min_urgent_picks``
     - Checked fetch picks with an urgent thread in either slot
   * - ``min_backend_over_urgent``
     - Cycles in which an urgent pick is lost while a back-end bus restart issues
   * - ``min_insistent_picks``
     - Urgent picks of an insistent thread that issue The
top-level test ``policy_switch`` writes ``CTRL`` through every pair of policies and
``AGING_LIMIT`` through values inside and outside its clamp, about every 250 cycles in
mid-traffic. It fails unless at least 40 writes have checked picks with two or more contenders
within 32 cycles on both sides, and at least 20 picks were decided by each prediction policy, each
fetch policy and the aging override.

Cover points
------------

The cover points are concurrent cover properties in bind modules (``dv/coverage/cover``), one file per
unit. They are compiled only into the coverage builds. ``make coverage`` lists each point with its hit
count, summed over every unit and top-level run, and fails when a point is never reached or is
missing from the data. A point that no test reaches yet is listed in the known issues as
``cover:NAME``, which keeps it in the report without failing the run.

Corner cases of the requirements:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Situation
   * - ``cover_hazard_redirect_p3``
     - A squash reaches a thread whose prediction is in P3 while a training write hits its row, in
       this cycle or the one before
   * - ``cover_straddle_upper_itlb_miss``
     - A 32-bit instruction at page offset 0xFFE is delivered, and the first window of the next page
       stalled for a walk
   * - ``cover_straddle_upper_fault``
     - A 32-bit instruction at page offset 0xFFE is delivered with its fault on the upper half
   * - ``cover_fence_i_during_fill``
     - fence.i reaches the cache while a fill is in flight
   * - ``cover_two_asids_same_ppn``
     - An ITLB hit while an entry of another ASID maps the same physical page
   * - ``cover_max_stream_compressed_branch``
     - A compressed control transfer in the last parcel of a 128-parcel entry reaches predecode with
       the length known

Design review findings of the first and second reviews, one point for the situation of each failing
case (Design review, First review and Second review). The findings of the later reviews (Pipeline
revision review, Restart length in the first cut review, One-cycle-ahead fetch pick review) name the
tests that cover them in their own tables and have no cover points here, except F1 of the Review of
the fetch pick and predecode redirect revisions, whose two points close the table. R19 has none, because it concerns where the tag storage is placed, not a situation in
simulation. The unit test ram_sp and ``make elab`` check it. R20 is not covered by a test.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Situation
   * - ``cover_R1_two_misses_one_line``
     - Both cache ports miss on one line in one cycle, neither killed
   * - ``cover_R2_call_retires_at_checkpoint``
     - A call retires while P3 writes a result for its thread whose stack top is the call's node
   * - ``cover_R3_two_restarts_one_cycle``
     - Two fetchable threads have restarts pending in one cycle
   * - ``cover_R4_redirect_before_restart_prediction``
     - A redirect reaches a thread whose previous restart has not yet been granted P1
   * - ``cover_R5_redirect_on_youngest_of_full_queue``
     - A squash names the youngest entry of a full FTQ
   * - ``cover_R6_younger_hit_killed``
     - The younger window of a thread hits while the older one stalls, and is killed
   * - ``cover_R7_fall_through_inside_32bit``
     - The aligner extends an entry whose fall-through end lies inside a 32-bit instruction
   * - ``cover_R8_last_parcel_restart_pair``
     - A restart to the last parcel of a window issues both windows from the squash bus in one cycle
   * - ``cover_R8_held_restart_pair``
     - A pending restart to the last parcel of a window is picked with both windows
   * - ``cover_R9_enable_cleared_running``
     - A running thread's enable is cleared
   * - ``cover_R10_prediction_last_free_entry``
     - The policy predicts into a thread with one free FTQ entry
   * - ``cover_R11_forced_training_held``
     - A forced training access waits because more than two threads are eligible
   * - ``cover_R12_urgent_over_restart``
     - A thread at the urgent wait takes a slot while another thread's restart waits
   * - ``cover_R13_miss_joins_dropped_fill``
     - A miss joins an MSHR whose fill fence.i dropped
   * - ``cover_R14_prediction_unwritten_rows``
     - A prediction reads rows of both levels that were never written
   * - ``cover_R15_other_half_error``
     - The second half of a fill returns an error after the first half was written without one
   * - ``cover_R16_miss_beside_foreign_walk``
     - An ITLB miss finds a walk of the same page for another thread, or one stopped by sfence.vma
   * - ``cover_R17_predecode_redirect_held_slots``
     - A predecode redirect while older slots of its thread wait in the skid buffer
   * - ``cover_R18_trap_entry_after_open_stream``
     - Training receives a trap-ended entry while a fall-through stream of its thread is open
   * - ``cover_S1_transfer_held_length_unknown``
     - Predecode holds a control transfer because the entry length is not yet known
   * - ``cover_S2_speculative_window_dropped``
     - A speculative window misses, needs a walk or faults, and is dropped
   * - ``cover_S3_empty_trap_entry_retired``
     - An entry of length 0 retires
   * - ``cover_S4_miss_beside_other_asid_walk``
     - An ITLB miss finds a walk of the same page and thread under another satp
   * - ``cover_S5_two_windows_same_bit5``
     - Two windows issue in one cycle with equal VA bit 5
   * - ``cover_S6_predecode_restart_before_backend``
     - A back-end restart arrives while another thread's predecode restart is pending
   * - ``cover_T2_claim_cancelled``
     - A back-end redirect on the port cancels its thread's restart on the squash bus
   * - ``cover_T3_pick_lost``
     - A registered pick loses its bank or port to a restart on the squash bus
   * - ``cover_T4_two_bus_restarts``
     - Two restarts issue from the squash bus in one cycle
   * - ``cover_T10_fill_aged``
     - A fill write that has waited four cycles takes its bank
   * - ``cover_F1_backend_over_urgent``
     - A back-end restart on the squash bus takes the bank or port of an urgent pick, whose thread
       turns insistent
   * - ``cover_F1_insistent_granted``
     - The urgent pick of an insistent thread issues

Restarts and the predictor slot:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Situation
   * - ``cover_picked_restart_killed``
     - A restart that waits past its squash cycle is the oldest of a thread without a back-end redirect
       on the port in the cycle before, and a squash or its thread's back-end redirect on the port
       kills it in the cycle of the slot picked for it
   * - ``cover_p1_empty_threads_eligible``
     - P1 holds no request while ``obs_pred_eligible`` names a thread

Both points read only the nets of the Interface specification (Observation points) and the ports.
The slot is chosen one cycle ahead, so that choice cannot see a squash or a redirect of the slot's own
cycle. The top-level test picked_restart_cuts reaches both points on every seed, because its back end
redirects the thread whose waiting restart holds the slot of that cycle.

Redirect cause against pipeline state: ``cover_redirect_CAUSE_STATE`` for the pairs below, 64 points.
The state is sampled in the squash cycle, one cycle after a back-end redirect and in the cycle that
thread control takes a predecode redirect. Thread stop has no ``p1`` point. The stop clears the
thread's running state in the cycle its squash is registered, so in the squash cycle the predictor
cannot choose the thread. The back-end causes have no ``f1`` point, because the redirect on the port
cancels its thread's fetch claims in its own cycle. The assertion ``assert_backend_squash_no_f1``
checks instead that a back-end squash never finds a window of its thread in F1.

.. list-table::
   :header-rows: 1

   * - CAUSE
     - Redirect
   * - ``mispredict``, ``trap``, ``trap_return``, ``fence_i``, ``sfence_vma``, ``thread_start``,
       ``thread_stop``
     - Back-end causes 0 to 6
   * - ``predecode``
     - Predecode redirect
   * - **STATE**
     - **Thread's state**
   * - ``p1``, ``p2``, ``p3``
     - A prediction of the thread in P1, P2 or P3
   * - ``f1``, ``f2``, ``f3``
     - A window of the thread in F1 (cache lookup) or F2 (cache response to the aligner), or
       instructions of the thread queued in the aligner for F3 (the F3 group itself is gated by the
       squash in that cycle)
   * - ``miss_wait``, ``walk_wait``
     - The thread waits for a fill or a walk
   * - ``ftq_full``
     - The thread's FTQ holds 16 entries

Policies, resources and faults:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Situation
   * - ``cover_pred_policy_round_robin``, ``_icount``, ``_ftq_entries``, ``_ftq_insts``
     - A prediction issues while that prediction policy is selected
   * - ``cover_fetch_policy_icount``, ``cover_fetch_policy_round_robin``
     - A window issues while that fetch policy is selected
   * - ``cover_aging_override``
     - An aged or urgent thread takes a fetch slot from a thread that the policy alone would have
       chosen
   * - ``cover_ftq_full``
     - An FTQ holds 16 entries
   * - ``cover_all_mshrs_busy``
     - All eight MSHRs are busy
   * - ``cover_both_walks_busy``
     - Both walks are busy
   * - ``cover_axi_error_critical_half``, ``cover_axi_error_other_half``
     - A fill writes a half line with an error, as the first (critical) half or after the other half
   * - ``cover_sfence_addr``, ``_asid``, ``_addr_asid``, ``_all``
     - sfence.vma by address, by ASID, by both, or of all entries
   * - ``cover_walk_page_fault_4k``, ``_2m``, ``_1g``
     - A walk answers a page fault at the level of that page size
   * - ``cover_walk_access_fault_4k``, ``_2m``, ``_1g``
     - A walk answers an access fault at the level of that page size
   * - ``cover_perm_fault_4k``, ``_2m``, ``_1g``
     - A fetch hits an ITLB entry of that size and fails the X, U or A check (an entry of a 512 GB
       leaf counts as 1 GB, the piece that it maps)

The level of a faulting walk is the level of the entry whose read or check failed, as the testbench's
L2 TLB model reports it. The top-level test cov_vm_faults reaches each fault kind at each size with
the program of the same name. cov_walk_redirects retires fence.i and sret at page ends while the
fetch past them waits for a walk. restart_running starts running threads again at random, some of them
after a stop, while walks are slow and the back end is often not ready, so that thread start and thread
stop meet every state of the thread.

stops_in_flight restarts running threads at random cycles while all four threads fetch at full
rate. Three restarts in four stop the thread first and start it a few cycles later, so that the
stops meet windows in every fetch stage. A stop on the port removes its thread's claims in F0 in
that cycle, so the nearest window that a stop can meet was issued in the cycle before. It is in F1
when the stop arrives and in F2 in the squash cycle. The monitor fails the run when a window of the
stopped thread issues in the cycle of its stop, and the test fails unless at least 50 stops met a
window in F1 (``min_fetching_stops``).

urgent_over_restart aims at ``cover_R12_urgent_over_restart``. The harness starves thread 0 of
fetch slots. Another thread whose next instruction lies in the bank of thread 0's first window is
started again there every other cycle, so each pick of thread 0 loses its bank to the restart on the
squash bus. In the cycle after the last of these restarts before thread 0 turns urgent, a third
thread with its next instruction in the same bank has its enable cleared and is started again, so
its restart cannot issue from the squash bus. Its enable is set again for the urgent pick, which then
passes over that restart candidate in its bank. The reference model counts every checked pick in
which an urgent thread is chosen while a candidate of the Restart class is passed over, and the test
fails unless there are at least 10 (``min_urgent_over_restarts``).

Translation in the generated programs
-------------------------------------

The ``random_vm_*`` tests run generated programs in S and U mode under translation. Besides the cover
points above, which count over the whole coverage run, the harness counts what every single run
reaches at the ports, and a test that names a minimum fails the run when a count stays under it.

.. list-table::
   :header-rows: 1

   * - Option
     - Counted at the ports
   * - ``min_walks``
     - Walks answered on the L2 TLB port
   * - ``min_page_sizes``
     - Walks answered without a fault with a 4 KB, a 2 MB and a 1 GB leaf, each
   * - ``min_shared_walks``
     - Walks to a 4 KB leaf that a thread of another ASID walked to before (the shared page of a seed
       pair)
   * - ``min_faults``
     - Fault slots of the commit logs with an invalid or misaligned entry, an access error on a PTE
       read, no X, a U mismatch, no A, and on the upper half of an instruction, each. The kind is the
       first check that fails on the testbench's own walk of the fault address
   * - ``min_fences``
     - ``fence.i`` redirects
   * - ``min_sfence_kinds``
     - ``sfence.vma`` redirects of all entries, by address, by ASID and by both, each
   * - ``min_traps``
     - Trap and trap-return redirects, each
   * - ``min_privileged_slots``
     - Slots transferred in U mode and in S mode, each

Each program moves between six windows (S and U, each with 4 KB, 2 MB and 1 GB pages, the 1 GB S
window global) at the start of every pass of its main loop and at random points, and calls the code
page it shares with the other program of its seed pair. The fault targets are a table of 16 addresses
that the program indexes with its data, besides the same code seen from the other privilege and the
tails of the swap pages, whose last instruction crosses into a page without X or an unmapped one.
The handler changes the swap page entries and then fences with the kind that the caller passes, for
both swap addresses and both of the program's ASIDs, so the specification allows no stale entry to be
used.

Back ends with patterned ready
------------------------------

The Interface specification (Back-end slot port) bounds how often a thread that holds slots
transfers, by the pattern of its ``be_ready_i``. The ``ready_*`` top-level tests drive each thread's
ready in a fixed pattern and judge every thread against the row of that bounds table that its ready
falls in (``judge_bounds=1``). Each test runs hot loops whose code stays cached, with an L2 latency
of at most 4 cycles and no register traffic. Ready is high until cycle 1500. From that cycle, for
the length of the pattern, the threads of the pattern are ready only as the test table below gives,
and the other threads stay ready. After the pattern, ready is high again until the programs end.

The harness sorts the running threads into four rows at the start of the run.

.. list-table::
   :header-rows: 1

   * - Row
     - Threads
     - Judged from
     - The run fails when
   * - Frequent
     - Ready at least once in every 8 cycles, which includes a thread outside the pattern
     - The start of the pattern
     - 32 judged cycles in a row pass without a transfer of the thread
   * - One slow
     - The only thread of the pattern, ready in one cycle of every *P* with *P* from 9
     - 2 *λ*\ (*P*) *P* cycles after the start of the pattern
     - A judged ready cycle of the thread passes without a transfer
   * - Slow set
     - Each of *k* threads ready in one cycle of every *P*\ :sub:`1` to *P*\ :sub:`k`, each from 9,
       when every other running thread is in the frequent row
     - 2 *λ*\ (*P*\ :sub:`max`) *W* cycles after the start of the pattern, where
       *W* = *P*\ :sub:`1` + ... + *P*\ :sub:`k` + 64
     - *W* judged cycles in a row pass without a transfer of the thread
   * - Held low
     - The threads of ``ready_held_low``
     - The start of the pattern
     - The thread is on the port in more than one cycle in eight up to one of its pause ends

*λ*\ (*P*) is the smallest whole number at or above log\ :sub:`2`\ *P*, as in the specification. A
lone slow thread is judged by both the one slow and the slow set rows. Threads outside the pattern
count as always ready only when the line gives ``ready=100``, as every ``ready_*`` line does. A
thread whose ready falls in no row is printed as such and held to the wait limit alone, which
happens in none of the tests below. A row also fails the run when it judged fewer cycles than one
window (frequent and slow set), no ready cycle (one slow) or no pause end (held low), to avoid a
row that passes without being judged.

.. list-table::
   :header-rows: 1

   * - Test
     - Ready under the pattern
     - Cycles
     - Rows
   * - ``ready_round_robin``
     - Thread t in the cycles whose number modulo 4 is t
     - 2000
     - Frequent
   * - ``ready_three_threads``
     - Thread t of 0 to 2 in the cycles whose number modulo 3 is t (thread 3 is idle)
     - 2000
     - Frequent
   * - ``ready_one_in_3``
     - Thread 0 in the cycles whose number modulo 3 is 0
     - 2000
     - Frequent
   * - ``ready_one_in_4``
     - Thread 1 in the cycles whose number modulo 4 is 1
     - 2000
     - Frequent
   * - ``ready_one_in_5``
     - Thread 3 in the cycles whose number modulo 5 is 3
     - 2000
     - Frequent
   * - ``ready_pairs``
     - Thread t in the cycles whose number modulo 4 is t or (t + 1) mod 4
     - 2000
     - Frequent
   * - ``ready_one_in_12``
     - Thread 2 in the cycles whose number modulo 12 is 2
     - 2000
     - One slow and slow set for thread 2, frequent for the others
   * - ``ready_one_in_30``
     - Thread 0 in the cycles whose number modulo 30 is 0
     - 2000
     - One slow and slow set for thread 0, frequent for the others
   * - ``ready_stall_redirects``
     - Thread t of 0 and 1 in the cycles whose number modulo 12 is t
     - 14000
     - Slow set for threads 0 and 1, frequent for 2 and 3
   * - ``ready_one_in_130``, ``ready_one_in_200``, ``ready_one_in_400``
     - Thread 3 once in 130, 200 or 400 cycles, from the first cycle of the pattern
     - 3500, 4800, 11200
     - One slow and slow set for thread 3, frequent for the others
   * - ``ready_three_slow``
     - Threads 0, 1 and 2 with periods 15, 30 and 30 and phases 14, 26 and 28
     - 4000
     - Slow set for threads 0 to 2, frequent for 3
   * - ``ready_three_slow_b``
     - Threads 0, 1 and 2 with periods 24, 40 and 9 and phases 21, 29 and 4
     - 4000
     - Slow set for threads 0 to 2, frequent for 3
   * - ``ready_three_slow_c``
     - Threads 0, 1 and 2 with periods 9, 37 and 64 and phases 0, 20 and 63
     - 5000
     - Slow set for threads 0 to 2, frequent for 3
   * - ``ready_three_slow_drawn``
     - Threads 0, 1 and 2 with periods from 9 to 64 and phases drawn from the seed, on six seeds
     - 5000
     - Slow set for threads 0 to 2, frequent for 3
   * - ``ready_two_slow``
     - Threads 1 and 2 with periods 13 and 39 and phases 3 and 5
     - 4500
     - Slow set for threads 1 and 2, frequent for 0 and 3
   * - ``ready_two_slow_15_38``
     - Threads 1 and 2 with periods 15 and 38 and phases 2 and 9
     - 4500
     - Slow set for threads 1 and 2, frequent for 0 and 3
   * - ``ready_two_slow_20_40``
     - Threads 1 and 2 with periods 20 and 40 and phases 0 and 10
     - 4500
     - Slow set for threads 1 and 2, frequent for 0 and 3
   * - ``ready_two_slow_55_38``
     - Threads 1 and 2 with periods 55 and 38 and phases 7 and 30
     - 4500
     - Slow set for threads 1 and 2, frequent for 0 and 3
   * - ``ready_four_slow``
     - Threads 0 to 3 with periods 11, 23, 37 and 50 and phases 0, 5, 12 and 30
     - 4500
     - Slow set
   * - ``ready_held_low``
     - Thread 3 held low
     - 4000
     - Held low for thread 3, frequent for the others
   * - ``ready_held_low_two``
     - Threads 2 and 3 held low
     - 4000
     - Held low for threads 2 and 3, frequent for 0 and 1
   * - ``ready_held_low_three``
     - Threads 1, 2 and 3 held low
     - 4000
     - Held low for threads 1 to 3, frequent for 0
   * - ``ready_held_low_pause_end``
     - Threads 2 and 3 held low, at other seeds
     - 4000
     - Held low for threads 2 and 3, frequent for 0 and 1

A thread with a period of its own is ready once in every period, in the cycles whose offset from
the start of the pattern modulo the period is its phase. ``ready_three_slow`` and
``ready_three_slow_b`` take the periods and phases of the two cases of three slow threads in the
unit test ``deliver``. The thread that runs ``hot_loop_c`` is restarted at every exit of its inner
loop, so the tests from ``ready_one_in_130`` on give it a slow or held back end, where its restarts
leave out few cycles of the other threads.

Cycles left out
~~~~~~~~~~~~~~~

The harness leaves out the cycles in which a row does not apply, because the bounds hold only while
no other thread ranks ahead of the judged one. A cycle is left out for one of three reasons, and
each is counted under the first that applies:

* The judged thread is restarting.
* Another thread is restarting.
* Other threads have a wait count at ``AGING_LIMIT`` or above in this cycle or the one before.
  One such thread is enough for the frequent row, and two are needed for the slow rows. The cycle
  before counts because the port of a cycle is chosen in the cycle before it.

A restart lasts from its squash on the squash bus until the slot at its target is on the port. A
predecode squash can leave older slots of the thread in place, which go first. While the thread
offers those slots, it counts as restarting only in a cycle in which it comes back to the port,
because only then does it rank out of turn. The wait counts are those of the reference model. The
specification lets the slow rows hold while at most one other thread is aged or restarting, but the
harness leaves out every cycle in which another thread restarts, and therefore judges fewer cycles
than the specification would allow.

A window of the frequent or slow set row is judged only when the row applies in each of its
cycles. A left-out cycle starts the count of cycles without a transfer again. The one slow row
judges only the thread's own ready cycles that are not left out. When the harness sees only the
ports (``--ports-only``, as in the gate-level run), squashes and wait counts are not observed and
no cycle is left out.

Threads held low
~~~~~~~~~~~~~~~~

A thread held low never transfers. Its share of the port is judged instead. A pause end is
taken where the thread comes back to the port after 56 or more cycles off it, because no pause is
shorter. At each pause end, the thread must have been on the port in at most one cycle in eight
since the start of the pattern or since its last back-end squash, whichever is later. At the end
of the pattern, the thread may exceed one in eight over that stretch only by the cycles it spent
on the port after its last pause end. These cycles belong to one hold, which must not exceed
8 x 2\ :sup:`L` offers, where *L* is the number of pause ends and back-end squashes before it, at
most 21.

Two threads held low pass the long hold between them, and it can reach one of them at the very end
of its cut hold's pause, where the count must go on from 8. The hold checker counts the receipts in
the last cycle of a cut hold's pause and in the cycle before it, and prints both at the end of the
run. ``ready_held_low_pause_end`` holds threads 2 and 3 low as ``ready_held_low_two`` does, at seeds
5, 13 and 30 because they reach these cycles: seed 5 in the cycle before the last, seed 13 in the
last cycle and seed 30 in both, once each. The run does not fail when a seed no longer reaches
them, so you must read the counts in the log after a change to the deliver stage or to the
programs.

Waits and rates
~~~~~~~~~~~~~~~

Under the pattern, a thread holds undelivered work from its start until the last instruction of its
commit log has transferred. Every running thread that is not held low fails the run when it holds
undelivered work and goes more than ``max_transfer_wait`` cycles without a transfer. The limit is
300 cycles unless the line gives it. It is 100 in ``ready_one_in_12`` and 200 in
``ready_one_in_30``. Because the specification bounds no wait before the warm-up of a slow row, the
limit in the slow tests from ``ready_one_in_130`` to ``ready_four_slow`` is that warm-up plus one
more period (one slow) or window (slow set). For ``ready_three_slow_drawn`` it is taken at the
longest periods that can be drawn. The run also fails when it ends before the pattern does, or when
a thread runs out of work inside the pattern, because its waits would then not be timed to the end.

Each run prints the row of every thread at the start (``bounds:`` lines). At the end it prints, per
thread, the slots transferred under the pattern, the cycles in which it was ready, its slot rate
against the port's 8 slots per cycle and its longest wait. For every row it adds the judged and
left-out cycles by reason, the transfers and the longest runs without one, and for a thread held
low its share of the port, its pause ends and its last hold. The slot rate is printed only,
because the rows judge how often a thread transfers and not how many slots it takes.

Back ends held low again
~~~~~~~~~~~~~~~~~~~~~~~~

A thread whose back end is held low must pause again soon in every stall, not only in its first
one, and must leave the other threads their transfers and both deliver positions. The tests below
hold a back end low more than once in a run and judge each stall on its own. They run the programs
``block_ring_a`` to ``block_ring_d``, one per thread, each a cached loop of five blocks of 8 to 14
instructions, 16- and 32-bit mixed, in which every block ends in an always-taken branch to the
next. All four threads start in M mode, the L2 answers within 4 cycles, retirements come at the
default rate, ``AGING_LIMIT`` keeps its reset value, and every back end outside its stall is always
ready. Stalls start at cycle 1500.

.. list-table::
   :header-rows: 1

   * - Test
     - Held thread
     - Slow thread, period and phase
     - Seeds
   * - ``ready_held_low_again``
     - 3
     - 1, 40, 7
     - 75, 175, 275
   * - ``ready_held_low_again_b``
     - 0
     - 2, 10, 3
     - 76, 176, 276
   * - ``ready_held_low_again_c``
     - 1
     - 3, 64, 50
     - 77, 177, 277
   * - ``ready_held_low_turns``
     - Each in turn
     - None
     - 78, 178, 278

In the ``ready_held_low_again`` tests the held thread's back end is low for 3000 cycles, high for
400 and low again for 2400. In the second stall the slow thread is ready only in the cycles whose
number modulo its period equals its phase, and the other two threads stay ready.
``ready_held_low_turns`` holds the back ends of threads 0 to 3 low in turn for 200 to 1000 cycles
each, drawn from the seed, with 300 cycles between stalls, for three rounds.

The harness keeps each thread's last four gaps between readies and sets its level at each ready as
the specification does (Interface specification, Back-end slot port), to the smallest *L* whose
long hold *H* = 8 x 2\ :sup:`L` is at least the longest gap plus 8. A stall starts from the level
of the held thread's last ready, which is 1 in every stall of these tests because at least 300
cycles of ready come before it. Every stall is judged as follows, from its first cycle *s* to its
last:

* The held thread must be on the port in at most *H* cycles before its first pause, because every
  cycle on the port in the stall is a refused offer. A refused thread keeps its place on the port
  unless another thread ranks out of turn (restarting, or with a wait count at ``AGING_LIMIT`` in
  the cycle or the one before), so the first pause is taken to start in the first cycle after an
  offer in which the thread is off the port and no other thread ranks out of turn. A cut hold's
  pause counts, even when the long hold ends it early. The pause must also start by cycle
  *s* + *H* + 4, which allows 4 cycles for the round robin to place the thread and for the port
  choice one cycle ahead. Cycles in which the thread is off the port while another thread ranks
  out of turn are added to this bound.
* At each pause end, taken as in Threads held low, the held thread must have been on the port in at
  most one cycle in eight since the start of the stall.
* At the end of the stall the thread may exceed one in eight only by the cycles of its last hold,
  which must not exceed 8 x 2\ :sup:`L` offers, where *L* is the starting level plus the pause
  ends of the stall. A stall long enough for the first pause to start and end (*H* + 4 + 7 *H* + 4
  cycles, 136 at level 1, with no cycle added) must show a pause end.
* The slow thread must transfer in the stall, with no run without a transfer longer than
  *H*\ :sub:`max` + 2 *P* + 64 cycles. Each long hold of the held thread raises its level by one
  and is followed by a pause of seven times its length, so a hold of 2\ :sup:`k` *H* starts only
  after 8 (2\ :sup:`k` - 1) *H* cycles. *H*\ :sub:`max` is the largest such hold at or below one
  eighth of the stall's length plus *H*. While it runs, the slow thread's short holds can miss its
  ready cycles. It then needs up to one period as the holder of the long hold to meet its ready,
  one period while the long hold changes hands, and one cut hold with its pause. The bound is 400
  cycles for *P* = 40, 340 for 10 and 448 for 64 at level 1. The bounds table of the specification
  has no row for a slow thread beside a thread held low, so this bound is the harness's own.
* In ``ready_held_low_turns`` the three threads that are not held must take at least 7.0 slots per
  cycle over every stall (``min_other_slots``).

A back-end squash of the held thread starts its stretch again and drops the first-pause check for
that stall. The run also fails when a thread's whole log transfers before the last stall ends.

Each run prints the stalls at the start (``stalls:`` lines). As it runs, it prints the level and
bounds of each stall as it starts, the held thread's first pause, its share of the port at each
pause end, and every 400 cycles the slow thread's transfers and longest run and the port's slots
per cycle. At the end of each stall it prints the held thread's share and last hold, the slots per
cycle of the port and of the other threads, and the slow thread's transfers and longest run.

The stalls are set by these options of the test list line.

.. list-table::
   :header-rows: 1

   * - Option
     - Meaning
   * - ``stall_thread``
     - Thread held low in two stalls, from ``ready_from`` (1500 unless given)
   * - ``stall_first``, ``stall_gap``, ``stall_second``
     - Lengths of the first stall, of the time between them and of the second stall (3000, 400 and
       2400 unless given)
   * - ``stall_slow``, ``stall_period``, ``stall_phase``
     - Thread ready in the second stall only in the cycles whose number modulo ``stall_period`` is
       ``stall_phase``
   * - ``stall_turns``
     - Rounds in which threads 0 to 3 are held low in turn, from ``ready_from``
   * - ``stall_min``, ``stall_max``
     - Shortest and longest stall of ``stall_turns`` (200 and 1000 unless given)
   * - ``min_other_slots``
     - Slots per cycle that the threads not held must take over every stall

``stall_gap`` gives the time between stalls of ``stall_turns`` too (300 unless given). The stalls
cannot be combined with a ready pattern or with ``reset_at``.

Redirects under stalled back ends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ready_stall_redirects`` checks the redirect latency while two back ends stall. Threads 0 and 1
are each refused in runs of 11 cycles, both at once in 10 of every 12 cycles, while the back end
cuts thread 2 or 3 once every 4 to 12 cycles or a little later (``cut_period=8``). Threads 0 and 1
are never cut. Every back-end redirect whose thread's back end is ready from the redirect until its
target is delivered, with no fill or walk in that time and all four threads running, is judged
against the bound of its class with ``max_latency=6`` as in ``redirect_latency``. In practice these
are the redirects of threads 2 and 3, because a redirect of a thread whose own ready is low is not
measured. Because threads 2 and 3 are restarting in most cycles, the bounds judge fewer than one
in ten of the cycles of each thread (``make test-top TB_TESTS=ready_stall_redirects``).

Options
~~~~~~~

The pattern is set by options of the test list line.

.. list-table::
   :header-rows: 1

   * - Option
     - Meaning
   * - ``ready_period``, ``ready_width``, ``ready_threads``
     - Thread t of the ``ready_threads`` mask (all threads unless given) is ready in ``ready_width``
       cycles (1 unless given) of every ``ready_period``, from each cycle whose number modulo
       ``ready_period`` is t modulo ``ready_period``
   * - ``ready_periodN``, ``ready_phaseN``
     - Thread N is ready in ``ready_width`` cycles of every ``ready_periodN``, from each cycle whose
       offset from ``ready_from`` modulo the period is ``ready_phaseN`` (0 unless given). The thread
       then takes no part in ``ready_period``
   * - ``ready_drawn``, ``ready_period_min``, ``ready_period_max``
     - Mask of threads that each get a period from ``ready_period_min`` to ``ready_period_max``
       (9 and 64 unless given) and a phase below it, drawn from the seed and printed at the start
   * - ``ready_held_low``
     - Mask of threads whose ready stays low for the whole pattern
   * - ``ready_from``, ``ready_cycles``
     - First cycle and length of the pattern (1500 and 2000 unless given)
   * - ``max_transfer_wait``
     - Longest wait in cycles for a transfer of a thread that holds undelivered work
   * - ``judge_bounds``
     - 1 judges every thread against its row of the bounds table. It needs a pattern and no
       ``reset_at``

The harness rejects a line in which ``ready_width`` is not below every period in use, a phase is
not below its period, a thread with a period of its own is also held low, or ``ready_drawn`` is
given with ``ready_period_min`` below 2 or above ``ready_period_max``. The slow rows apply only with
a ``ready_width`` of 1.

Fences on a 512 GB leaf
-----------------------

The top-level test ``sfence_512g`` runs one thread in S mode under Sv48 through a 512 GB leaf at
virtual 512 GB, while the other threads run hot loops. The ITLB keeps the leaf as the 1 GB piece that
covers the access, and the code runs in the third piece. In each of eight passes the program moves
the leaf four times between physical 0 and physical 1 TB, and fences each move with ``sfence.vma``:
by an address in another piece, by the leaf's first address, by its last address, and by an address
in another piece together with the thread's ASID. Spike and the memory model of the harness hold the
program's second region 1 TB above its own. The thread runs on at the next PC after each fence, where
the code of the two regions differs in every instruction, so a slot fetched through the old piece
fails the run with a message that names the fence. The test fails when fewer than 32 fences by an
address in a 512 GB leaf were sent (``min_512g_fences``).

ITLB fences and global entries
------------------------------

The unit test ``itlb`` (``make test-unit UNITS=itlb``) fences a leaf by address while a walk of the
same thread is out on it. For a 4 KB page the fence names an address in the page. For a 512 GB leaf
the thread holds one 1 GB piece and walks another, and the fence names an address in the held piece.
The walk answers in the cycle before the fence is on ``sfence_i``, in that cycle, in the cycle after
it, or three cycles after it following a miss of the new path on the walked page. The leaf is then
moved to another frame. Each case fails when the walked translation hits after the fence, when the
miss joins the stopped walk instead of walking again, or when the pages do not translate through the
moved leaf.

The same test maps one page of one thread as non-global under one ASID and as global under another,
and fetches it under both ASIDs in turn. It does so for a global 2 MB page and a global piece of a
512 GB leaf over a non-global 4 KB page, and for a non-global 2 MB page over a global 4 KB page. The
two tables map the page to different frames. Each case fails when more than one entry hits, or when
the translation is not that of the entry installed last.

Directed cases of the design reviews
------------------------------------

Some cases that reviewers worked by hand are visible at the ports and at the observation points, so
they are checked at the top level against the Interface specification on whichever design is built.
Each test below checks every slot against the Spike commit logs as all top-level tests do, adds the
checks of its options, and fails when it reached its corner case fewer times than its minimum.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Checked
   * - ``window_pairs``
     - One thread runs alone with its back end ready in 30 percent of cycles, so the aligner stays
       nearly full, through entries that end taken on the last parcel of a window and entries of one
       parcel there
     - Every fetch request against the room of its thread (``fetch_room_rule``), and the windows
       picked with room for one while a second window in another bank is offered
       (``min_room_one_pairs``)
   * - ``kept_ends``
     - A patched site is a ``nop``, a jump, a call or a ``beq`` in turn, so the predictor still holds
       the last variant's end on the first run of the next
     - The predicted-taken flag of every slot (``pred_taken_rule``) and of the instruction that each
       predecode redirect keeps (``min_jumps_before_end``, ``min_taken_ends_closed``)
   * - ``fill_wait_jumps``
     - Unpredicted jumps in a fall-through entry whose second window misses, with a long L2 latency
       and every target line cached
     - The predecode cost of each such jump against 4 cycles (``max_fill_wait_cost``,
       ``min_fill_wait_jumps``)
   * - ``fault_jumps``
     - A jump in the last window of a page before an unmapped page, and a 32-bit jump on the last
       parcel of such a page
     - No predecode redirect at a faulting instruction, no slot after a fault slot before the trap
       redirect, and the delivery of each target raised in a walk wait or fault stop
       (``min_straddle_faults``, ``min_fault_stop_jumps``)
   * - ``disabled_jumps``
     - The harness clears a thread's enable in a cycle that fetches one of its windows, while the
       threads take unpredicted jumps, and sets it again a few cycles later
     - No fetch request and no policy prediction of a disabled thread, and the delivery of each target
       raised while the thread was disabled (``min_disabled_predecodes``)
   * - ``same_bank_restarts``
     - The back end cuts a random thread every 6 cycles on average while the threads take unpredicted
       jumps, so back-end and predecode restarts meet in one squash cycle
     - Each restart against the bound of its class (``max_latency``, ``max_pd_cost``), and the pairs
       of one cycle whose targets share a bank (``min_same_bank_pairs``)

The flag rule that ``pred_taken_rule`` checks is taken from the slot port section of the Interface
specification, with one reading made exact. A slot carries ``pred_taken`` exactly when the next slot
of its thread, with no back-end redirect between them, is not its fall-through. The predicted end
type of an entry is the one in effect when its last instruction is delivered, so an entry that a
predecode redirect closed ``END_FALL`` has no flag, and one that it closed with a jump or call has
it. The only exception is a slot whose target can be its own fall-through, that is an indirect
transfer or a direct one whose offset is its own length.

The predecode cost in ``fill_wait_jumps`` is judged only for a target whose line was requested after
the last ``fence.i`` and long enough before the jump for its fill to be over (the L2 model's longest
latency and 64 cycles), with the back end ready and at most one other thread squashed meanwhile.

Predecode redirect raise
------------------------

The unit test ``align_redirect`` (``make test-unit UNITS=align_redirect``, ``SEED=N`` for another
seed) drives ``mnu_align`` together with the F4 accept logic ``mnu_pd_check`` and checks the
predecode redirect against the Interface specification (Predecode redirect raise, under Streams). Its
model walks each planned stream by the case table of that section, so it knows which instruction
redirects, with which fields, and what must be delivered. The testbench also acts as thread control.
A raise shown in cycle *r* + 1 becomes the predecode squash of that cycle unless a back-end squash of
the thread is already on the bus, and the restart's P3 write and windows follow in thread order.

In every cycle each lane offered must be the next expected instruction, and each slot taken must
carry ``pred_taken`` as that section gives it. A raise must match the expected entry, length, end type
and target, must not follow the cut of a squash cycle, and must show in the cycle after the cut that
holds its instruction. The redirecting instruction must be offered in the squash cycle and not before.
In the directed cases the window holding the redirecting instruction arrives with nothing older left
to cut, so the raise must show exactly two cycles after that window arrives (F2, then F3).

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``causes``
     - ``jal x0``, ``c.j`` and ``jal ra`` before the end, ``jal`` at a fall-through end, 16- and
       32-bit instructions at a taken end that transfer no control, a taken end on the first parcel
       of a 32-bit instruction, a ``jal`` and a ``c.j`` in one cut, and the close in front of a
       32-bit instruction on parcel 128 under fall-through and taken ends
   * - ``same cycle``
     - Two threads whose redirecting instructions are cut in one cycle, and four threads released
       together from full instruction queues
   * - ``meets back-end squash``
     - A back-end squash of the same thread on the bus from the cycle before the cut to two cycles
       after it (once with the back end holding the kept instructions until it clears them), and
       back-end squashes of another thread in every cycle around the raise
   * - ``held back end``
     - The back end not ready from before the cut until 1 to 10 cycles after the squash, and an
       overlong close reached with full instruction queues
   * - ``first cut in the P3 cycle``
     - The restart length written by P3 one cycle after the first window, also for the restart of a
       predecode redirect. Also windows two and three cycles ahead of the length, with the back end
       waiting for it, where the redirect must come from the re-cut in the cycle after the P3 write
   * - ``random``
     - 6,000 cycles of these layouts at random places, with the back end ready 20% to 100% of the
       time, windows of jump layouts ahead of the restart length, back-end squashes, stops, windows of
       an old epoch, and a reset in mid-traffic followed by thread starts in the first cycle after it

The run also starts threads in the first cycle after the initial reset and after a second one. The
plusargs ``+trace_from=N +trace_to=M`` print the aligner's ports for those cycles.

Delivery between threads
------------------------

The unit test ``deliver`` (``make test-unit UNITS=deliver``, ``SEED=N`` for another seed) checks the
hold, the pause and the delivery bound of the Interface specification (Back-end slot port) with its
own model of the rule. The model counts each thread's refused offers in a row, its hold length and
the end of its pause from the port, the back-end ready and the squashes. In every cycle of every
phase, a thread refused in the cycle before and not squashed must be on the port unless an aged or
restarting thread can take its place, and a pausing thread must be off the port and must not be fed
a group. Aged threads with a group take the picks ahead of held threads, and a restarting thread
with a group must be fed when fewer than two other threads are aged or restarting with a group.

The phases below drive full groups for every running thread, with no squashes and no aged thread.
Each checks that no thread holds slots for 32 cycles in a row without a transfer, and prints the
longest such run and each thread's share of the slots.

.. list-table::
   :header-rows: 1

   * - Phase
     - Back-end ready
   * - ``ready in turn over four threads``
     - Thread *t* high in the cycles whose number modulo 4 is *t*
   * - ``ready in turn over three threads``
     - The same modulo 3 over threads 0 to 2, thread 3 idle
   * - ``thread 0 ready one cycle in 3`` and the cases for 4 and 5
     - One thread high one cycle in 3, 4 or 5, the other three always high
   * - ``ready two cycles in four``
     - Each thread high in two consecutive cycles of every four, staggered by thread
   * - ``ready after gaps of up to 7 cycles``
     - Each thread high for a cycle after a random gap of 0 to 7 cycles
   * - ``ready one in P``, alone and beside ready threads
     - Thread 0 high one cycle in *P*, for *P* from 1 to 40 and 50, 64, 100 and 128, the others
       always high. Up to a period of 8 the 32-cycle bound is checked for every thread. Above it
       thread 0 must never hold slots for 5\ *P* cycles without a transfer, and after 8\ *P* cycles
       it must transfer in every period
   * - ``restart beside two held threads``
     - Threads 0 and 1 low from the cycle after they are placed together. Thread 2 is redirected
       by the back end two cycles later, and its first group must be taken at once
   * - ``restart beside two held restarts``
     - Threads 1 and 2 are redirected by the back end one cycle apart and held low, so both are
       refused on their first slots. Thread 0 is then redirected by the back end, and its first group
       must be taken in the cycle it reaches F4
   * - ``lone slot``
     - Thread 0 offers one slot and no further group. Refused five times, it must stay on the port
       and transfer at the first ready. Refused for its whole hold, it must leave the port in the
       cycle after the last offer, and it must transfer after a ready ends the pause
   * - ``ready one in P1, P2 and P3``
     - Threads 0 and 1 (and in two cases thread 2) ready one cycle in their own period from 9 to 64
       at different phases, the others always high, for 5,000 cycles. From cycle 2,500 each of two
       slow threads must transfer at least once in every 2 (*P1* + *P2*) cycles and the ready threads
       within 32 cycles. With three slow threads only thread 3 is checked and the gaps are reported
   * - ``ready one in P1 and P2 beside threads ready one in 8``
     - Threads 1 and 3 ready one cycle in their own period at a given residue, threads 0 and 2 in
       the cycles whose number modulo 8 is 1 and 7, for 6,000 cycles. The pairs are 23 and 23 at
       residues 15 and 21, and eight more from 9 to 64. From cycle 2,500 each slow thread must
       transfer at least once in every 2 (*P1* + *P2*) cycles, and threads 0 and 2 within 32 cycles
   * - ``holder new to the port moves the turn``, ``held remainder and holder stays`` and ``cut in
       the cycle of the receipt``
     - From reset, threads 0 to 2 ready in the cycles whose number is 0 mod 15, 6 mod 12 and 13 mod
       24, or 6 mod 19, 6 mod 24 and 3 mod 15, or 10 mod 11, 6 mod 21 and 22 mod 24, and thread 3 in
       those that are 5 mod 7, 1 mod 5 or 3 mod 5 (Design review, Z1 to Z3). Thread 3 must transfer
       within 32 cycles, and the slow threads within their window after the warm-up
   * - ``late asker turns to a ready once in 8``, with thread 1 or thread 2 on the port first
     - From reset, thread 0 is raised to level 7 by a gap of 1,000 cycles and takes the free long
       hold. Threads 1 and 2 are ready once in 8, and thread 3 is held low until it asks in the
       pause of a cut hold in cycle *c*. From *c* threads 1 to 3 are ready in the cycles *c* + 8\ *m*
       until thread 0's ready in *c* + 679 (Design review, K1 and K2). Threads 1 and 2 must transfer
       within 32 cycles from *c*, and thread 3 from *c* + 9. The first 40 cycles are traced and
       thread 3's first transfer is reported
   * - ``thread ready once in 8 displaced from its short hold``
     - The same start. While thread 1 is held, thread 3 is always ready and aged for 24 cycles,
       so thread 1 loses its place and its ready comes while it is off the port (Design review, K4).
       Thread 1 must ask at that ready, and threads 1 and 2 must transfer within 32 cycles from the
       end of the aged stretch. Whether thread 1 was displaced and ranked late is reported
   * - ``random gaps beside slow``
     - Forty draws per seed, one after another without a reset. Two or three threads ready one cycle
       in their own period from 9 to 64 at a random phase, the others after random gaps of 1 to 8
       cycles. The others must transfer within 32 cycles from the start of each draw, and the slow
       threads within their window after the warm-up
   * - ``thread 3 stalled``
     - Thread 3 always low for 4,000 cycles, the others always high. Thread 3 must be on the port
       for at most 128 cycles in a row and in at most one cycle in eight plus 128
   * - ``threads 2 and 3 stalled`` and ``threads 1 to 3 stalled``
     - Two or three threads always low for 4,000 cycles, the others always high. Each stalled thread
       must be on the port in at most one cycle in eight plus 128, and each ready thread must transfer
       within 32 cycles
   * - ``stall, all high, stall beside 1 in 23`` and ``... 1 in 11``
     - Thread 0 low for 3,000 cycles, all four always high for 400, then thread 0 low for 2,400
       beside thread 1 high one cycle in 23 or 11. In the second stall thread 0 must leave the port
       by the long hold of the level its last ready set, at least two of its whole pauses must end
       for its share to be judged, and thread 1 must transfer in each of them
   * - ``long hold in the cycle before the last of a cut hold's pause`` and ``... in the last cycle``
     - Threads 1 and 2 alone, thread 2 at level 3. Thread 2 takes the free long hold and thread 1
       is cut in cycle *c*, so thread 2's last offer and the receipt fall in *c* + 55 or *c* + 56.
       Thread 1 must come back in *c* + 57 for 8 offers and then stay off the port for 112 cycles
