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
* ``top:calls_and_tables.s102`` and ``top:calls_and_tables.s302``: a predecode redirect to
  0x807000fe, the last parcel of a window in ``cross_boundaries`` (thread 3), delivers the 32-bit
  instruction there as a compressed one with a zero upper half when the restart's second window
  (line 0x80700100) misses in the cache. Seeds 2 and 202 find the line cached and pass.
* ``top:stale_end``: after the predictor learned a ``c.jr ra`` on the last parcel of a window and the
  code was rewritten into a 32-bit ``addi`` across the window end (with ``fence.i``), the ``addi`` is
  delivered with a zero upper half (0x00000513 for 0x00150513), in every seed. See the stale end
  under Weaknesses.

Missed targets
--------------

* Redirect latency: worst 8 cycles against the required 6, measured by ``make test`` in
  ``redirect_latency``. Seed 11 has 5 of 765 redirects over, and seeds 111, 211 and 311 have a worst
  case of 7 with 5, 3 and 6 over. Most restarts reach the port in cycle 5. The remaining
  cases lose the F3 thread slots or their bank to other restarts; restart priority in deliver was
  added once and cut the worst case from 8 and 175 samples over to these 5.
* Predecode redirect cost: worst 6 cycles against the required 4 in each of the four seeds of
  ``predecode_cost`` (``make test``), with 5 of 231, 13 of 251, 4 of 233 and 10 of 242 jumps over. The over-limit cases are restarts whose first window loses
  its bank to an older restart, or whose target is itself a jump held until the length arrives.
* Clock: worst setup slack -1064.6 ps at 3125 ps, with 16,058 of 75,363 endpoints failing,
  measured by ``make synth`` (the first run gave -1176.9 ps; registering the ICOUNT sums was the
  second attempt). The longest paths run from the fetch choice to the cache macro addresses, from
  the FTQ parcel sum through the policy compare to the predictor row address, and through the
  whole F3 stage (thread choice, predecode and lane packing) in one cycle. ``syn/README.rst`` lists
  them. Place and route ran only on the four units that meet the clock alone (``make pnr``,
  ``syn/README.rst``) and on two small units that do not.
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

* No test checks the aligner's window release cycle by cycle: mutant M02, which releases a fully
  cut window one cycle late, survives and is waived.
* The aligner's F2 cut path is at the clock limit on its own (about 3.3 ns from the cache response
  register).
* A taken end on a window's last parcel inside a 32-bit instruction, with no older instruction of
  the entry to carry the stale end, passes that instruction with a zero upper half unless the next
  fetched window is the contiguous one. ``stale_end`` fails on it.
* When a restart's prediction ends the stream among instructions already delivered, the next
  instruction closes the entry through a predecode redirect. If the speculative window that holds
  that instruction was dropped before the length arrived, it is never fetched again and the thread
  waits. The FTQ would have to refetch that window, or an entry would have to close with no
  instruction. ``restart_early_end`` makes about 1,000 restarts a seed whose prediction ends inside
  the first window while the speculative window's line is not cached, and passes. Whether a
  prediction arrived after the aligner had passed its end is not visible at the ports. In a traced
  sample of 2,404 restarts no slot reached the port before its prediction, so the case may not be
  reached.
* ``short_streams``, which does not judge the predecode redirect cost, reports 550 to 618 of about
  1,000 measured jumps over 4 cycles (worst 7) in its four seeds, most of them in ``short_loops``,
  which has no direct jumps. Whether the model picks the right redirects to measure there was not
  investigated.
* A restart whose prediction ends with a fall-through exactly where the delivered instructions end
  keeps them, correctly, but the random phases of the aligner test never produce an early end; only
  three directed cases cover the rule.
* No top-level test reaches a 32-bit instruction on the 128th parcel of an entry, because trained
  streams end on instruction boundaries. Only the predecode and aligner unit tests cover the
  closing of such an entry.
* Hold at the constraints' 60 ps clock uncertainty is met only with many delay buffers. They make
  up 27 to 45 percent of the cells of the four units of ``make pnr`` and raise the utilization of
  ``mnu_thread_ctl`` to 75 percent.
* A failed half line is retried by the next miss, so a thread woken for the good half of the same
  line can miss again and wait for the refill. No test checks that it cannot starve.

Not built or not run
--------------------

* Place and route of the whole design and of the six units that miss the clock alone and are not
  small (``mnu_stream_pred``, ``mnu_ftq``, ``mnu_icache``, ``mnu_align``, ``mnu_predecode`` and
  ``mnu_deliver``), equivalence of routed netlists and the gate-level test were not run.
* The test plan has no user cover points yet, so coverage reports only Verilator's line and branch
  points.
