Synthesis and timing
====================

The full-size plm_core is synthesized by the stock OpenROAD flow on ASAP7,
for plm_v4 with ``make synth`` (syn/config.mk) and for plm_ds with ``make
synth VARIANT=ds`` or ``make synth-ds`` (syn/config_ds.mk). Both use the same
flow settings and constraints. The plm_ds configuration builds plm_core with
``DUAL_STACK`` set and the depths that plm_ds gives it, and raises the loop
limit of the slang frontend as ``make elab`` does. ``SYNTH_CORES`` sets the
number of cores the flow may use (all by default). The frontend is slang, the
synthesis options are ``-noabc``, and every array above 4,096 bits is tiled
from fakeram7_2048x39 macros by plm_ram. The flow then maps the flat netlist
to cells with ABC. Timing is checked at the slow corner (RVT, SS libraries)
with OpenROAD after pre-placement buffering (``repair_design
-pre_placement``). No placement, clock tree or wire parasitics are included,
so these figures show logic depth and fanout, not wire delay.

Paths from ``rst_n`` are excluded before placement. The reset net has no
buffer tree yet, so those paths would only show its unbuffered fanout. They
must be timed after placement. The ports carry 30% of the period as input and
output delay.

Size of plm_v4
--------------

The figures come from ``make synth`` on the current RTL. Cells and flops are
counted with every kept submodule (the plm_keep_reg copies) included.

.. list-table::
   :header-rows: 1

   * - Item
     - Count
   * - cells, macros included
     - 209,522
   * - flops
     - 35,530
   * - fakeram7_2048x39 macros
     - 788
   * - area of cells and macros
     - 2.67 mm2

The depths are those set from the full-size load, as the RAM depths section
of the verification document describes.

.. list-table::
   :header-rows: 1

   * - RAM
     - Macros
     - Words x bits
   * - result
     - 282
     - 288,768 x 60
   * - PL2 nodes
     - 231
     - 157,696 x 117
   * - PL1 nodes
     - 45
     - 30,720 x 117
   * - long banks, sub-table 0 and 1 (8 banks each)
     - 48 and 48
     - 512 x 212 per bank and sub-table
   * - private next hops of /8 to /15
     - 34
     - 2^k x 21
   * - segment root and prefix
     - 32 and 32
     - 64K x 18 and 64K x 26
   * - allocator state, result and PL2
     - 18 and 10
     - eight blocks per 32-bit word
   * - private stored lengths
     - 8
     - four entries per word

A result word of three next hops fills 60 of the 78 bits of its two macro
columns (77 percent). With two next hops per word the same load needs 413,696
result words, which is why the word holds three lanes. The bank sub-tables use
a quarter of their macros' depth, because 512 buckets are what the load needs
and a macro is 2,048 deep.

Timing of plm_v4 at 425 MHz (2,353 ps), slow corner
----------------------------------------------------

The worst setup slack over the whole design is +826 ps, from a stash valid
flop ``stash_valid_q`` of a long bank in plm_hash_probe to the output port
``stash_used``. It arrives at 821 ps and is required at 1,647 ps, after the
706 ps output delay. The path counts a bank's valid stash entries. Both tops
take ``stash_used`` into a register of plm_csr, so in the tops this path ends
at a register with the whole period, not at a port.

The worst register-to-register path has +905 ps, from the walk level register
``level_q`` of plm_update_bank to its path index register. Of the 400 worst
endpoints, 10 are ``stash_used`` bits and the other 390, from +905 to +936 ps,
all start at ``level_q``. They end in the walk's own registers (path word,
path index, level, random state, entry counts) and in the bank port address,
write data and request registers. The worst path out of a macro has +1,165 ps,
from the stored-length RAM of plm_update_expand back to its own address, and
the worst path from the advance flop has +1,308 ps, to ``req_ready``.

The worst path ending in each unit is as follows.

.. list-table::
   :header-rows: 1

   * - Paths ending in
     - Slack (ps)
   * - plm_update_bank
     - 905
   * - plm_segment
     - 1,022
   * - plm_trie_walker
     - 1,058
   * - plm_update_engine
     - 1,066
   * - plm_allocator
     - 1,098
   * - plm_update_expand
     - 1,165
   * - plm_resolver
     - 1,220
   * - plm_hash_probe
     - 1,287
   * - plm_frontend
     - 1,355

