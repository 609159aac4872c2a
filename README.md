# Pollucite-LPM

Pollucite-LPM is a longest-prefix-match route lookup engine in synthesizable
SystemVerilog for ASAP7. It finds the longest matching IPv4 prefix of one key
per cycle at a fixed latency and takes route inserts, deletes and modifies
while lookups run. The table is an overlapping hash trie (segment, stride-4
tree bitmap with a hash bitmap, and long-prefix hash banks), as described in
"Overlapping Hash Trie: A Longest Prefix First Search Scheme for IPv4/IPv6
Lookup", sections III and IV.

```
            req (key, tag)                                  resp (tag, hit, nh, len)
                 |                                                   ^
                 v                                                   |
          +-------------+   +---------+   +--------------+   +---------------+
          | plm_frontend|-->| segment |-->| trie walker  |-->|  plm_resolver |
          | slot, seq,  |   | prefix  |   | PL1, PL2,    |   | longest, 2-   |
          | hashes      |   | + root  |   | result read  |   | entry buffer  |
          +-------------+   +---------+   +------+-------+   +---------------+
                 |                               | hash bits         ^
                 |                        +------v-------+           |
                 +----------------------->| hash probe   |-----------+
                                          | 8 banks +    |
                                          | stashes      |
                                          +--------------+
                         slot ports (one access per RAM per slot)
          +-------------------+   +-------------------+   +---------------+
 cmd ---->| plm_update_engine |-->| plm_update_expand |   | plm_allocator |
 cpl <----| trie, counts, COW |-->| plm_update_bank   |   | buddy, hold-  |
          +-------------------+   +-------------------+   | back queue    |
                                                          +---------------+
```

## Status

This repository holds plm_core, the IPv4 lookup core with its update engine
and allocator, the AXI4-Lite register block plm_csr, the plm_v4 top, the C
register header sw/plm_regs.h, and their testbenches. The IPv6 stages and the
plm_ds top are not built yet. The top-level tests drive plm_core's command
stream directly; the register block has its own unit testbench.

## Features

- 128-bit key port with the IPv4 address in bits 127 to 96, 24-bit tag,
  20-bit next hop and 8-bit matched length.
- Three lookups accepted in every four cycles; the fourth is the update slot.
- Fixed latency of 16 cycles counted in response-ready cycles, with the whole
  pipeline frozen by response backpressure.
- Insert, delete and modify of /0 to /32 while lookups run. Every lookup
  answers from the table just before or just after the command in flight.
- Short prefixes expanded into a 64K segment with a private copy for restores,
  copy-on-write of child arrays and result buckets with one publish write,
  cuckoo moves and a 16-entry stash per long bank, hold-back of freed blocks
  until the lookups that could reach them have left.
- Buddy allocator with split, merge and a reserve block per class for deletes.
  Statuses depend only on the command sequence, never on lookup traffic.
- Occupancy outputs: high-water mark and words in use of every node and
  result RAM, entries of every long bank and of every stash.

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | RTL, one module per file, file lists `plm_v4.f` and `sim_models.f` |
| rtl/check/ | bound checker modules with concurrent assertions |
| rtl/models/ | simulation model of the ASAP7 fakeram macro |
| dv/ | testbench, reference model, generator, unit testbenches, mutants |
| formal/ | SymbiYosys proofs |
| model/ | Murphi models of the update protocol |
| doc/ | architecture, interface, design review, verification, protocol models, proofs, synthesis |
| syn/ | OpenROAD flow configuration, constraints and timing script |

## Running

Test command: `make lint elab test formal`

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator -Wall and slang on plm_v4 (the core and the register block) with their checkers, with and without macros |
| `make elab` | Yosys read_slang of the full-size plm_v4; fails on a latch, loop, undriven or multiply driven net |
| `make test` | allocator and register block unit tests and the top-level tests on fixed seeds, with assertions on and random initial state |
| `make formal` | SymbiYosys proofs of response order and latency and of hold-back, and their SVA in Verilator |
| `make test-load` | full-size load of 524,288 generated routes with lookups running (about 35 minutes) |
| `make model` | the Murphi models with rumur (about 2 minutes) |
| `make coverage` | line and branch coverage of the RTL over the top-level tests (about 4 minutes on 8 cores) |
| `make mutants` | the 30 planted faults of `dv/mutants/table.tsv` (about 70 minutes on 8 cores) |
| `make synth` | full-size synthesis in the OpenROAD flow and slow-corner timing (about 15 minutes) |

