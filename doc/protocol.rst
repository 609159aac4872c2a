Protocol models
===============

The update and lookup protocol is checked with three Murphi models that run
in rumur. The first model (model/plm_commands.m) works at the level of
messages and events: commands, allocations, frees, completions, lookup
accepts and retirements. The second model (model/plm_pipeline.m) steps the
lookup pipeline of plm_v4 cycle by cycle with the update slot, the freeze and
the update engine's writes for each command kind. These two were written
from the Lookup pipeline, RAM read pipeline, Update path, Command fence,
Allocator and Sequence numbers sections of the architecture document and the
Lookups while a command runs section of the interface document. The third model
(model/plm_root.m) covers what plm_ds adds on top: the IPv6 root entries,
the link slots and their counts, and the QL1 node that a root entry owns.
All three are small enough to be checked exhaustively.

The models are run from the repository root with ``make model``, which the
top Makefile takes from model/model.mk (``make -f model/model.mk model`` works
alone too).

The recipe generates the C verifiers in build/model, compiles them with
``gcc -O2 -mcx16`` and fails unless every run reports no error. It is not
part of CI, and rumur comes from the Debian package of the same name.

Commands and retirement
-----------------------

plm_commands.m contains the command queue, the update engine running one
command at a time, the allocator with its hold-back queue, the completion
queue and the lookups in flight. The engine and the allocator talk through a
one-entry request and reply channel, and a reply that the engine's state does
not expect is an error. A lookup is accepted with the current accept count
and retires in order, and every retirement updates the fence and every
hold-back entry. A waiter latches that its count has been reached when the
retire count minus its tag, modulo the count range, is below half the range.

The engine takes each command through these states: decode, allocation,
fence wait, visible writes, frees through hold-back and completion. Decode
picks one of the command shapes below from what the table allows, so every
shape meets every state of the queues.

.. list-table::
   :header-rows: 1

   * - Shape
     - Stands for
     - Steps
   * - in place
     - modify, long insert or delete that keeps its hash bit
     - two visible writes
   * - grow
     - insert that builds a missing path
     - one or two allocations, bank entry, publish
   * - copy
     - copy-on-write of a bucket or child array, insert or delete
     - allocation, publish, old block to hold-back
   * - unlink
     - delete that removes one or two blocks
     - publish, each block to hold-back
   * - bank full
     - insert refused after allocation
     - allocation, immediate free
   * - refused
     - not found, already present, bad command
     - completion only

Blocks are a scalarset, so rumur merges states that differ only by block
names. One block is kept as the reserve for deletes. An allocation that finds
no free block waits while blocks are held back, and answers no space only when
the hold-back queue is empty. A released or immediately freed block refills the
reserve first.

Each lookup in flight carries ghost state, which is the set of blocks that were
live at any time during its flight and a flag for having seen a visible write.
The checks are:

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - block ownership
     - an allocated block is reachable by no lookup in flight, and a released
       hold-back entry has no counted lookup in flight
   * - one command per lookup
     - a lookup that saw a write of one command never sees a write of the next
   * - order
     - responses retire in accept order, completions leave in command order
   * - fence
     - the fence never passes while a counted lookup is in flight
   * - delete never answers no space
     - assertion on the allocation reply of a delete
   * - progress
     - from every state the engine can return to idle, the hold-back queue
       can drain and the completion queue can empty (rumur liveness)

Lookup traffic can stop for good at any point, so the progress checks also
cover a long idle period. Deadlock detection is on.

The model is cut to three blocks, a hold-back queue of two entries, command
and completion queues of one entry and two lookups in flight. Counts run
modulo 6, which keeps the lookups in flight below half the range exactly as
the at most 20 lookups in flight of plm_v4 (32 of plm_ds) do against 256.
All counts are stored relative to the retire count, which merges states that
differ only by an offset.

Pipeline cycle by cycle
-----------------------

plm_pipeline.m has the slot phase counter, the registered advance, the
two-entry output buffer and one tracked lookup that follows the plm_v4
schedule of the Lookup pipeline and RAM read pipeline sections of the
architecture document. The lookup issues its reads in the stages below. A
read of a latency-2 RAM reaches the macros at the issue advance, and a read
of a latency-3 RAM goes through the RAM's request register and reaches them
one advance later. The lookup sees each word as it is at that moment.

