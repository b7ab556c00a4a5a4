Known issues
============

This is the project's one list of failing tests, missed targets, weaknesses and features not yet
built. Each line gives the item and its reason. A test named here as ``unit:NAME`` or ``top:NAME``
is run by ``make test`` and ``make coverage`` and reported, but its failed checks do not fail the
run. A crash, a time-out or a run without its closing count still fails, and in ``make test`` a
top-level run listed for a missed target fails on any error other than its target lines.
``top:NAME`` covers every seed of a top-level test, and ``top:NAME.sSEED`` one seed. A cover point
named here as ``cover:NAME`` is reported by ``make coverage`` when it is never reached, but does not
fail the run.

Failing tests
-------------

* ``unit:fetch_bound_late``: seven restarts fetch their first window later than the bounds of
  Redirect timing allow. A predecode restart behind a back-end restart of its squash cycle in the
  same bank, and a back-end restart behind a predecode restart picked a cycle earlier in its bank,
  each with two restarts pending, need one single-ported bank for two or three windows within two
  cycles (Design review, A1, D11 and R2). A lone back-end restart behind the urgent pick of an
  insistent thread in its bank is a cycle late, because the insistent pick must lead for the fetch
  wait bound (R1). A lone predecode restart behind three urgent threads in its bank fetches three
  cycles after its squash cycle, where its cost of 4 allows one, because every urgent pick ranks
  above a predecode restart. A lone back-end restart that loses its bank to the restart pick of a
  thread still pending for fetch is a cycle late (U1). Where an urgent thread yields, the restart
  it yields to is a cycle late and the next back-end restart into the bank two cycles late, with
  two restarts pending (U4). The test runs the cases of ``fetch_bound`` and judges only these seven
  checks, which ``fetch_bound`` leaves out.
* ``top:redirect_latency.s7049``: missed target of redirect latency. One back-end redirect (thread 3,
  cycle 10103) puts its target on the port in cycle 7 with one or two restarts pending, against 6.
  Its first group reached F4 in time, but threads 1 and 2 were aged with groups and took both
  deliver positions ahead of it (Missed targets, redirect latency behind aged threads).
* ``top:urgent_two_threads.s348``: fails its coverage checks, with no back-end bus restart granted
  over an urgent pick and no insistent pick, where it requires at least one of each. With the
  deliver stage's new ranking this seed no longer reaches the case. Its other three seeds and
  ``urgent_picks`` still do (Design review, Y7).
Missed targets
--------------

* Redirect latency and predecode redirect cost in single-bank corners: a lone back-end restart
  whose first window needs the bank of an insistent thread's urgent pick (Design review, R1), and
  with two restarts pending a back-end restart behind a restart pick of the same deadline in its
  bank (R2) and a predecode restart behind a back-end restart of its squash cycle (A1), each a
  cycle late. By the class order a lone predecode restart loses a cycle to every urgent thread in
  its bank, which misses the cost of 4 behind two urgent threads. Behind three its first window
  issues three cycles after its squash cycle, a cost of 6. The unit test ``fetch_bound_late`` shows
  all four cases, the last with three urgent threads. Seed 7057 of ``redirect_latency``, which had
  one redirect at 7 cycles with two restarts pending (a case of R2), meets its bound since the
  deliver change, and seed 7043 of ``all_threads_redirected``, which had one at 8 cycles with three
  pending, meets it since an urgent thread yields to a back-end restart whose bus claim lost
  (Interface specification, Classes and order). Seed 7049 (next item) has the only redirect over its
  bound in the listed seeds of ``redirect_latency``, ``all_threads_redirected``, ``random_latency``
  and ``same_bank_restarts`` and in the further seeds of the first two (see Weaknesses). No jump is over 4 with one or two restarts pending in
  the listed seeds of ``predecode_cost``, ``same_bank_restarts`` and ``fill_wait_jumps`` (``make
  test-top``) or in seeds 7001 to 7060 of ``predecode_cost`` (``make tb-sweep``), where the worst
  cost is 4.
