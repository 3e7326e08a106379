Mutation testing
================

We measure the strength of the unit tests by planting one-line faults in the
RTL and checking that the test named for each fault fails. The faults are
deliberate test bugs. Each one is applied to a copy of ``rtl/`` under
``build/mutants/``, and the product sources are never changed.

Huntite-TL's table, ``dv/mutants/table.tsv``, holds the 30 rows drawn for it
and one row added later (m36, which brings back the fault of a survivor that
had left, see below). The table is committed before any run. A row leaves it
only when it does not build or its line is gone, and later draws only add
rows. Where a rework only renamed the signals of a row's line, the row stayed
with the new names and the same fault (m26 here, d09 in Huntite-DLL's table).

Drawing the rows
----------------

``dv/mutants/draw.sh`` draws the table once. It reads every unit, which is a
file list under ``rtl/`` other than ``common/`` and ``macros/`` (so
``hnt_pkg``, the wrappers and the macro models are left out). The top level
is no unit either. A line is a candidate when it is one of these:

* the right-hand side of an ``assign`` or of a procedural assignment,
* the condition of an ``if`` or ``else if``,
* the expression of a port connection or a ``return``,
* a continuation line of any of them.

Comments, declarations, module headers, parameter overrides, ``for`` headers,
reset conditions and everything inside ``ifndef SYNTHESIS`` (the assertion
blocks) are skipped.

A candidate is a control line when it is a condition, when its target names
control state (state, valid, ready, enables, counters, pointers, credits and
similar words) or when its value is a flag (a ``1'b0`` or ``1'b1``, a
negation, a comparison or a logical operator). A port connection takes its
kind from the port name alone, and a ``return`` is always a data line. Every
other candidate is a data line.

Each candidate gets the fault of the first operator in
``dv/mutants/operators.tsv`` that applies to it, and only at the first place
where it applies. A line to which no operator applies is no candidate. The
list, in its fixed order:

.. list-table::
   :header-rows: 1

   * - Operator
     - Fault
   * - ``eq_to_ne``, ``ne_to_eq``
     - ``==`` and ``!=`` swapped
   * - ``lt_to_le``, ``gt_to_ge``, ``le_to_lt``, ``ge_to_gt``
     - boundary of a comparison moved by one
   * - ``and_to_or``, ``or_to_and``
     - ``&&`` and ``||`` swapped
   * - ``plus_to_minus``, ``minus_to_plus``
     - ``+`` and ``-`` swapped
   * - ``one_to_zero``, ``zero_to_one``
     - ``1'b1`` and ``1'b0`` swapped
   * - ``ones_to_zeros``, ``zeros_to_ones``
     - ``'1`` and ``'0`` swapped
   * - ``drop_not``
     - a logical negation dropped
   * - ``bitand_to_bitor``, ``bitor_to_bitand``, ``xor_to_and``
     - bitwise operator changed
   * - ``drop_invert``
     - a bitwise inversion dropped
   * - ``invert_condition``
     - a whole ``if`` condition inverted

The draw uses ``shuf`` with a fixed random source (an AES counter stream
keyed by a constant and the unit and kind), so the same RTL always gives the
same table. Every unit gets three rows, the remaining rows go to units in a
shuffled order, and data rows are dealt round-robin in that order until half
of the 30 rows are data. The test of a row is the first test of its unit
(the ``dut`` column of the test lists) whose name contains ``random``, or the
unit's first test when none does. m01, m15 and m23 were later set to older
tests of their units that catch the fault, and m22 and m35 to tests written
for them.

When a row leaves the table, ``draw.sh --add UNIT KIND`` appends one row of
the same unit and kind, taking the next line of the same shuffled order that
is not yet in the table. The ids of rows that left are kept in
``dv/mutants/retired.txt`` with the reason, so that a new row never takes
one of them.

Table columns
-------------

.. list-table::
   :header-rows: 1

   * - Column
     - Meaning
   * - ``id``
     - row name, ``m01`` upwards, never reused
   * - ``unit``
     - unit whose file list holds the file
   * - ``file``, ``line``
     - place of the fault in ``rtl/``
   * - ``kind``
     - ``control`` or ``data``, as defined above
   * - ``old``, ``new``
     - the line before and after the fault, without its indentation
   * - ``test``
     - name of the test, from the test lists, that must fail
   * - ``status``
     - ``drawn`` until the first run, then the result of the latest full run

Rows whose code moved in a rework were set to the new file and line by hand:
m06, m07, m15, m22 to m24, m26 to m30 and m35 in Huntite-TL's table, and d09
to d11, d13 to d15 and d23 to d26 in Huntite-DLL's. This is needed where the
text is repeated in its file (m06, m07, m30 and d14) and where it moved to
another file (m26, m28). Each of these rows keeps its drawn fault. The
other rows keep their drawn line, and the runner finds their text when it has
moved.

Running
-------

``make mutants`` runs every row of both tables and is part of ``make ci``.
``dv/mutants/run.sh`` does the work, with as many rows at a time as the
machine has cores (``JOBS``), and each proof with four solver jobs
(``PROOF_JOBS``):

#. Every test named by a row is first run on an unchanged copy. A
   test that fails there kills nothing, so its rows are reported as
   ``baseline-fail``.
#. For each row, every source directory of the repository (all but
   ``build/``) is copied to ``build/mutants/<id>/``, because the test file
   lists also reach outside ``rtl/`` and ``dv/``.
