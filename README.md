# Dorab-LLC

Dorab-LLC is a sliced, 16-way, 8 MiB shared last-level cache in SystemVerilog: eight 1 MiB slices with 64-byte lines, 64 way-partitioned classes of service, I/O write stashing, and DEC-TED protection on every 256-bit data word. Two builds of `dorl_top` come from one source tree. The ring build takes four 512-bit request/response flit ports with link credits, and the axi build four AXI4 subordinate ports with 256-bit data. Both have one AXI4 manager per slice toward memory, an APB register port, a stash notice port and interrupt lines.

```
   ring: 4 flit ports (512-bit, credits)      axi: 4 AXI4 subordinates (256-bit)
                     \                              /
          dorl_ingress_ring                 dorl_ingress_axi
                       | line requests     ^ line responses
                 dorl_hash: slice hash, request and response crossbars
                       |                   |
  8 x dorl_slice   dorl_trk -> dorl_tagpipe -> dorl_data -> dorl_rspq
                   dorl_part  dorl_ecc  dorl_lbuf  dorl_evict  dorl_mem  dorl_stash  dorl_ras  dorl_sop
                       |
                  8 x AXI4 manager (memory)            stash notice port (dorl_notice_arb)
  dorl_cfg: APB registers, maintenance commands, slice register bus, interrupts
```

## Features

- XOR slice hash over the line address, request-and-grant crossbar with a registered output, and per-port response queues, so a port that stops taking responses stalls only itself.
- 48 trackers per slice with a line-address CAM, per-line ordering, per-set decision order, miss merging, a per-port tracker limit, and the ring retry and credit-grant handshake with release of refused resends and a reservation time-out.
- Four-stage tag pipeline over two single-port tag banks, 16-way compare with SECDED on every tag entry, a table of repaired entries so a stuck tag bit costs one replay, and partition-aware 2-bit SRRIP with way masks and capacity limits.
- Banked data array that reads and writes one 275-bit codeword per cycle, with a shortened BCH code over GF(2^9) plus overall parity, one syndrome unit with a zero-syndrome bypass, one corrector that solves the locator quadratic in closed form and matches both roots against every bit position in four added cycles, corrected write-back, read-modify-write of partial words and poison for uncorrectable words. A line leaves the array only when both words' syndromes are known. Codewords are kept in every data buffer and checked where data leaves it.
- Victim buffer with same-line write ordering, a poison marker table for failed write-backs, no-allocate writes held to their B response, and out-of-order fills with RUSER poison and SLVERR/DECERR handling.
- Stashing into the named partition with notices, a drop policy and drop counters.
- Patrol scrub of every tag entry and every valid line at a programmed interval, an eight-entry table of correctable-error locations per slice, and retirement of a location that reaches the programmed threshold.
- Clean, clean-invalidate and invalidate by set and way, by address range and by partition, started by APB registers, with busy, done and error status and a completion interrupt. Scrub steps, maintenance set steps and retirement are set-level operations that close their set at admission and run in four slots per slice (`dorl_sop`).
- APB registers for masks, limits, partition count, tracker limit, reservation time-out, scrub, retirement and maintenance, error logs and counters, occupancy, interrupts and the ID (`include/dorl_regs.h`).

The specification of everything visible at the ports and registers is `doc/interface.rst`. The unit interfaces are in `doc/microarch.rst`, the code in `doc/ecc.rst`, the protocol models in `doc/models.rst` and the design review in `doc/design_review.rst`.

## Build and test

