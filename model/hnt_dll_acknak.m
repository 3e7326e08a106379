-- ACK/NAK, replay and REPLAY_NUM between two link ends as messages.

const
  SeqCount: 8;        -- sequence numbers, modulo
  Window: 4;          -- at most half of SeqCount unacknowledged
  BufTlps: 4;         -- replay buffer, in TLPs
  IdCount: 16;        -- ghost payload ids, modulo, twice SeqCount to see aliasing
  LinkSlots: 2;       -- packets in flight per channel
  Sender: 0;          -- the only end that sends TLPs

type
  end_t: 0..1;
  seq_t: 0..SeqCount-1;
  id_t: 0..IdCount-1;
  fill_t: 0..BufTlps;
  slot_t: 0..LinkSlots-1;
  link_fill_t: 0..LinkSlots;
  replay_num_t: 0..3;

  dllp_e: enum { DllpAck, DllpNak };
  owe_e: enum { OweNone, OweAck, OweNak };

  -- how the link hands over the packet at the head of a channel
  tlp_fate_e: enum { TlpGood, TlpBadLcrc, TlpNullified, TlpLost };
  dllp_fate_e: enum { DllpGood, DllpLost };

  -- id is a ghost field the design never reads
  tlp_t: record
    seq: seq_t;
    id: id_t;
  end;

  dllp_t: record
    kind: dllp_e;
    seq: seq_t;
  end;

  end_state_t: record
    -- transmit side
    next_tx_seq: seq_t;
    ackd_seq: seq_t;
    fill: fill_t;
    buffer: array [fill_t] of tlp_t;    -- index 0 is the oldest, BufTlps unused
    replaying: boolean;
    replay_index: fill_t;               -- next buffer entry to resend
    replay_num: replay_num_t;
    next_id: id_t;                      -- ghost
    -- receive side
    next_rcv_seq: seq_t;
    nak_scheduled: boolean;
    owe: owe_e;                         -- DLLP due, sent when the link has room
    expect_id: id_t;                    -- ghost
  end;

  tlp_link_t: record
    fill: link_fill_t;
    slot: array [slot_t] of tlp_t;
  end;

  dllp_link_t: record
    fill: link_fill_t;
    slot: array [slot_t] of dllp_t;
  end;

var
  node: array [end_t] of end_state_t;
  tlp_link: array [end_t] of tlp_link_t;     -- indexed by the sending end
  dllp_link: array [end_t] of dllp_link_t;
  recovery: boolean;                         -- retrain after REPLAY_NUM rollover

-- HELPERS

function seq_add(s: seq_t; n: 0..SeqCount): seq_t;
begin
  return (s + n) % SeqCount;
end;

function seq_diff(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SeqCount - b) % SeqCount;
end;

function id_add(i: id_t; n: 0..IdCount): id_t;
begin
  return (i + n) % IdCount;
end;

function id_diff(a: id_t; b: id_t): id_t;
begin
  return (a + IdCount - b) % IdCount;
end;

procedure tlp_push(e: end_t; t: tlp_t);
begin
  tlp_link[e].slot[tlp_link[e].fill] := t;
  tlp_link[e].fill := tlp_link[e].fill + 1;
end;

procedure tlp_pop(e: end_t);
begin
  for i: slot_t do
    if i + 1 < tlp_link[e].fill then
      tlp_link[e].slot[i] := tlp_link[e].slot[i + 1];
    end;
  end;
  tlp_link[e].fill := tlp_link[e].fill - 1;
  undefine tlp_link[e].slot[tlp_link[e].fill];
end;

procedure dllp_push(e: end_t; d: dllp_t);
begin
  dllp_link[e].slot[dllp_link[e].fill] := d;
  dllp_link[e].fill := dllp_link[e].fill + 1;
end;

procedure dllp_pop(e: end_t);
begin
  for i: slot_t do
    if i + 1 < dllp_link[e].fill then
      dllp_link[e].slot[i] := dllp_link[e].slot[i + 1];
    end;
  end;
  dllp_link[e].fill := dllp_link[e].fill - 1;
  undefine dllp_link[e].slot[dllp_link[e].fill];
