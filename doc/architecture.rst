Pollucite-LPM architecture
==========================

Pollucite-LPM finds the longest matching prefix of one key per cycle and
returns its 20-bit next-hop index after a fixed number of cycles. The table is
an overlapping hash trie as described in "Overlapping Hash Trie: A Longest
Prefix First Search Scheme for IPv4/IPv6 Lookup" (Sun, Li and Ma), sections
III and IV. Short prefixes are expanded into a direct-indexed segment, middle
lengths sit in stride-4 tree-bitmap nodes and long prefixes sit in hash banks
that hang off the trie levels. Every lookup walks the same pipeline and every
level owns its RAM, so the latency never depends on the key or the table.
Route updates use one reserved slot in every four cycles and are made visible
by a final write, so lookups never stop for them.

Most of this document describes plm_v4. The IPv6 stages of plm_ds are
described under Dual-stack build at the end.

Table structure
---------------

.. list-table::
   :header-rows: 1

   * - Structure
     - Lengths
     - Indexed by
     - RAM
   * - segment prefix RAM
     - /0 to /16
     - key bits 31 to 16
     - 64K x 26 bits {valid, stored length, next hop}
   * - segment root RAM
     - none
     - key bits 31 to 16
     - 64K x 18 bits {valid, PL1 node pointer}
   * - PL1 nodes
     - /17 to /20, hash bits for /29 to /32
     - root pointer
     - 30,720 x 117 bits
   * - PL2 child arrays
     - /21 to /24, hash bits for /25 to /28
     - PL1 child pointer and rank
     - 157,696 x 117 bits
   * - result buckets
     - next hops of PL1 and PL2 prefixes, hash counts
     - node result pointer and rank
     - 288,768 x 60 bits
   * - long banks, one per length
     - /25 to /32
     - H3 hash of the first L key bits
     - two sub-tables of 512 buckets x 212 bits, 16-entry stash

The depths are those of the full-size plm_v4 build, set from the high water
of the full-size load test plus 20 percent (see the RAM depths section of
doc/verification.rst).

In this document key bit 31 is the first address bit. Inside the block the
IPv4 address sits in bits 127 to 96 of a 128-bit key, so that plm_ds can share
the datapath.

Trie nodes
~~~~~~~~~~

A node at depth d covers key bits d to d+3 (PL1 has d = 16, PL2 has d = 20).
Its word holds, from the top:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - pad
     - 3
     - zero
   * - internal bitmap
     - 30
     - prefixes of lengths d+1 to d+4 that end in this node
   * - external bitmap
     - 16
     - children at depth d+4, one bit per nibble
   * - hash bitmap
     - 30
     - positions that carry a long bank
   * - child pointer
     - 18
     - first node of the child array
   * - result pointer
     - 20
     - first word of the result bucket

A prefix of k bits below the node (k from 1 to 4) with value v owns bitmap
position 2^k - 2 + v. For example the /18 prefix whose bits 17 and 16 are
``10`` sits at position 4 of its PL1 node.

The hash bitmap is the overlap of the reference paper. Position p of length a
is set when at least one prefix of length CL = 49 - a starts with the a bits
of p. So /32 prefixes hang off the /17 positions of PL1, /29 off the /20
positions of PL1, /28 off the /21 positions of PL2 and /25 off the /24
positions of PL2. A node whose only set bits are hash bits is a dummy node.

The children of a node sit in one child array of 1 to 16 nodes, in nibble
order, so child n is at child pointer plus the number of external bits below
n. A node with an empty external bitmap has no child array and its child
pointer is not read.

Result buckets
~~~~~~~~~~~~~~

A result word holds three 20-bit lanes, lane 0 in bits 19 to 0, lane 1 in
bits 39 to 20 and lane 2 in bits 59 to 40. The word is 60 bits wide, so it
fills 77% of the two 39-bit macro columns that hold it. The bucket of a node
first holds the next hops of its internal prefixes in position order, then
one reference count per set hash bit in position order. The count of a hash
position is the number of long prefixes that hang off it. Entry e of the
bucket sits in word result pointer + e/3, lane e mod 3, and a bucket of n
entries takes ceil(n/3) words in a block of the next power of two. For
example, a node with five internal prefixes and two hash bits has a bucket of
seven entries in three words (a 4-word block), and its second hash count is
entry 6, lane 0 of word 2. A node with empty internal and hash bitmaps has no
bucket.

