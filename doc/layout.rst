Layout and gate-level checks
============================

``make pnr`` takes the design through the stock OpenROAD flow (ORFS, platform
``ihp-sg13g2``) from one configuration, ``syn/pnr/config.mk``, and the constraints of
``make synth``: ``syn/pnr/layout.sdc`` reads ``syn/lbf.sdc`` and then
``syn/unit_ports.sdc``. The 16-channel block is about one million cells, and the flow
routes about 30,000 cells an hour on our 8-core machines, with memory growing with the
cell count. We therefore lay the block out unit by unit, as the release criteria allow for
a block past 40,000 cells. ``make gate`` checks the synthesized 16-channel control block
and the 8-channel block in Icarus. Neither target is part of CI.

Runs
----

Each run is one unit as its own top level, with its ports constrained by the SDC's port
budgets in place of the neighbouring units. The units that do not scale with the channel
count run as they are. The channel buffer runs at the 16 channels of the layout build. The
delay generator, the aperture unit and the beam sum run at 8 channels, the smallest size
the RTL builds, which still holds every replicated datapath, the fixed initializers and the
registers that fan out to every channel.

.. list-table::
   :header-rows: 1

   * - Run
     - Top
     - ``NUM_CHANNELS``
   * - ``packer``
     - ``lbf_packer``
     - none
   * - ``framer``
     - ``lbf_ols_framer``
     - none
   * - ``cascade``
     - ``lbf_cascade``
     - none
   * - ``fft``
     - ``lbf_fft`` (forward)
     - none
   * - ``specfilt``
     - ``lbf_specfilt``
     - none
   * - ``control16``
     - ``lbf_control``
     - 16
   * - ``chbuf16``
     - ``lbf_chbuf``
     - 16
   * - ``apod8``
     - ``lbf_apod``
     - 8
   * - ``delaygen8``
     - ``lbf_delaygen``
     - 8
   * - ``bfsum8``
     - ``lbf_bfsum``
     - 8
   * - ``ddc``
     - ``lbf_ddc``
     - none

There is no wrapper that holds the ingest and the channel buffer, so ``chbuf16`` lays out
the channel buffer alone. The ingest is not laid out on its own. ``PNR_RUNS`` in the
Makefile lists the runs smallest first, each as run name, top and ``NUM_CHANNELS``.
``make pnr`` runs the whole list, ``PNR_JOBS`` (2) flows at once, and the cores of the
machine (``nproc``) are split evenly between them. ``make pnr UNIT=control16`` runs the one
run of that name with every core, and a name that is not in the list stops ``make`` with
the list of names. ``PNR_CORES`` sets the threads of each flow instead.

Flow
----

The configuration takes the unit from two make variables, ``UNIT`` (the top module) and
``NUM_CHANNELS`` (left empty for a unit without the parameter), so the flow can be called
as it is:

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/config.mk \
     UNIT=lbf_control NUM_CHANNELS=16 synth

The configuration finds the repository from its own location. ``DESIGN_NICKNAME``
defaults to the top without its ``lbf_`` prefix followed by the channel count
(``control16``), the work folder (``WORK_HOME``) to ``build/pnr/<nickname>``, and
``NUM_CORES`` to ``nproc``. The stages after synthesis need the floorplan variables that
``syn/pnr/run.sh`` adds, as described below.

``syn/pnr/run.sh`` runs one unit in ``build/pnr/<run>`` (``PNR_DIR`` moves it), with the
run name as ``DESIGN_NICKNAME``. It runs the flow's synthesis, plans the die, the macro
slots and the pin edges from the synthesis statistics and the port count of the netlist
with ``syn/pnr/floorplan.py``, and runs the remaining stages with that floorplan
(``DIE_AREA``, ``CORE_AREA``, ``PLACE_PINS_ARGS`` and ``LBF_MACRO_SLOTS``). It passes
``NUM_CORES`` only when ``PNR_CORES`` is set. It records the top, the size, the git
revision, whether ``rtl/`` differed from it, the thread count, the start and end time and
the flow's exit status in ``run.txt``.

