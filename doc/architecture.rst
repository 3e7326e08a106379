Huntite-TL architecture
=======================

The block is eight units around ``hnt_pkg``. Inbound TLPs pass the parser
(``hnt_rx_parse``) and are stored by the receive buffers (``hnt_rx_fc``) or the
completion log (``hnt_tag_cpl``). The completer (``hnt_completer``) drives the
target port and forms completions. DMA requests are split by ``hnt_tx_req``
into TLPs that the arbiter (``hnt_tx_arb``) sends with ordering and credit
checks. ``hnt_cfg_ctl`` applies configuration changes and resets, and
``hnt_msg_err`` collects errors and carries messages.

.. code-block:: text

              +------------------------- hnt_top ------------------------+
   DLL Rx --->| rx_parse --+--> rx_fc --> completer ------------------+  |--> target P / NP
              |  3 stages  |    P/NP bufs   |  (BAR, cfg, UR)         |  |<-- target rsp
              |            |    credits     +--> msg_err (rx msgs) ---|--|--> msg_rx
              |            +--> tag_cpl ----------------------------- |--|--> DMA read data
              |                  tags, log, reader                   |  |
   DLL Tx <---| tx_arb <-- P, NP, Cpl, Msg queues <------------------+  |<-- DMA write
   wait   --->|  order, credits, DRR, straddle   <-- tx_req <-----------|<-- DMA read
   FC     <-->|                                  <-- msg_err <----------|<-- msg_tx
              | cfg_ctl: safe points, FLR, link down, acknowledge        |<-> cfg
              +----------------------------------------------------------+

Conventions inside the block
----------------------------

* Every unit takes ``clk`` and the synchronized ``rst_n`` from ``hnt_top``.
* ``fn_reset_i`` is high while the function is in reset (FLR or link down).
  ``link_reset_i`` is high while the link is down or has not come up since
  ``rst_n``. Every unit that holds function state raises ``fn_idle_o`` once
  that state is cleared and it will start no new work for the function. The
  parser holds none, and its flag is tied high in ``hnt_top``.
* Configuration reaches the units as ``cfg_next_i`` with ``cfg_pend_i``. A
  unit keeps its own copy of the fields it uses and raises ``cfg_adopted_o``
  when that copy equals ``cfg_next_i``, which it loads at its own safe point.
  Its copy is loaded from ``cfg_next_i`` at once when it is idle.
* Error events are ``hnt_err_evt_t`` values valid for one cycle. A unit
  raises an event only for a TLP that was not nullified, so an event is raised
  at the end of packet at the earliest.

Receive segment stream
----------------------

``hnt_rx_parse`` emits the beat data three cycles after the DLL, with two
segment descriptors (``hnt_rx_seg_t``). Segment 0 begins at DW 0 of the beat,
as a continuation or a start. Segment 1 is always a start at DW 8. The
descriptor gives the payload DWs of the segment in this beat (``pay_first``,
``pay_cnt``, digest excluded), the route and the header fields, which are held
on every beat of the TLP, and at the end of packet the outcome (``nullified``,
``malformed``). A TLP with ``route`` ``RoutePosted`` or ``RouteNonPosted`` is
taken by ``hnt_rx_fc``, ``RouteCpl`` by ``hnt_tag_cpl``, and ``RouteDrop`` by
``hnt_rx_fc`` for its credits only. ``fc_type`` and ``data_credits`` are
filled for every route. While ``fn_reset_i`` is high, requests are routed to
``RouteDrop`` with no error, and completions still go to ``hnt_tag_cpl``.

Further rules of the stream:

* A request malformed by its header is routed ``RouteDrop`` with ``store``
  low and kind ``ReqOther``. A completion stays ``RouteCpl`` even when it is
  malformed (over the completion limit or a wrong length), with ``malformed``
  set at its end, so the tag unit fails the read. A completion that ends
  inside its header is routed ``RouteDrop``.
* A reserved Fmt/Type counts as posted, takes data credits from Length when
  Fmt says data, and is read as having 3 + Fmt[0] header DWs.
* ``bar_id`` is the lowest BAR hit. Header fields that a TLP type does not
  carry are zero, and segments that are not valid are all zero.
* ``pay_cnt`` counts the DWs delivered and is not capped at Length, so a
  receiving unit stops appending at Length itself. With TD set the last DW is
  stripped.