The word and lane of every entry number, and the word count of every bucket
size, are constant tables in plm_pkg, built at elaboration by loops that count
lanes, so no signal is ever divided by three. A trie level needs the word and
lane of its match in its add stage, where the rank still stands as two partial
sums of the popcount (the 1- and 2-bit positions, and the 3- and 4-bit
positions). A third table is indexed by both sums directly and replaces the
last rank adder, so the word offset is ready in time for the result pointer
add. The lane travels with the match and picks the next hop out of the word in
the stage after the data.

Long banks
~~~~~~~~~~

Bank b holds the prefixes of length 25 + b. Each bank has two sub-tables, and
each sub-table has its own RAM of buckets of four entries. An entry is
{valid, 32 key bits with the bits past L cleared, next hop}, 53 bits. The
bucket index of a key in sub-table s is the H3 hash of its first L bits: every
key bit i has a fixed 16-bit row, and the index is the low bits of the XOR of
the rows of the set bits. The rows are a constant table in plm_pkg, built at
elaboration so that any w consecutive key bits of a sub-table with a w-bit
index give independent index bits, and any 2w give independent index pairs of
the two sub-tables. The prefixes of one length under a common shorter prefix
(the /26 routes of a /14, say) therefore spread evenly over every bucket of
both sub-tables. The index bits of key bit i in sub-table s are a_s^(i + c) in
GF(2^w), where a_0 and a_1 are the roots of two different primitive
polynomials and c is a random start per sub-table. The bits above w are random.
The rows are built for the full-size index widths of 9 bits (IPv4 banks), 8
(IPv6 and link banks) and 12 (root hash), and the bank unit testbench checks
both properties on every run of key bits.

A probe reads both candidate buckets in the same cycle and compares all eight
entries and the sixteen stash entries against the masked key. The stash is
held in flops. The bits past L are clear in every entry and key, so the bank
neither compares them nor keeps them in the stash.

The update unit has no stash comparators of its own. Whenever the compare
stage of a bank holds no lookup, the bank's stash comparators take the update
unit's key instead of the lookup key, and the bank flags its answer as valid.
The bank also registers that answer at the advance that ends such a stage and
offers it, still flagged valid, for one more advance, unless the stash was
written at that advance. The update slot is a bubble in the issue stage, and
it reaches the compare stage LAT_BANK advances later, together with the
bucket words of the slot read (see Trie and bank changes).

Lookup pipeline
---------------

The front end accepts a request in three cycles of four. The fourth cycle is
the update slot: a bubble that travels down the pipeline like a lookup. Each
RAM serves lookups in the other cycles and gives the update engine one access
in the cycle that the bubble occupies the RAM's issue stage. Stages are
counted in advances after the acceptance cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - request accepted, sequence number given
   * - 1
     - key registered, segment read issued, bank hashes computed
   * - 3
     - segment candidate and root pointer in the segment group registers,
       PL1 read issued from them
   * - 3 to 7
     - PL1: read issued (3), request at its row groups (4), node in the
       group registers (6), bitmap masks and partial popcounts (6),
       popcount added to the child pointer (7)
   * - 7 to 11
     - banks /29 to /32: read issued (7), buckets (9), compare (9),
       select (10), hit (11)
   * - 8 to 12
     - PL2: read issued (8), node (11), masks (11), result word and lane (12)
   * - 12 to 16
     - banks /25 to /28: read issued (12), buckets (14), compare (14),
       select (15), hit (16)
   * - 13 to 16
     - result read issued (13), word (16), lane select (16)
   * - 17
     - longest of the segment, trie and bank candidates
   * - 18
     - pushed into the output buffer

