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
     - 247,651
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

The worst setup slack over the whole design is +799 ps, on the path from the
stash valid flops to the ``stash_used`` output port. The worst
register-to-register path has +928 ps, from the victim LFSR of
plm_update_bank to a bank port address.

.. list-table::
   :header-rows: 1

   * - Paths ending in
     - Slack (ps)
   * - plm_update_bank
     - 928
   * - plm_update_engine
     - 1,037
   * - plm_trie_walker
     - 1,077
   * - plm_allocator
     - 1,101
   * - plm_update_expand
     - 1,106
   * - plm_resolver
     - 1,289
   * - plm_frontend
     - 1,367
   * - plm_hash_probe
     - 1,411
   * - plm_segment
     - 1,620

The paths the plan singled out were looked at in the report. Every path of the
trie walker, which holds the popcount and child pointer add, has at least
1,077 ps of slack. The bucket and stash compares fit within the bank stage,
where every path has at least 1,411 ps. The worst path out of a macro,
through the tile select, has 1,112 ps. The worst path from the advance flop
through its buffer tree has 1,265 ps. The RAM address and chip enable fanout
to up to 448 macros is buffered and met, and every resolver path, the
longest-candidate select included, has at least 1,289 ps. The update
engine's control has at least 1,037 ps. None of these needed a change. The
margin left for wires after placement is not known, so the real check is
``make pnr``, which does not exist yet.
