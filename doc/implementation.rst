Implementation
==============

Huntite-TL is implemented in ASAP7 at 425 MHz (2,353 ps) with one clock,
``clk``. The whole of ``hnt_top`` is close to 400,000 cells and over 60
macros, far past what the layout flow takes in reasonable time, so we
synthesize and time the whole design, and lay out each unit on its own.

Flow
----

Three make targets run outside CI.

- ``make synth`` synthesizes the whole of ``hnt_top`` with the slow-corner
  RVT libraries and the macros' Liberty views, and reports the timing of every
  unit with ``syn/timing_report.py``. It fails while any endpoint misses the
  clock.
- ``make pnr`` takes each unit in turn as a top of its own, with its own
  ports. It synthesizes the unit, lays it out under the stock OpenROAD flow
  scripts on the ``asap7`` platform, checks both the synthesized and the
  routed netlist against the RTL by equivalence checking, and then reads the
  reports of every unit with ``syn/layout/read_reports.py``. It fails unless
  every unit meets every goal below.
- ``make gatesim`` runs the gate-level tests on the netlist of ``make synth``.

Every unit is laid out from one flow configuration, ``syn/layout/config.mk``,
and one constraint file, ``syn/hnt_top.sdc``, the same that ``make synth``
reads. The make fragment sets only the unit's name and its netlist. The tools
behind each step are listed in ``tools/README.rst``.

Constraints
~~~~~~~~~~~

Every port but ``clk`` has a maximum delay of 30% of the period (706 ps) and
a minimum delay of 5% (118 ps), on inputs and outputs alike. A unit's ports
get the same budget as the ports of ``hnt_top``, so a path from a unit input
to a unit output has 40% of the period. Paths that cross from one unit into
another are therefore timed in full only by ``make synth``.

The reset tree is not buffered before placement, so ``rst_n`` is a false path
up to the clock tree step. The flow's hook before clock tree synthesis
(``syn/layout/reset_timing.tcl``) removes the false path, and from then on
recovery and removal at every flip-flop are timed with the port delays of
``rst_n``, and repaired like any other path.

Corners and macros
~~~~~~~~~~~~~~~~~~

Every step of the flow times setup and hold at two corners, the slow one
(``WC``, SS, 0.63 V, 100 C) and the fast one (``BC``, FF, 0.77 V, 25 C). The
macros (``fakeram7_64x256``, ``fakeregfile_64x64``,
``fakeregfile_128x64``) come with one Liberty view, which serves at both
corners. They are placed by the flow's macro placer with a halo of 2 um.

``hnt_tag_cpl`` is the one unit with its own floorplan settings, kept in the
same configuration under its name. Its core is sized for 30% utilization
instead of 40%, and its macros get the platform's halo of 10 um. At 40% and
2 um the router left 725 violations. Of these, 686 were on M4, the layer of
the macros' pins, and 686 involved a macro or a power net.

Pins
~~~~

Several units are small behind wide ports (``hnt_msg_err`` has 2,560 pins on
about 430 um2 of cells). Pins take every track of M4 and M6 on the horizontal
edges and of M5 and M7 on the vertical ones, so the die does not have to grow
for them.

Goals and reports
~~~~~~~~~~~~~~~~~

A unit meets its goals when every net is routed (no open in the wiring
check), the router reports no DRC violation, no setup or hold slack is
negative at either corner after routing (with extracted parasitics), and
both equivalence checks exit with 0. The flow's hook at the final report
(``syn/layout/signoff.tcl``) writes the slacks of each corner, the failing
endpoints, area, utilization, power and the wiring check. The reader fails on
a missing report or a line it does not understand.

Running a unit
~~~~~~~~~~~~~~

``make pnr-unit PNR_UNIT=hnt_rx_fc`` runs one unit, and ``PNR_UNITS`` picks
the units of ``make pnr``. Each unit works in ``build/pnr/UNIT`` with the
flow's own ``logs``, ``reports``, ``results`` and ``objects`` folders, the
unit's synthesis in ``synth`` and the equivalence jobs in ``eq``. The flow
copies the unit's netlist as its synthesis result, so a later call of the
flow's make on the same folder redoes every stage unless it is given
``-o`` with the full paths of ``results/asap7/UNIT/base/1_2_yosys.v`` and
``1_2_yosys.sdc``.

Results
-------

Layout of each unit
~~~~~~~~~~~~~~~~~~~

Seven units meet their goals with the RTL of the release, and
``hnt_tag_cpl`` misses its setup goal at the slow corner by 15.9 ps. The rows
were measured on four commits, and each row's RTL and flow settings are
unchanged from its commit to the release (see the check below). Five units
were laid out at commit 30f8855 of the main branch, in one call:

.. code-block:: sh

   make pnr PNR_UNITS="hnt_cfg_ctl hnt_msg_err hnt_rx_parse hnt_completer hnt_rx_fc" PNR_CORES=4

It ran on a shared machine under a load of about 40 to 60 on 8 cores, with
synthesis and gate-level simulation of the whole design beside it. The other
three were laid out one by one with ``make pnr-unit PNR_UNIT=UNIT``:
``hnt_tx_req`` at 69759b9 with ``PNR_CORES=2`` and ``hnt_tx_arb`` at 5084484
with ``PNR_CORES=4``, both under a load of 20 to 50, and ``hnt_tag_cpl``
three times with the release RTL, each with ``PNR_CORES`` 4 or 8.

.. list-table::
   :header-rows: 1

   * - ``hnt_tag_cpl`` settings
     - Commit
     - Router violations
     - WC setup (ps)
     - BC hold (ps)
   * - core at 30%, placement density 0.60
     - 3efb8bd
     - 291 (M4, shorts beside the power straps)
     - not reported (the extraction refused the layout)
     - not reported
   * - core at 24%, placement density 0.60
     - f45ced3
     - 369 (all on M4)
     - +40.0
     - +4.3
   * - core at 30%, placement density 0.45
     - b1d9d1f
     - 0
     - -15.9 (2 endpoints)
     - +6.3

The last settings are kept, being the nearest to the goals. That run was
made from a tree whose ``rtl/``, ``syn/`` and ``tools/`` equal those of
b1d9d1f. The two failing endpoints are ``u_check.lane_q`` registers fed from
the unit's ``seg_i`` port, which carries 30% of the period as input delay.
The same registers fail the unit's synthesis before layout, so we read the
miss as the lower density lengthening a port path, not a path inside the
unit. The 24% layout gave +40.0 ps on the same corner.

Slacks are in picoseconds after routing, with parasitics extracted from the
routed wires. Cells are those of the unit's synthesis, and area is that of
every cell but fillers after layout. The summary of ``make pnr`` also gives
power at both corners, the flow's estimate at its default activity.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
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
   * - ``hnt_rx_parse``
     - 30f8855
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
     - 361
   * - ``hnt_rx_fc``
     - 30f8855
     - 93,663
     - 8
     - 17,487
     - 44%
     - +229.0
     - +56.5
     - +644.0
     - +5.7
     - 0
     - 0, 0
     - 1,434
   * - ``hnt_completer``
     - 30f8855
     - 29,985
     - 0
     - 4,938
     - 47%
     - +549.9
     - +33.8
     - +755.9
     - +25.8
     - 0
     - 0, 0
     - 554
   * - ``hnt_tx_req``
     - 69759b9
     - 38,476
     - 0
     - 6,179
     - 44%
     - +465.4
     - +38.1
     - +733.5
     - +26.4
     - 0
     - 0, 0
     - 404
   * - ``hnt_tx_arb``
     - 5084484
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
     - 1,030
   * - ``hnt_cfg_ctl``
     - 30f8855
     - 852
     - 0
     - 202
     - 55%
     - +870.5
     - +55.0
     - +906.5
     - +45.4
     - 0
     - 0, 0
     - 82
   * - ``hnt_msg_err``
     - 30f8855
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
     - 256
   * - ``hnt_tag_cpl``
     - b1d9d1f
     - 284,071
     - 18
     - 71,518
     - 33%
     - -15.9
     - +58.5
     - +505.0
     - +6.3
     - 0
     - 0, 0
     - 1,133

Every unit listed has every net routed (no open in the wiring check) and no
router DRC violation, and every unit but ``hnt_tag_cpl`` has no failing
endpoint at either corner and both equivalence checks passed (exit 0). The macros of ``hnt_rx_fc`` (8) and
``hnt_tx_arb`` (24) were placed by the flow's macro placer, and a separate
timing run of the routed ``hnt_tx_arb`` at 38af4dc showed paths to the
macros' pins timed at both corners. The five units at 30f8855 took 2,687 s of
wall time in all.

The RTL of ``hnt_cfg_ctl``, ``hnt_msg_err`` and ``hnt_rx_parse`` did not
change between 38af4dc and 30f8855, and their figures came out the same to
the last digit (the wall times aside), so the flow repeats its figures from
the same inputs. ``hnt_completer`` and ``hnt_rx_fc`` changed between the two
commits.

