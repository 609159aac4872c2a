Pollucite-LPM verification
==========================

plm_core is verified at its ports by one self-checking testbench, written
from the interface document (Pollucite-LPM interface) alone. Drivers put lookups and commands on the ports,
monitors record every transfer, and a scoreboard checks every response and
every completion against a transaction-level reference model. The tests run
under Verilator with ``--assert``, so the checker modules bound into the RTL
fire as well, and they start from random initial state (``--x-initial unique
--x-assign unique`` and ``+verilator+rand+reset+2``). The one exception is
the reset copy of every unit, which each top-level testbench holds low until
the first clock edge has loaded ``rst_n`` into it. A copy that powered up
high would let its unit run one cycle from random state, which is harmless
in the block because reset follows, but the unit's checker would judge that
state.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - dv/tb/plm_tb_top.sv
     - clock, reset, plm_core, the drivers and monitors, common test steps
       and the test selected by ``+TEST``
   * - dv/tb/plm_lookup_driver.sv
     - lookup requests from a queue at a set valid rate, and the
       ``resp_ready`` pattern
   * - dv/tb/plm_cmd_bfm.sv
     - commands from a queue at a set valid rate, and the ``cpl_ready``
       pattern
   * - dv/tb/plm_lookup_monitor.sv
     - request and response transfers, the update slot pattern, held
       responses and latency
   * - dv/tb/plm_cmd_monitor.sv
     - command and completion transfers, held completions, the sweep and
       the occupancy ports
   * - dv/tb/plm_tb_pkg.sv
     - the scoreboard
   * - dv/model/plm_ref_pkg.sv
     - the reference model
   * - dv/gen/plm_gen_pkg.sv
     - the route table and update stream generator
   * - dv/tb/plm_tb_cases.svh, dv/tb/plm_tb_tests.svh
     - the directed case reader and the coded tests
   * - dv/tb/plm_tb_update_tests.svh
     - the coded tests of the update path: completion and block reuse at
       each slot phase, the worst-case slot table and the update rate

The testbench is built twice. The full build uses the default parameters of
plm_core. The small build sets PL1_DEPTH 64, PL2_DEPTH 128, RESULT_DEPTH 256 and
BANK_BUCKETS 4, so that a few hundred commands fill a RAM and 24 routes fill a
bucket pair and its stash.

Reference model
---------------

The model keeps the route set as a map from {length, masked prefix} to next
hop. A lookup probes all 33 lengths for an exact match and takes the longest,
which is the brute-force longest match and shares nothing with the design.
Commands are applied when they are accepted, and the model predicts their
status: bad command for an opcode other than 1 to 3, family 1 or a length
above 32, then already present or not found from the route set, otherwise
ok.

Version k of the table is the table after the first k accepted commands. The
model holds the newest version and a history of what each command changed, so
it can answer a lookup in any older version by undoing the changes that cover
the key. History is dropped once no lookup in flight can ask for it.

Checks
------

.. list-table::
   :header-rows: 1

   * - Rule
     - Check
   * - response value
     - equal to the longest match in one version k with c <= k <= a, where c
       is the number of completions transferred before the request was
       accepted and a the number of commands accepted before the response was
       transferred
   * - response order
     - every response carries the tag of the oldest lookup in flight, and
       none arrives with no lookup in flight
   * - latency
     - exactly 20 counted cycles (``resp_ready`` high or ``resp_valid`` low)
       from acceptance to response, both counted
   * - update slot
     - ``req_ready`` high only in cycles that follow a counted cycle,
       never in four advancing cycles in a row, and never during the sweep
   * - streams
     - ``resp_valid`` and ``cpl_valid`` stay high with the same data until
       the transfer
   * - completion
     - one per command, in order, with the command tag and the predicted
       status
   * - reset
     - ``req_ready``, ``cmd_ready``, ``resp_valid`` and ``cpl_valid`` low in
       every cycle with ``rst_n`` low, and the table empty afterwards
   * - sweep
     - ``init_busy`` falls after 65,536 to 65,600 advancing cycles, and
       ``stash_used`` is zero when it falls
   * - bank occupancy
     - ``stash_used`` and ``bank_entries`` change only while a command is in
       flight or within two cycles of its completion, and both are zero when
       the sweep ends
   * - bank counts
     - ``bank_entries[b] + stash_used[b]`` equals the number of live
       /(25 + b) routes in the model, at quiet points of the random,
       reset_random, stash, churn, slot_table, drain_empty, bank_fill,
       block_fill and load tests
   * - pool pointers
     - ``pool_high_water`` never falls outside reset, and
       ``pool_words_used`` never exceeds it

Inserts that the design refuses with no space or bank full can only be
judged in the tests that expect them (stash, nospace, churn, bank_fill and
block_fill). Those tests run one command at a time, and the model undoes a
refused insert. In every other test a refused insert is an error.

Checkers
--------

The checker modules in rtl/check/ are bound into their units, so they run in
every unit and top-level test. The checkers of the register block, the FIFO,
the segment, the expansion unit and the two bank units judge their unit from
its ports and from the specification, against models small enough for the
full-size tests. None of them keeps a copy of a table RAM.

A checker takes the reset of its unit, which falls one cycle after the port's
``rst_n``, while a source may lower its valid from the first cycle in which
``rst_n`` is low. The properties on what an outside source drives (the request
hold of plm_frontend_check and the AXI master holds of plm_csr_check) are
therefore disabled by the port's ``rst_n`` as well. Every other property
follows the unit's reset.

.. list-table::
   :header-rows: 1

   * - Checker
     - Model
     - Properties
   * - plm_fifo_check
     - a queue filled and drained by the port transfers
     - count, push ready and pop valid follow the fill level, no overflow or
       underflow, entries leave in the order they came in, the head is held
       until it is popped
   * - plm_csr_check
     - open requests of each channel, the accepted addresses, every register
       but the occupancy copies as the bus writes and the core events set
       it, and both FIFOs as queues of the pushed commands and the entered
       completions
     - ready stays low from an accepted beat until its response has gone, one
       response per request and never in the cycle of the request, response
       codes from the register map and the modelled command FIFO level, every
       read value other than occupancy equal to the model, commands leave in
       push order with the staged fields, completion ready follows the
       modelled level, ``irq`` follows the modelled IRQ_STATUS and
       IRQ_ENABLE, registered selects one-hot and in agreement with the map
   * - plm_segment_check
     - the last write to 1,024 addresses of each segment RAM, picked by the
       low address bits
     - a slot read, and the candidate and root pointer of a lookup in stage
       3, return the last write to their address, and read data comes
       exactly in the advancing cycle after a slot read
   * - plm_update_expand_check
     - whether the command in flight has written
     - a command that does not return ok writes nothing, every write is taken
       before the completion, writes stay in the range with the word the
       opcode calls for and rise in address order within a command, one sweep
       after reset in address order
   * - plm_hash_bank_check
     - the stash as written through its update port
     - stash flops, used count and free entry equal to the writes, keys
       unique, no stash key in a bucket that a probe or the update side reads
       or that the update side writes, every lookup answer equal to the hit
       among the eight bucket entries and the stash
   * - plm_update_bank_check
     - the valid bit of every bucket entry as written through the ports,
       the stash of each bank as we write it, and the two home buckets of the
       operation in flight as first read
     - ``bank_entries`` equal to the valid entries whenever no operation is
       in flight, one sweep after reset in index order, a cuckoo move
       overwrites an entry only after its new place has been written, a find,
       remove or modify reports exactly the entry that its home buckets or the
       stash hold, and a place comes with a key that neither holds

The models stay small, so each checker sees only part of its unit. The
register checker does not model the occupancy copies. A bucket that neither a
probe nor the update side touches is never compared with the stash, and the
update bank checker judges an operation only by the home buckets it read. The
expansion checker does not know which entries of a range must change, so a
run that skips an entry passes it and is left to the lookups of the
testbench. The segment checker knows only the addresses still in its table,
and its slot-read property never applies to the prefix RAM, because the
expansion unit only writes that RAM. How many lookups of a test find their
address in the table of 1,024 entries has not been measured.

Readings of the specification
-----------------------------

We read the interface document as follows where it leaves room.

- "Before" in the rule for lookups while a command runs means in an earlier
  cycle.
- "While rst_n is low" covers the first cycle of reset, so the four handshake
  outputs are checked low in every cycle where ``rst_n`` is sampled low.
- "A few" cycles past 65,536 in the sweep is taken as at most 64.
- The bucket index of a long route is the low log2(BANK_BUCKETS) bits of
  ``plm_pkg::v4_bank_hash``. The stash test computes its colliding keys that
  way.
- A long insert goes to the stash only when its bucket pair is full, so n
  colliding routes use max(0, n - 8) stash entries. After a delete the stash
  may keep all its entries, because the specification does not say that
  entries move back to a bucket.
- Bits 95 to 0 of the command prefix lie past every IPv4 length, so they are
  ignored like the bits past the length. The testbench fills them with random
  bits, and fills the host bits of generated commands too.
- A quiet point is four advancing cycles after the last completion with no
  command queued. By then every occupancy port has caught up, because the
  pool counts follow a change one advancing cycle later.
- The update slot is not a port, so the testbench takes it from
  ``req_ready``. With ``resp_ready`` held high, the advancing cycle in
  which ``req_ready`` is low is the slot, and the slot phase of a cycle is
  the number of cycles since the last slot (0 to 3). This assumes that
  ``req_ready`` is high in the other three advancing cycles even when no
  request waits, as it is in the RTL.
- The slots of a command are counted in advancing cycles from its acceptance,
  or from the previous completion if that is later, to its completion,
  divided by four. The budget is 2^(16-L) + 96 slots with 2^(16-L) taken as
  a fraction past /16.

Generator
---------

The generator is a class in the testbench with two xorshift64* streams, one
for commands and one for lookup keys, seeded from ``+SEED``. Lookups draw
from their own stream, so the command stream of a seed is the same with and
without lookup traffic. Nothing is read from files, and full-size tables are
made at run time.

Route lengths follow the relative weights below, shaped like an IPv4 core
table:

.. list-table::
   :header-rows: 1

   * - Lengths
     - Weight
   * - /8 to /15
     - 69
   * - /16
     - 230
   * - /17 to /20
     - 1,100
   * - /21 to /23
     - 2,350
   * - /24
     - 5,500
   * - /25 to /32
     - 240