* The configuration copy, the completion limit and ``fn_reset_i`` are taken
  at each TLP's start beat. While ``fn_reset_i`` is high, completions still
  raise Malformed and Unexpected Completion events.
* ``advisory_ok`` is set for a non-posted Unsupported Request and for an
  Unexpected Completion.

Append writer
-------------

``hnt_append`` keeps a ring of ``2**LineAw`` lines of 16 DWs. Each beat it
takes the payload DWs of up to two segments, compacts them and appends them
after the current write position. The line being filled stays in the
accumulator (``open_line_o``, ``open_data_o``). A line is written
(``wr_en_o``) only when it is full, so at most one line is written per cycle.
``seg_sop_i`` takes a checkpoint of the position and of the accumulator before
the segment's first payload DW, and ``seg_pos_o`` returns that position.
``seg_drop_i`` with ``seg_eop_i`` returns to the checkpoint, so a dropped TLP
leaves no trace, also when the other lane of the same beat starts a TLP.
``head_o`` counts the DWs of committed TLPs (free running, one bit wider than
the ring). The owner counts free space from the start of the line holding its
read tail, and keeps one line of slack, so the writer never reaches unread data.

Receive buffers
---------------

``hnt_rx_fc`` holds the posted header FIFO (32 entries), the posted data ring
and the non-posted header FIFO (16 entries, one inline DW). The data ring has
64 lines (4 KB), since a 64-deep macro costs the same as the 33 lines that the
128 credits and one line of slack need. Headers are stored in flops, because
two TLPs can commit in one beat. Posted entries are memory writes and
supported messages. Non-posted entries are memory reads, configuration
requests and requests to be answered with UR (kind ``ReqUr``). Data of an
entry leaves through ``p_data_*`` packed from DW 0 of its payload,
``ceil(len_dw/16)`` beats per entry with payload, in entry order.

Credits are counted per TLP from the header's Length field. Header credits
return when the completer pops the header, and data credits as payload beats
are read from the ring. The reader holds at most four beats ahead of the
completer, counting its two read stages and its output FIFO. A dropped TLP
returns all its credits at its end. A non-posted UR whose payload is not
stored returns its data credits at its end and its header credit at the pop,
because returning the header credit earlier would let the 16-entry queue
overflow. The parser must set ``store`` on every posted TLP with data and give
``data_credits`` as ceil(Length/4). Assertions check the credits in both
segments, but ``store`` only for a TLP that starts in segment 0. A TLP
arriving when its credits are not free is a Receiver Overflow and is dropped.

A TLP starting in lane 1 may use the credits of a lane-0 TLP dropped in the
same beat. The counters get those back one cycle later, so a free count can be
negative for that cycle. Its top bit is read as a sign, and a negative count
admits nothing.

The data reader keeps the head descriptor and the ring lines of its next beat
in flops. It loads the next descriptor from the FIFO in the cycle that issues
the last beat of the current one, so the drain runs at one beat per cycle
across entries. A descriptor that finds the FIFO empty takes one cycle more to
its first read than a read straight from the FIFO would.

``p_rcv_count_o`` counts posted entries committed. Its value one cycle after
the beat that committed a TLP includes that TLP. Each non-posted entry records
it in ``stamp``, held in a ring of 16 stamps beside the non-posted FIFO. In
every cycle, each stamp but the head's that is 64 or more behind
``p_rcv_count_o`` (mod 256) is moved up to 64 behind it. The count rises by at
most two a cycle, so no stamp is more than 66 behind when its entry becomes the
head, and the head's stamp does not change while it is offered. A moved stamp
also counts posted entries received after the request, but fewer than 64
posted entries are ever committed and not finished (32 in the FIFO, three at
most in the completer), so those are finished already and the request waits
no longer for them.

``hnt_completer`` counts posted entries finished (``p_done_count_o``, handed
to the target or to ``hnt_msg_err``). The order of the non-posted entry at the
head is met once ``p_done_count - stamp`` (mod 256) is zero or its sign bit is
clear. The completer compares in every cycle and keeps the result until it
takes the entry, so the entry stays ordered while it waits for room at the
target, however far the done count runs on. The first compare is exact, since
the stamp is at most 66 behind the received count and fewer than 64 posted
entries are unfinished, and the done count rises by at most one a cycle, so no
compare misses the cycle the order is met. Both counters clear on
``fn_reset_i``.

Completer
---------