We expected the following paths to be the hard ones, and none of them needed a
change. Every path into the trie walker, which holds the popcount and child
pointer add, has at least 1,058 ps of slack. The worst of them ends at the
enable of a result RAM group's request register. Every path into
plm_hash_probe, which holds the bucket and stash compares, has at least 1,287
ps. The worst path into plm_segment ends at a root RAM chip enable and has
1,022 ps, so the RAM address and chip enable fanout behind the group request
registers is buffered and met. Every resolver path, the longest-candidate
select included, has at least 1,220 ps, and every path into the update engine
at least 1,066 ps. The margin left for wires after placement is not known from
these figures, so the real check is ``make pnr`` (below).

plm_ds
------

The plm_ds figures come from ``make synth VARIANT=ds`` on the current RTL. The
worst setup slack at the slow corner is +740 ps, with no failing path. Most of
the run time is in ABC (see Run time below).

Size of plm_ds
~~~~~~~~~~~~~~

Cells and flops are counted with every kept submodule (the plm_keep_reg
copies) included.

.. list-table::
   :header-rows: 1

   * - Item
     - plm_ds
   * - cells, macros included
     - 786,518
   * - flops
     - 127,065
   * - fakeram7_2048x39 macros
     - 1,762
   * - area of cells and macros
     - 6.02 mm2

The macros per RAM are as follows.

.. list-table::
   :header-rows: 1

   * - RAM
     - Macros
     - Words x bits
   * - result
     - 378
     - 387,072 x 60
   * - IPv6 banks, two sub-tables of 16 banks
     - 288
     - 256 x 340 per bank and sub-table
   * - PL2 nodes
     - 234
     - 159,744 x 117
   * - QL1 to QL4 nodes
     - 30, 54, 51 and 93
     - 20,480, 36,864, 34,816 and 63,488 x 117
   * - link banks, two sub-tables of 4 banks
     - 136
     - 256 x 628 per bank and sub-table
   * - segment root and prefix
     - 64 and 64
     - 128K x 18 and 128K x 26
   * - IPv4 long banks, two sub-tables of 8 banks
     - 96
     - 512 x 212 per bank and sub-table
   * - private next hops of /7 to /15 and stored lengths
     - 66 and 16
     - 2^(k+1) x 21, and four entries per word
   * - allocator state
     - 46
     - eight blocks per 32-bit word
   * - PL1 nodes
     - 45
     - 30,720 x 117
   * - root hash, two sub-tables
     - 36
     - 4,096 x 332 per sub-table
   * - PL4 and PL3 nodes
     - 24 and 21
     - 16,384 and 14,336 x 117
   * - link counts of plm_update_root
     - 20
     - 20,480 x 48

The IPv6 and link bank sub-tables use an eighth of their macros' depth.

Timing of plm_ds at 425 MHz (2,353 ps), slow corner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The worst path, at +740 ps, starts at the walk level register ``level_q`` of
the IPv6 group of plm_update_bank and ends at a bank port write data register.
Of the 400 worst endpoints, from +740 to +813 ps, one is a ``stash_used`` bit
(+794 ps, from the stash valid flops of a link bank). The other 399 all start
at ``level_q`` and end at bank port write data registers, 90 of them in the
IPv6 group and 309 in the link group. ``level_q`` selects the walk's bucket
word, and most of the worst path is buffering. Up to 560 ps it runs through
the buffer tree of ``level_q``, and from 835 to 1,225 ps through the tree of
the decoded select, because both fan out over the 340-bit bucket words. The
worst path into the IPv4 group ends at its path index register, as in plm_v4.
The worst path out of a macro has +1,040 ps, from the stored-length RAM of
plm_update_expand back to its own address, and the worst path from the advance
flop has +1,258 ps, to ``req_ready``.

.. list-table::
   :header-rows: 1

   * - Paths ending in
     - Slack (ps)
   * - plm_update_bank, IPv6 group
     - 740
   * - plm_update_bank, link group
     - 784
   * - plm_update_bank, IPv4 group
     - 829
   * - plm_update_bank, root group
     - 861
   * - plm_trie_walker
     - 872
   * - plm_trie_part2
     - 873
   * - plm_segment
     - 875
   * - plm_update_engine
     - 908
   * - plm_allocator
     - 983
   * - plm_update_expand
     - 1,040
   * - plm_hash_probe_v6
     - 1,119
   * - plm_resolver
     - 1,260
   * - plm_hash_probe
     - 1,281
   * - plm_frontend
     - 1,349
   * - plm_update_root
     - 1,490

The worst paths into plm_trie_walker and plm_trie_part2 end at the write data
of a PL4 and a QL1 node RAM, and the worst path into plm_segment at a root
RAM chip enable.

As for plm_v4, these figures include no wire delay.

