Pollucite-LPM interface
=======================

This document specifies everything seen at the ports of plm_core, the IPv4
lookup core that the plm_v4 top will wrap. It is written so that a testbench
can be built from it alone. The AXI4-Lite register block and the tops are not
built yet, so commands and completions are streams at this level.

Clock and reset
---------------

There is one clock, ``clk``, with a target of 425 MHz. ``rst_n`` is a
synchronous active-low reset. While ``rst_n`` is low no port accepts a
transfer: ``req_ready`` and ``cmd_ready`` are low, and ``resp_valid`` and
``cpl_valid`` are low from the first cycle of reset. Lookups and commands in
flight when reset is asserted are lost and produce no response or completion.
After reset the table is empty.

After reset the core runs an initialization sweep. ``init_busy`` is high from
reset until the sweep ends, and ``req_ready`` and ``cmd_ready`` stay low until
then. The sweep steps only in cycles where the pipeline advances (see below),
and takes 65,536 such cycles plus at most four.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - clk
     - in
     - 1
     - clock
   * - rst_n
     - in
     - 1
     - synchronous reset, active low
   * - req_valid
     - in
     - 1
     - lookup request valid
   * - req_ready
     - out
     - 1
     - lookup request ready
   * - req_key
     - in
     - 128
     - key; the IPv4 address is in bits 127 to 96, bit 127 first; bits 95 to
       0 are ignored
   * - req_family
     - in
     - 1
     - 0 for IPv4; plm_core answers a request with family 1 as a miss
   * - req_tag
     - in
     - 24
     - returned with the response
   * - resp_valid
     - out
     - 1
     - response valid
   * - resp_ready
     - in
     - 1
     - response ready
   * - resp_tag
     - out
     - 24
     - tag of the request
   * - resp_hit
     - out
     - 1
     - a prefix matched
   * - resp_nh
     - out
     - 20
     - next hop of the longest matching prefix, 0 on a miss
   * - resp_len
     - out
     - 8
     - length of the longest matching prefix, 0 on a miss
   * - cmd_valid
     - in
     - 1
     - command valid
   * - cmd_ready
     - out
     - 1
     - command ready
   * - cmd
     - in
     - 176
     - command record, see below
   * - cpl_valid
     - out
     - 1
     - completion valid
   * - cpl_ready
     - in
     - 1
     - completion ready
   * - cpl
     - out
     - 19
     - completion record {status (3), tag (16)}
   * - init_busy
     - out
     - 1
     - initialization sweep running
   * - stash_used
     - out
     - 8 x 5
     - entries in use in the stash of each long bank, bank b for /(25 + b)
   * - pool_high_water
     - out
     - 3 x 21
     - high-water pointer of the PL1, PL2 and result allocators (index 0, 1
       and 2)
   * - pool_words_used
     - out
     - 3 x 21
     - smallest blocks allocated in the PL1, PL2 and result RAMs (index 0, 1
       and 2)
   * - bank_entries
     - out
     - 8 x 17
     - valid entries in the buckets of each long bank, bank b for /(25 + b)

All streams use valid and ready. A transfer happens in a cycle where both are
high. A source keeps valid and its data stable until the transfer.

Lookups
-------

A request is answered by exactly one response, and responses leave in request
order. The response carries the next hop and length of the longest prefix in
the table that matches the first bits of the key. A /0 route matches every
key. When nothing matches, ``resp_hit``, ``resp_nh`` and ``resp_len`` are
zero.

The pipeline advances in a cycle exactly when ``resp_ready`` was high in the
cycle before. ``req_ready`` is high only in advancing cycles, never in one
advancing cycle of every four (the update slot), and never during reset or
the initialization sweep. With ``resp_ready`` held high, three requests are
accepted in every four cycles.

Latency is counted in cycles with ``resp_ready`` high. For a request accepted
in cycle a whose response is transferred in cycle r, the number of cycles in
a to r inclusive with ``resp_ready`` high is 17 for every request, table and
pattern of ``resp_ready``. With ``resp_ready`` held high, r = a + 16, so the
latency is 16 cycles.

Commands
--------

The command record is, from the top bit:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - opcode
     - 3
     - 1 insert, 2 delete, 3 modify; other values are bad commands
   * - family
     - 1
     - 0 IPv4; 1 is a bad command in plm_core
   * - len
     - 8
     - prefix length, 0 to 32
   * - prefix
     - 128
     - IPv4 prefix in bits 127 to 96; bits past the length are ignored
   * - nh
     - 20
     - next hop (insert and modify)
   * - tag
     - 16
     - returned in the completion

A prefix is identified by its length and its first len bits. Commands are
executed one at a time in arrival order, and each produces one completion with
its tag and a status.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Meaning
   * - ok
     - 0
     - the command took effect
   * - already present
     - 1
     - insert of a prefix that is in the table
   * - not found
     - 2
     - delete or modify of a prefix that is not in the table
   * - no space
     - 3
     - insert needing a node, child array or result block that none of the
       RAMs can supply
   * - bank full
     - 4
     - insert of a /25 to /32 prefix whose bucket pair is full after four
       cuckoo moves, with a full stash
   * - link full
     - 5
     - not produced by plm_core (IPv6 only)
   * - bad command
     - 6
     - unknown opcode, family 1, or length above 32

A command that does not return ok leaves the table unchanged. Insert adds the
prefix with its next hop. Delete removes it, after which lookups fall back to
the longest remaining match. Modify replaces its next hop. A delete never
returns no space or bank full.

Lookups while a command runs
----------------------------

Only one command is visible to lookups at a time. Let T_k be the table after
the first k commands. A response is the longest match in T_k or in T_(k+1)
for one k. The k is at least the number of completions transferred before the
request was accepted, and k + 1 is at most the number of commands accepted
before the response was transferred. A lookup never sees a mix of two
commands, or part of one.

Occupancy
---------

The occupancy ports report how full the table RAMs are. Every one of them is
reset to zero and changes only in advancing cycles.

``stash_used`` counts the valid stash entries of each long bank, and
``bank_entries`` counts the valid entries in the two bucket sub-tables of each
bank, so the prefixes of bank b number ``bank_entries[b] + stash_used[b]``. A
bank count goes up by one when an insert writes its new entry into a bucket
and down by one when a delete clears a bucket entry. Cuckoo moves leave it
unchanged. Both counts change only while a command runs.

``pool_words_used`` counts the allocated words of the PL1, PL2 and result
RAMs, in units of one node or one result word. It goes up by the block size
when a block is allocated and down when a freed block has passed the hold-back
queue and reached its allocator, so blocks waiting in the queue still count.
The reserve blocks that every allocator keeps for deletes also count as
allocated, so the count is not zero on an empty table. It starts at 1 for PL1,
31 for PL2 and 63 for the result RAM as soon as the reserves have been filled
after reset. The count follows an allocation or a release one advancing cycle
later.

``pool_high_water`` is the high-water pointer of each allocator. Fresh memory
is taken at this pointer in whole chunks (one PL1 node, 16 PL2 nodes or 32
result words), so the pointer only grows and ``pool_words_used`` never
exceeds it.