At 30f8855 ``hnt_rx_fc`` has the smallest hold slack of the five units at
the fast corner (+5.7 ps, against +12.7 ps at 38af4dc), and its setup slack at
the slow corner fell from +432.8 to +229.0 ps with the changes to
``hnt_rx_fc.sv`` and ``hnt_rx_fc_credit.sv`` between the two commits. Its
layout took 1,010 s of the unit's 1,434 s, against 605 s for the whole unit
at 38af4dc, under a similar load. The flow's steps peaked at 1.8 GB of memory
for this unit, and the equivalence checks at about 2.0 GB (sampled every
10 s).

Checking that a row still holds
"""""""""""""""""""""""""""""""

A row stays valid at a later commit as long as the RTL of the unit, the
package and the flow's settings are those of the commit it was measured at.
The unit's netlist is built from these files alone (the synthesis reads the
whole file list, but only the unit's hierarchy enters its netlist).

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

The flow's settings are ``syn/hnt_top.sdc``, ``syn/layout/``, and the
synthesis and layout make fragments and script in ``tools/`` (``synth.mk``,
``synth.tcl``, ``pnr.mk``, ``router``). The command below, run in a clone,
prints nothing when every file behind the five rows at 30f8855 is unchanged
at ``COMMIT``:

.. code-block:: sh

   git diff 30f8855 COMMIT -- rtl/hnt_pkg.sv \
     rtl/ctl/hnt_cfg_ctl.sv rtl/ctl/hnt_msg_err.sv \
     rtl/rx/hnt_rx_parse.sv rtl/rx/hnt_rx_parse_hdr.sv rtl/rx/hnt_rx_parse_pkg.sv \
     rtl/rx/hnt_completer.sv rtl/rx/hnt_completer_ctx.sv rtl/rx/hnt_completer_form.sv \
     rtl/rx/hnt_completer_issue.sv rtl/rx/hnt_completer_pkg.sv \
     rtl/rx/hnt_completer_post.sv rtl/rx/hnt_completer_window.sv rtl/common/hnt_skid.sv \
     rtl/rx/hnt_rx_fc.sv rtl/rx/hnt_rx_fc_credit.sv rtl/rx/hnt_rx_fc_pair_fifo.sv \
     rtl/rx/hnt_rx_fc_pdata.sv rtl/rx/hnt_append.sv \
     rtl/common/hnt_fifo.sv rtl/common/hnt_ram_1r1w.sv \
     rtl/macros/fakeregfile_64x64.sv rtl/macros/fakeregfile_128x64.sv \
     syn/hnt_top.sdc syn/layout \
     tools/synth.mk tools/synth.tcl tools/pnr.mk tools/router

