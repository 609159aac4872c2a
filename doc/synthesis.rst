Synthesis and timing
====================

The full-size plm_core is synthesized by the stock OpenROAD flow on ASAP7
(``make synth``, configuration and constraints in syn/). The frontend is
slang, the synthesis options are ``-noabc``, and every array above 4,096 bits
is tiled from fakeram7_2048x39 macros by plm_ram. Timing is then checked at
the slow corner (RVT, SS libraries) with OpenROAD after pre-placement
buffering (``repair_design -pre_placement``). No placement, clock tree or
wire parasitics are included, so the figures show logic depth and fanout,
not wire delay.

Paths from ``rst_n`` are excluded before placement. The reset net has no
buffer tree yet, so those paths would only show its unbuffered fanout. They
must be timed after placement. The ports carry 30% of the period as input and
output delay.

Size
----

.. list-table::
   :header-rows: 1

   * - Item
     - Count
   * - standard cells
     - 246,338
   * - fakeram7_2048x39 macros
     - 1,049

.. list-table::
   :header-rows: 1

   * - RAM
     - Macros
     - Words x bits
   * - result
     - 448
     - 448K x 40
   * - PL2 nodes
     - 264
     - 176K x 117
   * - PL1 nodes
     - 96
     - 64K x 117
   * - long banks, sub-table 0 and 1 (8 banks each)
     - 48 and 48
     - 1K x 212 per bank and sub-table
   * - private next hops of /8 to /15
     - 34
     - 2^k x 21
   * - segment root and prefix
     - 32 and 32
     - 64K x 18 and 64K x 26
   * - allocator state, result and PL2
     - 28 and 11
     - eight blocks per 32-bit word
   * - private stored lengths
     - 8
     - four entries per word

The result RAM uses two 39-bit columns for a 40-bit word, so nearly half of
its 448 macros is unused width. Packing or another macro shape would save
about 220 macros.

Timing at 425 MHz (2,353 ps), slow corner
-----------------------------------------

The worst setup slack over the whole design is +767 ps, on the path from the
stash valid flops to the ``stash_used`` output port. The worst
register-to-register path has +899 ps, from the cuckoo walk level in
plm_update_bank to the bank port write data.

.. list-table::
   :header-rows: 1

   * - Paths ending in
     - Worst path end
     - Slack (ps)
   * - plm_update_bank
     - bank port write data
     - 899
   * - plm_update_engine
     - PL1 node register
     - 988
   * - plm_allocator
     - PL2 pool port address
     - 1,027
   * - plm_trie_walker
     - PL2 hash bitmap after the node read
     - 1,028
   * - plm_update_expand
     - run scan word
     - 1,156
   * - plm_resolver
     - response next hop
     - 1,289
   * - plm_frontend
     - accept count
     - 1,367
   * - plm_hash_probe
     - bank macro write enable
     - 1,463
   * - plm_segment
     - root macro chip enable
     - 1,607

The paths the plan singled out were looked at in the report. The popcount and
child pointer add of a trie level has about 1,028 ps of slack. The bucket and
stash compares fit within the bank stage. The worst path out of a macro (a
PL2 macro read through the tile select into the allocator's list head) has
1,122 ps. The advance flop reaches its loads through five buffer levels and
the ready output with 1,221 ps to spare. The RAM address and chip enable
fanout to up to 448 macros is buffered and met, and the longest-candidate
select in the resolver has 1,289 ps. None of these needed a
change. The margin left for wires after placement is not known, so the real
check is ``make pnr``, which does not exist yet.
