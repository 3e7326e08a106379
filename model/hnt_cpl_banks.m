-- Completion log banks: bank rate of the write buffer drain and the grant rule.

const
  NumBanks: 3;
  BankLines: 2;       -- lines of one bank
  NumLines: 6;        -- NumBanks * BankLines
  DrainMax: 2;        -- lines drained per cycle, one per bank
  ArriveMax: 2;       -- lines arriving per cycle
  BufDepth: 2;        -- ArriveMax: the drain must keep up every cycle
  NumTags: 3;
  MaxChunks: 2;       -- lines of one read
  BudgetMax: 16;

type
  tag_t: scalarset(NumTags);
  bank_t: scalarset(NumBanks);
  free_t: 0..BankLines;
  lines_t: 0..NumLines;
  chunk_t: 0..MaxChunks;
  size_t: 1..MaxChunks;
  slot_t: 0..BufDepth - 1;
  fill_t: 0..BufDepth;
  step_t: 0..ArriveMax;
  budget_t: -BudgetMax..BudgetMax;
  sum_t: 0..4 * NumLines + 8;

  -- Live: granted, lines arriving and chained. Failed: its lines still
  -- arrive but need no bank, and it holds its reservation. Done: every beat
  -- read, the last one not yet accepted.
  tag_e: enum { TagFree, TagLive, TagFailed, TagDone };

  phase_e: enum { PhDrain, PhRead, PhGrant, PhArrive };

  tag_state_t: record
    state: tag_e;
    chunks: chunk_t;    -- lines reserved
    arrived: chunk_t;   -- lines put into the buffer
    held: array [bank_t] of chunk_t;  -- chained lines not yet read, per bank
    read: chunk_t;      -- lines read out
    settle: 0..2;       -- cycles since the last beat was read
  end;

var
  phase: phase_e;
  free: array [bank_t] of free_t;      -- free lines per bank, as the drain sees them
  back1: array [bank_t] of 0..1;       -- lines read last cycle, on their way back
  back2: array [bank_t] of 0..1;
  used: array [bank_t] of boolean;     -- bank written in this cycle
  tags: array [tag_t] of tag_state_t;
  buf: array [slot_t] of tag_t;
  fill: fill_t;
  drained: step_t;
  arrived: step_t;
  reserved: lines_t;                   -- lines reserved by granted reads
  -- grant rule pipeline
  snap_m: sum_t;                       -- taken at the start of this cycle
  snap_l: sum_t;
  s1_m: sum_t;                         -- taken at the start of the last cycle
  s1_l: sum_t;
  s2_m: sum_t;
  s2_adj: budget_t;
  s3_m: sum_t;
  s3_adj: budget_t;
  budget: budget_t;
  granted: chunk_t;                    -- lines granted in this cycle
  granted_last: chunk_t;
  released: lines_t;                   -- reservations released in this cycle
  released_last: lines_t;

-- HELPERS

function total_free(): lines_t;
var n: lines_t;
begin
  n := 0;
  for b: bank_t do
    n := n + free[b];
  end;
  return n;
end;

function in_transit(): lines_t;
var n: lines_t;
begin
  n := 0;
  for b: bank_t do
    n := n + back1[b] + back2[b];
  end;
  return n;
end;

-- g(k): lines that k cycles of drain can place, one per bank a cycle
function reach(k: sum_t): sum_t;
var n: sum_t;
begin
  n := 0;
  for b: bank_t do
    if free[b] < k then
      n := n + free[b];
    else
      n := n + k;
    end;
  end;
  return n;
end;

-- Reference: the most lines that can be outstanding with the drain placing
-- DrainMax a cycle until they run out, the smallest g(k) below DrainMax * k
function most_lines_reference(): sum_t;
var m: sum_t;
    found: boolean;
begin
  found := false;
  m := 0;
  for k: 1..NumLines + 1 do
    if !found & reach(k) < DrainMax * k then
      m := reach(k);
      found := true;
    end;
  end;
  if !found then
    error "no bound on outstanding lines";
  end;
  return m;
end;

-- Design: with S_j the free lines outside the j fullest banks, the bound is
-- the least of S_j + j * (floor(S_j / (DrainMax - j)) + 1) for j below
-- DrainMax
function most_lines(): sum_t;
var taken: array [bank_t] of boolean;
    rest: sum_t;
    cand: sum_t;
    m: sum_t;
    best: free_t;
    pick: bank_t;
    any: boolean;
