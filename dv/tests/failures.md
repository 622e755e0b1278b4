# Failures found by the top-level tests

Each entry gives the command that reproduces the failure, the first wrong response and the value the specification requires. Cycle numbers count clock cycles from the start of the run. The ring build is meant unless the entry says otherwise.

## Open

No failure is open.

## Fixed

The failures below were found on earlier RTL. Their listed cases pass in the `.ci/run` of commit b52d878 and stay in the list.

### A partial write into the uncorrectable word of a poisoned line counts the word again

    ./build/ring/Vdorl_top --seed 111 --test ecc_rmw_poisoned

Line 0x60001b21 (slice 0, set 0x364) is filled clean with three bit errors in word 0. The first read returns poison, counts the word in `SregDataUeCount`, logs it and raises the UE interrupt, and the case clears the log, the UE address and the UE status. At cycle 1379 a partial write that hits word 0 is sent, and it completes OK. At cycle 1467 `SregDataUeCount` reads 2, `SregErrLogInfo` reads 0x03640005, `SregUeAddrHi` reads 0x80000018 and `irq_ue_o` is high.

The specification (Data protection) counts an uncorrectable word in a line that is already poisoned never again, for every read of the data array, so the count must stay 1, the log and UE address empty and the interrupt low. A partial write into the other word, the reads, the clean and the eviction behave as specified. The axi build and seed 112 fail the same way.

The case passes since the array read of a read-modify-write carries the poison of the line it reads.

### A partial write miss of a marked line counts the words that another line left in its way

    ./build/ring/Vdorl_top --seed 109 --test marker_overflow_partial

Slice 7 is in the overflow state of its poison marker table after 17 failed write-backs. A partial write miss of line 0x60023cbe installs the line poisoned, and at cycle 3549 `SregDataUeCount` of slice 7 reads 0x13 where 0x11 is required, `SregErrLogInfo` reads 0x03970007 and the UE status is set. The line was installed without a fill, so the merge read the old words of way 0 of set 919 and counted two of them as uncorrectable words of the new line. The specification (Poison marker table, Data protection) installs such a line poisoned and dirty with its bytes merged, and counts nothing. The same happens for a marked line outside the overflow state. The case passes since the line buffer writes every word of such a line from the request copy.

### A read of a full set waits one cycle too long behind a partition clean step alone

    ./build/ring/Vdorl_top --seed 97 --test maint_step_alone

Partition 15 owns one full set of one slice (four lines written dirty, twelve filled clean by read misses) and no other line in any slice, as `SregOcc` shows. Port 0 reads the set one read at a time, first without maintenance and then during eight partition cleans of partition 15, the first read of each clean starting two cycles later than in the one before. Every read without a clean takes 14 cycles to its first data. In the seventh clean the read sent at cycle 26693 takes 79 cycles, 65 beyond the unloaded read, and the case fails at cycle 34825. Data, write-backs, occupancy and completion are correct.

The specification (Maintenance operations, Starting and completion) holds a step alone with N covered lines for at most 32 + 2 × N cycles, 64 for a full set, and a request admitted after it waits at most that long beyond the requests ahead of it. No request is ahead of the read, and every earlier memory write has had its B response, so the write buffer is empty when the step starts. The axi build reaches 64 cycles at the same seed, seeds 98 and 99 give 51 to 54 cycles on both builds, and with all sixteen lines clean the ring build stays at 59 cycles or less.

The way streams of a slice now go ahead of the scans of other steps, and the read waits at most 57 cycles beyond the unloaded read on both builds (the `.ci/run` of commit 35c1dc2).

### A port that holds its responses with grants pending has every request of the other ports retried

    ./build/ring/Vdorl_top --seed 93 --test held_rsp_others

RegTrkLimit is 12. In the second round port 0 uses up its response credits on other slices and then sends 20 requests to slice 7 (16 read misses, 2 reads of lines the others write and 2 partial write misses), so it reaches its tracker limit there and 8 of them are retried. The retries, their grants and the answers of its 12 admitted requests wait in the block. From cycle 15704 ports 1 to 3 send the same 900 read hits, partial writes and misses to slice 7, 4 in flight per port, that they sent from cycle 10798 with port 0 idle. The first of them is answered with a retry at cycle 15716, and every one of the 900 is retried once and then granted and resent. They complete at 0.181 requests per cycle against 0.254 with port 0 idle (71 %), and the case fails at cycle 20897. In the first round, where none of port 0's requests is retried, the rate holds at 97 %, and the axi build holds 96 % or more in both rounds.