.. list-table::
   :header-rows: 1

   * - Read
     - Issued in stage
     - Latency
     - Reaches the macros in stage
   * - segment and root
     - 1
     - 2
     - 1
   * - PL1
     - 3
     - 3
     - 4
   * - /29 bank buckets
     - 7
     - 2
     - 7
   * - PL2
     - 8
     - 3
     - 9
   * - /29 stash compare
     - 9
     - flops
     - 9
   * - result
     - 13
     - 3
     - 14

The lookup resolves in stage 17 and is pushed into the output buffer in
stage 18.

An update write to a RAM whose reads are issued in stage s is taken by the
slot only in an advancing cycle whose phase is (s + 3) mod 4, which is the
cycle in which the update bubble sits in stage s. A latency-2 RAM writes the
word at that advance. A latency-3 RAM takes the write into its request
register and writes it at the next advance, so the write keeps its place
between the lookup reads before and after the bubble. Stash writes land in
any advancing cycle because the stash is held in flops. The engine's port
register holds one visible write at a time, and the engine issues the next
one as soon as the slot has taken the previous one.

The table is made of two keys that share their first 28 bits and the
prefixes on their path:

.. list-table::
   :header-rows: 1

   * - Prefix
     - Held in
   * - 10.0.0.0/8
     - the one segment entry of the model
   * - a /20
     - the PL1 node and its bucket
   * - a /24
     - a one-node child array in PL2 and its bucket
   * - a /29 matching each key
     - the /29 bank, hanging off the /20 position of PL1

The /29 bank has one shared sub-table 0 bucket for both /29s, a sub-table 1
bucket for each and a stash of one entry, every bucket holding one entry.
There is one PL1 block, one PL2 block and three result blocks, so a freed
node is always reused by the next command that needs one.

The engine picks any insert, delete or modify the table allows and plans its
writes in the order of the write-order table:

.. list-table::
   :header-rows: 1

   * - Command
     - Writes in the model
   * - /8 insert or delete
     - segment entry
   * - /20 modify
     - result word
   * - /20 insert or delete
     - new bucket filled off to the side, then node publish or root publish
   * - /24 insert
     - new child array and bucket, then PL1 node or root publish
   * - /24 delete
     - PL1 node or root publish, child array and bucket to hold-back
   * - /29 insert, hash bit set
     - bank entry (or cuckoo move and entry), then count + 1
   * - /29 insert, hash bit clear
     - new bucket and dummy node, bank entry, then node or root publish
   * - /29 delete, other /29 remains
     - bank entry removal, then count - 1
   * - /29 delete, last one
     - new bucket, node or root publish, then bank entry removal
   * - /29 modify
     - bank entry

A cuckoo move writes the moved entry into its sub-table 1 bucket and then
overwrites the shared bucket with the new entry. Blocks freed by a publish go
to hold-back in the advance in which the slot takes the publish, and the
completion is offered in the advance in which the slot takes the last write,
as plm_update_access reports a write done. For a latency-3 RAM that is one
advance before the write reaches the macros. The fence count is recorded when
the completion is offered, and software takes it in the same cycle.

Only one lookup is tracked at a time, and it may be accepted in any
advancing cycle outside the update slot. Other lookups matter only through
the fence and the hold-back queue, so the model releases a waiter at the
earliest time the tracked lookup allows. That is the hardest case for the
protocol, because a later release only delays the next write or reuse. A
lookup accepted in the same cycle as a fence record or a free request is not
counted by it, as in the design where the accept count register includes it
from the next cycle. The engine runs as fast as the slots allow and may stall
in any advancing cycle.

The checks are:

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - answer
     - at resolve, the answer equals the answer of one of the tables from the
       last completion taken before the accept to the command in flight
   * - one command per lookup
     - a lookup that has read something and then sees a write of one command
       never sees a write of another. A lookup sees a write from the advance
       in which the slot takes it, because from then on the write is ahead of
       every read that the lookup has yet to make of that RAM
   * - no read after reuse
     - every node and bucket read finds a live, unlinked or held block, never
       a free or newly allocated one
   * - schedule
     - a write never reaches the macros of a RAM in the same cycle as a read
       of the tracked lookup
   * - output buffer
     - no push into a full buffer, no pop from an empty one, occupancy is
       2 minus the next advance
   * - latency
     - the tracked lookup leaves the output buffer exactly 19 ready cycles
       after its acceptance cycle (the model counts 20, the acceptance cycle
       included)