Lint waivers, each with its reason, are in the Makefile and next to their
lines. CI runs the test command above. `make test-load`, `make model`,
`make coverage`, `make mutants` and `make synth` run outside CI because of
their run time.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency in ready cycles, every lookup | at most 20, maximum equal to minimum | 16, minimum 16 and maximum 16 under random backpressure | `make test` (latency) |
| Lookups with updates running at full rate | 318.75 M/s (3 in 4 cycles at 425 MHz) | 0.7500 per cycle, 318.75 M/s | `make test` (updates_full_rate) |
| Updates per second on the generated stream | at least 1 M at 425 MHz | 6.61 M with lookups at full rate, 6.5 M to 6.9 M in `slots` | `make test` (updates_full_rate, slots) |
| Slots per command, generated stream | at most 2^(16-L) + 96 | /24: 42.75 of 96, /25: 43.75 of 96, /8: 261.75 of 352, /0: 65,540.5 of 65,632 | `make test` (slots) |
| Slots per command, worst-case rows | at most 96 above /16 | worst row 77.75 (last long prefix under a 60-entry node) | `make test` (slot_table) |
| Full-size load, shuffled, then 10% churn | 512K routes, none rejected | 524,288 accepted and 104,856 churn commands, none rejected; high water PL1 38%, PL2 72%, result 75%; banks 15% to 30% full, stashes empty | `make test-load` |
| Initialization sweep | | 65,537 to 65,539 advancing cycles | `make test` (reset) |
| RTL line and branch coverage | 90% | 96.5% lines, 98.1% branches (plm_core units) | `make coverage` |
| Synthesis, full-size plm_core | | 247,651 cells, 1,049 macros | `make synth` |
| Setup slack at 425 MHz, slow corner, before placement | at least 0 | +799 ps (+928 ps register to register) | `make synth` |
| Response order and latency proof | proved | k-induction, depth 4 | `make formal` |
| Hold-back proof | proved | bounded, depth 20 (18 with a free advance) | `make formal` |
| Protocol models | no error | 1.77 M and 13.4 M states, no error | `make model` |
| Mutants | every one killed, at most two waived | 29 of 30 killed, 1 waived as equivalent | `make mutants` |

## Known issues

- The IPv6 stages and the plm_ds top are not built, so design review findings 2 and 8 have no test yet.
- Timing is known only from synthesis with pre-placement buffering. There is no placement, clock tree or wire parasitics, reset paths are excluded, and `make pnr` does not exist yet.
- The result RAM stores 40-bit words in two 39-bit macro columns, so about 220 of its 448 macros is unused width.
- Full-size capacity depends on how the generator clusters routes. With 4 /20 blocks per /16 region the full table loads; with 8 per region the node and result RAMs run out at route 285,181. The RAM sizes have not yet been set from the generator's high-water marks with 20% headroom.
- That a delete never answers no space rests on the reserve blocks. It is argued and tested at small sizes (`nospace`), not proved.
- The hold-back proof is bounded at depth 20 (18 with a free advance) at small sizes. No liveness property is proved.
- The CI test command took 19 minutes on an 8-core machine, above the ten-minute aim, mostly in the top-level builds and the proofs. It will take longer on two cores.
- Mutants and coverage run outside CI because of their run time (about 70 and 10 minutes), so the units' mutant shares have not joined CI yet.
- The 30 mutants were run in two passes: the first killed 23. The seven survivors got exact read-valid checks on the RAM ports or a test that reaches their line (`drain_empty`, `bank_fill`, `stash`), and the second pass killed six of them. M28, the reset value of a bank candidate flop, is waived as equivalent with its reason in `dv/mutants/waivers.tsv`.
- Cuckoo moves are reached at the top level only by `bank_fill`, which infers them from the fill level reached; no port shows a move.
- The top-level testbench is built with -Wno-lint -Wno-style and has not been linted with -Wall.
- The Murphi models were written alongside the update engine RTL rather than before it. Their two findings (completion and free only after the slot that takes the write) were checked against the RTL, which already met them, and became the tests `completion_phases` and `reuse_phases`.
- plm_update_engine.sv is 977 lines, about 560 of them logic.
- `pool_words_used` trails an allocation or release by one advancing cycle.
- The specification does not say whether the core can take a command from the command FIFO before the push that queued it returns OKAY. The plm_v4 tests assume it cannot.
