Layout
======

Synthesis and layout use the stock OpenROAD flow on ASAP7 at 400 MHz, with the flow configuration in ``syn/config.mk`` and the constraints in ``syn/constraints.sdc``: a 2,500 ps clock, separate minimum and maximum delays on every port, and the slow (WC) and fast (BC) corners. None of these runs is part of CI.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - target
     - what it does
   * - ``make synth``, ``make synth-client``, ``make synth-enterprise``
     - synthesis of a whole build, in parts (below). A part is made again only when one of its sources changed. About five hours from nothing
   * - ``make synth-sdec``
     - synthesis of one soft decoder core, about two hours
   * - ``make synth-unit-<module>``
     - synthesis of any other unit alone, for example ``make synth-unit-grl_comb``
   * - ``make pnr``, ``make pnr PNR_UNIT=<module>``
     - layout of every unit, or of the units named, each in ``build/pnr/<module>``, then the checks of ``make pnr-report`` without writing the README. ``PNR_RESUME=1`` goes on from the last finished stage of a stopped run
   * - ``make pnr-report PNR_UNIT=...``
     - reads the runs' reports into the unit layout table of the README (``scripts/pnr_report.py``), replacing the rows of the units named and keeping the others, and fails on a missing report, an unparsed line, negative slack, an unrouted net or a router violation
   * - ``make pnr-synth PNR_UNIT=...``
     - the flow's synthesis alone at each unit's layout setting, in ``build/pnr-synth/<module>``, with the cell count
   * - ``make pnr-test PNR_UNIT=...``
     - the unit's own test at its layout sizes, on a copy of the repository
   * - ``make gl-reset [PNR_UNIT=...]``
     - each unit's netlist in Icarus Verilog with the platform's cell models (the routed one where the unit was laid out in the checkout, otherwise the flow's full-size synthesis, and the soft core's 64-lane synthesis), every flop and macro unknown at the start and every input held at zero. It fails if a control output is unknown in reset or in the 32 cycles after it, or if a control output of the top is not driven by a checked unit port (below). Without ``PNR_UNIT`` it runs the ten units and the top's reset synchronizer
   * - ``make gl-reset-planted [PNR_UNIT=...]``
     - the same on a copy of the host interface's netlist (or of the units named) with one flop's reset tied inactive, a deliberate test bug. It passes only if the reset test reports unknown control outputs
   * - ``make gl-top [GL_UNITS="grl_seq grl_chk grl_hif"] [GL_ROUTED=...]``
     - the client top-level test ``test-top-hard-soft-client`` with the units named replaced by their full-size netlists of the flow's synthesis (made by ``make synth-unit-<module>`` when missing or older than a source), in Verilator with the cell functions from the platform's Liberty files and the macro models. The units of ``GL_ROUTED`` take their routed netlist instead, which is refused unless the unit was laid out at the top's build and parameters without package sizes. The checkers bound into a replaced unit are left out
   * - ``make gl-top-planted GL_UNITS=... [GL_PLANTED=<module>] [GL_INSTANCE=<instance>]``
     - the same with one gate of one unit's netlist swapped, a deliberate test bug. It passes only if the test reports a failure
   * - ``make gl-test PNR_UNIT=... [PNR_NETLIST=...]``
     - the unit's own test at its layout sizes on its netlist (the routed one, or any netlist of the flow), in Verilator with the cell functions read from the platform's Liberty files and the macro models. It is set up for the checker, the code table, the sequencer (its two-stream half), the combiner, the hard decoder and the soft decoder core, and for the soft core's auxiliary unit (``grl_sdec_aux``), which runs in the soft core's test with the rest of the core in RTL
   * - ``make gl-test-planted PNR_UNIT=... [PNR_NETLIST=...] [GL_INSTANCE=<instance>]``
     - the same on a copy of the netlist with one gate swapped (the first of a listed type, or the instance named), a deliberate test bug. It passes only if the unit test reports a failure

Synthesis
---------

A whole build is synthesized in parts, because one soft core flattened peaks at 12.7 GB and the flattened enterprise build would not fit the machine's 23 GB. The hard decoder and one soft core are synthesized alone, the rest of the top is synthesized with the two as black boxes, and the three netlists are joined and timed as one design. Each part is optimized alone, so no logic moves across the boundaries of the two decoders. The enterprise build's second soft core is timed with the first core's netlist, which differs from its own only in the constant that selects its code-table beats.

The whole builds were synthesized before placement with ideal clocks, and their figures are given in the README's measured results. Both builds, like the soft core alone, have -2.3 ps of hold slack at the fast corner there. No hold repair has run on them, because the flow repairs hold after clock tree synthesis, which has run on units alone but not on a whole build. The worst setup paths of both builds are inside the combiner, from its beat counter into the sense queue and error flags. Every register-to-register path outside the combiner has at least +1,151.7 ps in the client build and +1,062.2 ps in the enterprise build, the paths between units included.

Every other unit was synthesized alone with the same flow and constraints (``make synth-unit-<module>``, in the client build unless ``SYNTH_BUILD`` and ``SYNTH_PARAMS`` are given). Where a change moved the worst path, the slack before the change is given as well. The four units that the 15-sense read changed were synthesized again on this release at the setting that holds it.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - unit
     - setup slack
     - worst path and earlier figures
   * - ``grl_comb``
     - +294.7 ps
     - at the enterprise setting with the 15-sense merge (``make synth-unit-grl_comb SYNTH_BUILD=enterprise SYNTH_PARAMS="-G WIDEST=1"``, 165,339 cells, 40 macros), from the beat count to the group error flag and the sense queue. +601.9 ps at the client setting before the 15-sense read, +587.0 ps before the time-out
   * - ``grl_enc``
     - +268.7 ps
     -
   * - ``grl_stats``
     - +647.8 ps
     - at two streams with the 15-sense records (``SYNTH_BUILD=enterprise SYNTH_PARAMS="-G STREAMS=2"``, 52,358 cells), from the register address to the snapshot. +686.8 ps at one stream before the 15-sense read
   * - ``grl_hif``
     - +31.1 ps
     - in the enterprise build with the 15-sense tables (``SYNTH_BUILD=enterprise``, 136,439 cells), from the encode queue's read pointer to the output ``hif_enc_job`` through the unit, every register-to-register path +996.0 ps or more. +176.6 ps in the client build before the 15-sense read, with the admission stage after the registered code table lookup, from the input ``ct_hif_active_bank`` through the admission decision to the output ``hif_ct_job_start_valid``, +216.6 ps before it
   * - ``grl_disp``
     - +29.1 ps
     - in the client build. At the enterprise setting (``SYNTH_BUILD=enterprise SYNTH_PARAMS="-G STREAMS=2 -G CORES=2"``, 127,884 cells) -81.7 ps, from the input ``sdec_disp_done`` through the done arbitration to the output ``disp_hdec_done_ready``, a path through the unit timed against the input and output budgets of a unit alone. The whole enterprise build's synthesis met the paths between units with +1,062.2 ps or more
   * - ``grl_seq``
     - +136.1 ps
     - at two streams with the 15-sense groups (``SYNTH_BUILD=enterprise SYNTH_PARAMS="-G STREAMS=2"``, 123,212 cells), from the input ``comb_seq_cutting`` to the output ``seq_hif_caught`` through the unit, every register-to-register path +1,127.1 ps or more. +218.0 ps before the 15-sense read, with the time-out, on its path from ``comb_seq_cutting`` to ``seq_hif_caught`` through the unit, whose register-to-register paths keep +1,202.2 ps, +388.5 ps before it
   * - ``grl_code_table``
     - +200.2 ps
     - with the load grant free of the write refusal and the register accesses registered before the RAMs, from the input ``hif_ct_sq_head`` to the output ``ct_hif_active_bank``, both ports with 500 ps left between them by the port budgets. +90.8 ps before, +40.6 ps before the registered record lookup
   * - ``grl_chk``
     - +935.9 ps
     -
   * - ``grl_hdec``
     - +687.0 ps
     - 229,850 cells