Routes longer than /16 fall in a fixed set of /16 regions (64 by default), so
trie nodes fill up as in a real table, and half of the long ones sit under a
live route of /16 to /24. The random and churn tests scale the long weights
up to reach the banks more often, and the random tests scale /8 to /15 up
tenfold to run more expansions. The update stream inserts new routes,
deletes and modifies live ones, and keeps the table near its target size. In
the random tests a few percent of the commands are refused on purpose:
duplicate inserts, deletes and modifies of absent routes, bad opcodes, family
1 and lengths above 32. Lookup keys fall inside a live route (60 percent),
inside one of the last eight routes changed (25 percent) or anywhere, and 3
percent are family 1.

Route clustering
~~~~~~~~~~~~~~~~

The number of trie nodes a table needs follows how its routes cluster more
than how many there are. A PL1 node is needed for every /16 that holds a
route of /17 or longer, and a PL2 node for every /20 that holds a route of
/21 or longer. The generator places routes as follows:

- /8 to /16 take a random prefix anywhere in 1.0.0.0 to 223.255.255.255 (a
  first byte of 0 or 224 and above becomes 10).
- /17 to /20 fall in one of R /16 regions, drawn at random from 1.0 to
  223.255 with replacement.
- Every region draw adds B /20 blocks, each drawn from the 16 blocks of its
  region with replacement, or all 16 when B is 16 or more. /21 to /32 fall in
  one of these blocks.
- Half of the routes past /24 then pick a random live route and move under
  it if it is /16 to /24.

The load test draws one region per 16 routes (``+REGIONS``) and B = 4 blocks
per region (``+BLOCKS``). Because regions and blocks are drawn with
replacement, the 32,768 region draws of a 524,288-route table give about
24,900 distinct /16 regions (the load test ends with 25,047 PL1 nodes), and
the distinct /20 blocks depend on B as below (expected values from the draw
counts).

.. list-table::
   :header-rows: 1

   * - Blocks per region
     - Distinct /20 blocks
     - Routes of /21 to /32 per block
   * - 2
     - 61,300
     - 7.3
   * - 4
     - 111,800
     - 4.0
   * - 8
     - 188,700
     - 2.4
   * - 16
     - 398,900
     - 1.1

The length weights listed above give these shares, and these counts in
a table of 524,288 routes: /8 to /15 0.7 percent (3,800), /16 2.4 percent
(12,700), /17 to /20 11.6 percent (60,800), /21 to /23 24.8 percent
(129,800), /24 58.0 percent (303,900) and /25 to /32 2.5 percent (13,300).
The mean prefix length is 22.8.

We looked for published counts of the distinct /16 and /20 blocks that hold
routes in global IPv4 tables of 500K to 1M routes and found none in the
sources we could search. The Weekly Routing Table Report (section Analysis
Summary) gives table size, prefixes after maximum aggregation and the address
space announced, not block counts. The nearest figures are in the AS65000 BGP
Routing Table Analysis Report (sections Table Size Metrics and Address Span
Metrics). In 2025 it shows about 1.0 million active entries spanning about
3.1 billion addresses (72 percent of the IPv4 space), with a mean prefix
length of 22.9. That span is the address space of about 47,300 /16s or
757,000 /20s. It is a lower bound on the /16s that some route covers, but it
does not tell how many /16s or /20s hold routes longer than themselves, which
is what the node counts follow. The generator comes close to that mean prefix
length, but B = 4 is an assumption of ours, not a measured property of real
tables, and RAM depths set from the load test carry that assumption.

Tests
-----

Every test has a fixed seed, stops at a cycle watchdog and fails with a
non-zero exit on the first fatal error or at its end if any check failed.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - What it checks
   * - case_default_route
     - full
     - empty table misses, then a /0 alone hits every key, is modified and
       deleted, with lookups running through each run
   * - case_same_path
     - full
     - /0, /16, /24 and /32 on one path, each hit by its own key, modified
       and removed in both orders, then a route at every stride boundary
   * - case_shadow_delete
     - full
     - a /12 expanded over a /8, deleted so the /8 answers again, the /8
       inserted around an existing /12, and deletes of the middle of three
       levels
   * - case_cover_24
     - full
     - a /24 under a /16 while a covering /8 and /0 are inserted, modified
       and deleted, and a /24 and /28 with no /16 under a covering /8
   * - case_long_prefixes
     - full
     - every length from /25 to /32 under one /24, modified and removed from
       the middle, two routes on one hash position, long routes under /17 to
       /23 and under dummy nodes
   * - case_statuses
     - full
     - ok, already present, not found and bad command for short, trie and
       bank routes, and bad commands that leave the table alone
   * - case_block_reuse
     - full
     - inserts and deletes that free child arrays and buckets while lookups
       run through every command, so a block reused too early shows
   * - reset
     - full
     - reset in the middle of a /8 run with lookups in flight, a lookup and a
       command waiting through reset and taken in the first ready cycle, the
       old short routes gone, reinsert and delete of the same routes and a
       /0, reset inside the sweep, and reset under traffic
   * - reset_random
     - full
     - four resets at random points of a generated load with commands and
       lookups in flight, each followed by a lookup of every route sent
       before it, checked against the table left after reset
   * - random
     - full
     - 3,000 generated routes loaded and 3,000 mixed commands, lookups at 90
       percent valid with the ready rates changed every thousand cycles, the
       bank counts compared with the model after every 500 commands, then
       every live route looked up once
   * - latency
     - full
     - latency under random backpressure from 0 to 100 percent ready while
       commands run, then in cycles with ``resp_ready`` high
   * - throughput
     - full
     - accepted lookups in 16,000 cycles at full input rate with
       ``resp_ready`` high while commands run
   * - slots
     - full
     - slots per command over 2,000 generated inserts and 2,000 mixed
       commands with lookups at full rate
   * - completion_phases
     - full
     - an insert of 10.0.0.0/29, /20 or /24 into an empty table, the last
       write of each being the root publish, started at each of the four
       slot phases with ``resp_ready`` high. 10.0.0.1 is presented in the
       cycle after the completion and must hit the new route. The /29 and
       /20 are repeated with ``cpl_ready`` held low for one to four cycles,
       so the completion is taken at every slot phase.
   * - reuse_phases
     - full
     - 10.1.0.0/20 as the only route under 10.1.0.0/16, deleted, and
       10.1.0.0/24 inserted straight after, with the delete started at each
       slot phase and 10.1.0.1 presented in every accepting cycle. The
       answers must go from the /20 to a miss to the /24 and never back.
       Lookups read the root entry in the cycles just before and just after
       each publish lands, for both commands.
   * - slot_table
     - full
     - every row of the worst-case slot table (Pollucite-LPM architecture,
       section Command fence), each command measured alone with lookups at
       full rate
   * - updates_full_rate
     - full
     - 1,000 generated routes, then 40,000 cycles of the mixed update stream
       with a command always waiting and lookups at full rate with
       ``resp_ready`` high
   * - drain_empty
     - full
     - about 420 random routes of every length from /0 to /32, the long ones
       half under eight shared /24 positions and half spread over 10.0.0.0/8,
       inserted and then deleted in another order with lookups running. Once
       the table is quiet again ``pool_words_used`` must equal its value after
       the first command (1, 31 and 63, the reserve blocks) and every
       ``bank_entries`` and ``stash_used`` must be zero, so a node, bucket or
       hash count that is never released shows up here
   * - stash
     - small
     - 24 /32, /29 and /28 routes that share one bucket pair: the first eight
       fill the pair, the next 16 fill the stash one by one, the 25th gets
       bank full, every route answers, modify and delete work with a full
       stash and ``stash_used`` returns to zero
   * - nospace
     - small
     - /18, /19 and /20 routes in one /16 after another until an insert gets
       no space, every earlier route still answers, deletes at the full RAMs
       all return ok, and the same commands without lookups give the same
       statuses
   * - churn
     - small
     - 3,000 mixed commands near the capacity of the small build, once with
       lookups and backpressure and once without, with the same statuses both
       times
   * - bank_fill
     - small
     - distinct random /28 routes in one /20 until the /28 bank reports bank
       full or 29 of its 32 bucket places are taken. With four buckets per
       sub-table the bank has to move entries between buckets well before
       that point. Every route is looked up, every
       second one is deleted and all are looked up again, and the bank must
       count zero after the rest are deleted
   * - block_fill
     - full
     - for every length L from /25 to /32, the 4,096 /L routes under one
       /(L-12) block in random order, one command at a time with lookups
       running, until the /L bank first answers bank full. The bank must hold
       3,277 routes (80 percent of its 4,096 places, buckets and stash
       counted) before it answers bank full, with at most 8 of them in the
       stash when it reaches 3,277. The block is a route too, so every route
       of the block is then looked up and a refused one answers with the
       block
   * - sink_waits
     - full
     - a response sink that raises ``resp_ready`` only 0 to 3 cycles after it
       sees ``resp_valid`` and drops it after the transfer, from reset on: the
       sweep must end, then 1,000 generated routes and 1,000 mixed commands
       with lookups, every response checked and the latency fixed
   * - freeze_sweep
     - full
     - lookups at full rate, with ``resp_ready`` pulled low for 1, 2, 3 and
       5 cycles starting at every offset from acceptance to the pipeline
       depth of a chosen lookup, and runs of single-cycle freezes on
       consecutive cycles. Every answer against the model and every latency
       checked
   * - publish_freeze
     - full
     - modifies, deletes and inserts of one /24, one /28 and one /12 while
       lookups of exactly those keys run at full rate under random
       backpressure. Every answer must be the table before or after the
       command in flight, and the test counts the frozen lookups that were
       in flight while a command completed
   * - traffic_independence
     - small
     - one command stream that fills PL2 with 2-node and 1-node arrays until
       no space, tries 12 times to reach the shape "only free block is a
       buddy pair, a delete has just freed one node, then inserts needing one
       and two nodes", then churns 1,200 commands. It runs three times with a
       reset between: without lookups, one command at a time with lookups and
       varied backpressure, and queued with lookups. Every status must match
       the first run and the model
   * - merge_budget
     - full
     - the four 60-entry rows of the slot table, each right after a delete
       that frees a one-word bucket at a fresh 32-word chunk, so the freed
       block merges five times before the measured command allocates. Each
       command must take at most 96 slots