Every RAM read is issued in a stage and returns its word in a register a
fixed number of stages later (the RAM's latency, see below). A unit uses the
word straight from the RAM's registers and keeps no copy of its own. The
update slot of a RAM whose read is issued in stage s falls in the advancing
cycles with slot phase (s + 3) mod 4, and its read data returns to the update
side as many advances after the slot as the RAM's latency.

RAM read pipeline
~~~~~~~~~~~~~~~~~

A tiled RAM is a column of rows of fakeram7_2048x39 macros (2,048 words per
row, as many macros side by side as the width needs). The rows are split into
groups of 8, the last one possibly shorter. Each group has its own output
register, which takes the group's word through a one-hot AND-OR select of its
rows, and the final select ORs the group output registers, each gated by a
registered group hit. No path runs from a macro output across the array into
the consumer's logic. The latency of a RAM is the number of advances from the
stage where its read is issued to the stage where the word sits in the output
registers.

.. list-table::
   :header-rows: 1

   * - Latency
     - Request path
     - Word
   * - 1
     - issue flop to every macro
     - valid in the stage after the issue, kept in a hold register until the
       next read, registered again by the consumer
   * - 2
     - issue flop, slot mux, re-read mux and the group's held address, to
       every macro of the RAM
     - in the group output registers for the whole stage two advances after
       the issue
   * - 3
     - as 2, but the issue stage feeds one request register per group, so the
       issue stage may hold logic and no register drives more than one group
     - in the group output registers for the whole stage three advances after
       the issue

A request register that drives macros directly may drive at most 64 of them.
A RAM of more than 64 macros therefore takes latency 3. Every other lookup RAM
takes latency 2, so that its word is held once, and PL1 takes latency 3
because its address comes straight from the segment word. The private RAMs of
the update side stay at latency 1. They are not on the lookup path, and their
units expect the word in the cycle after the read.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Macros (rows x columns)
     - Groups
     - Latency
     - Issue stage
   * - segment prefix and root, plm_v4
     - 64K x 26, 64K x 18
     - 32 x 1 each
     - 4
     - 2
     - 1
   * - segment prefix and root, plm_ds
     - 128K x 26, 128K x 18
     - 64 x 1 each
     - 8
     - 2
     - 1
   * - PL1
     - 30,720 x 117
     - 15 x 3
     - 2
     - 3
     - 3
   * - PL2
     - 157,696 (159,744) x 117
     - 77 x 3 (78 x 3)
     - 10 (10)
     - 3
     - 8
   * - PL3, PL4
     - 14,336 and 16,384 x 117
     - 7 x 3, 8 x 3
     - 1, 1
     - 2
     - 13, 17
   * - QL1
     - 20,480 x 117
     - 10 x 3
     - 2
     - 2
     - 6
   * - QL2, QL3, QL4
     - 36,864, 34,816 and 63,488 x 117
     - 18 x 3, 17 x 3, 31 x 3
     - 3, 3, 4
     - 3
     - 10, 15, 20
   * - result
     - 288,768 (387,072) x 60
     - 141 x 2 (189 x 2)
     - 18 (24)
     - 3
     - 13 (25)
   * - IPv4 bank sub-tables
     - 512 x 212
     - 1 x 6
     - 1
     - 2
     - 7, 12
   * - IPv6 bank sub-tables
     - 256 x 340
     - 1 x 9
     - 1
     - 2
     - 9, 14, 19, 24
   * - root hash sub-tables
     - 4,096 x 332
     - 2 x 9
     - 1
     - 2
     - 2
   * - link bank sub-tables
     - 256 x 628
     - 1 x 17
     - 1
     - 2
     - 7
   * - allocator state, link counts, expansion copy
     - private
     - up to 64 x 1
     - 1
     - 1
     - none

Figures in parentheses are those of plm_ds. The latency of each RAM is a
constant in plm_pkg, set from the full-size build, so a testbench at reduced
depth runs the product's schedule. QL2 and QL3 hold fewer than 64 macros at
the plm_ds depths but keep latency 3, because the part-two levels share one
schedule. plm_ram refuses at elaboration a latency
below the one its size needs, and a build may set a smaller group size so that
a reduced-depth testbench still has several groups.

A read is issued at an advance edge and reaches the macros at that edge
(latency 2) or one advance later through the request registers (latency 3).
The macro output is valid only in the cycle after the access, and the output
register loads only at an advance edge. To keep a single copy of the word,
each group also holds the address of the read that is waiting for the output
register. In a cycle without advance, the macros read that address again, so
the macro output always belongs to the read that the next advance moves into
the output register. Writes are never repeated. A frozen cycle changes no RAM
word, because the update side writes only at an advance edge, so the repeated
read returns the word of the first access. Each group keeps its row hit for
the output select and its group hit for the final select. Each group also
keeps its own advance register, loaded from the output-ready term like the
copy of every unit, because one register driving the re-read selects and
output enables of a large RAM cannot reach them all within a cycle. Only the
request enable of a group takes the group decode. The rest of the request
register loads at every advance, so the decode drives one flop at the far end
of the wire from the issue stage instead of the whole register. The held
registers of a group load only when the group is addressed.

The request registers, the held addresses and every other register that
exists only to cut fanout are built from plm_keep_reg, a register in a module
whose hierarchy synthesis keeps. Yosys would otherwise merge flops with the
same inputs back into one. The request enables and the held-read flags are
reset, so a reset in mid-access leaves nothing pending. A write already in a
request register may still land at the first advance after reset, which is
harmless because the initialization sweep rewrites the shared RAMs.

A slot access goes down the same request registers as the lookups, so a RAM
sees its reads and writes in the order of the pipeline. A lookup read that
passes the issue stage after the publish write of a command sees the new
word, and one that passes it before sees the old word, as before. A slot read
returns to the update side as many advances after the slot as the RAM's
latency, within the four advances before the RAM's next slot.

The trie candidate is the deepest internal match over PL1 and PL2, so one
result read is enough. The bank candidates are exact matches, so the longest
hit always wins. A bank is only read when the hash bit of its length on the
key's path is set.

Freeze and the output buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We call the output ready in a cycle where ``resp_ready`` is high or
``resp_valid`` is low, that is, where the head of the output buffer is either
taken or a bubble. The pipeline advances in a cycle exactly when the output was
ready in the cycle before, so a refused response is the only thing that
freezes it. Everything steps with this registered advance signal: the front
end, every stage, the slot phase counter, the update engine and the allocator.

The output-ready term is computed once, next to the output buffer, and
loaded into a separate advance register in every unit. The next slot phase
and the initialization flag are likewise computed once and loaded into a
phase register and an initialization register in every unit. Every copy
loads from the same term and resets with its own unit, so the copies agree
in every cycle, which a bound checker asserts. No advance or phase register
then drives more than one unit, and each of the three terms is a single net
with one load per copy.

Reset is distributed the same way. Every unit of plm_core (each unit with a
pipe copy, the front end, and each RAM port mux and the allocator mux) has
its own register that loads ``rst_n`` in every cycle, and the unit and its
pipe copy take their synchronous reset from it. The register block has one
in the top. The port then drives 13 flops in plm_v4 and 27 in plm_ds
instead of every reset flop of the block, and each copy drives only its own
unit. Because every copy is exactly one register from the port, all units
enter and leave reset in the same cycle, one cycle after ``rst_n``, and the
copy checker asserts that every copy of plm_core equals ``rst_n`` of the
cycle before. The handshake outputs of
plm_core and the AXI handshakes and interrupt of the tops are also gated by
``rst_n`` itself. That keeps them low in the first cycle of reset, which the
units see only one cycle later, and costs one gate per output on the port.

Each advance pushes one entry into a two-entry output buffer, bubbles
included, and each cycle with the output ready pops one. A bubble at the head
therefore leaves even while ``resp_ready`` is low. Without that, a sink that
waits for ``resp_valid`` before raising ``resp_ready`` would never see a
response after reset, and the initialization sweep and route updates would
stop with the pipeline.

The buffer is reset holding two bubbles with the advance low. The pop of one
cycle is the advance of the next, so the occupancy is always two minus the
advance. The buffer never overflows and never runs empty, and ``resp_valid``
comes straight from the head register, never from ``resp_ready``. Latency is
counted in cycles with the output ready, and every response leaves exactly 19
such cycles after its acceptance cycle.

Update path
-----------

The update engine takes one command at a time from the command stream and
returns one completion per command, in order. It reaches the shared RAMs only
through their slot ports, one access per RAM per slot, and uses its own
private RAMs freely. It is split into these units:

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - plm_update_engine
     - command decode and dispatch, bank modify, sub-unit, RAM and allocator
       handshakes, command fence, completion
   * - plm_update_trie
     - trie path walk over up to four levels, copy-on-write of child arrays
       and result buckets, hash counts, publish writes, cascading removal
   * - plm_update_access
     - one slot access at a time to the root, node and result RAMs, and the
       root RAM sweep
   * - plm_update_expand
     - /0 to /16: expansion runs, covering-prefix restore, private copy
   * - plm_update_bank
     - one instance per bank group (IPv4 /25 to /32, and in plm_ds the IPv6
       banks, the root hash and the link banks): find, place with cuckoo
       moves and stash, remove, modify
   * - plm_update_root
     - plm_ds only: root entries and link commands (see Dual-stack build)

Short prefixes
~~~~~~~~~~~~~~

A prefix of length L up to 16 covers 2^(16-L) segment entries. The expansion
unit keeps a private RAM with the stored length of every segment entry and
sixteen private RAMs of {valid, next hop}, one per length from /0 to /15.
Reading the sixteen RAMs in parallel gives the covering prefix of any range in
one cycle, so the unit never reads the segment.

- Insert rewrites every entry of the range whose stored length is below L, or
  that is invalid.
- Modify rewrites the entries whose stored length is L.
- Delete rewrites the entries whose stored length is L with the longest
  shorter prefix that covers the range, or marks them invalid.

A run writes only the prefix RAM, one entry per slot, and skips entries that
need no write. The stored-length RAM holds four entries per word, so a run
scans four entries in every advancing cycle. Part-one roots are written only to the root RAM, so a run never
overwrites a root pointer.

Trie and bank changes
~~~~~~~~~~~~~~~~~~~~~

A node is one RAM word, so a change that fits in one node, one result word or
one bank entry is written in place and is its own publish write. A change to a
child array or a result bucket is made in a newly allocated block, filled off
to the side, and published by one write of the word that points to it: the
parent node, or the root RAM entry for a PL1 node. The old block is freed
through the hold-back queue.

.. list-table::
   :header-rows: 1

   * - Command
     - Order of writes
   * - trie insert /17 to /24
     - new bucket with the next hop inserted; new child array and PL1 node
       where the path is missing; publish the node, the parent or the root
   * - trie delete
     - new bucket without the entry; if the node empties, a new child array
       without it, and so on up to the root; one publish write at the highest
       changed word
   * - trie modify
     - rewrite the one result word
   * - long insert, hash bit already set
     - bank entry (after any cuckoo moves); count + 1
   * - long insert, hash bit clear
     - new bucket with count 1 and any dummy nodes; bank entry; publish the
       node with the hash bit set
   * - long delete, count above one
     - remove the bank entry; count - 1
   * - long delete, last under its position
     - new bucket without the count; publish the node with the hash bit clear
       (or remove the emptied nodes); remove the bank entry
   * - long modify
     - rewrite the one bank entry

Every bank op starts with a read of its two home buckets in one slot. The
words return LAT_BANK advances (two) after the slot, at the advance that ends
the compare stage of the slot's bubble. The bank unit registers them there and
compares them with its key in the next advance. By then a lookup may sit in
the compare stage, so the bank unit takes the stash answer that the bank
registered from the bubble's compare stage and holds for that one advance.
The bank unit waits for the answer to be flagged valid, which in this schedule
never costs an advance. The bank unit testbench checks this with a lookup in
every cycle but the slot (``make unit_bank``, run small_busy).

A cuckoo move first writes the moved entry into its other bucket and then
overwrites its old place, so a lookup finds it in one of the two at every
moment. The bank unit plans the whole move path with reads before it writes
anything. It runs two walks at once, one starting in each sub-table, and they
read opposite sub-tables so both fit in one slot. The victim way comes from
an LFSR that steps only with walk steps, so the outcome depends only on the
command sequence. An insert goes to the stash when neither of its two walks
of up to four moves finds room, and a walk ends early when it would return to
a bucket it already holds.
The two writes of a move and the filling of a new block before its
publish are the orderings that matter. The protocol model shows that the
bank entry and the hash bit may be written in either order, because the bit
only enables the probe and entries match exactly.

A command checks existence, bank space and allocation before its first
visible write. When it fails, blocks it already allocated are freed at once,
because no lookup can have reached them, and nothing visible has changed.

Command fence
~~~~~~~~~~~~~

Only one command is visible at a time. When a command completes, the engine
records the sequence count of lookups accepted so far. The first visible write
of the next command waits until the resolver has retired all of those
lookups. Reads and private work of the next command go on during the wait.

An update write sits in the engine's port register until the RAM's next slot
takes it, up to four advancing cycles later, and a lookup accepted in that gap
still reads the old word. So the engine keeps at most one access outstanding,
and a command completes only after the slot that takes its last visible write.
In the same way a block unlinked by a publish is freed only after the slot
that takes the publish. The pipeline model in doc/protocol.rst found both
rules.

The worst cases are below, counted with a place of 20 slots, a find of 2, a
remove of 3, an allocation of 2 and a free of 1. A copied bucket costs one
read per old word and one write per new word, so the 60-entry rows carry 20
words of copy each way. The budget above /16 is 96 slots.

.. list-table::
   :header-rows: 1

   * - Command
     - Slots
   * - long delete, last prefix under its position, node with 60 entries
     - 62
   * - trie insert into a PL1 node whose bucket goes from 59 to 60 entries
     - 53
   * - trie delete, 60 to 59 entries
     - 53
   * - long insert with the hash bit clear, 60th entry of the node
     - 53
   * - long delete emptying a child of a 16-node array
     - 52
   * - long insert creating a PL2 dummy child in a 15-node array
     - 47
   * - 16-child array copy, insert and delete
     - 46 and 45
   * - long insert creating PL1 and PL2 dummy nodes
     - 34
   * - long insert with the hash bit set
     - 31
   * - long delete cascading to the root entry
     - 22
   * - trie insert and delete cascading to the root entry
     - 16 and 14

An expansion run takes at most 2^(16-L) + 2 slots. A bank place takes 3
slots, plus 2 for every cuckoo move.

Allocator
---------

Each of the PL1, PL2 and result RAMs has a buddy allocator, and in plm_ds
so have PL3, PL4 and QL1 to QL4 (QL1 like PL1, the others like PL2). In
plm_ds the root unit also allocates, so plm_alloc_mux puts it behind the
engine in front of the allocator. Child arrays come
from blocks of 1, 2, 4, 8 or 16 nodes and buckets from blocks of 1 to 32
words, in powers of two. Every class has a doubly linked free list through the
first word of its free blocks, with its head in registers. An allocation takes
the head of its class, splits the smallest larger free block, or takes fresh
memory at the high-water pointer. The free and class state of every smallest
block sits in a private RAM of the allocator. List links are read and written
through the slot port of the RAM they live in, and the update engine has
priority on that port.

Fresh memory is taken at the high-water pointer one block of the largest
class at a time (one PL1 node, 16 PL2 nodes or 32 result words) and split, so
it is always aligned and every buddy lies below the high-water pointer. The
first word of a free block holds {next valid, next, prev}. The head of every
class and the head's successor are kept in registers, so an allocation needs
no RAM access before it is answered, and the list repair follows in later
slots. The private state packs the {free, class} of eight smallest blocks
into each word. PL1 has no private state, because its blocks never split or
merge.

A freed block enters the hold-back queue tagged with the lookup sequence count
at the time of the free request, which comes after the unlinking write. The
queue is a ring released strictly oldest first, once the resolver has retired
every lookup counted in the tag. Blocks freed at once (those no lookup has
reached) pass through the same queue already marked as retired, so blocks
reach their free lists in the order they were freed. A full hold-back queue
stalls the engine and never drops a block. The allocator reports
``holdback_empty`` only when the queue is empty and every pool has finished
its releases, merges and reserve refills. The engine waits for it before each
allocation, so the allocator's answers depend only on the command sequence
and never on lookup traffic.

Here is why the wait matters. Take a pool with no fresh memory left whose
only free block is the pair 0-1, and a delete that has just unlinked node 8
while node 9 stays in use. Insert A then needs one node and insert B two
(ignoring the reserve). If A could allocate while node 8 was still held, A
would split the pair when lookups are in flight and B would answer no space,
while without lookups A would take node 8 and B the pair. Because A waits for
``holdback_empty``, node 8 is always back on its list first, and both inserts
succeed whatever the traffic. The ``traffic_independence`` test runs one
command stream with and without lookups and compares every status.

The wait costs slots. Releasing a block takes one write to push it onto its
list and up to five accesses for every merge with a free buddy (read the
buddy's links, read and write its predecessor, read and write its successor),
and refilling a reserve one read. A released result block can merge five
times, so up to 26 result-RAM slots, and a PL2 array four times (21 slots).
The worst-case slot rows include these merges (``merge_budget``).

Each pool keeps one reserve block per class for deletes. An allocation for a
delete tries the free lists first and then the reserve. Empty reserves are
refilled before ordinary allocations are served, largest class first. An
allocation that finds no block waits for the hold-back queue to drain before
it fails, and a delete never fails.

Register block
--------------

plm_csr is the AXI4-Lite slave of the plm_v4 top. Software builds a command
in staging registers and pushes it into a 16-entry command FIFO in front of
the update engine. Completions collect in a 16-entry completion FIFO that a
read of the pop register drains. A full completion FIFO stalls the engine,
and a push to a full command FIFO is answered with SLVERR and sets a sticky
error bit. The block also counts failed commands per status, mirrors the
occupancy outputs of plm_core and raises a level interrupt. Its registers are
specified in the interface document.

Reset and initialization
------------------------

Reset clears all control state, one cycle after ``rst_n`` as described under
Freeze and the output buffer, so ``rst_n`` must be low for at least two
cycles for the status outputs to show their reset values by the time it
rises. After reset the update units run an initialization sweep that writes
every segment entry and every bank bucket empty and clears the private copy,
using every advancing cycle. Stash valid bits, allocator registers and the
high-water pointers are reset, so the allocator never reads its private
state above the high-water pointer. The lookup port stays not ready until
the sweep ends.

Sequence numbers
----------------

The front end counts accepted lookups and the resolver counts retired ones,
both modulo 256. A lookup retires when it is pushed into the output buffer,
after its last RAM read. At most 20 lookups are in flight (32 in plm_ds). A waiter for count
c latches that c has been reached as soon as the retire count minus c, modulo
256, falls below 128, so an idle period cannot wrap it.

Dual-stack build
----------------

plm_ds is plm_core with the ``DUAL_STACK`` parameter set. It adds IPv6 next
to the same IPv4 table and shares every unit. An IPv6 lookup walks two tries
at once. Part one holds /17 to /32 in the levels PL1 to PL4 and starts at
the segment root pointer like IPv4 (PL1 and PL2 hold nodes of both
families). Part two holds /33 to /48 in the levels QL1 to QL4 and starts at
the root hash, an exact-match table on the first 32 address bits. Sixteen
IPv6 long banks (/49 to /64) hang off part two, and four link banks hold
the prefixes longer than /64.

IPv6 tables
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Structure
     - Lengths
     - Indexed by
     - Entry
   * - segment, IPv6 half
     - /0 to /16
     - family bit and key bits 127 to 112
     - as IPv4
   * - PL1 to PL4
     - /17 to /32
     - segment root pointer
     - trie node, hash bitmap always zero
   * - root hash
     - none
     - H3 hash of the first 32 bits
     - {valid, 32 key bits, QL1 pointer, four 8-bit link lengths}, 83 bits
   * - QL1 to QL4
     - /33 to /48, hash bits for /49 to /64
     - QL1 pointer of the root entry
     - trie node
   * - IPv6 long banks, one per length
     - /49 to /64
     - H3 hash of the first L bits
     - {valid, first 64 key bits, next hop}, 85 bits
   * - link banks 0 to 3
     - /65 to /128
     - H3 hash of the first L bits and L
     - {valid, 128 key bits, length, next hop}, 157 bits

The segment RAMs are twice as deep in plm_ds, and the family bit is the top
address bit, so each family has its own 64K half. The expansion unit keeps
its private copy the same way.

A QL node at depth d covers key bits d to d+3 (QL1 has d = 32, QL4 has
d = 44). Its hash bitmap follows the rule of part one with TEL = 48, so
position p of length a carries the bank of length CL = 97 - a. The /64 bank
hangs off the /33 positions of QL1 and the /49 bank off the /48 positions of
QL4. QL4 nodes have no children. Part-one nodes of IPv6 never carry hash
bits, because /33 and longer live in part two.

The root entry of a /32 exists while any prefix longer than /32 lies under
it, and it always points to a QL1 node. Its link lists up to four lengths
above /64 that occur under the /32, with 0 for a free slot. Link bank j holds
the prefixes whose length sits in slot j of their own /32, so one bank holds
many lengths and its entries carry the length. The bank index is the H3 hash
of the masked 128-bit key followed by the 8-bit length.

The link counts live in a private RAM of plm_update_root, one word of four
counts per QL1 node address, because the root entry of a /32 and its QL1
node keep their addresses for life. Lookups never read the counts, so the
RAM has no slot port. A QL1 bucket therefore holds only next hops and hash
counts like any other bucket, a QL1 node without bits has none, and the
largest bucket of either part is 60 entries (30 next hops and 30 hash
counts) in 20 words of a 32-word block.

IPv6 lookup
~~~~~~~~~~~

Part one and part two walk in parallel, because the root hash depends only
on the key. Only IPv6 lookups probe the root hash, and the link and IPv6
banks are reached only through it, so an IPv4 key never meets an IPv6
entry. The root hash is probed in stage 2 and gives the QL1 pointer and
the link lengths in stage 6. The link banks are probed in stage 7 with the
key masked to each listed length. Their hash needs the length, so the probe
hashes the first 64 bits in stage 1 and adds the rest in stage 6, once the
lengths are known. Only one copy of the last 64 key bits is carried on to the
compare stage, where each link bank masks it to its own length again. The probe of a slot is skipped when its length is 0.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work in plm_ds
   * - 1
     - key registered, segment read, hashes of the IPv4 banks, the IPv6
       banks, the root hash and the first 64 bits of the link keys
   * - 2 to 6
     - root hash probe, root entry in stage 6
   * - 3, 8, 13, 17
     - PL1 to PL4 read issued (latency 3, 3, 2, 2)
   * - 6, 10, 15, 20
     - QL1 to QL4 read issued (latency 2, 3, 3, 3)
   * - 6 to 11
     - link keys and hashes (6), link bank probes (7 to 11)
   * - 7 to 16
     - IPv4 long banks, as in plm_v4
   * - 9, 14, 19, 24
     - IPv6 banks issued, four lengths after each QL level (/61 to /64 after
       QL1, /49 to /52 after QL4)
   * - 25 to 28
     - result read of the deepest match over both parts (latency 3), lane
       select
   * - 29
     - longest of the segment, trie, IPv4 bank, IPv6 bank and link
       candidates
   * - 30
     - pushed into the output buffer

A trie level takes its RAM's latency plus two stages, one for the masks and
one for the add.

A match in part two is always longer than one in part one, so the trie
candidate is the part-two match when there is one and the part-one match
otherwise, and one result read serves both. IPv4 lookups take the same
stages and leave at the same depth, 31 cycles after acceptance with the
response ready held high. Every earlier candidate waits in registers for
stage 29.

IPv6 updates
~~~~~~~~~~~~

The engine sorts a command by family and length.

.. list-table::
   :header-rows: 1

   * - Lengths
     - Where
     - Handling
   * - /0 to /16
     - segment, IPv6 half
     - expansion unit, as IPv4
   * - /17 to /32
     - part one, PL1 to PL4
     - trie change as IPv4, over four levels
   * - /33 to /48
     - part two, QL1 to QL4
     - root entry ensured, then a trie change below the QL1 node
   * - /49 to /64
     - IPv6 bank L - 49, hash bit in QL level of length 97 - L
     - root entry ensured, then a long change as IPv4
   * - /65 to /128
     - link bank of the length's slot
     - plm_update_root, including the root entry

A trie change over four levels works as over two. An insert may create a
chain of nodes below the deepest existing one. Each new node below the first
sits alone in a new one-node array, and the first goes into a copy of its
parent's child array, so the command still publishes with one write (the
parent node, or the segment root for a new PL1 node). A delete that empties
a node removes it from its parent's array, and the removal climbs while the
parent empties too. In part two the QL1 node plays the part of the PL1
node, except that it is never created or removed by a trie change.

plm_update_root owns the root hash and the link banks. Before an insert of
/33 or longer it finds the root entry, or creates it. Creation allocates a
QL1 node, writes it with no bits, clears its word of link counts, and then
places the root entry (its publish write). An entry that points to an empty
node changes no answer. After a command that may have emptied the QL1 node,
the unit removes the root entry and frees the node if the node has no bit
left and every link count is zero. The same release undoes a root entry
created by an insert that then fails, so a failed command still changes no
answer. The root entry itself is removed by a write inside the releasing
command, and only the QL1 node passes through hold-back.

A link insert takes the slot that already holds its length, or else the
first free slot, and fails with link full when all four slots hold other
lengths. The search for a free slot starts at the slot given by the XOR of
the sixteen 2-bit fields of the /32 and wraps around. With a fixed start,
every /32 that has a single length above /64 would put it in link bank 0,
which would fill while the other three stay empty. It places the bank entry,
adds one to the slot's count, and for a newly taken slot writes the root
entry with the length last, so the bank entry is there before any lookup
probes for it. A link delete removes the bank entry and subtracts one from
the count. When the count reaches zero it first clears the slot in the root
entry and then removes the bank entry, so no lookup probes a slot whose
entry is half gone. A slot is free again as soon as its length is cleared. A
link modify rewrites the bank entry in place.

The root entry and its QL1 node are removed together, and only when the
node has no internal, hash or external bit and all four link counts are zero.
So a /48 and an /80 under one /32, followed by a delete of the /48, leave
the QL1 node with its link count and the /80 reachable.

A command frees at most one result block. A trie delete replaces one
bucket, and a root release frees only the QL1 node, whose bucket went with
its last bit. The worst IPv6 command is therefore the IPv4 one (a 60-entry
bucket copied right after a delete whose freed block merges five times) plus
the root find, which adds a few slots and stays well under the limit of 96.

