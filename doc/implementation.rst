Implementation
==============

Huntite-TL and Huntite-DLL are implemented in ASAP7 at 425 MHz (2,353 ps)
with one clock, ``clk``. The whole of ``hnt_top`` is close to 490,000 cells
and 50 macros, and the whole of ``hnt_dll_top`` about 173,000 cells and 2
macros. The requirements (Verification and sign-off) let a block of more than
40,000 cells be laid out at reduced sizes or unit by unit, and both blocks
are far larger, so we synthesize and time each top whole, and lay out every
unit of both blocks on its own: the eight units of ``hnt_top`` and the nine
unit instances of ``hnt_dll_top``.

Flow
----

Three make targets run outside CI.

- ``make synth`` synthesizes the whole of ``hnt_top`` and then the whole of
  ``hnt_dll_top`` with the slow-corner RVT libraries and the macros' Liberty
  views, runs the reset checks below on each netlist, and reports the timing
  of every unit with ``syn/timing_report.py``. It fails while any endpoint of
  either block misses the clock or a reset check fails, and it runs the
  second block even when the first fails. ``make synth-tl`` and
  ``make synth-dll`` run one block each.
- ``make pnr`` takes each unit of both blocks in turn as a top of its own,
  with its own ports. It synthesizes the unit, lays it out under the stock
  OpenROAD flow scripts on the ``asap7`` platform, checks both the
  synthesized and the routed netlist against the RTL by equivalence
  checking, and then reads the reports of every unit with
  ``syn/layout/read_reports.py``. It fails unless all 17 units were laid out
  and every one meets every goal below.
- ``make gatesim`` runs the gate-level tests on the netlist of ``make synth``.

Every unit is laid out from one flow configuration, ``syn/layout/config.mk``,
and one constraint file, ``syn/hnt_top.sdc``, the same that ``make synth``
reads. Besides that configuration, the make fragment passes the flow only
the unit's name, its netlist, its work folder and the number of cores. The
tools behind each step are listed in ``tools/README.rst``.

The units of ``hnt_top`` are read from its macro file list. ``hnt_dll_top``
holds two instances of ``hnt_dll_lcrc``, one per direction with its own
parameters, so its units are read from ``syn/layout/hnt_dll_units.f``, which
adds ``hnt_dll_lcrc_rx``. That wrapper instantiates ``hnt_dll_lcrc`` with the
receive lane type and ``Insert`` at 0, as ``u_lcrc_rx`` does, and brings out
every port. ``hnt_dll_lcrc`` itself is laid out with its defaults, those of
``u_lcrc_tx``.

.. list-table::
   :header-rows: 1

   * - Block
     - Units laid out (instance in the top)
   * - Huntite-TL
     - ``hnt_rx_parse`` (``u_rx_parse``), ``hnt_rx_fc`` (``u_rx_fc``),
       ``hnt_completer`` (``u_completer``), ``hnt_tx_req`` (``u_tx_req``),
       ``hnt_tx_arb`` (``u_tx_arb``), ``hnt_tag_cpl`` (``u_tag_cpl``),
       ``hnt_cfg_ctl`` (``u_cfg_ctl``), ``hnt_msg_err`` (``u_msg_err``)
   * - Huntite-DLL
     - ``hnt_dll_ctl`` (``u_ctl``), ``hnt_dll_rx_dllp`` (``u_rx_dllp``),
       ``hnt_dll_fc`` (``u_fc``), ``hnt_dll_tx_frame`` (``u_tx_frame``),
       ``hnt_dll_lcrc`` (``u_lcrc_tx``), ``hnt_dll_replay`` (``u_replay``),
       ``hnt_dll_lcrc_rx`` (``u_lcrc_rx``), ``hnt_dll_rx_check``
       (``u_rx_check``), ``hnt_dll_tx_mux`` (``u_tx_mux``)

Outside these units lie only the reset synchronizers, a few flip-flops of
``hnt_top``'s own level and the glue logic between units, which ``make
synth`` times with the rest of each top.