The ``load`` test is not part of ``make test`` because it runs for more than
half an hour. It loads a generated table of ``+TABLE`` routes (512K by
default) with lookups at full rate, looks up every route once and fails if
any insert is refused. It then deletes a tenth of the routes, picked at
random, inserts them again in another order and looks each one up, and fails
if any of these commands is refused. The occupancy ports are reported after
the load and again after the churn. The routes fall in ``+REGIONS`` /16
regions (one per 16 routes by default), and the routes past /20 of a region
in ``+BLOCKS`` /20 blocks of it (4 by default), as described under Route
clustering. The test also prints the first eight refused commands with their
number (counted from 1 at the start of the load) and status, the pool figures
at the first refusal, and the high water of every bank and stash, sampled in
every cycle of the load and of the churn.

Measurements
------------

The measured tests print lines that start with ``MEASURE``, and the make
recipe repeats them. Every directed case and the slots test also print the
largest slot count per prefix length and fail past the budget. The figures
below come from the full build in ``make test``, except the load figures,
which come from ``make test-load``.

.. list-table::
   :header-rows: 1

   * - Target
     - How it is measured
     - Measured
   * - fixed latency
     - minimum and maximum counted cycles over every response of the latency
       test, under random backpressure
     - 20 and 20 (19 cycles with ``resp_ready`` high)
   * - lookup rate
     - accepted lookups divided by cycles over 16,000 cycles at full input
       rate with commands running
     - 0.75 per cycle (318.75 Mlookups/s at 425 MHz)
   * - slots per command
     - largest slot count per prefix length over the slots test and the
       directed cases, against 2^(16-L) + 96
     - 65,541.5 at /0 (budget 65,632), 262.50 at /8 (352), 7.75 at /16 (97),
       41.75 at /24 (96), 44.00 at /25 (96), all within budget
   * - update rate
     - commands divided by cycles over the slots test, at 425 MHz
     - 6.46 million per second
   * - updates at full lookup rate
     - accepted lookups per advancing cycle and completed commands per
       cycle over the 40,000-cycle window of updates_full_rate
     - 0.75 lookups per cycle, 67.0 cycles per command (6.34 million
       updates per second)
   * - sweep
     - advancing cycles from reset release to ``init_busy`` low
     - 65,539 in the reset test (65,537 to 65,539 on the RTL before the
       reset copies)
   * - full-size load, 4 blocks per region
     - refused commands while the load test sends 524,288 generated routes
       and then deletes and inserts again 52,428 of them
     - none of the 524,288 inserts and 104,856 churn commands refused. High
       water PL1 81.5 percent, PL2 82.8 percent, result RAM 82.9 percent
       (239,264 words), fullest bank 59.4 percent, no stash entry used
   * - full-size load, 8 blocks per region
     - the same with ``+BLOCKS=8``
     - first refusal at route 233,114 (no space, PL2 full), 462,265 of the
       524,288 routes accepted

RAM depths
~~~~~~~~~~

We size the RAMs from the high water of the load test with 4 blocks per
region (seed 1), run on RAMs larger than the load needs (65,536 PL1 nodes,
180,224 PL2 nodes, 307,200 result words). A node or result RAM gets 20
percent above its high water, rounded up to whole rows of 2,048 words (one
macro deep). A bank gets the smallest power-of-two bucket count per
sub-table that keeps its fullest bank at or below 80 percent of its places,
with at most 8 stash entries in use at full load.

.. list-table::
   :header-rows: 1

   * - RAM
     - High water
     - Plus 20 percent
     - Depth
   * - PL1 nodes
     - 25,047
     - 30,057
     - 30,720 (15 rows)
   * - PL2 nodes
     - 130,560 (after the churn)
     - 156,672
     - 157,696 (77 rows)
   * - result words, three next hops per word
     - 239,392
     - 287,271
     - 288,768 (141 rows)
   * - long banks
     - 2,431 entries in the /31 bank, no stash entry
     - 2,918
     - 512 buckets per sub-table (4,096 places)

With 512 buckets the fullest bank is at 59 percent, and at 71 percent with
20 percent more routes. With two next hops per result word the same load
reaches 344,160 result words, which would need 413,696 (202 rows).

The other clusterings were loaded on the larger RAMs with two next hops per
result word. With 2 blocks per region no insert is refused. With 8 blocks the
first refusal is no space at route 285,180, with PL2 full, and with 16 blocks
no space from route 194,910. PL2 also runs out first with 8 blocks at the
final depths, so it is the RAM that a looser clustering fills first. The load figures at the
final depths are in the table above. These depths hold a 512K table only if
real tables cluster at least as tightly as 4 blocks per region, which, as
said under Route clustering, no published figure we found confirms.

Worst-case slots
~~~~~~~~~~~~~~~~

The slot_table test builds the state of each row of the slot table in
section Command fence of the architecture document and measures that one
command. Three /16 regions are
set up first, with lookups into all of them running at full rate:

- 10.20.0.0/16 gets one PL1 node with all 30 internal prefixes of /17 to /20
  and long routes on 29 of its 30 hash positions, one route per position (a
  /32 below each /17 position, a /31 below each /18 position and so on down
  to a /29 below each /20 position). Its bucket holds 59 entries.
- 10.21.0.0/16 gets 15 PL2 children below one PL1 node, one /24 in each.
- 10.22.0.0/16 and 10.23.0.0/16 stay empty.

The rows then run in the order below, each one leaving the state for the
next. For example the long insert with the hash bit clear adds
10.20.224.8/29 and brings the bucket to 60 entries, and the trie delete
that follows takes it back to 59 by removing 10.20.240.0/20.

.. list-table::
   :header-rows: 1

   * - Command
     - Route
     - Slot table (slots)
     - Measured (slots)
   * - long insert, hash bit clear, 60th entry of the node
     - 10.20.224.8/29
     - 53
     - 49.50
   * - trie delete, 60 to 59 entries
     - 10.20.240.0/20
     - 53
     - 49.50
   * - trie insert, 59 to 60 entries
     - 10.20.240.0/20
     - 53
     - 49.50
   * - long delete, last prefix under its position, node with 60 entries
     - 10.20.224.8/29
     - 62
     - 58.00
   * - long insert, hash bit set
     - 10.20.0.24/29
     - 31
     - 14.50
   * - 16-child array copy, insert
     - 10.21.240.0/24
     - 46
     - 41.00
   * - 16-child array copy, delete
     - 10.21.240.0/24
     - 45
     - 40.25
   * - long insert creating a PL2 dummy child in a 15-node array
     - 10.21.240.128/25
     - 47
     - 41.75
   * - long delete emptying a child of a 16-node array
     - 10.21.240.128/25
     - 52
     - 48.00
   * - long insert creating PL1 and PL2 dummy nodes
     - 10.22.1.128/25
     - 34
     - 11.75
   * - long delete cascading to the root entry
     - 10.22.1.128/25
     - 22
     - 20.00
   * - trie insert cascading to the root entry
     - 10.23.0.0/20
     - 16
     - 10.00
   * - trie delete cascading to the root entry
     - 10.23.0.0/20
     - 14
     - 9.00

Every row is within its budget of 2^(16-L) + 96 slots, and the test fails
past it. The slot table figures were counted with a bank place of 20 slots,
while a place without cuckoo moves takes 3, so the long inserts here come in
well below them. With at most 17 routes in a bank of 4,096 places, a cuckoo
move is unlikely in any row.

Running
-------

``make test`` builds both configurations under build/test, runs every test
and prints a closing line with the counts of passed and failed tests.
``make test-<name>`` runs one test and fails if it fails, for example ``make
test-case_cover_24``. Each run leaves build/test/<name>.log. Adding
``+TRACE`` to a run of the binary prints every command and completion with
its cycle, which is usually enough to cut a failure down to a short case.

A test that fails because of a design bug stays in the suite and gets a line
in dv/known_failures.txt with the test name and the reason. ``make test``
reports those tests as known failures and does not fail on them. A listed test
that passes again fails the run until its line is removed.

Directed cases
--------------

A directed case is a text file in dv/tests/cases with one step per line.
Every command and lookup line states the expected result, which is checked
against the model before the design answers, so a case checks the model as
well as the design.

.. list-table::
   :header-rows: 1

   * - Step
     - Meaning
   * - ``insert 10.1.2.0/24 7 ok``
     - insert with next hop 7, expecting the status (ok, exists, notfound,
       nospace, bankfull or bad)
   * - ``modify 10.1.2.0/24 8 ok``
     - modify the next hop
   * - ``delete 10.1.2.0/24 ok``
     - delete
   * - ``raw 1 1 24 10.1.2.0 5 bad``
     - any opcode, family and length, then the prefix, next hop and status
   * - ``lookup 10.1.2.9 /24 7``
     - expect a hit with length and next hop, or ``miss``
   * - ``lookup6 10.1.2.9 miss``
     - the same lookup with family 1
   * - ``stream 10.1.2.9 10.2.0.1``
     - keep looking up these keys until ``stream off``
   * - ``backpressure 70``
     - percentage of cycles with ``resp_ready`` high
   * - ``idle 100``
     - wait this many cycles

Commands wait for their completion before the next line is read. Lookup
lines without a stream wait for earlier lookups to drain before a command,
so each one sees the table of the lines above it.

Not covered
-----------

Line and branch coverage of the RTL and the cover points of the test plan
are measured with ``make coverage`` over every top-level test of both
variants, as Pollucite-LPM code coverage describes. The line and branch
points that no test reaches are listed by cause in its section Gaps.

Four cover points are hit by no top-level test: insert no space of IPv6
/17 to /32, /33 to /48, /49 to /64 and /65 to /128. Each needs a dual-stack
pool to run out, and the dual-stack testbench is built only at the full
plm_ds depths. They are listed with their reasons in
dv/cover/known_unhit.txt and in section Cover points below.

The full-size loads run only through ``make test-load`` and ``make
test-ds-load``, and the dual-stack load has been run at one eighth of full
size only. Each of the four units that exist only in plm_ds has mutant
rows, all run on unit testbenches: plm_update_root on ``unit_root``,
plm_hash_probe_v6 on ``unit_probe_v6``, plm_trie_part2 on ``unit_part2``
and plm_alloc_mux on ``unit_alloc_mux``. plm_trie_part2 and plm_alloc_mux
have one row each.

Unit testbenches
----------------

Eight units also have a testbench of their own, each with its own reference
and fixed seeds, run by ``make test``.

