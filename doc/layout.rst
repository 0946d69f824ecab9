Layout
======

Both builds are laid out on ASAP7 at the layout size, with 64 KB of data memory and a 32 KB ingress ring (``DMEM_BYTES`` = 65,536 and ``RING_BYTES`` = 32,768, see the interface specification, Parameters). The layout runs under the stock OpenROAD flow scripts, at the 2,500 ps clock of ``syn/bmt_dsp.sdc``, with the slow corner (WC) for setup and both the slow and the fast corner (BC) timed for setup and hold.

Each build is laid out unit by unit, not whole. A build at the layout size is over a million cells. On two cores of this machine, shared with other jobs, the flow took 6 minutes for the 82,796 cells of the vector ALU and 13 minutes for the 189,100 cells of the vector register file, and the data memory's 128 macros and wide window took 30 minutes on four cores to reach global routing, so the time grows faster than the cell count. A whole build would need hours and more memory than the machine's 24 GB, which several users share.

Units
-----

The units are the first-level instances of ``bmt_core`` and the first-level instances of each top beside the core, listed in ``syn/pnr/units.txt`` with the parameters that the core passes to them. A unit of the core that does not depend on the build is laid out once (build ``core``). The host port differs between the builds (``LOOKASIDE``) and is laid out for each. The reset synchronizer ``bmt_rst_sync`` of the tops is left out: its two flops give a core too narrow for the power grid.

What the unit layouts do not cover:

* the logic of ``bmt_core`` and of the tops between the units, and the wires between the units;
* the port budget of each unit, which is the one of the tops: every input arrives between 50 ps and 750 ps after the clock and every output must leave 750 ps before it and hold for 50 ps after it, although inside the core many of these ports meet flops;
* reset recovery and removal, because ``rst_n`` of every unit is a false path, as at the top.

Running the layout
------------------

``make pnr`` runs every row of ``syn/pnr/units.txt`` in turn and then lists the results (``make pnr-summary`` lists them again). ``make pnr-BUILD-UNIT`` runs one row, for example ``make pnr-core-valu``. Each run works in ``build/pnr/BUILD-UNIT`` and takes these steps:

#. Synthesis of the unit alone at the slow corner, with the settings of the whole-build synthesis, except that a RAM macro whose read data no logic uses is kept, so that the proof of step 4 finds it in both netlists.
#. Floorplan, placement, clock tree, routing and finishing by the flow, from the netlist of step 1, with ``syn/pnr/config.mk`` and ``syn/bmt_dsp.sdc``. ``NUM_CORES`` sets the threads (3 by default).
#. The sign-off check, ``syn/pnr/check.py``, on the reports that the finishing hook ``syn/pnr/signoff.tcl`` writes.
#. An equivalence proof of the routed netlist against the RTL of the unit.

``PNR_STEPS`` leaves steps out, for example ``PNR_STEPS="check eq"`` checks and proves a finished layout again, and ``PNR_STEPS=synth`` followed by ``PNR_STEPS="layout check eq"`` synthesizes a unit ahead of its layout. A run that leaves the proof out gives it as not run and fails. The synthesis, layout and equivalence commands are in ``tools/`` (see its README).

Port timing
-----------

The port delays of ``syn/bmt_dsp.sdc`` count from the clock's arrival at one register of the block (``-reference_pin``, the first clock pin of ``all_registers``), because the registers on the other side of each port hang from the same clock tree as the block's own. Until the clock tree is built the clock is ideal, and the delays count from the clock edge. From the clock tree step on, they count from the tree's arrival at that register, at each corner on its own, so an input is launched and a register captures on trees of the same corner. Synthesis reads the reference pin as the clock ``clk`` itself.

Before this, every input arrived 50 ps after the ideal clock edge while the trees of the large units reach their registers 150 ps to 570 ps later (fast and slow corner), and the hold repairs padded every input path by the depth of the tree (see Misses). A virtual clock that took the tree's arrival as its latency was tried too. It has one latency for both corners, so a path from an input straight to an output was charged the difference between the slow corner's latest arrival and the fast corner's soonest one, and ``core-vrf`` missed setup by 31.47 ps at the slow corner on such paths of its debug read port.

