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
                   dorl_part  dorl_ecc  dorl_lbuf  dorl_evict  dorl_mem  dorl_stash  dorl_ras
                       |
                  8 x AXI4 manager (memory)            stash notice port (dorl_notice_arb)
  dorl_cfg: APB registers, slice register bus, interrupts
```

## Features

- XOR slice hash over the line address, request-and-grant crossbar with a registered output, and per-port response queues, so a port that stops taking responses stalls only itself.
- 48 trackers per slice with a line-address CAM, per-line ordering, per-set decision order, miss merging, a per-port tracker limit, and the ring retry and credit-grant handshake with release of refused resends and a reservation time-out.
- Four-stage tag pipeline over two single-port tag banks, 16-way compare with SECDED on every tag entry, a table of repaired entries so a stuck tag bit costs one replay, and partition-aware 2-bit SRRIP with way masks and capacity limits.
- Banked data array that reads and writes one 275-bit codeword per cycle, with a shortened BCH code over GF(2^9) plus overall parity, one syndrome unit with a zero-syndrome bypass, one corrector with a closed-form locator and a parallel Chien search in four added cycles, corrected write-back, read-modify-write of partial words and poison for uncorrectable words. A line leaves the array only when both words' syndromes are known. Codewords are kept in every data buffer and checked where data leaves it.
- Victim buffer with same-line write ordering, a poison marker table for failed write-backs, no-allocate writes held to their B response, and out-of-order fills with RUSER poison and SLVERR/DECERR handling.
- Stashing into the named partition with notices, a drop policy and drop counters.
- APB registers for masks, limits, partition count, tracker limit, reservation time-out, error logs and counters, occupancy, interrupts and the ID (`include/dorl_regs.h`).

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

The layout runs unit by unit, as the pnr size of the full block is past 40,000 cells. The blocks are `dorl_ingress_ring`, `dorl_ingress_axi`, `dorl_hash` (hash and both crossbars), `dorl_cfg`, `dorl_notice_arb`, and the slice units `dorl_trk`, `dorl_tagpipe` (with `dorl_part`), `dorl_data` (with the ECC units), `dorl_lbuf`, `dorl_evict`, `dorl_rspq`, `dorl_mem`, `dorl_stash` and `dorl_ras`, each at the pnr size (`doc/implementation.rst`, Layout).

## Measured results

Measured by `make measure` on both builds, seed 1, with the figures the cases printed.

| figure | target | ring | axi |
|---|---|---|---|
| unloaded read-hit latency | 14 cycles or less | 13 cycles | 13 cycles |
| added latency of a corrected read | 4 cycles or less | 4 cycles | 4 cycles |
| hit bandwidth per loaded slice, 25 % writes, 10 % malformed | 28.8 B/cycle | 40.4 B/cycle | 30.9 B/cycle |
| victim partition misses alone and with a thrashing neighbour | identical | 260 and 260 | 260 and 260 |
| memory read bandwidth per slice on a miss stream, averaged over the eight slices | 32 B/cycle (0.5 misses per cycle) | 21.3 B/cycle | 7.8 B/cycle |
| injected 1- and 2-bit data errors at 1e-3 per word | all corrected | all corrected | all corrected |
| injected 3-bit data errors at 1e-3 per word | all detected | all detected | all detected |

## Known issues

- The miss-stream memory bandwidth is below the 32 B/cycle per slice of the memory port (figures above). A fill or tag update reads the tag row before writing it, because the tag RAM has no per-way write enable, so a miss takes four tag-RAM slots instead of three. On the axi build the four 32-byte subordinate ports shared by eight slices bound the figure at 16 B/cycle per slice.
- A read miss of a line held in the poison marker table installs a poisoned clean line, where the specification (poison marker table) says nothing is installed. Reads still return poison, so only occupancy and later victim choice differ. The case `marker_read_miss` fails on it.
- Maintenance by set and way, by address range and by partition, patrol scrub, the correctable-error table and retirement are specified but not built, and their registers answer with an error. Their cases (`partition_flush_stash`, `hot_set_sweep`, `scrub_ce_demand`, `ce_retire`, `lost_entry_setway`, `range_marker`, `reset_sweep`, `maint_first_access`) are listed as planned in `dv/tests/tests.txt` and are skipped by the runner. Run by hand, each fails first on the missing registers.
- `dorl_top` has no `irq_maint_o` output yet, which the specification gives for the maintenance interrupt.
- Synthesis of the pnr size (`make synth-pnr`, Yosys and OpenSTA at the slow corner without wire parasitics) gives 447,398 cells and 193 macros against the planned 60,000 cells, mostly in `dorl_trk` (161,738), the ring ingress (76,648) and `dorl_data` (67,946), and misses 575 MHz: worst slack -3101 ps in `dorl_trk` (pending-grant update of the retry unit), -2336 ps in `dorl_lbuf` and -145 ps in `dorl_ras`. The layout (`make pnr`) has not been run to completion, and the gate-level check has not been run on a routed netlist.
- SymbiYosys proofs (`make formal`) and the coverage target do not exist yet.
- Mutants (`dv/mutants/mutants.tsv`, 30 rows, deliberate test bugs applied to copies only): row 28 (`dorl_ingress_axi_port`, `&&` to `||` on the line-request handshake) survives its named cases and row 30 (`dorl_ingress_axi_wr`, a lint sink) has no equivalence proof yet, so the `axi` rows do not run in CI. Row 19 (`dorl_ras`, a write to another slice register clears the corrected-error count) is caught by the `regs` case, but the `ras` rows are not yet enabled in CI. Row 4 is proved equivalent by eqy (`dv/mutants/equivalent.txt`) and row 8 is waived with its reason (`dv/mutants/waived.txt`). Every other row is caught.
- A full `.ci/run` takes about 45 minutes on eight cores, above the 30-minute aim, mostly for the top-level mutant builds.