Where the logic is
~~~~~~~~~~~~~~~~~~

To see where the logic is, the RTL before the RAM read pipeline and the single
stash compare was taken through the coarse and fine Yosys steps of the flow
with the hierarchy kept, up to generic gates and flops, and counted per unit
before ABC with syn/count_units.py. The plm_v4 core was counted the same way.
No make target repeats these counts for the whole core. Counts of generic
gates are not cell counts, but they are what ABC has to map.

.. list-table::
   :header-rows: 1

   * - Unit
     - plm_v4 gates and flops
     - plm_ds gates and flops
     - plm_ds flops
   * - plm_hash_probe_v6
     -
     - 265,864
     - 78,123
   * - plm_update_bank, IPv6 group
     -
     - 83,261
     - 5,371
   * - plm_update_bank, link group
     -
     - 77,220
     - 9,377
   * - plm_trie_walker
     - 42,467
     - 62,917
     - 2,556
   * - plm_hash_probe
     - 52,683
     - 52,971
     - 16,891
   * - plm_allocator
     - 16,264
     - 40,351
     - 4,607
   * - plm_trie_part2
     -
     - 34,181
     - 2,117
   * - plm_update_bank, IPv4 group
     - 32,954
     - 32,953
     - 3,422
   * - plm_update_bank, root group
     -
     - 28,556
     - 5,153
   * - plm_update_engine
     - 17,371
     - 22,196
     - 3,534
   * - plm_update_expand
     - 15,575
     - 17,502
     - 5,989
   * - plm_segment
     - 3,275
     - 6,359
     - 220
   * - plm_update_root
     -
     - 4,516
     - 679
   * - other units and muxes
     - 3,167
     - 4,950
     - 1,880
   * - total
     - 183,756
     - 733,837
     - 139,919

plm_ds has four times the logic of plm_v4, and the IPv6 probe alone has more
than all of plm_v4. Most of the probe is in its 21 banks (16 IPv6, four link
and the root hash), each a plm_hash_bank with a 16-entry stash in flops.

.. list-table::
   :header-rows: 1

   * - Part of plm_hash_probe_v6
     - Flops
   * - stash keys and next hops
     - 32,800
   * - bucket registers of the compare stage (``bucket_q``)
     - 16,568
   * - hold registers of the bank RAMs (plm_ram ``hold_q``)
     - 16,568
   * - bank indices, keys, candidates and the rest of the pipeline
     - 12,187

With the RAM read pipeline a bank uses the buckets straight from the output
registers of its RAM, so the ``bucket_q`` and ``hold_q`` rows are gone. By the
hierarchy-kept count of the next section the flops of the IPv6 banks, the link
banks and the root hash fell from 68,232 to 53,954 (``make
synth-count-banks``).

In the RTL these counts were taken on, every stash entry was compared against
the full key twice, once for the lookup in the compare stage and once for the
update side's stash query. With the eight bucket ways this came to 40
comparators per bank, on 64-bit keys in the IPv6 banks and on 136-bit keys in
the link banks, about 64,000 XOR gates in all. The bank now has one set (see
Bank logic with one stash compare). The stash write enables and the pipeline
enables add one multiplexer per flop. The bucket words were held twice,
because the bank registered the RAM output in ``bucket_q`` at every advance and
plm_ram kept its own copy in ``hold_q`` for a stall.

Run time
~~~~~~~~

No Yosys pass stalls. The time goes to ABC, which maps the whole flat netlist
in one call. The figures below come from ``make synth`` and ``make synth
VARIANT=ds`` on the current RTL. The times are wall-clock and depend on the
machine, so they are only a guide.

.. list-table::
   :header-rows: 1

   * - Step
     - plm_v4
     - plm_ds
   * - frontend (slang) and canonical netlist
     - under 1 min
     - 0.9 min
   * - Yosys passes other than ABC
     - 2.8 min
     - 12.5 min
   * - ABC
     - 7.1 min
     - 31 min
   * - synthesis step (1_2_yosys), total
     - 9.9 min
     - 44 min
   * - whole make target, timing included
     - 12 min
     - 52 min

The rest of this section was measured on the RTL before the RAM read pipeline
and the single stash compare. There the synthesis step of plm_ds took 108
minutes, 80 of them in ABC, for 875,890 cells. The IPv6 probe alone, run
through the same flow steps by hand, took 35 minutes flat (32 in ABC) and 22
minutes with the hierarchy kept (19 in ABC).

Before ABC no single pass took longer than 70 s. The time is spread over
several hundred passes, most of them repeated ``opt`` passes over the whole
flat netlist.

