Huntite-DLL architecture
========================

The data link layer is eight units around ``hnt_dll_pkg``. On the transmit
side the framer (``hnt_dll_tx_frame``) takes TL beats, gives each TLP its
sequence number and a slot for its LCRC, and hands lanes to the transmit
instance of the LCRC unit (``hnt_dll_lcrc``). The replay unit
(``hnt_dll_replay``) holds new lanes in a small FIFO, writes each lane into
its 16 KB ring when it is first sent, and offers either new or replayed lanes
to the transmit mux (``hnt_dll_tx_mux``), which adds DLLPs and drives the PHY.
On the receive side the receive instance of the LCRC unit checks each TLP and
the receive check (``hnt_dll_rx_check``) decides it, passes it to the TL cut
through and schedules Acks and Naks. DLLPs are checked and decoded by
``hnt_dll_rx_dllp``. ``hnt_dll_fc`` keeps the partner's credits and forms the
flow-control DLLPs, and ``hnt_dll_ctl`` runs the link states and the
configuration handshake.

.. code-block:: text

              +----------------------------- hnt_dll_top -----------------------------+
   TL tx  --->| tx_frame --> lcrc --> replay (new-lane FIFO, 512-lane ring) ------+   |
   tx_wait <--|  seq, LCRC slot        ACK purge, replay, REPLAY_TIMER            |   |
              |                                       tx_mux (priority, DLLPs) <--+---|---> PHY tx (+ready)
   TL rx  <---| rx_check <-- lcrc <--------------------------------------------------|<--- PHY rx TLPs
   discard    |  seq check, cut-through, Ack/Nak due --> tx_mux                      |
   FC path <->| fc (InitFC, UpdateFC, scaled credits) <-- rx_dllp (CRC16, 8 slots) <--|<--- PHY rx DLLPs
              | ctl (link states, feature exchange, config)                           |<--> link up, retrain
              +-----------------------------------------------------------------------+

Conventions inside the block
----------------------------

* Every unit takes ``clk`` and the synchronized ``rst_n`` from
  ``hnt_dll_top``. The control unit drives ``link_reset``, which is high
  while the link state is DL_Inactive. The framer, the replay unit, the
  mux, the receive check and the flow control unit take it as
  ``link_reset_i`` and clear their link state with it, and the transmit
  LCRC instance takes it as ``clear_i``. The receive DLLP unit has no such
  input, and the receive LCRC instance has its ``clear_i`` tied low.
* Transmit lanes travel as ``hnt_dll_lane_t`` in logical slots, slot 0 first.
  Each TLP starts at a lane of its own, and its end lane's ``eop_dw`` points at
  the LCRC DW. Receive lanes travel as ``hnt_dll_rx_lane_t`` in their beat
  positions.
* The DLLPs to send are handed to the mux as four body bytes with a
  hold-until-taken handshake. The mux adds the CRC.
* Received DLLPs reach every consumer as the same eight decoded slots, one
  cycle after the PHY.

Transmit framing (hnt_dll_tx_frame)
-----------------------------------

The unit turns TL beats into the logical lane stream of the transmit path. Every
TLP gets NEXT_TRANSMIT_SEQ and its length for the STP token at its start lane,
and a zero DW after its last DW where the LCRC unit will put the LCRC. The unit
also drives ``tx_wait`` and reports the credits of each TLP it takes to the
flow-control unit.

Structure
~~~~~~~~~

A beat taken from the TL is split into lanes in the cycle it is taken and
written into an 8-entry lane FIFO in flops. Each TL lane that belongs to a TLP
gives one lane. Its DWs after ``tx_eop_dw`` are zeroed and its ``eop_dw`` moves
up by one to point at the LCRC slot. A TLP whose last DW is DW 7 of its lane
gets one more lane that holds only the LCRC slot (``eop_dw`` 0), so one beat can
give up to four lanes. Because the FIFO is written in order, the lanes behind
such a TLP simply move by one slot.

The output stage reads up to two lanes from the head of the FIFO each cycle into
the output registers. The sequence number is given here, when a start lane
actually leaves, so that a start held back in the FIFO does not use a number.

.. list-table:: Registers
   :header-rows: 1

   * - Register
     - Width
     - Contents
   * - lane FIFO
     - 8 x 272
     - data, sop, eop, ``eop_dw`` (the LCRC slot), length of a start
   * - ``wr_q``, ``rd_q``, ``fill_q``
     - 3, 3, 4
     - FIFO pointers and fill
   * - ``starts_q``
     - 4
     - start lanes in the FIFO
   * - ``open_q``
     - 1
     - a TLP is open at the TL port (start taken in DL_Up, end not yet)
   * - ``next_seq_q``
     - 12
     - NEXT_TRANSMIT_SEQ, 0 after link reset
   * - ``window_one_q``, ``window_two_q``
     - 1, 1
     - one or two more starts stay below 2,048 unacknowledged TLPs
   * - ``tx_wait_q``
     - 1
     - ``tx_wait`` for the next cycle
   * - ``recent_q``
     - 3
     - ring lanes claimed by the starts that left in the last cycle, 4 for
       four or more
   * - ``up_q``
     - 1
     - DL_Up one cycle old, for the first cycle of FC_INIT2
   * - ``port_held_q``, ``port_sop_q``, ``port_len_q``
     - 1, 2, 2 x 11
     - a beat with a start waits at the port between TLPs, its start flags
       and header lengths
   * - output registers
     - 2 lanes
     - ``lane_valid_o``, ``lane_o``, ``cons_valid_o``, ``cons_o``

The length of a TLP is taken from its first header DW: 3 or 4 header DWs by
Fmt[0], the data DWs if Fmt[1] is set (Length 0 is 1,024), one more if TD is
set, and one for the LCRC.

The credits of a TLP (``tlp_credits`` of the same DW) go out on ``cons_o`` in
the cycle after its start beat is taken in DL_Up, in the TL lane of the start.
We count at the take rather than at the start lane because starts can wait in
the FIFO behind ``start_ok``, ring room, the window or ``lane_stop``, sometimes
several of them, and the TL counts its own consumption at the transfer.

Starts and lanes inside a TLP
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A lane leaves in a cycle where ``lane_stop_i`` is low. A start lane also needs
``start_ok_i``, ``dl_active_i``, room in the 2,048 window and room in the
replay ring for all of its lanes, and a second start in the same cycle needs
room for two in the window and in the ring. Lanes inside a TLP whose start has
left need nothing else, so a TLP that has begun on the lanes is never held by a
pending replay, by ring room or by the window. This is the fix for finding
DL-1 of the Design review (section Huntite-DLL).

While the TL keeps supplying beats, a started TLP leaves at two lanes a cycle.
The FIFO never runs dry inside a TLP because ``tx_wait`` is raised only when the
FIFO holds five lanes or more after the cycle, which covers the two cycles that
``tx_wait`` takes to act and come back down.

The window flags are formed one cycle ahead from ``next_seq_q`` plus the starts
of the cycle and the current ``ackd_seq_i``. ACKD_SEQ only moves forward between
link resets, so a flag one cycle old is never too generous.

Ring room
~~~~~~~~~

Every TLP claims its ring lanes whole when its start leaves, by the length in
its header: ``ceil(len_dw / 8)`` lanes, the LCRC included. A TLP longer than
``mps`` therefore claims what it needs, and a TLP never waits on the lanes for
room. ``room_i`` from the replay unit counts every claim except those of the
starts that left in the last cycle, so the framer takes those off
(``recent_q``) and admits the start at the head when its lanes fit what is
left. The length in DWs is compared with eight times that room, so no lane
count sits behind the read mux.

``recent_q`` stays small. A start can follow the starts of the cycle before
only once their TLPs have ended, within the two lanes of that cycle and lane 0
of this one, so a start never follows claims of more than three lanes from a
TLP whose header matches its framing. Claims of four lanes or more hold every
start for a cycle, until the replay unit has counted them, so a TLP that ends
before its header says cannot lead to an overrun either. Two starts leave in
one cycle only behind a TLP that ends in lane 0, so the lane 1 start needs
room for its own lanes plus one, and the lane 0 start must claim one lane by
its header.

The claims count the header length, not the lanes the TL frames, so a TLP that
runs past its header length can overrun the ring. The TL must frame every TLP
as its header gives it.

tx_wait
~~~~~~~

``tx_wait`` comes from a register computed from the state after the cycle's
transfer and the current inputs:

* Outside DL_Up and during link reset it is low, and every beat taken is
  dropped.
* While a TLP is open at the TL it is high only when the FIFO is short of
  room (more than ``8 - 4`` lanes after the cycle).
* Between TLPs it is also high without ``start_ok_i`` (a replay pending or
  running), without DL_Active, when the window is full, while a start is
  held inside, and while the ring is short of room (below). A start counts
  as held once it has had a cycle at the output and is still in the FIFO
  (kept back by the start conditions, ring room among them, by
  ``lane_stop_i`` or by lanes ahead of it). The starts of the beat just
  taken are not held yet, so two short TLPs a beat still enter every cycle.

