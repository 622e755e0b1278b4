# Dorab-LLC

Dorab-LLC is a sliced, 16-way, 8 MiB shared last-level cache in SystemVerilog: eight 1 MiB slices with 64-byte lines, 64 way-partitioned classes of service, I/O write stashing, and DEC-TED protection on every 256-bit data word. Two builds of `dorl_top` come from one source tree. The ring build takes four 512-bit request/response flit ports with link credits, and the axi build four AXI4 subordinate ports with 256-bit data. Both have one AXI4 manager per slice toward memory, an APB register port, a stash notice port and interrupt lines.

```
   ring: 4 flit ports (512-bit, credits)      axi: 4 AXI4 subordinates (256-bit)
                     \                              /
          dorl_ingress_ring                 dorl_ingress_axi (4 x dorl_ingress_axi_port)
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
- 48 trackers per slice with a line-address CAM, per-line ordering, per-set decision order, miss merging, a per-port tracker limit, and the ring retry and credit-grant handshake with release of refused resends and a reservation time-out. The tracker is built as five units (admission and ordering, retry and counters, entries, request channels, response channels) with a registered pick in every channel.
- Four-stage tag pipeline over two single-port tag banks, 16-way compare with SECDED on every tag entry, a table of repaired entries so a stuck tag bit costs one replay, and partition-aware 2-bit SRRIP with way masks and capacity limits.
- Banked data array that reads and writes one 275-bit codeword per cycle, with a shortened BCH code over GF(2^9) plus overall parity, one syndrome unit with a zero-syndrome bypass, one corrector that solves the locator quadratic in closed form and matches both roots against every bit position in four added cycles, corrected write-back, read-modify-write of partial words and poison for uncorrectable words. A line leaves the array only when both words' syndromes are known. Codewords are kept in every data buffer and checked where data leaves it.
- Victim buffer with same-line write ordering, a poison marker table for failed write-backs whose release compares every marker at once, no-allocate writes held to their B response, and out-of-order fills with RUSER poison and SLVERR/DECERR handling.
- Stashing into the named partition with notices, a drop policy and drop counters.
- Patrol scrub of every tag entry and every valid line at a programmed interval, an eight-entry table of correctable-error locations per slice, and retirement of a location that reaches the programmed threshold.
- Clean, clean-invalidate and invalidate by set and way, by address range and by partition, started by APB registers, with busy, done and error status and a completion interrupt. Scrub steps, maintenance set steps and retirement are set-level operations that close their set at admission and run in four slots per slice (`dorl_sop`). A step reads the valid lines of its set back to back through the data array, so a full 16-way set with no error found is held for at most 64 cycles.
- An AXI port that has both a line read and a line write ready issues the kind that did not go last, so neither can be held off by a stream of the other.
- APB registers for masks, limits, partition count, tracker limit, reservation time-out, scrub, retirement and maintenance, error logs and counters, occupancy, interrupts and the ID (`include/dorl_regs.h`).

The specification of everything visible at the ports and registers is `doc/interface.rst`. The unit interfaces are in `doc/microarch.rst`, the code in `doc/ecc.rst`, synthesis, layout and the formal proofs in `doc/implementation.rst`, coverage and the cover points in `doc/verification.rst`, the protocol models in `doc/models.rst` and the design review in `doc/design_review.rst`.

## Build and test

The tools are Verilator 5.052, Yosys 0.69 with `read_slang`, slang, SymbiYosys with yices and ABC, eqy, rumur and Python 3 with `galois` (from PyPI). `.ci/run` installs the Debian and Python packages and runs the CI targets: lint and elab, formal, the unit-testbench mutant rows and the builds side by side, then the tests and coverage beside the top-level mutant rows, with job counts taken from `nproc`.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` (waivers with reasons in `rtl/lint/waivers.vlt`) and slang on both builds, full and pnr size |
| `make elab` | Yosys elaboration of both builds at both sizes, failing on any latch, combinational loop, undriven or multiply driven net |
| `make test` | the unit testbenches of `dorl_ecc`, `dorl_tagpipe` and `dorl_trk`, then the named top-level cases of `dv/tests/tests.txt` on both builds |
| `make test VARIANT=ring SEED=11` | the same for one build, with every case's seed offset by 10 |
| `make build VARIANT=axi` | builds `build/axi/Vdorl_top`, with line, branch and cover-point coverage and the bound checkers of `dv/formal/bind.f` |
| `make coverage` | merges the coverage of the last `make test` and reports lines, branches and cover points per unit (`doc/verification.rst`) |
| `make formal` | the SymbiYosys proofs of `dv/formal` at a small configuration (`doc/implementation.rst`, Formal proofs) |
| `make measure` | the measurement cases, figures in `build/VARIANT/measure.txt` |
| `make mutants` | the planted-fault runs of the units listed in `dv/mutants/enabled.txt` |
| `make model` | the rumur models of the retry handshake and the slice pipeline (outside CI) |
| `make synth`, `make synth-pnr` | Yosys synthesis of the full or pnr size with cells per unit and OpenSTA timing (outside CI, `doc/implementation.rst`) |
| `make pnr` | the OpenROAD flow on the pnr size block by block from `syn/config.mk` and `syn/dorl.sdc`, through synthesis and floorplan by default (`BLOCK=` picks one block, `PNR_STAGE=finish` runs to the end and tabulates the sign-off reports with `syn/pnr_report.py`; outside CI) |
| `make boundary` | every block port with logic at both ends in the pnr-size netlists of both builds, failing on any (run by `make synth-pnr`, outside CI) |

