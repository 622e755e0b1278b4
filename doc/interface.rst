Dorab-LLC interface specification
=================================

Dorab-LLC is a shared last-level cache with 64-byte lines, built from slices that each hold 1024 sets of 16 ways (1 MiB) and own one AXI4 manager port toward memory. Four request ports feed the slices through an address hash, so each line has exactly one home slice. Two builds of the top module ``dorl_top`` come from one source. The ring build takes 512-bit request and response flits with link credits, and the axi build takes four AXI4 subordinate ports with 256-bit data. Everything behind the request ports is common to both. The block runs on one clock (``clk_i``) and has one reset (``rst_ni``).

This document specifies what is seen at the ports and in the registers. It is the reference for the transaction-level model and the tests, and where another document of the project disagrees with it, this one holds. The types and constants named here are declared in ``dorl_pkg``.

Configurations
--------------

Two configurations are built from ``dorl_pkg``. The full configuration is the product. The pnr configuration (``DORL_PNR`` defined) is a reduced size used for place and route and is otherwise identical.

.. list-table::
   :header-rows: 1

   * - parameter
     - full
     - pnr
   * - slices (``NumSlices``)
     - 8
     - 1
   * - sets per slice (``NumSets``)
     - 1024
     - 512
   * - ways (``NumWays``)
     - 16
     - 8
   * - data per slice
     - 1 MiB
     - 256 KiB
   * - tag bits (``TagW``)
     - 29
     - 33
   * - capacity limit width (``CapW``)
     - 15
     - 13
   * - physical address (``AddrW``)
     - 48
     - 48
   * - trackers per slice (``NumTrk``)
     - 48
     - 48
   * - request ports (``NumPorts``)
     - 4
     - 4
   * - partitions (``NumParts``)
     - 64
     - 64

Ports
-----

Per-port signals are packed arrays indexed by request port (``[NumPorts-1:0]``), and per-slice signals are indexed by slice (``[NumSlices-1:0]``). The width column gives the width of one element. A multi-bit element is packed MSB first, for example ``ring_req_hdr_i`` is ``logic [NumPorts-1:0][RingReqHdrW-1:0]``.

Ports of both builds
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - use
   * - ``clk_i``
     - in
     - 1
     - clock, 575 MHz target
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``mem_awvalid_o``, ``mem_awready_i``
     - out, in
     - 1 per slice
     - memory write address handshake
   * - ``mem_awid_o``
     - out
     - ``MemIdW`` (6)
     - write-buffer entry, 0 to 31
   * - ``mem_awaddr_o``
     - out
     - 48
     - line-aligned byte address
   * - ``mem_awlen_o``, ``mem_awsize_o``, ``mem_awburst_o``
     - out
     - 8, 3, 2
     - always 1, 5 and INCR (two 32-byte beats)
   * - ``mem_awuser_o``
     - out
     - ``MemUserW`` (6)
     - partition of the line
   * - ``mem_wvalid_o``, ``mem_wready_i``
     - out, in
     - 1
     - write data handshake
   * - ``mem_wdata_o``, ``mem_wstrb_o``, ``mem_wlast_o``
     - out
     - 256, 32, 1
     - write data, byte strobes, last beat
   * - ``mem_wuser_o``
     - out
     - 1
     - poison of the line, the same on both beats
   * - ``mem_bvalid_i``, ``mem_bready_o``
     - in, out
     - 1
     - write response handshake
   * - ``mem_bid_i``, ``mem_bresp_i``
     - in
     - 6, 2
     - write response ID and status
   * - ``mem_arvalid_o``, ``mem_arready_i``
     - out, in
     - 1
     - memory read address handshake
   * - ``mem_arid_o``
     - out
     - 6
     - tracker number, 0 to 47
   * - ``mem_araddr_o``
     - out
     - 48
     - line-aligned byte address
   * - ``mem_arlen_o``, ``mem_arsize_o``, ``mem_arburst_o``
     - out
     - 8, 3, 2
     - always 1, 5 and INCR
   * - ``mem_aruser_o``
     - out
     - 6
     - partition of the request
   * - ``mem_rvalid_i``, ``mem_rready_o``
     - in, out
     - 1
     - read data handshake
   * - ``mem_rid_i``, ``mem_rdata_i``, ``mem_rresp_i``, ``mem_rlast_i``
     - in
     - 6, 256, 2, 1
     - read data
   * - ``mem_ruser_i``
     - in
     - 1
     - poison of the beat
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB control
   * - ``apb_paddr_i``, ``apb_pwdata_i``
     - in
     - ``ApbAddrW`` (16), 32
     - APB byte address and write data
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
     - ``StashTgtW`` (4), 48, ``PartW`` (6)
     - stash target, line-aligned byte address, partition
   * - ``irq_ce_o``, ``irq_ue_o``, ``irq_link_o``, ``irq_maint_o``
     - out
     - 1
     - interrupt lines, level

Ring build ports
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - use
   * - ``ring_req_valid_i``
     - in
     - 1 per port
     - request flit valid for one cycle per flit
   * - ``ring_req_hdr_i``
     - in
     - ``RingReqHdrW`` (144)
     - request header, ``ring_req_hdr_t``
   * - ``ring_req_data_i``
     - in
     - 512
     - request data
   * - ``ring_req_crd_o``
     - out
     - 1
     - one request credit returned in each cycle it is asserted
   * - ``ring_rsp_valid_o``
     - out
     - 1
     - response flit valid for one cycle per flit
   * - ``ring_rsp_hdr_o``
     - out
     - ``RingRspHdrW`` (21)
     - response header, ``ring_rsp_hdr_t``
   * - ``ring_rsp_data_o``
     - out
     - 512
     - response data
   * - ``ring_rsp_crd_i``
     - in
     - 1
     - one response credit returned in each cycle it is asserted

AXI build ports
~~~~~~~~~~~~~~~

Each request port is an AXI4 subordinate. AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION are not present, so exclusive access is not supported and EXOKAY is never returned.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
   * - ``sub_awvalid_i``, ``sub_awready_o``
     - in, out
     - 1 per port
   * - ``sub_awid_i``, ``sub_awaddr_i``, ``sub_awlen_i``, ``sub_awsize_i``, ``sub_awburst_i``
     - in
     - ``SubIdW`` (6), 48, 8, 3, 2
   * - ``sub_awuser_i``
     - in
     - ``AxUserW`` (14)
   * - ``sub_wvalid_i``, ``sub_wready_o``
     - in, out
     - 1
   * - ``sub_wdata_i``, ``sub_wstrb_i``, ``sub_wlast_i``, ``sub_wuser_i``
     - in
     - 256, 32, 1, 1
   * - ``sub_bvalid_o``, ``sub_bready_i``
     - out, in
     - 1
   * - ``sub_bid_o``, ``sub_bresp_o``
     - out
     - 6, 2
   * - ``sub_arvalid_i``, ``sub_arready_o``
     - in, out
     - 1
   * - ``sub_arid_i``, ``sub_araddr_i``, ``sub_arlen_i``, ``sub_arsize_i``, ``sub_arburst_i``
     - in
     - 6, 48, 8, 3, 2
   * - ``sub_aruser_i``
     - in
     - 14
   * - ``sub_rvalid_o``, ``sub_rready_i``
     - out, in
     - 1
   * - ``sub_rid_o``, ``sub_rdata_o``, ``sub_rresp_o``, ``sub_rlast_o``, ``sub_ruser_o``
     - out
     - 6, 256, 2, 1, 1

Data layout
~~~~~~~~~~~

Byte ``i`` of a line (byte address line base plus ``i``) is carried on bits ``[8i+7:8i]`` of a 512-bit flit and is selected by bit ``i`` of a 64-bit byte mask. On a 256-bit bus, byte lane ``j`` carries the byte whose address has ``addr[4:0] = j``. The memory ports move a line as two beats, bytes 0 to 31 first.

Reset and initialization
------------------------