The length of the next TLP is not known before its start beat arrives, so the
ring room holds the TL ahead of need by ``mps``. The TL runs free while the
room less ``recent_q`` holds two TLPs of ``mps`` payload and 8 lanes, because
a TLP taken then can be followed by one that starts in its end beat, which
FIFO room alone lets in, and the 8 lanes cover starts not yet counted. A TLP
of ``mps`` payload with a 4-DW header, digest and LCRC takes 5, 9, 17, 33, 65
or 129 lanes for MPS 128 to 4,096 bytes. Below that level a start waits at
the port. Its beat's header lengths are registered while it waits
(``port_sop_q``, ``port_len_q``), and once the FIFO holds no start and the
room holds the beat's own lanes and one TLP of ``mps`` payload, ``tx_wait``
falls for it. The last TLPs before the ring fills therefore enter one at a
time. A TLP that starts in the end beat of the one let in, or one longer
than ``mps``, can still find too little room. Its start then waits in the
FIFO and holds ``tx_wait`` high between TLPs, and if its TLP goes on, the TL
keeps filling the FIFO, since inside an open TLP only FIFO room counts, and
stops when the FIFO is full, until Acks free the ring.

A beat that ends the open TLP is always taken, because it is taken under the
room rule alone, and a TLP that starts in the same beat waits in the FIFO until
its start is allowed.

The port itself is the register combined with two other registers, so no input
of the block reaches it through logic:

``tx_wait_o = !rst_n || (dl_up_i && (tx_wait_q || !up_q))``

``dl_up_i`` is the control unit's register and ``up_q`` is our copy of it one
cycle old. This makes ``tx_wait`` low in the cycle DL_Up falls and high in the
first cycle of FC_INIT2, which the register, computed while DL_Up was still
the old value, would miss. The register resets low and the reset term gives the
high level during ``rst_n``, because the register first loads at the third
edge that samples ``rst_n`` high, which is the edge at which the port must
already take beats.

The start conditions reach ``tx_wait`` one cycle late. A beat taken in that
cycle is safe, since its start stays in the FIFO until it is allowed.

Link reset
~~~~~~~~~~

``link_reset_i`` clears the FIFO, ``open_q``, the sequence number and the
output valids in one cycle. The lanes on the output during that cycle are the
last ones of the link, and the LCRC unit drops them with its own clear. Beats
that continue a TLP whose start was not kept (a tail arriving after link down)
are dropped lane by lane, because a lane belongs to a TLP only if it starts one
or follows a kept lane.

Clock
~~~~~

The longest paths are the FIFO head to ``next_seq_q`` and ``tx_wait_q``
(an 8:1 read mux, the start rule, a 12-bit add and the window select) and the
TL port to the FIFO entries (framing, a 4:1 lane mux and the 11-bit length sum).
The distance to ACKD_SEQ is formed for zero to three starts in parallel and
then selected, so no adder sits behind the start decision. The ring room adds
one 13-bit compare of the head's length to the start rule. The room less
``recent_q`` is formed from registers beside the read mux, and ``recent_q`` is
loaded from the start decision through a 3-bit sum.

In ``make synth`` at b178fe8, which times the whole block, the worst path
from a register of the unit runs from ``rd_q`` to ``tx_wait_q`` with
953.7 ps to spare, and the worst path ending in the unit runs from
``tx_data`` into a FIFO entry with 887.6 ps. Laid out alone by ``make pnr``
at 2c0372b, the unit has 13,676 cells and meets the clock after routing with
503.0 ps to spare at the slow corner. The lengths of a beat waiting at the
port are registered from the same sum that fills the FIFO, and the compare
for it runs from those registers, so the port paths gain no logic.

Assertions
~~~~~~~~~~

* FIFO: fill within 8, no write past its room, pointers agree with the fill,
  start lanes within the fill.
* TL port: a beat under ``tx_wait`` stays unchanged in DL_Up, no start inside an
  open TLP, ``tx_wait`` inside an open TLP only with the FIFO above its room
  limit, ``tx_wait`` low outside DL_Up and high in its first cycle.
* Lanes: slot 1 only with slot 0, no lane after a cycle with ``lane_stop_i``,
  credits exactly for the starts taken the cycle before, starts only with
  ``start_ok_i`` and DL_Active and inside the window, the LCRC slot zero.
* Ring room: the claims of the starts on the output fit the room they were
  admitted against less the claims of the cycle before, ``recent_q`` equals
  the claims on the output whenever a start leaves, and between TLPs
  ``tx_wait`` rises while the room is below one TLP of ``mps`` payload.

Unit test
~~~~~~~~~

``dv/dll/unit/tx_frame`` drives random TLPs of nine kinds (reads, writes,
completions, messages, I/O writes, with and without TD, a quarter of them
ending at DW 7) packed two starts a beat with filler lanes and idle beats,
with ``tx_wait`` obeyed and the beat held. ``start_ok``, ``lane_stop`` and Ack
progress are random, and so is the ring room, mostly ample and often 0 to 40
lanes, with one MPS per run. The link goes through DL_Inactive, FC_INIT1,
FC_INIT2 and DL_Active with link down in mid-TLP, plus core resets in
mid-traffic. The TL also starts TLPs outside DL_Up now and then, which must be
dropped. A lane model built from the TLPs the testbench made (not from their
headers) checks every lane, sequence number, length, LCRC slot and credit
entry (due the cycle after the take), that no lane is lost or doubled, that a
started TLP never waits with lanes ready, and the ``tx_wait`` rules above (a
held start included), and the first cycle after a reset. It also checks that
the starts of each cycle claim no more ring lanes than the room of the cycle
before less the claims of the starts before them, and that a start that fits
and meets the other start conditions leaves in the next cycle. Between TLPs,
``tx_wait`` must be high while the room less those claims is below one TLP of
``mps`` payload, and a start waiting at the port with an empty FIFO must be
let in within four cycles once that room holds its own lanes and a TLP of
``mps`` payload. Every test must see starts wait for room. One test pauses
Acks until 2,048 TLPs are unacknowledged and requires the run to get there.

LCRC (hnt_dll_lcrc)
-------------------

One module computes the LCRC of two lanes a cycle. The transmit instance
(``Insert`` 1, ``hnt_dll_lane_t``) writes the LCRC into the zero slot that
framing left at ``eop_dw``. The receive instance (``Insert`` 0,
``hnt_dll_rx_lane_t``) compares the received DW there with the LCRC and shows
the verdict on ``out_crc_ok_o`` of the end lane. Lanes pass through unchanged
otherwise, exactly three cycles later, with no stall.

The CRC is kept in the register form of the reflected CRC-32, in which the LCRC
DW is the complement of the register. A TLP starts from the register after the
seed and the two sequence bytes. That start value is an affine function of the
12-bit sequence number and costs a few XORs.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1, tracking
     - Packet tracking per lane (a lane belongs to a packet if it starts one or
       follows a lane that did not end it). The count of covered DWs of each
       lane (those before ``eop_dw`` in an end lane, else 8) is registered with
       the lane. The start value is formed from the sequence number.
   * - 2, tail move and contribution
     - The covered DWs of an end lane are shifted up so the last one sits at
       DW 7. One 256-by-32 matrix per lane then gives the contribution of its
       data from a zero register. The start values are advanced over the
       covered DWs of their own lane, and the lane 0 start value also over a
       full lane 0 and the covered DWs of lane 1.
   * - 3, fold
     - The running register of the open packet is updated, and the end value
       of each ending lane is formed and inserted or compared.

Leading zeros leave a zero-seeded contribution unchanged, so after the tail
move one lane matrix serves every tail length, and the register only needs the
products over 0 to 16 zero DWs. The running register is updated with the
products over one or two full lanes only, so the loop is one 32-by-32 product,
an XOR and a select. Every end value is one product away from a register: the
part of a lane 1 end that comes from lane 0 data is lane 0's contribution
advanced over lane 1's covered DWs, formed beside the state path.

The matrices are in ``hnt_dll_lcrc_pkg``, written by ``rtl/dll/gen/lcrc_tables.py``
from the bit-serial definition. The script and the package header say the
package is generated.

Receive lanes
~~~~~~~~~~~~~

On receive both lanes are valid together. A valid lane that neither starts a
packet nor follows one is idle and passes through. Idle beats (valid low) may
fall inside a packet and leave the running register as it is. A new start
restarts the register even without an end before it. The verdict is given only
at an end lane inside a packet, so a lane flagged as an end outside one shows
0.

``clear_i`` drops the running register, the packet state and the valids in all
three stages. On transmit it is the link reset, so lanes of the old link never
reach the replay buffer after link reset.

Clock
~~~~~

Two paths set the unit's speed. The fold takes the running register through a
product over 8 to 16 DWs, the select by tail length, the XORs with the
contributions and the 32-bit compare into ``crc_ok``. The tail move takes the
covered count through the shift, whose select drives every data bit of the
lane, and then through the lane matrix.

