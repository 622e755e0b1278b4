Implementation
==============

The ring build is synthesized with Yosys and laid out with the stock OpenROAD flow scripts on the ASAP7 PDK at 575 MHz (1739 ps) on the single clock ``clk_i``. Every RAM of more than 4096 bits is mapped to the platform's fakeram and fakeregfile macros, and smaller memories stay in flops. The full size (eight slices) is synthesized and timed, and the pnr size (one slice of 512 sets and 8 ways with the shared units, ``DORL_PNR``) goes through the whole flow. All scripts run from the repository root and write only below ``build/``.

.. list-table:: Make targets
   :header-rows: 1

   * - target
     - script
     - output
     - what it does
   * - ``make synth``
     - ``syn/synth.sh full``
     - ``build/syn/full/``
     - Yosys synthesis of the full-size ring build with the hierarchy kept, cells per unit, and OpenSTA timing of the netlist at the WC corner
   * - ``make pnr``
     - ``syn/pnr.sh``
     - ``build/pnr/``
     - OpenROAD flow on the pnr size from ``syn/config.mk`` and ``syn/dorl.sdc``, then ``make gl_check``, then the sign-off checks of ``syn/signoff.tcl``
   * - ``make gl_check``
     - ``syn/gl_check.sh``
     - ``build/pnr/gl/``
     - RAM mapping check and the gate-level reset check of the flow's synthesized netlist in Icarus

``syn/synth.sh pnr`` synthesizes the pnr size the same way into ``build/syn/pnr/``, and ``syn/pnr.sh`` given flow targets (``synth``, ``floorplan``, ``place`` and so on) runs only those. The flow is found through ``FLOW_HOME`` (default ``/opt/orfs/flow``) and uses ``NUM_CORES`` threads (default 4).

RAM macros
----------

The macro mapping sits inside ``dorl_ram_sp`` and ``dorl_ram_1r1w`` and is compiled only when ``DORL_MACROS`` is defined. Simulation builds never define it and keep the behavioural model with its fault hook. The ports do not change. Each wrapper chooses one macro from its depth and tiles it by rows of address and columns of bits, with the unused columns of the last tile left unconnected.

.. list-table:: Macro choice
   :header-rows: 1

   * - wrapper
     - depth
     - macro
   * - ``dorl_ram_sp``
     - above 1024
     - ``fakeram7_2048x39``
   * - ``dorl_ram_sp``
     - 65 to 1024
     - ``fakeram7_256x256``
   * - ``dorl_ram_sp``
     - up to 64
     - ``fakeram7_64x256``
   * - ``dorl_ram_1r1w``
     - above 64
     - ``fakeregfile_128x64``
   * - ``dorl_ram_1r1w``
     - 33 to 64
     - ``fakeregfile_64x64``
   * - ``dorl_ram_1r1w``
     - up to 32
     - ``fakeregfile_32x46``

The fakeram macros are single-port and return read data one cycle after the request. ``dorl_ram_sp`` therefore presents the request to the macro in the request cycle and keeps its own output register, which is loaded in the second cycle exactly as in the behavioural model. A fakeregfile has separate read and write ports with a bit write mask. ``dorl_ram_1r1w`` relies on the register file to keep its read data while ``ren_in`` is low and to return the old contents when a row is read and written at the same edge, as the behavioural model does. The Liberty views carry no function, so these two properties are assumptions about the macro. A narrow array deeper than 128 entries packs two or four entries into one macro word and writes its own lane through the mask, so the 512 x 16 RRIP array of the pnr size takes one macro.

.. list-table:: Macros per build
   :header-rows: 1

   * - array (wrapper)
     - pnr size
     - full size
   * - data bank (``dorl_ram_sp``)
     - 2048 x 275, 8 macros each, 32 in all
     - 8192 x 275, 32 macros each, 1024 in all
   * - tag bank (``dorl_ram_sp``)
     - 256 x 408, 2 macros each, 4 in all
     - 512 x 752, 6 macros each, 96 in all
   * - RRIP (``dorl_ram_1r1w``)
     - 512 x 16, 1 macro
     - 1024 x 32, 4 macros per slice, 32 in all
   * - tracker line buffer (``dorl_ram_1r1w``)
     - 6 arrays of 48 x 307 or 48 x 275, 30 macros
     - 240 macros
   * - victim buffer (``dorl_ram_1r1w``)
     - 2 arrays of 32 x 307, 14 macros
     - 112 macros
   * - response queue (``dorl_ram_1r1w``)
     - 4 arrays of 8 x 569, 52 macros
     - 4 arrays of 8 x 571 per slice, 416 macros
   * - ring request FIFO (``dorl_ram_1r1w``)
     - 4 arrays of 8 x 656, 60 macros
     - 60 macros
   * - total
     - 193
     - 1980

``syn/ram_macros.list`` names the macros, and ``syn/config.mk`` and ``syn/synth.sh`` take their LEF and Liberty files from the platform. ``syn/fakeram_models.v`` holds simulation models of these macros that follow the Liberty pins, because the platform's own fakeregfile models have the single-port pins.

Constraints
-----------

``syn/dorl.sdc`` is the only constraint file and is used by both targets.

