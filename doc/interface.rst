Pollucite-LPM interface
=======================

This document specifies everything seen at the ports of plm_core, the lookup
core, and at the registers of the plm_v4 and plm_ds tops that wrap it. The
core is described first as built for plm_v4, and the section Dual-stack core
gives what changes when it is built for plm_ds. It is written so that a
testbench can be built from it alone. At the plm_core level commands and
completions are streams. In both tops they pass through the AXI4-Lite
register block described under Registers.

Clock and reset
---------------

There is one clock, ``clk``, with a target of 425 MHz. ``rst_n`` is a
synchronous active-low reset and must be held low for at least two cycles.
Every unit takes it through a register of its own, so the registers of the
block reset one cycle after the port and leave reset one cycle after
``rst_n`` rises. The handshake outputs (``req_ready``, ``cmd_ready``,
``resp_valid`` and ``cpl_valid``) are also gated by ``rst_n`` itself, so they
are low from the first cycle in which ``rst_n`` is low.

The table below follows a reset in which ``rst_n`` is low in cycles 0 to
n - 1 and high from cycle n, with n at least 2.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``rst_n``
     - Registers, ``init_busy`` and occupancy ports
     - Handshake outputs
   * - 0 and 1
     - low
     - still running as before the reset
     - low
   * - 2 to n - 1
     - low
     - reset values
     - low
   * - n
     - high
     - reset values
     - low
   * - n + 1 on
     - high
     - running from the reset values
     - ``req_ready`` and ``cmd_ready`` low until the sweep ends

Lookups and commands in flight when ``rst_n`` falls are lost and produce no
response or completion, and a lookup or command presented in cycles 0 to n
is not accepted. After reset the table is empty. A single cycle of ``rst_n``
low (n = 1) still resets every register, but ``init_busy`` and the occupancy
ports then show their old values in cycle 1, the first with ``rst_n`` high,
and their reset values from cycle 2.

After reset the core runs an initialization sweep, starting in cycle n + 1.
``init_busy`` is high from cycle 2 until the sweep ends, and ``req_ready``
and ``cmd_ready`` stay low until then. The sweep steps only in cycles where
the pipeline advances (see below), and takes 65,536 such cycles plus at most
four, counted from cycle n.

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
     - 0 for IPv4, 1 for IPv6 in the dual-stack core; plm_core without
       ``DUAL_STACK`` answers a request with family 1 as a miss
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
high. A source keeps valid and its data stable until the transfer or until
reset, and it may lower valid from the first cycle in which ``rst_n`` is low.

Lookups
-------

A request is answered by exactly one response, and responses leave in request
order. The response carries the next hop and length of the longest prefix in
the table that matches the first bits of the key. A /0 route matches every
key. When nothing matches, ``resp_hit``, ``resp_nh`` and ``resp_len`` are
zero.

The pipeline advances in a cycle exactly when, in the cycle before,
``resp_ready`` was high or ``resp_valid`` was low. Only a refused response
freezes it, so a sink may wait for ``resp_valid`` before it raises
``resp_ready``. ``resp_valid`` never depends on ``resp_ready`` in the same
cycle. ``req_ready`` is high only in advancing cycles, never in one advancing
cycle of every four (the update slot), and never during reset or the
initialization sweep. From the end of the sweep until the next reset, it is
high in every advancing cycle outside the update slot. With ``resp_ready``
held high, three requests are accepted in every four cycles.

