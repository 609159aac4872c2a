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

The figures come from ``make synth`` on the RTL before the stash comparators
of a bank were shared with the update query (see Bank logic with one stash
compare below).

.. list-table::
   :header-rows: 1

   * - Item
     - Count
   * - cells, macros included
     - 208,435
   * - flops
     - 32,781
   * - fakeram7_2048x39 macros
     - 788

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

The worst setup slack over the whole design is +802 ps, on the path from
the stash valid flops of a long bank to the ``stash_used`` output port. The
worst register-to-register path has +858 ps, from the walk level register of
plm_update_bank to its path word register. The worst path out of a macro runs
from the PL2 RAM through its one-hot row select into the allocator's list
registers and has +1,066 ps, and the worst path from the advance flop has
+1,225 ps, to ``req_ready``.

The slack per unit below and the paths named after it were measured on an
older RTL, with two next hops per result word, the first RAM depths and a
row-number select in plm_ram. They have not been measured again.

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

We expected the following paths to be the hard ones, and none of them needed
a change. Every path of the trie walker, which holds the popcount and child
pointer add, has at least 1,077 ps of slack. The bucket and stash compares
fit within the bank stage, where every path has at least 1,411 ps. The worst
path out of a macro, through the tile select, has 1,112 ps. The worst path
from the advance flop through its buffer tree has 1,265 ps. The RAM address
and chip enable fanout to up to 448 macros is buffered and met, and every
resolver path, the longest-candidate select included, has at least 1,289 ps.
The update engine's control has at least 1,037 ps. The margin left for wires
after placement is not known from these figures, so the real check is ``make
pnr`` (below).

plm_ds
------

The plm_ds figures come from ``make synth VARIANT=ds`` on the RTL before the
link counts left the QL1 bucket. They do not include the count RAM of
plm_update_root (32 macros) or the later changes of plm_update_root,
plm_update_trie, plm_trie_walker and plm_trie_part2. The worst setup slack at
the slow corner is +663 ps, with no failing path. The run takes about two
hours, most of it in ABC (see Run time below).

Size of plm_ds
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - plm_ds
     - plm_v4
   * - cells, macros included
     - 875,890
     - 208,435
   * - flops
     - 138,222
     - 32,781
   * - fakeram7_2048x39 macros
     - 1,985
     - 788
   * - area of cells and macros
     - 6.78 mm2
     - 2.67 mm2

The macros per RAM are as follows.

.. list-table::
   :header-rows: 1

   * - RAM
     - Macros
     - Words x bits
   * - result
     - 410
     - 419,840 x 60
   * - QL1 to QL4 nodes
     - 48, 72, 96 and 144
     - 32K, 48K, 64K and 96K x 117
   * - IPv6 banks, two sub-tables of 16 banks
     - 288
     - 256 x 340 per bank and sub-table
   * - PL2 nodes
     - 255
     - 174,080 x 117
   * - link banks, two sub-tables of 4 banks
     - 136
     - 256 x 628 per bank and sub-table
   * - IPv4 long banks, two sub-tables of 8 banks
     - 96
     - 512 x 212 per bank and sub-table
   * - PL1 nodes
     - 69
     - 47,104 x 117
   * - private next hops of /7 to /15, both families
     - 66
     - 2^(k+1) x 21
   * - segment root and prefix
     - 64 and 64
     - 128K x 18 and 128K x 26
   * - allocator state (PL2, result, PL3, PL4, QL2, QL3, QL4)
     - 53
     - eight blocks per 32-bit word
   * - PL4 and PL3 nodes
     - 48 and 24
     - 32K and 16K x 117
   * - root hash, two sub-tables
     - 36
     - 4,096 x 332 per sub-table
   * - private stored lengths
     - 16
     - four entries per word

The IPv6 and link bank sub-tables use an eighth of their macros' depth.

Timing of plm_ds at 425 MHz (2,353 ps), slow corner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 400 worst endpoints, from +663 to +722 ps, are all in the IPv6 group of
plm_update_bank and all start at the walk level register ``level_q``. They end
in the bank port registers, the walk's path registers and the port requests.
``level_q`` selects the walk's bucket word, and the path then runs through XOR
gates and wide AND and OR gates, which fits the hash of the victim's key to
its next bucket index and the compare with the indices already on the walk.
Most of the first 700 ps of the worst path is the buffer tree of ``level_q``
and the word select, which fan out over the 340-bit bucket words. The IPv4
group has its worst path on the same register in plm_v4. The worst path out
of a macro has +967 ps, from the stored-length RAM of plm_update_expand back
to its own address, and the worst path from the advance flop has +1,083 ps,
to ``req_ready``.

