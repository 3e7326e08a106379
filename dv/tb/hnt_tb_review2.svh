  // Directed tests of the second design-as-built review, dispatched by name.

  // ====================================================================
  // MONITORS

  logic   nr_rd_gate;
  logic   nr_rd_toggle;
  longint nr_rd_accept[int unsigned];  // read request id to the cycle it was taken
  longint nr_wr_accept[int unsigned];
  longint nr_link_rise = -1;  // first edge sampling fc_link_up high after it was low
  bit     nr_link_low_seen;
  bit     nr_initfc_at_rise;  // the InitFC strobe was sampled at that same edge
  longint nr_link_fall = -1;  // first edge sampling fc_link_up low after it was high
  bit     nr_link_high_seen;
  int unsigned nr_start_in_down;  // TLP starts transferred after link down took effect
  logic        nr_fall_valid;  // transmit beat at the edge that first samples link down
  logic [1:0]  nr_fall_sop;
  int unsigned nr_valid_after_fall;  // edges 1 to 10 after it with tx_valid high
  int unsigned nr_sop_after_fall;  // and with a start shown

  // Read beats of watched requests, by stream and id
  int unsigned nr_beats[int unsigned];
  int unsigned nr_errs[int unsigned];

  always @(posedge clk)
    if (rst_n && dma_rd_valid && dma_rd_ready && nr_beats.exists({dma_rd.stream, dma_rd.id})) begin
      nr_beats[{dma_rd.stream, dma_rd.id}]++;
      if (dma_rd.err) nr_errs[{dma_rd.stream, dma_rd.id}]++;
    end

  always @(posedge clk) nr_rd_toggle <= rst_n ? !nr_rd_toggle : 1'b0;

  always @(posedge clk) begin
    if (rst_n && dma_rd_req_valid && dma_rd_req_ready) nr_rd_accept[dma_rd_req.id] = cycle;
    if (rst_n && dma_wr_req_valid && dma_wr_req_ready) nr_wr_accept[dma_wr_req.id] = cycle;
    if (!fc_link_up) begin
      nr_link_low_seen = 1;
      if (nr_link_high_seen) begin
        nr_link_high_seen = 0;
        nr_link_fall = cycle;
        nr_fall_valid = tx_valid;
        nr_fall_sop = tx_sop;
        nr_valid_after_fall = 0;
        nr_sop_after_fall = 0;
      end else if (cycle > nr_link_fall && cycle <= nr_link_fall + 10) begin
        if (tx_valid) nr_valid_after_fall++;
        if (tx_valid && tx_sop != 2'b00) nr_sop_after_fall++;
      end
    end else begin
      nr_link_high_seen = 1;
      if (nr_link_low_seen) begin
        nr_link_low_seen = 0;
        nr_link_rise = cycle;
        nr_initfc_at_rise = fc_limit_valid;
      end
    end

    // A start of a beat held across link down must not transfer once the link down counts
    if (rst_n && !fc_link_up && nr_link_fall >= 0 && cycle > nr_link_fall && tx_valid && !tx_wait &&
        tx_sop != 2'b00)
      nr_start_in_down++;
  end

  // ====================================================================
  // HELPERS

  // Link up with the partner's InitFC strobe in the first cycle that samples the link up
  task automatic nr_link_up_first(hnt_fc_cnt_t partner);
    longint rise;
    rx_init = fc_alloc;
    rx_alloc = fc_alloc;
    rx_used = '0;
    if (fc_alloc.ph != RxPostedHdrCredits || fc_alloc.pd != RxPostedDataCredits ||
        fc_alloc.nph != RxNonPostedHdrCredits || fc_alloc.npd != RxNonPostedDataCredits ||
        fc_alloc.cplh != 0 || fc_alloc.cpld != 0)
      tb_fail($sformatf("fc_alloc while the link is down: %p", fc_alloc));
    tx_init = partner;
    tx_limit = partner;
    tx_used = '0;
    tx_free = '0;
    $display("cycle %0d: link up with InitFC in its first cycle: ph %0d pd %0d nph %0d npd %0d cplh %0d cpld %0d",
             cycle, partner.ph, partner.pd, partner.nph, partner.npd, partner.cplh, partner.cpld);
    #1;
    fc_link_up = 1'b1;
    fc_limit = partner;
    fc_limit_valid = 1'b1;
    @(posedge clk);
    rise = cycle;
    dll_up = 1;
    #1;
    if (nr_link_rise != rise || !nr_initfc_at_rise)
      tb_fail($sformatf("testbench: InitFC strobe not in the first link-up cycle (rise %0d, strobe %0b)",
                        nr_link_rise, nr_initfc_at_rise));
    rm.n_misc++;
  endtask

  // The drain condition can be met in the edge where a request is taken but not yet seen by the
  // model, so it is checked a second time
  task automatic nr_drain(longint limit);
    drain(limit);
    if (!rm.dma_idle() || !rm.tgt_idle() || host_reads.size() != 0 || rx_q.size() != 0) drain(limit);
  endtask

  // Read request whose beats are counted; returns its key
  function automatic int unsigned nr_read(longint unsigned a, int unsigned len, int unsigned stream,
                                          bit ro, bit ns);
    int unsigned key;
    key = {2'(stream), DmaIdW'(dma_id)};
    nr_beats[key] = 0;
    nr_errs[key] = 0;
    nr_rd_accept.delete(DmaIdW'(dma_id));
    dma_read(a, len, stream, ro, ns);
    return key;
  endfunction

  // Reads of 8 bytes at offset 0x3C, each across a line boundary on a line pair of its own
  task automatic nr_line_pair_reads(longint unsigned base, int unsigned count, int unsigned stream0,
                                    int unsigned streams);
    for (int k = 0; k < count; k++)
      dma_read(base + 128 * k + 64'h3c, 8, stream0 + k % streams, 0, 0);
  endtask

  // Every read of a full-log set is granted, with the host holding its completions
  task automatic nr_full_log_grant(longint unsigned base, string what);
    int unsigned earlier;
    host_cpl_pause = 1;
    earlier = host_reads.size();
    nr_line_pair_reads(base, 256, 0, 4);
    rv_wait_reads_settle(400, 20_000);
    $display("%s: %0d of 256 reads of a full-log set granted", what, host_reads.size() - earlier);
    if (host_reads.size() - earlier != 256)
      tb_fail($sformatf("%s: %0d of 256 reads of a full-log set granted (512 lines)", what,
                        host_reads.size() - earlier));
    rm.n_misc++;
    host_cpl_pause = 0;
    nr_drain(60_000);
  endtask

  function automatic void nr_check_aborted_read(int unsigned key, int unsigned beats,
                                               longint unsigned a, int unsigned from, string what);
    if (find_read(from, a) >= 0) tb_fail($sformatf("%s: aborted read %h was sent", what, a));
    if (nr_beats[key] != beats || nr_errs[key] != beats)
      tb_fail($sformatf("%s: read %h delivered %0d beats, %0d with err, expected %0d with err",
                        what, a, nr_beats[key], nr_errs[key], beats));
    rm.n_misc++;
  endfunction

  function automatic void nr_check_clean_read(int unsigned key, int unsigned beats, string what);
    if (nr_beats[key] != beats || nr_errs[key] != 0)
      tb_fail($sformatf("%s: read key %h delivered %0d beats, %0d with err, expected %0d without",
                        what, key, nr_beats[key], nr_errs[key], beats));
    rm.n_misc++;
  endfunction

  function automatic int unsigned nr_writes_in(longint unsigned from_addr, longint unsigned to_addr,
                                               int unsigned from);
    int unsigned n;
    n = 0;
    for (int k = from; k < tx_log.size(); k++) begin
      tb_tlp t = logged(k);
      if (t != null && t.kind() == KindMemWr && t.byte_addr() >= from_addr &&
          t.byte_addr() < to_addr)
        n++;
    end
    return n;
  endfunction

  // Completion with CA status for the rest of a host read
  function automatic void nr_ca_rest(host_read h);
    tb_tlp c;
    c = new();
    c.fmt = Fmt3DwNoData;
    c.typ = TypeCpl;
    c.tc = h.req.tc;
    c.attr = h.req.attr;
    c.completer_id = HostRid;
    c.requester_id = h.req.requester_id;
    c.tag = h.req.tag;
    c.status = CplCa;
    c.byte_count = 12'(h.stop - h.next);
    c.lower_addr = h.next[6:0];
    c.length = 0;
    if (h.owner != null) rm.mark_failed(h.owner, h.req.byte_addr(), h.stop);
    rx_send(c);
    host_tag_busy[h.req.tag] = 0;
    foreach (host_reads[i])
      if (host_reads[i] == h) begin
        host_reads.delete(i);
        break;
      end
  endfunction

  task automatic nr_wait_host_read(longint unsigned a, output int idx, input string what);
    longint start;
    start = cycle;
    idx = rv_find_host_read(a);
    while (idx < 0 && cycle - start < 5000) begin
      @(posedge clk);
      idx = rv_find_host_read(a);
    end
    if (idx < 0) tb_fail($sformatf("%s: read at %h never reached the host", what, a));
  endtask

  // Waits until the write data port has taken no beat for the given number of cycles
  task automatic nr_wait_write_stall(int unsigned quiet, longint limit);
    longint since;
    longint start;
    start = cycle;
    since = cycle;
    while (cycle - since < quiet && cycle - start < limit) begin
      @(posedge clk);
      if (dma_wr_data_valid && dma_wr_data_ready) since = cycle;
    end
  endtask

  // ====================================================================
  // NR-1: WHOLE LOG OF TWO-LINE READS, COMPLETIONS TWO PER BEAT

  task automatic test_nr1_line_burst();
    longint unsigned base;
    longint start;
    int unsigned packed_before;
    int unsigned beats_before;
    int unsigned granted;
    base = RdRegionLow + 64'h10_0000;
    nr_rd_gate = 0;
    #1 force dma_rd_ready = nr_rd_gate && nr_rd_toggle;
    host_cpl_pause = 1;
    host_cpl_random_order = 1;

    // 256 reads of stream 0 take all 512 lines
    nr_line_pair_reads(base, 256, 0, 1);
    rv_wait_reads_settle(400, 20_000);
    granted = host_reads.size();
    $display("%0d of 256 two-line reads granted with read data held", granted);
    if (granted != 256) tb_fail($sformatf("%0d of 256 two-line reads granted (512 lines)", granted));

    // One completion per read, back to back, two per beat
    packed_before = rx_packed;
    host_cpl_pause = 0;
    start = cycle;
    while ((host_reads.size() != 0 || rx_q.size() != 0 || rx_cur != null) && cycle - start < 20_000)
      @(posedge clk);
    $display("%0d completions sent in %0d cycles, %0d beats with an end in lane 0 and a start in lane 1",
             granted, cycle - start, rx_packed - packed_before);
    if (rx_packed - packed_before < granted / 4)
      tb_fail($sformatf("only %0d beats packed two completions", rx_packed - packed_before));
    rm.n_misc++;

    // Delivery starts; after 100 reads, 100 more on other streams, answered back to back
    beats_before = rm.n_rd_beats;
    #1 nr_rd_gate = 1;
    start = cycle;
    while (rm.n_rd_beats - beats_before < 200 && cycle - start < 20_000) @(posedge clk);
    host_cpl_pause = 1;
    nr_line_pair_reads(base + 64'h10_0000, 100, 1, 3);
    start = cycle;
    while (host_reads.size() < 100 && cycle - start < 3000) @(posedge clk);
    $display("cycle %0d: %0d new reads at the host, %0d reads of the first batch still to deliver",
             cycle, host_reads.size(), rm.rd_stream[0].size());
    if (rm.rd_stream[0].size() == 0)
      tb_fail("the first batch was delivered before the new completions were sent");
    packed_before = rx_packed;
    host_cpl_pause = 0;
    nr_drain(60_000);
    $display("second batch: %0d packed beats", rx_packed - packed_before);
    #1 release dma_rd_ready;

    // Free lines gathered into few banks: one read held at the head of stream 1, the 4 KB reads
    // behind it answered one 64-byte completion every 8 cycles, then a burst of two-line reads
    // on stream 0 answered back to back
    nr1_bank_burst(RdRegionHigh + 64'h50_0000);
    if (rm.err_seen.sum() != 0) tb_fail($sformatf("error events %p", rm.err_seen));
    rm.n_misc++;
    min_checks = 1000;
  endtask

  task automatic nr1_bank_burst(longint unsigned base);
    longint unsigned held;
    longint start;
    int unsigned sent;
    int unsigned packed_before;
    held = base;
    cpl_fixed = 1;
    host_cpl_pause = 1;
    rv_hold_addr.push_back(held);
    dma_read(held, 64, 1, 0, 0);
    for (int k = 0; k < 6; k++) dma_read(base + 64'h1_0000 + 64'h1000 * k, 4096, 1, 0, 0);
    wait_host_reads(49, "held read and 4 KB reads");
    sent = 0;
    start = cycle;
    while (cycle - start < 10_000) begin
      int idx;
      idx = -1;
      foreach (host_reads[i])
        if (idx < 0 && host_reads[i].req.byte_addr() != held) idx = i;
      if (idx < 0) break;
      host_complete_one(idx);
      sent++;
      repeat (8) @(posedge clk);
    end
    $display("cycle %0d: %0d completions of 64 bytes sent one every 8 cycles", cycle, sent);
    if (sent != 384) tb_fail($sformatf("%0d of 384 paced completions sent", sent));
    nr_line_pair_reads(base + 64'h2_0000, 24, 0, 1);
    wait_host_reads(25, "two-line reads of the burst");
    packed_before = rx_packed;
    while (host_reads.size() > 1) begin
      int idx;
      idx = -1;
      foreach (host_reads[i])
        if (idx < 0 && host_reads[i].req.byte_addr() != held) idx = i;
      host_complete_one(idx);
    end
    start = cycle;
    while ((rx_q.size() != 0 || rx_cur != null) && cycle - start < 2000) @(posedge clk);
    $display("burst of 24 completions sent in %0d cycles, %0d packed beats", cycle - start,
             rx_packed - packed_before);
    repeat (200) @(posedge clk);
    rv_release_holds();
    host_cpl_pause = 0;
    cpl_fixed = 0;
    nr_drain(40_000);
  endtask

  // ====================================================================
  // NR-2: INITFC IN THE FIRST CYCLE OF LINK UP

  task automatic nr2_round(string what);
    int tag;
    int unsigned wr_before;
    int unsigned rd_id;
    wr_before = rm.n_wr_tlps;
    tag = host_bar_read(Bar0Base + 64'h2000, 64, 0);
    for (int k = 0; k < 6; k++) dma_write(WrRegionLow + 64'h10_0000 + 64'h1000 * k + 5 * k, 700, 0, 0);
    rd_id = nr_read(RdRegionLow + 64'h11_0000, 1024, 0, 0, 0);
    nr_drain(10_000);
    if (tag < 0 || host_reqs[tag].busy)
      tb_fail($sformatf("%s: the BAR read got no completion", what));
    if (rm.n_wr_tlps - wr_before == 0) tb_fail($sformatf("%s: no write TLP was sent", what));
    nr_check_clean_read(rd_id, 16, what);
    $display("%s: %0d write TLPs within posted credits %0d/%0d", what, rm.n_wr_tlps - wr_before,
             tx_init.ph, tx_init.pd);
  endtask

  task automatic test_nr2_initfc_first_cycle();
    hnt_fc_cnt_t partner;
    int lat;
    partner = '0;
    partner.ph = 3;
    partner.pd = 40;
    partner.nph = 2;
    partner.npd = 2;
    cycle_limit = 400_000;

    // rst_n, then link up 1 to 5 cycles after rst_n rises
    for (int gap = 1; gap <= 5; gap++) begin
      rm.loose = 1;
      fn_in_reset = 1;
      link_down();
      drop_function_state();
      repeat (5) @(posedge clk);
      rst_n <= 0;
      repeat (10) @(posedge clk);
      rm.cfg_force('0);
      rst_n <= 1;
      repeat (gap - 1) @(posedge clk);
      nr_link_up_first(partner);
      $display("rst_n sampled high from edge %0d, link up and InitFC at edge %0d", rv_rst_e4 - 3,
               nr_link_rise);
      rm.loose = 0;
      fn_in_reset = 0;
      cfg_change(cfg_base, "initial", lat);
      nr2_round($sformatf("link up %0d cycles after rst_n", gap));
    end

    // Link down alone
    rm.loose = 1;
    fn_in_reset = 1;
    link_down();
    drop_function_state();
    repeat (20) @(posedge clk);
    partner.ph = 2;
    partner.pd = 33;
    nr_link_up_first(partner);
    rm.loose = 0;
    fn_in_reset = 0;
    nr2_round("link up after link down");
    min_checks = 60;
  endtask

  // ====================================================================
  // NR-3: TAG OF A FAILED OR ABORTED READ HELD UNTIL ITS LAST BEAT

  task automatic nr3_phase(bit aborted, longint unsigned base);
    hnt_cfg_t c;
    int lat;
    int idx;
    int unsigned a_id;
    int unsigned b_id;
    longint unsigned a_addr;
    longint unsigned b_addr;
    longint start;
    string what;
    what = aborted ? "aborted placeholder" : "CA completion";
    a_addr = base;
    b_addr = base + 64'h1_0000;

    // Read A held at the host, read B behind it on the same stream
    rv_hold_addr.push_back(a_addr);
    a_id = nr_read(a_addr, 256, 0, 0, 0);
    nr_wait_host_read(a_addr, idx, what);
    if (!aborted) begin
      host_read h;
      rv_hold_addr.push_back(b_addr);
      b_id = nr_read(b_addr, 128, 0, 0, 0);
      nr_wait_host_read(b_addr, idx, what);
      if (idx < 0) return;
      repeat (2) @(posedge clk);
      h = host_reads[idx];
      void'(rv_cpl(h, h.next + 64));
      nr_ca_rest(h);
    end else begin
      c = rm.cfg_now;
      c.bme = 0;
      cfg_change(c, "bme", lat);
      b_id = nr_read(b_addr, 128, 0, 0, 0);
      start = cycle;
      while (!nr_rd_accept.exists(b_id % 256) && cycle - start < 500) @(posedge clk);
      if (!nr_rd_accept.exists(b_id % 256)) tb_fail("read not taken while Bus Master Enable was low");
      c.bme = 1;
      cfg_change(c, "bme", lat);
    end

    // Reads C on the other streams complete while A waits
    for (int k = 0; k < 200; k++)
      dma_read(base + 64'h2_0000 + 64 * k + 4 * (k % 8), 64 - 4 * (k % 8), 1 + k % 3, 0, 0);
    start = cycle;
    while ((rm.rd_stream[1].size() + rm.rd_stream[2].size() + rm.rd_stream[3].size() != 0 ||
            rd_req_q.size() != 0) && cycle - start < 40_000)
      @(posedge clk);
    if (rm.rd_stream[1].size() + rm.rd_stream[2].size() + rm.rd_stream[3].size() != 0)
      tb_fail($sformatf("%s: reads C did not complete while read A waited", what));
    if (nr_beats[a_id] != 0) tb_fail($sformatf("%s: read A delivered before its completion", what));
    $display("cycle %0d: %s: 200 reads C delivered while read A waits", cycle, what);
    rm.n_misc++;

    rv_release_holds();
    nr_drain(40_000);
    nr_check_clean_read(a_id, 4, {what, ", read A"});
    if (aborted) begin
      nr_check_aborted_read(b_id, 2, b_addr, 0, {what, ", read B"});
    end else if (nr_beats[b_id] != 2 || nr_errs[b_id] != 2) begin
      tb_fail($sformatf("%s: read B delivered %0d beats, %0d with err, expected 2 with err", what,
                        nr_beats[b_id], nr_errs[b_id]));
    end
    rm.n_misc++;
    nr_full_log_grant(base + 64'h4_0000, what);
  endtask

  task automatic test_nr3_ca_reuse();
    hnt_cfg_t c;
    int lat;
    c = rm.cfg_now;
    c.cpl_timeout_dis = 1;
    cfg_change(c, "cpl_timeout", lat);
    nr3_phase(0, RdRegionLow + 64'h20_0000);
    nr3_phase(1, RdRegionHigh + 64'h20_0000);
    if (rm.err_seen.sum() != 0) tb_fail($sformatf("error events %p", rm.err_seen));
    min_checks = 1500;
  endtask

  // ====================================================================
  // NR-4: 64 KB READ ABORTED WHILE BUS MASTER ENABLE IS LOW

  task automatic test_nr4_bme_low_64k();
    hnt_cfg_t c;
    int lat;
    int unsigned id;
    longint unsigned a;
    longint start;
    a = RdRegionLow + 64'h30_0020;
    c = rm.cfg_now;
    c.bme = 0;
    cfg_change(c, "bme", lat);
    id = nr_read(a, 65536, 2, 0, 0);
    start = cycle;
    while (nr_beats[id] < 1025 && cycle - start < 20_000) @(posedge clk);
    repeat (50) @(posedge clk);
    $display("aborted 64 KB read: %0d beats, %0d with err", nr_beats[id], nr_errs[id]);
    nr_check_aborted_read(id, 1025, a, 0, "64 KB read taken while Bus Master Enable was low");

    c.bme = 1;
    cfg_change(c, "bme", lat);
    id = nr_read(RdRegionLow + 64'h32_0000 + 8, 4096, 2, 0, 0);
    nr_drain(20_000);
    nr_check_clean_read(id, 65, "read after Bus Master Enable was set");

    // A whole log of reads still fits afterwards
    nr_full_log_grant(RdRegionHigh + 64'h30_0000, "after the aborted 64 KB read");
    min_checks = 1200;
  endtask

  // ====================================================================
  // NR-5: RELAXED ORDERING AND NO SNOOP ENABLES CHANGED UNDER READS

  task automatic test_nr5_attr_change();
    hnt_cfg_t c;
    int lat;
    int unsigned ids[$];
    int unsigned nbeats[$];
    int unsigned attr_seen[4];
    c = rm.cfg_now;
    for (int pass = 0; pass < 4; pass++) begin
      longint unsigned base;
      base = RdRegionHigh + 64'h40_0000 + 64'h4_0000 * pass;
      host_cpl_pause = 1;
      for (int k = 0; k < 12; k++) begin
        longint unsigned a;
        int unsigned len;
        a = base + 64'h800 * k + 12 * k;
        len = 100 + 70 * k;
        nbeats.push_back(((a + len - 1) >> 6) - (a >> 6) + 1);
        ids.push_back(nr_read(a, len, k % 4, 1, 1));
      end
      wait_host_reads(12 * ((pass % 2) + 1), "reads before the attribute change");
      foreach (host_reads[i]) attr_seen[host_reads[i].req.attr[1:0]]++;

      // Even passes change the enables with the reads held, odd passes release them
      if (pass % 2 == 0) begin
        c.ro_en = !c.ro_en;
        c.ns_en = !c.ns_en;
        cfg_change(c, "ro_en", lat);
        check_latency(lat, "attribute enable change with reads outstanding");
      end else begin
        host_cpl_pause = 0;
        nr_drain(40_000);
      end
    end
    $display("read TLPs by attribute (host view, counted per pass): %p", attr_seen);
    if (attr_seen[3] == 0 || attr_seen[0] == 0)
      tb_fail("reads with and without RO and NS were not both outstanding");
    foreach (ids[i]) nr_check_clean_read(ids[i], nbeats[i], "read across an attribute change");
    if (rm.err_seen.sum() != 0) tb_fail($sformatf("error events %p", rm.err_seen));
    rm.n_misc++;
    min_checks = 100;
  endtask

  // ====================================================================
  // NR-6: REQUESTS QUEUED ACROSS A BUS MASTER ENABLE CLEAR AND SET

  task automatic test_nr6_bme_toggle_queued();
    hnt_cfg_t c;
    int lat;
    int unsigned rd_ids[3];
    int unsigned wr_ids[3];
    longint unsigned rd_addr[3];
    longint unsigned wr_addr[3];
    int unsigned wr_len[3] = '{4096, 512, 256};
    longint start;
    longint set_req;
    longint set_ack;
    int unsigned mark;
    int unsigned must_rd;
    int unsigned must_wr;
    int unsigned after_ids[4];
    mem_check_en = 0;
    c = rm.cfg_now;
    c.ext_tag_en = 0;
    c.cpl_timeout_dis = 1;
    cfg_change(c, "ext_tag_en", lat);
    mark = tx_log.size();

    // Every tag held; read 0 waits for one with reads 1 and 2 behind it
    host_cpl_pause = 1;
    for (int k = 0; k < NumBasicTags; k++) dma_read(RdRegionLow + 64'h50_0000 + 64 * k, 64, k % 4, 0, 0);
    wait_host_reads(NumBasicTags, "reads holding every tag");
    for (int k = 0; k < 3; k++) begin
      rd_addr[k] = RdRegionLow + 64'h51_0000 + 64'h1000 * k + 4;
      rd_ids[k] = nr_read(rd_addr[k], 300, k, 0, 0);
    end

    // Write 0 stalls on its data with writes 1 and 2 behind it
    for (int k = 0; k < 3; k++) begin
      wr_addr[k] = WrRegionLow + 64'h50_0000 + 64'h1_0000 * k;
      wr_ids[k] = DmaIdW'(dma_id);
      nr_wr_accept.delete(wr_ids[k]);
      dma_write(wr_addr[k], wr_len[k], 0, 0);
    end
    wait_write_beats(1);
    hold_write_data();
    repeat (60) @(posedge clk);

    // Clear, then set again before any of them reaches the split
    rm.abort_ok = 1;
    c.bme = 0;
    change_acked = 0;
    fork
      begin
        int clear_lat;
        cfg_change(c, "bme", clear_lat);
        change_acked = 1;
      end
    join_none
    repeat (30) @(posedge clk);
    resume_write_data();
    while (!change_acked) @(posedge clk);
    hold_write_data();
    c.bme = 1;
    set_req = cycle;
    change_acked = 0;
    fork
      begin
        int set_lat;
        cfg_change(c, "bme", set_lat);
        change_acked = 1;
      end
    join_none
    start = cycle;
    while (!change_acked && cycle - start < 300) @(posedge clk);
    resume_write_data();
    while (!change_acked) @(posedge clk);
    set_ack = rm.ack_cycle;
    repeat (20) @(posedge clk);
    host_cpl_pause = 0;
    nr_drain(60_000);
    rm.abort_ok = 0;

    // Requests 1 and 2 taken before the set must be aborted, later ones served
    must_rd = 0;
    must_wr = 0;
    for (int k = 1; k < 3; k++) begin
      if (!nr_rd_accept.exists(rd_ids[k] % 256)) tb_fail($sformatf("read %0d never taken", k));
      else if (nr_rd_accept[rd_ids[k] % 256] <= set_req) begin
        must_rd++;
        nr_check_aborted_read(rd_ids[k], 5, rd_addr[k], mark,
                              $sformatf("read %0d queued at the clear", k));
      end else if (nr_rd_accept[rd_ids[k] % 256] > set_ack) begin
        nr_check_clean_read(rd_ids[k], 5, $sformatf("read %0d taken after the set", k));
      end
      if (!nr_wr_accept.exists(wr_ids[k])) tb_fail($sformatf("write %0d never taken", k));
      else if (nr_wr_accept[wr_ids[k]] <= set_req) begin
        int i;
        must_wr++;
        i = done_index(wr_ids[k]);
        if (i < 0 || !done_log[i].aborted)
          tb_fail($sformatf("write %0d queued at the clear was not aborted", k));
        if (nr_writes_in(wr_addr[k], wr_addr[k] + wr_len[k], mark) != 0)
          tb_fail($sformatf("write %0d queued at the clear sent %0d TLPs", k,
                            nr_writes_in(wr_addr[k], wr_addr[k] + wr_len[k], mark)));
        rm.n_misc++;
      end
    end
    $display("reads taken before the set %0d, writes %0d; read 0 %s, write 0 done aborted %0b",
             must_rd, must_wr, find_read(mark, rd_addr[0]) >= 0 ? "sent" : "not sent",
             done_index(wr_ids[0]) >= 0 ? done_log[done_index(wr_ids[0])].aborted : 1'bx);
    if (must_rd == 0 || must_wr == 0) tb_fail("no read or no write was queued across the clear");

    // Traffic after the toggle is served
    for (int k = 0; k < 4; k++) begin
      after_ids[k] = nr_read(RdRegionLow + 64'h58_0000 + 64'h1000 * k, 256, k, 0, 0);
      dma_write(WrRegionLow + 64'h58_0000 + 64'h1000 * k + 3, 600, 0, 0);
    end
    nr_drain(40_000);
    foreach (after_ids[k]) nr_check_clean_read(after_ids[k], 4, "read after the toggle");
    min_checks = 100;
  endtask

  // ====================================================================
  // NR-7: READ OR MESSAGE AFTER A WRITE CUT BY BUS MASTER ENABLE

  task automatic nr7_phase(bit with_msg, longint unsigned wr_at, longint unsigned rd_at);
    hnt_cfg_t c;
    int lat;
    int unsigned wr_id;
    int unsigned mark;
    int i;
    longint start;
    hnt_msg_t m;
    string what;
    what = with_msg ? "message" : "read";
    c = rm.cfg_now;
    rm.abort_ok = 1;
    wr_id = DmaIdW'(dma_id);
    dma_write(wr_at, 4096, 0, 0);
    wait_write_beats(8);
    hold_write_data();
    repeat (40) @(posedge clk);
    $display("%s phase: %0d write TLPs of 16 on the link before the clear", what,
             nr_writes_in(wr_at, wr_at + 4096, 0));
    c.bme = 0;
    change_acked = 0;
    fork
      begin
        int clear_lat;
        cfg_change(c, "bme", clear_lat);
        change_acked = 1;
      end
    join_none
    repeat (10) @(posedge clk);
    resume_write_data();
    while (!change_acked) @(posedge clk);
    start = cycle;
    while (wr_data_q.size() != 0 && cycle - start < 3000) @(posedge clk);
    while (done_index(wr_id) < 0 && cycle - start < 3000) @(posedge clk);
    i = done_index(wr_id);
    if (i < 0 || !done_log[i].aborted) tb_fail($sformatf("%s phase: the cut write was not aborted", what));
    $display("%s phase: %0d write TLPs of 16 sent", what, nr_writes_in(wr_at, wr_at + 4096, 0));
    c.bme = 1;
    cfg_change(c, "bme", lat);
    rm.abort_ok = 0;

    // Taken after the write's last beat; it must be sent
    mark = tx_log.size();
    if (with_msg) begin
      app_msg(MsgVendor0, 3'b000, 1);
      m = msg_tx_q[msg_tx_q.size()-1];
    end else begin
      dma_read(rd_at, 256, 0, 0, 0);
    end
    start = cycle;
    while ((with_msg ? rv_find_msg(m, mark) : find_read(mark, rd_at)) < 0 && cycle - start < 5000)
      @(posedge clk);
    if ((with_msg ? rv_find_msg(m, mark) : find_read(mark, rd_at)) < 0)
      tb_fail($sformatf("%s taken after an aborted write was not sent within 5,000 cycles", what));
    else $display("%s sent %0d cycles after it was offered", what, cycle - start);
    rm.n_misc++;
    nr_drain(20_000);
  endtask

  task automatic test_nr7_abort_then_read();
    hnt_cfg_t c;
    int lat;
    c = rm.cfg_now;
    c.mps = Size256;
    cfg_change(c, "mps", lat);
    nr7_phase(0, WrRegionLow + 64'h60_0000, RdRegionLow + 64'h60_0000);
    nr7_phase(1, WrRegionHigh + 64'h60_0000, 0);
    dma_write(WrRegionLow + 64'h61_0000 + 9, 1000, 0, 0);
    dma_read(RdRegionLow + 64'h61_0000, 512, 1, 0, 0);
    nr_drain(20_000);
    min_checks = 20;
  endtask

  // ====================================================================
  // NR-9: HELD BEAT WITH TWO STARTS AT LINK DOWN

  task automatic test_nr9_link_down_held_pair();
    hnt_fc_cnt_t partner;
    hnt_cfg_t c;
    int lat;
    longint start;
    bit got;
    logic [1:0] held_sop;
    partner = '0;
    partner.nph = 1;
    partner.cplh = 1;
    partner.cpld = 1;
    relink(partner);
    c = rm.cfg_now;
    c.cpl_timeout_range = 4'ha;
    cfg_change(c, "cpl_timeout", lat);

    // Reads above 4 GB and 1-DW BAR reads wait behind the withheld credits
    #1 force fc_limit_valid = 1'b0;
    for (int k = 0; k < 4; k++) dma_read(RdRegionHigh + 64'h70_0000 + 64'h100 * k, 64, k, 0, 0);
    for (int k = 0; k < 4; k++) void'(host_bar_read(Bar0Base + 64'h7000 + 64 * k, 4, 0));
    start = cycle;
    while ((rd_req_q.size() != 0 || rx_q.size() != 0 || rx_cur != null) && cycle - start < 5000)
      @(posedge clk);
    repeat (300) @(posedge clk);

    // Credits released while tx_wait is high
    #1 force tx_wait = 1'b1;
    repeat (3) @(posedge clk);
    bogus_fc = tx_limit;
    bogus_fc.nph = tx_limit.nph + 8'd20;
    bogus_fc.cplh = tx_limit.cplh + 8'd20;
    bogus_fc.cpld = tx_limit.cpld + 12'd40;
    tx_limit = bogus_fc;
    bogus_fc_pending = 1;
    release fc_limit_valid;
    got = 0;
    start = cycle;
    while (!got && cycle - start < 200) begin
      @(posedge clk);
      got = tx_valid && tx_sop == 2'b11;
    end
    held_sop = tx_sop;
    $display("cycle %0d: held beat sop %b, lane 0 %s, lane 1 %s", cycle, tx_sop,
             rv_is_read_dw0(tx_data[31:0]) ? "read" : "other",
             rv_is_read_dw0(tx_data[32*8+:32]) ? "read" : "other");
    if (!got) tb_fail("no beat with two starts was held by tx_wait after the credit release");
    rm.n_misc++;

    // Link down with the beat held; tx_wait stays high for a while
    rm.loose = 1;
    fn_in_reset = 1;
    nr_start_in_down = 0;
    link_down();
    drop_function_state();
    repeat (12) @(posedge clk);
    $display("beat at the edge that first sees link down: valid %0b sop %b; in the 10 edges after it: valid %0d, with a start %0d",
             nr_fall_valid, nr_fall_sop, nr_valid_after_fall, nr_sop_after_fall);
    if (nr_fall_valid !== 1'b1 || nr_fall_sop !== held_sop)
      tb_fail("the held beat changed before link down took effect");
    if (nr_sop_after_fall != 0)
      tb_fail($sformatf("the held beat still showed a start in %0d of 10 cycles after link down",
                        nr_sop_after_fall));
    if (nr_valid_after_fall != 0)
      tb_fail($sformatf("tx_valid high in %0d of 10 cycles after link down with no lane left",
                        nr_valid_after_fall));
    #1 release tx_wait;
    repeat (50) @(posedge clk);
    if (nr_start_in_down != 0)
      tb_fail($sformatf("%0d beats with a TLP start transferred after link down", nr_start_in_down));
    repeat (20) @(posedge clk);
    if (tx_pending) tb_fail("tx_pending high after link down retired every read");
    rm.n_misc++;

    // Relink: no tag left behind, no timeout for the dropped read
    rm.loose = 0;
    fn_in_reset = 0;
    link_up(partner_credits(1));
    repeat (20) @(posedge clk);
    for (int k = 0; k < 8; k++) dma_read(RdRegionLow + 64'h71_0000 + 64'h200 * k, 512, k % 4, 0, 0);
    void'(host_bar_read(Bar0Base + 64'h7400, 4, 0));
    nr_drain(60_000);
    start = cycle;
    while (cycle - start < 60_000 && rm.err_seen[ErrCplTimeout] == 0) @(posedge clk);
    if (rm.err_seen[ErrCplTimeout] != 0) tb_fail("completion timeout for a read that was never sent");
    if (tx_pending) tb_fail("tx_pending high with no read outstanding");
    rm.n_misc++;
    min_checks = 30;
  endtask

  // ====================================================================
  // NR-12: MESSAGE WAITING BEHIND WRITES AT FLR OR LINK DOWN

  task automatic nr12_phase(bit link);
    hnt_fc_cnt_t partner;
    hnt_cfg_t c;
    int lat;
    int unsigned mark;
    longint start;
    hnt_msg_t m;
    string what;
    what = link ? "link down" : "FLR";
    partner = '0;
    partner.ph = 2;
    partner.pd = 40;
    relink(partner);
    mark = tx_log.size();

    // Posted credits withheld, so the write TLPs ahead of the message cannot all be queued
    #1 force fc_limit_valid = 1'b0;
    for (int k = 0; k < 4; k++) dma_write(WrRegionLow + 64'h70_0000 + 64'h1_0000 * k, 4096, 0, 0);
    nr_wait_write_stall(200, 5000);
    app_msg(MsgVendor1, 3'b000, 1);
    m = msg_tx_q[msg_tx_q.size()-1];
    start = cycle;
    while (msg_tx_q.size() != 0 && cycle - start < 3000) @(posedge clk);
    if (msg_tx_q.size() != 0) begin
      tb_fail($sformatf("%s: the message was not taken", what));
      return;
    end
    repeat (100) @(posedge clk);
    $display("%s: message taken in cycle %0d, %0d write beats taken, on the link: %0b", what,
             msg_accept_cycle, rm.wr_accepted / 64, rv_find_msg(m, mark) >= 0);
    if (rv_find_msg(m, mark) >= 0) tb_fail($sformatf("%s: the message passed the stalled writes", what));

    rm.loose = 1;
    fn_in_reset = 1;
    if (!link) begin
      c = rm.cfg_now;
      c.flr = 1;
      cfg_change(c, "flr", lat);
      drop_function_state();
      repeat (50) @(posedge clk);
      c.flr = 0;
      cfg_change(c, "flr", lat);
      bogus_fc = tx_limit;
      bogus_fc.ph = tx_limit.ph + 8'd60;
      bogus_fc.pd = tx_limit.pd + 12'd1000;
      tx_limit = bogus_fc;
      bogus_fc_pending = 1;
      #1 release fc_limit_valid;
    end else begin
      #1 release fc_limit_valid;
      link_down();
      drop_function_state();
      repeat (20) @(posedge clk);
      link_up(partner_credits(1));
    end
    repeat (2000) @(posedge clk);
    rm.loose = 0;
    fn_in_reset = 0;
    if (rv_find_msg(m, mark) >= 0)
      tb_fail($sformatf("the message waiting at the %s was sent after it", what));
    rm.n_misc++;

    // Later writes and messages flow
    dma_write(WrRegionHigh + 64'h70_0000 + 7, 900, 0, 0);
    app_msg(MsgVendor0, 3'b000, 0);
    nr_drain(40_000);
  endtask

  task automatic test_nr12_flr_msg_wait();
    mem_check_en = 0;
    nr12_phase(0);
    nr12_phase(1);
    min_checks = 10;
  endtask

  // ====================================================================
  // DISPATCH

  task automatic run_review2_test(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "nr1_line_burst": test_nr1_line_burst();
      "nr2_initfc_first_cycle": test_nr2_initfc_first_cycle();
      "nr3_ca_reuse": test_nr3_ca_reuse();
      "nr4_bme_low_64k": test_nr4_bme_low_64k();
      "nr5_attr_change": test_nr5_attr_change();
      "nr6_bme_toggle_queued": test_nr6_bme_toggle_queued();
      "nr7_abort_then_read": test_nr7_abort_then_read();
      "nr9_link_down_held_pair": test_nr9_link_down_held_pair();
      "nr12_flr_msg_wait": test_nr12_flr_msg_wait();
      default: handled = 1'b0;
    endcase
  endtask
