Dorab-LLC microarchitecture
===========================

This manual describes the units inside the block and the interfaces between them. The ports and registers seen by an integrator are specified in the interface specification (doc/interface.rst), which takes precedence where the two differ. Every type named here is declared in ``dorl_pkg``.

Top-level ports
---------------

Both builds have the module name ``dorl_top``. Per-port and per-slice signals are packed arrays indexed by port (``[NumPorts-1:0]``) or by slice (``[NumSlices-1:0]``), with the element width given in the table.

.. list-table:: Ports common to both builds
   :header-rows: 1

   * - port
     - direction
     - element width
     - use
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset
   * - ``mem_awvalid_o``, ``mem_awready_i``
     - out, in
     - 1 per slice
     - memory write address handshake
   * - ``mem_awid_o``
     - out
     - ``MemIdW``
     - write ID
   * - ``mem_awaddr_o``
     - out
     - ``AddrW``
     - line-aligned byte address
   * - ``mem_awlen_o``, ``mem_awsize_o``, ``mem_awburst_o``
     - out
     - 8, 3, 2
     - always 1, 5 and INCR
   * - ``mem_awuser_o``
     - out
     - ``MemUserW``
     - partition of the line
   * - ``mem_wvalid_o``, ``mem_wready_i``, ``mem_wdata_o``, ``mem_wstrb_o``, ``mem_wlast_o``
     - out, in, out, out, out
     - 1, 1, 256, 32, 1
     - write data
   * - ``mem_wuser_o``
     - out
     - 1
     - poison of the beat
   * - ``mem_bvalid_i``, ``mem_bready_o``, ``mem_bid_i``, ``mem_bresp_i``
     - in, out, in, in
     - 1, 1, ``MemIdW``, 2
     - write response
   * - ``mem_arvalid_o``, ``mem_arready_i``, ``mem_arid_o``, ``mem_araddr_o``, ``mem_arlen_o``, ``mem_arsize_o``, ``mem_arburst_o``, ``mem_aruser_o``
     - out, in, out, out, out, out, out, out
     - 1, 1, ``MemIdW``, ``AddrW``, 8, 3, 2, ``MemUserW``
     - read address (always one line: length 1, size 5, INCR; ARID is the tracker number)
   * - ``mem_rvalid_i``, ``mem_rready_o``, ``mem_rid_i``, ``mem_rdata_i``, ``mem_rresp_i``, ``mem_rlast_i``, ``mem_ruser_i``
     - in, out, in, in, in, in, in
     - 1, 1, ``MemIdW``, 256, 2, 1, 1
     - read data, ``mem_ruser_i`` is the poison of the beat
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``, ``apb_paddr_i``, ``apb_pwdata_i``
     - in
     - 1, 1, 1, ``ApbAddrW``, 32
     - APB request
   * - ``apb_pready_o``, ``apb_prdata_o``, ``apb_pslverr_o``
     - out
     - 1, 32, 1
     - APB response
   * - ``notice_valid_o``, ``notice_ready_i``
     - out, in
     - 1
     - stash notice handshake
   * - ``notice_tgt_o``, ``notice_addr_o``, ``notice_part_o``
     - out
     - ``StashTgtW``, ``AddrW``, ``PartW``
     - stash target, line-aligned byte address, partition
   * - ``irq_ce_o``, ``irq_ue_o``, ``irq_link_o``
     - out
     - 1
     - interrupt lines (status and enable)

.. list-table:: Ring build request ports
   :header-rows: 1

   * - port
     - direction
     - element width
     - use
   * - ``ring_req_valid_i``
     - in
     - 1 per port
     - request flit valid
   * - ``ring_req_hdr_i``
     - in
     - ``RingReqHdrW``
     - header, ``ring_req_hdr_t``
   * - ``ring_req_data_i``
     - in
     - 512
     - data
   * - ``ring_req_crd_o``
     - out
     - 1
     - one request-link credit returned per cycle asserted
   * - ``ring_rsp_valid_o``
     - out
     - 1
     - response flit valid
   * - ``ring_rsp_hdr_o``
     - out
     - ``RingRspHdrW``
     - header, ``ring_rsp_hdr_t``
   * - ``ring_rsp_data_o``
     - out
     - 512
     - data
   * - ``ring_rsp_crd_i``
     - in
     - 1
     - one response-link credit returned per cycle asserted