* Synthesis reads ``rtl/lbf.f`` through the slang frontend with ``LBF_SG13G2_MACROS``
  defined, so every RAM wrapper over 4,096 bits instantiates SRAM macros. The flow's
  memory limit (``SYNTH_MEMORY_MAX_BITS``, 4,096 bits) is left as it is.
  ``SYNTH_HIERARCHICAL = 1`` and ``SYNTH_ARGS = -noabc``, because the flat flow misses
  timing on large blocks that the hierarchical one meets.
* ``syn/pnr/config.mk`` names every SRAM macro that the RAM wrappers can instantiate,
  the single-port 64x64, 256x8, 256x16, 256x32, 256x48, 256x64, 1024x8, 1024x16, 1024x32
  and 1024x64 and the two-port 256x8, 256x16 and 256x32 with byte mask and BIST ports
  and the two-port 64x22 and 64x32, which have neither. Their LEF and GDS files go into
  ``ADDITIONAL_LEFS`` and ``ADDITIONAL_GDS``, with their slow, typical and fast Liberty
  files. A missing file of any of them stops the run before synthesis. Timing uses the
  slow (1.08 V, 125 C) and fast (1.32 V) corners.
* Every SRAM macro has all its signal pins on its lower edge, and the macro blocks Metal1
  to Metal4 over its whole area, so a route can cross it only on Metal5. The macros are
  therefore placed in rows along bands of standard cells, with their pin edges towards
  the band: the row below a band is flipped (``MX``) and the row above it is not. Rows of
  neighbouring bands meet back to back. ``syn/pnr/floorplan.py`` plans the rows from the
  synthesis statistics, widest macro first into the shortest row, each macro with a
  20 um halo, and writes the slots to ``macro_slots.txt`` for
  ``syn/pnr/macro_place.tcl``. It takes the number of bands that gives the smallest core
  within an aspect ratio of 3:1. A band is at least 100 um high and holds the standard
  cells at 45% utilization, with 10% added to the width and the band height. The core is
  at least 120 um on a side, for the power ring, and sits 25 um inside the die.
* The I/O pins are kept off the parts of the top and bottom die edges that a macro row
  covers, because a pin there could only be reached along the 45 um strip between the
  row and the die edge. They are placed one track apart (``PLACE_PINS_ARGS``), and the
  bands are made higher where the free edges would otherwise hold fewer than 1.25 slots
  per port bit.
* A unit with more pins than the edge beside its cells can hold gets a frame of cells
  round its macro rows. The edge beside cells is the left and right ends of the bands
  and of the single macro rows, and the top and bottom edges beyond the rows. A pin
  beside two back-to-back rows is a full row height from any cell and reaches one only
  along the strip between the rows and the die edge. When the edge beside cells holds
  fewer than 1.25 slots per port bit at one Metal3 track (0.48 um) each, the rows and
  bands are placed inside a frame of standard cells on all four sides. The frame is at
  least 100 um deep, and deeper when the edge beside cells, which now takes in the top and
  bottom edges and the side ends of the frame, would still fall short of that pitch. The
  pins then use both routing layers of each direction that the platform allows between
  ``MIN_ROUTING_LAYER`` and ``MAX_ROUTING_LAYER``, Metal3 and Metal5 on the left and
  right edges and Metal2 and Metal4 on the top and bottom (``IO_PLACER_H`` and
  ``IO_PLACER_V``, Metal3 and Metal2 alone otherwise). They are two tracks apart on each
  layer, so they take at most half of the tracks at the edge, and they are kept off the
  side edges beside back-to-back rows. Of the runs, only ``control16`` gets a frame. On
  the synthesis results of RTL ``381a76d`` the other plans came out as before the frame
  rule. The FFT, aperture, delay-generator and beam-sum runs have no macros, and the
  edge beside cells of the others holds their pins.
