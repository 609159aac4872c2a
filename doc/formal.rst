Pollucite-LPM formal proofs
===========================

Two parts of the design carry a promise that random simulation checks only
for the cases it happens to hit. The lookup pipeline promises that every
accepted request gets exactly one response, in order, after a fixed number of
counted cycles (cycles in which ``resp_ready`` was high or ``resp_valid`` was
low). The allocator promises that a block freed by the update engine or the
root unit is never handed out again while a lookup that started before the
free can still read it. We prove both with SymbiYosys on small proof wrappers
in ``formal/``, for plm_v4 and for plm_ds. The wrappers instantiate the RTL
unchanged with the parameters each top gives it, and model its neighbours
with free inputs. The same rules are also written as concurrent SVA and run in
Verilator.

Yosys reads the sources through ``read_slang``. Its proofs take immediate
assertions only, so the wrappers keep their bookkeeping in ordinary flops and
state each rule as an immediate assertion in ``always_comb``. Every wrapper
starts from an unconstrained state with ``rst_n`` low in the first cycle.

Results
-------

.. list-table::
   :header-rows: 1

   * - Proof
     - Build
     - Engine
     - Depth
     - Result
     - CPU time
   * - response order and latency
     - plm_v4
     - smtbmc bitwuzla
     - unbounded (k-induction, k = 4)
     - pass
     - 14 s
   * - response order and latency
     - plm_ds
     - smtbmc bitwuzla
     - unbounded (k-induction, k = 4)
     - pass
     - 112 s
   * - response cover
     - plm_v4
     - smtbmc bitwuzla
     - 24
     - all covers reached by step 21
     - 4 s
   * - response cover
     - plm_ds
     - smtbmc bitwuzla
     - 40
     - all covers reached by step 33
     - 10 s
   * - hold-back queue
     - plm_v4
     - smtbmc bitwuzla
     - unbounded (k-induction, k = 4)
     - pass
     - 6 s
   * - hold-back queue
     - plm_ds
     - smtbmc bitwuzla
     - unbounded (k-induction, k = 4)
     - pass
     - 22 s
   * - block ownership, advance held high
     - plm_v4
     - smtbmc bitwuzla
     - bounded, 20 cycles from reset
     - pass
     - 118 s
   * - block ownership, free advance
     - plm_v4
     - smtbmc bitwuzla
     - bounded, 18 cycles from reset
     - pass
     - 260 s
   * - block ownership, advance held high
     - plm_ds
     - smtbmc bitwuzla
     - bounded, 16 cycles from reset
     - pass
     - 207 s
   * - block ownership, free advance
     - plm_ds
     - smtbmc bitwuzla
     - bounded, 14 cycles from reset
     - pass
     - 281 s
   * - hold-back cover
     - plm_v4
     - smtbmc bitwuzla
     - 20
     - all covers reached by step 10
     - 18 s
   * - hold-back cover
     - plm_ds
     - smtbmc bitwuzla
     - 20
     - all covers reached by step 10
     - 145 s

CPU times are those sby reports for each task of the ``formal`` target, and
each task runs on one core. The twelve tasks take 1,197 s of CPU time in all.
The plm_ds ownership depths are set by that budget, because every further
cycle roughly doubles the time of a task. The whole target, the simulation
included, took 1,363 s of CPU time and 39 minutes of elapsed time with two
jobs on a machine shared with other runs.

Response order and latency
--------------------------

plm_response_formal connects plm_frontend to plm_resolver as plm_core does,
with ``DUAL_STACK`` set for plm_ds. The request port, ``resp_ready`` and
``init_busy`` are free inputs, and the segment, trie, bank and IPv6
candidates are free inputs in every cycle, so the proof holds for any table.
The key is not constrained either.

