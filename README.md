# Dorab-LLC

Dorab-LLC is a sliced, 16-way, 8 MiB shared last-level cache in SystemVerilog: eight 1 MiB slices with 64-byte lines, 64 way-partitioned classes of service, I/O write stashing, and DEC-TED protection on every 256-bit data word. Two builds of `dorl_top` come from one source tree. The ring build takes four 512-bit request/response flit ports with link credits, and the axi build four AXI4 subordinate ports with 256-bit data. Both have one AXI4 manager per slice toward memory, an APB register port, a stash notice port and interrupt lines.

```
   ring: 4 flit ports (512-bit, credits)      axi: 4 AXI4 subordinates (256-bit)
                     \                              /
   dorl_ingress_ring (4 x dorl_ingress_ring_port)   dorl_ingress_axi (4 x dorl_ingress_axi_port)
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

- XOR slice hash over the line address, request-and-grant crossbar with a registered output, and per-port response queues, so a port that stops taking responses stalls only itself. Each slice drives each port from an output register, and the response crossbar takes a response with a registered ready one cycle after it loaded it.
- 48 trackers per slice with a line-address CAM, per-line ordering, per-set decision order, miss merging, a per-port tracker limit, and the ring retry and credit-grant handshake with release of refused resends and a reservation time-out. The tracker is built as five units (admission and ordering, retry and counters, entries, request channels, response channels) with a registered pick in every channel. Every output of the entries is a register decoded from their next state, and the channel takes and the tag request and data op payloads leave registers. Each unit decides an admission itself from the request and registered flags of the retry unit (a one-hot next free tracker and an oldest flag per reservation), and the line buffer writes an admitted request's data from a capture register one cycle later.
- Four-stage tag pipeline over two single-port tag banks, 16-way compare with SECDED on every tag entry, a table of repaired entries so a stuck tag bit costs one replay, and partition-aware 2-bit SRRIP with way masks and capacity limits. Requests enter through a skid buffer with a registered ready, and the tag result reaches the trackers from a register. A read hit that holds a response credit has its data op formed by the tag pipeline at T3, so the hit keeps its cycle.
- Banked data array that reads and writes one 275-bit codeword per cycle, with a shortened BCH code over GF(2^9) plus overall parity, one syndrome unit with a zero-syndrome bypass, one corrector that solves the locator quadratic in closed form and matches both roots against every bit position in four added cycles, corrected write-back, read-modify-write of partial words and poison for uncorrectable words. A line leaves the array only when both words' syndromes are known. Read hit ops, tracker ops and set-level ops each enter through a two-entry skid buffer with a registered ready, which passes an op through when it is empty, and a waiting tracker op is passed by at most two other ops. The line leaves toward the response queues, the line buffer and the victim buffer from port registers. Codewords are kept in every data buffer and checked where data leaves it.
- Victim buffer with same-line write ordering, a poison marker table for failed write-backs whose release compares every marker at once, no-allocate writes held to their B response, and out-of-order fills with RUSER poison and SLVERR/DECERR handling.
- Stashing into the named partition with notices, a drop policy and drop counters.
- Patrol scrub of every tag entry and every valid line at a programmed interval, an eight-entry table of correctable-error locations per slice, and retirement of a location that reaches the programmed threshold.
- Clean, clean-invalidate and invalidate by set and way, by address range and by partition, started by APB registers, with busy, done and error status and a completion interrupt. Scrub steps, maintenance set steps and retirement are set-level operations that close their set at admission and run in four slots per slice (`dorl_sop`). A step reads the valid lines of its set back to back through the data array, so a full 16-way set with no error found is held for at most 64 cycles.
- Each ring port is one block (`dorl_ingress_ring_port`) with a six-flit request FIFO in flops, so a source holds six request credits, and its own parity and field checks, line encoder and response side.
- An AXI port that has both a line read and a line write ready issues the kind that did not go last, so neither can be held off by a stream of the other.
- APB registers for masks, limits, partition count, tracker limit, reservation time-out, scrub, retirement and maintenance, error logs and counters, occupancy, interrupts and the ID (`include/dorl_regs.h`).

The specification of everything visible at the ports and registers is `doc/interface.rst`. The unit interfaces are in `doc/microarch.rst`, the code in `doc/ecc.rst`, synthesis, layout and the formal proofs in `doc/implementation.rst`, coverage and the cover points in `doc/verification.rst`, the protocol models in `doc/models.rst` and the design review in `doc/design_review.rst`.

## Build and test

The tools are Verilator 5.052, Yosys 0.69 with `read_slang`, slang, SymbiYosys with yices and ABC, eqy, rumur and Python 3 with `galois` (from PyPI). `.ci/run` installs the Debian and Python packages and runs the CI stages (Continuous integration below).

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
| `make synth` | Yosys synthesis and OpenSTA timing of the full size of both builds, and of the ingress blocks and `dorl_hash` alone, with cells per unit and a slack table that fails on any run with less than 150 ps of slack, a failing endpoint or no readable timing report (outside CI, `doc/implementation.rst`) |
| `make synth-pnr` | the same for the pnr size of both builds and the axi ingress alone, with the cells per budget group and `make boundary` (outside CI) |
| `make pnr` | the sign-off run: every block of `syn/config.mk` through the whole OpenROAD flow from one config and `syn/dorl.sdc`, a table of the sign-off values that fails on any block with an unrouted net, a router DRC violation, negative setup slack at WC or hold slack at BC, or more than 60,000 cells, then `make gl_check` (outside CI) |
| `make pnr BLOCK=NAME PNR_STAGE=STAGE` | a partial run of one block, or of every block up to one flow stage (`synth`, `floorplan`, `place`, `cts`, `route` or `finish`) |
| `make gl_check` | the RAM mapping check and the gate-level check in Icarus of the pnr-size netlist of each build, synthesized again first when it is missing or older than any file under `rtl/` or the synthesis script: every control output known after reset from unknown state, then a write and a read-back on a ring port (ring) and on an AXI subordinate port (axi) (outside CI) |
| `make boundary` | every block port with logic at both ends in the pnr-size netlists of both builds, synthesized again first when missing or older than the RTL, failing on any (run by `make synth-pnr`, outside CI) |

The testbench binary runs a case directly, for example:

```
./build/ring/Vdorl_top --seed 11 --traffic stash_mix --inject data:2bit:1e-3
./build/axi/Vdorl_top --seed 4 --traffic malformed:0.1 --partitions 8
```

The first command prints its injected and corrected words. On commit fbad85c it injected 14 two-bit words at seed 11, of which five were read and corrected, five were gone from the array before they were read and four were still in the array at the end, with no wrong data and no uncorrectable word.

Sizes are package parameters. The default build is the full size. `+define+DORL_PNR` selects the pnr size (one slice of 512 sets and 8 ways, 256 KiB).

The layout runs unit by unit, as the pnr size of the full block is past 40,000 cells. The blocks are `dorl_ingress_ring_port` (one ring port, laid out once for the four), `dorl_ingress_axi_port` (one AXI subordinate port, laid out once for the four), `dorl_hash` (hash and both crossbars), `dorl_cfg`, `dorl_notice_arb`, the tracker units `dorl_trk_adm`, `dorl_trk_retry` (with `dorl_trk_count`), `dorl_trk_ent`, `dorl_trk_req` and `dorl_trk_rsp`, and the slice units `dorl_tagpipe` (with `dorl_part`), `dorl_data` (with the ECC units), `dorl_lbuf`, `dorl_evict`, `dorl_rspq`, `dorl_mem`, `dorl_stash`, `dorl_ras` and `dorl_sop`, each at the pnr size (`doc/implementation.rst`, Layout). `dorl_trk`, `dorl_ingress_ring` and `dorl_ingress_axi` hold only instances and wiring.

## Measured results

Measured on both builds with seed 1 by the measurement cases (`latency`, `bandwidth`, `isolation`, `miss_bandwidth`, `correction_1bit`, `correction_2bit`, `correction_3bit` and `hot_set_sweep`, which `make test` runs, and `ecc_words_1bit`, `ecc_words_2bit` and `ecc_words_3bit`, which only `make measure` runs).

| figure | target | ring | axi |
|---|---|---|---|
| unloaded read-hit latency | 14 cycles or less | 14 cycles | 14 cycles |
| added latency of a corrected read | 4 cycles or less | 4 cycles | 4 cycles |
| hit bandwidth per loaded slice, 25 % writes, 10 % malformed | 28.8 B/cycle | 38.0 B/cycle | 30.8 B/cycle |
| victim partition misses alone and with a thrashing neighbour | identical | 260 and 260 | 260 and 260 |
| memory read bandwidth per slice on a miss stream, averaged over the eight slices | 32 B/cycle (0.5 misses per cycle) | 20.6 B/cycle | 7.1 B/cycle |
| injected 1- and 2-bit data errors at 1e-3 per word over 12,000 cycles of random traffic (`correction_1bit`, `correction_2bit`) | all corrected | 29 and 18 words injected, 14 and 11 read and corrected, the others overwritten or not read, no wrong data | 19 and 10 words injected, 5 and 6 read and corrected, the others overwritten or not read, no wrong data |
| injected 3-bit data errors at 1e-3 per word over 12,000 cycles (`correction_3bit`) | all detected | 29 words injected, 16 uncorrectable reads counted, none counted corrected or returned as good data | 22 words injected, 12 uncorrectable reads counted, none counted corrected or returned as good data |
| words injected at 1e-3 per word written over 600,000 (ring 1-bit), 700,000 (ring 2- and 3-bit) and 450,000 (axi) cycles of random traffic, then read back (`ecc_words_1bit`, `_2bit`, `_3bit`) | at least 1,000 of each weight across both builds, all 1- and 2-bit words corrected, all 3-bit words detected | 1,392, 1,594 and 1,628 words, none left uncorrected, no 3-bit word counted corrected, and 1,208 uncorrectable words counted in 942 poisoned lines | 498, 467 and 470 words, none left uncorrected, no 3-bit word counted corrected, and 461 uncorrectable words counted in 337 poisoned lines |
| added wait of a read of a full 16-way set under patrol scrub (`hot_set_sweep`) | 64 cycles or less | 57 cycles (105 with scrub, 48 without) | 56 cycles (105 with scrub, 49 without) |
| cycles added to a partition clean by four neighbouring full 16-way sets of one slice (`maint_step_hold`) | 160 cycles or less (32 + 2 × 64) | 129 cycles | 129 cycles |
| added wait of a read of those sets during the cleans (`maint_step_hold`) | 416 cycles or less (160 and 4 for each covered line) | 118 cycles (161 with cleans, 43 without) | 132 cycles (175 with cleans, 43 without) |
| added wait of a read of one full 16-way set (4 dirty and 12 clean lines) during a partition clean that covers only that set (`maint_step_alone`) | 64 cycles or less (32 + 2 × 16) | 57 cycles (71 with the clean, 14 without) | 57 cycles (71 with the clean, 14 without) |
| added wait of a hit on one full set of 16 dirty lines during each of eight partition cleans that cover only that set (`maint_step_dirty_clean`) | 64 cycles or less | 58 cycles | 57 cycles |
| the same for partition clean-invalidates, timed by reads of lines of the set that are not cached (`maint_step_dirty_inv`) | 64 cycles or less | 59 cycles | 53 cycles |
| the same for range cleans and clean-invalidates in turn, hit and uncached read (`maint_step_dirty_range`) | 64 cycles or less | 59 and 53 cycles | 58 and 52 cycles |

The rows above come from the `.ci/run` of commit a5c97d8, except the `ecc_words` rows, which come from `dv/tests/run_tests.sh VARIANT 1 CASE` on RTL commit d12d072, and the `hot_set_sweep`, `maint_step_hold` and `maint_step_alone` rows, which come from the same script on RTL commit b488035, and the three `maint_step_dirty` rows, which come from it on RTL commit 1c3cb0c (seeds 2 and 3 of those cases gave at most 60 cycles on the ring build and 58 on the axi build), where the way streams of a slice go ahead of the scans of other steps (`doc/microarch.rst`, Maintenance and retirement stream). The six `ecc_words` runs were made with `CASE_TIMEOUT=0`, which turns off the time limit of the script, at most three at a time on a shared machine, and took 1,085 to 1,292 s of CPU time on the ring build and 884 to 894 s on the axi build. Together the two builds injected 1,890, 2,061 and 2,098 words of weight 1, 2 and 3, and every case met its own minimum. `make measure` as one target was not run on this RTL. A read of a poisoned line no longer counts its uncorrectable word again, so `correction_3bit` counts fewer uncorrectable reads than on earlier RTL.

Synthesis of each unit alone (`bash syn/synth.sh SIZE MODULE`, Yosys with OpenSTA at the WC corner, no wire parasitics) at 575 MHz has no failing endpoint in any layout block. Cells are those of the unit in `make synth-pnr` on commit 1e005f6. The slack inside a unit is that of its paths between its own flops and macros, measured on each unit's change before it was merged into that commit (`dorl_mem` on commit be82518, whose RTL it shares, and `dorl_trk_req` on commit fbad85c). Every unit keeps the 150 ps margin inside. The worst path of `dorl_trk_req` at the full size runs from the request input, on the flop side of its boundary, straight into the write data of its payload RAMs. `dorl_hash` and `dorl_ingress_axi_port` were timed alone at the full size on commit 3fe47db. Their worst slack is at output ports driven from a flop (173.7 ps at `slice_rsp_ready_o` and 157.3 ps at `rvalid_o`), and inside they keep 455.2 ps (the request crossbar's slice register) and 264.8 ps (the initialization flag from its input). At the full size `dorl_hash` has 78,683 cells and `dorl_ingress_axi_port` 25,475 cells and 14 macros. The full size of `dorl_ingress_ring` was not run on this RTL.

| unit | cells (pnr) | slack inside, pnr / full |
|---|---|---|
| `dorl_trk_ent` | 37,992 | 391.0 / 443.0 ps |
| `dorl_trk_adm` | 35,571 | 257.9 / 312.6 ps |
| `dorl_trk_retry` with `dorl_trk_count` | 17,075 | 195.4 / 195.4 ps |
| `dorl_trk_rsp` | 10,513 | 199.8 / 178.0 ps |
| `dorl_trk_req` | 9,026 | 232.3 / 183.8 ps |
| `dorl_tagpipe` with `dorl_part` | 21,646 | 166.0 / 166.0 ps |
| `dorl_data` with the ECC units | 28,912 | 183.3 / 214.8 ps |
| `dorl_rspq` | 25,100 | 229.6 / 229.6 ps |
| `dorl_evict` | 20,094 | 229.6 / 229.6 ps |
| `dorl_lbuf` | 12,025 | 182.3 / 182.3 ps |
| `dorl_sop` | 8,625 | 479.9 (commit b488035) / 541.6 ps |
| `dorl_ras` | 6,399 | 184.5 / 184.7 ps |
| `dorl_mem` | 2,684 | 279.6 / 279.6 ps |
| `dorl_stash` | 584 | 214.8 / 214.8 ps |
| `dorl_notice_arb` | 802 | 1,161.3 / 882.8 ps |
| `dorl_cfg` | 8,977 | 214.8 / 214.8 ps |
| `dorl_ingress_ring_port` | 32,187 (the unit alone, commit c07c54c) | 482.9 / 563.6 ps |
| `dorl_hash` | 16,354 | 229.6 / 455.2 ps |
| `dorl_ingress_axi_port` | 25,518 (a quarter of `dorl_ingress_axi`, commit 3fe47db) | 255.8 / 264.8 ps (commit 3fe47db) |

The output ports of a unit are on the flop side of their boundary, which the constraint file gives 300 ps. A port driven from the library's reset flop through its output buffer has about 150 to 170 ps there, and a port driven straight from the read data of a register file macro, whose clock-to-output is 218 ps, about 80 ps. Those unit figures are set by the port budget, not by a path, and the whole-design run below times every such path with its neighbour.

`make synth-pnr` passed as a whole target on commit b375dba, whose RTL is the present one. The ring design at the pnr size has 403,338 cells and 174 macros and the axi design 384,111 cells and 230 macros, with no endpoint below the 150 ps margin (167.2 ps at `ring_req_crd_o`, 156.8 ps at `sub_rvalid_o`, and 156.8 ps for the axi ingress alone), and `syn/boundary.sh` finds none of the 587 ring and 683 axi port buses with logic at both ends. `make synth` passed as a whole target on commit 998e671, whose RTL is the present one, with no endpoint below the margin in any of its runs. The slice alone at the full size (288,439 cells, 281 macros) has 150.9 ps, from its `req_i` into the generation and source registers of the reservation table, the whole ring design (2,531,713 cells, 2,248 macros) 167.2 ps at `ring_req_crd_o`, the whole axi design (2,507,690 cells, 2,304 macros) 153.1 ps at `sub_rvalid_o`, the ring port block alone (32,180 cells) 167.2 ps, the axi port block alone (25,498 cells, 14 macros) 157.3 ps and `dorl_hash` alone (78,683 cells) 173.7 ps at `slice_rsp_ready_o`. The paragraphs below give the earlier runs.

The whole ring design at the pnr size (`bash syn/synth.sh pnr`, the first run of `make synth-pnr`, on commit 1c3cb0c) has 402,286 cells and 174 macros, the trackers 122,265 of them. No endpoint fails, and every endpoint keeps the 150 ps margin. The worst slack is 167.2 ps, at the `ring_req_crd_o` outputs, which each ring port drives from a flop. The slice has 184.6 ps (the scrub pass count of `dorl_ras`), the trackers 292.6 ps (a mask register of the control response arbiter in `dorl_trk_rsp`), the port counters of `dorl_trk_count` 374.9 ps and the next free register of `dorl_trk_retry` 575.2 ps. On commit a5c97d8 the same run had 135.7 ps from the reservation table's expiry row register into a port count flag, and on commit 5b6fd83, before the grant generation, 167.2 ps. `syn/boundary.sh ring` on the netlist of commit 1c3cb0c finds none of its 585 port buses with logic at both ends (`doc/implementation.rst`, Results). On commit 2af8bbb, before the next free tracker was searched per group of eight, the same run failed by 165.3 ps on 35 endpoints of that search, which ABC had mapped into a chain of about twelve OR gates while the tracker alone met with 172 ps.

The whole axi design at the pnr size (`bash syn/synth.sh pnr dorl_top axi`, commit 1c3cb0c) has 383,349 cells and 230 macros, the trackers 123,362 of them. No endpoint fails, and every endpoint keeps the 150 ps margin. The worst slack is 156.8 ps, at the `sub_rvalid_o` outputs, driven from the R register of each port. The slice has 184.6 ps, the trackers 292.6 ps, the port counters 370.3 ps and the ingress 374.6 ps. On commit a5c97d8 the same run had 136.0 ps, from a control queue count of `dorl_trk_retry` into its next free register. The offer path of each axi port, from the read splitter's burst register into the offer register, had 120.0 ps on commit 9f89746 because each module is mapped on its own and the path crossed three of them, and has 630.6 ps since commit 3fe47db. `syn/boundary.sh axi` on the netlist of commit 1c3cb0c finds none of its 681 port buses with logic at both ends (`doc/implementation.rst`, Results).

The whole designs at the full size were timed again on commit ebd046b, whose RTL is that of commit 1c3cb0c, with the two whole-design runs of `make synth` (`bash syn/synth.sh full` and `bash syn/synth.sh full dorl_top axi`) on the slice model of `bash syn/synth.sh full dorl_slice` from the same RTL. The ring design (2,526,297 cells and 2,248 macros) has no failing endpoint and a worst slack of 167.2 ps at the `ring_req_crd_o` outputs, and the axi design (2,502,274 cells and 2,304 macros) 153.1 ps at the `sub_rvalid_o` outputs. The slices' `req_i` have 330.6 ps and the configuration block 216.2 ps in both. The front blocks alone were not timed again in that run, and their figures below are from the commits named.

`make synth` was run on commit 2af8bbb and stopped after the ring port and the axi port had been timed alone, before `dorl_hash`. The whole ring design at the full size (2,457,073 cells and 2,248 macros) and the whole axi design (2,433,050 cells and 2,304 macros), each with the slice timing model, have no failing endpoint, with worst slacks of 167.2 ps (ring, at the `ring_req_crd_o` outputs) and 153.1 ps (axi, at the `sub_rvalid_o` outputs), and 182.7 ps at the slices' `req_i`. The slice alone has no failing endpoint but only 39.8 ps, from its `req_i` input through the resend's use of its reservation into the next free register of `dorl_trk_retry`, the path that the grouped search of commit a5c97d8 shortened. On commit 1c3cb0c the slice alone at the full size (`bash syn/synth.sh full dorl_slice`, 287,762 cells and 281 macros) has no endpoint below 150 ps. Its worst slack is 157.6 ps, at the `init_done_o` output, driven from a flop, the trackers have 192.3 ps (into the generation copies of the reservation table's rows) and the next free register at least 398 ps, where commit a5c97d8 failed by 31.6 ps on 10 endpoints from `req_i` into the next free register. Timed alone at the full size, `dorl_ingress_ring_port` (32,180 cells) has 167.2 ps at its output ports and 527.1 ps inside, and `dorl_ingress_axi_port` (25,498 cells, 14 macros) 157.3 ps at `rvalid_o` and 286.5 ps inside (commit 2af8bbb). `dorl_hash` alone at the full size has 173.7 ps (commit 3fe47db, whose hash RTL is the present one).

`make pnr BLOCK=NAME PNR_STAGE=finish` took `dorl_stash` and `dorl_ras` (commit 1e005f6), `dorl_notice_arb` (commit bba67d4), `dorl_mem` (commit be82518) and `dorl_cfg` (commit fbad85c, before its RTL changed) through the whole flow with every net routed, no router DRC violation and positive setup slack at WC and hold slack at BC (`doc/implementation.rst`, Layout). `dorl_cfg` and `dorl_sop` pass on commit 37e5078 (10,257 and 11,344 synthesized cells, 100.1 and 131.4 ps of setup slack at WC, 20.3 and 26.1 ps of hold slack at BC). `dorl_evict` on commit d328760 passed with 20,726 synthesized cells, all 26,676 nets routed, no DRC violation, 70.0 ps of setup slack at WC and 22.4 ps of hold slack at BC, since hold is repaired at WC to 20 ps of slack. On commit 9f89746, without that margin, it had missed hold at BC by 0.2 ps. `dorl_ingress_ring_port` on commit e6f291b, whose RTL of the block is the present one, passed clock tree synthesis without a hold buffer (104.1 ps of setup slack) and global routing (58.3 ps of setup and 23.9 ps of hold slack). Its detailed routing was restarted from global routing and was stopped by the kernel for want of memory after 55 minutes, in its second iteration with 5,121 violations left after the first, while another layout and eight other jobs shared the machine, so the block has no result. The run of `dorl_rspq` was stopped in detailed routing to free memory, and the other blocks were not run on this RTL. `syn/gl_check.sh` passed on the ring netlist of commit 1c3cb0c (the present RTL) from `bash syn/synth.sh pnr` (every RAM wrapper size reads the same with and without the macros, every control output is known after reset from unknown state, and a ring write and its read-back are answered correctly), as `make gl_check` had on commit 1e005f6. On commit b375dba, whose RTL is the present one, `make gl_check` passed on the ring and the axi netlist of `make synth-pnr`.

## Continuous integration

`.ci/run` installs the Debian and Python packages, checks that the tools are present and hands every check to `.ci/pool` as one pool of items, with as many items at a time as `nproc` gives cores. Nothing is kept under HOME, and ccache keeps its objects under `build`. The top-level model and the tracker testbench are built without output groups, so a mutant build compiles only the files that its fault changed. `make build` verilates the model without Verilator's `--build` and then compiles it, because the makefile that `--build` runs with `-j` started two verilations of the slice block into one folder at once, and a compile could read a generated file that the second was still writing (the build of mutant row 20 in the CI run of commit 1e973c6 failed on such a file, whose log was not kept, and the race was reproduced with the old makefile).

| item | command | waits for |
|---|---|---|
| `build-VARIANT` | `make build VARIANT=VARIANT`, with half as many compile jobs as cores and at most 4 | |
| `lint-VARIANT`, `lint-VARIANT-pnr`, `slang-VARIANT` | the Verilator and slang lint of one build and size | |
| `elab-VARIANT`, `elab-VARIANT-pnr` | `syn/elab.sh` of one build and size | |
| `case-VARIANT-CASE` | `dv/tests/run_tests.sh VARIANT 1 CASE`, one case of `dv/tests/tests.txt` | `build-VARIANT` |
| `formal-TASK` | `dv/formal/run.sh TASK`, one SymbiYosys task | |
| `unit-ecc`, `unit-tagpipe-SIZE`, `unit-trk-SIZE` | one unit testbench at one size | |
| `mutant-ID` | `dv/mutants/run_mutants.sh --row ID`, one row of `dv/mutants/mutants.tsv` | the build or unit testbench that the row runs |

Items start in order of their own cost plus that of the longest item that waits for them, so the builds and the unit testbenches lead. The costs are read from `.ci/costs.txt`, which `.ci/costs.sh` generates from the status files of a run and which is used for nothing but this order. Every item writes `build/ci/ITEM.log` and `build/ci/ITEM.status` (exit code, wall time and CPU time). After the pool the case, mutant and proof verdicts are collected, a case, row or task that left no result fails, and `coverage` reads the data of the same builds and unit runs. A top-level case may run 1,200 s (2,400 s inside a mutant row), a mutant row 2,400 s and a proof task 1,260 s. A mutant row stops at the first case that fails, and a kill needs that case's own FAIL summary.

`.ci/run` of commit 35c1dc2, whose RTL is the present one, passed every item in 2,181 s with 13,065 s of CPU time, in a clone with an empty HOME on the eight-core machine, which a synthesis, a gate-level check and two layouts shared for part of the run. The proof tasks took 2,351 s of CPU time together, the longest `trk_answer_bound` (295 s) and `trk_order_set_retry` (282 s), since the bounded tracker tasks run on CaDiCaL.

`.ci/run` of commit c84ffb6, on earlier RTL, in a clean clone with an empty HOME on the eight-core machine with nothing else running, took 1,553 s with 12,148 s of CPU time, inside the 30 minutes. Every item passed except `formal-trk_count`, whose induction failed because its supporting invariants did not yet follow two changes of the reservation table: the key counter takes a grant a cycle after its decision, and the admitting blocks read the row keys from copies. Commit da43e2f states both in the harness, and the task then proved in 308 s on its own. The run held 156 top-level cases (84 ring, 72 axi), every proof task as listed in `doc/implementation.rst`, the five unit testbench items and the 30 mutant rows (28 caught, row 4 proved equivalent and row 30 waived). `coverage` found 99.2 % of lines and 99.1 % of branches and 145 cover points hit, none missed.

| kind | items | CPU time | longest item |
|---|---|---|---|
| build | 2 | 617 s | 174 s |
| case | 156 | 3,216 s | 212 s |
| mutant | 30 | 2,334 s | 193 s |
| unit | 5 | 1,032 s | 396 s |
| formal | 19 | 4,223 s | 855 s (`trk_order_set_retry`) |
| lint, slang and elab | 10 | 694 s | 169 s |

The items of all kinds share one pool, so a kind has no wall time of its own. At that CPU time a two-core machine would need at least 6,074 s, which is inside the 120 minutes, but no run was made on two cores. The proof tasks grew from 2,067 s to 4,223 s of CPU time with the generation in the reservation table and the round environment. The run of commit a5c97d8, on the same machine while two synthesis runs and one layout shared it, had taken 1,178 s with 8,098 s of CPU time, and the run of commit a392f44 on an otherwise idle machine 2,154 s and 16,691 s. Since then the tracker and tag pipeline testbenches are built with their functions out of line (`-fno-inline-funcs`), because inlined into the main loop they made coroutines of 65,000 to 82,000 lines that took most of each build, and the top-level model is built without output groups, so a mutant build compiles only the files that its fault changes. Every run of both testbenches at both sizes printed the same log with and without inlining. `.ci/costs.txt` holds the costs of the run of commit c84ffb6, and `.ci/catches.txt` the case that caught each mutant row, which `dv/mutants/run_mutants.sh` runs first.

## Known issues

- Timing at 575 MHz keeps its 150 ps margin at every endpoint of the slice alone and of both whole designs, at the full size and at the pnr size, on the present RTL (Measured results). `make synth-pnr` passed as a whole target on commit b375dba, whose RTL is the present one. `make synth` passed as a whole target on commit 998e671, whose RTL is the present one. `make gl_check` passed on both of its netlists (every control output known after reset from unknown state, a ring write and read-back answered after 37 and 13 cycles, an AXI write and read-back after 40 and 15 cycles). The slice alone at the full size keeps only 0.9 ps above the margin there, on a path from `req_i` into the reservation table that the RTL change did not touch, so the mapping of another run can put it below. The output ports of a unit timed alone miss the margin where they are driven straight from a register file macro (about 80 ps against the 300 ps flop-side budget), because the macro's clock-to-output is 218 ps.
- Layout: on the present RTL `dorl_mem` and `dorl_ras` pass (commit 8063006, `doc/implementation.rst`, Layout). The RTL of `dorl_trk_adm`, `dorl_evict`, `dorl_sop`, `dorl_trk_ent`, `dorl_trk_req` and `dorl_tagpipe` changed after their last runs, so none of them has a result on the present RTL, though the first three had passed on earlier RTL. `dorl_trk_adm` and `dorl_evict` were still running on the present RTL of the block when this was written, and `dorl_trk_ent` on the RTL before the marker release change (commit 8a966f4) passed global routing and was stopped in detailed routing. `dorl_ingress_ring_port`, `dorl_ingress_axi_port`, `dorl_trk_retry` and `dorl_trk_rsp` pass on commit 1c3cb0c, and `dorl_cfg`, `dorl_stash` and `dorl_notice_arb` on earlier commits with their present RTL. `dorl_rspq` and `dorl_data` fail global routing with overflow, `dorl_lbuf` fails hold repair at its macro write data (-133.3 ps), and `dorl_hash` ran out of memory in detailed routing. `syn/pnr.sh` removes a block's own work folders before every run, because the flow reuses earlier stages after a setting changes (`doc/implementation.rst`, Layout).
- The whole-design cell count at the pnr size rose to 402,286 (ring build, commit 1c3cb0c), of which the ring ingress has 122,422 since its request FIFOs moved from macros into flops (6 × 656 bits per port) and the trackers 122,265. The cell budgets of the area revision stay missed and are not worked on for their own sake (`doc/implementation.rst`).
- Yosys maps each module with ABC on its own, so a path that crosses several modules of a unit can come out more than 100 ps apart in a run of the unit and in the whole design (142 ps on the axi port's offer path on commit 9f89746). A unit's own figure is therefore only a guide, and the whole-design runs of `make synth` and `make synth-pnr` decide.
- Formal proofs (`make formal`): the ring credit properties and the tracker count invariants are proved (the count task on commit da43e2f), and every tracker task passes in the CI run of commit c84ffb6 and on commit 13faaea, except the count task there, whose harness had not yet followed the delayed key count. With reads from one port and every ready high, a full round of retry, grant, resend, fill and answer at two trackers is covered, ending in cycle 34 and taking 26 cycles from its retry. No tracker task is bounded at two rounds, which need 66 cycles. The ordering tasks reach 28 to 34 cycles with no retry in their environment, the tasks with retries, the set order among them, reach 18 to 28 cycles, inside the first round, and the one-response property in the round environment held for 38 cycles when stopped at the 1,200 s limit. `trk_order_set_retry` took 1,178 s and `trk_alloc_once` 967 s at a load average of 13 to 20, close to the task limit. `abc pdr` closed none of `trk_order_line_write` (in 600 s at four trackers and in five minutes at two), `trk_alloc_once` or `trk_port_count` (in ten minutes at two trackers) (`doc/implementation.rst`, Formal proofs).
- The rumur models finish within five minutes only after cuts. The two-port pipeline checks run with three requests, which leaves out a later request of the running port behind the stalled one. The retry model holds two reservations per source only with two trackers and no port that stops (`retry_two`), because at that size a stopped port holds every tracker and three trackers run past five minutes. A key therefore holds at most two reservations, and the refused resend that must leave the ranks of two unsent rows of its key alone is not reached (`doc/models.rst`).
- The miss-stream memory bandwidth is below the 32 B/cycle per slice of the memory port. A fill or tag update reads the tag row before writing it, so a miss takes four tag-RAM slots instead of three, and the memory port checks a read's line one cycle before it decides it. On the axi build the four 32-byte subordinate ports shared by eight slices bound the figure at 16 B/cycle per slice.
- A maintenance set step with N covered lines holds its set for at most 32 + 2 × N cycles (64 for a full set) only while it is the only step of its slice with covered lines. Steps that stream together share one marker release and one line read every two cycles, so four full sets swept together are held for up to 160 cycles (`doc/interface.rst`, Maintenance operations). The way streams of a slice go ahead of the scans of other steps, so a scan waits until the streams have sent their ops. Four full sets swept together therefore add 129 cycles to a partition clean (`maint_step_hold`), 31 cycles inside the bound, where equal priority gave 90. A step alone on one full set with four dirty lines adds 57 cycles to a read of its set (`maint_step_alone`), where equal priority gave 65, one above its bound. A write-back waits for a write buffer entry only while 32 memory writes of its slice are unanswered, so the 4 or 16 write-backs of a step on an otherwise idle slice never wait (`doc/interface.rst`, Maintenance operations).
- A resend takes only a reservation whose grant has left the slice and whose generation equals bit 7 of its `txn`, so a tracker can no longer be granted again while an earlier grant into it is still in the slice (`doc/microarch.rst`, Reservations). A resend whose own reservation expired can still take the reservation of a later grant of the same generation once that grant has left, and that grant's own resend is then refused (`doc/interface.rst`, Retry and credit grant, and case `late_resend_taken`). The rumur retry model checks the choice of the oldest of two sent reservations of one key at a tracker limit of two (`retry_two` on commit cd81dfe), and it checks that choice against the grant order, while the tracker proofs and the top-level cases check it on the RTL. The tracker proofs with a harness that resends both generations, `trk_rsv_once_small` included, pass on commit 13faaea, whose reservation table is the present one.
- Mutants (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies only): rows 23 and 34 left the table because their lines are gone, and row 42 was drawn for the stash unit in their place, so 30 rows stand. Row 42 is caught by `stash`, row 30 is waived with its reason, row 4 is proved equivalent by eqy, and row 28 is caught by `axi_turn`.
- At one or two trackers (the formal configuration) the time-out check reads a row's arm time in the cycle in which it writes it. The age of such a read no longer counts, because the row was not yet armed when it was read, so no reservation expires before `rsv_timeout` + 1 cycles after its grant left at any tracker count. The assertion `expire_not_early` checks this in every simulation, and the reservation table's own testbench (`dv/unit/trk/tb_rsv.sv`, run by `dv/unit/trk/run.sh`) times 255 to 267 expiries per seed against the window at two trackers and at 48. Without the fix it fails at two trackers on an expiry 5 cycles after the grant left. The 48-tracker build was never affected, because there the next read of a row comes 46 cycles after its write.
- The reference model of the ring testbench cannot tell which reservation a late resend takes once that reservation may have expired. From then on it accepts any refusal for that source and generation until the reservations it models for them are used, it stops checking the time-out and link error counters of that slice exactly for the rest of the run, and it accepts an admission without a modelled reservation only when a grant of the same generation reached the port at most 2 cycles before or after the resend. The case of two unsent grants of one generation waiting in the slice when a late resend arrives (design review row 54) is run only by the tracker unit testbench, not at the top level.
- The step times of the measured results are the longest waits seen, so they are lower estimates of the hold, not bounds. No case fills the write buffer, so a step whose write-backs wait for a free entry is not timed, and a set-and-way operation, which covers one entry, has no full-set case.
- After software ends the overflow state of the poison marker table, a line whose failed write was not recorded is read from memory as good data. The hardware cannot name such lines, so software has to invalidate every line whose write may have failed before it writes the overflow bit (`doc/interface.rst`, Poison marker table).
- A clean releases no marker, even when its write-back succeeds. A line whose first clean failed and whose later clean succeeded keeps its marker, so a read miss after its eviction returns poison although memory holds its data.
- The reference model of the top-level testbench accepts either the cached data or poison for a read hit of a marked line, allows poison from one failed write before the overflow state can be set, and checks `mem_awuser_o` of every memory write only against the partitions that have used the line. The exact owner of a write-back is checked by `wb_owner` alone.
- `stall_set_ops` passes on the axi build also on the RTL before a set-level step was ordered only after trackers that still hold their line (commit 8a966f4), because an axi port takes its read data into its own reorder buffer and its write answers into the port, so only the ring half of the case shows a stalled port holding up a set.
- In `ecc_words_3bit` on the axi build the count of 3-bit patterns in place rose from 88 before the read-back to 89 after it. The case passed, and the cause was not looked into.
- Each of the eight runs of `make build VARIANT=ring JOBS=2` with the makefile of commit c10b4a8 verilated the slice twice side by side. Three of them ran with ccache filled and nothing else changed. All three built, but in one ccache counted an input file modified during its compile. In the run with ccache filled and `VM_HIER_VERILATOR` pointing at a wrapper that delayed every write of the second verilation by 30 ms to stand in for a loaded machine, the compile failed on `Vdorl_slice___024root__4__Slow.cpp` ending inside an expression. The second build that followed stopped at a missing `Vdorl_top.mk`, because Verilator skipped the unchanged verilation, so the retry did not cover a failure before the top was verilated. On commit ea29978 the ring build with the same wrapper and delay and a plain `make build VARIANT=axi JOBS=2` each verilated the slice once and built, and mutant row 20 (`dv/mutants/run_mutants.sh --row 20` with ccache, as in CI) built and was caught by `stuck_port`. `.ci/run` was not run on it. The project's own scripts were ruled out. Every build and every mutant copy has its own object folder. A mutant copy leaves out `build`, so it is verilated from nothing whatever file times the copy keeps, and it is made only after its variant's build has ended. ccache keys an object on the contents of its source and headers and stores none whose input changed during the compile.
- A second `.ci/run`, of commit 1e973c6, took 1,874 s and 12,939 s of CPU time, past the 30 minutes, while a one-minute model build shared the machine near its end, against 1,553 s for the idle run of commit c84ffb6. The proof tasks led the time then (`trk_order_set_retry` alone took 903 s). The run of commit 35c1dc2 took 2,181 s on a machine that other jobs shared for part of it, and no run on an idle machine was made on the present RTL.