* Redirect latency behind aged threads in the deliver stage: two aged threads with a group or skid
  slots take both deliver positions ahead of a restart's first group, so that redirect can reach the
  port after cycle 6. With ``AGING_LIMIT`` at 1 this is easy to reach. Aged threads keep the first
  rank because the fetch wait bound needs them to drain (Design review, W2). Found by review. No
  test aims at it, and seed 7049 of ``redirect_latency`` reaches it once, at 7 cycles (``make
  test-top``, see Failing tests).
* Redirect latency behind the restart pick of a thread still pending for fetch: such a thread
  stays in the Restart class for the pick made while its restart pick issues, so its next window
  leads in F0 and can take the bank of a back-end restart squashed in the next cycle. That restart
  reaches the port in cycle 7 even when it is the only restart pending (Design review, U1). Treating
  the thread as served in the pick was not built, because it is a further change of the class order
  that no review has covered. The unit test
  ``fetch_bound_late`` shows it.
* Redirect latency after a yield: the urgent thread turns insistent when it yields, so its next
  pick can take the bank from the next back-end restart into it. With two restarts pending, the
  restart it yielded to reaches the port in cycle 7 and the next one in cycle 8 (Design review,
  U4). The unit test ``fetch_bound_late`` shows it.
* A restart to the last parcel of a window whose pair is split, because an urgent thread takes
  slot A of the pick, fetches its second window two cycles after its first, and a 32-bit target
  instruction there reaches the port in cycle 8 with three restarts pending, against 7 (Design
  review, R4). Picking a pair only whole was not built, and no test aims at it.
* The predecode cost rows for three and four pending restarts relax the requirement's cost of 4,
  which has no condition. Four predecode redirects into one bank cost 3, 4, 5 and 6, because a
  single-ported bank serves one window a cycle (Design review, R8).