Latency is counted in cycles in which ``resp_ready`` was high or
``resp_valid`` was low. For a request accepted in cycle a whose response is
transferred in cycle r, the number of such cycles in a to r inclusive is 20
for every request, table and pattern of ``resp_ready``. With ``resp_ready``
held high, r = a + 19, so the latency is 19 cycles.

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
     - 0 IPv4, 1 IPv6 (a bad command without ``DUAL_STACK``)
   * - len
     - 8
     - prefix length, 0 to 32 for IPv4, 0 to 128 for IPv6
   * - prefix
     - 128
     - prefix, bit 127 first (IPv4 in bits 127 to 96); bits past the length
       are ignored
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
     - insert of a /25 to /32 prefix with a full stash when neither of its
       two walks of up to four cuckoo moves finds room, and a walk ends early
       when it would return to a bucket it already holds. In the dual-stack
       core the same holds for the entry of an IPv6 prefix of /49 to /128 and
       for the root entry that an IPv6 prefix longer than /32 needs when its
       /32 has none yet
   * - link full
     - 5
     - insert of a prefix longer than /64 whose /32 already holds four
       other lengths above /64 (dual-stack core only)
   * - bad command
     - 6
     - unknown opcode, family 1 without ``DUAL_STACK``, or length above 32
       (IPv4) or 128 (IPv6)

A command that does not return ok leaves the table unchanged. Insert adds the
prefix with its next hop. Delete removes it, after which lookups fall back to
the longest remaining match. Modify replaces its next hop. A delete never
returns no space or bank full.

Lookups while a command runs
----------------------------

Only one command is visible to lookups at a time. Let T_j be the table after
the first j commands. A response is the longest match in T_j for one j,
where j is at least the number of completions transferred before the request
was accepted and at most the number of commands accepted before the response
was transferred. A lookup never sees a mix of two commands, or part of one.

A lookup held in the pipeline by a refused response follows the same rule.
A refusal freezes the update side together with the lookups, and the table
changes only in advancing cycles, so no write of a command lands while a
lookup is frozen. A frozen lookup keeps the words it has already read and
answers from the table as it stood when its reads were issued. If the write
that makes command k + 1 visible reaches a word after the lookup has read
it, the lookup answers from T_k, and if the write came first, from T_(k+1).
A freeze of any length only delays the response. It never mixes the two
tables.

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
RAMs, in units of one node or one result word (three next hops or hash
counts). It goes up by the block size when a block is allocated and down when
a freed block has passed the hold-back queue and reached its allocator, so
blocks waiting in the queue still count.
The reserve blocks that every allocator keeps for deletes also count as
allocated, so the count is not zero on an empty table. It starts at 1 for PL1,
31 for PL2 and 63 for the result RAM as soon as the reserves have been filled
after reset. The count follows an allocation or a release one advancing cycle
later.

``pool_high_water`` is the high-water pointer of each allocator. Fresh memory
is taken at this pointer in whole chunks (one PL1 node, 16 PL2 nodes or 32
result words), so the pointer only grows and ``pool_words_used`` never
exceeds it.

Dual-stack core
---------------

plm_core built with ``DUAL_STACK`` set is the core of plm_ds. It behaves as
described above, with these differences.

- ``req_family`` 1 is an IPv6 lookup of the whole 128-bit key, bit 127
  first. The two families have separate tables, so an IPv4 prefix never
  matches an IPv6 key or the other way round.
- Commands of family 1 take lengths 0 to 128. A length above 128 is a bad
  command.
- A /32 can hold at most four distinct lengths above /64 below it. An insert
  of a prefix longer than /64 whose /32 already holds four other such
  lengths returns link full (5) and changes nothing. A length stops counting
  against its /32 when its last prefix there is deleted.
- Latency is 32 counted cycles (31 with ``resp_ready`` held high) for both
  families.
- The initialization sweep takes 131,072 advancing cycles plus at most four,
  counted from the first cycle with ``rst_n`` high.
- The occupancy ports cover every bank and node RAM, as listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Index
   * - stash_used, bank_entries
     - 29 x 5, 29 x 17
     - 0 to 7 IPv4 banks /25 to /32, 8 to 23 IPv6 banks /49 to /64, 24 the
       root hash, 25 to 28 link banks 0 to 3
   * - pool_high_water, pool_words_used
     - 9 x 21
     - 0 PL1, 1 PL2, 2 result, 3 PL3, 4 PL4, 5 QL1, 6 QL2, 7 QL3, 8 QL4