.. list-table:: Constraints
   :header-rows: 1

   * - item
     - value
   * - clock ``clk`` on ``clk_i``
     - period 1739 ps
   * - input delay on every input but ``clk_i``
     - maximum 434.75 ps, minimum 86.95 ps
   * - output delay on every output
     - maximum 434.75 ps, minimum -50 ps
   * - input driver
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 3.9 fF

There is one timing exception. ``rst_ni`` is a false path because it is asserted asynchronously and released through ``dorl_rst_sync``, so the port has no timing relation to ``clk_i``. The synchronized reset drives the asynchronous reset pins of every control flop as one net, which is buffered only when the flow resizes the placed design. The floorplan and global placement stages therefore time data pins only (``syn/pre_place.tcl``, run through the flow's ``PRE_FLOORPLAN_TCL`` and ``PRE_GLOBAL_PLACE_TCL`` hooks), and the timing of ``make synth`` does the same. Recovery and removal are checked from the resize stage on and at sign-off.

Synthesis
---------

``syn/synth.sh`` reads ``rtl/ring.f`` with the Yosys slang front end (``-DSYNTHESIS -DDORL_MACROS``, ``--keep-hierarchy``, assertions ignored) and maps to the ASAP7 RVT cells at the SS corner with the flow's dont-use list. Flops are mapped with ``dfflibmap`` and logic with ``abc`` at a delay target of 1739 ps. Before mapping, the script fails if any memory above 4096 bits with a write port is left for flops. The netlist is timed by OpenSTA with the SS libraries and ``syn/dorl.sdc``, without wire parasitics and with the clock ideal.

.. list-table:: Reports of ``make synth``
   :header-rows: 1

   * - file
     - content
   * - ``units.txt``
     - cells, macros and area per unit and per submodule
   * - ``stat.txt``
     - the Yosys hierarchical statistics
   * - ``timing.txt``
     - the ten worst setup paths, WNS and TNS
   * - ``paths.txt``
     - the same ten paths stage by stage
   * - ``unit_slack.txt``
     - worst setup slack and failing endpoints per unit

Layout
------

``syn/config.mk`` runs the ring build at the pnr size through the flow. The flow's slang front end is given the files of ``rtl/ring.f``, the include directory ``rtl/lib`` and the defines ``DORL_PNR`` and ``DORL_MACROS``, with ``SYNTH_ARGS = -noabc`` so that the only technology mapping is the flow's own ABC pass. ``SYNTH_MEMORY_MAX_BITS`` is raised from 4096 to 4608 because the GF(2^9) inverse table of ``dorl_ecc_cor`` is a 512 x 9 constant ROM that becomes logic. Every RAM is a macro, so the limit admits nothing else.

.. list-table:: Flow settings
   :header-rows: 1

   * - setting
     - value
   * - corners
     - WC (SS, 0.63 V, 100 C) for synthesis and repair, WC and BC (FF, 0.77 V, 25 C) for analysis, with the single fakeram Liberty view in both
   * - floorplan
     - 40 % core utilization, aspect ratio 1, macros placed by the flow with a 2 um halo
   * - placement density
     - 0.55
   * - adder mapping
     - none (``ADDER_MAP_FILE`` empty)
   * - GDS
     - the fakeram and fakeregfile macros have no layout (``GDS_ALLOW_EMPTY``)

After the flow's ``finish`` stage, ``make pnr`` runs ``make gl_check`` and then ``syn/signoff.tcl`` on the final database. The sign-off script fails if any net with two or more pins has no routed wire, if the router's DRC report lists a violation, or if the worst setup or hold slack at WC or BC is negative, using the flow's extracted parasitics where they exist. Its log is ``build/pnr/logs/asap7/dorl_ring_pnr/base/signoff.log``.

Gate-level check
----------------

``syn/gl_check.sh`` first compares each wrapper size used by the design, with and without ``DORL_MACROS``, over 20,000 cycles of random requests in Icarus. The two read-data traces must be identical cycle by cycle. It then simulates the flow's synthesized netlist of the pnr size (``1_2_yosys.v``) with the ASAP7 RVT cell models and the macro models. Every flop and macro starts unknown, reset is asserted for 8 cycles with the inputs idle, and the testbench ``syn/dorl_gl_tb.sv`` checks for 1200 cycles after the release that every control output is known (``ring_req_crd_o``, ``ring_rsp_valid_o``, the AXI valid and ready outputs, ``apb_pready_o``, ``apb_pslverr_o``, ``notice_valid_o`` and the three interrupts) and that each ring port returns exactly ``RingFifoDepth`` credits after initialization.

Results
-------

Synthesis of the pnr size (``make synth-pnr``) gave 447,398 cells and 193 macros, against the 60,000 cells the pnr configuration was planned at. The largest units are ``dorl_trk`` (161,738 cells), the ring ingress (76,648), ``dorl_data`` (67,946) and ``dorl_tagpipe`` (48,464). OpenSTA on that netlist at the slow corner, without wire parasitics, gives a worst setup slack of -3101 ps in ``dorl_trk`` (from a tracker state flop into the pending-grant counters of the retry unit), -2336 ps in ``dorl_lbuf`` and -145 ps in ``dorl_ras``, and no failing path in the other units. These are RTL faults to fix, not constraints to relax.

The full-size synthesis (``make synth``) was started but had not finished when this was written, and the layout (``make pnr``) had reached floorplanning with no routed result. The gate-level check (``make gl_check``) has not been run on a completed flow netlist.