.. list-table::
   :header-rows: 1

   * - Paths ending in
     - Slack (ps)
   * - plm_update_bank, IPv6 group
     - 663
   * - plm_update_bank, link group
     - 748
   * - plm_update_bank, IPv4 group
     - 765
   * - plm_update_bank, root group
     - 813
   * - plm_update_expand
     - 967
   * - plm_allocator
     - 981
   * - plm_update_engine
     - 989
   * - plm_trie_part2
     - 1,115
   * - plm_trie_walker
     - 1,162
   * - plm_hash_probe_v6
     - 1,271
   * - plm_resolver
     - 1,286
   * - plm_hash_probe
     - 1,314
   * - plm_update_root
     - 1,360
   * - plm_frontend
     - 1,366
   * - plm_segment
     - 1,473

As for plm_v4, these figures include no wire delay.

Where the logic is
~~~~~~~~~~~~~~~~~~

To see where the logic is, the same RTL was taken through the coarse and
fine Yosys steps of the flow with the hierarchy kept, up to generic gates and
flops, and counted per unit before ABC with syn/count_units.py. The plm_v4
core was counted the same way. No make target repeats these counts for the
whole core. Counts of generic gates are not cell counts, but they are what
ABC has to map.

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

In the RTL these counts were taken on, every stash entry was compared against
the full key twice, once for the lookup in the compare stage and once for the
update side's stash query. With the eight bucket ways this came to 40
comparators per bank, on 64-bit keys in the IPv6 banks and on 136-bit keys in
the link banks, about 64,000 XOR gates in all. The bank now has one set (see
Bank logic with one stash compare). The stash write enables and the pipeline
enables add one multiplexer per flop. The bucket words are held twice,
because the bank registers the RAM output in ``bucket_q`` at every advance and
plm_ram keeps its own copy in ``hold_q`` for the cycle after a read during a
stall.

Run time
~~~~~~~~

No Yosys pass stalls. The time goes to ABC, which maps the whole flat netlist
in one call. The plm_ds column comes from ``make synth VARIANT=ds``, and the
probe alone was run through the same flow steps by hand. The times are
wall-clock and depend on the machine, so they are only a guide.

.. list-table::
   :header-rows: 1

   * - Step
     - plm_ds
     - IPv6 probe alone, flat
     - IPv6 probe alone, hierarchy kept
   * - frontend (slang) and canonical netlist
     - 1.4 min
     - under 1 min
     - under 1 min
   * - Yosys passes before ABC
     - 26 min
     - 2.3 min
     - 3 min
   * - ABC
     - 80 min
     - 32 min
     - 19 min
   * - synthesis step (1_2_yosys), total
     - 108 min
     - 35 min
     - 22 min

Before ABC no single pass takes longer than 70 s. The time is spread over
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
whole network and take 81% of the time. The ABC time grows faster than the
netlist. plm_v4, with 184K gates before ABC, takes 11 to 14 minutes in ABC,
and the probe alone, with 248K gates, takes 32 minutes.

Two changes would make the run shorter, and neither has been made.

- In the flow, ``SYNTH_HIERARCHICAL = 1`` lets ABC map every module above
  1,000 NAND2 equivalents on its own. The figures below come from runs of
  the plm_ds configuration with that setting added by hand. The probe alone then takes 19 instead
  of 32 minutes in ABC, with 392,984 instead of 390,469 cells. The whole of
  plm_ds takes 54 instead of 108 minutes for the synthesis step (35 minutes
  in ABC), with 910,895 instead of 875,890 cells, the same area within 0.1%,
  and +640 instead of +663 ps of worst slack from the same ``level_q``
  register. The plm_v4 figures are taken flat, and the netlist names change,
  so the timing script would need hierarchical names for its per-unit
  reports.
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
``PNR_CORES`` sets the threads of each run (3 by default). The flow settings
are those of ``make synth``, with the core sized for 40% utilization.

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

The runs and their sizes are as follows. Cells are counted after synthesis,
macros included.