Every /32 that has a prefix longer than /32 below it takes one entry of the
root hash and one QL1 node. Like any other node, a QL1 node owns a result
block only while it holds a next hop or a hash count, so prefixes longer
than /64 take no result words. After the reserves are filled,
``pool_words_used`` starts at 1 for PL1 and QL1, 31 for PL2, PL3, PL4, QL2,
QL3 and QL4, and 63 for the result RAM.

plm_v4 top
----------

plm_v4 wraps plm_core and the register block. Its lookup ports are those of
plm_core with a 32-bit key, which is placed in core key bits 127 to 96 with
family 0, and without ``req_family``. The command and completion streams and
the status and occupancy ports are reached only through the registers. The
interrupt output ``irq`` is a level.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - req_key
     - in
     - 32
     - IPv4 address, bit 31 first
   * - s_axi_aw*, s_axi_w*, s_axi_b*
     - 
     - 
     - AXI4-Lite write channels: 12-bit address, 32-bit data, 4-bit strobe,
       2-bit response
   * - s_axi_ar*, s_axi_r*
     - 
     - 
     - AXI4-Lite read channels: 12-bit address, 32-bit data, 2-bit response
   * - irq
     - out
     - 1
     - interrupt, active high

The other lookup ports (``req_valid``, ``req_ready``, ``req_tag``,
``resp_*``), ``clk`` and ``rst_n`` behave as in plm_core.

plm_ds top
----------

plm_ds wraps plm_core built with ``DUAL_STACK`` and the register block built
for it. Its lookup ports are those of plm_core, with the whole 128-bit key
and ``req_family``, so an IPv4 request carries its address in key bits 127 to
96 with family 0. The AXI4-Lite ports and ``irq`` are those of plm_v4, and
the command and completion streams and the status and occupancy ports are
again reached only through the registers.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - req_key
     - in
     - 128
     - key, bit 127 first
   * - req_family
     - in
     - 1
     - 0 for IPv4, 1 for IPv6

The RAM depths are parameters of the top. Their defaults are the full-size
plm_ds build.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Unit
   * - PL1_DEPTH
     - 30,720
     - nodes
   * - PL2_DEPTH
     - 159,744
     - nodes
   * - PL3_DEPTH
     - 14,336
     - nodes
   * - PL4_DEPTH
     - 16,384
     - nodes
   * - QL1_DEPTH
     - 20,480
     - nodes
   * - QL2_DEPTH
     - 36,864
     - nodes
   * - QL3_DEPTH
     - 34,816
     - nodes
   * - QL4_DEPTH
     - 63,488
     - nodes
   * - RESULT_DEPTH
     - 387,072
     - result words
   * - BANK_BUCKETS
     - 512
     - buckets per sub-table of an IPv4 long bank
   * - V6_BANK_BUCKETS
     - 256
     - buckets per sub-table of an IPv6 long bank
   * - ROOT_BUCKETS
     - 4,096
     - buckets per sub-table of the root hash
   * - LINK_BUCKETS
     - 256
     - buckets per sub-table of a link bank
   * - HOLDBACK_DEPTH
     - 16
     - entries of the hold-back queue

Registers
---------

Software controls plm_v4 and plm_ds through a 32-bit AXI4-Lite slave
(plm_csr). Both tops have the same map, and plm_ds adds registers for its
extra pools and banks at offsets that plm_v4 leaves outside the map. A route
command is built in the staging registers and sent by a write to the push
register, which places it in a 16-entry command FIFO in front of the core.
Completions from the core collect in a 16-entry completion FIFO, and every
read of the pop register returns and removes the oldest one. The block also
counts failed commands, mirrors the occupancy ports of the core and raises a
level interrupt.

