  // Directed tests of the design-as-built review cases, dispatched by name.

  // ====================================================================
  // REVIEW TEST MONITORS

  localparam longint RvHeldCycle = 64'h0fff_ffff_ffff_ffff;

  int unsigned     rv_two_start_beats;  // transferred beats with a start in each lane
  int unsigned     rv_two_read_beats;  // the same with a read TLP in lane 1
  bit              rv_drop_lane1;  // host never answers the lane 1 read of the next two-read beat
  int unsigned     rv_rsp_last;  // target responses with last transferred
  longint unsigned rv_hold_addr[$];  // host holds back completions of reads at these addresses
  longint unsigned rv_drop_addr[$];  // host never answers reads at these addresses
  int              rv_lane1_tag = -1;
  int unsigned     rv_dropped;
  tb_tlp           rv_dropped_tlp[$];

  // Queued-traffic window after a credit release
  int unsigned     rv_win_left;  // short TLP starts still to count
  int unsigned     rv_win_beats;
  int unsigned     rv_win_starts;
  int unsigned     rv_win_two;
  longint          rv_win_first;
  longint          rv_win_last;

  // Read data beats per request id
  bit              rv_watch[int unsigned];
  int unsigned     rv_watch_beats[int unsigned];
  int unsigned     rv_watch_err[int unsigned];
  int unsigned     rv_rd_beats_total;
  longint          rv_first_accept;  // first read request taken since the last offer

  logic            rv_rd_gate;

  // Reset edges: the fourth edge sampling rst_n high, and the first sampling fc_link_up high
  // after it was sampled low
  int unsigned     rv_rst_high_edges;
  longint          rv_rst_e4 = -1;
  longint          rv_link_edge = -1;
  bit              rv_link_seen_low;

  always @(posedge clk) begin
    if (!rst_n) begin
      rv_rst_high_edges = 0;
      rv_rst_e4 = -1;
    end else begin
      rv_rst_high_edges++;
      if (rv_rst_high_edges == 4) rv_rst_e4 = cycle;
    end
    if (!fc_link_up) rv_link_seen_low = 1;
    else if (rv_link_seen_low) begin
      rv_link_seen_low = 0;
      rv_link_edge = cycle;
    end
  end

  // First edge at which a port may take a transfer after rst_n or link down
  function automatic longint rv_first_edge(bit after_rst);
    if (after_rst && rv_rst_e4 > rv_link_edge + 1) return rv_rst_e4;
    return rv_link_edge + 1;
  endfunction

  function automatic bit rv_is_read_dw0(logic [31:0] dw0);
    return dw0[7:5] inside {Fmt3DwNoData, Fmt4DwNoData} && dw0[4:0] == TypeMem;
  endfunction

  always @(posedge clk) begin
    if (rst_n && tx_valid && !tx_wait) begin
      int unsigned starts;
      starts = tx_sop[0] + tx_sop[1];
      if (tx_sop == 2'b11) begin
        rv_two_start_beats++;
        if (rv_is_read_dw0(tx_data[32*8+:32])) begin
          rv_two_read_beats++;
          if (rv_drop_lane1 && rv_lane1_tag < 0 && rv_is_read_dw0(tx_data[31:0]))
            rv_lane1_tag = int'(tx_data[32*9+16+:8]);
        end
      end
      if (rv_win_left != 0) begin
        if (rv_win_beats == 0) rv_win_first = cycle;
        rv_win_last = cycle;
        rv_win_beats++;
        if (starts > rv_win_left) starts = rv_win_left;
        rv_win_starts += starts;
        if (tx_sop == 2'b11) rv_win_two++;
        rv_win_left -= starts;
      end
    end
    if (rst_n && tgt_rsp_valid && tgt_rsp_ready && tgt_rsp.last) rv_rsp_last++;
    if (rst_n && dma_rd_req_valid && dma_rd_req_ready && rv_first_accept == 0)
      rv_first_accept = cycle;
    if (rst_n && dma_rd_valid && dma_rd_ready) begin
      rv_rd_beats_total++;
      if (rv_watch.exists(dma_rd.id)) begin
        rv_watch_beats[dma_rd.id]++;
        if (dma_rd.err) rv_watch_err[dma_rd.id]++;
      end
    end
  end

  // Host completions held back or dropped, decided one cycle after the read reaches the host
  // (the host answers no earlier than four cycles after it)
  always @(posedge clk) begin
    for (int i = host_reads.size() - 1; i >= 0; i--) begin
      host_read h;
      bit drop;
      h = host_reads[i];
      drop = 0;
      foreach (rv_drop_addr[k]) if (h.req.byte_addr() == rv_drop_addr[k]) drop = 1;
      if (rv_drop_lane1 && rv_lane1_tag >= 0 && h.req.tag == rv_lane1_tag && h.owner != null &&
          h.next == h.req.byte_addr()) begin
        drop = 1;
        rv_drop_lane1 = 0;
      end
      if (drop) begin
        if (h.owner != null) rm.mark_failed(h.owner, h.req.byte_addr(), h.stop);
        host_ignored.push_back(h.req);
        rv_dropped_tlp.push_back(h.req);
        rv_dropped++;
        rm.err_expected[ErrCplTimeout]++;
        $display("cycle %0d: host drops read tag %0d at %h", cycle, h.req.tag, h.req.byte_addr());
        host_reads.delete(i);
        continue;
      end
      foreach (rv_hold_addr[k])
        if (h.req.byte_addr() == rv_hold_addr[k] && h.ready_cycle != RvHeldCycle) begin
          h.ready_cycle = RvHeldCycle;
          $display("cycle %0d: host holds back read tag %0d at %h", cycle, h.req.tag,
                   h.req.byte_addr());
        end
    end
    if (!rv_drop_lane1) rv_lane1_tag = -1;
  end

  // ====================================================================
  // REVIEW TEST HELPERS

  // Completion of one host read from its next byte up to stop; the read leaves the host at its end
  function automatic tb_tlp rv_cpl(host_read h, longint unsigned stop);
    tb_tlp c;
    longint unsigned dw_start;
    dw_start = h.next & ~64'd3;
    c = new();
    c.fmt = Fmt3DwData;
    c.typ = TypeCpl;
    c.tc = h.req.tc;
    c.attr = h.req.attr;
    c.completer_id = HostRid;
    c.requester_id = h.req.requester_id;
    c.tag = h.req.tag;
    c.status = CplSc;
    c.byte_count = 12'(h.stop - h.next);
    c.lower_addr = h.next[6:0];
    c.length = 10'((stop - dw_start + 3) / 4);
    for (int i = 0; i < c.len_dw(); i++) begin
      logic [31:0] dw;
      for (int b = 0; b < 4; b++) dw[8*b+:8] = host_byte(dw_start + 4 * i + b);
      c.data.push_back(dw);
    end
    if (h.owner != null) begin
      for (longint unsigned a = h.next; a < stop; a++) h.owner.host_bytes[a] = host_byte(a);
      if (!c.attr[1])
        for (longint unsigned a = h.next & ~64'd63; a < stop; a += 64)
          h.owner.posted_need[a] = rm.posted_sent;
    end
    rx_send(c);
    h.next = stop;
    if (h.next == h.stop) begin
      host_tag_busy[h.req.tag] = 0;
      foreach (host_reads[i])
        if (host_reads[i] == h) begin
          host_reads.delete(i);
          break;
        end
    end
    return c;
  endfunction

  function automatic int unsigned rv_unsent_reads();
    int unsigned n;
    n = 0;
    foreach (rm.rd_np[i]) if (rm.rd_np[i].cursor < rm.rd_np[i].req_end()) n++;
    return n;
  endfunction

  function automatic int rv_find_host_read(longint unsigned byte_addr);
    foreach (host_reads[i]) if (host_reads[i].req.byte_addr() == byte_addr) return i;
    return -1;
  endfunction

  function automatic void rv_release_holds();
    foreach (host_reads[i])
      if (host_reads[i].ready_cycle == RvHeldCycle) host_reads[i].ready_cycle = cycle;
    rv_hold_addr.delete();
  endfunction

  function automatic void rv_watch_id(int unsigned id);
    rv_watch[id] = 1;
    rv_watch_beats[id] = 0;
    rv_watch_err[id] = 0;
  endfunction

  // Waits until no read TLP has left for the given number of cycles
  task automatic rv_wait_reads_settle(int unsigned quiet, longint limit);
    int unsigned last;
    longint since;
    longint start;
    start = cycle;
    last = rm.n_rd_tlps;
    since = cycle;
    while (cycle - since < quiet && cycle - start < limit) begin
      @(posedge clk);
      if (rm.n_rd_tlps != last) begin
        last = rm.n_rd_tlps;
        since = cycle;
      end
    end
  endtask

  function automatic int rv_find_msg(hnt_msg_t m, int unsigned from);
    for (int k = from; k < tx_log.size(); k++) begin
      tb_tlp t = logged(k);
      if (t != null && t.kind() inside {KindMsg, KindMsgD} && t.msg_code == m.code &&
          t.msg_hdr == m.hdr_dw23)
        return k;
    end
    return -1;
  endfunction

  // Log positions of the first and last write TLP inside a byte range
  function automatic void rv_write_span(longint unsigned from_addr, longint unsigned to_addr,
                                        int unsigned from, output int first, output int last,
                                        output int unsigned bytes);
    first = -1;
    last = -1;
    bytes = 0;
    for (int k = from; k < tx_log.size(); k++) begin
      tb_tlp t = logged(k);
      if (t == null || t.kind() != KindMemWr) continue;
      if (t.byte_addr() < from_addr || t.byte_addr() >= to_addr) continue;
      if (first < 0) first = k;
      last = k;
      bytes += t.byte_len();
    end
  endfunction

  // ====================================================================
  // AB-1: FLR WRITE ANSWERED BEHIND A 4 KB BAR READ

  task automatic test_ab1_flr_answered();
    hnt_fc_cnt_t partner;
    hnt_cfg_t c;
    int lat;
    int tag_big;
    int tag_cfg;
    int unsigned rsp_before;
    int unsigned left_at_flr;
    longint start;
    longint ack_cycle;

    // Slow completion credits, returned late, and replay waits
    partner = '0;
    partner.cplh = 4;
    partner.cpld = 24;
    credit_late_max = 60;
    relink(partner);
    c = rm.cfg_now;
    c.mps = Size128;
    cfg_change(c, "mps", lat);
    tx_wait_pct = 30;
    tx_long_wait_pct = 2;

    rsp_before = rv_rsp_last;
    tag_big = host_bar_read(Bar0Base + 64'h4_0000, 4096, 0);
    tag_cfg = host_cfg(1, 10'h01e, 32'h0000_8000);

    // The application answers both; configuration space asks for the FLR two cycles later
    start = cycle;
    while (rv_rsp_last < rsp_before + 2 && cycle - start < 60_000) @(posedge clk);
    if (rv_rsp_last < rsp_before + 2) begin
      tb_fail("the target responses of the 4 KB read and the configuration write were not taken");
      return;
    end
    left_at_flr = host_reqs[tag_big].left;
    $display("cycle %0d: both responses taken, %0d of 4096 read bytes still to reach the host",
             cycle, left_at_flr);
    rm.loose = 1;
    fn_in_reset = 1;
    c.flr = 1;
    cfg_change(c, "flr", lat);
    check_latency(lat, "FLR behind an answered 4 KB read");
    ack_cycle = cycle;
    drop_function_state();

    // Both answered requests get every completion, whole
    start = cycle;
    while ((host_reqs[tag_cfg].busy || host_reqs[tag_big].busy) && cycle - start < 20_000)
      @(posedge clk);
    if (host_reqs[tag_cfg].busy)
      tb_fail("the completion of the configuration write that set Initiate FLR never reached the host");
    else $display("completion of the FLR write reached the host %0d cycles after the FLR acknowledge",
                  cycle - ack_cycle);
    if (host_reqs[tag_big].busy)
      tb_fail($sformatf("the 4 KB read answered before the FLR got %0d of 4096 bytes",
                        4096 - host_reqs[tag_big].left));
    if (left_at_flr == 0) tb_fail("every completion of the 4 KB read had left before the FLR");
    rm.n_misc++;

    // Requests that got no answer are forgotten, so the later traffic is still checked
    foreach (host_reqs[i])
      if (host_reqs[i] != null && host_reqs[i].busy) begin
        host_reqs[i].busy = 0;
        host_req_busy--;
      end

    repeat (200) @(posedge clk);
    c.flr = 0;
    cfg_change(c, "flr", lat);
    rm.loose = 0;
    fn_in_reset = 0;
    tx_long_wait_pct = 0;

    // Later requests of every kind
    void'(host_cfg(0, 10'h01e, 0));
    void'(host_bar_read(Bar0Base + 64'h4_1000, 512, 0));
    dma_read(RdRegionLow + 64'h81_0000, 256, 0, 0, 0);
    dma_write(WrRegionLow + 64'h81_0000 + 3, 300, 0, 0);
    drain(60_000);
    min_checks = 12;
  endtask

  // ====================================================================
  // AB-2: MESSAGE AFTER THE LAST BEAT OF A WRITE

  // Write data beats and the message taken, by cycle
  longint rv_wr_beat_cycle[$];
  longint rv_msg_accept;

  always @(posedge clk) begin
    if (rst_n && dma_wr_data_valid && dma_wr_data_ready) rv_wr_beat_cycle.push_back(cycle);
    if (rst_n && msg_tx_valid && msg_tx_ready) rv_msg_accept = cycle;
  end

  // Every write TLP whose last byte was taken before or with the message leaves ahead of it,
  // every other one after it
  function automatic void rv_check_cut(hnt_msg_t m, longint unsigned a, int unsigned len,
                                       int unsigned mark, string what);
    int msg_at;
    int unsigned bytes;
    int unsigned ahead;
    int unsigned behind;
    msg_at = rv_find_msg(m, mark);
    if (msg_at < 0) begin
      tb_fail($sformatf("%s: message not found on the link", what));
      return;
    end
    bytes = 0;
    ahead = 0;
    behind = 0;
    for (int k = mark; k < tx_log.size(); k++) begin
      tb_tlp t = logged(k);
      int unsigned last_beat;
      bit earlier;
      if (t == null || t.kind() != KindMemWr) continue;
      if (t.byte_addr() < a || t.byte_addr() >= a + len) continue;
      bytes += t.byte_len();
      last_beat = (t.byte_addr() + t.byte_len() - 1 - a) / 64;
      if (last_beat >= rv_wr_beat_cycle.size()) begin
        tb_fail($sformatf("%s: write TLP at %h sent before its data was taken", what, t.byte_addr()));
        continue;
      end
      earlier = rv_wr_beat_cycle[last_beat] <= rv_msg_accept;
      if (earlier) ahead++;
      else behind++;
      if (earlier && k > msg_at)
        tb_fail($sformatf("%s: write TLP at %h, last byte taken in cycle %0d, left after the message taken in cycle %0d",
                          what, t.byte_addr(), rv_wr_beat_cycle[last_beat], rv_msg_accept));
      if (!earlier && k < msg_at)
        tb_fail($sformatf("%s: write TLP at %h, last byte taken in cycle %0d, left ahead of the message taken in cycle %0d",
                          what, t.byte_addr(), rv_wr_beat_cycle[last_beat], rv_msg_accept));
    end
    if (bytes != len) tb_fail($sformatf("%s: write TLPs carried %0d of %0d bytes", what, bytes, len));
    $display("%s: message taken %0d cycles after the write's last beat, %0d write TLPs ahead of it, %0d behind",
             what, rv_msg_accept - rv_wr_beat_cycle[rv_wr_beat_cycle.size()-1], ahead, behind);
    rm.n_misc++;
  endfunction

  // One write and one message: kind 0 presents the message from the cycle after the write's
  // last beat is taken, kind 1 in the cycle the last beat is presented, kind 2 after the write
  // request is taken and before any of its data
  task automatic rv_msg_round(int unsigned kind, longint unsigned a, int unsigned len, string what);
    hnt_msg_t m;
    int unsigned mark;
    longint start;
    bit found;
    mark = tx_log.size();
    rv_wr_beat_cycle.delete();
    rv_msg_accept = -1;
    #1 force msg_tx_valid = 1'b0;
    app_msg(kind == 2 ? MsgVendor1 : MsgVendor0, 3'b000, kind != 0);
    m = msg_tx_q[msg_tx_q.size()-1];
    if (kind == 2) hold_write_data();
    dma_write(a, len, 0, 0);
    start = cycle;
    found = 0;
    while (!found && cycle - start < 5000) begin
      @(posedge clk);
      case (kind)
        0: found = dma_wr_data_valid && dma_wr_data_ready && dma_wr_data_last;
        1: begin
          #1 found = dma_wr_data_valid && dma_wr_data_last;
        end
        default: found = wr_req_q.size() == 0;
      endcase
    end
    if (!found) begin
      tb_fail($sformatf("%s: the write never reached the point for the message", what));
      #1 release msg_tx_valid;
      if (kind == 2) resume_write_data();
      return;
    end
    if (kind != 1) #1;
    force msg_tx_valid = 1'b1;
    found = 0;
    while (!found && cycle - start < 5000) begin
      @(posedge clk);
      found = msg_tx_valid && msg_tx_ready;
    end
    #1 release msg_tx_valid;
    msg_tx_valid = 1'b0;
    if (kind == 2) begin
      repeat (5) @(posedge clk);
      resume_write_data();
    end
    if (rv_msg_accept < 0) begin
      tb_fail($sformatf("%s: the message was never taken", what));
      return;
    end
    drain(20_000);
    rv_check_cut(m, a, len, mark, what);
  endtask

  task automatic test_ab2_msg_after_write(int unsigned len);
    for (int r = 0; r < 8; r++) begin
      tx_wait_pct = (r >= 4) ? 30 : 0;
      rv_msg_round(0, ((r % 2) ? WrRegionHigh : WrRegionLow) + 64'h90_0000 + 64'h2_0000 * r +
                   (13 * r) % 64, len, $sformatf("after the last beat, round %0d", r));
    end
    for (int r = 0; r < 4; r++) begin
      tx_wait_pct = 20 * (r % 2);
      rv_msg_round(1, WrRegionHigh + 64'hB0_0000 + 64'h2_0000 * r + 7 * r, len,
                   $sformatf("with the last beat, round %0d", r));
    end
    for (int r = 0; r < 4; r++) begin
      tx_wait_pct = 20 * (r % 2);
      rv_msg_round(2, WrRegionLow + 64'hA0_0000 + 64'h2_0000 * r + 4 * r, len,
                   $sformatf("before the first data beat, round %0d", r));
    end
    tx_wait_pct = 0;
    min_checks = 20;
  endtask

  // ====================================================================
  // AB-3: LATE LARGE COMPLETIONS AFTER FLR AND AN MPS DECREASE

  task automatic test_ab3_flr_quarantine_mps();
    hnt_cfg_t c;
    int lat;
    longint start;
    int unsigned beats_before;
    int unsigned late;
    int unsigned big;
    c = rm.cfg_now;
    c.mps = Size512;
    c.mrrs = Size4096;
    c.ext_tag_en = 1;
    cfg_change(c, "mps", lat);
    host_cpl_pause = 1;

    // 200 reads outstanding: four of 4 KB and 196 of 32 bytes, inside the log limit
    for (int k = 0; k < 4; k++) dma_read(RdRegionHigh + 64'h80_0000 + 64'h1000 * k, 4096, k, 0, 0);
    for (int k = 0; k < 196; k++) dma_read(RdRegionLow + 64'h90_0000 + 64 * k + 16, 32, k % 4, 0, 0);
    start = cycle;
    while (host_reads.size() < 200 && cycle - start < 30_000) @(posedge clk);
    $display("%0d reads outstanding at the host before FLR", host_reads.size());
    if (host_reads.size() < 200) tb_fail("fewer than 200 reads outstanding before FLR");

    rm.loose = 1;
    fn_in_reset = 1;
    c.flr = 1;
    cfg_change(c, "flr", lat);
    drop_function_state();
    beats_before = rv_rd_beats_total;
    c.flr = 0;
    cfg_change(c, "flr", lat);
    rm.loose = 0;
    fn_in_reset = 0;

    // Quarantine: MPS lowered, then the late 512-byte completions
    c.mps = Size128;
    cfg_change(c, "mps", lat);
    check_latency(lat, "MPS decrease with tags in quarantine");
    repeat (5) @(posedge clk);
    if (tx_pending) tb_fail("tx_pending high with every tag retired into quarantine");
    late = 0;
    big = 0;
    while (host_reads.size() != 0) begin
      host_read h;
      longint unsigned stop;
      h = host_reads[0];
      stop = (h.next / 512 + 1) * 512;
      if (stop > h.stop) stop = h.stop;
      if (stop - h.next == 512) big++;
      void'(rv_cpl(h, stop));
      late++;
    end
    $display("%0d late completions queued, %0d of them 512 bytes", late, big);
    start = cycle;
    while ((rx_q.size() != 0 || rx_cur != null) && cycle - start < 30_000) @(posedge clk);
    repeat (300) @(posedge clk);
    if (rm.err_seen[ErrMalformed] != 0)
      tb_fail($sformatf("%0d Malformed events for late completions of retired tags",
                        rm.err_seen[ErrMalformed]));
    if (rm.err_seen[ErrUnexpCpl] != 0)
      tb_fail($sformatf("%0d Unexpected Completion events for late completions within quarantine",
                        rm.err_seen[ErrUnexpCpl]));
    if (rm.n_err_msg != 0) tb_fail($sformatf("%0d error messages sent", rm.n_err_msg));
    if (rv_rd_beats_total != beats_before)
      tb_fail($sformatf("%0d read data beats delivered for reads ended by the FLR",
                        rv_rd_beats_total - beats_before));
    rm.n_misc++;

    // New reads at MPS 128 are served normally
    host_cpl_pause = 0;
    for (int k = 0; k < 16; k++)
      dma_read(RdRegionLow + 64'hA0_0000 + 64'h400 * k + 4 * k, 512 + 8 * k, k % 4, 0, 0);
    drain(60_000);
    min_checks = 60;
  endtask

  // ====================================================================
  // AB-4: TWO SHORT TLPS PER TRANSMIT BEAT

  task automatic test_ab4_two_starts();
    hnt_fc_cnt_t partner;
    hnt_cfg_t c;
    int lat;
    int unsigned queued;
    int unsigned reads_seen;
    longint start;
    real rate;

    // One credit of each type that the short TLPs need, and no updates until the release
    partner = '0;
    partner.nph = 1;
    partner.cplh = 1;
    partner.cpld = 1;
    relink(partner);
    c = rm.cfg_now;
    c.cpl_timeout_range = 4'ha;
    cfg_change(c, "cpl_timeout", lat);
    #1 force fc_limit_valid = 1'b0;

    reads_seen = rm.n_rd_tlps;
    for (int k = 0; k < 32; k++)
      dma_read(((k % 2) ? RdRegionHigh : RdRegionLow) + 64'hB0_0000 + 64'h100 * k, 64, k % 4, 0, 0);
    for (int k = 0; k < 16; k++) void'(host_bar_read(Bar0Base + 64'h8000 + 64 * k + 4 * (k % 16), 4, 0));
    start = cycle;
    while ((rd_req_q.size() != 0 || rx_q.size() != 0 || rx_cur != null) && cycle - start < 5000)
      @(posedge clk);
    rv_wait_reads_settle(300, 5000);
    repeat (300) @(posedge clk);
    queued = (32 - (rm.n_rd_tlps - reads_seen)) + host_req_busy;
    $display("%0d read TLPs and %0d BAR read completions held behind the withheld credits",
             32 - (rm.n_rd_tlps - reads_seen), host_req_busy);

    // Release: the backlog leaves, and the host drops the lane 1 read of the first beat that
    // starts two reads
    rv_win_left = queued;
    rv_win_beats = 0;
    rv_win_starts = 0;
    rv_win_two = 0;
    rv_drop_lane1 = 1;
    bogus_fc = tx_limit;
    bogus_fc.nph = tx_limit.nph + 8'd100;
    bogus_fc.cplh = tx_limit.cplh + 8'd100;
    bogus_fc.cpld = tx_limit.cpld + 12'd200;
    tx_limit = bogus_fc;
    bogus_fc_pending = 1;
    release fc_limit_valid;
    start = cycle;
    while (rv_win_left != 0 && cycle - start < 5000) @(posedge clk);
    rate = (rv_win_beats == 0) ? 0.0 : real'(rv_win_starts) / real'(rv_win_beats);
    $display("backlog of %0d short TLPs left in %0d beats over %0d cycles, %0d beats with two starts",
             rv_win_starts, rv_win_beats, rv_win_last - rv_win_first + 1, rv_win_two);
    $display("FIGURE short_tlps_per_beat_queued %0.2f", rate);
    if (rv_win_left != 0) tb_fail($sformatf("%0d queued short TLPs never left", rv_win_left));
    if (rv_win_two == 0) tb_fail("no transmit beat carried two TLP starts while short TLPs were queued");
    rm.n_misc++;

    // With no two-read beat, one read is dropped anyway so the timeout is still checked
    repeat (10) @(posedge clk);
    if (rv_dropped == 0) begin
      rv_drop_lane1 = 0;
      rv_drop_addr.push_back(RdRegionLow + 64'hB8_0000);
      dma_read(RdRegionLow + 64'hB8_0000, 64, 0, 0, 0);
    end
    drain(60_000);
    if (rv_dropped != 1) tb_fail($sformatf("%0d reads dropped by the host, expected one", rv_dropped));
    rv_drop_addr.delete();

    // Later traffic at full credit
    for (int k = 0; k < 8; k++) dma_read(RdRegionLow + 64'hB9_0000 + 64'h200 * k, 256, k % 4, 0, 0);
    drain(20_000);
    min_checks = 100;
  endtask

  task automatic test_ab4_two_starts_random();
    hnt_fc_cnt_t partner;
    hnt_cfg_t c;
    int lat;
    partner = '0;
    partner.ph = 16;
    partner.pd = 160;
    partner.nph = 4;
    partner.cplh = 4;
    partner.cpld = 24;
    credit_late_max = 80;
    relink(partner);
    c = rm.cfg_now;
    c.cpl_timeout_range = 4'ha;
    cfg_change(c, "cpl_timeout", lat);
    tx_wait_pct = 10;
    rd_ready_pct = 80;
    tgt_lat_max = 6;
    cpl_lat_max = 120;
    cpl_split_max = 0;
    for (int i = 0; i < 400; i++) begin
      int unsigned kind;
      wait_dma_room(6);
      kind = $urandom_range(99, 0);
      if (kind < 35) begin
        dma_read((chance(50) ? RdRegionLow : RdRegionHigh) + 64'hC0_0000 + 64 * $urandom_range(4095, 0),
                 $urandom_range(64, 1), $urandom_range(3, 0), 0, 0);
      end else if (kind < 65) begin
        if (host_req_busy < 24) void'(host_bar_read(Bar0Base + 64'h8000 + 4 * $urandom_range(1023, 0), 4, 0));
      end else if (kind < 85) begin
        nvme_step(2048);
      end else begin
        host_bar_step();
      end
      if (chance(10)) repeat ($urandom_range(40, 0)) @(posedge clk);
    end
    drain(150_000);
    $display("%0d transmit beats with two starts, %0d of them with a read in lane 1",
             rv_two_start_beats, rv_two_read_beats);
    if (rv_two_start_beats == 0) tb_fail("no transmit beat carried two TLP starts");
    rm.n_misc++;
    min_checks = 300;
  endtask

  // ====================================================================
  // AB-5: LOG FILLED BY WAITING TAGS, AND THE RCB SPLIT RULE

  task automatic test_ab5_log_full_waiting();
    longint unsigned held;
    longint start;
    int unsigned stuck;
    int unsigned sent;
    cycle_limit = 600_000;

    // Stream 0: 200 reads of 16 bytes, each across a line boundary, behind one held completion
    held = RdRegionLow + 64'hD0_0000 + 56;
    rv_hold_addr.push_back(held);
    for (int k = 0; k < 200; k++) dma_read(held + 128 * k, 16, 0, 0, 0);
    start = cycle;
    while (rv_find_host_read(held) < 0 && cycle - start < 5000) @(posedge clk);

    // Streams 1 to 3: 4 KB reads that must get through beside the waiting lines
    for (int k = 0; k < 24; k++)
      dma_read(RdRegionHigh + 64'hD0_0000 + 64'h1000 * k, 4096, 1 + k % 3, 0, 0);
    start = cycle;
    while ((rm.rd_stream[1].size() + rm.rd_stream[2].size() + rm.rd_stream[3].size() != 0 ||
            rd_req_q.size() != 0) && cycle - start < 50_000)
      @(posedge clk);
    stuck = rm.rd_stream[1].size() + rm.rd_stream[2].size() + rm.rd_stream[3].size();
    $display("cycle %0d: stream 0 waits with %0d reads, streams 1 to 3 have %0d reads left", cycle,
             rm.rd_stream[0].size(), stuck);
    if (stuck != 0)
      tb_fail($sformatf("reads of other streams did not complete within 50,000 cycles while stream 0 waited (%0d read TLPs sent)",
                        rm.n_rd_tlps));
    if (rm.rd_stream[0].size() != 200) tb_fail("stream 0 did not wait behind its held completion");
    rm.n_misc++;

    rv_release_holds();
    drain(60_000);

    // Stream 0 beats refused by the application while reads of every stream arrive
    rv_rd_gate = 0;
    #1 force dma_rd_ready = rv_rd_gate || !(dma_rd_valid && dma_rd.stream == 0);
    for (int k = 0; k < 60; k++) begin
      dma_read(RdRegionLow + 64'hE0_0000 + 128 * k + 56, 16, k % 4, 0, 0);
      if (k % 6 == 5) dma_read(RdRegionHigh + 64'hE0_0000 + 64'h1000 * k, 4096, 1 + k % 3, 0, 0);
    end
    sent = rm.n_rd_tlps;
    rv_wait_reads_settle(1000, 60_000);
    $display("%0d read TLPs sent before the log filled, %0d requests not yet taken",
             rm.n_rd_tlps - sent, rd_req_q.size());
    if (rd_req_q.size() == 0 && rv_unsent_reads() == 0)
      tb_fail("every read was sent, so the log never filled");
    #1 rv_rd_gate = 1;
    drain(100_000);
    #1 release dma_rd_ready;

    // More reads of every size afterwards
    for (int k = 0; k < 40; k++)
      dma_read(RdRegionLow + 64'hF0_0000 + 64'h1000 * k + $urandom_range(63, 0),
               $urandom_range(4096, 1), k % 4, 0, 0);
    drain(60_000);
    min_checks = 800;
  endtask

  task automatic test_ab5_rcb_rule_broken();
    hnt_cfg_t c;
    int lat;
    longint unsigned starts[2] = '{RdRegionLow + 64'hC8_0000, RdRegionLow + 64'hC9_0024};
    int unsigned lens[2] = '{256, 200};
    longint unsigned bad_end[2] = '{RdRegionLow + 64'hC8_0000 + 100, RdRegionLow + 64'hC9_0060};
    c = rm.cfg_now;
    c.cpl_timeout_range = 4'ha;
    cfg_change(c, "cpl_timeout", lat);
    for (int r = 0; r < 2; r++) begin
      host_read h;
      tb_tlp bad;
      int unsigned id;
      host_cpl_pause = 1;
      id = dma_id;
      rv_watch_id(id);
      dma_read(starts[r], lens[r], r, 0, 0);
      wait_host_reads(1, "read for the RCB case");
      if (host_reads.size() == 0) return;
      h = host_reads[0];

      // A first completion that ends off every 64-byte boundary, then the rest of the read
      if (h.owner != null) rm.mark_failed(h.owner, h.req.byte_addr(), h.stop);
      bad = rv_cpl(h, bad_end[r]);
      rm.err_expected[ErrUnexpCpl]++;
      void'(rv_cpl(h, h.stop));
      drain(20_000);
      $display("read %0d: %0d beats, %0d with err; Unexpected Completion events %0d", r,
               rv_watch_beats[id], rv_watch_err[id], rm.err_seen[ErrUnexpCpl]);
      if (rv_watch_beats[id] == 0 || rv_watch_err[id] != rv_watch_beats[id])
        tb_fail($sformatf("read %0d with a completion off the RCB rule: %0d of %0d beats flagged",
                          r, rv_watch_err[id], rv_watch_beats[id]));
      if (r == 0) check_hdr_log(bad, ErrUnexpCpl, "a completion that breaks the RCB split rule");
      host_cpl_pause = 0;

      // The next read is served normally
      dma_read(starts[r] + 64'h1000, lens[r], r, 0, 0);
      drain(20_000);
    end
    min_checks = 20;
  endtask

  // ====================================================================
  // AB-6: REQUESTER ID CHANGED WITH READS OUTSTANDING

  task automatic test_ab6_rid_change();
    hnt_cfg_t c;
    int lat;
    int tag;
    longint start;
    bit [15:0] ids[2] = '{16'h0200, BlockRid};
    c = rm.cfg_now;
    c.cpl_timeout_range = 4'ha;
    cfg_change(c, "cpl_timeout", lat);
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned sent;

      // Reads outstanding with their completions held, one answered before the change
      host_cpl_pause = 1;
      sent = rm.n_rd_tlps;
      for (int k = 0; k < 12; k++)
        dma_read(RdRegionHigh + 64'hE8_0000 + 64'h10_0000 * pass + 64'h1000 * k + 8 * k,
                 64 + 40 * k, k % 4, chance(30), 0);
      start = cycle;
      while (rm.n_rd_tlps < sent + 12 && cycle - start < 5000) @(posedge clk);
      if (host_reads.size() != 0) host_complete_one(0);
      c.requester_id = ids[pass];
      change_acked = 0;
      fork
        begin
          int rid_lat;
          cfg_change(c, "requester_id", rid_lat);
          check_latency(rid_lat, "requester ID change with reads outstanding");
          change_acked = 1;
        end
      join_none
      start = cycle;
      while (!change_acked && cycle - start < 600) @(posedge clk);
      host_cpl_pause = 0;
      while (!change_acked) @(posedge clk);

      // New requests under the new ID while the old reads complete
      tag = host_bar_read(Bar0Base + 64'h9000 + 64 * pass, 64, 0);
      for (int k = 0; k < 6; k++)
        dma_read(RdRegionLow + 64'hE8_0000 + 64'h10_0000 * pass + 64'h1000 * k, 512, k % 4, 0, 0);
      drain(40_000);
    end
    if (rm.err_seen.sum() != 0) tb_fail($sformatf("error events %p", rm.err_seen));
    rm.n_misc++;
    min_checks = 60;
  endtask

  // ====================================================================
  // AB-7: READ TAKEN WHILE BUS MASTER ENABLE IS LOW

  task automatic test_ab7_bme_read_abort();
    hnt_cfg_t c;
    int lat;
    longint start;
    int unsigned ids[3];
    int unsigned exercised;
    longint unsigned addrs[3] = '{RdRegionLow + 64'hF8_0000 + 4, RdRegionHigh + 64'hF8_0000,
                                  RdRegionLow + 64'hF7_0000 + 12};
    int unsigned lens[3] = '{256, 1000, 700};
    c = rm.cfg_now;
    c.ext_tag_en = 0;
    cfg_change(c, "ext_tag_en", lat);
    exercised = 0;

    // Pass 0: every tag in use, so the read waits for one. Pass 1: the read engine is idle.
    // Pass 2: the read waits behind a 64 KB read cut by the clear while every tag is in use.
    for (int pass = 0; pass < 3; pass++) begin
      int sent_at;
      int unsigned unanswered;
      if (pass != 1) begin
        host_cpl_pause = 1;
        for (int k = 0; k < NumBasicTags - (pass == 2); k++)
          dma_read(RdRegionLow + 64'hF0_0000 + 64'h1_0000 * pass + 64 * k, 64, k % 4, 0, 0);
        wait_host_reads(NumBasicTags - (pass == 2), "reads holding the tags");
      end
      if (pass == 2) begin
        rm.abort_ok = 1;
        dma_read(RdRegionHigh + 64'hF0_0000, 65536, 0, 0, 0);
        wait_host_reads(NumBasicTags, "reads holding every tag");
        repeat (20) @(posedge clk);
      end
      c.bme = 0;
      cfg_change(c, "bme", lat);
      ids[pass] = dma_id;
      rv_watch_id(ids[pass]);
      dma_read(addrs[pass], lens[pass], 1 + pass, 0, 0);
      start = cycle;
      while (rd_req_q.size() != 0 && cycle - start < 500) @(posedge clk);
      if (rd_req_q.size() != 0) begin
        // The block may refuse requests; then this pass does not reach the case
        $display("pass %0d: read not taken within 500 cycles while Bus Master Enable was low, case not reached",
                 pass);
        rv_watch.delete(ids[pass]);
      end else begin
        repeat (2) @(posedge clk);
        exercised++;
      end
      unanswered = host_reads.size();
      c.bme = 1;
      cfg_change(c, "bme", lat);
      $display("pass %0d: Bus Master Enable set again with %0d reads unanswered at the host", pass,
               unanswered);
      repeat (50) @(posedge clk);
      host_cpl_pause = 0;
      drain(40_000);
      rm.abort_ok = 0;
      if (!rv_watch.exists(ids[pass])) continue;

      sent_at = find_read(0, addrs[pass]);
      if (sent_at >= 0)
        tb_fail($sformatf("pass %0d: read taken while Bus Master Enable was low was sent", pass));
      if (rv_watch_beats[ids[pass]] == 0 || rv_watch_err[ids[pass]] != rv_watch_beats[ids[pass]])
        tb_fail($sformatf("pass %0d: read taken while Bus Master Enable was low delivered %0d beats, %0d with err",
                          pass, rv_watch_beats[ids[pass]], rv_watch_err[ids[pass]]));
      rm.n_misc++;
    end
    if (exercised < 2) tb_fail($sformatf("only %0d of 3 reads were taken while Bus Master Enable was low",
                                         exercised));

    // Reads after Bus Master Enable is set again are served
    for (int k = 0; k < 4; k++) dma_read(RdRegionLow + 64'hF9_0000 + 64'h400 * k, 300, k, 0, 0);
    drain(20_000);
    min_checks = 40;
  endtask

  // ====================================================================
  // RESETS: READ IN THE FIRST CYCLE AFTER EACH RESET ENDS

  task automatic rv_offer_read(output int unsigned id, input longint unsigned a);
    id = dma_id;
    rv_watch_id(id);
    dma_read(a, 300, 1, 0, 0);
    dma_read(a + 64'h1000, 64, 2, 0, 0);
    rv_first_accept = 0;
  endtask

  // An end edge of -1 means the exact edge after rst_n or link down; otherwise the read may be
  // taken in the acknowledge cycle of the FLR (end_edge) or the cycle after it.
  task automatic rv_first_cycle_read(string which, longint end_edge, int unsigned id, bit after_rst);
    longint start;
    longint latest;
    start = cycle;
    while (rv_first_accept == 0 && cycle - start < 2000) @(posedge clk);
    if (end_edge < 0) begin
      end_edge = rv_first_edge(after_rst);
      latest = end_edge;
    end else begin
      latest = end_edge + 1;
    end
    $display("after %s: read request taken at edge %0d, allowed %0d to %0d", which,
             rv_first_accept, end_edge, latest);
    if (rv_first_accept == 0 || rv_first_accept > latest || rv_first_accept < end_edge)
      tb_fail($sformatf("after %s the read request was not taken in the first cycle", which));
    drain(20_000);
    if (rv_watch_beats[id] == 0 || rv_watch_err[id] != 0)
      tb_fail($sformatf("after %s the first read delivered %0d beats, %0d with err", which,
                        rv_watch_beats[id], rv_watch_err[id]));
    rm.n_misc++;
  endtask

  // Link up a given number of cycles after rst_n ends. The read is offered during rst_n and
  // taken before the first acknowledge, so under the all-zero configuration it is aborted.
  task automatic rv_rst_then_link(int unsigned gap);
    int lat;
    int unsigned id;
    longint end_edge;
    dma_read(RdRegionLow + 64'hFA_0000, 512, 0, 0, 0);
    drain(20_000);
    rm.loose = 1;
    fn_in_reset = 1;
    link_down();
    drop_function_state();
    repeat (5) @(posedge clk);
    rst_n <= 0;
    repeat (10) @(posedge clk);
    rm.cfg_force('0);
    rv_offer_read(id, RdRegionLow + 64'hFA_8000 + 7);
    rst_n <= 1;
    repeat (gap) @(posedge clk);
    rm.loose = 0;
    fn_in_reset = 0;
    link_up(partner_credits(0));
    begin
      longint start;
      start = cycle;
      while (rv_first_accept == 0 && cycle - start < 2000) @(posedge clk);
      end_edge = rv_first_edge(1);
      $display("after rst_n and link up %0d cycles later: read request taken at edge %0d, first allowed edge %0d",
               gap, rv_first_accept, end_edge);
      if (rv_first_accept != end_edge)
        tb_fail($sformatf("after rst_n and link up %0d cycles later the read request was not taken in the first cycle",
                          gap));
      while (!rm.dma_idle() && cycle - start < 5000) @(posedge clk);
      if (rv_watch_beats[id] == 0 || rv_watch_err[id] != rv_watch_beats[id])
        tb_fail($sformatf("read taken before the first acknowledge after rst_n delivered %0d beats, %0d with err",
                          rv_watch_beats[id], rv_watch_err[id]));
      if (find_read(0, RdRegionLow + 64'hFA_8000 + 7) >= 0)
        tb_fail("read taken before the first acknowledge after rst_n was sent");
      rm.n_misc++;
    end
    cfg_change(cfg_base, "initial", lat);
    drain(20_000);
  endtask

  task automatic test_reset_early_link_up();
    rv_rst_then_link(1);
    for (int k = 0; k < 8; k++) dma_read(RdRegionLow + 64'hFB_8000 + 64'h200 * k, 512, k % 4, 0, 0);
    drain(20_000);
    min_checks = 20;
  endtask

  task automatic test_reset_first_cycle_tag();
    hnt_cfg_t c;
    int lat;
    int unsigned id;
    longint end_edge;
    tx_wait_pct = 10;

    rv_rst_then_link(8);

    // rst_n with the link down, configuration, then link up
    rm.loose = 1;
    fn_in_reset = 1;
    link_down();
    drop_function_state();
    repeat (5) @(posedge clk);
    rst_n <= 0;
    repeat (10) @(posedge clk);
    rv_offer_read(id, RdRegionLow + 64'hFB_0000 + 5);
    rst_n <= 1;
    cfg_change(cfg_base, "initial", lat);
    rm.loose = 0;
    fn_in_reset = 0;
    link_up(partner_credits(0));
    rv_first_cycle_read("rst_n and link up", -1, id, 1);

    // FLR with reads in flight
    for (int k = 0; k < 8; k++) dma_read(RdRegionLow + 64'hFC_0000 + 64'h200 * k, 512, k % 4, 0, 0);
    repeat (40) @(posedge clk);
    rm.loose = 1;
    fn_in_reset = 1;
    c = rm.cfg_now;
    c.flr = 1;
    cfg_change(c, "flr", lat);
    drop_function_state();
    repeat (100) @(posedge clk);
    rv_offer_read(id, RdRegionLow + 64'hFD_0000 + 9);
    c.flr = 0;
    cfg_change(c, "flr", lat);
    end_edge = cycle;
    rm.loose = 0;
    fn_in_reset = 0;
    rv_first_cycle_read("FLR", end_edge, id, 0);

    // Link down with reads in flight
    for (int k = 0; k < 8; k++) dma_read(RdRegionHigh + 64'hFC_0000 + 64'h200 * k, 512, k % 4, 0, 0);
    repeat (40) @(posedge clk);
    rm.loose = 1;
    fn_in_reset = 1;
    link_down();
    drop_function_state();
    repeat (20) @(posedge clk);
    rv_offer_read(id, RdRegionHigh + 64'hFE_0000 + 3);
    rm.loose = 0;
    fn_in_reset = 0;
    link_up(partner_credits(0));
    rv_first_cycle_read("link down", -1, id, 0);
    min_checks = 30;
  endtask

  // ====================================================================
  // DISPATCH

  task automatic run_review_test(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "ab1_flr_answered": test_ab1_flr_answered();
      "ab2_msg_after_write_16": test_ab2_msg_after_write(16);
      "ab2_msg_after_write_4k": test_ab2_msg_after_write(4096);
      "ab3_flr_quarantine_mps": test_ab3_flr_quarantine_mps();
      "ab4_two_starts": test_ab4_two_starts();
      "ab4_two_starts_random": test_ab4_two_starts_random();
      "ab5_log_full_waiting": test_ab5_log_full_waiting();
      "ab5_rcb_rule_broken": test_ab5_rcb_rule_broken();
      "ab6_rid_change": test_ab6_rid_change();
      "ab7_bme_read_abort": test_ab7_bme_read_abort();
      "reset_first_cycle_tag": test_reset_first_cycle_tag();
      "reset_early_link_up": test_reset_early_link_up();
      default: handled = 1'b0;
    endcase
  endtask
