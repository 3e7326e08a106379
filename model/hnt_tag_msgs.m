-- Read tags, completions, timeout, FLR and tag reuse as messages.

const
  NumTags: 2;
  NumStreams: 2;
  MaxParts: 2;        -- completions per read
  LogUnits: 3;        -- completion log lines, one line per completion
  SeqCount: 4;        -- read numbers per stream, modulo
  UseCount: 4;        -- uses of one tag, modulo
  HostSlots: 4;

type
  tag_t: 0..NumTags-1;
  stream_t: 0..NumStreams-1;
  size_t: 1..MaxParts;
  count_t: 0..MaxParts;
  seq_t: 0..SeqCount-1;
  use_t: 0..UseCount-1;
  units_t: 0..LogUnits;
  slot_t: 0..HostSlots-1;
  depth_t: 0..NumTags;

  tag_state_e: enum {
    TagFree,
    TagQueued,      -- reserved, read TLP waiting in the transmit queue
    TagSent,        -- timer running
    TagDone,        -- every completion accepted, waiting for the reader
    TagFailed,      -- error status, poisoned data, waiting for the reader
    TagTimedOut,    -- timer expired, waiting for the reader
    TagQuarantine   -- retired, out of the free pool
  };

  tx_state_e: enum { TxIdle, TxQueued, TxStarted };

  cpl_kind_e: enum { CplData, CplPoisoned, CplStatus, CplNone };

  -- tag table entry; use and seq are ghost fields the design never reads
  tag_entry_t: record
    state: tag_state_e;
    stream: stream_t;
    size: size_t;
    got: count_t;       -- completions accepted
    more: boolean;      -- a failed read may still receive completions
    use: use_t;
    seq: seq_t;
  end;

  tx_entry_t: record
    state: tx_state_e;
    use: use_t;
    size: size_t;
  end;

  -- a read request that reached the host
  host_slot_t: record
    valid: boolean;
    tag: tag_t;
    use: use_t;
    size: size_t;
    sent: count_t;
  end;

  stream_queue_t: record
    count: depth_t;
    tags: array [0..NumTags-1] of tag_t;
  end;

var
  entry: array [tag_t] of tag_entry_t;
  tx: array [tag_t] of tx_entry_t;
  host: array [slot_t] of host_slot_t;
  order: array [stream_t] of stream_queue_t;
  free_units: units_t;
  issued: array [stream_t] of seq_t;
  delivered: array [stream_t] of seq_t;
  last_use: array [tag_t] of use_t;

-- HELPERS

procedure clear_entry(t: tag_t);
begin
  undefine entry[t].stream;
  undefine entry[t].size;
  undefine entry[t].got;
  undefine entry[t].more;
  undefine entry[t].seq;
  undefine entry[t].use;
end;

function holds_space(t: tag_t): boolean;
begin
  return entry[t].state = TagQueued | entry[t].state = TagSent | entry[t].state = TagDone
         | entry[t].state = TagFailed | entry[t].state = TagTimedOut;
end;

function traffic_alive(t: tag_t): boolean;
begin
  if tx[t].state != TxIdle then
    return true;
  end;
  for h: slot_t do
    if host[h].valid & host[h].tag = t then
      return true;
    end;
  end;
  return false;
end;

procedure host_remove(h: slot_t);
begin
  host[h].valid := false;
  undefine host[h].tag;
  undefine host[h].use;
  undefine host[h].size;
  undefine host[h].sent;
end;