Lost, duplicated and reordered responses are not checked here, because the
model keeps the pipeline as a shift register and the buffer as a count with
the position of the tracked lookup. Freezes are tried only while the engine is
idle and no write waits in a request register. A frozen cycle changes nothing
but the buffer and the ready count, so this loses no table behaviour and
still puts freezes at every stage of the tracked lookup. Two constants
(``COMPLETE_AFTER_SLOT`` and ``FREE_AFTER_SLOT``) switch the model to a
completion, or a free request, made as soon as the last write is issued
rather than after the slot has taken it.

What the first two models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Banks /25 to /28 (issued in stage 12, stash compare in 14), which repeat
  the gating of the /29 bank one trie level lower.
- Expansion runs over more than one segment entry. Each entry is its own
  publish write, so one entry shows the ordering.
- Short modify, /24 modify and a modify of the second /29.
- Allocation failure and the delete reserve in the pipeline model. The
  commands model covers both.
- Buddy classes, splitting and merging. Both models have one block size.
- Reset and the initialization sweep.
- The engine's own reads through the slot ports, and with them the return
  of a latency-3 read three advances after its slot. The engine plans from
  the RAM contents once its previous write has reached the macros.

Root entries and link slots
---------------------------

plm_root.m was written from the IPv6 tables, IPv6 lookup and IPv6 updates
sections of the architecture document and the Dual-stack core and Lookups
while a command runs sections of the interface document. It models the
design in which the link counts sit in a private RAM of plm_update_root and
a QL1 node without bits has no bucket.

The model holds one /32 with these structures:

.. list-table::
   :header-rows: 1

   * - Structure
     - In the model
   * - root entry
     - valid, QL1 block and four slots, each free or holding one of five
       lengths above /64
   * - QL1 node
     - one bit per block standing for all its internal, hash and external
       bits, set while a /48 lies below the /32
   * - link banks
     - an entry for each of two routes of every length, with the slot whose
       bank holds it
   * - link counts
     - a word of four counts per QL1 block, used only by the engine
   * - QL1 allocator
     - one block that is free, allocated, live or held back, and for a held
       block the lookups it waits for
   * - lookups
     - two in flight, each for an address under the /48 and under route 0
       of every length

Five lengths let the fifth one meet link full, and two routes give counts
above one. Route 1 never matches a lookup, which loses nothing because the
routes are interchangeable. Slots, blocks and lookups are scalarsets. The
root hash and the link banks start empty as after the initialization sweep,
while the QL1 RAM and the count RAM start with stale contents (every node
with bits, every count 1), because the architecture document lists no
sweep of either.

The engine takes one command at a time and makes its writes in the order
of the IPv6 updates section, one rule step per write:

.. list-table::
   :header-rows: 1

   * - Command
     - Writes in the model
   * - root creation, before an insert under a /32 without a root entry
     - allocation once the hold-back queue is empty, empty QL1 node (its
       count word cleared), then root entry with four free slots
   * - link insert, length already in a slot
     - bank entry in that slot's bank, count + 1
   * - link insert, new length
     - bank entry in a free slot's bank, count + 1, then the length into
       the slot
   * - link insert, four other lengths in the slots
     - none, link full
   * - link delete, more routes of the length left
     - bank entry removed, count - 1
   * - link delete, last route of the length
     - slot cleared, then bank entry removed, count - 1, then the release
       check
   * - trie insert
     - QL1 node published with its bit
   * - trie delete
     - QL1 node published without its bit, then the release check
   * - release, node without bits and every count zero
     - root entry removed, then the QL1 node to hold-back, tagged with the
       lookups in flight
   * - insert refused by a full root hash
     - none, the new node passes hold-back as already retired
   * - insert refused after a creation (full link or IPv6 bank, or a trie
       node that cannot be had)
     - release as above
   * - insert refused under an existing root entry
     - none