* The rows replace two columns of macros against the left and right core edges, which
  faced every pin edge into the narrow channel below its macro. With the columns, the
  packer's run (``syn/pnr/run.sh`` as ``make pnr`` calls it, RTL of ``3a2d7c5``) failed
  global routing with GRT-0116, a total overflow of 3,045 at 6% average usage, all of it
  over the lower right-hand macro and in the 20 um strip between its pins and the core
  edge. The flow's own macro placer is not used either, because it found no tiling for
  the 13 macros of the framer.
* The power grid is the platform's (Metal1 rails, TopMetal1 and TopMetal2 stripes and
  ring) with a grid over every macro. The macro supply pins ``VDD!``, ``VDDARRAY!`` and
  ``VSS!`` are vertical Metal4 bars, which horizontal Metal5 stripes join to the TopMetal1
  stripes above (``syn/pnr/pdn.tcl``). The 64-row macros have the same pins. Their
  ``VDDARRAY!`` bars are the shortest, 18.9 um (64x64) and 21.5 um (64x22, 64x32) high.
  Any 18 um of height holds a whole VDD stripe of the macro grid (2 um wide, 16 um pitch),
  so each bar still meets one.
* Hold is repaired after the clock tree with a 0.2 ns margin (``HOLD_SLACK_MARGIN``, which
  a run can raise and ``run.sh`` records in ``run.txt``) by ``syn/pnr/post_cts.tcl``,
  which allows new buffers up to 50% of the instance count. The flow's own repair (skipped
  with ``SKIP_CTS_REPAIR_TIMING``) stops at 20%, which the packer reached with the worst
  hold slack at -0.17 ns and still falling. The same script first refers the port budgets
  to the clock tree (see Constraints).
* At the SRAM macros the repair aims 0.5 ns higher (``LBF_MACRO_HOLD_MARGIN``), by a
  larger hold uncertainty on the macro clock pins during the repair only. In the framer's
  first run on ``381a76d`` every one of its 15 hold violations after routing was at a macro
  data or address pin, the worst at -0.143 ns (slow) against +0.27 ns in the placement
  estimate at the clock tree, and the cascade's was at a macro data pin too.
* Antennas are repaired after global routing with a 30% ratio margin
  (``syn/pnr/post_global_route.tcl``) instead of the flow's default pass.
* ``SKIP_INCREMENTAL_REPAIR`` is 1, so there is no repair after global routing, and the
  timing of a run rests on the repair after the clock tree. The installed OpenROAD stops
  with GRT-0183 (heap underflow during 3D maze routing) in the incremental routing that
  follows that repair, as in the framer's first run, and the router can stop with
  DRT-9419 after a far-missed clock. ``run.sh`` records the setting in ``run.txt``.

Constraints
-----------

The SDC is the one described in the synthesis notes: 64 MHz on ``clk_i`` with separate
minimum and maximum input and output delays on every other port, and the shorter input
delay of the channel buffer's registered inputs. It holds no timing exception. Recovery
and removal checks are switched off in the floorplan stage only
(``syn/pnr/pre_floorplan.tcl``), because the reset net reaches every flop unbuffered until
placement buffers it, and its checks would only mislead the floorplan repair. Every later
stage runs in its own process with the checks on, so the reset is timed from placement on.

The port budgets are written against the ideal clock, as ``make synth`` times them. A
register in a layout run sees the clock 1 to 2 ns after the clock port, and the
neighbouring units launch and capture on leaves of the same tree. Once the tree is built,
``syn/pnr/post_cts.tcl`` therefore reads the SDC again with ``lbf_port_clock_pin`` set to
the clock pin of the register with the median insertion delay at the slow corner. Every
input and output delay then refers to the clock at that pin (``-reference_pin``), at each
corner, and the later stages read it from the SDC that the flow writes. The values of the
budgets are unchanged.

