Verification
============

Dorab-LLC is verified by simulation of both builds of ``dorl_top`` under the C++ Verilator testbench in ``dv/tb``, by the unit testbenches of the ECC units, the data array, the tag pipeline, the trackers and the reservation table (``dv/unit``) and by planted faults (``dv/mutants``). The testbench checks every response against the transaction-level reference model. The top-level cases are listed in ``dv/tests/tests.txt`` and run by ``make test``, and the assertions of the design and of the checkers bound to it are on in every run.

Coverage
--------

Each build of ``dorl_top`` is compiled once, with line coverage, branch coverage and the cover points below (``--coverage-line --coverage-user``), and that one model serves both ``make test`` and ``make coverage``. ``dv/tests/run_tests.sh`` gives each case the file name for its coverage data (``DORL_COVERAGE_FILE``), and the testbench writes it next to the case log when the case ends. The unit testbenches of the data array, the tag pipeline and the trackers are compiled with line coverage too and write their data under ``build/cover``. The ECC unit testbench has its own C++ main, which writes no coverage data, so its runs are not counted. The RTL it checks is also run by every top-level case.

``make coverage`` reads the data that the last ``make test`` left. It fails when a build or unit has no data. The data of every case of both builds and of the unit testbenches is merged with ``verilator_coverage``, and lines and branches are then counted per unit over the files in ``rtl/``. A line or branch is covered when any case of either build reached it. Code of one build only (the ring and axi ingress files) is therefore counted over the runs of its own build, and needs no exclusion.

Coverage adds little to the run time of a case, and a second build of each variant would cost more than it saves, so there is no model without coverage.

The target is at least 90 % of lines and at least 90 % of branches over the whole RTL. A figure below the target does not fail ``make coverage``. It is printed, with the units below the target, and is carried in the known issues. Every line and branch never reached is written to ``build/coverage/missed.txt``.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/cover/exclusions.txt`` as a file pattern, a pattern for the first line and one for the last line of the excluded code, and the reason. The report counts the lines removed under each reason.

