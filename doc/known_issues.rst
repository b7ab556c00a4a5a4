Known issues
============

This is the project's one list of failing tests, missed targets, weaknesses and features not yet
built. Each line gives the item and its reason. A test named here as ``unit:NAME`` or ``top:NAME``
is run by ``make test`` and reported, but does not fail the run. ``top:NAME`` covers every seed of a
top-level test, and ``top:NAME.sSEED`` one seed.

Failing tests
-------------

* ``top:predecode_cost.s12``: missed target, see below.
* ``top:predecode_cost.s312``: missed target, see below.
* ``top:same_bank_restarts.s146``: missed target, the predecode redirect cost (worst 5 against 4)
  with two restarts pending. Its redirect latency (worst 7 against 6) met the target once the
  one-cycle-ahead fetch pick was built. In every late case a
  back-end restart and a predecode restart of another thread have squash cycles at most one cycle
  apart, and their first windows need the same cache bank. The older restart takes the bank, so
  the other one fetches its first window a cycle late (see Missed targets).
* ``top:same_bank_restarts.s46``: missed target, the predecode redirect cost (worst 5 against 4)
  with two restarts pending, for the same reason as seed 146, in five jumps. The seed met the
  target before the one-cycle-ahead fetch pick, whose timing moved the restarts onto one squash
  cycle and bank.
* ``top:urgent_picks.s147``: reaches no urgent fetch pick (at least 1 required). Thread 0 waits at
  most 10 cycles in this seed, so it never turns urgent. Seeds 47, 247 and 347 reach one each, and
  ``urgent_two_threads`` reaches them in every seed.
* ``top:same_bank_restarts.s246``: missed target, the predecode redirect cost (worst 5 against 4)
  with two restarts pending, for the same reason as seed 146.
* ``top:same_bank_restarts.s346``: missed target, the predecode redirect cost (worst 5 against 4)
  with two restarts pending, for the same reason as seed 146.
* ``unit:fetch_bound``: three restarts fetch their first window a cycle later than the bound of
  Redirect timing allows: a predecode restart behind a back-end restart in the same bank, a lone
  restart behind an urgent pick in its bank (two restarts pending, counting the urgent thread) and
  one behind three urgent picks (four pending). A single-ported bank serves one window a cycle, and
  an urgent pick goes ahead of restarts because the fetch wait proof needs it (Design review,
  One-cycle-ahead fetch pick review, A1, and Review of the fetch pick and predecode redirect
  revisions, F1). The restart into the bank of an aged fill write now meets the bound.

Missed targets
--------------

* Predecode redirect cost: worst 5 cycles against the required 4 with one or two restarts pending,
  in seed 312 of ``predecode_cost`` (mean 3.99 over 269 jumps, one jump over), measured by ``make
  test``. Seeds 12, 112 and 212 meet it (worst 4, mean 3.99, 3.98 and 3.96 over 249 to 268 jumps),
  and every class with three or four restarts pending meets its bound. The jump over the limit
  shares its squash cycle with a back-end restart of another thread, which goes first, takes P1 and
  needs the same cache bank for its first window, so both the P1 slot and the first window of the
  predecode restart come a cycle late. A restart that only takes P1 late now cuts its first window
  with the length that P3 writes in that cycle and loses nothing. The F2 stage took the one cycle of
  slack that absorbed the bank wait, and a predecode redirect raised in F3 (see Not built) would
  give it back. Seed 12 was over only for a late P1, which no longer costs a cycle. Seed 212 was
  over for a shared bank as well, and meets the bound only because the timing of that run changed.
  Before the restart length fix seeds 12, 212 and 312 missed it (mean 3.95 to 3.99).
  Once a thread's own redirect and squash cycles stopped counting as fetch waits, which changes
  the wait counts that rank the picks, seed 12 missed it (worst 5, mean 3.98 over 263 jumps) and
  seed 312 met it, in ``make test-top``. The sweep figures below were not measured again.
  In a sweep of 60 further seeds (7001 to 7060) of ``predecode_cost`` on the current design, 32
  miss it, each with worst 5 cycles and one or two jumps over, and 28 meet it (means 3.92 to 4.00
  over 221 to 278 jumps per seed). Before the restart length fix, 42 of the 60 missed it.