We keep the tail move behind the input register, in stage 2. Its select
drives every data bit of the lane, and in stage 1 it would not fit behind the
30% of the period that the constraints take at the port. In ``make synth`` at
b178fe8 the worst path of each instance runs from the stage 1 covered count
to the stage 2 contribution register, with 1,291.5 ps to spare on transmit
and 1,248.1 ps on receive, and the fold and the port paths have more. Laid
out alone by ``make pnr`` at 2c0372b, the transmit instance has 16,405 cells
and the receive instance 16,730, and they meet the clock after routing with
1,072.0 ps and 893.5 ps to spare at the slow corner.

Assertions
~~~~~~~~~~

* An output lane was a valid input lane three cycles before, and the receive
  instance passes every lane unchanged.
* ``out_crc_ok_o`` only at a valid end lane, and never on transmit.
* On transmit, slot 1 only with slot 0 and no idle lane. The LCRC slot is
  overwritten whatever it holds, and the framer asserts that it leaves the
  slot zero.

Unit test
~~~~~~~~~

``dv/dll/unit/lcrc`` runs both instances on random TLPs of 3 to 1,030 DWs at
every lane position. Transmit gets zero, one or two lanes a cycle, also inside
a TLP, with rare clears in mid-TLP. Receive gets PHY beats with idle beats
anywhere, idle lanes between TLPs, random bits after the LCRC, and one TLP in
three with a flipped data, LCRC or sequence bit. The expected LCRC comes from a
bit-serial CRC-32 written in the testbench from the definition in the
specification (polynomial 04C11DB7h shifted MSB first, then complemented and
bit-reversed), not from the generator's register form. Core resets fall in
mid-traffic, and after each one the receive instance gets two idle lanes and
then an end lane without a start whose DW at ``eop_dw`` matches the register
over those lanes from a zero state, which must show no verdict. Runs also count
beats with two TLP ends and require some.

Replay (hnt_dll_replay)
-----------------------

The replay unit keeps a copy of every TLP lane sent for the first time until
an Ack or Nak covers its TLP, and sends the lanes again on a Nak or on
REPLAY_TIMER expiry. It sits between the transmit LCRC unit and the transmit
mux. New lanes arrive two a cycle and are never refused, wait in a new-lane
FIFO, and are written to the ring in the cycle after the mux takes them. The
mux therefore sees two lane sources, the new-lane FIFO and the replay queue,
and the unit offers one of them at a time.

The unit is split into four modules:

* ``hnt_dll_replay``: offer logic, first-transmission records, replay state
  machine, REPLAY_TIMER, REPLAY_NUM, room and stop levels for the framer.
* ``hnt_dll_replay_acknak``: the eight DLLP slots of a cycle applied in slot
  order to ACKD_SEQ, with the Data Link Protocol Error check.
* ``hnt_dll_replay_ring``: the 512-lane ring, registered write stage, bank
  port sharing and read data.
* ``hnt_dll_replay_lanes``: a lane FIFO with two lanes in and two out a cycle,
  built from ``hnt_fifo`` banks that take lanes in turn. It serves as the
  new-lane FIFO and as the replay queue.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Implementation
   * - Ring data
     - 512 lanes of 256 bits
     - Two banks (even and odd lanes) of ``hnt_ram_1p`` 256 x 256, which map
       to ``fakeram7_256x256`` under ``HNT_MACROS``
   * - Ring lane fields
     - 512 x 16 bits (sop, eop, eop_dw, len_dw)
     - Two ``hnt_ram_1p`` 256 x 16 beside the data banks, on the same enable
       and address (4,096 bits each, so flops)
   * - TLP records
     - 512 x 10 bits, indexed by sequence number modulo 512
     - Two ``hnt_ram_1r1w`` 256 x 10, even and odd sequence numbers
   * - New-lane FIFO
     - 32 lanes
     - ``hnt_dll_replay_lanes``, four ``hnt_fifo`` of 8, each under the
       synthesis limit of 4,096 bits for a flop array
   * - Replay queue
     - 8 lanes
     - ``hnt_dll_replay_lanes``, two ``hnt_fifo`` of 4

A record holds the ring pointer just after the TLP's last lane, so the tail
of the ring (the first lane of TLP ACKD_SEQ + 1) is one record read. Sequence
numbers index the records directly because at most 512 TLPs can be
unacknowledged, one lane each at least. Ring pointers are 10 bits so that a
full ring differs from an empty one.

The sequence number of a replayed TLP is not stored. Replays always start at
the TLP after the record's sequence number and run in order, so a counter
tags each start lane read from the ring.

First transmission
~~~~~~~~~~~~~~~~~~

New lanes are offered straight from the heads of the new-lane FIFO. A lane
inside a TLP is offered whenever it is present. A start lane is offered only
in the Idle state and only when the FIFO holds the first
``min(lanes of the TLP, 4)`` lanes of it, counted from that lane. Together
with the framer's rule that a TLP's lanes follow its start without a gap,
this keeps the mux from ever lacking a lane inside a TLP, also when the
framer pauses after emitting a start lane.

When the mux takes lanes, they are popped, registered, and written to the
ring one cycle later (even lane to bank 0, odd to bank 1, so two lanes never
meet on a bank). The takes are registered as well, and in the next cycle the
unit writes the record of each TLP whose end was taken (sequence number
NEWEST + 1, or + 2 for the second end of the cycle), advances NEWEST, the
newest TLP sent whole, and counts the starts taken. NEWEST is the upper end
of the valid Ack/Nak range. Only valid bits, FIFO pointers and the ring
write pointer depend on the take in its own cycle, which keeps the loop
through the mux short.

Ack and Nak
~~~~~~~~~~~

Ack and Nak slots go through two stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Slot stage (register)
     - Slot kind (Ack or Nak, valid, ``dl_active_i``), sequence number, and
       the pairwise orders ``(s_j - s_k) mod 4096 < 2048`` and equalities of
       the slots. These depend on the slots alone.
   * - State stage
     - ``offset_j = s_j - ACKD_SEQ`` and ``window = NEWEST - ACKD_SEQ`` in
       parallel, ``in_j = offset_j <= window``. Slot j is valid when it is in
       the window and at or after every earlier in-window slot (pairwise
       order). ACKD_SEQ becomes the number of the last valid slot.
   * - Register
     - ACKD_SEQ and the Data Link Protocol Error pulse
   * - Tail
     - Record read at the registered ACKD_SEQ, and ``tail_q`` one cycle
       later, so the read mux stays off the ACKD_SEQ loop

Inside the unacknowledged window (at most 512) "at or after" needs no state,
so only one 12-bit subtract, one compare, an eight-input AND and an
eight-way select sit on the ACKD_SEQ loop. This replaces a chain of eight
modular compares. The result equals applying the slots one by one: a number
is valid when it is ACKD_SEQ or an unacknowledged number as left by the slots
before it. Slots that are not Ack or Nak, and all slots while ``dl_active_i``
is low, are ignored without error.

A valid Nak starts a replay only if it leaves something unacknowledged, and
so does REPLAY_TIMER expiry. A TLP whose start the mux has taken counts as
unacknowledged here, also while it is still open on the port. The error
pulse, the new ACKD_SEQ and the replay request all appear two cycles after
``dllp_i``.

Because the replay request comes two cycles after the Nak, no start lane is
offered, new or replayed, while a Nak slot is on ``dllp_i`` or in the state
stage, nor in the cycle the timer expires. The replay thus follows the TLP
that was open on the port when the Nak arrived, and nothing else starts in
between. A Nak that turns out invalid costs at most two cycles of starts.

Replay
~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Offered
     - Leaves
   * - Idle
     - New lanes, starts allowed
     - To Wait on a valid Nak or on expiry, with something unacknowledged
   * - Wait
     - The source of the TLP open at the mux, lanes inside it only
     - To Run when no TLP is open at the mux and the write stage is empty
   * - Run
     - Replay queue, starts allowed
     - To Wait on a new trigger, to Idle when the ring pointer has reached
       the end, no read is in flight and the queue is empty

At the start of a replay the read pointer is set to the ring tail, the end to
the ring write pointer, the sequence counter to the number after the tail's
record, and the replay queue is cleared. The tail may lag ACKD_SEQ by the
record read of a recent Ack. The replay then begins at TLPs already
acknowledged, which are dropped as they return (see below), and their lanes
are intact because new lanes only get room behind ``tail_q``. Reads are
issued two lanes a cycle (pointer and pointer + 1, one per bank) while the
queue, with the read in flight, keeps room for two lanes. The RAM output
enters the queue in the next cycle, tagged with sequence numbers. With ready
high, the queue settles at four lanes and the port receives two replayed
lanes every cycle. A replay start lane is offered under the same four-lane
rule as new lanes.

A trigger in Run moves the unit to Wait with the replay queue still the
source. The queue then offers only the rest of the TLP open at the mux, and
reads go on so that this TLP can finish. Once its end is taken the unit
starts again from the current tail, dropping everything queued or in flight.
A trigger in Wait joins the pending replay.