Every register is 32 bits wide at a word-aligned byte offset. Address bits 1
and 0 are ignored. Bits not listed in a register read as 0 and are ignored on
a write. Byte strobes (``WSTRB``) are honoured on RW and W1C registers, so a
byte lane whose strobe is low keeps its old value. The C header sw/plm_regs.h
carries the same offsets, fields, opcodes and status codes.

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Access
     - Meaning
   * - RW
     - read and write
   * - RO
     - read only, writes are ignored with OKAY
   * - WO
     - write only, reads return 0 with OKAY
   * - W1C
     - writing 1 to a bit clears it, writing 0 has no effect
   * - RC
     - a read returns the oldest completion and removes it, writes are ignored
       with OKAY

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x504C4D34 or 0x504C4D44
     - [31:0] block identifier, "PLM4" in ASCII in plm_v4 and "PLMD" in
       plm_ds
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor, release 1.0 in both tops
   * - 0x008
     - STATUS
     - RO
     - 0x00000005
     - [0] INIT_BUSY, [1] CMD_FULL, [2] CMD_EMPTY, [12:8] CMD_LEVEL,
       [20:16] CPL_LEVEL
   * - 0x00C
     - ERROR
     - W1C
     - 0x00000000
     - [0] PUSH_FULL, [6:1] STATUS_SEEN (bit s for status code s)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - [0] CPL_AVAIL, [1] PUSH_ERROR, [2] SWEEP_DONE
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - [2:0] one enable per IRQ_STATUS bit
   * - 0x020
     - CMD_PREFIX0
     - RW
     - 0x00000000
     - [31:0] prefix bits 127 to 96 (the IPv4 prefix, first address bit in
       bit 31)
   * - 0x024
     - CMD_PREFIX1
     - RW
     - 0x00000000
     - [31:0] prefix bits 95 to 64
   * - 0x028
     - CMD_PREFIX2
     - RW
     - 0x00000000
     - [31:0] prefix bits 63 to 32
   * - 0x02C
     - CMD_PREFIX3
     - RW
     - 0x00000000
     - [31:0] prefix bits 31 to 0
   * - 0x030
     - CMD_LEN
     - RW
     - 0x00000000
     - [7:0] prefix length
   * - 0x034
     - CMD_FAMILY
     - RW
     - 0x00000000
     - [0] family, 0 for IPv4
   * - 0x038
     - CMD_NH
     - RW
     - 0x00000000
     - [19:0] next hop
   * - 0x03C
     - CMD_OPCODE
     - RW
     - 0x00000000
     - [2:0] opcode
   * - 0x040
     - CMD_TAG
     - RW
     - 0x00000000
     - [15:0] software tag, returned in the completion
   * - 0x044
     - CMD_PUSH
     - WO
     - none
     - any write pushes the staged command
   * - 0x048
     - CPL_POP
     - RC
     - 0x00000000
     - [31] VALID, [18:16] STATUS, [15:0] TAG
   * - 0x060
     - ERR_EXISTS
     - RO
     - 0x00000000
     - [31:0] completions with status 1 (already present)
   * - 0x064
     - ERR_NOT_FOUND
     - RO
     - 0x00000000
     - [31:0] completions with status 2 (not found)
   * - 0x068
     - ERR_NO_SPACE
     - RO
     - 0x00000000
     - [31:0] completions with status 3 (no space)
   * - 0x06C
     - ERR_BANK_FULL
     - RO
     - 0x00000000
     - [31:0] completions with status 4 (bank full)
   * - 0x070
     - ERR_LINK_FULL
     - RO
     - 0x00000000
     - [31:0] completions with status 5 (link full)
   * - 0x074
     - ERR_BAD_CMD
     - RO
     - 0x00000000
     - [31:0] completions with status 6 (bad command)
   * - 0x080
     - PL1_HIGH_WATER
     - RO
     - 0x00000000
     - [20:0] ``pool_high_water[0]``
   * - 0x084
     - PL2_HIGH_WATER
     - RO
     - 0x00000000
     - [20:0] ``pool_high_water[1]``
   * - 0x088
     - RESULT_HIGH_WATER
     - RO
     - 0x00000000
     - [20:0] ``pool_high_water[2]``
   * - 0x090
     - PL1_WORDS_USED
     - RO
     - 0x00000000
     - [20:0] ``pool_words_used[0]``
   * - 0x094
     - PL2_WORDS_USED
     - RO
     - 0x00000000
     - [20:0] ``pool_words_used[1]``
   * - 0x098
     - RESULT_WORDS_USED
     - RO
     - 0x00000000
     - [20:0] ``pool_words_used[2]``
   * - 0x0A0 + 4b
     - BANK_ENTRIES0 to 7
     - RO
     - 0x00000000
     - [16:0] ``bank_entries[b]``, bank b holds the /(25 + b) prefixes
   * - 0x0C0 + 4b
     - STASH_USED0 to 7
     - RO
     - 0x00000000
     - [4:0] ``stash_used[b]``
   * - 0x100 + 4p
     - DS_HIGH_WATER0 to 8
     - RO
     - 0x00000000
     - [20:0] ``pool_high_water[p]``, plm_ds only
   * - 0x140 + 4p
     - DS_WORDS_USED0 to 8
     - RO
     - 0x00000000
     - [20:0] ``pool_words_used[p]``, plm_ds only
   * - 0x200 + 4b
     - DS_BANK_ENTRIES0 to 28
     - RO
     - 0x00000000
     - [16:0] ``bank_entries[b]``, plm_ds only
   * - 0x280 + 4b
     - DS_STASH_USED0 to 28
     - RO
     - 0x00000000
     - [4:0] ``stash_used[b]``, plm_ds only

