# Pollucite-LPM

Pollucite-LPM is a longest-prefix-match route lookup engine in synthesizable
SystemVerilog for ASAP7. It finds the longest matching IPv4 or IPv6 prefix of
one key per cycle at a fixed latency and takes route inserts, deletes and
modifies while lookups run. The table is an overlapping hash trie (segment,
stride-4 tree bitmap with a hash bitmap, long-prefix hash banks, and for
IPv6 a root hash that joins two 32-bit parts), as described in "Overlapping
Hash Trie: A Longest Prefix First Search Scheme for IPv4/IPv6 Lookup",
sections III and IV. Two tops come from one source tree: plm_v4 (IPv4) and
plm_ds (dual stack).

```
        req (key, family, tag)                              resp (tag, hit, nh, len)
              |                                                       ^
              v                                                       |
       +--------------+   +-----------+   +-----------------+   +---------------+
       | plm_frontend |-->| segment   |-->| trie walker     |-->| plm_resolver  |
       | slot, seq,   |   | prefix +  |   | PL1-PL4, result |   | longest, 2-   |
       | hashes       |   | root      |   | read            |   | entry buffer  |
       +--------------+   +-----------+   +--------+--------+   +---------------+
              |                                    | hash bits      ^   ^
              |                           +--------v--------+       |   |
              +-------------------------->| hash probe      |-------+   |
              |                           | 8 IPv4 banks    |           |
              |                           +-----------------+           |
              |     plm_ds only           +-----------------+           |
              +-------------------------->| IPv6 probe      |-----------+
                                          | root hash, link |
                                          | and IPv6 banks  |
                                          +---+--------^----+
                                      QL1 ptr |        | hash bits
                                          +---v--------+----+
                                          | part two walk   |--> deepest match
                                          | QL1-QL4         |    to the walker
                                          +-----------------+

                     slot ports (one access per RAM per slot)
       +-------------------+   +-------------------+   +-----------------+
 cmd ->| plm_update_engine |-->| plm_update_expand |   | plm_allocator   |
 cpl <-| plm_update_trie   |-->| plm_update_bank   |   | buddy pools,    |
       | plm_update_root   |   | (one per group)   |   | hold-back queue |
       +-------------------+   +-------------------+   +-----------------+
```

## Status

This repository holds plm_core with its `DUAL_STACK` parameter, the
AXI4-Lite register block plm_csr, the plm_v4 and plm_ds tops, the C register
header sw/plm_regs.h, and their testbenches. The plm_core tests drive the
command stream directly; the plm_v4 tests and the plm_ds top tests drive
every command through AXI4-Lite, and the dual-stack core tests drive the
core's command stream.

## Features

- plm_v4: a 32-bit key. plm_ds: a 128-bit key and a family bit, with the
  IPv4 address in bits 127 to 96. Both have a 24-bit tag, 20-bit next hop
  and 8-bit matched length.
- Three lookups accepted in every four cycles, the fourth being the update
  slot (`make test`, throughput, updates_full_rate and ds_full_rate).
- Fixed latency, the same for every key and table: 19 cycles in plm_v4 and
  31 in plm_ds with response ready held high, 20 and 32 counted cycles
  (response ready high or no response waiting) under any backpressure
  (`make test`, latency, freeze_sweep, ds_latency and ds_freeze_sweep). Only
  a refused response freezes the pipeline, so a sink may wait for valid
  before it raises ready.
- Insert, delete and modify of IPv4 /0 to /32 and IPv6 /0 to /128 while
  lookups run. Every lookup answers from the table just before or just
  after the command in flight.
- Short prefixes expanded into a segment half per family with a private
  copy for restores, copy-on-write of child arrays and result buckets with
  one publish write over up to four trie levels per part, cuckoo moves and a
  16-entry stash per bank, hold-back of freed blocks until the lookups that
  could reach them have left.
- Bank hash rows chosen so that the routes of one length under a common
  prefix (the /26 routes of a /14, say) spread evenly over every bucket of
  both sub-tables.