The specification (Progress and isolation) has a port that stops returning response credits stall only itself. At this tracker limit port 0 can hold at most 12 trackers of the slice and the other ports together at most 36, so the others never need a tracker that port 0 holds, and the case requires their rate to stay at 90 % or more of the rate with port 0 idle. The retries follow the admission rule of Retry and credit grant, which admits a request only when no grants are pending at the slice, while grants skip port 0's sources as long as its response path is full. The two sections therefore disagree while a stopped port has grants pending, and the specification has to say which one holds (for example, that pending grants of a skipped source do not hold off admission) before the design is changed.

Pending grants now hold off retried requests only while a pending source could be granted, that is while its port was below its tracker limit with room in its control queue in the cycle before, and a grant goes only in a cycle in which that flag is set.

### A clean line request keeps its dirty line without the write-back or poison of its read

    ./build/ring/Vdorl_top --seed 96 --test ring_clean_kept

On commit 2af8bbb, RegRetireThreshold is 2. Line 0x60001979 (slice 3, set 815, way 12) is written in full with a 1-bit error in word 0, and a ring clean of it counts the word once and writes the line to memory. The first read after it (port 2, cycles 1418 to 1436) returns the correct data, but SregDataCeCount of slice 3 rises from 1 to 2, the way is retired (SregRetireCount 1, SregCeEntry[0] 0xc032fc02) and the second read misses. Both reads must hit the kept line without a further count, with SregCeEntry[0] at 0x8032fc01 (Data protection). In the second round line 0x60002c7a (slice 5, set 399, way 7) with a 3-bit error in word 1 is cleaned and read (port 2, cycles 2005 to 2023). The read returns poison, but SregDataUeCount reads 2 and SregErrLogInfo 0x018f0717 has its overflow bit set, where the word must be counted and logged once because the kept line is poisoned.

The tracker of a clean read the line with `DoRdVictim`. It now reads the line it keeps with `DoRdKeep` and sends `TpUpdate` with poison and dirty after an uncorrectable word in a line that was not poisoned.

### A set-and-way clean leaves a corrected word in the array

    ./build/ring/Vdorl_top --seed 94 --test maint_clean_ce
    ./build/axi/Vdorl_top --seed 94 --test maint_clean_ce

RegRetireThreshold is 2. Line 0x60000325 (slice 1, set 100, way 2) is written in full by partition 10, and the write gets a 1-bit error in word 0. A set-and-way clean of set 100 way 2 counts one corrected word (SregDataCeCount of slice 1 goes from 0 to 1), logs it with source 2 and writes the corrected line to memory, all as required. Port 1 then reads the line at cycle 1458 (ring) or 1460 (axi), with a partition that allocates nothing. The read returns the correct data at cycle 1476 (ring) or 1479 (axi), but SregDataCeCount reads 2 afterwards. The count reaches the threshold, the way is retired (SregRetireCount 1, SregCeEntry[0] 0xc0064202 with the retired bit and a count of 2) and the line leaves the cache, so the second read at cycle 1534 is served from memory. The specification (Data protection) has every read of the data array, a maintenance read included, write the corrected word back while the line is held, and a clean keeps the line (Maintenance operations). Both reads must therefore find the word clean, SregDataCeCount must stay at 1, the table entry must keep a count of 1 without the retired bit, and the line must stay in the cache. All four rounds fail this way on both builds.

A clean that keeps its line now reads it with a data array op that writes the corrected words back before the step ends, as a scrub read does.

### A set-and-way clean keeps a line with an uncorrectable word without its poison

    ./build/ring/Vdorl_top --seed 95 --test maint_clean_ue
    ./build/axi/Vdorl_top --seed 95 --test maint_clean_ue

Line 0x60000ddd (slice 2, set 443, way 10) is written in full by partition 11, and the write gets a 3-bit error in word 0. A set-and-way clean of set 443 way 10 counts one uncorrectable word (SregDataUeCount of slice 2 goes from 0 to 1) and writes the line to memory with WUSER set, as required. Port 1 then reads the line at cycle 1364 (ring) or 1366 (axi). The read returns poison at cycle 1382 (ring) or 1385 (axi), but SregDataUeCount reads 2 afterwards and SregErrLogInfo reads 0x01bb0a47, whose overflow bit shows a second error found after the clean's own entry. The read found the word again, so the clean had kept the line without poison. The specification (Data protection, and clean under Maintenance operations) has the clean make the line poisoned and keep it with its poison, so the read must return poison from the line, and the one bad word must be counted and logged once (SregDataUeCount 1, the log without overflow). All four rounds fail this way on both builds.