.. list-table::
   :header-rows: 1

   * - Target
     - Unit
     - What it checks
   * - ``unit_allocator``
     - plm_allocator (three and nine pools) and plm_alloc_mux
     - allocations, frees through hold-back, splits, merges and reserves
       against a model of the buddy pools, with random retirement; refused
       requests for missing pools and classes; two random requesters through
       the mux
   * - ``unit_csr``
     - plm_csr
     - every register and AXI4-Lite corner of the interface document
   * - ``unit_bank``
     - plm_update_bank with plm_hash_probe, and the link, root and IPv6
       groups of plm_update_bank alone (tb_bank_wide)
     - random place, find, remove and modify under random freeze, every
       lookup against the table before or after the operation in flight, and
       in every cycle that each stored key is in one of its two buckets or
       the stash; each run must reach a minimum of cuckoo moves, stash places
       and bank full answers
   * - ``unit_expand``
     - plm_update_expand with plm_segment
     - random /0 to /16 commands and lookups, the whole segment and the
       private copy compared after every command
   * - ``unit_ram``
     - plm_ram built with ``PLM_MACROS``
     - the tiled macro form (four shapes, one row to four, widths that are
       not multiples of 39) against a memory model: read data in the next
       cycle, held through idle cycles and writes, row switches every cycle
   * - ``unit_part2``
     - plm_segment, plm_trie_walker and plm_trie_part2 in their dual-stack
       form
     - random trees of both parts written through the slot ports, lookups
       with random freezes; segment candidate, every bank gate in its stage,
       the part-two match and the trie candidate against the testbench's
       own walk of the nodes it wrote
   * - ``unit_probe_v6``
     - plm_hash_probe_v6
     - root, link and IPv6 bank entries (buckets and stash) written through
       the slot ports while lookups run; the part-two root output and the
       candidate against a reference built from what was written
   * - ``unit_root``
     - plm_update_root with behavioural banks, and with the real root and
       link groups of plm_update_bank
     - random root and link operations against a model: statuses, the order
       of visible writes and link count writes, the bank, QL1 node, link
       count and allocator contents after every operation, and in every
       cycle that each route is reachable. Every QL1 node is handed out with
       stale node and count words, which creation must overwrite

plm_v4 top-level tests
----------------------
The plm_v4 tests drive the top the way software and the line card would: lookups
go straight to the lookup port, and every route command goes through the
AXI4-Lite register block. The lookup driver, the lookup monitor, the scoreboard
and the reference model are the ones of the plm_core testbench, so a response
is judged exactly as it is there. Only the command side is new.

The plm_v4 bench is built with ``PLM_MACROS``, so every RAM above 4,096 bits
is tiled from the fakeram7_2048x39 model (rtl/models) at the full plm_v4
depths, with its row groups, request registers and re-reads in frozen
cycles, as synthesis builds it. The plm_core and dual-stack benches build
their RAMs as flops.

Testbench
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - dv/tb/plm_v4_tb_top.sv
     - clock, reset, plm_v4, the lookup driver and monitor, the command BFM,
       background lookups and the reset and interrupt checks
   * - dv/tb/plm_v4_tb_tests.svh
     - common steps and the three tests
   * - dv/tb/plm_axi_master.sv
     - AXI4-Lite master with one queue per direction
   * - dv/tb/plm_axi_cmd_bfm.sv
     - route commands through the staging, push and pop registers

The AXI master takes writes and reads into two queues and runs the write and
read channels independently, as the slave allows. Every write carries its own
gaps: an address gap and a data gap count the cycles each channel waits after
the transfer starts, so address and data can come together, address first,
data first, or both late. A queued transfer starts in the cycle after the
previous response, which gives back-to-back traffic, or as soon as the slave
has taken the previous one when a test asks for it. ``BREADY`` and ``RREADY``
follow set percentages. A test can also have every valid fall at the next
edge, and the lookup driver can do the same with ``req_valid``, so that both
are low from the first cycle of reset as AXI requires of a master. The master
also checks the slave: no ready or response valid while ``rst_n`` is low, no
write response before both beats of the write and not in their cycle, and no
read data before the address.

The command BFM instantiates the master, so the tests reach raw registers
through ``u_commands.u_master``. A command is staged by writing only the
staging registers that differ from the last staged value, then pushed. A push
answered with SLVERR is retried. If nothing pops in the background, the BFM
pops one completion before the retry, because a full completion FIFO stalls
the core and the command FIFO would never drain. Completions are collected by
reading CPL_POP, either from a background process with a random gap or when a
test asks for it.

The top has no ``req_family`` input, so every request is family 0, and the
tests build only the full-size design. The top takes a SMALL parameter like the
plm_core testbench, but none of these tests needs it.

Versions at the top
~~~~~~~~~~~~~~~~~~~

The core handshakes are inside plm_v4, so the scoreboard counts a command as
accepted when its push write returns OKAY and counts a completion when a pop
returns it. A pop comes later than the completion at the core, which only
widens the allowed range of table versions and stays sound. A push returns
OKAY one or two cycles after the FIFO write, and the core cannot accept and
apply a command in that time, so the upper bound holds in practice. Note that
this is a reading, not a rule of the interface document.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - v4_axi_random
     - 1500 generated routes loaded through AXI, then 1500 random inserts,
       deletes and modifies with 5 % refused commands, at most 16 commands
       outstanding, lookups at 90 % valid, random ``resp_ready`` and random
       ``BREADY`` and ``RREADY``
     - every response against the allowed versions, latency of 20 ready
       cycles for every request, every completion status and tag, no push
       refused, bank and pool registers against the model every 500
       commands, error counters and STATUS_SEEN at the end, every route of
       the model looked up once at the end
   * - v4_axi_corners
     - reset values in and after the sweep, writes with address and data
       together, split and gapped, byte strobes, address bits 1 and 0,
       writes to RO registers, reads of CMD_PUSH, back-to-back writes and
       reads, reads beside writes, twelve unmapped offsets, the insert of the
       register description, an empty pop, the CPL_AVAIL and PUSH_ERROR
       interrupts, pushes with no pop until both FIFOs are full, every
       status code that plm_core produces, long prefixes in every bank
     - register values and responses, pool words 1, 31 and 63 on an empty
       table, CPL_POP 0x80000042, a full push refused with SLVERR only once
       both FIFOs hold 16, STATUS, ERROR.PUSH_FULL and IRQ_STATUS sticky
       until cleared, the core stalled for 3000 cycles and every pushed
       command completing afterwards, error counters, bank registers against
       the model
   * - v4_reset
     - reset under lookup traffic and random updates, then reset 600 cycles
       into a /4 insert. Then two resets in which every valid falls in the
       first cycle of reset, one of two cycles with a write and a read taken,
       their responses held and a second write and read waiting, followed by
       a few route commands, and one with a lookup waiting while
       ``resp_ready`` is mostly low. Then short prefixes (/0 to /24) inserted
       and deleted on the fresh table, with the /0 and /8 inserted and deleted
       once more
     - the second write and read wait with ``AWREADY``, ``WREADY`` and
       ``ARREADY`` low, a write and two reads queued in reset are accepted in
       the second cycle with ``rst_n`` high, STATUS reads 0x5 there, CPL_POP
       reads 0 and every other register its reset value, no response comes for
       a transfer cut by reset, ``irq`` low from the cycle after reset is
       asserted, a /0 pushed in the sweep waits in the FIFO and completes ok,
       a lookup held from the first cycle is accepted at the first
       ``req_ready``, which comes 65,536 to 65,600 cycles after reset with
       ``resp_ready`` high, and every response and status afterwards
   * - v4_sink_waits
     - a response sink that raises ``resp_ready`` only after it sees
       ``resp_valid``, from reset, with 600 routes and 600 mixed commands
       through AXI
     - the sweep ends, every command completes, every response is right and
       the latency is fixed

The commands of v4_axi_random come from the generator with lengths past /24
weighted four times and lengths below /16 ten times, as in the plm_core
random test.

Running
~~~~~~~

``make test-v4`` builds the testbench under build/test_v4 (``DV4_BUILD``),
runs the four tests and fails if one of them fails and is not listed in
dv/known_failures.txt. Each test also has its own recipe of the same name
(``make v4_reset``). The build takes a few minutes, and every test runs in
under a minute.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We read the register description as follows where it leaves room.

- While ``rst_n`` is low, ``AWREADY``, ``WREADY``, ``ARREADY``, ``BVALID`` and
  ``RVALID`` are low in every cycle, including the first cycle of reset.
- A push can be refused while the completion FIFO still has room, simply
  because the core is slower than the bus. The full-FIFO check therefore
  waits until STATUS shows 16 commands and 16 completions before it counts the
  refusal.
- The interrupt check allows up to three cycles from the register write or
  completion that changes ``IRQ_STATUS & IRQ_ENABLE``.

Dual-stack tests
----------------

The dual-stack build has one testbench top, dv/tb/plm_ds_tb_top.sv, built
in two forms. The top form drives plm_ds, with lookups on the port and
every command through the AXI4-Lite register block, as the plm_v4 bench
does. The core form, built with ``PLM_DS_CORE`` defined, drives plm_core
with ``DUAL_STACK`` set on its command stream, so command acceptance and
completion are seen at the core and the occupancy ports are read
directly. Both forms use the full-size depths of plm_ds and the lookup
driver, lookup monitor, scoreboard and reference model of the plm_core
bench. The core form also uses the command BFM and monitor, whose bank
and pool counts are parameters.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - dv/tb/plm_ds_tb_top.sv
     - clock, reset, plm_ds or plm_core, drivers, monitors, background
       lookups of both families and the test selected by ``+TEST``
   * - dv/tb/plm_ds_tb_steps.svh
     - common steps of both forms: reset and sweep, commands, lookups,
       occupancy from the ports or the registers, bank counts against the
       model, generated loads and update streams
   * - dv/tb/plm_ds_tb_tests.svh
     - the tests of the core form
   * - dv/tb/plm_ds_tb_axi_tests.svh
     - the tests of the top form and the plm_ds register offsets

Reference model for IPv6
~~~~~~~~~~~~~~~~~~~~~~~~

The model keeps the IPv6 routes in a second map, from {length, masked
128-bit prefix} to next hop, next to the IPv4 map. An IPv6 lookup probes
all 129 lengths and takes the longest, and an IPv4 route never answers an
IPv6 key or the other way round. The history of commands is shared, so the
before-or-after rule of "Lookups while a command runs" is checked for both
families exactly as for IPv4. In the dual-stack model a command is a bad
command for an opcode other than 1 to 3 or a length above 32 (family 0) or
128 (family 1). An insert of a new prefix longer than /64 is link full when
its /32 already holds four other lengths above /64. Otherwise the status is
already present, not found or ok as for IPv4.