end;

procedure stop_replay(e: end_t);
begin
  node[e].replaying := false;
  undefine node[e].replay_index;
end;

-- Every replay counts. The fourth without progress rolls REPLAY_NUM over
-- and retrains the link, and the replay goes ahead after the retrain.
procedure start_replay(e: end_t);
begin
  if node[e].fill = 0 then
    stop_replay(e);
    return;
  end;
  if node[e].replay_num = 3 then
    node[e].replay_num := 0;
    recovery := true;
  else
    node[e].replay_num := node[e].replay_num + 1;
  end;
  node[e].replaying := true;
  node[e].replay_index := 0;
end;

-- Purge the TLPs up to and including seq, which is ACKD_SEQ or unacknowledged.
procedure purge(e: end_t; s: seq_t);
var
  n: fill_t;
begin
  n := seq_diff(s, node[e].ackd_seq);
  if n = 0 then
    return;
  end;
  for i: fill_t do
    if i < BufTlps then
      if i + n < node[e].fill then
        node[e].buffer[i] := node[e].buffer[i + n];
      end;
    end;
  end;
  node[e].fill := node[e].fill - n;
  for i: fill_t do
    if i >= node[e].fill then
      undefine node[e].buffer[i];
    end;
  end;
  node[e].ackd_seq := s;
  node[e].replay_num := 0;

  -- acknowledged TLPs are skipped by a replay in progress
  if node[e].replaying then
    if node[e].replay_index <= n then
      node[e].replay_index := 0;
    else
      node[e].replay_index := node[e].replay_index - n;
    end;
    if node[e].replay_index >= node[e].fill then
      stop_replay(e);
    end;
  end;
end;

-- RULES

ruleset e: end_t do

  rule "new TLP from the transaction layer"
    e = Sender & !recovery & !node[e].replaying & node[e].fill < BufTlps
    & node[e].fill < Window & tlp_link[e].fill < LinkSlots
  ==>
  var
    t: tlp_t;
  begin
    t.seq := node[e].next_tx_seq;
    t.id := node[e].next_id;
    node[e].buffer[node[e].fill] := t;
    node[e].fill := node[e].fill + 1;
    node[e].next_tx_seq := seq_add(node[e].next_tx_seq, 1);
    node[e].next_id := id_add(node[e].next_id, 1);
    tlp_push(e, t);
  end;

  rule "resend the next TLP of a replay"
    !recovery & node[e].replaying & tlp_link[e].fill < LinkSlots
  ==>
  begin
    tlp_push(e, node[e].buffer[node[e].replay_index]);
    node[e].replay_index := node[e].replay_index + 1;
    if node[e].replay_index = node[e].fill then
      stop_replay(e);
    end;
  end;

  -- REPLAY_TIMER runs only while TLPs are unacknowledged, and is held in
  -- Recovery. Its expiry is left free in time.
  rule "replay timer expires"
    !recovery & node[e].fill > 0
  ==>
  begin
    start_replay(e);
  end;

  -- The AckNak latency timer is left free in time, so ACKs coalesce.
  rule "send the ACK or NAK that is due"
    !recovery & node[e].owe != OweNone & dllp_link[e].fill < LinkSlots
  ==>
  var
    d: dllp_t;
  begin
    d.kind := (node[e].owe = OweNak) ? DllpNak : DllpAck;
    d.seq := seq_add(node[e].next_rcv_seq, SeqCount - 1);
    dllp_push(e, d);
    node[e].owe := OweNone;
  end;

  ruleset fate: tlp_fate_e do
    rule "TLP arrives"
      !recovery & exists o: end_t do o != e & tlp_link[o].fill > 0 endexists
    ==>
    var
      t: tlp_t;
      behind: seq_t;
    begin
      for o: end_t do
        if o != e then
          t := tlp_link[o].slot[0];
          tlp_pop(o);
        end;
      end;

      switch fate
      case TlpLost, TlpNullified:
        -- a lost TLP is never seen, and a nullified one is dropped silently

      case TlpBadLcrc:
        if !node[e].nak_scheduled then
          node[e].nak_scheduled := true;
          node[e].owe := OweNak;
        end;

      case TlpGood:
        behind := seq_diff(node[e].next_rcv_seq, t.seq);
        if behind = 0 then
          if t.id != node[e].expect_id then
            error "TLP delivered out of order, twice or after a loss";
          end;
          node[e].expect_id := id_add(node[e].expect_id, 1);
          node[e].next_rcv_seq := seq_add(node[e].next_rcv_seq, 1);
          node[e].nak_scheduled := false;
          -- a NAK not yet sent gives way to the ACK
          node[e].owe := OweAck;
        elsif behind <= SeqCount / 2 then
          -- A duplicate, acknowledged at once. Half the sequence space
          -- behind is still a duplicate, because a whole window can have
          -- arrived with every ACK lost.
          if node[e].owe = OweNone then
            node[e].owe := OweAck;
          end;
        else
          if !node[e].nak_scheduled then
            node[e].nak_scheduled := true;
            node[e].owe := OweNak;
          end;
        end;
      end;
    end;
  end;

  ruleset fate: dllp_fate_e do
    rule "ACK or NAK arrives"
      !recovery & exists o: end_t do o != e & dllp_link[o].fill > 0 endexists
    ==>
    var
      d: dllp_t;
    begin
      for o: end_t do
        if o != e then
          d := dllp_link[o].slot[0];
          dllp_pop(o);
        end;
      end;

      -- a bad DLLP CRC drops the DLLP like a loss
      if fate = DllpGood then
        if seq_diff(d.seq, node[e].ackd_seq) > node[e].fill then
          -- Data Link Protocol Error, ignored, but a correct partner never
          -- sends one
          error "ACK or NAK outside ACKD_SEQ and the unacknowledged TLPs";
        end;
        purge(e, d.seq);
        if d.kind = DllpNak then
          start_replay(e);
        end;
      end;
    end;
  end;