* Clock of ``mnu_align`` measured alone by ``make synth UNIT=mnu_align``, which has no port budget
  of its own and takes the top-level constraints: -157.3 ps over 1,254 endpoints, every one on a
  path from its ports ``resp_i`` (the cache's windows) and ``result_i`` (the P3 result), 974 and
  280 of them. No failing endpoint has its worst path between registers. It was -287.4 ps over
  1,659 such endpoints before the re-cut start and window release changes. Its laid-out parts meet
  their budgets on the current RTL (``make pnr``).
* Clock: worst setup slack -9.0 ps at 3125 ps, with 3 of 84,941 endpoints failing and a total of
  -14.6 ps, measured by ``make synth`` on the current RTL, with large fan-outs buffered in
  synthesis. The layout estimate is +11.4 ps. Only ``mnu_align`` misses, on paths inside one thread
  aligner from its cut's current entry into its instruction queue. Every other unit meets the clock
  by +172.0 ps or more. This meets the -61.6 ps that this list gave before the deliver and ITLB
  changes, and misses 0 ps. The aligner's chain from the queue's one-hot head through the re-cut
  start, the walk, the cut and the window release was shortened in four steps (Synthesis notes,
  Re-cut start and window release timing), whose runs gave -6.9, -51.8, -140.8 and -10.4 ps, and
  the yield of urgent threads was then taken off the path from the register port to the FTQ, where
  it had given -167.0 ps. The same aligner RTL met the clock by +155.2 ps in an earlier run, and
  units whose RTL did not change move by up to 600 ps between runs. Two nets are over the library's
  slew limit and three over its capacitance limit in the same run (Synthesis notes, Results).

Weaknesses
----------

* The unit test ``align_redirect`` is not built or run by ``make coverage``. Its coverage build in
  Verilator held over 12 GB of memory and had not finished after 12 minutes, so it is left out in
  ``dv/coverage.mk`` (``COV_SKIP_UNITS``). It still runs in ``make test``, and the aligner's
  coverage comes from the ``align`` unit test and the top-level tests. Why the build grows so large was not traced.

* Restarts claim the predictor slot and the fetch ports by deadline, and the class table of Redirect
  timing counts the restarts pending at once. A restart can still be delayed twice by restarts that
  are never pending with it at the same time: two predecode restarts of one cycle meet in one bank,
  the higher thread loses, and in the next cycle a back-end restart of the same deadline takes the
  bank again, for a predecode cost of 5 with two restarts pending (Design review, D11). A chain of
  back-end restarts into one bank, each pending with only one other, does the same, with every
  redirect of the chain at 7 cycles (R3 and U2). No test drives such a chain. It was
  found by a fresh review of the documents and reached by no listed seed and no further seed of
  ``predecode_cost``. Indexing the table by the restarts that rank ahead during the pending period
  was not done.
* The class table of Redirect timing does not say how restarts pending at once are counted. The
  unit tests count the restarts pending for fetch in one cycle, while the top-level harness counts
  a restart from its redirect on the port or its squash until its target transfers and keeps the
  most it saw, which can place a restart in a row with a looser bound. A predecode cost of 6 with
  three restarts pending was reported for one reading (Design review, U3) and not tested.
* The yield of an urgent thread works out the bus restart's lost claim from the registered lead
  picks, and yields also when a register write disables the restart's thread in that cycle, which
  took the yield off the path from the register port to the FTQ's fetch pointers. Two assertions
  bound in every simulation check the worked-out loss against the issue outcome, and the tests and
  proofs of the fetch selection pass on it, but this form of the rule had no fresh review of its
  own, unlike the first form (Design review, Review of the urgent yield).
* A thread enabled by a ``THREAD_ENABLE`` write is a candidate in the write cycle, which the wait
  bound counts, while its wait count starts in the next cycle, so it turns urgent after 9 waiting
  cycles (Design review, U5). The proof of the fetch wait bound takes register writes as free inputs
  and holds at 16 cycles with the lag. The unit test ``fetch_wait`` shows a thread enabled this way
  served after 10 waiting cycles.
* Predecode bus restarts of four threads with chains of unpredicted jumps into one bank could hold an
  aged fill write in that bank for as long as the chains run (Design review, D14). No requirement
  is broken, because a thread that waits for the fill is not fetchable, but the fill's MSHR stays
  held. Found by review and not tested.

* The generated programs under translation (``random_vm_*``) change page-table entries only from
  the machine-mode handler and only the two entries of their swap page, and always fence enough for
  the change, so a design that invalidates more than an ``sfence.vma`` names is not caught. They take
  no trap in S mode, return only by ``mret``, and never store to the code page that a seed pair
  shares. The other ``random_*`` tests still run in machine mode without translation.
* A restart held by a full FTQ at the default retirement rate is reached only by the four
  ``full_queue`` programs of ``full_queue_restarts`` (9 to 14 held restarts per seed, at least 4
  required). ``predecode_long`` reaches it with a back end that retires in 30% of cycles.
* The cache testbench checks that a half line is valid in one way only at the ports, in five
  directed cases that fill every other way of a set before or after the line under test. Its random
  phases check one burst per line but cannot see a line held in two ways.
* Of the cache builds with fewer than 8 MSHRs or ways, only 4 MSHRs with 2 ways (unit test
  ``icache_small``) and 2 MSHRs with 4 ways (``icache_tiny``) are simulated, each with every case of
  the ``icache`` test. Builds with 3 or 5 to 7 MSHRs are built by no test.
* The training unit still compares the stored target of ``END_FALL`` ways, so two fall-through
  streams that alias in one row keep retraining the shared way. That costs training writes and
  hysteresis but no wrong path, because a fall-through prediction takes its target from its own start.
  It was found by reading the code and was not measured.
* The top-level runs are slower than before the redirect raised in F3, by less than a tenth in the
  one run compared. ``train_hazard`` seed 13 took 2.68 s of user time at best and 3.75 s on
  average over five runs, against 2.78 s and 3.48 s before, on a machine shared with other work.
  The 180 top-level runs of ``make test`` took 25 minutes one at a time on that machine, which was
  not compared with the design before the raise.
* The predecode redirect cost has no margin at the top level, and no top-level test aims a
  predecode restart at the bank of an urgent thread. With one or two restarts pending 20 of the 60
  further seeds of ``predecode_cost`` have worst 4 and the others worst 3, over 233 to 291 jumps
  per seed (``make tb-sweep``, on the design after the deliver change). ``short_streams``, which does not judge the cost, has no jump over
  its class bound in its four seeds. Its worst cost is 4 with one or two restarts pending and 5
  with three, over 1,590 to 1,675 jumps per seed (``make test-top``).
* A restart whose prediction ends with a fall-through exactly where the delivered instructions end
  is reached only in the aligner test, whose random phases take such an end before the length shows
  (44 to 59 times in each of seeds 1 to 5, at least once required). No top-level test reaches it.
  A restart took P1 at most two cycles after its first window in ``all_threads_redirected`` seed 22
  (2 of 9,597 restarts), so only the first cut is taken before the length shows. A predictor-miss
  fall-through ends at least nine instructions on, and no program trains a fall-through stream that
  ends where that cut ends. Every top-level run prints the count.
* At the top level a restart that the predictor slot was picked for one cycle ahead is killed only
  by its thread's back-end redirect on the port (``picked_restart_cuts``, 20 to 37 per seed), never
  by a squash on the bus, because no predecode squash can meet a thread whose restart still waits for
  the slot. Such a squash needs the entry's predicted length, which a waiting restart's entry gets
  only from its own prediction, and every older instruction of the thread was checked before the
  restart's squash. Only the reference model's self-test feeds the squash case. P1 left empty with
  threads eligible is reached by ``picked_restart_cuts`` (20 to 39 per seed).
* A 32-bit instruction on the 128th parcel of an entry is reached at the top level only in
  ``parcel_limit``, whose program rewrites trained 128-parcel streams so that their last parcel
  starts one (8 per seed). Trained streams of unchanged code end on instruction boundaries.
* The unit port budgets (Synthesis notes, Unit port budgets) come from a run of the whole design
  that keeps the unit borders (``make budgets``, worst setup slack -117.0 ps), because the flat
  netlist of ``make synth`` names no net at a border. Each unit is then synthesized alone, and a path
  between its ports that its build inside the whole design did not have gets only what the two
  stamps leave. The budgets time the ports against the clock at one register of each unit, which
  assumes that the block's tree reaches every unit's registers at the same time. The whole design
  is not laid out, so neither is checked. The stamps move with each synthesis of the whole design:
  on the RTL with the ITLB's fence change ``make budgets`` would have changed them by 42 ps on
  average and by up to 1,230 ps, and it was not run on the current RTL. The units are laid out under
  the committed budgets, which come from the RTL before the ITLB's fence change, the deliver changes
  and the timing changes of the cache, the FTQ, the fetch selection, the ITLB and the aligner. The
  budget of ``mnu_align_share`` was made later, on the current RTL, from those of its neighbours
  (below). 12,486 of the 35,967 port bits of the other 13 budgets are constant or read by nothing in
  the whole design and take input and output delays of 0, as does the thread number that each
  thread aligner now takes as a port.
* Urgent fetch picks (a wait count of 8 or more) are reached in numbers by ``urgent_over_restart``,
  whose harness starves one thread by restarts in its bank, and by ``urgent_picks`` (15 to 21
  checked picks per seed) and ``urgent_two_threads`` (13 to 21), measured by ``make test-top``. An
  urgent pick lost to a back-end bus restart, and the insistent pick after it, occur 1 to 4 times
  per seed in the last two, and both require at least one, because they also cut into the urgent
  thread's bank. Both write an aging limit of 11, above the urgent wait, keep one or two threads
  last under ICOUNT and redirect and restart the others, whose restarts take the ports and banks from the waiting
  threads' picks. The order inside the urgent class is fed to the model only by its self-test.
* The model's count behind ``min_backend_over_urgent`` takes every cycle in which an urgent pick is
  lost while a back-end bus restart issues. It does not check that the bus restart took the urgent
  pick's bank or port, so a cycle in which a restart pick takes the other port also counts. The
  ports of each such cycle are still checked exactly.
* Beyond the listed seeds, the redirect latency bounds are checked only by 60 further seeds (7001 to
  7060) each of ``redirect_latency`` and ``all_threads_redirected``, measured by ``make tb-sweep``
  with the urgent wait of 8 cycles and the yield of urgent threads to a back-end restart whose bus
  claim lost, and run outside CI. With one or two, three and four restarts pending,
  ``redirect_latency`` has worst 7, 7 and 7 cycles over 50,522, 1,267 and 74 redirects, with one
  redirect over its bound (seed 7049, listed under Failing tests), and ``all_threads_redirected``
  worst 6, 7 and 8 over 107,939, 217,020 and 75,780, with none over. The same sweeps of the design
  without the yield differ only in seed 7043 of ``all_threads_redirected``, which had one redirect
  at 8 cycles with three pending and stays in the test list with seed 7049. The sweep of the design
  before the deliver change gave ``redirect_latency`` one redirect over its bound, in seed 7057, and
  ``all_threads_redirected`` none. On the same seeds, an earlier sweep of the design that chose the
  fetch windows in their own cycle found 3 seeds of ``all_threads_redirected`` (7018, 7045 and 7047)
  with a redirect at 7 cycles, and a first sweep of the fetch pick found one in seed 7009 of
  ``redirect_latency``, where a thread whose aged pick was issuing still took an urgent pick. Seeds
  7018 and 7009 stay in the test list.
* ``make tb-sweep`` runs every seed through the top-level runner with one results folder for all of
  them (``build/tb/sweep/results``), which each run clears when it starts. Seeds that run at the
  same time can therefore lose their verdict (reported as failed, with no verdict left) or print
  another seed's verdict line. Each seed's own log and its measured figures are not affected, so
  judge a sweep by the logs. A sweep of ``redirect_latency`` on the design without the yield
  reported seeds 7008, 7011 and 7022 failed with no verdict and seed 7027 with the verdict of seed
  7028, while their logs end with no failed check.
* ``all_threads_redirected`` measures the predecode redirect cost but does not judge it. In seeds
  7001 to 7060, five jumps with four restarts pending cost 7, against the bound of 6 (seeds 7013,
  7028, 7037, 7052 and 7059, one each, ``make tb-sweep``), with and without the yield alike. They
  were not traced.
* ``bash .ci/run`` on a clean clone with an empty home folder passed in 1,254 seconds (21 minutes)
  on 8 cores, with the packages of its install step already on the machine, against the aim of half
  an hour. On a new machine the install step adds the download of the cross compiler and Spike,
  which that run did not measure. The longest steps are ``make coverage`` (most of it the coverage
  builds of the harness and the unit testbenches), ``make test-top`` (297 runs) and the cover task
  of the fetch wait proof.
* The ``ready_*`` tests judge the bounds table of the Interface specification (Back-end slot port)
  only where the harness sees that a row applies, and the slow rows leave out every cycle in which
  another thread restarts, where the table allows one. ``ready_stall_redirects`` judges fewer than
  one cycle in ten of each thread, and ``ready_one_in_130``, ``_200`` and ``_400`` judge 8 to 11
  ready cycles each (Test plan, Back ends with patterned ready). No test reaches a period above
  16,777,216 cycles.
* ``ready_stall_redirects`` was not run on a deliver that ranks held threads above a restart's
  first group (Design review, V2), so whether its seeds reach that case is not known. Of its four
  seeds, one failed on a different planted fault in a copy of the RTL. The unit test ``deliver``
  checks the case directly.
* The cache testbench's check that no two MSHRs hold one line reads the MSHR registers of the
  design. It takes no expected value from them.
* The unit test ``deliver`` checks the hold, the pause and the delivery bound of the back-end slot
  port, but not which new thread the round robin places, nor that a thread that asks for the long
  hold while its back end looks slow goes after the rest. Planted on a copy of the RTL, a turn
  pointer that also moves past held threads passes it. A pause one cycle longer, planted the same
  way without the hold checker, fails only the two phases that pass the long hold in the last
  cycles of a cut hold's pause, because the other phases check that a paused thread stays off the
  port but not when it returns. The bounds of the table are checked only in the tests' ready
  patterns, and none is proved. The delivery bound of 32 cycles has the least margin: a thread
  ready after random gaps of 1 to 8 cycles went up to 30 cycles without a transfer in seeds 1 to 5
  of the unit test, beside two threads ready one cycle in 18 and 12 (phase ``random gaps beside
  slow``, seed 5). Its argument (Architecture, Deliver) does not cover three threads placed ahead
  in turn.
* A thread that asks for the long hold when its back end turns from slow to a ready at least once
  in 8 keeps the delivery bound of 32 cycles only from the cycle after its second ready. Up to the
  choice of that cycle it still ranks after the rest by the long gap of its slow stretch, because
  a slow back end whose ready came early and one that turned fast cannot be told apart there. Ready
  in the same cycles as two other threads beside the holder, it went 32 cycles from its first ready
  without a transfer (unit test ``deliver``, phase ``late asker turns to a ready once in 8, thread
  1 on the port first``, and Design review, K2).
* A back end whose ready comes back once in more than 16,777,216 cycles (52 ms at 320 MHz) has no
  bound and can receive no slot while the pattern lasts, because the longest hold is that long
  (Interface specification, Back-end slot port). A choice that keeps a slow thread's offers in step
  with its last ready, modulo 8, would serve any period, and was not built (Design review, X7).
* While a back end holds its ready low, its thread's long holds double from one pause to the next
  and reach 16,777,216 offers after about 134,000,000 cycles of the stall. A slow thread that asks
  for the long hold meanwhile waits for each of them. The held thread's share of the port stays at
  one cycle in eight up to each of its pause ends, and each stall starts again from the level of
  the last four gaps before it.
* A stall that starts within three readies of the end of an earlier stall keeps that stall's gap
  among the last four, so its first long hold covers the earlier stall's length (4,096 offers after
  a stall of 3,000 cycles). After the fourth ready the level follows the new gaps.
