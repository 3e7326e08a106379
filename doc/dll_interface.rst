Huntite-DLL interface specification
===================================

Huntite-DLL is the data link layer of a PCIe Gen5 x4 endpoint with one
function on VC0. It sits between the logical sub-block of the physical layer
(the PHY) and a transaction layer (the TL). Its TL ports are the DLL ports of
Huntite-TL with the directions reversed and the same names, so the two tops
connect port to port. Every port is synchronous to ``clk``, the core clock
(425 MHz), and every type named here other than the type parameter ``cfg_t``
is defined in ``hnt_dll_pkg``.

This note states what is seen at the ports, fully enough to verify the block
from. Data link layer rules follow the PCI Express Base Specification,
chapter 3 (Data Link Layer Specification), which we call "the PCIe
specification" below. Where this note and the PCIe specification differ, this
note decides, and the differences are listed under `Departures`_.

Conventions
-----------

* A beat is 512 bits, 16 DWs. DW ``n`` of a beat is ``data[32*n+31:32*n]``.
  Within a DW, byte 0 is bits 7:0. Byte ``k`` of a packet is the byte that is
  ``k``-th on the wire.
* A lane is 8 DWs. Lane 0 holds DWs 0 to 7 and lane 1 holds DWs 8 to 15.
* A packet starts only at DW 0 of a lane, and a lane holds part of at most
  one packet. A TLP that ends in lane 0 may be followed by a start in lane 1 of
  the same beat.
* ``eop_dw`` is the last DW of the packet inside its end lane.
* Sequence numbers are 12 bits and compare modulo 4,096. "After ``s``" means
  ``(x - s) mod 4096`` in 1 to 2,047.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk``
     - in
     - Core clock.
   * - ``rst_n``
     - in
     - Asynchronous reset, active low. Released through a two-stage
       synchronizer inside.

TL receive
~~~~~~~~~~

The TLPs received from the link partner, on Huntite-TL's DLL receive port.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``rx_valid``
     - out
     - Beat valid. There is no ready.
   * - ``rx_data[511:0]``
     - out
     - Beat data.
   * - ``rx_sop[1:0]``, ``rx_eop[1:0]``
     - out
     - A TLP starts at DW 0 (bit 0) or DW 8 (bit 1), or ends in lane 0 or 1.
   * - ``rx_eop_dw[1:0][2:0]``
     - out
     - Last DW of the ending TLP in its lane, valid with ``rx_eop``.
   * - ``rx_discard[1:0]``
     - out
     - Nullify, valid with ``rx_eop`` of the same lane. The TLP ending there
       must leave no trace in the TL.

The TL sees each TLP without its LCRC. Lanes map one to one from the PHY
receive port, so a TLP starts in the same lane as on the PHY and ends in the
same lane or in the lane before (the one holding its last DW before the
LCRC). A lane that held only the LCRC is empty at the TL. Beats may have idle
cycles anywhere, also inside a TLP.

TL transmit
~~~~~~~~~~~

The TLPs to send, from Huntite-TL's DLL transmit port.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``tx_valid``
     - in
     - Beat valid.
   * - ``tx_data[511:0]``
     - in
     - Beat data.
   * - ``tx_sop[1:0]``, ``tx_eop[1:0]``, ``tx_eop_dw[1:0][2:0]``
     - in
     - As on the receive side.
   * - ``tx_wait``
     - out
     - Wait. A beat transfers in a cycle with ``tx_valid`` high and ``tx_wait``
       low. Otherwise the TL holds it unchanged.

The TL sends each TLP as consecutive beats with no idle beat inside it, and a
beat may carry two starts as on the receive side. Every TLP has a 3-DW or 4-DW
header in its start beat, and its length in DWs is given by its header (Fmt,
Length and TD). The block does not check the TL's TLPs beyond their framing.

Credit path
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``fc_link_up``
     - out
     - DL_Up. Low while the link is down and during ``rst_n``.
   * - ``fc_limit`` (``hnt_dll_fc_cnt_t``)
     - out
     - Credit limits for the TL per type, modulo counters in the TL's units.
       Zero in a field means infinite.
   * - ``fc_limit_valid``
     - out
     - One-cycle strobe: ``fc_limit`` holds new values.
   * - ``fc_alloc`` (``hnt_dll_fc_cnt_t``)
     - in
     - The TL's CREDITS_ALLOCATED counters. Zero in a field at InitFC means
       infinite.
   * - ``fc_update_req``
     - in
     - ``fc_alloc`` has changed since the last acknowledge.
   * - ``fc_update_ack``
     - out
     - One-cycle pulse. The block has taken ``fc_alloc`` in this cycle.