end;

-- The retrain takes every packet on the link with it. Both ends keep their
-- data link state.
rule "retrain ends"
  recovery
==>
begin
  for e: end_t do
    tlp_link[e].fill := 0;
    undefine tlp_link[e].slot;
    dllp_link[e].fill := 0;
    undefine dllp_link[e].slot;
  end;
  recovery := false;
end;

startstate "link up"
begin
  for e: end_t do
    node[e].next_tx_seq := 0;
    node[e].ackd_seq := SeqCount - 1;
    node[e].fill := 0;
    undefine node[e].buffer;
    stop_replay(e);
    node[e].replay_num := 0;
    node[e].next_id := 0;
    node[e].next_rcv_seq := 0;
    node[e].nak_scheduled := false;
    node[e].owe := OweNone;
    node[e].expect_id := 0;
    tlp_link[e].fill := 0;
    undefine tlp_link[e].slot;
    dllp_link[e].fill := 0;
    undefine dllp_link[e].slot;
  end;
  recovery := false;
end;

-- PROPERTIES

invariant "the replay buffer holds at most its TLPs"
  forall e: end_t do node[e].fill <= BufTlps endforall;

invariant "unacknowledged TLPs fit the window"
  forall e: end_t do
    node[e].fill <= Window
    & seq_diff(node[e].next_tx_seq, node[e].ackd_seq) = node[e].fill + 1
  endforall;

invariant "the buffer holds the unacknowledged TLPs in order"
  forall e: end_t do
    forall i: fill_t do
      i >= node[e].fill
      | (node[e].buffer[i].seq = seq_add(node[e].ackd_seq, i + 1)
         & node[e].buffer[i].id = id_add(node[e].next_id, IdCount - node[e].fill + i))
    endforall
  endforall;

-- A TLP leaves the buffer only once the far end has delivered it.
invariant "no TLP is acknowledged before its delivery"
  forall e: end_t do
    forall o: end_t do
      o = e | id_diff(node[e].next_id, node[o].expect_id) <= node[e].fill
    endforall
  endforall;

liveness "every TLP sent can be acknowledged"
  forall e: end_t do node[e].fill = 0 endforall;
