Verification
============

Dorab-LLC is verified by simulation of both builds of ``dorl_top`` under the C++ Verilator testbench in ``dv/tb``, by three unit testbenches (``dv/unit``) and by planted faults (``dv/mutants``). The testbench checks every response against the transaction-level reference model. The top-level cases are listed in ``dv/tests/tests.txt`` and run by ``make test``, and the assertions of the design and of the checkers bound to it are on in every run.

Coverage
--------

Each build of ``dorl_top`` is compiled once, with line coverage, branch coverage and the cover points below (``--coverage-line --coverage-user``), and that one model serves both ``make test`` and ``make coverage``. ``dv/tests/run_tests.sh`` gives each case the file name for its coverage data (``DORL_COVERAGE_FILE``), and the testbench writes it next to the case log when the case ends. The unit testbenches of the data array, the tag pipeline and the trackers are compiled with line coverage too and write their data under ``build/cover``. The ECC unit testbench has its own C++ main, which writes no coverage data, so its runs are not counted. The RTL it checks is also run by every top-level case.

``make coverage`` reads the data that the last ``make test`` left. It fails when a build or unit has no data. The data of every case of both builds and of the unit testbenches is merged with ``verilator_coverage``, and lines and branches are then counted per unit over the files in ``rtl/``. A line or branch is covered when any case of either build reached it. Code of one build only (the ring and axi ingress files) is therefore counted over the runs of its own build, and needs no exclusion.

Coverage costs little run time. Three ring cases run side by side on the two models took 645 s in all without coverage and 689 s with it (``random`` 140 s and 154 s, ``hit_stream`` 154 s and 176 s, ``dirty_evict`` 351 s and 359 s), about 7 % more. A second build of each variant would cost more than that, so there is no model without coverage.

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

The figures below come from the ``make coverage`` stage of one ``.ci/run`` in a clean clone, over every case that ``make test`` takes from ``dv/tests/tests.txt`` on both builds (seed 1, 63 ring and 60 axi cases) and the unit testbenches of the data array, the tag pipeline and the trackers. Both targets are met, and every unit is at or above 90 %.

.. list-table:: Line and branch coverage
   :header-rows: 1

   * - unit
     - lines
     - line %
     - branches
     - branch %
   * - ``cfg``
     - 333 of 337
     - 98.8
     - 88 of 91
     - 96.7
   * - ``core``
     - 8 of 8
     - 100.0
     - 4 of 4
     - 100.0
   * - ``data``
     - 306 of 306
     - 100.0
     - 372 of 373
     - 99.7
   * - ``ecc``
     - 123 of 124
     - 99.2
     - 135 of 137
     - 98.5
   * - ``egress``
     - 7 of 7
     - 100.0
     - 7 of 7
     - 100.0
   * - ``evict``
     - 191 of 191
     - 100.0
     - 79 of 79
     - 100.0
   * - ``hash``
     - 45 of 47
     - 95.7
     - 18 of 20
     - 90.0
   * - ``ingress``
     - 612 of 612
     - 100.0
     - 440 of 440
     - 100.0
   * - ``lbuf``
     - 91 of 92
     - 98.9
     - 26 of 27
     - 96.3
   * - ``lib``
     - 113 of 113
     - 100.0
     - 133 of 133
     - 100.0
   * - ``mem``
     - 89 of 89
     - 100.0
     - 38 of 38
     - 100.0
   * - ``part``
     - 164 of 166
     - 98.8
     - 189 of 193
     - 97.9
   * - ``ras``
     - 581 of 598
     - 97.2
     - 233 of 243
     - 95.9
   * - ``rspq``
     - 43 of 43
     - 100.0
     - 16 of 16
     - 100.0
   * - ``stash``
     - 10 of 10
     - 100.0
     - 8 of 8
     - 100.0
   * - ``tagpipe``
     - 412 of 413
     - 99.8
     - 474 of 475
     - 99.8
   * - ``trk``
     - 1,134 of 1,139
     - 99.6
     - 1,311 of 1,319
     - 99.4
   * - total
     - 4,262 of 4,295
     - 99.2
     - 3,571 of 3,603
     - 99.1