The testbench binary runs a case directly, for example:

```
./build/ring/Vdorl_top --seed 11 --traffic stash_mix --inject data:2bit:1e-3
./build/axi/Vdorl_top --seed 4 --traffic malformed:0.1 --partitions 8
```

The first command prints its injected and corrected words. At seed 11 it injected 11 two-bit words, of which one was read and corrected, eight were overwritten before they were read and two were still in the array at the end, with no wrong data and no uncorrectable word.

Sizes are package parameters. The default build is the full size. `+define+DORL_PNR` selects the pnr size (one slice of 512 sets and 8 ways, 256 KiB).

The layout runs unit by unit, as the pnr size of the full block is past 40,000 cells. The blocks are `dorl_ingress_ring`, `dorl_ingress_axi_port` (one AXI subordinate port, laid out once for the four), `dorl_hash` (hash and both crossbars), `dorl_cfg`, `dorl_notice_arb`, the tracker units `dorl_trk_adm`, `dorl_trk_retry` (with `dorl_trk_count`), `dorl_trk_ent`, `dorl_trk_req` and `dorl_trk_rsp`, and the slice units `dorl_tagpipe` (with `dorl_part`), `dorl_data` (with the ECC units), `dorl_lbuf`, `dorl_evict`, `dorl_rspq`, `dorl_mem`, `dorl_stash`, `dorl_ras` and `dorl_sop`, each at the pnr size (`doc/implementation.rst`, Layout). `dorl_trk` and `dorl_ingress_axi` hold only instances and wiring.

## Measured results

Measured on both builds with seed 1 by the measurement cases (`latency`, `bandwidth`, `isolation`, `miss_bandwidth`, `correction_1bit`, `correction_2bit`, `correction_3bit` and `hot_set_sweep`, which `make test` runs, and `ecc_words_1bit`, `ecc_words_2bit` and `ecc_words_3bit`, which only `make measure` runs).