begin
  for b: bank_t do
    taken[b] := false;
  end;
  rest := total_free();
  m := rest;
  for j: 1..DrainMax - 1 do
    any := false;
    best := 0;
    for b: bank_t do
      if !taken[b] & (!any | free[b] > best) then
        best := free[b];
        pick := b;
        any := true;
      end;
    end;
    taken[pick] := true;
    rest := rest - best;
    cand := rest + j * ((rest / (DrainMax - j)) + 1);
    if cand < m then
      m := cand;
    end;
  end;
  return m;
end;

function outstanding_estimate(): sum_t;
begin
  return total_free() + in_transit() + reserved - NumLines;
end;

function in_buffer(t: tag_t): boolean;
begin
  for i: slot_t do
    if i < fill then
      if buf[i] = t then
        return true;
      end;
    end;
  end;
  return false;
end;

function chained(t: tag_t): chunk_t;
var n: chunk_t;
begin
  n := 0;
  for b: bank_t do
    n := n + tags[t].held[b];
  end;
  return n + tags[t].read;
end;

-- lines of live reads that still need a bank
function pending(): sum_t;
var n: sum_t;
begin
  n := 0;
  for t: tag_t do
    if tags[t].state = TagLive then
      n := n + tags[t].chunks - chained(t);
    end;
  end;
  return n;
end;

function drain_ready(): boolean;
begin
  return fill > 0 & drained < DrainMax;
end;

function head_kept(): boolean;
begin
  return tags[buf[0]].state = TagLive;
end;

procedure pop_buffer();
begin
  for i: slot_t do
    if i + 1 < fill then
      buf[i] := buf[i + 1];
    else
      undefine buf[i];
    end;
  end;
  fill := fill - 1;
  drained := drained + 1;
end;

procedure clear_tag(var st: tag_state_t);
begin
  st.state := TagFree;
  undefine st.chunks;
  undefine st.arrived;
  for b: bank_t do
    undefine st.held[b];
  end;
  undefine st.read;
  undefine st.settle;
end;

procedure release(t: tag_t);
begin
  reserved := reserved - tags[t].chunks;
  released := released + tags[t].chunks;
  clear_tag(tags[t]);
end;

procedure last_beat(t: tag_t);
begin
  tags[t].state := TagDone;
  tags[t].settle := 0;
end;

-- RULES
-- One cycle runs the phases in turn. Every decision of a cycle uses the
-- state that the cycle starts with, as the registers of the design do.

-- DRAIN: lines leave in order, each line of a live read into the bank with
-- the most free lines among those not yet written this cycle. Ties are
-- free, which covers the reader's preference and the round robin.
ruleset b: bank_t do
  rule "drain a line into a fullest bank"
    phase = PhDrain & drain_ready() & head_kept() & !used[b] & free[b] > 0 &
    forall c: bank_t do used[c] | free[c] <= free[b] end
  ==>
  var t: tag_t;
  begin
    t := buf[0];
    used[b] := true;
    free[b] := free[b] - 1;
    tags[t].held[b] := tags[t].held[b] + 1;
    pop_buffer();
  end;
endruleset;

rule "drop a line of a read that is not live"
  phase = PhDrain & drain_ready() & !head_kept()
==>
begin
  pop_buffer();
end;

rule "drain ends"
  phase = PhDrain &
  (!drain_ready() | (head_kept() & forall b: bank_t do used[b] | free[b] = 0 end))
==>
begin
  if drain_ready() then
    error "a ready line finds no bank";
  end;
  for b: bank_t do
    used[b] := false;
  end;
  drained := 0;
  phase := PhRead;
end;

-- READ: the application takes one line of a finished read, in any order
-- across reads. The line goes back to its bank two cycles later. The
-- reservation is released when the last beat is accepted, here exactly two
-- cycles after its line was read, the earliest the design allows.
ruleset t: tag_t; b: bank_t do
  rule "read a line"
    phase = PhRead &
    ((tags[t].state = TagLive & tags[t].arrived = tags[t].chunks & chained(t) = tags[t].chunks &
      !in_buffer(t)) |
     tags[t].state = TagFailed) &
    tags[t].held[b] > 0
  ==>
  begin
    tags[t].held[b] := tags[t].held[b] - 1;
    tags[t].read := tags[t].read + 1;
    back1[b] := 1;
    if forall c: bank_t do tags[t].held[c] = 0 end then
      last_beat(t);
    end;
    phase := PhGrant;
  end;
