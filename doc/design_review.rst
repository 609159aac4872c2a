Design review
=============

The plan was reviewed before any RTL was written. Each reviewer worked
concrete cases through it (operations meeting on the same state, full queues,
errors and resets in mid-operation) and recomputed its budgets, and reported
only faults shown by a failing case. The table keeps each fault, how the plan
was changed and what covers it now. A test marked "not yet" is missing and is
listed in the README's known issues.

The RAM read pipeline (registered requests and outputs per row group, a new
schedule for both variants, and an advance copy per unit) changed the plan
and was reviewed the same way by a reviewer who had no part in it. The review
ran while the new RAM wrapper was being drafted, and its faults were fixed
before the stage units moved to the new latencies. Its rows are marked at
the end of the table.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Insert 10.1.2.0/24, then 10.0.0.0/8. The expansion run rewrites segment
       entry 10.1 with no write mask and no read, losing its root pointer, so
       10.1.2.9 returns the /8. A /16 modify does the same.
     - serious
     - The segment is two RAMs read in the same cycle. Runs write only the
       prefix RAM and root publishes write only the root RAM.
     - directed test ``case_cover_24`` (/24, then a covering /8 and /0
       inserted, modified and deleted, lookups under the /24)
   * - Insert an IPv6 /48 and an /80 below it under one /32, then delete the
       /48. The cascade empties QL1 and removes it with the root entry, so the
       /80 misses and its link count is lost.
     - serious
     - QL1 and the root entry go only when every bitmap is clear and all four
       link counts are zero.
     - ``v6_link_keep`` (the /80 still hits after the /48 is deleted, its
       slot is taken by another length once the /80 is gone); ``unit_root``
   * - Shuffled load with exact-size free lists. Arrays pass through every
       size as they grow and strand blocks in each class, so about 2.8 times
       the live nodes are needed and the full table runs out of space.
     - serious
     - Buddy allocator with power-of-two classes, split on allocation, merge
       on release, free and class state in a private RAM. RAMs sized from the
       high-water mark of a shuffled load with churn.
     - allocator unit test (``make unit_allocator``); full-size shuffled
       load with churn, reporting high-water per RAM (``make test-load``)
   * - A delete that shrinks a 16-node array needs a new 16-node block while
       the only free one is held back, so it answers no space and the route
       keeps forwarding. The answer also depends on lookup traffic.
     - serious
     - Deletes never answer no space (one reserve block per class per RAM,
       refilled by the released block). Inserts wait for the hold-back queue
       to drain before answering no space.
     - ``nospace`` (deletes at full RAMs all succeed, and the same stream
       gives the same statuses without lookups) and ``churn`` (3,000
       commands near capacity, with and without lookups)
   * - Reset after loading 10.0.0.0/8 and 10.1.0.0/16. The sweep clears the
       segment but not the private short-prefix copy, so reinserting the /8
       answers already present, a /0 skips the old /8 range, and a later
       delete restores a /8 that no longer exists.
     - serious
     - The sweep clears the private short-prefix copy in parallel. Stash
       valid bits and allocator registers are reset.
     - ``reset`` (reset in mid-traffic and mid-command after a short-prefix
       load, then reinsert and delete the same prefixes and a /0, from random
       initial state) and ``reset_random``
   * - One not-ready cycle on the response side followed by the update
       bubble. The output buffer absorbs it without a freeze, so one response
       takes N+1 cycles and the next N.
     - serious
     - The pipeline advances exactly when, in the cycle before, response
       ready was high or no response was waiting. Every advance pushes one
       entry, bubbles included, and every such cycle pops one.
     - ``latency`` (random backpressure, maximum equal to minimum) and the
       latency check on every response of every top-level test; the response
       order proof in ``make formal``
   * - Two-choice banks without displacement filled to 80 percent. A bank of
       2K buckets needs about 89 stash entries and the root hash about 357,
       against 16, so the full table gets bank full.
     - serious
     - Bounded cuckoo moves (new place written first, then the old one
       overwritten), the stash as last resort, banks sized to 80 percent with
       at most 8 stash entries at full load.
     - ``stash`` (bucket pairs forced full, the stash filled entry by entry,
       then bank full); ``block_fill`` and ``ds_block_fill`` (every route of
       one length under a common prefix, at least 80 percent of the places
       before bank full); the H3 row check of ``unit_bank``; stash use of
       every bank after the full-size load (``make test-load``)
   * - A QL1 result bucket holds up to 30 next hops, 30 hash counts and 4 link
       counts, 32 words, but the largest class was 30 words.
     - minor
     - Bucket classes go up to 32 words. The worst-case copy is the top row
       of the slot table.
     - ``v6_ql1_worst`` (the largest QL1 bucket copied alone and right after
       a merging delete). Since the link counts left the QL1 bucket it is
       60 entries in 20 words, at most 56.75 slots
   * - A PL1 node needs 30 + 16 + 30 bitmap bits, an 18-bit child pointer and
       a 19-bit result pointer, 113 bits against 112.
     - minor
     - Word widths come from the pointer widths, rounded up to whole macro
       columns (117 bits).
     - ``make lint`` width checks and ``make elab`` of the full-size core
   * - The result RAM was at 78 percent with perfect packing and about 90
       percent with rounding, and the memory totals left out the banks, the
       private copy and QL1 to QL4.
     - minor
     - Capacity table recomputed (result RAM 448K words in plm_v4, about 55
       Mbit in all).
     - full-size load reporting per-RAM high-water (``make test-load``)