- IPv6: part one (/17 to /32) in PL1 to PL4, part two (/33 to /48) in QL1
  to QL4 from a root hash on the first 32 bits, 16 IPv6 long banks (/49 to
  /64), and four link banks for /65 to /128 with up to four lengths per /32
  (a fifth answers link full). The link counts sit in a private RAM of the
  root unit, so a QL1 bucket holds only next hops and hash counts. A root
  entry and its QL1 node stay while any link count is non-zero.
- Result words of three 20-bit next hops in two 39-bit macro columns, with
  constant tables from a bucket entry to its word and lane.
- Buddy allocator with split, merge and a reserve block per class for deletes
  (three pools in plm_v4, nine in plm_ds). Statuses depend only on the
  command sequence, never on lookup traffic.
- Occupancy registers: high-water mark and words in use of every node and
  result RAM, entries of every bank and stash.
- RAM depths set from the full-size loads with 20% headroom, rounded up to
  whole macro rows. plm_v4: PL1 30,720 nodes, PL2 157,696, result 288,768
  words, 512 buckets per bank sub-table. plm_ds: PL1 30,720, PL2 159,744,
  PL3 14,336, PL4 16,384, QL1 20,480, QL2 36,864, QL3 34,816, QL4 63,488,
  result 387,072. Its banks keep their bucket counts (256 per IPv6 and
  link sub-table, 4,096 in the root hash), because fewer buckets would
  either save no macro or hold less than the load used plus 20%. The plm_ds depths
  are set once, in the package plm_ds_pkg, which the top, its testbench and
  the synthesis configuration read.

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | RTL, one module per file, file lists `plm_v4.f`, `plm_ds.f` and `sim_models.f` |
| rtl/check/ | bound checker modules with concurrent assertions |
| rtl/models/ | simulation model of the ASAP7 fakeram macro |
| dv/ | testbench, reference model, generator, unit testbenches, mutants |
| formal/ | SymbiYosys proofs |
| model/ | Murphi models of the update protocol and of the IPv6 root entry and link slot orders |
| doc/ | architecture, interface, design review, verification, protocol models, proofs, synthesis |
| syn/ | OpenROAD flow configuration, constraints, timing script, and the place-and-route harness of the units and of the result RAM (syn/pnr/), and the bank count harness |
| sw/ | C register header `plm_regs.h` |

## Running