#. The row's old text is looked for on its line and, failing that, as the
   only line of the same file with that text. Whitespace is ignored in both
   comparisons, since the RTL is still being reformatted and edited. The
   line found is replaced by the new text, keeping its indentation. A row
   whose text is no longer in the file is ``gone``. A row whose text has
   moved to a line that is not unique is ``ambiguous``.
#. The copy's file list of the test is elaborated with slang. An error there
   makes the row ``no-build``.
#. The test is run in the copy with the same command line as ``make test``,
   under a wall-clock limit of 120 s (``MUTANT_TIMEOUT``).
#. A survivor that has an equivalence script ``dv/mutants/<id>.eqy`` is
   proved against the unchanged copy with eqy, under a limit of 1,800 s
   (``PROOF_TIMEOUT``).

The results are:

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - ``killed``
     - the test exits non-zero or does not end with ``TEST PASSED``, which
       includes a testbench watchdog or a failed assertion
   * - ``survived``
     - the test passes with the fault in place, and no proof closed
   * - ``equivalent``
     - the test passes and the eqy proof closed
   * - ``gone``
     - the old text is no longer in the file, so the row leaves the table
   * - ``ambiguous``
     - the old text moved and is found on more than one line
   * - ``no-build``
     - the fault does not elaborate
   * - ``timeout``
     - the wall-clock limit ran out, which is no kill
   * - ``proof-error``
     - eqy is missing, crashed, timed out or left a partition undecided
   * - ``baseline-fail``
     - the test fails without the fault
   * - ``no-test``
     - the row's test is in no test list
   * - ``no-result``
     - the row left no result, for example after a crash of the runner

The run prints one line per row (with the line used, when the text had
moved), the counts per unit, one line with the table's counts (rows, killed,
equivalent, survived with the waived among them, gone) and the lines
``N equivalent, N gone`` and ``N killed, N survived``. It fails when any row
survived without a waiver or ended in anything other than ``killed``,
``equivalent`` or ``gone``, when a waiver names no row of the table, and when
a waived row did not survive, so a waiver that is no longer needed must be
taken out. A ``gone`` row is printed so that it can be taken out of the table
and replaced with ``draw.sh --add``. ``run.sh --update`` also writes the
results into the status column, with ``waived`` for a waived survivor.

A survivor gets a new test that kills it, or a proof with eqy or mcy that the
fault is equivalent. At most two rows of a table may instead be waived, in
``dv/mutants/waivers.txt`` and ``dv/mutants/dll_waivers.txt``, one line each
with the row id and the reason. A survivor whose row leaves the table because
its line is gone comes back as a new row with the same fault on the line that
now does that job.

Equivalence proof
-----------------

The script ``dv/mutants/m17.eqy`` compares ``hnt_rx_fc_pdata`` with its
mutated copy. Both sides are read with slang, and every register is given its
reset value as its initial value by simulating two cycles of reset. The ring
RAM, the FIFOs and the append writer are unchanged, so they are black boxes
on both sides and their outputs are matched. ``kept_line_q`` and
``kept_valid_q`` are left unmatched, so that they sit in one partition and the
proof sees the flag that guards the line. Every partition is proved by
induction (depth 5), with PDR as a fallback. The proof has 2,296 partitions.