The block has one clock and one reset domain, so a reset always covers the whole block. The outputs are undefined from power-on until ``rst_ni`` is first driven low, so ``rst_ni`` must be low at power-on and stay low for at least two rising edges of ``clk_i``. Reset is asserted asynchronously and released synchronously. From the moment ``rst_ni`` falls, without waiting for a clock edge, and for as long as it stays low, every valid, ready and credit output, ``apb_pready_o``, ``apb_pslverr_o`` and the interrupt lines are low and ``apb_prdata_o`` is zero. Reset clears every register to its reset value, abandons every request in flight without a response, discards the cache contents (dirty lines included) and clears the poison marker tables, counters and logs. Memory transactions in flight are abandoned, so the memory subordinates and the agents on the request ports must be reset together with the block.

After ``rst_ni`` is released, each slice writes every tag entry invalid with correct check bits and clears its replacement state. Initialization ends within 2 × ``NumSets`` cycles of the release and is shown in ``RegInitStatus``. The ports start as follows.

.. list-table::
   :header-rows: 1

   * - port
     - first accepts
   * - APB
     - An access may start in the first cycle after release and completes normally.
   * - ring request
     - After initialization the block returns six request credits, one per cycle. A source sends nothing before it holds a credit.
   * - ring response
     - The block sends no flit before initialization ends. The receiver returns its response credits once the first request credit has been returned.
   * - AXI subordinate
     - ``sub_awready_o``, ``sub_wready_o`` and ``sub_arready_o`` stay low until initialization ends.
   * - memory manager
     - No AR or AW is issued before initialization ends. ``mem_rready_o`` and ``mem_bready_o`` are high from the end of initialization on, and either value is allowed between the release and the end of initialization, when no transaction can be outstanding.
   * - stash notice
     - ``notice_valid_o`` stays low until the first stash completes.

A maintenance command written over APB during initialization starts when initialization ends, and patrol scrub does not run before it ends. A reset abandons a running maintenance operation and scrub pass (see Maintenance operations).

Address mapping
---------------

The line address is byte address bits ``[47:6]``. Its home slice is the XOR of the fourteen 3-bit groups of the line address, which is ::

   slice = a[8:6] ^ a[11:9] ^ a[14:12] ^ ... ^ a[47:45]

for byte address ``a`` (``slice_of`` in ``dorl_pkg``). The set index is the ``SetW`` bits above the three interleave bits, ``a[18:9]`` at full size, and the tag is ``a[47:19]``. Consecutive lines therefore go to different slices, and a sequential stream walks consecutive sets inside each slice.

With one slice (pnr configuration) there are no interleave bits. The slice is always 0, the set index is ``a[14:6]`` and the tag ``a[47:15]``.

The line address of a victim is rebuilt from slice, set and tag (``line_addr_of``), so addresses on the memory ports always equal the address of the request that brought the line in.

Ring protocol
-------------

Link credits
~~~~~~~~~~~~

Each ring port has a request link into the block and a response link out of it, both flow-controlled by credits. A flit is sent by asserting valid for one cycle, and each flit consumes one credit held by the sender.

The block holds a 6-flit request FIFO per port (``RingFifoDepth``), so a source holds at most six request credits. It returns one request credit on ``ring_req_crd_o`` each time a flit leaves the FIFO, whether the flit was taken by a slice, refused or dropped. A flit that arrives while the source holds no credit (all credits returned so far already used) is discarded without entering the FIFO and is logged as a link error. Its credit is not returned.

The block starts with no response credits and sends a response flit only while it holds one. The receiver may hand out at most eight response credits. A credit pulse that would raise the block's count above eight is ignored and logged as a link error.

Request header
~~~~~~~~~~~~~~

``ring_req_hdr_t`` is 144 bits, packed in declaration order with the first field at the most significant end.

=============  =========  =====================================================
field          bits       meaning
=============  =========  =====================================================
opcode         [143:140]  ``ring_op_e``
txn            [139:132]  transaction tag, returned in every response to it
src            [131:129]  source on this port (0 to 7)
addr           [128:81]   byte address
size           [80:78]    log2 of the access size in bytes
part           [77:72]    partition
mask           [71:8]     byte mask, bit ``i`` selects line byte ``i``
allow_retry    [7]        the request may be answered with a retry
stash_tgt      [6:3]      stash target of a stash
poison         [2]        the written data is poisoned
data_parity    [1]        even parity over the 512 data bits
hdr_parity     [0]        even parity over the whole header
=============  =========  =====================================================

``data_parity`` is set so that the XOR of the 512 data bits and ``data_parity`` is zero. ``hdr_parity`` is set so that the XOR of all 144 header bits, ``hdr_parity`` and ``data_parity`` included, is zero. The data of a read or maintenance request is not used but must still carry correct parity.

Response header
~~~~~~~~~~~~~~~

``ring_rsp_hdr_t`` is 21 bits, packed the same way. The parity bits follow the request rules.

=============  =======  ========================================================
field          bits     meaning
=============  =======  ========================================================
kind           [20:19]  ``ring_rsp_kind_e``
status         [18:17]  ``ring_rsp_status_e``
poison         [16]     the returned line is poisoned
txn            [15:8]   txn of the request, in a grant the generation in bit 7
src            [7:5]    source of the request or of the grant
slice          [4:2]    slice that answered, or the home slice of a refused request
data_parity    [1]      even parity over the 512 data bits
hdr_parity     [0]      even parity over the whole header
=============  =======  ========================================================

The data of a completion, retry or grant is zero. A retry or grant has status ``RingStsOk`` and poison clear. The data of a poisoned response is undefined and must not be compared.

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1

   * - opcode
     - value
     - size
     - effect
     - response
   * - ``RingRead``
     - 1
     - 0 to 6
     - read the line
     - data, always the whole line
   * - ``RingWriteBack``
     - 2
     - 6
     - write the whole line, mask ignored
     - completion
   * - ``RingWriteUnique``
     - 3
     - 6
     - write the bytes selected by the mask (a full-line write when the mask is all ones)
     - completion
   * - ``RingStash``
     - 4
     - 6
     - write the whole line into partition ``part`` and notify ``stash_tgt``
     - completion
   * - ``RingClean``
     - 5
     - 6
     - write the line back if dirty and keep it
     - completion
   * - ``RingCleanInv``
     - 6
     - 6
     - write the line back if dirty and invalidate it
     - completion
   * - ``RingInv``
     - 7
     - 6
     - invalidate the line, discarding dirty data
     - completion

Values 0 and 8 to 15 are unknown. ``poison`` is used by ``RingWriteBack``, ``RingWriteUnique`` and ``RingStash`` and ignored by the others. ``stash_tgt`` is used by ``RingStash`` only. A write-unique with an empty mask is a partial write of no bytes. It changes no data but otherwise behaves as a partial write, including its poison.

Response kinds
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - kind
     - value
     - sent for
   * - ``RingRspData``
     - 0
     - a read, with status ``RingStsOk`` and the poison bit of the line, which is set when the fill of the read failed
   * - ``RingRspComp``
     - 1
     - a write, stash or maintenance request, or any refused request
   * - ``RingRspRetry``
     - 2
     - a request with ``allow_retry`` set that the slice could not admit
   * - ``RingRspGrant``
     - 3
     - a credit grant to a source, not an answer to a particular request

.. list-table::
   :header-rows: 1

   * - status
     - value
     - meaning
   * - ``RingStsOk``
     - 0
     - done
   * - ``RingStsErr``
     - 1
     - refused by a check, no effect on the cache
   * - ``RingStsMemErr``
     - 2
     - memory answered SLVERR or DECERR to the fill that a write needed or to a no-allocate write

Value 3 is not sent. Every request flit that enters the FIFO with good header parity gets exactly one response (data, completion or retry). Responses on one port may be returned in any order, except that a retry always precedes the grant it causes.

Field checks
~~~~~~~~~~~~

Checks are made as a flit leaves the request FIFO, so a bit flipped while the flit is held there is caught as a parity error. A refused flit does not reach a slice and has no effect on the cache.