A TLP acknowledged before its start lane returns from the ring is skipped.
The lane returns with its sequence number, and if that number lies outside
``(ACKD_SEQ, NEWEST]`` the TLP's lanes are dropped as they return, before
the replay queue. When the tail is current (no record read in flight), the
pointer and the sequence counter also jump to it, and the read issued in the
same cycle is dropped when it returns. A jump from a stale tail could only
lead back to acknowledged TLPs, so it waits. A TLP whose start has entered
the queue is sent whole. The ring holds no new writes while a replay runs,
so lanes freed by Acks stay intact until the replay ends.

Timers and counters
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Rule
   * - REPLAY_TIMER (16 bits)
     - Zero while nothing is unacknowledged, and on progress, on a trigger and
       throughout Wait, so it restarts when the replay starts. Held while
       ``phy_recovery_i`` is high. Expires at ``timer >= replay_limit`` with
       something unacknowledged, outside Wait and Recovery.
   * - REPLAY_NUM (2 bits)
     - Follows the slots of a cycle in order. Progress clears it. A Nak that
       leaves a TLP outstanding after its own purge adds one, unless a later
       slot of the same cycle makes progress, so a Nak with progress leaves
       1 and a Nak followed by an Ack with progress leaves 0 (the replay runs
       in both cases). An expiry counts after the slots. A Nak or expiry
       that finds the unit in Wait without progress joins that replay and
       does not count. The step from 3 to 0 pulses ``err_rollover_o`` and
       ``retrain_req_o``, and the replay still runs.

Progress of a slot is read from the pairwise equality registered in the slot
stage: a valid slot makes progress when it differs from ACKD_SEQ and from
every valid slot before it.

Levels to the framer
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Registered from
   * - ``start_ok_o``
     - Idle and no trigger this cycle
   * - ``room_o``
     - 512 less the ring lanes claimed: those from ``tail_q`` up to the last
       lane the framer has emitted, and the lanes its header still owes of
       the TLP open at the framer (see below)
   * - ``lane_stop_o``
     - New-lane FIFO count plus this cycle's pushes above 20, that is fewer
       than 12 of 32 entries free. Pops are left out to keep the mux's take
       off the path, so the framer may stop up to two lanes early.
   * - ``ackd_seq_o``
     - ACKD_SEQ, 4095 after link reset.

The room is counted at the framer's output registers (``frame_valid_i``,
``frame_start_i``, ``frame_len_i``), ahead of the LCRC stages and the new-lane
FIFO, so no lane is ever on its way uncounted. ``frame_ptr_q`` is the ring
lane that follows the last lane emitted, which every emitted lane reaches in
order, and ``owed_q`` holds the lanes that the header of the open TLP still
gives, reloaded at every start and counted down by its lanes. Both take the
framer's lanes of the cycle before they load ``room_q``, so the room counts
every start but those of the last cycle, which the framer takes off itself.
The tail may lag ACKD_SEQ by its record read, which only keeps the room small
for a cycle or two. Starts that reach the framer thus fill the ring with
exactly ``floor(512 / lanes)`` TLPs of one size, whatever ``mps`` is.

The framer holds the TL by ``mps`` a little ahead of this room (see its
section), so with Acks held back the block stalls with the ring close to
full. In ``make test`` at b61ce9a it stalled at 56 TLPs (504 lanes) of 9
lanes at MPS 256 in ``dll_replay_full`` and at 30 TLPs (510 lanes) of 17
lanes at MPS 512 in ``dll_c12_c13_ring_full``.

Timing
~~~~~~

The lanes to the mux are the FIFO heads, and the offer is formed from their
counts and the state, all registers. A start lane is also held back by
``hold_starts``, which is formed from the REPLAY_TIMER compare, the Nak
decode of all eight slots of ``dllp_i`` and the block input
``phy_recovery``, so these reach the offer, and through the mux the beat
register, through a few gates. The ring's RAM pins see only registers. The
write stage holds the taken lanes, and read enables come from the registered
queue count and read pointer. The paths that limit the clock are these:

.. list-table::
   :header-rows: 1

   * - Path
     - Depth
   * - ACKD_SEQ loop
     - 12-bit subtract, 12-bit compare, eight-input AND, eight-way select
   * - Take loop
     - FIFO read pointer, head select, offer, the mux's lane choice, take,
       FIFO pointers and the write stage
   * - Replay read
     - RAM output, skip check and sequence tag, replay queue write

To keep the take loop short, the takes are registered before NEWEST, the
started count and the records move, and the write stage loads every cycle,
so the take drives only valid bits. In ``make synth`` at b178fe8, which
times the whole block, the worst path from a register into the unit runs
from the new-lane FIFO's ``rd_bank_q`` to a replay queue count with
1,174.4 ps to spare, and the worst path ending in the unit starts at
``phy_recovery`` and has 948.9 ps. Laid out alone by ``make pnr`` at
2c0372b, the unit has 99,858 cells, 25,682 of them registers (the new-lane
FIFO, the lane fields and the records are flops), and the two
``fakeram7_256x256`` macros of the ring. It meets the clock after routing
with 139.3 ps to spare at the slow corner.

Assertions
~~~~~~~~~~

* Input and take slots are prefixes, and only offered slots are taken.
* The new-lane FIFO never overflows, and the banks of each lane FIFO stay
  balanced.
* Ring lanes in use never exceed 512, and unacknowledged TLPs never exceed
  512.
* The lanes claimed by the framer's starts never exceed 512, and the ring
  lanes in use are among them.
* No start lane is offered in Wait. A TLP open at the mux always has its
  next lanes offered.
* A new start lane taken carries the number after the last start taken.
* No read and write meet in a ring bank, a record is never read in the cycle
  it is written, and the replay queue never overflows.
* A read in flight is dropped only after a jump to the tail.
* ACKD_SEQ moves only inside the window, the window stays under 2,048, and
  progress equals a change of ACKD_SEQ.

Unit tests
~~~~~~~~~~

The testbench in ``dv/dll/unit/replay`` drives the unit with a framer model
(two lanes a cycle, no gap inside a TLP, starts only under ``start_ok_o`` and
when their lanes fit ``room_o`` less the starts of the cycle before, nothing
under ``lane_stop_o``, a pause of up to four cycles after a start lane, its
lanes on the framer inputs one cycle later and on the new lanes LcrcLatency
cycles after that), a mux model (random ready, a DLLP ahead of a start, prefix
takes) and a partner that sends up to eight Ack and Nak slots a cycle, in
order or deliberately out of range or behind, a quarter of them acknowledging
just the next TLP. A model written from the specification checks every lane
taken against the TLP as generated, the order of new TLPs, the start and end
of every replay, that no new TLP starts while a replay is owed, ``ackd_seq_o``
and the Data Link Protocol Error cycle by cycle, the REPLAY_TIMER lower bound,
and Recovery. It also requires that the TLPs started on the port and not
acknowledged never need more than 512 ring lanes, and it holds ``room_o``
between two bounds in every cycle: no more than 512 less the lanes of the
unacknowledged TLPs whose starts the unit has seen, and no less than 512 less
the lanes of every TLP started after those acknowledged 8 cycles earlier.
Directed tests cover the rollover count, REPLAY_NUM in slot order, a Nak at
ACKD_SEQ from link up, an idle link after the last Ack, a full ring of
17-lane, 2-lane and 1-lane TLPs (30, 256 and 512 of them), link reset and unit
reset in mid-traffic with an Ack and a Nak in the first cycle after them,
sequence numbers past 4,096, and TLP sizes for MPS 128, 256, 512, 1024 and
4096. Two tests send TLPs longer than ``mps``, as the TL may after MPS is
lowered, with few Acks and many Naks: one holds ``mps`` at 128 bytes under
TLPs of up to 262 DWs, and one lowers ``mps`` from 512 to 128 bytes and back
every 500 cycles under TLPs of up to 134 DWs. The unit does not read ``mps``,
so both check that the room follows each TLP's own length. All 27 tests of
``tests.txt`` pass in ``make test`` at b61ce9a. No make target measures the
coverage of the replay unit.

Relation to the pipeline model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL follows the replay pipeline model in its states (Idle, Wait, Run),
in starting a replay only after the last lane of the open new TLP is written,
in purges that never touch lanes already in the pipeline, in skipping
acknowledged TLPs only at their start, in the restart that keeps only the
rest of the TLP open on the port, in no replay (and no count) for a Nak that
leaves nothing unacknowledged, in REPLAY_NUM taken in slot order, and in
expiry acting as a Nak at ACKD_SEQ. It departs from the model in these
points, which the model should be checked against:

* The read pointer walks ring lanes from the tail to the write pointer taken
  at the start, and lane fields come from a side RAM. It reads no records
  during a replay. An acknowledged TLP is skipped when its start lane returns
  from the RAM, not before the read: its lanes are dropped as they return,
  and the pointer jumps to the tail when the tail is current.
* A restart takes effect when the mux has taken the last lane of the open
  TLP, not when that lane is read. Reads go on until then and the surplus is
  dropped.
* The start does not wait for the record read of the newest ACKD_SEQ. It
  starts from the last tail looked up and drops what was acknowledged since.
* The ring write is one cycle after the take, and the start waits for the
  write stage to empty.