Every other offset up to 0xFFC is outside the map (for example 0x018, 0x050,
0x0E0 and 0x300). In plm_v4 the DS registers are outside the map too.

Commands and completions
~~~~~~~~~~~~~~~~~~~~~~~~

The staging registers hold one command record (see Commands). A write
to CMD_PUSH copies all of them into the command FIFO in one cycle. The data
and strobes of that write are ignored, and the staging registers keep their
values, so a run of commands that differ only in one field needs one staging
write and one push each.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Code
   * - insert
     - 1
   * - delete
     - 2
   * - modify
     - 3

The core takes commands from the FIFO one at a time. The status codes of a
completion are those of the Commands section (0 ok, 1 already present, 2 not
found, 3 no space, 4 bank full, 5 link full, 6 bad command).

For example, to insert 10.1.0.0/16 with next hop 7 and tag 0x0042, software
writes 0x0A010000 to CMD_PREFIX0, 16 to CMD_LEN, 0 to CMD_FAMILY, 7 to CMD_NH,
1 to CMD_OPCODE and 0x42 to CMD_TAG, then any value to CMD_PUSH. A later read
of CPL_POP returns 0x80000042 once the insert has succeeded.

A read of CPL_POP returns VALID = 1 with the status and tag of the oldest
completion and removes it from the FIFO. A read of an empty FIFO returns 0
(VALID = 0) with OKAY and changes nothing.

A write to CMD_PUSH while the command FIFO holds 16 commands is dropped. It
returns SLVERR and sets ERROR.PUSH_FULL and IRQ_STATUS.PUSH_ERROR. Note that a
command popped by the core in the same cycle does not make room for the push,
because the FIFO only accepts a push when it is not full at the start of the
cycle. The core holds one command between the two FIFOs, from taking it until
its completion has entered the completion FIFO, so with no pops a push is
refused once 33 have been accepted, however long software waits.

Error counts and sticky bits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A completion is counted when it enters the completion FIFO, not when software
pops it. It increments the ERR register of its status (none for ok) and sets
ERROR.STATUS_SEEN bit s for its status s (bit 0 stays PUSH_FULL, so status 0
sets nothing). The counters saturate at 0xFFFFFFFF and are cleared only by
reset.

Occupancy
~~~~~~~~~

The occupancy registers are copies of the core ports of the same name,
registered once. A read returns the port value of the cycle before the read
is executed (two cycles before ``RVALID`` rises), which keeps the long paths
from the core out of the read mux.
The ports are described in the Occupancy section above.