``hnt_dll_fc_cnt_t`` holds ``ph``, ``pd``, ``nph``, ``npd``, ``cplh`` and
``cpld`` in this order from the most significant end, 8 bits for each header
field and 12 bits for each data field (60 bits in all). This is the layout of
Huntite-TL's ``hnt_fc_cnt_t``.

PHY transmit
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``phy_tx_valid``
     - out
     - Beat valid.
   * - ``phy_tx_data[511:0]``
     - out
     - Beat data.
   * - ``phy_tx_sop[1:0]``, ``phy_tx_eop[1:0]``, ``phy_tx_eop_dw[1:0][2:0]``
     - out
     - TLP framing, as at the TL. A TLP here includes its LCRC DW.
   * - ``phy_tx_dllp[1:0]``
     - out
     - The lane holds one DLLP (``sop`` and ``eop`` of the lane are low).
   * - ``phy_tx_seq[1:0][11:0]``
     - out
     - Sequence number of the TLP starting in the lane, for the STP token.
   * - ``phy_tx_len[1:0][10:0]``
     - out
     - Length in DWs of the TLP starting in the lane, from its first header DW
       to its LCRC, for the STP token.
   * - ``phy_tx_ready``
     - in
     - A beat transfers in a cycle with ``phy_tx_valid`` and ``phy_tx_ready``
       high. Otherwise the block holds it unchanged.

The block sends each TLP with no idle beat inside it (``phy_tx_valid`` stays
high from the start beat to the end beat). A DLLP sits in DWs 0 and 1 of its
lane: DW 0 holds DLLP bytes 0 to 3 and bits 15:0 of DW 1 hold the CRC, byte 4
in bits 7:0. The other DWs of a DLLP lane are zero. A DLLP lane is never
inside a TLP, so a beat may hold a TLP end in lane 0 and a DLLP in lane 1, or
a DLLP in lane 0 and a TLP start in lane 1, or two DLLPs.

PHY receive
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``phy_rx_valid``
     - in
     - Beat valid. There is no ready.
   * - ``phy_rx_data[511:0]``
     - in
     - Beat data.
   * - ``phy_rx_sop[1:0]``, ``phy_rx_eop[1:0]``, ``phy_rx_eop_dw[1:0][2:0]``
     - in
     - TLP framing. A TLP here includes its LCRC DW.
   * - ``phy_rx_seq[1:0][11:0]``
     - in
     - Sequence number from the STP token, valid with ``phy_rx_sop``.
   * - ``phy_rx_bad[1:0]``
     - in
     - Valid with ``phy_rx_eop``. The TLP ended with EDB or a framing error.
   * - ``phy_dllp_valid[7:0]``
     - in
     - DLLP slot valid. Slots are in wire order, slot 0 first, and any subset
       may be valid.
   * - ``phy_dllp_data[7:0][31:0]``
     - in
     - DLLP bytes 0 to 3, byte 0 in bits 7:0.
   * - ``phy_dllp_crc[7:0][15:0]``
     - in
     - DLLP bytes 4 and 5 (the CRC), byte 4 in bits 7:0.

Received TLPs follow the rules of the TL transmit port, except that idle
beats may fall inside a TLP. A TLP is at least 4 DWs with its LCRC. The PHY
may end a TLP bad (``phy_rx_bad``) at any length.

Link control
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``phy_link_up``
     - in
     - The PHY's link is up (LTSSM in L0 or Recovery).
   * - ``phy_recovery``
     - in
     - The LTSSM is in Recovery.
   * - ``retrain_req``
     - out
     - One-cycle pulse asking the PHY to retrain the link.
   * - ``dl_up``
     - out
     - DL_Up, equal to ``fc_link_up``.
   * - ``dl_active``
     - out
     - DL_Active.

Configuration and status
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``cfg_req``
     - in
     - A new configuration is requested. Held high with ``cfg`` unchanged
       until ``cfg_ack``.
   * - ``cfg`` (``cfg_t``)
     - in
     - The complete configuration.
   * - ``cfg_ack``
     - out
     - One-cycle pulse, 1 to 4 cycles after ``cfg_req`` rises. ``cfg`` is in
       force. ``cfg_req`` must be low in the next cycle.
   * - ``err_event[5:0]``
     - out
     - One-cycle pulse per error type, see `Errors`_. Several errors of one
       type in one cycle give one pulse.
   * - ``status`` (``hnt_dll_status_t``)
     - out
     - Link state, Scaled Flow Control in use, and the partner's Data Link
       Feature bits with their valid flag.