To see which ABC commands take the time, the probe's netlist was mapped with
the flow's script (abc_speed.script) and ABC's ``time`` command after every
step, outside any make target.

.. list-table::
   :header-rows: 1

   * - ABC command
     - Calls
     - Time (s)
   * - ``&dch``
     - 1
     - 488
   * - ``&synch2``
     - 5
     - 999
   * - ``&if -g -K 6``
     - 5
     - 145
   * - ``&nf``
     - 6
     - 113
   * - the rest (``&syn2``, ``&st``, buffering and sizing)
     -
     - 92
   * - total
     -
     - 1,837

``&dch`` and ``&synch2`` compute structural choices by SAT sweeping over the
whole network and took 81% of the time. The ABC time grew faster than the
netlist. plm_v4, with 184K gates before ABC, took 11 to 14 minutes in ABC,
and the probe alone, with 248K gates, took 32 minutes.

Two changes would make the run shorter, and neither has been made.

- In the flow, ``SYNTH_HIERARCHICAL = 1`` lets ABC map every module above
  1,000 NAND2 equivalents on its own. The figures below come from runs of the
  plm_ds configuration with that setting added by hand. The probe alone then
  took 19 instead of 32 minutes in ABC, with 392,984 instead of 390,469 cells.
  The whole of plm_ds took 54 instead of 108 minutes for the synthesis step
  (35 minutes in ABC), with 910,895 instead of 875,890 cells, the same area
  within 0.1%, and +640 instead of +663 ps of worst slack from the same
  ``level_q`` register. The plm_v4 figures are taken flat, and the netlist
  names change, so the timing script would need hierarchical names for its
  per-unit reports.
- In the RTL, fewer stash entries in the IPv6, link and root banks. The
  stash depth is ``STASH_DEPTH`` in plm_pkg (16, one value for every group).
  It is a capacity decision, so it is not changed for synthesis run time.

Bank logic with one stash compare
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

plm_hash_bank compares each stash entry once. The update side's query
borrows the stash comparators whenever the compare stage holds no lookup
(Pollucite-LPM architecture, section Long banks), and the key bits past the
prefix of a bank are neither compared nor kept in its stash. ``make
synth-count-banks`` takes every bank of plm_ds alone, in a harness with flat
ports, through the coarse and fine Yosys steps as above and counts its
generic gates and flops. The table compares the present bank with the
earlier form that had a second set of stash comparators for the update query
and kept every key bit, counted by the same harness.

.. list-table::
   :header-rows: 1

   * - Bank group
     - Banks
     - Gates and flops, two compares
     - Gates and flops, one compare
     - Flops, two compares
     - Flops, one compare
   * - IPv6 long banks
     - 16
     - 163,952
     - 117,112
     - 46,976
     - 44,096
   * - link banks
     - 4
     - 75,616
     - 57,168
     - 20,960
     - 20,960
   * - root hash
     - 1
     - 11,616
     - 9,748
     - 3,176
     - 3,176
   * - IPv4 long banks
     - 8
     - 51,232
     - 38,084
     - 15,296
     - 14,624

The 21 banks of plm_hash_probe_v6 lose 27% of their gates and flops, and
the eight banks of plm_hash_probe 26%. Most of it is the second set of stash
comparators with its priority select. The prefix bits account for the flops,
in the stash and in the key part of ``bucket_q``, which only the compare
reads. The link banks keep every bit, because a link bank holds lengths from
/65 to /128. Outside the banks, the IPv6 probe carries one copy of the last
64 key bits to the link compare instead of four masked ones, 576 flops fewer
by the RTL. These are counts of generic gates before ABC, not cells, and no
timing was run on them. The stash compare has a 2:1 key select in front of
it, and the pre-placement slack of plm_hash_bank and plm_update_bank has not
been measured with it.

Place and route of the units
----------------------------

``make pnr`` takes the units of plm_v4 and plm_ds through the stock OpenROAD
flow for ASAP7, one run at a time, to the end of detailed routing and the
final report. A run holds one unit or a small group of units. Every run uses
the one flow configuration syn/pnr/unit.mk, in which ``PNR_RUN`` names the
run, and syn/constraints.sdc. ``make pnr-<run>`` does a single run, and
``PNR_CORES`` sets the threads of each run (every core by default). ``make
-jN pnr`` makes N runs at once, but the detailed router alone takes 4 to 14 GB
per run (see Results), so two at once is the most that 24 GB holds. The flow
settings are those of ``make synth``, with the core sized for 40%
utilization, and the hold repair aims at a 40 ps margin
(``HOLD_SLACK_MARGIN``), because the slack after extraction of the routed
wires came out up to 13 ps below the figure the repair had reached on
global-route parasitics.

