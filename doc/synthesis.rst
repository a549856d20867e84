Synthesis and timing
====================

``make synth`` maps the RTL to the SG13G2 standard cells and SRAM macros with Yosys and
times the netlist with OpenSTA at 64 MHz. It runs up to three builds at once
(``SYNTH_JOBS``), the longest first, and then writes a table of cells, area, flops, macros
and worst slack per run to ``build/syn/report.md``. The README carries the measured table.

A 128-channel unit run needs up to 6 GB, so three at once fit a 24 GB machine, and
``top128`` needs more than 10 GB (see below). On a machine
shared with other builds, ``SYNTH_LAUNCH`` names a command that each run is started
through, such as a script that waits for a free slot.

Runs
----

The whole block is synthesized at both sizes in one run each. The units whose size scales
with the channel count are also synthesized at the product size on their own, with the
top-level constraints applied to their ports, so that their figures and failing paths are
read apart from the block.

.. list-table::
   :header-rows: 1

   * - Run
     - Top
     - ``NUM_CHANNELS``
   * - ``top128``
     - ``lbf_top``
     - 128, timed without the fanout repair
   * - ``top16``
     - ``lbf_top``
     - 16
   * - ``chbuf128``
     - ``lbf_chbuf``
     - 128
   * - ``delaygen128``
     - ``lbf_delaygen``
     - 128
   * - ``apod128``
     - ``lbf_apod``
     - 128
   * - ``bfsum128``
     - ``lbf_bfsum``
     - 128
   * - ``backend128``
     - ``lbf_ddc``
     - 128 (no effect, the back end does not depend on it)
   * - ``control128``
     - ``lbf_control``
     - 128

The back end does not scale with the channel count. ``backend128`` runs it alone so that
its flops, macros and slack are reported apart from the block.

``top128`` leaves out the fanout repair. The repair needs about 3.7 GB for the one million
cells of the 16-channel block, so the flat 128-channel block would need well over 15 GB in
that step, more than a shared 24 GB machine can give one run. Without placement the
repair adds port buffers, resizes a few hundred drivers and buffers only a small part of
the nets it reports (3,984 buffers for 38,676 nets with a fanout violation in the
``apod128`` run of ``make synth`` on revision ``7d3d931``), so OpenSTA times the synthesized netlist directly, with the drive of the
SDC at the input ports. ``run.sh`` takes ``norepair`` as a fourth argument for this, writes
``buffer.skipped`` into the run folder, and the report shows the repair as not run.

The Yosys step of ``top128`` (``syn/synth.tcl`` as ``make synth`` runs it) took 10.9
minutes and 1.4 GB on revision ``9a576a6`` and gave 4,097,086 cells, 67.40 mm^2, 261,541
flops and 102 macros. Its OpenSTA step is the memory limit of the run. Held to 10 GiB by
its own memory control group, OpenSTA read the netlist in 12 seconds and was stopped by
the limit 194 seconds after it started, at 10.5 GB resident, before any path was timed.
``make synth`` with ``top128`` therefore needs more than 10 GB in one step, and the
whole-block timing at 128 channels has not been measured.

Flow
----

The scripts are in ``syn/``. ``run.sh`` runs one build, ``synth.tcl`` is the Yosys script,
``buffer.tcl`` the fanout repair, ``sta.tcl`` the OpenSTA script, ``lbf.sdc`` the
constraints and ``report.py`` the table.

* ``read_slang`` elaborates ``rtl/lbf.f`` with ``LBF_SG13G2_MACROS`` defined and the
  hierarchy kept, so every RAM wrapper over 4,096 bits instantiates SRAM macros. The
  macros are black boxes from their Liberty files.
* A RAM takes one row of the shallowest macros that hold its words. Single-port RAMs
  place 64-bit macros side by side and finish with the narrowest macro of the same depth
  that holds the remaining bits, 8, 16, 32 or 48 bits at 256 rows and 8, 16 or 32 bits at
  1,024 rows. A narrower macro of one depth is always the smaller one in the LEF files.
  The only 64-row single-port macro is 64x64. Two-port RAMs use 64x32 and 64x22 macros up
  to 64 words, with as many 22-bit macros as the width allows among the fewest macros, and
  256x32, 256x16 and 256x8 macros up to 256 words. The decimator's alignment RAM (three
  64x64) and the cascade's partner FIFO (three 64x32 and one 64x22) are the RAMs of the
  design on 64-row macros. ``synth.tcl`` and ``sta.tcl`` read the slow Liberty file of
  every macro in the PDK, the 64-row ones included.
