Known issues
============

This is the project's one list of failing tests, missed targets, weaknesses and features not yet
built. Each line gives the item and its reason. A test named here as ``unit:NAME`` or ``top:NAME``
is run by ``make test`` and reported, but does not fail the run. ``top:NAME`` covers every seed of a
top-level test, and ``top:NAME.sSEED`` one seed.

Failing tests
-------------

* ``top:redirect_latency``: missed target, see below.
* ``top:predecode_cost``: missed target, see below.
* ``top:all_threads_redirected``: missed target with one or two restarts pending in seed 22, see
  below.

Missed targets
--------------

* Redirect latency: with one or two restarts pending, worst 7 cycles against the required 6 in
  ``redirect_latency``, one redirect over in seeds 11 and 211 and none in seeds 111 and 311 (797 to
  863 redirects, mean 6.00 in every seed). With three or four pending, worst 7 and 6, none over.
  Measured by ``make test``. Without the F2 stage the same test gave worst 7, mean 5.21 to 5.25 and
  86 to 108 over per seed. The F2 stage adds a cycle to every restart until the back-end redirect
  overrides P1 and F0 in its arrival cycle.
* Redirect latency with all four threads redirected at random, in ``all_threads_redirected``: worst
  7 cycles against 6 with one or two restarts pending in seed 22 (2 of 1,683 over), and the target
  met in the other seeds and in every seed with three pending (worst 7) and four pending (worst 8),
  measured by ``make test``.
* Predecode redirect cost: worst 5 cycles against the required 4 with one or two restarts pending,
  one jump over in seed 212 and none in the other seeds (252 to 276 jumps, mean 3.96 to 3.99), in
  ``predecode_cost``. Measured by ``make test``. Without the F2 stage the mean was 2.98 to 3.02,
  with 2 to 6 jumps over per seed.
* Clock: worst setup slack -768.8 ps at 3125 ps, with 15,998 of 88,884 endpoints failing, measured
  by ``make synth`` with the F2 stage (-1064.6 ps without it). The longest path runs through F4 from
  the deliver thread choice (``turn_q``) through the end check to the lane register (-768.8 ps), and
  the same path into the aligner's queue count leaves ``mnu_align`` at -666.9 ps. The fetch choice
  to the cache macro addresses (-748.6 ps) and the FTQ retire pointer to the predictor row
  (-734.7 ps) follow. The same design without the restart length from P3 gave
  -741.6 ps in ``mnu_deliver`` and -679.3 ps in ``mnu_align``, so these figures move by about a
  hundred picoseconds between runs with the same F4 logic. ``syn/README.rst`` lists the paths
  of an earlier run. Place and route was not run.
* Layout setup: ``mnu_path_ras`` misses setup at the slow corner by 53.4 ps on 23 endpoints,
  measured by ``make pnr``. All of them lie on the combinational path from ``retire_i`` to
  ``obs_restore_o``, which the port budget leaves 565 ps, and its register paths meet. Of the two
  small units that also miss the clock in synthesis, ``mnu_fetch_sel`` misses by 277.1 ps on 125
  endpoints (from ``icount_i`` and ``wait_count_i`` to its outputs) and ``mnu_pred_sel`` by
  111.5 ps on 72 (from ``policy_i`` to ``pred_req_o``), measured by ``make pnr UNIT=<unit>``. Both
  fail only on input-to-output paths. Every unit laid out meets hold at both corners and routes
  with no violation.

Weaknesses
----------

* A restart held by a full FTQ is reached at the top level only in ``predecode_long``, whose back
  end retires an entry in 30% of cycles, so the queues fill during the spin loops (40% left seed 313
  without a held restart once the predictor slot was picked one cycle ahead). With the default retirement rate, the trial form of ``predecode_cost`` that
  first showed the case (160 hop lines, a 2,000-iteration spin loop, seed 12) did not fill a queue
  again. No other top-level test holds a restart for a full queue.
* Cache builds with fewer than 8 MSHRs or ways are checked only by the MSHR line proof (4 MSHRs, 2
  ways). No simulation test builds them.
* Each window record holds 58 bits per parcel position, so the window buffers grew by about 15,000
  flops and ``mnu_align_thread`` holds half of the gates.
* ``short_streams``, which does not judge the predecode redirect cost, reports 550 to 618 of about
  1,000 measured jumps over 4 cycles (worst 7) in its four seeds, most of them in ``short_loops``,
  which has no direct jumps. Whether the model picks the right redirects to measure there was not
  investigated.
* A restart whose prediction ends with a fall-through exactly where the delivered instructions end
  keeps them, correctly, but the random phases of the aligner test never produce an early end; only
  three directed cases cover the rule.
* In 12 extra seeds of each of six predictor and redirect tests, no run killed a restart that PS
  picked or left P1 empty with threads eligible. A back-end redirect on the port keeps PS off its
  thread, and no predecode squash met a thread with a pending restart. Only the reference model's
  self-test feeds these cases.
* No top-level test reaches a 32-bit instruction on the 128th parcel of an entry, because trained
  streams end on instruction boundaries. Only the predecode and aligner unit tests cover the
  closing of such an entry.

* Hold at the constraints' 60 ps clock uncertainty is met only with many delay buffers. They make
  up 27 to 45 percent of the cells of the four units of ``make pnr`` and raise the utilization of
  ``mnu_thread_ctl`` to 75 percent.

Not built or not run
--------------------

* Of the revised alignment the F2 records, the seam decoder, the cut from buffered windows and the
  restart length from P3 are built. The view registers, the end checks per position in F3, the
  predecode redirect per thread from F3, and the stop flags with the F4 accept from them are not
  built.
* The back-end redirect does not override P1 in its arrival cycle (cycle 0). Its restart claims P1
  from the squash bus in cycle 1, as before the one-cycle-ahead pick, and the rows of a restart on
  the bus are still hashed in its squash cycle (the predictor address pins have about 0.8 ns of
  slack with it). The fixes that the pipeline revision review ties to the cycle-0 override (T1 in
  the deliver stage, T2, T7 and T12) and the thread control test of T2 were not built.
* Place and route of the whole design and of the six units that miss the clock alone and are not
  small (``mnu_stream_pred``, ``mnu_ftq``, ``mnu_icache``, ``mnu_align``, ``mnu_predecode`` and
  ``mnu_deliver``) were not run.
* Equivalence was run on the routed units of ``PNR_UNITS`` only (``make pnr-equiv``). The
  synthesized whole design and the routed ``mnu_fetch_sel`` and ``mnu_pred_sel`` were not proved.
* The gate-level test (``make gate-test``) ran the synthesized whole design through reset from X
  and one top-level test, ``four_hot_loops`` seed 1, at the ports only. The reference model, the
  internal monitor and the measured targets cannot run on a netlist. Other tests and seeds, a
  routed netlist and timed gate simulation were not run.