Second review
-------------

A second reading of the plan against the requirements worked three more
cases through it. Each held for the plan as written. The first two are fixed
in the design and the specification, and the design already met the third.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A response sink that raises ready only after it sees valid, which the
       valid/ready rule allows. After reset valid and ready are both low, so
       with the advance taken from ready alone nothing advances, the
       initialization sweep never runs and valid never rises. The same hang
       follows whenever a bubble heads the output buffer while ready is low,
       and it stops route updates too.
     - serious
     - The advance is registered from an internal ready that is high when
       response ready is high or response valid is low. The buffer pop and
       the latency count use the same signal, so only a refused response
       freezes the pipeline.
     - ``sink_waits`` and ``v4_sink_waits`` (a sink that waits for valid
       before raising ready, from reset through the sweep, a table load and
       churn); ``latency`` now counts in the same cycles
   * - A delete removes the last /48 under an IPv6 /32 and frees two small
       result blocks. The next insert copies a 64-entry QL1 bucket, but no
       32-word block is free until those two merge with their buddies, nine
       merges of three result-RAM accesses each. With two entries per word
       the copy alone takes 64 slots, so the command needs about 99 slots, or
       111 with cuckoo moves, against a limit of 96.
     - serious
     - Result words hold three entries, so the 64-entry bucket is 22 words
       and its copy 44 accesses. The worst row with 27 merge accesses and
       four cuckoo moves comes to about 92 slots, under 96 (dual-stack rules in
       doc/architecture.rst). The link counts later left the QL1 bucket
       (review of the dual-stack stages, below), so the largest QL1 bucket
       is 60 entries and a command frees at most one result block.
     - ``merge_budget`` (the plm_v4 form: the largest PL1 bucket copied right
       after a delete whose blocks must merge) and ``v6_ql1_worst`` (the QL1
       form after one merging block), and ``v6_merge_budget`` for the case
       with two merging blocks that the review of the dual-stack stages
       found
   * - A pool whose only free block is the buddy pair 0-1. A delete has just
       unlinked node 8 while node 9 is in use, then insert A needs one node
       and insert B two. Without lookups 8 is released at once, A takes it
       and both succeed. With lookups in flight 8 is still held, A splits 0-1
       and B answers no space, so the status depends on lookup traffic.
     - serious
     - The design already met this. Every allocation waits until the
       hold-back queue is empty and every pool has finished its merges, so
       node 8 is always back before A allocates, whatever the traffic.
     - ``traffic_independence`` (a near-full command stream that reaches the
       buddy-pair shape, run without lookups, then with lookups one command
       at a time and queued, gives the same statuses in all three runs)