The outcome of an insert is chosen when the engine takes it, so the table
after the command is known while it runs. Count updates, the release
check, the free request and the completion are private to the engine and
are folded into the write before them. The first write of a command waits
for the command fence, which every completion records, refused commands
included.

A lookup takes three steps. It reads the root entry (the root hash probe of
stages 2 to 6, merged with the accept), reads the QL1 node (issued in stage
6), and probes the link banks for the lengths it found in the root entry
(issued in stage 7), after which it has no read left and retires. The root
hash, QL1 and the link banks have latency 2, so each of these reads reaches
the macros in its issue stage. Any number of command steps may fall between
these steps, which is more than the slot schedule allows, so the model
covers every placement of the update slots. The deeper QL levels, the IPv6 banks
and the result read are folded into the QL1 read. Copy-on-write and
hold-back protect them as they protect PL2 and the result RAM in the other
two models.

The checks are:

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - answer
     - after the probe, the answer equals the longest match of the
       committed table at the accept or of the table after the command in
       flight (the one running at the accept, or else the next one taken)
   * - no read after free
     - a QL1 read finds a live or held block, and never one that reached
       its free list after the lookup read the root entry
   * - counts
     - between commands, the count of every slot equals the number of
       entries in its bank, and a slot holds a length exactly when its
       count is not zero
   * - root entry
     - between commands, a root entry has a bit or a non-zero count, the
       RAMs hold the committed table, and the live QL1 blocks are exactly
       those of the root entries
   * - slots
     - at every step no length is in two slots, no link entry outlives its
       root entry and no more than four lengths have entries. Between
       commands every entry sits in the bank of its length's slot
   * - progress
     - the engine returns to idle and the hold-back queue drains from every
       state, also after lookups stop (rumur liveness)
   * - reach
     - cover properties that must all be hit, or the run fails: link full,
       a delete that leaves its length in the slot, four lengths in use,
       every route of a length in one slot, a full root hash, a release
       after a link delete, after a trie delete and after a failed insert,
       a QL1 read of a held block, an allocation with a lookup in flight
       and one waiting for hold-back, a write waiting for the fence, and an
       answer from the table after the command

What the root model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The start slot from the XOR of the 2-bit fields of the /32. A new length
  may take any free slot, which includes the one every start slot gives.
- Cuckoo moves, stashes and bucket choice in the root hash and the link
  banks. A bank entry is one write, and a full bank is an outcome chosen
  when the command is taken.
- Slot phases, the engine's port register and the request registers of the
  latency-3 RAMs (QL2 to QL4 and the result RAM, inside the folded reads).
  A write lands in the step that issues it. The pipeline model shows for
  plm_v4 why the completion and the free request must wait for the slot of
  the last write, and this model takes the same rule for the root unit.
- A second /32. Its root entry and QL1 node meet the first only in the
  allocator, and one /32 that releases its node and creates it again
  already reuses the block. A run with two /32s, two QL1 blocks and one
  route per length (``NETS``, ``BLOCKS`` and ``ROUTES`` at the top of the
  file) reaches 8 million states in 25 minutes without an error but does
  not finish, so it is not part of the recipe.
- Link modify and next hops, which are single writes with nothing to
  order.
- IPv4, part one of IPv6, and a QL1 allocation that finds no block.

Results
-------

``make model`` explores the whole state space of all three models without
an error. The check times below are from a run on 3 threads
(``MODEL_THREADS=3``), and they vary with the load of the machine.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Check time
   * - plm_commands
     - 1,768,216
     - 8,053,424
     - 114 s
   * - plm_pipeline
     - 17,616,296
     - 44,898,908
     - 734 s
   * - plm_root
     - 1,695,372
     - 6,083,461
     - 305 s

The pipeline model on the schedule before the RAM read pipeline had
13,399,786 states. The longer pipeline and the write that waits in a request
register add 31 percent, with the same bounds.

To make sure the checks can fail, each model was also run with one rule
broken. Every one of these runs stopped with the error shown.