Synthesis builds arrays below the macro threshold as flops (``--no-implicit-memories``).

Unit layout
-----------

Layout runs one unit at a time through the whole flow, from synthesis to the finished design. The figures are read from the routed design with extracted parasitics and propagated clocks, and the slacks include the recovery and removal checks of the reset. Only the top's ``rst_n`` is a false path, because its release reaches the flops through the reset synchronizer. A unit laid out alone takes ``rst_n`` from that synchronizer, so its reset is timed like any other input. The release's layout rule is that every unit is routed with no router violation and no negative slack at either corner. A hold violation left on a RAM's write data or address corrupts the stored word, so a build must not be taped out before every unit meets the rule.

Every flop that a port feeds directly needs a hold buffer once the clock tree delays its clock (about 200 ps against the minimum input delay of 125 ps). The dispatcher has more such flops than the resizer's default limit of buffers (a fifth of the instances), so the repair after clock tree synthesis and after global routing may insert up to half the instance count (``syn/hold_repair.tcl``). The router leaves a few picoseconds of hold slack on register-to-RAM paths that the repair before it had met, so the repair leaves a margin of 20 ps (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``).

The resizer ends a hold repair after the first pass in which it backs out a buffer that cost setup slack, even with violations left, so ``syn/hold_repair.tcl`` runs the repair again while the worst hold slack improves, up to 8 times. Each repeat has its own limit of half the instance count, so the buffers in all are not capped at half. The resizer raises an error when it reaches its buffer limit, which stopped the posterior array's first run. The error is caught and the repair is run again from there, so the final slack decides. The posterior array's limit is its instance count and it is placed at 20% utilization (``syn/config.mk``), because nearly every one of its flops and macro pins is fed by a port.