Before this, the 0.2 ns minimum input delay was checked against the full insertion delay
of the capturing register, so the hold repair put that delay into buffers in front of
every flop loaded from a port. The cascade's first run (RTL of ``65a22b0``) took 5,681 hold
buffers. In the framer's first run (RTL of ``3a2d7c5``) one input path held 15 delay
cells, and the worst setup slack at the slow corner fell to +0.088 ns after the repair.

Report
------

``syn/pnr/report.py`` makes a Markdown table with one row per run, which ``make pnr``
writes to ``build/pnr/report.md``. It finds the last stage that a run finished and reads
that stage's database with ``syn/pnr/metrics.tcl`` in the flow's own environment.

.. list-table::
   :header-rows: 1

   * - Column
     - Source
   * - Top, ``NUM_CHANNELS``, minutes, revision
     - ``run.txt`` (the revision is the last commit that changed ``rtl/``)
   * - Cells, macros, area, utilization
     - the database, filler and decap cells left out of the cell count
   * - Setup and hold WNS and TNS at ``slow`` and ``fast``
     - OpenSTA with the extracted parasitics after the final stage, with placement
       estimates before it
   * - Router DRC
     - ``detailedroute__route__drc_errors`` of the detailed route metrics
       (``logs/.../5_2_route.json``)
   * - Unrouted nets
     - signal nets with two or more pins and no wire in the database
   * - Last stage
     - the last database found, with the step that stopped and the exit status of
       ``run.txt`` for a failed run
   * - Parasitics
     - what the timing used (``spef``, ``placement`` or ``none``)

A run that stopped early is reported at its last stage with its timing there. A run that
has no end time in ``run.txt`` yet is reported at its last stage as running, and the
script fails. A missing run record, database, metrics file or figure fails the script
with the reason. With ``--check``, as ``make pnr`` calls it, a run also fails for a
negative slack, a router violation, an unrouted net or a stage short of the final one.

The layout table of the README lies between the lines ``<!-- pnr table start -->`` and
``<!-- pnr table end -->``. ``--readme`` rewrites the rows of the runs it is given there and
keeps the rows of other runs, whose work folders may be gone:

.. code-block:: sh

   python3 syn/pnr/report.py --readme README.md build/pnr packer cascade control16

The README is left as it was when a run has no report or has not finished. KLayout DRC and
LVS are not part of ``make pnr``.

Earlier runs
------------

The runs before those of the README's layout table, each taken by ``syn/pnr/run.sh``,
with the slack estimated from placement parasitics at the stage named. The first four came
before the macro rows and the port budgets referred to the clock tree.