.. list-table::
   :header-rows: 1

   * - Model
     - Broken rule
     - Error
   * - plm_commands
     - fence not waited for
     - lookup saw writes of two commands
   * - plm_commands
     - unlinked block freed at once instead of held back
     - block handed out while a lookup can reach it
   * - plm_commands
     - waiters not latched
     - deadlock, the fence is never reached after an idle period
   * - plm_commands
     - no delete reserve
     - delete answered no space
   * - plm_commands
     - no-space answer while blocks are held back
     - delete answered no space
   * - plm_pipeline
     - fence not waited for
     - lookup saw writes of two commands
   * - plm_pipeline
     - cuckoo move writes the new entry over the old place first
     - answer matches neither table
   * - plm_pipeline
     - completion offered when the last write is issued
     - lookup saw writes of two commands
   * - plm_pipeline
     - free request made when the unlinking write is issued
     - PL1 node read after its block was reused
   * - plm_root
     - fence not waited for
     - answer matches neither table
   * - plm_root
     - released QL1 node freed at once instead of held back
     - QL1 node read after its block was freed
   * - plm_root
     - root entry placed before the empty node is written
     - answer matches neither table
   * - plm_root
     - count word not cleared at creation
     - counts differ from the bank entries
   * - plm_root
     - release when the node has no bits, counts ignored (the rule the
       design review replaced)
     - link entry left without its root entry
   * - plm_root
     - new slot taken although a slot holds the length
     - a length in two slots

In plm_root.m every broken rule is a constant at the top of the file, and each
of those runs stops within 20 steps. Without the fence, a /48 is inserted
(creating the root entry) and a lookup reads the root entry. A refused insert
completes, and the delete of the /48 then publishes the empty node without
waiting for that lookup, which misses although the /48 is in both tables it
may answer from. Without hold-back, an insert creates the root entry and then
fails, and a lookup that read the new root entry reads the QL1 node after the
release has freed it. Placing the root entry first lets a lookup read the
stale bits of a node that was never written and hit a /48 that does not exist.
With the old release rule, an /80 is inserted and a failing insert under the
same /32 releases the root entry, leaving the /80 in its bank but unreachable.

Decisions
---------

These points are not fixed by the architecture document, and the models
assume them:

- A command completes, and its fence count is recorded, only after the
  update slot that takes its last visible write has passed.
- A block unlinked by a publish is handed to hold-back only after the slot
  that takes the publish write has passed.
- The fence count is recorded for every completion, refused commands
  included. This only delays the next command.
- The engine has at most one visible write outstanding, and plans a command
  only after the write of the command before has reached the macros.
- A released or immediately freed block refills the delete reserve of its
  class before it goes to the free list.

plm_root.m adds these:

- The QL1 RAM and the link count RAM are not swept at reset, so a root
  creation must write the empty node and clear the count word.
- An insert under an existing root entry that is refused (link full, a full
  bank, a trie node that cannot be had) writes nothing. A full root hash is
  known after the QL1 allocation and before any write, and the unused node is
  freed at once.
- The release that undoes a failed creation runs inside the failing
  command, before its completion.

Findings
--------

The first two findings change rules of the architecture document. Both come
from the same gap. An update write is registered by the engine and taken by
the RAM only in the next slot of that RAM, up to four advancing cycles later.
A lookup accepted in between reads a RAM at an early stage before the write
lands, so any event that is meant to follow the write must wait for the slot.

**Completion before the last write lands.** With the completion offered when
the engine registers its last write, the model finds this case. A /29 is
inserted into an empty table, so the last write is the root publish. A lookup
of an address under the /29 is accepted in the cycle the completion is
offered. It reads the root RAM at stage 1 before the write lands and misses.
The next command is passed by the fence at once, because the lookup is not
counted, and its bank write is seen by the same lookup. With that check
switched off, the model finds the plainer case. The /29 goes to the stash, and
a lookup of it accepted in the cycle after the completion is taken reads the
root before the write lands and misses, although the command has completed. The rule in
Command fence must read: a command completes only after the update slot that
takes its last visible write has passed, and the fence count is recorded then.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected
     - Observed with the fault
   * - Empty table. Insert 10.0.0.0/29 (a /17 to /24 insert works too, as
       long as the root publish is its last write). With resp_ready held
       high, take the completion and present 10.0.0.1 in the next cycle.
       Repeat with the insert started at each of the four slot phases.
     - hit, length 29
     - miss