The model also counts, per /32, the routes longer than /32 and the routes
of each length above /64. At a quiet point the banks must hold:

.. list-table::
   :header-rows: 1

   * - Index
     - Expected ``bank_entries + stash_used``
   * - 0 to 7
     - live IPv4 routes of /25 to /32
   * - 8 to 23
     - live IPv6 routes of /49 to /64
   * - 24 (root hash)
     - /32s with at least one live route longer than /32
   * - 25 to 28 (link banks)
     - live routes whose length holds that slot of its /32

Generator for IPv6
~~~~~~~~~~~~~~~~~~

The IPv6 generator has its own two xorshift streams, so adding it changes
no IPv4 stream of a seed. A third stream picks the family of every command
and lookup (half and half unless a test says otherwise). Route lengths
follow the weights below, out of a total of 9,619. Every length not listed
has weight 0.

.. list-table::
   :header-rows: 1

   * - Lengths
     - Weights
     - Share of draws
   * - /12 to /28
     - 1 at /12 and /16, 2 at /19, /20, /22 and /24, 3 at /26 and /27, 10
       at /28
     - 0.3 percent
   * - /29 to /31
     - 120 at /29, 25 at /30 and /31
     - 1.8 percent
   * - /32
     - 1,300
     - 13.5 percent
   * - /33 to /39
     - 60 each, 250 at /36
     - 6.3 percent
   * - /40
     - 600
     - 6.2 percent
   * - /41 to /47
     - 40 at /41 and /43, 100 at /42, 800 at /44, 120 at /45, 250 at /46,
       350 at /47
     - 17.7 percent
   * - /48
     - 5,000
     - 52.0 percent
   * - /49 to /63
     - 4 each, 40 at /56
     - 1.0 percent
   * - /64
     - 60
     - 0.6 percent
   * - /65 to /128
     - 3 at /96, /112, /124 and /127, 5 at /126, 40 at /128
     - 0.6 percent

Routes cluster as follows:

- /12 and /16 take a random prefix in 2000::/3.
- /17 to /32 fall on one of R /32 regions, drawn with replacement. The
  first 16 bits of a region are 2001 in one draw of five, and otherwise a
  random /16 of one of the /12 blocks 2400, 2600, 2800, 2a00 and 2c00. The
  next 16 bits are random.
- Each region draw picks two random /40s under it and adds B /44 blocks,
  each a random /44 of one of the two /40s. Every route of /33 or longer
  falls in one of these blocks, so a route of /33 to /43 is the leading part
  of a block and a route of /45 or longer lies inside one.
- Half of the routes past /48 then pick a random live route and move under
  it if it is /33 to /64 and shorter than themselves.
- A draw that gives a live route again, or a fifth length above /64 under
  a /32 that holds four, is made again with a new length and prefix, up to
  64 times. After that the route becomes a random /48 in a random block.

A generated table therefore loads without link full. Its refused commands
are those of the IPv4 stream plus lengths above 128 and a fifth link length
under a /32 that holds four.

The redraws move routes between lengths, so the table is not exactly the
shares above. A /32 route can only be one of the R regions, and a /33 to
/40 route only the leading bits of one of the two /40s of a region, so these
lengths run short when R is small against the table and their draws go to
other lengths. ``ds_load`` takes R as one region per 8 routes
(``+V6_REGIONS``) and B = 4 (``+V6_BLOCKS``), so a 131,072-route table has
16,384 region draws and asks for about 17,700 /32 routes.

The specification asks for IPv6 tables bunched at /32 to /48 with few
prefixes past /64. "Overlapping Hash Trie: A Longest Prefix First Search
Scheme for IPv4/IPv6 Lookup" gives the shape in words only. Section III.B
says that the authors forecast the IPv6 prefix distribution from the
registries' address allocation and assignment policy and summarize it in
Table 2. The copy of the paper we read does not carry the figures of that
table, so we took no counts per length from it. Section IV.B states that
few entries lie between /65 and /128 and that every length from /33 to /64
holds prefixes, which is why part two is a trie of /33 to /48 with hash
banks for /49 to /64. The weights rest on that
and on the usual assignment sizes: /32 is the smallest registry allocation
to a provider, /48 the usual end-site assignment, /56 and /64 the smaller
ones, and /128 the host routes. The exact weights, R and B are our own
choices. No published count per length or of distinct /32s we found
confirms them, so any plm_ds depth set from ``ds_load`` carries these
assumptions, as the plm_v4 depths carry B = 4 (Route clustering).

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Form
     - What it checks
   * - ``v6_same_path``
     - core
     - an IPv4 /0 and /32 on the same leading bits answer only IPv4 keys.
       ::/0, 2001:db8::/32 and 2001:db8::1/128 are inserted and looked up
       with a key that leaves the path at every bit from 0 to 128, then
       deleted shortest first, longest first and middle first. Then a
       route at every boundary of the table (/16, /17, /20, /32, /33, /36,
       /40, /44, /48, /49, /52, /61, /64, /65, /96, /128) on one path,
       modified and deleted in random order with the path looked up after
       each command
   * - ``v6_link_keep``
     - core
     - a /48 and an /80 under 2001:db8::/32, the /48 deleted: the /80 still
       hits and the root entry stays. Three more lengths fill the link, a
       /72 is refused, the /80 is deleted and the /72 then takes its slot.
       After every route is deleted the banks count zero and
       ``pool_words_used`` is back at its empty-table value. Then modifies
       of absent routes answer not found (/0, /16 and /64 on the empty
       table, a /16 under a covering /8, a /64 beside another /64 of the
       same node position, and a /49), and an insert into a link bank is
       built so that its cuckoo walk makes four moves (section Cover
       points)
   * - ``v6_link_full``
     - core
     - four lengths above /64 under one /32 (two prefixes of /80), a fifth
       length refused with link full and the occupancy unchanged, an
       existing prefix still answers already present, another /32 is not
       affected, and the fifth length succeeds only after both /80s are
       deleted
   * - ``v6_ql1_worst``
     - core
     - a QL1 node with 30 next hops and 30 hash counts (60 entries, 20
       result words) and four link lengths under its /32, whose counts are
       not in the bucket. The rows that take the bucket between 59 and 60
       entries are measured alone and right after a delete that frees a
       one-word result bucket at a fresh 32-word chunk, so the freed block
       merges five times first, and so are a link delete and a link insert
       beside the 60-entry bucket. Every row must take at most 96 slots
   * - ``v6_merge_budget``
     - core
     - the worst IPv6 insert of the dual-stack review. A /32 gets a QL1
       node with 30 next hops and 29 hash counts, with /36 position 14
       left without a hash bit. More /61 routes below its other /36
       positions fill 8 buckets in each sub-table of the /61 bank, picked
       so that no other route can use them, until one of the 64 places is
       left or a route goes to the stash. A /61 below position 14 with
       both buckets in that set then brings the node to 60 entries. It is
       measured alone and right after the delete of the only /49 of
       another /32. That /49 is inserted when its QL4 bucket and its QL2,
       QL3 and QL4 nodes each start a fresh chunk of their pool, which the
       test reaches with filler routes and checks on the high-water
       pointers, so every block the delete frees has free buddies up to
       the largest class. In one row an /80 keeps the root entry of that
       /32, and in the other the delete releases it with its QL1 node.
       Every row must take at most 96 slots
   * - ``v6_mixed``
     - core
     - 800 IPv4 and 800 IPv6 routes, then 1,600 mixed commands with 5
       percent refused, lookups of both families at 90 percent valid into a
       sink that raises ``resp_ready`` only after it sees ``resp_valid``,
       from reset. Banks against the model every 400 commands and every
       live route looked up at the end
   * - ``v6_root_full``
     - core
     - 24 /32s whose root entries fall into one pair of root buckets, each
       with a /48, so that the eight bucket places and the 16 stash
       entries are taken. A /48, a /56 and a /96 under three more such /32s
       are refused with bank full and change no occupancy. Deletes and a
       modify of absent /56, /72 and /96 routes under a listed /32 answer
       not found, and once a /32 in the stash is deleted the /96 takes its
       place.
       The /32s are found by elimination over the H3 rows of the root
       hash, whose bucket is read as the low 12 bits of
       ``plm_pkg::bank_hash`` for the root group
   * - ``ds_block_fill``
     - core
     - every prefix of one length under a prefix 11 bits shorter (2,048
       routes) inserted in random order, one at a time with lookups inside
       the block, until the first bank full: IPv6 /55 under one /44, IPv6
       /63 under one /52, and /78 under one /67 whose /32 already holds a
       /70 and a /74, so that the /78 routes take link slot 2. The bank
       must hold 80 percent of its 2,048 bucket places (1,639 entries,
       stash included) before it answers bank full, and at most 8 of them
       in the stash when it first gets there. The model undoes a refused
       insert, and the bank counts are checked after each fill
   * - ``ds_latency``
     - core
     - IPv4 keys alone, IPv6 keys alone and both mixed, each under random
       backpressure and with ``resp_ready`` held high, while commands run.
       Every response takes 32 counted cycles, and 31 cycles with
       ``resp_ready`` high
   * - ``ds_freeze_sweep``, ``ds_publish_freeze``
     - core
     - as ``freeze_sweep`` and ``publish_freeze`` of plm_core, with IPv4
       and IPv6 keys, and a /40, a /56 and an /80 rewritten in the publish
       test
   * - ``ds_full_rate``
     - core
     - 1,000 routes of each family, then 40,000 cycles with a command
       always waiting and lookups of both families at full rate. Exactly
       three lookups are accepted in every four advancing cycles
   * - ``ds_axi``
     - top
     - the corners of v4_axi_corners on the plm_ds map: reset values, ID,
       address and data together, split and gapped, byte strobes on the
       IPv6 prefix words, writes to read-only occupancy registers, back to
       back and side by side transfers, unmapped offsets next to the ends
       of the new register blocks, an IPv6 insert staged by hand, empty
       pops, the interrupts, both FIFOs full of IPv6 commands, every status
       code including link full and its counter, and the occupancy
       registers of all 29 banks and 9 pools against the model, with the
       plm_v4 offsets reading the same counts
   * - ``ds_reset``
     - top
     - reset under traffic of both families, reset in the middle of an IPv6
       2000::/3 insert, and the two resets of v4_reset in which every valid
       falls in the first cycle of reset (responses held with a second write
       and read waiting, and a lookup waiting). After each reset a write, two
       reads and an IPv6 lookup waiting through reset, the write and reads
       taken in the second cycle with ``rst_n`` high, every other register at
       its reset value and the lookup at the first ``req_ready``, an IPv6
       2400::/8 pushed in the sweep, the sweep length from the first
       ``req_ready``, then IPv6 prefixes of /0 to /48 and IPv4 /8 and /12
       inserted and deleted on the fresh table, with every route looked up
       after each command
   * - ``ds_axi_random``
     - top
     - 600 routes of each family and 1,200 mixed commands through AXI with
       at most 16 outstanding, random backpressure and bus ready rates,
       banks against the registers every 400 commands, error counters at
       the end

