Dorab-LLC design review
=======================

The architecture was reviewed before design work by working concrete cases through it step by step: requests that meet on the same state, full queues, errors and resets in mid-operation, and a recount of its budgets. Each row below is a fault shown with a failing case, together with the fix that the design now carries and the test or run that covers it. Rows 14 to 19 came from a second pass over the revised plan. Tests are the named cases of ``dv/tests/tests.txt``, run by ``make test``, and the models run by ``make model``. Row 20 was found by the slice pipeline model.

.. list-table::
   :header-rows: 1
   :widths: 3 32 9 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A ring source is retried and granted, and the ingress then refuses its resend for bad data parity, a partition now out of range or bad header parity. The reservation is neither used nor returned, and repeated refusals leak all 48 trackers until the slice retries everything.
     - hang
     - A resend refused with good header parity sends a release to its home slice. A reservation unused for ``RegRsvTimeout`` cycles is released and logged as a link error.
     - rumur retry model with refused resends and the reservation time-out (make model). Top-level tests refused_resend and rsv_timeout (ring)
   * - 2
     - Port 0 holds its 32-tracker limit and stops returning response credits while one of its sources waits for a grant. Grants were sent only when a tracker freed, so the 16 idle trackers are never granted and ports 1 to 3 are retried forever.
     - hang
     - A grant is sent whenever a free unreserved tracker exists and grants are pending, skipping sources whose port is at its limit or has a full response path.
     - rumur retry model (make model). Top-level test stuck_port (ring with response credits withheld)
   * - 3
     - A read hits line X in way w, and its corrected write-back, poison update or read-modify-write is still in flight. A younger miss in the same set takes w for line Y, and the late write lands in Y with valid check bits.
     - data corruption
     - Trackers export the set and way of every access still using a way. A miss whose chosen victim is such a way waits until the access has finished.
     - rumur slice pipeline model (make model). Top-level test busy_way (both builds)
   * - 4
     - Two agents keep reading lines of one set, so some tracker always targets it. A patrol scrub or maintenance sweep that waits for the set to go quiet is never admitted and the sweep never completes.
     - hang
     - A set-level operation closes its set on arrival, and requests to the set admitted later wait behind it.
     - No test yet, because sweeps and patrol scrub are not built (hot_set_sweep is listed as planned in dv/tests/tests.txt)
   * - 5
     - A dirty victim's write-back gets BRESP SLVERR, its entry is freed, and a later read of the line returns stale memory data without poison.
     - data corruption
     - The failed line is kept as a poison marker. Reads of it return poison, and a full-line write, stash, clean-invalidate or invalidate releases it. A no-allocate write holds its tracker until its B response.
     - Top-level test wb_error (both builds)
   * - 6
     - A full-line write misses and reserves dirty way w. Its data write and the victim read of w go to the same bank pair, the write starts first, and the new data is written to memory under the old address.
     - data corruption
     - Data operations on one set and way are never reordered, and a write into a reserved way waits until the victim read of that way has been issued.
     - rumur slice pipeline model (make model). Top-level test full_write_dirty_victim (both builds)
   * - 7
     - A dirty victim of line B is being written back when a no-allocate write of B issues its AW with another ID. Memory completes the newer write first and keeps the old data.
     - data corruption
     - A write-buffer entry does not issue its AW while an older entry for the same line waits for its B response.
     - Top-level test mem_write_order (both builds)
   * - 8
     - With all of a partition's ways pending, a miss was served without allocation, and a request waiting on an older one to the same line decided at a time set by memory latency. A thrashing neighbour changes both, so the victim partition's miss count changes.
     - missed target
     - A miss whose chosen way is pending or busy waits and closes its set. Each set decides in admission order, and merged reads update RRIP as hits.
     - Top-level test isolation (both builds), victim traffic on one port
   * - 9
     - The pnr configuration counted 45,000 to 52,000 cells before control logic, mostly flop FIFOs and the Chien search, more than the flow routes in reasonable time.
     - unroutable
     - FIFOs, queues and line buffers sit behind RAM wrappers, the Chien search shares terms, and the pnr configuration is planned at no more than 60,000 cells.
     - Synthesis of the pnr size (``make synth-pnr``) counts 447,398 cells with 193 macros, far above the plan (known issues in the README). The layout run has not completed.
   * - 10
     - Each miss takes three tag-RAM slots (lookup, pending write, fill write), so one single-port tag RAM caps misses at one line every three cycles, two thirds of the memory port's 18.4 GB/s.
     - missed target
     - The tag array is two banks by set parity, and T0 starts one lookup and one write per cycle in different banks.
     - Top-level measurement miss_bandwidth (both builds), which misses the target (known issues in the README)
   * - 11
     - T3 held the mask and limit lookup, candidate choice, RRIP aging and the occupancy update in one path of about 33 gate levels, about 2.7 ns against 1.74 ns.
     - unbuildable
     - The mask, at-limit flag and busy ways are looked up during the RAM cycles with the previous update forwarded, and counters update in the cycle after T3.
     - Synthesis timing of the pnr size (``make synth-pnr``) shows no failing path in ``dorl_tagpipe`` or ``dorl_part``.
   * - 12
     - Crossbar arbitration, the 48-entry line compare and tracker allocation in one cycle came to about 28 gate levels.
     - unbuildable
     - The crossbar output is registered, and admission takes the next cycle, which uses the spare cycle of the latency budget.
     - Synthesis timing of the pnr size (``make synth-pnr``) shows failing paths in ``dorl_trk`` (worst -3101 ps, in the retry unit's pending-grant update). Top-level test latency (both builds)
   * - 13
     - An AXI read hit written to and read back from the reorder buffer RAM adds three cycles, so the axi build misses the 14-cycle hit latency.
     - missed target
     - A line that is the oldest of its ID while R is idle goes straight to the R register.
     - Top-level test latency (axi)
   * - 14
     - A requester writes back a line that it received poisoned. The write carries no poison, so the line becomes good data and the poison is lost.
     - data corruption
     - Ring write flits carry a poison bit, AXI writes carry it in ``WUSER``, and line requests carry it into the slice, so the written line stays poisoned.
     - Top-level test poison_writeback (both builds)
   * - 15
     - One port stops taking responses. Its trackers keep their place in the line order, so requests from other ports to the same lines wait behind them and the slice hangs.
     - hang
     - A request whose response cannot leave gives up its line ordering once its array access is done and answers later from its line buffer.
     - rumur slice pipeline model (make model). Top-level test stuck_port (both builds)
   * - 16
     - Thirty-two write-backs fail in a row. Each keeps its victim-buffer entry as a marker, the victim buffer fills, and the slice can evict nothing more.
     - hang
     - Failed line addresses move to a 16-entry poison marker table and free their victim-buffer entries. When the table overflows, every fill of the slice returns poison until all markers are released.
     - Top-level test marker_overflow (both builds)
   * - 17
     - A tag RAM bit is stuck. Each lookup of the set finds the error, repairs the entry and replays, and the repair never holds, so the lookup replays forever.
     - hang
     - A table of repaired entries is used in place of the RAM entry for the compare, so a lookup is replayed at most once.
     - Unit test stuck of dorl_tagpipe. Top-level test tag_stuck_bit (both builds)
   * - 18
     - A bit flips in a tracker line buffer, the victim buffer or a reorder buffer. The data carries no check code there, so the flipped bit reaches the requester or memory as good data.
     - data corruption
     - Every data buffer stores the 275-bit codewords, and each word is checked where it leaves the buffer. A nonzero syndrome there returns the line poisoned or writes it to memory with poison.
     - Top-level test buffer_flip (both builds)
   * - 19
     - Victim choice excluded pending and busy ways, so memory latency, which a thrashing neighbour changes, decided which ways a partition could choose and with it that partition's misses.
     - missed target
     - The victim is chosen among all usable ways in the mask, pending and busy ones included, and a miss whose chosen way is not free waits for it.
     - rumur slice pipeline model (make model). Top-level test isolation (both builds)
   * - 20
     - Two dirty evictions of one line are in the victim buffer at once (the line was written again after its first eviction). Memory completes the younger write-back first and then the older one, so it keeps stale data.
     - data corruption
     - Every victim-buffer entry, write-back or no-allocate write, waits to issue its AW while an older entry for the same line waits for its B response.
     - rumur slice pipeline model (make model). Top-level test mem_write_order (both builds)
