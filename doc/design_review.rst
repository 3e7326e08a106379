Design review
=============

Huntite-TL
----------

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below is a case that failed on the
plan as first written, with the fix now built into the design. A second
reading of the plan later added the cases R-1 to R-6, and a review of the
design as built (after the first release of all eight units) added AB-1 to
AB-7. A second review of the design as built, made from the documents after
the changes for those cases, added the NR cases, and a third one the RW
cases. Several of them found the
documents silent where the design was already right, and those rows say so.
The last column names the test or run that covers the case, or
says that none does yet. A test listed in the known issues still fails on the
design.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A 256-byte read returned with RCB 64 as four completions back to back.
       The second one is checked in the beat where the first ends, against
       stale tag state, and is dropped. The same happens to two 1-DW
       completions of an 8-byte read at 0x3C in one beat.
     - high
     - The completion check forwards the effect of every older completion of
       the same tag still in the pipeline, lane 0 first, and its rollback when
       it is nullified.
     - Top test ``dr1_rcb_split``, unit test ``tag_cpl_dr1``, pipeline model ``hnt_tag_pipe`` (``make model``).
   * - DR-2
     - Rings sized exactly to their credits or reservations with macros that
       have no write mask. A partial-line write of a new TLP overwrites unread
       data of an older one (completion log, posted data, and a duplicate
       completion written speculatively into a full log).
     - high
     - Only full lines are written, and the open line is read from the
       accumulator. Checks settle before any append, and an append never runs
       past its header's length. Free space counts from the tail's line, with
       one line of slack in every ring.
     - Top tests ``dr2_log_full`` and ``dr2_posted_ring``, unit tests ``tag_cpl_dr2``, ``tag_cpl_dr2_queued`` and ``rx_fc_full_ring``.
   * - DR-3
     - Posted TLPs that hit no BAR were dropped without returning credits, so
       32 of them stop posted traffic for good.
     - high
     - Every TLP delivered by the DLL returns its credits, except nullified
       and Receiver Overflow TLPs.
     - Top test ``dr3_ur_credits``, unit test ``rx_fc_drop_returns``.
   * - DR-4
     - ``rst_n`` in mid-traffic with the link up leaves the DLL with a start
       and no end and both credit counters out of step.
     - high
     - ``rst_n`` is legal only with the DLL in reset or the link down, which
       an assertion checks, and the block waits for link up low then high.
     - Top test ``reset_rst`` and the assertion ``reset_with_link_down`` in ``hnt_top``.
   * - DR-5
     - A 4 KB BAR read at MPS 128 or 512 needs more Cpl queue than exists, so
       it is never taken and blocks every later non-posted request.
     - high
     - The completer pushes completions one TLP at a time under the queue's
       ready, which holds the target response channel back.
     - Top test ``dr5_big_bar_read``.
   * - DR-6
     - All data credits of a write were returned when its header was taken,
       so the host could overwrite data the target had not yet read.
     - medium
     - Header credits return with the header, data credits as the data
       leaves the buffer.
     - Top test ``dr6_target_stall``.
   * - DR-7
     - A read held until a whole earlier write was queued deadlocks when the
       write's data waits on that read.
     - medium
     - A read is ordered only behind write data accepted before it (see R-2
       for the refinement).
     - Top test ``dr7_read_after_write``, unit tests ``tx_req_order_1`` and ``tx_req_partial_1``.
   * - DR-8
     - A Bus Master Enable clear that waited for all tags, with timeouts
       disabled, never acknowledged and blocked a later FLR.
     - medium
     - No acknowledge waits for tags. A transactions-pending output tracks
       them, and a struct that sets FLR may replace a pending change.
     - Top test ``dr8_bme_flr``.
   * - DR-9
     - Posted TLPs became eligible only after the previous one had fully left,
       which gave 36.6 bytes per cycle for 4 KB writes at MPS 256.
     - high
     - A TLP counts as sent for ordering when it is chosen.
     - Top test ``tx_throughput`` (51.0 bytes per cycle, ``make test`` at
       b61ce9a).
   * - DR-10
     - Partial-line rewrites left the log reader at 42.7 bytes per cycle with
       no margin for random tag order.
     - medium
     - Full-line writes only, the open line read from the accumulator, and a
       reader pipelined across tag boundaries.
     - Top test ``rx_throughput`` (42.7 bytes per cycle in order and 44.8 in
       random tag order, ``make test`` at b61ce9a). The completion log alone
       gives 40.0 for 4 KB reads in any order in the same run (unit test
       ``tag_cpl_throughput_any_order``), with no margin to the target of
       40, and the test failed in the coverage run (known issue).
   * - DR-11
     - An RCB change waited for the completer's next request, so its
       acknowledge could take over 512 cycles or never come.
     - low
     - RCB and MPS are read when each completion is formed, and an idle unit
       adopts at once.
     - Top test ``dr11_rcb_change``.
   * - R-1
     - The configuration write that sets Initiate FLR has its completion
       dropped by the FLR it starts, and the host times out.
     - high
     - Configuration space answers that write before it requests the FLR, and
       an FLR keeps and sends every completion already queued.
     - Top test ``r1_flr_cfg_write``.
   * - R-2
     - A read waits behind a write TLP whose first beat was accepted but whose
       other beats wait for that read, so both wait for good.
     - high
     - A read is ordered only behind write TLPs whose last byte was accepted
       before the read.
     - Top test ``r2_partial_tlp``, unit test ``tx_req_partial_1``.
   * - R-3
     - After an FLR or link down the application still answers a read the
       reset cancelled, and its data answers the next host read.
     - high
     - Contexts of reads outstanding at the target survive the reset marked
       cancelled, and their responses are discarded.
     - Top test ``r3_stale_response``, unit test ``completer_fn_reset_5``.
   * - R-4
     - A read waiting at a shared target request channel blocks a later
       posted write, so posted progress depends on transmit progress.
     - high
     - Posted and non-posted target requests use separate channels.
     - Top test ``r4_posted_bypass``.
   * - R-5
     - Lowering MPS made completions already in flight malformed.
     - medium
     - The receive limit for completions is lowered only once no tag is
       outstanding.
     - Top test ``r5_mps_lower_cpl``.
   * - R-6
     - The data beats left over from a write aborted by a Bus Master Enable
       clear had no defined owner.
     - medium
     - The application supplies every beat of an accepted write and the block
       discards the rest of an aborted one. FLR and link down reset the
       function's DMA engines with the block.
     - Top tests ``r6_bme_abort_write`` and ``bme_abort``.
   * - AB-1
     - A 4 KB BAR read is followed by the configuration write that sets
       Initiate FLR. The target answers both, but the read's completions still
       occupy the Cpl queue, so the write's completion is not yet queued when
       the FLR starts. The FLR drops every context, answered ones included, and
       the host's configuration write times out. Replay waits and finite
       completion credits make it more likely.
     - high
     - A function reset cancels only contexts whose response has not fully
       arrived. Answered contexts still form and queue their completions, and
       the FLR acknowledge waits until they are queued whole.
     - Top test ``ab1_flr_answered``.
   * - AB-2
     - A message taken in the cycle after the last beat of a short write gets
       its posted number before the write TLP, still in the realigner, reaches
       the posted queue, so the message leaves first. After a 4 KB write the
       message can pass up to two whole TLPs of the write.
     - high
     - A message is ordered behind every write TLP whose last byte was accepted
       before it, as reads are.
     - Top tests ``ab2_msg_after_write_16`` and ``ab2_msg_after_write_4k``,
       which also take the message together with the last beat and before the
       first data beat of the write.
   * - AB-3
     - FLR retires 200 outstanding reads at MPS 512 into quarantine, which
       releases the completion MPS limit. Software lowers MPS to 128, and the
       late 512-byte completions of the retired tags are taken as Malformed
       (fatal) instead of being dropped in silence.
     - high
     - The receive limit for completions is lowered only when no tag is live
       or in quarantine.
     - Top test ``ab3_flr_quarantine_mps``. The log cannot hold
       200 reads of 4 KB, so the test keeps four 4 KB reads and 196 short ones
       outstanding.
   * - AB-4
     - With two transmit starts per beat, two reads can start in one beat, but
       the tag table takes one sent report per beat. The second tag's timer
       never starts, and its completion is flagged as arriving before the read
       was sent.
     - high
     - Two read starts and tags per beat reach the tag table. Queues get a
       second head where two TLPs of one class can leave in a beat, and the
       credit check and order numbers of the second TLP count the first.
     - Top tests ``ab4_two_starts`` (reads and 1-DW completions released from
       withheld credits, a dropped read that must time out, and the figure
       ``short_tlps_per_beat_queued``) and ``ab4_two_starts_random``.
   * - AB-5
     - With the log freed per line and lines shared between tags, a shared line
       cannot be freed while one of its tags waits, yet the DW count shows
       space. Reads are granted on it and their completions find no line. With
       unshared lines, two completions ending in one beat need two line writes
       in one cycle.
     - high
     - Each read's data is stored by address-aligned 64-byte line, never
       shared, with one line reserved per chunk. Completions of one read split
       only at RCB boundaries, so each line is written whole by one completion.
       Lines are freed per bank, with a write buffer.
     - Top tests ``ab5_log_full_waiting`` and ``ab5_rcb_rule_broken``, and
       ``rx_throughput`` for the random-order figure.
   * - AB-6
     - A change of requester ID fails every outstanding read, because
       completions are checked against the current ID rather than the one each
       read was sent with.
     - medium
     - Each completion is checked against the requester ID that its read
       carried.
     - Top test ``ab6_rid_change``.
   * - AB-7
     - A DMA read taken while Bus Master Enable is low is not aborted if Bus
       Master Enable is set again before the read engine splits it. The write
       engine counts such requests, the read engine does not.
     - medium
     - Reads taken while Bus Master Enable is low are counted and aborted, as
       writes are.
     - Top test ``ab7_bme_read_abort``.
   * - NR-1
     - The log is filled by 256 reads of 8 bytes at offset 0x3C (two lines each)
       while read data is held back, and each is answered by one completion, two
       per beat. Delivery starts and 100 new reads of the same kind take the
       freed lines and are answered back to back while the first batch is still
       being read out. Four lines can arrive per cycle, but the write buffer
       drains only into banks that hold a free line and that the reader is not
       using. When the free lines sit in two banks the buffer overflows and
       lines are lost, and the receive side cannot stall.
     - high
     - A read is granted only while the lines of granted reads not yet in a
       bank fit the largest count m with ``sum_b min(f_b, k) >= min(4k, m)``
       for every k, taken from per-bank free counts in a four-stage
       pipeline. The drain takes the banks with the most free lines first
       and no longer waits for the reader, and a line of a failed or ended
       read takes no bank. The drain then places every ready line, up to four
       a cycle, each cycle.
     - Top tests ``nr1_line_burst``, ``log_selective_free_s3``, ``_s8`` and
       ``_s9``, and ``rx_throughput``. Unit tests ``tag_cpl_bank_burst``, ``tag_cpl_bank_rule`` (free lines in two
       banks, then two-line reads two a beat) and ``tag_cpl_random_lines``.
       Bank model ``hnt_cpl_banks`` (``make model``).
   * - NR-2
     - An InitFC strobe in the first cycle of link up is lost when that cycle
       comes right after ``rst_n``, so the block has no partner limits and
       sends nothing.
     - high
     - The register of the credit input keeps every strobe that comes while
       link reset is high, the first one and the newest later one. How it
       leaves reset, and which strobes around the release of ``rst_n`` it
       keeps, was changed under RW-4.
     - Top test ``nr2_initfc_first_cycle`` (link up 1 to 5 cycles after
       ``rst_n`` and after a link down).
   * - NR-3
     - Read B waits behind a slow read A of the same stream. B's first
       completion is good and its second has CA status (or B is an aborted
       placeholder). If B's tag were freed at the failure, a later read C could
       get it while B's lines are still to be read out.
     - high
     - A read failed by UR or CA, and an aborted read, keep the tag until the
       last beat is accepted, and only the quarantine is skipped. The design
       already did so, and the architecture text is corrected.
     - Top test ``nr3_ca_reuse`` (200 reads turn the tags over while B waits,
       then a full log of reads is granted). Unit test ``tag_cpl_held_tags``.
   * - NR-4
     - A 64 KB read accepted while Bus Master Enable is low becomes one aborted
       placeholder of 1,025 beats. If it reserved a line per chunk it would
       need more lines than the log has and would never be granted.
     - high
     - An aborted read reserves no log lines, and its beat count reaches
       1,025.
     - Top test ``nr4_bme_low_64k``. Unit test ``tag_cpl_held_tags``.
   * - NR-5
     - Completions were to be checked against the current ``ro_en`` and
       ``ns_en``, so a read outstanding across a change of either would fail.
     - medium
     - Each completion is checked against the attributes its read TLP carried,
       which the design already stores with the tag.
     - Top test ``nr5_attr_change``.
   * - NR-6
     - Reads and writes queue behind a request that waits for a tag when Bus
       Master Enable clears, and it is set again before they reach the split.
       They would then be sent although they were accepted before the clear.
     - medium
     - Every request not yet split when Bus Master Enable clears, and every
       request accepted while it is low, is aborted at the split, even if Bus
       Master Enable has been set again. The design already did so.
     - Top test ``nr6_bme_toggle_queued``. Unit tests ``tx_req_bme_queued_1``
       and ``tx_req_bme_queued_2``.
   * - NR-7
     - A 4 KB write at MPS 256 is cut by a Bus Master Enable clear after two of
       its 16 TLPs, and its remaining data is discarded. A read or message
       accepted after its last beat would wait for the 14 dropped TLPs for
       good.
     - high
     - Write TLPs dropped by an abort count as queued for the order of later
       reads and messages. The design already did so, since reads and
       messages are marked by write data beats.
     - Top test ``nr7_abort_then_read``. Unit tests ``tx_req_abort_order_1``
       and ``tx_req_abort_order_2``.
   * - NR-8
     - Two TLPs of one queue paired in a beat could be sent with the header
       credit of only one of them.
     - high
     - None needed. A second TLP of the same queue pairs only with header
       credit for both and their summed data credits.
     - Unit tests ``tx_arb_pairs_*``.
   * - NR-9
     - A beat with two starts (a read and a 1-DW completion, released from
       withheld credits while ``tx_wait`` is high) is held when
       ``fc_link_up`` falls.
     - medium
     - The held beat drops every start it carries, ``tx_valid`` falls when no
       lane is left, and no read is reported sent for a dropped read, so the
       read counts as cut by the link down.
     - Top test ``nr9_link_down_held_pair``. Unit tests
       ``tx_arb_link_down_1`` and ``tx_arb_link_down_2``.
   * - NR-10
     - A read chosen but held by ``tx_wait`` when FLR retires its tag is sent
       later. Its quarantine, counted from the FLR, can end before one timeout
       period after the send.
     - low
     - A retired tag restarts its quarantine when its read is reported sent.
     - Unit test ``tag_cpl_flr_send``.
   * - NR-11
     - The receive target did not say how the 64-byte completions are aligned.
       A 64-byte completion at offset 0x20 touches two log lines and is read
       out in two beats, so such a stream cannot reach 40 bytes per cycle.
     - low
     - The receive target is stated for completions of 64-byte aligned reads,
       which is how NVMe queues and data buffers are laid out. Unaligned
       completions are legal and delivered at up to one line per cycle.
     - Top test ``rx_throughput`` (aligned reads, in order and in random tag
       order).
   * - NR-12
     - An application message is accepted while the write TLPs ahead of it are
       still being formed, so it waits, and FLR or link down begins.
     - medium
     - An application message accepted but not yet queued is dropped, like
       queued TLPs that have not started. The design already did so.
     - Top test ``nr12_flr_msg_wait``. Unit tests ``msg_err_random_1`` and
       ``msg_err_random_2``.
   * - RW-1
     - Ten 1-DW BAR reads, of which the target takes eight and holds their
       responses. 130 posted writes then pass the two reads still waiting in
       the block. The 8-bit compare of the posted count with a read's stamp
       wraps after 128 of them, so the two reads are never handed on and the
       host times out. A read further back in the non-posted queue falls
       behind the same way while it waits.
     - high
     - The completer keeps the order result of the request at the head once
       it is met. The non-posted stamps sit beside the FIFO, and each stamp
       behind the head that falls 64 behind the received count is moved up
       to 64 behind it, so a request reaches the head at most 66 behind.
     - Top test ``rw1_np_behind_posted`` (130 and 600 writes). Unit tests
       ``completer_rx_np_wait_11``, ``completer_rx_np_wait_long_12``,
       ``completer_rx_order_mixed_13`` and ``rx_fc_np_wait``.
   * - RW-2
     - A 64 KB DMA write is accepted with Bus Master Enable clear and its data
       is discarded. Bus Master Enable is set, a 4 KB write is accepted
       behind it, and Bus Master Enable is cleared again. The 4 KB write's
       first TLPs were planned and wait behind the discarded beats, and the
       acknowledge came 1,009 cycles after the request.
     - medium
     - No write TLP is planned while an abort is ahead of it in the split
       stages or still discarding. A request held there is aborted whole if
       Bus Master Enable is cleared, and split under the new values after any
       other change.
     - Top test ``rw2_bme_clear_discard``. Unit tests ``tx_req_discard_1`` and
       ``tx_req_discard_2``.
   * - RW-3
     - AtomicOps answered with UR carried the request's address bits as Lower
       Address, and a CAS carried its whole payload, two operands, as Byte
       Count.
     - medium
     - An AtomicOp completion carries Lower Address zero and the operand size
       as Byte Count, as the PCIe specification, section 2.2.9 (Completion
       Rules), requires.
     - Top test ``rw3_atomic_cpl`` (32-bit and 64-bit forms). Unit test
       ``completer_atomics_10``.
   * - RW-4
     - The credit input's strobe register was reset by ``rst_n`` itself.
       Huntite-DLL raises ``fc_link_up`` and its one InitFC strobe together,
       and if ``rst_n`` is released inside the recovery window of that edge,
       the register stays in reset, the strobe is lost and no TLP is ever
       sent.
     - high
     - The strobe register leaves reset with the synchronized reset, and
       strobes that come while it is still held are kept in flops without
       reset and handed on when it is released. The interface specification
       makes ``rst_n`` asynchronous, with ``fc_link_up`` free to rise with its
       release.
     - Top test ``rw4_rst_race_initfc`` (release one time unit, a tenth of
       the clock period, before and after the edge). Assertions
       ``fc_early_handed_on``, ``fc_early_late_handed_on``, ``fc_early_none``
       and ``fc_early_cleared`` in ``hnt_top``.
   * - RW-5
     - The flops of ``hnt_top`` outside the units were not in any layout, and
       ``make synth`` kept the false path from ``rst_n``, so their recovery
       and removal were timed nowhere.
     - medium
     - At a top, ``rst_n`` is excluded from timing only at the reset
       synchronizer. ``make synth`` checks that ``rst_n`` reaches no other
       flop and times recovery and removal at the top's own flops on the
       buffered netlist.
     - ``make synth`` (Implementation, Reset checks of the tops).