We follow one request picked by a free constant tag (``watch_tag``). The
design never looks at tag values, so we may assume that at most one accepted
request carries that tag, and the request that does is the one we follow.
Because the tag is free, the proof covers every accepted request in every
traffic pattern. The wrapper counts the cycles with ``resp_ready`` high from
the acceptance cycle onward, and the advances after it. The latency it checks
is the interface figure (20 counted cycles in plm_v4, 32 in plm_ds), written
into the wrapper rather than taken from the schedule in plm_pkg, so a wrong
stage number there fails the proof.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - a_exactly_once
     - a response with the watched tag is transferred only while the watched
       request is waiting, so it is never duplicated and never made up from
       stale state
   * - a_not_early, a_on_time, a_latency_bound
     - the response is transferred in the cycle that brings the count of
       counted cycles, the acceptance cycle included, to exactly the latency,
       and the request never waits longer
   * - a_family_miss
     - plm_v4 only: a request with family 1 is answered as a miss
   * - a_in_flight
     - accept count minus retire count never exceeds the latency
   * - a_retire_point
     - the retire count passes the sequence number of the request exactly at
       the advance that pushes it into the output buffer (stage 18, or 30 in
       plm_ds), so it never retires before its last RAM read

Order follows from the fixed latency. If request A is accepted before request
B, A reaches its last counted cycle no later than B does, and only one
response leaves per cycle, so A leaves first. A lost response would break
a_on_time, and a duplicate or an invented one would break a_exactly_once.

The induction needs helper assertions (``h_`` labels) that tie the wrapper
counters to the pipeline. They state that the watched request sits in the
stage given by its advance count, or in the head or tail of the output buffer
given by its ready count, that no other valid stage carries its tag, that
every stage holds the sequence number of the retire count plus the valid
stages ahead of it, and that the output buffer holds two entries minus the
advance. The count of valid stages ahead is built as one running sum from
the push stage back, because with a separate sum per stage the plm_ds
induction step does not finish within eight minutes. With these, bitwuzla
closes the induction at depth 4 for both builds. Note that yices and
boolector do not finish the plm_v4 induction step within ten minutes, and
abc pdr does not converge on the same properties in five.

Hold-back and block ownership
-----------------------------

plm_holdback_formal wraps plm_allocator as each top builds it. For plm_v4 it
has three pools with PL1, PL2 and result RAMs of 4, 32 and 32 words. For
plm_ds it has the nine pools of ``DS_POOLS`` (PL3, PL4, QL2, QL3 and QL4 of 16
words and QL1 of 4 added), and the update engine and the root unit share it
through plm_alloc_mux, the engine first, as in plm_core. The hold-back queue
has 2 entries. The result RAM is the smallest size its top class allows, and
16 words is the smallest for the child array classes. The proof environment
works as follows.

- Lookups are an accept and a retire input. They step only in advancing
  cycles, retire never passes accept, and at most 20 lookups (plm_v4) or 32
  (plm_ds) are in flight, the lookup depth in counted cycles. The response
  proof shows that the front end and resolver behave this way. In the
  bounded and cover tasks each count may also move by up to 32 lookups in
  one advance, a superset of the pipeline, so that a run of a few cycles
  reaches every number of lookups in flight up to the lookup depth. The
  allocator only compares the counts, so it cannot tell a burst from a run
  of single steps.
- The bounded and cover tasks hold reset low in the first cycle alone. A
  later reset would start the allocator again from its reset state with the
  RAMs and the flops without reset holding whatever they held, and the first
  cycle already starts all of those free, so a run from the first reset
  covers it. The solvers then see reset as a constant, which cut the CPU
  time of the plm_ds ownership tasks by about a third.
- Each requester holds a table of live blocks. The engine model holds three
  and asks for a block of any legal RAM and class, with or without the
  reserve flag. The root unit model (plm_ds only) holds two and asks for
  single QL1 nodes without the reserve flag, as plm_update_root does. A
  requester asks when its table has room, and frees a block it holds, at once
  or through hold-back. Requests are held until the allocator answers in an
  advancing cycle.
- Every RAM is a plm_ram behind the allocator slot port. A slot is a free
  input, and a requester may take a slot to overwrite the first word of a
  block it holds with free data. Only the link bits of a word are kept,
  because the allocator ignores the rest.
- The advance is either held high (which reaches further into the allocator
  for the same depth) or free.