The runs with RAM macros differ in three settings. Their macros get a 5 um
halo instead of 2 um, so that the channels between facing pin edges hold
buffers. With 2 um the buffer that drove a macro's clock pin stood up to
hundreds of microns away, the macros' clock arrived more than 1.2 ns after
that of the registers, and the hold repair gave up after 5,585 buffers
(plm_trie_walker). In plm_update_expand the power grid could not cross a 1 um
channel. The clock port of these runs sits in the middle of the bottom edge
(syn/pnr/clock_pin.tcl), and the walker's core is sized for 50% utilization.
Both shorten the clock tree. The macros of ``hash_bank_v4`` find no legal
arrangement with the wider halo at 40%, so its core is sized for 30%. On the walker's placement, the clock tree alone
(no repair) reaches its sinks between 659 and 1,277 ps after the clock port
at WC with the 5 um halo, and between 412 and 929 ps with the port and the
smaller core as well.

A unit with flat ports (plm_csr) is its own top. Every other run has a thin
top ``plm_pnr_<name>`` in syn/pnr/ that instantiates the unit and its
interfaces at the run's parameters and brings every interface signal out to
a port. These tops are harness files, not product RTL. To keep the pin count
down, a group of ports that carries the same register is brought out once
(the write address and data of the bank ports of one sub-table, and the
query key and write entry of the stashes in plm_update_bank). The read buses
of the sixteen bank ports of one sub-table come in as one bus, and each bank
sees it rotated by its own number, so the unit's bank select stays a full
multiplexer.

The constraints put a register of the neighbouring unit on both sides of every
port, on the same clock tree.

.. list-table::
   :header-rows: 1

   * - Port delay
     - Share of the period
     - ps
   * - input, maximum
     - 30%
     - 706
   * - input, minimum
     - 10%
     - 235
   * - output, maximum
     - 30%
     - 706
   * - output, minimum
     - 0
     - 0

The delays are measured from an ideal clock, while the run's own registers
hang on its propagated clock tree. The minimum input delay therefore stands
for the clock-to-output delay and the insertion delay of the neighbour's
register. There is no timing exception.

After the final report, syn/pnr/unit_report.tcl writes the worst setup and
hold slack at the WC and BC corners, the signal nets without a wire, the
detailed router's last violation count and the cell count to
``6_pnr_check.rpt``, and the worst paths of each corner to
``6_pnr_paths.rpt``. syn/pnr/check.awk prints the figures and fails on a
missing report or figure, a line it cannot parse, an unrouted net, a router
violation or a negative slack at either corner.

Runs
~~~~

The runs and their sizes are as follows, smallest first, in the order of
``PNR_RUNS``. Cells are counted in the flow's netlist after synthesis, macros
included. The setup slack is that of the synthesized netlist at the WC corner
after pre-placement buffering with no wire load, as in ``make synth``, with
the reset port left out.