.. list-table:: AXI build request ports (AXI4 subordinates, one per port)
   :header-rows: 1

   * - port
     - direction
     - element width
   * - ``sub_awvalid_i``, ``sub_awready_o``, ``sub_awid_i``, ``sub_awaddr_i``, ``sub_awlen_i``, ``sub_awsize_i``, ``sub_awburst_i``, ``sub_awuser_i``
     - in, out, in, in, in, in, in, in
     - 1, 1, ``SubIdW``, ``AddrW``, 8, 3, 2, ``AxUserW``
   * - ``sub_wvalid_i``, ``sub_wready_o``, ``sub_wdata_i``, ``sub_wstrb_i``, ``sub_wlast_i``, ``sub_wuser_i``
     - in, out, in, in, in, in
     - 1, 1, 256, 32, 1, 1
   * - ``sub_bvalid_o``, ``sub_bready_i``, ``sub_bid_o``, ``sub_bresp_o``
     - out, in, out, out
     - 1, 1, ``SubIdW``, 2
   * - ``sub_arvalid_i``, ``sub_arready_o``, ``sub_arid_i``, ``sub_araddr_i``, ``sub_arlen_i``, ``sub_arsize_i``, ``sub_arburst_i``, ``sub_aruser_i``
     - in, out, in, in, in, in, in, in
     - 1, 1, ``SubIdW``, ``AddrW``, 8, 3, 2, ``AxUserW``
   * - ``sub_rvalid_o``, ``sub_rready_i``, ``sub_rid_o``, ``sub_rdata_o``, ``sub_rresp_o``, ``sub_rlast_o``, ``sub_ruser_o``
     - out, in, out, out, out, out, out
     - 1, 1, ``SubIdW``, 256, 2, 1, 1

Flit and user fields
--------------------

The ring request header is ``ring_req_hdr_t`` and the response header ``ring_rsp_hdr_t``, packed in declaration order with the first field at the most significant end. ``data_parity`` makes the XOR of the 512 data bits and ``data_parity`` zero. ``hdr_parity`` makes the XOR of every header bit, ``hdr_parity`` included, zero. The opcodes are ``ring_op_e``, and every other value is unknown. ``size`` is the log2 of the access size in bytes (0 to 6), and the address must be aligned to it. Reads of any legal size return the whole line. Write-back, stash and the three maintenance operations must have size 6. Write-unique must have size 6 and writes the bytes selected by ``mask``. Write-back and stash write the whole line whatever the mask. ``poison`` on a write marks the written data as poisoned. ``allow_retry`` set means the request may be answered with a retry. A request with it clear is a resend after a credit grant from the slice that its address hashes to.

``AxUSER`` is ``ax_user_t``: partition, stash enable, stash target and an operation (``ax_op_e``). A read must have operation ``AxOpNormal`` and stash clear. A write with a maintenance operation applies it to every line of the burst, and its data is ignored. ``WUSER`` is the poison of the beat, and ``RUSER`` the poison of the line.

Inside the block
----------------

Each ingress build turns its port protocol into line requests (``line_req_t``), with the write data already encoded into two 275-bit codewords (``code_line_t``) by ``dorl_ecc_enc``. Every buffer that holds data keeps the codewords and checks them where the data leaves it. Responses (``line_rsp_t``) also carry codewords, and the port egress checks each word's syndrome. A nonzero syndrome found outside the data array turns the response into a poisoned one.

``dorl_hash`` holds for every slice a round-robin arbiter over the four ports' head requests that hash to that slice and that the slice can accept, and the registered output toward the slice. A slice exports two ready vectors per port, registered and conservative: ``acc_trk_o[p]`` (a request that must wait for a tracker, ``AdmitWait``, can be taken) and ``acc_rsp_o[p]`` (a request that can be refused, ``AdmitRetry`` or ``AdmitReserved``, can be taken because the port's response path has room for a retry or an error completion). The register toward the slice holds one request, which the slice admits in the next cycle without back-pressure.

Slice
-----

The slice (``dorl_slice``) instantiates the units below. Arrows name the channels, each a valid and ready pair unless it says it is an event (valid only, never refused).