We pick one free at random, from either requester, and follow its block.
When the free is requested, the wrapper records the accept count. The lookups
counted there are still in flight until the retire count reaches or passes
that value, and while they are, the block is guarded.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - a_queued
     - from the accepted free until its release into a pool, the queue entry
       it was written to keeps its RAM, class and address, so the queue never
       drops or changes a block
   * - a_release_late
     - a block freed through hold-back never reaches its pool while it is
       guarded
   * - a_not_live
     - an allocation never overlaps a block in a requester's table
   * - a_not_pending_free
     - an allocation never overlaps a block whose free is in progress
   * - a_not_watched
     - an allocation never overlaps the followed block while its free is in
       progress, while it sits in the hold-back queue, or while it is
       guarded
   * - a_in_range
     - an allocated block lies inside its RAM

For example, suppose the engine frees a 4-word PL2 block at 8 while lookups
with sequence numbers 40 to 45 are in flight and the accept count is 46. Until
the retire count reaches 46, no allocation may return any of words 8 to 11,
whether from a free list, a split, a merge or a reserve.

The queue tasks prove a_queued and a_release_late by k-induction, which
covers any number of lookups in flight up to the lookup depth and any length
of stall. The helper assertions state that the guard count lies between the
retire and accept counts, that the tag of the followed queue entry is no
earlier than the guard count and its entry is not yet marked as reached while
the guard holds, and that every block a requester holds or asks for has a
RAM and class the allocator accepts. The free lists live in the RAMs, so the
induction cannot reach the rule that a pool hands out only blocks it holds.
The ownership assertions (a_not_live, a_not_pending_free, a_not_watched and
a_in_range) are therefore left out of the queue tasks and proved bounded from
reset. The bounded and cover tasks leave the helper assertions out, because
only the induction needs them. Bitwuzla closes both queue inductions at depth
4, while abc pdr does not converge on the plm_ds queue task within seven
minutes.

We tried to take the ownership assertions into the plm_ds induction. With
the queue helpers, k-induction at depth 4 fails on a_not_live, because the
induction step may start with any contents of the pool registers and RAMs
and nothing ties them to the blocks the requesters hold. Closing it would
need invariants over each pool's free lists in its RAM,
their links and the free state RAM, through every step of a merge, a list
repair and a marking pass, and we have not written them. Deeper bounded runs
did not get far either. From about 8 cycles on, each further cycle roughly
doubled the solver time with bitwuzla, yices, btormc and abc bmc3 alike, and
also when the engine asked for one RAM only (QL1 or QL2), or had a budget of
eight requests. The furthest run, with slots and new requests each limited
to one advance in four, reached 18 cycles in three and a half minutes of
elapsed time before we stopped it. None of these variants is kept.

The cover tasks show that the depths are meaningful. In both builds a block
freed through hold-back is released and handed out again within 10 cycles of
reset, also one freed with the full lookup depth in flight (20 lookups in
plm_v4, 32 in plm_ds, c_reused_full), and in plm_ds a QL1 node freed by the
root unit reaches its pool through the multiplexer.

Planted faults
--------------

Each fault of ``formal/faults.tsv`` is applied to a copy of the sources by
``make formal-faults`` and run where its trace is short. The bounded tasks
and the simulation run without the induction helpers, and the simulation
also without the RTL checkers, so the run stops at a proof assertion rather
than at a helper or at plm_allocator_check.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change
     - Run
     - Caught by
   * - F1
     - plm_allocator tags a held block with the retire count plus 17, the
       plm_v4 lookup depth, instead of the accept count
     - plm_ds ownership, free advance, bounded at 14 cycles (ds_stall)
     - a_release_late
   * - F2
     - plm_allocator accepts a free into a full hold-back queue
     - plm_ds queue, advance held high, bounded at 16 cycles (ds_queue_bmc)
     - a_queued
   * - F3
     - plm_alloc_mux passes the engine's free address while the root unit
       holds the free channel
     - plm_ds queue, advance held high, bounded at 16 cycles (ds_queue_bmc)
     - a_queued
   * - F4
     - plm_alloc_mux gives the allocation answer to the root unit even while
       the engine holds the channel
     - plm_ds ownership, free advance, bounded at 14 cycles (ds_stall)
     - a_not_pending_free
   * - F5
     - the plm_ds resolve stage, and with it the push stage, one stage
       earlier in plm_pkg
     - plm_ds response, bounded at 36 cycles (bmc_ds)
     - a_not_early

