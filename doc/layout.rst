Layout
======

Both builds are laid out on ASAP7 at the layout size, with 64 KB of data memory and a 32 KB ingress ring (``DMEM_BYTES`` = 65,536 and ``RING_BYTES`` = 32,768, see the interface specification, Parameters). The layout runs under the stock OpenROAD flow scripts, at the 2,500 ps clock of ``syn/bmt_dsp.sdc``, with the slow corner (WC) for setup and both the slow and the fast corner (BC) timed for setup and hold.

Each build is laid out unit by unit, not whole. A build at the layout size is over a million cells, while the flow on this machine took 33 minutes for the 94,000 cells of the vector ALU on three shared cores, and the 253,000 cells of the CRC unit needed over 20 minutes to reach global placement. At that rate a whole build would need many hours and more memory than the machine's 24 GB, which several users share.

Units
-----

The units are the first-level instances of ``bmt_core`` and the first-level instances of each top beside the core, listed in ``syn/pnr/units.txt`` with the parameters that the core passes to them. A unit of the core that does not depend on the build is laid out once (build ``core``). The host port differs between the builds (``LOOKASIDE``) and is laid out for each. The reset synchronizer ``bmt_rst_sync`` of the tops is left out: its two flops give a core too narrow for the power grid.

What the unit layouts do not cover:

* the logic of ``bmt_core`` and of the tops between the units, and the wires between the units;
* the port budget of each unit, which is the one of the tops: every input arrives 750 ps after the clock and every output must leave 750 ps before it, although inside the core many of these ports meet flops;
* reset recovery and removal, because ``rst_n`` of every unit is a false path, as at the top.

Running the layout
------------------

``make pnr`` runs every row of ``syn/pnr/units.txt`` in turn and then lists the results (``make pnr-summary`` lists them again). ``make pnr-BUILD-UNIT`` runs one row, for example ``make pnr-core-valu``. Each run works in ``build/pnr/BUILD-UNIT`` and takes these steps:

#. Synthesis of the unit alone at the slow corner, with the settings of the whole-build synthesis.
#. Floorplan, placement, clock tree, routing and finishing by the flow, from the netlist of step 1, with ``syn/pnr/config.mk`` and ``syn/bmt_dsp.sdc``. ``NUM_CORES`` sets the threads (3 by default).
#. The sign-off check, ``syn/pnr/check.py``, on the reports that the finishing hook ``syn/pnr/signoff.tcl`` writes.
#. An equivalence proof of the routed netlist against the RTL of the unit.

``PNR_STEPS`` leaves steps out, for example ``PNR_STEPS="check eq"`` checks and proves a finished layout again. The synthesis, layout and equivalence commands are in ``tools/`` (see its README).

Sign-off check
--------------

The hook reports, for each corner, the worst endpoint and every failing endpoint of setup and of hold, counts the signal nets with two or more pins that have no wire, counts cells, macros and area (without fill, decap and tap cells), and runs the router's rule check on the final layout. ``check.py`` fails the unit on any of these:

* a missing report, a missing line of the summary, or a corner whose report names no endpoint;
* a negative setup or hold slack at either corner;
* an unrouted net;
* a rule violation.

It prints one line per unit with the figures of the table below.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORNERS``, ``CORNER``
     - ``WC BC``, ``WC``
     - slow corner for the build, both corners timed
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeram_512x8`` and the three ``fakeregfile`` shapes
     - the RAM macros behind the wrappers; the same library serves both corners
   * - ``MACRO_PLACE_HALO``
     - 2 2
     - room for the pins of the macros
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no layout in the PDK
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY_LB_ADDON``
     - 45, 0.20
     - room for the repairs and the router
   * - ``IO_PLACER_H``, ``IO_PLACER_V``, ``PLACE_PINS_ARGS``
     - M4 M6, M5 M7, every track
     - the units have more pins than one layer pair holds at their size
   * - ``TNS_END_PERCENT``, ``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``
     - 100, 20, 20
     - every failing endpoint is repaired, with room for the change from estimated to extracted wires
   * - ``POST_CTS_TCL``
     - ``syn/pnr/hold.tcl``
     - hold repair after the clock tree with a buffer limit of 60 % of the cells
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/pnr/signoff.tcl``
     - the reports of the sign-off check

Results
-------

