-- Replay unit pipeline, cycle by cycle: lane ring, record table, ACK purge,
-- NAK restart and the read pipeline to the PHY port.

const
  SeqCount: 8;        -- sequence numbers, modulo
  Window: 4;          -- half of SeqCount
  RingLanes: 8;       -- two banks, even and odd lanes
  Records: 4;         -- record table, indexed by sequence number modulo Records
  ShortLen: 1;        -- TLPs of 1 to ShortLen lanes
  LongLen: 6;         -- and of LongLen lanes, longer than the read pipeline
  BeatLanes: 2;
  QueueBeats: 3;      -- replay queue after the RAM output

type
  seq_t: 0..SeqCount-1;
  lane_t: 0..RingLanes-1;
  free_t: 0..RingLanes;
  rec_t: 0..Records-1;
  len_t: 1..LongLen;
  index_t: 0..LongLen-1;
  slot_t: 0..BeatLanes-1;
  queue_t: 0..QueueBeats-1;
  queue_fill_t: 0..QueueBeats;
  offset_t: 0..Window;

  replay_e: enum { ReplayIdle, ReplayWait, ReplayRun };
  dllp_e: enum { DllpNone, DllpAck, DllpNak };

  -- what a lane holds: the ghost of its data, written with the lane
  lane_data_t: record
    seq: seq_t;
    index: index_t;
  end;

  -- a lane in flight: the tag the read pointer gave it and the data read
  flight_t: record
    valid: boolean;
    tag: lane_data_t;
    last: boolean;
    data: lane_data_t;
  end;

  beat_t: array [slot_t] of flight_t;

  record_t: record
    first: lane_t;
    last: lane_t;
  end;

var
  -- ring and record table
  ring: array [lane_t] of lane_data_t;
  held: array [lane_t] of boolean;         -- ghost: lane belongs to an unacknowledged TLP
  records: array [rec_t] of record_t;
  write_lane: lane_t;
  ackd_seq: seq_t;
  next_tx_seq: seq_t;

  -- new TLP from the framer, written to the ring as it goes to the PHY
  new_open: boolean;
  new_seq: seq_t;
  new_index: index_t;
  new_len: len_t;

  -- replay control and read pointer
  replay: replay_e;
  read_seq: seq_t;                         -- next TLP to read at a boundary
  read_open: boolean;                      -- the pointer is inside a TLP
  read_cur: seq_t;
  read_lane: lane_t;
  read_index: index_t;
  read_last: lane_t;
  restart_after: boolean;                  -- restart once the current TLP is read

  -- read pipeline: macro output, replay queue, PHY output register
  macro: beat_t;
  queue: array [queue_t] of beat_t;
  queue_fill: queue_fill_t;
  out: beat_t;

  -- ghosts: PHY stream, order after a NAK, the partner
  phy_open: boolean;
  phy_seq: seq_t;
  phy_next: index_t;
  expect_seq: seq_t;                       -- next unacknowledged TLP due on the PHY
  partner_next: seq_t;                     -- partner's NEXT_RCV_SEQ

-- HELPERS

function seq_add(s: seq_t; n: 0..SeqCount): seq_t;
begin
  return (s + n) % SeqCount;
end;

function seq_diff(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SeqCount - b) % SeqCount;
end;

function lane_add(l: lane_t; n: 0..RingLanes): lane_t;
begin
  return (l + n) % RingLanes;
end;

function lane_diff(a: lane_t; b: lane_t): lane_t;
begin
  return (a + RingLanes - b) % RingLanes;
end;

function outstanding(): seq_t;
begin
  return seq_diff(next_tx_seq, seq_add(ackd_seq, 1));
end;

-- s is sent and not acknowledged
function unacked(s: seq_t): boolean;
begin
  return seq_diff(s, seq_add(ackd_seq, 1)) < outstanding();
end;

function free_lanes(): free_t;
var
  oldest: lane_t;
begin
  if outstanding() = 0 then
    return RingLanes;
  end;
  oldest := records[seq_add(ackd_seq, 1) % Records].first;
  if write_lane = oldest then
    return 0;
  end;
  return RingLanes - lane_diff(write_lane, oldest);