A unit laid out alone launches its inputs from an ideal clock while its own flops see the whole clock tree (about 180 ps at BC at the code table's flops, 167 ps in the encoder). The hold buffers of its input-fed flops therefore also sit on the paths that run from an input straight through the unit to an output, which then end close to zero setup slack (+5.2 ps in the code table, +59.7 ps in the encoder). The code table's ``ct_client_load_ready`` is formed from ``client_ct_load_valid`` by the load arbiter in the same cycle, and ``ct_hif_active_bank`` from ``hif_ct_sq_head``. A grant picked from the previous cycle's requests would remove the first such path at the cost of one cycle of load latency, and has not been made.

Detailed routing peaks at about 4 GB for 5,000 cells, 7 to 8 GB for the encoder and 11.9 GB for the hard decoder, and the code table passed 12.2 GB within a tenth of its first pass. Two routers beside a CI run do not fit this machine's memory, and the code table's routing, which peaked at 18.5 GB in its fifth run and 17.0 GB in its eighth, needs the machine to itself.

Unit settings
~~~~~~~~~~~~~

Each unit is built at one setting, given in ``syn/config.mk``. A unit whose enterprise parameters change its logic is built at the enterprise setting. A unit past about 40,000 cells is built at a reduced size at which its test passes, set by its parameters (``GRL_LAYOUT_<module>``) or by package size constants that the flow writes into a copy of ``grl_pkg``, or of a unit's own package (``DESC_DEPTH`` of ``grl_hif_pkg``), in the run's folder (``GRL_LAYOUT_PKG_<module>``). The RTL is not changed. ``make pnr-test PNR_UNIT=<module>`` runs the unit's own test at those sizes, and a size the test does not pass is not used. Each unit's own test passes at its setting, the sequencer's at 16 tags for both stream counts.

The sizes after synthesis are those of the flow's synthesis alone (``make pnr-synth``), except where another make target is named.

.. list-table::
   :header-rows: 1
   :widths: 16 46 38

   * - unit
     - layout setting
     - cells after synthesis
   * - ``grl_stats``
     - two streams, the enterprise setting with the 15-sense records, whole
     - 52,358 (32,044 at one stream)
   * - ``grl_seq``
     - two streams, 16 tags
     - 29,173 (108,927 at 64 tags)
   * - ``grl_code_table``
     - whole
     - 35,709, 4 of them RAM macros
   * - ``grl_chk``
     - 64 lanes (``Z_MAX=64 Z_HALF=32 SHIFT_W=6``)
     - 15,444 (116,833 at 512 lanes)
   * - ``grl_hdec``
     - 64 lanes
     - 32,726 (229,850 at 512 lanes, ``make synth-unit-grl_hdec``)
   * - ``grl_sdec``
     - 64 lanes, one core
     - 104,613 (659,184 at 512 lanes, ``make synth-sdec``, and 109,044 at 32 lanes with 32 columns and one bank slice)
   * - ``grl_enc``
     - 64 lanes
     - 28,186 (236,317 at 512 lanes)
   * - ``grl_comb``
     - 64 lanes, 32-bit NAND beat (``NAND_BEAT_W=32``)
     - 20,968 (102,922 at 512 lanes)
   * - ``grl_disp``
     - two streams, two soft cores, 64 lanes, 32-bit bus (``AXI_DATA_W=32``)
     - 20,492 (127,884 at 512 lanes)
   * - ``grl_hif``
     - the enterprise build, 8 tags, 3-bit tag, 4-entry descriptor FIFO (``DESC_DEPTH=4``), 4 AXI bursts in flight, an encode queue of one entry per tag
     - 39,585 with the earlier 2-entry encode queue (98,421 at 64 tags with a 4-entry queue)

The unit tests build their codes at the package's lane count. The model keeps each test code's base matrix and takes its shifts modulo the smaller circulant size. Making the checker's and the hard decoder's tests run at 64 lanes found widths derived by hand that were wrong below 512 lanes: a syndrome weight of 0 below 1,024 bits (the shared popcount counted whole 1,024-bit blocks only), counts over groups of 128 lanes that had no group, a sign RAM with no read copy and unused lanes masked per 64-lane slice. The tests of the combiner and the encoder found two more, the combiner's ones count over a fixed 16 groups and the encoder's CRC tail slice, which is empty at 64 lanes. Each is fixed with the package's constants and leaves the logic at 512 lanes unchanged. ``grl_popcount`` pads its own input to whole 1,024-bit blocks, so its users pass their own width.

The combiner's NAND beat and the dispatcher's bus are reduced with the lanes, because each beat and each bus word holds half a column. ``grl_top`` refuses at elaboration a build whose beat or bus word is not half a column.

The soft decoder core has no package size under 40,000 cells at which its test passes. Its lane logic (kernel, row-state units, shifter) is 57,668 cells at 64 lanes and 28,454 at 32, and the rest of the core is about 23,000 cells at 32 lanes before any array built as flops (the flow's synthesis with the hierarchy kept, run by hand). At 32 lanes with 32 columns and one bank slice (``NB_MAX=32 POST_READ_COPIES=1``) its test, the hard decoder's and the checker's pass, but the edge lists of its code copies (256 x 15 bits) and its column sign arrays fall under the 4,096-bit macro limit and are built as flops. It stays at 64 lanes. The model fits each test code to smaller base-matrix limits by folding rows and removing information columns from the end (``dv/model/grl_model/sizes.py``). Trying those sizes found that the soft decoder's rotation files covered only whole groups of 16 columns, so an ``NB_MAX`` that is not a multiple of 16 left the last columns without a rotation. The last group now takes the columns left over, and the logic at 80 columns is unchanged.

The core is therefore laid out one level down, one module or a module with its own submodules a run, from the same configuration and constraints. Each module is built at the core's 64-lane setting with the parameters that the core passes to it there (``GRL_LAYOUT_<module>`` in ``syn/config.mk``), and the runs are listed in ``SDEC_PNR_UNITS`` of ``syn/pnr.mk``. The paths between the runs are timed only through the port budgets, and OpenSTA's ``check_setup`` finds no unconstrained port in any of them. The kernel slice has 3,414 ports, more than the 3,096 pin slots of its die at the common 40% utilization, so it is placed at 25% (``GRL_UTILIZATION_grl_sdec_kernel``).

.. list-table::
   :header-rows: 1
   :widths: 20 46 34

   * - run
     - modules and setting
     - cells after synthesis
   * - ``grl_sdec_aux``
     - auxiliary unit of the kernel slice (layer state, the two layer slots, message reconstruction), 64 lanes
     - 30,618
   * - ``grl_sdec_slots``
     - layer slots and phase B control with the RAM wrappers below them, 64 lanes, ``MSG_SLICES=2``
     - 22,309
   * - ``grl_sdec_kernel``
     - kernel slice, 64 lanes
     - 17,114
   * - ``grl_cshift``
     - posterior shifter, 64 lanes, ``LANE_W=8``
     - 10,945
   * - ``grl_sdec_drain``
     - drain, 64 lanes
     - 4,692
   * - ``grl_sdec_issue``
     - issue and column scoreboard, 64 lanes
     - 3,452
   * - ``grl_sdec_ram``
     - one bank's posterior array, ``WIDTH=512 DEPTH=80 SLICE_W=64 HOLD_READ=1``
     - 2,457, 8 of them RAM macros
   * - ``grl_sdec_result``
     - check and change counts with both ``grl_sdec_count``, 64 lanes
     - 1,999
   * - ``grl_sdec_copies``
     - code copies, 64 lanes, ``CORE=1``
     - 1,631, 4 of them RAM macros
   * - ``grl_sdec_banks``
     - bank control with ``grl_bank_table``, 64 lanes
     - 711

Every module under ``grl_sdec`` is in a run except the bodies of ``grl_sdec`` and ``grl_sdec_core`` themselves, each past 40,000 cells with its submodules. Outside their submodules they hold 18,077 and 9,211 cells (Yosys's statistics with the submodules as black boxes, run by hand): the rotation files, the bank array selects, the decode control and the instances of the row-state, edge-sign, message and sign RAMs, which hold 38 of the core's 50 macros and are laid out only at the posterior array's parameters.

The statistics unit has 63 counters of 32 bits, live and snapshot, fixed in the unit, so it has no reduced size at two streams. It is laid out whole at two streams, past the limit, because only that setting holds the 16-region records of 15-sense groups.

The host interface's fetch never requests more descriptors than there are free tags, so a descriptor FIFO deeper than the tag count is never filled. At a 3-bit tag every descriptor and completion field above the tag sits 3 bits lower than the interface specification gives, so the layout does not have the specified formats. Its unit test at this size runs the client build only.

The code table's record lookup is registered (``ct_hif_rec`` answers the ``hif_ct_rec_ref`` of the cycle before), and admission has a check stage after the descriptor register, which removed the path that failed the first layout run. The load grant no longer waits for the write refusal. Every access to the edge window holds the loads for its cycle, a refused write among them, which removed the path from ``hif_ct_job_start_bank`` through the refusal to ``ct_client_load_ready`` of the second run. Register accesses reach the edge-list RAMs one cycle after they are accepted, so no input port drives a RAM macro, and an edge-window read is answered one cycle later than before. The hold slack of -103.1 ps from the input ``client_ct_load_req`` to the load address register, seen before repair, is left to the flow's hold repair, because that register is already the first behind the port.

Layout runs
~~~~~~~~~~~

The figures of the finished runs are in the unit layout table of the README, written by ``make pnr-report``. Every layout run so far is listed below, each at the unit's setting above. A run stopped before detailed routing finished gives its figures after global routing, which come from the routing estimate and the flow's last hold repair. The hard decoder's run and the first run of the soft core's bank control used the bank table from before its done-order fix, which changes the next value of one flop. The bank control's second run has the fix. The encoder's second run came before its parity set and drop flops were given a reset. The hard decoder's run is the first to have used the hold margin of 20 ps.

.. list-table::
   :header-rows: 1
   :widths: 12 5 20 20 31 12

   * - unit
     - run
     - RTL and flow
     - furthest stage
     - figures
     - end
   * - ``grl_seq``
     - 1
     -
     - finished
     - in the README's table
     - clean
   * - ``grl_chk``
     - 1
     -
     - finished
     - setup +1,040.1 ps WC, hold -2.2 ps WC (input ``ct_chk_beat`` to the edge-list RAM's write data), +24.2 ps BC
     - hold missed
   * - ``grl_chk``
     - 2
     - each code-table beat registered before the RAM
     - finished (the router, killed once when the machine ran out of memory, was resumed from global routing)
     - hold -7.2 ps BC from the beat register ``beat_index_s1`` to the RAM's write address, which the router changed after the last hold repair
     - hold missed
   * - ``grl_code_table``
     - 1
     -
     - global routing
     - setup -86.8 ps on the record lookup
     - setup missed, lookup registered since
   * - ``grl_code_table``
     - 2
     - registered record lookup
     - global routing, stopped when its session ended
     - after clock tree synthesis setup +8.65 ps WC through the write refusal, hold -103.1 ps before repair
     - stopped
   * - ``grl_code_table``
     - 3
     - load grant free of the write refusal, register accesses registered before the RAMs
     - detailed routing, first pass, stopped to free memory for a CI run
     - setup +8.7 ps WC (input ``client_ct_load_valid`` to output ``ct_client_load_ready``, through the unit), hold +8.3 ps BC
     - stopped
   * - ``grl_stats``
     - 1
     -
     - detailed routing, second pass, killed when the machine ran out of memory
     - setup +368.1 ps, hold +28.9 ps
     - stopped
   * - ``grl_comb``
     - 1
     -
     - detailed routing, second pass, stopped to free memory for a CI run
     - setup +497.5 ps WC, hold +1.2 ps BC, 5,382 violations after the router's first pass
     - stopped
   * - ``grl_disp``
     - 1
     -
     - clock tree synthesis
     - the hold repair stopped at the resizer's buffer limit with 4,808 buffers and -93.1 ps left
     - hold missed
   * - ``grl_disp``
     - 2
     - hold repair up to half the instance count
     - detailed routing, first pass, stopped to free memory for a CI run
     - setup +6.2 ps WC (input ``hdec_disp_done`` to output ``disp_sdec_done_ready``, through the unit), hold -0.9 ps BC (output buffer write address register to its RAM)
     - stopped
   * - ``grl_hdec``
     - 1
     - hold margin of 20 ps
     - finished, in 2 hours 25 minutes, 11.9 GB at its peak in detailed routing
     - in the README's table
     - clean
   * - ``grl_sdec_drain``
     - 1
     -
     - finished, in 28 minutes, 3.8 GB at its peak
     - in the README's table
     - clean
   * - ``grl_enc``
     - 1
     -
     - detailed routing, first pass, killed twice when the machine ran out of memory (7.8 and 6.9 GB) and resumed from global routing
     - after global routing setup +59.7 ps WC (input ``hif_enc_job`` to output ``enc_hif_job_ready``, through the unit), hold +20.2 ps BC
     - stopped
   * - ``grl_code_table``
     - 4
     - hold repair run again while it gains
     - detailed routing, first pass, killed at 12.2 GB when the machine ran out of memory
     - after clock tree synthesis the first repair stopped at -117.7 ps (input ``hif_ct_sq_tail`` to ``flip_point_q``) and the repeated one reached +20.2 ps; after global routing setup +8.8 ps WC (input ``client_ct_load_valid`` to output ``ct_client_load_ready``, through the unit), hold +23.7 ps BC
     - stopped
   * - ``grl_enc``
     - 2
     - hold repair run again while it gains, run from nothing on the current RTL
     - finished, in 1 hour 33 minutes, 9.2 GB at its peak in detailed routing
     - in the README's table, setup +71.4 ps WC (input ``hif_enc_job`` to output ``enc_hif_job_ready``, through the unit)
     - clean
   * - ``grl_sdec_issue``
     - 1
     -
     - finished, in 16 minutes, 3.8 GB at its peak
     - 4,347 cells, setup +10.9 ps WC (input ``write_col`` to output ``post_read``, through the unit), hold +41.0 ps BC
     - clean
   * - ``grl_sdec_result``
     - 1
     -
     - finished, in 16 minutes, 1.9 GB at its peak
     - in the README's table
     - clean
   * - ``grl_sdec_copies``
     - 1
     -
     - finished, in 19 minutes, 2.7 GB at its peak
     - in the README's table, hold +18.9 ps WC (input ``ct_sdec_beat`` to an edge-list RAM's write data)
     - clean
   * - ``grl_sdec_ram``
     - 1
     -
     - clock tree synthesis, stopped by the resizer's error at its buffer limit
     - hold -165.4 ps before repair on the macros' address and data pins and the flops the ports feed, -58.5 ps after 2,601 buffers (half the instances)
     - stopped
   * - ``grl_sdec_ram``
     - 2
     - buffer limit of the instance count, repair run again after the limit's error
     - clock tree synthesis, detailed placement failed with 5,737 hold buffers beside the eight macros at 40% utilization
     - hold +20.0 ps after the repeated repair
     - stopped
   * - ``grl_sdec_ram``
     - 3
     - placed at 20% utilization
     - finished, in 45 minutes, 5.4 GB at its peak, with about 6,800 hold buffers
     - in the README's table
     - clean
   * - ``grl_sdec_banks``
     - 1
     - bank table from before its done-order fix
     - finished, in 8 minutes, 1.6 GB at its peak
     - 1,023 cells, setup +237.6 ps WC, hold +23.7 ps WC, +36.3 ps BC
     - clean
   * - ``grl_sdec_banks``
     - 2
     - bank table with its done-order fix
     - finished, in 10 minutes
     - in the README's table
     - clean
   * - ``grl_comb``
     - 2
     - hold repair run again while it gains
     - finished. Detailed routing was killed at 8.8 GB when the machine ran out of memory beside a CI run, and resumed from global routing with ``PNR_RESUME=1``. The resumed routing took 65 minutes and 8.5 GB at its peak.
     - in the README's table
     - clean
   * - ``grl_cshift``
     - 1
     -
     - finished, in 1 hour 23 minutes, 4.6 GB at its peak
     - in the README's table
     - clean
   * - ``grl_sdec_kernel``
     - 1
     - placed at 25% utilization
     - finished, in 45 minutes, 8.3 GB at its peak
     - in the README's table
     - clean
   * - ``grl_stats``
     - 2
     -
     - global placement, stopped when its session ended
     - none kept
     - stopped
   * - ``grl_sdec_slots``
     - 1
     -
     - detailed routing, stopped when the machine was shut down, its reports lost
     - none kept
     - stopped
   * - ``grl_hif``
     - 1
     -
     - detailed routing, stopped when the machine was shut down, its reports lost
     - after clock tree synthesis hold +20.0 ps after 886 hold buffers, no setup violation, 47% utilization
     - stopped
   * - ``grl_sdec_slots``
     - 2
     - run from nothing
     - finished, in 54 minutes, 7.1 GB at its peak in detailed routing
     - 19,457 cells, setup +34.0 ps WC, hold +34.4 ps BC
     - clean
   * - ``grl_hif``
     - 2
     - run from nothing
     - detailed routing, first pass, killed at 14.3 GB when the machine ran out of memory, with 80% of the pass done and 3,899 violations
     - none kept beyond run 1's figures after clock tree synthesis
     - stopped
   * - ``grl_sdec_aux``
     - 1
     -
     - global routing, killed when the machine ran out of memory beside a CI run
     - none kept
     - stopped
   * - ``grl_sdec_aux``
     - 2
     - run from nothing
     - finished, in 53 minutes, 10.9 GB at its peak in detailed routing
     - setup +39.9 ps WC, hold +50.1 ps BC, from before the rows of 79 edges
     - clean
   * - ``grl_stats``
     - 3
     - hold margin of 20 ps
     - finished. Detailed routing was stopped at its start to free memory for another router and resumed from global routing with ``PNR_RESUME=1``. The resumed routing took 40 minutes and 11.5 GB at its peak.
     - in the README's table
     - clean
   * - ``grl_disp``
     - 3
     - hold margin of 20 ps, hold repair run again while it gains
     - finished, in 37 minutes, 8.7 GB at its peak in detailed routing
     - in the README's table, setup +16.8 ps WC (input ``sdec_disp_done`` to output ``disp_sdec_done_ready``, through the unit), hold +1.1 ps BC (output buffer write data register to its RAM)
     - clean
   * - ``grl_chk``
     - 3
     - hold margin of 20 ps, hold repair run again while it gains
     - finished, in 14 minutes, 6.5 GB at its peak in detailed routing
     - in the README's table, hold +10.3 ps BC (the beat register to the edge-list RAM's write enable)
     - clean
   * - ``grl_code_table``
     - 5
     - hold margin of 20 ps, hold repair run again while it gains, run from nothing with the machine to itself
     - finished, in 47 minutes, 18.5 GB at its peak in detailed routing
     - setup +11.2 ps WC (input ``client_ct_load_valid`` to output ``ct_client_load_ready``, through the unit), from before the write stages
     - clean
   * - ``grl_hif``
     - 3
     - hold margin of 20 ps, hold repair run again while it gains, run from nothing with the machine to itself until detailed routing ended, on the release 1.0 RTL
     - finished, in 53 minutes, 15.1 GB at its peak in detailed routing (32 minutes)
     - in the README's table, setup +34.6 ps WC, hold +31.6 ps BC
     - clean
   * - ``grl_comb``
     - 2
     - the enterprise setting with the 15-sense merge (``WIDEST=1``), beside the sequencer's run
     - finished, in 65 minutes, 12.5 GB at its peak in detailed routing (44 minutes)
     - in the README's table, setup +412.7 ps WC, hold +17.3 ps BC
     - clean
   * - ``grl_seq``
     - 2
     - two streams with the 15-sense groups, beside the combiner's run
     - detailed routing, first pass, stopped at 10.6 GB when the two routers left the machine under 1.5 GB, to let the combiner's finish
     - after global routing setup +17.8 ps WC and hold +39.1 ps, 33,478 cells after synthesis
     - stopped
   * - ``grl_hif``
     - 4
     - the enterprise setting with the 15-sense registers and tables, at 35% utilization, because its 5,830 pins did not fit on the edge of the die at 40%, beside simulator builds
     - detailed routing, first optimization pass at 60%, stopped after 37 minutes to leave the machine to the CI run
     - after global routing setup +4.4 ps WC and hold +28.9 ps BC
     - stopped
   * - ``grl_seq``
     - 2, resumed
     - the same run resumed at detailed routing (``PNR_RESUME=1``), beside gate-level and simulator builds
     - finished, detailed routing in 42 minutes, 11.3 GB at its peak
     - in the README's table, 37,317 cells, setup +18.4 ps WC, hold +36.9 ps BC
     - clean
   * - ``grl_stats``
     - 4
     - two streams with the 15-sense records, whole (52,358 cells after synthesis), run from nothing beside simulator, gate-level and formal runs
     - finished, in 95 minutes, 19.7 GB at its peak in detailed routing (57 minutes, 12,778 violations after the first pass)
     - in the README's table, 67,306 cells, setup +230.9 ps WC, hold +36.3 ps BC
     - clean
   * - ``grl_hif``
     - 4, resumed
     - the same run resumed at detailed routing (``PNR_RESUME=1``), beside simulator and formal runs
     - detailed routing, first optimization pass at 20%, killed after 41 minutes by the kernel at 19.0 GB when the machine ran out of memory, with 16,249 violations after the first pass (run 2 had 3,899 at 80% of it)
     - none beyond the figures after global routing
     - stopped
   * - ``grl_sdec_issue``
     - 2
     - rows of up to 79 edges (7-bit layer positions), beside two other layout runs
     - finished, in 23 minutes, 2.0 GB at its peak in detailed routing
     - in the README's table, 3,452 cells after synthesis
     - clean
   * - ``grl_sdec_slots``
     - 3
     - rows of up to 79 edges (7-bit positions, a message FIFO of 80 words), beside two other layout runs
     - finished, in 92 minutes, 7.5 GB at its peak in detailed routing (57 minutes)
     - in the README's table, 22,309 cells after synthesis, setup +25.8 ps WC (input ``squash`` to output ``commit``, through the unit)
     - clean
   * - ``grl_sdec_aux``
     - 3
     - rows of up to 79 edges (7-bit index of min1 and layer positions), beside two other layout runs and simulator builds
     - detailed routing, first pass at 60%, killed after 30 minutes by the kernel at 9.3 GB when the machine ran out of memory
     - after global routing setup +4.9 ps WC, hold +51.3 ps BC, 30,618 cells after synthesis
     - stopped
   * - ``grl_sdec_aux``
     - 3, resumed
     - the same run resumed at detailed routing (``PNR_RESUME=1``), beside another layout run
     - detailed routing, second optimization pass at 40% with 685 violations (6,147 after the first pass), stopped after 76 minutes and 11.3 GB to leave the machine to the code table's router and the CI run
     - none beyond the figures after global routing
     - stopped
   * - ``grl_sdec_aux``
     - 4
     - as run 3, run from nothing beside the code table's run 8, held at the start of global routing until that run ended, then resumed there (``PNR_RESUME=1``) alone with 6 threads
     - finished, detailed routing in 41 minutes, 12.8 GB at its peak (8,078 violations after the first pass)
     - in the README's table, 30,618 cells after synthesis, setup +13.6 ps WC (input ``commit_slot`` to output ``commit_state``, through the unit), hold +48.4 ps BC
     - clean
   * - ``grl_code_table``
     - 6
     - the write stages and the flip rule on an emptied ring, hold margin of 20 ps, hold repair run again while it gains, beside two other layout runs
     - global routing, stopped to take the reset that the load's request and edge index keep
     - none kept
     - stopped
   * - ``grl_code_table``
     - 7
     - as run 6 with those resets, beside another layout run until detailed routing
     - detailed routing, first pass at 70% with 4,040 violations, stopped after 37 minutes at 15.3 GB to leave the machine to the CI run
     - after global routing setup +1.6 ps WC, hold +20.8 ps BC, 35,709 cells after synthesis
     - stopped
   * - ``grl_code_table``
     - 8
     - as run 7, run from nothing, beside the auxiliary unit's run until that one reached global routing, then alone
     - finished, in 129 minutes, 17.0 GB at its peak in detailed routing (95 minutes, 9,564 violations after the first pass)
     - in the README's table, 35,709 cells after synthesis, setup +5.2 ps WC (input ``client_ct_load_valid`` to output ``ct_client_load_ready``, through the unit), hold +31.6 ps BC (the RAM address select to a RAM macro)
     - clean

Gate-level runs
---------------

Gate-level simulation has run on units alone and on the client top with units replaced by their netlists. Each run below passed. The tests run without delays, so they check function and not timing. ``make gl-test`` runs in Verilator, which is two-state, so its flops start from random values rather than unknown ones, and only ``make gl-reset`` starts from X. The sequencer's netlist is built at two streams, so the one-stream half of its test is not run at gate level. The code table's checkers read internal nets that the netlist does not keep, so its test runs without them. On the auxiliary unit's planted copy the first XNOR gate (``_27428_``), which compares bit 0 of lane 0's stored index of min1 with the edge position when phase A rebuilds the old message, is swapped, and the soft core's test fails with 7,024 mismatches. The auxiliary unit has no reset input and no flop with a reset, and its outputs are data that the core qualifies with its own valids, so ``make gl-reset PNR_UNIT=grl_sdec_aux`` finds no control output to check and fails, and it is not counted as run. On a copy of each netlist of the ``make gl-test`` rows with one XNOR gate swapped for an XOR gate (``make gl-test-planted``) the unit test fails.

.. list-table::
   :header-rows: 1
   :widths: 16 28 20 36

   * - unit
     - netlist
     - make target
     - result
   * - ``grl_seq``
     - routed, run 1
     - ``make gl-reset``
     - its 5 control outputs known in every one of the 32 cycles after reset
   * - ``grl_chk``
     - routed, runs 1 and 2
     - ``make gl-reset``
     - its 3 control outputs known in every one of the 32 cycles after reset
   * - ``grl_chk``
     - routed, runs 1 and 2
     - ``make gl-test``
     - unit test passes, 35,354 and 35,412 cycles
   * - ``grl_seq``
     - the flow's synthesis
     - ``make gl-test``
     - the two-stream half of the unit test passes, 8,000 jobs in 79,364 cycles
   * - ``grl_comb``
     - the flow's synthesis
     - ``make gl-test``
     - unit test passes, 43,050 cycles
   * - ``grl_hdec``
     - the flow's synthesis, 32,278 cells
     - ``make gl-test``
     - unit test passes, 2,000 codewords in 741,199 cycles
   * - ``grl_hdec``
     - routed, run 1
     - ``make gl-reset``, ``make gl-test``
     - its 6 control outputs known in every one of the 32 cycles after reset; unit test passes, 2,000 codewords in 741,199 cycles (its planted copy was stopped for memory and has no result)
   * - ``grl_sdec_drain``
     - routed, run 1
     - ``make gl-reset``
     - its 5 control outputs known in every one of the 32 cycles after reset
   * - ``grl_enc``
     - routed, run 2, 28,508 cells
     - ``make gl-reset``
     - its 4 control outputs known in every one of the 32 cycles after reset
   * - ``grl_sdec``
     - the flow's synthesis at 64 lanes, ``CORE=1``, 104,234 cells, 50 RAM macros
     - ``make gl-test``
     - unit test passes, 1,122 codewords in 1,244,854 cycles, 1,081 codewords and 5,920 iterations compared with the model; 658 s, 3.6 GB for the Verilator build; the test log equals that of the RTL at the same size (``make pnr-test``)
   * - ``grl_code_table``
     - routed, run 8, 35,895 cells
     - ``make gl-reset``, ``make gl-test``
     - its 6 control outputs known in every one of the 32 cycles after reset; unit test passes without its checkers, 59,074 cycles, with the same accesses, refusals, beats and invalidations as on the RTL; 150 s, 1.2 GB
   * - ``grl_sdec_aux``
     - routed, run 4, 39,063 cells
     - ``make gl-test``
     - the soft core's unit test at 64 lanes passes with the netlist in place of the auxiliary unit and the rest of the core in RTL, 1,122 codewords in 1,244,854 cycles, 1,081 codewords and 5,920 iterations compared with the model, its log equal to that of the RTL; 235 s, 1.25 GB

The soft core's testbench drives the second core of the enterprise build (``CORE=1``), so its netlist is built at that value. On its planted copy (``make gl-test-planted``) the test fails with 84,003 mismatches.

``make gl-reset`` runs every unit's netlist and the top's reset synchronizer in Icarus Verilog with the platform's cell models: the routed netlist where the unit was laid out in the checkout, otherwise the flow's full-size synthesis of the client build (``make synth-unit-<module>``, made again when missing or older than the sources), and the soft core's 64-lane synthesis (``make pnr-synth``), because its full-size synthesis takes about two hours and 12.7 GB. Every flop and macro starts unknown and every input is held at zero. Reset is held for 8 cycles. The run fails if a control output (a valid, ready, error, interrupt, bank-free, tag-busy or fault flag, or the synchronized reset) is unknown in reset, sampled from before the first clock edge, or in any of the 32 cycles after it, if a port behind a control output of the top is high in reset, or if a control output of ``grl_top`` is not driven straight by a checked unit port. Other one-bit outputs are payload and are only reported. That rule was narrowed after the first run, in which the host interface left ``m_axi_wlast``, ``hif_ct_reg_write`` and ``hif_stats_reg_write`` unknown after reset, each the payload of a valid that is low. The specification's Reset section holds only ``apb_pready``, the AXI valids and readies and the NAND valid and ready low in reset.

.. list-table::
   :header-rows: 1
   :widths: 22 40 14 24

   * - unit
     - netlist
     - cells
     - control outputs checked
   * - ``grl_hif``
     - the flow's synthesis, full size
     - 94,071
     - 22
   * - ``grl_code_table``
     - the flow's synthesis, full size
     - 35,782
     - 6
   * - ``grl_seq``
     - the flow's synthesis, full size
     - 90,064
     - 7
   * - ``grl_comb``
     - the flow's synthesis, full size
     - 101,766
     - 7
   * - ``grl_disp``
     - the flow's synthesis, full size
     - 68,472
     - 16
   * - ``grl_hdec``
     - the flow's synthesis, full size
     - 229,402
     - 7
   * - ``grl_sdec``
     - the flow's synthesis at 64 lanes
     - 105,173
     - 7
   * - ``grl_chk``
     - the flow's synthesis, full size
     - 117,555
     - 3
   * - ``grl_enc``
     - the flow's synthesis, full size
     - 235,760
     - 4
   * - ``grl_stats``
     - the flow's synthesis, full size
     - 32,152
     - 2
   * - ``grl_reset_sync``
     - the flow's synthesis
     - 7
     - 1

Every run passed on this release (commit b858769, before the sequencer's sense stage change), at the client top's parameters, with a peak of 2.3 GB (the hard decoder's Icarus build). The simulations take about 3 minutes in all, and a run that must first synthesize every netlist about 54 minutes. An earlier release's run gave the same result. The ten control outputs of the top (``apb_pready``, ``apb_pslverr``, the five AXI valids and readies, ``nand_req_valid``, ``nand_data_ready`` and ``irq``) are each driven straight by a checked port of the host interface or the combiner. On a copy of the host interface's netlist with the reset of the ``apb_pready`` flop tied inactive (``make gl-reset-planted``) the run fails, and on the combiner's copy it fails on ``req_valid_q`` behind ``nand_req_valid``.

The whole client netlist has not been simulated, because ``make synth-client`` takes about five hours from nothing and its netlist would not fit a simulator build beside the layout runs. The top-level test runs instead on the full-size client top with some units replaced by their netlists (``make gl-top``). A shim takes the unit's RTL module header, so the top connects to it as to the RTL, and stops the simulation at time 0 if the top gives a parameter other than the one the netlist was built at. Only the bind statements into the modules that leave with the unit are removed.

A unit named in ``GL_ROUTED`` takes its routed netlist from ``build/pnr/<module>`` in place of the synthesis. Its layout must be in the top's build (``GRL_LAYOUT_BUILD_<module>``), without package sizes (``GRL_LAYOUT_PKG_<module>``), and at the parameters the top gives the instance (``GRL_LAYOUT_<module>``), which among the ten units holds only for the code table in the client build. A routed netlist older than the unit's sources, its build's file list or the flow setting is refused. Filler, tap and decap cells, where a netlist holds them, are not counted.

The test, ``test-top-hard-soft-client``, runs one default-code read corrected by the hard decoder and one whose default read fails and whose 3-sense soft read recovers it, then reads every statistics register, all against the model (11,573 cycles). It also runs on the RTL in CI. It has passed with every unit of the client top except the soft decoder core at gate level:

.. list-table::
   :header-rows: 1
   :widths: 30 30 14 12 14

   * - ``GL_UNITS``
     - cells
     - simulator build
     - peak memory
     - test
   * - ``grl_stats grl_code_table``
     - 32,044 and 35,259
     - 540 s
     - 1.5 GB
     - 12 s, pass
   * - ``grl_seq grl_chk grl_hif``
     - 90,064, 117,555 and 94,167
     - 2,635 s
     - 4.3 GB
     - 29 s, pass
   * - ``grl_comb grl_hdec``
     - 101,766 and 232,811
     - 1,090 s
     - 4.6 GB
     - 27 s, pass
   * - ``grl_disp``
     - 68,472
     - 232 s
     - 1.0 GB
     - 5 s, pass
   * - ``grl_enc``
     - 236,106
     - 592 s
     - 3.2 GB
     - 12 s, pass

On release 1.0 (commit b858769, before the sequencer's sense stage change) the groups ``grl_disp``, ``grl_enc`` and ``grl_stats grl_code_table`` were run again and passed, in tests of 4, 7 and 6 s, whole runs of 176, 660 and 301 s and peaks of 1.0, 3.2 and 1.7 GB, with the cell counts of the reset table above. ``make gl-top-planted`` on the checker's netlist failed as before. The other two groups were not run again, because their builds did not fit beside the layout runs in time. The build times were measured with layout runs and other builds on the machine. The test has no encode job, so the encoder's netlist runs idle and through reset only. The soft decoder core (659,184 cells, 12.7 GB when flattened) has not run at gate level in the top, and its unit test runs on its 64-lane netlist instead (above). With a gate on the checker's syndrome weight swapped (``make gl-top-planted GL_UNITS=grl_chk GL_INSTANCE=_109961_``) the test fails on both jobs' status and on a statistics register. With the first XNOR gate of the statistics unit's or the checker's netlist swapped, the default of ``make gl-top-planted``, the test still passes, because its two jobs do not reach those gates.

On release 1.1 the units that the 15-sense read changed were run again in two groups, ``grl_comb grl_seq`` (113,901 and 92,780 cells) and ``grl_hif grl_stats`` (125,169 and 31,765 cells), and both passed, with tests of 4 and 7 s, whole runs of 1,341 and 1,086 s and peaks of 3.0 and 2.0 GB. These are the client build's netlists, in which the units hold none of the 15-sense logic, so those runs do not cover it. ``make gl-reset`` passed on the same four full-size netlists, and on the combiner's routed netlist at its enterprise layout setting (``WIDEST=1``, 37,406 cells, its 7 control outputs known in reset and for 32 cycles after it).

The code table's routed netlist of run 8 (35,895 cells, 4 RAM macros) passed the test on this release with ``GL_ROUTED=grl_code_table``, in 11,629 cycles, with a simulator build of 284 s, a test of 8 s and a peak of 0.9 GB. Its planted row is ``make gl-top-planted GL_UNITS=grl_code_table GL_ROUTED=grl_code_table GL_INSTANCE=_61545_``, a deliberate test bug on a copy of the netlist. That instance drives ``ct_hif_active_bank`` through the output buffer, and swapped it inverts the bank the host interface sees, so both jobs ask for 32 beats of a page of 144, the first ends with status 4 and the combiner's ``data_only_when_outstanding`` assertion fires. The default gate of ``make gl-top-planted`` (the XNOR of bit 1 of bank 0's job count) is not reached, because the test runs only bank 1 after its first flip, and the unit test's planted copy (``make gl-test-planted PNR_UNIT=grl_code_table``) fails on it with CT_DATA writes refused. On a copy with the reset of ``pending_q`` tied inactive (``make gl-reset-planted PNR_UNIT=grl_code_table``) the reset test fails with ``ct_hif_active_bank`` unknown.

The enterprise top runs the same way with ``GL_BUILD=enterprise``, by default on ``test-top-widest-read`` (``GL_TEST`` names another test of the build). That test runs 22 start-at-soft and read jobs of 15 senses on both streams, on four page types and three codes, the shortened one among them, against the model in status, iterations, senses, weights, corrected count and decisions. Each unit's netlist is the full-size synthesis at the parameters the enterprise top gives the instance beyond ``rtl/enterprise.f``, that is ``make synth-unit-<module> SYNTH_BUILD=enterprise SYNTH_PARAMS="..."`` with the values of the table below. A unit the enterprise top gives the client parameters takes its client netlist. The soft decoder core is refused, because its two instances differ in ``CORE``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - unit
     - ``SYNTH_PARAMS``
   * - ``grl_comb``
     - ``-G WIDEST=1``
   * - ``grl_seq``, ``grl_stats``
     - ``-G STREAMS=2``
   * - ``grl_disp``
     - ``-G STREAMS=2 -G CORES=2``
   * - ``grl_hif``
     - none, its ``ENTERPRISE=1`` comes from the file list
   * - ``grl_chk``, ``grl_code_table``, ``grl_enc``, ``grl_hdec``
     - the client netlist

The flow keeps no record of the parameters a netlist was built at, so ``make synth-unit-<module>`` writes its ``SYNTH_PARAMS`` to ``parameters.txt`` beside the netlist. A netlist of the enterprise build whose record is missing or differs from the top's values is made again, because the shim's checks of port widths alone would pass a combiner built without ``WIDEST=1``.

.. list-table::
   :header-rows: 1
   :widths: 20 12 20 24 12 12

   * - ``GL_UNITS``
     - build
     - test
     - result
     - wall time
     - peak memory
   * - ``grl_comb grl_seq``
     - enterprise
     - ``test-top-widest-read``
     - pass, 165,339 and 123,212 cells
     - 3,108 s, test 17 s
     - 5.9 GB
   * - ``grl_comb``, planted
     - enterprise
     - ``test-top-widest-read``
     - fails as it must, five jobs with status 01 where the model decodes them
     - 780 s, test 14 s
     - 4.0 GB
   * - ``grl_stats grl_hif grl_comb grl_seq``
     - enterprise
     - ``make gl-reset``
     - the statistics unit, host interface and sequencer pass (52,358, 136,439 and 123,212 cells, 2, 22 and 7 control outputs), the combiner's synthesis failed, so the run fails
     - 1,525 s
     - 1.5 GB
   * - ``grl_comb``
     - enterprise
     - ``make gl-reset``
     - pass, 165,339 cells, 7 control outputs
     - 587 s
     - 1.6 GB
   * - ``grl_hif grl_stats``
     - enterprise
     - ``test-top-widest-stats``
     - pass, 136,439 and 52,358 cells
     - 522 s, test 8 s
     - 2.9 GB
   * - ``grl_stats``, planted
     - enterprise
     - ``test-top-widest-stats``
     - fails as it must, two reads of a STATS_REGION_WIDEST word nonzero where the model gives 0
     - 420 s, test 8 s
     - 2.0 GB
   * - ``grl_disp``
     - enterprise
     - ``test-top-widest-read``
     - pass, 127,884 cells
     - 968 s, test 12 s
     - 1.7 GB

The first run made both netlists again, because their sources had newer file times, so its wall time holds the two syntheses and a simulator build of 1,866 s, about 17 minutes of which the build was stopped to leave memory to a layout run. The peak is that of the Verilator build. That run's testbench also compared the 924 LLR columns of its 22 soft groups with the model at the combiners' outputs, a check that was still uncommitted in the working tree at the time. The planted row is ``make gl-top-planted GL_BUILD=enterprise GL_UNITS=grl_comb GL_INSTANCE=_295305_``, a deliberate test bug on a copy of the netlist. That instance is the AND gate that passes bit 4 of entry 7 of the page type 1, wordline group 3 LLR_WIDEST table to ``table_q[39]``, and swapped for an OR gate it turns that entry's +15 into -1 whenever that table is selected. The default gate of ``make gl-top-planted`` (the first XNOR gate, ``_146877_``, in the merge ahead of the region buffer) was not tried.

The reset row is ``make gl-reset GL_BUILD=enterprise PNR_UNIT="grl_stats grl_hif grl_comb grl_seq"``. It made all four netlists again, the host interface's and the statistics unit's because they had no parameter record, and all four because ``syn/config.mk`` was newer than them, so its wall time is mostly the four syntheses. Its Icarus builds and runs took 12 to 25 s a unit. Every control output of the three units that ran was known in reset and for 32 cycles after it, and the host interface left the same three payload outputs unknown as in the client build. The combiner's synthesis stopped in technology mapping (``ABC failed with status F``) with memory to spare, and the flow had already removed its previous netlist, so that run fails on the coverage of ``nand_req_valid`` and ``nand_data_ready``. The combiner was run again alone (``PNR_UNIT=grl_comb``), its synthesis passed with the cell count and setup slack of the earlier one, and its control outputs were known in reset and for 32 cycles after it. Between the two runs every one of the top's ten control outputs is driven by a port that passed, but no single run printed the coverage verdict.

``test-top-widest-stats`` runs a 15-sense read followed by a 7-sense read on stream 0, and a 15-sense read with a saturated first pair followed by a 3-sense read on stream 1. After each of the four jobs it reads the whole statistics window over APB against the statistics model (23,025 cycles). The planted row is ``make gl-top-planted GL_BUILD=enterprise GL_UNITS=grl_stats GL_TEST=test-top-widest-stats GL_INSTANCE=_80086_``, a deliberate test bug on a copy of the netlist. That instance is the AND gate that loads the upper eight regions of stream 1's record from the record take and the head group's sense count of 15. Of the gate types that ``make gl-top-planted`` can swap, it is the only gate that feeds those 128 flops and no other flop. Swapped for an OR gate it also loads them on the 3-sense record, and STATS_REGION_WIDEST at 0x760 reads 0x00002800 where the model gives 0.

The dispatcher's run made its netlist for the first time, so its wall time holds the synthesis and a simulator build of 573 s. That synthesis at ``-G STREAMS=2 -G CORES=2`` gives setup -81.7 ps at the slow corner on the path from the input ``sdec_disp_done`` to the output ``disp_hdec_done_ready`` through the unit, timed against the port budgets. The test runs without delays, so the path does not show in it.