Huntite-DLL
-----------

The plan of Huntite-DLL was reviewed before design work by a reviewer who had
the requirements, the plan and Huntite-TL's DLL ports, and who worked cases
through the plan against the PCIe specification's data link layer rules. The
plan was fixed as below. DL-6 to DL-8 are the lesser points of the same
review, and DL-9 was found later in the design as built. The tests named are
in ``dv/dll/tests.txt`` and ``dv/dll/tests_extra.txt`` and run in the DLL
testbench (``hnt_dll_tb``), except the unit tests of DL-9, which run in the
replay unit's testbench. The known issues list says which of them still fail
on the design.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DL-1
     - At MPS 512 the TL is sending a 9-beat write and its first lanes are
       already on the PHY port when a Nak arrives or REPLAY_TIMER expires.
       ``tx_wait`` rose for the pending replay, so the rest of the write never
       entered, while the replay waited for that write to end. The transmit
       path hung with a gap inside a TLP on the PHY. Raising ``tx_wait`` for
       replay buffer room inside an open TLP did the same.
     - high
     - While a TLP is open at the TL port, ``tx_wait`` depends on lane FIFO
       space alone. A pending replay, replay buffer room (the largest TLP and
       what the pipeline holds) and the 2,048 window apply only between TLPs.
       A beat that ends the open TLP is always taken, and a TLP starting in
       the same beat waits in the lane FIFO.
     - ``dll_dl1_nak_mid_write``, ``dll_dl1_timer_mid_write``,
       ``dll_dl1_ring_mid_write``
   * - DL-2
     - Every TLP up to 99 is acknowledged (ACKD_SEQ 99), TLP 100 is corrupted
       on the wire and the partner sends Nak 99. The plan took only the
       unacknowledged range as valid, so the Nak was a Data Link Protocol
       Error and nothing was replayed until the timer expired. The first TLP
       after link up (Nak 4095) failed the same way.
     - high
     - ACKD_SEQ is a valid number. An Ack at ACKD_SEQ does nothing, and a Nak
       at ACKD_SEQ replays everything unacknowledged.
     - ``dll_dl2_nak_ackd_pause``, ``dll_dl2_nak_first_tlp``,
       ``dll_dl2_acks_in_replay``
   * - DL-3
     - The PHY's link goes down while a 512-byte write is passed to the TL
       cut-through. The receive state was cleared, the TL never saw an end,
       and after retraining it took the next TLP as more payload. On
       transmit, the tail of a TLP the TL had started waited at ``tx_wait``
       and entered after the sequence numbers restarted, a headless TLP with
       a good LCRC.
     - high
     - At link down, a TLP open at the TL is closed with one end beat carrying
       ``rx_discard``. Outside DL_Up, ``tx_wait`` is low and every TL beat is
       taken and dropped. At ``rst_n`` of the block, ``fc_link_up`` falls and
       the TL's own link-down rule cuts the open TLP.
     - ``dll_dl3_down_rx_mid``, ``dll_dl3_down_tx_mid``,
       ``dll_dl3_down_held_end``, ``dll_dl3_rst_mid``, and ``dll_first_cycle``
       for a transfer in the first cycle after link down
   * - DL-4
     - The DLLP receive port took four DLLPs a cycle, counting 10 bytes per
       DLLP. A DLLP is 8 bytes on the wire with its SDP token, so a partner
       sending Acks, UpdateFCs or InitFC1s back to back delivers about 4.6 a
       cycle and the PHY's queue overflows.
     - medium
     - The port takes up to eight DLLPs a cycle in wire order, and the Ack and
       Nak effect of all of them is applied in order.
     - ``dll_dl4_eight_dllps``, ``dll_dllp_burst``
   * - DL-5
     - MPS 512 and 128 posted data credits. The host's writes leave 16
       credits and its next 512-byte write waits. The TL frees credits, but
       with credits never at zero the UpdateFC ranked below new TLPs and,
       under steady DMA writes, waited for the update timer, so host writes
       crawled.
     - medium
     - An UpdateFC is required, and sent ahead of new TLPs, when the type's
       header credits left were zero or its data credits left were below
       MPS. The block counts the credits received from the TLPs it accepts to
       know which case holds. A required UpdateFC is on the PHY within 8
       cycles of its ``fc_update_ack``, and other UpdateFCs within 64 cycles.
     - ``dll_dl5_update_required``
   * - DL-6
     - Four REPLAY_TIMER expiries on an idle link, or during Recovery, raise a
       REPLAY_NUM rollover and a retrain request with nothing wrong.
     - low
     - REPLAY_TIMER is held while ``phy_recovery`` is high, and is reset and
       held when an Ack empties the replay buffer. A Nak that makes progress
       clears REPLAY_NUM.
     - ``dll_lp_timer_idle``, ``dll_replay_timeout``
   * - DL-7
     - Credits consumed for the scaled-credit translation, if counted at the
       PHY port, count replays again, and the TL is then given fewer credits
       than the partner granted, or more than 127 headers outstanding.
     - low
     - Consumed credits are counted once per TLP where the start is taken
       from the TL, never at the PHY port.
     - ``dll_lp_scaled_replay``
   * - DL-8
     - The 16 KB replay buffer stores whole lanes, so it holds only 256
       16-byte writes (two lanes each), and a stream of them covers less Ack
       round trip than its size suggests.
     - low
     - None in the design. The specification states how many TLPs the buffer
       holds per TLP size, and the transmit rate of 16-byte writes is
       measured.
     - ``dll_fig_tx_16b`` (reported, no target)
   * - DL-9
     - The TL sends TLPs longer than ``mps``, as Huntite-TL does for up to 512
       cycles after ``mps`` is lowered. A start was admitted when the ring had
       room for a TLP of ``mps`` payload, so a longer one wrote over lanes of
       unacknowledged TLPs, and a later replay sent broken TLPs.
     - high
     - A start is admitted only when the ring has room for its own lanes,
       counted from its header's Length. ``mps`` now only sets when
       ``tx_wait`` holds the TL between TLPs.
     - ``dll_mps_drop_s45``, ``dll_mps_drop_s47``, ``dll_mps_drop_256_s52``,
       ``dll_mps_256_long_s54``. Unit tests ``replay_over_mps_held`` and
       ``replay_over_mps_swing``.