Sign-off check
--------------

The hook reports, for each corner, the worst endpoint and every failing endpoint of setup and of hold, counts the signal nets with two or more pins that have no wire, counts cells, macros and area (without fill, decap and tap cells), and runs the router's rule check on the final layout. ``check.py`` fails the unit on any of these:

* a missing report, a missing line of the summary, or a corner whose report names no endpoint;
* a negative setup or hold slack at either corner;
* an unrouted net;
* a rule violation.

It prints one line per unit with the figures of the table below. The hook also writes the worst setup path through the read data pins of the RAM macros at each corner (``6_signoff_ram_data_WC.rpt``, ``6_signoff_ram_data_BC.rpt``), which the check does not read.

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
     - 2 2 (4 4 for ``bmt_ldm``)
     - room for the pins of the macros; the data memory's 128 macro columns need twice the tracks between them
   * - ``MACRO_PLACEMENT_TCL``
     - ``syn/pnr/macro_place.tcl`` (``syn/pnr/ldm_macro_place.tcl`` for ``bmt_ldm``)
     - fences the macro placer at the halo inside the core edge, because the placer pushes macros onto the edge and the power grid step once failed to strap such a macro. The data memory's macros are placed by the script instead: the four byte columns of each sub-bank side by side, eight sub-banks along each edge of the die, 12 um inside the core, with the window and the issue selects in the middle, and the columns of the left edge mirrored so that every macro's pins face the middle. Each issue register then has a short wire to its own columns, and no sub-bank's columns are split across the die
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no layout in the PDK
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY_LB_ADDON``
     - 45 (30 for ``bmt_ldm``), 0.20
     - room for the repairs and the router; at 45 % the global routes of the data memory could not cross the middle of its die (33,204 nets against 29,912 tracks)
   * - ``IO_PLACER_H``, ``IO_PLACER_V``, ``PLACE_PINS_ARGS``
     - M4 M6, M5 M7, every track
     - the units have more pins than one layer pair holds at their size
   * - ``TNS_END_PERCENT``, ``SETUP_SLACK_MARGIN``, ``HOLD_SLACK_MARGIN``
     - 100, 20, 20
     - every failing endpoint is repaired, with room for the change from estimated to extracted wires
   * - ``POST_CTS_TCL``
     - ``syn/pnr/hold.tcl``
     - hold repair after the clock tree with a buffer limit of 60 % of the cells
   * - ``POST_GLOBAL_ROUTE_TCL``
     - ``syn/pnr/grt_report.tcl``
     - the worst endpoints of each corner and the worst path from the RAM read data after the repairs of global routing, to set beside the sign-off figures
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/pnr/signoff.tcl``
     - the reports of the sign-off check

Results
-------

The table gives the run of each unit by ``make pnr-BUILD-UNIT`` on the RTL and constraints of this release, as ``check.py`` printed it, with the result of its proof. Minutes are those of synthesis and layout on a machine that other jobs shared, among them a run of ``.ci/run`` on two cores, and each proof took up to three minutes more. The earlier runs of ``core-ldm`` ran with ``NUM_CORES=4``, the units laid out again on this release's RTL (``lookaside-arb``, both hosts, ``core-dma``, ``inline-pkt`` and ``lookaside-job``) one after another with ``NUM_CORES=3``, and the units whose RTL did not change keep the rows of their runs on the previous release, ``lookaside-job`` then with ``NUM_CORES=4`` and the others with ``NUM_CORES=2``. ``core-pipe`` was laid out again on the RTL of the guard command, and ``core-ccu`` on its RTL without the guard twins of this release, each with ``NUM_CORES=2`` beside other jobs. The two runs of ``core-ldm`` on its access pipeline ran with ``NUM_CORES=4`` (see Misses). No reference of a proof holds an unknown value, so every proof ran with the reference's values as they are (``golden_x: free``).