The completer pops posted and non-posted entries, drives the posted and
non-posted target channels and keeps a context FIFO of eight outstanding
non-posted requests. Responses are matched in order. The FIFO has three
pointers: the writer, the response pointer (the next context owed a response)
and the head (the next context to be completed). Responses enter a window of
three beats, from which the former builds completions beat by beat into the
Cpl queue of ``hnt_tx_arb``, split at RCB and MPS, with RCB and MPS read when
each completion TLP is formed. A context takes the Byte Count and Lower
Address of its first completion when its request is issued: from the byte
enables and the address for a memory read, the AtomicOp operand size (Length
in bytes, half of it for a CAS) and zero for an AtomicOp, and 4 and zero for
every other request. The Cpl queue holds at least two TLPs of the
largest size, so the ready of the queue paces the target response channel one
TLP at a time.

Function reset and link down are handled as follows:

* The first cycle of ``fn_reset_i`` decides which contexts are cancelled.
  Contexts between the head and the response pointer are answered and are
  kept. From the response pointer on, the first context that is not a local UR
  and every context after it are marked cancelled. Local URs before it are
  kept, and the response pointer steps over them during the reset.
* In the same cycle the window drops the beats already taken for the context
  at the response pointer, which are its youngest beats.
* The former goes on forming the kept contexts while ``fn_reset_i`` is high. A
  beat offered in the first cycle may still be taken. If the current context
  is cancelled with a completion partly written, the former pulses
  ``cpl_abort_o`` in the next cycle with ``cpl_valid_o`` low, and the Cpl
  queue drops that TLP.
* ``tgt_rsp_ready_o`` stays low during the reset. A cancelled context stays in
  the FIFO until its response has been accepted and discarded after the reset.
* ``fn_idle_o`` rises once no kept context is left, the window is empty and
  the posted and issue stages are idle. With kept contexts, that is the cycle
  after the last beat of the last kept completion is taken.
* ``link_reset_i`` cancels every context and empties the window, and the
  former stops at once, because the arbiter clears the Cpl queue.

Transmit queue entries
----------------------

Producers hand ``hnt_tx_arb`` whole TLPs as ``hnt_tx_beat_t`` beats. Beat ``k``
of a TLP holds TLP DWs ``16k`` to ``16k+15``, header from DW 0 and payload
right after the header. ``hnt_tx_meta_t`` goes with the start beat: credit type
and data credits, Relaxed Ordering, whether the TLP is a read and its tag, and
the TLP length in DWs. A TLP may be handed over with gaps between beats.
``hnt_tx_arb`` makes a TLP eligible only when it is stored whole.
A beat offered and not yet taken stays unchanged until it is taken, except
that the completer may withdraw a waiting completion beat while ``fn_reset_i``
is high (a context cancelled by the reset). The Cpl queue keeps nothing of a
beat it has not taken, and its hold check and that of the completion stream
contract lapse in those cycles.

Transmit arbiter
----------------

Each posted TLP (P and Msg queues) gets a sequence number at its start beat,
with the P queue first when both start in one cycle. Every read and completion
records the next sequence number. A TLP counts as sent for ordering when it is
chosen, since the output stage keeps choice order. A head is eligible when it
is stored whole, its credits suffice and:

* posted without RO: the other posted queue's oldest unchosen TLP is younger
* read: both posted queues' oldest unchosen TLPs are not older than its stamp
* completion without RO: as a read

Each queue keeps its two oldest entries in registers (the head and the second
head), with their order flags. The flags are formed one cycle ahead from the
oldest unchosen sequence numbers of that cycle, for every entry that a pop can
bring to the front, and the pop only selects among them. A flag one cycle old
is never ahead of the present marks, so it can only hold a TLP back for a
cycle (a read right behind a posted TLP chosen in the previous cycle).

Deficit round robin chooses among eligible heads with a quantum per class in
DWs. When the chosen TLP fits one lane (at most 8 DWs), a second TLP is chosen
in the same cycle from the second head of the same class or the head of
another class:

* its order flags are those of the cycle, which do not count the first TLP as
  chosen, so a second never passes anything that the first would have to
  wait for
* a second head of the same queue is checked against the credits of both
  (the queue keeps the sum of their data credits in a register), and the head
  of another queue only if it is of another credit type, checked alone (so P
  and Msg heads never pair)