**Free request before the unlinking write lands.** With the free request made
when the engine registers the unlinking write, a lookup accepted in that cycle
is not counted by the hold-back entry. It reads the old root pointer at
stage 1, and its PL1 read reaches the node at stage 4, after the block was
released. The rule in Allocator must read: the free request of a block
unlinked by a publish is made only after the update slot that takes the
publish write has passed.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected
     - Observed with the fault
   * - Insert 10.1.0.0/20 as the only prefix under 10.1.0.0/16. Delete it
       and insert 10.1.0.0/24 straight after, while 10.1.0.1 is presented in
       every accepting cycle. Repeat with the delete started at each slot
       phase.
     - every response hits the /20, misses or hits the /24, in that order
     - a lookup reads the PL1 node after its release and returns a wrong
       answer

**Request registers of the latency-3 RAMs.** PL1, PL2 and the result RAM
take a slot write into their request register and write it one advance
later. The model offers the completion, and hands the blocks unlinked by a
publish to hold-back, in the advance in which the slot takes the write, and
it finds no error. A lookup accepted in that advance reaches the RAM's issue
stage after the slot, and its read follows the write through the same
request register, so it sees the new word. A lookup already past the issue
stage reads the old word, because its read is ahead of the write in the
request register, and it was accepted earlier, so the fence and the
hold-back entry count it. The rules of Command fence and
Allocator therefore need no extra advance for the latency-3 RAMs.

**The bank entry and the hash bit may be written in either order.** The
pipeline model also passes with the bank entry written after the publish on a
/29 insert with the hash bit clear (17,692,468 states), and with the entry
removed before the publish on the delete of the last /29 (17,501,276
states). The hash bit only enables a probe and a bank entry is an exact
match, so a lookup that sees one write without the other answers from the
table before or after the command.
The order in the write-order table is kept, but it is not needed for
correctness. What must be ordered is the fill of a new block before its
publish and the two writes of a cuckoo move.

**Fence latch.** Without the latch, a waiter whose count was reached falls
back to not reached once the retire count has moved on by half the range. If
lookups then stop, the engine waits forever. The model reaches this after
three retirements and confirms the rule in Sequence numbers.

**Delete reserve and the wait for hold-back.** A delete that copies a bucket
needs a new block while the block it will free is still held back. Without
the reserve, or when no space is answered while blocks are held back, a
delete answers no space. Both rules of the Allocator section are needed.

**Statuses under lookup traffic (not model-checked).** The models have one
block size, so this case comes from working the buddy rules by hand. The
class 0 list holds block 1 at its head and block 5, block 4 is in use and
block 0 is held back. A class 0 allocation without traffic runs after block 0 is
released and merged with block 1, and takes block 5. With traffic it runs
before the release and takes block 1, so block 0 can no longer merge. A later
two-node allocation with no fresh memory then succeeds in the first case and
answers no space in the second. The same command stream can therefore give
different statuses with and without lookup traffic, which the design review
finding on full RAMs set out to rule out. The outcome is fixed if a
command allocates only after its fence is reached and the released blocks of
earlier commands have been merged.

**Root entries and link slots.** plm_root.m found no violation of the
orders in IPv6 updates. Each documented rule that it breaks in turn is
needed (see the table under Results), with two exceptions. The model also
passes with the length written into the root entry before the bank entry on
an insert (1,866,412 states), and with the bank entry removed before the slot
is cleared on the last delete of a length (1,511,892 states). A probe of a
listed length that finds no entry answers from the table without that
prefix, which is the table before the insert or after the delete, and the
entries carry their length, so a stale entry never matches another length.
As with the hash bit in plm_v4, the documented order is kept but is not
needed for correctness. What must hold is the empty node written before
the root entry, the released node passing through hold-back, the fence, and
a release only when the node has no bit and every count is zero.

A released QL1 node always has no bits and zero counts, because the release
waits for both. So the empty node write and the count clear at creation
matter only for the first use of a block after reset. Because neither RAM
is swept (see Decisions), both writes are required, and the model fails at
once without either of them.