An uncorrectable word found in a line that a clean keeps now poisons the line in its tag entry, and a read of a poisoned line does not count or log its word again.

### A line buffer response held behind other reads can be overwritten (axi)

    ./build/axi/Vdorl_top --seed 12 --traffic stash_mix --cycles 5000 --bp 0.1
    ./build/axi/Vdorl_top --seed 14 --traffic stash_mix --cycles 5000 --bp 0.1

On commit fbad85c both runs stop on the `dorl_lbuf` assertion `rsp_line_kept`, in slice 2 at cycle 2263 and in slice 4 at cycle 4904, with no wrong response seen before it. A tracker was released when the line buffer took its response request, the request then waited in the line buffer behind a merge read, a data array line read or a full response queue, and a new request admitted to the same tracker wrote the line before the held response had read it. The specification requires every returned line to carry the data of its own request, so the admission write must wait until the line has been read. The two seeds pass on later RTL for reasons of timing alone, so they do not show the fix, and are not listed cases.

A tracker with a line response is now released when the line buffer reports the read of its line, from a register in the cycle of the RAM read.

### A resend sent in time after a grant held in the slice is refused

    ./build/ring/Vdorl_top --seed 89 --test rsv_grant_held

RegRsvTimeout is 128 and RegTrkLimit 1. Port 0 uses up its eight response credits and returns no more. At cycle 1681 it sends a read of a missing line of slice 1 from source 2 behind a read of another line of slice 1 from source 1, and the second read is retried. The retry and the grant wait in the block until the credits come back at cycle 2193, and the grant reaches the port at cycle 2199. The resend (byte address 0x18003f0580) is sent at cycle 2263, 64 cycles after the grant, and is answered at cycle 2275 with RingRspComp and RingStsErr, and SregRsvTimeoutCount of slice 1 rises by one and RegLinkErrCount by two. The specification (Retry and credit grant) starts the time-out when the grant leaves the slice and admits a resend that enters the port no later than RegRsvTimeout − 64 cycles after the grant appeared on the response link, so the resend must be admitted and answered with the line's data, and neither count may move. All four rounds fail this way, including the one whose resend is sent one cycle after its grant arrives.

A grant now carries its tracker number through the response queue, and its reservation's time-out starts when the response crossbar takes it from the slice (Dorab-LLC microarchitecture, Reservations).

### A full-line write that hits a marked line leaves its marker

    ./build/ring/Vdorl_top --seed 83 --test marker_write_hit
    ./build/axi/Vdorl_top --seed 83 --test marker_write_hit

Line 0x60001fd1 (byte address 0x18007f440, slice 7) is written in full by partition 20, whose way mask holds one way, and a clean of the line is sent with the memory answering its write-back with an error. The line stays in the cache and enters the poison marker table (SregMarkerCount of slice 7 goes from 0 to 1). A full-line write without poison then hits the line, and a read hit returns the new data without poison. The next line of partition 20 in the set evicts it, and its write-back of the new data is answered OKAY. Port 2 then reads the line with a partition that has no ways at cycle 1389, and the read returns poison at cycle 1408, with SregMarkerCount still 1. On the axi build the read is sent at cycle 1400 and returns RRESP SLVERR with RUSER set at cycle 1420. The specification (poison marker table) has a full-line write of a marked line release the marker, and the poison table clears the line's poison with a full-line write, so the read must return the data of the full write without poison and the marker count must be back at 0. All four rounds fail this way on both builds, whether the failed write-back came from a clean line request or from a set-and-way clean.

A full-line write or stash that hits now sends the marker release that an allocating one sends, and the tracker holds the line until the release has left.

### A write whose fill is answered with DECERR gets BRESP SLVERR (axi)

    ./build/axi/Vdorl_top --seed 84 --test fill_decerr