* it is searched in round-robin order after the first class, the first class
  last, among classes whose deficit is positive with one quantum added (the
  condition of a first choice), so the deficits and not the sizes gate it
* its size is charged to its class deficit in the same cycle, on top of what
  the first choice leaves that class

The second TLP behind every possible first class, and every deficit and
credit headroom the pair can leave, is formed from registers in parallel with
the first choice, which only selects. The signs of the deficits that the
choice reads are kept in flops beside them. Both grants enter a four-entry grant
FIFO that takes and gives two per cycle and shifts toward its output, so the
output stage reads the two oldest grants from flops.

Credits are checked with the modular rule reduced to short compares: a finite
headroom never exceeds the outstanding maximum (127 headers, 2,047 data
credits), so a head fits when the header headroom is not zero and its data
credits (fewer than 1,024, as for a pair) are not above the data headroom.
A new limit from the DLL is checked against the outstanding maximum in the
cycle it reaches the arbiter and applied in the next, so its credits can be
used one cycle later.

The output stage packs TLPs at lane boundaries and drives a registered output
with a skid, so ``tx_wait`` reaches one register only. A TLP that starts and
ends in lane 0 is followed in lane 1 of the same beat by the next grant. The
NP, Cpl and Msg queues keep their beat RAM twice, so two beats of one class
can be read per cycle, and each queue shows its next two beats from two hold
registers. The count of beats shown has a register of its own, so the take
path of the output stage starts from flops. The RAMs are read in every
cycle, and the stream takes the data only in the cycle after it counted a
read, because the take of the output stage comes too late for a read enable.
The P queue reads one beat per cycle. Every read that starts is reported on
``rd_sent_*`` when its beat transfers, two per beat with slot 0 the older.
``drain_mark_i`` marks the TLPs queued so far, and ``drain_done_o`` rises
when all of them have transferred. A link reset ends a drain at once.

On ``fn_reset_i`` the P, NP and Msg queues drop every TLP not yet chosen,
while a TLP already chosen (its credits consumed) is still sent. The Cpl queue
keeps its TLPs and goes on taking beats, so the completer can finish a
partly written completion during the reset. It drops a partly written TLP
only on ``cpl_abort_i``, a one-cycle pulse from the completer with
``cpl_valid`` low. On ``link_reset_i`` the
credit limits clear at once, no new TLP is chosen, a TLP partly sent to the
DLL is finished, and then every queue is emptied. ``hnt_top`` closes a receive
TLP cut short by link down as nullified in lane 0, so every unit rolls it
back.

``hnt_tx_arb`` keeps the posted numbering, the order and credit eligibility of
the heads, the choice of the second TLP and the link-down control. The rest
sits in sub-modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hnt_tx_arb_queue``
     - One class queue: beat RAM, entries, head and second-head registers,
       order flags and the beat stream
   * - ``hnt_tx_arb_credit``
     - Credit limits, headroom and the check of a head or a pair
   * - ``hnt_tx_arb_drr``
     - Deficit round robin for the first and second choice
   * - ``hnt_tx_arb_out``
     - Grant FIFO, output stage, link-down lane cut, read-start report and the
       counts of chosen, sent and in-flight TLPs
   * - ``hnt_tx_arb_pack``
     - Output stage inside ``hnt_tx_arb_out``: lane packing and the DLL
       register with its skid
   * - ``hnt_tx_arb_drain``
     - Drain tracking from ``drain_mark_i`` to ``drain_done_o``

Transmit requests
-----------------

``hnt_tx_req`` has a write engine and a read engine. The write engine splits at
aligned MPS and 4 KB boundaries, realigns the packed byte stream to each TLP's
DW positions in a two-stage 64-byte shifter, and computes the next header with
two-stage 64-bit arithmetic while the current payload streams. The read engine
splits at aligned MRRS and 4 KB boundaries and takes a tag with its log
reservation from ``hnt_tag_cpl`` for each read TLP (``tag_req_*``, tag in
``tag_gnt_i`` during the handshake). A request that waits for its grant stays
unchanged, but it may be withdrawn while a configuration change is pending or
the function is in reset. ``hnt_tag_cpl`` gives a tag and reserves space only
in the handshake cycle, so a withdrawn request leaves nothing behind. The read
engine withdraws its request for a pending change of its own fields and forms
it again under the adopted values, because an acknowledge must not wait for a
free tag or log space.