Every unit but ``core-ldm`` passes. The row of ``core-ldm`` is its first run with the access pipeline, on the RTL before the window's slots loaded their payload from flops (see Misses), so it is not a run of this release's RTL. The thinnest setup margin at the slow corner is the 101.39 ps of ``core-vrf``. The thinnest hold margin at the fast corner is the 12.42 ps of ``core-ccu``, above zero but below the 20 ps that the repairs aim for.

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
   * - ``lookaside-arb``
     - 4,834
     - 0
     - 499
     - 681.71 / 0.00
     - 815.84 / 0.00
     - 42.96 / 0.00
     - 19.62 / 0.00
     - 0
     - 1
     - proved
     - pass
   * - ``core-age_guard``
     - 312
     - 0
     - 33
     - 1035.77 / 0.00
     - 1387.61 / 0.00
     - 78.96 / 0.00
     - 37.01 / 0.00
     - 0
     - 1
     - proved
     - pass
   * - ``core-order``
     - 2,667
     - 0
     - 316
     - 155.64 / 0.00
     - 953.38 / 0.00
     - 46.69 / 0.00
     - 19.71 / 0.00
     - 0
     - 1
     - proved
     - pass
   * - ``inline-host``
     - 15,867
     - 0
     - 1,930
     - 647.21 / 0.00
     - 805.99 / 0.00
     - 50.19 / 0.00
     - 18.64 / 0.00
     - 0
     - 2
     - proved
     - pass
   * - ``lookaside-host``
     - 16,052
     - 0
     - 1,941
     - 642.31 / 0.00
     - 795.98 / 0.00
     - 43.94 / 0.00
     - 18.11 / 0.00
     - 0
     - 2
     - proved
     - pass
   * - ``core-pipe``
     - 36,451
     - 128
     - 27,125
     - 290.96 / 0.00
     - 612.05 / 0.00
     - 27.01 / 0.00
     - 16.99 / 0.00
     - 0
     - 2
     - proved
     - pass
   * - ``core-dma``
     - 113,582
     - 12
     - 15,022
     - 375.88 / 0.00
     - 1059.69 / 0.00
     - 32.82 / 0.00
     - 15.78 / 0.00
     - 0
     - 5
     - proved
     - pass
   * - ``core-ccu``
     - 284,240
     - 12
     - 33,994
     - 421.20 / 0.00
     - 1066.25 / 0.00
     - 29.53 / 0.00
     - 12.42 / 0.00
     - 0
     - 17
     - proved
     - pass
   * - ``inline-pkt``
     - 283,558
     - 0
     - 34,395
     - 343.34 / 0.00
     - 669.18 / 0.00
     - 23.63 / 0.00
     - 15.22 / 0.00
     - 0
     - 21
     - proved
     - pass
   * - ``core-lsu``
     - 117,340
     - 0
     - 14,315
     - 202.27 / 0.00
     - 969.06 / 0.00
     - 28.68 / 0.00
     - 14.37 / 0.00
     - 0
     - 5
     - proved
     - pass
   * - ``core-valu``
     - 82,796
     - 0
     - 9,817
     - 452.68 / 0.00
     - 1094.88 / 0.00
     - 46.77 / 0.00
     - 16.46 / 0.00
     - 0
     - 6
     - proved
     - pass
   * - ``core-vrf``
     - 189,100
     - 0
     - 24,633
     - 101.39 / 0.00
     - 472.70 / 0.00
     - 35.28 / 0.00
     - 17.94 / 0.00
     - 0
     - 13
     - proved
     - pass
   * - ``lookaside-job``
     - 396,714
     - 27
     - 53,451
     - 299.24 / 0.00
     - 640.01 / 0.00
     - 35.81 / 0.00
     - 15.91 / 0.00
     - 0
     - 27
     - proved
     - pass
   * - ``core-ldm``
     - 745,652
     - 128
     - 110,711
     - -192.28 / -8724.53
     - 535.70 / 0.00
     - 2.87 / 0.00
     - 9.49 / 0.00
     - 0
     - 56
     - not run on its RTL
     - fail (setup)

Misses
------

Earlier runs, with the port delays counted from the ideal clock edge, missed in these units:

* ``core-pipe`` missed by 12.26 ps of setup at the slow corner on input paths into the scalar registers and by 3.12 ps of hold at the fast corner, and two later runs stopped in the power grid step, because the macro placer had pushed an instruction memory macro to within 0.5 um of the core edge. The macro fence of ``syn/pnr/macro_place.tcl`` was added for this, and the RTL of ``bmt_pipe`` was not changed for the layout.
* ``lookaside-job`` passed the sign-off check with 4.41 ps of setup slack, but its proof ended without an answer, because synthesis had removed a register file column that no logic read while the reference kept it. The unit synthesis now keeps such macros (see the tools guide, Layout), and the column itself is gone from the RTL. A second run missed setup by 13.96 ps from the input ``core_rst_n`` through 56 hold buffers (1,720.88 ps) into ``u_feed.u_beat_fifo.bypass_data_q[490]``. The hold repairs of that run added 163,348 buffers, because every input arrived 50 ps after the ideal edge while the unit's tree reached its registers up to 572 ps later.
* ``core-ldm`` was stopped after 43 minutes in the repairs after global routing, with 147,953 hold buffers added after the clock tree.
* ``inline-host`` and ``lookaside-host`` missed hold at both corners (worst -54.63 ps and -42.02 ps at WC), because the flow's hold repair stopped at its buffer limit. The hold step after the clock tree (``syn/pnr/hold.tcl``) was added for this.

``core-ldm`` missed in its third run, on the RTL before the window registered its first accesses and candidate sub-banks. Its second run, at 45 % utilization and with the present port timing, stopped in global routing: 33,204 nets had to cross a band in the middle of the die where the router counted 29,912 tracks, and 57 % of the die asked for more than detailed routing can fill. At 30 % the third run routed with no rule violation and no unrouted net, but missed setup at the slow corner by 151.70 ps (total -10,182.84 ps over 239 endpoints), all inside the window from the merge state (``u_window.merge_pend_q``) into the word and slot registers (``window_ram_word_q``, ``lane_slot_q``) on the longer wires of the larger die, and missed hold at the fast corner by 10.48 ps at one macro write data pin. The synthesis of the unit met the clock by 182.52 ps.

The window now registers each lane slot's first owed accesses and candidate sub-banks a cycle ahead (the memory guide, Arbitration), so that the grant starts at flops, and merges the RAM read data last. A first run on this change, with the copies of a new request computed inside the window from the decoded pending accesses, was stopped after its synthesis, which missed the clock by 147.33 ps from the request port through the decoder's word compares into ``u_window.lane_cand_q``. The decoder now gives these copies from the lane enables.

The fourth run, on the present RTL with ``NUM_CORES=3``, synthesized the unit with 89.27 ps to spare (454,237 cells), against 182.52 ps before, its worst path now from the request port into ``u_window.lane_cand_q``. After the clock tree and its repairs, on placement parasitics, setup was met with 74.38 ps at the slow corner (from the request port into ``u_window.lane_first_q``) and 98.15 ps from register to register (``u_window.lane_first_q`` into ``window_ram_word_q``), and no hold violation was left after 72,757 hold buffers. Global routing then failed with congestion: 28.9 % of the die asked for more than detailed routing can fill, up to 157 % near (51.3, 314.6) um, where 1,415 nets must cross an edge of 1,768 tracks beside the macros of sub-banks 12 and 21. The run took 89 minutes to that point (global placement alone 30 minutes on a machine with a load of about 13 on 8 cores), so no second run fitted. The hold repair after the clock tree found 40,304 endpoints with hold violations at its 20 ps margin, and the skew report of that step gives 484.78 ps of clock latency at a macro's clock pin against 426.77 ps at a register of the return buffer.