The script ``dv/mutants/m31.eqy`` compares ``hnt_completer_form`` with its
mutated copy, in which ``tlp_left_q`` resets to ones. The count is loaded at
the start beat of every completion TLP and read only while a TLP is open
(``in_tlp_q``), so the fault should never reach a beat that is taken. Both
sides are wrapped in ``hnt_completer_form_qualified``
(``dv/mutants/hnt_completer_form_qualified.sv``) and flattened, and the
wrapper's outputs are compared. The outputs are qualified as their consumers
read them:

.. list-table::
   :header-rows: 1

   * - Output
     - Compared
   * - ``cpl_beat_o``, ``cpl_meta_o``
     - only while ``cpl_valid_o`` is high, as the Cpl queue takes them
   * - ``err_o``
     - ``valid`` in every cycle, the other fields only while ``valid`` is
       high
   * - ``cpl_valid_o``, ``cpl_abort_o``, ``head_pop_o``, ``window_pop_o``,
       ``cfg_load_o``, ``idle_o``
     - in every cycle

The count, ``in_tlp_q``, ``sop`` and ``need_two_cont`` are left unmatched, so
that the guard and every net that reads the count stay in one partition
instead of being cut apart. The former's input ports and its combinational
data merge are left unmatched too, and each wide output is one partition, so
the proof has 120 partitions. Induction and PDR are used as for m17, and
induction closes every partition.

The script ``dv/mutants/m33.eqy`` compares ``hnt_msg_err`` with its mutated
copy, with memories mapped to registers and the whole unit in one partition.

The script ``dv/mutants/m05.eqy`` compares ``hnt_msg_err`` with its mutated
copy, in which the message beat defaults to ones instead of zeros. The beat
carries the 4-DW header and at most one data DW, and ``eop_dw`` is 3 or 4, so
only the data DWs after the end DW keep the default. The Huntite-TL
interface specification (DLL transmit, DLL receive) ends a TLP at its end DW
(``tx_eop_dw``), so the DWs after it belong to no TLP. Both sides are wrapped
in ``hnt_msg_err_qualified`` (``dv/mutants/hnt_msg_err_qualified.sv``) and
flattened, with memories mapped to registers, and the wrapper's outputs are
compared as a valid beat is read:

.. list-table::
   :header-rows: 1

   * - Output
     - Compared
   * - ``msg_beat_o``
     - ``sop``, ``eop``, ``eop_dw`` and the data DWs up to ``eop_dw`` (every
       DW of a beat with ``eop`` low), only while ``msg_valid_o`` is high
   * - ``msg_valid_o``, ``msg_meta_o``, ``msg_tx_ready_o``, ``msg_accept_o``,
       ``msg_wait_o``, ``msg_rx_valid_o``, ``msg_rx_o``, ``rx_msg_ready_o``,
       ``cfg_adopted_o``, ``err_event_o``, ``err_advisory_o``,
       ``hdr_log_valid_o``, ``hdr_log_o``, ``hdr_log_type_o``, ``fn_idle_o``
     - in every cycle

The unit's own ports are left unmatched, since they only repeat the wrapper's,
and each wide output and register is one partition, which leaves 56
partitions. Induction closes each of them quickly except the header log
candidate (``cand_hdr``), a priority mux over the error sources, on which
neither induction nor PDR alone was quick. That partition goes straight to
ABC, where ``dc2`` merges the identical logic of both sides before PDR, and
PDR stays the fallback for the others. As a check of the script, the proof was
run by hand from a copy made as the runner makes it, once with ``eop_dw``
raised to 5 for a message with data and once with data DW 3 set to ones. Both
failed on the partition of ``msg_beat_o``.

The script ``dv/mutants/d12.eqy`` compares ``hnt_dll_replay`` with its
mutated copy, in which the bank data of ``hnt_dll_replay_lanes`` defaults to
ones. A bank FIFO writes its memory only under push, and a bank without a lane
in the cycle is not pushed. The whole replay unit is read, so the lane unit is
checked at both sets of parameters it is given there (``u_new`` and
``u_queue``). The Ack/Nak unit, the ring and the record RAMs are unchanged,
so they are black boxes on both sides. The FIFO memories are mapped to
registers after ``opt_reduce`` has folded their write enable, which gives one
register per word, and the words are matched by name. ``bank_in``,
``bank_push`` and the FIFOs' push and input ports are left unmatched, so that
the data and the push that guards it stay in one partition. Each bank FIFO is
one partition, each lane unit's own logic is one and the rest of the unit is
one, so the proof has 11 partitions instead of one for each bit of the FIFO
words. Every partition closes by induction of length 1. As a check of the
script, it was run once by hand on a copy in which a lane pushed from slot 1
is written as ones. It failed on 8 of the 11 partitions, but slowly, since
induction gives no answer there and PDR has to find the difference. A later
change that made the row a real fault could therefore end at the proof's
limit, as a proof error, which fails the run as well.