* The single-port RAMs of the design map as follows, at 16 and at 128 channels alike
  except for the number of channel-buffer groups (2 at 16 channels, 16 at 128).

  .. list-table::
     :header-rows: 1

     * - RAM
       - Instances
       - Words x bits
       - Macros of each
     * - Scan table (configuration bank)
       - 2
       - 1,024 x 128
       - two 1024x64
     * - Channel buffer, low part
       - one per group
       - 1,024 x 64
       - one 1024x64
     * - Channel buffer, high part
       - one per group
       - 1,024 x 32
       - one 1024x32
     * - Decimator alignment
       - 1
       - 64 x 146
       - three 64x64
     * - Spectral filter delay line
       - 8
       - 256 x 48
       - one 256x48
* The frontend names every instance after its path, so ``dedup.py`` merges modules whose
  bodies are equal up to the order of their items and the numbers of generated names.
  Each replicated unit (a channel window, a tracker pair, a beam-sum lane) is then
  synthesized once.
* ``synth`` runs without ABC, flops are mapped with ``dfflibmap`` and logic with ``abc``
  at the clock period, with a ``sg13g2_buf_4`` driver and a 6 fF load, so ABC buffers
  high-fanout nets and sizes gates inside each module. Constants become tie cells.
* ABC sees one module at a time, so it cannot buffer a net that crosses a module
  boundary. OpenROAD reads the netlist flat, buffers the ports (``buffer_ports``) and
  repairs fanout, slew and capacitance with ``repair_design``, without placement and with
  the Liberty wire load. This stands in for the buffer trees of the layout flow.
* ``sg13g2_lgcp_1``, ``sg13g2_sighold``, ``sg13g2_slgcp_1`` and ``sg13g2_dfrbp_2`` are
  not used, as in the layout flow.

Every run uses the slow corner, ``sg13g2_stdcell_slow_1p08V_125C.lib`` and the
``*_slow_1p08V_125C.lib`` files of the SRAM macros.

Constraints
-----------

``syn/lbf.sdc`` is written for the layout flow as well.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk_i``
     - 15.625 ns (64 MHz), 0.25 ns setup and 0.1 ns hold uncertainty
   * - Input delay, every input but ``clk_i``
     - max 30% of the period (4.69 ns), min 0.2 ns
   * - Output delay, every output
     - max 30% of the period (4.69 ns), min 0.2 ns
   * - Input drive
     - ``sg13g2_buf_4``
   * - Output load
     - 10 fF

There is no multicycle path and no false path.

A unit run reads ``syn/unit_ports.sdc`` after ``lbf.sdc``. Where the neighbouring unit
drives an input straight from a register, it sets that input's maximum delay to 1.0 ns,
the clock-to-output time of the driving flop at the slow corner (about 0.35 ns for
``sg13g2_dfrbpq_1`` at light load) with margin for the wire between the units. The 30%
budget stands for logic in front of a port, which such a port does not have. Each port
is listed with the register that drives it, and a pattern that matches no port stops
the run.

.. list-table::
   :header-rows: 1

   * - Run
     - Inputs
     - Driving registers
   * - ``chbuf128``
     - ``dg_fill_i``, ``dg_valid_i``, ``dg_tag_i``, ``dg_base_i``
     - ``fill_q``, ``valid_q`` and ``tag_q`` of ``lbf_delaygen``, ``base_q`` of ``lbf_dg_base``
   * - ``chbuf128``
     - ``tb_i``
     - ``tick_q`` and ``period_q`` of ``lbf_ingest``
   * - ``chbuf128``
     - ``tick_next_i``
     - ``tick_q`` and ``locked_q`` of ``lbf_ingest``, through one XOR gate

The whole-block runs read the file too and find no entry for ``lbf_top``.

Timing
------