A read request records as its mark the count of write data beats accepted so
far, this cycle's beat included. Its first tag request waits until the oldest
write TLP not yet handed to the arbiter ends at or past the mark, or until no
write is pending. We compare beats rather than count TLPs, so the write TLPs
that an abort drops never hold a read. An aborted write passes stage B as one
entry that ends at the request's last beat, and leaves the tracker in the
next cycle. Its discard has kept pace with the data accepted, so a read
waits only for the few beats still in the intake.

Application messages are ordered against write data in the write engine, since
the message itself travels through ``hnt_msg_err``. The two units share three
signals:

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``msg_accept``
     - ``hnt_msg_err``
     - An application message is taken on ``msg_tx`` in this cycle.
   * - ``msg_wait``
     - ``hnt_msg_err``
     - That message sits in the output register, not yet in the Msg queue.
   * - ``msg_release``
     - ``hnt_tx_req``
     - Every write TLP ahead of the message has its start beat in the P
       queue. Registered, and held until the message leaves.

At ``msg_accept`` the write engine records the count of data beats taken,
this cycle's beat included, as the message's mark. A TLP whose last beat lies
before the mark goes ahead of the message. ``msg_release`` rises once no
started TLP still has its start beat short of the P queue and the next TLP to
start ends at or past the mark, or no write is pending at all. While
``msg_wait`` is high, a TLP that ends at or past the mark does not start, so it
reaches the P queue at least two cycles after the message enters the Msg
queue. Since the release is registered, the message also enters at least two
cycles after the last start beat ahead of it, and the order does not depend on
how the arbiter numbers starts that meet in one cycle. The Msg queue keeps the
room the message was taken with, because
only ``hnt_msg_err`` fills it. Error messages carry no mark and leave when
the output register is free. With no write pending, an application message
enters the Msg queue two cycles after it is taken. An aborted write in
stage B ends at its request's last beat, so a message waits for it only until
the abort has passed stage B, and the TLPs it drops count as queued for the
message as they do for a read.

A function reset clears the output register of ``hnt_msg_err`` and the mark
state of the write engine in its first cycle, and ``msg_release`` is held low
throughout. An application message that is still waiting when the reset
begins is therefore dropped together with the write TLPs it waits for. A
message already in the Msg queue is handled by the arbiter like the other
queued posted TLPs.

The start check of a write TLP (its last data beat taken) and the message
block are registered. Both are one cycle old, so a TLP does not start in the
cycle after stage B loads. Behind a TLP of two or more beats this costs
nothing, and it keeps the 24-bit compares out of the path from the sequencer
to the stage load enables and the page registers.

When ``bme`` clears, the current requests end at the next TLP boundary. The
rest of an aborted write's data is accepted and discarded. The rest of an
aborted read is handed to ``hnt_tag_cpl`` as one placeholder request
(``aborted`` set), which takes a tag but sends no TLP, and whose beats are
delivered with ``err`` set. A placeholder withdrawn for a later change is
formed again as a placeholder, even when that change sets ``bme`` again.
Both engines count the requests accepted while their copy of ``bme`` is low
(the fill level of the request queue while it is low, less one per request
that reaches the split) and abort those too when ``bme`` is set again before
they reach the split. The count takes the whole queue at the time the copy
clears, so a request queued earlier behind one that waits at the split (for
a tag, or behind the discard of an aborted write) is aborted as well. Only a
request accepted after the copy is set again is sent.
A write TLP is handed to the arbiter only once its last byte has been
accepted, because the arbiter orders a read behind every posted TLP whose first
beat it holds. The data intake holds eight beats (a 512-byte TLP) for this.
An abort waiting in the write stages does not hold back the adoption of a
new configuration, since its outcome is already fixed. The split plans no write
TLP while an abort is ahead of it in the stages or its data is still being
discarded, so the write TLPs that an adoption waits for lack at most their own
data. The request held at the split meanwhile is aborted whole if ``bme``
clears, and it is split under the new values after any other change. For the
order of reads and messages, its first TLP counts as ending no earlier than its
first data beat, so neither waits for the discard. The read engine does
not report a change of extended tags adopted while it holds a read with an
extended tag that has not yet reached the arbiter.

Tags and completion log
-----------------------

