Huntite-TL interface specification
==================================

Huntite-TL is the transaction layer of a PCIe endpoint with one function on
VC0. It sits between the data link layer (DLL), the controller's DMA engines
and its register file. Every port is synchronous to ``clk``, the core clock
(425 MHz), and every type named here other than the type parameters of
``hnt_top`` is defined in ``hnt_pkg``.

This note states what is seen at the ports, fully enough to verify the block
from. Field encodings of the TLP headers follow the PCI Express Base
Specification, section 2.2 (Transaction Layer Protocol, Packet Definition). We
call it "the PCIe specification" below.

Conventions
-----------

* A valid/ready transfer happens in a cycle where both are high. Once valid is
  high it stays high, with its payload unchanged, until the transfer.
* A beat is 512 bits, 16 DWs. DW ``n`` of a beat is ``data[32*n+31:32*n]``,
  and byte ``b`` is ``data[8*b+7:8*b]``. Within a DW the PCIe byte 0 of the DW
  is bits 7:0 (little endian, as the DLL and the TLP payload use).
* A lane is 8 DWs. Lane 0 holds DWs 0 to 7 and lane 1 holds DWs 8 to 15.
* A header DW is placed with its PCIe byte 0 (the byte holding Fmt and Type for
  DW 0) in bits 7:0 of the DW. So the Length field of DW 0 is bits
  ``{dw[17:16], dw[31:24]}`` and the Fmt field is ``dw[7:5]``. This is the
  byte order of the wire: header byte ``k`` of the TLP is byte ``k`` of the
  TLP's first beat.

Ports
-----

Parameters
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``tgt_req_t`` (type)
     - ``hnt_tgt_req_t``
     - Type of ``tgt_p_req`` and ``tgt_np_req``.
   * - ``tgt_rsp_t`` (type)
     - ``hnt_tgt_rsp_t``
     - Type of ``tgt_rsp``.
   * - ``dma_wr_req_t`` (type)
     - ``hnt_dma_wr_req_t``
     - Type of ``dma_wr_req``.
   * - ``dma_rd_req_t`` (type)
     - ``hnt_dma_rd_req_t``
     - Type of ``dma_rd_req``.
   * - ``TimeoutShift`` (``int unsigned``)
     - 0
     - Shortens the completion timeout and the tag quarantine for simulation.
       A read times out on the third prescaler tick after its TLP is sent, and
       a retired tag leaves quarantine on the third tick after it was retired,
       so each lasts between 2P and 3P cycles. A tick in the cycle of a
       completion for the read's tag does not count. The tick period P is
       ``C >> TimeoutShift`` cycles, and at least 1, where ``C`` depends on
       ``cpl_timeout_range``: 10,625 for 1h, 425,000 for 2h, 4,250,000 for
       5h, 17,000,000 for 6h, 63,750,000 for 9h, 255,000,000 for Ah,
       1,062,500,000 for Dh, 4,250,000,000 for Eh and while
       ``cpl_timeout_dis`` is set, and 425,000 for every other encoding. Any
       value elaborates, but only 0 keeps the timeout inside its Device
       Control 2 range.

A replacement for one of the four types must be a packed struct that contains
every field of the default type, with the same name and width. The block
drives any other field of a target request with zero, and ignores any other
field of a target response or a DMA request.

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
     - Asynchronous reset, active low. Released synchronously inside.

DLL receive
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``rx_valid``
     - in
     - Beat valid. There is no ready, so the block accepts every beat.
   * - ``rx_data[511:0]``
     - in
     - Beat data.
   * - ``rx_sop[1:0]``
     - in
     - A TLP starts at DW 0 (bit 0) or DW 8 (bit 1) of the beat.
   * - ``rx_eop[1:0]``
     - in
     - A TLP ends in lane 0 or lane 1.
   * - ``rx_eop_dw[1:0][2:0]``
     - in
     - Last DW of the ending TLP inside the lane, valid with ``rx_eop``.
   * - ``rx_discard[1:0]``
     - in
     - Nullify. Valid with ``rx_eop`` of the same lane. The TLP that ends there
       must leave no trace.

A TLP starts only at DW 0 or DW 8, so a beat holds at most two starts. A TLP
whose ``Fmt``/``Type`` give a 3-DW or 4-DW header has its whole header in its
starting beat. Beats carry no gaps inside a TLP: the TLP continues in the next
valid beat at DW 0. Idle cycles (``rx_valid`` low) may fall anywhere,
including inside a TLP. A TLP with TD set carries a digest as its last DW. It
is stripped and not checked.