Constraints
~~~~~~~~~~~

Every port but ``clk`` has a maximum delay of 30% of the period (706 ps) and
a minimum delay of 5% (118 ps), on inputs and outputs alike. A unit's ports
get the same budget as the ports of ``hnt_top``, so a path from a unit input
to a unit output has 40% of the period. Paths that cross from one unit into
another are therefore timed in full only by ``make synth``.

The reset port ``rst_n`` has the same delays, but it means one thing at a
top and another at a unit.

- At ``hnt_top`` and ``hnt_dll_top``, ``rst_n`` is asynchronous, and its
  release need not meet any timing to ``clk``. Of all flip-flops it may reset
  only the two of the reset synchronizer ``u_rst_sync``, whose output resets
  the rest. Their recovery and removal against ``rst_n`` are not timed. The
  first stage may go metastable and the second resolves it, and the second
  stage samples the first stage's output, which is still zero at the edge
  that races the release. This is the only exception at a top, so the paths
  from ``rst_n`` to the outputs that it gates are timed with the port delays.
- At a unit laid out on its own, ``rst_n`` is the synchronized reset, which
  comes from a flip-flop on ``clk``. The reset tree is not buffered before
  placement, so ``rst_n`` is a false path up to the clock tree step. The
  flow's hook before clock tree synthesis (``syn/layout/reset_timing.tcl``)
  removes the false path, and from then on recovery and removal at every
  flip-flop of the unit are timed with the port delays of ``rst_n``, and
  repaired like any other path.

The constraint file tells a top from a unit by whether ``u_rst_sync`` is
present.

Reset timing of the tops
~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis times recovery but not removal, because it times no hold, and it
takes the synchronized reset as if the layout had already buffered its net.
``make synth-tl`` and ``make synth-dll`` (both run by ``make synth``)
therefore pass the netlist to the router's timer with the same libraries
(``syn/reset_checks.tcl``), which

- lists every flip-flop whose asynchronous reset or set pin ``rst_n``
  reaches, and whether only buffers and inverters lie on the way, and
- buffers the netlist for slew and load as the layout's first repair does,
  without placement or wires, and then times recovery and removal at every
  asynchronous pin in use of a flip-flop outside the units and the
  synchronizer, with an ideal clock.

The buffering is needed because in the netlist of b178fe8 one buffer drives
the whole synchronized reset of ``hnt_top`` (17,973 asynchronous reset and
set pins). ``syn/timing_report.py`` prints both results in sections of their
own. It fails if a report is missing, empty or without its closing line, or
holds a line it does not understand, or if the summary or a reset report
holds a second line for the same figure, unless the summary names one of the
two tops and gives ``clk`` a period of 2,353 ps, unless ``rst_n`` reaches
exactly the two flip-flops of ``u_rst_sync`` through buffers alone, if a pin
in use has no recovery or no removal check or one that starts at ``rst_n``,
or if a slack is negative (``-0.0`` included). It also fails if no path was
timed, and with ``--require-met``, as ``make synth`` calls it, if any
endpoint misses the clock.

Recovery and removal are timed as follows.

.. list-table::
   :header-rows: 1

   * - Flip-flops
     - Recovery
     - Removal
     - Step
   * - Each unit of ``hnt_top`` and ``hnt_dll_top``, laid out on its own
     - After the clock tree, with the port delays of ``rst_n``, at both
       corners
     - The same
     - ``make pnr``
   * - Those of ``hnt_top`` and ``hnt_dll_top`` outside the units and the
       synchronizer
     - On the buffered netlist, slow corner
     - The same
     - ``make synth``, ``make synth-dll``
   * - The two of ``u_rst_sync`` in each top
     - Not timed (asynchronous release)
     - Not timed
     -

No top is laid out whole, so the reset tree from the synchronizer to the
units' ``rst_n`` ports is not timed after layout. The units' layouts assume
that it delivers the synchronized reset within the port delays, between 5%
and 30% of the period after the clock edge.

Corners and macros
~~~~~~~~~~~~~~~~~~

