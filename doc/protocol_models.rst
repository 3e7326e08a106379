Protocol models
===============

We model-check the read-tag protocol of ``hnt_tag_cpl`` in Murphi at the
smallest sizes where requests collide. One model covers the messages between
the read engine, the transmit queue, the host and the tag table. The second
covers the completion check and commit pipeline cycle by cycle, the third
the completion log by line and the fourth the drain of the log into its
banks. ``make model``
translates each model with rumur, compiles the verifier with ``-O2 -mcx16``
into ``build/model/`` and runs it. Any error, a run without a clean result or
a run over five minutes fails the target. The target runs outside CI.

Tag message model
-----------------

``model/hnt_tag_msgs.m`` has two tags, two streams, reads of one or two
completions and a completion log of three lines, one line per completion. The
host answers every read in address order, reads in any order among each other
and at any delay. For each completion it may send data, poisoned data, a UR or
CA status (first completion only) or nothing more, which leaves the read to
time out. The model steps are:

* the read engine takes a free tag and log space for a read of a stream
* the read TLP starts on the link, and later its sent report reaches the tag
  table while the request reaches the host
* the host sends a completion, and the tag table checks and takes it
* the completion timer of a sent read expires
* the reader delivers the oldest read of a stream once it is complete, failed
  or timed out, and frees or retires its tag
* FLR drops queued read TLPs that have not started, retires every tag in use
  and abandons the streams
* a quarantine ends

Each read carries a ghost identity (its tag use and stream sequence number)
that the design never reads. A message that a tag state does not expect is an
error, and so is a completion of an earlier use accepted by a reused tag. The
invariants check that log reservations add up, that every reserved tag waits
in exactly one stream order, that stream counters match the reads in flight
and that a tag has at most one live use (its request or completions in the
transmit queue or at the host). The liveness property requires that from every
state all reads can finish and every tag can come free, which also rules out
deadlock.

Writing the model forced these decisions, which the specification has to
state:

* At FLR every tag in use goes to quarantine, including a tag whose read TLP
  is still queued. The TLP may already have started, and a TLP partly sent is
  finished, so its sent report and its completions can arrive after the FLR.
* A sent report for a quarantined tag is ignored.
* A read that failed on poisoned data before its last completion is retired
  into quarantine when delivered. A read that ended on a UR or CA status, or
  whose last completion arrived, frees its tag.
* Completions for a timed-out or quarantined tag are dropped without an
  error. The log space of a retired read is freed at delivery, because no
  completion is appended for a retired tag.
* The tag table learns that a read was sent before any completion for it can
  arrive. The round trip is far longer than the sent report, and the model
  delivers the report and the request to the host in one step.

The model leaves out link down (which acts as FLR here), extended tags,
aborted placeholder reads, requester ID,
TC and attribute checks, and data values, for which the ghost identity stands.
Time is abstract. A timeout may fire at any point after the sent report, and a
quarantine ends only when no request or completion of the old use is left,
which stands for the rule that a retired tag stays out of use for one further
timeout period.

Check pipeline model
--------------------

``model/hnt_tag_pipe.m`` models the check and commit stage of the tag table
with two tags, a read of four RCB units, completions of one or two units and
two lanes per beat. Each lane may carry a completion for either tag. The host
sends the next part of a read in one or two units (two units when only one is
left is illegal), or the first part again as a duplicate or a stray, and the
link may nullify any completion. A nullified completion is sent again.

The pipeline follows the plan:

* The tag state is read one cycle before the check (registered lookup).
* A completion is checked and committed in the cycle it ends. Two completions
  can commit in one cycle, also for the same tag.
* The check forwards the effect of lane 0 of the same beat first, then that
  of the youngest completion of the same tag committed in the previous cycle,
  which the lookup has not yet seen, and uses the lookup otherwise.
* A nullified completion forwards nothing, so a younger completion is checked
  against the state before it.
* A commit writes the table only if the tag is still sent at that cycle.
* Timeout, FLR and the reader reach the table at once and the lookup one
  cycle later. A sent report also updates the lookup at once, because no
  completion for the read can be in the pipeline in that cycle.

A reference applies the same completions one at a time in link order, at the
cycle each commits. The model checks that every completion gets the
reference's decision (every legal one accepted and every illegal one
rejected), that the committed tag state equals the reference, that the
expected address and remaining count add up to the read size, and that the
host never runs ahead of the table. The clock step is always enabled, so the
model checks no liveness.

The model leaves out completions longer than one lane (payload length is a
header value), so the window between the check of a long completion and its
commit is not covered, although a retire between lookup and commit is. It
also leaves out requester ID, TC and attribute checks, the append writer and
the reader. The sizes and the one-lane completions were chosen for the
five-minute limit of the target.

Log line model
--------------

``model/hnt_cpl_lines.m`` models the completion log by line, with three tags,
four lines, reads of one or two lines, a write buffer of three lines and one
line per completion. The steps are:

* a grant reserves the read's lines
* a completion starts and puts its line into the buffer, then ends (the line
  becomes final) or is dropped (the buffer rewinds)
* a read fails at any point before all its completions have ended, and a
  failure while one of its completions is in flight retires the tag into
  quarantine (a timeout)
* the oldest final line leaves the buffer, into a free line when its read is
  live and has not failed, and without one otherwise
* in a later step the line joins its read's chain
* the reader starts a read once all its lines are chained, or once it has
  failed, and delivers one beat per step, reading and freeing the line of the
  beat and taking the next link at the same time
* a quarantine ends once no completion of the tag is in flight

Each line carries a ghost copy of the read use and chunk it holds. The model
fails if a beat reads a line of another read or chunk, a line is chained out
of address order, into a later read of the same tag or into a read that is no
longer live, or a line that must be written finds no free line. The invariants
check that every busy line belongs to a read in use, that a live read holds
exactly its chained lines, that a free tag holds none, that the lines still to
be written have room and that reservations cover the written lines. Deadlock
detection covers progress.

Writing the model forced these decisions:

* A line left in the buffer by a failed read must never be chained into the
  next read of the same tag. A use bit per tag was not enough, because the
  model held a line in the buffer across two grants of its tag. The tag is now
  not granted while a line of it waits in the buffer or to be chained.
* A read may fail between the drain of its line and the chaining, and still
  get the line. The reader must not start a failed read while a line of it
  waits to be chained. The RTL meets this by timing, since the reader counts
  a failed read's lines at least three cycles after its failure shows and a
  line is counted (``linked_o`` of ``hnt_cpl_store``) two cycles after its
  drain. No assertion checks this order. The model chains a line in one
  step, where the RTL works the link out in one cycle and writes it in the
  next.
* A line of a read that has failed or ended takes no line. Every line that
  takes one still finds a free line, because its read holds a reservation
  for it.
* A completion may end after its read timed out and was delivered. Its line
  is dropped, and its commit leaves the retired tag's state alone.

The model leaves out banks (a bank with no free line only delays a drain),
completions of more than one line, the order of streams, data values and FLR,
which clears every part of the log at once.

Log bank model
--------------

``model/hnt_cpl_banks.m`` models the rate at which the write buffer of the
log drains into its banks, cycle by cycle, at a smaller scale than the
design: three banks of two lines, a drain of two lines a cycle, one per bank,
two lines arriving a cycle, three tags and reads of one or two lines. Each
cycle runs these steps, all decided on the state that the cycle starts with:

* the drain takes the ready lines in order, a line of a live read into the
  bank with the most free lines among those not yet written in the cycle
  (ties are left open, which covers the reader's preference and the round
  robin), and a line of a failed read with no bank
* the application reads one line of a finished or failed read, any read and
  any bank, and the line comes back to its bank two cycles later; the
  reservation is released two cycles after the last line is read
* a live read may fail, and its lines still to come then need no bank
* a read is granted when it fits both the reservation limit and the budget
  of the four-stage pipeline of the design, with the same corrections for
  grants and releases
* up to two lines of any reads arrive, in order within a read

Lines arriving into a full buffer of two (the arrival rate, so the drain
must keep up every cycle) are an error, and so is a ready line of a live
read that finds no bank. Each cycle the model also checks the closed form of
the bound against its definition (the least g(k) below 2k), and invariants
check that the free lines never exceed the log and that the estimate of lines
outstanding covers the lines still to be placed.

Writing the model forced these decisions:

* Round-robin choice of banks is not enough under the rule. The drain must
  take the fullest banks first, because only then does a cycle of drain of d
  lines keep the rule for d lines fewer.
* Lines read out but not yet released, and lines on their way back to a
  bank, must count as outstanding, or a grant can take the place of a line
  that is not yet free again.
* A release may be added back to a budget only when every line of its read
  was read before the snapshot, which holds for releases in the first two
  cycles after it.
* The reader cannot hold a bank against the drain, so a write takes a bank
  that the reader needs and the read waits.

The model leaves out completions that arrive after their read was released
(in the design they take no bank and only a drain slot), the lines of a
completion still open, nullified completions, the order of streams, data
values and FLR.

The design's count register per bank takes the drain's takes a cycle late,
but the drain and the rule read that register less the last cycle's takes,
which is the count after every earlier drain, as in the model. The rule's
timing is therefore the one modelled, and the model has no state for the
late update. An assertion in the design checks that count against the
bank's bitmap in every cycle.

Results
-------