``ds_load`` runs in the core form outside CI. It builds 524,288 IPv4 and
131,072 IPv6 routes from the generator (one IPv4 region per 16 routes with
4 blocks, one IPv6 region per 8 routes with 4 blocks), shuffles them into
one list and sends them with lookups of both families at full rate. No
command may be refused. It then looks up every route, reports every pool
against its depth and the high water of every bank and stash (sampled in
every cycle), deletes a tenth of the IPv6 routes and inserts them again in
another order, and reports again. A progress line is flushed to the log
every 16,384 commands.

``make test-ds-load`` builds the core form a second time under
build/ds_load (``DSL_BUILD``) with the C++ compiled at -O2 instead of
Verilator's default -Os, and runs ``ds_load`` there with seed 48. The
testbench, the assertions and the random initial state are those of the
core form, so the load checks every response against the reference model
and every status as the other tests do. ``DSL_PLUSARGS`` passes extra
arguments, for example ``DSL_PLUSARGS="+TABLE=16384 +V6_TABLE=4096"`` for a
run at one thirty-second of full size.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Latency is checked as exactly 32 counted cycles for both families, the
  value of the Dual-stack core section.
- The sweep of the core form must end after 131,072 to 131,136 advancing
  cycles, and in the top form the first ``req_ready`` must come that many
  cycles after reset with ``resp_ready`` high.
- The root hash count is read as one entry for every /32 that has a live
  route longer than /32, at quiet points. The architecture keeps a root
  entry while its QL1 node has any bit or link count, which comes to the
  same set.
- A link length takes the first free slot of its /32, searched from the
  start slot the architecture gives, and frees it with its last route, so
  the link banks are checked one by one. The interface only fixes their
  sum, which is checked as well.
- ``v6_ql1_worst`` and ``v6_merge_budget`` count slots as the plm_core
  slot tests do, from the command's acceptance at the core, or the
  previous completion if later, to its completion, in advancing cycles
  divided by four.
- The bucket of an IPv6 long route in sub-table s is the low 8 bits of
  ``plm_pkg::bank_hash`` for the IPv6 group, taken over the first 64
  address bits with the bits past the length cleared.
  ``v6_merge_budget`` picks its /61 routes that way.
- A pool takes fresh memory only when no free block of any size is left,
  so right after its high-water pointer rises, the rest of that chunk is
  all that is free. ``v6_merge_budget`` counts allocations from there to
  place a block at the start of the next chunk.

Measurements
~~~~~~~~~~~~

The figures below come from ``make test`` (core and top forms, with the
seeds of the make fragments), except the two load rows, which come from
``make test-ds-load`` with the arguments shown.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Measured
   * - fixed latency
     - ``ds_latency``
     - 32 counted cycles for every response of both families, alone and
       mixed, under random backpressure, and 31 cycles with ``resp_ready``
       held high
   * - sweep
     - every core-form test
     - 131,075 advancing cycles
   * - lookup rate with updates
     - ``ds_full_rate``
     - 30,000 lookups in 40,000 advancing cycles (0.75 per cycle), 563
       commands in the window (71.0 cycles each, 5.98 million updates per
       second at 425 MHz)
   * - QL1 bucket rows
     - ``v6_ql1_worst``
     - alone: long insert to 60 entries 51.50 slots, trie delete and
       insert 51.50, long delete 59.75. After a merging delete: 54.50,
       53.50, 53.50 and 59.75, and the link delete and insert 17.25 and
       14.00. All within 96
   * - worst IPv6 insert of the review
     - ``v6_merge_budget``
     - the loaded /61 set took 60 routes, 59 in its 64 places and one in
       the stash. The /61 that brings the QL1 node to 60 entries takes
       51.75 slots alone, 52.00 after the /49 delete that keeps its root
       entry and 52.50 after the one that releases it, all within 96. It
       goes into a bucket in all three rows. Both /49s took a fresh chunk
       in all four pools
   * - mixed traffic
     - ``v6_mixed``
     - 808 IPv4 and 799 IPv6 routes live at the end, 3,200 commands (10
       already present, 35 not found, 33 bad), 172,683 lookups checked,
       32 counted cycles for every response behind a sink that waits for
       valid
   * - load at one eighth of full size
     - ``ds_load`` with ``+TABLE=65536 +V6_TABLE=16384``
     - all 81,920 inserts and 3,276 churn commands ok in 5.0 million
       cycles. High water PL1 8.6, PL2 10.1, result 10.4, PL3 9.8, PL4
       4.8, QL1 6.2, QL2 7.7, QL3 5.5 and QL4 6.6 percent of depth
   * - full-size load
     - ``make test-ds-load``, on the RTL before the RAM read pipeline, which
       changed no capacity
     - all 524,288 IPv4 and 131,072 IPv6 inserts ok (no space, bank full
       and link full 0) in 40.2 million cycles. High water PL1 53.3, PL2
       75.6, result 76.5, PL3 66.3, PL4 37.4, QL1 49.7, QL2 61.8, QL3 43.3
       and QL4 52.1 percent of depth. Largest banks: IPv4 /30 2,435
       entries, IPv6 /64 857, root hash 16,283, link bank 2 259, every
       stash empty. Then 13,107 IPv6 routes deleted and inserted again, all
       26,214 ok, with the same high water. 681,574 commands and 32.0
       million lookups checked in 42.9 million cycles, 10,872 seconds of
       CPU. The plm_ds depths are set from these figures (below)
   * - full-size load at the final depths
     - ``make test-ds-load``
     - not completed. The run on the current hash rows was stopped after
       524,288 of its 681,574 commands (every IPv4 route, no IPv6 route
       yet), 34.4 million cycles, with no error reported up to then
   * - run time of the load
     - ``ds_load`` with ``+TABLE=16384 +V6_TABLE=4096`` (one thirty-second
       of full size), on the load build and on the core-form build
     - all 20,480 inserts and 818 churn commands ok, 1.44 million cycles
       and 978,835 lookups checked. 290 seconds of CPU at -O2 and 432
       seconds at -Os

plm_ds RAM depths
~~~~~~~~~~~~~~~~~

The plm_ds node and result RAMs follow the rule of plm_v4 (section RAM
depths): 20 percent above the high water of the full-size load, rounded up
to whole rows of 2,048 words. The load ran on the earlier planning depths,
and the words in use below are worked out from its high water in percent,
given to a tenth of a percent.

.. list-table::
   :header-rows: 1

   * - RAM
     - Load depth
     - High water
     - Plus 20 percent
     - Depth
   * - PL1 nodes
     - 47,104
     - 53.3% (25,106)
     - 30,127
     - 30,720 (15 rows)
   * - PL2 nodes
     - 174,080
     - 75.6% (131,604)
     - 157,925
     - 159,744 (78 rows)
   * - result words
     - 419,840
     - 76.5% (321,178)
     - 385,414
     - 387,072 (189 rows)
   * - PL3 nodes
     - 16,384
     - 66.3% (10,863)
     - 13,036
     - 14,336 (7 rows)
   * - PL4 nodes
     - 32,768
     - 37.4% (12,255)
     - 14,706
     - 16,384 (8 rows)
   * - QL1 nodes
     - 32,768
     - 49.7% (16,286)
     - 19,543
     - 20,480 (10 rows)
   * - QL2 nodes
     - 49,152
     - 61.8% (30,376)
     - 36,451
     - 36,864 (18 rows)
   * - QL3 nodes
     - 65,536
     - 43.3% (28,377)
     - 34,052
     - 34,816 (17 rows)
   * - QL4 nodes
     - 98,304
     - 52.1% (51,216)
     - 61,459
     - 63,488 (31 rows)

The banks follow the plm_v4 rule of at most 80 percent of the places in the
fullest bank. The fullest IPv6 bank held 857 entries, more than 80 percent
of the 1,024 places of 128 buckets, so the IPv6 banks keep 256 buckets per
sub-table. The root hash held 16,283 entries, nearly all of the 16,384
places of 2,048 buckets, so it keeps 4,096. The fullest link bank held 259,
which 64 buckets would take, but a link sub-table of 256 buckets already
fills only an eighth of the depth of its 17 macros, so fewer buckets would
save no macro and the link banks keep 256.

A pool takes fresh memory at its high-water pointer only when no free block
is left, so its high water depends on the order of allocations and frees and
not on its depth, as long as it does not run out. The same load on the final
depths is therefore expected to stay within them. The rerun
at the final depths in the table above was stopped before its end.

Running
~~~~~~~

``make test-ds`` builds the top form under build/test_ds/top (``DS_BUILD``)
and runs its tests, ``make test-ds-core`` builds the core form under
build/test_ds/core and runs its tests, and each test also has a target of
its own name. ``make test-ds-load`` runs the full load on its own build. A
test that fails on a design bug stays in the suite with a line in
dv/known_failures.txt, read as for the other tests. The core form takes
about 11 minutes of CPU to build with its C++ at -O1, 1.5 minutes of it in
Verilator (``make test-ds-core``). Its longest run is ``v6_same_path``, at
about 10 minutes of CPU, so ``make test`` starts this build and run first.

Most of the run time of the load goes into the design's clocked processes.
In a perf profile of the load at one thirty-second of full size, the
reference model takes about 8 percent, mostly in the map searches of its
lookups, and the sampling of the assertions 4 percent. Later commands cost
more as the tables grow, so a full run at -O2 is estimated at about 3 hours
of one core.

Cover points
------------

The cover points of the test plan are SVA ``cover property`` statements in
modules under dv/cover, one file per unit, each bound into its unit with
``bind``. Every top-level testbench compiles them, so they run wherever the
unit runs, and the coverage builds of ``make coverage`` count them with
``--coverage-user``. A bound module reaches the unit's internal signals only
through the port list of its ``bind``.