The layout times setup and hold at two corners, the slow one (``WC``, SS,
0.63 V, 100 C) and the fast one (``BC``, FF, 0.77 V, 25 C). Synthesis and the
reset checks of the tops use the slow corner only. The macros
(``fakeram7_64x256``, ``fakeram7_256x256``, ``fakeregfile_64x64``,
``fakeregfile_128x64``) come with one Liberty view, which serves at both
corners. ``fakeram7_256x256`` holds the replay buffer of ``hnt_dll_replay``.
They are placed by the flow's macro placer with a halo of 2 um.

``hnt_tag_cpl`` is the one unit with its own floorplan settings, kept in the
same configuration under its name. Its core is sized for 30% utilization
instead of 40%, and its macros get the platform's halo of 10 um. At 38af4dc,
when the unit had 34 macros, 40% and a 2 um halo left router violations,
most of them on M4, the layer of the macros' pins.

Pins
~~~~

Several units are small behind wide ports (``hnt_msg_err`` has 2,563 pins on
about 425 um2 of cells). Pins take every track of M4 and M6 on the left and
right edges and of M5 and M7 on the top and bottom ones, so the die does not
have to grow for them.

Goals and reports
~~~~~~~~~~~~~~~~~

A unit meets its goals when every net is routed (no open in the wiring
check), the router reports no DRC violation, no setup or hold slack is
negative at either corner after routing (with extracted parasitics), and
both equivalence checks exit with 0. The flow's hook at the final report
(``syn/layout/signoff.tcl``) writes the clock and its period, the slacks of
each corner to a tenth of a femtosecond, the failing endpoints of each corner
and side, the count of asynchronous pins in use with the counts of those that
have a recovery and a removal check, area, utilization, power and the wiring
check.

``syn/layout/read_reports.py`` fails a unit, and ``make pnr`` with it,

- if a report is missing or empty or holds a line it does not understand,
  or if the sign-off, area, time or equivalence report holds a second line
  for a figure or a check,
- unless ``clk`` is the one clock and its period is 2,353 ps,
- if a corner and side has no timed path, if a slack is negative, or if an
  endpoint is marked violated, whatever its rounded slack,
- unless every asynchronous pin in use has both a recovery and a removal
  check, which shows that the hook before the clock tree put them back,
- unless the router reports zero violations, the wiring check finds no open,
  and both equivalence checks exit with 0.

``make pnr`` also fails unless ``PNR_UNITS`` names every unit of both blocks,
and the reader fails unless it read all 17.

Running a unit
~~~~~~~~~~~~~~

``make pnr-unit PNR_UNIT=hnt_rx_fc`` lays out one unit, and
``read_reports.py`` without ``--require-met`` reads any set of unit folders.
``PNR_JOBS`` sets how many units ``make pnr`` runs at once (1 by default,
one unit after another), each with ``PNR_CORES`` cores (4). Units start
in the order of ``PNR_UNITS``, which may reorder them but must name all 17,
so with two jobs the longest, ``hnt_tag_cpl``, should come first:

.. code-block:: sh

   make pnr PNR_JOBS=2 PNR_CORES=4 PNR_UNITS="hnt_tag_cpl hnt_dll_replay hnt_cfg_ctl hnt_msg_err hnt_rx_parse hnt_completer hnt_tx_req hnt_tx_arb hnt_rx_fc hnt_dll_ctl hnt_dll_rx_dllp hnt_dll_fc hnt_dll_tx_frame hnt_dll_lcrc hnt_dll_lcrc_rx hnt_dll_rx_check hnt_dll_tx_mux"

The call then takes ``PNR_JOBS`` times ``PNR_CORES`` cores. A unit that
fails does not stop the others. The summary then reads the reports of every
unit, and the call fails unless every unit meets every goal. Each unit works
in ``build/pnr/UNIT`` with the flow's own ``logs``, ``reports``, ``results``
and ``objects`` folders, the unit's synthesis in ``synth`` and the
equivalence jobs in ``eq``. The flow copies the unit's netlist as its
synthesis result, so a later call of the flow's make on the same folder
redoes every stage unless it is given ``-o`` with the full paths of
``results/asap7/UNIT/base/1_2_yosys.v`` and ``1_2_yosys.sdc``.

