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

``make coverage`` was run with ``JOBS=4`` at commit ``e41c7a6`` (main at
``4001aaf`` with this flow's cover points and the mutant table). It took
48 minutes of wall time (2,875 s) on a machine shared with other builds, whose
load average stood between 43 and 50 on 8 cores throughout, so the figure is an
upper bound. The build of the top-level testbench took most of it.

It merged 138 passing tests of 142. The four others fail under Verilator only
and are listed under Known gaps. None of them is in the known-issues list, so
the target ends in an error although both figures are above 90 %. Lines and
branches are those left after the exclusions.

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
     - 205 / 208
     - 98.6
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
     - 421 / 421
     - 100.0
     - 142 / 142
     - 100.0
   * - ``hnt_msg_err``
     - 138 / 145
     - 95.2
     - 42 / 42
     - 100.0
   * - ``hnt_rx_fc``
     - 353 / 353
     - 100.0
     - 124 / 124
     - 100.0
   * - ``hnt_rx_parse``
     - 289 / 289
     - 100.0
     - 110 / 110
     - 100.0
   * - ``hnt_tag_cpl``
     - 764 / 767
     - 99.6
     - 247 / 250
     - 98.8
   * - ``hnt_top``
     - 24 / 24
     - 100.0
     - 16 / 16
     - 100.0
   * - ``hnt_tx_arb``
     - 664 / 664
     - 100.0
     - 366 / 388
     - 94.3
   * - ``hnt_tx_req``
     - 396 / 396
     - 100.0
     - 106 / 106
     - 100.0
   * - Total
     - 3,221 / 3,231
     - 99.7
     - 1,428 / 1,456
     - 98.1

The least covered files are these:

* ``hnt_msg_err.sv`` (138 of 145 lines). The ``default`` arms of the kind
  rotation and of the ready-flag select are never taken, because the kind
  holds one of its three legal values. They keep every index in range and
  cannot be reached from the ports.
* ``hnt_tag_table.sv`` (160 of 163 lines, 101 of 104 branches). Three
  encodings of ``cpl_timeout_range`` (25 us, 10 ms and 150 ms) are never
  selected. A configuration test that steps the field through every encoding
  would hit them.
* ``hnt_tx_arb_queue.sv`` holds most of the missed branches of
  ``hnt_tx_arb``. Several are the drop arms on function reset, which a queue
  can take only with the matching ``DropAll`` value, so they cannot be hit in
  the other parameterizations. The exclusion list selects lines, not
  parameterizations, so these arms are still counted as missed.
* ``hnt_tx_arb_drr.sv`` misses two arms: the deficit of a passed class that
  went idle while positive, and a second TLP of a class that the first choice
  passed over.
* ``hnt_fifo.sv`` and ``hnt_skid.sv`` miss one and two branches of their
  pointer and hold logic in the instances that never fill.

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
     - 632
   * - ``rx_two_cpl_starts``
     - Two completions start in one receive beat.
     - 71
   * - ``tx_end_then_start``
     - A transmitted TLP ends in lane 0 and the next starts in lane 1.
     - 7,495
   * - ``tx_wait_on_end``
     - ``tx_wait`` holds a beat that ends a TLP.
     - 13,361
   * - ``tx_ur_completion``
     - A UR completion is sent.
     - 54
   * - ``err_malformed`` to ``err_fc_protocol``
     - Each of the eight bits of ``err_event`` pulses.
     - 1 to 105 each
   * - ``cfg_mps_change_busy``
     - An MPS change is acknowledged while a DMA write is open.
     - 6
   * - ``cfg_mrrs_change_busy``
     - An MRRS change is acknowledged while a read is outstanding.
     - 6
   * - ``cfg_rcb_change_busy``
     - An RCB change is acknowledged while a read is outstanding.
     - 6
   * - ``cfg_bme_clear_busy``
     - ``bme`` is cleared while DMA traffic is open.
     - 11
   * - ``flr_busy``
     - FLR is acknowledged while DMA traffic is open.
     - 8
   * - ``link_down_busy``
     - The link goes down while DMA traffic is open.
     - 3
   * - ``dma_write_aborted``
     - A write done response has ``aborted`` set.
     - 70
   * - ``dma_read_error_beat``
     - A read-data beat with ``err`` is taken.
     - 7,992
   * - ``corner_ur_wait``
     - ``tx_wait`` holds a beat that ends a maximum-size write and starts a
       UR completion.
     - 11
   * - ``corner_mps_512_to_128``
     - MPS is lowered from 512 to 128 bytes while a 4 KB DMA write is open.
     - 2
   * - ``corner_discard_then_start``
     - A nullified TLP ends in lane 0 of the beat where the next TLP starts.
     - 457
   * - ``corner_flr_200_tags``
     - FLR is acknowledged with at least 200 reads outstanding.
     - 3
   * - ``corner_msix_behind_cq``
     - A 4-byte DMA write (an MSI-X message) is accepted while a 16-byte write
       (a completion-queue entry) is open.
     - 485

The five corner cases of the requirements are the ``corner_`` points, and
the report prints the hits of each. There is no cover point yet for two TLP
starts in one transmit beat, which the arbiter now sends. The unit tests of
the arbiter check that case themselves (``tx_arb_pairs_1`` and ``_2``).

The receive parser's unit testbench also keeps its own goals (every route,
kind and error, straddled and nullified starts, digests, bad lengths) and
fails when one is missed, so those goals are covered whenever it passes.

Known gaps
----------

* Four tests fail under Verilator and are not merged. Each passes in the
  simulator in ``make test``:

  - ``tx_arb_pairs_2``: the testbench's own goal "a beat with two starts
    meets ``tx_wait``" is not reached with Verilator's random sequence.
  - ``dr2_log_full``: "16-byte read sent 10 cycles after its request, log
    full and nothing delivered", on the new per-line completion log.
  - ``err_each_case`` and ``err_messages``: the expected header log of a
    posted BAR miss is taken from another TLP by the testbench under
    Verilator. The logged header is the BAR-miss write.

  The sixteen failures of the earlier run (``msg_err``, ``rx_parse``,
  ``tag_cpl``, ``tx_arb_reset_2`` and ``err_*`` tests) are down to the last
  two of these. The others pass now, after fixes to their testbenches.
* The target stays red while any of these failures stands, even though the
  figures are above 90 %.
* ``make coverage`` is not part of ``make ci``. Its measured 48 minutes alone
  are three times the 15 minutes that CI aims at. Builds use ``-O0`` because
  the testbench tasks are inlined into one coroutine per ``initial`` block
  (one file of 16 MB of C++ for the top-level testbench).
* Line coverage does not see continuous assignments, so logic written as
  ``assign`` is judged only through the branches of its ``?:`` operators.