| figure | target | ring | axi |
|---|---|---|---|
| unloaded read-hit latency | 14 cycles or less | 14 cycles | 14 cycles |
| added latency of a corrected read | 4 cycles or less | 4 cycles | 4 cycles |
| hit bandwidth per loaded slice, 25 % writes, 10 % malformed | 28.8 B/cycle | 30.1 B/cycle | 30.9 B/cycle |
| victim partition misses alone and with a thrashing neighbour | identical | 260 and 260 | 260 and 260 |
| memory read bandwidth per slice on a miss stream, averaged over the eight slices | 32 B/cycle (0.5 misses per cycle) | 19.7 B/cycle | 7.5 B/cycle |
| injected 1- and 2-bit data errors at 1e-3 per word over 12,000 cycles of random traffic (`correction_1bit`, `correction_2bit`) | all corrected | 27 and 17 words injected, 20 and 11 read and corrected, the others overwritten or not read, no wrong data | 19 and 10 words injected, 10 and 6 read and corrected, the others overwritten or not read, no wrong data |
| injected 3-bit data errors at 1e-3 per word over 12,000 cycles (`correction_3bit`) | all detected | 25 words injected, 23 uncorrectable reads counted, none counted corrected or returned as good data | 22 words injected, 13 uncorrectable reads counted, none counted corrected or returned as good data |
| words injected at 1e-3 per word written over 600,000 (ring 1-bit), 700,000 (ring 2- and 3-bit) and 450,000 (axi) cycles of random traffic, then read back (`ecc_words_1bit`, `_2bit`, `_3bit`) | at least 1,000 of each weight across both builds, all 1- and 2-bit words corrected, all 3-bit words detected | 858, 950 and 960 words; none left uncorrected, no 3-bit word counted corrected, 1,267 uncorrectable words counted in 566 poisoned lines | 496, 466 and 466 words; none left uncorrected, no 3-bit word counted corrected, 609 uncorrectable words counted in 315 poisoned lines |
| added wait of a read of a full 16-way set under patrol scrub (`hot_set_sweep`) | 64 cycles or less | 55 cycles (97 with scrub, 42 without) | 55 cycles (97 with scrub, 42 without) |

The rows above come from the CI run of this RTL, except the `ecc_words` counts, which come from the RTL before the tracker blocks, the pipelined set step and the parallel marker release and were not rerun. Together the two builds injected 1,354, 1,416 and 1,426 words of weight 1, 2 and 3 in those runs.

Synthesis of each unit alone at the pnr size (`bash syn/synth.sh pnr MODULE`, Yosys with OpenSTA at the WC corner, no wire parasitics), the layout blocks at 575 MHz:

| unit | cells | worst slack |
|---|---|---|
| `dorl_trk_adm` | 35,005 | -27.0 ps |
| `dorl_trk_ent` | 29,709 | -141.0 ps |
| `dorl_trk_retry` with `dorl_trk_count` | 15,009 | -175.5 ps |
| `dorl_trk_req` | 6,959 | 117.1 ps |
| `dorl_trk_rsp` | 10,471 | 52.4 ps |
| `dorl_ingress_axi_port` | 25,603 | 350.2 ps |
| `dorl_tagpipe` with `dorl_part` | 19,969 | 333.5 ps |
| `dorl_data` with the ECC units | 23,909 | 225.8 ps |
| `dorl_evict` | 19,436 | 345.8 ps |
| `dorl_lbuf` | 11,038 | 202.3 ps |
| `dorl_rspq` | 5,923 | 424.2 ps |
| `dorl_stash` | 356 | 671.4 ps |
| `dorl_sop` | 6,850 | 472.8 ps |
| `dorl_ras` | 5,701 | 184.5 ps |
| `dorl_cfg` | 9,178 | 258.1 ps |

