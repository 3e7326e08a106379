Huntite-TL code coverage
========================

We measure line and branch coverage of the RTL with Verilator, because the
simulator counts neither. The testbenches are the ones the simulator runs: the
top-level testbench ``hnt_tb`` with the test lists of ``dv/tests/`` and the
unit testbenches of ``dv/unit/``. ``make coverage`` builds one model per
testbench top, runs every test of the lists with its own seed and plusargs,
merges the data of the passing tests and reports the files of ``rtl/`` only.
The goal is 90 % of the lines and 90 % of the branches of the whole design.

Flow
----

* Each testbench top is built once into ``build/coverage/<top>/`` with
  ``--binary --timing --assert --coverage-line --coverage-user`` and
  ``--x-assign unique --x-initial unique``, and compiled at ``-O0`` (see
  the last section). Each build uses two compiler jobs, and ``JOBS / 2``
  builds run at once, the top-level testbench first. Tests then run
  ``JOBS`` at a time.
* Each test runs with ``+verilator+seed+N`` for its seed and
  ``+verilator+rand+reset+2``, so every register starts from a random value.
  Verilator draws its own random sequence, so a seed does not replay the
  simulator's stimulus, and the coverage runs add stimulus of their own.
* A test passes when it exits cleanly and its last line is ``TEST PASSED``.
  Only passing tests are merged. A failing test in the known-issues list is
  reported and skipped, and any other failure fails the target.
* ``dv/coverage/coverage_report.py`` reads the merged data, applies the
  exclusions and prints a table per unit, the cover points and the least
  covered files. The full list of missed lines and branches is written to
  ``build/coverage/report.txt``, and annotated sources to
  ``build/coverage/annotated/``.

The target prints ``FIGURE coverage_line`` and ``FIGURE coverage_branch`` and
fails when either is below 90 %, when a cover point is missed, when an RTL
module has no coverage data, or when an exclusion matches nothing.

What is counted
~~~~~~~~~~~~~~~

* A line is a source line inside a procedural block (``always_ff``,
  ``always_comb``, functions). Verilator places no line point on a continuous
  assignment, so ``assign`` statements are not counted.
* A branch is an arm of an ``if``, a ``case`` item or an arm of a ``?:``,
  wherever it stands.
* A line is hit when any instance hit it in any passing test, in a unit
  testbench or at the top level. A branch is counted once for each
  parameterization of its module and is hit when any instance of that
  parameterization took it.
* A unit is the file list of ``rtl/`` that holds the file. Files of the shared
  list are reported as ``common``, and ``hnt_top.sv`` as ``hnt_top``.

Expression and toggle coverage are not measured.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one line each with
the files, the selector and the reason.