Results
-------

Layout of each unit
~~~~~~~~~~~~~~~~~~~

All 17 units of both blocks were laid out by a plain ``make pnr`` in a
clean clone at commit 2c0372b, one unit after another with four cores each.
The call exited with 0 after 3,344 s, and every unit meets every goal. The
machine also ran two syntheses of both tops and the gate-level tests during
the first half of the call. The commits after 2c0372b change only the report
readers, the end line of the synthesis summary, the number of decimals of the
slacks in the reset reports, and documents, so no layout was run again after
them. The readers at 1f5e746 read the same unit folders and synthesis reports
again, passed them and gave the same figures. Slacks are in picoseconds after
routing, with parasitics extracted from the routed wires. Cells are those of
the unit's synthesis, and area is that of every cell but fillers after
layout.
The summary of ``make pnr`` also gives power at both corners, the flow's
estimate at its default activity.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Utilization
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Equivalence (synthesized, routed)
     - Wall time (s)
   * - ``hnt_cfg_ctl``
     - 852
     - 0
     - 202
     - 55%
     - +870.6
     - +55.0
     - +906.5
     - +45.4
     - 0
     - 0, 0
     - 69
   * - ``hnt_msg_err``
     - 2,491
     - 0
     - 425
     - 56%
     - +575.4
     - +62.7
     - +795.4
     - +41.2
     - 0
     - 0, 0
     - 79
   * - ``hnt_rx_parse``
     - 11,212
     - 0
     - 2,072
     - 48%
     - +551.8
     - +27.8
     - +751.6
     - +30.0
     - 0
     - 0, 0
     - 84
   * - ``hnt_completer``
     - 30,205
     - 0
     - 4,994
     - 47%
     - +520.1
     - +36.4
     - +741.8
     - +24.8
     - 0
     - 0, 0
     - 142
   * - ``hnt_tx_req``
     - 38,602
     - 0
     - 6,214
     - 44%
     - +488.7
     - +37.0
     - +726.0
     - +29.8
     - 0
     - 0, 0
     - 135
   * - ``hnt_tx_arb``
     - 57,329
     - 24
     - 16,490
     - 48%
     - +170.7
     - +25.6
     - +571.8
     - +23.9
     - 0
     - 0, 0
     - 365
   * - ``hnt_rx_fc``
     - 94,617
     - 8
     - 17,430
     - 44%
     - +387.2
     - +40.5
     - +703.4
     - +6.2
     - 0
     - 0, 0
     - 317
   * - ``hnt_tag_cpl``
     - 284,053
     - 18
     - 71,580
     - 33%
     - +54.4
     - +47.1
     - +507.0
     - +9.8
     - 0
     - 0, 0
     - 1,189
   * - ``hnt_dll_ctl``
     - 676
     - 0
     - 133
     - 55%
     - +873.6
     - +70.3
     - +1,272.0
     - +42.5
     - 0
     - 0, 0
     - 50
   * - ``hnt_dll_rx_dllp``
     - 2,019
     - 0
     - 338
     - 49%
     - +993.9
     - +67.8
     - +1,339.1
     - +41.4
     - 0
     - 0, 0
     - 52
   * - ``hnt_dll_fc``
     - 5,855
     - 0
     - 922
     - 44%
     - +467.6
     - +62.2
     - +860.1
     - +45.2
     - 0
     - 0, 0
     - 69
   * - ``hnt_dll_tx_frame``
     - 13,676
     - 0
     - 2,088
     - 45%
     - +503.0
     - +61.7
     - +773.4
     - +35.6
     - 0
     - 0, 0
     - 98
   * - ``hnt_dll_lcrc``
     - 16,405
     - 0
     - 2,716
     - 45%
     - +1,072.0
     - +34.7
     - +1,438.2
     - +22.7
     - 0
     - 0, 0
     - 110
   * - ``hnt_dll_replay``
     - 99,858
     - 2
     - 21,484
     - 43%
     - +139.3
     - +66.1
     - +546.4
     - +14.4
     - 0
     - 0, 0
     - 338
   * - ``hnt_dll_lcrc_rx``
     - 16,730
     - 0
     - 2,763
     - 45%
     - +893.5
     - +33.3
     - +1,345.6
     - +25.3
     - 0
     - 0, 0
     - 113
   * - ``hnt_dll_rx_check``
     - 5,921
     - 0
     - 1,008
     - 46%
     - +794.0
     - +33.4
     - +867.3
     - +31.8
     - 0
     - 0, 0
     - 73
   * - ``hnt_dll_tx_mux``
     - 2,228
     - 0
     - 453
     - 54%
     - +294.3
     - +41.6
     - +641.0
     - +37.8
     - 0
     - 0, 0
     - 60

