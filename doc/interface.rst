Minuet-IFU interface specification
==================================

Minuet-IFU fetches instructions for four hardware threads of an RV64GC core. It predicts streams of
instructions, queues them per thread in fetch target queues (FTQs), reads them from its instruction
cache and hands up to eight expanded instructions per cycle, from at most two threads, to the back
end. This document gives what you see at the ports and registers, and the rules you need to check the
block from outside. Names of types and constants are those of the package ``mnu_pkg``.

The block has one clock, ``clk_i``, and one active-low reset, ``rst_ni`` (see Reset). Every input is
sampled at the rising edge of ``clk_i``.

Terms
-----

A *parcel* is 16 bits. Instructions are one parcel (compressed) or two parcels. A *window* is an
aligned 32-byte block of the virtual address space, and a *line* is an aligned 64-byte block.

A *stream* is a run of sequential instructions that the predictor treats as one unit. It starts at the
target of a taken control transfer (or at a redirect target) and ends at the next instruction that
transfers control, or earlier. Its *length* is counted in parcels, from 1 to 128.

Each thread has a fetch target queue of 16 entries. An *entry* holds one predicted stream: its start,
length, target and end type. Entries of a thread get consecutive indexes modulo 16, in program order.
A thread start gives the first entry index 0. The ``ftq_index`` on every slot, redirect and retirement
names such an entry. The *start* of an entry is the PC of its first instruction.

Stream end types (``end_type_e``):

.. list-table::
   :header-rows: 1

   * - Value
     - Name
     - Meaning
   * - 0
     - ``END_FALL``
     - The stream ends without a taken transfer. The next stream starts right after it.
   * - 1
     - ``END_COND``
     - A taken conditional branch.
   * - 2
     - ``END_JUMP``
     - A direct jump (``jal`` whose rd is neither x1 nor x5, ``c.j``).
   * - 3
     - ``END_CALL``
     - A direct call (``jal`` with rd x1 or x5, ``c.jal`` is not in RV64).
   * - 4
     - ``END_IJUMP``
     - An indirect jump (``jalr``, ``c.jr`` that is neither call nor return).
   * - 5
     - ``END_ICALL``
     - An indirect call (``jalr`` with rd x1 or x5, ``c.jalr``).
   * - 6
     - ``END_RET``
     - A return (``jalr`` or ``c.jr`` with rs1 x1 or x5 and rd neither x1 nor x5).
   * - 7
     - ``END_TRAP``
     - The stream was cut by a trap or a trap return. Used on retirements only.

A ``jalr`` with rd in {x1, x5} and rs1 in {x1, x5} is an indirect call.

Ports
-----

Back-end slot port
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``be_slot_o[7:0]``
     - out
     - ``be_slot_t`` each
     - Eight lanes, fields below
   * - ``be_ready_i[3:0]``
     - in
     - 1 per thread
     - The back end takes every offered slot of thread t in this cycle
   * - ``be_icount_i[3:0]``
     - in
     - 8 per thread
     - Instructions of thread t in decode, rename and dispatch

Fields of ``be_slot_t``:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - The lane holds a slot
   * - ``instr``
     - 32
     - The instruction, a compressed one expanded to its 32-bit form
   * - ``compressed``
     - 1
     - The instruction was 16 bits long in memory
   * - ``pc``
     - 48
     - Virtual address of the instruction
   * - ``thread``
     - 2
     - Thread
   * - ``ftq_index``
     - 4
     - FTQ entry in which the instruction starts
   * - ``pred_taken``
     - 1
     - The instruction is the last of its entry and the entry is predicted to end taken
   * - ``fault``
     - 2
     - ``FAULT_NONE`` (0), ``FAULT_PAGE`` (1, instruction page fault), ``FAULT_ACCESS`` (2, instruction
       access fault)
   * - ``fault_upper``
     - 1
     - Only the second parcel of the instruction faulted (the fault address is ``pc + 2``)

A slot transfers in a cycle when its ``valid`` is high and ``be_ready_i`` of its thread is high. The
back end takes all offered slots of a thread or none of them. A slot that does not transfer is offered
again, unchanged and in the same order, in a later cycle, until it transfers or its thread is squashed
by a back-end redirect. ``valid`` and the slot contents never depend combinationally on
``be_ready_i``.

A thread is refused in a cycle when it has a slot on the port, its ``be_ready_i`` is low and it is
not squashed by a back-end redirect. Each thread counts its refused offers in a row (*n*). The count
returns to 0 in a cycle in which the thread's ``be_ready_i`` is high, whether or not the thread is on
the port, at a back-end squash of the thread, and when a pause runs to its end, unless the thread
receives the long hold in the last cycle of a cut hold's pause (below). It keeps its value while
the thread is off the port outside a pause.

At most one thread at a time holds the long hold. Each thread has a level *L*, 1 at reset, and a
long-hold length *H* = 8 x 2\ :sup:`L` offers. *L* goes from 1 to 21, so *H* goes from 16 to
16,777,216. A gap is the number of cycles from one ready of the thread to its next (1 for readies in
consecutive cycles), and the count stops at 16,777,215. In a cycle in which the thread's
``be_ready_i`` is high, *L* is set, up or down, to the smallest level whose *H* is at least *G* + 8,
where *G* is the longest of the thread's last four gaps, the one that this ready ends included.
For a *G* of 16,777,209 or more no level's *H* reaches *G* + 8, and *L* is set to 21. Gaps before
reset count as 1, and the gap that the first ready after reset ends is counted from reset (1 for a
ready in the first cycle after reset). Between readies *L* only rises, by one at each long hold that
uses all its offers. A cut hold keeps the level. A refused offer, the *n*-th of the row, leads to
the following:

* The thread holds the long hold: it is offered again in the next cycle while *n* < *H*. At
  *n* = *H* the hold ends without a transfer: *L* rises by one (it stays at 21), the thread pauses
  for 7\ *H* cycles and the long hold passes on.
* The long hold is free: the thread takes it and goes on as its holder. When two refused threads
  find it free in one cycle, the first in the order pointer + 1, pointer + 2, pointer + 3, pointer
  (modulo 4) takes it. The long-hold pointer names the last thread that took or received the long
  hold, and is 0 at reset.
* Otherwise the thread asks for the long hold and holds a short hold: it is offered again in the
  next cycle while *n* < 8. At *n* = 8 the hold is cut: the thread pauses for 56 cycles and keeps
  its level.

A thread asks from its first refused offer without the long hold until it transfers, is squashed by
a back-end redirect or receives the long hold. When the holder transfers, ends its hold at
*n* = *H* or is squashed by a back-end redirect, the long hold passes to the next asking thread
after the holder (in the order holder + 1, holder + 2, holder + 3, modulo 4), or becomes free when
no thread asks. The thread that receives it keeps its count. If it receives it in a cycle of a cut
hold's pause, the last cycle of the pause included, the pause ends there and the count stays at the
8 offers of the cut hold, unless the thread's ``be_ready_i`` is high or it is squashed by a
back-end redirect in that cycle. A thread that takes a free long hold ranks as its holder in the
choice of that cycle, and a thread that receives it ranks as its holder from the next cycle.

A pausing thread is not offered. A pause of *D* cycles that starts with a refusal in cycle *c* keeps
the thread off the port in cycles *c* + 1 to *c* + *D*. A pause ends early when ``be_ready_i`` of the
thread is high, at a back-end squash of the thread, and, after a cut hold only, when the thread
receives the long hold. A thread whose pause ends early in cycle *m* can be offered from cycle
*m* + 2. A ready, a squash or a receipt of the long hold in cycle *c* + *D*, the last cycle of the
pause, does not delay the thread, which can be offered from cycle *c* + *D* + 1. A thread that is
cut in the cycle in which it receives the long hold does not pause, and it can be offered from the
cycle after next. A thread refused for the first time in the cycle in which the holder gives the
long hold up asks in that cycle and can receive it. A thread that transfers in that cycle, or is
squashed by a back-end redirect in it, does not ask in it and cannot receive it.

The threads that can be offered rank in this order: threads with a wait count at ``AGING_LIMIT`` or
above (see Aging); a thread whose first group after a restart reaches F4, until its first
placement; the holder of the long hold while it is refused with offers left or has lost its place
in the middle of its hold, and a refused thread that takes the free long hold; held threads
(refused, with offers of their hold left, and threads that lost their place in the middle of such a
hold); a holder new to the port; the rest. In the rest, a thread that asks for the long hold goes
after the other threads when its last gap was longer than 8 cycles or its ``be_ready_i`` was low
in each of the 8 cycles before this one. Its last gap is the gap that its latest ready before this
cycle ended. In a cycle in which its ``be_ready_i`` is high, the gap that this ready ends is not
yet its last gap, so a thread ready in cycles 0 and 8 after a longer gap still goes after the
others in the choice of cycle 8. A thread that transfers in this cycle does not ask.