DLL transmit
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``tx_valid``
     - out
     - Beat valid.
   * - ``tx_data[511:0]``
     - out
     - Beat data.
   * - ``tx_sop[1:0]``, ``tx_eop[1:0]``, ``tx_eop_dw[1:0][2:0]``
     - out
     - As on the receive side.
   * - ``tx_wait``
     - in
     - Wait from the DLL. A beat transfers in a cycle with ``tx_valid`` high
       and ``tx_wait`` low. Otherwise the beat is held unchanged.

The block sends each TLP as consecutive beats with no idle beat inside a TLP
(``tx_valid`` stays high from the start beat to the end beat). Starts are at
DW 0 or DW 8, and a TLP that ends in lane 0 may be followed by a start in lane
1 of the same beat. A beat can therefore carry two starts (``tx_sop`` equal
to 2'b11): a TLP of at most 8 DWs that starts and ends in lane 0, and the next
TLP in lane 1, of the same class or another (two reads, two short completions,
a message and a read, a read and a completion). The TLP in lane 1 is the later
of the two in the order rules below. The block never sends a TD bit or digest.

A beat held by ``tx_wait`` is held whole, with both of its starts, and
transfers once. Link down is the one exception. From the cycle after
``fc_link_up`` falls, a held beat drops every TLP start it carries (``tx_sop``
and ``tx_eop`` of that lane and of the lanes after it go low, with their data
and ``tx_eop_dw`` zero), while the part of a TLP already partly sent is kept and
finished. A TLP whose start beat has not transferred is never sent. When no
lane of the held beat is left, ``tx_valid`` falls. The credits of the TLPs of one beat are counted in lane order,
so the TLP in lane 1 is sent only if its credits are left after the TLP in
lane 0.

Credit path
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``fc_link_up``
     - in
     - DLL link up. Low means link down.
   * - ``fc_limit`` (``hnt_fc_cnt_t``)
     - in
     - Link-partner credit limits (CREDIT_LIMIT) for posted, non-posted and
       completion headers and data.
   * - ``fc_limit_valid``
     - in
     - ``fc_limit`` holds new values. The first strobe after ``fc_link_up``
       rises carries the InitFC values, later strobes carry UpdateFC values.
   * - ``fc_alloc`` (``hnt_fc_cnt_t``)
     - out
     - The block's CREDITS_ALLOCATED counters, for the DLL's InitFC and
       UpdateFC DLLPs.
   * - ``fc_update_req``
     - out
     - ``fc_alloc`` has changed since the last acknowledge.
   * - ``fc_update_ack``
     - in
     - The DLL has taken ``fc_alloc`` in this cycle.

``hnt_fc_cnt_t`` holds ``ph``, ``pd``, ``nph``, ``npd``, ``cplh`` and ``cpld``
in this order from the most significant end, 8 bits for each header field and
12 bits for each data field (60 bits in all).

At link up the block advertises 32 posted header and 128 posted data credits,
16 non-posted header and 16 non-posted data credits, and infinite completion
credits (zero in ``cplh`` and ``cpld``). ``fc_alloc`` holds these values while
the link is down. A zero header or data field of the InitFC makes that field
infinite, header and data apart, and the block then never gates on it. With
finite credits the block sends a TLP only when the credits it needs, added to
the credits consumed, stay within the limit under the modular rule of the PCIe
specification, section 2.6.1 (Flow Control Rules):
``(limit - (consumed + needed)) mod 2^n <= 2^(n-1)`` with ``n`` 8 for headers
and 12 for data. A data credit is 4 DWs. An update that would make more than
127 header or 2,047 data credits outstanding is a Flow Control Protocol Error,
and the update is ignored. An update of an infinite field is ignored without an
error, and the field stays infinite until the next InitFC.

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``cfg_req``
     - in
     - A new configuration is requested. Held high until ``cfg_ack``.
   * - ``cfg`` (``hnt_cfg_t``)
     - in
     - The complete configuration, valid while ``cfg_req`` is high.
   * - ``cfg_ack``
     - out
     - One-cycle pulse. ``cfg`` is in force. ``cfg_req`` must be low in the
       next cycle.
   * - ``err_event[7:0]``
     - out
     - One-cycle pulse per error type (bit order of ``err_e``, see
       `Errors`_). Several errors of one type in one cycle give one pulse. It
       pulses at most 96 cycles after the received TLP's end beat, the target
       response or the credit strobe that causes it. With ``TimeoutShift`` 0, a
       Completion Timeout pulses within its timeout range.
   * - ``err_advisory[7:0]``
     - out
     - With ``err_event``, the event was handled as Advisory Non-Fatal.
   * - ``hdr_log_valid``, ``hdr_log[127:0]``, ``hdr_log_type`` (``err_e``)
     - out
     - Header log of the first uncorrectable error with a header, and its
       error type. ``hdr_log`` holds header DWs 0 to 3 with DW 0 in bits 31:0.
       For a 3-DW header, ``hdr_log[127:96]`` is undefined.
   * - ``hdr_log_release``
     - in
     - One-cycle pulse. Clears the header log so the next error can be logged.
   * - ``tx_pending``
     - out
     - Transactions pending: at least one read tag is outstanding. Tags
       retired into quarantine do not count.

Fields of ``hnt_cfg_t``:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``requester_id``
     - Bus, device and function number used in every request and completion.
   * - ``mps``, ``mrrs``
     - Max_Payload_Size (128 to 512 bytes are supported, larger encodings act
       as 512) and Max_Read_Request_Size (128 to 4,096), encoded as in Device
       Control.
   * - ``rcb_128``
     - Read completion boundary, 64 bytes when low, 128 when high.
   * - ``ext_tag_en``
     - Tags 0 to 255 in use when high, 0 to 31 when low.
   * - ``ro_en``, ``ns_en``
     - Relaxed Ordering and No Snoop may be set in requests.
   * - ``bme``
     - Bus Master Enable.
   * - ``mse``
     - Memory Space Enable.
   * - ``bar[2:0]``
     - Three 64-bit memory BARs. ``base`` with ``size_log2`` (12 to 63). A
       size of zero disables the BAR.
   * - ``cpl_timeout_range``, ``cpl_timeout_dis``
     - Completion timeout value and disable, encoded as in Device Control 2.
   * - ``cor_err_en``, ``nonfatal_err_en``, ``fatal_err_en``, ``ur_report_en``
     - Error reporting enables of Device Control.
   * - ``serr_en``
     - SERR# Enable of the Command register.
   * - ``err_mask[7:0]``
     - Error mask per ``err_e`` bit. A masked error still pulses
       ``err_event`` (its status is set), with ``err_advisory`` low, but is
       neither logged nor signalled by a message.
   * - ``err_fatal[7:0]``
     - Severity per ``err_e`` bit, fatal when high, non-fatal when low.
   * - ``flr``
     - Function-level reset requested.

Target
~~~~~~

Two request channels and one response channel. Their struct types are the
parameters ``tgt_req_t`` and ``tgt_rsp_t``, whose default fields are given
below.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``tgt_p_valid``, ``tgt_p_ready``, ``tgt_p_req``
     - out, in, out
     - Posted requests: memory writes to a BAR.
   * - ``tgt_np_valid``, ``tgt_np_ready``, ``tgt_np_req``
     - out, in, out
     - Non-posted requests: memory reads from a BAR, Type 0 configuration
       reads and writes.
   * - ``tgt_rsp_valid``, ``tgt_rsp_ready``, ``tgt_rsp``
     - in, out, in
     - Responses to non-posted requests, in request order.

Request fields (``hnt_tgt_req_t``):

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``op``
     - ``TgtMemWr``, ``TgtMemRd``, ``TgtCfgRd`` or ``TgtCfgWr``.
   * - ``bar_id``
     - BAR that the address hit (memory requests).
   * - ``addr``
     - DW address of the first DW, as in the TLP (bits 1:0 zero).
   * - ``len_dw``
     - Length in DWs, 1 to 1,024.
   * - ``first_be``, ``last_be``
     - Byte enables as in the TLP.
   * - ``cfg_reg``
     - DW register number of a configuration request (Extended Register Number
       in bits 9:6).
   * - ``data``
     - Write data packed from DW 0 of the first beat: beat ``k`` holds payload
       DWs ``16k`` to ``16k+15``.
   * - ``last``
     - Last beat of the request. A read or configuration request is one beat.

Response fields (``hnt_tgt_rsp_t``): ``data`` (read data packed from DW 0 in
the same way), ``status`` (``TgtOk``, ``TgtUr`` or ``TgtCa``) and ``last``.
A successful memory read is answered by exactly ``ceil(len_dw/16)`` beats with
status ``TgtOk`` and ``last`` on the final one. A configuration read is one beat
with the register in DW 0. A configuration write is answered by one beat. A
failed request is answered by one beat with ``last`` high and status ``TgtUr``
or ``TgtCa``. At most eight non-posted requests are outstanding at the target.

Rules for the application:

* The target must accept posted requests without waiting on DMA read data,
  on the response channel or on transmit progress.
* A configuration write that sets Initiate Function Level Reset must be
  answered on the response channel before the configuration space raises
  ``cfg_req`` with ``flr`` set.

DMA write
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``dma_wr_req_valid``, ``dma_wr_req_ready``, ``dma_wr_req``
       (``dma_wr_req_t``)
     - in, out, in
     - Write request: ``addr`` (64-bit byte address), ``len`` (bytes, 1 to
       65,536), ``id``, ``ro`` and ``ns`` (attributes wanted).
   * - ``dma_wr_data_valid``, ``dma_wr_data_ready``, ``dma_wr_data``,
       ``dma_wr_data_last``
     - in, out, in, in
     - Write data, packed from byte 0: beat ``k`` of a request holds bytes
       ``64k`` to ``64k+63`` of the request. A request of ``len`` bytes has
       ``ceil(len/64)`` beats, ``dma_wr_data_last`` on the final one. Data of
       a request is accepted only after its request.
   * - ``dma_wr_done_valid``, ``dma_wr_done`` (``hnt_dma_wr_done_t``)
     - out
     - One per request, in request order: ``id`` and ``aborted``. There is
       no ready.

DMA read
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``dma_rd_req_valid``, ``dma_rd_req_ready``, ``dma_rd_req``
       (``dma_rd_req_t``)
     - in, out, in
     - Read request: ``addr``, ``len`` (1 to 65,536), ``stream`` (0 to 3),
       ``id``, ``ro``, ``ns``.
   * - ``dma_rd_valid``, ``dma_rd_ready``, ``dma_rd``
     - out, in, out
     - Read data beats (``hnt_dma_rd_data_t``): ``data``, ``be``, ``stream``,
       ``id``, ``first``, ``last``, ``err``. One ready for all streams.

Read data leaves in address-aligned beats. A request covering bytes ``A`` to
``A+len-1`` is delivered as one beat per 64-byte aligned chunk it touches, in
address order. Byte ``b`` of a beat carries host byte ``64*floor(A/64) +
64k + b`` of beat ``k``, and ``be[b]`` is high for the bytes inside the request.
``first`` marks beat 0 and ``last`` the final beat. Beats of one stream are in
request order. Beats of different streams may interleave, but only at TLP
boundaries of the read's split (a beat of one read TLP is never split). A
request that fails still delivers all its beats. The beats carrying data of a
failed TLP (completion timeout, UR or CA status, poisoned data, malformed or
short completion) and the final beat have ``err`` high, and the data of failed
beats is undefined.

Messages
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``msg_tx_valid``, ``msg_tx_ready``, ``msg_tx`` (``hnt_msg_t``)
     - in, out, in
     - Message to send: ``code``, ``routing``, ``hdr_dw23`` (header bytes 8 to
       15, DW 2 in bits 31:0), ``has_data`` and one data DW in ``data``. Its
       ``requester_id`` is ignored, and the message carries the
       ``requester_id`` of the configuration in force.
   * - ``msg_rx_valid``, ``msg_rx_ready``, ``msg_rx`` (``hnt_msg_t``)
     - out, in, out
     - Received message, with the same fields and the sender's
       ``requester_id``.

The application must accept received messages without waiting on DMA read
data or transmit progress, as for posted target requests.

Normal operation
----------------

Transmit requests
~~~~~~~~~~~~~~~~~

A DMA write of ``len`` bytes at ``addr`` is sent as Memory Write TLPs that
split the byte range at every naturally aligned MPS boundary and every 4 KB
boundary, and nowhere else. Every TLP carries the DWs that contain its bytes,
with First and Last DW byte enables marking the bytes (a 1-DW TLP has Last DW
BE zero). Addresses below 4 GB use a 3-DW header and others a 4-DW header.
Requester ID comes from ``cfg``, Tag is zero, TC is zero, and the attributes
are ``ro & ro_en`` and ``ns & ns_en``.

A DMA read is split in the same way at naturally aligned MRRS boundaries and
4 KB boundaries. Each Memory Read TLP carries a tag, 0 to 255 with extended
tags enabled, 0 to 31 otherwise, that no other outstanding read uses.

The done response of a write is given when the request's last TLP has been
queued for transmission, or when the request is aborted.

Reads are ordered behind write data in this way. When a read request is
accepted, every write TLP whose last byte has already been accepted on the
data port (in this cycle included) is sent before the read TLPs of that
request. A write TLP that still lacks data may follow the read. Reads are never
ordered behind a write that has not completed its TLPs. Everything else between
the two ports is free.

Messages from ``msg_tx`` meet write data by the same cut. When a message is
accepted, every write TLP whose last byte has already been accepted on the
data port (in this cycle included) is queued before the message, and every
other write TLP is queued after it. This holds for write TLPs still inside the
block when the message is accepted. On the link the posted order rules below
apply, so a later write TLP with Relaxed Ordering set may still pass the
message. The message waits for the write TLPs ahead of it, so ``msg_tx_ready``
stays low meanwhile, and a write TLP queued after it waits for the message.
ERR_COR, ERR_NONFATAL and ERR_FATAL messages, which the block forms itself,
have no order against DMA writes or application messages. A write TLP dropped
by a Bus Master Enable abort counts as queued for the order of later reads and
messages, so they never wait for it.

Transmit order
~~~~~~~~~~~~~~

The block sends TLPs in four classes: posted DMA writes, non-posted DMA reads,
completions and messages (posted). The order of TLPs on the link obeys the
following rules, where "earlier" means queued earlier by the block:

* Posted TLPs (writes and messages) leave in the order queued, except that a
  posted TLP with Relaxed Ordering set may pass an earlier posted TLP.
* A read TLP never passes an earlier posted TLP.
* A completion never passes an earlier posted TLP unless it has Relaxed
  Ordering set.
* A posted TLP is never held behind a read or a completion that lacks credit.
* TLPs of one class leave in their order within the class.

Between classes the arbitration is deficit round robin, so each class with
credit makes progress.

Inbound requests
~~~~~~~~~~~~~~~~

Memory requests hit a BAR when ``mse`` is set and the address lies inside an
enabled BAR (a 3-DW request hits BARs below 4 GB only). Memory writes that hit
go to the posted target channel, memory reads and Type 0 configuration requests
go to the non-posted channel. Posted requests are handed on in arrival order. A
non-posted request is handed on only after every posted request that arrived
before it. Posted requests may pass non-posted requests that wait at the
target.

Each non-posted request gets completions. A memory read of ``len_dw`` DWs is
answered by Completion with Data TLPs whose boundaries fall at the read
completion boundary (``rcb_128``) and that carry at most MPS bytes each. Every
completion carries the Byte Count of the bytes left to return including its
own, the Lower Address of its first byte (7 bits), the request's Requester ID,
Tag, TC and attributes, and the block's ``requester_id`` as Completer ID. A
configuration read returns one DW, a configuration write returns a Completion
without data. A response with ``TgtUr`` or ``TgtCa`` becomes one Completion
without data with UR or CA status. A UR or CA completion of a memory read
carries the Byte Count of the whole request and the Lower Address of its first
enabled byte, and one of an AtomicOp carries the operand size as Byte Count
(half the payload for a CAS) and a Lower Address of zero.

Completion ordering: a completion never passes a posted request received
earlier, within the block, unless its request allows Relaxed Ordering.

Read data
~~~~~~~~~

The host's completions are checked against the outstanding read before any of
their data is used: Requester ID and attributes (the ones the read TLP
carried), Tag, TC, Lower Address equal to the next expected address, Byte Count equal to the bytes still expected and
Length within them. A completion other than the last of its read TLP must end
on a 64-byte boundary of the host address (the RCB is 64 or 128). A completion
that breaks this split rule fails the checks, so it is dropped as an
Unexpected Completion and its read fails. Completions of one tag arrive in
address order, completions of different tags in any order.

Read data of a completion is delivered only after every posted request that
arrived before it has been handed to the target, unless the completion has
Relaxed Ordering set. A posted request is handed on when its last beat
transfers on ``tgt_p`` (a message when it transfers on ``msg_rx``), and read
data is delivered when its beat transfers on ``dma_rd``. The DMA read-data
ready must never depend on the progress of another stream.

A read that fails by UR or CA status, and an aborted read, keep their tag
until their last beat is accepted on the read-data port, like every other
read, and are not quarantined. An aborted read reserves no log space and
delivers one beat per 64-byte chunk of its range, up to 1,025 beats.

The 32 KB completion log holds 512 lines of 64 bytes and limits outstanding
reads. A read TLP reserves one line for each 64-byte aligned chunk of host
address that it touches (16 bytes at 0x3C take two lines), and reservations
total at most 512 lines. A read whose lines are not free waits, and the block
stops accepting read TLP splits until they are. The reservation of a read
TLP is released when the last beat of that TLP's data is accepted on the
read-data port, not at the end of the whole DMA request.

The log has eight banks of 64 lines and places at most one line per bank and
four lines per cycle, while completions can bring four lines a cycle (two
8-byte completions a beat, each across a line boundary) and the receive side
never stalls. A read is therefore also held back while the lines of granted
reads could not be placed at that rate. With ``f_b`` the free lines of bank
b and ``g(k)`` the sum over the banks of ``min(f_b, k)``, a read of n lines
is granted only when ``L + n`` is at most the largest m for which
``g(k) >= min(4k, m)`` holds for every k of 1 or more. L is the number of
free lines less the number of unreserved lines, that is, every reserved line
that is not held in a bank, including lines already read out of a read whose
last beat has not been accepted. The rule is applied to counts four cycles
old, with every grant since, and a release counts from the third cycle
after it. When the free
lines are spread evenly over the banks the bound is the number of free lines,
and the rule holds back no read that the reservation limit admits. It holds
reads back when the free lines sit in a few banks, for example after the
application has read out only the reads whose lines lay in two banks. A
read held by the rule is granted once enough lines are read out, so the
read-data ready must not wait for a grant.

With the rule the drain takes every line of an ended completion, up to four
a cycle, in every cycle, and lines never arrive faster than that. The most
lines that end in one cycle are those of a 512-byte completion (nine lines)
ending in lane 0 with a two-line completion in lane 1, so by this count the
16-line write buffer holds at most 11. No line is lost and the receive side
never needs to stall.

Errors
------

The block reports each error as a pulse on ``err_event`` and, for
uncorrectable errors, logs the header of the first one and sends an error
message. The bits of ``err_event``, ``err_advisory``, ``err_mask`` and
``err_fatal``, and the values of ``hdr_log_type``, follow ``err_e``:

.. list-table::
   :header-rows: 1

   * - Bit
     - ``err_e``
     - Error
   * - 0
     - ``ErrMalformed``
     - Malformed TLP
   * - 1
     - ``ErrUnsupReq``
     - Unsupported Request
   * - 2
     - ``ErrPoisoned``
     - Poisoned TLP Received
   * - 3
     - ``ErrUnexpCpl``
     - Unexpected Completion
   * - 4
     - ``ErrCplTimeout``
     - Completion Timeout
   * - 5
     - ``ErrCplAbort``
     - Completer Abort
   * - 6
     - ``ErrRxOverflow``
     - Receiver Overflow
   * - 7
     - ``ErrFcProtocol``
     - Flow Control Protocol Error

The next table gives each receive-side outcome. "Credits" tells whether
the TLP's credits are returned. Every TLP delivered by the DLL and not
nullified returns its credits, except on Receiver Overflow. A received
request's credits return when it leaves the receive buffer for its target port,
which can be before the target takes it.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Error
     - Credits
   * - Nullified (``rx_discard``)
     - dropped, no trace
     - none
     - no
   * - Length field against the actual payload differs, TLP over MPS, a
       memory request crossing 4 KB, byte enables illegal, reserved Fmt/Type,
       completion or request over MPS
     - dropped
     - Malformed TLP
     - yes
   * - Posted or non-posted request with no credit left
     - dropped
     - Receiver Overflow
     - no
   * - Memory request missing every BAR, I/O request, Type 1 configuration,
       locked read, AtomicOp, unsupported message
     - posted: dropped. non-posted: UR completion
     - Unsupported Request
     - yes
   * - Poisoned memory write
     - dropped
     - Poisoned TLP Received
     - yes
   * - Poisoned non-posted request
     - UR completion
     - Poisoned TLP Received
     - yes
   * - Completion for a free tag, or that fails the checks above
     - dropped, and the read fails if the tag matched
     - Unexpected Completion
     - yes
   * - Completion for a read that already has all its data
     - dropped, the read is not failed
     - Unexpected Completion
     - yes
   * - Completion with UR or CA status, or poisoned completion
     - read fails
     - Poisoned TLP Received for poisoned data only
     - yes
   * - Completion for a tag retired by timeout or reset, within the
       quarantine period
     - dropped
     - none
     - yes
   * - Read with no completion within the timeout
     - read fails
     - Completion Timeout
     - n/a

An error that the application reports through ``TgtCa`` is a Completer Abort,
and ``TgtUr`` from the target is an Unsupported Request.

The header log takes the first uncorrectable error with a header, including
one handled as Advisory Non-Fatal (PCIe specification, section 6.2). Among
errors of one cycle the lower source wins (receive parser, receive buffers,
completer, completion check, completion timeout, transmit credits, in that
order). After ``hdr_log_release`` frees a held log, it takes the first such
error that pulses ``err_event`` in a later cycle. Each cycle sends at most one
message of each type, and pending messages of one type are merged. Nothing is
logged while the function is in reset. An error of a TLP received while the
function is in reset may still pulse ``err_event`` and be reported by message.

Reconfiguration
---------------

The configuration space hands over a complete ``hnt_cfg_t``. The block adopts
each field at a safe point and then acknowledges. After ``cfg_ack`` every TLP
on the link obeys the new values. Between ``cfg_req`` and ``cfg_ack`` a TLP may
follow either configuration. Every acknowledge comes within 512 cycles under
full traffic with credits flowing. No acknowledge waits for outstanding read
tags. A change of ``mps`` or ``bme`` may wait for the application's data of
write TLPs already being formed (at most two TLPs), so an application that
holds back accepted write data delays the acknowledge by as long.

.. list-table::
   :header-rows: 1

   * - Field
     - Safe point
   * - ``mps``
     - Transmit: the next write split, never inside a TLP. Completer: the next
       completion formed. Receive check of requests: the next TLP boundary.
       Receive check of completions: a lowered MPS applies only once no read
       tag is outstanding or in quarantine, so completions legal when sent
       stay legal and late completions of retired tags are dropped silently.
   * - ``mrrs``
     - The next read split.
   * - ``rcb_128``
     - The next completion formed.
   * - ``ext_tag_en``
     - New tags follow the new setting at once, outstanding tags finish.
   * - ``ro_en``, ``ns_en``
     - TLPs formed after the change.
   * - ``requester_id``
     - TLPs formed after the change. A read keeps the ID its TLP was sent
       with, and its completions are checked against that ID, so reads
       outstanding across the change complete normally.
   * - ``bme`` cleared
     - No new DMA TLP is formed. The current DMA requests end at the next TLP
       boundary: an aborted write gets ``aborted`` on its done response, and
       the application still supplies all its data beats, which the block
       accepts and discards before data of any later request. An aborted read
       delivers all its beats, with ``err`` on the beats of TLPs never sent
       and on the last. Every request not yet split when ``bme`` clears,
       and every request accepted while it is low, is aborted in the same
       way when it reaches the split, even if ``bme`` has been set again by
       then. For a read the split is the grant of its tag, so a read TLP
       formed but not yet granted a tag is aborted with the rest of its
       request. A request accepted between the request of a change that sets
       ``bme`` and its acknowledge may be aborted or sent. Queued TLPs are sent before the acknowledge. Outstanding
       reads still receive their completions.
   * - ``mse``, ``bar``
     - The next received TLP.
   * - Error enables
     - At once.

While a change is pending the configuration space may replace ``cfg`` with a
struct that sets ``flr``, in a cycle with ``cfg_ack`` low. The FLR then starts,
and one acknowledge answers both. A replacement made in the cycle of
``cfg_ack`` is not taken, and the FLR must be requested again.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Clears
     - Keeps
   * - ``rst_n``
     - Everything, flow-control state included. Afterwards the block ignores
       the DLL until ``fc_link_up`` is high. The link counts as seen low at
       every reset, because ``rst_n`` comes only with the link down, so
       ``fc_link_up`` may rise in any cycle after the release of ``rst_n``.
     - nothing
   * - FLR (``cfg.flr``)
     - DMA requests, queued DMA and message TLPs not yet chosen for the link
       (up to four TLPs already chosen are still sent after the TLP in
       progress), buffered inbound requests (credits returned), non-posted
       requests still owed a target response, outstanding tags (retired into
       quarantine), the completion log, the header log.
     - Link flow-control state, credits, completions already queued for
       transmission, and the completions of non-posted requests already
       answered by the target. All of these are sent.
   * - Link down (``fc_link_up`` low)
     - As FLR, and also the link-partner credit limits, the receive credit
       counters and every queued TLP.
     - nothing of the link

Rules:

* ``rst_n`` may be asserted only while the DLL is in reset or the link is
  down. Until the first ``cfg_ack`` after it, the block acts as with an
  all-zero ``hnt_cfg_t`` (Bus Master Enable and Memory Space Enable clear,
  every BAR disabled).
* While ``rst_n`` is asserted no port accepts or presents a transfer.
* ``rst_n`` is released through a two-stage synchronizer. Counting the rising
  edges of ``clk`` that sample ``rst_n`` high, the ports can first accept a
  transfer at the fourth such edge, or at the edge after the first one that
  samples ``fc_link_up`` high, whichever is later. This is the first cycle
  after ``rst_n`` ends in the sense of the rule below.
* FLR starts in the cycle after ``cfg_req`` first presents a struct with
  ``flr`` set, and the function stays in reset until a struct with ``flr`` low
  is acknowledged. While the function is in reset (FLR or link down) the DMA,
  target and message ports hold ready and valid low, a TLP already partly sent
  to the DLL is finished, and the DLL receive port accepts beats, whose
  requests are dropped with their credits returned.
* FLR and link down reset the function's DMA engines too. No done response,
  read data beat or further write data is exchanged for DMA requests accepted
  before the reset.
* At FLR the non-posted requests received before it are settled in request
  order. ``tgt_rsp_ready`` is low from the start of the reset until the
  function leaves reset. A request whose response was accepted whole on the
  target port before the reset began is answered. Every answered request, and
  every UR that the block answers itself ahead of the last answered request,
  is completed as usual, each completion TLP whole. A completion started after
  ``cfg_req`` rose may already be split at the RCB and MPS of the struct that
  requested the FLR, as for any change of those fields. The first request
  still owed a response, or not yet accepted on ``tgt_np``, is cancelled
  together with every request after it. A UR that the block answers itself and
  that lies between the last answered request and the first cancelled one may
  be completed or cancelled.
* The FLR acknowledge waits until every completion of an answered request has
  been queued whole for transmission. They are sent like other queued
  completions, so completion credits withheld by the link partner can delay the
  acknowledge but not lose them.
* A cancelled read may already have sent some of its completions, or may
  finish the completion it was forming in the first cycle of the reset. No
  other completion is sent for it.
* Link down cancels every non-posted request, answered or not.
* Responses on the target port for cancelled requests are accepted after the
  reset and discarded, and never answer a later request.
* Link down takes effect, and ends, one cycle after ``fc_link_up`` changes.
  The DLL delivers no TLP beat in the first cycle of link up. ``rst_n`` is
  asynchronous, and its release need not meet any timing to ``clk``.
  ``fc_link_up`` may rise with the release, on either side of a clock edge. An
  InitFC strobe that comes with ``fc_link_up`` high is kept, also in the cycles
  in which the block is still leaving ``rst_n`` and at a clock edge that the
  release of ``rst_n`` races.
* A received TLP cut short by link down is discarded with no trace.
* The first cycle after each reset ends accepts a transfer on every port.
* At FLR every tag in use is retired, reads still queued included. A read
  failed by poisoned data, a mismatch or a malformed part before its last
  completion is retired too, since later parts may still arrive.
* A read tag retired by timeout, FLR or link down stays out of use for one
  further timeout period (the longest range when timeouts are disabled), and
  completions for it are dropped without an error meanwhile. A read chosen
  before a function reset and sent after it restarts the quarantine of its
  retired tag at the send.
* An application message accepted on ``msg_tx`` but not yet queued when FLR
  or link down begins is dropped, like queued TLPs that have not started.

Messages
--------

Received messages are handled as follows. Supported messages go to
``msg_rx`` in posted order with the other posted requests.

.. list-table::
   :header-rows: 1

   * - Message
     - Handling
   * - Set_Slot_Power_Limit, PME_Turn_Off, Vendor-Defined Type 0 and Type 1
     - Passed to ``msg_rx``, first data DW included.
   * - Unlock, other PM and INTx messages
     - Silently discarded.
   * - Any other code
     - Unsupported Request, discarded.

The block sends ERR_COR, ERR_NONFATAL and ERR_FATAL as the reporting enables
direct (PCIe specification, section 6.2), and the application's messages from
``msg_tx``. Both are posted. Messages leave with Tag, TC and attributes zero.
The order of application messages against DMA writes is given under Transmit
requests.

An Unsupported Request, an Unexpected Completion and a Completer Abort whose
severity is non-fatal are handled as Advisory Non-Fatal when the block answers
or drops the TLP itself (a non-posted UR, a completion it drops, a CA it sends),
and are then signalled with ERR_COR when ``cor_err_en`` is set. Every message
for an Unsupported Request, ERR_COR included, also needs ``ur_report_en``.
Poisoned TLPs and Completion Timeout are never advisory in this block.