Verilator 5.052 writes each cover statement into the coverage data file of
a run as one point with its hit count, the number of cycles in which the
property matched. It merges the point over every instance of the module,
so a point bound into every bank, every trie level or both bank groups
counts once. For the same reason a statement in a generate loop gives one
point and not one per iteration, so every point is written out as a
statement of its own. ``get_coverage()`` of a covergroup returns 0 in this
version and ``binsof`` is ignored, which is why the points are read from
the data files and why no cross with excluded bins is used.

dv/cover/cover_points.py takes the labels of every ``cover property`` in
dv/cover and the data files of all tests, and writes each point with its
hits and the tests that hit it to ``COV_DIR/cover_points.txt``. A point
that no test can hit yet is listed in dv/cover/known_unhit.txt with its
reason, and the script reports it without failing. It fails on a point with
no hit that is not listed, on a listed point that is hit (so that its line
is removed), on a point of the sources that is not in the data, on a point of
the data that is not in the sources, and on a line of a data file or of the
list that it cannot parse. ``make coverage`` runs it after the line and
branch figures and fails when it fails.

Command outcomes
~~~~~~~~~~~~~~~~

plm_update_engine_cover takes a point when a command completes, from its
opcode, family, length and status. The lengths fall into these classes.

.. list-table::
   :header-rows: 1

   * - Class
     - Lengths
     - Handled by
   * - IPv4 short
     - /0 to /16
     - expansion run in the segment
   * - IPv4 trie
     - /17 to /24
     - PL1 and PL2
   * - IPv4 long
     - /25 to /32
     - IPv4 long banks
   * - IPv6 short
     - /0 to /16
     - expansion run in the IPv6 half of the segment
   * - IPv6 part one
     - /17 to /32
     - PL1 to PL4
   * - IPv6 part two
     - /33 to /48
     - root entry, then QL1 to QL4
   * - IPv6 long
     - /49 to /64
     - root entry, then an IPv6 long bank
   * - IPv6 link
     - /65 to /128
     - plm_update_root, root entry and link bank

Every class has a point for insert ok, insert already present, delete ok,
delete not found, modify ok and modify not found. Insert no space is a
point in every class but the two short ones, insert bank full in IPv4 long
and the three IPv6 classes above /32, and insert link full in IPv6 link.
That makes 59 points. The other combinations cannot occur:

- An insert never answers not found. A delete or modify answers only ok or
  not found, because a delete takes a reserve block when it needs one and a
  modify rewrites one word in place.
- An insert of /0 to /16 never answers no space or bank full, because its
  run writes only the segment, which has an entry for every /16, and
  allocates nothing.
- IPv4 /17 to /24 and IPv6 /17 to /32 never reach a bank or the root hash,
  so they never answer bank full.
- Link full belongs to inserts above /64 only.

A bad command has no class, because its length may lie outside every
class. It has one point per cause: an opcode other than 1 to 3, an IPv4
length above 32, an IPv6 length above 128, and family 1 in plm_v4.

Other points
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Point
     - Module
     - Taken when
   * - ``stash_insert``
     - plm_hash_bank_cover
     - a valid entry is written to a free stash entry of any bank
   * - ``stash_last_free_taken``
     - plm_hash_bank_cover
     - the same, with 15 of the 16 entries already in use
   * - ``stash_delete``
     - plm_hash_bank_cover
     - a valid stash entry is cleared
   * - ``stash_lookup_hit``
     - plm_hash_bank_cover
     - a lookup probe matches a stash entry
   * - ``cuckoo_one_move`` to ``cuckoo_four_moves``
     - plm_update_bank_cover
     - a cuckoo walk finds room after one, two, three or four moves
   * - ``bank_full``
     - plm_update_bank_cover
     - a place finds no room in its walks and no free stash entry
   * - ``link_full_fifth_length``
     - plm_update_root_cover
     - a link insert finds its length in no slot and no slot free
   * - ``root_entry_created``, ``root_entry_released``
     - plm_update_root_cover
     - the place of a new root entry succeeds, and a root entry is removed
   * - ``write_between_lookup_reads``
     - plm_ram_port_cover, bound into plm_segment (root RAM) and every
       plm_trie_level_ram
     - an update write lands on a word that the lookup of the advancing
       cycle before it read, and the lookup of the advancing cycle after
       it reads the same word
   * - ``freeze_in_update_slot``
     - plm_ram_port_cover, as above
     - the pipeline is frozen by a refused response in the slot phase of
       the RAM while an update access waits for that slot
   * - ``expansion_run``
     - plm_update_expand_cover
     - an insert of /0 to /15 writes a segment entry of its run
   * - ``shorter_prefix_restored``
     - plm_update_expand_cover
     - a delete writes the covering shorter prefix back into an entry
   * - ``reset_in_traffic``
     - plm_update_engine_cover
     - reset is asserted while a command is in flight and lookups are in
       the pipeline, after the sweep
   * - ``command_fifo_full``, ``completion_fifo_empty_pop``
     - plm_csr_cover
     - the command FIFO holds 16 commands, and a read of CPL_POP finds the
       completion FIFO empty
   * - ``slverr_write_unmapped``, ``slverr_read_unmapped``,
       ``slverr_push_full``
     - plm_csr_cover
     - the three SLVERR causes of section Bus behaviour of Pollucite-LPM
       interface: a write or a read outside the map, and a push to a full
       command FIFO

The segment and node RAMs have one port, and the slot takes it for the
update, so no lookup reads a word in the very cycle in which the update
writes it. The lookup read in the advancing cycle before the slot has its
data on the RAM output in the slot cycle, and ``write_between_lookup_reads``
takes the case where that lookup and the one right after the slot read the
word that the update rewrites, which is how the update swaps a pointer that
a lookup reads in that same cycle here.

Results
~~~~~~~

The tables give, for every point, one test that hits it in ``make
coverage``, a directed test where there is one. ``COV_DIR/cover_points.txt``
lists every test and the hit count of each point. A point marked none is
hit by no test and is listed in dv/cover/known_unhit.txt.

.. list-table::
   :header-rows: 1

   * - Class
     - Outcome
     - Hit by
   * - IPv4 short
     - insert, ok
     - ``case_statuses``
   * - IPv4 short
     - insert, already present
     - ``case_statuses``
   * - IPv4 short
     - delete, ok
     - ``case_statuses``
   * - IPv4 short
     - delete, not found
     - ``case_statuses``
   * - IPv4 short
     - modify, ok
     - ``case_statuses``
   * - IPv4 short
     - modify, not found
     - ``case_statuses``
   * - IPv4 trie
     - insert, ok
     - ``case_statuses``
   * - IPv4 trie
     - insert, already present
     - ``case_statuses``
   * - IPv4 trie
     - insert, no space
     - ``nospace``
   * - IPv4 trie
     - delete, ok
     - ``case_statuses``
   * - IPv4 trie
     - delete, not found
     - ``case_statuses``
   * - IPv4 trie
     - modify, ok
     - ``case_statuses``
   * - IPv4 trie
     - modify, not found
     - ``case_statuses``
   * - IPv4 long
     - insert, ok
     - ``case_statuses``
   * - IPv4 long
     - insert, already present
     - ``case_statuses``
   * - IPv4 long
     - insert, no space
     - ``churn``
   * - IPv4 long
     - insert, bank full
     - ``stash``
   * - IPv4 long
     - delete, ok
     - ``case_statuses``
   * - IPv4 long
     - delete, not found
     - ``case_statuses``
   * - IPv4 long
     - modify, ok
     - ``case_statuses``
   * - IPv4 long
     - modify, not found
     - ``case_statuses``
   * - IPv6 short
     - insert, ok
     - ``v6_same_path``
   * - IPv6 short
     - insert, already present
     - ``v6_mixed``
   * - IPv6 short
     - delete, ok
     - ``v6_same_path``
   * - IPv6 short
     - delete, not found
     - ``ds_axi_random``
   * - IPv6 short
     - modify, ok
     - ``v6_same_path``
   * - IPv6 short
     - modify, not found
     - ``v6_link_keep``
   * - IPv6 part one
     - insert, ok
     - ``v6_same_path``
   * - IPv6 part one
     - insert, already present
     - ``v6_mixed``
   * - IPv6 part one
     - insert, no space
     - none
   * - IPv6 part one
     - delete, ok
     - ``v6_same_path``
   * - IPv6 part one
     - delete, not found
     - ``v6_mixed``
   * - IPv6 part one
     - modify, ok
     - ``v6_same_path``
   * - IPv6 part one
     - modify, not found
     - ``v6_mixed``
   * - IPv6 part two
     - insert, ok
     - ``v6_root_full``
   * - IPv6 part two
     - insert, already present
     - ``v6_mixed``
   * - IPv6 part two
     - insert, no space
     - none
   * - IPv6 part two
     - insert, bank full
     - ``v6_root_full``
   * - IPv6 part two
     - delete, ok
     - ``v6_root_full``
   * - IPv6 part two
     - delete, not found
     - ``v6_link_keep``
   * - IPv6 part two
     - modify, ok
     - ``v6_same_path``
   * - IPv6 part two
     - modify, not found
     - ``v6_mixed``
   * - IPv6 long
     - insert, ok
     - ``v6_same_path``
   * - IPv6 long
     - insert, already present
     - ``v6_mixed``
   * - IPv6 long
     - insert, no space
     - none
   * - IPv6 long
     - insert, bank full
     - ``v6_root_full``
   * - IPv6 long
     - delete, ok
     - ``v6_same_path``
   * - IPv6 long
     - delete, not found
     - ``v6_root_full``
   * - IPv6 long
     - modify, ok
     - ``v6_same_path``
   * - IPv6 long
     - modify, not found
     - ``v6_link_keep``
   * - IPv6 link
     - insert, ok
     - ``v6_root_full``
   * - IPv6 link
     - insert, already present
     - ``v6_link_full``
   * - IPv6 link
     - insert, no space
     - none
   * - IPv6 link
     - insert, bank full
     - ``v6_root_full``
   * - IPv6 link
     - insert, link full
     - ``v6_link_full``
   * - IPv6 link
     - delete, ok
     - ``v6_root_full``
   * - IPv6 link
     - delete, not found
     - ``v6_root_full``
   * - IPv6 link
     - modify, ok
     - ``v6_link_full``
   * - IPv6 link
     - modify, not found
     - ``v6_root_full``