end;

procedure drop_lane(var f: flight_t);
begin
  f.valid := false;
  undefine f.tag;
  undefine f.last;
  undefine f.data;
end;

procedure clear_beat(var b: beat_t);
begin
  for k: slot_t do
    drop_lane(b[k]);
  end;
end;

function beat_empty(b: beat_t): boolean;
begin
  return forall k: slot_t do !b[k].valid endforall;
end;

-- PHY port checks on a beat as it is presented
procedure phy_present(b: beat_t);
var
  s: seq_t;
begin
  for k: slot_t do
    if b[k].valid then
      if b[k].data.seq != b[k].tag.seq | b[k].data.index != b[k].tag.index then
        error "lane on the PHY holds data of another TLP";
      end;
      s := b[k].tag.seq;
      if b[k].tag.index = 0 then
        if phy_open then
          error "TLP started on the PHY before the open one ended";
        end;
        -- acknowledged TLPs may go again, unacknowledged ones in order
        if unacked(s) then
          if seq_diff(expect_seq, seq_add(ackd_seq, 1)) > outstanding() then
            expect_seq := seq_add(ackd_seq, 1);
          end;
          if s != expect_seq then
            error "unacknowledged TLP on the PHY out of order";
          end;
          expect_seq := seq_add(s, 1);
        end;
        phy_open := true;
        phy_seq := s;
        phy_next := 0;
      end;
      if !phy_open | s != phy_seq | b[k].tag.index != phy_next then
        error "lane on the PHY out of its TLP";
      end;
      if b[k].last then
        phy_open := false;
        undefine phy_seq;
        undefine phy_next;
      else
        phy_next := phy_next + 1;
      end;
    end;
  end;
end;

-- ACK or NAK at ACKD_SEQ + offset, with the partner's number as bound
procedure apply_dllp(kind: dllp_e; offset: offset_t);
var
  s: seq_t;
  first: seq_t;
  cut: boolean;
begin
  s := seq_add(ackd_seq, offset);

  -- purge
  for i: offset_t do
    if i < offset then
      first := seq_add(ackd_seq, i + 1);
      for l: lane_t do
        if lane_diff(l, records[first % Records].first)
           <= lane_diff(records[first % Records].last, records[first % Records].first) then
          held[l] := false;
        end;
      end;
      undefine records[first % Records];
    end;
  end;
  ackd_seq := s;

  if kind = DllpNak then
    partner_next := seq_add(s, 1);
    expect_seq := seq_add(s, 1);
    if outstanding() > 0 then
      if replay = ReplayIdle then
        replay := ReplayWait;
      elsif replay = ReplayRun then
        -- Restart. In queue order, keep the lanes that continue the TLP
        -- open on the PHY and drop every lane from the first start on. A
        -- match on the sequence number is not enough, because a restart
        -- can already have read the open TLP again.
        cut := false;
        for q: queue_t do
          if q < queue_fill then
            for k: slot_t do
              if queue[q][k].valid then
                if queue[q][k].tag.index = 0 then
                  cut := true;
                end;
                if cut then
                  drop_lane(queue[q][k]);
                end;
              end;
            end;
          end;
        end;
        for k: slot_t do
          if macro[k].valid then
            if macro[k].tag.index = 0 then
              cut := true;
            end;
            if cut then
              drop_lane(macro[k]);
            end;
          end;
        end;
        -- the pointer is inside the open TLP when no start was dropped
        if read_open & !cut then
          restart_after := true;
        else
          read_open := false;
          undefine read_cur;
          undefine read_lane;
          undefine read_index;
          undefine read_last;
          read_seq := seq_add(ackd_seq, 1);
          restart_after := false;
        end;
      end;
    end;
  end;
end;

-- drop beats that the kill left empty, keeping queue order
procedure compact_queue();
var
  n: queue_fill_t;
  kept: array [queue_t] of beat_t;