The type of ``cfg`` is ``cfg_t``, the one parameter of ``hnt_dll_top``, by
default ``hnt_dll_cfg_t``. Inside, the port is assigned to an
``hnt_dll_cfg_t`` by bit position, so a replacement must be a packed type of
69 bits with the fields below in the same order and widths.

Fields of ``hnt_dll_cfg_t``, from the most significant end:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
     - Taken into use
   * - ``feature_en``
     - Take part in the Data Link Feature exchange.
     - When the link next leaves DL_Inactive
   * - ``scaled_fc_en``
     - Advertise Scaled Flow Control (Local Feature Supported bit 0).
     - When the link next leaves DL_Inactive
   * - ``mps[2:0]``
     - Max_Payload_Size of the function (Device Control encoding, 128 to
       4,096 bytes, with 6 and 7 acting as 4,096). It sizes the room at which
       ``tx_wait`` holds the TL between TLPs, and the required UpdateFC rule.
       It does not limit the length of a TL TLP.
     - At ``cfg_ack``
   * - ``acknak_limit[15:0]``
     - AckNak latency timer limit, in cycles, 0 or more.
     - At ``cfg_ack``
   * - ``replay_limit[15:0]``
     - REPLAY_TIMER limit, in cycles, at least 64.
     - At ``cfg_ack``
   * - ``fc_update_limit[15:0]``
     - UpdateFC timer limit per type, in cycles, at least 64.
     - At ``cfg_ack``
   * - ``initfc_limit[15:0]``
     - Repetition interval of the InitFC1, InitFC2 and Data Link Feature
       DLLPs, in cycles, at least 16.
     - At ``cfg_ack``

A limit that a timer has already passed when a smaller one is taken into use
expires the timer in the next cycle.

Fields of ``hnt_dll_status_t``, from the most significant end:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``state[2:0]``
     - Link state (``hnt_dll_state_e``): 0 DL_Inactive, 1 DL_Feature, 2
       DL_Init in FC_INIT1, 3 DL_Init in FC_INIT2, 4 DL_Active.
   * - ``scaled_fc``
     - Scaled Flow Control is active on this link. It is decided when the
       link leaves DL_Feature for FC_INIT1, and cleared in DL_Inactive.
   * - ``remote_feature_valid``
     - A Data Link Feature DLLP has been received in DL_Feature on this link.
       Cleared in DL_Inactive.
   * - ``remote_features[22:0]``
     - The partner's Feature Support bits from the last Feature DLLP received
       in DL_Feature, zero while ``remote_feature_valid`` is low.

Packets on the PHY ports
------------------------

TLPs and the LCRC
~~~~~~~~~~~~~~~~~