F1 releases a block early only with more than 17 lookups in flight. One
step at a time, its shortest trace from reset needs 18 accepts and then 17
retires, deeper than a bounded run of the nine-pool allocator reaches. With
the counts moving in bursts, the plm_ds ownership task fails on it at step 7.
With F5 every plm_ds request is answered after 31 counted cycles instead of
32, and the bounded response task fails on it at step 32.

What the proofs leave out
-------------------------

- The response proof does not check the response value against a table. The
  candidates are free, and in plm_v4 only the miss of a family 1 request is
  checked. In plm_ds no part of the value is checked, not even that each
  family takes only its own candidates. Response values are the job of the
  testbench (Pollucite-LPM verification).
- The response proof holds ``rst_n`` high after the first cycle.
- Block ownership is bounded. It shows no violation within 20 cycles of reset
  with the advance held high and 18 with a free advance in plm_v4, and within
  16 and 14 cycles in plm_ds. The plm_ds depths are shorter
  than its 32-cycle lookup depth. The lookup bursts let these runs hold and
  release a block with any number of lookups in flight up to 32, but not
  after 32 cycles of allocator activity. Deeper behaviour of the free lists,
  such as long merge chains in a nearly full RAM, is left to the allocator
  unit testbench. The hold-back rule itself is covered at any depth by the
  queue induction.
- The requester models let allocations run while blocks are held. The real
  engine and root unit wait for ``holdback_empty`` before they allocate, so
  the proof covers more interleavings than plm_core can produce.
- Slots come at any time rather than one advance in four, which again is a
  superset of plm_core.
- No liveness property is proved. A free that the queue never releases would
  not fail any assertion.

Assertions in simulation
------------------------

The rules are also written as concurrent SVA in two checkers. Each checker is
bound into its proof wrapper, and plm_sim_formal drives a plm_v4 and a plm_ds
instance of both wrappers with random traffic in Verilator. The run also
carries the immediate assertions of the wrappers and the bound RTL checkers
of plm_frontend, plm_resolver, plm_allocator and plm_alloc_mux.

.. list-table::
   :header-rows: 1

   * - Checker
     - Assertions
   * - plm_response_check_formal
     - a queue of accepted requests as the reference, with a_no_spurious,
       a_order, a_latency, a_on_time, a_family_miss (plm_v4), a_in_flight and
       a_retire_step
   * - plm_holdback_check_formal
     - per-word owned and held state taken from each requester's free
       request, with a_unit_free, and a queue of accepted frees compared with
       the releases into the pools (a_release_known, a_release_order)

The existing plm_allocator_check tags a held block with the accept count at
the moment the allocator takes the free, which is the value the allocator
uses itself. plm_holdback_check_formal takes the count when the requester
first raises the free request, before plm_alloc_mux may make it wait, so it
checks the allocator against the requester's view rather than against its
own choice. plm_allocator_check also does not check that the hold-back queue
releases blocks in free order.

Running
-------

All targets run from the repository root and build under ``build/formal``.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - formal
     - every target below except formal-faults, and fails if any proof fails
       or is undecided
   * - formal-response, formal-response-ds
     - response proof by induction, plm_v4 and plm_ds
   * - formal-response-cover, formal-response-ds-cover
     - response covers
   * - formal-holdback-queue, formal-holdback-ds
     - hold-back queue proof by induction, plm_v4 and plm_ds
   * - formal-holdback, formal-holdback-ds-steady
     - ownership, advance held high
   * - formal-holdback-stall, formal-holdback-ds-stall
     - ownership, free advance
   * - formal-holdback-cover, formal-holdback-ds-cover
     - hold-back covers
   * - formal-sim
     - the SVA checkers in Verilator, seeds 1 to 3, 200,000 cycles each
   * - formal-faults
     - the planted faults, each of which must fail on its assertion