.. list-table:: Exclusions
   :header-rows: 1

   * - code
     - reason
   * - blocks between ```ifdef DORL_ASSERT_ON`` and its ```else`` or ```endif`` in ``rtl/``
     - helper logic of the design's own assertions, which is compiled for simulation only and is not taped out
   * - the functions ``row_masks`` of ``dorl_secded_enc`` and ``data_columns`` of ``dorl_secded_fix``
     - they give a localparam its value, so they run while the design is elaborated and never at run time

No default arm, and no code of one build, is excluded. A default arm that no case reaches is counted as missed and is listed in ``missed.txt``.

Results
~~~~~~~

The figures below come from the ``make coverage`` stage of the ``.ci/run`` of commit 35c1dc2, on the RTL before the lookup bypass change of commit 74812a5, over every case that ``make test`` takes from ``dv/tests/tests.txt`` on both builds (seed 1, 92 ring and 80 axi cases) and the unit testbenches of the data array, the tag pipeline and the trackers. Both targets are met, and every unit except ``pkg`` is at or above 90 %.

.. list-table:: Line and branch coverage
   :header-rows: 1

   * - unit
     - lines
     - line %
     - branches
     - branch %
   * - ``cfg``
     - 337 of 341
     - 98.8
     - 88 of 91
     - 96.7
   * - ``data``
     - 403 of 403
     - 100.0
     - 495 of 495
     - 100.0
   * - ``ecc``
     - 124 of 124
     - 100.0
     - 137 of 137
     - 100.0
   * - ``egress``
     - 7 of 7
     - 100.0
     - 7 of 7
     - 100.0
   * - ``evict``
     - 238 of 238
     - 100.0
     - 95 of 95
     - 100.0
   * - ``hash``
     - 69 of 71
     - 97.2
     - 38 of 40
     - 95.0
   * - ``ingress``
     - 653 of 653
     - 100.0
     - 399 of 399
     - 100.0
   * - ``lbuf``
     - 129 of 130
     - 99.2
     - 41 of 42
     - 97.6
   * - ``lib``
     - 113 of 113
     - 100.0
     - 133 of 133
     - 100.0
   * - ``mem``
     - 103 of 103
     - 100.0
     - 39 of 39
     - 100.0
   * - ``part``
     - 164 of 166
     - 98.8
     - 189 of 193
     - 97.9
   * - ``pkg``
     - 0 of 2
     - 0.0
     - 0 of 0
     - 100.0
   * - ``ras``
     - 689 of 708
     - 97.3
     - 274 of 289
     - 94.8
   * - ``rspq``
     - 52 of 52
     - 100.0
     - 38 of 38
     - 100.0
   * - ``stash``
     - 47 of 47
     - 100.0
     - 22 of 22
     - 100.0
   * - ``tagpipe``
     - 481 of 482
     - 99.8
     - 565 of 566
     - 99.8
   * - ``trk``
     - 1,142 of 1,149
     - 99.4
     - 1,312 of 1,321
     - 99.3
   * - total
     - 4,751 of 4,789
     - 99.2
     - 3,872 of 3,907
     - 99.1

The ``slice``, ``core`` and ``top`` files have no counted line or branch, and the two counted lines of ``pkg`` are the loop of the slice hash function ``slice_of``. Of the 38 lines still missed, 15 are in ``dorl_sop`` (counted in ``ras``): the three arms of its conversion of a maintenance op to a line op, its handling of a stream op that the tag pipeline replays or parks, and the default arm of its slot state. Branches are counted as ``verilator_coverage`` lists them, so a unit testbench model that numbers the branches of a file differently from ``dorl_top`` adds its own, which is why ``trk`` shows more branches than lines.

Cover points
------------

Cover points are SVA ``cover property`` statements in checker modules under ``dv/cover``. Each checker is bound to the ports of a unit (``dv/cover/dorl_cover_bind.sv`` for both builds, ``dorl_cover_bind_ring.sv`` and ``dorl_cover_bind_axi.sv`` for one build each), so it does not depend on the unit's body. A checker bound to a module counts over every instance of it (all slices, every FIFO). Some points relate events that a unit reports on different ports, and the checker then keeps its own shadow state, as described with each point.

``make coverage`` counts each point per build and lists the cheapest case that hits it (``build/coverage/points.txt``). A point that no case of its build hits fails ``make coverage`` unless it is listed with its reason in ``dv/cover/known_issues.txt``, which the report prints.

The ECC outcome of a read is taken from two ports of ``dorl_data``. A line whose data event reports clean counts as clean for both words, and each error event counts one word, as a 1-bit correction when its syndrome parity is odd, as a 2-bit correction when it is even and as uncorrectable by its class. The read kind comes from the op that the checker saw enter the array for that tracker (line events) or for that set and way (error events). A line-buffer read counts as a demand read, and a line write counts as a read-modify-write, which reads the old words of the line. A write that enters within 32 cycles of a read of the same way does not take over the way, so the read's error events keep their kind. Note that the clean outcome of a read-modify-write is also hit by full-line writes, which use no old word.

The memory ports give no backpressure on responses, because ``mem_rready_o`` and ``mem_bready_o`` are held high from the first cycle after reset, so those two handshakes have no cover point. ``EXOKAY`` is never returned on a subordinate port and has no point either.

.. list-table:: Cover points
   :header-rows: 1

   * - cover point
     - where collected
     - first case (ring)
     - first case (axi)
   * - double-bit error corrected in a dirty victim read for an eviction
     - ``dorl_data``
     - ``ecc_dirty_victim``
     - ``ecc_dirty_victim``
   * - stash lookup in a partition whose way mask is zero
     - ``dorl_tagpipe``
     - ``noalloc_decerr``
     - ``noalloc_decerr``
   * - way mask of a partition shrinks while a fill of that partition is in flight
     - ``dorl_tagpipe``
     - ``mem_poison``
     - ``malformed``
   * - partition-flush step in a set that took a stash during the same flush
     - ``dorl_tagpipe``
     - ``partition_flush_stash``
     - ``partition_flush_stash``
   * - stash lookup while a partition flush runs
     - ``dorl_tagpipe``
     - ``partition_flush_stash``
     - ``partition_flush_stash``
   * - uncorrectable tag entry reported in the set of a hit within 256 cycles
     - ``dorl_tagpipe``
     - ``tag_ue_hit``
     - ``tag_ue_hit``
   * - read data, OK, not poisoned
     - ``dorl_core``
     - ``ecc_rmw``
     - ``marker_read_miss``
   * - read data, poisoned
     - ``dorl_core``
     - ``ecc_rmw``
     - ``marker_read_miss``
   * - completion, OK
     - ``dorl_core``
     - ``ecc_rmw``
     - ``notice_stall``
   * - completion, SLVERR from memory
     - ``dorl_core``
     - ``mem_exokay``
     - ``mem_exokay``
   * - completion, DECERR from memory
     - ``dorl_core``
     - ``noalloc_decerr``
     - ``fill_decerr``
   * - ring data flit, not poisoned
     - ``dorl_ingress_ring``
     - ``ecc_rmw``
     - not in this build
   * - ring data flit, poisoned
     - ``dorl_ingress_ring``
     - ``ecc_rmw``
     - not in this build
   * - ring completion ``RingStsOk``
     - ``dorl_ingress_ring``
     - ``ecc_rmw``
     - not in this build
   * - ring error completion ``RingStsErr``
     - ``dorl_ingress_ring``
     - ``late_resend_taken``
     - not in this build
   * - ring completion ``RingStsMemErr``
     - ``dorl_ingress_ring``
     - ``mem_exokay``
     - not in this build
   * - ring retry flit
     - ``dorl_ingress_ring``
     - ``late_resend_taken``
     - not in this build
   * - ring credit grant flit
     - ``dorl_ingress_ring``
     - ``late_resend_taken``
     - not in this build
   * - request flit with an unknown opcode
     - ``dorl_ingress_ring``
     - ``parity``
     - not in this build
   * - request flit with a partition at or above ``RegPartCount``
     - ``dorl_ingress_ring``
     - ``malformed``
     - not in this build
   * - request flit without ``allow_retry``
     - ``dorl_ingress_ring``
     - ``late_resend_taken``
     - not in this build
   * - link error cause 0, flit without a credit
     - ``dorl_ingress_ring``
     - ``link_errors``
     - not in this build
   * - link error cause 1, header parity
     - ``dorl_ingress_ring``
     - ``resend_oldest``
     - not in this build
   * - link error cause 2, data parity
     - ``dorl_ingress_ring``
     - ``resend_oldest``
     - not in this build
   * - link error cause 3, response credit beyond eight
     - ``dorl_ingress_ring``
     - ``link_errors``
     - not in this build
   * - a source sends with its last request credit
     - ``dorl_ingress_ring``
     - ``parity``
     - not in this build
   * - no response credit held while requests of the port are in flight
     - ``dorl_ingress_ring``
     - ``late_resend``
     - not in this build
   * - AW burst FIXED
     - ``dorl_ingress_axi``
     - not in this build
     - ``malformed``
   * - AW burst INCR
     - ``dorl_ingress_axi``
     - not in this build
     - ``notice_stall``
   * - AW burst WRAP
     - ``dorl_ingress_axi``
     - not in this build
     - ``limit_one``
   * - AR burst FIXED
     - ``dorl_ingress_axi``
     - not in this build
     - ``malformed``
   * - AR burst INCR
     - ``dorl_ingress_axi``
     - not in this build
     - ``marker_read_miss``
   * - AR burst WRAP
     - ``dorl_ingress_axi``
     - not in this build
     - ``limit_one``
   * - B response OKAY
     - ``dorl_ingress_axi``
     - not in this build
     - ``notice_stall``
   * - B response SLVERR
     - ``dorl_ingress_axi``
     - not in this build
     - ``mem_exokay``
   * - B response DECERR
     - ``dorl_ingress_axi``
     - not in this build
     - ``fill_decerr``
   * - R beat OKAY
     - ``dorl_ingress_axi``
     - not in this build
     - ``marker_read_miss``
   * - R beat SLVERR with RUSER (poison)
     - ``dorl_ingress_axi``
     - not in this build
     - ``marker_read_miss``
   * - R beat SLVERR without RUSER (refused burst)
     - ``dorl_ingress_axi``
     - not in this build
     - ``malformed``
   * - ``sub_awready_o`` low under AWVALID
     - ``dorl_ingress_axi``
     - not in this build
     - ``limit_one``
   * - ``sub_wready_o`` low under WVALID
     - ``dorl_ingress_axi``
     - not in this build
     - ``notice_stall``
   * - ``sub_arready_o`` low under ARVALID
     - ``dorl_ingress_axi``
     - not in this build
     - ``limit_one``
   * - ``sub_bready_i`` low under BVALID
     - ``dorl_ingress_axi``
     - not in this build
     - ``axi_slow_write``
   * - ``sub_rready_i`` low under RVALID
     - ``dorl_ingress_axi``
     - not in this build
     - ``axi_slow_write``
   * - retry response
     - ``dorl_core``
     - ``late_resend_taken``
     - not in this build
   * - credit grant
     - ``dorl_core``
     - ``late_resend_taken``
     - not in this build
   * - resend admitted on its reservation path
     - ``dorl_core``
     - ``late_resend_taken``
     - not in this build
   * - resend refused (``StsRefused``)
     - ``dorl_core``
     - ``late_resend_taken``
     - not in this build
   * - reservation time-out
     - ``dorl_trk``
     - ``late_resend_taken``
     - not in this build
   * - demand read, clean line
     - ``dorl_data``
     - ``ecc_rmw``
     - ``marker_read_miss``
   * - demand read, word with a 1-bit error corrected
     - ``dorl_data``
     - ``latency``
     - ``regs``
   * - demand read, word with a 2-bit error corrected
     - ``dorl_data``
     - ``latency``
     - ``busy_way``
   * - demand read, uncorrectable word
     - ``dorl_data``
     - ``ecc_rmw``
     - ``ecc_rmw``
   * - victim read, clean line
     - ``dorl_data``
     - ``marker_read_miss``
     - ``marker_read_miss``
   * - victim read, word with a 1-bit error corrected
     - ``dorl_data``
     - ``ring_clean_kept``
     - ``maint_clean_ce``
   * - victim read, word with a 2-bit error corrected
     - ``dorl_data``
     - ``ecc_dirty_victim``
     - ``ecc_dirty_victim``
   * - victim read, uncorrectable word
     - ``dorl_data``
     - ``ring_clean_kept``
     - ``maint_clean_ue``
   * - scrub read, clean line
     - ``dorl_data``
     - ``stall_set_ops``
     - ``stall_set_ops``
   * - scrub read, word with a 1-bit error corrected
     - ``dorl_data``
     - ``ce_retire``
     - ``ce_retire``
   * - scrub read, word with a 2-bit error corrected
     - ``dorl_data``
     - ``scrub_ce_demand``
     - ``scrub_ce_demand``
   * - scrub read, uncorrectable word
     - ``dorl_data``
     - ``scrub_ce_demand``
     - ``scrub_ce_demand``
   * - read-modify-write, clean line
     - ``dorl_data``
     - ``ecc_rmw``
     - ``notice_stall``
   * - read-modify-write, word with a 1-bit error corrected
     - ``dorl_data``
     - ``buffer_flip``
     - ``buffer_flip``
   * - read-modify-write, word with a 2-bit error corrected
     - ``dorl_data``
     - ``ecc_rmw_2bit``
     - ``ecc_rmw_2bit``
   * - read-modify-write, uncorrectable word
     - ``dorl_data``
     - ``ecc_rmw``
     - ``ecc_rmw``
   * - maintenance by set and way, clean
     - ``dorl_cfg``
     - ``maint_clean_ue``
     - ``maint_clean_ue``
   * - maintenance by set and way, clean-invalidate
     - ``dorl_cfg``
     - ``setway_clean``
     - ``maint_wb_error``
   * - maintenance by set and way, invalidate
     - ``dorl_cfg``
     - ``lost_entry_setway``
     - ``lost_entry_setway``
   * - maintenance by address range, clean
     - ``dorl_cfg``
     - ``maint_wb_error``
     - ``maint_wb_error``
   * - maintenance by address range, clean-invalidate
     - ``dorl_cfg``
     - ``marker_clean_inv``
     - ``marker_clean_inv``
   * - maintenance by address range, invalidate
     - ``dorl_cfg``
     - ``range_marker``
     - ``range_marker``
   * - maintenance by partition, clean
     - ``dorl_cfg``
     - ``maint_wb_error``
     - ``maint_wb_error``
   * - maintenance by partition, clean-invalidate
     - ``dorl_cfg``
     - ``maint_first_access``
     - ``maint_first_access``
   * - maintenance by partition, invalidate
     - ``dorl_cfg``
     - ``partition_flush_stash``
     - ``partition_flush_stash``
   * - maintenance write-back answered with an error
     - ``dorl_cfg``
     - ``marker_write_hit``
     - ``marker_write_hit``
   * - line request held by the crossbar (``req_ready_o`` low)
     - ``dorl_core``
     - ``tag_stuck_bit``
     - ``wuser_empty_beat``
   * - line response held by the ring ingress (``rsp_ready_i`` low)
     - ``dorl_core``
     - ``parity``
     - not in this build
   * - ``mem_awready_i`` low under AWVALID
     - ``dorl_core``
     - ``stash_mix``
     - ``random``
   * - ``mem_wready_i`` low under WVALID
     - ``dorl_core``
     - ``stash_mix``
     - ``random``
   * - ``mem_arready_i`` low under ARVALID
     - ``dorl_core``
     - ``stash_mix``
     - ``random``
   * - ``notice_ready_i`` low under a notice
     - ``dorl_core``
     - ``notice_stall``
     - ``notice_stall``
   * - APB wait state
     - ``dorl_core``
     - ``ecc_rmw``
     - ``notice_stall``
   * - APB error response
     - ``dorl_core``
     - ``maint_first_access``
     - ``regs``
   * - fill beat SLVERR
     - ``dorl_core``
     - ``fill_error``
     - ``fill_error``
   * - fill beat DECERR
     - ``dorl_core``
     - ``fill_decerr``
     - ``fill_decerr``
   * - fill beat with RUSER poison
     - ``dorl_core``
     - ``poison_writeback``
     - ``poison_writeback``
   * - memory write answered SLVERR
     - ``dorl_core``
     - ``marker_read_miss``
     - ``marker_read_miss``
   * - memory write answered DECERR
     - ``dorl_core``
     - ``marker_read_miss``
     - ``marker_read_miss``
   * - a ``dorl_fifo`` full (any instance)
     - ``dorl_fifo``
     - ``notice_stall``
     - ``notice_stall``
   * - way mask written while any fill is in flight
     - ``dorl_tagpipe``
     - ``mem_poison``
     - ``malformed``
   * - reset while requests are in flight
     - ``dorl_core``
     - ``reset_outputs``
     - ``reset_outputs``
   * - stash dropped
     - ``dorl_trk``
     - ``noalloc_decerr``
     - ``noalloc_decerr``

The first case is the shortest case of that build that hits the point. A cover point is counted per build, and a point of one build only is not instantiated in the other.

Known issues
------------

In the ``.ci/run`` of commit 35c1dc2 every cover point is hit by a case of each build that has it (145 points of the two builds), and ``dv/cover/known_issues.txt`` lists none. The first cases of the table are those of that run. No case of that run fails, and ``dv/tests/known_issues.txt`` lists none.

Continuous integration
----------------------

``.ci/run`` installs its packages, checks that the simulation, synthesis and proof tools are present and then runs one pool of items with as many at a time as ``nproc`` gives cores: each build, lint, elaboration, proof task, unit testbench size, top-level case and mutant row is one item, and a case or a mutant row starts once the build it needs has passed. The verdicts are collected when the pool is empty, and coverage runs last on the data of the same builds. Nothing is kept under ``HOME``, which may be empty (ccache and numba keep their files under ``build``). Each item writes ``build/ci/ITEM.log`` and its exit code, wall time and CPU time. The items, their order, the time limits and the measured times are given in the README (Continuous integration). The proof tasks are listed by ``dv/formal/run.sh --list``, and the run fails when that script is missing or lists nothing.