* ``make coverage`` reaches 1,079 of the 1,082 branch points. Two are in the deliver stage: the
  count of cycles since a thread's last ready stopping at 16,777,215, and the level stopping at 21.
  No test runs a back end that long. The third is a class branch of thread control (line 606 of
  ``mnu_thread_ctl.sv``), whose reason was not traced.
* A thread chosen with a group of which the predecode accepts nothing, and with no slot in its skid
  buffer, takes a position for a cycle and shows nothing there (Design review, Y6). The hold checker
  cannot tell such a thread from one left off the port, so it counts every thread that had a group
  as holding a position, and excuses a held thread left off beside it.
* When the back end takes one thread per cycle in turn, the port carries 4.00 slots per cycle
  (``make test-unit UNITS=deliver``). The thread that will be ready next and the thread placed
  after it split the lanes four and four, and only one of them is taken in each cycle.
* A fill write that has waited four cycles yields its bank only to urgent picks and to the windows
  of restarts, and the fetch selection asserts so in every simulation. A back end that redirects
  threads into the bank of a waiting fill write in every cycle holds that fill write, and every
  thread waiting for its line, for as long as it does so. No test drives such a back end.
* Three restarts of one squash cycle can issue their first windows out of the order in which P1
  serves them, so one restart's P1 comes two cycles after its first window. The effect on the
  aligner was not checked (Design review, One-cycle-ahead fetch pick review, A6).