Test command: `make -k -j$(nproc) -Otarget lint elab test formal mutants coverage`

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator -Wall and slang on plm_v4 and plm_ds with their checkers, with and without macros, and Verilator -Wall on the four top-level testbenches (plm_core, plm_v4, plm_ds and the dual-stack core) with the RTL |
| `make elab` | Yosys read_slang of the full-size plm_v4 and plm_ds; fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit tests of the allocator, register block, banks, expansion, tiled RAM, part-two walk, IPv6 probe and root unit, the plm_core and plm_v4 top-level tests, and the dual-stack core and plm_ds top tests, on fixed seeds, with assertions on and random initial state |
| `make formal` | SymbiYosys proofs of response order and latency and of hold-back for plm_v4 and plm_ds, and their SVA in Verilator |
| `make mutants` | the planted faults of `dv/mutants/table.tsv`, each rebuilt from the test build and run on its test |
| `make formal-faults` | the planted faults of `formal/faults.tsv`, each applied to a copy of the sources and run on a bounded proof task (outside CI, F1 and F4 take about 2 minutes together) |
| `make mutant-M07` | one row of the mutant table |
| `make test-load` | full-size load of 524,288 generated routes with lookups running (about 35 minutes) |
| `make test-ds-load` | full-size dual-stack load of 524,288 IPv4 and 131,072 IPv6 routes on its own build at -O2 (about 3 hours of one core) |
| `make model` | the three Murphi models with rumur from Debian's package (about 20 minutes on 3 threads of a loaded machine) |
| `make coverage` | line and branch coverage of rtl/*.sv, merged from the runs of every top-level test of `make test`; fails below 90% lines or branches |
| `make synth` | full-size synthesis of plm_v4 in the OpenROAD flow and slow-corner timing (about 12 minutes); `make synth VARIANT=ds` (or `make synth-ds`) the same for plm_ds (about 50 minutes) |
| `make synth-count-banks` | generic gates and flops of every plm_ds bank alone in Yosys, before ABC (doc/synthesis.rst) |
| `make pnr` | place and route of the units in the OpenROAD flow, one run at a time, through detailed routing. It fails on an unrouted net, a router violation or a negative setup or hold slack at the WC or BC corner. `make pnr-<run>` does one run |
| `make pnr-ram` | place and route of the largest RAM (the result RAM tiling with its select and consumer register) alone in the OpenROAD flow |
| `make netlist` | reduced-size plm_v4 and plm_ds through the synthesis step, then one top-level test of each on its netlist in Verilator and, in Icarus Verilog, a start from X through reset and the first register accesses and command push of the initialization sweep (`NETLIST_CORES`, 2 by default). `make netlist-rtl-v4` and `make netlist-rtl-ds` run the same tests on the RTL at the netlist depths |

Every testbench binary is built once and its tests then run as separate
make jobs, so the targets are meant to run under `make -j`. Verilator's C++
compile is a sub-make that shares the caller's job slots, and a plain `make`
without `-j` compiles with one job per core. `-k` lets every test run after
a failure, and make still exits with an error. `BUILD=<folder>` moves every
build and log under another folder.

Every top-level testbench is built once, with line and branch coverage of
rtl/*.sv switched on, and each of its test runs writes its coverage data next
to its log. `make coverage` merges the data of those runs, so it adds no
build or run of its own, and the mutant rows rebuild from the same builds.

Every testbench build, top-level and unit, compiles its C++ at -O1 instead
of Verilator's default -Os (`DV_OPT`). Built both ways, the dual-stack core
bench took 5 to 10% less CPU at -O1 and the allocator unit bench 13% less,
and the runs were no slower (`v6_link_keep` took the same CPU, seed 1 of
`unit_allocator` a quarter less). At -O0 the two largest C++ files of the
core bench compiled in a third of the CPU time, but the allocator run took
eight times as long, so -O0 is not used. `make test` starts with the
dual-stack core build and `v6_same_path`, at about 10 minutes of CPU the
longest run, and then builds the plm_core bench that most mutant rows
rebuild from. Under `make -j`, make starts a run whose build was still going
only on its next pass over the goals, which in the test command comes after
every other build and proof task has started. The core build and its runs
therefore go through a make of their own (`ds-core-runs`), which starts
`v6_same_path` as soon as the build is done.

The unit testbenches verilate beside their build as the top-level ones do
(`dv/unit/build.sh`), so a mutant row recompiles only the C++ files that its
fault changes. A `unit_allocator` row rebuilds three benches, and M02 took
48 seconds of CPU this way against 181 seconds when every bench compiled
again with the Verilator runtime (`make mutant-M02`).

Lint waivers, each with its reason, are in the Makefile, in `dv/lint.vlt`
for the testbenches, and next to their lines. CI runs the test command
above. `make test-load`, `make test-ds-load`, `make model`, `make synth`,
`make synth-count-banks`, `make pnr`, `make pnr-ram` and `make netlist` run outside CI because of their run time.

## Measured results

Figures from `make test`, `make mutants` and `make coverage` are from one
run of the test command on a clean clone of the current RTL, and those of
`make formal` from its own run after the last change to its harness. The
others were measured as stated.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, plm_v4, every lookup | at most 20, maximum equal to minimum | 20 counted cycles, minimum 20 and maximum 20 under random backpressure, under every freeze of the sweep and in the publish test. 19 cycles with `resp_ready` held high. 20 counted cycles with a sink that waits for valid | `make test` (latency, throughput, sink_waits, freeze_sweep, publish_freeze) |
| Latency, plm_ds, both families | at most 36, maximum equal to minimum | 32 counted cycles for every IPv4, IPv6 and mixed response under random backpressure, under every freeze of the sweep and in the publish test. 31 cycles with `resp_ready` held high | `make test` (ds_latency, ds_freeze_sweep, ds_publish_freeze) |
| Lookups with updates running at full rate | 318.75 M/s (3 in 4 cycles at 425 MHz) | 0.7500 per cycle, 318.75 M/s, in plm_v4 and in plm_ds. 0.7500 per cycle also in the throughput test | `make test` (updates_full_rate, throughput, ds_full_rate) |
| Updates per second on the generated stream | at least 1 M at 425 MHz | 6.34 M (plm_v4) and 5.98 M (plm_ds, both families) with lookups at full rate | `make test` (updates_full_rate, ds_full_rate) |
| Slots per command, generated stream | at most 2^(16-L) + 96 | /12: 22.50 of 112, /24: 41.75 of 96, /25: 44.00 of 96 | `make test` (slots) |
| Slots per command, worst-case rows | at most 96 above /16 | plm_v4: worst row 58.00 (last long prefix under a 60-entry node), 58.25 right after a delete whose freed block merges five times. plm_ds: 60-entry QL1 bucket rows at most 59.75, also after a merging delete. The worst insert of the dual-stack review 51.75 alone and at most 52.50 after a /49 delete whose blocks merge up to the largest class, with or without the release of its root entry | `make test` (slot_table, merge_budget, v6_ql1_worst, v6_merge_budget) |
| Statuses with and without lookup traffic | equal | 0 of 1,390 differ, buddy-pair shape reached | `make test` (traffic_independence) |
| Full-size plm_v4 load, shuffled, then 10% churn, 4 /20 blocks per /16 region | 512K routes, none rejected | 524,288 accepted and 104,856 churn commands, none rejected. High water PL1 81.5%, PL2 82.8%, result 82.9%, banks at most 59.4% full, stashes empty | `make test-load` |
| Every route of one length under a common prefix (4,096 IPv4, 2,048 IPv6 or link), random order | no bank full below 80% of the bank's places, at most 8 stash entries at 80% | plm_v4 /25 to /32: first bank full at 97.0% to 98.2% of 4,096 places, stash empty at 80%. plm_ds IPv6 /55 and /63 and link /78 in slot 2: first bank full at 99.2% to 99.7% of 2,048 places, stash empty at 80% | `make test` (block_fill, ds_block_fill) |
| The same with 8 blocks per region | 512K routes, none rejected | missed: first refusal at route 233,114 (no space, PL2 full), 462,265 of 524,288 accepted. Measured on the RTL before the dual-stack changes | `make test-load` with `+BLOCKS=8` |
| Full-size dual-stack load | 512K IPv4 and 128K IPv6 routes, none rejected | all 524,288 IPv4 and 131,072 IPv6 routes accepted, then 13,107 IPv6 routes deleted and inserted again, all 26,214 ok, none rejected, 32.0 M lookups checked. High water at most 76.5% (result RAM), PL2 75.6%, QL4 52.1%, every stash empty. 10,872 s of CPU at -O2. Measured on the RTL before the RAM read pipeline, on the planning depths from which the final depths were set. The rerun at the final depths and the current hash rows was stopped after 524,288 of 681,574 commands (every IPv4 route), with no error reported up to then | `make test-ds-load` |
| Initialization sweep | | 65,539 advancing cycles (plm_v4, reset), first `req_ready` 65,539 cycles after reset in v4_reset and 131,075 in ds_reset with `resp_ready` high. The dual-stack core tests give 131,075 advancing cycles | `make test` (reset, v4_reset, ds_reset, every dual-stack core test) |
| RTL line and branch coverage | 90% | 95.3% lines (624 of 655), 98.7% branches (809 of 820) over the 47 top-level tests (28 plm_core, 4 plm_v4, 12 dual-stack core, 3 plm_ds top) | `make coverage` |
| Cover points of the test plan | every point hit | 81 of 85 hit. The other 4, insert no space of the four IPv6 classes above /16, are listed with their reasons in `dv/cover/known_unhit.txt` (known issues) | `make coverage` |
| Synthesis, full-size plm_core | | Both on the current RTL. plm_v4: 209,522 cells including 788 macros (result RAM 282), 35,530 flops. plm_ds: 786,518 cells including 1,762 macros (result RAM 378), 127,065 flops | `make synth`, `make synth VARIANT=ds` |
| Setup slack at 425 MHz, slow corner, before placement | at least 0 | Both on the current RTL. plm_v4 +826 ps, from the stash valid flops of a long bank to the `stash_used` port, which both tops take into a register. Its worst register-to-register path, +905 ps, starts at the walk level register of plm_update_bank. plm_ds +740 ps, from the walk level register of the IPv6 group of plm_update_bank | `make synth`, `make synth VARIANT=ds` |
| Units after placement and routing, both corners | at least 0 setup and hold, every net routed, no router violation | not reached. Six of the 17 runs pass: `update_root`, `frontend`, `probe_v4`, `csr`, `update_engine` and `probe_v6`, with the worst setup slack +50 ps at WC (`update_engine`) and the worst hold slack +15.8 ps at BC (`update_root`). `frontend` and `probe_v4` passed before the 40 ps hold margin was set and have not been run again. No other run with RAM macros passes: the clock tree reaches its registers up to about 0.8 ns after the clock port at WC, the input paths then need more hold buffers than the repair may add, and the detailed router took 8 to 14 GB for the macro runs that got that far. Three runs have not been laid out at all (synthesis document, Place and route of the units, Results) | `make pnr` |
| plm_ds result RAM alone (378 macros, latency 3) after placement and routing, both corners | at least 0 setup and hold, every net routed | not reached, and not run to the end since the clock and request changes. On the last placement, clock tree synthesis alone with the current clock settings gave a clock arrival of 1.07 to 1.59 ns at WC, and -957 ps setup and -931 ps hold at WC before any repair. Before the request change the register-to-register setup slack was -722 ps at WC with an ideal clock (synthesis document, Place and route of the result RAM) | `make pnr-ram` |
| Response order and latency proof | proved | plm_v4 and plm_ds: k-induction, depth 4 | `make formal` |
| Hold-back proof | proved, plm_ds block ownership past its lookup depth | hold-back queue of the three-pool (plm_v4) and nine-pool (plm_ds, with plm_alloc_mux) allocator: k-induction, depth 4. Block ownership bounded: plm_v4 depth 20 (18 with a free advance), plm_ds depth 16 (14 with a free advance), with lookups accepted and retired in bursts of up to 32, so every number in flight up to the lookup depth is reached. Missed for plm_ds ownership, whose 16 cycles fall short of the 32-cycle lookup depth | `make formal` |
| Protocol models | no error | IPv4 update protocol 1.77 M and 17.6 M states (pipeline model on the new schedule); IPv6 root entry and link slots of one /32 1.70 M states; no error | `make model` |
| Mutants | every one killed, at most two waived | 37 of 38 killed, 1 waived as equivalent (M28). The rows in plm_update_root, plm_hash_probe_v6, plm_trie_part2 and plm_alloc_mux run on their unit benches | `make mutants` |

## Known issues

- The plm_ds RAM depths are set from a full-size load that ran on larger planning depths. The rerun of that load at the final depths and the current hash rows was stopped after 524,288 of its 681,574 commands (every IPv4 route, no IPv6 route yet), with no error reported up to then, so that the final depths hold the full table rests on the allocator taking fresh memory only when no free block is left, which makes its high water independent of the depth (verification document, section plm_ds RAM depths). The load takes about 3 hours of one core.
- plm_v4 holds 512K routes only if the table clusters at least as tightly as the generator's 4 /20 blocks per /16 region, an assumption of ours that no published figure we found confirms (verification document, section Route clustering). A table whose long routes spread over 8 blocks per region runs out of PL2 at route 233,114.
- The block has not been shown to run at 425 MHz once laid out, and the largest RAM has not been laid out to the end. `make pnr-ram` (plm_ds result RAM, 378 macros) now routes its clock on M6 and M7 with estimates from those layers, which brings the clock arrival from about 2.6 ns to 1.07 to 1.59 ns at WC after clock tree synthesis alone, still with 0.5 ns of skew and about 1 ns of hold delay to add on each input. The request register of a row group now loads its word at every advance, so only its enable bit takes the group decode; before that change the path from the issue registers to a group about 2 mm away missed setup by 722 ps at WC with an ideal clock, half of it in the decoded load enable. No run has been made since these changes, and placement put some group registers up to 600 um from their groups. If the request still misses, a second register level costs a cycle, which plm_ds has room for (32 of 36) and plm_v4 has not (20 of 20). The plm_v4 result RAM (282 macros) and the PL2 RAM have not been laid out (synthesis document, Place and route of the result RAM).
- Every unit, and the register block, now takes its synchronous reset from its own register of `rst_n`, so the port drives only those registers and a gate on each handshake output. In the unit layouts that pass (among them both probes, with the banks as stand-ins) one copy reaches every reset flop within the cycle. For the update banks and the result RAM it is not known, because their layouts have not finished. The block now acts on reset one cycle after the port and needs `rst_n` low for at least two cycles (interface document, section Clock and reset). The copy checker binds to plm_core, so the register block's copy in the tops is in no assertion.
- The copies of the advance, the slot phase and the RAM requests survive synthesis only because plm_keep_reg keeps its hierarchy. A small Yosys run of the front end with three unit copies keeps every copy, but no make target counts them in a full synthesis, so a flow that flattens all hierarchy would silently merge them.
- Only the four plm_v4 tests run the tiled plm_ram (row groups, request registers, re-reads in frozen cycles) with the rest of the design, because the plm_core and dual-stack benches build their RAMs as flops. The tiled form of the plm_ds-only RAMs runs only in `unit_ram` and `unit_part2`.
- `make pnr` fails. Six unit runs pass (`update_root`, `frontend`, `probe_v4`, `csr`, `update_engine`, `probe_v6`); `frontend` and `probe_v4` predate the 40 ps hold margin of the flow settings. No other run with RAM macros has passed. In `trie_walker` (with the 2 um halo and with the current settings) and in `trie_part2`, `segment` and `hash_bank_v4` (with the 2 um halo, not run to that step since) the hold repair after clock tree synthesis stops at its buffer limit (5,585 buffers in the walker with the 2 um halo, 10,970 with the current settings), because the clock reaches the RAM request registers up to about 0.8 ns after the clock port at WC while an input may change 235 ps after the edge, and with the clock on M6 and M7 the tree still arrives 357 to 825 ps late. Shortening the tree over the macro channels, or fewer input bits at those registers, is not done. With the current settings `hash_bank_v4` gets through clock tree synthesis (4,177 hold buffers) and `update_bank_v4` reached detailed routing, but neither routing was run to the end (synthesis document, Results). `hash_bank_v6`, `allocator` and `update_bank_v4` were stopped by the machine's memory in detailed routing (11.7, 13.8 and 7.7 GB, with other runs beside them). `update_expand` was stopped by the power grid at the 2 um halo and has not been laid out since. `hash_bank_link`, `update_bank_v6` (57,106 cells) and `update_bank_link` (76,130 at 64 buckets) have not been run. The two update bank runs are kept whole because only a narrower key would bring them under 40,000 cells (synthesis document, section Place and route of the units).
- No netlist has been simulated up to a lookup, because the gate-level tests of `make netlist` have not completed, so a synthesis fault that shows only after the first cycles of the initialization sweep (65,536 advancing cycles in plm_v4, 131,072 in plm_ds) would go unseen. On the RTL before the reset copies, the plm_v4 netlist started from X in Icarus with every control output known through reset, the first register accesses and a command push, 608 cycles in all. Its Verilator build for the gate-level test did not finish on a loaded machine, and the plm_ds synthesis, at the reduced depths, was stopped after 46 minutes before it reached ABC (verification document, section Netlist checks). The start from X stops inside the sweep, so it does not show known outputs when a command executes or a lookup is answered.
- Four cover points of the test plan are hit by no top-level test: insert no space of the four IPv6 classes above /16, because the dual-stack testbench is built only at the full plm_ds depths. A reduced-depth build would reach them, but it would add a second build of the dual-stack core testbench to CI, and one such build took about 13 minutes of CPU (19 minutes at two jobs on a loaded machine). They are listed with their reasons in `dv/cover/known_unhit.txt`, and `make coverage` fails if one of them is hit or another point is not (verification document, section Cover points).
- A few error paths are reached only in unit tests, so a fault there would pass every top-level test: link deletes and modifies of an absent prefix under a length the root entry lists, a failed QL1 allocation and a full link bank under a root entry created by the same command in plm_update_root (`unit_root` reaches them), and the rollback of an edited array or a new PL1 node in plm_update_trie_blocks (coverage document, section Gaps). Verilator 5.052 does not count an `if` or `case` arm whose statement is a `return`, which leaves 22 points of functions that do run reported as missed.
- plm_trie_part2 and plm_alloc_mux have one mutant row each (M39 and M40), both killed on their unit benches. The first line drawn in plm_alloc_mux was set aside as an equivalent fault before any run (Mutants, section Changes to the flow).
- Block ownership in the allocator is proved only to a bounded depth, 20 cycles (18 with a free advance) in plm_v4 and 16 (14) in plm_ds, shorter than the 32-cycle lookup depth of plm_ds. The free lists live in the RAMs, where k-induction would need invariants over their links and the free state RAM that have not been written, and each cycle beyond about 8 doubles the time of a bounded run. Because the lookup counts move in bursts of up to 32, the runs do hold and release blocks with up to 32 lookups in flight, which catches the planted early release F1, but they do not cover 32 cycles of allocator activity. No liveness property is proved, so a free that the hold-back queue never releases would fail no assertion (formal document, section What the proofs leave out).
- A delete is expected never to answer no space because of the reserve blocks, but this is argued and tested at small sizes (`nospace`), not proved.
- The worst IPv6 insert of the dual-stack review is measured without the four cuckoo moves it allows, because `v6_merge_budget` cannot force them on its /61 (the route goes into a bucket in all three rows). That its freed blocks merge up to the largest class is inferred from the pools' high-water pointers, since no port shows a merge.
- An insert can go to the stash, or answer bank full, before four cuckoo moves when both of its walks would return to a bucket they already hold, as the architecture document states (section Trie and bank changes). `unit_bank` counts such early ends.
- The bound checkers of the bank, expansion, segment, FIFO and register units judge their units from the ports against small models, so some faults still pass them. The register checker models every register, both FIFOs and the interrupt from the bus and core transfers, but not the occupancy copies. The bank checkers compare the stash with every bucket word that a probe or the update unit reads or writes, never with a bucket that nobody touches, and the update bank checker judges an operation only by the home buckets it read. The expansion checker does not know which entries of a range must change. The segment checker remembers the last write to 1,024 addresses of each RAM (of 65,536 in plm_v4 and 131,072 in plm_ds), and its slot-read property never applies to the prefix RAM, because the expansion unit only writes it.
- The CI command has not been timed on eight idle cores, so its aim of 30 minutes there is unconfirmed. `.ci/run` on a clean clone took 33 minutes (1,969 s) restricted to five cores and 77 minutes (4,621 s) restricted to two, both passing. The two ran at the same time on separate cores, beside a long simulation on an eighth core. Most of the CPU goes into the five top-level testbench builds with coverage, the testbench lint, the twelve proof tasks and the mutant rebuilds.
- `make formal` runs twelve proof tasks, about 20 minutes of CPU in all (23 minutes with the simulation), because every proof has a plm_v4 and a plm_ds task. The plm_ds ownership task with a free advance is the longest at about 5 minutes, and the plm_v4 one takes about 4.
- The dual-stack core testbench build waits on one large C++ file, because the steps of `v6_merge_budget` share their variables and Verilator keeps them in one function of about 39,000 lines. `v6_same_path` alone runs about 9 minutes.
- A mutant whose fault changes the set of signals Verilator keeps (M16 is one) changes the model header, so its build compiles the whole model again instead of one or two files.
- The mutant rows that name `random` or `drain_empty` run on the full-size build, because those tests get no-space refusals in the small build.
- Mutant M28, the reset value of a bank candidate flop, is waived as equivalent, with its reason in `dv/mutants/waivers.tsv`.
- plm_update_trie.sv is 789 lines (686 of code), past the house guide of about 600 lines, because most of what is left after plm_update_trie_plan and plm_update_trie_blocks is declarations and the two instance port lists.
- The Murphi model of the IPv6 root entry and link slots covers one /32 with five lengths above /64, because a run with two /32s did not finish (8 M states in 25 minutes). The model still passes with either of the two documented link write orders reversed, so it does not show that those orders are needed.
- `make model` needs rumur, which nothing in the project installs. It comes from Debian's package of the same name.