The fifth run, on the same RTL with ``NUM_CORES=4``, gave the data memory's macros a halo of 4 um instead of 2 um (``MACRO_PLACE_HALO`` in ``syn/pnr/config.mk``), so that the channels between the macro columns hold twice the tracks. Synthesis met the clock with 89.27 ps to spare again, and after the clock tree setup was met with 81.46 ps on placement parasitics after 69,307 hold buffers. Global routing then completed, with 182 gcell edges still short of tracks after its last pass against 2,010 in the run before. On its parasitics, after the repairs of that step, setup missed at the slow corner by 341.75 ps (total -24,218.22 ps), on the path from ``u_window.lane_first_q`` through each sub-bank's lane word select and grant into ``window_ram_word_q``, whose wires now cross the wider die from the lane slot registers to the registers beside each sub-bank's macros. Hold at the fast corner was met after global routing (worst +5.10 ps, at ``u_window.lane_first_q``), with no violation at a macro pin, although no setting was changed for the hold miss of the third run. Detailed routing was still running when this release was made, so the routed setup and hold figures of the present RTL are not measured. The best routed figure of the unit stays that of the third run, on the RTL before the registered candidates.

The data memory now cuts its access path into a grant stage and an issue stage (the memory guide, Grant and issue), and its macros are placed by sub-bank around the window (Settings). Two runs were made on it with ``NUM_CORES=4``.

The first, on the RTL with the grant registered as slot and access index, synthesized with 54.30 ps to spare and reached 140.66 ps of setup slack after the clock tree, against 81.46 ps in the fifth run. Global routing completed with one gcell edge short of tracks, and its timing after the repairs of that step missed by 575.97 ps, from the grant registers (``u_window.grant_q``) through the decode and buffer trees of each sub-bank's issue select into ``u_issue.issue_ram_word_q``. The routed layout has no rule violation and no unrouted net, meets hold at both corners (+2.87 ps slow, +9.49 ps fast, with no violation at a macro pin) and misses setup at the slow corner by 192.28 ps (total -8,724.53 ps over 198 endpoints): 179 of them in the issue registers, the rest from the request port into the lane slots' payload (``lane_slot_q``) and registered copies (``lane_first_q``, ``lane_cand_q``). That is the best routed figure of the unit. Its proof was run against a later RTL by mistake and did not conclude, so it was not run on its own RTL. The hold miss of the third run at a macro write data pin did not recur: each RAM input register now sits beside its own columns, and the repairs padded those paths like any other, with no change to the settings. No setting or RTL change was made for it, so its cause is not shown to be removed.

The second run added two RTL changes. The grant was registered one-hot (one bit per block slot and per access of each lane slot), so that no decoder stood between the grant register and the issue select, and a slot's payload was loaded in every cycle in which the slot would take its requester's next request, so that the request valid, which arrives late from the port, no longer drove the enable of some 14,000 payload flops. After the clock tree, setup missed by 105.71 ps on the request port's data into ``lane_slot_q`` across the die. Global routing then stopped on congestion: 36,963 nets had to cross the band from x = 191.5 um to 299.2 um, where the router counted 34,482 tracks. The one-hot grant sent 116 bits per sub-bank, 3,712 in all, from the window to issue selects that the placer had pulled toward the columns, against 13 bits per sub-bank before. The one-hot grant was therefore taken out of the RTL again, and the payload load was kept. The RTL of this release, with the grant as slot and access index and the payload loaded from flops, was not laid out.

The next step is to shorten the issue select's fan-out tree: a copy of each sub-bank's grant register for each byte of the selected word, so that each copy drives the select of 8 data bits, with the selects held next to the window by a placement region so that only the selected word crosses the die, and a layout of the present RTL with it.

Closing the unit needs the next step in the window's RTL: each lane slot registers, a cycle ahead, the word it would offer each sub-bank (the select by ``lane_first_q`` and the lane's sub-bank), so that the path into ``window_ram_word_q`` holds only the grant and the slot select, and the word registers can be duplicated beside each column of macros. ``make pnr`` does not pass.

Counting the port delays from a register's clock pin (see Port timing) removed most of the input padding. Hold padding is still needed where a unit's own tree has skew: the tree of ``lookaside-job`` reaches its registers between 245 ps and 471 ps after the clock edge at the slow corner, and its hold repairs added about 90,000 buffers, against 163,348 before.