A thread that receives the long hold in a cycle in which it is not placed for the next cycle is a
holder new to the port from the next cycle until it is placed. This one rule covers a receipt in a
pause, in the cycle in which the thread is cut, and while the thread is off the port in the middle
of a short hold. Such a holder ranks neither as a holder that lost its place nor as a held thread.
A holder that comes back from a cut hold's pause therefore waits for the held threads on the port
to end their holds.

Threads of one rank, and of each part of the rest, go in round-robin order from a turn pointer,
which is 0 at reset and moves past the last thread that the round robin places. Threads placed for
one of the first five ranks do not move it.
A holder that transfers passes the long hold on in that cycle and ranks as any other thread for its
next placement. A held thread or a holder that loses its place to threads ranked above it leaves
the port, keeps its count, and keeps its rank until it is placed again. A thread that is chosen
with a group of which the predecode accepts nothing, and that has no slot in its skid buffer, takes
a position but shows no slot in it.

A thread holds slots while its deliver skid buffer is not empty or F4 offers it accepted
instructions. For a thread that holds slots in every cycle, the port gives these bounds. *λ*\ (*P*)
is the smallest whole number at or above log\ :sub:`2`\ *P*.

.. list-table::
   :header-rows: 1

   * - Back-end ready of the thread
     - Bound
   * - High at least once in every 8 consecutive cycles
     - The thread transfers a slot at least once in every 32 consecutive cycles that start after
       its second ready of the pattern. For a thread that does not ask for the long hold before
       that ready, from the pattern's start
   * - High in cycles exactly *P* apart, *P* from 9 to 16,777,216, every other thread always high
       or idle
     - From 2 *λ*\ (*P*) *P* cycles after the pattern starts, the thread transfers in every
       cycle in which its ready is high
   * - *k* threads (1 to 4) high in cycles exactly *P*\ :sub:`1` to *P*\ :sub:`k` apart, each
       from 9 to 16,777,216, the other threads always high or high at least once in every 8
     - From 2 *λ*\ (*P*\ :sub:`max`) (*P*\ :sub:`1` + ... + *P*\ :sub:`k` + 64) cycles after
       the patterns start, each of the *k* threads transfers at least once in every
       *P*\ :sub:`1` + ... + *P*\ :sub:`k` + 64 cycles
   * - High in cycles exactly *P* apart, *P* above 16,777,216
     - No bound
   * - Held low, with no back-end redirect of the thread (a stall), whatever it did before the stall
     - In each stall, over any run of cycles that starts after its ready was last high and ends at
       the end of one of its pauses that ran its full length, the thread is on the port in at most
       one cycle in eight. Its first pause of the stall starts at or before its *H*-th refused offer
       of the stall, for the *H* of the level that its last ready set (1 after reset). This holds
       for each such
       thread over its own runs

Threads with a wait count at ``AGING_LIMIT`` or above and threads that offer their first slot after
a squash rank ahead of the others, so the first row holds over cycles in which no other thread is
one of them, and the second and third rows over cycles in which at most one other thread is. A
thread that asks for the long hold when its back end turns to a ready at least once in 8 still
goes after the others by its last gap up to the choice of its second ready's cycle, and can go 32
cycles or more from its first ready without a transfer. A slow back end that missed its ready and one that turned fast cannot be told
apart at the first fast ready. A back end that is ready once in each aligned block of *P* cycles, at varying offsets, is not covered
by the second and third rows. Its gaps range up to 2\ *P* - 1, and the level set from the last four
gaps can fall short of a longer gap that follows them. A back-end redirect ends a pause, so a back
end that holds its ready low and redirects the thread can keep it on the port for longer. A stall starts from the level of the last
four gaps before it, so after four readies at most 8 cycles apart the first long hold of a stall is
16 offers. Each hold of a stall that ends without a transfer raises the level by one, so the long
holds of a stall double from one to the next. A slow thread that asks for the long hold receives
it when such a hold ends, and keeps it through the held thread's pause. A stall reaches the top level of 16,777,216 offers only
after about 134,000,000 cycles.

In each cycle, the lanes hold slots of at most two threads. The slots of one thread sit in program
order in increasing lane numbers. Lanes of two threads can interleave in any way. An invalid lane
carries no meaning.

A compressed instruction is expanded to the 32-bit instruction that the RISC-V compressed extension
names as its equivalent. A reserved or illegal 16-bit encoding is passed zero-extended in ``instr``,
with ``compressed`` set, so the back end raises an illegal-instruction exception.

A *fault slot* has ``fault`` other than ``FAULT_NONE``. Its ``instr`` is undefined. It stands for the
first instruction that touches a window whose fetch faulted, at that instruction's PC. After a fault
slot, the thread delivers nothing more until a redirect.

``pred_taken`` is set only on the last instruction of an entry whose predicted end type is not
``END_FALL``. The back end uses it to check the predicted direction. When the next slot of a thread
does not follow the previous one by the previous one's length, the previous one carries
``pred_taken``, and the next slot's PC is the predicted target. If a slot of a thread follows a
``pred_taken`` slot, it is the predicted target's instruction.

Redirect port
~~~~~~~~~~~~~

``redirect_i`` is a ``redirect_t``. It has no ready. The block takes one redirect per cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A redirect is present
   * - ``thread``
     - 2
     - Thread
   * - ``ftq_index``
     - 4
     - Entry that holds the redirecting instruction (ignored for thread start and thread stop)
   * - ``target``
     - 48
     - Correct next PC (ignored for thread stop)
   * - ``cause``
     - 3
     - ``cause_e``, table below
   * - ``end_type``
     - 3
     - Resolved end type of the redirecting instruction (branch mispredict only)
   * - ``length``
     - 8
     - Resolved length of the entry, in parcels, as the cause defines it
   * - ``sfence_addr_valid``, ``sfence_addr``
     - 1, 48
     - Address operand of ``sfence.vma`` (rs1 not x0)
   * - ``sfence_asid_valid``, ``sfence_asid``
     - 1, 16
     - ASID operand of ``sfence.vma`` (rs2 not x0)

The length of an entry is counted from the entry's start (the PC of its first instruction, which is
the first slot that the back end received for it) in parcels.