Review of the dual-stack stages
-------------------------------

The IPv6 part of the plan (root hash, part two, link banks, the root unit and
their write orders and budgets) was reviewed in the same way from the
requirements and the architecture and interface documents alone, after its
RTL was written. One fault is serious. It was fixed by moving the link
counts out of the QL1 bucket.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - /32 A has a QL1 bucket of 63 entries (21 words). /32 B holds one
       /49, and its one-word QL4 bucket and two-word QL1 bucket each sit in
       an otherwise free 32-word region. Deleting the /49 frees both blocks,
       which merge five and four times. An insert of a /61 under A with its
       hash bit clear, into a bank that needs four cuckoo moves, must wait
       for those merges (47 result-RAM accesses at five per merge) before it
       allocates, then copies 21 words and writes 22. The result RAM alone
       carries at least 90 accesses, so the command needs at least 99 slots
       against 96. The plan's figure of about 92 counted three accesses per
       merge.
     - serious
     - The link counts moved into a private RAM of plm_update_root, one
       word of four counts per QL1 node address. A QL1 bucket now holds
       only next hops and hash counts (60 entries at most), a QL1 node
       without bits has no bucket, and a root release frees only the QL1
       node, so a command frees at most one result block.
     - ``v6_merge_budget`` builds this placement (B's /49 blocks each at the
       start of a fresh chunk, the /61's buckets full) and measures the
       insert alone and after the delete, with and without the release of
       B's root entry: at most 51.50 slots. ``v6_ql1_worst`` measures the
       60-entry bucket rows at most 56.75. ``unit_root`` checks the counts
       against its model.
   * - Insert into a full IPv6 bank, root hash or link bank. The interface
       gave bank full only for /25 to /32, so a testbench could not tell
       which status is right.
     - minor
     - Bank full now covers every IPv6 entry above /48 and the root entry
       a prefix above /32 needs.
     - ``unit_root`` (root and link places answering full, a created root
       entry released); ``unit_bank`` (full stash in every group)
   * - Insert one /128 into each of 2,065 new /32s. Every one takes the
       first free slot, slot 0, so link bank 0 (2,064 places with its stash)
       fills while the other three link banks stay empty.
     - minor
     - The search for a free slot starts at a slot picked by the /32 (the
       XOR of its 2-bit fields) and wraps around.
     - ``unit_root`` and the reference model, which both follow the start
       slot; the link bank counts of ``ds_axi`` and ``v6_link_full``
   * - "A released root entry goes through hold-back" read as deferring the
       root entry itself. A later ROOT_ENSURE for the same /32 would then find
       a stale entry pointing at a freed QL1 node.
     - minor
     - The text now says the root entry is removed inside the releasing
       command and only the QL1 node passes through hold-back, which is
       what the RTL does.
     - ``v6_link_keep``, ``v6_same_path`` (routes deleted and inserted
       again under the same /32); ``unit_root``
   * - An IPv4 key whose ignored bits 95 to 92 match an IPv6 /33 would hit
       its root entry if the root probe did not look at the family.
     - minor
     - The text now states that only IPv6 lookups probe the root hash, as
       the RTL does.
     - ``v6_same_path`` (IPv4 and IPv6 routes on the same leading bits);
       ``unit_probe_v6`` (IPv4 lookups never probe)
   * - The occupancy of the new pools after reset was not specified.
     - minor
     - The interface now gives the starting ``pool_words_used`` of every
       pool.
     - ``ds_axi`` reads every pool register; the starting values are not
       checked against the document by any test
   * - RAM read pipeline: a latency-3 RAM returns a slot read three
       advances after its slot. The access unit went idle on the return and
       registered the next access one advance later, so a read followed by an
       access to the same RAM missed the next slot. A 60-entry bucket copy
       grew from 62 to 82 slots and the worst delete with five merges passed
       96.
     - serious
     - An idle plm_update_access hands an access for a latency-3 RAM straight
       to the RAM's slot port, whose request register takes it in the slot.
       The allocator pools already set their next access on the return.
     - ``slot_table``, ``merge_budget``, ``v6_ql1_worst`` and
       ``v6_merge_budget``, worst row 59.75 of 96 slots
   * - RAM read pipeline: Yosys merges flops with the same inputs, so the
       advance and phase copies of the units and the request registers of
       the row groups would collapse into one register each in a flat
       synthesis, which is the fanout the change removes.
     - serious
     - Every such copy is a plm_keep_reg, whose hierarchy synthesis keeps,
       and the held registers of a group load only when the group is
       addressed.
     - a Yosys run of the front end with three unit copies keeps every copy;
       no make target counts the copies of a full synthesis yet
   * - RAM read pipeline: the phase copies counted on their own. A copy that
       left reset one edge later than the front end's would run one phase
       behind for good, and its RAM would serve the slot in a cycle that holds
       a lookup.
     - minor
     - The front end computes the next phase and the update engine the next
       initialization flag, and every copy loads these terms as the advance
       copies load the output-ready term.
     - ``plm_pipe_copy_check`` in every top-level test asserts that all
       advance, phase and initialization copies equal the front end's.
       Every copy still takes its reset straight from ``rst_n``, which is
       a known issue for layout
   * - RAM read pipeline: a bank returns its buckets two advances after the
       slot, when a lookup may already sit in the compare stage, so the
       bank unit waited about four advances for a free stash compare.
     - minor
     - The bank takes the stash answer of the update query while the slot
       bubble sits in its compare stage and holds it for the following
       advance.
     - ``unit_bank`` run ``small_busy`` (a lookup in every cycle but the
       slot) fails on any advance spent waiting for the stash answer
   * - RAM read pipeline: latency 2 let one issue flop drive every row of a
       RAM, and one advance register drove the re-read select of every row
       group, which two designers would build differently.
     - minor
     - A register may drive at most 64 macros directly, so larger RAMs take
       latency 3. Each row group keeps its own advance copy, loaded from the
       output-ready term, and groups hold 8 rows.
     - ``unit_ram`` with several row groups at latency 2 and 3; the layout
       of the full-size result RAM is not yet routed (known issue)
   * - RAM read pipeline: the latency rule read "above 32 rows" in the text
       and "above 64 rows" in the package, and the private RAMs of the update
       side were not covered by it.
     - minor
     - One table in the architecture document lists every RAM of both
       variants with its macros, groups, latency and issue stage, and
       plm_ram refuses a latency below the size rule at elaboration.
     - ``make lint`` and ``make elab`` of both full-size tops
   * - RAM read pipeline: the top-level tests build plm_ram as flops, and the
       RAM unit test had at most four rows, so the re-read, the request
       registers and the final select never met a freeze and a slot access
       together in the tiled form.
     - minor
     - The RAM unit test runs the tiled form with three to five row groups
       at latency 2 and 3, with random freezes, writes and reads of one word
       one and four advances apart, and resets with accesses in flight.
     - ``unit_ram``; a top-level run with the macro model is not yet in the
       suite
   * - RAM read pipeline: the interface, architecture and protocol documents
       and the pipeline model still gave the old stages and latencies.
     - minor
     - Updated with the change, and the pipeline model takes reads and
       writes of latency-3 RAMs through the request register.
     - ``latency`` and ``ds_latency`` against the interface figures;
       ``make model``