The ``pkg`` and ``slice`` files hold no procedural code, so they have no line or branch of their own. Of the 33 lines still missed, 12 are in ``dorl_sop``, where the tag pipeline replays or parks a set step and where a set-and-way clean or clean-invalidate would be issued. Branches are counted as ``verilator_coverage`` lists them, so a unit testbench model that numbers the branches of a file differently from ``dorl_top`` adds its own, which is why ``trk`` shows more branches than lines.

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
     - ``stash``
     - ``stash``
   * - way mask of a partition shrinks while a fill of that partition is in flight
     - ``dorl_tagpipe``
     - ``random``
     - ``random``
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
     - ``tag_ue_hit``
     - ``poison_writeback``
   * - read data, poisoned
     - ``dorl_core``
     - ``tag_ue_hit``
     - ``poison_writeback``
   * - completion, OK
     - ``dorl_core``
     - ``tag_ue_hit``
     - ``notice_stall``
   * - completion, SLVERR from memory
     - ``dorl_core``
     - ``fill_error``
     - ``fill_error``
   * - completion, DECERR from memory
     - ``dorl_core``
     - ``noalloc_decerr``
     - ``noalloc_decerr``
   * - ring data flit, not poisoned
     - ``dorl_ingress_ring``
     - ``tag_ue_hit``
     - not in this build
   * - ring data flit, poisoned
     - ``dorl_ingress_ring``
     - ``tag_ue_hit``
     - not in this build
   * - ring completion ``RingStsOk``
     - ``dorl_ingress_ring``
     - ``tag_ue_hit``
     - not in this build
   * - ring error completion ``RingStsErr``
     - ``dorl_ingress_ring``
     - ``resend_oldest``
     - not in this build
   * - ring completion ``RingStsMemErr``
     - ``dorl_ingress_ring``
     - ``fill_error``
     - not in this build
   * - ring retry flit
     - ``dorl_ingress_ring``
     - ``resend_oldest``
     - not in this build
   * - ring credit grant flit
     - ``dorl_ingress_ring``
     - ``resend_oldest``
     - not in this build
   * - request flit with an unknown opcode
     - ``dorl_ingress_ring``
     - ``malformed``
     - not in this build
   * - request flit with a partition at or above ``RegPartCount``
     - ``dorl_ingress_ring``
     - ``malformed``
     - not in this build
   * - request flit without ``allow_retry``
     - ``dorl_ingress_ring``
     - ``resend_oldest``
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
     - ``hit_stream``
     - not in this build
   * - no response credit held while requests of the port are in flight
     - ``dorl_ingress_ring``
     - ``link_errors``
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
     - ``stash``
   * - AR burst FIXED
     - ``dorl_ingress_axi``
     - not in this build
     - ``malformed``
   * - AR burst INCR
     - ``dorl_ingress_axi``
     - not in this build
     - ``poison_writeback``
   * - AR burst WRAP
     - ``dorl_ingress_axi``
     - not in this build
     - ``stash``
   * - B response OKAY
     - ``dorl_ingress_axi``
     - not in this build
     - ``notice_stall``
   * - B response SLVERR
     - ``dorl_ingress_axi``
     - not in this build
     - ``fill_error``
   * - B response DECERR
     - ``dorl_ingress_axi``
     - not in this build
     - ``noalloc_decerr``
   * - R beat OKAY
     - ``dorl_ingress_axi``
     - not in this build
     - ``poison_writeback``
   * - R beat SLVERR with RUSER (poison)
     - ``dorl_ingress_axi``
     - not in this build
     - ``poison_writeback``
   * - R beat SLVERR without RUSER (refused burst)
     - ``dorl_ingress_axi``
     - not in this build
     - ``malformed``
   * - ``sub_awready_o`` low under AWVALID
     - ``dorl_ingress_axi``
     - not in this build
     - ``tag_stuck_bit``
   * - ``sub_wready_o`` low under WVALID
     - ``dorl_ingress_axi``
     - not in this build
     - ``notice_stall``
   * - ``sub_arready_o`` low under ARVALID
     - ``dorl_ingress_axi``
     - not in this build
     - ``partition_flush_stash``
   * - ``sub_bready_i`` low under BVALID
     - ``dorl_ingress_axi``
     - not in this build
     - ``random``
   * - ``sub_rready_i`` low under RVALID
     - ``dorl_ingress_axi``
     - not in this build
     - ``random``
   * - retry response
     - ``dorl_core``
     - ``resend_oldest``
     - not in this build
   * - credit grant
     - ``dorl_core``
     - ``resend_oldest``
     - not in this build
   * - resend admitted on its reservation path
     - ``dorl_core``
     - ``resend_oldest``
     - not in this build
   * - resend refused (``StsRefused``)
     - ``dorl_core``
     - ``link_errors``
     - not in this build
   * - reservation time-out
     - ``dorl_trk``
     - ``resend_oldest``
     - not in this build
   * - demand read, clean line
     - ``dorl_data``
     - ``tag_ue_hit``
     - ``poison_writeback``
   * - demand read, word with a 1-bit error corrected
     - ``dorl_data``
     - ``busy_way``
     - ``busy_way``
   * - demand read, word with a 2-bit error corrected
     - ``dorl_data``
     - ``busy_way``
     - ``busy_way``
   * - demand read, uncorrectable word
     - ``dorl_data``
     - ``ecc_rmw``
     - ``ecc_rmw``
   * - victim read, clean line
     - ``dorl_data``
     - ``poison_writeback``
     - ``poison_writeback``
   * - victim read, word with a 1-bit error corrected
     - ``dorl_data``
     - ``ecc_dirty_victim``
     - ``ecc_dirty_victim``
   * - victim read, word with a 2-bit error corrected
     - ``dorl_data``
     - ``ecc_dirty_victim``
     - ``ecc_dirty_victim``
   * - victim read, uncorrectable word
     - ``dorl_data``
     - ``ecc_dirty_victim``
     - ``ecc_dirty_victim``
   * - scrub read, clean line
     - ``dorl_data``
     - ``reset_sweep``
     - ``reset_sweep``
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
     - ``tag_ue_hit``
     - ``notice_stall``
   * - read-modify-write, word with a 1-bit error corrected
     - ``dorl_data``
     - ``correction_1bit``
     - ``correction_1bit``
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
     - ``marker_write_hit``
     - ``marker_write_hit``
   * - maintenance by set and way, clean-invalidate
     - ``dorl_cfg``
     - ``setway_clean``
     - ``setway_clean``
   * - maintenance by set and way, invalidate
     - ``dorl_cfg``
     - ``lost_entry_setway``
     - ``lost_entry_setway``
   * - maintenance by address range, clean
     - ``dorl_cfg``
     - ``range_marker``
     - ``range_marker``
   * - maintenance by address range, clean-invalidate
     - ``dorl_cfg``
     - ``range_marker``
     - ``range_marker``
   * - maintenance by address range, invalidate
     - ``dorl_cfg``
     - ``range_marker``
     - ``range_marker``
   * - maintenance by partition, clean
     - ``dorl_cfg``
     - ``maint_second_cmd``
     - ``maint_second_cmd``
   * - maintenance by partition, clean-invalidate
     - ``dorl_cfg``
     - ``maint_first_access``
     - ``partition_flush_stash``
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
     - ``merge``
     - ``partition_flush_stash``
   * - line response held by the ring ingress (``rsp_ready_i`` low)
     - ``dorl_core``
     - ``random``
     - not in this build
   * - ``mem_awready_i`` low under AWVALID
     - ``dorl_core``
     - ``random``
     - ``random``
   * - ``mem_wready_i`` low under WVALID
     - ``dorl_core``
     - ``random``
     - ``random``
   * - ``mem_arready_i`` low under ARVALID
     - ``dorl_core``
     - ``random``
     - ``random``
   * - ``notice_ready_i`` low under a notice
     - ``dorl_core``
     - ``notice_stall``
     - ``notice_stall``
   * - APB wait state
     - ``dorl_core``
     - ``tag_ue_hit``
     - ``notice_stall``
   * - APB error response
     - ``dorl_core``
     - ``maint_first_access``
     - ``partition_flush_stash``
   * - fill beat SLVERR
     - ``dorl_core``
     - ``fill_error``
     - ``fill_error``
   * - fill beat DECERR
     - ``dorl_core``
     - ``fill_error``
     - ``fill_error``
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
     - ``random``
     - ``random``
   * - reset while requests are in flight
     - ``dorl_core``
     - ``reset_mid``
     - ``reset_mid``
   * - stash dropped
     - ``dorl_trk``
     - ``stash``
     - ``stash``

