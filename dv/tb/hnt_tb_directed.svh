  // Directed tests of the design-review cases, dispatched by name.

  // ====================================================================
  // DIRECTED TEST MONITORS

  typedef struct {
    longint      cycle;
    logic [31:0] hdr[4];
  } tx_start_t;

  tx_start_t        tx_starts[$];  // every TLP start on the link, header DWs of its lane
  logic [31:0]      tx_open_dw0;
  bit               tx_open;
  bit               wait_counted;
  int unsigned      max_write_dw = 128;
  int unsigned      ur_meets;  // max-size write end and UR completion start in one beat
  int unsigned      ur_wait_meets;  // the same beat held by tx_wait
  int unsigned      rx_packed;  // receive beats with an end in lane 0 and a start in lane 1
  int unsigned      rx_null_packed;  // the same with the lane 0 TLP nullified
  hnt_dma_wr_done_t done_log[$];

  logic             p_ready_gate;
  logic             rd_ready_gate;
  bit               change_acked;

  function automatic bit max_write_dw0(logic [31:0] dw0);
    return dw0[7:5] inside {Fmt3DwData, Fmt4DwData} && dw0[4:0] == TypeMem &&
        {dw0[17:16], dw0[31:24]} == max_write_dw;
  endfunction

  function automatic bit ur_cpl_dw(logic [31:0] dw0, logic [31:0] dw1);
    return dw0[7:5] == Fmt3DwNoData && dw0[4:0] == TypeCpl && dw1[23:21] == CplUr;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_open = 0;
      wait_counted = 0;
    end else if (tx_valid) begin
      bit meet;
      meet = tx_eop[0] && tx_sop[1] && !tx_sop[0] && tx_open && max_write_dw0(tx_open_dw0) &&
          ur_cpl_dw(tx_data[32*8+:32], tx_data[32*9+:32]);
      if (tx_wait && meet && !wait_counted) begin
        ur_wait_meets++;
        wait_counted = 1;
      end
      if (!tx_wait) begin
        if (meet) ur_meets++;
        wait_counted = 0;
        for (int lane = 0; lane < 2; lane++)
          if (tx_sop[lane]) begin
            tx_start_t s;
            s.cycle = cycle;
            for (int i = 0; i < 4; i++) s.hdr[i] = tx_data[32*(8*lane+i)+:32];
            tx_starts.push_back(s);
          end
        if (tx_sop[1] && !tx_eop[1]) begin
          tx_open = 1;
          tx_open_dw0 = tx_data[32*8+:32];
        end else if (tx_sop[0] && tx_eop == 2'b00) begin
          tx_open = 1;
          tx_open_dw0 = tx_data[31:0];
        end else if (tx_eop != 2'b00) begin
          tx_open = 0;
        end
      end
    end
  end

  always @(posedge clk)
    if (rst_n && rx_valid && rx_eop[0] && rx_sop[1]) begin
      rx_packed++;
      if (rx_discard[0]) rx_null_packed++;
    end

  always @(posedge clk) if (rst_n && dma_wr_done_valid) done_log.push_back(dma_wr_done);

  // ====================================================================
  // DIRECTED TEST HELPERS

  // Forces change just after the edge, so the drivers' bookkeeping of that edge stands
  task automatic hold_write_data();
    #1 force dma_wr_data_valid = 1'b0;
  endtask

  task automatic resume_write_data();
    #1 release dma_wr_data_valid;
  endtask

  task automatic wait_write_beats(int unsigned count);
    int unsigned seen;
    seen = 0;
    while (seen < count) begin
      @(posedge clk);
      if (dma_wr_data_valid && dma_wr_data_ready) seen++;
    end
  endtask

  function automatic void check_latency(int latency, string what);
    if (latency > 512) tb_fail($sformatf("%s acknowledged after %0d cycles", what, latency));
  endfunction

  function automatic tb_tlp logged(int unsigned k);
    tb_tlp t = new();
    if (!t.decode(tx_log[k])) return null;
    return t;
  endfunction

  function automatic tb_tlp start_header(tx_start_t s);
    tb_tlp t = new();
    dw_q_t q;
    for (int i = 0; i < 4; i++) q.push_back(s.hdr[i]);
    void'(t.decode(q));
    return t;
  endfunction

  // Index of the first logged read TLP at an address, from an index on
  function automatic int find_read(int unsigned from, longint unsigned byte_addr);
    for (int k = from; k < tx_log.size(); k++) begin
      tb_tlp t = logged(k);
      if (t != null && t.kind() == KindMemRd && t.byte_addr() == byte_addr) return k;
    end
    return -1;
  endfunction

  // Completions of one host read in the log: Lower Address, MPS, RCB and total
  function automatic void check_cpl_shape(int unsigned from, int unsigned to, int tag,
                                          longint unsigned start, int unsigned nbytes,
                                          int unsigned mps, int unsigned rcb, string what);
    int unsigned seen;
    seen = 0;
    for (int k = from; k < to; k++) begin
      tb_tlp t = logged(k);
      longint unsigned first;
      int unsigned got;
      if (t == null || t.kind() != KindCplD || t.tag != tag || t.requester_id != HostRid) continue;
      first = start + nbytes - t.bc_bytes();
      got = 4 * t.len_dw() - first[1:0];
      if (got > t.bc_bytes()) got = t.bc_bytes();
      if (t.lower_addr != first[6:0])
        tb_fail($sformatf("%s: completion Lower Address %h for byte %h", what, t.lower_addr, first));
      if (4 * t.len_dw() > mps)
        tb_fail($sformatf("%s: completion of %0d DWs over MPS %0d", what, t.len_dw(), mps));
      if (got != t.bc_bytes() && (first + got) % rcb != 0)
        tb_fail($sformatf("%s: completion ends at %h, not at RCB %0d", what, first + got, rcb));
      seen += got;
    end
    if (seen != nbytes)
      tb_fail($sformatf("%s: completions carried %0d of %0d bytes", what, seen, nbytes));
    rm.n_misc++;
  endfunction

  // Target bytes against the host's view, over a range
  function automatic void check_target_bytes(longint unsigned from, longint unsigned to);
    int unsigned bad;
    bad = 0;
    for (longint unsigned a = from; a < to; a++)
      if (bar_ref.exists(a) && tgt_byte(a) !== bar_ref[a]) bad++;
    if (bad != 0)
      tb_fail($sformatf("%0d target bytes in %h..%h differ from the host writes", bad, from, to));
    rm.n_misc++;
  endfunction

  // Host memory against one DMA write
  function automatic void check_host_bytes(dma_wr_job j);
    int unsigned bad;
    bad = 0;
    for (int i = 0; i < j.req.len; i++)
      if (!host_mem.exists(j.req.addr + i) || host_mem[j.req.addr+i] !== j.beats[i/64][8*(i%64)+:8])
        bad++;
    if (bad != 0) tb_fail($sformatf("write id %0d: %0d bytes differ in host memory", j.req.id, bad));
    rm.n_misc++;
  endfunction

  function automatic int done_index(int unsigned id);
    foreach (done_log[i]) if (done_log[i].id == id) return i;
    return -1;
  endfunction

  // Copy of the last queued host TLP, nullified, with its payload inverted, placed before it
  function automatic void null_copy_before_last(int unsigned hdr_dw);
    rx_item good;
    rx_item bad;
    good = rx_q[rx_q.size()-1];
    bad = new();
    bad.dws = good.dws;
    for (int i = hdr_dw; i < bad.dws.size(); i++) bad.dws[i] = ~bad.dws[i];
    bad.discard = 1;
    bad.fc = good.fc;
    bad.hdr_credits = good.hdr_credits;
    bad.data_credits = good.data_credits;
    bad.latency_tag = -1;
    rx_q.insert(rx_q.size() - 1, bad);
  endfunction

  // Host completion sent again as it was
  function automatic rx_item rx_cpl_copy(dw_q_t dws);
    tb_tlp t = new();
    void'(t.decode(dws));
    t.data.delete();
    for (int i = 3; i < dws.size(); i++) t.data.push_back(dws[i]);
    return rx_make(t, 0);
  endfunction

  // Every completion of the oldest outstanding read, queued back to back in zero time
  function automatic void answer_oldest(bit null_first);
    host_read h;
    h = host_reads[0];
    while (host_reads.size() != 0 && host_reads[0] == h) begin
      host_complete_one(0);
      if (null_first) null_copy_before_last(3);
      null_first = 0;
    end
  endfunction

  task automatic wait_host_reads(int unsigned count, string what);
    longint start;
    start = cycle;
    while (host_reads.size() < count && cycle - start < 5000) @(posedge clk);
    if (host_reads.size() < count)
      tb_fail($sformatf("%s: %0d of %0d read TLPs reached the host", what, host_reads.size(), count));
  endtask

  task automatic wait_rx_idle();
    while (rx_q.size() != 0 || rx_cur != null) @(posedge clk);
  endtask

  task automatic relink(hnt_fc_cnt_t partner);
    link_down();
    drop_function_state();
    repeat (20) @(posedge clk);
    link_up(partner);
    repeat (20) @(posedge clk);
  endtask

  // Request a change, then replace it with the same struct and FLR before the acknowledge
  task automatic cfg_change_then_flr(hnt_cfg_t first, output int latency, output bit replaced);
    hnt_cfg_t with_flr;
    longint start;
    while (cfg_busy) @(posedge clk);
    cfg_busy = 1;
    @(posedge clk);
    cfg <= first;
    cfg_req <= 1;
    rm.cfg_request(first);
    start = cycle;
    replaced = 0;
    @(posedge clk);
    if (cfg_ack) begin
      rm.cfg_acked(first, cycle);
    end else begin
      with_flr = first;
      with_flr.flr = 1;
      cfg <= with_flr;
      rm.cfg_request(with_flr);
      @(posedge clk);
      // An acknowledge in the replacement's own cycle answers the first struct only
      if (cfg_ack) begin
        rm.cfg_acked(first, cycle);
      end else begin
        replaced = 1;
        while (!cfg_ack && cycle - start < 20_000) @(posedge clk);
        if (!cfg_ack) tb_fail("no cfg_ack for a change replaced by FLR");
        else rm.cfg_acked(with_flr, cycle);
      end
    end
    latency = int'(cycle - start);
    cfg_req <= 0;
    cfg_busy = 0;
  endtask

  // ====================================================================
  // DR-1: COMPLETIONS OF ONE TAG BACK TO BACK

  task automatic test_dr1_rcb_split();
    int unsigned packed_before;
    longint unsigned reads[2] = '{RdRegionHigh + 64'h1_0000, RdRegionLow + 64'h2_003C};
    int unsigned lens[2] = '{256, 8};
    cpl_fixed = 1;
    cpl_split_rcb = 64;
    host_cpl_pause = 1;

    // Plain, then with a nullified first completion resent in the same beat
    for (int pass = 0; pass < 2; pass++)
      for (int r = 0; r < 2; r++) begin
        dma_read(reads[r] + 64'h1000 * pass, lens[r], r, 0, 0);
        wait_host_reads(1, "rcb split");
        packed_before = pass ? rx_null_packed : rx_packed;
        answer_oldest(pass);
        wait_rx_idle();
        drain(10_000);
        if ((pass ? rx_null_packed : rx_packed) - packed_before < ((pass || r == 1) ? 1 : 2))
          tb_fail($sformatf("read of %0d bytes: completions were not packed as intended", lens[r]));
        if (rm.err_seen[ErrUnexpCpl] != 0)
          tb_fail($sformatf("read of %0d bytes at %h: %0d Unexpected Completion events", lens[r],
                            reads[r], rm.err_seen[ErrUnexpCpl]));
      end
    $display("%0d beats packed an end and a start, %0d of them behind a nullified end", rx_packed,
             rx_null_packed);
    host_cpl_pause = 0;
    min_checks = 16;
  endtask

  // ====================================================================
  // DR-2: FULL RINGS

  task automatic test_dr2_log_full();
    dw_q_t dup;
    int unsigned small_id;
    int unsigned sent;
    int unsigned delivered;
    bit small_done;
    bit used[256];
    longint start;
    tb_tlp t;

    rd_ready_gate = 0;
    #1 force dma_rd_ready = rd_ready_gate;
    host_cpl_pause = 1;

    // One small read, answered first
    small_id = dma_id;
    dma_read(RdRegionHigh + 64'h20_0000, 64, 0, 0, 0);
    wait_host_reads(1, "small read");
    host_complete_one(0);
    dup = rx_q[rx_q.size()-1].dws;

    // Reads up to the log limit: 1 + 448 + 63 = 512 lines, which also carry 16 + 7,168 + 992 =
    // 8,176 DWs. The last read starts 32 bytes into a line so that both counts are full.
    for (int k = 0; k < 7; k++)
      dma_read(RdRegionHigh + 64'h21_0000 + 64'h1000 * k, 4096, 1 + k % 3, 0, 0);
    dma_read(RdRegionHigh + 64'h28_0020, 3968, 3, 0, 0);
    host_cpl_pause = 0;
    start = cycle;
    while (rm.n_rd_tlps < 65 && cycle - start < 5000) @(posedge clk);
    while ((host_reads.size() != 0 || rx_q.size() != 0 || rx_cur != null) && cycle - start < 20_000)
      @(posedge clk);
    repeat (200) @(posedge clk);
    $display("%0d of 65 read TLPs sent with the log reserved to its limit", rm.n_rd_tlps);
    if (rm.n_rd_tlps != 65) tb_fail("the completion log was not reserved to its limit");

    // Duplicate of the small read's completion into the full log
    rx_q.push_back(rx_cpl_copy(dup));
    rm.err_expected[ErrUnexpCpl]++;
    repeat (300) @(posedge clk);

    // A 16-byte read must wait for space
    sent = rm.n_rd_tlps;
    dma_read(RdRegionLow + 64'h30_0010, 16, 0, 0, 0);
    start = cycle;
    while (rm.n_rd_tlps == sent && cycle - start < 500) @(posedge clk);
    if (rm.n_rd_tlps != sent)
      tb_fail($sformatf("16-byte read sent %0d cycles after its request, log full and nothing delivered",
                        cycle - start));
    repeat (100) @(posedge clk);

    // Beats one at a time until the small read has been delivered
    delivered = 0;
    small_done = 0;
    start = cycle;
    while (!small_done && cycle - start < 5000) begin
      @(posedge clk);
      #1;
      if (dma_rd_valid) begin
        hnt_dma_rd_data_t b;
        b = dma_rd;
        rd_ready_gate = 1;
        @(posedge clk);
        #1 rd_ready_gate = 0;
        delivered++;
        if (b.stream == 0 && b.id == small_id) small_done = 1;
      end
    end
    $display("%0d beats delivered up to the small read", delivered);
    if (!small_done) tb_fail("the small read was never delivered");

    // The new read is appended to the full log
    start = cycle;
    while (rm.n_rd_tlps == sent && cycle - start < 5000) @(posedge clk);
    if (rm.n_rd_tlps == sent) tb_fail("16-byte read not sent after space was freed");

    // A second 16-byte read, in case the first one took space beyond the limit
    dma_read(RdRegionLow + 64'h30_0050, 16, 0, 0, 0);
    repeat (300) @(posedge clk);
    $display("%0d read TLPs sent before the log is drained", rm.n_rd_tlps);
    while ((host_reads.size() != 0 || rx_q.size() != 0 || rx_cur != null) && cycle - start < 10_000)
      @(posedge clk);
    repeat (200) @(posedge clk);

    // The small read's completion again, and a completion for a tag never used here
    rx_q.push_back(rx_cpl_copy(dup));
    rm.err_expected[ErrUnexpCpl]++;
    repeat (300) @(posedge clk);
    foreach (tx_log[k]) begin
      t = logged(k);
      if (t != null && t.kind() == KindMemRd) used[t.tag] = 1;
    end
    t = new();
    t.fmt = Fmt3DwData;
    t.typ = TypeCpl;
    t.completer_id = HostRid;
    t.requester_id = BlockRid;
    t.tag = 0;
    for (int k = 255; k >= 0; k--) if (!used[k]) t.tag = 8'(k);
    if (used[t.tag]) tb_fail("no unused read tag left for the stray completion");
    t.byte_count = 16;
    t.lower_addr = 7'h10;
    t.length = 4;
    repeat (4) t.data.push_back($urandom);
    rx_send(t);
    rm.err_expected[ErrUnexpCpl]++;
    repeat (300) @(posedge clk);

    #1 release dma_rd_ready;
    drain(40_000);
    min_checks = 500;
  endtask

  task automatic test_dr2_posted_ring();
    longint start;
    longint unsigned base;
    longint unsigned filler;
    base = Bar0Base + 64'h1_0000;
    p_ready_gate = 0;
    #1 force tgt_p_ready = p_ready_gate;

    // 4 + 30 * 16 + 28 DWs fill the 128 data credits and the 32 header credits
    host_bar_write(base, 16);
    for (int k = 0; k < 30; k++) host_bar_write(base + 16 + 64 * k, 64);
    host_bar_write(base + 16 + 64 * 30, 112);
    start = cycle;
    while ((rx_q.size() != 0 || rx_cur != null) && cycle - start < 5000) @(posedge clk);
    repeat (100) @(posedge clk);
    if (rx_q.size() != 0 || rx_cur != null) tb_fail("the 32 writes did not fit the posted credits");

    // Credits freed as requests move on inside the block are used up as well
    filler = base + 64'h900;
    for (int round = 0; round < 8; round++) begin
      int unsigned free_hdr;
      int unsigned free_data;
      free_hdr = (rx_alloc.ph - rx_used.ph) & 8'hff;
      free_data = (rx_alloc.pd - rx_used.pd) & 12'hfff;
      if (free_hdr == 0 || free_data == 0) break;
      if (free_data > 16) free_data = 16;
      host_bar_write(filler, 16 * free_data);
      filler += 64'h40;
      wait_rx_idle();
      repeat (100) @(posedge clk);
    end
    $display("ring filled with %0d header and %0d data credits left", (rx_alloc.ph - rx_used.ph) & 8'hff,
             (rx_alloc.pd - rx_used.pd) & 12'hfff);
    if (((rx_alloc.pd - rx_used.pd) & 12'hfff) != 0 && ((rx_alloc.ph - rx_used.ph) & 8'hff) != 0)
      tb_fail("posted credits left after the fill");

    // The 4-DW write leaves alone
    while (!tgt_p_valid) @(posedge clk);
    #1 p_ready_gate = 1;
    @(posedge clk);
    if (!(tgt_p_valid && tgt_p_req.last && tgt_p_req.len_dw == 4))
      tb_fail("the first posted target request is not the 4-DW write");
    #1 p_ready_gate = 0;

    // A 16-byte write into the one free credit
    host_bar_write(base + 64'h800, 16);
    start = cycle;
    while ((rx_q.size() != 0 || rx_cur != null) && cycle - start < 3000) @(posedge clk);
    if (rx_q.size() != 0 || rx_cur != null) tb_fail("credits of the write that left were not returned");
    repeat (200) @(posedge clk);
    #1 release tgt_p_ready;
    drain(20_000);
    check_target_bytes(base, filler);
    min_checks = 35;
  endtask

  // ====================================================================
  // DR-3: CREDITS OF DROPPED POSTED TLPS

  task automatic test_dr3_ur_credits();
    for (int k = 0; k < 36; k++) begin
      host_bar_write(BarMiss + 64 * k, 64);
      host_msg(MsgUnlock, 3'b011, 0, 0, 0, 0);
      host_msg(8'h20, 3'b100, 0, 0, 0, 0);
      if (k % 9 == 0) begin
        host_msg(8'h55, 3'b100, 0, 0, 0, 0);
        rm.err_expected[ErrUnsupReq]++;
      end
    end
    host_bar_write(Bar0Base + 64'h2_0000, 64);
    drain(20_000);
    if (((rx_alloc.ph - rx_used.ph) & 8'hff) != rx_init.ph ||
        ((rx_alloc.pd - rx_used.pd) & 12'hfff) != rx_init.pd)
      tb_fail($sformatf("posted credits not all returned: %0d header, %0d data free",
                        (rx_alloc.ph - rx_used.ph) & 8'hff, (rx_alloc.pd - rx_used.pd) & 12'hfff));
    rm.n_misc++;
    $display("%0d posted TLPs sent against %0d header credits", rx_tlps, rx_init.ph);
    min_checks = 3;
  endtask

  // ====================================================================
  // DR-5: 4 KB BAR READS UNDER SLOW COMPLETION CREDITS

  task automatic test_dr5_big_bar_read();
    hnt_fc_cnt_t partner;
    hnt_cfg_t c;
    int lat;
    int tag_big;
    int tag_cfg;
    longint start;
    size_e sizes[2] = '{Size128, Size512};
    partner = '0;
    partner.ph = 32;
    partner.pd = 256;
    partner.nph = 16;
    partner.npd = 32;
    partner.cplh = 4;
    partner.cpld = 40;
    credit_late_max = 60;
    relink(partner);
    foreach (sizes[i]) begin
      c = rm.cfg_now;
      c.mps = sizes[i];
      cfg_change(c, "mps", lat);
      tag_big = host_bar_read(Bar0Base + 64'h4_0000 + 64'h1000 * i, 4096, 0);
      tag_cfg = host_cfg(0, 10'h024, 0);
      start = cycle;
      while (host_reqs[tag_cfg].busy && cycle - start < 60_000) @(posedge clk);
      if (host_reqs[tag_cfg].busy)
        tb_fail($sformatf("configuration read behind a 4 KB BAR read at MPS %0d not completed",
                          size_of(sizes[i], 512)));
      else if (host_reqs[tag_big].busy)
        tb_fail("configuration read completed before the 4 KB read ahead of it");
      drain(60_000);
    end
    min_checks = 44;
  endtask

  // ====================================================================
  // DR-6: TARGET STALL INSIDE A WRITE

  task automatic test_dr6_target_stall();
    hnt_cfg_t c;
    int lat;
    int unsigned beat;
    int unsigned stalls;
    int unsigned refills;
    longint unsigned base;
    c = rm.cfg_now;
    c.mps = Size512;
    cfg_change(c, "mps", lat);
    base = Bar0Base + 64'h3_0000;
    p_ready_gate = 1;
    #1 force tgt_p_ready = p_ready_gate;
    for (int k = 0; k < 24; k++)
      if (k % 2 == 0) host_bar_write(base + 64'h200 * k, 512);
      else host_bar_write(base + 64'h200 * k + 3, 500);

    // Two beats of each write, then a stall while the host sends on
    beat = 0;
    stalls = 0;
    refills = 0;
    while (rm.tgt_p_exp.size() != 0) begin
      @(posedge clk);
      if (tgt_p_valid && tgt_p_ready) begin
        beat = tgt_p_req.last ? 0 : beat + 1;
        if (beat == 2) begin
          int unsigned sent;
          sent = rx_tlps;
          #1 p_ready_gate = 0;
          repeat ($urandom_range(300, 150)) @(posedge clk);
          #1 p_ready_gate = 1;
          stalls++;
          refills += rx_tlps - sent;
        end
      end
    end
    $display("%0d stalls inside a write, %0d host writes sent during them", stalls, refills);
    if (stalls < 10 || refills == 0) tb_fail("the target stalls did not overlap host refills");
    #1 release tgt_p_ready;
    drain(20_000);
    check_target_bytes(base, base + 64'h200 * 24);
    min_checks = 26;
  endtask

  // ====================================================================
  // DR-7 AND R-2: READS BEHIND WRITE DATA

  task automatic test_dr7_read_after_write();
    dma_wr_job held;
    int read_at;
    int mark;
    longint start;
    longint unsigned w1;
    longint unsigned w3;
    longint unsigned r1;
    longint unsigned r2;
    w1 = WrRegionLow + 64'h10_0000;
    w3 = WrRegionLow + 64'h13_0000;
    r1 = RdRegionLow + 64'h12_0000;
    r2 = RdRegionLow + 64'h12_1000;

    // A write with its data, a write without, and a read while the link waits
    #1 force tx_wait = 1'b1;
    mark = tx_log.size();
    dma_write(w1, 768, 0, 0);
    dma_write(WrRegionLow + 64'h11_0000, 512, 0, 0);
    held = wr_data_q.pop_back();
    start = cycle;
    while ((rm.wr_accepted < 768 || wr_req_q.size() != 0) && cycle - start < 3000) @(posedge clk);
    dma_read(r1, 256, 0, 0, 0);
    while (rd_req_q.size() != 0 && cycle - start < 3000) @(posedge clk);
    if (rd_req_q.size() != 0) tb_fail("read request not accepted behind a write without data");
    #1 release tx_wait;
    start = cycle;
    while (find_read(mark, r1) < 0 && cycle - start < 3000) @(posedge clk);
    read_at = find_read(mark, r1);
    if (read_at < 0) tb_fail("read not sent while an earlier write lacked data");
    for (int k = read_at + 1; k < tx_log.size() && read_at >= 0; k++) begin
      tb_tlp t = logged(k);
      if (t != null && t.kind() == KindMemWr && t.addr >= w1 && t.addr < w1 + 768)
        tb_fail($sformatf("write TLP at %h, data accepted before the read, sent after it", t.addr));
    end
    wr_data_q.push_back(held);
    drain(20_000);

    // Six of sixteen beats: the first TLP goes ahead of the read, the rest may follow
    #1 force tx_wait = 1'b1;
    mark = tx_log.size();
    dma_write(w3, 1024, 0, 0);
    wait_write_beats(6);
    hold_write_data();
    repeat (20) @(posedge clk);
    dma_read(r2, 256, 1, 0, 0);
    start = cycle;
    while (rd_req_q.size() != 0 && cycle - start < 3000) @(posedge clk);
    #1 release tx_wait;
    start = cycle;
    while (find_read(mark, r2) < 0 && cycle - start < 3000) @(posedge clk);
    read_at = find_read(mark, r2);
    if (read_at < 0) begin
      tb_fail($sformatf("read %s not sent while a later TLP of the write lacked data",
                        rd_req_q.size() == 0 ? "accepted but" : "not accepted and"));
    end else begin
      bit first_before;
      first_before = 0;
      for (int k = mark; k < read_at; k++) begin
        tb_tlp t = logged(k);
        if (t != null && t.kind() == KindMemWr && t.byte_addr() == w3) first_before = 1;
      end
      if (!first_before) tb_fail("read passed the write TLP whose data was accepted before it");
    end
    resume_write_data();
    drain(20_000);
    min_checks = 20;
  endtask

  task automatic test_r2_partial_tlp();
    hnt_cfg_t c;
    int lat;
    int mark;
    int read_at;
    longint start;
    longint unsigned w;
    longint unsigned r;
    c = rm.cfg_now;
    c.mps = Size512;
    cfg_change(c, "mps", lat);
    w = WrRegionLow + 64'h14_0000;
    r = RdRegionLow + 64'h15_0000;
    mark = tx_log.size();
    dma_write(w, 512, 0, 0);
    wait_write_beats(1);
    hold_write_data();
    repeat (20) @(posedge clk);
    dma_read(r, 128, 0, 0, 0);
    start = cycle;
    while (find_read(mark, r) < 0 && cycle - start < 3000) @(posedge clk);
    read_at = find_read(mark, r);
    if (read_at < 0)
      tb_fail($sformatf("read %s held behind a write TLP with only its first beat accepted",
                        rd_req_q.size() == 0 ? "accepted and" : "not accepted and"));
    for (int k = mark; k < tx_log.size(); k++) begin
      tb_tlp t = logged(k);
      if (t != null && t.kind() == KindMemWr && t.byte_addr() == w && (read_at < 0 || k < read_at))
        tb_fail("write TLP sent before the read");
    end
    resume_write_data();
    drain(20_000);
    min_checks = 6;
  endtask

  // ====================================================================
  // DR-8: BUS MASTER ENABLE CLEAR AND FLR WITH TAGS OUTSTANDING

  task automatic test_dr8_bme_flr();
    hnt_cfg_t c;
    int lat;
    int unsigned sent;
    bit replaced;
    longint start;
    c = rm.cfg_now;
    c.cpl_timeout_dis = 1;
    cfg_change(c, "cpl_timeout", lat);

    for (int pass = 0; pass < 2; pass++) begin
      host_cpl_pause = 1;
      sent = rm.n_rd_tlps;
      for (int k = 0; k < 8; k++)
        dma_read(RdRegionHigh + 64'h30_0000 + 64'h10_0000 * pass + 64'h1000 * k, 512, k % 4, 0, 0);
      start = cycle;
      while (rm.n_rd_tlps < sent + 8 && cycle - start < 5000) @(posedge clk);
      repeat (50) @(posedge clk);
      if (!tx_pending) tb_fail("tx_pending low with read tags outstanding");
      rm.abort_ok = 1;
      c.bme = 0;
      if (pass == 0) begin
        // Clear, then FLR as a change of its own
        cfg_change(c, "bme", lat);
        check_latency(lat, "BME clear with tags outstanding");
        if (!tx_pending) tb_fail("tx_pending low after BME clear with tags outstanding");
        rm.loose = 1;
        fn_in_reset = 1;
        c.flr = 1;
        cfg_change(c, "flr", lat);
        check_latency(lat, "FLR after BME clear");
      end else begin
        // FLR replaces the pending clear
        rm.loose = 1;
        fn_in_reset = 1;
        cfg_change_then_flr(c, lat, replaced);
        $display("BME clear %s by FLR, acknowledged after %0d cycles",
                 replaced ? "replaced" : "acknowledged before replacement", lat);
        check_latency(lat, "BME clear replaced by FLR");
        if (!replaced) begin
          c.flr = 1;
          cfg_change(c, "flr", lat);
          check_latency(lat, "FLR after BME clear");
        end
      end
      drop_function_state();
      host_cpl_pause = 0;
      repeat (300) @(posedge clk);
      c.flr = 0;
      c.bme = 1;
      cfg_change(c, "flr", lat);
      rm.loose = 0;
      fn_in_reset = 0;
      rm.abort_ok = 0;
    end
    for (int k = 0; k < 8; k++) dma_read(RdRegionLow + 64'h40_0000 + 64'h200 * k, 256, k % 4, 0, 0);
    drain(20_000);
    min_checks = 40;
  endtask

  // ====================================================================
  // DR-11: RCB AND MPS CHANGES

  task automatic test_dr11_rcb_change();
    hnt_cfg_t c;
    int lat;
    int tag;
    int mark;
    longint start;
    longint unsigned a;

    // A slow target read outstanding across both changes
    tgt_lat_min = 3000;
    tgt_lat_max = 3000;
    a = Bar0Base + 64'h5_0040;
    tag = host_bar_read(a, 1024, 0);
    start = cycle;
    while (rm.tgt_np_exp.size() != 0 && cycle - start < 2000) @(posedge clk);
    tgt_lat_min = 1;
    tgt_lat_max = 1;
    c = rm.cfg_now;
    c.rcb_128 = 1;
    cfg_change(c, "rcb_128", lat);
    check_latency(lat, "RCB change with a target read outstanding");
    c.mps = Size128;
    cfg_change(c, "mps", lat);
    check_latency(lat, "MPS change with a target read outstanding");
    if (tgt_jobs.size() == 0) tb_fail("the target answered before both changes were acknowledged");
    mark = tx_log.size();
    drain(20_000);
    check_cpl_shape(mark, tx_log.size(), tag, a, 1024, 128, 128, "slow read after the changes");

    // Idle block: loosen, then tighten
    for (int pass = 0; pass < 2; pass++) begin
      c.rcb_128 = pass;
      c.mps = pass ? Size128 : Size512;
      cfg_change(c, "rcb_128", lat);
      check_latency(lat, "RCB change while idle");
      cfg_change(c, "mps", lat);
      check_latency(lat, "MPS change while idle");
      a = Bar0Base + 64'h5_1040 + 64'h1000 * pass;
      mark = tx_log.size();
      tag = host_bar_read(a, 1024, 0);
      drain(20_000);
      check_cpl_shape(mark, tx_log.size(), tag, a, 1024, pass ? 128 : 512, pass ? 128 : 64,
                      "read after idle changes");
    end
    min_checks = 20;
  endtask

  // ====================================================================
  // R-1: CONFIGURATION WRITE THAT STARTS FLR

  task automatic test_r1_flr_cfg_write();
    hnt_cfg_t c;
    int lat;
    int tag;
    longint start;
    longint ack_cycle;
    #1 force tx_wait = 1'b1;
    tag = host_cfg(1, 10'h01e, 32'h0000_8000);
    start = cycle;
    do @(posedge clk); while (!(tgt_rsp_valid && tgt_rsp_ready) && cycle - start < 3000);
    if (!(tgt_rsp_valid && tgt_rsp_ready)) tb_fail("configuration write never answered by the target");

    // FLR right after the answer, with the completion held in the transmit queue
    rm.loose = 1;
    fn_in_reset = 1;
    change_acked = 0;
    c = rm.cfg_now;
    c.flr = 1;
    fork
      begin
        int flr_lat;
        cfg_change(c, "flr", flr_lat);
        change_acked = 1;
      end
    join_none
    start = cycle;
    while (!change_acked && cycle - start < 400) @(posedge clk);
    #1 release tx_wait;
    while (!change_acked) @(posedge clk);
    ack_cycle = cycle;
    drop_function_state();
    start = cycle;
    while (host_reqs[tag].busy && cycle - start < 3000) @(posedge clk);
    if (host_reqs[tag].busy)
      tb_fail("host never received the completion of the write that set Initiate FLR");
    else $display("completion of the FLR write received %0d cycles after the FLR acknowledge",
                  cycle - ack_cycle);
    repeat (200) @(posedge clk);
    c.flr = 0;
    cfg_change(c, "flr", lat);
    rm.loose = 0;
    fn_in_reset = 0;
    void'(host_cfg(0, 10'h01e, 0));
    void'(host_bar_read(Bar0Base + 64'h100, 64, 0));
    dma_read(RdRegionLow + 64'h80_0000, 256, 0, 0, 0);
    drain(20_000);
    min_checks = 8;
  endtask

  // ====================================================================
  // R-3: LATE RESPONSE AFTER A RESET

  task automatic test_r3_stale_response();
    hnt_cfg_t c;
    int lat;
    int tag;
    longint start;
    for (int pass = 0; pass < 2; pass++) begin
      tgt_lat_min = 2500;
      tgt_lat_max = 2500;
      tag = host_bar_read(Bar0Base + 64'h6_0000 + 64'h2000 * pass, 64, 0);
      start = cycle;
      while (rm.tgt_np_exp.size() != 0 && cycle - start < 2000) @(posedge clk);
      tgt_lat_min = 1;
      tgt_lat_max = 4;
      rm.loose = 1;
      fn_in_reset = 1;
      if (pass == 0) begin
        c = rm.cfg_now;
        c.flr = 1;
        cfg_change(c, "flr", lat);
        drop_function_state();
        // The cancelled read gets no completion
        host_reqs[tag].busy = 0;
        host_req_busy--;
        repeat (100) @(posedge clk);
        c.flr = 0;
        cfg_change(c, "flr", lat);
      end else begin
        relink(partner_credits(1));
      end
      rm.loose = 0;
      fn_in_reset = 0;

      // A new read reaches the target before the late answer
      tag = host_bar_read(Bar0Base + 64'h6_1000 + 64'h2000 * pass, 32, 0);
      start = cycle;
      while (rm.tgt_np_exp.size() != 0 && cycle - start < 2000) @(posedge clk);
      if (tgt_jobs.size() != 2) tb_fail("the late answer came before the new read reached the target");
      drain(20_000);
    end
    min_checks = 6;
  endtask

  // ====================================================================
  // R-4: POSTED PROGRESS WITH NON-POSTED AND COMPLETIONS BLOCKED

  task automatic test_r4_posted_bypass();
    hnt_fc_cnt_t partner;
    longint start;
    int unsigned blocked;
    partner = '0;
    partner.cplh = 2;
    partner.cpld = 16;
    relink(partner);
    #1 force fc_limit_valid = 1'b0;

    for (int k = 0; k < 12; k++) void'(host_bar_read(Bar0Base + 64'h7_0000 + 64'h400 * k, 1024, 0));
    start = cycle;
    while (rm.tgt_np_exp.size() > 6 && cycle - start < 5000) @(posedge clk);
    #1 force tgt_np_ready = 1'b0;

    // A read waits at the target port and the completer holds the response channel
    blocked = 0;
    start = cycle;
    while (blocked < 100 && cycle - start < 5000) begin
      @(posedge clk);
      blocked = (tgt_np_valid && tgt_rsp_valid && !tgt_rsp_ready) ? blocked + 1 : 0;
    end
    if (blocked < 100) tb_fail("the completion queue never filled with a read held at the target");

    host_bar_write(Bar0Base + 64'h8_0000 + 4, 60);
    host_msg(MsgVendor0, 3'b100, {$urandom, $urandom}, 1, $urandom, 1);
    start = cycle;
    while ((rm.tgt_p_exp.size() != 0 || rm.msg_rx_exp.size() != 0) && cycle - start < 3000)
      @(posedge clk);
    if (rm.tgt_p_exp.size() != 0) tb_fail("host posted write held behind blocked reads and completions");
    if (rm.msg_rx_exp.size() != 0) tb_fail("host message held behind blocked reads and completions");
    if (!(tgt_np_valid && tgt_rsp_valid && !tgt_rsp_ready))
      tb_fail("reads and completions were no longer blocked when the posted write passed");

    #1 release tgt_np_ready;
    release fc_limit_valid;
    bogus_fc = tx_limit;
    bogus_fc_pending = 1;
    drain(60_000);
    min_checks = 20;
  endtask

  // ====================================================================
  // R-5: MPS LOWERED WITH COMPLETIONS IN FLIGHT

  task automatic test_r5_mps_lower_cpl();
    hnt_cfg_t c;
    int lat;
    c = rm.cfg_now;
    c.mps = Size512;
    c.mrrs = Size4096;
    cfg_change(c, "mps", lat);
    cpl_split_rcb = 512;
    host_cpl_pause = 1;
    for (int k = 0; k < 4; k++) dma_read(RdRegionHigh + 64'h50_0000 + 64'h1000 * k, 4096, k, 0, 0);
    wait_host_reads(4, "4 KB reads");

    // Every 512-byte completion queued, then MPS lowered while they arrive
    while (host_reads.size() != 0) host_complete_one(0);
    c.mps = Size128;
    cfg_change(c, "mps", lat);
    $display("MPS lowered with %0d of 32 completions still to arrive", rx_q.size() + (rx_cur != null));
    if (rx_q.size() == 0) tb_fail("every completion arrived before MPS was lowered");
    host_cpl_pause = 0;
    drain(20_000);
    if (rm.err_seen[ErrMalformed] != 0) tb_fail("completions legal when sent were taken as Malformed");
    min_checks = 260;
  endtask

  // ====================================================================
  // R-6: WRITE ABORTED BY BUS MASTER ENABLE CLEAR

  task automatic test_r6_bme_abort_write();
    hnt_cfg_t c;
    int lat;
    int unsigned first_id;
    int unsigned next_id;
    dma_wr_job first;
    dma_wr_job next;
    longint start;
    longint clear_cycle;
    int i;
    mem_check_en = 0;
    c = rm.cfg_now;

    // Data flowing on, then data held for 200 cycles after the 20th beat
    for (int pass = 0; pass < 2; pass++) begin
      rm.abort_ok = 1;
      first_id = dma_id;
      dma_write(WrRegionLow + 64'h60_0000 + 64'h2_0000 * pass, 4096, 0, 0);
      first = wr_hist[wr_hist.size()-1];
      wait_write_beats(20);
      if (pass == 1) hold_write_data();
      c.bme = 0;
      change_acked = 0;
      fork
        begin
          int clear_lat;
          cfg_change(c, "bme", clear_lat);
          check_latency(clear_lat, "BME clear inside a write");
          change_acked = 1;
        end
      join_none
      if (pass == 1) begin
        repeat (200) @(posedge clk);
        $display("write data held for 200 cycles: BME clear %s, done %s", change_acked ?
                 "acknowledged" : "not acknowledged", done_index(first_id) >= 0 ? "given" : "not given");
        resume_write_data();
      end
      while (!change_acked) @(posedge clk);
      clear_cycle = rm.ack_cycle;

      // The remaining beats are taken and dropped
      start = cycle;
      while (wr_data_q.size() != 0 && cycle - start < 3000) @(posedge clk);
      if (wr_data_q.size() != 0)
        tb_fail($sformatf("%0d of 64 beats of the aborted write accepted", first.next_beat));
      while (done_index(first_id) < 0 && cycle - start < 3000) @(posedge clk);
      i = done_index(first_id);
      if (i < 0) tb_fail("no done for the aborted write");
      else if (!done_log[i].aborted) tb_fail("done of the write cut by BME clear is not aborted");
      repeat (100) @(posedge clk);
      foreach (tx_starts[k]) begin
        tb_tlp t = start_header(tx_starts[k]);
        if (tx_starts[k].cycle > clear_cycle && t.kind() inside {KindMemWr, KindMemRd})
          tb_fail($sformatf("DMA TLP at %h sent after the BME clear acknowledge", t.addr));
      end

      c.bme = 1;
      cfg_change(c, "bme", lat);
      rm.abort_ok = 0;
      next_id = dma_id;
      dma_write(WrRegionLow + 64'h61_0000 + 64'h2_0000 * pass, 4096, 0, 0);
      next = wr_hist[wr_hist.size()-1];
      drain(20_000);
      i = done_index(next_id);
      if (i < 0 || done_log[i].aborted) tb_fail("the write after BME was set again did not complete");
      check_host_bytes(next);
    end
    min_checks = 50;
  endtask

  // ====================================================================
  // CORNER CASES

  task automatic test_corner_mps_change_4k();
    hnt_cfg_t c;
    int lat;
    int unsigned early;
    int unsigned after;
    longint ack_cycle;
    c = rm.cfg_now;
    c.mps = Size512;
    cfg_change(c, "mps", lat);
    tx_wait_pct = 60;
    dma_write(WrRegionLow + 64'h70_0000, 4096, 0, 0);

    // Data held after three 512-byte TLPs while MPS is lowered
    wait_write_beats(24);
    hold_write_data();
    c.mps = Size128;
    change_acked = 0;
    fork
      begin
        int mps_lat;
        cfg_change(c, "mps", mps_lat);
        change_acked = 1;
      end
    join_none
    repeat (300) @(posedge clk);
    $display("MPS change %s while the write's data was held", change_acked ? "acknowledged" :
             "not acknowledged");
    resume_write_data();
    while (!change_acked) @(posedge clk);
    ack_cycle = rm.ack_cycle;
    drain(20_000);
    tx_wait_pct = 0;
    early = 0;
    after = 0;
    foreach (tx_starts[k]) begin
      tb_tlp t = start_header(tx_starts[k]);
      if (t.kind() != KindMemWr || t.addr < WrRegionLow + 64'h70_0000 ||
          t.addr >= WrRegionLow + 64'h70_1000)
        continue;
      if (tx_starts[k].cycle <= ack_cycle) begin
        early++;
      end else begin
        after++;
        if (t.len_dw() != 32 || t.addr % 128 != 0)
          tb_fail($sformatf("write TLP at %h of %0d DWs after the MPS 128 acknowledge", t.addr,
                            t.len_dw()));
      end
    end
    $display("%0d write TLPs before the acknowledge, %0d after", early, after);
    if (early == 0 || after == 0) tb_fail("the MPS change did not land inside the write");
    min_checks = 10;
  endtask

  task automatic test_corner_flr_200_tags();
    hnt_cfg_t c;
    int lat;
    longint start;
    bit retired[256];
    int unsigned reused;
    int mark;
    cycle_limit = 1_000_000;
    c = rm.cfg_now;
    c.cpl_timeout_range = 4'ha;
    cfg_change(c, "cpl_timeout", lat);
    host_cpl_pause = 1;
    for (int k = 0; k < 200; k++) dma_read(RdRegionHigh + 64'h60_0000 + 128 * k, 64, k % 4, 0, 0);
    start = cycle;
    while (host_reads.size() < 200 && cycle - start < 20_000) @(posedge clk);
    if (host_reads.size() < 200) tb_fail("fewer than 200 reads outstanding before FLR");
    foreach (host_reads[i]) retired[host_reads[i].req.tag] = 1;

    rm.loose = 1;
    fn_in_reset = 1;
    c.flr = 1;
    cfg_change(c, "flr", lat);
    drop_function_state();

    // Late completions, half inside the reset and half after it
    foreach (host_reads[i]) host_reads[i].ready_cycle = cycle + ((i % 2) ? 600 : 20);
    host_cpl_pause = 0;
    repeat (300) @(posedge clk);
    c.flr = 0;
    cfg_change(c, "flr", lat);
    rm.loose = 0;
    fn_in_reset = 0;
    mark = tx_log.size();

    // New reads held long enough that free tags run out before the quarantine ends
    cpl_lat_min = 2500;
    cpl_lat_max = 2500;
    for (int k = 0; k < 500; k++) begin
      wait_dma_room(8);
      dma_read(RdRegionLow + 64'h90_0000 + 256 * k, 64, k % 4, 0, 0);
    end
    drain(400_000);
    reused = 0;
    for (int k = mark; k < tx_log.size(); k++) begin
      tb_tlp t = logged(k);
      if (t != null && t.kind() == KindMemRd && retired[t.tag]) reused++;
    end
    $display("%0d new reads used tags retired by the FLR", reused);
    if (reused == 0) tb_fail("no retired tag was reused, so no late completion met a reused tag");
    min_checks = 1000;
  endtask

  task automatic test_corner_ur_wait();
    hnt_cfg_t c;
    int lat;
    int unsigned n;
    longint start;
    longint last_ur;
    c = rm.cfg_now;
    c.mps = Size512;
    cfg_change(c, "mps", lat);
    max_write_dw = 128;
    tx_wait_pct = 40;
    n = 0;
    last_ur = 0;
    start = cycle;
    while (ur_wait_meets < 6 && cycle - start < 100_000) begin
      if (wr_req_q.size() < 3) begin
        dma_write(((n % 2) ? WrRegionHigh : WrRegionLow) + 64'h100_0000 + 512 * n, 512, 0, 0);
        n++;
      end
      if (rx_q.size() == 0 && rx_cur == null && cycle - last_ur >= 8 && host_req_busy < 8) begin
        void'(host_bar_read(BarMiss + 4 * (n % 64), 4, 0));
        last_ur = cycle;
      end
      @(posedge clk);
    end
    tx_wait_pct = 0;
    drain(20_000);
    $display("%0d beats joined a max-size write end and a UR completion, %0d of them held by tx_wait",
             ur_meets, ur_wait_meets);
    if (ur_wait_meets == 0) tb_fail("a max-size write end, a UR completion and tx_wait never met");
    min_checks = 50;
  endtask

  function automatic rx_item null_tlp(int unsigned kind, int unsigned salt);
    tb_tlp t;
    case (kind)
      0: begin
        t = make_mem(1, Bar0Base + 64'hb000 + 64 * salt, 20, HostRid, 8'h00);
        repeat (5) t.data.push_back($urandom);
      end
      1: begin
        t = make_mem(1, Bar1Base + 64'h2000 + 64 * salt, 64, HostRid, 8'h00);
        repeat (16) t.data.push_back($urandom);
      end
      2: t = make_mem(0, Bar0Base + 64'hb800 + 64 * salt, 32, HostRid, 8'(salt));
      default: begin
        t = new();
        t.fmt = Fmt4DwData;
        t.typ = {TypeMsgTop, 3'b100};
        t.length = 1;
        t.requester_id = HostRid;
        t.msg_code = MsgVendor0;
        t.msg_hdr = {$urandom, $urandom};
        t.data.push_back($urandom);
      end
    endcase
    return rx_make(t, 1);
  endfunction

  task automatic test_corner_discard_straddle();
    int unsigned pairs;
    int unsigned early;
    early = rx_null_packed;
    pairs = 0;
    for (int g = 0; g < 4; g++)
      for (int s = 0; s < 4; s++) begin
        int unsigned salt;
        salt = 4 * g + s;
        wait_rx_idle();
        if (s == 3) begin
          host_cpl_pause = 1;
          dma_read(RdRegionLow + 64'h70_0000 + 64 * salt, 64, salt % 4, 0, 0);
          wait_host_reads(1, "straddle read");
        end

        // Nullified TLP from DW 0 ending in lane 0, the second TLP from DW 8
        rx_q.push_back(null_tlp(g, salt));
        case (s)
          0: host_bar_write(Bar0Base + 64'hc000 + 256 * salt + 4, 160);
          1: void'(host_bar_read(Bar0Base + 64'hc000 + 256 * salt, 32, 0));
          2: host_msg(MsgVendor1, 3'b100, {$urandom, $urandom}, 1, $urandom, 1);
          default: host_complete_one(0);
        endcase
        host_cpl_pause = 0;
        pairs++;
        drain(10_000);
      end
    $display("%0d of %0d pairs shared a beat", rx_null_packed - early, pairs);
    if (rx_null_packed - early != pairs) tb_fail("a nullified end did not share its beat with a start");
    min_checks = 16;
  endtask

  task automatic test_corner_msix_order();
    int unsigned data_bytes[$];
    int unsigned cq_seen;
    int unsigned msix_seen;
    credit_late_max = 40;
    tx_wait_pct = 20;
    for (int i = 0; i < 30; i++) begin
      wait_dma_room(2);
      dma_write(WrRegionHigh + 64'h90_0000 + 64'h1000 * i + 8, 2048, chance(50), 0);
      data_bytes.push_back(0);
      dma_write(WrRegionLow + 64'h80_0000 + 16 * i, 16, 0, 0);
      if (i % 3 == 0) app_msg(MsgVendor0, 3'b000, 1);
      dma_write(64'h0000_0000_FEE0_0000 + 4 * (i % 16), 4, 0, 0);
      if (i % 2 == 0) void'(host_bar_read(Bar0Base + 64'hd000 + 64 * i, 64, 0));
    end
    drain(60_000);
    tx_wait_pct = 0;

    // Link order: data write, its CQ entry, then its MSI-X
    cq_seen = 0;
    msix_seen = 0;
    foreach (tx_log[k]) begin
      tb_tlp t = logged(k);
      if (t == null || t.kind() != KindMemWr) continue;
      if (t.addr >= WrRegionHigh + 64'h90_0000 && t.addr < WrRegionHigh + 64'h90_0000 + 64'h1000 * 30)
        data_bytes[(t.addr - WrRegionHigh - 64'h90_0000) / 64'h1000] += t.byte_len();
      else if (t.addr >= WrRegionLow + 64'h80_0000 && t.addr < WrRegionLow + 64'h80_0000 + 16 * 30) begin
        if (data_bytes[cq_seen] != 2048)
          tb_fail($sformatf("CQ write %0d sent with %0d of 2048 bytes of its data write", cq_seen,
                            data_bytes[cq_seen]));
        cq_seen++;
      end else if (t.addr >= 64'hFEE0_0000 && t.addr < 64'hFEE0_0040) begin
        if (cq_seen <= msix_seen)
          tb_fail($sformatf("MSI-X write %0d sent before its CQ write", msix_seen));
        msix_seen++;
      end
    end
    if (cq_seen != 30 || msix_seen != 30)
      tb_fail($sformatf("%0d CQ and %0d MSI-X writes on the link, expected 30 each", cq_seen,
                        msix_seen));
    rm.n_misc++;
    min_checks = 150;
  endtask

  // ====================================================================
  // DISPATCH

  task automatic run_directed_test(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "dr1_rcb_split": test_dr1_rcb_split();
      "dr2_log_full": test_dr2_log_full();
      "dr2_posted_ring": test_dr2_posted_ring();
      "dr3_ur_credits": test_dr3_ur_credits();
      "dr5_big_bar_read": test_dr5_big_bar_read();
      "dr6_target_stall": test_dr6_target_stall();
      "dr7_read_after_write": test_dr7_read_after_write();
      "r2_partial_tlp": test_r2_partial_tlp();
      "dr8_bme_flr": test_dr8_bme_flr();
      "dr11_rcb_change": test_dr11_rcb_change();
      "r1_flr_cfg_write": test_r1_flr_cfg_write();
      "r3_stale_response": test_r3_stale_response();
      "r4_posted_bypass": test_r4_posted_bypass();
      "r5_mps_lower_cpl": test_r5_mps_lower_cpl();
      "r6_bme_abort_write": test_r6_bme_abort_write();
      "corner_mps_change_4k": test_corner_mps_change_4k();
      "corner_flr_200_tags": test_corner_flr_200_tags();
      "corner_ur_wait": test_corner_ur_wait();
      "corner_discard_straddle": test_corner_discard_straddle();
      "corner_msix_order": test_corner_msix_order();
      default: run_error_test(name, handled);
    endcase
  endtask

  // ERROR AND MESSAGE TESTS
`include "hnt_tb_errors.svh"