endruleset;

ruleset t: tag_t do
  rule "deliver a failed read with no line left"
    phase = PhRead & tags[t].state = TagFailed & forall c: bank_t do tags[t].held[c] = 0 end
  ==>
  begin
    last_beat(t);
    phase := PhGrant;
  end;

  rule "read fails"
    phase = PhRead & tags[t].state = TagLive
  ==>
  begin
    tags[t].state := TagFailed;
    phase := PhGrant;
  end;

endruleset;

rule "no read"
  phase = PhRead
==>
begin
  phase := PhGrant;
end;

-- GRANT: the reservation rule and the bank rule from the pipelined budget
ruleset t: tag_t; n: size_t do
  rule "grant a read"
    phase = PhGrant & tags[t].state = TagFree & !in_buffer(t) &
    reserved + n <= NumLines & n <= budget - granted_last
  ==>
  begin
    tags[t].state := TagLive;
    tags[t].chunks := n;
    tags[t].arrived := 0;
    for b: bank_t do
      tags[t].held[b] := 0;
    end;
    tags[t].read := 0;
    reserved := reserved + n;
    granted := n;
    phase := PhArrive;
  end;
endruleset;

rule "no grant"
  phase = PhGrant
==>
begin
  granted := 0;
  phase := PhArrive;
end;

-- ARRIVE: up to ArriveMax lines of any reads with lines to come
ruleset t: tag_t do
  rule "a line arrives"
    phase = PhArrive & arrived < ArriveMax &
    (tags[t].state = TagLive | tags[t].state = TagFailed) &
    tags[t].arrived < tags[t].chunks
  ==>
  begin
    if fill = BufDepth then
      error "write buffer overflow";
    end;
    buf[fill] := t;
    fill := fill + 1;
    tags[t].arrived := tags[t].arrived + 1;
    arrived := arrived + 1;
  end;
endruleset;

-- END OF CYCLE: lines read come back, the budget pipeline moves on. A
-- snapshot's bound is the budget three cycles later, less every grant since
-- and plus the releases of its first two cycles, each correction taken from
-- the last cycle's grant and release as the registers hold them.
rule "cycle ends"
  phase = PhArrive
==>
begin
  if s3_m - s3_adj - granted_last < -BudgetMax | s3_m - s3_adj - granted_last > BudgetMax then
    error "budget out of the model's range";
  end;
  budget := s3_m - s3_adj - granted_last;
  for t: tag_t do
    if tags[t].state = TagDone then
      if tags[t].settle = 2 then
        release(t);
      end;
    end;
  end;
  s3_m := s2_m;
  s3_adj := s2_adj + granted_last - released_last;
  s2_m := s1_m;
  s2_adj := s1_l + granted_last - released_last;
  s1_m := snap_m;
  s1_l := snap_l;
  granted_last := granted;
  granted := 0;
  released_last := released;
  released := 0;
  arrived := 0;
  for t: tag_t do
    if tags[t].state = TagDone then
      if tags[t].settle < 2 then
        tags[t].settle := tags[t].settle + 1;
      end;
    end;
  end;
  for b: bank_t do
    free[b] := free[b] + back2[b];
    back2[b] := back1[b];
    back1[b] := 0;
  end;
  -- snapshot of the next cycle's starting state
  snap_m := most_lines();
  snap_l := outstanding_estimate();
  if snap_m != most_lines_reference() then
    error "closed form of the bound differs from its definition";
  end;
  phase := PhDrain;
end;

startstate
begin
  phase := PhDrain;
  for b: bank_t do
    free[b] := BankLines;
    back1[b] := 0;
    back2[b] := 0;
    used[b] := false;
  end;
  for t: tag_t do
    clear_tag(tags[t]);
  end;
  for i: slot_t do
    undefine buf[i];
  end;
  fill := 0;
  drained := 0;
  arrived := 0;
  reserved := 0;
  snap_m := NumLines;
  snap_l := 0;
  s1_m := NumLines;
  s1_l := 0;
  s2_m := NumLines;
  s2_adj := 0;
  s3_m := NumLines;
  s3_adj := 0;
  budget := NumLines;
  granted := 0;
  granted_last := 0;
  released := 0;
  released_last := 0;
end;

-- INVARIANTS

invariant "free lines never exceed the log"
  total_free() + in_transit() <= NumLines;

invariant "the estimate covers the lines still to be placed"
  phase != PhDrain | pending() <= outstanding_estimate();