.. list-table:: Slice channels
   :header-rows: 1

   * - channel
     - from, to
     - payload
     - rule
   * - admission
     - ``dorl_hash`` to ``dorl_trk``
     - ``line_req_t``
     - valid only, pre-qualified by ``acc_trk_o`` and ``acc_rsp_o``
   * - line buffer fill at admission
     - ``dorl_trk`` to ``dorl_lbuf``
     - tracker, ``code_line_t``, ``line_mask_t``
     - event, in the admission cycle of a write or stash
   * - tag request
     - ``dorl_trk`` to ``dorl_tagpipe``
     - ``tp_req_t``
     - valid and ready, ready means accepted into T0
   * - tag result
     - ``dorl_tagpipe`` to ``dorl_trk``
     - ``tp_rsp_t``
     - event at T3 for every accepted request
   * - busy ways
     - ``dorl_trk`` to ``dorl_tagpipe``
     - ``busy_way_t`` per tracker
     - level
   * - victim-buffer credit
     - ``dorl_evict`` to ``dorl_tagpipe``
     - release pulse
     - the tag pipeline holds a counter of free entries, takes one at T3 for every result that needs an entry and parks the op when none is left
   * - data op
     - ``dorl_trk`` to ``dorl_data``
     - ``data_op_t``
     - valid and ready
   * - data event
     - ``dorl_data`` to ``dorl_trk``
     - ``data_evt_t``
     - event when an op is finished (reads give the ECC class)
   * - response reservation
     - ``dorl_trk``
     - credit counter per port
     - a tracker takes a credit before any op that will produce a response, and the response queue returns it when the response leaves
   * - data response
     - ``dorl_data`` to ``dorl_rspq``
     - ``line_rsp_t``
     - event, credit already taken
   * - control response
     - ``dorl_trk`` to ``dorl_rspq``
     - ``line_rsp_t``
     - valid and ready (completion, retry, grant, error)
   * - line buffer response
     - ``dorl_trk`` to ``dorl_lbuf``
     - ``lbuf_rsp_req_t``
     - valid and ready, the buffer sends the line as a data response to ``dorl_rspq``
   * - memory read
     - ``dorl_trk`` to ``dorl_mem``
     - ``mem_req_t``
     - valid and ready
   * - fill event
     - ``dorl_mem`` to ``dorl_trk``
     - ``fill_evt_t``
     - event once the whole line is in the tracker's line buffer, or on an error
   * - no-allocate write
     - ``dorl_trk`` to ``dorl_evict``
     - ``nalloc_req_t``
     - valid and ready, data taken from the tracker's line buffer
   * - no-allocate write done
     - ``dorl_evict`` to ``dorl_trk``
     - ``nalloc_evt_t``
     - event at the B response
   * - marker release
     - ``dorl_trk`` to ``dorl_evict``
     - ``line_addr_t``
     - event
   * - stash notice
     - ``dorl_trk`` to ``dorl_stash``
     - ``notice_t``, drop pulse
     - event when a stash completes or is dropped
   * - error events
     - ``dorl_data``, ``dorl_tagpipe`` to ``dorl_ras``
     - ``err_evt_t``
     - event

Tracker operation
-----------------

A tracker is allocated at admission and freed when its last response has been handed to the response queue or line buffer and every op it issued is finished. The tag pipeline decides at T3 and, for a lookup, performs the tag write that goes with its decision in the same pass: a miss with allocation writes the victim entry pending with the new tag and owner, a write or stash hit sets dirty and updates poison, clean clears dirty, and clean-invalidate and invalidate write the entry invalid. A fill (``TpFill``) writes the reserved way valid, or invalid after a failed fill. An update (``TpUpdate``) sets poison and dirty after an uncorrectable data word. The tracker holds the set and way busy (``busy_way_t``) from a hit or allocation until its last data op on that way is finished.

Data ops to one set and way are performed in the order ``dorl_data`` accepts them. A tracker sends a write into a reserved way only after the victim read of that way has been accepted. A read that has no response credit is sent with ``DoRdLbuf``, which puts the line in the tracker's line buffer, so the tracker can drop its way and line ordering and answer later from the line buffer.

Memory reads issue in ``dorl_mem`` only when no older victim-buffer entry for the same line waits for its write response. A read miss of a line held in the poison marker table completes at once with ``FillMarked``, which installs nothing. Merged reads then return poison, and a merged partial write installs the line poisoned and dirty. Failed write-backs leave the victim buffer and go to the marker table. While the table is in its overflow state, every later read miss of the slice completes the same way until the last marker is released.

Slice ports
-----------