The tools are Verilator 5.052, Yosys 0.69 with `read_slang`, slang, rumur and Python 3 with `galois` (from PyPI). `.ci/run` installs the Debian and Python packages and runs the CI targets.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` (waivers with reasons in `rtl/lint/waivers.vlt`) and slang on both builds, full and pnr size |
| `make elab` | Yosys elaboration of both builds at both sizes, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | the unit testbenches of `dorl_ecc`, `dorl_tagpipe` and `dorl_trk`, then the named top-level cases of `dv/tests/tests.txt` on both builds |
| `make test VARIANT=ring SEED=11` | the same for one build, with every case's seed offset by 10 |
| `make build VARIANT=axi` | builds `build/axi/Vdorl_top` |
| `make measure` | the measurement cases, figures in `build/VARIANT/measure.txt` |
| `make mutants` | the planted-fault runs of the units listed in `dv/mutants/enabled.txt` |
| `make model` | the rumur models of the retry handshake and the slice pipeline (outside CI) |
| `make synth`, `make synth-pnr` | Yosys synthesis of the full or pnr size with cells per unit and OpenSTA timing (outside CI, `doc/implementation.rst`) |
| `make pnr` | the OpenROAD flow on the pnr size block by block from `syn/config.mk` and `syn/dorl.sdc`, through synthesis and floorplan by default (`BLOCK=` picks one block, `PNR_STAGE=` a later stage; outside CI) |
| `make boundary` | OpenSTA list of the block ports that meet logic before a flop or are not driven from a flop (outside CI) |

The testbench binary runs a case directly, for example:

```
./build/ring/Vdorl_top --seed 11 --traffic stash_mix --inject data:2bit:1e-3
./build/axi/Vdorl_top --seed 4 --traffic malformed:0.1 --partitions 8
```

Sizes are package parameters. The default build is the full size. `+define+DORL_PNR` selects the pnr size (one slice of 512 sets and 8 ways, 256 KiB).

The layout runs unit by unit, as the pnr size of the full block is past 40,000 cells. The blocks are `dorl_ingress_ring`, `dorl_ingress_axi`, `dorl_hash` (hash and both crossbars), `dorl_cfg`, `dorl_notice_arb`, and the slice units `dorl_trk`, `dorl_tagpipe` (with `dorl_part`), `dorl_data` (with the ECC units), `dorl_lbuf`, `dorl_evict`, `dorl_rspq`, `dorl_mem`, `dorl_stash`, `dorl_ras` and `dorl_sop`, each at the pnr size (`doc/implementation.rst`, Layout).

## Measured results

Measured on both builds with seed 1 by the measurement cases that `make measure` runs (`latency`, `bandwidth`, `isolation`, `miss_bandwidth`, `correction_1bit`, `correction_2bit`, `correction_3bit`, and `ecc_words_1bit`, `ecc_words_2bit` and `ecc_words_3bit` for the injected-word counts).

| figure | target | ring | axi |
|---|---|---|---|
| unloaded read-hit latency | 14 cycles or less | 14 cycles | 14 cycles |
| added latency of a corrected read | 4 cycles or less | 4 cycles | 4 cycles |
| hit bandwidth per loaded slice, 25 % writes, 10 % malformed | 28.8 B/cycle | 30.4 B/cycle | 31.0 B/cycle |
| victim partition misses alone and with a thrashing neighbour | identical | 260 and 260 | 260 and 260 |
| memory read bandwidth per slice on a miss stream, averaged over the eight slices | 32 B/cycle (0.5 misses per cycle) | 21.3 B/cycle | 7.7 B/cycle |
| injected 1- and 2-bit data errors at 1e-3 per word over 12,000 cycles of random traffic (`correction_1bit`, `correction_2bit`) | all corrected | 27 and 17 words injected, 14 and 9 read and corrected, the others overwritten or not read, no wrong data | 19 and 10 words injected, 8 and 5 read and corrected, the others overwritten or not read, no wrong data |
| injected 3-bit data errors at 1e-3 per word over 12,000 cycles (`correction_3bit`) | all detected | 25 words injected, 29 uncorrectable reads counted, none counted corrected or returned as good data | 22 words injected, 17 uncorrectable reads counted, none counted corrected or returned as good data |
| words injected at 1e-3 per word written over 600,000 (ring 1-bit), 700,000 (ring 2- and 3-bit) and 450,000 (axi) cycles of random traffic, then read back (`ecc_words_1bit`, `_2bit`, `_3bit`) | at least 1,000 of each weight across both builds, all 1- and 2-bit words corrected, all 3-bit words detected | 858, 950 and 960 words; none left uncorrected, no 3-bit word counted corrected, 1,267 uncorrectable words counted in 566 poisoned lines (the 2- and 3-bit runs took 53 minutes each on a shared machine) | 496, 466 and 466 words; none left uncorrected, no 3-bit word counted corrected, 609 uncorrectable words counted in 315 poisoned lines |

Synthesis of the pnr size (`make synth-pnr`, Yosys and ABC with OpenSTA at the slow corner, no wire parasitics) against the cell budgets, 224,224 cells and 235 macros in all:

| group | cells | budget |
|---|---|---|
| `dorl_trk` | 95,466 | 40,000 |
| `dorl_tagpipe` with `dorl_part` | 19,902 | 20,000 |
| `dorl_data` with the ECC units | 23,283 | 25,000 |
| line buffer, victim buffer, response queues, memory port, stash, RAS and `dorl_sop` | 43,624 | 30,000 |
| slice | 182,275 | 115,000 |
| ring ingress | 26,093 | 24,000 |
| hash and crossbars | 6,957 | 8,000 |
| configuration, notice arbiter, reset | 8,872 | 10,000 |
| shared units (ring build) | 41,949 | 42,000 |
| axi ingress (`bash syn/synth.sh pnr dorl_ingress_axi`, run by the same target) | 101,491 | 60,000 as a layout block |

At 575 MHz (OpenSTA, WC corner, no wire parasitics) the pnr size fails in `dorl_trk` with a worst slack of -151.1 ps and 850 failing endpoints (entry state into the retry unit's per-port counts and the control-response register). `dorl_evict` meets it with 20.3 ps, short of the 150 ps margin, on the path from the memory port's line-check address through the marker compare. Every other unit has at least 150 ps (`doc/implementation.rst`, Results). The axi ingress, timed alone, fails by 14.7 ps on 24 endpoints of port 0.

The patrol scrub, the correctable-error table, retirement and maintenance added about 9,600 cells to the pnr size: `dorl_sop` 3,267, `dorl_ras` 3,167 more than before (5,756), the tag pipeline's set-level path about 2,070 and the maintenance registers of `dorl_cfg` about 1,100.

## Known issues

- Area and timing miss the revision's budgets after two attempts at each unit (table above). `dorl_trk` is at 95,466 cells against 40,000: the ordering matrices were replaced by per-set and per-line chains, but admission (35,435 cells with the 48-entry line-address CAM and the chain multiplexers), the 48 entries (27,354) and the retry unit (15,085) remain, and it fails 575 MHz by 151.1 ps. The buffer group is at 43,624 against 30,000 (victim buffer 14,555 and line buffer 11,623, of which about 8,400 cells are the syndrome units on their outputs), the slice at 182,275 against 115,000, and the ring ingress at 26,093 against 24,000. `dorl_evict` has 20.3 ps of slack, below the 150 ps margin.
- The axi ingress synthesizes to 101,491 cells, above the 60,000-cell limit of a block that `make pnr` lays out, and fails timing by 14.7 ps in the reorder buffer's direct retire. Its request boundary toward the crossbar is not registered on the ingress side, because registering it adds a cycle to the 14-cycle axi hit.
- `make pnr` took `dorl_ingress_ring` through the flow's synthesis (27,855 cells) and floorplan on the tree before this release, and `dorl_notice_arb` on an earlier one. The axi ingress reached the flow's floorplan with 129,944 cells, over the limit, on the same earlier tree. The other blocks have not been through the flow on this RTL, no block has been placed or routed, and the gate-level check has run only on earlier `make synth-pnr` netlists.
- `make synth` (full size) has not completed a run, so the full size has no cell count or timing.
- `make boundary` (run on an earlier tree) finds block boundaries with logic on both sides: ingress to hash requests, the response ready chain from the ingress through the response crossbar into `dorl_rspq`, stash to notice arbiter, and inside the slice the data array and line buffer (`lrd`, `lwr`), data array to victim buffer (`vwr`), data array and tag pipeline to the trackers (`devt`, `dop_ready`, `tp_rsp`, `tp_req_ready`), the admission write into the line buffer, line buffer to response queue, victim buffer and memory port (`lchk`), and `dorl_ras` to `dorl_cfg` and the tag pipeline. Registering the front-end ones costs a cycle of hit latency or a line-wide skid register per port.
- The response queues, victim buffer and line buffer keep their storage in RAM macros and move one codeword per cycle inside, but the channels from `dorl_data` into them (`lrd`, `lwr`, `vwr`, `drsp`) still carry whole lines.
- The miss-stream memory bandwidth is below the 32 B/cycle per slice of the memory port (figures above). A fill or tag update reads the tag row before writing it, because the tag RAM has no per-way write enable, so a miss takes four tag-RAM slots instead of three. On the axi build the four 32-byte subordinate ports shared by eight slices bound the figure at 16 B/cycle per slice.
- A scrub step holds its set for about 12 cycles plus 18 per valid line (about 280 cycles for a full 16-way set). In `hot_set_sweep` it adds up to 235 cycles (ring) and 234 cycles (axi) to a read of a full set, against the 64 cycles of a set step without errors, so the case is a known issue. A partition clean-invalidate or invalidate removes at most one line per 18 cycles per slice, because each poison-marker release visits the 16 markers one per cycle.
- Mutants (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies only): row 28 (`dorl_ingress_axi_port`, `&&` to `||` on the read and write turn of the line request) survives `axi_turn`, which bounds how long a port's waiting line read or line write can be passed by the other kind. With that row applied, every posted request of the case is answered in the same cycle as without it, so the row changes no order that the case can see, and the `axi` rows do not run in CI. Row 30 is waived with its reason (`dv/mutants/waived.txt`), and row 4 is proved equivalent by eqy. Row 8, waived before, is now caught by the tag pipeline testbench, so its waiver is no longer used. An eqy proof of row 30 ran out of memory in the write data partitions. Rows 3 and 18 left the table because their lines are gone, and rows 35 to 41 were drawn for the set-level engine, the error table, the scrub walker, the configuration, the response queues and the tag-entry fix.
- The retry model now has the grant pick that is dropped and retried at the source's next turn when admission takes the last room, a registered pending-grant count, and a reservation released after its time-out, but it has no cycle count and no crossbar ready flags, so the retry ready withheld for a cycle at a tracker limit of 1 and the 1 to 48 cycles of the release are outside it (`doc/models.rst`). Its checks were run on this tree, and `retry` took 339 s on a loaded machine, past the five-minute aim. The pipeline model was not run on this tree.
- `dorl_data.sv` holds about 670 lines of logic, past the 600-line guideline for one file.
- SymbiYosys proofs (`make formal`) and the coverage target do not exist yet.
- `.ci/run` in a clean clone with an empty HOME, on eight cores shared with six long measurement runs and separate mutant checks, passed lint and elab in 222 s and every unit and top-level case in 1,215 s, and ran its mutant stage in about 1,320 s, 46 minutes in all, so the 30-minute aim is not shown. In that run every mutant row was caught, proved or waived except row 40, which survived with its earlier case list. With the `latency` case that now leads its list it is caught, which was checked on its own.