.. list-table::
   :header-rows: 1

   * - Run
     - Units
     - Parameters
     - Cells
   * - ``update_bank_v6``
     - plm_update_bank, IPv6 group
     - 16 banks, 64-bit keys, 256 buckets per sub-table
     - 57,385
   * - ``update_bank_link``
     - plm_update_bank, link group
     - 4 banks, 136-bit keys, 256 buckets per sub-table
     - 87,810
   * - ``csr``
     - plm_csr with its two plm_fifo
     - ``DUAL_STACK`` set
     - 24,458
   * - ``frontend``
     - plm_frontend and plm_resolver
     - ``DUAL_STACK`` set
     - not synthesized
   * - ``update_root``
     - plm_update_root with its count RAM
     - count RAM of 4,096 words (4 macros) instead of 32,768
     - not synthesized
   * - ``hash_bank_v6``
     - plm_hash_bank with its two plm_ram
     - 64-bit keys, 256 buckets, 16-entry stash (18 macros)
     - not synthesized
   * - ``allocator``
     - plm_allocator, its nine plm_allocator_pool and plm_alloc_mux
     - every pool 16,384 words (one state macro each) instead of the plm_ds
       depths
     - not synthesized
   * - ``update_bank_v4``
     - plm_update_bank, IPv4 group
     - 8 banks, 32-bit keys, 512 buckets per sub-table
     - not synthesized

The depths are cut only where the RAM is not what the run is about. No run
holds plm_segment, the trie units (plm_trie_walker, plm_trie_level,
plm_trie_level_ram, plm_trie_part2), the probes (plm_hash_probe,
plm_hash_probe_v6), plm_update_engine, plm_update_trie with
plm_update_trie_plan and plm_update_trie_blocks, plm_update_access,
plm_update_bucket, plm_update_expand or plm_mem_mux.

Results
~~~~~~~

No run has finished detailed routing, so ``make pnr`` has not passed. The
table gives the figures of each run after clock tree synthesis, from
unit_report.tcl, with the clock propagated and placement estimates of the
parasitics.

.. list-table::
   :header-rows: 1

   * - Run
     - Last step reached
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
   * - ``update_bank_v6``
     - global routing
     - +201
     - +0.3
     - +829
     - +39
   * - ``csr``
     - detailed routing
     - +592
     - -0.1
     - +757
     - +48
   * - ``update_bank_link``
     - synthesis
     -
     -
     -
     -

After global routing and its repair, the flow's reports count no setup or
hold violation in either run. They give +125 ps setup and +50.6 ps hold slack
(at BC) for the IPv6 group, and +563 ps setup and +29.6 ps hold slack (at WC)
for plm_csr. In the IPv6 group the clock reaches the end register of the
worst path 342 ps after the clock port at WC, more than the 235 ps minimum
input delay, so the hold of the input paths is closest at the slow corner and
rests on the hold buffers of the clock tree step.

The worst setup path of the IPv6 group starts at the walk level register
``level_q``, as in the synthesis figures, and runs through its buffer tree,
the walk word select and the hash of the victim's key. It ends at a bank port
address register after global placement (+200 ps) and after global routing
(+125 ps), and at the walk's path index register after the clock tree
(+201 ps). The worst path of plm_csr runs from ``rst_n`` to the
``s_axi_wready`` port.

Place and route of the result RAM
---------------------------------

Every large RAM returns its word through the row select of all its macros and
into the consumer's register in the cycle after the access. The pre-placement
figures above cannot show what this costs once the macros are spread over the
die, so ``make pnr-ram`` takes the largest RAM alone through placement and
routing. The harness ``plm_pnr_ram`` (syn/pnr/) holds one unchanged
``plm_ram`` built with ``PLM_MACROS``. Its enable, write, address and write
data are registered at the ports, as the lookup side drives the RAM, and the
read data goes into a consumer register with a load enable, like the walker's
``select_word``. The default shape is the result RAM with three 20-bit next
hops per word, 307,200 x 60 bits in 150 rows of two fakeram7_2048x39 columns
(300 macros). ``PNR_DEPTH`` and ``PNR_WIDTH`` change it, and the die follows.

The flow is the stock OpenROAD flow for ASAP7 with the settings of ``make
synth`` and syn/constraints.sdc. It runs through detailed routing and the
final report, whose parasitics come from RCX extraction. The target then
prints the worst setup slack at the WC corner and the worst hold slack at the
BC corner, next to the worst slack between registers and macros, and fails
when either is negative or missing. The worst paths of the WC and BC corners
are written to ``6_pnr_paths.rpt`` next to the final report. The target is
defined in syn/pnr.mk and is not part of CI.

Floorplan
~~~~~~~~~