.. list-table::
   :header-rows: 1

   * - Cause
     - When
     - ``length``
     - ``end_type``
   * - ``CAUSE_MISPREDICT`` (0)
     - The instruction after the redirecting instruction is not the next delivered one: a wrong
       direction, a wrong or missing target, a return, or a stream cut early
     - Through the redirecting instruction
     - The instruction's resolved type: ``END_FALL`` for a conditional branch that is not taken or any
       other instruction that does not transfer control
   * - ``CAUSE_TRAP`` (1)
     - An instruction traps (including a fault slot, ``ecall`` and ``ebreak``)
     - Up to but excluding the trapping instruction (0 when it is the entry's first)
     - Ignored
   * - ``CAUSE_TRAP_RETURN`` (2)
     - ``mret`` or ``sret`` retires
     - Through the return instruction
     - Ignored
   * - ``CAUSE_FENCE_I`` (3)
     - ``fence.i`` retires, target is the next PC
     - Through the fence
     - Ignored
   * - ``CAUSE_SFENCE_VMA`` (4)
     - ``sfence.vma`` retires, target is the next PC
     - Through the fence
     - Ignored
   * - ``CAUSE_THREAD_START`` (5)
     - The thread starts at ``target``
     - Ignored
     - Ignored
   * - ``CAUSE_THREAD_STOP`` (6)
     - The thread stops
     - Ignored
     - Ignored

A redirect of cause 0 to 4 for entry *i* of thread *t* has these effects.

* Every entry of *t* younger than *i* is squashed. So are every instruction of *t* that has not yet
  transferred on the slot port and the thread's prediction in flight.
* Slots of *t* that transfer in the cycle of the redirect on ``redirect_i`` are of the old path, and
  the back end drops them.
* Entry *i* stays in the FTQ. It now ends after ``length`` parcels, with the resolved end type. It
  leaves the FTQ only by retirement.
* Entry *i* + 1 (modulo 16) is opened at ``target``. The next slot of *t* that transfers has PC
  ``target`` and ``ftq_index`` *i* + 1.
* The thread's path history and return stack are restored to their values after entry *i*, taking
  entry *i*'s resolved length and end type into account.

A branch-mispredict redirect can name an entry whose instruction resolved not taken inside the stream
(``END_FALL``, target is the next PC). A trap redirect can name an entry with length 0. The back end
must still retire that entry (see retirements), and training ignores it.

A redirect must name an entry that has not yet retired and of which the back end received the
redirecting instruction, or, for a trap at the first instruction, the fault slot or instruction that
traps.

Thread start clears every entry, the path history and the return stack of the thread, and opens entry
0 at ``target``. Thread stop squashes every entry and every instruction of the thread in the block and
idles it. A stopped thread fetches nothing until a thread start. After reset every thread is stopped.
Causes 0 to 4 must name a running thread, one that was started and has not been stopped since.

``fence.i`` also invalidates the whole instruction cache, for all threads, and drops fills in flight:
bytes delivered after the redirect are never older than memory at the fence. ``sfence.vma`` also
invalidates the thread's matching ITLB entries, by address (``sfence_addr_valid``), by ASID
(``sfence_asid_valid``, global entries excepted), both, or all of the thread's entries when neither is
valid, and stops the thread's outstanding walks from installing.

Retirement port
~~~~~~~~~~~~~~~

``retire_i`` is a ``retire_t``, one per cycle, without ready.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - A retirement is present
   * - ``thread``, ``ftq_index``
     - 2, 4
     - The entry that retires
   * - ``length``
     - 8
     - Resolved length in parcels, counted as for redirects, through the entry's last retired
       instruction (0 when its first instruction trapped)
   * - ``target``
     - 48
     - PC of the instruction executed after the entry
   * - ``end_type``
     - 3
     - Resolved end type: ``END_FALL`` when the entry ended without a taken transfer, ``END_TRAP`` when
       it ended at a trap or a trap return, else the transfer's type

The back end must retire every entry of which it received at least one slot, exactly once, in FTQ
order per thread, and only after the last of its instructions has retired. An entry named by a trap
redirect is retired too, with its length (possibly 0) and ``END_TRAP``. Entries squashed by a redirect
are never retired. A retirement and a redirect of one thread may arrive in the same cycle. The
retirement is applied first, and it must name an entry older than the redirect's.

Translation sideband
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``priv_i[3:0]``
     - 2 per thread
     - Privilege mode of thread t: ``PRIV_U`` (0), ``PRIV_S`` (1), ``PRIV_M`` (3)
   * - ``satp_i[3:0]``
     - 64 per thread
     - satp of thread t: MODE [63:60] (0 Bare, 8 Sv39, 9 Sv48), ASID [59:44], PPN [43:0]

The back end must change these only together with a redirect of the thread (trap, trap return,
``sfence.vma`` or thread start), in the same cycle as the redirect. Fetches of the thread after the
redirect use the new values. In M-mode or Bare mode the physical address equals the virtual address
(zero-extended).

AXI4 read master
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``axi_arvalid_o``, ``axi_arready_i``
     - 1, 1
     - Address handshake
   * - ``axi_arid_o``
     - 3
     - ID, equal to the MSHR index, 0 to ``mshrs`` - 1 (0 to 7 in the default build)
   * - ``axi_araddr_o``
     - 56
     - Physical address of the first 16-byte beat
   * - ``axi_arlen_o``, ``axi_arsize_o``, ``axi_arburst_o``
     - 8, 3, 2
     - Always 3 (four beats), 4 (16 bytes), WRAP (2)
   * - ``axi_arprot_o``
     - 3
     - Always 3'b100 (instruction, secure, unprivileged)
   * - ``axi_rvalid_i``, ``axi_rready_o``
     - 1, 1
     - Data handshake. ``axi_rready_o`` is low during reset and in the first cycle after reset, and
       high from the second cycle after reset on
   * - ``axi_rid_i``, ``axi_rdata_i``, ``axi_rresp_i``, ``axi_rlast_i``
     - 3, 128, 2, 1
     - Read data

Every request is a 64-byte wrapping burst of the line that missed, starting at the first beat of the
missed window, so the missed half line arrives first. At most one request per ID is outstanding, so
at most ``mshrs``. A build with ``mshrs`` below 8 keeps the 3-bit ID ports and never issues the IDs
from ``mshrs`` to 7 (with 4 MSHRs, bit 2 is always zero). A read beat with such an ID is taken and
ignored. Responses of different IDs can return in any order and interleave. Each half line is
judged by its own two beats: if either returns SLVERR or DECERR, that half is not cached and every
fetch that waits for it, or joins its MSHR later, gets an instruction access fault. The other half is
cached normally. The cache keeps no record of the error, so the next miss on the failed half requests
the line again. That request refills the way that holds the good half, so a half line is never valid
in two ways and a line never has two MSHRs. The good half stays valid during the refill and is
rewritten by it. It turns invalid only if it fails in that burst.

When every MSHR is live, a miss that needs a new one waits until any MSHR frees, and then
replays. A miss also waits in the same way while every way of its set is the victim of a live MSHR,
because two fills never target one way. With as many ways as MSHRs, as in the default build, this
happens only when every MSHR is live. A miss on a line that an MSHR already holds joins it instead.

L2 TLB port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``ptw_req_valid_o``, ``ptw_req_ready_i``
     - 1, 1
     - Request handshake
   * - ``ptw_req_o``
     - ``ptw_req_t``
     - ``id`` (0 or 1), ``thread``, ``vpn`` (VA[47:12]), ``satp`` (the thread's satp when the walk started)
   * - ``ptw_resp_valid_i``
     - 1
     - A response is present (no ready, the block always takes it)
   * - ``ptw_resp_i``
     - ``ptw_resp_t``
     - ``id``, ``fault`` (``FAULT_NONE``, ``FAULT_PAGE`` or ``FAULT_ACCESS``), ``ppn`` of the leaf,
       ``level`` (0 4 KB, 1 2 MB, 2 1 GB, 3 512 GB), ``flags`` (the leaf PTE's V R W X U G A D in bits 0
       to 7)

At most two walks are outstanding, with different IDs, and each gets exactly one response. The walker
checks the walk itself (invalid or misaligned entries give ``FAULT_PAGE``, an access error on a PTE
read gives ``FAULT_ACCESS``). The block checks the leaf's X, U and A bits against the thread's
privilege at every fetch. It also raises ``FAULT_PAGE``, without a walk, for a fetch translated under
Sv39 whose VA[47:39] are not all equal to VA[38]. A 512 GB Sv48 leaf is kept as the 1 GB page that
covers the access. An ``sfence.vma`` by address still compares the whole leaf, so a fence by any
address of the 512 GB leaf removes every 1 GB page kept of it.

Register port
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``reg_valid_i``, ``reg_ready_o``
     - 1, 1
     - Transfer when both are high. ``reg_ready_o`` is low during reset and in the first cycle after
       reset, and high from the second cycle after reset on
   * - ``reg_write_i``
     - 1
     - Write (1) or read (0)
   * - ``reg_addr_i``
     - 8
     - Byte offset
   * - ``reg_wdata_i``
     - 32
     - Write data
   * - ``reg_rvalid_o``, ``reg_rdata_o``
     - 1, 32
     - Read data, valid in the cycle after a read transfer

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CTRL``
     - RW
     - 0x0
     - [1:0] prediction policy: 0 round robin, 1 ICOUNT, 2 fewest FTQ entries, 3 fewest queued parcels.
       [2] fetch policy: 0 ICOUNT, 1 round robin
   * - 0x04
     - ``THREAD_ENABLE``
     - RW
     - 0xF
     - [3:0] thread enables
   * - 0x08
     - ``AGING_LIMIT``
     - RW
     - 8
     - [3:0] wait, in cycles, after which a thread goes ahead of the fetch policy. A written value
       below 1 is stored as 1, and one above 11, bits above [3:0] included, as 11
   * - 0x0C
     - ``THREAD_STATUS``
     - RO
     - 0x0
     - Four bits per thread t at [4t+3:4t]: running, stopped on a fault, waiting for a fill, waiting for
       a walk
   * - 0x10
     - ``TRAIN_DROPS``
     - RO
     - 0x0
     - [15:0] training updates dropped because the update queue was full, saturating

Other offsets read as zero and ignore writes. Unused bits read as zero. A register write takes effect
from the next cycle, and Selection policies gives the first pick that uses each field. Clearing an
enable stops new predictions and fetches for the thread. A restart that is pending still takes P1,
and its windows wait for the enable. Work already fetched drains to the port, and entries still leave only by retirement or by a back-end redirect.
Setting it again lets the thread go on where it was. The register map is also in ``sw/mnu_regs.h``.

Reset
-----

``rst_ni`` may be asserted at any time and must be released synchronously to ``clk_i``, within the input
budget of the constraints (Synthesis notes, Place and route). While it is low, no port accepts a
transfer: ``reg_ready_o``, ``axi_arvalid_o``, ``axi_rready_o``, ``ptw_req_valid_o`` and every
``be_slot_o`` lane's ``valid`` are low, and redirects, retirements and ``ptw`` responses are ignored.
The L2, the L2 TLB and the back end must be reset with the block. After reset every thread is stopped,
the FTQs, predictor row valid bits, cache valid bits, ITLB and return stacks are empty, and the
registers hold their reset values. Predictor and cache contents are not reset. The first cycle after
reset, which ends with the first rising edge at which ``rst_ni`` is high, accepts a redirect.
``reg_ready_o`` rises at that edge, so a register access presented in the first cycle is not taken, and
the register port takes its first transfer in the second cycle after reset.

Build configuration
-------------------

``mnu_top`` takes the parameter ``Cfg`` of type ``mnu_cfg_t``. The package derives every port width and
most internal widths from ``MnuDefaultCfg``, so the block is built, verified and supported only in that
configuration. ``mnu_top`` stops elaboration with an error for any other value, and every unit checks
the fields it uses in the same way.

The formal proofs also build two units alone in a smaller size, listed in the last column. Such a unit
keeps the package's port widths. A four-entry FTQ still carries 4-bit entry indexes, and an
instruction cache with four MSHRs keeps the 3-bit AXI ID and issues IDs 0 to 3 only. The cache's set
count stays 64 in every build, because the set index must lie within the 4 KB page offset.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Allowed values
     - Also allowed in a unit alone
   * - ``threads``
     - 4
     - 4
     - 2 (``mnu_ftq``)
   * - ``ftq_depth``
     - 16
     - 16
     - 4 (``mnu_ftq``)
   * - ``fetch_ports``
     - 2
     - 2
     -
   * - ``lanes``
     - 8
     - 8
     -
   * - ``l1_rows``
     - 512
     - 512
     -
   * - ``l2_rows``
     - 2048
     - 2048
     -
   * - ``pred_ways``
     - 4
     - 4
     -
   * - ``ras_depth``
     - 32
     - 32
     -
   * - ``train_queue_depth``
     - 8
     - 8
     -
   * - ``itlb_entries``
     - 48
     - 48
     -
   * - ``walks``
     - 2
     - 2
     -
   * - ``cache_sets``
     - 64
     - 64
     -
   * - ``cache_ways``
     - 8
     - 8
     - 2 or 4 (``mnu_icache``)
   * - ``cache_banks``
     - 4
     - 4
     -
   * - ``mshrs``
     - 8
     - 8
     - 2 to 7 (``mnu_icache``)
   * - ``align_windows``
     - 4
     - 4
     -
   * - ``skid_depth``
     - 8
     - 8
     -

Prediction
----------

Path history and indexes
~~~~~~~~~~~~~~~~~~~~~~~~

Each thread keeps a 20-bit path history *h*. After each stream with start *s* (the start recorded when
the stream was predicted, before any one-parcel move described under Streams), the history becomes

``h' = ((h << 2) ^ s[20:1]) mod 2^20``

A thread start clears it. The first level of the predictor has 512 rows of four ways, and the second
level 2,048 rows of four ways.

.. list-table::
   :header-rows: 1

   * - Value
     - Formula
   * - First-level row
     - ``s[9:1]``
   * - First-level tag
     - ``s[23:10]``
   * - Second-level row
     - ``s[11:1] ^ h[10:0] ^ h[19:11]`` (the last zero-extended to 11 bits)
   * - Second-level tag
     - ``s[25:12] ^ {h[6:0], h[19:13]}``

A second-level hit gives the prediction, else a first-level hit, else the stream falls through to the
end of the window after the start's window: its length runs from *s* to that window's end, its end
type is ``END_FALL``, and the next stream starts there. A stream predicted to end in a return takes its
target from the return stack when the stack holds a value, else from the predictor.

The target of every ``END_FALL`` prediction, from either level or from a miss, is *s* + 2 *L*, where
*L* is the predicted length in parcels. A hit can come from a row that another stream trained, when
both starts have the same row and tag. Such an alias can still give a wrong length or end type, but a
fall-through prediction never moves the thread off its own sequential path. Predictions with a taken
end take the target held in the row.

Return stack
~~~~~~~~~~~~

Each thread has a return stack of 32 committed entries and one speculative node per FTQ entry. A
stream predicted or resolved to end in a call pushes its return address, the PC that follows the call
(the entry's start plus twice its length, both as delivered). A return
pops. The stack is exact under redirects: after a redirect for entry *i*, the stack is the one that
held after entry *i* with its resolved end type. Only the 32 most recent committed entries are kept,
so a return deeper than that gets the predictor's target.

Each FTQ entry checkpoints the history and the top of stack as they were before the entry. The
observation point ``obs_restore`` shows, in the cycle of each redirect's squash, the history and top
pointer that the thread continues from.

Streams
~~~~~~~

Predicted streams are cut into window fetches. An instruction belongs to the entry in which it
starts, and no entry is ever longer than 128 parcels. When a predicted ``END_FALL`` end falls inside a
32-bit instruction, that entry grows by one parcel and the next entry starts one parcel later. Its
recorded start for history is unchanged. If that would leave the next entry empty, or one parcel long
with a taken end on the last parcel of a window, the block instead redirects itself at the straddling
instruction (end ``END_FALL``). A taken end inside a 32-bit instruction is stale, and the block
redirects itself as described next. A 32-bit instruction that starts on the 128th parcel of an entry
would end past the limit, so the entry is closed in front of it, whatever its predicted end, and the
instruction starts the next entry.

An entry of one parcel with a taken end on the last parcel of a window is fetched together with the
next window, because a 32-bit instruction there has its upper half in that window and no older
instruction of the entry can carry the stale end. When the instruction there is 16 bits and that
window faults, the block redirects itself at the instruction with its predicted end type and target,
so the fault does not stop the thread.

While the length of a restart entry is unknown, the block delivers an instruction only when it holds
the whole next instruction. If the length then ends the entry among instructions already delivered,
the oldest instruction not yet delivered closes the entry as a stale end (``END_FALL`` at that
instruction, next PC). No window is fetched again for it, also when the restart's second window was
dropped.

The block checks each predicted stream as it decodes it, and redirects itself (a *predecode
redirect*) in these cases. The redirecting instruction and everything older are delivered, except in
the last case of the table, where the redirect lies in front of the instruction. Everything younger of
the thread is squashed and the path continues at the new target.

.. list-table::
   :header-rows: 1

   * - Case
     - New end and target
   * - A direct jump or call lies before the predicted end
     - Ends at that instruction, its type and direct target
   * - The predicted end is a direct jump or call with a wrong target or type
     - Its type and direct target
   * - The predicted end is a conditional branch predicted as another type
     - ``END_FALL`` at the branch, next PC (the back end corrects the direction)
   * - The predicted end is not a control transfer, or a taken end lies inside an instruction
     - ``END_FALL`` at that instruction, next PC
   * - A 32-bit instruction starts on the entry's 128th parcel
     - ``END_FALL`` in front of it (length 127), the instruction's PC. It is delivered in the next
       entry

Indirect and return targets are checked by the back end only. A predecode redirect has the same effect
as a back-end redirect of cause ``CAUSE_MISPREDICT`` on the entry, except that it keeps the
already-decoded older slots.

Predecode redirect raise
~~~~~~~~~~~~~~~~~~~~~~~~

Each thread's aligner checks the instructions it cuts in F3 and raises the thread's predecode redirect
in the cycle that cuts the redirecting instruction into its instruction queue. For the close in front
of an overlong instruction, that is the cycle that cuts the overlong instruction. Call this cycle *r*.
The cut of a thread can hold several instructions, and the oldest of them that redirects, or that is
overlong, raises the redirect. Younger instructions of the same cut are dropped. A thread raises at
most one predecode redirect per cycle, and every thread can raise one in the same cycle.

The aligner registers the raise. ``pd_redirect_o[t]`` of ``mnu_align`` (``pd_redirect_t``) holds the
redirect of thread *t* in cycle *r* + 1, with these fields.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``valid``
     - Set for one cycle, in cycle *r* + 1
   * - ``thread``
     - *t*
   * - ``index``
     - FTQ entry of the redirecting instruction
   * - ``length``
     - Parcels from the entry start through the redirecting instruction, or up to the overlong
       instruction for the close (127)
   * - ``end_type``, ``target``
     - The new end and target of the case table above

Thread control puts the predecode squash on ``squash[t]`` in cycle *r* + 1 (``backend`` clear, the four
closing fields as above), so the squash cycle of a predecode redirect is *r* + 1. Its restart is
pending from that cycle. Where several threads raise in one cycle, all of their squashes are on the
bus in cycle *r* + 1 and their restarts are ordered by thread, lowest first (see Restarts).

A squash of thread *t* interacts with its raise as follows. Squashes of other threads never change it.

.. list-table::
   :header-rows: 1

   * - Squash of thread *t*
     - Outcome
   * - On the bus in cycle *r* (back end or predecode)
     - Nothing is raised in cycle *r*, because that cycle's cut is dropped
   * - Back-end redirect of *t* accepted on ``redirect_i`` in cycle *r*
     - The back-end squash is on the bus in cycle *r* + 1 and the predecode redirect is dropped.
       ``pd_redirect_o[t]`` still shows it, and the queue is cleared
   * - Back-end redirect of *t* accepted on ``redirect_i`` in cycle *r* + 1
     - The predecode squash is on the bus in cycle *r* + 1 and the back-end squash follows in cycle
       *r* + 2

A predecode squash keeps the thread's queued instructions up to the redirecting instruction, or up to
the one in front of the overlong instruction, and drops the rest. The kept instructions are offered to
F4 from the squash cycle on, and a back-end squash clears them. The redirecting instruction is the last
of its entry. Its slot carries ``pred_taken`` set exactly when the new end type is taken (not
``END_FALL``), whatever the entry's predicted end was. The instruction in front of an overlong one
carries ``pred_taken`` clear, and the overlong instruction is delivered as the first of the next
entry.

A restart entry's first cut may be made in the cycle in which P3 writes the entry's length. That cut
is checked against the length and end just written, and it raises a predecode redirect as any other
cut does.

Training
~~~~~~~~

Retirements train the predictor. An entry that ends ``END_FALL`` is joined with the next retired entry
of its thread when that one starts where it ended and the sum is at most 128 parcels. Entries that end
``END_TRAP`` and entries of length 0 are not trained. Training is not visible at the ports except
through later predictions and ``TRAIN_DROPS``.

Selection policies
------------------

Two arbiters share the block among the threads. The predictor slot starts one thread prediction or
one training access in P1 per cycle, and the fetch pick sends up to two windows into the cache in F0
per cycle. Both choose one cycle ahead, both serve pending restarts ahead of their policy, and the
fetch pick also serves threads that have waited long. ``CTRL`` selects the policies.

In this section a net's value *in cycle n* is the value that it holds during cycle *n*, and a port
input in cycle *n* is the one sampled at the rising edge that ends cycle *n*. The nets named here are
observation points.

Restarts
~~~~~~~~

Every squash on ``squash`` that is not a stop gives its thread a pending restart, thread starts
included. The cycle in which the squash is on the bus is the restart's squash cycle. The restart stays
pending for the predictor until P1 starts its prediction (``pred_req`` holds ``SLOT_PREDICT`` with
``restart`` set, for its thread). It stays pending for fetch until the first cycle in which
``fetch_issue[t]`` is not zero. A thread has at most one pending restart. A later squash of the thread
replaces it with a new one, and a stop removes it.

Both arbiters take restarts in deadline order, and "older" below means earlier in this order. Two
exceptions are given where they apply: a restart already picked for P1 or for a fetch port keeps its
pick ahead of a back-end restart squashed in the cycle that the pick is used (see P1 override and
Fetch issue). A
back-end restart (``squash[t].backend`` set, thread starts included) has its squash cycle as its
deadline. A predecode restart is found one cycle before its instruction would reach the port, so its
deadline is the cycle after its squash cycle. A restart with an earlier deadline goes first. For one
deadline, the back-end restart goes first and the predecode restarts follow in increasing thread
order. A restart keeps its deadline while it waits, so a predecode restart that is still pending in
the cycle after its squash cycle goes behind the back-end restart squashed in that cycle, and ahead of
every restart squashed later.

Predictor slot
~~~~~~~~~~~~~~

The selection stage (PS) picks the user of P1 one cycle ahead. In cycle *n* it takes the first of
these users that exists and registers it for P1 in cycle *n* + 1.

1. The oldest ready restart.
2. A forced training access. ``train_req`` is valid with ``forced`` set, P1 holds no training access in
   cycle *n*, and at most two threads are eligible in cycle *n*.
3. The eligible thread that the prediction policy ranks first.
4. A training access, when ``train_req`` is valid and no thread is eligible.

With none of them, P1 in cycle *n* + 1 is idle unless a restart on the squash bus takes it (see P1
override).

Thread *t* is eligible in cycle *n* when all of these hold.

* It is running (started and not stopped).
* It is enabled for cycle *n* + 1, by ``THREAD_ENABLE`` including a write in cycle *n*.
* It has no restart pending for the predictor.
* It has no prediction in P1 (``pred_req``) and none in P2. A prediction is in P2 in cycle *n* when
  it was in P1 in cycle *n* - 1 and its thread is not squashed in cycle *n*. A prediction in P3 does
  not count, because it leaves in cycle *n*.
* It has a free entry in cycle *n* + 1.
* No back-end redirect of the thread is accepted on ``redirect_i`` in cycle *n*. A redirect is
  accepted when its thread is running or its cause is a thread start or stop.

A restart is ready in cycle *n* when it is pending for the predictor and its thread meets the last
three conditions. The thread enable does not hold a restart back. ``obs_pred_eligible[t]`` in cycle
*n* + 1 shows the eligibility of cycle *n*, cleared when thread *t* is squashed in cycle *n* + 1.

Thread *t* has a free entry in cycle *n* + 1 when a retirement of *t* is on ``retire_i`` in cycle
*n*. Without one, it has a free entry when, after the squash and the P3 write of cycle *n*, fewer than
16 of its entries are live, or its restart entry is open and P3 does not write it in cycle *n*. An
entry is live from its P3 write or its opening until it retires or is squashed. A restart entry opens
in its squash cycle, or, when it must wait for a retirement (see Redirect timing), in the cycle after
that retirement. It stays open until P3 writes its prediction. Predictions fill all 16 entries, but
the youngest of 16 live entries is fetched only once an entry retires, unless a redirect opened it.

The prediction policy ranks the eligible threads by one count, lowest first.

.. list-table::
   :header-rows: 1

   * - ``CTRL[1:0]``
     - Policy
     - Count of thread *t*
   * - 0
     - Round robin
     - None, every thread ranks equal
   * - 1
     - ICOUNT
     - ``icount[t]``, the sum of ``be_icount_i[t]`` and the instructions of *t* in the aligner's
       instruction queue and in the deliver skid buffer
   * - 2
     - Fewest FTQ entries
     - The live entries of *t*, 0 to 16
   * - 3
     - Fewest queued parcels
     - The sum of the lengths of the live entries of *t* whose length is known

An entry's length is known from its P3 write on, and a redirect that closes an entry sets its length
to the resolved one. An open restart entry counts 0. Moving a parcel from one entry to the next (see
Streams) leaves the sum unchanged. The move is an update of the cycle in which the FTQ takes the
aligner's extension of the entry (``ftq_extend``), one cycle after the cut of the straddling
instruction, whether or not that instruction has transferred. A predecode redirect can close the next
entry while the straddling instruction still waits in the queue. The closed entry's resolved length
no longer holds the moved parcel, which then counts in the grown entry.

Threads of equal count are ranked by a round-robin pointer, which names thread 3 after reset. The
first thread after the pointer, in the order 0, 1, 2, 3, 0, ranks highest, so under round robin the
pick rotates. Every pick of step 3 moves the pointer to the picked thread at the end of its PS cycle,
under every policy and also when the pick later loses P1. Restarts and training accesses leave the
pointer where it is.

The pick takes its inputs from these cycles.

.. list-table::
   :header-rows: 1

   * - Input of the pick in cycle *n*
     - Taken from
   * - ``icount[t]``
     - Cycle *n*. It is registered, so it holds the sum of the inputs of cycle *n* - 1
   * - Live entries
     - Cycle *n*, after every update of cycle *n* - 1
   * - Queued parcels
     - Cycle *n* - 1, the entries as they stand in that cycle, before its updates
   * - Prediction policy
     - ``CTRL`` as written up to cycle *n* - 1
   * - Thread enable
     - ``THREAD_ENABLE`` as written up to cycle *n*
   * - Eligibility, ready restarts, restart age and ``train_req``
     - Cycle *n*, as defined above

P1 override
~~~~~~~~~~~

In cycle *n* + 1, restarts on the squash bus can take P1 from the pick. A *bus restart* in cycle *n* +
1 is the restart of a squash on the bus in that cycle whose restart entry opened at once, of a thread
that has no accepted back-end redirect on ``redirect_i`` in cycle *n* + 1. All bus restarts of one
cycle share their squash cycle, so the back-end one is due first and then the lowest thread. P1 in cycle
*n* + 1 holds the first of these that applies.

1. The picked restart, when its thread is not squashed and has no accepted back-end redirect in cycle
   *n* + 1.
2. Nothing, when the pick was a restart that case 1 rejects and a restart that PS passed over in cycle
   *n* (ready but not picked) is still pending for the predictor in cycle *n* + 1, its thread not
   squashed and without an accepted back-end redirect. P1 keeps this case ahead of the bus restarts
   even where a bus restart is due as early as the passed-over one (a back-end restart squashed in
   the cycle after a predecode restart), because the slot was held for the passed-over restart.
3. The oldest bus restart.
4. The picked thread's prediction, when the pick was a policy pick and its thread is not squashed in
   cycle *n* + 1.
5. A training access, when the pick was a training access and ``train_req`` is valid in cycle *n* + 1.
   The offer of cycle *n* + 1 decides between ``SLOT_TRAIN_READ`` and ``SLOT_TRAIN_WRITE``
   (``train_req.write``), because the offer can change after the pick.
6. Nothing.

``pred_req.restart`` is set in cases 1 and 3. ``pred_req.train.forced`` is set in cycle *n* + 1
whenever PS picked a forced training access in cycle *n*, whatever P1 then holds. A training offer
that P1 does not take stays offered. A policy pick whose thread gets an accepted back-end redirect in
cycle *n* + 1 still predicts, and the squash of cycle *n* + 2 removes the prediction.

Fetch pick
~~~~~~~~~~

The fetch pick (FP) chooses in cycle *n* the windows that F0 issues in cycle *n* + 1, at most two and
in different banks, and registers them. It reads registered state and the nets of cycle *n* named
here, but never ``redirect_i``. In cycle *n* + 1 the picks meet the restarts on the squash bus and the
fill write in the banks (see Fetch issue). A thread's fetch pointer moves past its picked windows at
the end of the pick cycle, so the next pick sees the windows after them.

FP fills two slots, A and B. Their candidates are the threads and the cache's fill write, which needs
one bank for a cycle and no port. Thread *t* is a candidate in cycle *n* when all of these hold.

* It is running in cycle *n*.
* It is enabled for cycle *n* + 1, by ``THREAD_ENABLE`` including a write in cycle *n*.
* It has a first window (see below).
* It is open, that is ``fault_stop[t]``, ``fill_wait[t]`` and ``walk_wait[t]`` are low. A thread
  squashed in cycle *n* is open whatever they show.
* Its room is 1 or more.

``obs_fetchable[t]`` is set when thread *t* is a candidate, or when the pick register holds a pick
of it that is not dropped and *t* is running and enabled for cycle *n* + 1 as a candidate must be.
``be_ready_i[t]`` must also be high, and *t* neither squashed in cycle *n* nor named by an accepted
back-end redirect on ``redirect_i`` in cycle *n*. The bank of a window is VA[6:5].

The fill write is a candidate when ``fill_req.valid`` is set, in bank ``fill_req.bank``, unless it
is sure to take that bank in cycle *n*. It is sure when the fill write held a slot of the pick of
cycle *n* - 1 in the same bank and no thread squashed in cycle *n* has a bus restart that needs that
bank, counted before the back-end redirect on ``redirect_i`` removes any. The other slot of that
pick lies in another bank, so nothing else can take the bank, and the fill write that the pick would
otherwise see is the one being written.

Windows of a thread
^^^^^^^^^^^^^^^^^^^

A thread's first and second windows are ``fetch_offer[t].first`` and ``fetch_offer[t].second``. In
its squash cycle a thread offers the restart window and the window after it. FP works out which
restarts on the squash bus issue in cycle *n* from the claims of that cycle without the back-end
redirect on ``redirect_i``, because that redirect arrives too late. This is the *assumed outcome* of
cycle *n*, and it differs from the real one only when that redirect cancels a claim (see Fetch
issue). When the assumed outcome issues the bus restart of *t*, the bus has already fetched the
restart window, so the first window of *t* is ``fetch_offer[t].second``, or none when the restart
target is the last parcel of a window (``target[4:1]`` = 15), and *t* has no second window. A
thread's bank is the bank of its first window.

An entry whose length P3 has not yet written offers its first two windows and nothing after them. Its
second window is marked speculative when it is picked in the cycle of the P3 write or earlier, and the
second window of a bus restart is always speculative. Once such a window is dropped (a stall of kind
``STALL_DROP``), the entry offers nothing until its length is written, and then offers the dropped
window again if the length reaches it.

A thread is a *restart pair* when it has a restart pending for fetch, its bus restart does not issue
in the assumed outcome of cycle *n*, and the target of its last squash is the last parcel of a
window.

The room of thread *t* in cycle *n* is ``align_free[t]`` less the windows of *t* in flight, or 0 when
the windows in flight are more. The windows in flight are those that FP picked for *t* in cycle
*n* - 1, whether they issued or not, ``fetch_issue[t]`` of cycle *n* - 1, and ``fetch_issue[t]`` of
cycle *n* - 2 unless *t* was squashed in cycle *n* - 1. A thread squashed in cycle *n* has a room of
4 less the windows that its bus restart issues in the assumed outcome (0, 1, or 2 for a target on a
window's last parcel). The second window is usable when it is valid, its bank differs from the first
window's, and the room is 2 or more.

Classes and order
^^^^^^^^^^^^^^^^^

The candidates are ranked by class, and inside a class as the last column gives. A candidate belongs
to the first class whose condition it meets.

.. list-table::
   :header-rows: 1

   * - Rank
     - Class
     - Members
     - Order inside the class
   * - 1
     - Urgent
     - Threads whose wait count is 8 or more, unless squashed, served or yielding in cycle *n*
     - Larger wait count first
   * - 2
     - Restart
     - Threads with a restart pending for fetch, except those whose bus restart issues in the assumed
       outcome
     - Earlier deadline first (see Restarts)
   * - 3
     - Aged fill write
     - The fill write when its fill age is 4
     -
   * - 4
     - Aged
     - Threads whose wait count is ``AGING_LIMIT`` or more
     - Larger wait count first
   * - 5
     - Fill write
     - The fill write when its fill age is below 4
     -
   * - 6
     - Others
     - Every other thread
     - Under ICOUNT (``CTRL[2]`` = 0), lower ``icount[t]`` first. Under round robin, all equal

A thread whose bus restart issues in the assumed outcome leaves the Restart class at once and joins
the Aged or Others class, as its wait count gives. There it ranks ahead of the threads that were
already in that class, and two such threads keep their restart order.

A thread is *served* in cycle *n* when the pick register holds a pick of it that is not dropped in
cycle *n* (see Fetch issue), protected or not. The back-end redirect on ``redirect_i`` is not
looked at. A served pick that loses its bank kills the pick of cycle *n* anyway. A thread whose
wait count is 8 or more and that is squashed or served in cycle *n* ranks the same way in the
class below Urgent that it would otherwise have, because its squash or its issue ends the wait.
Its wait count, registered, is still urgent in that cycle.

A back-end restart whose bus restart claims in its squash cycle and does not issue in the assumed
outcome has lost its bank or a port to a restart pick or to the urgent pick of an insistent thread.
It loses when such a pick that is not dropped lies in its first bank, when both picks are such
picks, or when one is and the restart claims two windows. It would have gone ahead of the urgent pick of a thread that is not insistent in F0, so it keeps
that rank in the pick of its squash cycle. A candidate thread *yields* in cycle *n* when its wait
count is 8 or more, it has no restart pending for fetch, it is neither squashed nor served nor
insistent, and the first window of such a back-end restart squashed in cycle *n* lies in the
thread's bank. The restart's thread need not be a candidate, so a thread also yields when the
restart's thread is disabled by a register write in cycle *n*. A yielding thread ranks the same way
in the class below Urgent that it would otherwise have, and it turns insistent (see Fetch issue).
The squash cycle is cycle 1 of Redirect timing. Without the yield the urgent pick would take the
bank in cycle 2, and the restart, which has already lost cycle 1 to the older claim, would fetch in
cycle 3 and reach the port in cycle 8. With it the restart fetches in cycle 2 and reaches the port
in cycle 7. That is the bound with three restarts pending, and a cycle over the bound when the older
claim's restart is the only other one pending. The yielding thread, now insistent, can then take the bank from the next back-end restart
into it, which moves the late cycle to that restart (see Known issues).

Threads left equal inside a class are ranked by the fetch round-robin pointer. The first thread after
the pointer, in the order 0, 1, 2, 3, 0, ranks highest. The pointer names thread 3 after reset. At the
end of each cycle it moves to the thread in slot B when that thread is of class Others, else to the
thread in slot A when that one is of class Others, under either policy and also when the pick is
later dropped or loses in F0. The fill write and a second window leave it where it is. This pointer is
separate from the one of the predictor slot.

The fill age is 0 after reset. At the end of a cycle in which ``fill_req.valid`` is low or
``fill_grant`` is set, it returns to 0. At the end of any other cycle it increments up to 4, where it
stays.

A restart's first windows go ahead of every fill write, in the pick and on the squash bus, because
a restart that waits behind a fill write misses its bound of Redirect timing. The fill write's wait
is bounded instead by the classes: once aged, only an urgent pick or a restart's windows can take
its bank. When the fill write is aged in the pick of cycle *n* and still valid in the same bank in
cycle *n* + 1, ``fill_grant`` is set in cycle *n* + 1 unless a window of an urgent or restart pick or
of a bus restart issues in that bank. A fill write therefore waits at most five cycles plus one
cycle for each such window in its bank. Every restart needs a redirect, so a fill write is held
longer only while the back end keeps redirecting threads into its bank.

Slots
^^^^^

Slot A goes to the candidate ranked first. Slot B is then filled by the first of these rules that
applies.

1. Slot A holds a restart pair whose second window is usable. Slot B goes to the first-ranked urgent
   candidate in another bank than slot A, or without one to the pair's second window.
2. Slot B goes to the first-ranked of the other candidates, threads or the fill write, whose bank
   differs from the bank of slot A (its thread's bank or the fill write's bank).
3. Slot A holds a thread whose second window is usable, and slot B takes that window.
4. Slot B stays empty.

The pick register holds up to two windows, each with its thread's epoch, one more than the current
one when the thread is squashed in cycle *n*. Pick 0 is the first window of slot A's thread, or of
slot B's thread when slot A holds the fill write. Pick 1 is the first window of slot B's thread when
both slots hold threads, or the second window of slot A's thread when slot B was filled by rule 1
or 3. A fill write in a slot registers nothing and only keeps the other slot out of its bank.

A pick is *protected* when its thread is of class Urgent or Restart. A second window of slot A's
thread is protected only when that thread is a restart pair.

Fetch issue
~~~~~~~~~~~

In cycle *n* + 1, F0 grants at most two *claims* on the two ports and the four single-ported banks.
The claims are the two picks of cycle *n* and one bus restart per thread.

A pick is dropped, making no claim and not counting as lost, when its thread meets any of these.

* It is squashed in cycle *n* + 1.
* It has an accepted back-end redirect on ``redirect_i`` in cycle *n* + 1.
* It was not squashed in cycle *n* and had a stall on ``fetch_stall`` or a pick that lost in that
  cycle.
* It was squashed in cycle *n*, and its bus restart issued in cycle *n* when the assumed outcome had
  it not issue, or the reverse.

Thread *t* has a *bus restart* in cycle *n* + 1 when it is squashed in that cycle by a squash that is
not a stop, its restart entry opened at once (``fetch_offer[t].first.valid`` is set), it is running
and enabled (``THREAD_ENABLE`` as written up to cycle *n*), it has no accepted back-end redirect on
``redirect_i`` in cycle *n* + 1. It claims the window of the squash target with the new
epoch, and when the target is the last parcel of a window also the next window, marked speculative,
so that it needs both ports.

The claims rank as follows, highest first. Within each rank pick 0 goes before pick 1.

1. Urgent picks of an insistent thread, and restart picks.
2. The back-end bus restart (``squash[t].backend`` set).
3. Urgent picks of a thread that is not insistent.
4. The predecode bus restarts, in increasing thread order.
5. Other picks.

A lost pick costs its thread two cycles, because the pick made while the lost pick was issuing is
killed with it. A bus restart that loses costs one, because the pick of the same cycle already sees
it lose and picks its first window, and an urgent thread in the bank of a back-end restart yields to
it there (see Classes and order). Every restart pick therefore goes ahead of the back-end bus
restart, also a predecode restart picked in its squash cycle, which is due in the same cycle as a
back-end restart squashed in the next (see Restarts). A back-end bus restart goes ahead of the
urgent pick of a thread that is not yet insistent, because an urgent thread can afford to lose once
and a back-end restart cannot wait without missing its bound.

The urgent pick of thread *t* is pick 0 of a pick in which *t* is of class Urgent, or pick 1 when
slot B holds *t* as an Urgent candidate. A younger window of *t* in pick 1 is no urgent pick. Thread
*t* turns *insistent* at the end of a cycle in which its urgent pick is lost (valid, not dropped and
not granted) or in which it yields in the pick, and stays insistent until its wait count returns to
0 (see Aging). When the loss or the yield and the return to 0 fall in one cycle, the thread is not
insistent after it. No thread is insistent after reset. The pick carries the flag as registered in
the pick cycle. So in one wait an urgent thread either loses one pick to a back-end bus restart or
yields once to a back-end restart, and its next urgent pick goes ahead of every claim.

The first claim granted is the highest valid claim, except that a thread's second window in pick 1
never goes first. The second claim granted is the highest other valid claim that fits beside the
first. It fits when neither of the two is a bus restart with two windows and their banks differ. A
thread's second window in pick 1 fits only beside pick 0. The first claim goes on ``fetch_req[0]``
(with a bus restart's second window on ``fetch_req[1]``), and the second claim goes on
``fetch_req[1]``. ``fetch_issue[t]`` counts the windows of thread *t* on ``fetch_req``.
``fill_grant`` is set when ``fill_req.valid`` is set and no window on ``fetch_req`` lies in
``fill_req.bank``, and the fill write then has that bank for the cycle.

A back-end redirect accepted on ``redirect_i`` in cycle *n* + 1 removes every claim of its thread,
and the other claims are granted as if that thread had none. Only here does the real outcome differ
from the assumed one.

At the end of cycle *n* + 1 each thread *t* is updated by the first of these that applies.

1. *t* is squashed. Its fetch pointer goes to the restart window and moves past the bus restart's
   windows when they issued. When the assumed outcome of that cycle was right about whether they
   issue, the pointer also moves past the windows picked for *t* in that cycle.
2. *t* has a stall on ``fetch_stall``. Its fetch pointer returns to the stalled window, that of
   port 0 when both ports stall.
3. A valid pick of *t* was not granted (a lost pick). Its fetch pointer returns to the window of that
   pick, that of pick 0 when both are lost. A granted window of *t* is still fetched, and the epoch
   stays.
4. Otherwise the fetch pointer moves past the windows picked for *t* in cycle *n* + 1.

The epoch of *t* steps at the end of every cycle in which *t* is squashed or has a stall, so the
windows of *t* still in flight are dropped. A restart pending for fetch is granted at the end of the
first cycle in which ``fetch_issue[t]`` is not zero.

Aging
~~~~~

Each thread has a wait count, 0 after reset. A thread waits in a cycle when it is running and enabled
(``THREAD_ENABLE`` as written up to the cycle before), ``fetch_offer[t].first.valid`` is set, it is
open as defined for candidates, ``be_ready_i[t]`` is high, ``fetch_issue[t]`` is zero, and it is
neither squashed nor named by an accepted back-end redirect on ``redirect_i``. A thread whose
``fetch_offer[t].first.valid`` is clear also waits when the pick register holds a pick of it that is
not dropped and it is enabled for the next cycle (``THREAD_ENABLE`` including a write in the cycle),
so a thread whose only fetchable window lost its bank keeps its count. The squash
discards every window that the thread could fetch in such a cycle. The room does not matter. At the end of
each cycle in which the thread waits, the count increments up to 31, where it stays. At the end of
any other cycle it returns to 0. The class table above compares this count with ``AGING_LIMIT`` and
with the fixed urgent wait of 8 cycles.

The urgent wait is the largest value at which the fetch wait bound of 16 cycles (Measured targets)
is proved for four threads. At 9 a thread can wait 17 cycles. Three threads turn urgent together in
one bank, in the cycle in which the waiting thread's aged pick loses its bank to a bus restart. In
the next cycles the back end restarts other threads into that bank, and their bus restarts take it
from the urgent picks of the waiting thread and of one other urgent thread, each of which also
loses the pick made behind it. The waiting thread is served after the other two.

The fetch pick takes its inputs from these cycles.

.. list-table::
   :header-rows: 1

   * - Input of the fetch pick in cycle *n*
     - Taken from
   * - Wait count, and with it the urgent and aged classes
     - Cycle *n*. It counts the consecutive waiting cycles up to cycle *n* - 1 and is compared with the
       ``AGING_LIMIT`` in effect in cycle *n*
   * - Restarts pending for fetch and their age
     - Cycle *n*. A restart is pending from its squash cycle on
   * - ``icount[t]``
     - Cycle *n*, the value that the predictor slot uses in that cycle
   * - Fetch policy and ``AGING_LIMIT``
     - As written up to cycle *n* - 1
   * - ``THREAD_ENABLE``
     - As written up to cycle *n*
   * - Running state, offers, open bits, squashes, stalls, ``fill_req`` and ``align_free``
     - Cycle *n*
   * - Windows in flight
     - Cycles *n* - 2 and *n* - 1, as given for the room
   * - Fill age
     - Cycles up to *n* - 1
   * - Fill write sure of its bank
     - The pick of cycle *n* - 1, and ``fill_req`` and the bus restarts of cycle *n*
   * - Assumed outcome
     - The pick register and the squashes of cycle *n*
   * - ``be_ready_i``
     - Cycle *n*, for the wait count only

Register writes
~~~~~~~~~~~~~~~

A register write that transfers in cycle *n* changes the picks from the cycle that the table gives. A
``CTRL`` write sets both policy fields. No write resets a round-robin pointer, a pending restart or
the restart order, and the wait counts go on by their own rule. A policy change only changes how
later picks rank the candidates.

.. list-table::
   :header-rows: 1

   * - Field written in cycle *n*
     - First pick that uses the new value
   * - ``CTRL[1:0]``, prediction policy
     - The PS pick of cycle *n* + 1, which fills P1 in cycle *n* + 2. P1 in cycle *n* + 1 was picked
       under the old policy
   * - ``CTRL[2]``, fetch policy
     - The fetch pick of cycle *n* + 1, which issues in cycle *n* + 2
   * - ``THREAD_ENABLE``
     - The PS pick of cycle *n*, which fills P1 in cycle *n* + 1, and the fetch pick of cycle *n*,
       which issues in cycle *n* + 1. Bus restarts and the wait count use it from cycle *n* + 1
   * - ``AGING_LIMIT``
     - The classes of cycle *n* + 1, which compare that cycle's wait count with the new limit

Timing and contention
---------------------

Redirect timing
~~~~~~~~~~~~~~~

A back-end redirect in cycle 0 whose target hits in the cache and the ITLB puts the target's
instruction on the port in cycle 6 when no other restart is pending, while the other threads keep
fetching. Its restart claims the predictor slot and fetches its first window from the squash bus in
cycle 1, the cycle of its squash. A predecode redirect found in cycle *t* is handled as a back-end
redirect in cycle *t*. It is found before the redirecting instruction is on the port, so when no
other restart is pending the target's instruction reaches the port three cycles after the cycle in
which a correctly predicted jump's target would have, or fewer when the jump itself waits. Each
thread can find one predecode redirect per cycle, so up to four are found in one cycle.

Pending restarts of every thread claim the predictor slot and the fetch banks in deadline order (see
Restarts under Selection policies). Each older restart that needs the same predictor slot or bank
can delay a restart by one cycle. The tests check each measured restart against the bound of its
class, by the number of restarts pending at once. Both columns of the table count restarts only. A
thread that only waits for a fetch slot is not counted, also when its wait count has reached the
urgent wait of 8 cycles (see Aging), so a back-end redirect is held to cycle 6 and a predecode
redirect to a cost of 4 unless two other restarts or more are pending with it. Urgent picks go
ahead of every predecode restart in their bank, and the urgent pick of an insistent thread also
goes ahead of a back-end restart (see Fetch issue). The bounds do not allow for these delays. The
first row holds the targets of the requirements.

.. list-table::
   :header-rows: 1

   * - Restarts pending at once, this one included
     - Back-end redirect: target on the port by cycle
     - Predecode redirect cost at most
   * - 1 or 2
     - 6
     - 4
   * - 3
     - 7
     - 5
   * - 4
     - 8
     - 6

A redirect that lands on the youngest of 16 live entries after a redirect opened that entry finds no
free entry. The thread is squashed and restored at once and restarts when a retirement frees an entry.
Its first window is picked in the cycle after the retirement on ``retire_i`` that frees the entry, and
is on ``fetch_req`` one cycle later, also when that retirement is in the squash cycle. The latency
bound does not hold in that case.

Outcomes where requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Redirect and retirement of one thread in one cycle
     - The retirement applies first. It must name an entry older than the redirect's
   * - Two redirects of one thread in consecutive cycles
     - The second wins. The first's restart is overwritten and its entries are squashed by the second
       if younger. The thread never has two restarts
   * - Back-end and predecode redirect of one thread in one cycle
     - The back-end redirect is applied and the predecode redirect is dropped
   * - Redirects of different threads in one cycle (one back-end, up to four predecode, one per
       thread)
     - All are applied in that cycle, and their restarts claim in the order given under Redirect
       timing
   * - Two misses on one line in one cycle (one thread's two windows, or two threads)
     - One MSHR and one burst. Both fetches wait for it
   * - A miss on a line whose fill is in flight
     - It joins that MSHR. If the missed half is already written, the fetch replays at once
   * - ``fence.i`` during a fill of the same line
     - The fill is dropped and the line is not cached from that burst, also when its half is written
       in the cycle of the fence. A later miss on the line joins the dropped MSHR, which requests the
       line again on the same ID after its burst, unless squashes have ended the wait of every fetch
       that joined it. A miss that joins in the cycle the burst ends also counts
   * - ``sfence.vma`` with a walk outstanding
     - The walk completes on the port but installs nothing. This includes a walk whose request is first
       on ``ptw_req_o`` in the squash cycle of the ``sfence.vma``, the cycle after it is on
       ``redirect_i``. A waiting fetch of the thread walks again
   * - A miss on a page with a walk outstanding
     - It joins the walk only for the same thread, page and satp
   * - A training write and a prediction of the same predictor row
     - The prediction uses the row as it was read, and its stream is trained later even if predicted
       exactly
   * - A register write in mid-traffic
     - It takes effect in the next cycle. Policy changes never lose or duplicate work
   * - A redirect that finds no free FTQ entry
     - See Redirect timing. The restart waits for a retirement
   * - A redirect whose target is the last parcel of a window
     - Both windows are fetched together, so a 32-bit instruction there is not delayed
   * - A restart's second window that is not needed and misses or faults
     - It is dropped without a fault slot or a wait. Its cache miss still requests the line, and its
       ITLB miss still walks, unless that would have to wait for an MSHR or a walk. It is fetched again
       if the entry's length reaches it or the entry is one parcel with a taken end on the window
       before it
   * - A thread retries a failed half while others fetch the good half of the line
     - The good half keeps hitting during every refill, so its fetches never wait for the retries

Measured targets
----------------

``make test`` measures these figures in the top-level tests and prints each against its requirement.

.. list-table::
   :header-rows: 1

   * - Target
     - Definition
   * - Redirect latency
     - Cycle 0 is the cycle with the redirect on ``redirect_i``. The count stops in the first cycle in which
       a slot of the thread with PC ``target`` transfers on the port (its back end ready). Required: by
       cycle 6, when the target's line and translation hit, with the other three threads fetching
   * - Predecode redirect cost
     - Cycles lost between the slot of an unpredicted direct jump or call and the slot of its target on
       the port, compared with a correctly predicted jump (target in the next cycle). Required: at most 4
   * - Throughput
     - Transferred slots divided by cycles, over a window that starts after every thread has delivered its
       first 200 instructions and ends at the first thread stop, with four threads running hit-only loops
       whose streams average eight instructions or more and every ready high. Required: at least 6.0
   * - Predictor use
     - Over the same window, among the cycles with three or more threads in ``obs_pred_eligible``, the
       share in which P1 holds a thread prediction (``pred_req.kind`` is ``SLOT_PREDICT``). Required: at
       least 95%
   * - Fetch wait bound
     - For each thread, the longest run of consecutive cycles in which ``obs_fetchable`` is high and no
       fetch request of the thread is issued. A cycle with a back-end redirect of the thread on
       ``redirect_i``, or with a squash of the thread, is not a waiting cycle, because that squash
       discards every window the thread could fetch in the cycle. Required: at most 16

Observation points
------------------

A bound monitor may read these nets of ``mnu_top``. They are part of this specification, and their
names stay stable.

.. list-table::
   :header-rows: 1

   * - Net
     - Meaning
   * - ``obs_pred_eligible[t]``
     - Thread t may take this cycle's predictor slot. The slot is chosen one cycle ahead, so the bit is
       the eligibility of the cycle before (see Selection policies), cleared when thread t is
       squashed in this cycle
   * - ``pred_req``
     - The predictor slot of this cycle (``pred_req_t``): idle, thread prediction, training read or
       write. ``pred_req.train.forced`` is set when the slot was chosen for a forced training access
   * - ``pred_result``
     - A prediction written into the FTQ this cycle (``pred_result_t``), with its history checkpoint
   * - ``squash[t]``
     - The squash of a redirect of thread t this cycle (``squash_t``): entry, resolved length, end type,
       target, back end or predecode, flush and stop
   * - ``obs_restore[t]``
     - The history and return-stack top that thread t continues from after that squash
   * - ``icount[t]``
     - The registered instruction count of thread t that both ICOUNT policies use in this cycle
   * - ``train_req``
     - The training access that the update queue offers (``train_req_t``). ``valid`` is set when it
       offers one, ``write`` for the write of an update (else its read), and ``forced`` when the queue
       is full
   * - ``obs_fetchable[t]``
     - Thread t is a fetch candidate (see Selection policies), its back end is ready, and thread t is
       neither squashed in this cycle nor named by an accepted back-end redirect on ``redirect_i`` in
       this cycle
   * - ``fetch_req[p]``
     - The window issued on port p this cycle (``fetch_req_t``), with its thread's epoch
   * - ``fetch_offer[t]``
     - The windows that thread t offers for fetch this cycle (``fetch_offer_t``), ``first`` and
       ``second``, each with ``valid`` and ``window`` (VA[47:5])
   * - ``fetch_issue[t]``
     - The number of windows of thread t on ``fetch_req`` this cycle, 0 to 2
   * - ``fetch_stall[p]``
     - The F1 stall of port p this cycle (``fetch_stall_t``): a miss, walk, fault or dropped
       speculative window of ``thread`` at ``window``. It rewinds the thread to that window and, unless
       the thread is squashed, kills its pick of this cycle
   * - ``align_free[t]``
     - Free window buffers in the aligner of thread t, 0 to 4, registered
   * - ``fault_stop[t]``, ``fill_wait[t]``, ``walk_wait[t]``
     - Thread t is stopped on a fault, waits for a fill, waits for a walk (the ``THREAD_STATUS`` bits
       of this cycle)
   * - ``fill_req``
     - A fill write needs bank ``fill_req.bank`` this cycle (``fill_slot_t``)
   * - ``fill_grant``
     - The fill write has bank ``fill_req.bank`` this cycle
   * - ``ftq_extend[p]``
     - An extension that the FTQ takes this cycle (``ftq_extend_t``): entry ``index`` of ``thread``
       grows by one parcel and the next entry moves up one parcel
