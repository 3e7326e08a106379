  // Completion log and read path stress tests, dispatched by name.

  // ====================================================================
  // READ-OUT CONTROL

  bit                    lg_on;  // tests of this file own dma_rd_ready
  logic                  lg_gate;
  logic [NumStreams-1:0] lg_hold;  // beats of these streams are not taken
  int unsigned           lg_ready_pct = 100;
  bit                    lg_pattern_on;
  int unsigned           lg_hold_lo = 200;  // hold periods in cycles
  int unsigned           lg_hold_hi = 1500;

  always @(posedge clk) if (lg_on) lg_gate <= chance(lg_ready_pct);

  // The ready follows the stream of the beat on offer. The port has one ready, so a held
  // stream also stops the others once one of its beats is at the port.
  task automatic lg_take_ready();
    lg_on = 1;
    lg_hold <= '0;
    lg_gate = 1'b0;
    #1 force dma_rd_ready = lg_gate && !lg_hold[dma_rd.stream];
  endtask

  // Random hold patterns: one stream for a long period, a random set, or none
  task automatic lg_hold_pattern();
    while (lg_pattern_on) begin
      int unsigned kind;
      int unsigned span;
      kind = $urandom_range(9, 0);
      if (kind < 5) lg_hold <= NumStreams'(1) << $urandom_range(NumStreams - 1, 0);
      else if (kind < 7) lg_hold <= NumStreams'($urandom);
      else lg_hold <= '0;
      span = $urandom_range(lg_hold_hi, lg_hold_lo);
      for (int i = 0; i < span && lg_pattern_on; i++) @(posedge clk);
    end
    lg_hold <= '0;
  endtask

  task automatic lg_pattern_start();
    lg_pattern_on = 1;
    fork
      lg_hold_pattern();
    join_none
  endtask

  task automatic lg_pattern_stop();
    lg_pattern_on = 0;
    repeat (2) @(posedge clk);
    lg_hold <= '0;
  endtask

  // ====================================================================
  // MONITORS

  int unsigned lg_taken;  // read requests taken on the request port
  int unsigned lg_delivered;  // read requests whose last beat was taken
  int unsigned lg_failed;  // of them with err on the last beat
  int unsigned lg_cut;  // requests ended by a function reset
  longint      lg_bytes;
  int unsigned lg_beats;
  int unsigned lg_err_beats;
  int unsigned lg_rx_cpl;  // completion TLPs started on the receive port
  int unsigned lg_rx_cpl_null;  // of them nullified copies
  longint      lg_rx_cpl_dw;  // Length fields of the others
  int unsigned lg_rx_two;  // receive beats with two completion starts
  longint      lg_start;

  function automatic bit lg_is_cpl(logic [31:0] dw0);
    return dw0[4:0] == TypeCpl;
  endfunction

  always @(posedge clk)
    if (rst_n) begin
      if (dma_rd_req_valid && dma_rd_req_ready) lg_taken++;
      if (dma_rd_valid && dma_rd_ready) begin
        lg_beats++;
        for (int i = 0; i < BeatBytes; i++) lg_bytes += dma_rd.be[i];
        if (dma_rd.err) lg_err_beats++;
        if (dma_rd.last) begin
          lg_delivered++;
          if (dma_rd.err) lg_failed++;
        end
      end
      if (rx_valid) begin
        if (rx_sop == 2'b11 && lg_is_cpl(rx_data[31:0]) && lg_is_cpl(rx_data[32*8+:32]))
          lg_rx_two++;
        for (int lane = 0; lane < Lanes; lane++)
          if (rx_sop[lane] && lg_is_cpl(rx_data[32*8*lane+:32])) lg_rx_cpl++;
      end
    end

  // Log lines and tags held, as seen at the ports: every 64-byte chunk of each read TLP sent,
  // until the last beat of that TLP is taken. The block reserves at grant, before the send,
  // so these counts never exceed its own.
  int unsigned lg_peak_lines;
  int unsigned lg_near_full;  // samples with at least 7/8 of the log held
  int unsigned lg_tags_now;

  function automatic int unsigned lg_lines_now();
    int unsigned n;
    n = 0;
    lg_tags_now = 0;
    foreach (rm.rd_stream[s, i]) begin
      ref_rd d;
      longint unsigned from;
      d = rm.rd_stream[s][i];
      from = d.req.addr;
      foreach (d.tlp_end[j]) begin
        if (((d.tlp_end[j] - 1) >> 6) - (d.req.addr >> 6) >= d.next_beat) begin
          n += ((d.tlp_end[j] - 1) >> 6) - (from >> 6) + 1;
          lg_tags_now++;
        end
        from = d.tlp_end[j];
      end
    end
    return n;
  endfunction

  always @(posedge clk)
    if (lg_on && rst_n && cycle % 4 == 0) begin
      int unsigned n;
      n = lg_lines_now();
      if (n > lg_peak_lines) lg_peak_lines = n;
      if (n >= 448) lg_near_full++;
      if (n > 512 && !fn_in_reset) tb_fail($sformatf("read TLPs sent hold %0d log lines", n));
    end

  int unsigned lg_null_cpl_pct;  // nullified copy ahead of a completion with data

  // Called for every host TLP before it is queued; may queue a nullified copy ahead of it
  function automatic void lg_rx_hook(tb_tlp t);
    tb_tlp n;
    rx_item it;
    if (t.kind() == KindCplD) lg_rx_cpl_dw += t.len_dw();
    if (lg_null_cpl_pct == 0 || t.kind() != KindCplD || !chance(lg_null_cpl_pct)) return;
    n = new();
    void'(n.decode(t.encode()));
    foreach (n.data[i]) n.data[i] = ~n.data[i];

    // A header that would fail every check must still leave no trace
    if (chance(50)) n.byte_count = n.byte_count ^ 12'h0c4;
    if (chance(30)) n.lower_addr = n.lower_addr ^ 7'h24;
    it = rx_make(n, 1);
    rx_q.push_back(it);
    lg_rx_cpl_null++;
  endfunction

  // Reads that wait for a tag or log space, or for the request port
  function automatic bit lg_reads_waiting();
    return rd_req_q.size() != 0 || rv_unsent_reads() != 0;
  endfunction

  // Cycles in which the next read TLP would fit in the lines and tags that the specification
  // leaves free, and none is sent
  bit     lg_gap_on;
  int     lg_gap_tlps;
  longint lg_gap_since = -1;
  longint lg_gap_worst;
  int     lg_gap_events;

  function automatic bit lg_next_tlp_fits();
    int unsigned lines;
    int unsigned tags;
    int unsigned need;
    longint unsigned mrrs;
    longint unsigned stop;
    ref_rd next;
    next = null;
    foreach (rm.rd_np[i])
      if (next == null && rm.rd_np[i].cursor < rm.rd_np[i].req_end()) next = rm.rd_np[i];
    if (next == null) return 0;
    lines = lg_lines_now();
    tags = lg_tags_now;
    mrrs = size_of(rm.cfg_now.mrrs, 4096);
    stop = (next.cursor / mrrs + 1) * mrrs;
    if (((next.cursor >> 12) + 1) << 12 < stop) stop = ((next.cursor >> 12) + 1) << 12;
    if (stop > next.req_end()) stop = next.req_end();
    need = ((stop - 1) >> 6) - (next.cursor >> 6) + 1;
    return lines + need <= 512 && tags < NumTags;
  endfunction

  always @(posedge clk)
    if (lg_gap_on && rst_n && cycle % 4 == 0) begin
      if (rm.n_rd_tlps != lg_gap_tlps) begin
        lg_gap_tlps = rm.n_rd_tlps;
        lg_gap_since = -1;
      end else if (!lg_next_tlp_fits()) begin
        lg_gap_since = -1;
      end else if (lg_gap_since < 0) begin
        lg_gap_since = cycle;
        lg_gap_events++;
      end
      if (lg_gap_since >= 0 && cycle - lg_gap_since > lg_gap_worst)
        lg_gap_worst = cycle - lg_gap_since;
    end

  // Reads the host never answers. Their tags are followed here rather than by the host model,
  // because the block may use a tag again once its quarantine has passed. A tag retired by
  // timeout may come back one timeout period after the Completion Timeout event, and one
  // retired by FLR one period after the reset, and never within one period of the send,
  // the window in which a late completion is still legal. The period is the shortest one
  // measured in this run from send to event. Only half of it is required, because the
  // specification leaves the granularity of the block's timers open and the timeouts
  // measured here already spread from two thirds of the longest to all of it.
  int     lg_drop_tag[$];
  longint lg_drop_sent[$];
  longint lg_drop_retired[$];  // -1 while live
  string  lg_drop_how[$];  // what retired the tag
  int unsigned lg_ignored_seen;
  int unsigned lg_starts_seen;
  longint lg_period = -1;  // shortest timeout measured
  int unsigned lg_reuse_checked;
  longint lg_reuse_margin = -1;  // smallest reuse distance past the earliest legal cycle
  real    lg_reuse_ratio = -1.0;  // smallest time from retirement to reuse, in periods

  function automatic void lg_drops_retire(longint when);
    foreach (lg_drop_tag[i])
      if (lg_drop_retired[i] < 0) begin
        lg_drop_retired[i] = when;
        lg_drop_how[i] = "reset";
      end
  endfunction

  // A completion that fails the read TLP it belongs to: its Length field one DW past the
  // payload (Malformed), or its Lower Address wrong (Unexpected Completion). The host sends
  // nothing more for that TLP, and its tag is retired from now on.
  function automatic bit lg_bad_cpl(bit malformed);
    host_read h;
    tb_tlp c;
    longint unsigned dw_start;
    longint unsigned stop;
    int idx;
    idx = -1;
    foreach (host_reads[i])
      if (idx < 0 && host_reads[i].owner != null) idx = i;
    if (idx < 0) return 0;
    h = host_reads[idx];
    dw_start = h.next & ~64'd3;
    stop = (h.next / 64 + 1) * 64;
    if (stop > h.stop) stop = h.stop;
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
    if (malformed) begin
      c.length = c.length + 10'd1;
      rm.err_expected[ErrMalformed]++;
    end else begin
      c.lower_addr = c.lower_addr ^ 7'h10;
      rm.err_expected[ErrUnexpCpl]++;
    end
    rm.mark_failed(h.owner, h.req.byte_addr(), h.stop);
    $display("cycle %0d: %s completion for read tag %0d at %h", cycle,
             malformed ? "malformed" : "mismatched", h.req.tag, h.next);
    rx_send(c);
    host_tag_busy[h.req.tag] = 0;
    lg_drop_tag.push_back(h.req.tag);
    lg_drop_sent.push_back(cycle);
    lg_drop_retired.push_back(cycle);
    lg_drop_how.push_back(malformed ? "malformed completion" : "mismatched completion");
    host_reads.delete(idx);
    return 1;
  endfunction

  always @(posedge clk)
    if (lg_on && rst_n) begin
      while (host_ignored.size() > lg_ignored_seen) begin
        tb_tlp t;
        t = host_ignored[lg_ignored_seen];
        lg_ignored_seen++;
        host_tag_busy[t.tag] = 0;
        lg_drop_tag.push_back(t.tag);
        lg_drop_sent.push_back(cycle);
        lg_drop_retired.push_back(-1);
        lg_drop_how.push_back("");
      end
      if (err_event[ErrCplTimeout])
        foreach (lg_drop_tag[i])
          if (lg_drop_retired[i] < 0) begin
            longint t;
            t = cycle - lg_drop_sent[i];
            lg_drop_retired[i] = cycle;
            lg_drop_how[i] = "timeout";
            if (lg_period < 0 || t < lg_period) lg_period = t;
            $display("cycle %0d: read tag %0d timed out %0d cycles after it was sent", cycle,
                     lg_drop_tag[i], t);
            break;
          end
      while (tx_starts.size() > lg_starts_seen) begin
        tx_start_t st;
        st = tx_starts[lg_starts_seen];
        lg_starts_seen++;
        if (!rv_is_read_dw0(st.hdr[0])) continue;
        for (int i = 0; i < lg_drop_tag.size(); i++) begin
          longint legal;
          if (lg_drop_tag[i] != int'(st.hdr[1][23:16]) || st.cycle <= lg_drop_sent[i]) continue;
          if (lg_drop_retired[i] < 0) begin
            tb_fail($sformatf("read tag %0d sent again in cycle %0d while its read sent in cycle %0d is live",
                              lg_drop_tag[i], st.cycle, lg_drop_sent[i]));
          end else if (lg_period < 0) begin
            $display("cycle %0d: reuse of tag %0d not checked, no timeout period measured yet",
                     st.cycle, lg_drop_tag[i]);
          end else begin
            legal = lg_drop_retired[i] + lg_period;
            if (lg_drop_sent[i] + lg_period > legal) legal = lg_drop_sent[i] + lg_period;
            legal -= lg_period / 2;
            $display("cycle %0d: tag %0d used again, sent %0d, retired %0d by %s, period %0d, earliest %0d",
                     st.cycle, lg_drop_tag[i], lg_drop_sent[i], lg_drop_retired[i],
                     lg_drop_how[i], lg_period, legal);
            if (st.cycle < legal)
              tb_fail($sformatf("read tag %0d sent again in cycle %0d, %0d cycles before its quarantine ends",
                                lg_drop_tag[i], st.cycle, legal - st.cycle));
            if (lg_reuse_margin < 0 || st.cycle - legal < lg_reuse_margin)
              lg_reuse_margin = st.cycle - legal;
            if (lg_reuse_ratio < 0.0 ||
                real'(st.cycle - lg_drop_retired[i]) / real'(lg_period) < lg_reuse_ratio)
              lg_reuse_ratio = real'(st.cycle - lg_drop_retired[i]) / real'(lg_period);
            lg_reuse_checked++;
          end
          lg_drop_tag.delete(i);
          lg_drop_sent.delete(i);
          lg_drop_retired.delete(i);
          lg_drop_how.delete(i);
          break;
        end
      end
    end

  // ====================================================================
  // HELPERS

  bit lg_chosen[int unsigned];  // read request id to its choice for delivery
  bit lg_blocker[int unsigned];  // read request id held at the host to block its stream
  longint unsigned lg_next;  // next free host address, below 4 GB
  longint unsigned lg_next_high;  // and above it

  function automatic void lg_reset_counts();
    lg_taken = 0;
    lg_delivered = 0;
    lg_failed = 0;
    lg_cut = 0;
    lg_bytes = 0;
    lg_beats = 0;
    lg_err_beats = 0;
    lg_rx_cpl = 0;
    lg_rx_cpl_null = 0;
    lg_rx_cpl_dw = 0;
    lg_rx_two = 0;
    lg_peak_lines = 0;
    lg_near_full = 0;
    lg_start = cycle;
    if (lg_next == 0) lg_next = RdRegionLow + 64'h100_0000;
    if (lg_next_high == 0) lg_next_high = 64'h1_4000_0000;
  endfunction

  // Host address range of its own for a read, starting at the given offset into a fresh line
  function automatic longint unsigned lg_place(int unsigned len, int unsigned offset);
    longint unsigned a;
    if (chance(25)) begin
      a = lg_next_high + offset;
      lg_next_high = (a + len + 127) & ~64'd63;
      if (lg_next_high >= RdRegionHigh) lg_next_high = 64'h1_4000_0000;
    end else begin
      a = lg_next + offset;
      lg_next = (a + len + 127) & ~64'd63;
      if (lg_next >= 64'h0000_0000_E000_0000) lg_next = RdRegionLow + 64'h100_0000;
    end
    return a;
  endfunction

  // Small read that crosses a 64-byte boundary
  function automatic void lg_tiny_read(int unsigned stream, int unsigned max_len = 20);
    int unsigned len;
    int unsigned head;
    len = $urandom_range(max_len, 4);
    head = $urandom_range(len - 1, 1);
    dma_read(lg_place(len, 64 - head), len, stream, chance(20), chance(30));
  endfunction

  // Read of a random size class and alignment
  function automatic void lg_mixed_shape(output int unsigned len, output int unsigned offset);
    int unsigned kind;
    kind = $urandom_range(9, 0);
    case (kind)
      0, 1: begin
        len = $urandom_range(20, 4);
        offset = 64 - $urandom_range(len - 1, 1);
      end
      2: begin
        len = 64;
        offset = 0;
      end
      3, 4: begin
        len = $urandom_range(300, 1);
        offset = $urandom_range(63, 0);
      end
      5, 6: begin
        len = $urandom_range(1100, 300);
        offset = chance(50) ? 0 : $urandom_range(63, 0);
      end
      7: begin
        len = 4096;
        offset = 0;
      end
      8: begin
        len = $urandom_range(4096, 2000);
        offset = $urandom_range(4095, 0);
      end
      default: begin
        len = $urandom_range(4, 1) * 4;
        offset = 4 * $urandom_range(15, 0);
      end
    endcase
  endfunction

  function automatic int unsigned lg_chunks(int unsigned len, int unsigned offset);
    return ((offset % 64 + len - 1) >> 6) + 1;
  endfunction

  function automatic void lg_mixed_read(int unsigned stream);
    int unsigned len;
    int unsigned offset;
    lg_mixed_shape(len, offset);
    dma_read(lg_place(len, offset), len, stream, chance(20), chance(30));
  endfunction

  task automatic lg_wait_room(int unsigned depth);
    while (rd_req_q.size() > depth) @(posedge clk);
  endtask

  // Waits until the read-data port has taken nothing for the given number of cycles
  task automatic lg_wait_read_quiet(int unsigned quiet, longint limit);
    longint since;
    longint start;
    int unsigned beats;
    start = cycle;
    since = cycle;
    beats = lg_beats;
    while (cycle - since < quiet && cycle - start < limit) begin
      @(posedge clk);
      if (lg_beats != beats) begin
        beats = lg_beats;
        since = cycle;
      end
    end
  endtask

  // A drain that timed out is not repeated, so the end-of-test checks report what is missing
  task automatic lg_drain(longint limit);
    int unsigned errors_before;
    errors_before = tb_errors;
    drain(limit);
    if (tb_errors == errors_before && (!rm.dma_idle() || host_reads.size() != 0 || rx_q.size() != 0))
      drain(limit);
  endtask

  // Every read taken was delivered whole, or cut by a function reset
  function automatic void lg_check_complete(string what);
    int unsigned owed;
    owed = lg_taken - lg_cut;
    if (lg_delivered != owed || rd_req_q.size() != 0)
      tb_fail($sformatf("%s: %0d reads taken and %0d cut by resets, %0d delivered, %0d never taken",
                        what, lg_taken, lg_cut, lg_delivered, rd_req_q.size()));
    rm.n_misc++;
  endfunction

  function automatic void lg_report(string what);
    $display("MEASURED %s: %0d reads taken, %0d delivered (%0d failed, %0d cut by resets), %0d bytes in %0d beats (%0d with err), %0d cycles",
             what, lg_taken, lg_delivered, lg_failed, lg_cut, lg_bytes, lg_beats, lg_err_beats,
             cycle - lg_start);
    $display("MEASURED %s: %0d completion starts received, of them %0d nullified copies, %0d beats with two completion starts, %0d payload bytes in the others",
             what, lg_rx_cpl, lg_rx_cpl_null, lg_rx_two, 4 * lg_rx_cpl_dw);
    if (lg_reuse_checked != 0 || lg_period >= 0)
      $display("MEASURED %s: shortest completion timeout %0d cycles, %0d reuses of retired tags checked, smallest margin %0d cycles, shortest quarantine %0.2f periods",
               what, lg_period, lg_reuse_checked, lg_reuse_margin, lg_reuse_ratio);
    $display("MEASURED %s: peak %0d of 512 log lines held, %0d samples of 4 cycles at 448 or more, %0.1f log fills delivered",
             what, lg_peak_lines, lg_near_full, real'(lg_beats) / 512.0);
  endfunction

  // Fixed budget from the test start, so a hang ends at the cycle watchdog
  function automatic void lg_budget(longint cycles);
    cycle_limit = cycle + cycles;
    $display("watchdog at cycle %0d", cycle_limit);
  endfunction

  // Host that collects reads for a while and then answers all of them back to back
  bit lg_burst_on;
  int unsigned lg_burst_lo = 32;
  int unsigned lg_burst_hi = 200;

  // Host that answers one completion every period cycles, oldest-first or at random
  task automatic lg_paced(int unsigned period, longint span);
    longint start;
    host_cpl_pause = 1;
    start = cycle;
    while (cycle - start < span) begin
      int eligible[$];
      foreach (host_reads[i]) if (host_reads[i].ready_cycle <= cycle) eligible.push_back(i);
      if (eligible.size() != 0) host_complete_one(eligible[$urandom_range(eligible.size() - 1, 0)]);
      repeat (period) @(posedge clk);
    end
  endtask

  // Until no read is left to answer. With first at 0 or 1, reads whose choice for delivery
  // equals first are answered ahead of the others.
  task automatic lg_paced_all(int unsigned period, int first = -1);
    host_cpl_pause = 1;
    forever begin
      int eligible[$];
      int preferred[$];
      foreach (host_reads[i])
        if (host_reads[i].ready_cycle <= cycle) begin
          eligible.push_back(i);
          if (first >= 0 && host_reads[i].owner != null &&
              lg_chosen.exists(host_reads[i].owner.req.id) &&
              lg_chosen[host_reads[i].owner.req.id] == first)
            preferred.push_back(i);
        end
      if (eligible.size() == 0) break;
      if (preferred.size() != 0) eligible = preferred;
      host_complete_one(eligible[$urandom_range(eligible.size() - 1, 0)]);
      repeat (period) @(posedge clk);
    end
  endtask

  int unsigned lg_paced_pct;  // share of host episodes that are paced

  task automatic lg_host_bursts();
    while (lg_burst_on) begin
      int unsigned want;
      longint start;
      if (lg_paced_pct != 0 && chance(lg_paced_pct)) begin
        lg_paced(chance(50) ? 8 : $urandom_range(16, 2), $urandom_range(1500, 300));
        continue;
      end
      want = $urandom_range(lg_burst_hi, lg_burst_lo);
      host_cpl_pause = 1;
      start = cycle;
      while (lg_burst_on && host_reads.size() < want && cycle - start < 400) @(posedge clk);
      host_cpl_pause = 0;
      start = cycle;
      while (lg_burst_on && (host_reads.size() != 0 || rx_q.size() != 0) && cycle - start < 2000)
        @(posedge clk);
    end
    host_cpl_pause = 0;
  endtask

  // ====================================================================
  // LOG_TINY_CROSS

  task automatic test_log_tiny_cross();
    int unsigned total;
    int unsigned sent;
    total = 1024;
    lg_budget(120_000);
    lg_reset_counts();
    lg_take_ready();
    rx_pack_pct = 100;
    rx_idle_pct = 0;
    cpl_lat_min = 1;
    cpl_lat_max = $urandom_range(8, 1);
    cpl_split_rcb = 64;
    cpl_split_max = chance(50);
    host_cpl_random_order = 1;
    lg_ready_pct = $urandom_range(100, 50);
    lg_hold_lo = 100;
    lg_hold_hi = $urandom_range(3000, 800);
    lg_paced_pct = $urandom_range(40, 10);
    $display("KNOBS reads %0d, ready %0d%%, holds %0d..%0d cycles, largest completions %0b, paced host %0d%%",
             total, lg_ready_pct, lg_hold_lo, lg_hold_hi, cpl_split_max, lg_paced_pct);
    lg_pattern_start();
    lg_burst_on = 1;
    fork
      lg_host_bursts();
    join_none

    // Two lines per read, so 256 reads fill the log
    sent = 0;
    while (sent < total) begin
      lg_wait_room(8);
      lg_tiny_read($urandom_range(NumStreams - 1, 0));
      sent++;
      if (chance(10)) repeat ($urandom_range(20, 1)) @(posedge clk);
    end
    while (rd_req_q.size() != 0 && cycle < cycle_limit - 40_000) @(posedge clk);
    lg_burst_on = 0;
    lg_pattern_stop();
    lg_ready_pct = 100;
    lg_drain(40_000);
    lg_report("log_tiny_cross");
    lg_check_complete("log_tiny_cross");
    if (lg_taken != total) tb_fail($sformatf("%0d of %0d reads taken", lg_taken, total));

    // The stimulus itself: two completion starts in a beat must have been common
    if (lg_rx_two < total / 8)
      tb_fail($sformatf("only %0d beats carried two completion starts", lg_rx_two));
    if (lg_peak_lines < 448) tb_fail($sformatf("the log never held more than %0d lines", lg_peak_lines));
    if (rm.err_seen.sum() != 0) tb_fail($sformatf("error events %p", rm.err_seen));
    min_checks = 2 * total;
  endtask

  // ====================================================================
  // LOG_SELECTIVE_FREE


  // Chosen reads can be delivered because nothing older in their stream is held back: every
  // k-th read goes alone to stream 0, or one whole stream, or a prefix of each stream
  function automatic void lg_choose_read(int unsigned mode, int unsigned k, int unsigned pick,
                                         int unsigned index, int unsigned len,
                                         int unsigned offset);
    int unsigned stream;
    bit chosen;
    case (mode)
      0: begin
        chosen = (index % k) == pick;
        stream = chosen ? 0 : $urandom_range(NumStreams - 1, 1);
      end
      1: begin
        stream = $urandom_range(NumStreams - 1, 0);
        chosen = stream == pick;
      end
      2: begin
        stream = $urandom_range(NumStreams - 1, 0);
        chosen = 0;
      end
      default: begin
        stream = 1;
        chosen = 0;
      end
    endcase
    lg_chosen[DmaIdW'(dma_id)] = chosen;
    dma_read(lg_place(len, offset), len, stream, chance(20), chance(30));
  endfunction

  task automatic test_log_selective_free();
    hnt_cfg_t c;
    int lat;
    int unsigned mode;
    int unsigned k;
    int unsigned pick;
    int unsigned fill;
    int unsigned held;
    int unsigned partial;
    int unsigned delivered_first;
    int unsigned burst;
    int unsigned granted;
    int unsigned tlps_before;
    bit waited;
    int unsigned burst_two;
    int unsigned planned;
    int unsigned limit;
    int unsigned period;
    int unsigned periods[8] = '{1, 2, 3, 4, 8, 8, 8, 16};
    int unsigned order;
    bit aligned;
    int unsigned partial_pct;
    host_read hold_list[$];
    lg_budget(150_000);
    lg_reset_counts();
    lg_take_ready();
    mode = $urandom_range(3, 0);
    period = periods[$urandom_range(7, 0)];
    order = $urandom_range(2, 0);
    aligned = chance(50);
    partial_pct = chance(50) ? 0 : $urandom_range(30, 5);
    k = $urandom_range(5, 2);
    pick = (mode == 1) ? $urandom_range(NumStreams - 1, 0) : $urandom_range(k - 1, 0);
    rx_pack_pct = 100;
    rx_idle_pct = 0;
    cpl_lat_min = 1;
    cpl_lat_max = 4;
    cpl_split_rcb = chance(50) ? 64 : 128;
    cpl_split_max = 0;
    host_cpl_random_order = 1;
    c = rm.cfg_now;
    c.mrrs = chance(50) ? Size512 : Size4096;
    cfg_change(c, "mrrs", lat);
    $display("KNOBS mode %0d (%s), k %0d, pick %0d, host split %0d, MRRS %0d, one completion every %0d cycles, %s, %0d%% held after a first part, aligned fill %0b",
             mode, mode == 0 ? "every k-th read" : (mode == 1 ? "one stream" :
             (mode == 2 ? "stream prefixes" : "paced stream and unwritten space")),
             k, pick, cpl_split_rcb, size_of(c.mrrs, 4096), period,
             order == 0 ? "random order" : (order == 1 ? "chosen reads first" : "chosen reads last"),
             partial_pct, aligned);

    // Fill the log with read data held and the host silent. In the first two modes a 4-byte
    // read at the head of every stream not chosen blocks it. In the last mode one blocked
    // stream takes part of the log and the rest is never written before the burst.
    lg_ready_pct = 0;
    host_cpl_pause = 1;
    limit = (mode == 3) ? $urandom_range(448, 320) : 512;
    if (mode != 2)
      for (int st = 0; st < NumStreams; st++)
        if ((mode == 0 && st != 0) || (mode == 1 && st != pick) || (mode == 3 && st == 1)) begin
          lg_chosen[DmaIdW'(dma_id)] = 0;
          lg_blocker[DmaIdW'(dma_id)] = 1;
          dma_read(lg_place(4, 4 * $urandom_range(15, 0)), 4, st, 0, 0);
          planned++;
        end
    // Exactly as many lines as the log holds are offered, so no read waits
    fill = 0;
    while (fill < 250) begin
      int unsigned len;
      int unsigned offset;
      int unsigned tries;
      tries = 0;
      do begin
        lg_mixed_shape(len, offset);

        // Whole aligned lines only, so every paced completion has the same length
        if (aligned) begin
          len = 64 << $urandom_range(6, 0);
          if (len > 4096) len = 4096;
          offset = 0;
        end
        tries++;
      end while (planned + lg_chunks(len, offset) > limit && tries < 50);
      if (planned + lg_chunks(len, offset) > limit) break;
      planned += lg_chunks(len, offset);
      lg_choose_read(mode, k, pick, fill, len, offset);
      fill++;
      repeat ($urandom_range(3, 0)) @(posedge clk);
    end
    rv_wait_reads_settle(300, 10_000);

    // A random prefix of each stream in the third mode
    if (mode == 2)
      foreach (rm.rd_stream[st]) begin
        int unsigned n;
        n = $urandom_range(rm.rd_stream[st].size(), 0);
        for (int i = 0; i < rm.rd_stream[st].size(); i++)
          lg_chosen[rm.rd_stream[st][i].req.id] = i < n;
      end
    $display("cycle %0d: %0d reads offered for %0d lines, %0d read TLPs at the host, %0d log lines held, %0d requests waiting",
             cycle, fill, planned, host_reads.size(), lg_lines_now(),
             rd_req_q.size() + rv_unsent_reads());
    if (lg_lines_now() != planned)
      tb_fail($sformatf("%0d of %0d offered log lines granted with every read fitting", lg_lines_now(),
                        planned));

    // The oldest read not chosen in each stream is held at the host and blocks the reads behind
    // it, whose data fills the log. Some of those are held after a first part.
    if (mode == 2)
      foreach (rm.rd_stream[st]) begin
        bit first;
        first = 1;
        for (int i = 0; i < rm.rd_stream[st].size(); i++)
          if (!lg_chosen[rm.rd_stream[st][i].req.id]) begin
            lg_blocker[rm.rd_stream[st][i].req.id] = first;
            first = 0;
          end
      end
    held = 0;
    partial = 0;
    foreach (host_reads[i]) hold_list.push_back(host_reads[i]);
    foreach (hold_list[j]) begin
      host_read h;
      h = hold_list[j];
      if (h.owner == null || lg_chosen[h.owner.req.id]) continue;
      if (!lg_blocker.exists(h.owner.req.id) || !lg_blocker[h.owner.req.id]) begin
        if (!chance(partial_pct)) continue;
        if (h.stop - (h.next & ~64'd63) > 64) begin
          cpl_fixed = 1;
          foreach (host_reads[i])
            if (host_reads[i] == h) begin
              host_complete_one(i);
              break;
            end
          cpl_fixed = 0;
          partial++;
        end
      end
      if (h.next != h.stop) begin
        h.ready_cycle = RvHeldCycle;
        held++;
      end
    end
    $display("cycle %0d: %0d read TLPs held at the host, %0d of them after a first part", cycle,
             held, partial);

    // The rest answered one completion every period cycles, then the chosen reads delivered
    cpl_fixed = 1;
    lg_paced_all(period, order == 0 ? -1 : (order == 1 ? 1 : 0));
    cpl_fixed = 0;
    host_cpl_pause = 0;
    while (rx_q.size() != 0 || rx_cur != null) @(posedge clk);
    $display("cycle %0d: paced answers done, %0d log lines held", cycle, lg_lines_now());
    lg_ready_pct = 100;
    lg_wait_read_quiet(300, 20_000);
    delivered_first = lg_delivered;
    rv_wait_reads_settle(300, 10_000);
    waited = lg_reads_waiting();
    $display("cycle %0d: %0d reads delivered, %0d still owed, %0d log lines held, reads from the fill %s",
             cycle, delivered_first, lg_taken - lg_delivered, lg_lines_now(),
             waited ? "still wait" : "all sent");

    // Burst of two-line reads into the freed lines, each answered by one completion of at
    // most 8 DWs, two per beat back to back
    host_cpl_pause = 1;
    tlps_before = rm.n_rd_tlps;
    burst = $urandom_range(96, 48);
    for (int b = 0; b < burst; b++) lg_tiny_read($urandom_range(NumStreams - 1, 0), 12);
    rv_wait_reads_settle(300, 10_000);
    granted = rm.n_rd_tlps - tlps_before;
    $display("cycle %0d: %0d read TLPs of the %0d burst reads granted before the host answers, %0d log lines held",
             cycle, granted, burst, lg_lines_now());
    case ($urandom_range(2, 0))
      0: lg_ready_pct = 100;
      1: lg_ready_pct = 50;
      default: lg_ready_pct = 15;
    endcase
    cpl_split_max = 1;
    cpl_lat_max = 1;
    burst_two = lg_rx_two;
    host_cpl_pause = 0;
    while (host_reads.size() > held || rx_q.size() != 0 || rx_cur != null) @(posedge clk);
    burst_two = lg_rx_two - burst_two;
    $display("cycle %0d: burst sent with %0d beats of two completion starts, read-out ready %0d%%",
             cycle, burst_two, lg_ready_pct);
    lg_ready_pct = $urandom_range(30, 10);

    // The held reads are released one by one while the rest is read out slowly
    foreach (hold_list[j]) begin
      if (hold_list[j].ready_cycle != RvHeldCycle) continue;
      repeat ($urandom_range(40, 8)) @(posedge clk);
      hold_list[j].ready_cycle = cycle;
    end
    lg_ready_pct = 100;
    lg_drain(40_000);
    lg_report("log_selective_free");
    lg_check_complete("log_selective_free");
    if (delivered_first == 0 && mode != 3)
      tb_fail("no read was delivered in the selective phase");
    if (waited) $display("burst grant check not applied: reads from the fill still waited");
    else if (granted == 0) tb_fail("no burst read was granted into the lines freed by delivery");
    if (rm.err_seen.sum() != 0) tb_fail($sformatf("error events %p", rm.err_seen));
    min_checks = 200;
  endtask

  // ====================================================================
  // LOG_RANDOM_MIX

  bit lg_traffic_on;
  bit lg_traffic_running;

  task automatic lg_traffic();
    lg_traffic_running = 1;
    while (lg_traffic_on) begin
      lg_wait_room(6);
      if (!lg_traffic_on) break;
      // Inside one 4 KB page, so the write is not malformed
      if (chance(4)) host_bar_write(Bar0Base + 64'h4_0000 + 4 * $urandom_range(1000, 0),
                                    $urandom_range(64, 1));
      else if (chance(40)) lg_tiny_read($urandom_range(NumStreams - 1, 0));
      else lg_mixed_read($urandom_range(NumStreams - 1, 0));
      repeat ($urandom_range(12, 0)) @(posedge clk);
    end
    lg_traffic_running = 0;
  endtask

  task automatic lg_traffic_start();
    lg_traffic_on = 1;
    fork
      lg_traffic();
    join_none
    @(posedge clk);
  endtask

  task automatic lg_traffic_stop();
    lg_traffic_on = 0;
    while (lg_traffic_running) @(posedge clk);
  endtask

  // Function-level reset with reads in flight; the reads cut by it deliver nothing
  task automatic lg_flr();
    hnt_cfg_t c;
    int lat;
    lg_traffic_stop();
    churn_quiesce_host();
    rm.loose = 1;
    fn_in_reset = 1;
    c = rm.cfg_now;
    c.flr = 1;
    cfg_change(c, "flr", lat);
    repeat (2) @(posedge clk);
    rm.settle_errors((NumErrTypes'(1) << ErrPoisoned) | (NumErrTypes'(1) << ErrCplTimeout) |
                     (NumErrTypes'(1) << ErrMalformed) | (NumErrTypes'(1) << ErrUnexpCpl));
    lg_drops_retire(cycle);
    drop_function_state();
    $display("cycle %0d: FLR cuts %0d reads", cycle, lg_taken - lg_cut - lg_delivered);
    lg_cut = lg_taken - lg_delivered;
    check_fn_reset_state("FLR", $urandom_range(200, 30));
    c.flr = 0;
    cfg_change(c, "flr", lat);
    rm.loose = 0;
    fn_in_reset = 0;
    lg_traffic_start();
  endtask

  task automatic test_log_random_mix(longint run);
    hnt_cfg_t c;
    int lat;
    longint stop_at;
    string names[11] = '{"mps", "mrrs", "rcb_128", "host_rcb", "ext_tag_en", "flr", "cpl_fail",
                         "hold_all", "paced", "timeout", "cpl_bad"};
    int unsigned count[11];
    lg_budget(run + 200_000);
    lg_reset_counts();
    lg_take_ready();
    rx_pack_pct = 100;
    rx_idle_pct = chance(50) ? 0 : $urandom_range(5, 1);
    rx_null_pct = $urandom_range(5, 0);
    lg_null_cpl_pct = $urandom_range(12, 2);
    tx_wait_pct = $urandom_range(10, 0);
    cpl_lat_min = 1;
    cpl_lat_max = $urandom_range(400, 10);
    cpl_split_rcb = chance(50) ? 64 : 128;
    cpl_split_max = 0;
    host_cpl_random_order = 1;
    lg_ready_pct = $urandom_range(100, 40);
    lg_hold_lo = 50;
    lg_hold_hi = $urandom_range(2500, 300);
    $display("KNOBS idle %0d null %0d null_cpl %0d tx_wait %0d cpl_lat %0d split %0d ready %0d holds up to %0d",
             rx_idle_pct, rx_null_pct, lg_null_cpl_pct, tx_wait_pct, cpl_lat_max, cpl_split_rcb,
             lg_ready_pct, lg_hold_hi);

    // A short timeout, so tags retired by an FLR leave quarantine within the test
    c = rm.cfg_now;
    c.cpl_timeout_range = 4'ha;
    cfg_change(c, "cpl_timeout", lat);
    // One read that is never answered from the start, so the timeout period is known early
    begin
      longint unsigned a;
      a = lg_place(64, 0);
      rv_drop_addr.push_back(a);
      dma_read(a, 64, 0, 0, 0);
    end
    lg_pattern_start();
    lg_traffic_start();
    stop_at = cycle + run;
    while (cycle < stop_at) begin
      int unsigned kind;
      repeat ($urandom_range(6000, 2000)) @(posedge clk);
      kind = $urandom_range(10, 0);
      count[kind]++;
      $display("cycle %0d: event %s", cycle, names[kind]);
      c = rm.cfg_now;
      case (names[kind])
        "mps": begin
          c.mps = size_e'($urandom_range(2, 0));
          cfg_change(c, "mps", lat);
        end
        "mrrs": begin
          c.mrrs = size_e'($urandom_range(5, 0));
          cfg_change(c, "mrrs", lat);
        end
        "rcb_128": begin
          c.rcb_128 = !c.rcb_128;
          cfg_change(c, "rcb_128", lat);
        end
        "host_rcb": cpl_split_rcb = (cpl_split_rcb == 64) ? 128 : 64;
        "ext_tag_en": begin
          c.ext_tag_en = !c.ext_tag_en;
          cfg_change(c, "ext_tag_en", lat);
        end
        "flr": lg_flr();
        "cpl_fail": if (err_settled(ErrPoisoned)) host_fail_mode = chance(50) ? 1 : 2;
        // A read the host never answers fails by completion timeout
        "timeout": begin
          longint unsigned a;
          a = lg_place(64, $urandom_range(60, 0));
          rv_drop_addr.push_back(a);
          dma_read(a, $urandom_range(64 - a[5:0], 1), $urandom_range(NumStreams - 1, 0), 0, 0);
        end
        "cpl_bad":
        if (err_settled(ErrMalformed) && err_settled(ErrUnexpCpl)) begin
          bit malformed;
          malformed = chance(50);
          for (int i = 0; i < 2000 && !lg_bad_cpl(malformed); i++) @(posedge clk);
        end
        "paced": begin
          lg_paced(chance(50) ? 8 : $urandom_range(16, 2), $urandom_range(3000, 500));
          host_cpl_pause = 0;
        end
        default: begin
          lg_pattern_stop();
          lg_hold <= '1;
          repeat ($urandom_range(3000, 500)) @(posedge clk);
          lg_hold <= '0;
          lg_pattern_start();
        end
      endcase
    end
    lg_traffic_stop();
    lg_pattern_stop();
    lg_ready_pct = 100;
    lg_drain(80_000);
    $display("events %p for %p", count, names);
    lg_report("log_random_mix");
    lg_check_complete("log_random_mix");
    if (lg_rx_two == 0) tb_fail("no beat carried two completion starts");
    min_checks = 500;
  endtask

  // ====================================================================
  // LOG_FULL_RATE_EDGE

  task automatic test_log_full_rate_edge();
    hnt_cfg_t c;
    int lat;
    longint unsigned big;
    int idx;
    int unsigned total;
    int unsigned sent;
    int unsigned cpl_before;
    int unsigned packed_before;
    longint dw_before;
    longint t0;
    longint t1;
    real rate;
    lg_budget(150_000);
    lg_reset_counts();
    lg_take_ready();
    rx_pack_pct = 100;
    rx_idle_pct = 0;
    cpl_lat_min = 1;
    cpl_lat_max = 2;
    cpl_fixed = 1;
    cpl_split_rcb = 64;
    host_cpl_random_order = 1;
    total = 300;
    c = rm.cfg_now;
    c.mrrs = Size4096;
    cfg_change(c, "mrrs", lat);

    // Four 4 KB reads on stream 3 take 256 lines; the first one lacks its last completion
    host_cpl_pause = 1;
    big = (lg_next + 4095) & ~64'd4095;
    lg_next = big + 4 * 4096;
    for (int b = 0; b < 4; b++) dma_read(big + 4096 * b, 4096, 3, 0, 0);
    wait_host_reads(4, "4 KB reads");
    nr_wait_host_read(big, idx, "held 4 KB read");
    for (int p = 0; p < 63; p++) host_complete_one(idx);
    host_reads[idx].ready_cycle = RvHeldCycle;
    host_cpl_pause = 0;
    while (host_reads.size() > 1 || rx_q.size() != 0) @(posedge clk);

    // Reads of 64-byte aligned host data on the other streams, each answered by 64-byte
    // completions, with slow read-out
    lg_ready_pct = $urandom_range(60, 30);
    $display("KNOBS ready %0d%%, %0d reads", lg_ready_pct, total);
    lg_gap_on = 1;
    lg_gap_tlps = rm.n_rd_tlps;
    cpl_before = lg_rx_cpl;
    packed_before = rx_packed;
    dw_before = lg_rx_cpl_dw;
    t0 = cycle;
    sent = 0;
    while (sent < total) begin
      int unsigned len;
      lg_wait_room(8);
      case ($urandom_range(9, 0))
        0, 1: len = 64;
        2, 3: len = 512;
        4: len = 1024;
        default: len = 4096;
      endcase
      dma_read(lg_place(len, 0), len, sent % 3, 0, 0);
      sent++;

      // Read-out stopped for a while, so the log stays full and grants stop
      if (sent % 100 == 50) begin
        lg_ready_pct = 0;
        repeat (1500) @(posedge clk);
        lg_ready_pct = $urandom_range(60, 30);
      end
    end
    while (rd_req_q.size() != 0) @(posedge clk);
    t1 = cycle;
    rate = real'(4 * (lg_rx_cpl_dw - dw_before)) / real'(t1 - t0);
    $display("MEASURED log_full_rate_edge: %0d completions, %0d beats with an end in lane 0 and a start in lane 1, host sent %0.2f payload bytes per cycle with the log held nearly full, worst grant gap %0d cycles over %0d waits",
             lg_rx_cpl - cpl_before, rx_packed - packed_before, rate, lg_gap_worst,
             lg_gap_events);

    // Last part of the held read
    foreach (host_reads[i]) host_reads[i].ready_cycle = cycle;
    lg_ready_pct = 100;
    lg_drain(40_000);
    lg_gap_on = 0;
    cpl_fixed = 0;
    lg_report("log_full_rate_edge");
    lg_check_complete("log_full_rate_edge");
    if (lg_near_full == 0) tb_fail("the log was never nearly full");
    if (rx_packed - packed_before < total)
      tb_fail($sformatf("only %0d beats packed two completions", rx_packed - packed_before));
    if (lg_gap_worst > 300)
      tb_fail($sformatf("a read TLP that fit the free lines and tags waited %0d cycles",
                        lg_gap_worst));
    if (rm.err_seen.sum() != 0) tb_fail($sformatf("error events %p", rm.err_seen));
    min_checks = 2 * total;
  endtask

  // ====================================================================
  // DISPATCH

  task automatic run_log_test(string name);
    case (name)
      "log_tiny_cross": test_log_tiny_cross();
      "log_selective_free": test_log_selective_free();
      "log_random_mix": test_log_random_mix(35_000);
      "log_random_mix_long": test_log_random_mix(600_000);
      "log_full_rate_edge": test_log_full_rate_edge();
      default: tb_fail($sformatf("unknown test %s", name));
    endcase
  endtask