.. list-table::
   :header-rows: 1

   * - Files
     - What
     - Reason
   * - ``rtl/*``
     - Every ``ifndef SYNTHESIS`` region
     - Assertions and the helper logic that feeds them. The code is compiled
       out of synthesis, so it is no part of the netlist.

The macro simulation models of ``rtl/macros/`` are not in the default file
list and are not measured. They stand for the PDK's RAM macros.

Results
-------

``make coverage`` was run with ``JOBS=4`` at commit ``f719bfd``. It took
24 minutes of wall time on 8 cores that also ran CI and a layout, so the time
is an upper bound. The build of the top-level testbench took most of it, and
the target passed.

It merged all 163 passing tests. The two others (``nr1_line_burst`` and
``tag_cpl_bank_burst``) fail in the simulator too, are in the known-issues
list, and were reported and left out of the merge. No test fails under
Verilator alone. Lines and branches are those left after the exclusions.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - ``common``
     - 53 / 53
     - 100.0
     - 208 / 208
     - 100.0
   * - ``hnt_append``
     - 56 / 56
     - 100.0
     - 52 / 52
     - 100.0
   * - ``hnt_cfg_ctl``
     - 63 / 63
     - 100.0
     - 18 / 18
     - 100.0
   * - ``hnt_completer``
     - 423 / 423
     - 100.0
     - 142 / 142
     - 100.0
   * - ``hnt_msg_err``
     - 138 / 145
     - 95.2
     - 42 / 42
     - 100.0
   * - ``hnt_rx_fc``
     - 368 / 368
     - 100.0
     - 126 / 126
     - 100.0
   * - ``hnt_rx_parse``
     - 289 / 289
     - 100.0
     - 110 / 110
     - 100.0
   * - ``hnt_tag_cpl``
     - 824 / 827
     - 99.6
     - 258 / 262
     - 98.5
   * - ``hnt_top``
     - 34 / 36
     - 94.4
     - 14 / 16
     - 87.5
   * - ``hnt_tx_arb``
     - 723 / 730
     - 99.0
     - 381 / 416
     - 91.6
   * - ``hnt_tx_req``
     - 396 / 396
     - 100.0
     - 106 / 106
     - 100.0
   * - Total
     - 3,367 / 3,386
     - 99.4
     - 1,457 / 1,498
     - 97.3

The least covered files are these:

* ``hnt_tx_arb_drr.sv`` (116 of 123 lines, 43 of 56 branches). It misses the
  deficit of a passed class that went idle while positive, and some arms of
  the second choice of a cycle.
* ``hnt_top.sv`` (34 of 36 lines, 14 of 16 branches).
* ``hnt_msg_err.sv`` (138 of 145 lines). The ``default`` arms of the kind
  rotation and of the ready-flag select are never taken, because the kind
  holds one of its three legal values. They keep every index in range and
  cannot be reached from the ports.
* ``hnt_tag_table.sv`` (164 of 167 lines, 104 of 108 branches). Three
  encodings of ``cpl_timeout_range`` are never selected.
* ``hnt_tx_arb_queue.sv`` holds most of the other missed branches of
  ``hnt_tx_arb``, among them drop arms that a queue takes only with the
  matching ``DropAll`` value.

Cover points
------------

The cover points of the test plan are written as ``cover property``
statements on the ports of ``hnt_top`` in ``dv/coverage/hnt_cover_points.sv``.
The module is bound into ``hnt_top`` only in the coverage build of ``hnt_tb``.
It watches headers on both DLL ports, so it needs no internal signal.

An outstanding read is a Memory Read TLP sent and not yet ended by its last
completion. A completion is the last one when its Byte Count fits in its own
payload or when it carries no data. An open write is a DMA write request
accepted and not yet answered by a done response with its id. The size of
each open id is kept, so that open 4 KB writes (at least 4,096 bytes) and open
16-byte writes (completion-queue entries) are counted apart. FLR and link down
clear the counts.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Condition
     - Hits
   * - ``rx_two_starts``
     - Two TLPs start in one receive beat.
     - 1,256
   * - ``rx_two_cpl_starts``
     - Two completions start in one receive beat.
     - 464
   * - ``tx_end_then_start``
     - A transmitted TLP ends in lane 0 and the next starts in lane 1.
     - 11,199
   * - ``tx_wait_on_end``
     - ``tx_wait`` holds a beat that ends a TLP.
     - 22,585
   * - ``tx_ur_completion``
     - A UR completion is sent.
     - 210
   * - ``err_malformed`` to ``err_fc_protocol``
     - Each of the eight bits of ``err_event`` pulses.
     - 2 to 398 each
   * - ``cfg_mps_change_busy``
     - An MPS change is acknowledged while a DMA write is open.
     - 11
   * - ``cfg_mrrs_change_busy``
     - An MRRS change is acknowledged while a read is outstanding.
     - 9
   * - ``cfg_rcb_change_busy``
     - An RCB change is acknowledged while a read is outstanding.
     - 10
   * - ``cfg_bme_clear_busy``
     - ``bme`` is cleared while DMA traffic is open.
     - 16
   * - ``flr_busy``
     - FLR is acknowledged while DMA traffic is open.
     - 16
   * - ``link_down_busy``
     - The link goes down while DMA traffic is open.
     - 12
   * - ``dma_write_aborted``
     - A write done response has ``aborted`` set.
     - 129
   * - ``dma_read_error_beat``
     - A read-data beat with ``err`` is taken.
     - 5,026
   * - ``corner_ur_wait``
     - ``tx_wait`` holds a beat that ends a maximum-size write and starts a
       UR completion.
     - 11
   * - ``corner_mps_512_to_128``
     - MPS is lowered from 512 to 128 bytes while a 4 KB DMA write is open.
     - 3
   * - ``corner_discard_then_start``
     - A nullified TLP ends in lane 0 of the beat where the next TLP starts.
     - 638
   * - ``corner_flr_200_tags``
     - FLR is acknowledged with at least 200 reads outstanding.
     - 3
   * - ``corner_msix_behind_cq``
     - A 4-byte DMA write (an MSI-X message) is accepted while a 16-byte write
       (a completion-queue entry) is open.
     - 820

Hits are those of the run at ``f719bfd``. The five corner cases of the
requirements are the ``corner_`` points, and the report prints the hits of
each. There is no cover point yet for two TLP
starts in one transmit beat, which the arbiter now sends. The unit tests of
the arbiter check that case themselves (``tx_arb_pairs_1`` and ``_2``).

The receive parser's unit testbench also keeps its own goals (every route,
kind and error, straddled and nullified starts, digests, bad lengths) and
fails when one is missed, so those goals are covered whenever it passes.

Known gaps
----------

* No test fails under Verilator alone at ``f719bfd``. The sixteen such
  failures of the first run were testbench faults (a stale class handle, an
  expectation ahead of its RTL, a monitor that dropped a TLP finished at link
  down) or were not reproduced, and are gone.
* ``make coverage`` is not part of ``make ci``. Its measured 24 minutes alone
  are more than the 15 minutes that CI aims at. Builds use ``-O0`` because
  the testbench tasks are inlined into one coroutine per ``initial`` block
  (one file of 16 MB of C++ for the top-level testbench).
* Line coverage does not see continuous assignments, so logic written as
  ``assign`` is judged only through the branches of its ``?:`` operators.