* The replay queue is 8 lanes, and reads issue while the queue and the read
  in flight hold at most 6.

Transmit mux (hnt_dll_tx_mux)
-----------------------------

The transmit mux fills the PHY transmit beat lane by lane from three kinds
of source: TLP lanes offered by the replay unit, the Ack or Nak that the
receive check has due, and DLLP bodies held by the flow-control and link
control units. It forms every DLLP lane here, with its CRC16, and owns the
beat register that the PHY reads.

The beat register loads when it is empty or the PHY takes it
(``load = !valid || ready``). A held beat is not touched, so every handshake
back to the sources (``tlp_take_o``, ``ack_sent_o``, ``nak_sent_o``,
``fc_taken_o``, ``feat_taken_o``) is a pulse in the cycle of the load and
never while the beat is held.

Lane choice
~~~~~~~~~~~

Lane 0 is chosen first and lane 1 from what is left, by this order:

.. list-table::
   :header-rows: 1

   * - Rank
     - Candidate
     - Condition
   * - 1
     - Next TLP slot
     - A TLP is open on the port (``in_tlp_q``, or a start placed in lane 0
       of this beat). Nothing else may take the lane.
   * - 2, 3
     - Ack or Nak
     - ``nak_due_i`` or ``ack_due_i``. One DLLP, a Nak when both are due,
       and only ``nak_sent_o`` pulses then.
   * - 4
     - UpdateFC
     - ``fc_valid_i`` with ``fc_urgent_i``, or an UpdateFC that has waited 32
       ready cycles or would otherwise wait behind a start that ends past its
       bound
   * - 5
     - Data Link Feature
     - ``feat_valid_i``
   * - 6, 7
     - Next TLP slot
     - Offered. Replayed and new lanes never come in the same cycle, so one
       rank serves both.
   * - 8
     - UpdateFC
     - ``fc_valid_i``

Each DLLP source gives at most one DLLP a beat, so a beat holds at most two
DLLPs. TLP slots are taken as a prefix: slot 0 goes to the first lane given
to a TLP and slot 1 to the second. A start placed in lane 0 that is not also
an end forces slot 1 into lane 1, which the replay unit guarantees to offer.
A start may also land in lane 1 behind a DLLP, and the TLP then continues in
lane 0 of the next beat.

No TLP starts in the beat of a required (or moved-up) UpdateFC. The
flow-control unit offers the UpdateFCs of one update request one after the
other, the next in the cycle after the previous is taken, and a TLP started
beside the first would hold the next one back for a whole TLP. This costs
one lane per UpdateFC of that kind.

The age counter of a non-required UpdateFC counts ready cycles from its
request and saturates at 32. It clears only when ``fc_valid_i`` is low, so
the UpdateFCs of one update request that follow each other without an idle
cycle share one age. A TLP of MPS 4096 takes 65 beats, more than the whole
bound, so the age alone cannot keep it. A second counter holds the beats a
start may still take, 54 less the age, and an UpdateFC also moves up when an
offered start's ``len_dw / 16`` reaches it. The 54 leaves room for the two
beats that estimate may miss, lane alignment, an Ack or Nak, and the other
types of the same update. Once moved up it ranks with the required ones,
so it leaves at the first lane after the TLP in progress, behind at most one
Ack or Nak, inside the 64 ready cycles that the specification allows.

DLLP lanes
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - DW 0
     - DLLP bytes 0 to 3, byte 0 in bits 7:0
   * - DW 1 bits 15:0
     - CRC16 from ``hnt_dll_pkg::dllp_crc16``, byte 4 in bits 7:0
   * - DW 1 bits 31:16, DWs 2 to 7
     - zero
   * - ``phy_tx_dllp_o``
     - high for the lane, with sop and eop low

The Ack or Nak body is ``{seq[7:0], 4'b0, seq[11:8], 8'h00, type}`` from
``acknak_seq_i`` of the load cycle. A CRC16 is computed for each of the three
bodies in parallel, before the lane select.

TLP lanes pass through unchanged. ``phy_tx_seq_o`` and ``phy_tx_len_o`` carry
the lane's ``seq`` and ``len_dw`` in a start lane and zero elsewhere, and
``phy_tx_eop_dw_o`` is zero outside an end lane. All per-lane outputs are zero
while ``phy_tx_valid_o`` is low.

Link reset clears the beat valid, the open-TLP flag and the UpdateFC age at
the edge after ``link_reset_i`` is seen high. While it is high nothing is
taken or loaded.

Timing
~~~~~~

The unit has one register stage, the beat. The choice is a few gates over
two lanes, and the take handshake goes back to the replay unit in the same
cycle, so the loop from the replay unit's FIFO heads through the choice to
its FIFO pointers is the one to watch. In ``make synth`` at b178fe8, which
times the whole block, the worst path from a register into the mux runs
from the new-lane FIFO's ``rd_bank_q`` through the choice to the beat
register with 1,158.9 ps to spare. The worst path ending in the mux starts at
``phy_recovery`` and reaches the beat register through the replay unit's
offer with 906.6 ps. Laid out alone by ``make pnr`` at 2c0372b, the unit has
2,228 cells and meets the clock after routing with 294.3 ps to spare at the
slow corner. The latest path of that synthesis is the take handshake port to
port.

Assertions
~~~~~~~~~~

* Offered TLP slots and takes are prefixes, and only offered slots are
  taken.
* A TLP open on the port has its next lane offered, in the next beat and, for
  a start in lane 0, in lane 1 of the same beat, and that lane is not a
  start.
* A TLP keeps its source (replay or new) from start to end.
* A lane after a closed TLP that is taken alone starts a TLP.
* The beat holds while ready is low.
* Ack and Nak never pulse together, and a taken pulse only answers a valid
  source.
* A DLLP lane has no sop or eop.
* A moved-up UpdateFC leaves at the first load outside a TLP.

Unit tests
~~~~~~~~~~

The testbench in ``dv/dll/unit/tx_mux`` offers whole TLPs as the replay unit
does (replayed and new runs, noise in fields that are valid only with sop
or eop), Acks and Naks due with the receive check's clear after a sent
pulse, FC and Feature DLLPs under the hold-until-taken handshake, random PHY
ready and link resets. A reference choice written from the transmit
priority predicts every beat, and the testbench checks the beat, every
handshake pulse, the held beat under ready low, and the 64-cycle bound of an
ordinary UpdateFC. DLLP lanes are compared with a bit-serial CRC16 written
in the testbench.

The reference moves an ordinary UpdateFC up to the required rank by the
rule of the lane choice, with an age and a room of its own kept from the
inputs. The age counts ready cycles while ``fc_valid_i`` is high and
saturates at 32. It clears in every cycle with ``fc_valid_i`` low and at
link reset. The room is 54 less the age. The UpdateFC moves up at an age of
32, or when a start offered in either slot has a ``len_dw / 16`` equal to
the room or above it. Only that choice is accepted for the beat and the
handshakes.

A start whose ``len_dw / 16`` equals the room is the boundary case. Every
test prints how many were offered and how many of them changed the beat,
and ``+min_boundary=N`` fails a test in which fewer than N beats changed.
``tx_mux_fc_long_start_1`` offers TLPs of 400 to 480 DWs, requests ordinary
UpdateFCs in half of the cycles that have none, and keeps ready high in 95%
of cycles. An UpdateFC requested during one TLP then often has a room equal
to the next start's ``len_dw / 16``. The test needs at least one such beat,
and in ``make test`` at b61ce9a 87 of its 110 boundary starts changed the
beat.

The seven tests of ``tests.txt`` pass in ``make test`` at b61ce9a (two of
them with TLPs up to 1,030 DWs). No make target measures the coverage of the
DLL units.

Receive check (hnt_dll_rx_check)
--------------------------------

The unit takes the receive lanes from the LCRC unit, which arrive
``LcrcLatency`` (3) cycles after the PHY with the LCRC verdict on each end
lane. It decides every TLP at its end lane, keeps NEXT_RCV_SEQ,
NAK_SCHEDULED and the AckNak latency timer, and passes the TLP to the TL
cut-through with the LCRC DW removed and the drop decision on
``rx_discard``. It has two stages, a framing stage
(``hnt_dll_rx_check_frame``) and a decision stage, followed by one held beat
and the TL beat register. The types between the stages are in
``hnt_dll_rx_check_pkg``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle after the unit input
     - Work
   * - Framing
     - 0
     - TLP membership and liveness of each lane, credits from the header,
       sequence classes, TL framing and the zeroed LCRC DW, then a register
   * - Decision
     - 1
     - outcomes in lane order, receive state, Ack/Nak levels, credits and
       events, and the held beat or the TL register is loaded
   * - Held beat
     - 2
     - waits only while its lane 1 may still become a TL end

Framing and liveness
~~~~~~~~~~~~~~~~~~~~

A lane is part of a TLP when it starts one or continues a TLP that is still
open, and any other valid lane is idle. A register pair (``open_q``,
``open_live_q``) carries the open TLP across beats, including idle beats,
together with its sequence number and credits from the start lane.