A TLP on a PHY port is the TL's TLP followed by one LCRC DW. The sequence
number travels beside it (``phy_tx_seq``, ``phy_rx_seq``) because the PHY
carries it in the STP token. The LCRC is the CRC-32 of the PCIe
specification, section 3.6.2.1 (LCRC, Sequence Number, and Retry
Management): polynomial 04C11DB7h, seed FFFFFFFFh, over the two bytes
``{4'b0000, seq[11:8]}`` and ``seq[7:0]`` followed by every byte of the TLP,
bit 0 of each byte first, the remainder complemented and bit-reversed. The
LCRC DW holds LCRC byte 0 in bits 7:0. This is the value of the common
reflected CRC-32 (as in Ethernet and zlib) of the same bytes, in little-endian
byte order.

DLLPs and their CRC
~~~~~~~~~~~~~~~~~~~

DLLP bytes 0 to 3 follow the PCIe specification, section 3.5 (Data Link Layer
Packets). The CRC is the 16-bit CRC of section 3.5.2: polynomial 100Bh, seed
FFFFh, over bytes 0 to 3, bit 0 of each byte first, complemented and
bit-reversed, with byte 4 in bits 7:0 (``dllp_crc16`` in ``hnt_dll_pkg``).

.. list-table::
   :header-rows: 1

   * - DLLP
     - Byte 0
     - Bytes 1 to 3
   * - Ack, Nak
     - 00h, 10h
     - Byte 2 bits 3:0 sequence bits 11:8, byte 3 bits 7:0
   * - InitFC1 P, NP, Cpl
     - 40h, 50h, 60h (VC0)
     - Byte 1: HdrScale in bits 7:6, HdrFC bits 7:2 in bits 5:0. Byte 2:
       HdrFC bits 1:0 in bits 7:6, DataScale in bits 5:4, DataFC bits 11:8 in
       bits 3:0. Byte 3: DataFC bits 7:0.
   * - InitFC2 P, NP, Cpl
     - C0h, D0h, E0h
     - As InitFC1
   * - UpdateFC P, NP, Cpl
     - 80h, 90h, A0h
     - As InitFC1
   * - Data Link Feature
     - 02h
     - Byte 1 bit 7 Feature Ack, Feature Support bits 22:16 in byte 1 bits
       6:0, bits 15:8 in byte 2, bits 7:0 in byte 3.

The block sends only these, with reserved bits zero, and only for VC0.

Link states
-----------

The data link control state machine follows the PCIe specification, section
3.2 (Data Link Control and Management State Machine).

.. list-table::
   :header-rows: 1

   * - State
     - Entered
     - Sends
     - Leaves
   * - DL_Inactive
     - After ``rst_n``, and in the cycle after ``phy_link_up`` is seen low
     - Nothing
     - When ``phy_link_up`` is high and a configuration has been
       acknowledged since ``rst_n``: to DL_Feature if ``feature_en``, else to
       DL_Init
   * - DL_Feature
     - From DL_Inactive
     - Data Link Feature DLLPs
     - To DL_Init (FC_INIT1) when a Feature DLLP with Feature Ack set has been
       received and one with Feature Ack set has been formed (it reaches the
       PHY port up to 4 cycles later), or when any InitFC1 DLLP is received
   * - DL_Init, FC_INIT1
     - From DL_Inactive or DL_Feature
     - InitFC1 P, NP, Cpl
     - To FC_INIT2 once InitFC1 or InitFC2 values have been recorded for all
       three types
   * - DL_Init, FC_INIT2
     - From FC_INIT1
     - InitFC2 P, NP, Cpl, up to two InitFC1 DLLPs formed in FC_INIT1, and
       an Ack or Nak that falls due
     - To DL_Active on an InitFC2 or UpdateFC DLLP, or on a TLP accepted
   * - DL_Active
     - From FC_INIT2
     - TLPs and every DLLP
     - To DL_Inactive on link down

DL_Up is FC_INIT2 and DL_Active. ``fc_link_up`` and ``dl_up`` rise in the
cycle the state becomes FC_INIT2, with the first ``fc_limit_valid`` strobe,
which carries the partner's InitFC values. ``fc_link_up`` falls in the cycle
the state becomes DL_Inactive.

In DL_Feature the block advertises ``{22'b0, scaled_fc_en}`` and sets Feature
Ack once it has received a Feature DLLP. It records the partner's Feature
Support bits from each Feature DLLP received there. Scaled Flow Control is
active for the life of the link when both sides advertise it. Without
``feature_en``, or when the partner's InitFC1 ends the exchange before a
Feature DLLP arrived, it is not active.

The set of three InitFC DLLPs is sent at once on entry to FC_INIT1 and
FC_INIT2, and again every ``initfc_limit`` cycles while the state lasts. At
once means within 8 cycles in which ``phy_tx_ready`` is high. A Feature DLLP is
sent on entry to DL_Feature and every ``initfc_limit`` cycles, and once more at
once when the Feature Ack it carries changes. In FC_INIT1 the first InitFC1 or
InitFC2 of each type sets that type's partner limits. DLLPs that a state does
not use are dropped with no error: Ack and Nak outside DL_Active, InitFC
outside DL_Feature and DL_Init, Feature DLLPs outside DL_Feature, UpdateFC
before FC_INIT2.

Transmit
--------

Sequence numbers and tx_wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each TLP taken from the TL in DL_Active gets NEXT_TRANSMIT_SEQ, which starts
at 0 at every entry to DL_Inactive and counts modulo 4,096. The TLP goes to
the PHY with its LCRC, in the order taken, and a copy stays in the replay
buffer until an Ack or Nak covers it.

``tx_wait`` is formed from registers only. A TLP is open at the TL from its
start beat's transfer until its end beat's transfer.

* While ``rst_n`` is asserted, ``tx_wait`` is high.
* Outside DL_Up, ``tx_wait`` is low, and every beat the TL presents is taken
  and dropped. A TLP whose start was dropped outside DL_Up is dropped whole,
  and in FC_INIT2 ``tx_wait`` may hold its rest.
* While a TLP is open in DL_Up, ``tx_wait`` may be high only for room in the
  block's own lane buffer, which drains to the PHY whenever ``phy_tx_ready``
  is high, unless the TLP's start was held inside or dropped. A beat that ends
  the open TLP is taken whole, and a TLP that starts in the same beat is held
  inside until its start is allowed. A start held inside holds the rest of its
  TLP with it, so ``tx_wait`` may stay high inside that TLP until the start is
  allowed.
* Between TLPs in DL_Up, ``tx_wait`` is also high in FC_INIT2, while a
  replay is pending or running, while the replay buffer lacks room for a TLP
  of ``mps`` payload with header and LCRC beside what is already on its way,
  while ``(NEXT_TRANSMIT_SEQ - (ACKD_SEQ + 1)) mod 4096`` is 2,048 or more,
  and while a start is held inside. A start is held inside until the replay
  buffer has room for the TLP's own lanes, from the Length of its header,
  beside what is already on its way, so a TLP longer than ``mps`` is taken
  and sent whole. Because every TLP takes at least one of
  the replay buffer's 512 lanes, the buffer limits the unacknowledged TLPs to
  fewer than 512 before the 2,048 rule can apply. The rule is kept as the
  PCIe specification states it.

A beat presented under ``tx_wait`` is neither taken nor dropped. No beat is
taken twice. A TLP taken in DL_Up is sent whole, unless the link goes down.

The replay buffer holds 512 lanes of 8 DWs. Each TLP takes
``ceil(L / 8)`` lanes, with ``L`` its length with the LCRC, so the buffer
holds about 14 KB of 4 KB-write TLPs at MPS 256 (9 lanes each, 56 TLPs). A
16-byte write below 4 GB takes one lane when it starts on a DW boundary (8 DWs
with its 3-DW header and LCRC) and two lanes otherwise (9 DWs), so at most 512
or 256 of them fit.

Ack and Nak
~~~~~~~~~~~

ACKD_SEQ starts at 4,095 at every entry to DL_Inactive. An Ack or Nak carries
a sequence number ``s``, checked against the state left by the DLLPs before
it in wire order (slots of one cycle in slot order):

* ``s`` equal to ACKD_SEQ or to the number of an unacknowledged TLP is valid.
  The TLPs up to ``s`` are acknowledged and ACKD_SEQ becomes ``s``. If that
  acknowledged at least one TLP, it is progress: REPLAY_NUM clears and
  REPLAY_TIMER restarts (or is reset and held if no TLP is left).
* A valid Nak also starts a replay of every TLP still unacknowledged. A Nak
  at ACKD_SEQ acknowledges nothing and replays everything. A Nak that leaves
  no TLP unacknowledged starts no replay and does not count in REPLAY_NUM.
* Any other ``s`` is a Data Link Protocol Error. The DLLP is otherwise
  ignored.

Several Naks, or Naks and Acks, of one cycle or of a few cycles may lead to a
single replay. The replay then starts after the last of them has been
applied.

Replay
~~~~~~

A replay starts on a valid Nak or on REPLAY_TIMER expiry. It increments
REPLAY_NUM (2 bits) after any clear by the same Nak, so REPLAY_NUM is 1 after
a Nak that made progress. Of several Acks and Naks in one cycle, an Ack with
progress after a Nak leaves REPLAY_NUM at 0 with the replay going ahead. When
REPLAY_NUM rolls over from 3 to 0, the block pulses ``retrain_req`` and
REPLAY_NUM Rollover, keeps its state (this is not a link down) and performs
the replay once the PHY takes beats again.

The replay waits for a TLP in progress on the PHY transmit port to end, then
sends every TLP unacknowledged at that point, oldest first, each with its
sequence number, length and LCRC as first sent, at up to two lanes a cycle.
New TLPs follow once it is done, never in the same beat as a replayed TLP. A
TLP acknowledged while the replay runs is skipped if it has not yet started
reading, and may still be sent otherwise (also one acknowledged in the cycle
the replay starts). A Nak or a timer expiry that arrives during a replay ends
that replay after the TLP in progress and starts a new one from the ACKD_SEQ
of that time. No TLP is ever sent in part.

REPLAY_TIMER counts cycles while at least one sent TLP is unacknowledged and
``phy_recovery`` is low. It holds its value in Recovery. It restarts from 0
on progress and when a replay starts, and is reset and held when the replay
buffer empties. When it reaches ``replay_limit``, the block pulses Replay
Timer Timeout and starts a replay.

Transmit priority
~~~~~~~~~~~~~~~~~

Each lane of the PHY transmit port is chosen in this order:

#. the rest of a TLP already started
#. a Nak that is due
#. an Ack that is due
#. a required UpdateFC, an InitFC1, InitFC2 or Data Link Feature DLLP
#. a replayed TLP
#. a new TLP
#. any other UpdateFC

An UpdateFC that is not required is sent within 64 cycles in which
``phy_tx_ready`` is high, counted from its request and after the end of a TLP
in progress. A due Ack or Nak is on the PHY port within 24 cycles in which
``phy_tx_ready`` is high, not counting the rest of a TLP in progress. At most
two DLLPs leave per beat.

Receive
-------

TLP checks
~~~~~~~~~~

NEXT_RCV_SEQ starts at 0 and NAK_SCHEDULED clear at every entry to
DL_Inactive. A TLP whose start beat the PHY delivers outside DL_Up is dropped
and has no effect. In DL_Up each TLP is decided at its end, in wire order,
the second TLP of a beat seeing the first one's outcome, as in the PCIe
specification, section 3.6.3 (LCRC and Sequence Number (TLP Receiver)):

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Event
   * - ``phy_rx_bad`` at its end
     - Dropped. No other effect.
     - none
   * - LCRC wrong
     - Dropped. A Nak is scheduled unless NAK_SCHEDULED is set.
     - Bad TLP
   * - Sequence number equal to NEXT_RCV_SEQ
     - Accepted. NEXT_RCV_SEQ advances, NAK_SCHEDULED clears, an Ack becomes
       due by the AckNak latency rule.
     - none
   * - Sequence number before NEXT_RCV_SEQ (a duplicate:
       ``(NEXT_RCV_SEQ - seq) mod 4096`` in 1 to 2,048)
     - Dropped. An Ack for NEXT_RCV_SEQ - 1 is due at once, also while
       NAK_SCHEDULED is set.
     - none
   * - Sequence number after NEXT_RCV_SEQ
     - Dropped. A Nak is scheduled unless NAK_SCHEDULED is set.
     - Bad TLP

Scheduling a Nak sets NAK_SCHEDULED, and the Nak carries NEXT_RCV_SEQ - 1.
A Nak that is due but not yet sent is replaced by an Ack due at once when the
missing TLP then arrives and is accepted. A Nak already formed may still
leave, up to 8 cycles in which ``phy_tx_ready`` is high after the missing
TLP's LCRC beat, and the Ack follows it.
An Ack carries NEXT_RCV_SEQ - 1 as it is when the Ack is formed. The AckNak
latency timer runs while at least one accepted TLP has not been covered by an
Ack, and an Ack becomes due when it reaches ``acknak_limit``. Sending an Ack
or a Nak covers every TLP accepted before it and resets the timer.

Delivery to the TL
~~~~~~~~~~~~~~~~~~

Every TLP whose start beat the PHY delivers in DL_Up is passed to the TL as it
arrives, with the LCRC DW removed, and ends there with ``rx_discard`` high
unless it is accepted. The end beat at the TL waits until the LCRC has been
checked, so at most one beat is held. The TL's end beat follows the PHY's end
beat (the beat holding the LCRC) by at most 8 cycles. The block presents no
beat to the TL in the cycle ``fc_link_up`` rises.

When the link goes down with a TLP open at the TL, the block closes it in the
cycle ``fc_link_up`` falls with one beat: ``rx_eop`` 2'b01, ``rx_discard``
2'b01, ``rx_eop_dw[0]`` zero, ``rx_sop`` zero. It presents no other beat
while ``fc_link_up`` is low. At ``rst_n`` no beat is presented, and the TL's
own link-down rule applies to a TLP open at it (``fc_link_up`` is low).

Flow control
------------

Partner credits and the TL's limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The partner's InitFC values set CREDIT_LIMIT per type and field. A value of
zero makes that field infinite for the life of the link, and later updates of
it are ignored. With Scaled Flow Control active the partner may scale by 1, 4
or 16 (HdrScale and DataScale 01b, 10b, 11b), so its limits are 8, 10 or 12
bits for headers and 12, 14 or 16 bits for data, in credits equal to the
field times the scale. Without it the scale fields are ignored and the scale
is 1.

The block counts CREDITS_CONSUMED per type at full width in the cycle after
it takes a TLP's start beat from the TL (one header credit, and
``ceil(Length / 4)`` data credits for a TLP with data), also when the start
is then held inside, and never at the PHY port, so a replay does not count
again. The TL is given

``fc_limit = (consumed + min((limit - consumed) mod 2^W, M)) mod 2^n``

per field, with ``W`` the field's full width, ``M`` 127 for headers and
2,047 for data, and ``n`` 8 or 12. An infinite field is given as zero. The
TL therefore never has more than 127 header or 2,047 data credits
outstanding. ``fc_limit_valid`` pulses in the cycle ``fc_link_up`` rises and
whenever a field of ``fc_limit`` changes afterwards, at most once a cycle, and
within 4 cycles of the UpdateFC or the TLP start that changed it.

An InitFC or UpdateFC value for which ``(limit - consumed) mod 2^W`` exceeds
``2^(W-1) - 1``, or an UpdateFC whose scale differs from the type's InitFC
scale, is a Flow Control Protocol Error, and the whole DLLP is ignored (both
of its fields). The scale check applies to fields that InitFC made infinite
too. In FC_INIT1 every InitFC of a type not yet recorded before the cycle is
checked, also one that follows a good InitFC of the same type in the same
cycle.

Own credits and UpdateFC
~~~~~~~~~~~~~~~~~~~~~~~~

The block advertises ``fc_alloc`` with scale 01b when Scaled Flow Control is
active and 00b otherwise. InitFC1 and InitFC2 carry ``fc_alloc`` as it is
when each DLLP is formed. ``fc_update_ack`` answers ``fc_update_req`` at any
time outside ``rst_n``, in the first cycle the request is high or in one of
the four cycles after it. In DL_Active each acknowledge sends an
UpdateFC for each type whose ``fc_alloc`` fields differ from those last
advertised, P first, then NP, then Cpl. An UpdateFC carries ``fc_alloc`` as
it is when the DLLP is formed.

The block counts CREDITS_RECEIVED per type from the header of each TLP it
accepts. An UpdateFC is required, and is sent ahead of new TLPs, when the
type's header credits available to the partner (last advertised less
received) were zero, or its data credits available were fewer than ``mps``
bytes (``mps / 16`` credits), as in the PCIe specification, section 2.6.1.2
(FC Information Tracked by Receiver). A required UpdateFC is on the PHY port
within 8 cycles of its ``fc_update_ack``, with ``phy_tx_ready`` high, not
counting the cycles of any Ack or Nak due and of the rest of a TLP that is in
progress on the PHY port or starts there up to two cycles after the
acknowledge. Each type with a finite
header or data field is also sent again every ``fc_update_limit`` cycles in
DL_Active.

