Pollucite-LPM code coverage
===========================

We measure how much of the RTL the top-level tests of both variants reach.
Every top-level testbench is built once, with Verilator line coverage, and
that build serves ``make test``, ``make mutants`` and ``make coverage``. Each
test run writes its coverage data next to its log, and ``make coverage``
merges the data of all runs. Only the RTL files (``rtl/*.sv``) are counted.
The testbench, the checker modules in ``rtl/check`` and the RAM macro models
are switched off in ``dv/coverage.vlt``, so their lines never enter the
figures. The requirement is 90% of the RTL lines and 90% of the RTL
branches, each taken after the exclusions below.

Running
-------

.. list-table::
   :header-rows: 1

   * - Testbench
     - Build
     - Tests
   * - plm_tb_top, full and small size
     - the rules of ``dv/dv.mk``
     - the 28 plm_core tests of ``make test`` (``DV_TESTS``)
   * - plm_v4_tb_top, the plm_v4 top through AXI4-Lite
     - the rule of ``dv/v4.mk``
     - the four plm_v4 top tests (``DV4_TESTS``)
   * - plm_ds_tb_top with ``PLM_DS_CORE``, plm_core with ``DUAL_STACK`` set
     - the rule of ``dv/ds_core.mk``
     - the dual-stack core tests (``DSC_TESTS``), without the full-size
       load
   * - plm_ds_tb_top, the plm_ds top through AXI4-Lite
     - the rule of ``dv/ds.mk``
     - the three plm_ds top tests (``DS_TESTS``)

``make coverage`` depends on the runs of all these tests, so alone it builds
and runs what ``make test`` would, and after ``make test`` it only merges.
It merges the data with ``verilator_coverage`` and prints a table of lines
and branches per file and in total. The recipe fails when either total is
below the requirement, when a test that is not a listed known failure left
no data (a failing run leaves none), when a data file cannot be parsed, and
when a waiver does not match exactly one source line. A listed known failure
is named in the output and left out of the merge.

``DV_COVERAGE`` holds the coverage options of the builds. Set empty, it gives
builds without coverage, and ``make coverage`` then fails for want of data.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Use
   * - ``COV_DIR``
     - ``$(BUILD)/coverage``
     - merged data and report
   * - ``COV_MIN``
     - 90
     - required percentage for lines and for branches
   * - ``DV_COVERAGE``
     - ``--coverage-line dv/coverage.vlt``
     - coverage options of every top-level build

The data of each test is ``<test>.dat`` in the build folder of its bench
(``$(BUILD)/test``, ``$(BUILD)/test_v4`` or ``$(BUILD)/test_ds``). The report
lands in ``COV_DIR``:

.. list-table::
   :header-rows: 1

   * - Path
     - Contents
   * - ``data.txt``
     - the data files that were merged
   * - ``merged.dat``
     - merged data of all tests
   * - ``annotated/``
     - RTL sources annotated with hit counts (points below one hit are marked)
   * - ``uncovered.txt``
     - every counted point that no test reached, as file, line, kind and
       Verilator point type

What is counted
---------------

Verilator places a point on every statement block and on every arm of an
``if``, ``case`` and ``?:``. Points on its ``v_line`` pages are counted as
lines and points on its ``v_branch`` pages as branches. A point is covered
when the sum of its hits over all instances, all testbenches and all tests is
at least one. A line inside a generate loop counts once and not once per
bank, and a line of a shared unit counts once for both variants.

Verilator 5.052 never increments the point of an ``if`` or ``case`` arm whose
statement is a ``return``. A small module that calls such a function every
cycle shows the function entered on every call and every arm at zero, while
the same function written with an assignment and one ``return`` at the end
counts every arm. These arms therefore count as missed even when they run
(``level_ram`` in plm_update_trie, ``block_class`` in
plm_update_trie_blocks, ``result_lane`` and ``h3_row`` in plm_pkg). They are
not waived, because they are reachable code, and the figures below say how
many there are.

plm_ds.sv holds no statement that Verilator counts. plm_csr.sv and
plm_fifo.sv are counted through the plm_v4 and plm_ds top tests.

The coverage builds also count the cover points of the test plan with
``--coverage-user``. They live in bound modules under dv/cover, outside the
RTL, and section Cover points of Pollucite-LPM verification describes them
and how ``make coverage`` checks them. Toggle coverage is not measured.

Exclusions
----------

``dv/coverage_waivers.txt`` lists code that the design can never reach. Each
line gives the file, a piece of text found on exactly one of its lines, and
the reason, separated by a bar with one space on each side. Every point on
the matched line is excluded, including a reached arm that shares the line
with an unreachable one. A piece of text that starts with a space is matched
from the start of the line, so it must carry the whole indentation and can
tell apart two lines that differ only in indentation. A waiver on the first
line of a function covers the function up to its ``endfunction``, which is
how the constant functions that only run at elaboration are excluded.
Matching on text rather than on line numbers means a waiver keeps its line
when the file is edited above it, and a waiver whose text no longer matches
fails the recipe instead of silently dropping. Code that is merely not
tested is never waived.

.. list-table::
   :header-rows: 1

   * - File
     - Line
     - Reason
   * - plm_allocator_pool.sv, plm_update_bank.sv, plm_update_engine.sv,
       plm_update_trie.sv, plm_update_expand.sv
     - ``default`` arm of the state machine case
     - The state register is reset to a named state and only ever assigned
       named enum values, so an unused encoding cannot be entered. The arm is
       kept to return such a state to idle.
   * - plm_frontend.sv, plm_hash_probe_v6.sv, plm_update_bank.sv,
       plm_pkg.sv
     - ``h3_taps``, ``v6_taps``, ``root_taps``, ``link_head_taps``,
       ``link_tail_taps``, ``rows_build``, the table builders of plm_pkg
       and the H3 row helpers of ``h3_build``, ``bitmap_pos`` and the
       ``st_`` stage functions
     - Each function is only called to set a localparam or a generate
       condition, or only by such a function, so it runs at elaboration
       and never in simulation.
   * - plm_pkg.sv
     - ``v4_hang_len``, ``v6_hang_len`` and ``ds_v6_bank_issue``
     - Besides localparams, each is only called with constant arguments
       (bank 0, or the index of a loop with constant bounds), so Verilator
       evaluates every call when it compiles the design.
   * - plm_update_access.sv
     - ``if (taken)`` of the sweep
     - While ``init_busy`` is set, plm_segment grants the root port a slot in
       every advancing cycle, and the port is not shared, so a sweep write is
       always taken.
   * - plm_update_access.sv
     - ``if (returned)`` of a read
     - Every RAM port raises ``rvalid`` in the advancing cycle right after
       the slot that took the read, and plm_mem_mux keeps the engine as the
       read owner until the next read, so a read never waits a second cycle.

Results
-------

These figures come from ``make coverage`` over the runs of ``make test``,
with every one of the 47 tests passing: the 28 plm_core tests, the four
plm_v4 top tests, the 12 dual-stack core tests and the three plm_ds top
tests.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - plm_allocator_pool.sv
     - 30/31 (96.8%)
     - 86/86 (100.0%)
   * - plm_pkg.sv
     - 9/16 (56.2%)
     - 4/4 (100.0%)
   * - plm_trie_part2.sv
     - 6/12 (50.0%)
     - 4/4 (100.0%)
   * - plm_update_access.sv
     - 15/17 (88.2%)
     - 32/32 (100.0%)
   * - plm_update_bank.sv
     - 46/46 (100.0%)
     - 49/50 (98.0%)
   * - plm_update_expand.sv
     - 33/33 (100.0%)
     - 41/42 (97.6%)
   * - plm_hash_bank.sv
     - 31/33 (93.9%)
     - 36/36 (100.0%)
   * - plm_update_root.sv
     - 67/68 (98.5%)
     - 92/100 (92.0%)
   * - plm_update_trie.sv
     - 92/96 (95.8%)
     - 101/102 (99.0%)
   * - plm_update_trie_blocks.sv
     - 26/34 (76.5%)
     - 12/12 (100.0%)
   * - plm_alloc_mux.sv, plm_allocator.sv, plm_csr.sv, plm_fifo.sv,
       plm_frontend.sv, plm_hash_probe.sv, plm_hash_probe_v6.sv,
       plm_keep_reg.sv, plm_update_engine.sv, plm_mem_mux.sv, plm_ram.sv,
       plm_resolver.sv, plm_segment.sv, plm_trie_level.sv,
       plm_trie_level_ram.sv, plm_trie_walker.sv, plm_update_bucket.sv,
       plm_update_trie_plan.sv
     - 100%
     - 100%
   * - total
     - 624/655 (95.3%)
     - 809/820 (98.7%)

The waivers exclude 100 line points and 10 branch points. Of the points
missed, 22 sit on a line whose arm is a ``return``, which Verilator does not
count.

Gaps
----

The table lists every point of the dual-stack and shared units that the
tests do not reach, grouped by cause, and whether a test can reach it.

.. list-table::
   :header-rows: 1

   * - Where
     - What is missed
     - Reachable by
   * - plm_update_root.sv, link command
     - a link delete whose prefix is absent under a listed length, and a
       link modify whose prefix is absent (``ST_NOT_FOUND`` from
       ``S_LINK_FIND`` and ``S_LINK_MODIFY``)
     - A directed step in ``v6_link_keep``: with a /48 and an /80 under one
       /32, delete and modify a second /80 of that /32, each expected to
       give not found with nothing changed. ``v6_mixed`` draws its deletes
       and modifies from live routes, and ``v6_root_full`` deletes and
       modifies only lengths that the root entry does not list
       (``S_SLOT_PICK``), so neither hits these.
   * - plm_update_root.sv, root entry creation
     - the QL1 allocation failing (``ST_NO_SPACE``)
     - QL1 exhaustion needs 32,768 /32s at full size, so it needs a small
       dual-stack build with a reduced ``QL1_DEPTH``. The root hash full
       case of the same step (``ST_BANK_FULL`` and the immediate free of
       the new node) is reached by ``v6_root_full``.
   * - plm_update_root.sv, link bank full
     - ``link_bank_op.full`` on a link insert whose root entry was created
       by the same command (``ds_block_fill`` reaches it under an existing
       root entry)
     - The construction of ``v6_root_full`` on a link bank, with the
       colliding entries from other /32s.
   * - plm_update_root.sv, unreachable
     - ``bad_command`` (plm_update_engine sends ``ROOT_LINK`` only for IPv6
       /65 to /128 with opcodes 1 to 3), a ``ROOT_RELEASE`` that finds no
       root entry (the engine only releases an entry that the same command
       found or created), ``created_q`` on the link full and link exists
       arms (a root entry created by this command has four free slots and
       no link entries), the ``if (returned)`` else arm of a QL1 read (as in
       plm_update_access) and the ``default`` arm of the state machine (20
       states in 5 bits)
     - No test. These want waivers once the unit has settled.
   * - plm_update_trie_blocks.sv, rollback
     - rollback of an edited child array and of a new PL1 node
     - plm_v4, small build: fill the bucket pair and stash of one IPv4 long
       bank as ``bank_fill`` does, then insert one more route of that bank
       under a /16 with no routes, so the place fails after the PL1 node was
       allocated (and, below an existing PL1 node with no child for its
       nibble, after the edited array).
   * - plm_update_trie.sv, plm_update_trie_blocks.sv, plm_pkg.sv
     - ``level_ram``, ``block_class``, ``result_lane`` and ``h3_row``
     - Reached, but their arms end in ``return`` and Verilator does not
       count them (see above).
   * - plm_hash_bank.sv, ``prefix_mask``
     - the function body
     - Unreachable: it only sets the localparam ``PREFIX_MASK``, so it runs
       at elaboration. It wants a waiver like the table builders of
       plm_pkg.
   * - plm_trie_part2.sv, ``level_issue`` and ``level_depth``
     - both functions
     - Unreachable: they only set localparams and generate conditions. They
       want waivers once the unit has settled.

Gaps outside the dual-stack units, from the plm_v4 runs, are unchanged:
the sweep steps of plm_update_bank and plm_update_expand never meet a write
that is not accepted (the same argument as for plm_update_access probably
holds, not checked), the cuckoo walk of plm_update_bank never has a dead
walk on one side, and plm_allocator_pool never blocks an allocation behind a
pending free list refresh.

``COV_DIR/uncovered.txt`` gives the exact lines after each run.