The table gives the last run of each unit that ``make pnr-BUILD-UNIT`` finished, as ``check.py`` printed it. Minutes are those of synthesis and layout, on two or three cores of a machine that other jobs loaded to about four times its core count. A unit that is not in the table has not finished a run: ``core-ldm``, ``core-vrf``, ``core-lsu``, ``core-ccu``, ``inline-pkt`` and ``lookaside-job``. The runs of ``core-order``, ``core-pipe`` and ``core-dma`` were made on their RTL before the DMA age, the pipelined table-write span and the split of the issue stage, and are left out until they are run again. The run of ``lookaside-arb`` (5,356 cells, every check passed and its equivalence proved) was made before the arbiter learned of the core reset, and is left out for the same reason. The run of ``core-pipe`` on that earlier RTL missed setup by 12.26 ps at the slow corner (scalar register file writes from the ports ``lsu_pipe_sreg_wr`` and ``host_pipe_dbg``) and hold by 3.12 ps at the fast corner (``u_loop_ctrl.commit_state_q`` to ``arch_q``), and two further runs stopped in the power grid step because the macro placer put an instruction memory macro 0.5 um from the core edge. The units in the table differ from the RTL of this release only in formatting and in the name of the common FIFO.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Setup WNS/TNS WC (ps)
     - Setup WNS/TNS BC (ps)
     - Hold WNS/TNS WC (ps)
     - Hold WNS/TNS BC (ps)
     - DRC
     - Minutes
     - Equivalence
     - Result
   * - ``core-age_guard``
     - 312
     - 0
     - 33
     - 1035.86 / 0.00
     - 1387.71 / 0.00
     - 78.89 / 0.00
     - 36.92 / 0.00
     - 0
     - 5
     - proved
     - pass
   * - ``inline-host``
     - 19,154
     - 0
     - 2,208
     - 676.93 / 0.00
     - 821.51 / 0.00
     - 85.68 / 0.00
     - 17.32 / 0.00
     - 0
     - 12
     - proved
     - pass
   * - ``lookaside-host``
     - 20,074
     - 0
     - 2,279
     - 475.98 / 0.00
     - 726.41 / 0.00
     - 93.32 / 0.00
     - 19.04 / 0.00
     - 0
     - 13
     - proved
     - pass
   * - ``core-valu``
     - 93,910
     - 0
     - 10,904
     - 269.65 / 0.00
     - 1000.38 / 0.00
     - 69.09 / 0.00
     - 5.53 / 0.00
     - 0
     - 33
     - proved
     - pass

The run of ``core-valu`` was made with an earlier config that repaired to a margin of 0 ps and had no hold step after the clock tree, and has not been run again with the present one. The first run of ``core-pipe`` was made with that config too.

Misses
------

``core-pipe`` missed in its first run by 12.26 ps of setup at the slow corner on 12 endpoints, and by 3.12 ps of hold at the fast corner on 13 endpoints. The three worst setup paths start at the unit's inputs, so they carry the whole input budget:

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Corner
   * - ``lsu_pipe_sreg_wr[14]`` (input)
     - ``u_scalar.regs_q[27][14]``
     - -12.26 setup
     - WC
   * - ``host_pipe_dbg[71]`` (input)
     - ``u_scalar.regs_q[6][4]``
     - -10.54 setup
     - WC
   * - ``lsu_pipe_sreg_wr[14]`` (input)
     - ``u_scalar.regs_q[24][14]``
     - -8.43 setup
     - WC
   * - ``u_loop_ctrl.commit_state_q[0]``
     - ``u_loop_ctrl.arch_q[0]``
     - -3.12 hold
     - BC

The other nine setup endpoints are bits of the divergence stack ``u_lane_ctrl.stack_q`` (-3.17 to -0.17 ps). Two further runs with the present config stopped in the power grid step, because the macro placer put the instruction memory macro ``u_fetch.u_imem.g_macros.g_row[7].g_column[1].u_macro`` within 0.5 um of the core edge, where its supply pins meet no strap. The first run is therefore the best figure of the unit.

The first runs of ``inline-host`` and ``lookaside-host`` missed hold at both corners (worst -54.63 ps and -42.02 ps at WC) on over 1,000 input and register endpoints, because the flow's hold repair stopped at its buffer limit. The hold step after the clock tree (``syn/pnr/hold.tcl``) was added for this, and the runs in the table are those with it.