Errors
------

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
     - Severity in the PCIe specification
   * - 0
     - Bad TLP
     - correctable
   * - 1
     - Bad DLLP: a DLLP whose CRC is wrong, dropped
     - correctable
   * - 2
     - Replay Timer Timeout
     - correctable
   * - 3
     - REPLAY_NUM Rollover
     - correctable
   * - 4
     - Data Link Protocol Error
     - uncorrectable
   * - 5
     - Flow Control Protocol Error
     - uncorrectable

None of them stops the block. Bad DLLP is reported for every DLLP with a bad
CRC that the PHY delivers, in every link state. An error inside a packet never splits or merges
packets at the TL. DLLPs with a good CRC whose type is reserved, for another
VC, power management, vendor-specific or NOP are dropped with no event.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Clears
     - Keeps
   * - ``rst_n``
     - Everything, the configuration included.
     - nothing
   * - Link down (``phy_link_up`` low)
     - Link state to DL_Inactive, the replay buffer, sequence numbers, Ack and
       Nak state, timers, partner credits and the feature exchange.
     - The configuration.

Rules:

* While ``rst_n`` is asserted no port accepts or presents a transfer:
  ``tx_wait`` is high, and ``rx_valid``, ``fc_link_up``, ``fc_limit_valid``,
  ``fc_update_ack``, ``phy_tx_valid``, ``retrain_req``, ``cfg_ack`` and
  ``err_event`` are low.