-- The tag table receives one completion. Only tag, part, byte count and
-- status are visible to it; use is the ghost identity of the read.
procedure receive(t: tag_t; part: count_t; remaining: count_t; kind: cpl_kind_e; use: use_t);
var last: boolean;
begin
  last := (remaining = 1) | kind = CplStatus;
  switch entry[t].state
  case TagSent:
    if use != entry[t].use then
      error "a completion of an earlier use reached a reused tag";
    end;
    if kind = CplStatus then
      entry[t].state := TagFailed;
      entry[t].more := false;
    elsif part = entry[t].got & remaining = entry[t].size - entry[t].got then
      entry[t].got := entry[t].got + 1;
      if kind = CplPoisoned then
        entry[t].state := TagFailed;
        entry[t].more := !last;
      elsif entry[t].got = entry[t].size then
        entry[t].state := TagDone;
        undefine entry[t].more;
      end;
    else
      error "a legal completion failed the check";
    end;
  case TagFailed:
    if !entry[t].more then
      error "completion after the last one of a failed read";
    end;
    if use != entry[t].use then
      error "a completion of an earlier use reached a failed read";
    end;
    entry[t].more := !last;
  case TagTimedOut, TagQuarantine:
    -- dropped without an error
  else
    error "completion the tag does not expect";
  end;
end;

-- RULES

ruleset s: stream_t; t: tag_t; size: size_t do
  rule "issue read"
    entry[t].state = TagFree & free_units >= size & order[s].count < NumTags
  ==>
  begin
    if tx[t].state != TxIdle then
      error "transmit entry of a free tag still busy";
    end;
    last_use[t] := (last_use[t] + 1) % UseCount;
    entry[t].state := TagQueued;
    entry[t].stream := s;
    entry[t].size := size;
    entry[t].got := 0;
    undefine entry[t].more;
    entry[t].use := last_use[t];
    entry[t].seq := issued[s];
    issued[s] := (issued[s] + 1) % SeqCount;
    free_units := free_units - size;
    order[s].tags[order[s].count] := t;
    order[s].count := order[s].count + 1;
    tx[t].state := TxQueued;
    tx[t].use := last_use[t];
    tx[t].size := size;
  end;
end;

ruleset t: tag_t do
  rule "read TLP starts"
    tx[t].state = TxQueued
  ==>
  begin
    tx[t].state := TxStarted;
  end;

  -- The report that the TLP has left reaches the tag table before any
  -- completion for it can, so both happen in one step.
  rule "read TLP sent"
    tx[t].state = TxStarted
  ==>
  var slot: slot_t; found: boolean;
  begin
    found := false;
    for h: slot_t do
      if !found & !host[h].valid then
        slot := h;
        found := true;
      end;
    end;
    if !found then
      error "more reads at the host than tags can explain";
    end;
    host[slot].valid := true;
    host[slot].tag := t;
    host[slot].use := tx[t].use;
    host[slot].size := tx[t].size;
    switch entry[t].state
    case TagQueued:
      if entry[t].use != tx[t].use then
        error "sent report for an earlier use";
      end;
      entry[t].state := TagSent;
    case TagQuarantine:
      -- retired by FLR after the TLP started, which is finished anyway
    else
      error "sent report the tag does not expect";
    end;
    host[slot].sent := 0;
    tx[t].state := TxIdle;
    undefine tx[t].use;
    undefine tx[t].size;
  end;

  rule "completion timeout"
    entry[t].state = TagSent
  ==>
  begin
    entry[t].state := TagTimedOut;
  end;

  rule "quarantine ends"
    entry[t].state = TagQuarantine & !traffic_alive(t)
  ==>
  begin
    entry[t].state := TagFree;
    clear_entry(t);
  end;
end;

-- The host answers in address order per read, in any order across reads,
-- and at any delay.
ruleset h: slot_t; kind: cpl_kind_e do
  rule "host answers"
    host[h].valid & (kind != CplStatus | host[h].sent = 0)
  ==>
  var t: tag_t; part: count_t; remaining: count_t; use: use_t;
  begin
    t := host[h].tag;
    use := host[h].use;
    part := host[h].sent;
    remaining := host[h].size - host[h].sent;
    if kind = CplNone then
      host_remove(h);
    else
      host[h].sent := host[h].sent + 1;
      if kind = CplStatus | host[h].sent = host[h].size then
        host_remove(h);
      end;
      receive(t, part, remaining, kind, use);
    end;
  end;