.. list-table::
   :header-rows: 1

   * - Run
     - RTL
     - Floorplan
     - Cells, macros
     - Setup slow / fast (ns)
     - Hold slow / fast (ns)
     - Reached
   * - ``packer``
     - ``44c1535``
     - stock macro placer, die 813 x 623 um
     - 3,994, 3
     - +0.751 / +3.807
     - +0.328 / +0.201
     - global route, congestion (GRT-0116, overflow 4,950), after 91 minutes
   * - ``packer``
     - ``0dae3b8``
     - two macro columns, die 1,773 x 736 um
     - 4,434, 3
     - +0.277 / +3.601
     - +0.441 / +0.192
     - global route with no overflow, detailed route stopped by hand in pin access
   * - ``packer``
     - ``3a2d7c5``
     - two macro columns
     - 4,235, 3
     - -0.106 / +3.454
     - +0.232 / +0.196
     - global route, congestion (GRT-0116, overflow 3,045) below one macro
   * - ``cascade``
     - ``44c1535``
     - two macro columns, die 1,773 x 1,350 um
     - 29,071, 4
     - +1.130 / +7.084
     - +0.189 / +0.197
     - global route, stopped by hand in pin access
   * - ``cascade``
     - ``3a2d7c5``
     - macro rows
     - 27,965, 4
     - +1.540 / +6.992
     - +0.234 / +0.201
     - global route with no overflow, detailed route not finished
   * - ``framer``
     - ``3a2d7c5``
     - macro rows
     - 11,935, 13
     - +0.088 / +6.648
     - +0.218 / +0.176
     - global route with no overflow, the reroute after the repair stopped with GRT-0183
   * - ``framer``
     - ``3a2d7c5``
     - macro rows
     - 11,111, 13
     - +2.989 / +7.592
     - +0.201 / +0.179
     - global route with no overflow, detailed route not finished
   * - ``cascade``
     - ``fb1ec31``
     - macro rows, clock pin placed with the others
     - 27,220, 4
     - +1.899 / +6.924
     - +0.211 / +0.196
     - detailed route left two Metal3 spacing violations between the ``clk_i`` pin and the
       signal pins one track away on either side, which the antenna repair loop kept
       rerouting. Stopped by hand after 95 minutes
   * - ``control16``
     - ``fb1ec31``
     - macro rows, clock pin placed with the others
     - 20 macros
     - not reached
     - not reached
     - global route, stopped by hand when the reset of the table registers changed the RTL
   * - ``framer``
     - ``381a76d``
     - macro rows, die 2,697 x 958 um
     - 11,261, 13
     - +2.757 / +7.594
     - -0.143 / -0.083
     - finished with every net routed and no router violation in 89 minutes (flow of
       ``cdf4ec2``, timing from the extracted parasitics). The 15 hold violations were all
       at macro data and address pins
   * - ``ddc``
     - ``381a76d``
     - macro rows, die 1,864 x 2,887 um
     - 144,454, 3
     - +0.051 / +5.870
     - -0.040 / +0.015
     - clock tree. Global route stopped with ``std::bad_alloc`` after 51 minutes, at a 3 GiB
       address-space cap that was set on the running flow to make room for other runs
       (peak 2.8 GB resident). Not a fault of the design or the flow
   * - ``chbuf16``
     - ``381a76d``
     - macro rows, die 1,460 x 2,294 um
     - 62,910, 4
     - +2.733 / +7.145
     - +0.241 / +0.200
     - global route with no overflow (flow of ``a72e04d``, with the unit port budgets).
       Stopped by hand at the start of detailed routing, because its 2.25 GiB cap was below
       what the other runs needed there, to be run again with the macro hold margin

The detailed routing of the FFT and of the spectral filter (RTL ``381a76d``, flow of
``cdf4ec2``) stopped out of memory at the same 3 GiB cap, at 2.4 GB resident in the
spectral filter. Both were continued from their global-route results with caps of 6 and
5 GiB, so the cells, clock tree and repair of those runs are those of the first start, and
their minutes count from it. A flow's address-space cap is now set once, when it starts,
with room for the final report stage, which reached 2.7 GB of address space at 1.3 GB
resident in the framer.

The framer's second run (flow of ``bbf23b1``, with the macro hold margin) and the
continued FFT and spectral-filter runs were in detailed routing when the machine running
them shut down. Their work folders were lost with it, so no figure of them is kept, and
the three were started again on the flow of ``35f787c``, with the decimator, each held to
4 GiB of resident memory by its own memory control group. The framer finished; the FFT
and the decimator were stopped by that cap in detailed routing (4.2 GB peak) and the
spectral filter was stopped by hand there. Their rows are in the README's table.

After the ``fb1ec31`` cascade run, ``syn/pnr/floorplan.py`` places the clock pin on the
left die edge beside the middle of the lowest band of cells and keeps every other pin
2 um away from it (``syn/pnr/io_placement.tcl``, run before the pin placer).

The control block's run on RTL ``381a76d`` (flow of ``c8f9b65``, die 1,775 x 4,188 um,
five bands) stopped in global routing with overflow that 30 extra iterations did not
remove. The frame was tested on it without a full run. We ran the flow to global placement
(``3_3_place_gp``, RTL ``381a76d``, 2 threads) with the floorplan before the frame rule
(flow of ``421eb74``) and with the frame (flow of ``c500604``), and routed each placement
with ``global_route -allow_congestion``. The clock tree, the hold buffers and the
detailed placement of a full run were therefore missing.