begin
  n := 0;
  for q: queue_t do
    if q < queue_fill then
      if !beat_empty(queue[q]) then
        kept[n] := queue[q];
        n := n + 1;
      end;
    end;
  end;
  undefine queue;
  for q: queue_t do
    if q < n then
      queue[q] := kept[q];
    end;
  end;
  queue_fill := n;
end;

-- RULES

-- One clock. The PHY port moves, the replay queue feeds the output
-- register, the macro output enters the queue, the read pointer issues up
-- to two lanes and the framer up to two new lanes, all on the state the
-- cycle starts with. The DLLPs decoded in the cycle act at its end.
ruleset ready: boolean; new_len_choice: 0..LongLen; kind: dllp_e; offset: offset_t do
  rule "clock"
    (new_len_choice <= ShortLen | new_len_choice = LongLen)
    & (kind = DllpNone -> offset = 0)
    & offset <= seq_diff(partner_next, seq_add(ackd_seq, 1))
  ==>
  var
    out_free: boolean;
    next_out: beat_t;
    issued: beat_t;
    idle_read: boolean;
    n: seq_t;
    k: slot_t;
    port_busy: array [0..1] of boolean;
    start_ok: boolean;
    r: rec_t;
    read_room: boolean;
  begin
    -- one port per bank, shared by writes and reads
    port_busy[0] := false;
    port_busy[1] := false;
    read_room := queue_fill + (beat_empty(macro) ? 0 : 1) < QueueBeats;

    -- The replay starts in the cycle after the last lane of an open new TLP,
    -- because that lane is written to the ring in its own cycle.
    if replay = ReplayWait & !new_open then
      replay := ReplayRun;
      read_seq := seq_add(ackd_seq, 1);
      read_open := false;
      restart_after := false;
    end;

    -- PHY port; the partner takes a TLP as its last lane leaves
    out_free := ready | beat_empty(out);
    clear_beat(next_out);
    if ready then
      for k2: slot_t do
        if out[k2].valid then
          if out[k2].last & out[k2].tag.seq = partner_next then
            partner_next := seq_add(partner_next, 1);
          end;
        end;
      end;
    end;

    if out_free then
      if queue_fill > 0 then
        next_out := queue[0];
        for q: queue_t do
          if q + 1 < queue_fill then
            queue[q] := queue[q + 1];
          end;
        end;
        queue_fill := queue_fill - 1;
        undefine queue[queue_fill];
      elsif beat_empty(macro) & !(replay = ReplayRun) then
        -- new lanes: the open TLP goes on, a new one starts between TLPs
        for k2: slot_t do
          if !new_open & replay = ReplayIdle & new_len_choice > 0 then
            if outstanding() < Window & free_lanes() >= new_len_choice then
              new_open := true;
              new_seq := next_tx_seq;
              new_index := 0;
              new_len := new_len_choice;
              records[next_tx_seq % Records].first := write_lane;
              records[next_tx_seq % Records].last := lane_add(write_lane, new_len_choice - 1);
              next_tx_seq := seq_add(next_tx_seq, 1);
            end;
          end;
          if new_open then
            next_out[k2].valid := true;
            next_out[k2].tag.seq := new_seq;
            next_out[k2].tag.index := new_index;
            next_out[k2].last := new_index = new_len - 1;
            next_out[k2].data := next_out[k2].tag;
            if port_busy[write_lane % 2] then
              error "two accesses to one bank in a cycle";
            end;
            port_busy[write_lane % 2] := true;
            ring[write_lane] := next_out[k2].data;
            held[write_lane] := true;
            write_lane := lane_add(write_lane, 1);
            if new_index = new_len - 1 then
              new_open := false;
              undefine new_seq;
              undefine new_index;
              undefine new_len;
            else
              new_index := new_index + 1;
            end;
          end;
        end;
      end;
      if !beat_empty(next_out) then
        phy_present(next_out);
      end;
      out := next_out;
    end;

    -- a TLP once started must not stall for want of lanes
    if phy_open & beat_empty(out) then
      error "gap inside a TLP on the PHY port";
    end;

    -- macro output into the replay queue
    if !beat_empty(macro) then
      if queue_fill = QueueBeats then
        error "replay queue overflow";
      end;
      queue[queue_fill] := macro;
      queue_fill := queue_fill + 1;
    end;
    clear_beat(macro);

    -- read pointer, two lanes a cycle while the queue has room for them
    clear_beat(issued);
    if replay = ReplayRun & read_room then
      idle_read := false;
      for k2: slot_t do
        if !idle_read & !read_open then
          -- at a TLP boundary: skip what is acknowledged, stop when done
          n := read_seq;
          if seq_diff(n, seq_add(ackd_seq, 1)) > outstanding() then
            n := seq_add(ackd_seq, 1);
          end;
          if n = next_tx_seq then
            idle_read := true;
            -- The replay ends when its last lane has left the queue, so a
            -- NAK until then restarts it and drops the queued lanes.
            if k2 = 0 & queue_fill = 0 then
              replay := ReplayIdle;
              undefine read_seq;
            end;
          else
            r := n % Records;
            -- a second lane only from the other bank
            if port_busy[records[r].first % 2] then
              idle_read := true;
            else
              read_open := true;
              read_cur := n;
              read_lane := records[r].first;
              read_last := records[r].last;
              read_index := 0;
            end;
          end;
        end;
        if !idle_read & read_open then
          if port_busy[read_lane % 2] then
            error "two accesses to one bank in a cycle";
          end;
          port_busy[read_lane % 2] := true;
          issued[k2].valid := true;
          issued[k2].tag.seq := read_cur;
          issued[k2].tag.index := read_index;
          issued[k2].last := read_lane = read_last;
          issued[k2].data := ring[read_lane];
          if isundefined(ring[read_lane].seq) then
            error "lane read does not hold what its TLP wrote";
          end;
          if ring[read_lane].seq != read_cur | ring[read_lane].index != read_index then
            error "lane read does not hold what its TLP wrote";
          end;
          if read_lane = read_last then
            read_open := false;
            read_seq := restart_after ? seq_add(ackd_seq, 1) : seq_add(read_cur, 1);
            restart_after := false;
            undefine read_cur;
            undefine read_lane;
            undefine read_index;
            undefine read_last;
          else
            read_lane := lane_add(read_lane, 1);
            read_index := read_index + 1;
          end;
        end;
      end;
    end;
    macro := issued;

    -- the DLLPs of this cycle
    if kind != DllpNone then
      apply_dllp(kind, offset);
    end;
    compact_queue();
    if replay != ReplayRun then
      undefine read_seq;
    end;
  end;