.. list-table::
   :header-rows: 1

   * - check
     - answer
     - link error
   * - bad header parity
     - dropped, no response
     - yes
   * - bad data parity
     - error completion
     - yes
   * - unknown opcode
     - error completion
     - no
   * - ``part`` at or above ``RegPartCount``
     - error completion
     - no
   * - ``size`` of 7, or any size but 6 on an opcode other than ``RingRead``
     - error completion
     - no
   * - ``addr`` not a multiple of 2\ :sup:`size`
     - error completion
     - no
   * - ``allow_retry`` clear and no reservation for the source at the home slice
     - error completion, sent by the slice
     - yes

An error completion has kind ``RingRspComp``, status ``RingStsErr``, poison clear, and the txn and src of the request. A flit with bad header parity is dropped because its source and txn cannot be trusted.

Retry and credit grant
~~~~~~~~~~~~~~~~~~~~~~

A request with ``allow_retry`` set is admitted by its home slice if the slice has a free tracker that is not reserved, the port holds fewer than ``RegTrkLimit`` trackers and reservations at that slice, and no grant is pending at that slice for a source whose port, in the previous cycle, held fewer than ``RegTrkLimit`` trackers and reservations there and had room in its response path at the slice. Otherwise it is answered with a retry, and the slice counts one pending grant for that source (port and ``src``). The model cannot predict retries, because they depend on tracker occupancy, so a retry is legal for any request with ``allow_retry`` set.

Whenever the slice has a free unreserved tracker and grants are pending, it reserves the tracker and sends a grant to the next pending source in round-robin order over the 32 sources of the four ports. It skips a source whose port is at its tracker limit at that slice or whose response path is full. This is a level condition and does not wait for a tracker to be freed. Each retry from a slice is followed by exactly one grant from that slice to the same source, on the same port and after the retry.

A grant carries its generation in bit 7 of its txn, and the other txn bits of a grant are zero. The slice keeps one generation bit per source (port and ``src``) and flips it with every grant that it sends to that source, so the grants of one source from one slice alternate between generation 0 and generation 1, starting with 0 after reset. A slice sends the grants of one source in the order in which it makes them.

A source that receives a grant from slice ``s`` resends one request that it was retried for, with ``allow_retry`` clear, to an address whose home slice is ``s``, and sets bit 7 of the resend's txn to the grant's generation. The source chooses the other seven bits, and the responses to the resend carry its whole txn as for any request. The block does not check that the resend matches a retried request. A source may have several grants outstanding at one slice, and each is used by one resend.

A resend takes the oldest reservation (the one whose grant was made first) of its source at that slice whose grant has left the slice and whose generation equals bit 7 of the resend's txn, and that reserved tracker admits it. A source that resends in grant order therefore uses the reservation of its own grant as long as every earlier resend of that generation reached the slice. When one was lost, the next resend of the generation takes the lost one's reservation, and the reservation left over to time out is that of the youngest grant of the generation, so the time-out window counts from that grant. A resend whose reservation has expired finds none and is answered with an error completion, unless a later grant of the same generation to that source has already left the slice, in which case it takes that grant's reservation and the resend of that later grant is refused in turn. A reservation whose grant has not left the slice is never taken. The pending-grant count saturates at 255 per source and slice, so a source must not keep more than 255 requests waiting for grants from one slice.

A reservation is released without a tracker being used in two cases.

