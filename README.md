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

Measured on both builds with seed 1 by the measurement cases that `make measure` runs (`latency`, `bandwidth`, `isolation`, `miss_bandwidth`, and `ecc_words_1bit`, `ecc_words_2bit` and `ecc_words_3bit` for the injected-word counts).

| figure | target | ring | axi |
|---|---|---|---|
| unloaded read-hit latency | 14 cycles or less | 14 cycles | 14 cycles |
| added latency of a corrected read | 4 cycles or less | 4 cycles | 4 cycles |
| hit bandwidth per loaded slice, 25 % writes, 10 % malformed | 28.8 B/cycle | 33.2 B/cycle | 31.0 B/cycle |
| victim partition misses alone and with a thrashing neighbour | identical | 260 and 260 | 260 and 260 |
| memory read bandwidth per slice on a miss stream, averaged over the eight slices | 32 B/cycle (0.5 misses per cycle) | 21.4 B/cycle | 7.7 B/cycle |
| injected 1- and 2-bit data errors at 1e-3 per word (`correction_1bit`, `correction_2bit`) | all corrected | 8 and 5 words, all corrected | 2 and 3 words, all corrected |
| injected 3-bit data errors at 1e-3 per word (`correction_3bit`) | all detected | 13 words, all detected | 7 words, all detected |
| words injected at 1e-3 per word written over 287,000 (ring) and 387,000 (axi) cycles of random traffic, then read back (`ecc_words_1bit`, `_2bit`, `_3bit`) | at least 1,000 of each weight across both builds, all 1- and 2-bit words corrected, all 3-bit words detected | 496, 463 and 460 words; none left uncorrected, no 3-bit word counted corrected, 490 uncorrectable words counted in 248 poisoned lines | 398, 371 and 383 words; none left uncorrected, no 3-bit word counted corrected, 511 uncorrectable words counted in 258 poisoned lines |

Synthesis of the pnr size (`make synth-pnr`, Yosys and ABC with OpenSTA at the slow corner, no wire parasitics) against the cell budgets:

| group | cells | budget |
|---|---|---|
| `dorl_trk` | 103,151 | 40,000 |
| `dorl_tagpipe` with `dorl_part` | 17,779 | 20,000 |
| `dorl_data` with the ECC units | 28,164 | 25,000 |
| line buffer, victim buffer, response queues, memory port, stash, RAS | 75,506 | 30,000 |
| slice | 224,600 | 115,000 |
| ring ingress | 31,143 | 24,000 |
| hash and crossbars | 6,948 | 8,000 |
| configuration, notice arbiter, reset | 7,762 | 10,000 |
| axi ingress (from `rtl/axi.f` in the same target) | 124,364 | none given |

At 575 MHz (OpenSTA, WC corner, no wire parasitics) the pnr size fails in `dorl_trk` with a worst slack of -810.7 ps and 2,509 failing endpoints. The ring ingress meets it with 123.5 ps, short of the 150 ps margin, and every other unit has at least 150 ps (`doc/implementation.rst`, Results).

## Known issues