Every fakeram7_2048x39 pin is on the left edge of the macro, so the macros are
placed in pairs that face each other across a channel of standard cells. The
left macro of a pair is mirrored. The two columns of one RAM row form one
pair, and the rows follow each other in address order, left to right and then
bottom to top.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - macro rows
     - 6, with 25 pairs each
   * - channel between the pin edges
     - 12 um
   * - gap between the backs of two pairs
     - 4 um
   * - gap between macro rows
     - 8 um
   * - margin to the core edge
     - 16 um
   * - die
     - 1,448.5 x 1,075.6 um (1.56 mm2)
   * - macro area
     - 1.02 mm2

The standard cells fill less than 1% of the core, so global placement runs on
a 512 x 512 bin grid instead of the default, which for this die is 2,048 x
2,048 and several times slower per iteration.

The fakeram library gives the macro outputs a fixed delay and no drive
strength, so a long wire from a macro breaks no slew or capacitance limit. The
flow's design repair leaves such wires alone, and its timing repair does not
fix them either. After design repair we therefore add repeaters to every wire
longer than 150 um (syn/pnr/long_wires.tcl).

Row select
~~~~~~~~~~

``plm_ram`` registers a one-hot row hit at the access (one flop per row, 150
for the result RAM). Each row's data is ANDed with its own hit bit, and the
word is the OR of all rows. Each hit flop drives only the gates of its own
row, so the placer can keep it there, and the OR tree only carries data
towards the consumer, with no select broadcast. The read still takes one
cycle.

The obvious select, a mux tree on the registered row number, does not meet
425 MHz at this size. The time goes to wire, not to the macro or the select
depth. The table splits its worst path from a macro into the consumer
register after global placement and design repair (placement parasitics,
ideal clock).

.. list-table::
   :header-rows: 1

   * - Part of the path
     - Delay (ps)
   * - macro clock to output
     - 218
   * - 51 repeaters
     - 2,955
   * - wire between cells
     - 1,818
   * - row select, 9 gates
     - 645
   * - setup of the consumer register
     - 39

The macro at (1,392, 736) um and the consumer register at (725, 373) um are
1,030 um apart, but the path travels 5,908 um. Every bit of the row number is
broadcast to mux cells all over the die, and the gates of one path end up far
from each other. At about 0.8 ps per micron of repeated wire, the path
crosses the die about four times. The address and enable path into the
macros has the same problem (-1,687 ps, 1,196 um apart, 4,006 um travelled),
because the row decode sits at the centre and the chip enable of each row is
built there.

The two selects compare as follows in the same harness, after global
placement (without the timing-driven and routability modes) and design
repair, with repeaters on every wire longer than 150 um in both.

.. list-table::
   :header-rows: 1

   * - Select
     - Standard cells after synthesis
     - Worst setup slack at WC (ps)
     - TNS (ns)
   * - row number and mux tree
     - 18,979
     - -3,709
     - -1,940
   * - one-hot hit and AND-OR (plm_ram)
     - 8,066
     - +210
     - 0

With the one-hot select, the worst path from a macro travels 1,755 um for a
641 um distance, and the worst path into a macro has +299 ps.

Results
~~~~~~~

No run of ``make pnr-ram`` has reached detailed routing, so the target has
not passed. The furthest run went through clock tree synthesis with the
clock tree stage's timing repair skipped, and its global routing, with the
repair skipped as well, did not converge. With the propagated clock and
placement parasitics, the figures are as follows.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
   * - macro to consumer register, setup at WC
     - -256
   * - register or macro to register or macro, setup at WC
     - -344
   * - register or macro to register or macro, hold at BC
     - -355
   * - consumer register to output port, setup at WC
     - -1,200
   * - input port to port register, hold at BC
     - -2,212

The worst read path takes 2,031 ps from the macro clock pin to the consumer
register's input, so it would have 312 ps of slack with an ideal clock. The
clock reaches that macro 568 ps after the consumer register, and that skew
makes the slack negative. The enable path into a macro fails the same way,
since its register is clocked 598 ps after the macro. On the paths we looked
at, the clock arrives 2.2 to 3.1 ns after the clock port. The port figures
show this whole insertion delay, because the constraints give the logic
outside the block an ideal clock. In the core the neighbouring stages hang on
the same tree, so the port paths of the harness do not describe the RAM.

The next step is the clock tree stage's repair. If the skew cannot be brought
under the margin, the fallback is a register per group of rows inside
``plm_ram`` (for example one per macro row of the floorplan) and a second
cycle that ORs the group registers into the consumer. That adds one read
cycle to every large RAM, so the lookup schedule grows by one stage.