In plm_ds the DS registers cover every pool and bank, with the pool index p
of the RAM codes (0 PL1, 1 PL2, 2 result, 3 PL3, 4 PL4, 5 QL1 to 8 QL4) and
the bank index b of the Dual-stack core section (0 to 7 IPv4, 8 to 23 IPv6
/49 to /64, 24 root hash, 25 to 28 link banks). The plm_v4 offsets stay and
read the same values for the indexes they have, so a driver written for
plm_v4 also reads the IPv4 occupancy of plm_ds. For example, the entries of
the IPv6 /64 bank (b = 23) are read at 0x200 + 4 x 23 = 0x25C, and the PL1
high water at either 0x080 or 0x100.

Interrupt
~~~~~~~~~

``irq`` is a level output, high in the cycle after
``IRQ_STATUS & IRQ_ENABLE`` is non-zero. The status bits are set as follows.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set
   * - 0
     - CPL_AVAIL
     - in every cycle where the completion FIFO is not empty
   * - 1
     - PUSH_ERROR
     - by a push to a full command FIFO
   * - 2
     - SWEEP_DONE
     - when ``init_busy`` of the core falls at the end of the initialization
       sweep

CPL_AVAIL is set again as long as a completion waits, so clearing it only
takes effect once software has drained the FIFO. The usual handler pops until
VALID reads 0 and then clears CPL_AVAIL.

Bus behaviour
~~~~~~~~~~~~~

The five channels are independent. A write address and its data are accepted
in either order or in the same cycle, and the write is executed once both
are held. The block holds at most one write and one read, so ``AWREADY`` and
``WREADY`` stay low from the acceptance of their own beat until the write
response has been transferred, and ``ARREADY`` stays low from an accepted
address until its read data has been transferred. Each stays low in the
cycle of that transfer too, so the next request on its channel is accepted
one cycle later at the earliest. A write response or read data follows its
request after at least one cycle.

A write is executed in the cycle before its ``BVALID`` rises and takes effect
in the cycle in which ``BVALID`` rises. A read is executed in the cycle
before its ``RVALID`` rises and returns the register values of that cycle,
and a pop (a read of CPL_POP) takes effect in the cycle in which ``RVALID``
rises.

.. list-table::
   :header-rows: 1

   * - Case
     - Response
   * - offset in the map
     - OKAY
   * - offset outside the map
     - SLVERR, the write is ignored and a read returns 0
   * - write to CMD_PUSH with the command FIFO full
     - SLVERR

Where requests meet
~~~~~~~~~~~~~~~~~~~

A read and a write are executed independently and can fall in the same
cycle. A read executed in the same cycle as a write to the same register
returns the value from before the write. The order in which the two are
executed is otherwise decided by when their channels complete, and software
that needs an order must wait for the write response before issuing the read.

A push and a pop in the same cycle act on different FIFOs and do not affect
each other. A completion entering the completion FIFO in the cycle where a
pop reads it empty is not returned by that pop. It is counted, and it is
returned by the next pop.

When a status bit is set and cleared by a W1C write in the same cycle, the
set wins and the bit stays 1. The same holds for the ERROR bits.

Reset
~~~~~

``rst_n`` is the synchronous active-low reset of the whole block, shared with
the core. The register block takes it through its own register, like the
units of the core, so it resets and leaves reset in the same cycles as the
core (section Clock and reset). No AXI transfer is accepted (``AWREADY``,
``WREADY`` and ``ARREADY`` low), and ``BVALID``, ``RVALID`` and ``irq`` are
low, from the first cycle in which ``rst_n`` is low until the first cycle in
which it is high, both included. A request in flight when ``rst_n`` falls
gets no response, and both FIFOs are emptied. Every register returns to its
reset value.

The slave accepts transfers from the second cycle in which ``rst_n`` is high
(cycle n + 1 in the table of section Clock and reset). A master that raises a
valid in the first cycle with ``rst_n`` high sees its transfer accepted one
cycle later. Commands can be pushed during the initialization sweep and wait
in the command FIFO until the sweep ends (STATUS.INIT_BUSY reads 1 until
then).
