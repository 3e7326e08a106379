Data link layer protocol models
===============================

We model-check the ACK/NAK and replay protocol of Huntite-DLL in Murphi
before the RTL of ``hnt_dll_replay`` and ``hnt_dll_rx_check``. One model
covers the messages between two link ends over a lossy link, the other the
pipeline of ``hnt_dll_replay`` cycle by cycle, where ACK purges, a NAK and a
replay that reads the lane ring meet. Both run in ``make model`` with the
Huntite-TL models (see Protocol models) and use the same rules: any
error, a run without a clean result or a run over five minutes fails the
target.

Each model has planted faults in ``model/variants/``, one patch per fault
with the message the verifier must report on its first line.
``make model-variants`` applies each patch to a copy of its model in
``build/model/variants/``, runs it on one thread and fails unless the named
check fires. With several threads, a fault that breaks two checks could
report either of them. The committed models carry none of them.

ACK/NAK message model
---------------------

``model/hnt_dll_acknak.m`` has two link ends, each with a transmit side
(NEXT_TRANSMIT_SEQ, ACKD_SEQ, a replay buffer of four TLPs, REPLAY_NUM and a
replay in progress) and a receive side (NEXT_RCV_SEQ, NAK_SCHEDULED and the
ACK or NAK that is due). Sequence numbers run modulo 8, and at most four TLPs
are unacknowledged, which scales the PCIe rule of 2,048 out of 4,096. Each
direction has a TLP channel and a DLLP channel of two packets each. The
steps are:

* the transaction layer hands a new TLP to the transmit side when no replay
  runs and the buffer and window have room, and it goes on the link
* a replay resends the buffer from the oldest TLP, one TLP a step
* the replay timer expires at any step while TLPs are unacknowledged and
  the link is not retraining
* the receive side sends the ACK or NAK that is due at any step (the AckNak
  latency is free in time, so ACKs coalesce)
* the TLP at the head of a channel arrives good, with a bad LCRC, nullified,
  or not at all
* the DLLP at the head of a channel arrives or is lost (a bad DLLP CRC is
  a loss to the protocol)
* a retrain ends

Every TLP carries a ghost payload id modulo 16 that the design never reads.
The receive side checks that each TLP it delivers has the next id, so a
loss, a duplicate or a reorder is an error. An ACK or NAK outside ACKD_SEQ
and the unacknowledged TLPs is a Data Link Protocol Error, which the design
ignores, and the model treats it as an error because a correct partner never
sends one. Invariants check that the buffer holds at most four TLPs, that
the unacknowledged count fits the window and matches the sequence counters,
that the buffer holds exactly the unacknowledged TLPs in order, and that no
TLP leaves the buffer before the far end has delivered it. The liveness
property requires that from every state every TLP sent can be acknowledged,
and deadlock detection is on.

Writing the model forced these decisions, which the specification has to
state:

* REPLAY_NUM rollover is modelled as a retrain and not as link down. The
  rollover raises Recovery, which empties both directions of the link and
  holds both replay timers. Both ends keep their data link state, and the
  replay that rolled REPLAY_NUM over goes ahead once the retrain ends.
* Every replay counts in REPLAY_NUM, whether a NAK or the timer started it.
  A NAK that makes progress clears REPLAY_NUM and then counts its own replay,
  so REPLAY_NUM is 1 after it.
* A NAK that leaves nothing unacknowledged after its purge starts no replay
  and does not count.
* An ACK that arrives during a replay purges, and the replay skips the
  purged TLPs. A NAK or a timer expiry during a replay starts it again from
  the oldest unacknowledged TLP.
* A TLP is a duplicate when NEXT_RCV_SEQ minus its number, modulo the
  sequence space, is between 1 and half the space, both included. The upper
  bound is reached when a whole window was delivered with every ACK lost.
  The model does not tell the bound from one less: with the bound one short
  it still passes, because a replay resends the whole buffer and the next
  duplicate brings the ACK. The directed test
  ``dll_c1_dup_under_nak_scheduled`` covers the bound. It delivers 2,048
  TLPs with every ACK lost, sends the oldest of them again and requires an
  ACK within 40 cycles.
* A duplicate makes an ACK due at once. A NAK that is due but not yet sent
  gives way to an ACK when the missing TLP then arrives in order.

The model carries TLPs in one direction only, from end 0 to end 1. The
reverse direction carries DLLPs, and both ends hold the full state. The two
directions share nothing but the retrain, which acts on the link like a loss.
The model also leaves out link down and DL_Init, flow control, timer values,
Recovery for other causes, TLP lengths and the lane ring (the pipeline model
has those).

Replay pipeline model
---------------------

``model/hnt_dll_replay_pipe.m`` models the planned pipeline of
``hnt_dll_replay`` per clock at a small size: a ring of eight lanes in two
banks (even and odd lanes), a record table of four TLPs indexed by sequence
number modulo four, sequence numbers modulo 8 with four unacknowledged at
most, two lanes a beat, and TLPs of one or six lanes. Six lanes is the shortest TLP whose start can reach
the PHY port while the read pointer is still inside it, so that case is
covered. Each cycle the model chooses PHY ready, the length of a new TLP,
and one ACK or NAK from the partner.

