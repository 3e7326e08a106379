// Unit testbench of the tag table, completion log and reassembly.
module tb_hnt_tag_cpl;
  import hnt_pkg::*;

  localparam int unsigned TimeoutShift = 12;
  localparam rid_t OwnRid = 16'h0a18;

  // COMPLETIONS ON THE LINK
  class cpl_c;
    hnt_tlp_hdr_t hdr;
    dw_t          payload                                                 [$];
    int           total_dw;  // header and payload
    bit           nullify;
    bit           malformed;
    bit           evt;
    err_e         etype;
    bit           final_part;  // the read holds every byte after this one
    int           tlp_index;
  endclass

  // READ TLPS AS THE REQUESTER SEES THEM
  class tlp_c;
    int     index;
    int     tag;
    longint addr;
    int     len;
    int     stream;
    int     id;
    bit     first;
    bit     last;
    bit     aborted;
    bit     ro;
    bit     ns;
    bit     fail;  // expected to deliver error beats
    bit     complete;
    bit     delivered;  // last beat accepted
    bit     retired;  // dropped by a function reset
    bit     stamp_valid;
    longint stamp_cycle;
    int     beats_done;
    bit     hold;  // host keeps its completions back
    bit     lost;  // host never answers
    bit     no_send;  // the read TLP never leaves
    longint grant_cycle;
    longint sent_cycle;
    longint done_cycle;  // last beat delivered
    rid_t   rid;  // requester ID of the read header
  endclass

  // DUT
  logic                           clk;
  logic                           rst_n;
  hnt_cfg_t                       cfg_next;
  logic                           cfg_pend;
  logic                           fn_reset;
  logic                           tag_req_valid;
  logic                           tag_req_ready;
  hnt_tag_req_t                   tag_req;
  tag_t                           tag_gnt;
  logic             [  Lanes-1:0] rd_sent_valid;
  tag_t             [  Lanes-1:0] rd_sent_tag;
  logic                           seg_beat_valid;
  beat_t                          seg_data;
  hnt_rx_seg_t      [  Lanes-1:0] seg;
  logic             [PStampW-1:0] p_rcv_count;
  logic             [PStampW-1:0] p_done_count;
  logic                           dma_rd_valid;
  logic                           dma_rd_ready;
  hnt_dma_rd_data_t               dma_rd;
  logic                           tags_pending;
  logic                           tags_busy;
  hnt_err_evt_t     [  Lanes-1:0] err;
  hnt_err_evt_t                   timeout_err;
  logic                           fn_idle;
  logic                           cfg_adopted;

  hnt_tag_cpl #(
      .TimeoutShift(TimeoutShift)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_next_i      (cfg_next),
      .cfg_pend_i      (cfg_pend),
      .cfg_adopted_o   (cfg_adopted),
      .fn_reset_i      (fn_reset),
      .tag_req_valid_i (tag_req_valid),
      .tag_req_ready_o (tag_req_ready),
      .tag_req_i       (tag_req),
      .tag_gnt_o       (tag_gnt),
      .rd_sent_valid_i (rd_sent_valid),
      .rd_sent_tag_i   (rd_sent_tag),
      .seg_beat_valid_i(seg_beat_valid),
      .seg_data_i      (seg_data),
      .seg_i           (seg),
      .p_rcv_count_i   (p_rcv_count),
      .p_done_count_i  (p_done_count),
      .dma_rd_valid_o  (dma_rd_valid),
      .dma_rd_ready_i  (dma_rd_ready),
      .dma_rd_o        (dma_rd),
      .tags_pending_o  (tags_pending),
      .tags_busy_o     (tags_busy),
      .err_o           (err),
      .timeout_err_o   (timeout_err),
      .fn_idle_o       (fn_idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TEST STATE
  string test_name;
  int unsigned errors;
  longint cycle;
  int unsigned host_seed;

  tlp_c req_q[$];  // tag requests not yet granted
  tlp_c all_tlps[int];
  tlp_c tag_owner[NumTags];  // latest TLP granted each tag
  tlp_c stream_q[NumStreams][$];  // delivery order per stream
  bit req_failed[NumStreams];
  cpl_c host_q[NumTags][$];  // completions the host will send, per tag
  longint host_ready_at[NumTags];
  cpl_c link_q[$];  // completions in link order
  int sent_q[$];  // tags whose read TLP goes out
  longint sent_at[$];
  err_e exp_evt_type[$];
  logic [127:0] exp_evt_hdr[$];
  int timeout_events;
  longint rcv_total;  // posted counts that never wrap
  longint done_total;
  longint rcv_at[longint];  // rcv_total of each cycle
  int tlp_count;
  int cpl_serial;
  longint bytes_delivered;
  longint first_beat_cycle;
  longint last_beat_cycle;
  int beats_delivered;
  longint link_busy;
  longint link_cycles;

  // Knobs
  int ready_pct;  // dma_rd_ready high percentage
  int gap_pct;  // idle beats on the link
  int host_latency;
  int rcb;
  bit posted_traffic;
  bit random_order;
  int reorder_window;  // 0 lets any waiting read go next
  int fault_permille;  // nullified tries, poisoned and malformed parts
  int withdraw_permille;  // waiting requests withdrawn while a change is pending
  int faults_injected[3];

  // HOST MEMORY
  function automatic logic [7:0] host_byte(longint addr);
    longint mix;
    mix = (addr ^ longint'(host_seed)) * 64'h9e37_79b9_7f4a_7c15;
    return mix[63:56] ^ addr[7:0];
  endfunction

  function automatic dw_t host_dw(longint dw_addr);
    dw_t value;
    for (int b = 0; b < 4; b++) begin
      value[8*b+:8] = host_byte(dw_addr * 4 + b);
    end
    return value;
  endfunction

  // COMPLETION BUILDER
  // Returns a completion of the TLP from byte address cur with the given bytes
  function automatic cpl_c make_cpl(tlp_c t, longint cur, int bytes, int remaining);
    cpl_c   c;
    longint first_dw;
    longint last_dw;
    c                  = new();
    first_dw           = cur >> 2;
    last_dw            = (cur + bytes - 1) >> 2;
    c.hdr              = '0;
    c.hdr.fmt          = Fmt3DwData;
    c.hdr.typ          = TypeCpl;
    c.hdr.attr         = {1'b0, t.ro, t.ns};
    c.hdr.length       = TlpLenW'(last_dw - first_dw + 1);
    c.hdr.requester_id = t.rid;
    c.hdr.tag          = tag_t'(t.tag);
    c.hdr.completer_id = 16'h0100;
    c.hdr.cpl_status   = CplSc;
    c.hdr.byte_count   = 12'(remaining);
    c.hdr.lower_addr   = cur[6:0];
    cpl_serial++;
    c.hdr.raw = {32'(cpl_serial), 32'(t.tag), 32'(cur), 32'(bytes)};
    for (longint d = first_dw; d <= last_dw; d++) begin
      c.payload.push_back(host_dw(d));
    end
    c.total_dw   = 3 + c.payload.size();
    c.final_part = (bytes == remaining);
    c.tlp_index  = t.index;
    return c;
  endfunction

  function automatic cpl_c make_status_cpl(tlp_c t, cpl_status_e status);
    cpl_c c;
    c                  = new();
    c.hdr              = '0;
    c.hdr.fmt          = Fmt3DwNoData;
    c.hdr.typ          = TypeCpl;
    c.hdr.attr         = {1'b0, t.ro, t.ns};
    c.hdr.requester_id = t.rid;
    c.hdr.tag          = tag_t'(t.tag);
    c.hdr.cpl_status   = status;
    c.hdr.byte_count   = 12'(t.len);
    c.hdr.lower_addr   = t.addr[6:0];
    cpl_serial++;
    c.hdr.raw   = {32'(cpl_serial), 32'(t.tag), 64'(status)};
    c.total_dw  = 3;
    c.tlp_index = t.index;
    return c;
  endfunction

  // Splits a read at the RCB, sometimes merging several RCB blocks
  task automatic split_tlp(tlp_c t, int boundary, int max_blocks, ref cpl_c parts[$]);
    longint cur;
    int     remaining;
    cur       = t.addr;
    remaining = t.len;
    while (remaining > 0) begin
      longint stop;
      int     blocks;
      int     bytes;
      blocks = 1 + $urandom_range(max_blocks - 1);
      stop   = ((cur / boundary) + blocks) * boundary;
      bytes  = (stop - cur > remaining) ? remaining : int'(stop - cur);
      parts.push_back(make_cpl(t, cur, bytes, remaining));
      cur += bytes;
      remaining -= bytes;
    end
  endtask

  // REQUESTS
  int request_id;

  task automatic add_request(longint addr, int len, int stream, int mrrs, bit ro);
    longint cur;
    longint stop;
    int     left;
    bit     first;
    cur   = addr;
    left  = len;
    first = 1'b1;
    request_id++;
    while (left > 0) begin
      tlp_c   t;
      longint next_mrrs;
      longint next_4k;
      next_mrrs = (cur / mrrs + 1) * mrrs;
      next_4k   = (cur / 4096 + 1) * 4096;
      stop      = (next_mrrs < next_4k) ? next_mrrs : next_4k;
      if (stop > cur + left) begin
        stop = cur + left;
      end
      t                 = new();
      t.index           = tlp_count++;
      t.addr            = cur;
      t.len             = int'(stop - cur);
      t.stream          = stream;
      t.id              = request_id % 256;
      t.first           = first;
      t.last            = (stop == cur + left);
      t.ro              = ro;
      t.ns              = $urandom_range(1);
      t.tag             = -1;
      all_tlps[t.index] = t;
      req_q.push_back(t);
      left -= t.len;
      cur   = stop;
      first = 1'b0;
    end
  endtask

  task automatic add_placeholder(longint addr, int len, int stream);
    tlp_c t;
    request_id++;
    t                 = new();
    t.index           = tlp_count++;
    t.addr            = addr;
    t.len             = len;
    t.stream          = stream;
    t.id              = request_id % 256;
    t.first           = 1'b1;
    t.last            = 1'b1;
    t.aborted         = 1'b1;
    t.fail            = 1'b1;
    t.tag             = -1;
    all_tlps[t.index] = t;
    req_q.push_back(t);
  endtask

  // TAG REQUEST DRIVER
  // While a change is pending the requester may withdraw a request that waits for its grant,
  // and may present it again split at a smaller MRRS.
  bit   req_enable;
  rid_t requester_rid;  // ID the requester builds its read headers with
  bit   ext_prev;
  int   max_tag;
  bit   pend_auto;  // random pending windows
  bit   force_withdraw;  // withdraw every waiting request while pending
  bit   req_waited;  // the last cycle's request was not granted
  bit   pend_seen;
  int   withdraw_left;
  int   withdraw_count;
  int   resplit_count;

  task automatic resplit_head();
    tlp_c   t;
    tlp_c   rest;
    longint bound;
    t     = req_q[0];
    bound = (t.addr / 128 + 1) * 128;
    if (t.aborted || bound >= t.addr + t.len) begin
      return;
    end
    rest                 = new();
    rest.index           = tlp_count++;
    rest.tag             = -1;
    rest.addr            = bound;
    rest.len             = int'(t.addr + t.len - bound);
    rest.stream          = t.stream;
    rest.id              = t.id;
    rest.first           = 1'b0;
    rest.last            = t.last;
    rest.ro              = t.ro;
    rest.ns              = t.ns;
    rest.hold            = t.hold;
    rest.lost            = t.lost;
    rest.no_send         = t.no_send;
    t.len                = int'(bound - t.addr);
    t.last               = 1'b0;
    all_tlps[rest.index] = rest;
    req_q.insert(1, rest);
    resplit_count++;
  endtask

  always @(posedge clk) begin
    ext_prev <= cfg_next.ext_tag_en;
  end

  always @(posedge clk) begin
    req_waited = rst_n && !fn_reset && tag_req_valid && !tag_req_ready;
    pend_seen  = cfg_pend;
    if (rst_n && tag_req_valid && tag_req_ready) begin
      tlp_c t;
      t     = req_q.pop_front();
      t.tag = int'(tag_gnt);
      if (!ext_prev && t.tag >= int'(NumBasicTags)) begin
        $error("tag %0d granted with extended tags off", t.tag);
        errors++;
      end
      if (tag_owner[t.tag] != null && !tag_owner[t.tag].complete && !tag_owner[t.tag].fail) begin
        $error("tag %0d granted while TLP %0d still waits for data", t.tag, tag_owner[t.tag].index);
        errors++;
      end
      // Every read keeps its tag until its last beat is accepted, failed and
      // aborted ones included, unless a function reset retired it
      if (tag_owner[t.tag] != null && !tag_owner[t.tag].delivered && !tag_owner[t.tag].retired) begin
        $error("tag %0d granted before the last beat of TLP %0d was accepted", t.tag,
               tag_owner[t.tag].index);
        errors++;
      end
      tag_owner[t.tag] = t;
      t.grant_cycle    = cycle;
      t.rid            = tag_req.requester_id;
      if (t.tag > max_tag) begin
        max_tag = t.tag;
      end
      stream_q[t.stream].push_back(t);
      if (!t.aborted && !t.no_send) begin
        sent_q.push_back(t.tag);
        sent_at.push_back(cycle + 2 + $urandom_range(6));
      end
    end
  end

  always @(posedge clk) begin
    #1;
    if (pend_auto) begin
      if (!cfg_pend && $urandom_range(99) < 3) begin
        cfg_pend <= 1'b1;
      end else if (cfg_pend && $urandom_range(99) < 10) begin
        cfg_pend <= 1'b0;
      end
    end
    if (req_waited && pend_seen && withdraw_left == 0 && (force_withdraw || $urandom_range(
            999
        ) < withdraw_permille)) begin
      withdraw_left = force_withdraw ? 1 : 1 + $urandom_range(2);
      withdraw_count++;
      if ($urandom_range(1) == 0) begin
        resplit_head();
      end
    end
    if (withdraw_left > 0) begin
      withdraw_left--;
      tag_req_valid <= 1'b0;
    end else begin
      tag_req_valid <= rst_n && req_enable && req_q.size() > 0;
    end
    if (req_q.size() > 0) begin
      tag_req.addr         <= req_q[0].addr;
      tag_req.len          <= DmaLenW'(req_q[0].len);
      tag_req.stream       <= StreamW'(req_q[0].stream);
      tag_req.id           <= DmaIdW'(req_q[0].id);
      tag_req.first        <= req_q[0].first;
      tag_req.last         <= req_q[0].last;
      tag_req.aborted      <= req_q[0].aborted;
      tag_req.attr         <= {1'b0, req_q[0].ro, req_q[0].ns};
      tag_req.requester_id <= requester_rid;
    end
  end

  // READ SENT AND HOST
  always @(posedge clk) begin
    #1;
    rd_sent_valid <= '0;
    if (rst_n && sent_q.size() > 0 && sent_at[0] <= cycle && !fn_reset) begin
      int   tag;
      tlp_c t;
      tag = sent_q.pop_front();
      void'(sent_at.pop_front());
      rd_sent_valid <= 2'b01;
      rd_sent_tag   <= {tag_t'(0), tag_t'(tag)};
      t = tag_owner[tag];
      t.sent_cycle = cycle;
      host_ready_at[tag] = cycle + 4 + $urandom_range(host_latency);
      if (!t.lost) begin
        cpl_c parts[$];
        parts.delete();
        if (rcb == 0) begin
          split_tlp(t, ($urandom_range(1) != 0) ? 128 : 64, 3, parts);
        end else begin
          split_tlp(t, rcb, 1, parts);
        end
        foreach (parts[i]) begin
          host_q[tag].push_back(parts[i]);
        end
      end
    end
  end

  // A copy of a completion, for a nullified first try that the link replays
  function automatic cpl_c clone(cpl_c c);
    cpl_c copy;
    copy            = new();
    copy.hdr        = c.hdr;
    copy.payload    = c.payload;
    copy.total_dw   = c.total_dw;
    copy.final_part = c.final_part;
    copy.tlp_index  = c.tlp_index;
    return copy;
  endfunction

  // Random faults fail a read once. The parts that follow a fault are dropped
  // without an event, because the tag has failed.
  task automatic send_with_faults(cpl_c c);
    tlp_c t;
    int   pick;
    t    = all_tlps[c.tlp_index];
    pick = $urandom_range(999);
    if (pick < 3 * fault_permille) begin
      cpl_c first_try;
      first_try         = clone(c);
      first_try.nullify = 1'b1;
      link_q.push_back(first_try);
      faults_injected[0]++;
    end else if (!t.fail && pick < 4 * fault_permille) begin
      c.hdr.ep = 1'b1;
      t.fail   = 1'b1;
      void'(expect_event(c, ErrPoisoned));
      faults_injected[1]++;
    end else if (!t.fail && pick < 5 * fault_permille) begin
      c.malformed = 1'b1;
      t.fail      = 1'b1;
      faults_injected[2]++;
    end
    link_q.push_back(c);
  endtask

  // Completions go to the link from the tags whose host latency has passed
  always @(posedge clk) begin
    #1;
    if (rst_n && link_q.size() < 3) begin
      int candidates[$];
      candidates.delete();
      for (int tag = 0; tag < NumTags; tag++) begin
        if (host_q[tag].size() > 0 && host_ready_at[tag] <= cycle && !tag_owner[tag].hold) begin
          candidates.push_back(tag);
        end
      end
      // Two per cycle at most, never two parts of one tag, so order holds
      for (int k = 0; k < 2 && candidates.size() > 0; k++) begin
        int slot;
        int pick;
        slot = 0;
        if (random_order && reorder_window > 0) begin
          // random among the oldest reads, so no read starves
          candidates.sort() with (tag_owner[item].index);
          slot = $urandom_range((candidates.size() < reorder_window) ? candidates.size() - 1 :
                                reorder_window - 1);
        end else if (random_order) begin
          slot = $urandom_range(candidates.size() - 1);
        end else begin
          foreach (candidates[i]) begin
            if (tag_owner[candidates[i]].index < tag_owner[candidates[slot]].index) begin
              slot = i;
            end
          end
        end
        pick = candidates[slot];
        candidates.delete(slot);
        send_with_faults(host_q[pick].pop_front());
      end
    end
  end

  // LINK: SEGMENT STREAM PACKER
  cpl_c cur_cpl;
  int   cur_sent;

  task automatic place(int lane, cpl_c c, int from, int count, int at, inout hnt_rx_seg_t s,
                       inout beat_t data);
    int first_pay;
    int pay;
    first_pay = -1;
    pay       = 0;
    for (int k = 0; k < count; k++) begin
      int idx;
      idx = from + k;
      if (idx < 3) begin
        data[32*(at+k)+:32] = c.hdr.raw[32*idx+:32];
      end else begin
        data[32*(at+k)+:32] = c.payload[idx-3];
        if (first_pay < 0) begin
          first_pay = at + k;
        end
        pay++;
      end
    end
    s.valid     = 1'b1;
    s.sop       = (from == 0);
    s.eop       = (from + count == c.total_dw);
    s.pay_first = DwIdxW'((first_pay < 0) ? at : first_pay);
    s.pay_cnt   = DwCntW'(pay);
    s.route     = RouteCpl;
    s.kind      = ReqCpl;
    s.fc_type   = FcCpl;
    s.hdr       = c.hdr;
    s.nullified = s.eop && c.nullify;
    s.malformed = s.eop && c.malformed;
    if (s.eop) begin
      end_of_cpl(c);
    end
    if (lane == 1 && !s.sop) begin
      $fatal(1, "packer placed a continuation in lane 1");
    end
  endtask

  // Expected events and the ordering stamp follow the end of each completion
  task automatic end_of_cpl(cpl_c c);
    if (c.nullify) begin
      return;
    end
    if (c.evt) begin
      exp_evt_type.push_back(c.etype);
      exp_evt_hdr.push_back(c.hdr.raw);
    end
    // The unit sees this beat in the next cycle and takes the posted count
    // of the cycle after that
    if (c.final_part && !c.malformed && !c.evt) begin
      tlp_c t;
      t             = all_tlps[c.tlp_index];
      t.stamp_cycle = cycle + 1;
      t.stamp_valid = 1'b1;
      t.complete    = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    hnt_rx_seg_t s     [Lanes];
    beat_t       data;
    bit          valid;
    int          lane;
    #1;

    s[0]  = '0;
    s[1]  = '0;
    data  = {16{$urandom()}};
    valid = 1'b0;
    lane  = 0;
    if (rst_n && !($urandom_range(99) < gap_pct)) begin
      if (cur_cpl != null) begin
        int n;
        n = cur_cpl.total_dw - cur_sent;
        if (n > int'(BeatDw)) begin
          n = BeatDw;
        end
        place(0, cur_cpl, cur_sent, n, 0, s[0], data);
        cur_sent += n;
        valid = 1'b1;
        if (cur_sent == cur_cpl.total_dw) begin
          cur_cpl = null;
          lane    = (n <= int'(LaneDw)) ? 1 : 2;
        end else begin
          lane = 2;
        end
      end
      while (lane < 2 && link_q.size() > 0) begin
        cpl_c c;
        int   room;
        int   n;
        c    = link_q.pop_front();
        room = BeatDw - LaneDw * lane;
        n    = (c.total_dw < room) ? c.total_dw : room;
        place(lane, c, 0, n, LaneDw * lane, s[lane], data);
        valid = 1'b1;
        if (n < c.total_dw) begin
          cur_cpl  = c;
          cur_sent = n;
          lane     = 2;
        end else begin
          lane += (n + LaneDw - 1) / LaneDw;
        end
      end
    end
    seg_beat_valid <= valid;
    seg[0]         <= s[0];
    seg[1]         <= s[1];
    seg_data       <= data;
  end

  // POSTED COUNTERS
  always @(posedge clk) begin
    #1;
    if (!rst_n || fn_reset) begin
      p_rcv_count  <= '0;
      p_done_count <= '0;
      rcv_total  = 0;
      done_total = 0;
    end else if (posted_traffic) begin
      // at most 32 posted requests wait in the receive buffer
      if ($urandom_range(3) == 0 && rcv_total - done_total < 32) begin
        p_rcv_count <= p_rcv_count + 1'b1;
        rcv_total++;
      end
      if (rcv_total != done_total && $urandom_range(7) == 0) begin
        p_done_count <= p_done_count + 1'b1;
        done_total++;
      end
    end
    rcv_at[cycle] = rcv_total;
  end

  // READ DATA MONITOR
  int active_stream;  // stream in the middle of a TLP, -1 when none

  always @(posedge clk) begin
    #1;
    dma_rd_ready <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && fn_reset && dma_rd_valid) begin
      $error("read data presented during function reset");
      errors++;
    end
    if (rst_n && dma_rd_valid && dma_rd_ready) begin
      check_beat();
    end
  end

  task automatic check_beat();
    tlp_c   t;
    int     s;
    longint chunk;
    bit     exp_err;
    bit     exp_first;
    bit     exp_last;
    int     beats;
    s = int'(dma_rd.stream);
    if (stream_q[s].size() == 0) begin
      $error("beat on stream %0d with no read outstanding", s);
      errors++;
      return;
    end
    if (active_stream >= 0 && active_stream != s) begin
      $error("stream %0d interleaves in_range a TLP of stream %0d", s, active_stream);
      errors++;
    end
    t         = stream_q[s][0];
    beats     = int'(((t.addr % 64) + t.len - 1) / 64) + 1;
    chunk     = (t.addr / 64) * 64 + 64 * t.beats_done;
    exp_first = t.first && t.beats_done == 0;
    exp_last  = t.last && t.beats_done == beats - 1;
    exp_err   = t.fail || (exp_last && req_failed[s]);
    if (dma_rd.id != DmaIdW'(t.id) || dma_rd.first != exp_first || dma_rd.last != exp_last ||
        dma_rd.err != exp_err) begin
      $error(
          "TLP %0d tag %0d beat %0d: id %0d first %0d last %0d err %0d, expected %0d %0d %0d %0d",
          t.index, t.tag, t.beats_done, dma_rd.id, dma_rd.first, dma_rd.last, dma_rd.err, t.id,
          exp_first, exp_last, exp_err);
      errors++;
    end
    for (int b = 0; b < int'(BeatBytes); b++) begin
      longint a;
      bit     in_range;
      a        = chunk + b;
      in_range = (a >= t.addr) && (a < t.addr + t.len);
      if (dma_rd.be[b] != in_range) begin
        $error("TLP %0d beat %0d byte %0d enable %0d", t.index, t.beats_done, b, dma_rd.be[b]);
        errors++;
        break;
      end
      if (in_range && !exp_err && dma_rd.data[8*b+:8] != host_byte(a)) begin
        $error("TLP %0d tag %0d beat %0d byte %0d is %h, expected %h", t.index, t.tag,
               t.beats_done, b, dma_rd.data[8*b+:8], host_byte(a));
        errors++;
        break;
      end
      if (in_range && !exp_err) begin
        bytes_delivered++;
      end
    end
    if (!t.fail && !t.ro && (!t.stamp_valid || done_total < rcv_at[t.stamp_cycle])) begin
      $error("TLP %0d delivered before its posted requests (stamp %0d done %0d)", t.index,
             rcv_at[t.stamp_cycle], done_total);
      errors++;
    end
    if (beats_delivered == 0) begin
      first_beat_cycle = cycle;
    end
    last_beat_cycle = cycle;
    beats_delivered++;
    t.beats_done++;
    active_stream = s;
    if (t.fail) begin
      req_failed[s] = 1'b1;
    end
    if (exp_last) begin
      req_failed[s] = 1'b0;
    end
    if (t.beats_done == beats) begin
      t.done_cycle = cycle;
      t.delivered  = 1'b1;
      void'(stream_q[s].pop_front());
      active_stream = -1;
    end
  endtask

  // ERROR EVENT MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (err[lane].valid) begin
          if (exp_evt_type.size() == 0) begin
            $error("unexpected error event %0d on lane %0d, header %h", err[lane].etype, lane,
                   err[lane].hdr);
            errors++;
          end else begin
            err_e         etype;
            logic [127:0] hdr;
            etype = exp_evt_type.pop_front();
            hdr   = exp_evt_hdr.pop_front();
            if (err[lane].etype != etype || err[lane].hdr != hdr || !err[lane].has_hdr ||
                err[lane].advisory_ok != (etype == ErrUnexpCpl)) begin
              $error("error event %0d header %h, expected %0d header %h", err[lane].etype,
                     err[lane].hdr, etype, hdr);
              errors++;
            end
          end
        end
      end
      if (timeout_err.valid) begin
        timeout_events++;
        if (timeout_err.etype != ErrCplTimeout || timeout_err.has_hdr) begin
          $error("timeout event malformed");
          errors++;
        end
      end
    end
  end

  // BUSY MONITOR
  // A read granted three cycles ago and not yet delivered keeps its tag live,
  // and the oldest read of each stream is the first to check.
  always @(posedge clk) begin
    #2;
    if (rst_n && !fn_reset) begin
      for (int s = 0; s < NumStreams; s++) begin
        if (stream_q[s].size() > 0 && stream_q[s][0].grant_cycle + 3 <= cycle && !tags_busy) begin
          $error("tags busy low while TLP %0d of stream %0d is outstanding", stream_q[s][0].index,
                 s);
          errors++;
        end
      end
    end
  end

  // CYCLE COUNT AND WATCHDOG
  longint watchdog_limit;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "watchdog: %0d cycles, %0d TLPs left on stream 0..3: %0d %0d %0d %0d", cycle,
             req_q.size(), stream_q[0].size(), stream_q[1].size(), stream_q[2].size(),
             stream_q[3].size());
    end
  end

  // HELPERS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int outstanding();
    int n;
    n = req_q.size();
    for (int s = 0; s < NumStreams; s++) begin
      n += stream_q[s].size();
    end
    return n;
  endfunction

  task automatic wait_drained(longint limit);
    longint start;
    start = cycle;
    while (outstanding() > 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $fatal(1, "not drained after %0d cycles: %0d TLPs outstanding", limit, outstanding());
      end
    end
    wait_cycles(20);
  endtask

  // Forgets every TLP that a function reset drops
  task automatic forget_all();
    req_q.delete();
    for (int s = 0; s < NumStreams; s++) begin
      for (int i = 0; i < stream_q[s].size(); i++) begin
        stream_q[s][i].retired = 1'b1;
      end
      stream_q[s].delete();
      req_failed[s] = 1'b0;
    end
    for (int tag = 0; tag < NumTags; tag++) begin
      host_q[tag].delete();
    end
    link_q.delete();
    sent_q.delete();
    sent_at.delete();
    active_stream = -1;
  endtask

  task automatic register_tlps();
    foreach (req_q[i]) begin
      all_tlps[req_q[i].index] = req_q[i];
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    wait_cycles(3);
    #1;
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // TEST SCENARIOS
  function automatic tlp_c last_req();
    return req_q[req_q.size()-1];
  endfunction

  task automatic wait_granted(tlp_c t);
    while (t.tag < 0) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_sent(tlp_c t);
    wait_granted(t);
    wait_cycles(12);
  endtask

  task automatic wait_all_granted(int limit);
    int waited;
    waited = 0;
    while (req_q.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "%0d tag requests not granted after %0d cycles", req_q.size(), limit);
      end
    end
  endtask

  function automatic cpl_c expect_event(cpl_c c, err_e etype);
    c.evt   = 1'b1;
    c.etype = etype;
    return c;
  endfunction

  function automatic longint rand_addr();
    return longint'($urandom_range(1 << 20)) + (longint'($urandom_range(3)) << 32);
  endfunction

  function automatic int rand_len();
    int pick;
    pick = $urandom_range(9);
    if (pick < 4) begin
      return 1 + $urandom_range(63);
    end else if (pick < 8) begin
      return 1 + $urandom_range(511);
    end
    return 1 + $urandom_range(4095);
  endfunction

  function automatic int rand_mrrs();
    int sizes[5] = '{128, 256, 512, 1024, 4096};
    return sizes[$urandom_range(4)];
  endfunction

  // A read whose completions the test sends itself, once it is sent, split
  // at 64 bytes
  task automatic answered_read(longint addr, int len, int stream, bit ro, bit fail, output tlp_c t,
                               ref cpl_c parts[$]);
    add_request(addr, len, stream, 512, ro);
    t      = last_req();
    t.lost = 1'b1;
    t.fail = fail;
    wait_sent(t);
    parts.delete();
    split_tlp(t, 64, 1, parts);
  endtask

  task automatic send_parts(ref cpl_c parts[$]);
    foreach (parts[i]) begin
      link_q.push_back(parts[i]);
    end
  endtask

  // DR-1: completions of one tag that meet in one beat
  task automatic test_dr1();
    tlp_c t;
    cpl_c parts[$];
    cpl_c nullified;
    rcb          = 64;
    random_order = 1'b0;

    // four 64-byte completions of a 256-byte read, back to back
    answered_read(64'h1000, 256, 0, 1'b0, 1'b0, t, parts);
    send_parts(parts);
    wait_drained(2000);

    // an 8-byte read at 0x3C as two 1-DW completions in one beat
    answered_read(64'h2003c, 8, 1, 1'b0, 1'b0, t, parts);
    send_parts(parts);
    wait_drained(2000);

    // a nullified first part with the second part in the same beat
    answered_read(64'h3013c, 8, 2, 1'b0, 1'b1, t, parts);
    nullified         = make_cpl(t, t.addr, 4, 8);
    nullified.nullify = 1'b1;
    link_q.push_back(nullified);
    link_q.push_back(expect_event(parts[1], ErrUnexpCpl));
    wait_cycles(10);
    link_q.push_back(make_cpl(t, t.addr, 4, 8));
    link_q.push_back(make_cpl(t, t.addr + 4, 4, 4));
    wait_drained(2000);

    // a nullified first part sent again in the same beat
    answered_read(64'h4023c, 8, 3, 1'b0, 1'b0, t, parts);
    nullified         = make_cpl(t, t.addr, 4, 8);
    nullified.nullify = 1'b1;
    link_q.push_back(nullified);
    send_parts(parts);
    wait_drained(2000);

    // a nullified first part of four, then all four back to back
    answered_read(64'h5000, 256, 0, 1'b0, 1'b0, t, parts);
    nullified         = make_cpl(t, t.addr, 64, 256);
    nullified.nullify = 1'b1;
    link_q.push_back(nullified);
    send_parts(parts);
    wait_drained(2000);

    // an unaligned 256-byte read at RCB 64, five parts back to back
    answered_read(64'h6014, 256, 1, 1'b1, 1'b0, t, parts);
    send_parts(parts);
    wait_drained(2000);

    // a part of another read between two parts of one read, so the second
    // part is checked two cycles after the first one committed
    begin
      tlp_c other;
      cpl_c other_parts[$];
      add_request(64'h7000, 128, 2, 512, 1'b0);
      t      = last_req();
      t.lost = 1'b1;
      add_request(64'h8000, 64, 3, 512, 1'b0);
      other      = last_req();
      other.lost = 1'b1;
      wait_sent(other);
      parts.delete();
      split_tlp(t, 64, 1, parts);
      split_tlp(other, 64, 1, other_parts);
      link_q.push_back(parts[0]);
      link_q.push_back(other_parts[0]);
      link_q.push_back(parts[1]);
      wait_drained(2000);
    end
  endtask

  // DR-2: the log reserved to its limit with read data held back
  task automatic test_dr2();
    tlp_c small_read;
    tlp_c late_read;
    tlp_c fake;
    tlp_c big        [$];
    cpl_c dup;
    int   streams    [8] = '{1, 1, 1, 2, 2, 3, 3, 2};
    ready_pct = 0;

    add_request(64'h40, 16, 0, 4096, 1'b0);
    small_read = last_req();
    for (int i = 0; i < 7; i++) begin
      add_request(64'h10000 + 4096 * i, 4096, streams[i], 4096, 1'b0);
      big.push_back(last_req());
    end
    add_request(64'h20000, 4016, streams[7], 4096, 1'b0);
    big.push_back(last_req());
    foreach (big[i]) begin
      big[i].hold = 1'b1;
    end
    wait_all_granted(200);

    // reserved lines are 1 + 7 * 64 + 63 = 512, so nothing more fits
    add_request(64'h30000, 16, 0, 4096, 1'b0);
    late_read = last_req();
    wait_cycles(200);
    if (late_read.tag >= 0) begin
      $error("a read was granted with the log reserved to its limit");
      errors++;
    end

    // a duplicate completion for a free tag while the log is full
    fake       = new();
    fake.index = -1;
    fake.tag   = NumTags - 1;
    fake.addr  = 64'h7000;
    fake.len   = 64;
    dup        = make_cpl(fake, fake.addr, 64, 64);
    link_q.push_back(expect_event(dup, ErrUnexpCpl));
    wait_cycles(50);

    // every reserved byte arrives while read data is held back
    foreach (big[i]) begin
      big[i].hold = 1'b0;
    end
    foreach (big[i]) begin
      while (!big[i].complete) begin
        @(posedge clk);
      end
    end
    wait_cycles(50);
    if (late_read.tag >= 0) begin
      $error("a read was granted with the log full");
      errors++;
    end

    ready_pct = 100;
    wait_drained(20000);
  endtask

  // Requests withdrawn before their grant take no tag and reserve no log space
  task automatic test_withdraw();
    tlp_c held[$];
    tlp_c probe;
    tlp_c fill;
    tlp_c fits;
    tlp_c over;
    int waited;
    ready_pct = 100;

    // every basic tag held by a read whose completions wait
    cfg_next.ext_tag_en = 1'b0;
    wait_cycles(2);
    for (int i = 0; i < int'(NumBasicTags); i++) begin
      add_request(64'h10_0000 + 64'h1000 * i, 64, i % 4, 4096, 1'b0);
      held.push_back(last_req());
      held[i].hold = 1'b1;
    end
    wait_all_granted(200);
    add_request(64'h20_0010, 3000, 1, 4096, 1'b0);
    probe = last_req();
    add_request(64'h30_0000, 200, 2, 4096, 1'b0);
    cfg_pend       = 1'b1;
    force_withdraw = 1'b1;
    wait_cycles(300);
    if (probe.tag >= 0 || withdraw_count == 0) begin
      $error("no tag free: granted %0d, %0d withdrawals", probe.tag >= 0, withdraw_count);
      errors++;
    end

    // one tag comes free, so exactly one read is granted between the withdrawals
    held[0].hold = 1'b0;
    waited = 0;
    while (probe.tag < 0) begin
      @(posedge clk);
      if (++waited > 2000) begin
        $fatal(1, "no grant after a tag came free");
      end
    end
    wait_cycles(300);
    if (req_q[0].tag >= 0 || req_q.size() < 2) begin
      $error("a second read was granted with one tag free");
      errors++;
    end
    force_withdraw = 1'b0;
    cfg_pend = 1'b0;
    foreach (held[i]) begin
      held[i].hold = 1'b0;
    end
    wait_drained(50000);
    cfg_next.ext_tag_en = 1'b1;
    wait_cycles(2);

    // reserve 511 of 512 lines, then offer a read of two lines and withdraw it
    // while pending
    ready_pct = 0;
    held.delete();
    for (int i = 0; i < 7; i++) begin
      add_request(64'h40_0000 + 4096 * i, 4096, i % 4, 4096, 1'b0);
      held.push_back(last_req());
    end
    add_request(64'h50_0000, 4016, 3, 4096, 1'b0);
    fill = last_req();
    held.push_back(fill);
    foreach (held[i]) begin
      held[i].hold = 1'b1;
    end
    wait_all_granted(200);
    add_request(64'h60_0020, 64, 0, 4096, 1'b0);
    over           = last_req();
    cfg_pend       = 1'b1;
    force_withdraw = 1'b1;
    wait_cycles(200);
    if (over.tag >= 0) begin
      $error("two lines granted with one line free");
      errors++;
    end

    // take the refused read away while it is withdrawn, the line left must still fit
    while (tag_req_valid) begin
      @(posedge clk);
    end
    void'(req_q.pop_front());
    add_request(64'h60_0000, 16, 0, 4096, 1'b0);
    fits = last_req();
    add_request(64'h60_1000, 4, 1, 4096, 1'b0);
    force_withdraw = 1'b0;
    cfg_pend = 1'b0;
    waited = 0;
    while (fits.tag < 0) begin
      @(posedge clk);
      if (++waited > 50) begin
        $fatal(1, "the last line of the log was not granted after withdrawals");
      end
    end
    wait_cycles(200);
    if (req_q.size() != 1 || req_q[0].tag >= 0) begin
      $error("a read was granted with the log reserved to its limit");
      errors++;
    end
    foreach (held[i]) begin
      held[i].hold = 1'b0;
    end
    ready_pct = 100;
    wait_drained(50000);
    $display("withdraw: %0d withdrawals, %0d requests split again", withdraw_count, resplit_count);
  endtask

  // DR-2: reservations stay taken while finished reads wait in the output queue
  task automatic test_dr2_queued();
    tlp_c small_reads[$];
    tlp_c big        [$];
    tlp_c late_read;
    tlp_c next_read;
    tlp_c extra_read;
    ready_pct = 0;

    // four single-line reads, finished first
    for (int i = 0; i < 4; i++) begin
      add_request(64'h1000 + 64 * i, 64, 0, 4096, 1'b0);
      small_reads.push_back(last_req());
    end
    foreach (small_reads[i]) begin
      while (!small_reads[i].complete) begin
        @(posedge clk);
      end
    end

    // reserved lines are 4 + 7 * 64 + 60 = 512
    for (int i = 0; i < 7; i++) begin
      add_request(64'h10000 + 4096 * i, 4096, 1 + i % 3, 4096, 1'b0);
      big.push_back(last_req());
    end
    add_request(64'h20000, 3840, 3, 4096, 1'b0);
    big.push_back(last_req());
    foreach (big[i]) begin
      big[i].hold = 1'b1;
    end
    wait_all_granted(200);
    foreach (big[i]) begin
      big[i].hold = 1'b0;
    end
    foreach (big[i]) begin
      while (!big[i].complete) begin
        @(posedge clk);
      end
    end

    // the small reads now fill the output queue, and nothing is delivered
    add_request(64'h30000, 64, 0, 4096, 1'b0);
    late_read = last_req();
    wait_cycles(200);
    if (beats_delivered != 0 || !dma_rd_valid) begin
      $error("%0d beats delivered and valid %0d with ready held low", beats_delivered,
             dma_rd_valid);
      errors++;
    end
    if (late_read.tag >= 0) begin
      $error("a read was granted with reservations at the limit and no beat delivered");
      errors++;
    end

    // the four small beats free exactly four lines, which two reads take
    @(posedge clk);
    ready_pct = 100;
    repeat (4) @(posedge clk);
    ready_pct = 0;
    add_request(64'h32000, 192, 0, 4096, 1'b0);
    next_read = last_req();
    add_request(64'h33000, 4, 0, 4096, 1'b0);
    extra_read = last_req();
    wait_cycles(100);
    if (beats_delivered != 4 || small_reads[3].beats_done != 1) begin
      $error("%0d beats delivered, expected the four small reads", beats_delivered);
      errors++;
    end
    if (late_read.tag < 0 || next_read.tag < 0) begin
      $error("four lines freed, and reads of one and three lines were not both granted");
      errors++;
    end
    if (extra_read.tag >= 0) begin
      $error("a read was granted beyond the four lines freed");
      errors++;
    end

    ready_pct = 100;
    wait_drained(20000);
  endtask

  // Random RCB splits over all tags in random order
  task automatic test_random(int requests);
    ready_pct      = 70;
    gap_pct        = 10;
    posted_traffic = 1'b1;
    host_latency   = 900;
    rcb            = 0;
    watchdog_limit = 600000;

    // small reads first, enough of them to hold every tag at once
    for (int i = 0; i < 400; i++) begin
      add_request(rand_addr(), 1 + $urandom_range(31), $urandom_range(3), 128, 1'b0);
    end
    while (req_q.size() > 0) begin
      @(posedge clk);
    end

    for (int i = 0; i < requests; i++) begin
      if ($urandom_range(39) == 0) begin
        add_placeholder(rand_addr(), 1 + $urandom_range(9000), $urandom_range(3));
      end else begin
        add_request(rand_addr(), rand_len(), $urandom_range(3), rand_mrrs(), $urandom_range(3
                    ) == 0);
      end
      if (i == requests / 2) begin
        // extended tags off for a while, outstanding tags finish
        wait_cycles(500);
        cfg_next.ext_tag_en = 1'b0;
        wait_cycles(3000);
        cfg_next.ext_tag_en = 1'b1;
      end
    end
    wait_drained(500000);
    $display("highest tag used %0d, faults: %0d nullified, %0d poisoned, %0d malformed", max_tag,
             faults_injected[0], faults_injected[1], faults_injected[2]);
    if (fault_permille > 0 && (faults_injected[0] == 0 || faults_injected[1] == 0 ||
                               faults_injected[2] == 0)) begin
      $error("a fault kind was never injected");
      errors++;
    end
    if (max_tag != NumTags - 1) begin
      $error("not every tag was used");
      errors++;
    end
    if (withdraw_permille > 0) begin
      $display("withdraw: %0d withdrawals, %0d requests split again", withdraw_count,
               resplit_count);
      if (withdraw_count == 0 || resplit_count == 0) begin
        $error("no request was withdrawn or split again");
        errors++;
      end
    end
  endtask

  // Timeout, retirement and quarantine
  task automatic test_timeout();
    tlp_c lost [$];
    tlp_c t;
    cpl_c parts[$];
    cfg_next.cpl_timeout_dis   = 1'b0;
    cfg_next.cpl_timeout_range = 4'h0;
    cfg_next.ext_tag_en        = 1'b0;
    host_latency               = 10;
    rcb                        = 64;
    wait_cycles(5);

    for (int i = 0; i < 4; i++) begin
      add_request(64'h8000 + 64 * i, 64, 0, 512, 1'b0);
      add_request(64'h9000 + 64 * i, 64, 1, 512, 1'b0);
      t      = last_req();
      t.lost = 1'b1;
      t.fail = 1'b1;
      lost.push_back(t);
    end

    // a read that gets its first part only
    add_request(64'ha000, 128, 2, 512, 1'b0);
    t      = last_req();
    t.lost = 1'b1;
    t.fail = 1'b1;
    lost.push_back(t);
    wait_sent(t);
    parts.delete();
    split_tlp(t, 64, 1, parts);
    link_q.push_back(parts[0]);

    wait_drained(5000);
    if (timeout_events == 0) begin
      $error("no completion timeout event");
      errors++;
    end
    if (tags_pending || !tags_busy) begin
      $error("timed out tags in quarantine: pending %0d busy %0d, expected 0 and 1", tags_pending,
             tags_busy);
      errors++;
    end

    // late_read completions in_range the quarantine are dropped without a trace
    for (int i = 0; i < 2; i++) begin
      t = lost[i];
      link_q.push_back(make_cpl(t, t.addr, 64, 64));
    end
    link_q.push_back(parts[1]);

    // new reads must not take a tag that is still in quarantine, and they
    // keep the tags turning over for the whole quarantine
    for (int i = 0; i < 400; i++) begin
      add_request(64'hb000 + 64 * i, 64, i % 4, 512, 1'b0);
    end
    register_tlps();
    begin
      tlp_c fresh[$];
      fresh = req_q;
      wait_drained(20000);
      foreach (fresh[i]) begin
        foreach (lost[j]) begin
          // the quarantine lasts at least two tick periods after the timeout,
          // which came at least two periods after the read was sent
          if (fresh[i].tag == lost[j].tag &&
              fresh[i].grant_cycle < lost[j].sent_cycle + 4 * ((425000 >> TimeoutShift) - 1)) begin
            $error("tag %0d reused %0d cycles after its read was sent", fresh[i].tag,
                   fresh[i].grant_cycle - lost[j].sent_cycle);
            errors++;
          end
        end
      end
    end

    // after the quarantine the tags serve again
    wait_cycles(1000);
    for (int i = 0; i < 40; i++) begin
      add_request(64'hc000 + 64 * i, 64, i % 4, 512, 1'b0);
    end
    wait_drained(20000);
    if (tags_pending || tags_busy) begin
      $error("tags pending %0d busy %0d with nothing outstanding after the quarantine",
             tags_pending, tags_busy);
      errors++;
    end

    // the timeout of each range lies inside its Device Control 2 range, in
    // time at 425 MHz once the test scaling is undone
    check_timeout_range(4'h0, 50.0e-6, 50.0e-3);
    check_timeout_range(4'h2, 1.0e-3, 10.0e-3);
    check_timeout_range(4'h6, 65.0e-3, 210.0e-3);
  endtask

  task automatic check_timeout_range(logic [3:0] range, real low, real high);
    tlp_c t;
    real  seconds;
    cfg_next.cpl_timeout_range = range;
    wait_cycles(5);
    add_request(64'hd000, 64, 0, 512, 1'b0);
    t      = last_req();
    t.lost = 1'b1;
    t.fail = 1'b1;
    wait_drained(40000);
    seconds = real'((t.done_cycle - t.sent_cycle) << TimeoutShift) / 425.0e6;
    $display("timeout range %h: %0d cycles, %0.2f ms unscaled", range, t.done_cycle - t.sent_cycle,
             seconds * 1.0e3);
    if (seconds < low || seconds > high) begin
      $error("timeout of range %h outside %0.3f to %0.3f ms", range, low * 1.0e3, high * 1.0e3);
      errors++;
    end
  endtask

  // Function reset with many tags outstanding, then late_read completions
  task automatic test_fn_reset();
    tlp_c   old       [$];
    tlp_c   t;
    bit     idle_seen;
    longint reset_end;
    ready_pct    = 0;
    host_latency = 40;
    rcb          = 0;
    // Reads of up to 64 bytes take at most two log lines each, so all 200
    // are outstanding at once
    for (int i = 0; i < 200; i++) begin
      add_request(rand_addr(), 1 + $urandom_range(63), $urandom_range(3), 4096, 1'b0);
    end
    old = req_q;
    foreach (old[i]) begin
      old[i].hold = (i % 2) == 0;
    end
    wait_all_granted(2000);
    wait_cycles(400);
    if (!tags_pending) begin
      $error("no tag pending with reads outstanding");
      errors++;
    end

    req_enable = 1'b0;
    @(posedge clk);
    #1;
    fn_reset = 1'b1;
    forget_all();
    foreach (old[i]) begin
      old[i].fail = 1'b1;
    end
    idle_seen = 1'b0;
    repeat (30) begin
      @(posedge clk);
      idle_seen |= fn_idle;
    end
    if (!idle_seen || tags_pending || !tags_busy) begin
      $error("function reset: idle %0d, tags pending %0d busy %0d", idle_seen, tags_pending,
             tags_busy);
      errors++;
    end

    // a request waits so that the first cycle after the reset must take it
    add_request(64'h1_0000, 64, 0, 512, 1'b0);
    t = last_req();
    req_enable = 1'b1;
    ready_pct = 100;
    #1;
    fn_reset = 1'b0;
    @(posedge clk);
    #2;
    if (t.tag < 0) begin
      $error("no tag granted in the first cycle after the function reset");
      errors++;
    end

    // late_read completions for retired tags leave no trace
    for (int i = 0; i < 40; i++) begin
      cpl_c c;
      c = make_cpl(old[i], old[i].addr, old[i].len, old[i].len);
      c.final_part = 1'b0;
      link_q.push_back(c);
    end

    for (int i = 0; i < 40; i++) begin
      add_request(rand_addr(), 1 + $urandom_range(255), $urandom_range(3), 4096, 1'b0);
    end
    // The retired tags keep the unit busy for two tick periods at least,
    // which is far beyond this test with the timeout disabled.
    reset_end = cycle;
    begin
      tlp_c fresh[$];
      fresh = req_q;
      wait_drained(20000);
      if (!tags_busy || tags_pending) begin
        $error("%0d cycles after the function reset: busy %0d pending %0d, expected 1 and 0",
               cycle - reset_end, tags_busy, tags_pending);
        errors++;
      end
      foreach (fresh[i]) begin
        foreach (old[j]) begin
          if (fresh[i].tag == old[j].tag) begin
            $error("tag %0d reused while retired by the function reset", fresh[i].tag);
            errors++;
          end
        end
      end
    end
  endtask

  // A tag request presented a given number of cycles after reset ends, with
  // every tag and the whole log free, must be granted in the cycle it is presented
  task automatic test_reset_grant(int delay);
    tlp_c t;
    int   waited;
    host_latency = 10;
    rcb          = 64;

    req_enable   = 1'b0;
    wait_cycles(5);
    #1;
    rst_n = 1'b0;
    add_request(64'h2_0000, 64, 0, 512, 1'b0);
    t = last_req();
    wait_cycles(3);

    // Release and present at falling edges, so the next rising edge is the
    // one that must take the request.
    @(negedge clk);
    rst_n = 1'b1;
    repeat (delay) @(negedge clk);
    req_enable    = 1'b1;
    tag_req_valid = 1'b1;
    waited        = 0;
    while (t.tag < 0) begin
      @(posedge clk);
      #2;
      waited++;
      if (waited > 64) begin
        $fatal(1, "no tag granted within 64 cycles of the request after reset");
      end
    end
    $display("reset_grant: request presented in cycle %0d after reset, granted %0d cycles later",
             delay + 1, waited);
    if (waited != 1) begin
      $error("request presented in cycle %0d after reset waited %0d cycles for its grant",
             delay + 1, waited);
      errors++;
    end
    wait_drained(2000);

    // eight requests back to back, each granted at once
    for (int i = 0; i < 8; i++) begin
      add_request(64'h3_0000 + 64'h1000 * i, 64, i % 4, 512, 1'b0);
    end
    wait_all_granted(9);
    wait_drained(2000);
  endtask

  // Error outcomes of completions
  task automatic test_errors();
    tlp_c t;
    tlp_c fake;
    cpl_c parts[$];
    cpl_c c;
    rcb          = 64;
    random_order = 1'b0;

    // UR status fails the read without an event
    add_request(64'h1_0000, 128, 0, 512, 1'b0);
    t      = last_req();
    t.lost = 1'b1;
    t.fail = 1'b1;
    wait_sent(t);
    link_q.push_back(make_status_cpl(t, CplUr));
    wait_drained(2000);

    // CA status likewise, in_range a two-TLP request whose other TLP is fine
    add_request(64'h1_1000, 1024, 1, 512, 1'b0);
    t      = req_q[0];
    t.lost = 1'b1;
    t.fail = 1'b1;
    wait_sent(t);
    link_q.push_back(make_status_cpl(t, CplCa));
    wait_drained(2000);

    // poisoned first part, the second part is dropped silently
    answered_read(64'h1_2000, 128, 2, 1'b0, 1'b1, t, parts);
    parts[0].hdr.ep = 1'b1;
    link_q.push_back(expect_event(parts[0], ErrPoisoned));
    link_q.push_back(parts[1]);
    wait_drained(2000);

    // header mismatches fail the read with an Unexpected Completion
    for (int kind = 0; kind < 6; kind++) begin
      answered_read(64'h1_3000 + 256 * kind, 128, 3, 1'b0, 1'b1, t, parts);
      c = parts[kind%2];
      unique case (kind)
        0: c.hdr.requester_id = t.rid + 1'b1;
        1: c.hdr.lower_addr = c.hdr.lower_addr + 7'd4;
        2: c.hdr.byte_count = c.hdr.byte_count - 12'd4;
        3: c.hdr.tc = 3'd1;
        4: c.hdr.attr[1] = !c.hdr.attr[1];
        default: c.hdr.length = c.hdr.length + 1'b1;
      endcase
      if (kind == 5) begin
        c.payload.push_back(host_dw(0));
        c.total_dw++;
      end
      void'(expect_event(c, ErrUnexpCpl));
      link_q.push_back(parts[0]);
      link_q.push_back(parts[1]);
      wait_drained(2000);
    end

    // a completion before its read was sent
    add_request(64'h1_4000, 64, 0, 512, 1'b0);
    t         = last_req();
    t.lost    = 1'b1;
    t.no_send = 1'b1;
    t.fail    = 1'b1;
    wait_sent(t);
    parts.delete();
    split_tlp(t, 64, 1, parts);
    link_q.push_back(expect_event(parts[0], ErrUnexpCpl));
    wait_drained(2000);

    // a completion for a free tag
    fake       = new();
    fake.index = -1;
    fake.tag   = NumTags - 2;
    fake.addr  = 64'h1_5000;
    fake.len   = 32;
    link_q.push_back(expect_event(make_cpl(fake, fake.addr, 32, 32), ErrUnexpCpl));
    wait_cycles(50);

    // A part other than the last that ends inside a 64-byte line breaks the
    // split rule, so it is unexpected and the read fails. The rest of the
    // read is then dropped without a trace.
    for (int lane_pair = 0; lane_pair < 2; lane_pair++) begin
      add_request(64'h1_6100 + 64'h100 * lane_pair, 128, 2, 512, 1'b0);
      t      = last_req();
      t.lost = 1'b1;
      t.fail = 1'b1;
      wait_sent(t);
      c = make_cpl(t, t.addr, 32 + 16 * lane_pair, 128);
      link_q.push_back(expect_event(c, ErrUnexpCpl));
      c = make_cpl(t, t.addr + 32 + 16 * lane_pair, 96 - 16 * lane_pair, 96 - 16 * lane_pair);
      link_q.push_back(c);
      wait_drained(2000);
    end

    // malformed first part in lane 0 with the second part in lane 1
    answered_read(64'h1_603c, 8, 1, 1'b0, 1'b1, t, parts);
    parts[0].malformed = 1'b1;
    link_q.push_back(parts[0]);
    link_q.push_back(parts[1]);
    wait_drained(2000);

    // an extra completion for a read that has all its data
    ready_pct = 0;
    answered_read(64'h1_7000, 64, 2, 1'b0, 1'b0, t, parts);
    link_q.push_back(parts[0]);
    c = make_cpl(t, t.addr, 64, 64);
    c.final_part = 1'b0;
    link_q.push_back(expect_event(c, ErrUnexpCpl));
    wait_cycles(40);
    ready_pct = 100;
    wait_drained(2000);

    // an aborted placeholder between two reads of one stream
    add_request(64'h1_8010, 200, 0, 128, 1'b0);
    add_placeholder(64'h1_9000, 3000, 0);
    add_request(64'h1_a000, 64, 0, 128, 1'b1);
    wait_drained(5000);
  endtask

  // Receive throughput of 64-byte completions packed two starts per beat
  // The rate runs from the first completion beat on the link to the last
  // delivered beat, so every cycle of latency and drain counts against it
  task automatic measure_rate(bit in_order, int read_len, output real rate, output real link_rate);
    longint start;
    random_order    = !in_order;
    bytes_delivered = 0;
    beats_delivered = 0;
    for (int i = 0; i < 3000 * 64 / read_len; i++) begin
      add_request(64'h10_0000 + read_len * i, read_len, $urandom_range(3), 512, 1'b0);
    end
    while (!seg_beat_valid) begin
      @(posedge clk);
    end
    start       = cycle;
    link_busy   = 0;
    link_cycles = 0;
    while (outstanding() > 0) begin
      @(posedge clk);
      if (req_q.size() > 0) begin
        link_cycles++;
        link_busy += seg_beat_valid;
      end
      if (cycle - start > 100000) begin
        $fatal(1, "throughput run did not finish");
      end
    end
    rate      = real'(bytes_delivered) / real'(last_beat_cycle - start + 1);
    link_rate = real'(link_busy) / real'(link_cycles);
    wait_cycles(20);
  endtask

  // Single-beat reads that wait in the log, then leave with ready held high
  task automatic measure_burst(output real beats_per_cycle);
    tlp_c burst[$];
    ready_pct = 0;
    for (int i = 0; i < 200; i++) begin
      add_request(64'h20_0000 + 64 * i, 64, $urandom_range(3), 512, 1'b0);
    end
    burst = req_q;
    foreach (burst[i]) begin
      while (!burst[i].complete) begin
        @(posedge clk);
      end
    end
    wait_cycles(20);
    beats_delivered = 0;
    ready_pct       = 100;
    wait_drained(5000);
    beats_per_cycle = real'(beats_delivered) / real'(last_beat_cycle - first_beat_cycle + 1);
  endtask

  task automatic test_throughput();
    real in_order_rate;
    real random_rate;
    real in_order_link;
    real random_link;
    real   burst_rate;
    int    read_len;
    string variant;
    rcb          = 64;
    host_latency = 6;
    if (!$value$plusargs("window=%d", reorder_window)) begin
      reorder_window = 16;
    end
    if (!$value$plusargs("read_len=%d", read_len)) begin
      read_len = 64;
    end
    // Figures of other read lengths and windows are named after them
    variant = (read_len == 64 && reorder_window == 16) ? "" :
        $sformatf("_len%0d_window%0d", read_len, reorder_window);
    measure_rate(1'b1, read_len, in_order_rate, in_order_link);
    measure_rate(1'b0, read_len, random_rate, random_link);
    $display("link busy %0.3f in order, %0.3f in random order while reads were waiting",
             in_order_link, random_link);
    $display("FIGURE tag_cpl_rx_bytes_per_cycle_in_order%s %0.1f", variant, in_order_rate);
    $display("FIGURE tag_cpl_rx_bytes_per_cycle_random%s %0.1f", variant, random_rate);
    measure_burst(burst_rate);
    $display("FIGURE tag_cpl_single_beat_reads_beats_per_cycle%s %0.2f", variant, burst_rate);
    if (burst_rate < 0.95) begin
      $error("single-beat reads leave at under 0.95 beats per cycle");
      errors++;
    end
    if (in_order_rate < 40.0 || random_rate < 40.0) begin
      $error("receive rate under 40 bytes per cycle");
      errors++;
    end
  endtask

  // Requester ID changed with reads outstanding. The requester stops
  // presenting tag requests, adopts the new ID and builds its next headers
  // with it; the old reads complete with the old ID.
  task automatic test_rid_change();
    tlp_c old_reads[$];
    tlp_c late;
    int   waited;
    host_latency = 30;
    rcb          = 64;
    for (int i = 0; i < 24; i++) begin
      add_request(64'h4_0000 + 64'h200 * i, 64 + 64 * (i % 4), i % 4, 512, 1'b0);
      old_reads.push_back(last_req());
      old_reads[i].hold = 1'b1;
    end
    wait_all_granted(500);
    wait_cycles(20);

    // a request waits for its grant while the change arrives
    ready_pct = 100;
    add_request(64'h5_0000, 128, 0, 512, 1'b0);
    late = last_req();
    req_enable = 1'b0;
    wait_cycles(2);
    cfg_next.requester_id = OwnRid ^ 16'h0101;
    cfg_pend = 1'b1;
    wait_cycles(1);
    waited = 0;
    while (!cfg_adopted) begin
      @(posedge clk);
      if (++waited > 20) begin
        $fatal(1, "requester ID change not adopted with no tag request presented");
      end
    end
    // the waiting request is presented while the change is still pending
    requester_rid = cfg_next.requester_id;
    req_enable    = 1'b1;
    wait_granted(late);
    wait_cycles(2);
    cfg_pend = 1'b0;

    // new reads, then the held completions of the old ones
    for (int i = 0; i < 24; i++) begin
      add_request(64'h6_0000 + 64'h200 * i, 64 + 64 * (i % 3), i % 4, 512, 1'b0);
    end
    wait_all_granted(500);
    if (late.rid != cfg_next.requester_id) begin
      $error("read granted after the change carries ID %h", late.rid);
      errors++;
    end
    foreach (old_reads[i]) begin
      if (old_reads[i].rid != OwnRid) begin
        $error("read %0d before the change carries ID %h", old_reads[i].index, old_reads[i].rid);
        errors++;
      end
      old_reads[i].hold = 1'b0;
    end
    wait_drained(20000);

    // a completion with the old ID for a new read is still unexpected
    begin
      tlp_c t;
      cpl_c parts[$];
      add_request(64'h7_0000, 128, 1, 512, 1'b0);
      t      = last_req();
      t.lost = 1'b1;
      t.fail = 1'b1;
      wait_sent(t);
      split_tlp(t, 64, 1, parts);
      parts[0].hdr.requester_id = OwnRid;
      void'(expect_event(parts[0], ErrUnexpCpl));
      link_q.push_back(parts[0]);
      link_q.push_back(parts[1]);
      wait_drained(2000);
    end
  endtask

  // Short reads that cross a 64-byte boundary take two lines for a few
  // bytes, so two such completions in a beat write four lines. First every
  // tag holds one, with the whole log reserved, and all their completions
  // arrive back to back. Then a stream of them runs with read data stalls.
  task automatic test_lines();
    tlp_c held[$];
    ready_pct      = 100;
    host_latency   = 4;
    rcb            = 4096;  // one completion per read
    random_order   = 1'b1;
    reorder_window = 0;
    for (int i = 0; i < int'(NumTags); i++) begin
      add_request(64'h80_0000 + 128 * i + 60 - 4 * (i % 4), 8 + 4 * (i % 3), i % 4, 512, 1'b0);
      held.push_back(last_req());
      held[i].hold = 1'b1;
    end
    wait_all_granted(2000);
    wait_cycles(20);
    foreach (held[i]) begin
      held[i].hold = 1'b0;
    end
    wait_drained(20000);

    ready_pct = 60;
    rcb       = 0;
    for (int i = 0; i < 800; i++) begin
      longint base;
      base = 64'ha0_0000 + 64 * i;
      if ($urandom_range(3) == 0) begin
        add_request(base + $urandom_range(63), 1 + $urandom_range(200), $urandom_range(3), 128,
                    1'b0);
      end else begin
        add_request(base + 64 - $urandom_range(1, 12), 2 + $urandom_range(14), $urandom_range(3),
                    512, 1'b0);
      end
    end
    wait_drained(100000);
  endtask

  // Failed and aborted reads keep their tags until the last beat is accepted,
  // and an aborted read takes no log lines
  task automatic test_held_tags();
    tlp_c slow;
    tlp_c t;
    tlp_c full[$];
    tlp_c big;
    cpl_c parts[$];
    int waited;
    rcb          = 64;
    random_order = 1'b0;

    // CA, UR and aborted reads wait behind a slow read of their stream
    add_request(64'h2_0000, 256, 0, 512, 1'b0);
    slow      = last_req();
    slow.lost = 1'b1;
    answered_read(64'h2_1000, 128, 0, 1'b0, 1'b1, t, parts);
    link_q.push_back(parts[0]);
    link_q.push_back(make_status_cpl(t, CplCa));
    add_request(64'h2_2010, 100, 0, 512, 1'b0);
    t      = last_req();
    t.lost = 1'b1;
    t.fail = 1'b1;
    wait_sent(t);
    link_q.push_back(make_status_cpl(t, CplUr));
    add_placeholder(64'h2_3020, 5000, 0);

    // new reads on the other streams turn the free tags over meanwhile
    for (int i = 0; i < 60; i++) begin
      add_request(64'h2_8000 + 64 * i, 64, 1 + i % 3, 512, 1'b0);
    end
    wait_all_granted(3000);
    wait_cycles(300);
    parts.delete();
    split_tlp(slow, 64, 1, parts);
    send_parts(parts);
    wait_drained(5000);

    // a 64 KB placeholder of 1,025 beats is granted while every line is reserved
    for (int i = 0; i < 8; i++) begin
      add_request(64'h4_0000 + 4096 * i, 4096, 3, 4096, 1'b0);
      t      = last_req();
      t.lost = 1'b1;
      full.push_back(t);
    end
    wait_all_granted(2000);
    add_placeholder(64'h5_003f, 65536, 2);
    big = last_req();
    wait_all_granted(200);
    waited = 0;
    while (!big.delivered) begin
      @(posedge clk);
      waited++;
      if (waited > 4000) begin
        $fatal(1, "placeholder delivered %0d of 1025 beats", big.beats_done);
      end
    end
    if (big.beats_done != 1025) begin
      $error("placeholder delivered %0d beats, expected 1025", big.beats_done);
      errors++;
    end
    foreach (full[i]) begin
      parts.delete();
      split_tlp(full[i], 64, 2, parts);
      foreach (parts[j]) begin
        link_q.push_back(parts[j]);
      end
    end
    wait_drained(20000);
  endtask

  // A read chosen before a function reset and sent after it restarts the
  // quarantine of its retired tag at the send
  task automatic test_flr_send();
    tlp_c held;
    tlp_c fresh[$];
    longint reuse_cycle;
    longint period;
    period                     = (425000 >> TimeoutShift) - 1;
    cfg_next.cpl_timeout_dis   = 1'b0;
    cfg_next.cpl_timeout_range = 4'h0;
    host_latency               = 10;
    random_order               = 1'b0;
    wait_cycles(5);

    add_request(64'h6_0000, 64, 0, 512, 1'b0);
    held         = last_req();
    held.no_send = 1'b1;
    held.lost    = 1'b1;
    held.fail    = 1'b1;
    wait_granted(held);
    wait_cycles(4);

    req_enable = 1'b0;
    @(posedge clk);
    #1;
    fn_reset = 1'b1;
    forget_all();
    wait_cycles(30);
    #1;
    fn_reset   = 1'b0;
    req_enable = 1'b1;

    // the read leaves well inside the quarantine that the reset started
    wait_cycles(int'(period));
    sent_q.push_back(held.tag);
    sent_at.push_back(cycle);
    while (held.sent_cycle == 0) begin
      @(posedge clk);
    end

    // short reads keep the tags turning over until the quarantine has ended
    while (cycle < held.sent_cycle + 4 * period) begin
      // few reads at a time, so that none of them times out
      if (outstanding() < 16) begin
        add_request(64'h7_0000 + 64 * (fresh.size() % 1024), 64, fresh.size() % 4, 512, 1'b0);
        fresh.push_back(last_req());
      end
      @(posedge clk);
    end
    wait_drained(5000);

    reuse_cycle = -1;
    foreach (fresh[i]) begin
      if (fresh[i].tag == held.tag && reuse_cycle < 0) begin
        reuse_cycle = fresh[i].grant_cycle;
      end
    end
    $display("tag %0d sent %0d cycles after the reset, reused %0d cycles after the send", held.tag,
             held.sent_cycle, reuse_cycle - held.sent_cycle);
    if (reuse_cycle < 0) begin
      $error("tag %0d never reused after its quarantine", held.tag);
      errors++;
    end else if (reuse_cycle < held.sent_cycle + 2 * period) begin
      $error("tag %0d reused %0d cycles after its read was sent", held.tag,
             reuse_cycle - held.sent_cycle);
      errors++;
    end
  endtask

  // Free lines left in two banks only, then a burst of two-line completions
  // at two a beat. Lines that arrive every eight cycles all find the same
  // first free bank, so the fill uses up six banks one after the other.
  task automatic test_bank_burst();
    tlp_c head;
    tlp_c fill [$];
    tlp_c burst[$];
    cpl_c parts[$];
    rcb          = 64;
    random_order = 1'b0;

    // an unanswered read holds stream 1 back, so its lines stay in the log
    add_request(64'hc0_0000, 64, 1, 512, 1'b0);
    head      = last_req();
    head.lost = 1'b1;
    for (int i = 0; i < 6; i++) begin
      add_request(64'hc1_0000 + 4096 * i, 4096, 1, 4096, 1'b0);
      fill.push_back(last_req());
      fill[i].lost = 1'b1;
    end
    wait_all_granted(2000);
    wait_cycles(20);
    foreach (fill[i]) begin
      parts.delete();
      split_tlp(fill[i], 64, 1, parts);
      foreach (parts[j]) begin
        link_q.push_back(parts[j]);
        wait_cycles(8);
      end
    end

    // 8-byte reads across a line boundary, each answered by one completion
    for (int i = 0; i < 24; i++) begin
      add_request(64'hc8_003c + 128 * i, 8, 0, 512, 1'b0);
      burst.push_back(last_req());
      burst[i].lost = 1'b1;
    end
    wait_all_granted(200);
    wait_cycles(20);
    foreach (burst[i]) begin
      link_q.push_back(make_cpl(burst[i], burst[i].addr, 8, 8));
    end
    wait_cycles(100);
    link_q.push_back(make_cpl(head, head.addr, 64, 64));
    wait_drained(20000);
  endtask

  // Cycles in which a request fits the reservation but not the bank rule
  int rule_waits;
  int buffer_peak;  // most lines seen in the log's write buffer

  always @(posedge clk) begin
    if (rst_n && int'(dut.u_store.next_count) > buffer_peak) begin
      buffer_peak = int'(dut.u_store.next_count);
    end
  end

  always @(posedge clk) begin
    if (rst_n && tag_req_valid && !tag_req_ready && dut.u_space.reserve_ok &&
        !dut.u_space.bank_ok) begin
      rule_waits++;
    end
  end

  // Banks of the log that hold more than the given number of free lines
  function automatic int banks_above(int lines);
    int n;
    n = 0;
    for (int b = 0; b < 8; b++) begin
      if (int'(dut.u_store.count[b]) > lines) begin
        n++;
      end
    end
    return n;
  endfunction

  // Worst case of the bank rule. Two-line completions, one a beat, go to the
  // two fullest banks, which move through four pairs of banks in a fixed
  // pattern of eight cycles. The reads that land in one pair are given
  // stream 0 and every other read stream 3, whose head is never answered
  // until the end. Once stream 0 is delivered the free lines sit in two
  // banks, and two-line reads answered two a beat follow.
  task automatic test_bank_rule();
    tlp_c head[2];
    tlp_c fill[$];
    int pair_slot[8] = '{1, 0, 0, 0, 0, 0, 1, 0};
    rcb          = 4096;
    random_order = 1'b0;
    ready_pct    = 0;

    add_request(64'hd0_0000, 64, 0, 512, 1'b0);
    head[0]      = last_req();
    head[0].lost = 1'b1;
    add_request(64'hd0_1000, 64, 3, 512, 1'b0);
    head[1]      = last_req();
    head[1].lost = 1'b1;
    for (int i = 0; i < 254; i++) begin
      add_request(64'hd1_003c + 128 * i, 8, pair_slot[i%8] ? 0 : 3, 512, 1'b0);
      fill.push_back(last_req());
      fill[i].lost = 1'b1;
    end
    wait_all_granted(2000);
    wait_cycles(20);
    foreach (fill[i]) begin
      link_q.push_back(make_cpl(fill[i], fill[i].addr, 8, 8));
      wait_cycles(1);
    end
    wait_cycles(20);
    link_q.push_back(make_cpl(head[0], head[0].addr, 64, 64));
    wait_cycles(20);

    ready_pct = 100;
    while (stream_q[0].size() > 0) begin
      @(posedge clk);
    end
    wait_cycles(10);
    for (int b = 0; b < 8; b++) begin
      $display("bank %0d: %0d free lines after stream 0", b, dut.u_store.count[b]);
    end
    if (banks_above(2) != 2) begin
      $error("free lines not gathered into two banks (%0d banks above two lines)", banks_above(2));
      errors++;
    end

    host_latency = 2;
    rcb          = 0;
    for (int i = 0; i < 300; i++) begin
      add_request(64'hd8_003c + 128 * i, 8, 1 + (i % 2), 512, 1'b0);
    end
    wait_all_granted(20000);
    while (stream_q[1].size() > 0 || stream_q[2].size() > 0) begin
      @(posedge clk);
    end
    if (banks_above(2) != 2) begin
      $error("free lines left their two banks during the burst");
      errors++;
    end
    $display("%0d cycles of tag requests held by the bank rule alone", rule_waits);
    if (rule_waits == 0) begin
      $error("the bank rule never held a request");
      errors++;
    end
    link_q.push_back(make_cpl(head[1], head[1].addr, 64, 64));
    wait_drained(20000);
  endtask

  // Tiny reads that mostly cross a line boundary, one completion each, two
  // completions a beat in any order, with the read-data ready switching
  // between stalls and full rate and some reads held back for a while
  task automatic test_random_lines(int requests);
    tlp_c held[$];
    rcb            = 4096;
    random_order   = 1'b1;
    reorder_window = 0;
    host_latency   = 60;
    for (int i = 0; i < requests; i++) begin
      longint base;
      int     len;
      base = 64'he0_0000 + 64 * i;
      len  = 1 + $urandom_range(15);
      if ($urandom_range(3) == 0) begin
        add_request(base + $urandom_range(63 - len + 1), len, $urandom_range(3), 512, 1'b0);
      end else begin
        add_request(base + 64 - $urandom_range(1, len - 1 > 0 ? len - 1 : 1), len, $urandom_range(3
                    ), 512, 1'b0);
      end
      if ($urandom_range(15) == 0) begin
        held.push_back(last_req());
        held[held.size()-1].hold = 1'b1;
      end
      if (i % 200 == 0) begin
        ready_pct = ($urandom_range(1) == 0) ? 20 + $urandom_range(40) : 100;
        foreach (held[j]) begin
          held[j].hold = 1'b0;
        end
        held.delete();
      end
    end
    wait_all_granted(200000);
    foreach (held[j]) begin
      held[j].hold = 1'b0;
    end
    ready_pct = 100;
    wait_drained(100000);
  endtask

  task automatic run_test(string name);
    if (name == "dr1") begin
      test_dr1();
    end else if (name == "dr2") begin
      test_dr2();
    end else if (name == "dr2_queued") begin
      test_dr2_queued();
    end else if (name == "withdraw") begin
      test_withdraw();
    end else if (name == "random") begin
      int requests;
      if (!$value$plusargs("requests=%d", requests)) begin
        requests = 800;
      end
      if (!$value$plusargs("faults=%d", fault_permille)) begin
        fault_permille = 0;
      end
      if ($value$plusargs("withdraw=%d", withdraw_permille)) begin
        pend_auto = 1'b1;
      end
      test_random(requests);
    end else if (name == "timeout") begin
      test_timeout();
    end else if (name == "fn_reset") begin
      test_fn_reset();
    end else if (name == "reset_grant") begin
      int delay;
      if (!$value$plusargs("delay=%d", delay)) begin
        delay = 0;
      end
      test_reset_grant(delay);
    end else if (name == "errors") begin
      test_errors();
    end else if (name == "held_tags") begin
      test_held_tags();
    end else if (name == "flr_send") begin
      test_flr_send();
    end else if (name == "bank_burst") begin
      test_bank_burst();
    end else if (name == "bank_rule") begin
      test_bank_rule();
    end else if (name == "random_lines") begin
      int requests;
      if (!$value$plusargs("requests=%d", requests)) begin
        requests = 3000;
      end
      test_random_lines(requests);
    end else if (name == "lines") begin
      test_lines();
    end else if (name == "rid_change") begin
      test_rid_change();
    end else if (name == "throughput") begin
      test_throughput();
    end else begin
      $fatal(1, "unknown test %s", name);
    end
  endtask

  // MAIN
  initial begin
    errors                   = 0;
    rule_waits               = 0;
    buffer_peak              = 0;
    cycle                    = 0;
    watchdog_limit           = 400000;
    active_stream            = -1;
    ready_pct                = 100;
    gap_pct                  = 0;
    host_latency             = 20;
    rcb                      = 0;
    posted_traffic           = 1'b0;
    random_order             = 1'b1;
    reorder_window           = 0;
    fault_permille           = 0;
    withdraw_permille        = 0;
    pend_auto                = 1'b0;
    force_withdraw           = 1'b0;
    withdraw_left            = 0;
    withdraw_count           = 0;
    resplit_count            = 0;
    cfg_pend                 = 1'b0;
    req_enable               = 1'b1;
    rst_n                    = 1'b0;
    fn_reset                 = 1'b0;
    tag_req_valid            = 1'b0;
    tag_req                  = '0;
    rd_sent_valid            = '0;
    rd_sent_tag              = '0;
    seg_beat_valid           = 1'b0;
    seg                      = '0;
    seg_data                 = '0;
    p_rcv_count              = '0;
    p_done_count             = '0;
    dma_rd_ready             = 1'b0;
    cfg_next                 = '0;
    cfg_next.requester_id    = OwnRid;
    requester_rid            = OwnRid;
    cfg_next.ext_tag_en      = 1'b1;
    cfg_next.cpl_timeout_dis = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    host_seed = $urandom();
    reset_dut();
    run_test(test_name);
    wait_cycles(30);
    $display("write buffer peak %0d lines", buffer_peak);
    if (req_q.size() != 0 || exp_evt_type.size() != 0) begin
      $error("%0d tag requests and %0d error events still expected", req_q.size(),
             exp_evt_type.size());
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