end;

ruleset s: stream_t do
  rule "reader delivers"
    order[s].count > 0
    & (entry[order[s].tags[0]].state = TagDone | entry[order[s].tags[0]].state = TagFailed
       | entry[order[s].tags[0]].state = TagTimedOut)
  ==>
  var t: tag_t;
  begin
    t := order[s].tags[0];
    if entry[t].seq != delivered[s] then
      error "stream delivered out of request order";
    end;
    if entry[t].state = TagDone & entry[t].got != entry[t].size then
      error "read delivered without all its data";
    end;
    delivered[s] := (delivered[s] + 1) % SeqCount;
    free_units := free_units + entry[t].size;
    if entry[t].state = TagDone | (entry[t].state = TagFailed & !entry[t].more) then
      entry[t].state := TagFree;
      clear_entry(t);
    else
      entry[t].state := TagQuarantine;
      clear_entry(t);
    end;
    for i: 0..NumTags-2 do
      if i + 1 < order[s].count then
        order[s].tags[i] := order[s].tags[i + 1];
      else
        undefine order[s].tags[i];
      end;
    end;
    undefine order[s].tags[NumTags - 1];
    order[s].count := order[s].count - 1;
  end;
end;

rule "function level reset"
  true
==>
begin
  for t: tag_t do
    if tx[t].state = TxQueued then
      tx[t].state := TxIdle;
      undefine tx[t].use;
      undefine tx[t].size;
    end;
    if entry[t].state != TagFree then
      entry[t].state := TagQuarantine;
      clear_entry(t);
    end;
  end;
  for s: stream_t do
    order[s].count := 0;
    undefine order[s].tags;
    delivered[s] := issued[s];
  end;
  free_units := LogUnits;
end;

startstate "reset"
begin
  for t: tag_t do
    entry[t].state := TagFree;
    clear_entry(t);
    tx[t].state := TxIdle;
    undefine tx[t].use;
    undefine tx[t].size;
    last_use[t] := 0;
  end;
  for h: slot_t do
    host_remove(h);
  end;
  for s: stream_t do
    order[s].count := 0;
    undefine order[s].tags;
    issued[s] := 0;
    delivered[s] := 0;
  end;
  free_units := LogUnits;
end;

-- PROPERTIES

function reserved_units(): units_t;
var total: 0..LogUnits * NumTags;
begin
  total := 0;
  for t: tag_t do
    if holds_space(t) then
      total := total + entry[t].size;
    end;
  end;
  return total;
end;

function order_places(t: tag_t): 0..NumTags * NumStreams;
var total: 0..NumTags * NumStreams;
begin
  total := 0;
  for s: stream_t do
    for i: 0..NumTags-1 do
      if i < order[s].count then
        if order[s].tags[i] = t then
          total := total + 1;
        end;
      end;
    end;
  end;
  return total;
end;

function live_uses(t: tag_t): 0..HostSlots + 1;
var total: 0..HostSlots + 1;
begin
  total := 0;
  for h: slot_t do
    if host[h].valid then
      if host[h].tag = t then
        total := total + 1;
      end;
    end;
  end;
  if tx[t].state != TxIdle then
    total := total + 1;
  end;
  return total;
end;

invariant "log reservations add up"
  free_units + reserved_units() = LogUnits;

invariant "a tag waits in one stream order while it holds space"
  forall t: tag_t do
    order_places(t) = (holds_space(t) ? 1 : 0)
  endforall;

invariant "reads in flight match the stream counters"
  forall s: stream_t do
    (delivered[s] + order[s].count) % SeqCount = issued[s]
  endforall;

invariant "at most one live use per tag"
  forall t: tag_t do
    live_uses(t) <= 1
  endforall;

liveness "every read can finish and every tag come free"
  forall t: tag_t do entry[t].state = TagFree endforall
  & forall s: stream_t do order[s].count = 0 endforall;