The modelled pipeline is the one planned for the RTL:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Step
     - Rule
   * - Replay start
     - A requested replay starts in the cycle after the last lane of the new
       TLP open on the PHY port is written, never in the same cycle. The read
       pointer then starts at ACKD_SEQ + 1.
   * - PHY port
     - The output beat moves when PHY ready is high or it is empty. It takes
       the head of the replay queue if there is one, and otherwise, with no
       macro output pending and no replay running, up to two new lanes. A new
       TLP starts only with no replay requested or running and with room in
       the window, the record table and the ring. New lanes are written to
       the ring in the cycle they enter the output beat.
   * - Macro output
     - The RAM output of the last cycle's reads enters the replay queue of
       three beats.
   * - Read pointer
     - While the replay runs and the queue fill plus the pending macro output
       is under three (registered values only), the pointer reads up to two
       lanes. At a TLP boundary it skips to ACKD_SEQ + 1 if its next number
       is acknowledged, and it is done at NEXT_TRANSMIT_SEQ. A TLP whose first
       lane is in the bank that the other lane of the cycle uses starts in the
       next cycle.
   * - Replay end
     - The replay ends when the pointer is done and the replay queue is
       empty.
   * - ACK
     - An ACK purges up to its number and frees the lanes. It never touches
       the pipeline, so a TLP being read is read to its end and queued lanes
       go out.
   * - NAK
     - A NAK purges, then requests a replay. If a replay is running, it is
       restarted: in queue order the lanes before the first start lane are
       kept (they continue the TLP open on the PHY) and every lane from the
       first start lane on is dropped. If no start lane was dropped and the
       pointer is inside a TLP, that TLP is the open one, and the pointer
       finishes it before it restarts at ACKD_SEQ + 1. Otherwise it restarts
       at once.

The RTL departs from this pipeline in these points (Huntite-DLL
architecture, Relation to the pipeline model):

* The read pointer walks ring lanes and reads no records during a replay.
* A restart takes effect when the mux has taken the last lane of the open
  TLP, not when that lane is read.
* A replay does not wait for the record read of the newest ACKD_SEQ. It
  starts from the last tail looked up.
* The ring write is one cycle after the take, and a replay starts only once
  the write stage is empty.
* The replay queue holds 8 lanes, and reads issue while the queue and the
  read in flight hold at most 6.

The model was not changed to match these points, so its results do not cover
them. This is listed among the known issues.

The ghost data of each lane is its sequence number and index, written with
the lane. The model fails if a lane on the PHY port holds data of another
TLP, if a TLP on the PHY is cut short or has a gap, if an unacknowledged TLP
starts out of order after a NAK (acknowledged TLPs may go again), if a read
finds a lane that does not hold what its TLP wrote, if one bank is accessed
twice in a cycle, or if the replay queue overflows. Invariants check that the
record table and the window hold every unacknowledged TLP, that the free
lanes are exactly the lanes no unacknowledged TLP holds, and that each TLP
starts in the lane after the last lane of the one before, so the table needs
to store only the last lane. The clock rule is always enabled, so ``make
model`` runs this model with stuttering deadlock detection: a state from
which every choice of a cycle leads back to itself is a deadlock, which is
what a hung replay looks like. The model has no liveness property.

The model leaves out DLLPs in the output beat (where the multiplexer holds
replayed lanes back for a DLLP, that acts as PHY ready low), the replay timer (its expiry acts
as a NAK at ACKD_SEQ), REPLAY_NUM, numbers outside the valid range, the LCRC
stage and the lane FIFO of the framer, whose lanes are always ready. It
applies one ACK or NAK a cycle. The partner's numbers never decrease, so two
in one cycle act on this unit as one purge to the later number, with a
replay if either is a NAK. TLPs of other lengths were left out for run time.
The latency from the NAK to the first replayed lane is not checked. By the
rules of the model the first replayed lane is in the output beat three cycles
after the cycle the NAK is applied, once any open new TLP has ended.

Results
-------

Measured by ``make model`` at 1f5e746, in the same run as the Huntite-TL
models, with rumur 2025.02.02 and the flags of the target, on eight threads.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``hnt_dll_acknak``
     - 1,192,128
     - 7,052,880
     - 16 s
     - no error, no deadlock, liveness proved
   * - ``hnt_dll_replay_pipe``
     - 118,897
     - 2,645,274
     - 6 s
     - no error, no deadlock

Counterexamples and directed tests
----------------------------------