OpenSTA reads the repaired netlist with the same Liberty files, without wire parasitics
and with an ideal clock. It reports the worst setup and hold slack and the total negative
setup slack. Every path is put in one of four classes by where it starts and ends: between
flops or macros (reg2reg), from an input port (in2reg), to an output port (reg2out) and from
port to port (in2out). For each class ``sta.tcl`` finds the worst path to every endpoint,
writes the 20 worst setup paths and the 5 worst hold paths in full (``setup_paths.txt``,
``hold_paths.txt``) and lists every endpoint that fails setup with its startpoint
(``violations.txt``). In a unit run the port budgets of the SDC stand in for the
neighbouring units, which is pessimistic where a port is driven straight by a flop.

The classes are not ``group_path`` exceptions over register lists. With four such groups,
each naming about 100,000 flops and macros, OpenSTA took 33 minutes on the 16-channel
block, because every path search carries those exceptions. With the classes below it took
3.4 minutes on the current block, 2.3 of them in the setup path search. The earlier script
was not run again on the current block.
``sta.tcl`` defines one group for the paths from input ports, leaves every other path in the
clock group and splits both by the kind of endpoint. This gives the same worst path per
endpoint and class as the four groups did, which we checked on a small netlist with paths of
every class. Each step's time since the start is written to ``sta.log``.

Only data pins are timed. Recovery and removal checks are switched off in ``sta.tcl``,
because the reset tree is built by the layout flow, and before that the unbuffered reset
net would dominate every recovery check. A flop's asynchronous reset is therefore not timed
by ``make synth``.

The figures are estimates before placement. Wires add delay beyond the wire load. ABC
buffers a high-fanout net inside a module as a chain of small buffers rather than a tree,
so a path that starts at such a net is several nanoseconds slower than it would be after
layout, and the gates keep the sizes ABC chose. ``repair_design`` without placement also
leaves most high-fanout nets unbuffered, and neither removing ABC's buffers first nor a
fanout limit in the SDC changed that in a trial on ``backend128``. In a small trial
netlist of this flow, an XOR gate driving 256 toggling flops kept all 256 loads and took
13 ns. Both effects show as failing paths that start at a high-fanout net and are not
logic depth, so the failing paths of each run are read with their fanout column before
the RTL is changed.

The RTL therefore bounds the fanout of the registers that reach every datapath of a
unit, as a placed design would need anyway. The beam sum has a tick copy per lane instead
of per group of eight channels (2,177 loads before, 23 ns on its output), and the
aperture unit keeps its slope, widths, step, clear and refresh registers once per group of
eight channels (about 1,550 loads each before, 16 ns). The delay generator, the aperture
unit and the beam sum form the tick change once per group of eight channels, so the tick
ports drive 17 gates instead of 257. The unit sections give the structures and their
flops.

The hold figures include the hold times of the SRAM macro inputs. ``make synth`` does not
repair hold: the hold paths at the macro inputs are left to the layout flow, which inserts
delay cells after clock tree synthesis, when the clock skew that decides them is known. A
negative hold slack at a macro input is therefore expected in these runs and is not a
target of ``make synth``.

Report
------

Before Yosys starts, ``run.sh`` writes ``rtl.txt`` into the run folder with the git
revision, whether ``rtl/`` had local changes and a hash of the files the run reads
(``rtl_source.py``: the file list, every file it names and the include files). The report
gives them for every run and marks a run whose hash differs from the RTL in the tree as not
current, so a stale figure shows.

``report.py`` reads ``rtl.txt``, ``stat.json`` (Yosys), ``buffer.log`` (OpenROAD),
``sta.log``, ``timing.txt``, ``setup_paths.txt``, ``hold_paths.txt`` and
``violations.txt`` (OpenSTA) and the run time of each step of every run. A missing file or
section, a value that does not parse, an error in the OpenSTA log, an unmapped cell or a
latch fails the target with a non-zero exit. So does a path report or an endpoint list whose
worst slack disagrees with the summary, or a path group with paths and no path reported. Flops are the
``sg13g2_*df*`` cells and macros the ``RM_IHPSG13_*`` cells. Cells and area are counted
before the fanout repair, whose buffers are given apart, and the area is the Liberty area
of all cells and macros. Below the table the report groups the failing setup endpoints of
each run by the module instances where their paths start and end, and lists the
submodules of each run's top with their size, each counted once.