A TLP is live, that is delivered to the TL and checked, when its start beat
reached the PHY port in DL_Up. ``dl_up_i`` is therefore delayed by
``LcrcLatency`` registers beside the LCRC pipeline, and the delay line is
cleared by ``link_reset_i``, so nothing that was in flight at link down
counts. Link down also makes the open TLP dead, and its remaining lanes are
dropped. A dead TLP leaves no trace: no TL lane, no state change, no event.

Decisions
~~~~~~~~~

A beat holds at most two end lanes. They are decided in lane order, the one
in lane 1 against the state that lane 0 leaves, as in the PCIe
specification, section 3.6.3.

.. list-table::
   :header-rows: 1

   * - Condition at the end lane (first match)
     - Outcome
     - State change
   * - ended bad by the PHY, or a start and end lane holding only the LCRC
       position
     - dropped
     - none
   * - LCRC wrong, or ``(NEXT_RCV_SEQ - seq) mod 4096`` in 2,049 to 4,095
     - dropped, Bad TLP
     - Nak due and NAK_SCHEDULED set, unless NAK_SCHEDULED was set
   * - ``seq`` equal to NEXT_RCV_SEQ
     - accepted
     - NEXT_RCV_SEQ + 1, NAK_SCHEDULED clear, credits to hnt_dll_fc
   * - ``(NEXT_RCV_SEQ - seq) mod 4096`` in 1 to 2,048
     - dropped, duplicate
     - Ack due at once

The modular compares are done in the framing stage. When a beat reaches the
decision stage, NEXT_RCV_SEQ may have moved by the acceptances of the beat
ahead of it (0 to 2), and lane 1 also sees lane 0's acceptance. The framing
stage therefore compares each lane's number with NEXT_RCV_SEQ + 0 to + 3 and
registers an in-order flag and a duplicate flag for each. The decision stage
selects the flags with the registered advance of the last cycle
(``advance_q``) and, for lane 1, with lane 0's outcome, so its path holds no
adder or comparator. The outcomes assume a valid beat, and the beat valid
selects their effect in the last gate.

NEXT_RCV_SEQ is kept with its neighbours in ``seq_span_q``, from
NEXT_RCV_SEQ - 1 (the number carried by Acks and Naks, ``acknak_seq_o``) to
NEXT_RCV_SEQ + 3 (the compare values of the framing stage). An advance by
one or two selects among these registers, and only the two new top values
come from an adder.

Delivery to the TL
~~~~~~~~~~~~~~~~~~

Lanes keep their position. In the end lane the LCRC DW and the DWs after it
are zeroed and ``rx_eop_dw`` is one less than on the PHY. When the LCRC DW is
alone in its lane (``eop_dw`` 0), that lane is empty at the TL and the TLP
ends at DW 7 of the lane before. If that lane is lane 0 of the same beat, the
end is marked there. If it is lane 1 of an earlier beat, possibly several idle
beats earlier, the end must be patched into that beat, which is why one beat
is held.

.. list-table::
   :header-rows: 1

   * - Cycle condition
     - Held beat
   * - A new beat is decided
     - leaves whole, with lane 1's end, end DW 7 and discard patched in when
       the new beat's lane 0 holds only the LCRC of its TLP, and the new beat
       is held
   * - No new beat, lane 1 of the held beat is not an open TLP lane
     - leaves whole
   * - No new beat, lane 1 is an open TLP lane and lane 0 ends a TLP
     - lane 0 leaves alone, lane 1 stays held (it becomes a beat with an
       empty lane 0 and a start in lane 1)
   * - No new beat, otherwise
     - stays

The held beat's end therefore never waits for the PHY. From the PHY's end
beat (the beat holding the LCRC) the TL's end beat follows by 5 cycles when
the TLP ends in an earlier beat and by 6 cycles otherwise, against the
limit of 8. In ``make test`` at b61ce9a the longest was 6 cycles, both in
``dll_fig_rx_latency`` and in the unit's own tests. Lanes map one to one, so
the unit passes every beat without a stall.

Link down
~~~~~~~~~