.. list-table::
   :header-rows: 1

   * - Run
     - Units
     - Parameters
     - Cells
     - Setup WC before placement (ps)
   * - ``update_root``
     - plm_update_root with its count RAM
     - count RAM of 4,096 words (4 macros) instead of 20,480
     - 2,706
     - +1,159
   * - ``segment``
     - plm_segment with its prefix and root RAMs
     - ``DUAL_STACK`` set, 131,072 words per RAM (128 macros)
     - 5,413
     - +751
   * - ``probe_v4``
     - plm_hash_probe, banks as stand-ins
     - ``DUAL_STACK`` set, 512 buckets per sub-table
     - 7,744
     - +1,328
   * - ``hash_bank_v4``
     - plm_hash_bank with its two plm_ram
     - 32-bit keys, 512 buckets, 16-entry stash (12 macros)
     - 8,041
     - +330
   * - ``frontend``
     - plm_frontend, plm_resolver with its plm_pipe_copy
     - ``DUAL_STACK`` set
     - 8,495
     - +805
   * - ``trie_walker``
     - plm_trie_walker with its four plm_trie_level_ram and the result RAM
     - ``DUAL_STACK`` set, PL1 to PL4 and result RAMs of 4,096 words (28
       macros)
     - 10,329
     - +539
   * - ``trie_part2``
     - plm_trie_part2 with its four plm_trie_level_ram
     - QL1 to QL4 of 4,096 words (24 macros)
     - 10,366
     - +539
   * - ``hash_bank_v6``
     - plm_hash_bank with its two plm_ram
     - 64-bit keys, 256 buckets, 16-entry stash (18 macros)
     - 12,068
     - +282
   * - ``hash_bank_link``
     - plm_hash_bank with its two plm_ram
     - 136-bit keys, 256 buckets, 16-entry stash (34 macros)
     - 22,043 (64 buckets)
     - +157 (64 buckets)
   * - ``csr``
     - plm_csr with its two plm_fifo
     - ``DUAL_STACK`` set
     - 23,665
     - +1,174
   * - ``update_expand``
     - plm_update_expand with its RAMs
     - ``DUAL_STACK`` set (82 macros)
     - 29,901
     - +958
   * - ``update_bank_v4``
     - plm_update_bank, IPv4 group
     - 8 banks, 32-bit keys, 512 buckets per sub-table
     - 31,222
     - +686
   * - ``update_engine``
     - plm_update_engine with plm_update_trie and plm_update_access, and a
       plm_mem_mux on PL1
     - ``DUAL_STACK`` set, plm_ds depths
     - 31,467
     - +508
   * - ``probe_v6``
     - plm_hash_probe_v6, banks as stand-ins
     - 256 IPv6, 4,096 root and 256 link buckets per sub-table
     - 32,450
     - +1,110
   * - ``allocator``
     - plm_allocator, its nine plm_allocator_pool and plm_alloc_mux
     - every pool 16,384 words instead of the plm_ds depths (7 state macros)
     - 34,717
     - +628
   * - ``update_bank_v6``
     - plm_update_bank, IPv6 group
     - 16 banks, 64-bit keys, 256 buckets per sub-table
     - 57,106
     - +641
   * - ``update_bank_link``
     - plm_update_bank, link group
     - 4 banks, 136-bit keys, 256 buckets per sub-table
     - 76,130 (64 buckets)
     - +718 (64 buckets)

The two link runs, ``update_root`` and ``probe_v6`` were synthesized with 64
link buckets per sub-table, before the link banks went back to 256. Their
figures are from those netlists.

The depths are cut only where the RAM is not what the run is about. The
segment, plm_update_expand and the hash banks keep their plm_ds depths. The
walker's PL1 to PL4 and result RAMs and the part-two QL1 to QL4 RAMs are
4,096 words (two macro rows) each, the count RAM of plm_update_root is 4,096
words instead of 20,480, and every allocator pool is 16,384 words. The
full-size result and PL2 RAMs are taken alone by ``make pnr-ram`` (below).
plm_update_engine has no RAM of its own, so its run keeps the plm_ds depths,
which set only its address widths.

The probe runs hold the pipeline stages of plm_hash_probe and
plm_hash_probe_v6 without their banks, which are in the hash_bank runs. For
these two runs unit.mk builds syn/pnr/plm_hash_bank_stand_in.sv in place of
plm_hash_bank. The stand-in has the same name, parameters and ports, registers
the issue and compare inputs, and drives hit and data from registers, so every
probe register that feeds a bank stays in the netlist. A probe path into or
out of a bank therefore ends or starts at a register, where the real bank has
its RAM inputs and its compare and select logic. Those paths are timed in the
hash_bank runs, at their ports. The bank slot ports and stashes lead nowhere
in a probe run and are tied off in its top.

The worst path of every hash_bank run goes from ``compare_key`` through the
stash compare to ``stash_query_data``, port to port, so it carries both port
delays. ``update_bank_v6`` and ``update_bank_link`` are above 40,000 cells.
plm_update_bank has no RAM whose depth could be cut, and most of its logic
grows with the bucket word (the two walks' path words, the read and write
words), not with the bank count. At 8 banks the IPv6 group still synthesizes
to 48,136 cells, and the link group at 2 banks to 71,642. Only a narrower key
would bring them under 40,000, and that would drop the widest compare and
hash paths of the unit, so both runs are kept whole.

Every module of plm_v4 and plm_ds other than the tops (plm_v4, plm_ds and
plm_core) is in at least one run. The units of plm_v4 are the same modules
with ``DUAL_STACK`` clear, and the runs take the wider plm_ds form.