No endpoint fails at either corner, and every net is routed (no open in the
wiring check). In every unit each asynchronous pin in use has a recovery
and a removal check (14,201 pins in ``hnt_tag_cpl``). The tightest figures
are the slow-corner setup slack of ``hnt_tag_cpl`` (+54.4 ps) and of
``hnt_dll_replay`` (+139.3 ps) and the fast-corner hold slack of
``hnt_rx_fc`` (+6.2 ps). No unit of Huntite-DLL needed layout settings of
its own, not even ``hnt_dll_replay`` with its two ``fakeram7_256x256``
macros.

Layout settings of ``hnt_tag_cpl``
""""""""""""""""""""""""""""""""""

The unit's settings (a core of 30%, a placement density of 0.45 and a macro
halo of 10 um) replace the 40%, 0.60 and 2 um of the other units. With a
placement density of 0.60, the router left violations on M4 both with a core
of 30% (3efb8bd, shorts beside the power straps) and with one of 24%
(f45ced3). The lower density at b1d9d1f left none.

With these settings the router still left violations on M4 at dbcfe2d, at two
signal pins of a macro and the power straps beside them, and none at 95e9af1,
1f207ca or 2c0372b. The macro pins of this unit sit close to what the router
can close beside the power straps.

Checking that a row still holds
"""""""""""""""""""""""""""""""

A row stays valid at a later commit as long as the RTL of the unit, the
block's package and the flow's settings are those of 2c0372b. The unit's
netlist is built from these files alone (the synthesis reads the whole file
list, but only the unit's hierarchy enters its netlist).

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL besides ``rtl/hnt_pkg.sv``
   * - ``hnt_cfg_ctl``
     - ``rtl/ctl/hnt_cfg_ctl.sv``
   * - ``hnt_msg_err``
     - ``rtl/ctl/hnt_msg_err.sv``
   * - ``hnt_rx_parse``
     - ``rtl/rx/hnt_rx_parse.sv``, ``hnt_rx_parse_hdr.sv``,
       ``hnt_rx_parse_pkg.sv``
   * - ``hnt_completer``
     - ``rtl/rx/hnt_completer.sv``, ``hnt_completer_ctx.sv``,
       ``hnt_completer_form.sv``, ``hnt_completer_issue.sv``,
       ``hnt_completer_pkg.sv``, ``hnt_completer_post.sv``,
       ``hnt_completer_window.sv``, ``rtl/common/hnt_skid.sv``
   * - ``hnt_rx_fc``
     - ``rtl/rx/hnt_rx_fc.sv``, ``hnt_rx_fc_credit.sv``,
       ``hnt_rx_fc_pair_fifo.sv``, ``hnt_rx_fc_pdata.sv``,
       ``hnt_append.sv``, ``rtl/common/hnt_fifo.sv``,
       ``hnt_ram_1r1w.sv``, ``rtl/macros/fakeregfile_64x64.sv``,
       ``fakeregfile_128x64.sv``
   * - ``hnt_tx_req``
     - the files of ``rtl/tx/hnt_tx_req.f``, ``rtl/common/hnt_fifo.sv``
   * - ``hnt_tx_arb``
     - the files of ``rtl/tx/hnt_tx_arb.f``, with the wrappers and macro
       models they use
   * - ``hnt_tag_cpl``
     - the files of ``rtl/tag/hnt_tag_cpl.f``, with the wrappers and macro
       models they use
   * - ``hnt_dll_ctl``, ``hnt_dll_rx_dllp``, ``hnt_dll_fc``,
       ``hnt_dll_tx_frame``, ``hnt_dll_tx_mux``
     - the files of the unit's list in ``rtl/dll/``, with
       ``rtl/dll/hnt_dll_pkg.sv`` in place of ``rtl/hnt_pkg.sv``
   * - ``hnt_dll_lcrc``, ``hnt_dll_lcrc_rx``
     - the files of ``rtl/dll/hnt_dll_lcrc.f`` and
       ``rtl/dll/hnt_dll_pkg.sv``, and for ``hnt_dll_lcrc_rx`` its wrapper
       in ``syn/layout/``
   * - ``hnt_dll_replay``
     - the files of ``rtl/dll/hnt_dll_replay.f`` and
       ``rtl/dll/hnt_dll_pkg.sv``, with ``rtl/common/hnt_fifo.sv``,
       ``hnt_ram_1p.sv``, ``hnt_ram_1r1w.sv`` and the macro models they use
   * - ``hnt_dll_rx_check``
     - the files of ``rtl/dll/hnt_dll_rx_check.f`` and
       ``rtl/dll/hnt_dll_pkg.sv``

The flow's settings are ``syn/hnt_top.sdc``, ``syn/layout/``, the top
``Makefile`` (which sets the units' file lists), and the make fragments and
script in ``tools/`` (``tools.mk``, ``synth.mk``, ``synth.tcl``, ``pnr.mk``,
``router``). The command below, run in a clone, lists the files that changed
after the rows were measured:

.. code-block:: sh

   git diff --stat 2c0372b HEAD -- rtl syn Makefile tools/tools.mk tools/synth.mk tools/synth.tcl tools/pnr.mk tools/router

A change to ``rtl/hnt_pkg.sv`` touches every row of Huntite-TL, one to
``rtl/dll/hnt_dll_pkg.sv`` every row of Huntite-DLL, and one to the flow's
settings every row. A change to a unit's own files touches that row alone,
and the unit must then be laid out again with
``make pnr-unit PNR_UNIT=UNIT``. Changes to the report readers
(``syn/timing_report.py``, ``syn/layout/read_reports.py`` and their common
``syn/report_common.py``) or to the summary lines of the synthesis script
touch no netlist, and the reader is run again on the unit folders.

Synthesis of the whole design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth``. The target is no negative slack at 425 MHz at the
slow corner, on the netlist as synthesis writes it, before the layout buffers
its wide nets.

Both tops are built for speed. At a given clock a balanced build trades for
area all the time that its own estimate of the layout leaves, and that
estimate counts the buffers that the layout will add to nets of tens to
hundreds of loads. The netlist as written then has no margin for those nets,
and the balanced builds of ``hnt_top`` up to and including 5788c74 missed the
clock, while the estimate was met wherever it was recorded. A build for speed
does not stop at the clock, so the same RTL meets it as written with room to
spare. The estimate then gives the period that the layout could reach, and
the report prints it in place of the estimate's slack. Units laid out on
their own keep the balanced build, because the layout buffers their nets
before any timing counts.

.. list-table::
   :header-rows: 1

   * - Top
     - Commit
     - Worst slack (ps)
     - Failing endpoints
     - Period estimated after repair (ps)
     - Cells
     - Area (um2)
     - Macros
   * - ``hnt_top``
     - b178fe8
     - +561.6
     - 0
     - 1,375.6
     - 489,663
     - 103,762.8
     - 50
   * - ``hnt_dll_top``
     - b178fe8
     - +805.5
     - 0
     - 990.1
     - 172,844
     - 31,009.0
     - 2

``make synth`` exited with 0 at b178fe8, after 347 s on 8 cores that also
ran layouts and gate-level tests. The worst path of ``hnt_top`` runs from
``u_completer.u_form.dw_ptr_q`` to ``split_q`` (24 levels, fan-out up to 37)
with +561.6 ps. The worst path of ``hnt_dll_top`` runs from ``rst_n``, which
gates ``err_event``, to that output port.

Reset checks of the tops
~~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth`` at b178fe8. Slacks are in picoseconds at the slow
corner, on the netlist after the buffering described under Reset timing of
the tops.

.. list-table::
   :header-rows: 1

   * - Top
     - Commit
     - Flip-flops whose reset pin ``rst_n`` reaches
     - Reset pins timed
     - Worst recovery
     - Worst removal
     - Result
   * - ``hnt_top``
     - b178fe8
     - ``u_rst_sync.sync_q[0]``, ``u_rst_sync.sync_q[1]``, through buffers
       alone
     - 3
     - +2,077.9 (``fc_late_valid_q`` from ``u_rst_sync.sync_q[1]``)
     - +234.7 (``fc_late_valid_q`` from ``u_rst_sync.sync_q[1]``)
     - passes
   * - ``hnt_dll_top``
     - b178fe8
     - ``u_rst_sync.sync_q[0]``, ``u_rst_sync.sync_q[1]``, through buffers
       alone
     - 0
     - none
     - none
     - passes

The three pins timed in ``hnt_top`` are the resets of ``fc_limit_valid_q``,
``fc_late_valid_q`` and ``rx_in_tlp_q``, which the synchronized reset clears,
and all three have the slacks above. Their set pins are tied off. The other
flip-flops of the top's own level have no reset or are in code that synthesis
skips, the two of the credit stage that hold strobes taken during reset among
them. ``hnt_dll_top`` has no flip-flop outside its units and the
synchronizer.

What was not run
----------------

- Neither top is laid out whole, so paths between units are timed only by
  ``make synth``, before layout. So is the reset tree from the synchronizer
  to the units, whose recovery and removal at the top's own flip-flops are
  timed only on the netlist buffered without placement, at the slow corner.
- The units are laid out from a balanced synthesis of their own, while
  ``make synth`` builds each top for speed, so the layouts are not of the
  netlists that ``make synth`` times.
- No equivalence check covers a whole top. Each unit's synthesized and routed
  netlists are checked against its RTL.
- No DRC deck beyond the router's own checks is run, and no LVS.
- Power is the flow's estimate without switching activity from a test.
- ``gate_random_mixed_s11`` ends at its one-hour time-out in
  ``make gatesim``, and passes only when given more time (below). No
  gate-level test runs on ``hnt_dll_top``.

The readers of the reports have limits of their own.

- That every port has a minimum and a maximum delay is set by the
  constraint file for all ports at once, and is not checked port by port in
  the reports.
- ``reset_top.rpt`` with every pin written as tied off would read like a top
  with no flip-flop of its own, which ``hnt_dll_top`` is.
- Of ``paths.rpt`` only the first path is checked against the worst slack,
  so a report cut after a whole path still reads.
- A repeated line in a list of endpoints is refused only when the endpoint
  fails with a slack other than zero, because the failing slacks must add up
  to the total negative slack. Of a power report the last total line is
  taken.
- The route log is read up to the router's last violation count and the end
  of detailed routing, so a log cut after that still reads.
- The walk from ``rst_n`` in ``reset_port.rpt`` stops at asynchronous pins,
  so it does not list flip-flops whose data input ``rst_n`` reaches. Such
  paths are timed as data paths with the port delays of ``rst_n``.

Gate-level simulation
---------------------

``make gatesim`` runs the synthesized netlist of the whole of ``hnt_top``
(from ``make synth``) with the kit's cell models, without their timing, and
with the macros' simulation models of ``rtl/macros``. A generated shell puts
the RTL's port list around the netlist, so the top-level testbench runs on it
unchanged. The netlist is built with ``TimeoutShift`` 0, while the testbench
asks for 16. None of the tests below runs into a completion timeout, so this
changes no result, and the shell prints a note.

The test list is ``syn/gate/tests.txt``, and ``GATE_TESTS`` can name another
list in the same form.

- ``gate_reset_from_x`` starts the whole netlist from unknown values, holds
  every input at a known idle value, and checks that every control output
  (valids, readies, acknowledges, starts and ends, credit counts, error
  events) is known in every cycle of reset and of the 32 cycles after it,
  with the link down and then up. Data outputs are qualified by these and are
  not checked. The bench is ``syn/gate/hnt_gate_reset_tb.sv``. It declares
  the signals on the ports of ``hnt_top`` through ``dv/tb/hnt_tb_ports.svh``,
  the same include as the top-level testbench.
- ``gate_dma_read_loop``, ``gate_dma_write``, ``gate_bar_rw`` and
  ``gate_random_mixed_s11`` run the top-level tests of the same names and
  seeds on the netlist, from a random two-state start drawn from the seed.
- ``gate_random_short_s11`` runs ``random_mixed`` with seed 11 cut from 300
  random steps to 40, which is 2,915 cycles on the netlist (below) instead
  of the 22,339 that ``random_mixed_s11`` takes in ``make test`` (CI run at
  b61ce9a).
  The 40 steps end with the test's first random change of the configuration
  (every 40th step), and the reference model checks 1,242 transactions where
  the test asks for at least 200. The testbench sets the number of steps
  inside the test, so ``make gatesim`` writes a copy of ``dv/tb/hnt_tb.sv``
  with ``syn/gate/make_random_tb.py``, in which the number comes from
  ``+RANDOM_STEPS`` (300 when it is not given) and every other line,
  checks included, is unchanged. The script stops if the call it replaces is
  not found exactly once.

The copy with 300 steps has not been run against ``random_mixed_s11`` on the
present RTL.

Results at b178fe8
~~~~~~~~~~~~~~~~~~

Measured by ``make gatesim GATE_JOBS=2`` with a list that holds every test
of ``syn/gate/tests.txt`` but ``gate_random_mixed_s11``, on the netlist of
``make synth`` built for speed (489,663 cells). The tests ran on the
netlist of an earlier ``make synth`` run, from a tree whose reports have the
form of 2c0372b. The RTL, constraints, testbench and gate-level scripts are
the same at 2c0372b and b178fe8, and ``make synth`` at b178fe8 wrote the
same netlist byte for byte. The machine also ran the layouts of ``make pnr``
and a synthesis at the same time. The call exited with 0 after 1,176 s.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Result
     - Wall time (s)
   * - ``gate_reset_from_x``
     - 40
     - pass
     - 3
   * - ``gate_dma_read_loop``
     - 129
     - pass
     - 141
   * - ``gate_dma_write``
     - 1,515
     - pass
     - 494
   * - ``gate_bar_rw``
     - 420
     - pass
     - 201
   * - ``gate_random_short_s11``
     - 2,915
     - pass
     - 833

``gate_random_short_s11`` checked 1,242 transactions, and its change of
configuration was acknowledged in cycle 2,552.
``gate_random_mixed_s11`` needs more than the hour that each gate-level
test is given. At 1f5e746 we ran it alone on the same netlist with
``make gatesim GATE_TIMEOUT=12600`` and a list that holds only that test, on
an otherwise idle machine. It passed in 4,827 s (22,339 cycles, about 0.2 s
per cycle) and gave the same summary as ``random_mixed_s11`` in ``make test``
(CI run at b61ce9a): 1,944 write TLPs, 561 read TLPs and 8,732 checked
transactions. With the default time-out it stays in the list as a known
failure (``dv/known_failures.txt``), and a test of that list that fails does
not make ``make gatesim`` fail.

In a run recorded at 0fb4bd7, the reset check was applied to a copy of the
RTL whose configuration state machine had lost its reset value, and it
failed there with unknown control outputs, so the check can fail. That run
has not been repeated with the present bench.