* Neither the interface specification nor the architecture says which threads take the two FTQ
  extension ports when three or four threads cut a straddling instruction in one cycle, or how long
  the others wait, while the interface specification says that the FTQ takes an extension one
  cycle after its cut. The grants go in turn from a pointer that steps every cycle. No test aims at
  three or four extensions in one cycle (Design review, S7).
* ``mnu_stream_pred`` meets setup and hold after layout by 1.8 ps at the slow corner and 1.3 ps at
  the fast corner, on paths from ``req_i`` into its predictor macros, and only through the timing
  repair on extracted wires after detailed route. Before that step it missed by 2.7 ps and 11.7 ps.
  A small change to the unit or to the flow can tip it (``make pnr``).
* ``make pnr`` needs the RISC-V cross compiler and Spike for the program of its gate-level test, and
  stops at its start without them. ``.ci/run`` installs both, and on a machine with no network they
  must already be installed.
* ``mnu_align_share`` (the aligner's shared logic) is laid out under a budget made from its
  neighbours' committed budgets (``make budgets BUDGET_NEW=mnu_align_share``), which hold a path
  through it, such as the one-hot decode of a free count, to about 62 ps. Its ports are laid out
  without buffers of their own, because with one at each end that decode missed by 25.0 ps (Design
  review, S2). The budget script checks each border pair and not a path through the new unit.

Not built or not run
--------------------

* Of the revised alignment the fixed view registers of the two oldest windows are not built. The
  predecode redirect is raised per thread in F3 and registered in the aligner, and thread control
  drives the predecode squash from that register in the squash cycle.
* Fetch selection does not yet keep a restart pair's second window off slot B when another restart
  is due in that cycle (its deadline is that cycle or earlier). Thread control orders the restarts
  by deadline, which met the redirect latency bound in every listed seed of
  ``all_threads_redirected`` and in seeds 7045 and 7047, the seeds that missed it before.
* The back-end redirect does not override P1 in its arrival cycle (cycle 0). Its restart claims P1
  from the squash bus in cycle 1, as before the one-cycle-ahead pick, and the rows of a restart on
  the bus are still hashed in its squash cycle (the predictor address pins have about 0.8 ns of
  slack with it). The fixes that the pipeline revision review ties to the cycle-0 override (T1 in
  the deliver stage, T7, T12, and of T2 the claim position) were not built and do not apply to the
  design as built. Of T2 the cancels of the P1 claim and of the fetch claims are built, so a
  restart of a thread whose back-end redirect is on the port takes neither P1 nor a cache bank in
  that cycle.
* Place and route of the whole design was not run, so the nets between the units are laid out by
  no run. Each unit times them only as the driving cell and the 10 fF load of its budget, also where
  an output reaches several units, as the windows and grants of ``mnu_align_share`` reach four
  thread aligners, the parcel decoders and the FTQ (Design review, S6).
* ``mnu_fetch_sel`` was not laid out or proved equal again after its urgent threads came to yield
  to a back-end restart whose bus claim lost (Interface specification, Classes and order), and the
  whole design was not synthesized again. Only ``make synth UNIT=mnu_fetch_sel`` was repeated, with
  +62.2 ps under the unit's budget (Synthesis notes, Results). The unit's ports are unchanged.
* Equivalence was run on the routed units of ``PNR_UNITS`` (``make pnr``, which runs ``make
  pnr-equiv``), and each was proved equal to its current RTL. The synthesized whole design was not
  proved.
* The gate-level test (``make gate-test``) ran the synthesized whole design through reset from X
  and one top-level test, ``four_hot_loops`` seed 1, at the ports only. That test's back end is
  always ready, so the deliver's held offers and long holds are not reached on the netlist. The low
  threshold cells run on copies of the regular threshold cell models, because the platform has no
  models of their own. The reference model, the internal monitor and the measured targets cannot
  run on a netlist. Other tests and seeds, a routed netlist and timed gate simulation were not run.
* Of the house style, request and response structs are type parameters only in the units with a
  request and response port (eight modules).