* The ingress refuses a resend whose header parity is good (bad data parity or a failed field check). The source gets an error completion, and the ingress sends a release for that source to the home slice of the address, which frees the reservation that the resend would have taken (the oldest of that source there whose grant has left the slice and whose generation equals bit 7 of the resend's txn). A release that finds no such reservation does nothing.
* A reservation is not used within ``RegRsvTimeout`` cycles after its grant left the slice. The grant leaves the slice in the cycle in which the response crossbar takes it from the slice's output register, however long it waited in the slice for response credits. The reservation is released between ``RegRsvTimeout`` + 1 and ``RegRsvTimeout`` + 48 cycles after that cycle, counted in ``SregRsvTimeoutCount`` and logged as a link error. This covers a resend dropped for bad header parity and a source that does not resend.

A resend that enters the port no later than ``RegRsvTimeout`` − 64 cycles after the grant appeared on the response link is admitted on its reservation, as long as the port keeps returning response credits and no earlier resend of the same source and generation took that reservation. A resend that arrives after its reservation was released is answered with an error completion. This also holds when the reservation times out while the grant or the resend is still on its way, so a well-formed resend can be refused, and a release that arrives after the time-out finds no reservation and is dropped. A reservation counts toward its port's tracker limit from the grant on.

The handshake above and the slice's tag and data ordering are model-checked at their smallest colliding sizes (``make model``, described in doc/models.rst). The models show that each of these rules is needed: the level-triggered grant, skipping a port at its limit, the reservation time-out, the match of a resend on a reservation of its generation whose grant has left the slice, the retry ahead of its grant on one response queue, the per-set hazard, busy ways kept out of victim choice, a read miss waiting for an older write of its line, the victim read ahead of any write into its way, a parked miss closing its set, the ordering of two memory writes of one line, victim choice among every usable way, and the release of line and set order by a request whose response cannot leave.

AXI protocol
------------

User fields
~~~~~~~~~~~

``AxUSER`` is ``ax_user_t``, 14 bits, packed with the first field at the most significant end.

===========  =======  ======================================================
field        bits     meaning
===========  =======  ======================================================
op           [13:11]  ``ax_op_e``: 0 normal, 1 clean, 2 clean-invalidate, 3 invalidate
stash_tgt    [10:7]   stash target
stash        [6]      the write is a stash
part         [5:0]    partition
===========  =======  ======================================================

``WUSER`` is the poison of the bytes that its beat writes. A line of a write is poisoned if ``WUSER`` is set on a beat that has at least one strobe set within its lanes for that line. ``WUSER`` on a beat without such a strobe is ignored, so a line whose beats write no bytes is left unchanged, poison included. This differs from the ring build, where the poison bit belongs to the request and also applies to a write of no bytes. ``RUSER`` is the poison of the line and is set on each beat that carries bytes of a poisoned line.

Bursts and line requests
~~~~~~~~~~~~~~~~~~~~~~~~

INCR bursts of 1 to 256 beats and WRAP bursts of 2, 4, 8 or 16 beats are supported with ``AxSIZE`` of 0 to 5 (1 to 32 bytes per beat). Narrow transfers and unaligned INCR start addresses follow AXI4, so each beat carries only the bytes of its own address range on their lanes, and the other lanes of a read beat are undefined. A burst is split into one line request per line that it touches. A WRAP burst longer than a line that starts inside a line comes back to that line at its end, and both visits are served by one line request (a read returns both visits from the same line data, and a write gathers both into one line write). A write gathers the beats of each line into one line write whose byte mask is the union of the strobes of those beats within their lanes, and strobes outside a beat's lanes are ignored. A line whose mask is all ones is a full-line write. Write beats are accepted only in a cycle after the one in which their AW was accepted, and the beat count is taken from ``AWLEN``.

A read with ``op`` normal and ``stash`` clear reads each line. A write with ``op`` normal writes each line, and with ``stash`` set each line it writes completely becomes a stash into ``part`` with a notice to ``stash_tgt``, while a line it writes partially becomes an ordinary write into ``part`` with no notice. A write with a maintenance ``op`` applies it to every line it touches. Its W beats must still be sent, and their data, strobes and ``WUSER`` are ignored.

Responses and reorder buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port has a reorder buffer of 32 lines (``RobLines``) for read data, and a line read is sent into the cache only when a slot is free, so at most 32 line reads of one port are outstanding in the cache. Read data is returned in order per ID, and different IDs may complete out of order, so a miss does not hold up a hit with another ID. R beats of different IDs may be interleaved between lines, and the beats of one line are consecutive except for the two visits of a wrapped line described above, so the manager must accept read interleaving. A line that is the oldest outstanding line of its ID while R is idle goes straight to the R register without entering the buffer.

A B response is returned once every line of the burst has completed, with the worst status of its lines in the order OKAY, SLVERR, DECERR. A line whose fill failed, or whose no-allocate write got an error response, takes the memory status. A write of poisoned data is answered OKAY. B responses are in AW order per ID and may be out of order across IDs.

Poisoned read data is returned with ``RRESP`` SLVERR and ``RUSER`` set on every beat of the poisoned line (both beats of a line in a full-width burst). Other beats have ``RRESP`` OKAY and ``RUSER`` clear.

Refused bursts
~~~~~~~~~~~~~~

The bursts below are refused. They have no effect on the cache. A refused read returns ``ARLEN`` + 1 beats with ``RRESP`` SLVERR, ``RUSER`` clear and zero data. A refused write accepts and discards all its W beats and then returns ``BRESP`` SLVERR. Refused bursts take their place in the per-ID order like any other.

.. list-table::
   :header-rows: 1

   * - condition
     - channel
   * - ``AxBURST`` FIXED or the reserved value 3
     - AR, AW
   * - ``AxSIZE`` above 5 (more than 32 bytes)
     - AR, AW
   * - WRAP whose address is not aligned to ``AxSIZE``, or whose length is not 2, 4, 8 or 16
     - AR, AW
   * - INCR whose last byte lies in another 4 KiB page than its first
     - AR, AW
   * - ``op`` of 4 to 7
     - AR, AW
   * - ``op`` other than normal on a read
     - AR
   * - ``stash`` set on a read
     - AR
   * - ``stash`` set with a maintenance ``op``
     - AW
   * - ``part`` at or above ``RegPartCount``
     - AR, AW

Backpressure
~~~~~~~~~~~~

There is no retry on the AXI ports. A line request that cannot be admitted waits, and its port is held off by ``sub_arready_o``, ``sub_awready_o`` and ``sub_wready_o``. A port whose reorder buffer is full stops taking read lines in the same way.

Read and write turns
~~~~~~~~~~~~~~~~~~~~

Each port sends at most one line request per cycle toward the slices, either its next line read in AR order or its next line write in AW order. A line read is ready to be sent once its AR has been accepted, the lines before it in AR order have been sent and a reorder-buffer slot is free. A line write is ready once every beat of its line has been accepted and both of its words have been encoded. With the encoder idle, that is the third cycle after the beat that completes the line.

When a line read and a line write are both ready, the port sends the kind that was not sent last. After reset a line read goes first. The choice is made again in every cycle until a line request is taken, from the lines that are ready in that cycle, also while the slices cannot take a request from the port. A ready line write is therefore passed by at most one line read and a ready line read by at most one line write, so neither can be held off by a stream of the other.

Memory ports
------------

Slice ``s`` uses element ``s`` of the ``mem_*`` ports for the lines whose home slice is ``s``. Each transfer is one line as a two-beat INCR burst of 32-byte beats. ``mem_araddr_o`` and ``mem_awaddr_o`` are line-aligned byte addresses.

* A read uses the tracker number as ARID, so a slice has at most 48 reads outstanding. The two beats of one ID are in order, and beats of different IDs may be interleaved. ``mem_rlast_i`` must be set on the second beat. SLVERR or DECERR on either beat fails the fill, and EXOKAY is treated as SLVERR. ``mem_ruser_i`` set on either beat of a fill that did not fail makes the line poisoned.
* A write uses its write-buffer entry (0 to 31) as AWID, so a slice has at most 32 writes outstanding and no AWID is reused before its B response. W beats follow AW order, two per write with ``mem_wlast_o`` on the second. ``mem_wstrb_o`` is all ones for a write-back of a victim or a clean and carries the byte mask for a partial no-allocate write. ``mem_wuser_o`` is the poison of the line on both beats. SLVERR, DECERR or EXOKAY on B fails the write, and EXOKAY is treated as SLVERR.
* A write of a line is not issued while an older write of the same line waits for its B response, and a read of a line is not issued while a write of that line waits for its B response. Reads of one line may be outstanding together.
* ``mem_awuser_o`` is the owner partition for a write-back (including one caused by maintenance or retirement) and the requesting partition for a no-allocate write. ``mem_aruser_o`` is the requesting partition.

The memory subordinate is expected to keep poison per line in the same way as the cache. A write with ``WUSER`` set on a beat poisons the line, a write with all strobes set and ``WUSER`` clear clears it, and a partial write leaves it unchanged.

Stash notice port
-----------------

When a stash completes, its slice queues a notice (``notice_t``: target, line address, and the partition that the stash names) in its four-entry notice queue (``NoticeDepth``). Behind the queue, each slice has two registers on the way to the shared port, so a slice holds up to six notices that the port has not yet taken. The queues of all slices share the notice port, which is a valid and ready handshake with a round-robin arbiter over the slices. The payload is held stable while ``notice_valid_o`` is high and ``notice_ready_i`` is low. A notice is queued only after the stash data is in the cache, so a read sent after the notice is received sees it. Notices from one slice leave in completion order, and notices from different slices in any order.

A notice that finds its slice's queue full is discarded and counted in ``SregNoticeDrop``. While ``notice_ready_i`` is held low, a slice keeps at least four and at most six of its notices, so of ``n`` notices that one slice queues during the stall, at least ``n`` − 6 and at most ``n`` − 4 are discarded. A target agent that holds ``notice_ready_i`` low therefore loses notices but does not stall the cache.

Cache behaviour
---------------

Reads and writes
~~~~~~~~~~~~~~~~

A request finds its line in any way of its home set, whatever its partition. Way masks and capacity limits restrict only where a miss may allocate.

.. list-table::
   :header-rows: 1

   * - request
     - hit
     - miss with a way to allocate
     - miss without one
   * - read
     - return the line
     - fill from memory, install clean, return the line
     - read from memory and return it, install nothing
   * - full-line write, write-back, stash
     - overwrite the line, set dirty
     - allocate without a fill, install dirty
     - write the line to memory (all strobes), except a stash, which is dropped
   * - partial write
     - merge the bytes, set dirty
     - fill, merge the bytes, install dirty
     - write the masked bytes to memory (strobes from the mask), no fill
   * - clean
     - write back if dirty, keep clean
     - nothing
     - nothing
   * - clean-invalidate
     - write back if dirty, invalidate
     - nothing
     - nothing
   * - invalidate
     - invalidate, discard dirty data
     - nothing
     - nothing

A write that goes to memory without allocation (a no-allocate write) holds its tracker until its B response, and its completion carries that status. Clean and clean-invalidate complete once the dirty data is in the write buffer, with status OK. After an invalidate, the line reads as the memory subordinate holds it, so the model takes the expected data from the memory model. Maintenance requests are line operations and are ordered like writes.

Ordering
~~~~~~~~

Requests are performed at their home slice in admission order per line. A write, stash or maintenance request is ordered after every older request to its line and before every younger one. Reads between two writes do not wait for each other, and each returns the line as left by the latest write admitted before it. Requests to different lines are independent, and one AXI burst is not atomic across its lines.

Seen from the ports, requests to one line are performed in an order that keeps these rules.

* Requests of one ring port to one line are performed in flit order. A retried request is not performed, and its resend is ordered as a new flit.
* On one AXI port, line reads are performed in AR order and line writes in AW order. A line read and a line write of one port are performed in the order in which the port sent them, which follows the turn rule in Read and write turns.
* A request presented at any port after the response of another request has been returned is performed after it.
* Otherwise the order between requests of different ports is free, and it is decided by the home slice's round-robin arbiter.

The table gives the outcome wherever requests or events can meet on one line, set or resource.

.. list-table::
   :header-rows: 1

   * - meeting
     - outcome
   * - same line from two ports at once
     - performed one after the other in either order, each response consistent with that order
   * - read and write of one line
     - a read admitted first returns the old data even if it completes later, and a read admitted after returns the new data
   * - two reads of a line being filled
     - the younger merges onto the fill and returns the same data
   * - write and maintenance of one line
     - admission order, so a clean after a write writes the new data back, and an invalidate after a write discards it
   * - read miss and a write-back of the same line in flight
     - the read waits for the write-back's B response and returns the written data, or poison if the write-back failed
   * - two memory writes of one line (write-backs, no-allocate writes, dropped stashes, in any mix)
     - the later AW waits for the earlier B, so memory keeps the newer data
   * - dropped stash and a later read
     - the read waits for the stash's B response and returns the stash data from memory
   * - corrected read and a write of the same line
     - the write waits until the corrected data has been written back, so it is not overwritten
   * - a miss choosing a way that a hit is still using (corrected write-back, read-modify-write, tag update)
     - the miss waits until that access has finished, so the late write cannot land in the new line
   * - two misses in one set choosing one way
     - the younger waits for the older to release the way, and both choices follow admission order
   * - mask or limit write and requests in flight
     - requests presented after the APB write completes use the new value, requests already in flight use either
   * - mask shrinking under a fill in flight
     - the fill finishes in its reserved way, and lines left outside the new mask stay valid and can hit until replaced or invalidated
   * - partition count or tracker limit write and requests in flight
     - as for a mask write
   * - a set-level operation (scrub step, set step of a sweep, set-and-way operation) and requests to its set
     - the operation closes the set as it arrives at admission, runs after the requests admitted before it and before those admitted after it, so a set that is always busy is still swept
   * - two set-level operations on one set
     - admission order, each as a whole
   * - stash and a partition flush of its set
     - admission order, so a stash admitted before the flush's step for that set is flushed and one admitted after stays. The stash is completed and notified in both cases
   * - line request and a range or partition operation covering its line
     - admission order at the set step, so requests completed before the command write are covered, requests presented after busy clears are not, and others may be either
   * - patrol scrub and a demand write of one line
     - admission order, so a scrub write-back never overwrites newer data
   * - scrub and a demand read finding the same correctable word
     - the first to read the word corrects it and writes it back while holding the line, and the other reads corrected data, so the word is counted once
   * - retirement and requests to the retired line
     - the request that found the error finishes first, and a read returns corrected data. Requests admitted before the retirement step are performed on the line in its way and the step writes back what they left, and requests admitted after the step miss and allocate in another way
   * - set-and-way invalidate of a lost entry and read misses in its set
     - admission order, so misses admitted before it return poison and misses admitted after it do not, unless another entry of the set is lost
   * - maintenance command written while an operation is busy
     - refused with ``apb_pslverr_o``, and the running operation continues
   * - maintenance parameter write while an operation is busy
     - no effect on the running operation
   * - mask, limit or partition count write during a partition operation
     - the operation still selects lines by owner, and only later allocations follow the new values
   * - scrub enable or interval write and a running scrub step
     - the step finishes, and the new values apply from the next step
   * - maintenance or a full-line write and a poison marker of the line
     - admission order, so reads admitted before the release return poison and reads after do not
   * - APB access and requests in the same cycle
     - free, except as stated for mask, limit, partition count and tracker limit
   * - reset and any request
     - abandoned without a response
   * - reset and a maintenance operation or scrub pass
     - abandoned, no further step is performed, and after initialization the status reads idle and scrub is off

Way partitioning and capacity limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each partition has a way mask (``RegWayMask``) and a capacity limit in lines per slice (``RegCapLimit``). Occupancy counts the valid and pending lines owned by each partition in each slice and is read from ``SregOcc``. It changes when a line is allocated, replaced or invalidated. A partition is at its limit in a slice when its occupancy there is at or above its limit. A line allocated by a miss or stash is owned by the requesting partition. A hit does not change the owner.

The candidate ways of a miss by partition ``p`` are the ways in ``p``'s mask that are not retired or lost, including pending ways and ways still in use by another request. If ``p`` is at its limit, only candidates holding a valid or pending line owned by ``p`` remain. The victim is chosen among the candidates as follows.

#. If no candidate remains, the request is served without allocation.
#. If a candidate is invalid, the lowest-numbered invalid candidate is chosen and no aging is done.
#. Otherwise each candidate's RRIP value is raised by 3 minus the largest RRIP value among the candidates, and the lowest-numbered candidate at 3 is chosen.

RRIP is a 2-bit value per way. An allocation sets the chosen way to 2, and a hit (including a read merging onto a fill) sets it to 0. Maintenance does not change it. Reset clears it to 0. The choice is made once, when the request's lookup is decided in admission order. If the chosen way is pending or still in use, the request waits in its tracker, and younger requests to the set wait behind it, until the way is free. The choice therefore depends only on the mask, the limit and the order of requests at the set, not on fill timing. With disjoint masks, no lines shared with other partitions and no injected errors, a partition's misses depend only on the order in which its own requests reach each set. That order is fixed when its traffic enters on one channel of one AXI port, and its miss count is then the same whatever its neighbours do.

Mask, limit, partition count and tracker limit are written live, as given in the ordering table. Lowering a limit below the occupancy evicts nothing. A mask bit at or above ``NumWays`` is ignored.

Stashing
~~~~~~~~

A stash writes a whole line into the partition it names, using that partition's mask and limit.

* A stash that hits updates the line in place (its way and owner unchanged) and sends a notice.
* A stash that misses with a candidate allocates without a fill and sends a notice.
* A stash that misses without a candidate, which includes a partition whose mask is empty, is dropped. Its data goes to memory as a no-allocate write, no notice is sent, and ``SregStashDrop`` of the home slice is incremented. Its completion waits for the B response.

A stash completes with status OK, unless it was dropped and its write to memory failed. The line poison is set from the stash's poison bit.

Errors and poison
-----------------

Data protection
~~~~~~~~~~~~~~~

Each 32-byte word is stored as a 275-bit codeword (256 data bits, 18 BCH check bits and an overall parity bit) that corrects any two bit errors and detects any three in the word. Four or more errors in one word are outside this guarantee. Write data is encoded at the ingress, and each buffer that holds data (tracker line buffers, victim buffer, reorder buffers) keeps the codewords.

These rules hold for every read of the data array, whether by a request, an eviction, a maintenance operation or patrol scrub.

* A word read from the data array with one or two bit errors is corrected, the correct data is returned, the corrected word is written back while the line is still held, ``SregDataCeCount`` is incremented, the location is counted in the correctable-error table and the CE interrupt is raised.
* A word read from the data array with three bit errors is uncorrectable. Its line becomes poisoned and dirty, the read that found it returns poison, ``SregDataUeCount`` is incremented, the line address is logged and the UE interrupt is raised. A dirty victim found uncorrectable during eviction is written to memory with ``WUSER`` set.
* An uncorrectable word in a line that is already poisoned is returned as poison, but it is not counted or logged and raises no interrupt, so one bad word is counted once however often its line is read.
* A word found with a nonzero syndrome where it leaves any buffer is not corrected. It is returned poisoned at a port, or written to memory with ``WUSER`` set when it leaves the victim buffer. These cases are not counted.

Poison
~~~~~~

Poison is kept per line. Poisoned data is not returned as good data, and poison is cleared only by a full-line write or by maintenance that removes the line. At the ports it appears as the poison bit of a ring data response, or as ``RRESP`` SLVERR with ``RUSER`` set on the AXI beats of the line. The model keeps one poison bit per line and applies these rules.

.. list-table::
   :header-rows: 1

   * - event
     - effect
   * - write carrying poison (ring ``poison``, or ``WUSER`` on a beat that writes bytes of the line)
     - line poisoned, including a partial write
   * - full-line write or stash with poison clear
     - line data replaced and poison cleared
   * - partial write with poison clear
     - bytes merged, poison unchanged
   * - uncorrectable data word
     - line poisoned and dirty, the read that found it returns poison
   * - fill with ``RUSER`` set
     - a poisoned clean line is installed (poisoned and dirty if a partial write is merged into it)
   * - fill answered SLVERR or DECERR
     - nothing is installed and the line is unchanged. Each read waiting on the fill returns poison, and a write that needed the fill completes with the memory status (``RingStsMemErr`` on the ring) and has no effect
   * - write-back or no-allocate write answered SLVERR or DECERR
     - the line enters the poison marker table, described below
   * - clean-invalidate or invalidate
     - dirty data written back first (clean-invalidate only, with ``WUSER`` set if poisoned), then the line removed. An invalidate releases the line's marker, and a clean-invalidate releases it only when it writes the line back
   * - eviction of a poisoned dirty line
     - written to memory with ``WUSER`` set

A fill SLVERR or DECERR does not change the line, so a later read may return good data.

Poison marker table
~~~~~~~~~~~~~~~~~~~

Each slice keeps a table of 16 line addresses (``MarkerEntries``) whose memory writes failed. A write-back or no-allocate write answered with SLVERR or DECERR puts its line there, increments ``SregDataUeCount``, raises the UE interrupt and logs the address in ``SregUeAddrLo`` and ``SregUeAddrHi``. A no-allocate write also returns the memory status in its completion.

* A read of a marked line that misses returns poison, and nothing is installed. A read that hits returns the cached line with its own poison bit.
* A clean whose write-back failed keeps its line cached, clean and marked.
* A partial write to a marked line that misses installs the line poisoned and dirty with its bytes merged.
* A full-line write or stash of a marked line allocates normally (or goes to memory if it cannot allocate) and releases the marker.
* An invalidate line request of the line releases the marker whether it hits or misses, and a range invalidate releases every marker of its range when it starts. A set-and-way or partition invalidate releases the marker of each line it removes.
* A clean-invalidate of any scope and a retirement step release the marker of a line that they remove and write back, and of no other line. A clean releases no marker.

A release compares its line, or its range, with every marker of the slice at once. The marker is gone two cycles after the slice issues the release, whatever the number of markers held, and a read miss of that line decided in between waits for it.

A failure that finds the table full sets the overflow state of the slice. The line is not recorded, but the UE interrupt is raised and the failure is counted in ``SregDataUeCount``. While the overflow state holds, every fill of that slice is treated as poisoned, as for a marked line. The state holds until reset or until software writes 1 to bit 8 of ``SregMarkerCount``, which it does once it has dealt with the lines whose writes may have failed, for example by invalidating them. Releasing markers does not end it, and a failure that finds the table full while the write takes effect leaves it set. ``SregMarkerCount`` shows the count and the overflow state.

Tag errors
~~~~~~~~~~

Tag entries carry SECDED check bits. A lookup that finds a single-bit error in its set is replayed once after the entry has been corrected in place, ``SregTagCeCount`` is incremented and the CE interrupt is raised. The corrected entry is also placed in a table of the four most recently repaired entries of the slice. Later lookups use the table entry in place of the RAM entry for the compare and are neither replayed nor counted, so a stuck RAM bit costs one replay, not one per lookup. No request is replayed for tag errors more than once.

A lookup that finds an uncorrectable entry writes it as lost, increments ``SregTagUeCount`` and raises the UE interrupt. The occupancy counts are not adjusted, because the owner field can no longer be trusted. Until software clears the entry with a set-and-way clean-invalidate or invalidate, requests to that set behave as follows.

* A request that hits a good way is served normally.
* A read that misses returns poison and installs nothing.
* A full-line write or stash that misses allocates normally.
* A partial write that misses leaves a poisoned line (installed poisoned and dirty, or written to memory with ``WUSER`` set if it cannot allocate).
* A maintenance request that misses completes normally.

A lost way is not a candidate for allocation. The set-and-way operation returns the entry to invalid with correct check bits and does not adjust the occupancy either, and once no entry of the set is lost, misses in the set behave normally again.

Patrol scrub
~~~~~~~~~~~~

Each slice walks its sets from set 0 to set ``NumSets`` − 1 and then starts again at set 0, one set per scrub step. Scrub runs while the enable bit of ``RegScrubCtrl`` is set and initialization has ended. A step starts ``RegScrubInterval`` cycles after the previous step of the slice finished, or at once when the interval is zero. Clearing the enable lets a running step finish and stops the walk there, and setting it again continues from the next set. The slices walk independently.

A scrub step is a set-level operation. It closes its set as it arrives at admission, runs once the requests to the set admitted before it have retired, and holds the set until it has finished. A step does the following in its set.

#. Every tag entry is checked. A single-bit error is corrected in place and an uncorrectable entry is made lost, with the counts and interrupts given under Tag errors.
#. Both words of every valid line are read through the ECC path, with the corrections, counts, table updates, logs and interrupts given under Data protection. A line found uncorrectable becomes poisoned and dirty, and a line that is already poisoned is left as it is.
#. Nothing else changes. Scrub never writes memory, changes a dirty bit only for an uncorrectable word, and changes neither replacement state nor occupancy. A retirement caused by a word that scrub corrected is a step of its own, described below.

``SregScrubPos`` shows the set of the running step, or of the next step when none runs, and ``SregScrubPasses`` counts completed walks. Both change when a step finishes. The valid lines of a set are read back to back. On a slice without other traffic a step holds its set, counted from the cycle in which the last request admitted to the set before it has retired, for at most 32 cycles plus 2 cycles for each valid line in the set and 12 more cycles for each line in which it finds a corrected or uncorrectable word. A full set of 16 valid lines with no error found is held for at most 64 cycles. A request to the set admitted after the step waits for at most this time beyond the requests ahead of it. A pass takes at most ``NumSets`` × (``RegScrubInterval`` + 20) cycles plus these per-line cycles for every valid line in the slice. Requests to other sets delay a step but cannot hold it off, because it waits only for requests admitted before it to its own set. Reads of other sets add at most 8 cycles to a step and one read of 2 cycles in every 18 cycles of its own reads.

Correctable-error table and retirement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each slice keeps a table of eight data-array locations, each a set and way with a count of the corrected words found there, shown in ``SregCeEntry``. Every corrected word counted in ``SregDataCeCount`` updates the table as follows.

#. If a retired entry holds the location, the table does not change.
#. If an entry that is not retired holds the location, its count is incremented, saturating at 255.
#. Otherwise the location takes the lowest-numbered free entry with a count of 1.
#. If no entry is free, it replaces the entry with the lowest count among those not retired, and of equal counts the one that took its entry first. The replaced location is forgotten.
#. If all eight entries are retired, the location is not recorded and the overflow bit of ``SregCeTableInfo`` is set.

When an increment brings a count to ``RegRetireThreshold`` or above, and the threshold is not zero, the entry is marked retired and the slice issues a retirement step for the location at once. The retirement step is a set-level operation. It arrives at admission after the request or scrub step that found the error and runs once every request to the set admitted before it has retired. That request or step has therefore finished before the way is touched, and a read that found the error has already returned the corrected data.

The step cleans the line that the way holds when the step runs (dirty data is written to memory, with ``WUSER`` set if the line is poisoned) and removes it. The owner's occupancy drops by one, the tag entry is written retired, and then ``SregRetireCount`` is incremented. A request admitted before the step can still change the way. A write leaves its data in the line, which the step then writes back. An invalidate or a replacement leaves the way invalid or holding another line, and the step then retires an invalid way without a memory write or occupancy change, or cleans and removes the other line. On a slice without other traffic ``SregRetireCount`` is incremented within 64 cycles of the response to the read that found the error, or of the end of the scrub step that found it, and a dirty line adds its memory write. An error found by the step's own read is logged with source 2. The step releases the line's poison marker only when it writes the line back, and a failed write of the cleaned line enters the poison marker table as for any write-back.

A retired way is never a candidate for allocation, so every partition whose mask includes it has one way fewer in that set, and lines in the other ways of the set are not affected. A retired entry keeps its place in the table with its final count until a set-and-way clean-invalidate or invalidate of its location returns the way to invalid, or until reset. Such an operation frees the table entry of its location, retired or not, when its step finishes. A threshold of zero turns retirement off, and a new threshold applies from the next corrected word.

Maintenance operations
----------------------

Software cleans and invalidates lines by set and way, by address range or by partition through the maintenance registers. The operations act on a valid line as the line requests of the same name do.

.. list-table::
   :header-rows: 1

   * - op
     - value
     - effect on a valid line it covers
   * - clean
     - 1
     - written to memory if dirty, with ``WUSER`` set if poisoned, and kept clean with its poison (poisoned and dirty after an uncorrectable word, see below)
   * - clean-invalidate
     - 2
     - written to memory if dirty as for clean, then removed
   * - invalidate
     - 3
     - removed, and dirty data is discarded

Removing a line lowers its owner's occupancy. An invalidate releases the poison marker of each line it removes, and a clean-invalidate releases only the marker of a line that it writes back.

A line is written to memory from a read of the data array, with the rules of Data protection. For a line that a clean keeps, a corrected word is written back into the array before the step finishes, so the word is counted once and later reads of the line return it without a correction. An uncorrectable word sends the line to memory with ``WUSER`` set and leaves the kept line poisoned and dirty, so later reads return poison and the word is not counted again. A line that a clean-invalidate or a retirement removes is not written back into the array.

A clean line request treats the dirty line that it keeps in the same way. A corrected word found by its read is written back and counted once, and an uncorrectable word sends the line to memory with ``WUSER`` set and leaves it cached poisoned and dirty, unless the line was poisoned already.

.. list-table::
   :header-rows: 1

   * - scope
     - value
     - covers
   * - set and way
     - 0
     - the entry named by ``RegMaintSetWay``
   * - address range
     - 1
     - every valid line from the address in ``RegMaintAddrLo`` and ``RegMaintAddrHi`` to the one in ``RegMaintLimitLo`` and ``RegMaintLimitHi``, both lines included, and for an invalidate every poison marker of such a line
   * - partition
     - 2
     - every valid line owned by partition ``RegMaintPart``

A range or partition operation sweeps every set of every slice and tests each way against the range or the owner, so its time does not depend on the size of the range. It leaves retired and lost entries alone. A set-and-way operation also acts on an entry that is not valid. Clean-invalidate and invalidate return a retired or lost entry to invalid with correct check bits, clean leaves it, and an invalid entry is left alone. A set-and-way clean-invalidate or invalidate also frees the correctable-error table entry of its location. A poison marker whose line is not in the cache is released by an invalidate line request of the line or by a range invalidate that covers its address, and not by a clean-invalidate, a set-and-way or a partition operation.

A partition operation selects lines by their owner, whatever the partition's way mask and limit, and any partition number is accepted. Writes to that partition's ``RegWayMask`` or ``RegCapLimit``, or to ``RegPartCount``, while the operation runs change neither the lines it removes nor the time it takes. A line that the owner holds outside a mask that was shrunk before or during the operation is removed like any other. Allocations after such a write follow the new values.

Starting and completion
~~~~~~~~~~~~~~~~~~~~~~~

The parameter registers of the scope are written first, and writing ``RegMaintCmd`` starts the operation. The parameters are copied when the command is accepted, so later writes to them apply only to the next command. The busy bit of ``RegMaintStatus`` is set by the command write and stays set until every set step has been performed in every slice and every memory write caused by the operation has received its B response. Busy then clears, done is set and bit 3 of ``RegIrqStatus`` is set. If any of those writes was answered SLVERR or DECERR, the error bit is set too, and the line enters the poison marker table as for any failed write-back. Done and error stay set until cleared.

A write to ``RegMaintCmd`` is answered with ``apb_pslverr_o`` and changes nothing when its op is 0, its scope is 3, the scope is an address range whose first line is above its last line, or an operation is busy, including one that waits for initialization. Software starts one operation at a time. A command refused because an operation is busy leaves the running operation, ``RegMaintCmd``, ``RegMaintStatus`` and ``RegIrqStatus`` as they were, and the running operation ends as if the write had not been made.

Each set step of a range or partition operation, and a set-and-way operation, is a set-level operation. It closes its set as it arrives at admission, runs once the requests to the set admitted before it have retired, and is ordered as if it wrote every line of the set. A line request admitted before the step for its set is covered, and one admitted after it is not. The slices sweep their sets in order from set 0, independently, so seen from the ports the lines written or filled before the command write are covered, lines written after busy clears are not, and a line written while busy is set may be either. A line that a partition allocates during its own partition operation stays if its set has already been swept.

On a cache without other traffic, a range or partition operation that covers no line is done within 4 × ``NumSets`` cycles of the command write, and a set-and-way operation on a line that is not written back within 64 cycles. Each covered line adds at most 24 cycles and each line written back adds its memory write.

The lines of a set step are handled back to back. On a slice without other traffic, a set step with N covered lines and no error found that is the only step of its slice with covered lines holds its set, counted from the cycle in which the last request admitted to the set before it has retired, for at most 32 + 2 × N cycles. A full set of 16 covered lines is then held for at most 64 cycles. This holds for every op and scope and for a retirement step (N = 1).

Up to four steps of a slice can be open at once, and the covered lines of all of them share one marker release and one line read every two cycles. A step therefore holds its set for at most 32 + 2 × M cycles, where M counts the covered lines of every step of the slice that is open while it holds its set, its own included. Four full sets swept together are held for up to 160 cycles. Requests to other sets delay a step but cannot hold it off. They delay each covered line by at most 4 cycles at the tag pipeline, and they delay the step's line reads as they delay those of a scrub step. A line whose write-back has to wait for a free write buffer entry adds that wait. Each slice has 32 write buffer entries, and an entry is held from the time its line is taken for write-back until the B response of its memory write, so a write-back waits only while 32 memory writes of its slice are unanswered. A request to the set admitted after the step waits for at most this time beyond the requests ahead of it.

A command written during initialization is accepted, busy reads 1 from the write on, and the operation starts when initialization ends. A reset abandons a running operation. No further step is performed, the memory writes it issued are abandoned with the cache contents, and ``RegMaintStatus`` reads 0 after the reset. Reset also clears ``RegScrubCtrl``, so scrub stays off until software enables it again, and sets the scrub position and pass count to zero.

Progress and isolation
----------------------

A port that stops returning response credits (ring) or holds ``sub_rready_i`` or ``sub_bready_i`` low (axi) stalls only itself. Each port may hold at most ``RegTrkLimit`` trackers (reservations included) in each slice, so the other ports keep at least 48 minus that number. A request whose response cannot leave finishes its array access, gives up its place in the line and set order and answers later from its line buffer, so set-level operations and requests of other ports to its line and set proceed. With no other request in flight, a read hit of another port to that set meets the unloaded read hit latency of Performance targets. Grants skip a source whose port has a full response path.

A stash target that stops taking notices loses notices and does not stall the cache. The memory ports keep ``mem_rready_o`` and ``mem_bready_o`` high, so the cache does not hold off memory responses.

Registers
---------

The APB port is a 32-bit APB subordinate with a 16-bit byte address. Accesses must be word-aligned. An access completes with at most eight wait states, including one started in the first cycle after reset. An access to an address not listed below, an access with ``apb_paddr_i[1:0]`` nonzero, or a write of a value outside a field's range is answered with ``apb_pslverr_o`` set and changes nothing, and its read data is zero. Writes to read-only registers are ignored without an error. Unused bits read as zero. Written bits outside every field are ignored.

.. list-table:: Access types
   :header-rows: 1

   * - access
     - meaning
   * - RO
     - read only
   * - RW
     - read and write
   * - W1C
     - read, and writing 1 to a bit clears it
   * - WC
     - read, and any write clears the register to zero

Counters are 32 bits, count up and saturate at 2\ :sup:`32` − 1.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``RegId``
     - RO
     - 0x444F_0100
     - [31:16] block code 0x444F, [15:8] major revision 1, [7:0] minor revision 0
   * - 0x0008
     - ``RegPartCount``
     - RW
     - 64
     - [6:0] number of partitions accepted, 1 to 64
   * - 0x000C
     - ``RegTrkLimit``
     - RW
     - 32
     - [6:0] trackers per port per slice, 1 to 48
   * - 0x0010
     - ``RegRsvTimeout``
     - RW
     - 1024
     - [15:0] reservation time-out in cycles, 128 to 65535
   * - 0x0014
     - ``RegScrubInterval``
     - RW
     - 0
     - [31:0] cycles from the end of one scrub step to the start of the next in each slice
   * - 0x0018
     - ``RegRetireThreshold``
     - RW
     - 0
     - [7:0] corrected words at one location that retire it, 0 turns retirement off
   * - 0x0020
     - ``RegIrqStatus``
     - W1C
     - 0
     - [0] CE, [1] UE, [2] link, [3] maintenance done
   * - 0x0024
     - ``RegIrqEnable``
     - RW
     - 0
     - [0] CE, [1] UE, [2] link, [3] maintenance done
   * - 0x0028
     - ``RegInitStatus``
     - RO
     - 0
     - [0] all slices initialized, [15:8] slice ``s`` initialized in bit 8 + ``s``
   * - 0x0040
     - ``RegLinkErrCount``
     - WC
     - 0
     - [31:0] link errors
   * - 0x0044
     - ``RegLinkErrLog``
     - W1C, RO
     - 0
     - [0] valid (W1C, clears the log), [1] overflow, [6:4] cause, [9:8] port, [14:12] slice
   * - 0x0080
     - ``RegMaintCmd``
     - RW
     - 0
     - [1:0] op, 1 to 3, [5:4] scope, 0 to 2. A write starts an operation
   * - 0x0084
     - ``RegMaintStatus``
     - RO, W1C
     - 0
     - [0] busy (RO), [1] done (W1C), [2] error (W1C)
   * - 0x0088
     - ``RegMaintAddrLo``
     - RW
     - 0
     - [31:6] address bits 31 to 6 of the first line of a range
   * - 0x008C
     - ``RegMaintAddrHi``
     - RW
     - 0
     - [15:0] address bits 47 to 32 of the first line of a range
   * - 0x0090
     - ``RegMaintLimitLo``
     - RW
     - 0
     - [31:6] address bits 31 to 6 of the last line of a range
   * - 0x0094
     - ``RegMaintLimitHi``
     - RW
     - 0
     - [15:0] address bits 47 to 32 of the last line of a range
   * - 0x0098
     - ``RegMaintPart``
     - RW
     - 0
     - [5:0] partition of a partition operation
   * - 0x009C
     - ``RegMaintSetWay``
     - RW
     - 0
     - [3:0] way, below ``NumWays``, [25:16] set, below ``NumSets``, [30:28] slice, below ``NumSlices``
   * - 0x00A0
     - ``RegScrubCtrl``
     - RW
     - 0
     - [0] patrol scrub enable
   * - 0x0100 + 4 ``p``
     - ``RegWayMask`` [``p``]
     - RW
     - all ones
     - [``NumWays`` − 1:0] ways partition ``p`` may allocate, ``p`` from 0 to 63
   * - 0x0200 + 4 ``p``
     - ``RegCapLimit`` [``p``]
     - RW
     - ``NumSets`` × ``NumWays``
     - [``CapW`` − 1:0] lines partition ``p`` may own in each slice
   * - 0x1000 + 0x200 ``s``
     - slice ``s`` registers
     -
     -
     - ``s`` from 0 to ``NumSlices`` − 1, see below

``RegLinkErrLog`` captures the first link error after it was last cleared, and ``overflow`` is set by any further link error while ``valid`` is set. ``port`` is valid for the causes found at the ingress and ``slice`` for those found in a slice.

.. list-table:: Link error causes
   :header-rows: 1

   * - cause
     - event
   * - 0
     - request flit with no credit held
   * - 1
     - request header parity
   * - 2
     - request data parity
   * - 3
     - response credit beyond eight
   * - 4
     - reservation time-out or resend without a reservation, found in a slice

The axi build has no link errors, and its ``RegLinkErrCount``, ``RegLinkErrLog`` and ``RegRsvTimeout`` have no effect beyond storage.

Slice registers
~~~~~~~~~~~~~~~

Offsets are from the slice base 0x1000 + 0x200 ``s``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``SregDataCeCount``
     - WC
     - 0
     - corrected data words
   * - 0x004
     - ``SregDataUeCount``
     - WC
     - 0
     - uncorrectable data words and failed memory writes
   * - 0x008
     - ``SregTagCeCount``
     - WC
     - 0
     - corrected tag entries
   * - 0x00C
     - ``SregTagUeCount``
     - WC
     - 0
     - tag entries made lost
   * - 0x010
     - ``SregErrLogInfo``
     - W1C, RO
     - 0
     - [0] valid (W1C, clears this register and ``SregErrLogSyn``), [1] overflow, [3:2] class (``err_class_e``), [4] word, [6:5] source, [11:8] way, [25:16] set
   * - 0x014
     - ``SregErrLogSyn``
     - RO
     - 0
     - data error: [18:10] S1, [9:1] S3, [0] overall parity. Tag error: [6:0] SECDED syndrome
   * - 0x018
     - ``SregUeAddrLo``
     - RO
     - 0
     - [31:6] byte address bits 31 to 6 of the first uncorrectable error with a known line
   * - 0x01C
     - ``SregUeAddrHi``
     - W1C, RO
     - 0
     - [15:0] address bits 47 to 32, [31] valid (W1C, clears both address registers)
   * - 0x020
     - ``SregStashDrop``
     - WC
     - 0
     - dropped stashes
   * - 0x024
     - ``SregNoticeDrop``
     - WC
     - 0
     - discarded notices
   * - 0x028
     - ``SregRsvTimeoutCount``
     - WC
     - 0
     - reservations released by time-out
   * - 0x02C
     - ``SregMarkerCount``
     - RO, W1C
     - 0
     - [4:0] markers held, 0 to 16, [8] overflow state (W1C)
   * - 0x030
     - ``SregScrubPos``
     - RO
     - 0
     - [``SetW`` − 1:0] next set to be scrubbed
   * - 0x034
     - ``SregScrubPasses``
     - WC
     - 0
     - completed scrub passes
   * - 0x038
     - ``SregRetireCount``
     - WC
     - 0
     - locations retired
   * - 0x03C
     - ``SregCeTableInfo``
     - RO, W1C
     - 0
     - [3:0] entries in use, [11:8] entries retired, [16] overflow (W1C)
   * - 0x040 + 4 ``i``
     - ``SregCeEntry`` [``i``]
     - RO
     - 0
     - [7:0] count, [11:8] way, [21:12] set, [30] retired, [31] valid, ``i`` from 0 to 7
   * - 0x100 + 4 ``p``
     - ``SregOcc`` [``p``]
     - RO
     - 0
     - [``CapW`` − 1:0] valid and pending lines owned by partition ``p``

The error log captures the first data or tag error (correctable or not) found in the arrays after it was last cleared, and ``overflow`` is set by any further one while ``valid`` is set. ``source`` is 0 for an error found by a request or an eviction, 1 for one found by patrol scrub and 2 for one found by a maintenance operation. The UE address registers capture the line address of the first uncorrectable data word or failed memory write. Both are per slice.

Interrupts
~~~~~~~~~~

A status bit in ``RegIrqStatus`` is set by its event whether or not it is enabled, and an event in the same cycle as a clear wins. Each line is the AND of its status bit and enable bit, registered, and stays high until the status bit is cleared.

.. list-table::
   :header-rows: 1

   * - bit
     - line
     - events
   * - 0
     - ``irq_ce_o``
     - corrected data word, corrected tag entry
   * - 1
     - ``irq_ue_o``
     - uncorrectable data word, lost tag entry, failed write-back or no-allocate write
   * - 2
     - ``irq_link_o``
     - any link error
   * - 3
     - ``irq_maint_o``
     - maintenance operation done

Fill errors and poison received from memory raise no interrupt, because the requester is answered with poison or an error.

Performance targets
-------------------

These are design targets, and the figures measured by the tests are reported with the results.

.. list-table::
   :header-rows: 1

   * - target
     - value
   * - read hit latency, unloaded
     - at most 14 cycles from the request handshake at a port (ring flit valid, or AR handshake) to response data valid at that port
   * - corrected read hit
     - at most 4 cycles more than a clean hit
   * - hit bandwidth
     - at least 28.8 B/cycle of well-formed data per loaded slice, with all four ports offering a hit stream of 25 % writes and 10 % malformed requests to four slices
   * - memory bandwidth
     - 32 B/cycle per direction per slice, 18.4 GB/s at 575 MHz
