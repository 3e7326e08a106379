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
  ``--x-assign unique --x-initial unique``. The control file
  ``dv/coverage/coverage.vlt`` is read first and turns the counters off in
  the testbench and checker files (``*/tb/*``, ``*tb_hnt_*``,
  ``*/formal/*``). The report counts only ``rtl/``, and the counters in
  inlined testbench tasks only made the models larger.
* Every model is compiled at ``-O0``. ``TOP_OPT`` and ``UNIT_OPT`` change the
  level of the top-level and unit models. Each build uses two compiler jobs.
* The top-level model is started first, because it takes longest. While it
  builds, the unit models are built ``(JOBS - 2) / 2`` at a time and their
  tests run ``JOBS - 2`` at a time. The top-level tests then run ``JOBS`` at
  a time.
* Each test runs with ``+verilator+seed+N`` for its seed and
  ``+verilator+rand+reset+2``, so every register starts from a random value.
  Verilator draws its own random sequence, so a seed does not replay the
  simulator's stimulus, and the coverage runs add stimulus of their own.
* A test passes when it exits cleanly and its last line is ``TEST PASSED``.
  Only passing tests are merged. A failing test in the known-issues list is
  reported and skipped, and any other failure fails the target. A model that
  fails to build fails every test that needs it.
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
* A branch is an arm of an ``if`` or of a ``?:``, wherever it stands. A
  ``case`` item is counted as a line.
* A line is hit when any instance hit it in any passing test, in a unit
  testbench or at the top level. A branch is counted once for each name that
  Verilator gives a specialization of its module (the ``page`` of the point,
  for example ``hnt_skid__Tz5``) and is hit when any instance under that name
  took it. The names are given per model, so one parameter set can be counted
  several times, once in each model that builds it, and one name can stand
  for different parameter sets in different models.
* A unit is the file list of ``rtl/`` that holds the file. The files of the
  wrapper list (``hnt_wrappers.f``, with the RAM wrappers, the synchronizer,
  the FIFO and the skid buffer) are reported as ``hnt_wrappers``, and
  ``hnt_top.sv`` as ``hnt_top``.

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
     - Assertion and checker code, compiled out of synthesis, so it is not
       part of the netlist.

The macro simulation models of ``rtl/macros/`` are not in the default file
list and are not measured. They stand for the PDK's RAM macros.

Run time
--------

The top-level model takes longest to build. In the coverage lane of the CI
run at ``b61ce9a`` (``JOBS=4``) the model of ``hnt_tb`` was built in 704 s and
each unit model in 29 s to 154 s.

The top-level testbench starts its tests from seven ``initial`` blocks, each
of which runs one group of tests. Verilator inlines every task into its
caller, so from a single ``initial`` block every test would end up in one C++
routine, which the compiler takes far longer to build. The setup block hands
its random state to the test, so that a seed gives the same stimulus whichever
block runs the test.

Unit models at ``-O1`` gave the same coverage data and ran faster, but the
unit testbench of ``hnt_rx_fc`` then took the compiler much longer than at
``-O0``, so ``-O0`` stays the default. Verilator 5.052 refuses ``no_inline``
for tasks in a control file, and the ``no_inline_task`` comment fails because
the tasks use module variables.

Coverage and CI
~~~~~~~~~~~~~~~

``make ci`` runs ``lint``, ``elab``, ``formal``, ``mutants`` and ``test``
one after another and prints the time of each, and runs ``make coverage``
beside them on ``CI_COVERAGE_JOBS`` cores (4 by default). ``make ci
CI_COVERAGE=0`` leaves coverage out. Coverage is measured for Huntite-TL; the
data link layer's tests are not part of it.

The CI run on a clean clone at ``b61ce9a``, on an 8-core machine, passed in
1,616 s (load 0.3 at the start and 35 at the end). The other targets took
1,616 s one after another (lint 31 s, elab 4 s, formal 641 s, mutants 763 s,
test 177 s), and the coverage lane took 1,186 s beside them. The longest
formal proof of that run (``hnt_tx_arb_cover``) took 640 s of its 780 s
time-out, so on a more heavily loaded machine ``make formal`` can fail on a
time-out.

Results
-------

The figures are those of ``make coverage`` in the coverage lane of the CI run
at ``b61ce9a``. It merged 195 tests, which all passed under Verilator. The one
listed known failure, ``tag_cpl_throughput_any_order``, is left out of the
merge. Every one of the 26 cover points was hit. Lines and branches are those
left after the exclusions.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - ``hnt_wrappers``
     - 53 / 53
     - 100.0
     - 201 / 212
     - 94.8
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
     - 436 / 436
     - 100.0
     - 144 / 144
     - 100.0
   * - ``hnt_msg_err``
     - 138 / 145
     - 95.2
     - 42 / 42
     - 100.0
   * - ``hnt_rx_fc``
     - 392 / 392
     - 100.0
     - 130 / 130
     - 100.0
   * - ``hnt_rx_parse``
     - 289 / 289
     - 100.0
     - 110 / 110
     - 100.0
   * - ``hnt_tag_cpl``
     - 873 / 876
     - 99.7
     - 256 / 260
     - 98.5
   * - ``hnt_top``
     - 41 / 43
     - 95.3
     - 16 / 18
     - 88.9
   * - ``hnt_tx_arb``
     - 728 / 735
     - 99.0
     - 385 / 416
     - 92.5
   * - ``hnt_tx_req``
     - 393 / 393
     - 100.0
     - 100 / 100
     - 100.0
   * - Total
     - 3,462 / 3,481
     - 99.5
     - 1,454 / 1,502
     - 96.8

The least covered files are these:

* ``hnt_tx_arb_drr.sv`` (116 of 123 lines, 43 of 56 branches). It misses the
  deficit of a passed class that went idle while positive, and some arms of
  the second choice of a cycle.
* ``hnt_top.sv`` (41 of 43 lines, 16 of 18 branches).
* ``hnt_msg_err.sv`` (138 of 145 lines). The seven missed lines are every
  ``case`` item of ``next_kind`` and ``kind_ready``, each of which returns
  from the function. Verilator counts none of them, although both functions
  are entered in every test (160,820 and 212,071 times), so the figure does
  not reflect the logic. We did not find the cause.
* ``hnt_tag_table.sv`` (145 of 148 lines, 96 of 100 branches). Three
  encodings of ``cpl_timeout_range`` (25 us, 10 ms and 150 ms) are never
  selected. The missed branches are the floor of a tick period at one cycle
  and the implicit ``else`` of the update on a sent tag, each counted once in
  ``hnt_tb`` and once in the unit testbench.
* ``hnt_tx_arb_queue.sv`` holds the other 18 missed branches of
  ``hnt_tx_arb``, each an arm that a queue takes only with the other
  ``DropAll`` value.

Cover points
------------

The cover points of the test plan are written as ``cover property``
statements on the ports of ``hnt_top`` in ``dv/coverage/hnt_cover_points.sv``.
The module is bound into ``hnt_top`` only in the coverage build of ``hnt_tb``.
It watches headers on both DLL ports, so it needs no internal signal.

An outstanding read is a Memory Read TLP sent and not yet ended by its last
completion. A completion is the last one when its Byte Count fits in its own
payload, or when it carries no data and its status is not Successful
Completion. An open write is a DMA write request accepted and not yet answered
by a done response with its id. The size of each open id is kept, so that open
4 KB writes (at least 4,096 bytes) and open 16-byte writes (completion-queue
entries) are counted apart. FLR and link down clear the counts.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Condition
     - Hits
   * - ``rx_two_starts``
     - Two TLPs start in one receive beat.
     - 4,199
   * - ``rx_two_cpl_starts``
     - Two completions start in one receive beat.
     - 2,661
   * - ``tx_end_then_start``
     - A transmitted TLP ends in lane 0 and the next starts in lane 1.
     - 15,990
   * - ``tx_wait_on_end``
     - ``tx_wait`` holds a beat that ends a TLP.
     - 31,823
   * - ``tx_ur_completion``
     - A UR completion is sent.
     - 229
   * - ``err_malformed`` to ``err_fc_protocol``
     - Each of the eight bits of ``err_event`` pulses.
     - 8 to 417 each
   * - ``cfg_mps_change_busy``
     - An MPS change is acknowledged while a DMA write is open.
     - 43
   * - ``cfg_mrrs_change_busy``
     - An MRRS change is acknowledged while a read is outstanding.
     - 27
   * - ``cfg_rcb_change_busy``
     - An RCB change is acknowledged while a read is outstanding.
     - 13
   * - ``cfg_bme_clear_busy``
     - ``bme`` is cleared while DMA traffic is open.
     - 21
   * - ``flr_busy``
     - FLR is acknowledged while DMA traffic is open.
     - 25
   * - ``link_down_busy``
     - The link goes down while DMA traffic is open.
     - 9
   * - ``dma_write_aborted``
     - A write done response has ``aborted`` set.
     - 221
   * - ``dma_read_error_beat``
     - A read-data beat with ``err`` is taken.
     - 10,404
   * - ``corner_ur_wait``
     - ``tx_wait`` holds a beat that ends a maximum-size write and starts a
       UR completion.
     - 9
   * - ``corner_mps_512_to_128``
     - MPS is lowered from 512 to 128 bytes while a 4 KB DMA write is open.
     - 6
   * - ``corner_discard_then_start``
     - A nullified TLP ends in lane 0 of the beat where the next TLP starts.
     - 1,219
   * - ``corner_flr_200_tags``
     - FLR is acknowledged with at least 200 reads outstanding.
     - 3
   * - ``corner_msix_behind_cq``
     - A 4-byte DMA write (an MSI-X message) is accepted while a 16-byte write
       (a completion-queue entry) is open.
     - 752

Hits are those of the same CI run at ``b61ce9a``. The five corner cases of
the requirements are the ``corner_`` points, and the report prints the hits of
each. There is no cover point yet for two TLP
starts in one transmit beat, which the arbiter now sends. The unit tests of
the arbiter check that case themselves (``tx_arb_pairs_1`` and ``_2``).

The receive parser's unit testbench also keeps its own goals (every route,
kind and error, straddled and nullified starts, digests, bad lengths), and
its directed tests (``rx_parse_directed_1`` and ``_2``) fail when one is
missed, so those goals are covered whenever they pass.

Known gaps
----------

* One test fails under Verilator alone at ``b61ce9a``. The listed known
  issue ``tag_cpl_throughput_any_order`` passes in the simulator but misses
  its 40 bytes-per-cycle figure under Verilator.
* The top-level model is still built at ``-O0``. We did not measure
  ``-O1`` on it.
* The top-level tests wait until every unit test has run. With ``JOBS=4``
  the unit models are built one at a time, and in the CI run at ``b61ce9a``
  the top-level model was ready about 340 s before the unit tests were done.
  Starting the top-level tests as soon as their model is ready would save
  that time.
* ``-O1`` was measured on two unit testbenches only. A level per model
  might pay off, and was not tried.
* Line coverage does not see continuous assignments, so logic written as
  ``assign`` is judged only through the branches of its ``?:`` operators.