end;

startstate "link up"
begin
  undefine ring;
  for l: lane_t do
    held[l] := false;
  end;
  undefine records;
  write_lane := 0;
  ackd_seq := SeqCount - 1;
  next_tx_seq := 0;
  new_open := false;
  undefine new_seq;
  undefine new_index;
  undefine new_len;
  replay := ReplayIdle;
  undefine read_seq;
  read_open := false;
  undefine read_cur;
  undefine read_lane;
  undefine read_index;
  undefine read_last;
  restart_after := false;
  clear_beat(macro);
  undefine queue;
  queue_fill := 0;
  clear_beat(out);
  phy_open := false;
  undefine phy_seq;
  undefine phy_next;
  expect_seq := 0;
  partner_next := 0;
end;

-- PROPERTIES

invariant "the record table holds every unacknowledged TLP"
  outstanding() <= Window & outstanding() <= Records;

function held_lanes(): free_t;
var
  n: free_t;
begin
  n := 0;
  for l: lane_t do
    if held[l] then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "free lanes are the lanes no unacknowledged TLP holds"
  free_lanes() + held_lanes() = RingLanes;

invariant "each TLP starts in the lane after the last lane of the one before"
  forall i: 0..Window-2 do
    i + 1 >= outstanding()
    | records[seq_add(ackd_seq, i + 2) % Records].first
      = lane_add(records[seq_add(ackd_seq, i + 1) % Records].last, 1)
  endforall;