``hnt_tag_cpl`` allocates tags with their reservation (one log line per
64-byte host chunk of the read), checks completions before any payload is
stored, places payload by host address into 64-byte lines of the 32 KB log
(512 lines in eight banks of two ``fakeram7_64x256`` macros), and delivers
read data per stream in request order. The check registers the segment
stream and the posted count where they enter the unit, and looks up the tag
state and works out the header arithmetic from those registers, because the
lookup does not fit behind the port's input budget. It forwards the effect of
every older in-flight completion of the same tag, lane 0 of a beat before
lane 1.
Completion timers start at ``rd_sent_*``, which must come at least one cycle
after the tag's grant, since the grant is recorded in the cycle after the
handshake. A read chosen before a function reset may still be sent after it.
Its retired tag starts no timer but restarts its quarantine at the send,
because completions for it may come up to a timeout later.

Each tag keeps the Requester ID that its read TLP carries, which the read
engine gives with the tag request (``requester_id`` of ``hnt_tag_req_t``),
and the check compares each completion against it, so a change of the ID
fails no outstanding read.
``tags_pending_o`` is high while any tag is live and not in quarantine (the
transactions-pending status). ``tags_busy_o`` is also high while any tag is
in quarantine or a tag is being granted, and it holds the receive MPS limit
for completions.

A line never holds data of two tags. Completions of one read split only at
64-byte host boundaries, so every line is written whole by one completion, the
first and last line of a read only partly, and no write mask or merge is
needed. ``hnt_cpl_lines`` rotates each lane's payload to its host DW position
(a 16-way DW rotation, registered) and merges it with the open line of a
completion that continues from the previous beat. A beat can end two
completions, so up to four lines leave in one cycle.

Lines wait in a 16-entry write buffer (``hnt_cpl_store``) until their
completion ends, and a nullified or malformed completion rewinds the buffer
to drop them. Final lines leave the buffer in order, up to four a cycle. The
tag state is looked up at the drain: a line of a read that is live and has
not failed takes a free line in a bank, each line of the cycle in another
bank, and a line of any other read leaves without one. The bank write takes
place in the next cycle from registers. Each bank keeps a bitmap of its free
lines, a registered pick of the lowest free one, so a line is taken without a
search, and a count of the lines that the pick can reach (a line freed to the
bitmap is counted a cycle later, when the pick sees it). The count register
takes the drain's takes a cycle late, so the drain choice does not reach its
adder, and the count that the drain and the grant rule read is the register
less the takes of the last cycle. Both therefore see every take in the cycle
after it. A cycle after the drain the store works out each line's link into
its tag's chain in address order, which it writes in the cycle after (first
line per tag, next line per line, and the count per tag that the reader
sees). A tag is not granted again while a line of it waits in the buffer or
to be chained, so a line is never chained into a later read of the same tag.

Banks are chosen by their counts, fullest first, because the grant rule
below relies on that order. Among equal counts a bank that the reader will
not read in the next cycle comes first, then a round robin. The drain and the
grant rule rank banks with one function (``hnt_cpl_pkg``), the rule breaking
ties by bank number, which leaves the three largest counts the same. Writes
never wait for the reader. A bank that the reader needs is still written
when it is among the fullest, and the read waits a cycle.

The grant rule makes the drain keep up. Lines arrive at up to four a cycle
(two completions a beat, each across a line boundary) and the receive side
cannot stall, while the drain places at most one line per bank a cycle. With
``f_b`` the free lines of bank b, k cycles of drain can place at most
``g(k) = sum_b min(f_b, k)`` lines, and four a cycle can be kept up for
``m`` lines exactly when ``g(k) >= min(4k, m)`` for every k. The largest such
m is ``M = min over j = 0 to 3 of S_j + j * (floor(S_j / (4 - j)) + 1)``,
where ``S_j`` is the sum of the counts outside the j fullest banks. With the
fullest banks drained first, a cycle of drain of d lines turns a state that
passes for m into one that passes for m - d, so the property carries from
grant to grant. ``hnt_cpl_space`` grants a read of n lines only when the
lines outstanding plus n stay within M. The lines outstanding are taken as
the free lines (with the two lines that the reader has just given back)
less the unreserved lines, which counts every line of a granted read that
is not in a bank, including lines read out whose reservation is not yet
released. While the free lines are spread evenly M equals the free lines, so
the rule then adds nothing to the reservation limit.