The counterexamples in the first table came up while the models were built,
from rules as first written, and the models now hold the fix. The first is
a slip in the model's receive side and the others are rules of the replay
pipeline. Each becomes a directed test of the top-level testbench. The
planted faults follow.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Rule as first written
     - Counterexample
     - Directed test
   * - A TLP behind NEXT_RCV_SEQ is taken as ahead, because the duplicate
       test compared the wrong way (``hnt_dll_acknak``)
     - TLP 0 is acknowledged. TLPs 1 to 4 reach the receive side through
       NAKs and replays, every ACK for them is lost, and a late copy leaves
       NAK_SCHEDULED set. The timer replays TLPs 1 to 4, each is taken as
       ahead and dropped without a DLLP because a NAK is already scheduled,
       ACKD_SEQ stays at 0 and the liveness property fails.
     - The partner corrupts one TLP and drops the DLL's NAK and ACKs until
       the DLL has delivered the rest, then replays them. Expected: an ACK
       soon after the first duplicate (coalescing allowed) and nothing
       delivered twice. Seen in the model: no DLLP at all, replays until
       REPLAY_NUM rolls over.
   * - The replay starts in the cycle the last lane of the open new TLP is
       written (``hnt_dll_replay_pipe`` with TLPs of one to three lanes,
       which its planted fault sets again)
     - TLP 0 takes lanes 0 to 2 and TLP 1 lanes 3 to 5. A NAK at ACKD_SEQ
       arrives while TLP 1 is on the PHY port. In the cycle lane 5 is
       written, the replay reads lanes 0 and 1, and lane 1 is in the same
       one-port bank as lane 5.
     - A NAK while a new TLP ending in an odd lane is on the PHY port, with the
       oldest unacknowledged TLP starting in an even lane. Expected: the first
       replayed lane follows the end of the open TLP, the ring's assertion
       ``no_read_while_writing`` in ``hnt_dll_replay_ring`` holds and every
       replayed byte matches. Seen in the model: two accesses to one bank in a
       cycle.
   * - The replay ends when the read pointer has read its last lane
       (``hnt_dll_replay_pipe``)
     - TLPs 0 and 1 are replayed with PHY ready low, so their lanes wait in
       the replay queue after the pointer is done. A NAK at ACKD_SEQ finds
       the replay ended and starts a second one behind the queued lanes, so
       TLP 1 of the first replay goes to the PHY after the NAK ahead of TLP 0.
     - Replay two TLPs while PHY ready is held low, and send a NAK at
       ACKD_SEQ two cycles after the last replayed lane is read. Expected:
       the queued lanes of TLPs not yet started are dropped and the PHY sees
       TLP 0 next. Seen in the model: TLP 1 before TLP 0.
   * - A NAK during a replay keeps the queued lanes whose sequence number is
       that of the TLP open on the PHY (``hnt_dll_replay_pipe``)
     - A NAK during a replay of TLPs 1 and 2 restarts it while TLP 2 is open
       on the PHY, and the pointer reads TLP 1 and the start of TLP 2 again.
       A second NAK a cycle later keeps the new start of TLP 2 because its
       number matches and drops TLP 1, so TLP 2 starts before TLP 1.
     - Two NAKs at ACKD_SEQ one and two cycles apart during a replay of short
       TLPs, with PHY ready low in between. Expected: after the open TLP
       ends, the oldest unacknowledged TLP and then the rest in order. Seen
       in the model: TLP 2 before TLP 1.
   * - At a TLP boundary the pointer skips to ACKD_SEQ + 1 whenever its next
       number is not unacknowledged (``hnt_dll_replay_pipe``)
     - The pointer finishes the last unacknowledged TLP, and its next number
       equals NEXT_TRANSMIT_SEQ, which is not unacknowledged either. It goes
       back to the oldest TLP and sends TLP 0 twice in one replay.
     - Replay of one TLP with nothing else outstanding. Expected: one copy of
       the TLP and then new TLPs. Seen in the model: the TLP twice.

Planted faults (``make model-variants``), each with the check that its patch
names. At 79487d5 the target reported the named check for all 17 faults.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Fault
     - Check that fails
   * - NAK and ACK at ACKD_SEQ rejected as protocol errors
     - ACK or NAK outside ACKD_SEQ and the unacknowledged TLPs
   * - A TLP ahead of NEXT_RCV_SEQ is accepted
     - TLP delivered out of order, twice or after a loss
   * - No ACK for a duplicate
     - liveness
   * - An ACK purges one TLP more than it names
     - no TLP is acknowledged before its delivery
   * - New TLPs ignore a full buffer and window
     - the replay buffer holds at most its TLPs
   * - No replay timer
     - deadlock
   * - Replay starts in the cycle of the last new lane
     - two accesses to one bank in a cycle
   * - Replay ends before its queue drains
     - unacknowledged TLP on the PHY out of order
   * - A NAK leaves the macro output alone
     - unacknowledged TLP on the PHY out of order
   * - A NAK never lets the pointer finish the open TLP
     - TLP started on the PHY before the open one ended
   * - An ACK makes the pointer leave a purged TLP
     - gap inside a TLP on the PHY port
   * - Read credit from the queue fill alone
     - replay queue overflow
   * - Replay queue of two beats
     - gap inside a TLP on the PHY port
   * - Replay starts while a new TLP is still open
     - gap inside a TLP on the PHY port
   * - The second new lane of a beat is written one lane too far
     - lane read does not hold what its TLP wrote
   * - New TLPs ignore the record table
     - the record table holds every unacknowledged TLP
   * - Replay waits for ring room
     - deadlock