Measured by ``make model`` at 1f5e746 with rumur 2025.02.02 and the flags of
the target, on eight threads.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``hnt_tag_msgs``
     - 290,048
     - 1,589,504
     - 5 s
     - no error, liveness proved
   * - ``hnt_tag_pipe``
     - 23,122
     - 2,357,600
     - 2 s
     - no error
   * - ``hnt_cpl_lines``
     - 286,528
     - 1,117,070
     - 3 s
     - no error, no deadlock
   * - ``hnt_cpl_banks``
     - 5,699,920
     - 9,032,610
     - 13 s
     - no error, no deadlock

Counterexamples and directed tests
----------------------------------

Each counterexample below came from a run of a model with the named rule
changed. None is present in the committed models. The last column names the
tests that cover the case, or says that none does.

.. list-table::
   :header-rows: 1

   * - Change in the model
     - Counterexample
     - Test
   * - FLR frees a tag whose read TLP is still queued
     - A read takes tag 0 and its TLP starts. FLR frees tag 0 and a new read
       takes it while the old TLP is still on the link.
     - Unit test ``tag_cpl_flr_send``, in which a read granted before an FLR
       and sent after it keeps its tag out of use until its quarantine from
       the send has passed. No directed top-level test holds a read TLP at
       ``tx_wait`` across an FLR.
   * - A read failed on poisoned data frees its tag at delivery
     - A read of two completions gets a poisoned first one and is delivered
       with errors. Its tag is reused, and the second completion of the old
       read is still on its way.
     - None. Unit test ``tag_cpl_errors`` sends the second completion of a
       poisoned 128-byte read after the first and requires that it is dropped
       without an event, but no test reuses the tag in between.
   * - A timed-out read frees its tag at delivery
     - A read times out and is delivered with errors, its tag is reused at
       once, and the host's late completion is still on its way.
     - Top test ``cpl_timeout``, which times out a read, issues 60 reads with
       extended tags off and then sends the late completion of the first read.
       It must be dropped without an error.
   * - A quarantine never ends
     - The liveness property fails: tags run out.
     - Unit test ``tag_cpl_timeout``, which requires that no tag is held once
       the quarantine has passed, and ``tag_cpl_flr_send``, which requires
       that the retired tag is used again. Top test ``corner_flr_200_tags``
       fails if no tag retired by its FLR is used again.
   * - The check does not forward the previous cycle's commit
     - Two one-unit completions of one tag in consecutive beats. The second is
       checked against the stale lookup and rejected.
     - Top test ``dr1_rcb_split`` and unit test ``tag_cpl_dr1``, with
       back-to-back 64-byte completions of a 256-byte read with RCB 64.
   * - The check does not forward lane 0 of the same beat
     - Two one-unit completions of one tag in lanes 0 and 1 of one beat. The
       second is rejected.
     - Top test ``dr1_rcb_split``, with a 256-byte read with RCB 64 returned
       as four completions packed two starts per beat and an 8-byte read at
       0x3C returned as two 1-DW completions in one beat, and unit test
       ``tag_cpl_dr1``.
   * - A nullified completion in lane 0 is forwarded
     - Lane 0 carries a nullified completion and lane 1 the same completion
       again. The second is rejected.
     - Top test ``dr1_rcb_split`` (its second pass) and unit test
       ``tag_cpl_dr1``, with the first completion of a read nullified and
       resent in the same beat.
   * - A tag is granted again while a line of its earlier read waits in the
       buffer (``hnt_cpl_lines``)
     - A read fails with its line still in the buffer, is delivered, and its
       tag is granted again. The old line is chained into the new read.
     - None. The buffer drains within a few cycles whenever banks have free
       lines, so the case cannot be set up from the ports, and the rule is
       covered by this model alone.
   * - The grant uses the reservation limit alone (``hnt_cpl_banks``)
     - A failed read's line is read out of one bank and its reservation
       released. A two-line read is granted while the free lines sit in one
       bank and the returning line is still on its way, both lines arrive in
       one cycle, and the second finds no bank.
     - Unit test ``tag_cpl_bank_rule``, which gathers the free lines into two
       banks and then sends two-line completions two a beat. Top test
       ``nr1_line_burst``.
   * - The drain takes any bank with a free line (``hnt_cpl_banks``)
     - The drain leaves the fullest bank alone in two cycles, a two-line read
       is granted on the budget of the earlier state, and its second line
       finds no bank.
     - None beyond ``tag_cpl_bank_rule``, which sets the banks by the
       fullest-first order and fails its own check under another choice.
   * - A reservation is released one cycle after its last line is read
       (``hnt_cpl_banks``)
     - The release is added back to a budget whose snapshot still counted
       the line as held in its bank, so the budget counts the line twice and
       a later line finds no bank.
     - None. The read-data path cannot release a reservation that early, and
       the assertion of every grant against the reference bound covers the
       pipeline in every test.
   * - The commit does not re-read the tag state
     - A read is sent and times out. Its late completion arrives in the next
       cycle, the stale lookup still shows the tag sent, and the completion is
       accepted into a retired tag.
     - None. No directed test times a completion to arrive within two cycles
       of its read's timeout.