Port 0 sends a partial write of the missing line 0x60000d6b at cycle 1039, with a byte mask that is not all ones. The slice reads the line from memory, and memory answers the fill with RRESP DECERR. The write is answered at cycle 1133 with BRESP SLVERR. The specification (AXI responses) gives a line whose fill failed the memory status and returns the worst status of the burst's lines, so the one-line burst must be answered with BRESP DECERR. All eight rounds fail this way. No-allocate writes and dropped stashes answered with DECERR (case noalloc_decerr) get BRESP DECERR. On the ring build both memory errors give RingStsMemErr, so the case passes there, but the DECERR completion point on the line responses of dorl_core is hit by noalloc_decerr and never by fill_decerr on either build, so the line response of a write whose fill failed carries SLVERR.

The fill event now carries whether memory answered DECERR, and a write whose fill failed completes with StsDecErr or StsSlvErr to match.

### A scrub step holds a full set far longer than 64 cycles

    ./build/ring/Vdorl_top --seed 72 --test hot_set_sweep
    ./build/axi/Vdorl_top --seed 72 --test hot_set_sweep

After the partition flush and the first scrub pass, the hot set of the case is filled with 16 clean lines of partition 6 (SregOcc[6] of its slice reads 16), and ports 0 and 1 keep reading those lines with at most three reads outstanding each. With scrub off, no read waits more than 41 cycles (ring) or 42 cycles (axi) from being offered to its last response. During one scrub pass with RegScrubInterval 0, the read of the hot set offered at cycle 24451 (ring) or 24614 (axi) waits 276 cycles, so the scrub step adds 235 or 234 cycles. The specification (patrol scrub) allows a set step that finds no error to hold a full 16-way set for at most 64 cycles, so the added wait must be 64 cycles or less.

A set step now reads the lines of its set back to back through the data array, and the scrub step adds 55 cycles on the ring build.

### A read at a tracker limit of 1 is never answered (axi)

    ./build/axi/Vdorl_top --seed 65 --test limit_one

RegTrkLimit is written to 1 after initialization, and port 0 sends one read of line 0x6000111d (AR at cycle 1042, ID 0, address 0x1800044740, INCR, two 32-byte beats), which is the only request in the block. No R beat comes back, and the case fails at cycle 3041 and again when the watchdog expires at cycle 21039. The register table allows RegTrkLimit values from 1 to 48, and a port that holds fewer than RegTrkLimit trackers at a slice is admitted there, so the read must be answered with both beats of the line and RRESP OKAY. The same case on the ring build completes.

The tracker's ready for waiting requests counted a request that the crossbar might pick with the retry ready, which an idle port always offers, so at a limit of 1 it never rose. The retry ready is now withheld for a cycle when it alone keeps the waiting ready low.

### Read miss of a marked line installs the line

    ./build/ring/Vdorl_top --seed 61 --test marker_read_miss
    ./build/axi/Vdorl_top --seed 61 --test marker_read_miss

Line 0x60001f0e (byte address 0x18007c380, slice 0) is written in full by partition 11, and its clean-invalidate write-back is answered with an error at cycle 1129, so the line leaves the cache and enters the poison marker table. Port 2 then reads it with partition 11 at cycle 1219. The read returns poison, as it must, but SregOcc[11] of slice 0 reads 1 at cycle 1243 (ring) or 1249 (axi) where it read 0 before the read. The specification (poison marker table) requires a read of a marked line to return poison and install nothing, so the occupancy must stay 0. All four rounds of the case fail this way on both builds.

### WUSER on beats without strobes poisons the line

    ./build/axi/Vdorl_top --seed 63 --test wuser_empty_beat --cycles 1000

Line 0x60001054 (byte address 0x180041500) is written in full without poison, and port 1 then sends a two-beat write of the line with WSTRB zero and WUSER set on both beats. The read of the line sent by port 2 at cycle 1079 returns RRESP SLVERR with RUSER set at cycle 1093. The specification (AXI user fields) ignores WUSER on a beat that writes no bytes, so the line must read back with the data of the full write, RRESP OKAY and RUSER clear. Every round with an all-zero strobe fails this way, and the rounds where a poisoned beat has strobes pass.

### Read-modify-write over an uncorrectable word writes it back as good data

    ./build/ring/Vdorl_top --seed 28 --test ecc_rmw
    ./build/axi/Vdorl_top --seed 28 --test ecc_rmw