``dorl_slice`` has these ports, one module for all eight instances, so the slice number arrives on ``slice_id_i``. The memory ports are the scalar forms of the top-level ``mem_*`` ports of that slice.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - use
   * - ``slice_id_i``
     - in
     - ``SliceW``
     - slice number, tied to a constant by ``dorl_core``
   * - ``req_valid_i``, ``req_i``
     - in
     - 1, ``line_req_t``
     - registered request from ``dorl_hash``, admitted in this cycle
   * - ``acc_trk_o``, ``acc_rsp_o``
     - out
     - ``[NumPorts-1:0]``
     - per-port ready vectors for the crossbar arbiter (registered, conservative by one request)
   * - ``rsp_valid_o``, ``rsp_o``, ``rsp_ready_i``
     - out, out, in
     - ``[NumPorts-1:0]``, ``line_rsp_t [NumPorts-1:0]``, ``[NumPorts-1:0]``
     - heads of the per-port response queues toward the response crossbar
   * - ``mem_*``
     - as at the top
     - scalar
     - AXI4 manager
   * - ``notice_valid_o``, ``notice_o``, ``notice_ready_i``
     - out, out, in
     - 1, ``notice_t``, 1
     - head of the notice queue
   * - ``cfg_i``
     - in
     - ``cfg_glb_t``
     - partition count, tracker limit per port, reservation time-out
   * - ``part_wr_valid_i``, ``part_wr_i``
     - in
     - 1, ``part_wr_t``
     - write of one partition's mask and limit into the slice's copy
   * - ``sreg_valid_i``, ``sreg_i``, ``sreg_rdata_o``
     - in, in, out
     - 1, ``sreg_req_t``, 32
     - slice register access, read data valid in the next cycle
   * - ``irq_o``
     - out
     - ``slice_irq_t``
     - one-cycle event pulses
   * - ``init_done_o``
     - out
     - 1
     - tag and RRIP initialization finished (level)

Data array
----------

The data array of a slice has four single-port banks of 275-bit codewords behind ``dorl_ram_sp``, two bank pairs chosen by ``set[0]``, with word 0 of a line in bank 0 of its pair and word 1 in bank 1. The read port and the write port each move one codeword per cycle. A line op takes word 0 in its start cycle and word 1 in the next, so it holds its pair for two cycles and a read op or a write op can start at most every second cycle. Because the two words of a line sit in different banks and are taken one cycle apart, a read and a write collide only if they start on the same pair in the same cycle. The write port keeps a schedule of its next four cycles, and a read start is held while the schedule has a word-0 write on its pair in the start cycle or a word-1 write on its pair in the next.

Read pipeline
~~~~~~~~~~~~~

Cycles are counted from the cycle ``x`` in which ``dorl_data`` accepts a read op or starts the array read of a read-modify-write.

.. list-table::
   :header-rows: 1

   * - cycle
     - word 0
     - word 1
   * - x
     - bank read
     -
   * - x+1
     - RAM second cycle
     - bank read
   * - x+2
     - bank multiplexer and syndrome unit
     - RAM second cycle
   * - x+3
     - syndrome register, enters the corrector
     - bank multiplexer and syndrome unit
   * - x+4
     - word-0 hold register
     - syndrome register, enters the corrector, line decided
   * - x+7
     - corrector output, word-0 hold register
     -
   * - x+8
     -
     - corrector output, corrected line leaves

The slice has one syndrome unit and one corrector. Every word enters the corrector in the cycle after its syndrome is registered, at the read port's own rate of one word per cycle, so the corrector never stalls the pipeline. When both syndromes of a line are zero the line leaves at x+4 and its copy in the corrector is dropped. Otherwise the line leaves at x+8 with both words taken from the corrector. A dirty line holds off the read start in its decision cycle, because a line started then would reach the output in the same cycle as the corrected one. An unused word of a read-modify-write is treated as clean.

A line leaves in one cycle with both words, as a data response (``DoRdRsp``), a line buffer write (``DoRdLbuf``), a victim write (``DoRdVictim``) or the old line of a read-modify-write. It never leaves before both syndromes are known, and its poison bit is the op's poison or an uncorrectable word in either half. A line whose second word is uncorrectable is therefore poisoned as a whole, and the AXI build sets ``RUSER`` on both beats.

A demand read (``DoRdRsp`` or ``DoRdLbuf``) whose line was dirty reserves the write port for x+7 and x+8 and writes back the words that the corrector fixed as they leave it. The data event of a read is sent when its line leaves, which for a corrected demand read is also the cycle of its last write-back. Error events are taken from the corrector output one word per cycle, with the word index and syndrome, and are passed to ``dorl_ras`` in the next cycle.

Write path
~~~~~~~~~~