* Counting the rising edges of ``clk`` that sample ``rst_n`` high, the
  block's state leaves reset at the second. From the third, every input is
  taken: the TL transmit port and the PHY ports accept beats and the
  configuration port accepts a request. This is the first cycle after
  ``rst_n`` ends.
* Link down takes effect in the cycle after ``phy_link_up`` is seen low.
  ``phy_tx_valid`` is low from the cycle after that, so a beat held on the PHY
  transmit port is dropped, and no TLP or DLLP is sent until the link is up
  again. The first
  cycle after link down ends is the cycle ``phy_link_up`` is seen high, in
  which received DLLPs and TLP beats are taken.
* ``rst_n`` of this block alone in mid-traffic is legal. The TL sees
  ``fc_link_up`` fall, and the link partner sees the link go down and come
  back.

Where events meet
-----------------

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - Two TLPs end in one beat
     - Decided in lane order, the second with the first one's outcome.
   * - An Ack and a Nak, or several, in one cycle
     - Applied in slot order. One replay at most results.
   * - A Nak while a replay runs
     - The running replay ends after its TLP in progress, and a new one
       starts from the new ACKD_SEQ.
   * - An Ack while a replay runs
     - Applied at once. TLPs it covers that have not started may be skipped.
   * - REPLAY_TIMER expiry and a valid Nak in the same cycle
     - One replay. Replay Timer Timeout still pulses.
   * - A NAK due and an Ack due
     - The Nak is sent, and it covers the Ack.
   * - Link down and a TLP end at the TL
     - The end beat is presented if it falls due before the cycle
       ``fc_link_up`` falls. Otherwise the closing beat ends the TLP, and the
       TLP is lost at the TL even if it was accepted (link down clears the
       Ack state that it moved).
   * - ``cfg_req`` during link down or in the first cycle after ``rst_n``
     - Accepted as at any other time.
   * - ``fc_update_req`` outside DL_Active
     - Acknowledged. The new values go out in the next InitFC DLLPs or, if
       DL_Active is entered first, in an UpdateFC soon after it.