The rule takes four cycles. Stage 1 registers the three largest counts,
their total and the lines outstanding, stage 2 the sums outside the fullest
banks (division by three is a multiply by 683/2048, exact below 2,048), stage
3 the least candidate and stage 4 the budget. The budget is taken less every
grant since the snapshot and plus the reservations released in its first
two cycles. A release in a later cycle may hold a line read after the
snapshot, so it counts through the next snapshot instead. Every correction
is taken from registers, so the request port reaches only the last compare.
After a reset the budget is the whole log, less the grants since.

The write buffer holds the lines of completions not yet ended and final
lines not yet drained. Since every final line is drained in the cycle after
it becomes final, or behind at most the other lines that became final with
it, the largest count is a 512-byte completion of nine lines ending in lane 0
together with a two-line completion in lane 1, so 11 of the 16 entries. The
longest completion brings one line a beat before it ends, during which
earlier final lines drain at four a cycle. An assertion checks that the
drain takes every ready line up to four each cycle, another that the buffer
never passes its depth, and a third that every grant fits a reference bound
worked out by stepping k. The Murphi model of the banks (``make model``)
checks the rule, the fullest-first choice and the pipeline at three banks.

The reader starts a tag only when all its lines are chained, or when it has
failed, and then follows the chain, one line per beat, so beat k of a read is
the k-th line of the tag and needs no realignment. A beat command waits one
cycle in a command stage before it issues, so the banks that the issue stage
may read in the next cycle (those of the command stage and of the issue
stage) are known from registers, and the drain puts them last among banks
with equal counts. When the output queue may be full they are not marked,
and a read that meets a write waits a cycle. A line is freed to its bank
when its read is issued, because the beat then lives in the output queue,
and reaches its bitmap a cycle later. A failed tag delivers error beats,
reading and freeing the lines it has. Its first beat reads the
tag's line count at least three cycles after the failure shows, and a line
drained just before the failure is counted two cycles after its drain, so
the count the reader sees is final. A read that fails by a
mismatch, poisoned data, a malformed part or a completion before it was sent
is quarantined like a timed-out one, because later parts of it may still
arrive. A read failed by UR or CA status and an aborted placeholder are not
quarantined. A tag and its reservation are freed only when the read's last
beat is accepted on the read-data port, failed and aborted reads included, so
a tag never changes owner while the reader still follows its chain. A
placeholder reserves no lines and its beat count runs to 1,025 (64 KB that
starts inside a chunk).

Error events leave on the lane where the completion ends. A completion
judged while the function reset is asserted raises none, because the reset
drops the commit of an earlier part of the same read, and the later part
would then be judged against a stale lookup.

Configuration control
---------------------

``hnt_cfg_ctl`` loads ``cfg_next_o`` from ``cfg_i`` at a request, raises
``cfg_pend_o``, waits for every unit's ``cfg_adopted``, pulses
``drain_mark_o``, waits for ``drain_done_i`` and acknowledges. A struct with
``flr`` set raises ``fn_reset_o``, waits for every ``fn_idle`` and
acknowledges. ``fn_reset_o`` then stays high until a struct with ``flr`` low
is acknowledged. ``link_reset_o`` follows link down one cycle later (it is
registered). It is also high from ``rst_n`` until the first cycle after
``fc_link_up`` is seen high, since a reset comes only with the link down.
``hnt_cfg_ctl`` trusts ``cfg_adopted``, ``fn_idle`` and ``drain_done`` only
from the second cycle after the change they answer, and ``drain_done`` must
be a level.

``hnt_top`` registers the link partner's credit input before the arbiter, so
an InitFC strobe in the first cycle of link up reaches the arbiter once
``link_reset`` has fallen. While ``link_reset`` is high the register keeps the
first strobe, and later strobes are merged into a second entry that holds the
newest values and reaches the arbiter one cycle after the first. Both clear
only while ``fc_link_up`` is low.

The register leaves reset with the synchronized reset. A strobe can come
earlier than that, at the edge that the release of ``rst_n`` races and at the
edges before the synchronized reset rises. We catch those strobes in two flops
without reset, which follow the register's next state and hand it over at the
first edge at which the register loads. Counting from the first edge E that
samples ``rst_n`` high with its recovery time met, that edge is E+2, or E+1
when the raced edge before E already takes the release. The flops clear at
every edge that samples ``fc_link_up`` low or the synchronized reset high.
``fc_link_up`` is low while ``rst_n`` is asserted and is synchronous to
``clk``, so the edge that raises it clears them, and their power-up value
never reaches the arbiter.
