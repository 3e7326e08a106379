Formal verification
===================

We prove with SymbiYosys what simulation reaches least easily: ordering and
credit use in the transmit arbiter, a bound on how long the class arbiter
can pass over a candidate, the producer contract of the transmit request unit,
nothing lost or duplicated in the append writer, and exclusive tag ownership.
In Huntite-DLL we prove the order in which Ack and Nak slots apply and the
transmit framer's lanes and sequence numbers (see `Data link layer`_).
The proof techniques follow the reference documents, Formal Verification for
PCIe 1.1 and 2.0 RTL designs, sections "TL: verification strategies" to
"Staged verification".

Proof properties are immediate assertions or clocked ``assert property`` of one
expression, with helper logic in place of sequences, because that is what the
proof front end reads. The same requirements run in the simulator as
concurrent SVA, bound into the units (see Simulation below).

Running the proofs
------------------

``make formal`` runs every ``formal/*.sby`` side by side and writes its work
to ``build/formal``. A failed, undecided or timed-out task fails the target,
and each ``.sby`` file stops at 780 s.

Every harness holds reset in the first cycle. The transmit arbiter, request
unit, append writer, tag table and framer harnesses then keep it released, and
the class arbiter, progress and Ack and Nak harnesses leave it free in every
later cycle. The units are read with ``SYNTHESIS`` defined, so their own
concurrent assertions stay with the simulator. Memories are mapped to
registers.

Every proof except the class arbiter contract (``hnt_tx_arb_drr``) has a
cover task, so that constraints or a tool step that remove the checked
behaviour show up as an unreached cover and not as a quiet pass.
This caught one such case: a free choice declared as an undriven net with the
``anyseq`` attribute was folded to a constant by the optimizer, and the
arbiter never granted. The stand-in now takes its choices from a register.

Requirements checklist
----------------------

The requirements come from the reference documents, Formal Verification for
PCIe 1.1 and 2.0 RTL designs, sections "Step 4: Requirements checklist" and
"Formal property list". The table names each assertion, the file that holds
it and where it is bound, and how far it is proved. "Proved" means an
unbounded result by induction or PDR. A depth is that of a bounded proof.
"Simulated" means the assertion runs only in the simulator, in every test
whose testbench holds the unit.

The results are those of ``make formal`` in the CI run at commit ``b61ce9a``,
given in the results table below.

.. list-table::
   :header-rows: 1
   :widths: 16 30 22 32

   * - Requirement
     - Assertions (file)
     - Bound where
     - Result
   * - One-to-one TLP order per type, transmit
     - ``order``, ``x_once``, ``y_once``, ``x_after_entry``,
       ``y_after_entry``, ``mark_at_start`` (``formal/hnt_tx_arb_fv.sv``)
     - Harness around ``hnt_tx_arb`` with the free DRR stand-in
     - BMC, passes to depth 9 for stage 1 and 8 for stages 2 and 3, with
       two starts per beat
   * -
     - ``order_per_class`` (``rtl/tx/hnt_tx_arb.sv``)
     - The unit's own assertion block
     - Simulated
   * - One-to-one TLP order per type, receive
     - No assertion. The unit and top-level testbenches compare every
       delivered TLP and byte with the reference model.
     - ``hnt_append_props`` (below) covers the log writer only
     - Simulated through the scoreboards only
   * - Nothing lost or duplicated in the receive log
     - ``committed_count``, ``rollback_exact``, ``open_line_at_head``
       (``formal/hnt_append_props.sv``), ``payload_bit``,
       ``open_payload_bit`` (``formal/hnt_append_fv.sv``)
     - Harness around ``hnt_append``, and ``formal/hnt_append_bind.sv``
       in the top-level and append unit testbenches
     - Proved by k-induction (two steps)
   * - Packet-passing rules, transmit
     - ``order`` (``formal/hnt_tx_arb_fv.sv``)
     - Harness around ``hnt_tx_arb``
     - As the order row above
   * -
     - ``passing_rules`` (``rtl/tx/hnt_tx_arb.sv``)
     - The unit's own assertion block
     - Simulated
   * - Packet-passing rules, transmit: a message does not pass a write TLP
       whose last byte was accepted before it
     - ``msg_after_earlier_writes``, ``only_app_messages``
       (``formal/hnt_tx_req_order_fv.sv``)
     - Harness around ``hnt_tx_req``, task ``order_bmc`` of
       ``formal/hnt_tx_req.sby``
     - BMC, passes to depth 17
   * - Packet-passing rules, receive (a non-posted request does not pass a
       posted one toward the application)
     - ``np_after_posted`` (``rtl/rx/hnt_completer_issue.sv``)
     - The unit's own assertion block
     - Simulated
   * - Rx error responses (Malformed, Unsupported Request, poisoned, dropped
       TLPs)
     - ``error_type_known``, ``drop_stores_nothing``
       (``rtl/rx/hnt_rx_parse_hdr.sv``), ``err_at_eop``, ``outcome_at_eop``
       (``rtl/rx/hnt_rx_parse.sv``), ``error_is_last``
       (``rtl/rx/hnt_completer_window.sv``), ``err_one_per_cycle``
       (``rtl/rx/hnt_completer_form.sv``)
     - The units' own assertion blocks
     - Simulated. The error tests compare each event, header log and UR
       completion with the reference model. No proof.
   * - Flow-control limits of 127 outstanding headers and 2,047 outstanding
       data credits, transmit
     - ``credit`` (``formal/hnt_tx_arb_fv.sv``)
     - Harness around ``hnt_tx_arb``
     - As the order row above
   * -
     - ``hdr_outstanding``, ``data_outstanding``, ``hdr_within_limit``,
       ``data_within_limit`` (``rtl/tx/hnt_tx_arb_credit.sv``)
     - The unit's own assertion block
     - Simulated
   * - Flow-control limits, receive (credits advertised to the link partner)
     - ``hdr_outstanding_limit``, ``data_outstanding_limit``
       (``rtl/rx/hnt_rx_fc_credit.sv``)
     - The unit's own assertion block
     - Simulated
   * - Producer contract between ``hnt_tx_req`` and ``hnt_tx_arb``
     - ``held``, ``framing``, ``beats``, ``header``, ``meta``
       (``formal/hnt_tx_stream_props.sv``)
     - ``formal/hnt_tx_req_bind.sv`` and ``formal/hnt_tx_arb_bind.sv`` in
       simulation, ``hnt_tx_req_fv`` as assertions, ``hnt_tx_arb_fv`` as
       assumptions
     - BMC, passes to depth 17 on ``hnt_tx_req``
   * - Exclusive tag ownership
     - ``grant_unowned``, ``grant_in_range``, ``grant_not_retired``,
       ``live_is_owned`` (``formal/hnt_tag_table_fv.sv`` for one watched
       tag, ``formal/hnt_tag_table_props.sv`` for every tag)
     - Harness around ``hnt_tag_table``, and ``formal/hnt_tag_table_bind.sv``
       in simulation
     - Proved by induction (depth 4, closes at two steps) in the harness.
       The every-tag module is simulated only.
   * - Progress of the transmit classes: a candidate class is chosen within
       a stated number of cycles
     - ``chosen_in_time``, ``chosen_in_time_enabled``
       (``formal/hnt_tx_arb_drr_progress_fv.sv``)
     - Harness around ``hnt_tx_arb_drr``, at the design's quanta and TLP sizes
     - Proved by k-induction at depth 2
   * -
     - ``chosen_in_time`` (``rtl/tx/hnt_tx_arb_drr.sv``)
     - The unit's own assertion block
     - Simulated

Proof techniques
----------------

We use three of the strategies of the reference documents' section "TL:
verification strategies" (localization, datapath abstraction and
assume-guarantee) and the staged verification of the section of that name.
Restrictions, which the first section also lists, are given with each proof.

.. list-table::
   :header-rows: 1

   * - Technique
     - Proof
     - How
   * - Localization of the DRR choice
     - ``hnt_tx_arb``
     - ``formal/hnt_tx_arb_drr_free_fv.sv`` replaces the deficit round robin
       by a free choice, and ``hnt_tx_arb_drr`` proves the contract the
       stand-in keeps
   * - One-bit datapath
     - ``hnt_tx_arb`` and ``hnt_append``
     - One marked bit per watched TLP, and one data bit per DW of the log
   * - Assume-guarantee between ``hnt_tx_req`` and ``hnt_tx_arb``
     - ``hnt_tx_req`` and ``hnt_tx_arb``
     - ``hnt_tx_stream_props`` is proved on the request unit's P and NP
       outputs and assumed on all four arbiter inputs, with shorter TLPs
   * - Staged constraint sets
     - ``hnt_tx_arb``
     - Tasks ``stage1`` (posted only), ``stage2`` (non-posted and
       completions added) and ``stage3`` (resets and credit updates added)

Transmit arbiter
----------------

The harness ``hnt_tx_arb_fv`` drives all four queue inputs, the DLL wait, the
credit limits, the drain mark, both resets and the completion abort, and
checks the link side only.

.. list-table::
   :header-rows: 1

   * - Property
     - Requirement
   * - ``mark_at_start``
     - A watched mark appears on the link only in a lane that starts a TLP.
   * - ``x_once``, ``y_once``
     - A watched TLP is sent at most once.
   * - ``x_after_entry``, ``y_after_entry``
     - A watched TLP is sent only after it was queued.
   * - ``order``
     - A TLP never leaves before an older one it must not pass: an older TLP
       of its own class, and an older posted TLP when it is a read, a
       completion without RO or a posted TLP of the other queue without RO.
   * - ``credit``
     - Every TLP that starts on the link is covered by the limits the link
       partner gave, counting the credits of the TLPs sent before it from
       their headers (at most 127 header and 2,047 data credits outstanding).

Localization. The deficit round robin is replaced by a stand-in
(``hnt_tx_arb_drr_free_fv.sv``, same module name) that grants any candidate
in any cycle, or none, so the order proof holds for every choice the real
arbiter can make. Its choices rotate out of a 32-entry register with no reset
and no initial value, so every sequence of choices is possible for 32 cycles,
beyond the proof depth. The stand-in relies only on the arbiter contract in
``hnt_tx_arb_drr_props``: a grant goes to a candidate and only when enabled,
and a second grant only to a class that may follow the first. We prove that
contract on the real ``hnt_tx_arb_drr`` by induction, together with the
charge of both TLPs chosen in one cycle, for TLPs of 1 to 1,028 DWs.

Datapath abstraction. Two TLPs, X and Y, are chosen by a class and an arrival
index (0 to 14) given in the first cycle and held. X carries a one at bit 0
and Y at bit 1 of DW 1 of its first lane, and every other beat of every queue
carries a zero at both bits in both lanes. The marks then identify X and Y on
the link without a model of the queues, and since the pair is free the
properties hold for every pair. The arbiter moves only whole lanes and its
control does not read data, so one fixed bit stands for any other.

Resets. A function reset, a link reset or a completion abort while X is queued
may drop it. Y is then free to leave without X only if Y was queued after that
reset or abort, or if Y is a completion, which survives a function reset
unchosen. A younger TLP of the same class that is queued at the same reset and
still sent must still follow X.

Assume-guarantee. The producer contract ``hnt_tx_stream_props`` is assumed on
all four inputs, with the TLP sizes of the restrictions below. It is proved
on the P and NP outputs of ``hnt_tx_req`` (next section) for TLPs of up to
132 DWs, and is checked in simulation only for Cpl and Msg.

.. list-table::
   :header-rows: 1

   * - Contract
     - Content
   * - ``held``
     - Beat and meta stay unchanged while valid waits for ready.
   * - ``framing``
     - ``sop`` exactly on the first beat of a TLP.
   * - ``beats``
     - ``eop`` on beat ``ceil(tlp_dw/16)``, with ``eop_dw`` the last DW.
   * - ``header``
     - Fmt and Type of the class (memory write, memory read, completion,
       message), header size from Fmt, ``tlp_dw`` equal to header plus Length.
   * - ``meta``
     - Credit type of the class, data credits ``ceil(payload/4)``, RO equal to
       the header attribute, ``is_read`` for reads only, and for a read,
       tag equal to the header tag.

The contract lapses in a cycle with ``fn_reset_i`` or ``link_reset_i`` high,
and a producer restarts with a start beat afterwards.
On the Cpl input the contract lapses with ``cpl_abort_i`` or ``link_reset_i``
instead, because the completer finishes a partly written completion during a
function reset. There only ``held`` lapses while ``fn_reset_i`` is high, since
a completion beat not yet taken may be withdrawn when the reset cancels its
context. The completer aborts a completion only in a cycle in which it
presents no completion beat.

Staged constraint sets:

.. list-table::
   :header-rows: 1

   * - Stage
     - Inputs allowed
   * - 1
     - Posted only (P and Msg), NP and Cpl valid low. One InitFC strobe.
       No function reset and no completion abort, and the link comes up once
       and stays up.
   * - 2
     - All four classes, otherwise as stage 1.
   * - 3
     - As stage 2, with function reset, completion abort, link reset and
       UpdateFC strobes at any time.

The link partner is legal in every stage. It never lowers a limit and never
grants more than 127 header or 2,047 data credits beyond the credits of the
TLPs it has received. An InitFC value of zero means infinite credits.

Restrictions. P and Cpl TLPs are at most 24 DWs (two beats) and messages at
most 5 DWs. Queue depths and the datapath width are those of the design.

Transmit request unit
---------------------

``hnt_tx_req_fv`` checks ``hnt_tx_stream_props`` on the P and NP outputs, with
the P limit at a 4-DW header and 128 DWs of payload and the NP limit at 4
DWs, and that neither output is valid during a function reset. The arbiter
proof assumes these guarantees for P TLPs of at most 24 DWs only.

The application follows the interface rules: requests and data are held
while stalled, a write gets exactly ``ceil(len/64)`` data beats with
``last`` on the final one, and data is offered only for an accepted request.
These application rules, the reset in the first cycle and the instance of
``hnt_tx_req`` sit in ``hnt_tx_req_env_fv``, which both request unit
harnesses instantiate. ``hnt_tx_req_fv`` adds the configuration and message
ports. A new configuration comes only with the rise of ``cfg_pend_i``,
``mps`` and ``mrrs`` take any encoding, and a message is accepted only when
it is offered with none waiting.

The order harness (``hnt_tx_req_order_fv``) reads the address and length of
the head write from the shared module and narrows the inputs further:

* at most two writes await their data, each of at most 128 bytes and inside
  the first 4 KB page;
* the configuration is fixed from the first cycle with bus mastering
  enabled, and writes come only after the request unit has adopted it, so no
  write is aborted;
* there is no function reset, no read request and no error event, so only
  application messages are checked, and their content is zero;
* a stalled message request is held, and the message queue takes a waiting
  message at once.

Restrictions. Requests are at most 1,024 bytes, at most four writes await
their data, and payload bits are tied to zero. No checked property reads
payload bits, and the header is formed from the request alone.

Append writer
-------------

``hnt_append_props`` checks the writer at its ports against a reference count:

.. list-table::
   :header-rows: 1

   * - Property
     - Requirement
   * - ``committed_count``
     - ``head_o`` equals the payload DWs of every TLP ended without a drop.
   * - ``rollback_exact``
     - With no TLP open, the next segment starts at ``head_o``, so a dropped
       TLP leaves no DW behind.
   * - ``open_line_at_head``
     - With no TLP open, the open line is the line holding ``head_o``.

``hnt_append_fv`` adds one watched payload DW. A TLP index and a payload DW
index are given in the first cycle and held. The bit of that DW is followed
to its log position, and ``payload_bit`` checks it in ``wr_data_o`` when its
line is written. ``open_payload_bit`` checks it in ``open_data_o`` while the
line is still open after the TLP ended.

Datapath abstraction. The writer moves whole DWs, so bit 0 of each DW carries
data and the other 31 bits are tied to zero (the ``Bit`` parameter selects
another bit). Registers without reset start at zero, so the tied bits fold
away.

Segments follow the receive segment stream. A start comes only when no TLP
is open, and its payload begins at DW 3 or later. A continuing segment is in
lane 0 from DW 0. Segment 1 is always a start at DW 11 or later, and when it
is present segment 0 ends its TLP within lane 0. Only a segment that ends a
TLP may drop it. ``LineAw`` is 2, a ring of four lines, and ``clear_i`` is
free. TLP length is not limited, so a TLP may wrap the ring. The watched TLP
is one of the first seven after reset and before any clear.

Every property of the harness, the count checks included, is proved by
k-induction in one task. Induction closes at two steps once these invariants
are added, each proved with the rest:

.. list-table::
   :header-rows: 1

   * - Invariant
     - Content
   * - ``same_open``
     - The harness and the property module agree on the open TLP and its DW
       count.
   * - ``open_span``
     - The writer's position less its committed end equals the DWs of the
       open TLP, and is zero with no TLP open.
   * - ``watched_starts_at_head``
     - While the watched TLP is open, it started at the committed end.
   * - ``armed_seen``
     - A DW still to be written has been taken.
   * - ``armed_placed``
     - A DW still to be written is either in the open line (its line is
       the open line, the position is past it, its bit is in the accumulator
       and no write of its line is pending) or leaves on ``wr_*`` in this
       cycle with its bit in ``wr_data_o``.
   * - ``committed_behind_head``
     - When the watched TLP has ended and its DW is in the open line, the
       committed end lies in the same line, past the DW.
   * - ``checkpoint_holds``
     - In that case, with a later TLP open, the checkpoint that a drop
       restores holds the bit.

The invariants read the writer's position, committed end and checkpoint
through hierarchical references.

Tag table
---------

``hnt_tag_table_fv`` watches one tag, given in the first cycle and held. The
table is driven as the completion unit drives it: a grant comes only when the
table offers a tag and never during a function reset, it takes the offered
tag and is recorded in the next cycle, a free names a live tag that is not
being recorded in that cycle, and completion updates commit only to live
tags. The requester ID is tied to zero. ``TimeoutShift`` is 24, which cuts
the tick period to between 1 and 253 cycles, depending on the timeout range.

.. list-table::
   :header-rows: 1

   * - Property
     - Requirement
   * - ``grant_unowned``
     - The tag is never granted while it is owned or its grant is still being
       recorded.
   * - ``grant_in_range``
     - Without extended tags only tags 0 to 31 are granted.
   * - ``grant_not_retired``
     - A tag in quarantine is never granted.
   * - ``live_is_owned``
     - The table's live flag equals the reference ownership.

Class arbiter progress
----------------------

``hnt_tx_arb_drr_progress_fv`` drives the real ``hnt_tx_arb_drr`` with the
design's quanta (160 DWs for P and Cpl, 32 for NP and Msg) and every TLP size
from 1 to 1,028 DWs, a 4-DW header with 1,024 DWs of payload. Candidates,
enable, sizes, pairs and the clear are free in every cycle. Only one constraint
is added, taken from ``hnt_tx_arb``: a class other than the first is offered as
a second only when it is a candidate itself. The proof assumes it in every
cycle. The unit's assertion ``second_is_candidate`` checks it in every
simulation outside reset and clear cycles. Without it, a BMC at reduced sizes
reaches a class that is charged as a second after its turn ended and keeps a
positive deficit, which the bound below does not allow.

A class is served in a cycle in which it is chosen, first or second. Its wait
counts the cycles with enable high in which it is a candidate and not served.
The wait holds while enable is low, because the arbiter then keeps its whole
state, and it restarts when the class stops being a candidate, when it is
served, and at a clear or reset.

.. list-table::
   :header-rows: 1

   * - Property
     - Requirement
   * - ``chosen_in_time``
     - The wait of class ``c`` stays below ``N(c)``, so a class that stays a
       candidate is served within ``N(c)`` cycles with enable high.
   * - ``chosen_in_time_enabled``
     - The same for a run of consecutive cycles with enable high. This is the
       form of the simulation assertion ``chosen_in_time`` in
       ``rtl/tx/hnt_tx_arb_drr.sv``, and the first property implies it.

The bound. Let ``Q(c)`` be the quantum of class ``c``, ``S`` = 1,028 the
largest TLP, and ``L(c)`` the sum of the other three quanta.

* A class other than the current one never has a positive deficit, and the
  current one stays below its quantum. A turn of class ``x`` therefore lasts
  at most ``Q(x)`` cycles, because its first TLP leaves at most ``Q(x) - 1``
  and every further TLP takes at least one DW.
* No deficit falls below ``1 - S - max(S, Q(c))``. The lowest values come
  from two TLPs of ``S`` DWs charged in one cycle to a class with a deficit of
  one, and from a second of ``S`` DWs charged to a class that had room.
* While ``c`` waits and is not ready, it gets one quantum each time the
  round passes it, and in every enabled cycle in which nothing is chosen.
  Between two passes every other class has at most one turn, so a round takes
  at most ``L(c)`` cycles, and ``L(c) + 1`` when it starts in the turn of
  ``c`` itself.
* ``R(c) = floor((S + max(S, Q(c)) - 1) / Q(c))`` quanta lift the lowest
  deficit above ``-Q(c)``, where ``c`` is ready and the next pass chooses
  it.

Hence ``N(c) = (R(c) + 1) * L(c) + 1``. We do not claim the bound is tight.

.. list-table::
   :header-rows: 1

   * - Class
     - ``Q``
     - ``L``
     - ``R``
     - ``N`` (cycles)
   * - P
     - 160
     - 224
     - 12
     - 2,913
   * - NP
     - 32
     - 352
     - 64
     - 22,881
   * - Cpl
     - 160
     - 224
     - 12
     - 2,913
   * - Msg
     - 32
     - 352
     - 64
     - 22,881

Proof. A bounded proof cannot reach these depths, so the harness carries the
argument above as a rank, the number of cycles that may still pass before
``c`` is served: the rest of the current turn (the current deficit, when
positive), a full quantum for every class still ahead of ``c`` in the round,
one for the pass itself, and ``L(c)`` for every quantum that ``c`` still
needs. From a turn of ``c`` itself the first part is ``L(c) + 1``. Every
waiting cycle lowers the rank by at least one, and a cycle with enable low
leaves it unchanged. These assertions are proved together with the two
properties:

.. list-table::
   :header-rows: 1

   * - Invariant
     - Content
   * - ``positive_kept``, ``room_kept``
     - The sign flops match the deficits.
   * - ``deficit_floor``
     - Every deficit is at least ``1 - S - max(S, Q(c))``.
   * - ``turn_within_quantum``, ``idle_not_ahead``
     - The current class's deficit is below its quantum, and every other
       deficit is at most zero.
   * - ``rank_within_limit``
     - The wait plus the rank is at most ``N(c)``.
   * - ``run_within_wait``
     - The run of consecutive enabled cycles is at most the wait.

Induction closes at depth 2 at the full size, with no parameter reduced. The
cover task reaches ``long_wait_chosen``, a class served after a wait of at
least 8 cycles, for every class at steps 9 and 10. As a check of the bound
that needs no invariant, the harness was also run once as a BMC to depth 24
at reduced sizes (quanta 2, 1, 2 and 1, TLPs of 1 or 2 DWs, ``N`` of 9 for P
and Cpl and 21 for NP and Msg), and every assertion held. That run is not
part of ``make formal`` and left no log. It reads the harness with ``-G
QuantumP=2 -G QuantumNp=1 -G QuantumCpl=2 -G QuantumMsg=1 -G MaxTlpDw=2`` on
the ``read_slang`` line, in mode ``bmc``.

The simulation assertion runs in the 15 unit tests of ``hnt_tx_arb`` and
``hnt_tx_arb_drr`` and in the rest of ``make test``, which all passed in the
CI run at ``b61ce9a``. With its limit cut to 8 cycles on a copy outside the
repository, it fired in ``tx_arb_drr_shares_1``, so it is live in the
simulator. That run left no record.

As a check that the proof can fail, it was run once, outside ``make formal``
and with no record kept, on a copy of the arbiter whose round-robin search
never chooses Msg as the first TLP. Induction failed
on ``idle_not_ahead`` for Msg (the skipped class keeps its quanta and its
deficit turns positive), and the task ended UNKNOWN, which fails the target.
The same copy was then run as a BMC at reduced sizes (quanta 2, 1, 2 and 1,
TLPs of 1 or 2 DWs, where ``N`` is 21 for Msg) with the invariants taken out
of the harness, and ``chosen_in_time`` for Msg failed.

Results
-------

Depths count solver steps, one per clock cycle, with reset in step 0. The
results are those of ``make formal`` in the CI run on a clean clone at commit
``b61ce9a``, whose proofs and RTL are those of the present commit. All 30
tasks passed, and the target took 641 s on 8 cores beside the coverage run.
The eight files ran side by side, but the tasks of one file ran one after
another, because sby took its job slots from the CI's make. The solver time
of a task runs from the start of its engine to its result. The file time is
the sby summary of the file's last task, wall time with the processor time
in parentheses. sby counts it, and the 780 s limit, from the start of the
file, so model building and the earlier tasks of the file count too.

.. list-table::
   :header-rows: 1

   * - Proof
     - Task
     - Engine
     - Result
     - Solver (s)
     - File (s)
   * - ``hnt_tx_arb``
     - ``stage1`` (posted only)
     - smtbmc bitwuzla, BMC
     - Passes to depth 9
     - 90
     - 640 (643)
   * - ``hnt_tx_arb``
     - ``stage2`` (every class)
     - smtbmc bitwuzla, BMC
     - Passes to depth 8
     - 45
     - (above)
   * - ``hnt_tx_arb``
     - ``stage3`` (resets and credit updates)
     - smtbmc bitwuzla, BMC
     - Passes to depth 8
     - 72
     - (above)
   * - ``hnt_tx_arb``
     - ``cover``
     - smtbmc bitwuzla, cover
     - Every cover reached
     - 308
     - (above)
   * - ``hnt_tx_arb_drr``
     - (one task)
     - smtbmc bitwuzla, k-induction
     - Proved, induction at depth 2
     - 12
     - 13 (10)
   * - ``hnt_tx_arb_drr_progress``
     - ``prove``
     - smtbmc bitwuzla, k-induction
     - Proved, induction at depth 2
     - 53
     - 83 (77)
   * - ``hnt_tx_req``
     - ``bmc``
     - smtbmc bitwuzla, BMC
     - Passes to depth 17
     - 198
     - 451 (447)
   * - ``hnt_tx_req``
     - ``order_bmc``
     - smtbmc bitwuzla, BMC
     - Passes to depth 17
     - 175
     - (above)
   * - ``hnt_append``
     - ``prove``
     - smtbmc yices, k-induction
     - Proved, induction closes with depth 3 (two steps)
     - 30
     - 37 (30)
   * - ``hnt_tag_table``
     - ``prove``
     - smtbmc bitwuzla, k-induction
     - Proved, induction at depth 4 (closes at two steps)
     - 42
     - 552 (580)

The tag table's solver started about 410 s after its file, once the models of
both its tasks were built. The cover tasks of the other files took 21 s
(``hnt_tx_arb_drr_progress``), 24 s and 30 s (``hnt_tx_req``), about 1 s
(``hnt_append``) and 98 s (``hnt_tag_table``) of solver time.

Each cover task reaches all its cover statements, which shows the
constraints leave the checked behaviour reachable. The arbiter's cover task
runs with the stage 3 constraints.

.. list-table::
   :header-rows: 1

   * - Cover
     - Reached at step
   * - ``hnt_tx_arb`` ``pair_chosen``
     - 4
   * - ``hnt_tx_arb`` ``dropped_then_sent``
     - 6
   * - ``hnt_tx_arb`` ``start_behind_end``
     - 6
   * - ``hnt_tx_arb`` ``two_starts``
     - 6
   * - ``hnt_tx_arb`` ``pair_ordered``
     - 6
   * - ``hnt_tx_arb`` ``order_checked``
     - 7
   * - ``hnt_tx_arb`` ``read_behind_posted``
     - 7
   * - ``hnt_tx_arb_drr_progress`` ``long_wait_chosen`` (P, Cpl, Msg; NP)
     - 9; 10
   * - ``hnt_tx_req`` ``read_sent``
     - 8
   * - ``hnt_tx_req`` ``long_write``
     - 11
   * - ``hnt_tx_req`` ``msg_ahead_of_whole_write`` (task ``order_cover``)
     - 7
   * - ``hnt_tx_req`` ``msg_waited_for_write`` (task ``order_cover``)
     - 13
   * - ``hnt_append`` ``rollback_then_start``
     - 3
   * - ``hnt_append`` ``payload_written``
     - 4
   * - ``hnt_tag_table`` ``granted_again``
     - 6

As a check that the append proof can fail, the induction was run once on a
copy of the writer whose lane-1 position subtracts the lane-0 count, and it
failed on ``committed_count``. That run was made outside ``make formal`` and
left no record.

Closed issue
------------

Stage 3 of the arbiter used to fail ``credit``: a beat that ended a posted
write in lane 0 and started a completion in lane 1 was held by ``tx_wait_i``
in the cycle the link went down, and the completion was then sent with the
credit state cleared. That run was on the arbiter before two starts per
beat. On the current arbiter, whose output stage drops every start of a beat
held at link down (specification, DLL transmit), stage 3 passes in the CI
run at ``b61ce9a``. We did not trace which change closed it.

Write engine split
------------------

``hnt_tx_req_wr`` was split at the handover of the TLP plan. The request
queue, the split at MPS and 4 KB with the bus master enable kill, and stages
A and B moved to ``hnt_tx_req_split``. The beat sequencer, the realigner, the
tracker, the done port and the message order stayed. The split must not
change the unit's behaviour, and we checked that three ways.

* Equivalence checking against a netlist. The old module (commit
  ``30f8855``) was synthesized alone with every register in its own
  polarity, and the new RTL was compared with that netlist. None of four runs
  passed: three ended without an answer after up to 19 minutes, and one, which
  lets the unreset storage of the output queue take any value after reset,
  reported a difference at a bit of that storage that the netlist holds
  constant. The commands, settings and results are in
  ``tools/logs/tx_req_split_equiv.txt``. An undecided check is not a pass, so we fell back on the open
  tools.
* Equivalence of the old and the new RTL with eqy, by
  ``formal/hnt_tx_req_split.eqy``. Both sides are read with slang and
  flattened, registers with a reset start from their reset values, taken by
  simulating the reset, and nets are matched by name, with the moved ones
  below ``u_split`` and the fields of the stage B struct named again on the
  new side. It passed: every partition was proved by SAT, none needed PDR,
  and every output port was among the matched nets. The run was made by hand
  at the time of the split, and its log was not kept.
* Simulation. The 21 unit tests of ``hnt_tx_req`` and the two of
  ``hnt_msg_err`` were run on the old RTL and testbenches and on the new ones.
  Every log agreed line for line, with the same TLP counts, figures and
  message timings. These logs were not kept either.

The eqy proof is run from the repository root::

    mkdir -p build/split_equiv/gold
    for f in rtl/hnt_pkg.sv rtl/common/hnt_fifo.sv rtl/tx/hnt_tx_req_pkg.sv \
        rtl/tx/hnt_tx_req_align.sv rtl/tx/hnt_tx_req_wr.sv; do
      git show 30f8855:$f > build/split_equiv/gold/$(basename $f)
    done
    eqy -j 2 -f formal/hnt_tx_req_split.eqy -d build/split_equiv/eqy

The request unit proofs (``formal/hnt_tx_req.sby``, all four tasks) were run
before the split and again after it, with the same results and cover steps.
Those runs left no record. The present results are those of the results
table.

The split unit has changed since, so that no write TLP is planned behind an
abort, and the eqy check above compares the old RTL with the split as it was
then, not with the present RTL. With that change a message can be released a
cycle or two earlier, and in the CI run at ``b61ce9a`` task ``order_cover``
reaches ``msg_ahead_of_whole_write`` at step 7.

Arbiter split
-------------

The grant FIFO, output stage, link-down cut, read-start report and transfer
counts of ``hnt_tx_arb`` moved to ``hnt_tx_arb_out``, and its drain tracking
to ``hnt_tx_arb_drain``, with no change of behaviour intended. We checked the
split against a copy of the arbiter as it stood at ``30f8855``, kept outside
the repository. Neither equivalence check gave an answer, so the split rests on
the proofs, tests and mutants in the table below.

.. list-table::
   :header-rows: 1

   * - Check
     - Run
     - Result
   * - Equivalence checking of the new RTL (as reference) against a netlist
       of the old RTL from synthesis with same-polarity registers
     - ``make rtl-equiv EQUIV_TOP=hnt_tx_arb EQUIV_OLD_F=OLD/rtl/hnt_top_macros.f
       EQUIV_NEW_F=rtl/hnt_top_macros.f``, with the copy at ``OLD``
     - No answer (exit 2). The 1,800 s wall budget ran out with every compare
       point undecided. Not a pass. The log was not kept.
   * - Fallback with the open tools: both versions read by Yosys with
       ``read_slang``, flattened, memories mapped to registers, asynchronous
       resets made synchronous, and the moved nets renamed to their old names;
       then ``equiv_make`` and ``equiv_struct``, followed by ``equiv_simple
       -seq 2`` in one run and ``equiv_induct -seq 1`` in another
     - One-off script, not kept in the repository
     - No answer. ``equiv_struct`` left most cells unproven, ``equiv_simple``
       proved part of them with no failure, and ``equiv_induct`` had not
       returned when both were stopped. Not a pass. The log was not kept.
   * - Arbiter proofs of ``make formal`` on the present RTL
     - ``hnt_tx_arb.sby`` (every task) and ``hnt_tx_arb_drr.sby``, CI run at
       ``b61ce9a``
     - Stages 1 to 3 pass to depths 9, 8 and 8, the DRR contract is proved,
       and every cover statement is reached at the steps of the results
       table. The cover task ended at 640 s of its 780 s (see Gaps).
   * - Simulation
     - ``tx_arb`` and ``tx_arb_drr`` unit tests, and ``make test``, CI run
       at ``b61ce9a``
     - 15 of 15 unit tests pass. ``make test``: 352 pass and none fails.
   * - Mutants of the arbiter (m26, m27, m35), whose rows follow the moved
       lines
     - ``make mutants``, CI run at ``b61ce9a``
     - All three killed

Simulation
----------

The same requirements run as concurrent SVA in the simulator. The property
modules are bound into the units by ``formal/hnt_*_bind.sv``, and
``formal/hnt_formal_binds.f`` lists them for a testbench file list.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Simulation check
   * - Producer contract on P and NP
     - ``hnt_tx_stream_props`` bound into ``hnt_tx_req``
   * - Producer contract on Cpl and Msg
     - ``hnt_tx_stream_props`` bound into ``hnt_tx_arb``
   * - Arbiter contract
     - ``hnt_tx_arb_drr_props`` bound into ``hnt_tx_arb_drr``
   * - Class progress bound
     - ``chosen_in_time`` in ``hnt_tx_arb_drr``, over consecutive cycles with
       enable high, and ``second_is_candidate`` for the constraint the proof
       assumes
   * - One-to-one order per class, passing rules
     - ``order_per_class`` and ``passing_rules`` in ``hnt_tx_arb``
   * - Credit limits
     - ``hdr_within_limit``, ``data_within_limit``, ``hdr_outstanding`` and
       ``data_outstanding`` in ``hnt_tx_arb_credit``
   * - Append counts and rollback
     - ``hnt_append_props`` bound into ``hnt_append``
   * - Append payload
     - The unit testbenches compare the log contents
   * - Tag ownership
     - ``hnt_tag_table_props`` bound into ``hnt_tag_table``, over every tag

Gaps
----

* The arbiter and request unit proofs are bounded, at the depths in the
  results table.
* Progress is proved for the class arbiter alone. The free-choice stand-in
  of the order proofs may idle, so no bound covers a TLP from its queue to
  the link, and none is proved for the output stage or the request unit.
* The class arbiter's bound allows TLPs of 1 DW and a second TLP of any size
  behind any first. Real TLPs are at least 3 DWs and a first with a second
  fits one lane, so the bound is loose for real traffic.
* When a reset hits X, Y is excused more often than needed for a completion X,
  which is never dropped once whole.
* The quarantine length of a retired tag and the log pointer bounds of the
  completion space are not proved.
* The producer contract of the completer and message units is checked in
  simulation only.
* Two cover tasks finish close to their time limit. In the CI run at
  ``b61ce9a`` the cover task of ``hnt_tx_arb`` ended 640 s after its file
  started, 140 s short of the 780 s limit, and that of ``hnt_dll_tx_frame``
  at 629 s. A slower or busier machine may time them out, which fails the
  target.

Data link layer
---------------

Two units of Huntite-DLL have proofs: the Ack and Nak slot logic of the
replay unit (``hnt_dll_replay_acknak``) and the transmit framer
(``hnt_dll_tx_frame``). Both are read from ``rtl/dll`` with ``hnt_dll_pkg``
at their full sizes, and both harnesses hold reset in the first cycle. The
rules come from the DLL interface specification, sections "Ack and Nak" and
"Sequence numbers and tx_wait".

Ack and Nak slots
~~~~~~~~~~~~~~~~~

``hnt_dll_replay_acknak_fv`` compares the unit with a reference that takes
the eight slots of a cycle one at a time, slot 0 first. An Ack or Nak slot in
DL_Active is valid when its number is ACKD_SEQ or that of a TLP sent whole and
not yet acknowledged, as the slots before it left them, and it then becomes
ACKD_SEQ. A valid slot that moves ACKD_SEQ is progress and clears the replay
count, and a valid Nak that leaves a started TLP unacknowledged sets it. Any
other Ack or Nak is a Data Link Protocol Error. The reference registers the
slots for one cycle as the unit does, so its outputs line up with the unit's.

.. list-table::
   :header-rows: 1

   * - Property
     - Requirement
   * - ``ackd_seq_equal``
     - ACKD_SEQ equals the reference's own register, which is 4,095 after
       reset and after every link reset.
   * - ``progress_equal``
     - Some slot of the cycle acknowledged at least one TLP.
   * - ``nak_equal``, ``nak_pending_equal``
     - A valid Nak was applied, and a Nak of any number is in the state
       stage.
   * - ``nak_counted_equal``
     - A replaying Nak is left after the last progress of the cycle, so
       REPLAY_NUM counts once.
   * - ``all_acked_equal``
     - No started TLP is left unacknowledged after the cycle's slots.
   * - ``error_equal``
     - The Data Link Protocol Error pulse, one cycle after the state stage.

Environment. Every slot field, ``dl_active_i`` and ``link_reset_i`` are free
in every cycle. The newest whole TLP (``sent_seq_i``) is free with fewer than
2,048 TLPs unacknowledged, and the newest started TLP is that one or the one
after it, because at most one TLP is open on the port. The replay unit keeps
the first bound below 512 with its ring.

Sizes. The unit has no width parameter, so the proof is at 12-bit sequence
numbers and eight slots.

Proof. In trial runs outside ``make formal``, which left no record, a
k-induction of the outputs alone did not close with bitwuzla or yices, and abc
pdr timed out on every output, so each slot has a lemma of its own. The lemma
of slot ``n`` states that the reference's validity, progress and running
ACKD_SEQ after slot ``n`` equal the unit's ``valid`` and ``advances`` flags and
the number of its last valid slot up to ``n``. It also states that this number
lies in the window at or beyond every in-window slot up to ``n``, that progress
so far means ACKD_SEQ moved, and that the replay counts agree. Task ``slotN``
proves the lemma of slot ``N`` with the lemmas of the lower slots assumed, and
task ``prove`` proves the outputs with all eight assumed. No lemma assumes
itself or a higher slot, so together the tasks prove the outputs for every
reachable state.

The reference takes the slots from the unit's ACKD_SEQ, not from its own
register. ``ackd_seq_equal`` holds the two equal in every cycle, so the
reference still runs from 4,095 on its own. Every task is a k-induction at
depth 2, and the cover task reaches ``progress_then_error``,
``nak_cleared_by_ack``, ``nak_counted_late`` (a Nak in slot 7 behind at least
three other slots) and ``window_wrapped`` at step 2.

Transmit framer
~~~~~~~~~~~~~~~

``hnt_dll_tx_frame_fv`` follows one data bit from the TL port to the lane
output. A beat number (the count of beats taken in DL_Up since the link reset,
saturating at 31) and a DW position (0 to 15) are given in the first cycle and
held. Bit 0 of every DW is free data and the other 31 bits are tied to zero
(the ``Bit`` parameter selects another bit), except the two low Fmt bits, TD
and Length in DW 0 of each lane, which are free too, so every start has a
length of its own. The framer reads data only for the length and credits of a
start, and only the ring room properties check the length. When the watched
beat is taken, the harness records the bit and the lane's framing together with
the lane's index in the stream that the specification calls for: every lane of
a TLP taken in DL_Up gives one lane, and a TLP that ends at DW 7 gets one more
for its LCRC.

.. list-table::
   :header-rows: 1

   * - Property
     - Requirement
   * - ``watched_bit``
     - The lane at the recorded index carries the recorded bit in the same
       DW, for a DW inside the TLP.
   * - ``watched_framing``
     - That lane has the expected ``sop`` and ``eop``, and ``eop_dw`` one
       past the TL's last DW.
   * - ``no_extra_lane``
     - No more lanes leave than were taken in.
   * - ``held_within_buffer``
     - At most 10 lanes are taken and not yet out (the 8-entry FIFO and the
       output register).
   * - ``lane_progress``
     - A lane inside a TLP leaves in the cycle after ``lane_stop_i`` is low.
       A start leaves then too when ``start_ok_i``, DL_Active and the
       2,048 window allow it, ACKD_SEQ held still for a cycle, and the ring
       lanes its header gives fit ``room_i`` less the claims of the starts
       on the output, which must be three lanes or fewer.
   * - ``claims_fit_room``
     - The ring lanes claimed by the starts on the output, by their headers,
       fit the ``room_i`` of the cycle before less the claims of the starts
       then on the output.
   * - ``sequence_in_order``
     - The first start after a link reset carries 0, and every later start
       one more than the start before it, modulo 4,096, lane 0 before lane 1.
   * - ``next_seq_kept``
     - NEXT_TRANSMIT_SEQ in the unit is one past the last start on the
       output. This strengthens the induction of the sequence task.

The watched beat and DW are free, so the lane properties hold for every beat
and DW within the depth. A lost, doubled or reordered lane moves the index
of every later lane, and some choice of the watch then sees a wrong bit or
wrong framing. A lane kept back forever fails ``lane_progress``.

Environment. The TL follows its port rules, taken as assumptions:

* a beat held by ``tx_wait`` is presented again unchanged until a link reset;
* a start is only at DW 0 of a lane outside a TLP, and a lane 1 start only
  when lane 0 ends a TLP or is empty;
* an end only inside a TLP, and a start beat that also ends the TLP holds at
  least 3 DWs;
* after a link reset the TL starts again with a start beat.

``tx_valid_i`` is otherwise free, so idle beats may fall inside a TLP, which
the specification forbids and which only widens the proof. The link state
follows the control unit's encoding and order (DL_Inactive with
``link_reset_i``, DL_Feature or FC_INIT1, FC_INIT2 with ``dl_up_i``,
DL_Active with ``dl_active_i``, and back to DL_Inactive from any of them).
ACKD_SEQ is 4,095 in the cycle after a link reset and otherwise moves forward,
never past the newest start. ``start_ok_i``, ``room_i``, ``lane_stop_i``
and the MPS are free.

Sizes. The FIFO has the design's 8 entries, and sequence numbers are 12 bits.

Proof. Task ``bmc`` checks every property to depth 14 with the header fields
tied to zero (``LengthsOn`` 0), so every start claims one lane. That depth
holds traffic, a link reset and a TLP after the link comes up again (cover
``watched_after_reset`` at step 13). Task ``room`` checks every property with
the header fields free to depth 10. Task ``seq`` proves
``sequence_in_order`` and ``next_seq_kept`` by k-induction at depth 3 with the
lane checks left out (``LanesOn`` 0) and the header fields free, so the step
from 4,095 to 0 is covered too. The cover task, with the header fields tied
to zero as in ``bmc`` (free fields did not reach ``watched_after_reset`` in
780 s in a trial run that left no record), reaches ``watched_after_reset``
at step 13 and ``room_filled`` (two cycles of starts that claim the room
exactly), ``lane1_start_out`` and ``crc_lane_out`` at step 7 and
``watched_out`` at step 8.

DLL results
~~~~~~~~~~~

Depths count solver steps, one per clock cycle, with reset in step 0. The
rows are those of ``make formal`` in the CI run at ``b61ce9a``, with times
counted as in the TL results above. The tasks of each file ran one after
another.

.. list-table::
   :header-rows: 1

   * - Proof
     - Task
     - Engine
     - Result
     - Solver (s)
     - File (s)
   * - ``hnt_dll_replay_acknak``
     - ``slot0`` to ``slot7`` (slot lemmas)
     - smtbmc bitwuzla, k-induction
     - Proved, induction at depth 2
     - 228 in all, 84 the longest (``slot7``)
     - 254 (245)
   * - ``hnt_dll_replay_acknak``
     - ``prove`` (outputs)
     - smtbmc bitwuzla, k-induction
     - Proved, induction at depth 2
     - 4
     - (above)
   * - ``hnt_dll_replay_acknak``
     - ``cover``
     - smtbmc bitwuzla, cover
     - Every cover reached
     - 2
     - (above)
   * - ``hnt_dll_tx_frame``
     - ``bmc`` (lanes and start numbers, one-lane TLPs)
     - smtbmc bitwuzla, BMC
     - Passes to depth 14
     - 510
     - 629 (625)
   * - ``hnt_dll_tx_frame``
     - ``room`` (every property, free TLP lengths)
     - smtbmc bitwuzla, BMC
     - Passes to depth 10
     - 78
     - (above)
   * - ``hnt_dll_tx_frame``
     - ``seq`` (start numbers)
     - smtbmc bitwuzla, k-induction
     - Proved, induction at depth 3
     - 1
     - (above)
   * - ``hnt_dll_tx_frame``
     - ``cover``
     - smtbmc bitwuzla, cover
     - Every cover reached
     - 26
     - (above)

Planted faults. Each fault was applied to a copy of the unit outside the
repository, and the copy was run through the same harness and tasks. These
runs were made outside ``make formal`` and left no record.

.. list-table::
   :header-rows: 1

   * - Fault in the copy
     - Result
   * - ``hnt_dll_replay_acknak``: a slot is checked against every earlier
       in-window slot except the one just before it (loop bound ``slot - 1``)
     - Tasks ``slot1`` to ``slot7`` fail their lemma in the induction and end
       UNKNOWN, which fails the target. ``prove`` and ``cover`` pass, since
       they assume the lemmas. With the lemmas not assumed (``-G
       Lemmas=0``) a BMC of the outputs fails ``nak_equal`` and
       ``nak_counted_equal``.
   * - ``hnt_dll_tx_frame``: lane 1 of the output reads the same FIFO entry
       as lane 0
     - ``bmc`` fails ``watched_framing``.
   * - ``hnt_dll_tx_frame``: a second start in one beat gets the number of
       the first
     - ``seq`` fails ``sequence_in_order`` and ``next_seq_kept`` in the
       induction (UNKNOWN), and ``bmc`` fails both.

DLL simulation
~~~~~~~~~~~~~~

The same requirements run as concurrent SVA in the units' own assertion
sections, except the lane tracking:

.. list-table::
   :header-rows: 1

   * - Requirement
     - Simulation check
   * - Slots applied in order, error pulse
     - ``slots_in_order`` and ``error_in_order`` in
       ``hnt_dll_replay_acknak``, against a slot-by-slot function of the
       state stage (simulation only)
   * - Start numbers
     - ``start_numbered`` and ``start_numbered_lane1`` in
       ``hnt_dll_tx_frame``
   * - No lane lost, doubled or reordered
     - No assertion in the unit. The ``hnt_dll_tx_frame`` testbench compares
       every lane with its expected queue, and ``fifo_no_overflow`` and
       ``fifo_pointers`` check the FIFO counts.

The 27 unit tests of ``hnt_dll_replay`` and the 4 of ``hnt_dll_tx_frame``
pass with these assertions in the CI run at ``b61ce9a``. On the planted
copies above they fired, in simulation runs that left no record. The slot
fault was run against the 20 replay tests of that time. ``slots_in_order``
and ``error_in_order`` fired in ``replay_random_3`` and
``replay_recovery_random``, ``error_in_order`` alone in ``replay_skip_1`` and
``replay_skip_2``, and the other 16 passed on that copy. For the start number
fault, both start number assertions fired in ``tx_frame_random_2``, the one
test run on that copy.

DLL gaps
~~~~~~~~

* The framer's lane properties are bounded at depth 14, and at depth 10 with
  lengths of every size. Only the start numbers are proved for every depth.
* The framer harness takes ``room_i`` as given. That the replay unit's room
  counts every claim is checked in simulation only.
* The Ack and Nak proof assumes that the newest started TLP is the newest
  whole one or the one after it, and that fewer than 2,048 TLPs are
  unacknowledged. Neither is proved on ``hnt_dll_replay``.
* The rest of the replay unit (ring, records, replay order, REPLAY_TIMER and
  REPLAY_NUM) has no proof, nor have the receive units, the transmit mux and
  the flow control unit.
* ``lane_progress`` excuses a start for one cycle after ACKD_SEQ moves,
  because the framer's window flags are one cycle old.
* The framer harness asserts ``rst_n`` in the first cycle only, so a core
  reset in mid-traffic is left to simulation. Link resets fall anywhere. The
  Ack and Nak harness lets ``rst_n`` fall in any cycle.