Accepted ``DoWrLbuf`` ops wait in a four-entry queue that holds the tracker, set, way and line address. The write engine takes them in order and first registers the word classes of the op's tracker from ``dorl_lbuf`` (a word is empty, whole, or partial when only some of its bytes are written). A line with no partial word is read from the line buffer in one request, which returns both codewords with their byte masks and a flag per word for a nonzero syndrome. Word 0 is written to the array in the cycle the line returns, ``LbufRdLatency`` cycles after the request, and word 1 in the next cycle. A whole word keeps the line buffer's codeword, so a bit flipped in the buffer is still found by the array's check when the line is read. An empty word is neither read nor written.

A line with a partial word is a read-modify-write. The engine waits until its older writes have landed, reads the line through the read pipeline ahead of new read ops, and keeps the 512 data bits and an uncorrectable flag per word in one hold register. It then reads the line buffer as above, merges each partial word over the held word under its byte mask and encodes it with the write path's encoder. One read-modify-write is in progress at a time. The engine registers the word classes of the next op while it writes the current one, so lines without a partial word start every second cycle, which is the write port's rate.

The data event of a write is sent with its last word. Its status is uncorrectable when a word read from the line buffer had a nonzero syndrome or a partial word was merged over an uncorrectable held word, and clean otherwise.

Ordering
~~~~~~~~

Ops to one set and way are performed in the order ``dorl_data`` accepts them.

* A read op is not accepted while a queued write op to the same set and way is unfinished, or while a demand read of that set and way has a corrected write-back pending.
* The write engine starts no op while a demand read of the same set and way is in the read pipeline, so a corrected write-back never lands after a younger write.
* A write accepted after a read of the same way reaches the array at least four cycles after the read's last word, which keeps a victim read ahead of every write into its way.
* A fill merge in the line buffer takes precedence over the engine's line-buffer read, and the engine claims its write-port slots only when its read is taken.

Hit latency
~~~~~~~~~~~

The unloaded read hit takes 14 cycles from the request handshake at a port to response data valid at that port on both builds, and a corrected hit takes 4 more. The measured values are the ``latency`` case of the top-level tests.

.. list-table::
   :header-rows: 1

   * - stage
     - cycles
   * - ingress, request crossbar, admission and tag pipeline T0 to T3, up to the data op accepted by ``dorl_data``
     - 7
   * - data array, both words of the line (RAM 2, second word 1)
     - 3
   * - syndrome register of word 1 and line decision
     - 1
   * - response queue output register (its RAM is bypassed when the queue is empty)
     - 1
   * - response crossbar register
     - 1
   * - port register
     - 1

The zero-syndrome bypass skips the corrector, and the response queue's RAM and the AXI reorder buffer are bypassed for an unloaded hit. The syndrome of word 0 is computed while word 1 is read and adds no cycle.

Slice datapath channels
-----------------------

.. list-table::
   :header-rows: 1

   * - channel
     - from, to
     - payload
     - rule
   * - word classes
     - ``dorl_data`` to ``dorl_lbuf``
     - tracker in, partial and empty flags per word out
     - combinational lookup, registered by ``dorl_data``
   * - line buffer read
     - ``dorl_data`` to ``dorl_lbuf``
     - tracker in, ``code_line_t``, ``line_mask_t`` and a nonzero-syndrome flag per word out
     - request taken when ready, data ``LbufRdLatency`` cycles after the request
   * - line buffer write
     - ``dorl_data`` to ``dorl_lbuf``
     - tracker, ``code_line_t``
     - event (result of ``DoRdLbuf``)
   * - victim write
     - ``dorl_data`` to ``dorl_evict``
     - ``victim_t``
     - event, entry credited by the tag pipeline
   * - data response
     - ``dorl_data`` to ``dorl_rspq``
     - ``line_rsp_t``
     - event, credit already taken
   * - fill beat
     - ``dorl_mem`` to ``dorl_lbuf``
     - tracker, word index, ``code_word_t``
     - event, merged under the tracker's byte mask
   * - line buffer response
     - ``dorl_lbuf`` to ``dorl_rspq``
     - ``line_rsp_t``
     - valid and ready
   * - no-allocate data
     - ``dorl_evict`` to ``dorl_lbuf``
     - tracker in, ``code_line_t`` and ``line_mask_t`` out
     - valid and ready, ``LbufRdLatency``
   * - same-line check
     - ``dorl_mem`` to ``dorl_evict``
     - ``line_addr_t`` in, busy and marked out
     - combinational, for the AR in hand
   * - counters
     - units to ``dorl_ras``
     - 32-bit values
     - level, read through the slice register bus decoded in ``dorl_ras``