.. list-table::
   :header-rows: 1

   * - Module
     - Runs
   * - plm_frontend, plm_resolver, plm_pipe_copy
     - ``frontend``
   * - plm_csr, plm_fifo
     - ``csr``
   * - plm_segment
     - ``segment``
   * - plm_trie_walker
     - ``trie_walker``
   * - plm_trie_level_ram, plm_trie_level
     - ``trie_walker``, ``trie_part2``
   * - plm_trie_part2
     - ``trie_part2``
   * - plm_hash_bank
     - ``hash_bank_v4``, ``hash_bank_v6``, ``hash_bank_link``
   * - plm_hash_probe
     - ``probe_v4``
   * - plm_hash_probe_v6
     - ``probe_v6``
   * - plm_update_engine, plm_update_access, plm_update_trie,
       plm_update_trie_plan, plm_update_trie_blocks, plm_update_bucket,
       plm_mem_mux
     - ``update_engine``
   * - plm_update_expand
     - ``update_expand``
   * - plm_update_bank
     - ``update_bank_v4``, ``update_bank_v6``, ``update_bank_link``
   * - plm_update_root
     - ``update_root``
   * - plm_allocator, plm_allocator_pool, plm_alloc_mux
     - ``allocator``
   * - plm_ram
     - every run with a RAM
   * - plm_keep_reg
     - every run with a RAM, and ``frontend``

Results
~~~~~~~

``make pnr`` has not passed. The table gives the last figures of every run,
with the settings it ran on. The slack figures of a finished run come from
unit_report.tcl on the routed design with extracted parasitics. A run
without slack figures stopped where the table says.

.. list-table::
   :header-rows: 1

   * - Run
     - Settings
     - Result
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Cells
   * - ``frontend``
     - before the hold margin
     - pass
     - +547.6
     - +100.3
     - +767.1
     - +49.7
     - 8,886
   * - ``probe_v4``
     - before the hold margin
     - pass
     - +929.5
     - +96.0
     - +1,330.1
     - +47.3
     - 7,641
   * - ``csr``
     - current
     - pass
     - +721.5
     - +85.2
     - +823.7
     - +50.4
     - 24,969
   * - ``update_engine``
     - current
     - pass
     - +50.2
     - +98.1
     - +795.1
     - +45.6
     - 31,897
   * - ``probe_v6``
     - current
     - pass
     - +856.5
     - +85.5
     - +1,239.3
     - +41.5
     - 31,056
   * - ``update_root``
     - current
     - pass
     - +1,125.8
     - +82.5
     - +1,381.1
     - +15.8
     - 4,878
   * - ``trie_walker``
     - current
     - stopped in clock tree synthesis, hold repair at its buffer limit
       (10,970 buffers)
     -
     -
     -
     -
     -
   * - ``hash_bank_v4``
     - current
     - clock tree synthesis passed (4,177 hold buffers, worst hold -274 ps
       before repair, no setup violation); stopped by hand in the first
       iteration of detailed routing after 35 minutes
     -
     -
     -
     -
     -
   * - ``trie_part2``, ``segment``
     - 2 um halo
     - stopped in clock tree synthesis, hold repair at its buffer limit
     -
     -
     -
     -
     -
   * - ``hash_bank_v6``
     - 2 um halo
     - stopped by memory in detailed routing (11.7 GB)
     -
     -
     -
     -
     -
   * - ``allocator``
     - 2 um halo, hold margin
     - stopped by memory in detailed routing (13.8 GB)
     -
     -
     -
     -
     -
   * - ``update_bank_v4``
     - hold margin
     - stopped by memory in detailed routing (7.7 GB, three other runs
       beside it); a second run alone was stopped by hand in the second
       iteration of detailed routing, with 8,177 violations after the first
     -
     -
     -
     -
     -
   * - ``update_expand``
     - 2 um halo
     - stopped by the power grid (a 1 um channel between macros); the
       floorplan passes with the 5 um halo
     -
     -
     -
     -
     -
   * - ``hash_bank_link``, ``update_bank_v6``, ``update_bank_link``
     - none
     - not run
     -
     -
     -
     -
     -

In the runs that pass, the clock reaches the registers at most 334 ps after
the clock port after clock tree synthesis (``csr`` 262 ps, ``update_engine``
288 ps, ``probe_v6`` 334 ps), so the hold repair has little to add on the
input paths. The
runs with RAM macros have larger dies, and their clock trees reach the RAM
request registers much later. In the walker with the current settings, clock
tree synthesis alone gives arrivals of 412 to 929 ps at WC, and 357 to 825 ps
with the clock on M6 and M7 as in the result RAM run. Every input bit that
reaches such a register (a slot write word of 117 bits per RAM, for
example) then needs some 0.6 ns of hold delay behind the 235 ps minimum
input delay, and the repair stops at its limit on added buffers. Making the
clock reach these registers earlier, by a tree that is aware of the macro
channels or by registers placed nearer the tree's root, has not been done.