A full-line write of line 0x60001a00 is given a 3-bit error in one of its words, a write-unique then changes bytes 56 to 63, and the read at cycle 1192 (ring) or 1198 (axi) returns data without poison whose byte 40 is 0x80, where the line holds 0x91. SregDataUeCount counts the uncorrectable word, but the line is not poisoned. The specification (data protection, and the poison table) requires the line to be poisoned when the word is found uncorrectable and to stay poisoned through the partial write, so the read must return poison. Two of the four rounds of the case fail this way on both builds.

The same failure shows up in random traffic:

    ./build/ring/Vdorl_top --seed 33 --measure correction --inject data:3bit:1e-3 --cycles 6000

Port 2 reads line 0x10b1ef at cycle 6678, which misses, and port 1 sends a write-unique of byte 18 of the same line at cycle 6719. The fill writes word 0 of the line (slice 3, bank pair 1, word 0, address 4576) at cycle 6758, and the write hook flips codeword bits 14, 176 and 189. The merge of the partial write rewrites the same word at cycle 6779. The read of the line at cycle 7957 returns data without poison in which exactly those three data bits are flipped (byte 1 is 0x9c, expected 0xdc). The specification (data protection) requires a word with three bit errors to be found uncorrectable, its line poisoned, and the read to return poison. The same sequence, a 3-bit error in a word followed by a partial write that hits the line, gives wrong data without poison on the axi build (for example --seed 1 --measure correction --inject data:3bit:1e-2 --cycles 4000) and on the ring build with --seed 2 at the same rate, where the error was injected at the fill and the partial write came later.

### Read hit on a line filled by a read miss returns poison

    ./build/ring/Vdorl_top --seed 1 --test smoke

Port 0 reads line 0x6000c337 (byte address 0x18030cdc0) at cycle 1411. It misses, memory slice 4 is read once (ARID 0, OKAY, no RUSER) and the read returns the memory data. The same port reads the line again at cycle 1495, and the hit returned at cycle 1512 has the poison bit set. The specification requires the memory data without poison, because no error was injected and memory returned the line without error or poison. Every filled line read a second time behaves the same way.

### Reads merged onto a fill return poison

    ./build/ring/Vdorl_top --seed 2 --test merge

Ports 0 to 3 read the missing line 0x60001327 (byte address 0x18004c9c0) in cycle 1039. Memory slice 2 is read once, which is correct. Port 0 gets the line, but ports 1, 2 and 3 get data responses with the poison bit set at cycles 1130 to 1132. The interface specification (ordering table, "two reads of a line being filled") requires the merged reads to return the same data as the first.

### Partial write that misses merges the wrong fill data

    ./build/ring/Vdorl_top --seed 5 --test partial_write

Port 0 sends a write-unique to the missing line 0x600010d4 (byte address 0x1800043500) with mask 0x707273487c7e0614 at cycle 1039, and the slice reads the line from memory at cycle 1049. The read of the line at cycle 1127 returns byte 0 as 0x87, where the memory data is 0xb3. Every byte outside the mask is wrong and every byte inside it is right. The specification (cache behaviour table, partial write that misses) requires the fill data merged under the mask.

### Request FIFO assertion fails under traffic

    ./build/ring/Vdorl_top --seed 11 --traffic random --cycles 8000 --bp 0.2

The assertion stage_behind_head in dorl_ingress_ring_fifo (line 126) failed at cycle 1047 on port 3, about 20 cycles after random traffic started on all four ports, and then on every port, in every case that sent flits back to back.

### Resend without a reservation not counted as a link error

    ./build/ring/Vdorl_top --seed 42 --test link_errors

The case causes three link errors: a flit sent with no credit held (cause 0), a response credit beyond eight (cause 3) and, at cycle 3687, a read on port 2 with allow_retry clear and no reservation (line 0x600b450d). The read gets the error completion it must get, but RegLinkErrCount reads 2 at the end of the run. The field check table requires the third request to be logged as a link error too, so the count must be 3.

### Uncorrectable tag entry written by a miss hangs the slice

    ./build/ring/Vdorl_top --seed 24 --test tag_ue_hit

A full-line write misses in slice 2, and the tag write it causes gets two flipped bits in one 47-bit entry of the set. The assertion tp_rsp_expected in dorl_trk_entry (line 726) fails at cycle 1141, the write never completes and the watchdog fails the run at cycle 21073. The specification (tag errors) requires the entry to be written as lost and the request to complete.