A change to ``rtl/hnt_pkg.sv`` or to the flow's settings touches every row.
A change to a unit's own files touches that row alone, and the unit must
then be laid out again with ``make pnr-unit PNR_UNIT=UNIT``. For the other
three rows the same check runs from their own commits, with the unit's files
of ``rtl/tx/hnt_tx_req.f``, ``rtl/tx/hnt_tx_arb.f`` and ``rtl/tag/`` in
place of the list above. From each of 30f8855, 69759b9, 5084484 and f45ced3
to the release, ``git diff --stat COMMIT RELEASE -- rtl syn tools/synth.mk
tools/synth.tcl tools/pnr.mk tools/router`` lists only files of other units,
``rtl/hnt_top.sv`` (which no unit's netlist holds) and, for the first three,
the line of ``syn/layout/config.mk`` that applies to ``hnt_tag_cpl`` alone.

``hnt_tag_cpl`` took 73 s of synthesis, 686 s of layout and 374 s of
equivalence checking at b1d9d1f. The completion log's bank rule added 2,559
cells to the unit since f719bfd, where it met every goal at a core of 30%.

The units meet timing after layout where ``make synth`` shows them failing,
for two reasons. A unit's ports carry 30% of the period on each side, while
in ``hnt_top`` several of the failing paths cross from one unit into another
(for example from ``u_tx_arb`` into ``u_completer``). The synthesis report
also times the netlist before buffering, and the failing paths there have
fan-outs of 40 to 270, which the layout buffers. The synthesis estimate after
buffering and sizing is positive (+9.1 ps at 38af4dc). ``make synth`` stays
the measure for the whole design.

Synthesis of the whole design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth``. The target is no negative slack at 425 MHz at the
slow corner.

.. list-table::
   :header-rows: 1

   * - Commit
     - Worst slack (ps)
     - Total negative slack (ps)
     - Failing endpoints
     - Cells
     - Macros
     - Failing units
   * - dcaf6e5
     - -199.9
     - -8,258.2
     - 124
     - 357,434
     - 58
     - ``u_rx_fc``, ``u_tx_req``, ``u_tx_arb``
   * - 38af4dc
     - -309.3
     - -41,754.0
     - 554
     - 389,250
     - 66
     - ``u_tx_arb``, ``u_completer``, ``u_tag_cpl``, ``u_tx_req``
   * - 1d3d3a3
     - -338.0
     - -34,220.4
     - 567
     - 474,777
     - 50
     - ``u_rx_fc``, ``u_tag_cpl``, ``u_tx_arb``
   * - f719bfd
     - -256.3
     - -8,077.4
     - 94
     - 482,833
     - 50
     - ``u_tx_arb``, ``u_rx_fc``
   * - 30f8855
     - -256.3
     - -8,077.4
     - 94
     - 482,833
     - 50
     - ``u_tx_arb``, ``u_rx_fc``
   * - f832a6b
     - -15.0
     - -21.7
     - 2
     - 482,193
     - 50
     - ``u_tag_cpl``

The failing paths are fixed in the RTL of each unit. The clock is not
relaxed.

What was not run
----------------

- ``hnt_tag_cpl`` did not meet its goals with the release RTL in three
  attempts (table above). The best misses setup at the slow corner by
  15.9 ps on two port paths. It also failed at 38af4dc with the settings of
  the other units (725 router violations).
- ``make pnr`` did not run all eight units in one call at one commit. Each
  row's RTL and settings are those of the release, as the check above shows.
- The whole of ``hnt_top`` is not laid out, so paths between units are timed
  only by ``make synth``, before layout.
- No DRC deck beyond the router's own checks is run, and no LVS.
- Power is the flow's estimate without switching activity from a test.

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
  random steps to 40, which is 2,914 cycles at 30f8855 instead of 22,092.
  The 40 steps end with the test's first random change of the configuration
  (every 40th step), and the reference model checks 1,242 transactions where
  the test asks for at least 200. The testbench sets the number of steps
  inside the test, so ``make gatesim`` writes a copy of ``dv/tb/hnt_tb.sv``
  with ``syn/gate/make_random_tb.py``, in which the number comes from
  ``+RANDOM_STEPS`` (300 when it is not given) and every other line,
  checks included, is unchanged. The script stops if the call it replaces is
  not found exactly once.

The copy with 300 steps was run in the simulator on the RTL at 30f8855 with
seed 11, and gave the same cycle count (22,092) and the same counts of
checked transactions (8,730) as ``random_mixed_s11`` from the top-level list.

Results at f832a6b
~~~~~~~~~~~~~~~~~~

Measured by ``make gatesim GATE_TESTS=LIST`` with a list of the two tests
below, on the netlist of ``make synth`` at commit f832a6b (482,193 cells),
whose RTL is that of the release, under a load of about 20 to 30 on 8 cores.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Wall time (s)
   * - ``gate_reset_from_x``
     - pass
     - 8
   * - ``gate_dma_read_loop``
     - pass
     - 525

Results at 30f8855
~~~~~~~~~~~~~~~~~~

Measured by ``make gatesim GATE_TESTS=LIST`` with a list of the two tests
below, on the netlist of ``make synth`` at commit 30f8855 (482,833 cells), on
a shared machine under a load of about 40 to 60 on 8 cores, with the layout
of five units beside it. The other four tests were not run again at this
commit.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Result
     - Wall time (s)
   * - ``gate_reset_from_x``
     - 40
     - pass
     - 16
   * - ``gate_random_short_s11``
     - 2,914
     - pass
     - 2,762

``gate_random_short_s11`` gave the same cycle count, the same counts of
TLPs, and the same 1,242 checked transactions as the RTL, and its change of
configuration was acknowledged in the same cycle (2,552). It used 46 minutes
of its hour (0.95 s per cycle, start-up included), so under a heavier load
it can run into its time-out.

Results at 38af4dc
~~~~~~~~~~~~~~~~~~

Measured by ``make gatesim`` on the netlist of ``make synth`` at commit
38af4dc (389,250 cells), under a load of 45 to 70.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Result
     - Wall time (s)
   * - ``gate_reset_from_x``
     - 40
     - pass
     - 6
   * - ``gate_dma_read_loop``
     - 129
     - pass
     - 716
   * - ``gate_bar_rw``
     - 420
     - pass
     - 814
   * - ``gate_dma_write``
     - 1,515
     - pass
     - 1,380
   * - ``gate_random_mixed_s11``
     - 23,392
     - not run to the end
     - stopped after 171

The netlist runs at about one second per cycle, so ``gate_random_mixed_s11``
would need some six hours, well past the hour that each gate-level test is
given. It stays in the list and fails by its time-out (it is listed in
``dv/known_failures.txt``). ``gate_dma_write`` passed when run alone; its first
run beside another gate-level test was stopped by hand after 668 s.

The reset check was also run on a copy of the RTL whose configuration state
machine had lost its reset value, and failed there with unknown control
outputs in 10 of its 40 cycles, so the check can fail.