.. list-table::
   :header-rows: 1

   * - Floorplan
     - Pins (left / right / top / bottom)
     - Weighted routing congestion of the placer
     - Overflow after 10 / 30 extra iterations
   * - no frame, die 1,775 x 4,188 um
     - 2,458 / 5,831 / 0 / 10, all on Metal3, one track apart over 2,800 um of the right
       edge
     - 1.319
     - 40,612 / not run
   * - 100 um frame, die 1,975 x 4,388 um
     - 2,141 / 4,239 / 709 / 1,210, on two layers per edge
     - 1.265
     - 6,847 / 3,668

Without the frame the overflow lay over the macro rows, mostly on Metal2 and Metal4. With
the frame, almost all of what is left after 30 iterations lies in routing cells over the
macros that have no capacity, on about 470 nets that join two bands, most of them
buffered nets of the configuration bank. The frame alone may therefore not carry the
full run through global routing. A variant that also kept the pins off the top and bottom
edges beside the rows placed worse and left 13,569 after 10 iterations, so it was not
kept.

The full run with the frame (RTL and flow of ``9a576a6``, 3 threads, die 1,975 x 4,434 um)
bears this out. It placed, built the clock tree and reached global routing, where the
overflow summed over the congestion reports stayed between 12,394 and 17,663 through 30
extra iterations and two more rounds, each begun with the wiring rule of one more clock
net dropped. Almost every net named in those reports belongs to the configuration bank
or to its table outputs (``gain_o``, ``apod_o``, ``elem_o``). The run was stopped by hand
116 minutes after its start. Its placement estimates are in the README's table. This
overflow is summed from the congestion reports, not the placer's or router's own total,
so it is not comparable with the figures of the table above.

Gate-level checks
-----------------

``make gate`` (``syn/pnr/gate.sh``) simulates two synthesized netlists in Icarus, with the
PDK's standard-cell models (``-gno-specify``, so without cell delays) and SRAM models. Both
come from the Yosys step of ``make synth`` (``syn/synth.tcl``).

.. list-table::
   :header-rows: 1

   * - Netlist
     - Top
     - ``NUM_CHANNELS``
     - Checks
   * - ``control16``
     - ``lbf_control``
     - 16, the size of its layout run
     - every output known after reset from X
   * - ``top8``
     - ``lbf_top``
     - 8, the smallest size that the RTL builds
     - the control outputs known after reset from X, and the power-on self-test

Each netlist is synthesized into ``build/gate/<netlist>`` and kept with the RTL revision it
was taken from (``git log -1 --format=%h -- rtl``). A later run reuses it while that
revision holds and ``rtl/`` has no local change. Yosys then writes a copy with the top level
renamed ``<top>_netlist``. Each check builds its own Icarus model, with its testbench as
the only root, and removes it after its run. Every step prints its wall time and the peak
resident size of its process. The target fails when a build, a simulation or a check fails,
when Icarus reports a port width mismatch, when a model file is incomplete (Icarus reports
success on a full disk), and when a run ends without its pass line.

* The control block check starts the netlist from unknown state.
  ``syn/pnr/gate_control_reset_tb.sv`` holds reset for 8 cycles with every input at its
  idle value: APB, fire, line status, coefficient request, front-end and cascade inputs low,
  ``packer_idle_i`` high and the time base at zero. After reset the time base runs as the
  ingest unit drives it, with a tick in every other cycle. In each of the next 1,000 cycles
  (``GATE_CONTROL_CYCLES``) every bit of all 24 output ports must be known. The testbench
  names each port that carries an unknown bit, with the first such cycle and its unknown bit
  count in that cycle and in the last one. The check runs twice, with ``post_en_i`` high and
  low.