The tracker units were timed inside `bash syn/synth.sh pnr dorl_trk` (936 failing endpoints, the worst from the request input through the reservation ranks into the grant), and `dorl_trk_req` and `dorl_trk_rsp` fail at the full size (`bash syn/synth.sh full dorl_trk`, worst -440.4 ps in the retry unit). The axi ingress as a whole has 102,730 cells and 370.0 ps at both sizes. `make synth-pnr` on this RTL gives the ring build 235,182 cells and 234 macros (the trackers 96,775) and fails 575 MHz inside the slice with a worst slack of -230.7 ps and 1,235 failing endpoints, the worst from the tag pipeline's partition decode register through the tag result into tracker entry state, and by 18.7 ps on one slice output. Every shared unit meets it with at least 265.2 ps. `make synth` was not run on this RTL. On the RTL before the tracker blocks `make synth` completed for the first time: 1,777,240 cells, 2,316 macros and a worst slack of -322.9 ps with 816 failing endpoints, 813 of them in `dorl_trk` (`doc/implementation.rst`, Results).

`make pnr BLOCK=NAME PNR_STAGE=finish` took `dorl_mem` and `dorl_notice_arb` (RTL before the tracker blocks, unchanged since) through the whole flow with every net routed, no router DRC violation and positive setup slack at WC and hold slack at BC (`doc/implementation.rst`, Layout).

## Continuous integration

`.ci/run` in a clean clone with an empty HOME, on eight otherwise idle cores, passed every stage in 1,981 s, past the 30-minute aim by 181 s (`doc/verification.rst`, Continuous integration).

| stage | result | time |
|---|---|---|
| lint and elab | both builds at both sizes clean | 498 s |
| formal | 2 properties proved, 12 bounded at 14 to 40 cycles, covers reached | 108 s |
| build | both simulation models with coverage | 454 s |
| test | 123 top-level cases (63 ring, 60 axi) and the three unit testbenches pass | 1,157 s after the build |
| coverage | 99.2 % of lines and 99.1 % of branches, 145 cover points hit or listed | 7 s after the tests |
| mutants | 33 rows: 30 caught, row 4 proved equivalent, rows 28 and 30 waived | 1,595 s (unit testbench rows), 1,527 s after the build (top-level rows) |

## Known issues