The first case is the shortest case of that build that hits the point. A cover point is counted per build, and a point of one build only is not instantiated in the other.

Known issues
------------

Every cover point is hit by a case of each build that has it, and ``dv/cover/known_issues.txt`` lists none.

The run above was made with an earlier revision of the checkers, in which the partition-flush race was a single point that no case hit and the memory response ready signals had points that cannot be hit, and the held line response was also collected on the axi build, whose ingress never holds one. The present points were run on ``partition_flush_stash`` of both builds, where both flush points are hit, and on every ring case. The set-and-way clean, maintenance write error, DECERR and 2-bit read-modify-write points were hit on the present RTL by the cases named for them in the table. Those cases were run on both builds, and ``dv/cover/report.py`` was run over their data alone. Two of them fail on the present RTL (``marker_write_hit`` on both builds and ``fill_decerr`` on the axi build). They are listed in ``dv/tests/known_issues.txt``, and ``dv/tests/failures.md`` describes the failures.

Continuous integration
----------------------

``.ci/run`` installs its packages, checks that the simulation, synthesis and proof tools are present and then runs one pool of items with as many at a time as ``nproc`` gives cores: each build, lint, elaboration, proof task, unit testbench size, top-level case and mutant row is one item, and a case or a mutant row starts once the build it needs has passed. The verdicts are collected when the pool is empty, and coverage runs last on the data of the same builds. Nothing is kept under ``HOME``, which may be empty (ccache and numba keep their files under ``build``). Each item writes ``build/ci/ITEM.log`` and its exit code, wall time and CPU time. The items, their order, the time limits and the measured times are given in the README (Continuous integration). The proof tasks are listed by ``dv/formal/run.sh --list``, and the run fails when that script is missing or lists nothing.