* The self-test check runs the power-on test ``top_selftest_post_8`` on the ``top8``
  netlist, also from unknown state. ``dv/top/selftest.py prep`` writes the script and the
  expected result from the reference model as for the RTL test, and
  the netlist testbench ``dv/tb/lbf_netlist_tb.sv`` plays the script in
  ``build/gate/top_selftest_post_8``.
  ``dv/top/selftest.py check`` then reads the run's packet and fire logs there, as it does
  for the RTL test. The run stops with an error after 12,000 cycles (``GATE_MAX_CYCLES``),
  about four times the length of the test. In every cycle after reset the testbench also
  requires ``pready_o``, ``pslverr_o``, ``m_axis_tvalid_o``, ``m_axis_tlast_o``,
  ``m_axis_tuser_o``, ``irq_o``, ``cas_valid_o`` and ``cas_first_o`` to be known, and it
  reports whether ``prdata_o``, ``m_axis_tdata_o``, ``cas_tag_o`` and ``cas_sum_o`` carried
  unknown bits, without failing on them.

The netlist testbench is a reduced version of the RTL testbench, because Icarus does not
read the RTL testbench (associative arrays keyed by ``longint``, functions of
``lbf_pkg``). It has the RTL testbench's time base and strobe, APB master timing, transmit
sequencer, sink with its ready sequence, reset-window checks and watchdog, and keeps the
cascade inputs low. It knows a subset of the script commands and stops with an error at
any other (``dv/tb/README.rst``). The four-state run of ``make test`` uses the same
testbench on a word-level netlist with the known-value checkers.

The 8-channel block is not much smaller than the 16-channel one (687,143 cells against
914,478 in ``top16``), because the units that do not scale with the channel count make up
most of it, but its Icarus model fits in 6.3 GB where the 16-channel model took 7.8 GB in
an earlier run.

We do not run the netlist in Verilator. On the netlist of ``44c1535`` (458,753 cell
instances after the replicated units are merged), Verilator's lint pass alone grew past
8.6 GB and was stopped, and so did the model build and a lint pass on the cells flattened
into 2.4 million assignments.

Results
~~~~~~~

``make gate`` passed on revision ``1dea939`` in 30 minutes on our 8-core machine, with
``make regress`` beside it, held to 8 GiB by its own memory control group. Memory is the peak
resident size that each step printed.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Wall time
     - Peak memory
   * - ``control16`` synthesis
     - 50,427 cells, 20 of them SRAM macros
     - 32 s
     - 0.2 GB
   * - Control block model build
     - built
     - 8 s
     - 0.6 GB
   * - Control block from X, ``post_en_i`` high and low, 1,000 cycles each
     - passed, all 24 output ports known in every cycle
     - 10 s and 7 s
     - 0.2 GB
   * - ``top8`` synthesis
     - 687,143 cells
     - 469 s
     - 1.0 GB
   * - ``top8`` netlist for Icarus
     - written
     - 38 s
     - 3.2 GB
   * - Self-test model build
     - built
     - 55 s
     - 6.3 GB
   * - Self-test run, 3,109 cycles
     - passed. The status read ``DONE`` and ``PASS`` and the signature ``28515b23``, the
       model's 8-channel signature. No packet, no check error, and the eight control
       outputs of the block known in every cycle after reset
     - 895 s
     - 2.5 GB

The first run of this check, on ``fb1ec31``, found seven outputs of the control block
(``desc_o``, ``dead_mask_o``, ``elem_o``, ``apod_o``, ``gain_o``, ``bank_regs_o`` and
``coef_o``) unknown in every cycle after reset, because the slot descriptors, the register
tables and the coefficient set had no reset. They are reset now (review row L7). The same
work found that the 8-channel block failed its own self-test in the RTL testbench, because
the block expected the 16-channel signature at every size (review row L8). Neither check
covers cell delays or the clock and reset trees that layout adds.