Results
-------

The figures are those of ``make mutants`` in the CI run at ``b61ce9a``, whose
RTL, tables and scripts are those of the present commit. It used the target's
defaults (8 rows at once, four solver jobs per proof, 1,800 s per proof) on 8
cores, beside the coverage lane, and took 763 s for both tables. Both passed.
The status column was last written by ``run.sh --update`` at ``1cee295``, on
the same RTL, and agrees with it.

.. list-table::
   :header-rows: 1

   * - Table
     - Rows
     - Killed
     - Equivalent
     - Survived
   * - Huntite-TL
     - 31
     - 26
     - 4 (m05, m17, m31, m33)
     - 1, waived (m36)
   * - Huntite-DLL
     - 30
     - 29
     - 1 (d12)
     - none

No row was gone, ambiguous, timed out or undecided. The proofs set the time:
m33 took 455 s, d12 295 s, m17 176 s, m31 149 s and m05 26 s, and every other
row ended within 11 s. Rows marked with a line below were found there by
their text, away from the line in the table.

m33 spends its time in its one partition (447 s of processor time in that
run), so the default limit of ``PROOF_TIMEOUT`` is 1,800 s, which leaves room
on a loaded or smaller machine. An undecided proof still fails the row.

.. list-table::
   :header-rows: 1
   :widths: 5 12 8 28 28 18 10

   * - Row
     - Unit
     - Kind
     - Old
     - New
     - Test
     - Result
   * - m01
     - hnt_cfg_ctl
     - data
     - ``cfg_next_q   <= '0;``
     - ``cfg_next_q   <= '1;``
     - ``cfg_ctl_random_2``
     - killed, at line 158
   * - m02
     - hnt_cfg_ctl
     - control
     - ``end else if (settled && all_adopted) begin``
     - ``end else if (settled || all_adopted) begin``
     - ``cfg_ctl_random_1``
     - killed, at line 116
   * - m03
     - hnt_cfg_ctl
     - control
     - ``assign cfg_ack_o    = (state_q == StAck);``
     - ``assign cfg_ack_o    = (state_q != StAck);``
     - ``cfg_ctl_random_1``
     - killed, at line 172
   * - m05
     - hnt_msg_err
     - data
     - ``msg_beat_o        = '0;``
     - ``msg_beat_o        = '1;``
     - ``msg_err_random_1``
     - equivalent, at line 349
   * - m06
     - hnt_msg_err
     - control
     - ``hdr_log_valid_o <= 1'b0;``
     - ``hdr_log_valid_o <= 1'b1;``
     - ``msg_err_random_1``
     - killed
   * - m07
     - hnt_msg_err
     - control
     - ``out_valid_q <= 1'b0;``
     - ``out_valid_q <= 1'b1;``
     - ``msg_err_random_1``
     - killed
   * - m08
     - hnt_append
     - data
     - ``assign slot_end     = slot1 + slot_t'(cnt1);``
     - ``assign slot_end     = slot1 - slot_t'(cnt1);``
     - ``append_random_1``
     - killed
   * - m09
     - hnt_append
     - data
     - ``assign pos1         = base_pos + count_t'(cnt0);``
     - ``assign pos1         = base_pos - count_t'(cnt0);``
     - ``append_random_1``
     - killed
   * - m10
     - hnt_append
     - control
     - ``if (seg_en_i[1] && seg_eop_i[1] && !seg_drop_i[1]) begin``
     - ``if (seg_en_i[1] || seg_eop_i[1] && !seg_drop_i[1]) begin``
     - ``append_random_1``
     - killed
   * - m11
     - hnt_append
     - control
     - ``end else if (seg_en_i[0] && seg_eop_i[0] && !seg_drop_i[0]) begin``
     - ``end else if (seg_en_i[0] || seg_eop_i[0] && !seg_drop_i[0]) begin``
     - ``append_random_1``
     - killed
   * - m12
     - hnt_completer
     - data
     - ``write_in          = '0;``
     - ``write_in          = '1;``
     - ``completer_random_1``
     - killed
   * - m14
     - hnt_completer
     - control
     - ``assign tgt_p_valid_o = write_out_valid && !fn_reset_i;``
     - ``assign tgt_p_valid_o = write_out_valid || !fn_reset_i;``
     - ``completer_random_1``
     - killed
   * - m15
     - hnt_completer
     - control
     - ``issue_valid_q <= 1'b0;``
     - ``issue_valid_q <= 1'b1;``
     - ``completer_fn_reset_5``
     - killed
   * - m17
     - hnt_rx_fc
     - data
     - ``kept_line_q  <= '0;``
     - ``kept_line_q  <= '1;``
     - ``rx_fc_random_1``
     - equivalent, at line 269
   * - m18
     - hnt_rx_fc
     - control
     - ``line_b_data = (s1_src_b_q == SrcRam) ? line_t'(ram_rdata) : cap_b_q;``
     - ``line_b_data = (s1_src_b_q != SrcRam) ? line_t'(ram_rdata) : cap_b_q;``
     - ``rx_fc_random_1``
     - killed, at line 333
   * - m19
     - hnt_rx_parse
     - data
     - ``assign seg1_after  = seg1_short ? '0 : seg1_dws - hdr_dws_in[1];``
     - ``assign seg1_after  = seg1_short ? '0 : seg1_dws + hdr_dws_in[1];``
     - ``rx_parse_random_1``
     - killed
   * - m20
     - hnt_rx_parse
     - control
     - ``if (!fmt_in[2]) begin``
     - ``if (fmt_in[2]) begin``
     - ``rx_parse_random_1``
     - killed
   * - m21
     - hnt_rx_parse
     - control
     - ``seg1_pos.pay_first = DwIdxW'(LaneDw) + DwIdxW'(hdr_dws_in[1]);``
     - ``seg1_pos.pay_first = DwIdxW'(LaneDw) - DwIdxW'(hdr_dws_in[1]);``
     - ``rx_parse_random_1``
     - killed
   * - m22
     - hnt_tag_cpl
     - data
     - ``quar_o    <= '0;``
     - ``quar_o    <= '1;``
     - ``tag_cpl_reset_grant_late``
     - killed
   * - m23
     - hnt_tag_cpl
     - control
     - ``assign tick = (presc_q == '0);``
     - ``assign tick = (presc_q != '0);``
     - ``tag_cpl_timeout``
     - killed
   * - m24
     - hnt_tag_cpl
     - control
     - ``.in_valid_i (f1_valid_q && !fn_reset_i),``
     - ``.in_valid_i (f1_valid_q || !fn_reset_i),``
     - ``tag_cpl_random_1``
     - killed
   * - m26
     - hnt_tx_arb
     - data
     - ``assign sent_behind = sent_i - chosen_mark_q;``
     - ``assign sent_behind = sent_i + chosen_mark_q;``
     - ``tx_arb_random_1``
     - killed
   * - m27
     - hnt_tx_arb
     - control
     - ``drop_now = 1'b0;``
     - ``drop_now = 1'b1;``
     - ``tx_arb_random_1``
     - killed
   * - m28
     - hnt_tx_req
     - data
     - ``assign to_bound   = size - (ChunkW'(s_off_q) & (size - 1'b1));``
     - ``assign to_bound   = size + (ChunkW'(s_off_q) & (size - 1'b1));``
     - ``tx_req_random_1``
     - killed
   * - m29
     - hnt_tx_req
     - data
     - ``assign len_dw  = TlpDwW'((span + (DmaLenW + 1)'(3)) >> 2);``
     - ``assign len_dw  = TlpDwW'((span - (DmaLenW + 1)'(3)) >> 2);``
     - ``tx_req_random_1``
     - killed
   * - m30
     - hnt_tx_req
     - control
     - ``if (start_tlp) begin``
     - ``if (!(start_tlp)) begin``
     - ``tx_req_random_1``
     - killed
   * - m31
     - hnt_completer
     - data
     - ``tlp_left_q     <= '0;``
     - ``tlp_left_q     <= '1;``
     - ``completer_random_1``
     - equivalent, at line 272
   * - m32
     - hnt_rx_fc
     - data
     - ``taken_pick[pick] = '0;``
     - ``taken_pick[pick] = '1;``
     - ``rx_fc_random_1``
     - killed, at line 113
   * - m33
     - hnt_msg_err
     - data
     - ``msg_meta_o.tlp_dw       = out_has_data_q ? (TlpDwW + 1)'(5) : (TlpDwW + 1)'(4);``
     - ``msg_meta_o.tlp_dw       = out_has_data_q ? (TlpDwW - 1)'(5) : (TlpDwW + 1)'(4);``
     - ``msg_err_random_1``
     - equivalent
   * - m35
     - hnt_tx_arb
     - data
     - ``topped_after[c]     = deficit_q[c] + (Quantum[c] - deficit_t'(size_i[c]));``
     - ``topped_after[c]     = deficit_q[c] - (Quantum[c] - deficit_t'(size_i[c]));``
     - ``tx_arb_drr_shares_1``
     - killed
   * - m36
     - hnt_tx_arb
     - data
     - ``beat_data_o[k]             = '0;``
     - ``beat_data_o[k]             = '1;``
     - ``tx_arb_random_1``
     - survived (waived)


Open rows and waivers
---------------------

* m31 (``hnt_completer``, reset value of ``tlp_left_q``) survives its test and
  depends on the proof described above. Its first form, with every net of
  the former matched by name, gave one partition per bit and did not finish
  within the 1,800 s limit. The present form cuts only at registers and the
  wide outputs, which leaves 120 partitions.
* m33 (``hnt_msg_err``) narrows the cast of the constant 5 to ``TlpDwW - 1``
  bits, which still holds it, so the fault changes no logic. It survives its
  test and has the proof ``dv/mutants/m33.eqy``, in which the whole unit is
  one partition (the partition step crashed on this unit with one partition
  per net, and needs the memories mapped to registers).
* m35 (``hnt_tx_arb``, the deficit a chosen class keeps after a new quantum)
  survives every test of ``dv/unit/tx_arb``, which check order, credit and
  framing but not how the classes share the link. The class arbiter test
  ``tx_arb_drr_shares_1`` (``dv/unit/tx_arb_drr``) keeps every class
  saturated with random TLP sizes and checks that the DWs served per quantum
  of any two classes differ by no more than one quantum and one maximum TLP
  of each. It fails on the fault (in CI at ``b61ce9a`` two classes differed
  by up to 1,173 quanta, against bounds below 5), so the row names it.
* m22 (``hnt_tag_cpl``, every tag quarantined at reset) is killed by
  ``tag_cpl_reset_grant_late``, which presents a tag request in the second
  cycle after reset and requires the grant in that cycle. The row keeps that
  test although the first-cycle test ``tag_cpl_reset_grant`` now passes too.
* m17 (``hnt_rx_fc``, reset value of ``kept_line_q``) is proved equivalent.
  As a check of the script, the same proof with ``kept_valid_q`` also reset
  to one was run once and failed on the partition of ``src_a``.
* m05 (``hnt_msg_err``) sets the unused DWs of a message beat to ones instead
  of zeros. No test can fail on it, because under the interface specification
  the DWs after the end DW belong to no TLP, and the DLL ignores them. It
  was waived for that reason until the proof ``dv/mutants/m05.eqy`` (above)
  showed it equivalent on the beat as a consumer reads it.
* m36 (``hnt_tx_arb``) brings back the fault of m25. m25 set the zero fill of
  a queue's beat to ones, survived its test and was waived, and left the
  table when the queue came to show two beats, for two starts per beat, and
  its line went. Its logic is still in the design: each beat that
  ``hnt_tx_arb_queue`` shows is zero-filled above the stored DWs, in a loop
  over the two beats. m36 puts
  the same fault on that line as an extra row, and it survives
  ``tx_arb_random_1`` as m25 did. The NP and Msg queues keep the first eight
  DWs of a beat, in which their TLPs end, so the fill reaches only DWs after
  the end DW, and in the P and Cpl queues it is overwritten. It is the one
  waived row of the table (``dv/mutants/waivers.txt``). An equivalence proof
  would have to be made at the arbiter's output, where the end DW is known,
  and equivalence checking of the whole arbiter gave no answer within
  1,800 s when it was split.
* m04, m13, m16, m25 and m34 left the table because their lines are gone, and
  m31 to m33 and m35 were drawn in their place (``dv/mutants/retired.txt``).
  Of these, only m25 had survived: m04 was killed before its line went, m13
  and m16 were already gone at the first run, and m34 left before any run
  reached it. m25's fault is back as m36, and the others were not brought
  back.

Other limits of the method:

* The build check uses slang, the front end of ``make lint``. A fault that
  slang accepts and the simulator rejects would be counted as a kill. No row
  of this table does that.
* The control or data kind comes from names and operators, not from a
  netlist, so a position counter with ``first`` in its name (m21) counts as
  control.
* A row that moved is placed by its text alone. A moved line whose text is
  unchanged but whose meaning changed around it is still run.
* The equivalence proofs treat unchanged parts as black boxes (the RAMs, the
  FIFOs and the append writer for m17, the Ack/Nak unit, the ring and the
  record RAMs for d12), which holds only while the mutated copy differs from
  the unchanged one in the mutated line alone, as the runner makes it.
* The proofs of m05 and m31 compare outputs as their consumers read them,
  through the wrappers in ``dv/mutants/``. They rest on the qualification:
  for m05 that the DWs after a TLP's end DW belong to no TLP, for m31 that
  the Cpl queue and the error collector read the beat and the error fields
  only with their valids. A consumer that read
  more would need the proof made again.

Huntite-DLL
-----------

The data link layer has its own table of 30 rows, ``dv/mutants/dll_table.tsv``
with ids ``d01`` to ``d30``, drawn once by ``BLOCK=dll dv/mutants/draw.sh``
with the same operator list and candidate rules over the eight DLL units
(every file list ``rtl/dll/hnt_dll_*.f`` but the block's own list), three rows
a unit at least and half of them data rows, and committed before any run. Its
own seed keeps the draw repeatable. The test of a row is chosen as for
Huntite-TL's table, which gives ``hnt_dll_fc`` its first test, since none of
its tests has ``random`` in its name. d14 was later set to an older test that
catches it, and d05 and d30 to tests written for them. ``make mutants`` runs
every row after those of Huntite-TL, with the waivers of
``dv/mutants/dll_waivers.txt``, which holds none. No row has left the table.

The latest run (see Results for its commit) gave 29 rows killed and d12 proved
equivalent, with no survivor. The first run left five survivors that new
checks in the unit tests then killed: d03 by a check of the Feature DLLP
spacing, d04 by a check that the TL's limits are zero while the link is down,
d10 and d11 by end lanes without a start after a core reset, and d27 by a
check that the STP token fields are zero on an idle beat. d14 is caught in
``replay_link_reset_1`` by an assertion inside the replay unit
(``drop_only_after_jump``), not at a port. Three rows took longer:

* d05 (``hnt_dll_fc``, reset value of ``recorded_q``) cannot be seen at the
  block's ports, because there the link reset clears the register in every
  cycle before the first InitFC can be recorded, and it was waived for that
  reason. The unit test ``dll_fc_reset_direct_1`` now releases the unit's
  ``rst_n`` with ``link_reset_i`` low and the link state held in FC_INIT1,
  FC_INIT2 or DL_Active, and expects the state of a link that has just
  started. It fails on the fault (``fi1_done`` high with a type not
  recorded), so the row names it and the waiver is gone. The case cannot
  arise inside the block, so the test checks the unit's own reset rather
  than a path the block uses.
* d12 (``hnt_dll_replay_lanes``, the value offered to a lane FIFO that takes
  no lane in the cycle) is never stored, because the FIFO writes only on a
  push. It was waived while equivalence checking did not close on it, and is
  now proved equivalent by ``dv/mutants/d12.eqy`` (above).
* d30 (``hnt_dll_tx_mux``) moves by one beat the boundary at which an
  ordinary UpdateFC moves up ahead of a long TLP start. The specification's
  64-cycle bound does not see that beat, so its drawn test
  ``tx_mux_random_1`` passes on it, and the mux's four rows were kept out of
  CI while it survived. A stricter check added once to the mux's testbench
  failed on the design and was withdrawn. The cause was the testbench, whose
  room was 40 less the age where the transmit mux section of the DLL
  architecture notes gives 54 less the age. The reference now predicts the
  moved-up UpdateFC by the notes' rule exactly, and
  ``tx_mux_fc_long_start_1`` offers starts whose ``len_dw / 16`` lands on
  the room and fails unless at least one such beat is decided by the
  boundary. It fails on d30, so the row names it.

No row of either table was redrawn, and m36 is the one row that came back.