Measured figures
----------------

The testbench counts the block's figures as follows, each with
``phy_tx_ready`` high. Every figure is measured by ``make test``, in the test
named in the last column, and the values are those of the CI run at
``b61ce9a``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted
     - Limit
     - Measured
     - Test
   * - Transmit rate
     - Payload bytes of first transmissions on the PHY transmit port, divided
       by the cycles from the transfer of the run's first start beat to that
       of its last end beat, with the TL presenting 4 KB writes at MPS 256
       back to back, two from each start byte 0 to 63 in turn, the partner's
       posted credits infinite, ``replay_limit`` 4,000, and Acks returned 300
       cycles after each TLP. The figure is taken over the whole run. The
       lowest rate over the two writes of one start byte is printed beside it.
     - at least 40 bytes a cycle
     - 44.33 bytes a cycle (lowest 37.07, at start byte 1)
     - ``dll_fig_tx_4k``
   * - Receive rate
     - Payload bytes of completions delivered to the TL, divided by the cycles
       from the first to the last TL beat, with 64-byte completions arriving
       back to back at two starts per beat.
     - at least 40 bytes a cycle
     - 42.67 bytes a cycle
     - ``dll_fig_rx_64b``
   * - Replay start
     - Cycles from the Nak on the DLLP port to the first replayed lane on the
       PHY transmit port, less the cycles spent finishing a TLP in progress.
     - at most 16
     - 9
     - ``dll_fig_replay_start``
   * - Receive latency
     - Cycles from the PHY beat holding a TLP's LCRC to the TL beat holding its
       end.
     - at most 8
     - 6
     - ``dll_fig_rx_latency``
   * - Nak latency
     - Cycles from the PHY beat holding a bad TLP's LCRC to its Nak on the PHY
       transmit port, less the cycles spent finishing a transmit TLP in
       progress.
     - at most 16
     - 8
     - ``dll_fig_nak_latency``

For the two limits that discount a TLP in progress, a TLP that starts on the
PHY transmit port up to 8 cycles after the Nak, or after the bad TLP's LCRC
beat, counts as in progress. The tests discount only a TLP already open on
the PHY transmit port in the cycle of the Nak or of the LCRC beat, which is
stricter, so their values can only be higher than the figures under the
rule.

Departures
----------

* The plan of this block asked for a TLP open at the TL to be closed at a
  reset of the block. Because no port presents a transfer during ``rst_n``,
  the block closes it only at link down and relies on ``fc_link_up`` falling
  at ``rst_n``, which Huntite-TL treats as link down and which cuts its open
  TLP.
* Power management DLLPs are not supported and are dropped. Surprise Down is
  not reported.