- Area and timing miss the revision's budgets (table above): `dorl_trk` (its two 48 x 48 ordering matrices and the line-address CAM in `dorl_trk_adm` alone are about 42,000 cells), `dorl_data`, the line buffer, victim buffer and response queue group, and the ring ingress are over their budgets, and the slice is at 224,600 cells against 115,000. `dorl_trk` fails 575 MHz (-810.7 ps) and the ring ingress is below the 150 ps margin. This is the first attempt at each of these units.
- The correction target asks for at least 1,000 injected words of each weight across both builds. The `ecc_words_*` cases inject fewer than their own minimum (650 words on the ring build) in their run length, because writes now reach the array at a lower rate than when the lengths were set, so the cases fail on that count while every injected word was corrected or detected (table above). The two builds together injected 894, 834 and 843 words of weight 1, 2 and 3, short of 1,000 each. The axi cases met their own minimum of 350.
- The response queues, the victim buffer and the line buffer still take and give whole lines (550 bits) from the data array, and the memory port's write path is unchanged, where the revision gives every datapath unit one codeword per cycle. The data array itself reads and writes one codeword per cycle.
- The axi ingress synthesizes to 124,364 cells, above the 60,000-cell limit of a block that `make pnr` lays out, and fails timing in its reorder-buffer pick (-457 ps with `bash syn/synth.sh pnr dorl_ingress_axi`). Its request boundary toward the crossbar is not registered on the ingress side.
- `make pnr` has taken `dorl_notice_arb` and `dorl_ingress_ring` through synthesis and floorplan only, on an earlier tree. The flow's synthesis gave the ring ingress 60,891 cells, over the block limit. No block has been placed or routed, and the gate-level check has run only on `make synth-pnr` netlists, the last of this RTL (0 errors).
- `make synth` (full size) now synthesizes the slice once, but a run has not completed, so the full size has no cell count or timing.
- `make boundary` (run on an earlier tree) finds block boundaries with logic on both sides: ingress to hash requests, the response ready chain from the ingress through the response crossbar into `dorl_rspq`, stash to notice arbiter, and inside the slice the data array and line buffer (`lrd`, `lwr`), data array to victim buffer (`vwr`), data array and tag pipeline to the trackers (`devt`, `dop_ready`, `tp_rsp`, `tp_req_ready`), the admission write into the line buffer, line buffer to response queue, victim buffer and memory port (`lchk`), and `dorl_ras` to `dorl_cfg` and the tag pipeline.
- The miss-stream memory bandwidth is below the 32 B/cycle per slice of the memory port (figures above). A fill or tag update reads the tag row before writing it, because the tag RAM has no per-way write enable, so a miss takes four tag-RAM slots instead of three. On the axi build the four 32-byte subordinate ports shared by eight slices bound the figure at 16 B/cycle per slice.
- On the axi build a port never gets its last tracker at a slice while its response path has room, so a read at `RegTrkLimit` 1 is never answered (`limit_one:axi`, dv/tests/failures.md). The registered acceptance vector for waiting requests counts the request the crossbar may pick in the same cycle, and that pick is always possible while the retry-acceptance vector is set, so the check keeps one tracker in hand. A fix that clears the retry-acceptance vector for a cycle when only the possible pick blocks was tried and broke the tracker unit test (reservation rank assertion), which suggests that a use and an expiry of one source in the same cycle may also move the reservation ranks twice. Neither is fixed.
- Maintenance by set and way, by address range and by partition, patrol scrub, the correctable-error table and retirement are specified but not built, and their registers answer with an error. Their cases (`partition_flush_stash`, `hot_set_sweep`, `scrub_ce_demand`, `ce_retire`, `lost_entry_setway`, `range_marker`, `reset_sweep`, `maint_first_access`) are listed as planned in `dv/tests/tests.txt` and are skipped by the runner. Run by hand, each fails first on the missing registers.
- `dorl_top` has no `irq_maint_o` output yet, which the specification gives for the maintenance interrupt.
- The reference model accepts only the written value when a ring read overtakes its own port's write to the same line while that write's retry is still on its way, although a retried request is not performed. The cases that meet it (`stuck_port_limit` on the ring build) keep one request per set per port.
- The rumur models do not model the trackers' cycle timing, so the grant that now waits a cycle when admission takes the port's last slot and the reservation release up to 47 cycles after its time-out are outside them. On this tree `make model` passed the retry model, its five fault variants and the pipeline model, and then stopped when the `pipe_proposed` variant reached its 600 s limit on a loaded machine, so the later pipeline variants were not run.
- SymbiYosys proofs (`make formal`) and the coverage target do not exist yet.
- Mutants (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies only): row 28 (`dorl_ingress_axi_port`, `&&` to `||` on the line-request handshake) survives the axi cases tried, so the `axi` rows do not run in CI. Rows 8 and 30 are waived with their reasons (`dv/mutants/waived.txt`), which uses both waivers, and row 4 is proved equivalent by eqy (`dv/mutants/equivalent.txt`). Rows 15, 16, 17 and 24 left the table because their lines are gone, and rows 31 to 34 were drawn in their place.
- A full `.ci/run` in a clean clone with an empty HOME passed in 50 minutes on eight cores that other synthesis and simulation jobs were sharing, so the 30-minute aim is not yet shown on an idle machine. Mutant builds now go through ccache and stop at their first failing case.
