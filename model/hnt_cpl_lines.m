-- Completion log lines: write buffer, free lines, tag chains and the reader.

const
  NumTags: 3;
  NumLines: 4;
  MaxChunks: 2;       -- lines of one read
  BufDepth: 3;

type
  tag_t: scalarset(NumTags);
  line_t: scalarset(NumLines);
  chunk_t: 0..MaxChunks;
  slot_t: 0..BufDepth-1;
  fill_t: 0..BufDepth;
  lines_t: 0..NumLines;

  tag_e: enum { TagFree, TagLive, TagDelivering };

  tag_state_t: record
    state: tag_e;
    use: boolean;        -- flips at every grant
    quar: boolean;       -- retired with a completion in flight
    chunks: chunk_t;     -- lines reserved
    sent: chunk_t;       -- completions the host has sent, one line each
    done: boolean;       -- every completion committed
    failed: boolean;
    chained: chunk_t;
    first: line_t;
    last: line_t;
  end;

  -- a line in the write buffer, with its ghost position in the read
  entry_t: record
    tag: tag_t;
    use: boolean;
    chunk: chunk_t;
    final: boolean;      -- its completion has ended
  end;

  -- ghost contents of a log line
  line_state_t: record
    busy: boolean;
    tag: tag_t;
    use: boolean;
    chunk: chunk_t;
    next: line_t;        -- design: next line of the chain
  end;

var
  chain_busy: boolean;   -- a drained line waits to be chained or given back
  chain_entry: entry_t;
  chain_line: line_t;
  tags: array [tag_t] of tag_state_t;
  lines: array [line_t] of line_state_t;
  buf: array [slot_t] of entry_t;
  fill: fill_t;
  open: boolean;         -- the youngest entry belongs to a completion not yet ended
  unreserved: lines_t;
  reading: boolean;      -- the reader walks one tag
  rd_tag: tag_t;
  rd_beat: chunk_t;
  rd_next: line_t;       -- next line, taken when the previous one was read

-- HELPERS

procedure clear_entry(var e: entry_t);
begin
  undefine e.tag;
  undefine e.use;
  undefine e.chunk;
  undefine e.final;
end;

procedure clear_line(var l: line_state_t);
begin
  l.busy := false;
  undefine l.tag;
  undefine l.use;
  undefine l.chunk;
  undefine l.next;
end;

procedure clear_tag(var st: tag_state_t);
begin
  st.state := TagFree;
  undefine st.chunks;
  undefine st.sent;
  undefine st.done;
  undefine st.failed;
  undefine st.chained;
  undefine st.first;
  undefine st.last;
end;

procedure pop_buffer();
begin
  for i: slot_t do
    if i < BufDepth - 1 then
      buf[i] := buf[i + 1];
    end;
  end;
  clear_entry(buf[BufDepth - 1]);
  fill := fill - 1;
end;

function is_chain_line(l: line_t): boolean;
begin
  if chain_busy then
    return chain_line = l;
  end;
  return false;
end;

function lines_of(t: tag_t): lines_t;
var n: lines_t;
begin
  n := 0;
  for l: line_t do
    if lines[l].busy & !is_chain_line(l) then
      if lines[l].tag = t then
        if lines[l].use = tags[t].use then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function line_owned(l: line_t): boolean;
begin
  if !lines[l].busy | is_chain_line(l) then
    return true;
  end;
  if tags[lines[l].tag].state = TagFree then
    return false;
  end;
  return tags[lines[l].tag].use = lines[l].use;
end;

function buffered(t: tag_t): boolean;
begin
  if chain_busy then
    if chain_entry.tag = t then
      return true;
    end;
  end;
  for i: slot_t do
    if i < fill then
      if buf[i].tag = t then
        return true;
      end;
    end;
  end;
  return false;
end;

function free_lines(): lines_t;
var n: lines_t;
begin
  n := 0;
  for l: line_t do
    if !lines[l].busy then
      n := n + 1;
    end;
  end;
  return n;
end;

function unwritten(): lines_t;
var n: 0..NumLines * NumTags;
begin
  n := 0;
  for t: tag_t do
    if tags[t].state = TagLive then
      if !tags[t].failed then
        n := n + tags[t].chunks - tags[t].chained;
      end;
    end;
  end;
  return n;
end;

-- RULES

ruleset t: tag_t; size: 1..MaxChunks do
  rule "grant a read"
    tags[t].state = TagFree & !tags[t].quar & unreserved >= size & !buffered(t)
  ==>
  begin
    tags[t].state := TagLive;
    tags[t].use := !tags[t].use;
    tags[t].chunks := size;
    tags[t].sent := 0;
    tags[t].done := false;
    tags[t].failed := false;
    tags[t].chained := 0;
    undefine tags[t].first;
    undefine tags[t].last;
    unreserved := unreserved - size;
  end;
endruleset;

-- The host sends the next completion of a read, one line of data. The check
-- accepts it only for a live read that has not failed and wants more.
ruleset t: tag_t do
  rule "completion starts"
    !open & fill < BufDepth & tags[t].state = TagLive & !tags[t].failed &
    tags[t].sent < tags[t].chunks
  ==>
  begin
    buf[fill].tag := t;
    buf[fill].use := tags[t].use;
    buf[fill].chunk := tags[t].sent;
    buf[fill].final := false;
    fill := fill + 1;
    open := true;
  end;
endruleset;

-- A read that timed out during the completion may already be delivered
rule "completion ends"
  open