- The trackers fail 575 MHz at both sizes after two attempts. The best figures are those of the unit before its split into blocks, -151.1 ps with 850 failing endpoints at the pnr size (`make synth-pnr`) and -323.0 ps at the full size (`bash syn/synth.sh full dorl_trk`). The split with a registered pick in every channel, registered credit grants, fill events, owner lookup and release counts gave -175.5 ps with 936 failing endpoints at the pnr size (request input through the reservation ranks into the grant) and -440.4 ps at the full size (request input into the count flags, and the tag result into entry state). The ready of the tag, data op and control response channels still reaches entry state through each channel's take, unregistered on both sides of the boundary between `dorl_trk_req` or `dorl_trk_rsp` and `dorl_trk_ent` (`doc/design_review.rst`, row 34). In the whole pnr-size design (`make synth-pnr`) the worst path runs from the tag pipeline through the tag result into tracker entry state, -230.7 ps with 1,235 failing endpoints.
- On the RTL before the tracker blocks, the full size (`make synth`) also failed on two `dorl_evict` endpoints (-18.5 ps) and on `mem_wlast_o` of the slice (-18.7 ps). `dorl_evict` alone now has 345.8 ps at both sizes, but the full size has not been synthesized again.
- Only `dorl_mem` and `dorl_notice_arb` have been laid out through the whole flow. `dorl_ingress_ring` stops in clock-tree synthesis: its request FIFO macros are written straight from the ports and need 50 ps of hold, which took 7,625 hold buffers of which 219 could not be placed, and `req_o` is driven straight from macro read data and fails setup by 124.5 ps. The fix is a register on each side of the FIFO in the RTL. `dorl_hash` stopped in placement and was not rerun. The other blocks have not been through the flow on this RTL, and the gate-level check (`make gl_check`) has not been run on this RTL.
- Block boundaries with logic on both sides remain: the axi line request's ready from the crossbar, which meets about 780 ps of logic inside `dorl_ingress_axi_port`, the tracker channel takes above, and those that `make boundary` listed on an earlier tree (ingress to hash requests, the response ready chain into `dorl_rspq`, stash to notice arbiter, data array to line buffer, victim buffer and trackers, tag pipeline to trackers, line buffer to response queue, victim buffer and memory port, and `dorl_ras` to `dorl_cfg` and the tag pipeline). The constraint file treats a logic-side port as driven from a flop on the other side, which holds only where the boundary is registered. The refused-resend register of `dorl_core` (a few flops) and the reset synchronizer `dorl_rst_sync` lie outside every layout block.
- The cell budgets of the area revision stay missed and are not worked on for their own sake (`doc/implementation.rst`): the trackers at about 97,000 cells against 40,000, the buffer group, the slice and the ring ingress. `make synth-pnr` counts 235,182 cells on this RTL.
- The miss-stream memory bandwidth is below the 32 B/cycle per slice of the memory port (figures above). A fill or tag update reads the tag row before writing it, because the tag RAM has no per-way write enable, so a miss takes four tag-RAM slots instead of three. On the axi build the four 32-byte subordinate ports shared by eight slices bound the figure at 16 B/cycle per slice.
- A maintenance set step sends one `TpSetWay` per way and waits for its result, about 7 cycles per way, so it is not held to the 64 cycles of a scrub step. Before the marker release became a parallel compare a 16-line partition flush held its set about 295 cycles. Releases now go every other cycle, and the step time with that change has not been measured.
- The response queues, victim buffer and line buffer move one codeword per cycle inside, but the channels from `dorl_data` into them (`lrd`, `lwr`, `vwr`, `drsp`) still carry whole lines.
- Mutants (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies only): rows 28 and 30 are waived with their reasons (`dv/mutants/waived.txt`). Row 28 (`dorl_ingress_axi_port`, `&&` to `||` on the line request handshake) differs from the design only when the crossbar raises ready without valid, which its own assertion rules out, so `axi_turn` answers every request in the same cycle with and without it. Row 4 is proved equivalent by eqy. Row 8, waived before, is caught by the tag pipeline testbench. Rows 35 and 40 left the table because their lines are gone (the slot state flag of `dorl_sop` and the empty check that moved into the library queue).
- Formal proofs (`make formal`): the two ring credit properties are proved, and the tag, ordering, single-answer, allocation, count, reservation and progress properties are bounded at 14 to 40 cycles (`doc/implementation.rst`, Formal proofs). The tracker harness misses without allocating, so hits, merges, fills and victim reads are not in the tracker proofs, a full retry, grant, resend and fill round does not fit in their depth, and the tracker's internal counters are not compared with the populations they mirror.
- Cover points that no case hits (`dv/cover/known_issues.txt`): clean and clean-invalidate by set and way, a maintenance write-back answered with an error, DECERR completions (both builds) and DECERR B responses (axi), and a corrected 2-bit error in the old line of a partial write (axi).
- The retry model has the dropped and retried grant pick, a registered pending-grant count and a reservation released after its time-out, but no cycle count and no crossbar ready flags, so the retry ready withheld for a cycle at a tracker limit of 1 and the 1 to 48 cycles of the release are outside it (`doc/models.rst`). `retry` took 339 s on a loaded machine, past the five-minute aim. The pipeline model was not run on this RTL.
- `dorl_trk_entry.sv` (881 lines), `dorl_data.sv` (762), `dorl_trk_retry.sv` (709) and `dorl_sop.sv` (644) are past the 600-line guideline for one file.
- The `ecc_words` counts come from the RTL before the tracker blocks and the pipelined set step and were not rerun, because each ring case takes about 50 minutes. The other figures come from the cases that CI runs, and `make measure` itself was not run on this RTL.
- `.ci/run` took 1,981 s on eight idle cores, past the 30-minute aim. The two-core time has not been measured.