``link_reset_i`` and the fall of ``fc_link_up`` come from the same state
register in hnt_dll_ctl, so the unit learns of link down in the cycle the
closing beat must be on the TL port. The TL outputs are therefore the
registered beat muxed with the closing beat (``rx_eop`` 2'b01,
``rx_discard`` 2'b01, ``rx_eop_dw[0]`` zero, ``rx_sop`` zero), which is shown
in that cycle when ``tl_open_q`` says a TLP is open at the TL. The registered
beat of that cycle is dropped, so a TLP whose end beat was due then is closed
by the closing beat as well, as the specification's rule for an end beat
falling due in that cycle states. Every register of both stages is cleared at
the end of the cycle, and the data registers keep their content because only
the control bits define the closing beat.

Ack and Nak
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Set
     - Cleared
   * - ``nak_due_q``
     - a Bad TLP while NAK_SCHEDULED is clear
     - ``nak_sent_i``, or a TLP accepted before the Nak has left
   * - ``ack_due_q``
     - a duplicate, the timer reaching ``acknak_limit``, or a due Nak
       replaced
     - ``ack_sent_i`` or ``nak_sent_i``
   * - ``ack_pending_q``
     - a TLP accepted
     - ``ack_sent_i`` or ``nak_sent_i``, unless a TLP is accepted in the same
       cycle
   * - ``ack_timer_q``
     - counts while ``ack_pending_q`` is set, saturating at 16 bits
     - an Ack or Nak sent, or nothing pending

The Ack or Nak that the mux sends in a cycle carries that cycle's
``acknak_seq_o``, so it covers every TLP accepted before that cycle. A TLP
accepted in the same cycle stays pending and restarts the timer. The timer
compares with ``>=``, so a limit lowered below the running count expires it
in the next cycle. A Nak due and an Ack due may be high together, and the
mux sends the Nak, which covers both.

A Nak that is due but has not left when a TLP is accepted in order (for
example the partner's timer replay brought the missing TLP) is replaced by an
Ack due at once, as in the protocol model's receive rule. Sending the Nak
would also be correct, since it would carry the new NEXT_RCV_SEQ - 1, but it
would replay everything after that TLP for nothing. Therefore ``nak_due_o``
is only ever high while NAK_SCHEDULED is set. The replacement follows lane
order, so a Bad TLP in lane 0 and the accepted TLP in lane 1 of one beat
raise no Nak at all, only the Ack and the Bad TLP event.

Timing of the outputs, counted from the cycle an end lane is at the unit's
input (3 cycles after the PHY):

.. list-table::
   :header-rows: 1

   * - Output
     - Cycles after the input
   * - ``nak_due_o``, ``ack_due_o`` for a duplicate, ``acknak_seq_o``
     - 2
   * - ``rcvd_valid_o``, ``rcvd_o``, ``tlp_accepted_o``, ``err_bad_tlp_o``
     - 2
   * - ``ack_due_o`` by the timer
     - ``acknak_limit`` + 3
   * - TL end beat
     - 2 (end in an earlier beat) or 3

A Nak is thus due 5 cycles after the bad TLP's end beat at the PHY, which
leaves the mux 11 cycles of the 16 allowed. In ``make test`` at b61ce9a the
Nak left the PHY port at most 8 cycles after that end beat in
``dll_fig_nak_latency``, which does not count the rest of a transmit TLP in
progress. ``rcvd_o`` fills slot 0 first.

Timing
~~~~~~

The framing stage runs from the input lanes: the membership chain over two
lanes, the selection of each lane's sequence number, eight 12-bit
subtractions with their compares, and the keep mask of the 512-bit data. The
decision stage runs from registers only: flag selection by ``advance_q``, the
lane 0 outcome, the lane 1 outcome, then the register selects of
``seq_span_q`` and the enables of the held beat and the TL register.
``make pnr`` at 2c0372b synthesizes the unit alone, with 30% of the period
taken as input delay on every port (the lanes really come from the LCRC
unit's registers), and lays it out. Its synthesis has 5,921 cells, 1,759 of
them registers, and its latest path runs from ``link_reset_i`` through
liveness to the data keep mask. The routed unit meets the clock with
794.0 ps to spare at the slow corner.

Assertions
~~~~~~~~~~

* Both lanes carry the same beat valid, nothing is live during link reset,
  a lane ending in order is never also a duplicate, and a held-beat patch
  never comes from a start lane.
* TL framing as presented: no start inside an open TLP, no end outside one,
  ``rx_discard`` only with ``rx_eop``.
* Outside DL_Up only the closing beat is presented, and after link reset no
  TLP is open at the TL.
* A patch of the held lane 1 meets a held, open lane 1, and a held open lane
  is continued by the next beat's lane 0 (outside link reset).
* A held end leaves in the next cycle.
* Each end has at most one outcome, outcomes occur only at ends, at most one
  Nak is scheduled per beat, and the advance stays below 3.
* A Nak is due only while NAK_SCHEDULED is set.
* ``ack_sent_i`` and ``nak_sent_i`` only while due, never together.
* ``seq_span_q`` holds consecutive numbers, ``rcvd_valid_o[1]`` implies
  ``[0]``, and ``tlp_accepted_o`` equals ``rcvd_valid_o[0]``.

Unit test
~~~~~~~~~

``dv/dll/unit/rx_check`` drives random lane streams as the LCRC unit delivers
them: TLPs of 3 to 80 DWs and 1,028 DWs (about 30% short enough to end in one
lane, so two ends share a beat, and 20% whose LCRC takes a lane of its own),
idle lanes between TLPs, idle beats anywhere, LCRC failures through
``in_crc_ok_i``, PHY-bad ends at any length, duplicates (up to 2,048 back)
and numbers ahead (up to 2,047). Fields that are not valid (sequence
numbers off a start lane, bad flags off an end lane, data of idle beats) carry
random values. The testbench model, written from the decision table and the
Ack/Nak rules, predicts every Ack/Nak output, event and credit entry cycle by
cycle, and a TL-side checker rebuilds each TLP from the TL beats and compares
it DW by DW with what was sent, together with its start lane, its discard
flag and the latency bound. A sender model, like the mux, opens a DLLP slot at
random and takes the Nak due, else the Ack due, of the same cycle. Link resets
with TLPs in flight (the stream cut, or its tail ended bad) check the closing
beat and that nothing else is presented, and TLPs sent before DL_Up check that
they are dropped without effect. Core resets check quiet outputs during reset
and lanes in the first cycle after it. The eight tests vary density, error
rates, ``acknak_limit`` (0 to 200) and the sender's speed, and each fails
unless it saw two ends in a beat, an LCRC alone in lane 0, Naks, duplicates,
Naks replaced by Acks and closing beats. The test also runs in Verilator.

``make mutants`` plants three faults in the unit (d16 to d18, in the accept
mask of the beat valid, the held discard and the Bad TLP flag), and in its
run at b61ce9a ``rx_check_random_1`` killed all three.

Receive DLLPs (hnt_dll_rx_dllp)
-------------------------------

The unit checks and decodes up to eight DLLPs a cycle, one per slot of the
PHY's DLLP port, and registers the result. Every slot has its own copy of the
logic, so there is no chain across slots and the slot order is kept as the
PHY gave it. The decoded slots reach hnt_dll_ctl, hnt_dll_fc and
hnt_dll_replay exactly one cycle after the PHY presented them.

Each slot does three things in parallel:

* It checks the DLLP CRC16 of bytes 0 to 3 against bytes 4 and 5, with the
  matrix of the package's ``dllp_crc16`` (see Timing).
* It classifies the type byte.
* It extracts every field of ``hnt_dll_dllp_t`` from bytes 1 to 3, whatever
  the type, because the consumers read only the fields of the kind.

.. list-table::
   :header-rows: 1

   * - Type byte
     - Kind
   * - 00h
     - Ack
   * - 10h
     - Nak
   * - 02h
     - Data Link Feature
   * - 40h, 50h, 60h
     - InitFC1 P, NP, Cpl
   * - C0h, D0h, E0h
     - InitFC2 P, NP, Cpl
   * - 80h, 90h, A0h
     - UpdateFC P, NP, Cpl
   * - anything else
     - dropped without an event

FC DLLPs for another VC, the MR-IOV encodings (FC type 11b, or bit 3 set),
power management, vendor-specific, NOP and reserved types fall into the last
row. A valid slot with a wrong CRC is dropped whatever its type, and any such
slot in a cycle gives one ``err_bad_dllp_o`` pulse, registered beside the
slots.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Reset
     - Contents
   * - ``valid_q[7:0]``
     - yes
     - Slot taken: valid, good CRC and a known kind
   * - ``slot_q[7:0]``
     - no
     - Decoded fields, loaded with every valid slot and masked by ``valid_q``
   * - ``bad_q``
     - yes
     - At least one valid slot had a bad CRC

Timing
~~~~~~

The CRC16 is affine in the DLLP body, so each CRC bit is the parity of a
fixed set of body bits, inverted or not. The sets are taken at elaboration
from the package's bit-serial function (``crc_rows``), and each check bit
is one balanced parity tree over its body bits, the received CRC bit and the
constant. A slot's CRC is good when all sixteen parities are zero, which is
about seven gate levels in all. The field registers load on the PHY's valid
bit, so the CRC verdict only reaches the eight valid flops and the error
flop. ``make pnr`` at 2c0372b synthesizes the unit alone, with 30% of the
period taken as input delay on the PHY ports, and lays it out. Its synthesis
has 2,019 cells, 241 of them registers, and the routed unit meets the clock
with 993.9 ps to spare at the slow corner.

Assertions
~~~~~~~~~~

* A slot is presented only from a valid PHY slot with a good CRC, and only
  with one of the six kinds.
* An FC kind carries FC type P, NP or Cpl.
* A slot is never both taken and counted bad.
* ``err_bad_dllp_o`` follows a bad slot by one cycle and only then.

Unit test
~~~~~~~~~

``dv/dll/unit/rx_dllp`` drives random slots (phases of 10% to 100% density,
so all eight slots are often valid together) with type bytes from the table,
other VCs, MR-IOV, power management, vendor, NOP, reserved and random bytes,
and corrupts a bit of the body or of the CRC in up to 25% of them. The
expected CRC comes from a reflected bit-serial shift register in the
testbench, written apart from the package function, and the expected fields
from a decode of the DLLP table. Every slot's valid bit, kind and fields and
the error pulse are compared in every cycle. Core resets in mid-traffic check
that nothing is presented during reset and that slots are taken in the first
cycle after it. The test fails unless every kind was decoded and bad CRCs,
dropped good DLLPs, full cycles and resets all occurred.

Flow control (hnt_dll_fc)
-------------------------

The flow control unit keeps the partner's credit limits, gives the TL limits
that it can use with its own 8-bit and 12-bit counters, and forms the InitFC
and UpdateFC DLLPs that advertise our own credits. Its synthesis in
``make pnr`` at 2c0372b has 5,855 cells, 848 of them registers.

Partner limits
~~~~~~~~~~~~~~

Received FC DLLPs pass three registered stages. The per-slot modular checks
and the per-type choice among eight slots never share a cycle, and the TL
limit has a register of its own.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Per slot: scale the fields to credits, subtract the consumed count of
       the type, take the sign at the width of the scale, compare the scale
       fields with the InitFC ones. Register the value, the good flags and
       ``err_fc_protocol_o``.
   * - 2
     - Per type: the first good InitFC (FC_INIT1, type not yet recorded) or
       the last good UpdateFC (FC_INIT2 and DL_Active) is written to the
       limit registers.
   * - 3
     - Per field: the TL limit (below) is registered with its strobe.

Limits and consumed counts are kept at full width, 12 bits for headers and 16
for data. Scale code 0, 1 or 2 (x1, x4, x16) selects which bit of a 12-bit or
16-bit difference is the sign, so the checks work at 8, 10 or 12 bits and at
12, 14 or 16 bits without separate counters. Without scaled flow control the
code is 0 whatever the DLLP carries. A field that was zero at InitFC is
infinite, is given to the TL as zero and ignores later updates.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - InitFC in FC_INIT1, value at or above half the field range
     - Flow Control Protocol Error, DLLP ignored
   * - UpdateFC with ``(limit - consumed)`` at or above half the range
     - Flow Control Protocol Error, DLLP ignored (infinite fields are not
       checked)
   * - UpdateFC whose scale fields differ from the InitFC ones, with scaled
     - Flow Control Protocol Error, DLLP ignored
   * - Second InitFC of a recorded type, or one for a type whose InitFC is in
       stage 1
     - Ignored, not checked

Every bad InitFC of a type not yet recorded is checked, including one after a
good InitFC of the same type in the same cycle. We chose this because masking
it would need a prefix over the good flags of the slots after their compares.

TL limits
~~~~~~~~~

CREDITS_CONSUMED counts ``cons_valid_i`` from the transmit framing, two
entries a cycle at most. The TL gets ``consumed + min(limit - consumed, M)``
with M 127 for headers and 2,047 for data. We form it as either the partner
limit itself or ``consumed + M``, chosen by the sign and the bits above M of
``limit - consumed``, so the subtraction and the addition run side by side. A
negative headroom, which a partner that keeps the rules never causes, gives
the consumed count. ``fc_limit_valid_o`` pulses when the registered limit
changes in FC_INIT2 or DL_Active and once in the cycle FC_INIT2 is entered.
The latency is 3 cycles from ``dllp_i`` and 2 from ``cons_valid_i``.
``fc_limit_o`` reads zero from ``rst_n`` and from the second cycle of link
reset until the first strobe of the next link.

Own credits
~~~~~~~~~~~

``fc_update_ack_o`` answers ``fc_update_req_i`` in the next cycle, at any
time outside ``rst_n``. We read ``fc_alloc_i`` in the request cycle and again
in the acknowledge cycle, and every FC DLLP carries ``fc_alloc_i`` as it is in
the cycle it is formed. Reading it a cycle early lets a required UpdateFC be
valid at the mux in the acknowledge cycle, ahead of a TLP the mux chooses
then. A DLLP is never older than the values the TL saw taken, and a change in
the acknowledge cycle is sent again.

InitFC sets of three are requested on entry to FC_INIT1 and FC_INIT2 and every
``initfc_limit`` cycles. In DL_Active a type is pending when a read value
differs from the last one formed, or when its FC update timer (one per type
with a finite field) has expired. Values read in FC_INIT2 after the last
InitFC2 are therefore sent by an UpdateFC just after DL_Active is entered.

An update of a type is required while credits freed for it have not yet
been taken by the mux and the partner has no header credit left or fewer
data credits than ``mps / 16``, counted from the values last taken by the mux
less CREDITS_RECEIVED. We judge this every cycle, not only at the
acknowledge, so a partner that runs short after the request (a TLP received
in between) is also served at once. Required types are formed first. Other
pending types go in rounds in the order P, NP, Cpl, and a type does not go
twice in a round, so steady updates of one type cannot hold back another.

.. list-table::
   :header-rows: 1

   * - Output register
     - Behaviour
   * - Free, or taken in this cycle
     - Loaded with the next DLLP, valid in the next cycle
   * - Holds an urgent DLLP (InitFC, required UpdateFC)
     - Held unchanged until ``fc_dllp_taken_i``
   * - Holds an ordinary UpdateFC and another type becomes required
     - Replaced in place by the required UpdateFC, which is urgent. The
       replaced type is owed again.
   * - Holds an ordinary UpdateFC and its own type becomes required
     - Turns urgent in place

The replacement departs from a plain hold-until-taken handshake. The mux forms
the DLLP CRC in the cycle it takes the body, so a body that changes while
urgent is low is safe there. In the unit testbench, whose mux takes urgent
DLLPs within a cycle, every required update was formed within 8 cycles of the
request or acknowledge that first read it as required, and in the cycle
after it whenever the register was free or held an ordinary UpdateFC. A
partner short of credit heard of freed credits within 12 cycles.

Timing
~~~~~~

The longest path is stage 1: a 3-to-1 scale mux, a 16-bit subtraction and a
sign select, then the OR of eight error flags. The value path is steered by
the DLLP kind alone, so the recorded flags of stage 2 stay off it.
``make pnr`` at 2c0372b synthesizes the unit alone, with 30% of the period
taken at every input, and lays it out. The latest path of that synthesis
runs from ``dllp_i`` to the error flop, and the routed unit meets the clock
with 467.6 ps to spare at the slow corner. In the block the DLLP slots come
from flops of the receive DLLP unit. ``fc_update_req_i`` and
``fc_dllp_taken_i`` reach only the choice of the next DLLP and the enables
of the output stage.

Assertions
~~~~~~~~~~

* the FC DLLP valid until taken, an urgent one unchanged until taken, a
  replaced body always urgent, taken only when valid
* ``fc_update_ack_o`` only after a request, never twice in a row
* ``fc_limit_valid_o`` only in DL_Up, and with the first cycle of FC_INIT2
* ``fi1_done_o`` only with all three types recorded
* consumed and received entries of a legal type
* the TL never given more than 127 header or 2,047 data credits beyond the
  consumed count, for every finite field

Tests
~~~~~

``dv/dll/unit/fc`` surrounds the unit with a partner model (its own buffers,
scales 1, 4 and 16 or unscaled, infinite fields, updates from the credits it
has freed, and DLLPs that break the rules), a TL model that sends only within
the strobed limits, and a mux model that takes urgent DLLPs at once and others
after up to 20 cycles. A reference computes the TL limits from the partner
limits by the formula of the interface specification, and the testbench
compares ``fc_limit`` in every DL_Up cycle and ``fc_limit_valid`` against
changes. It also checks protocol error pulses, InitFC recording and
``fi1_done``, InitFC contents and repetition, UpdateFC contents and urgency,
the bound on required updates above, a partner short of credit served within
12 cycles, the update timer bounds, and resets of the unit in mid-traffic
with an update request in the first cycle after them. Runs are long enough
for the consumed counts to wrap at 12 and 16 bits.

``dll_fc_reset_direct_1`` also resets the unit with ``link_reset_i`` low and
the state input held in FC_INIT1, FC_INIT2 or DL_Active, which cannot happen
inside the block, where ``link_reset_i`` is high from ``rst_n`` on. The
reference then expects the state of a link that has just started, with no
type recorded. After a reset in FC_INIT1 the partner goes on sending InitFC1
DLLPs, and the test fails unless at least one such reset is followed by a
recorded InitFC. After a reset in FC_INIT2 or DL_Active the link goes down
within 40 cycles, because the control unit never returns from DL_Up to
FC_INIT1. In every state ``fi1_done`` must stay low while a type is not
recorded.

Data link control (hnt_dll_ctl)
-------------------------------

The control unit holds the link state, runs the Data Link Feature exchange and
owns the configuration handshake. It is small (676 cells, 125 of them
registers, in its synthesis in ``make pnr`` at 2c0372b), and every output to
the other units leaves a flop.

Link states
~~~~~~~~~~~

One state register moves through DL_Inactive, DL_Feature, FC_INIT1, FC_INIT2
and DL_Active. The next state is formed from the received DLLP slots of the
cycle, ``fi1_done_i`` from the flow control unit and ``tlp_accepted_i`` from
the receive check, and ``phy_link_up_i`` low overrides it to DL_Inactive. The
state and three flags decoded from the next state are registered together, so
``link_reset_o``, ``dl_up_o`` and ``dl_active_o`` always agree with
``state_o``.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Condition in the cycle
   * - DL_Inactive
     - DL_Feature or FC_INIT1
     - link up and a configuration acknowledged since ``rst_n``, chosen by
       ``feature_en``
   * - DL_Feature
     - FC_INIT1
     - Feature Ack received and sent, or an InitFC1 in any slot
   * - FC_INIT1
     - FC_INIT2
     - ``fi1_done_i``
   * - FC_INIT2
     - DL_Active
     - InitFC2 or UpdateFC in any slot, or ``tlp_accepted_i``
   * - any
     - DL_Inactive
     - ``phy_link_up_i`` low

The flow control unit registers its first ``fc_limit_valid`` strobe off the
same condition (FC_INIT1 and ``fi1_done``), so the strobe and ``dl_up`` rise in
one cycle. Link down in that cycle wins in this unit, and the flow control
unit masks its strobe with ``link_reset_o``.

Feature exchange
~~~~~~~~~~~~~~~~

``feature_en`` and ``scaled_fc_en`` are copied from the acknowledged
configuration when the link leaves DL_Inactive and hold for the life of the
link. In DL_Feature the unit records the partner's Feature Support bits from
the last Feature DLLP of each cycle. A Feature DLLP counts only if no InitFC1
precedes it in slot order, because that InitFC1 has already ended the
exchange. This takes an 8-slot prefix of the InitFC1 flags, which is a few
gates after the kind decode.

We send our Feature DLLP through a one-entry hold register with a request
flag. A request is made on entry to DL_Feature, every ``initfc_limit`` cycles
and when our Feature Ack bit changes (the first Feature DLLP received). A
request that arrives while a DLLP is held waits until the mux takes it, so the
changed Feature Ack always goes out in a DLLP of its own. No DLLP is loaded in
the cycle the exchange ends. ``scaled_fc_o`` is set on the exit to FC_INIT1
when we advertise Scaled Flow Control and the partner's bit 0 is set, and is
cleared in DL_Inactive.

Configuration and status
~~~~~~~~~~~~~~~~~~~~~~~~

A request is acknowledged in the cycle after it is seen, and ``cfg_o`` changes
with the acknowledge. Until the first acknowledge ``cfg_o`` is zero and the
link stays in DL_Inactive. ``status_o`` is driven from the state, scaled flow
control and remote feature registers.

Timing
~~~~~~

The longest path runs from the DLLP slots through the kind decode, the
InitFC1 prefix and the next-state logic to the repetition timer.
``make pnr`` at 2c0372b synthesizes the unit alone, with 30% of the period
taken at every input, and lays it out. The routed unit meets the clock with
873.6 ps to spare at the slow corner.

Assertions
~~~~~~~~~~

* one-cycle ``cfg_ack_o`` that answers a request, and the request protocol
  (held with ``cfg`` stable until acknowledged, low after it) as assumptions
* DL_Inactive in the cycle after link down, legal state steps only, outputs
  consistent with the state, no link without a configuration
* DL_Feature only with ``feature_en``, scaled flow control only when both
  sides advertise it and never in DL_Inactive
* the Feature DLLP held unchanged until taken, taken only when valid, and
  formed only in DL_Feature

Tests
~~~~~

``dv/dll/unit/ctl`` drives the unit from a partner and PHY model and checks
every output in every cycle against a reference of the state machine written
from the interface specification. The runs cover both exits from DL_Feature,
a partner that does not take part, a first Feature DLLP sharing a cycle with
the first InitFC1 in either order, link down in every state, ``rst_n`` in
mid-traffic with a configuration request in the first cycle after it, and
configuration changes at random times. Repetition of the Feature DLLP is
checked against ``initfc_limit``.