==>
var t: tag_t;
begin
  t := buf[fill - 1].tag;
  buf[fill - 1].final := true;
  open := false;
  if tags[t].state = TagLive then
    tags[t].sent := tags[t].sent + 1;
    if tags[t].sent = tags[t].chunks then
      tags[t].done := true;
    end;
  end;
end;

-- nullified or malformed: the buffer rewinds
rule "completion dropped"
  open
==>
begin
  clear_entry(buf[fill - 1]);
  fill := fill - 1;
  open := false;
end;

-- Timeout or a failing completion; a failed read gets no more lines. Only a
-- timeout can come while a completion of the read is in flight, and it
-- retires the tag into quarantine.
ruleset t: tag_t do
  rule "read fails"
    tags[t].state = TagLive & !tags[t].failed & !tags[t].done
  ==>
  begin
    tags[t].failed := true;
    if open then
      if buf[fill - 1].tag = t then
        tags[t].quar := true;
      end;
    end;
  end;

  rule "quarantine ends"
    tags[t].state = TagFree & tags[t].quar & (!open | buf[fill - 1].tag != t)
  ==>
  begin
    tags[t].quar := false;
  end;
endruleset;

-- The oldest final line leaves the buffer. A line of a read that is live
-- and has not failed takes a free line, and any other line is dropped.
function head_kept(): boolean;
begin
  return tags[buf[0].tag].state = TagLive & !tags[buf[0].tag].failed;
end;

ruleset l: line_t do
  rule "drain a line"
    fill > 0 & buf[0].final & head_kept() & !lines[l].busy & !chain_busy
  ==>
  begin
    lines[l].busy := true;
    lines[l].tag := buf[0].tag;
    lines[l].use := buf[0].use;
    lines[l].chunk := buf[0].chunk;
    undefine lines[l].next;
    chain_busy := true;
    chain_entry := buf[0];
    chain_line := l;
    pop_buffer();
  end;
endruleset;

rule "drop a line"
  fill > 0 & buf[0].final & !head_kept()
==>
begin
  pop_buffer();
end;

rule "no free line for a drain"
  fill > 0 & buf[0].final & head_kept() & free_lines() = 0
==>
begin
  error "a line to write finds no free line";
end;

-- Next step: the line joins its read's chain
rule "chain a line"
  chain_busy
==>
var t: tag_t;
    l: line_t;
begin
  t := chain_entry.tag;
  l := chain_line;
  if tags[t].state != TagLive then
    error "line chained into a read that is no longer live";
  end;
  if tags[t].use != chain_entry.use then
    error "line of an earlier read chained into a later one";
  end;
  if chain_entry.chunk != tags[t].chained then
    error "line out of address order";
  end;
  if tags[t].chained = 0 then
    tags[t].first := l;
  else
    lines[tags[t].last].next := l;
  end;
  tags[t].last := l;
  tags[t].chained := tags[t].chained + 1;
  chain_busy := false;
  clear_entry(chain_entry);
  undefine chain_line;
end;

-- The reader starts a tag once every line is chained, or once it has failed
ruleset t: tag_t do
  rule "reader starts a read"
    !reading & tags[t].state = TagLive &
    (tags[t].failed | (tags[t].done & tags[t].chained = tags[t].chunks)) &
    !(chain_busy & chain_entry.tag = t)
  ==>
  begin
    reading := true;
    rd_tag := t;
    rd_beat := 0;
    undefine rd_next;
    tags[t].state := TagDelivering;
  end;
endruleset;

-- One beat: read and free the line of the beat if the tag has it
rule "reader delivers a beat"
  reading
==>
var l: line_t;
    t: tag_t;
begin
  t := rd_tag;
  if rd_beat < tags[t].chained then
    if rd_beat = 0 then
      l := tags[t].first;
    else
      l := rd_next;
    end;
    if !lines[l].busy | lines[l].tag != t | lines[l].use != tags[t].use |
       lines[l].chunk != rd_beat then
      error "beat reads a line of another read or chunk";
    end;
    if rd_beat + 1 < tags[t].chained then
      rd_next := lines[l].next;
    else
      undefine rd_next;
    end;
    clear_line(lines[l]);
  end;
  if rd_beat + 1 = tags[t].chunks then
    reading := false;
    undefine rd_tag;
    rd_beat := 0;
    undefine rd_next;
    unreserved := unreserved + tags[t].chunks;
    clear_tag(tags[t]);
  else
    rd_beat := rd_beat + 1;
  end;
end;

startstate
begin
  for t: tag_t do
    clear_tag(tags[t]);
    tags[t].use := false;
    tags[t].quar := false;
  end;
  for l: line_t do
    clear_line(lines[l]);
  end;
  for i: slot_t do
    clear_entry(buf[i]);
  end;
  fill := 0;
  open := false;
  chain_busy := false;
  clear_entry(chain_entry);
  undefine chain_line;
  unreserved := NumLines;
  reading := false;
  undefine rd_tag;
  rd_beat := 0;
  undefine rd_next;
end;

-- INVARIANTS

invariant "a line holds data of one live read"
  forall l: line_t do
    line_owned(l)
  end;

invariant "chained lines are the lines a read holds"
  forall t: tag_t do
    (tags[t].state = TagLive) -> lines_of(t) = tags[t].chained
  end;

invariant "a free tag holds no line"
  forall t: tag_t do
    tags[t].state = TagFree -> lines_of(t) = 0
  end;

invariant "lines still to be written have room"
  unwritten() + (NumLines - free_lines()) <= NumLines + (chain_busy ? 1 : 0);

-- A line drained for a read that has ended borrows a free line for a step
invariant "reservations cover the written lines"
  NumLines - free_lines() <= NumLines - unreserved + (chain_busy ? 1 : 0);