Before the hold margin, ``update_root`` routed with no violation but
missed hold by 12.9 ps at BC, on macro address and data pins whose hold had
been repaired to 0 on global-route parasitics. With the current settings
every macro run gets through floorplan and macro placement (checked for all
nine), which the 5 um halo alone did not give ``hash_bank_v4`` at 40%.

The detailed router took 4 GB (``frontend``) to 8 GB (``update_root``) on
the small runs, and more on the runs with more macros, which is why no more
than two runs should be made at once on a machine of 24 GB.

Place and route of the result RAM
---------------------------------

The largest RAM is the plm_ds result RAM, 387,072 words of 60 bits in 189
rows of two fakeram7_2048x39 columns (378 macros, 24 row groups). ``make
pnr-ram`` takes it alone through the stock OpenROAD flow for ASAP7 with
syn/constraints.sdc, at latency 3 as the walker builds it. The harness
``plm_pnr_ram`` (syn/pnr/) registers the request at its ports as the issue
stage does, holds its own reset and advance registers as a unit of the core
does (the advance loaded from a ``ready`` input standing for the
output-ready term), and feeds the word through the walker's lane select into
a register. ``PNR_RAM=pl2`` takes the plm_ds PL2 node RAM instead. The depths
come from plm_ds_pkg. Each row group of plm_ram forms one block of macros in
facing pairs (syn/pnr/macro_array.tcl), and every port sits in the middle of
the bottom edge. The target fails on an unrouted net, a router violation, or
a negative setup or hold slack at either corner (syn/pnr/check.awk).

The target has not passed, and no run has reached routing. The die is 1.74
by 1.47 mm, so the far row groups lie about 2 mm from the pins.

Clock tree
~~~~~~~~~~

The clock is routed on M6 and M7 (``MIN_CLK_ROUTING_LAYER``), and
syn/pnr/layer_rc.tcl gives the clock estimates the resistance of those layers.
The platform's clock wire figure (51 ohm/um) is above that of every routing
layer, and with it the tree builder spaced its buffers so closely that a
sink sat behind 29 to 30 BUFx24. The clock arrived 2.6 ns after the pin at
WC, more than a period, which is why every port path failed in the earlier
runs. ``CTS_ARGS`` now spaces the buffers 200 um apart and balances the
levels. The table gives the clock arrival at the sinks after clock tree
synthesis alone (no timing repair, placement parasitics) on the placement of
``make pnr-ram`` before the RTL change described below.

.. list-table::
   :header-rows: 1

   * - Settings
     - Buffers to a sink
     - Arrival WC (ns)
     - Arrival BC (ns)
   * - flow defaults
     - 29 to 30
     - about 2.6
     - not read
   * - clock estimate from M6 and M7
     - 29 to 30
     - 1.47 to 1.91
     - 0.91 to 1.27
   * - as the last, buffers 200 um apart, levels balanced
     - 7 to 8
     - 1.07 to 1.59
     - 0.71 to 1.13

Even a good tree over this array reaches the far macros about 1 ns after the
pin at WC, because repeated wire in ASAP7 costs some 0.3 ns per mm on M6 and
M7 and more on the lower layers. The port delays are measured from an ideal
clock, so every input needs about 1 ns of hold delay before its register,
which the hold repair must add (about 85 inputs). The output register must
also see its clock early enough to meet the 706 ps output delay, which
leaves it about 1.5 ns of clock arrival. The 0.5 ns skew left in the last row
above is still to be reduced.

Request path
~~~~~~~~~~~~

On the same placement with an ideal clock, the worst setup slack was -722 ps
at WC, from an issue register by the pins to the request register of row
group 22. The word reached the group after 1.48 ns through 17 buffers, and
the group decode then drove the load enable of the 75-bit request register
through a chain of 12 buffers spread over the group (1.3 ns). The request
word of a group now loads at every advance and only its enable bit takes the
decode (see "RAM read pipeline" in the architecture document), which keeps
the latency and removes that chain. Its effect has not been measured in a
layout yet.

Placement
~~~~~~~~~

That placement took 48 minutes, and global placement peaked at 12 GB with
routability-driven placement, which ``GPL_ROUTABILITY_DRIVEN = 0`` now turns
off. The placer put some group advance registers up to 600 um from their
blocks, towards the pins, and the harness registers 117 to 492 um above the
pins. Some group output registers lie so far from their own group that the
path from the group's advance register to them ran through more than 30
buffers (-692 ps at WC with an ideal clock). Placing each group's registers inside its block,
with a placement region per group, is the next step. The core rows carry
about 385,000 tap cells against 57,000 logic cells and buffers, and
detailed placement peaked at 7 GB.