* Clock: worst setup slack -404.3 ps at 3125 ps, with 2,253 of 82,787 endpoints failing and a
  total of -226 ns, measured by ``make synth`` on the RTL with the one-cycle-ahead fetch pick. The
  layout estimate is +14.7 ps. Synthesis now builds buffer trees on signals that reach eight or
  more data pins. The fetch choice meets the clock (+287.7 ps at the cache macro addresses, against
  -233.1 ps before the pick). By unit in that run: ``mnu_icache`` -404.3 ps (from the F1 request
  register through the hit and miss decision into the MSHR allocation), ``mnu_ftq`` -393.4 ps,
  ``mnu_itlb`` -193.1 ps (from the cache's F1 request register into its record registers) and
  ``mnu_align`` -169.8 ps (from the window count into the cut's offset), while ``mnu_deliver``,
  ``mnu_fetch_sel``, ``mnu_pred_sel``, ``mnu_thread_ctl``, ``mnu_stream_pred``, ``mnu_path_ras``
  and ``mnu_pred_train`` meet it. The figures move by up to 350 ps between runs of nearly the same
  RTL (Synthesis notes, Fetch side across runs).
* FTQ fetch pointer: the path from ``redirect_i`` through the fetch issue's case select into the
  fetch pointer offset misses the clock after four attempts (the stall sources and the follow step
  located ahead of the late select, the advance worked out per issue case, the next pointer worked
  out per issue count). Its best figure in a whole-design run was -6.9 ps, and the last run gave
  -393.4 ps. The lost pick's window still reaches the FTQ through the late case select, and the
  FTQ takes its offset from it after that select. Giving the FTQ both picked windows, so that the
  late select only chooses between offsets, was not built.
* Layout setup: four of the thirteen units of ``make pnr`` miss setup at the slow corner after two
  attempts, each on a path from an input port, measured by ``make pnr UNIT=<unit>``:
  ``mnu_align_thread`` -249.8 ps on the RTL before the split (from ``thread_i`` to
  ``extend_want_o``; the thread number is now a parameter, and the unit has not been laid out
  since), ``mnu_deliver`` -102.3 ps (``wait_aged_i`` to ``pd_redirect_o``), ``mnu_ftq``
  -59.5 ps at the hold uncertainty of 20 ps (the combinational read port, ``rd_req_i`` to
  ``rd_resp_o``, -57.5 ps at 60 ps) and ``mnu_icache`` -41.7 ps
  (``itlb_i`` to the MSHR line registers, through 61 hold buffers, after the allocation and join
  logic were shortened; the same RTL gave -14.8 ps at 60 ps hold uncertainty, and the RTL before
  it -28.5 ps). The first attempt, with regular threshold cells only and on earlier RTL, gave
  -158.5, -144.8 and -182.2 ps for the last three. Every unit routes with
  no router violation and meets hold at both corners.

Weaknesses
----------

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
* ``short_streams``, which does not judge the predecode redirect cost, reports 22 to 27 of 1,183 to
  1,268 jumps over 4 cycles (worst 5) with one or two restarts pending in its four seeds (22 to 25
  before a back-end redirect cancelled its thread's P1 restarts, which moved the runs). The cause
  is the one left in ``predecode_cost``. Each of the 20 jumps over that the runs print loses both
  the P1 cycle and F0 to a window of a restart of another thread in the same bank. Before the
  restart length was taken from P3 in the cycle of the first cut, 22 to 36 per seed were over, and
  40 of the 122 lost only the P1 cycle.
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
* Hold is met only with many delay buffers. At the hold uncertainty of 20 ps they are 15 percent of
  ``mnu_pred_train`` and 42 percent of ``mnu_icache`` (``make pnr``). In the cache nearly all pad
  input-port paths, whose 50 ps minimum delay counts from the ideal clock edge while its registers
  are clocked 196 to 427 ps later (``make pnr-hold-split``). At 20 ps they are 47 percent of
  ``mnu_stream_pred``, again mostly on input-port paths, 14 percent of ``mnu_ftq``, 11 percent of
  ``mnu_path_ras``, 10 percent of ``mnu_itlb`` and nearly none of ``mnu_pred_sel``,
  ``mnu_fetch_sel`` and ``mnu_predecode``. ``mnu_thread_ctl``, ``mnu_align_thread``,
  ``mnu_pd_check`` and ``mnu_deliver`` were last laid out at 60 ps.
* Urgent fetch picks (a wait count of 11 or more) are reached only by ``urgent_two_threads`` (2
  checked picks in each of its four seeds) and ``urgent_picks`` (1 in each of seeds 47, 247 and 347,
  none in 147), always in small numbers. An aged thread is picked before its wait reaches 11 under
  every other test's aging limit. Both tests write 11, keep one or two threads last under ICOUNT
  and redirect and restart the others, whose restarts take the ports and banks from the waiting
  threads' picks. The order inside the urgent class is fed to the model only by its self-test.
* The redirect latency bounds of every row of the class table are met by the listed seeds and by
  60 further seeds (7001 to 7060) each of ``redirect_latency`` and ``all_threads_redirected``, with
  no redirect over its bound (worst 6, 7 and 6 cycles with one or two, three and four restarts
  pending over 50,229, 1,345 and 57 redirects of ``redirect_latency``, and worst 6, 7 and 8 over
  108,373, 215,547 and 73,186 of ``all_threads_redirected``), measured by ``make tb-sweep`` on the
  one-cycle-ahead fetch pick with the urgent wait of 11 cycles. Those further seeds run outside CI.
  On the same seeds, an earlier sweep of the design that chose the fetch windows in their own cycle
  found 3 seeds of ``all_threads_redirected`` (7018, 7045 and 7047) with a redirect at 7 cycles,
  and a first sweep of the fetch pick found one in seed 7009 of ``redirect_latency``, where a
  thread whose aged pick was issuing still took an urgent pick. Seeds 7018 and 7009 stay in the
  test list.
* ``bash .ci/run`` on a clean clone took 51 minutes on 8 cores, with a synthesis run beside it for
  its first ten, against an aim of half an hour. The 180 top-level runs of ``make test`` run one at
  a time (20 minutes), and the coverage build of the harness compiles one large file for about 15
  minutes.
* The cache testbench's check that no two MSHRs hold one line reads the MSHR registers of the
  design. It takes no expected value from them.
* A fill write that has waited four cycles yields its bank only to urgent picks and to the windows
  of restarts, and the fetch selection asserts so in every simulation. A back end that redirects
  threads into the bank of a waiting fill write in every cycle holds that fill write, and every
  thread waiting for its line, for as long as it does so. No test drives such a back end.
* Three restarts of one squash cycle can issue their first windows out of the order in which P1
  serves them, so one restart's P1 comes two cycles after its first window. The effect on the
  aligner was not checked (Design review, One-cycle-ahead fetch pick review, A6).

Not built or not run
--------------------

* Of the revised alignment the F2 records, the seam decoder, the cut from buffered windows, the
  restart length from P3 and the end checks in F3 stored with each queued instruction are built.
  The fixed view registers of the two oldest windows and the predecode redirect raised per thread
  in F3 are not: the redirect is still raised in F4, at most one per fetch port. A build of the
  redirect in F3, with its checks computed beside the walk from registers, met the predecode
  redirect cost on every listed seed and on 60 further seeds (worst 4) but was taken back out of
  the design: with it the top-level simulations ran five times slower, so the suite no longer fit
  its time, ``all_threads_redirected`` seed 122 reached 7 cycles against 6 (a predecode restart,
  now a cycle older, took both fetch ports from a back-end restart), and ``make synth`` gave
  ``mnu_thread_ctl`` -532.1 ps on the new raise path and ``mnu_deliver`` -323.0 ps. A fresh review
  of it also found that a redirecting instruction kept in the queue keeps the predicted-taken flag
  of its cut, and that the first cut in the cycle of the P3 write is not seen by the raise. The
  reverted merge is in the history of the design.
* The back-end redirect does not override P1 in its arrival cycle (cycle 0). Its restart claims P1
  from the squash bus in cycle 1, as before the one-cycle-ahead pick, and the rows of a restart on
  the bus are still hashed in its squash cycle (the predictor address pins have about 0.8 ns of
  slack with it). The fixes that the pipeline revision review ties to the cycle-0 override (T1 in
  the deliver stage, T7, T12, and of T2 the claim position) were not built and do not apply to the
  design as built. Of T2 the cancels of the P1 claim and of the fetch claims are built, so a
  restart of a thread whose back-end redirect is on the port takes neither P1 nor a cache bank in
  that cycle.
* Place and route of the whole design, and of the glue of ``mnu_align`` (its epoch check, one-hot
  free count and extension registers), which ``make pnr`` lays out as its thread aligner and parcel
  decoder, were not run.
* Equivalence was run on the routed units of ``PNR_UNITS`` (``make pnr-equiv``). The routed
  ``mnu_thread_ctl`` and ``mnu_align_thread`` were proved before their RTL last changed, and have not
  been laid out or proved since. The synthesized whole design was not proved.
* The gate-level test (``make gate-test``) ran the synthesized whole design through reset from X
  and one top-level test, ``four_hot_loops`` seed 1, at the ports only. The low threshold cells run
  on copies of the regular threshold cell models, because the platform has no models of their own. The reference model, the
  internal monitor and the measured targets cannot run on a netlist. Other tests and seeds, a
  routed netlist and timed gate simulation were not run.
* Of the house style, request and response structs are type parameters only in the units with a
  request and response port (eight modules).