.. list-table::
   :header-rows: 1

   * - Point
     - Hit by
   * - ``command_fifo_full``
     - ``ds_axi``
   * - ``completion_fifo_empty_pop``
     - ``ds_axi``
   * - ``slverr_write_unmapped``
     - ``ds_axi``
   * - ``slverr_read_unmapped``
     - ``ds_axi``
   * - ``slverr_push_full``
     - ``ds_axi``
   * - ``stash_insert``
     - ``stash``
   * - ``stash_last_free_taken``
     - ``stash``
   * - ``stash_delete``
     - ``stash``
   * - ``stash_lookup_hit``
     - ``stash``
   * - ``write_between_lookup_reads``
     - ``case_long_prefixes``
   * - ``freeze_in_update_slot``
     - ``stash``
   * - ``cuckoo_one_move``
     - ``bank_fill``
   * - ``cuckoo_two_moves``
     - ``v6_merge_budget``
   * - ``cuckoo_three_moves``
     - ``v6_merge_budget``
   * - ``cuckoo_four_moves``
     - ``v6_link_keep``
   * - ``bank_full``
     - ``stash``
   * - ``bad_opcode``
     - ``case_statuses``
   * - ``bad_v4_length``
     - ``case_statuses``
   * - ``bad_v6_length``
     - ``v6_mixed``
   * - ``bad_family``
     - ``case_statuses``
   * - ``reset_in_traffic``
     - ``reset``
   * - ``expansion_run``
     - ``case_statuses``
   * - ``shorter_prefix_restored``
     - ``case_shadow_delete``
   * - ``root_entry_created``
     - ``v6_root_full``
   * - ``root_entry_released``
     - ``v6_root_full``
   * - ``link_full_fifth_length``
     - ``v6_link_full``

Four outcomes are reachable in the design but not in the tests: insert no
space of IPv6 part one, part two, long and link. Each needs a pool that
the command allocates from (PL3, PL4, QL1 to QL4 or the result RAM) to run
out at the full plm_ds depths, and the dual-stack testbench is only built
at those depths. A small dual-stack build, like the small plm_core build,
would reach them, but it would be a second build of the dual-stack core
testbench, which takes about 13 minutes of CPU, so it is not made.

The walk of four cuckoo moves in ``v6_link_keep`` does not depend on the
victim LFSR or on the order in which the bank tries its two buckets. It
uses /96 routes under one /32, which all fall in the link bank of that
length's slot, with 64 buckets per sub-table. The link hash is linear in
the key bits, so the test picks a bucket pair and solves for the free
address bits (95 to 32) that give it. Buckets a0, a2 and a4 lie in
sub-table 0 and b0, b1 and b3 in sub-table 1.

1. Eight routes on a4 and a spare bucket fill both.
2. Four routes on each of the pairs b3 and a4, b3 and a2, b1 and a2, b1
   and a0, b0 and a0 follow in that order. Each group finds one of its
   buckets full and lands in the other, so b3, a2, b1, a0 and b0 fill in
   turn.
3. The eight routes of step 1 are deleted, which empties a4.
4. A route on a0 and b0 finds both full. Every route in a0 has b1 as its
   other bucket, every route in b1 has a2, and so on, so the walk from a0
   moves one route out of each of a0, b1, a2 and b3 before it reaches the
   empty a4. The walk from b0 runs through a0 into the same full buckets.

The test checks after every group, and after the last insert, that the
bank's entries went up by the routes inserted and its stash did not, and
it looks up every route of the chain while the walk moves them.

Netlist checks
--------------

``make netlist`` checks the synthesized netlists of both tops in simulation.
It runs outside CI. Each top is taken through the synthesis step of the
OpenROAD flow at a reduced size, with the flow settings of ``make synth``
(slang frontend, ``-noabc``, ``PLM_MACROS``, the same constraints and
libraries), and the netlist is written under build/netlist only. The flow
configuration is syn/config_netlist.mk and the targets are in
syn/netlist.mk. ``NETLIST_CORES`` (2 by default) sets the cores of the flow
and the compile jobs of a plain ``make``.

.. list-table::
   :header-rows: 1

   * - Top
     - Depths
     - Hierarchy
   * - plm_v4
     - those of the small testbench build (PL1 64, PL2 128, result 192, 4
       buckets per bank sub-table)
     - flat, as in ``make synth``
   * - plm_ds
     - 2,048 words in every trie and result RAM, the plm_ds defaults for
       the banks, the root hash and the link banks
     - kept (``SYNTH_HIERARCHICAL``), which halves the time in ABC

At these depths the bank sub-tables of plm_v4 hold at most 4,096 bits and
become flops, while the segment, the private next hops and the trie and
result RAMs stay fakeram7_2048x39 macros (114 in all). In plm_ds every trie
and result RAM is exactly one macro deep, so it needs no row select, and the
banks keep their full depths and stay macros. Most of the plm_ds logic sits
in the banks and their stashes, which do not shrink with the RAM depths, so
its synthesis stays long (see Results).

The macros are simulated by the model in rtl/models. The cells are
simulated by the ASAP7 cell models of the flow, except the one flop type the
netlists use (DFFHQx4), which has a plain model in dv/netlist because
Verilator cannot read the UDP tables of the sequential cell file. Icarus
takes the same models. With a clean clock the plain flop passes an X from D
to Q as the UDP does.

Gate-level test
~~~~~~~~~~~~~~~

The plm_v4 and plm_ds top-level testbenches are built in Verilator against
the netlist instead of the RTL, and one test of each runs with random
initial state as in ``make test``. Its lookups and its inserts, deletes and
modifies through AXI4-Lite are checked by the scoreboard against the
reference model, with the latency, order and stream rules of the top-level
tests. The test runs through the whole initialization sweep before its
first lookup.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
   * - ``make netlist-test-plm_v4``
     - ``v4_axi_random`` with ``+TABLE=60 +UPDATES=150``, seed 21
   * - ``make netlist-test-plm_ds``
     - ``ds_axi_random`` with ``+TABLE=100 +UPDATES=200``, seed 33

These builds leave out the bound checker and cover modules, which cannot
bind into a netlist, and coverage, which would instrument every cell, so
only the testbench judges the run. The netlist has no parameters, so the
parameter overrides of the testbench instance are dropped. The small RAMs
of plm_v4 fill after about 130 generated routes, so its test runs with a
smaller table than in ``make test``. ``make netlist-rtl-v4`` and ``make
netlist-rtl-ds`` run the same tests on the RTL at the netlist depths, which
tells a netlist fault from a test that no longer fits. plm_ds has no small
testbench build, so both plm_ds builds take a copy of plm_ds_pkg with the
netlist depths, which make generates under build/netlist.

Start from X
~~~~~~~~~~~~

dv/netlist/plm_netlist_x_tb.sv runs each netlist in Icarus Verilog 13 with
no random initial state, so every flop and every macro word starts unknown.
The interface names no minimum reset length, so ``rst_n`` is low for one
clock edge only. Icarus evaluates the netlist at a few cycles per second,
so this run covers the release from reset and the first use of the block,
all inside the initialization sweep, and the gate-level test covers the
rest of the sweep and every lookup.

After the release the testbench reads STATUS, ID, VERSION, IRQ_STATUS and
CPL_POP and expects their reset values from the register map of the
interface document. It then holds a lookup request, enables every
interrupt and reads the enable back, reads and writes an unmapped offset,
stages an insert of 10.1.0.0/16, reads CMD_NH back and pushes the command.
STATUS must then read INIT_BUSY with one command queued (0x00000101). The
run goes on for 512 more cycles of the sweep, in which ``req_ready``,
``resp_valid`` and ``irq`` must stay 0, and ends by reading STATUS and
IRQ_STATUS again. Every response code is checked.

.. list-table::
   :header-rows: 1

   * - When
     - Check
   * - ``rst_n`` low, from the first clock edge
     - ``req_ready``, ``resp_valid`` and every AXI4-Lite ready and valid
       are 0
   * - every cycle from the release of reset to the end of the run
     - ``req_ready``, ``resp_valid``, ``s_axi_awready``, ``s_axi_wready``,
       ``s_axi_bvalid``, ``s_axi_arready``, ``s_axi_rvalid`` and ``irq`` are
       0 or 1, never X or Z
   * - while a valid is high
     - the response fields, ``s_axi_bresp``, ``s_axi_rdata`` and
       ``s_axi_rresp`` are known

The run does not reach the end of the sweep, so it does not show that the
outputs stay known when the queued command executes, when the first lookup
is answered or when a completion raises ``irq``. Those steps run only in
the gate-level test, whose random initial state hides an unknown value.

Results
~~~~~~~

``make netlist`` has not completed. The plm_v4 netlist builds and its start
from X passes, both on the RTL before every unit took its own reset copy.
Its Verilator build for the gate-level test was stopped in the C++ compile,
and the plm_ds synthesis was stopped before ABC. The times are wall times
on a shared machine, about three times the CPU time.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Make target
   * - plm_v4 netlist
     - 252,661 cells including 114 macros, 48,194 flops. Synthesis step 51
       minutes of wall time, 17 minutes of CPU
     - ``make netlist-synth-plm_v4``
   * - plm_v4 start from X
     - pass. Every watched output known in each of the 608 cycles from the
       release of reset, every register read and response as expected.
       Icarus build 31 minutes and run 259 s of wall time
     - ``make netlist-x-plm_v4``
   * - plm_v4 gate-level test
     - not completed. Verilator took 69 minutes of wall time (25 minutes
       of CPU) to write 117 MB of C++ in 154 files, and the run was stopped
       early in the C++ compile
     - ``make netlist-test-plm_v4``
   * - plm_v4 RTL at the netlist depths
     - pass, 64 routes live, 7,130 lookups checked, 203 commands ok and
       7 answered exists, not found or bad as the model gives, latency 20
       counted cycles. 4.5 s of CPU for the run
     - ``make netlist-rtl-v4``
   * - plm_ds netlist
     - not completed, stopped after 46 minutes of wall time in the Yosys
       passes before ABC
     - ``make netlist-synth-plm_ds``
   * - plm_ds gate-level test, start from X and RTL at the netlist depths
     - not run
     - ``make netlist-test-plm_ds``, ``make netlist-x-plm_ds``, ``make
       netlist-rtl-ds``

What these checks do not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlists are simulated with zero delay and no timing annotation, before
placement, so nothing here checks timing, the clock tree or hold. Only one
reduced size of each top is built, so the full-size RAM tiling is not
simulated as a netlist. The flow replaces undefined values with zero
(``setundef -zero``), so a netlist that passes says nothing about values the
RTL leaves undefined. The X check runs one fixed sequence inside the sweep,
and the gate-level test one seed.
