  // Error and message tests, dispatched by name.

  // ====================================================================
  // ERROR TEST STATE

  bit          err_bg_on;  // background traffic runs
  bit          err_bg_host;  // background includes host BAR traffic
  bit          err_bg_reads;  // background includes DMA reads

  typedef struct {
    longint          cycle;
    longint unsigned addr;
    int unsigned     len;
  } wr_take_t;

  wr_take_t    wr_takes[$];  // every write request taken, in order

  typedef struct {
    longint      cycle;
    logic [63:0] hdr;
  } msg_take_t;

  msg_take_t   msg_takes[$];  // every application message taken, in order

  always @(posedge clk)
    if (rst_n && msg_tx_valid && msg_tx_ready) begin
      msg_take_t m;
      m.cycle = cycle;
      m.hdr = msg_tx.hdr_dw23;
      msg_takes.push_back(m);
    end

  always @(posedge clk)
    if (rst_n && dma_wr_req_valid && dma_wr_req_ready) begin
      wr_take_t w;
      w.cycle = cycle;
      w.addr = dma_wr_req.addr;
      w.len = dma_wr_req.len;
      wr_takes.push_back(w);
    end

  // ====================================================================
  // ERROR TEST HELPERS

  // Header as logged, DW 0 in bits 31:0, DW 3 zero for a 3-DW header
  function automatic logic [127:0] dws_hdr(dw_q_t q);
    return {q[0][5] ? q[3] : 32'h0, q[2], q[1], q[0]};
  endfunction

  function automatic logic [127:0] last_rx_hdr();
    return dws_hdr(rx_q[rx_q.size()-1].dws);
  endfunction

  function automatic logic [127:0] tlp_hdr(tb_tlp t);
    return dws_hdr(t.encode());
  endfunction

  // Link cycle of a logged TLP, from the start monitor
  function automatic longint link_cycle(tb_tlp t);
    dw_q_t q;
    q = t.encode();
    foreach (tx_starts[i])
      if (tx_starts[i].hdr[0] == q[0] && tx_starts[i].hdr[1] == q[1] && tx_starts[i].hdr[2] == q[2])
        return tx_starts[i].cycle;
    return -1;
  endfunction

  // Background: DMA reads and writes, host BAR requests and messages
  task automatic err_bg_loop();
    while (err_bg_on) begin
      wait_dma_room(2);
      if (!err_bg_on) break;
      if (err_bg_host && chance(35)) begin
        host_bar_step();
      end else if (err_bg_reads && chance(50)) begin
        dma_read(RdRegionLow + $urandom_range(1 << 22, 0), $urandom_range(2048, 1),
                 $urandom_range(3, 0), chance(20), chance(20));
      end else begin
        dma_write(WrRegionLow + $urandom_range(1 << 22, 0), $urandom_range(2048, 1), 0, chance(20));
      end
      repeat ($urandom_range(20, 0)) @(posedge clk);
    end
  endtask

  task automatic err_bg_start();
    err_bg_on = 1;
    err_bg_host = 1;
    err_bg_reads = 1;
    fork
      err_bg_loop();
    join_none
  endtask

  // Host requests and DMA reads stop; DMA writes go on
  task automatic err_quiet_host(bit stop_reads);
    longint start;
    err_bg_host = 0;
    if (stop_reads) err_bg_reads = 0;
    start = cycle;
    while ((host_req_busy != 0 || rm.tgt_p_exp.size() != 0 || rm.tgt_np_exp.size() != 0 ||
            rm.msg_rx_exp.size() != 0 || (stop_reads && (host_reads.size() != 0 ||
                                                         rd_req_q.size() != 0 || !rd_streams_idle())))
           && cycle - start < 50_000)
      @(posedge clk);
    if (cycle - start >= 50_000) tb_fail("host traffic did not settle");
  endtask

  function automatic bit rd_streams_idle();
    foreach (rm.rd_stream[s]) if (rm.rd_stream[s].size() != 0) return 0;
    return 1;
  endfunction

  task automatic err_wait_event(err_e etype, int unsigned prior, string what, longint limit = 30_000);
    longint start;
    start = cycle;
    while (rm.err_seen[etype] == prior && cycle - start < limit) @(posedge clk);
    if (rm.err_seen[etype] == prior)
      tb_fail($sformatf("%s: no err_event bit %0d", what, etype));
    rm.n_misc++;
  endtask

  task automatic err_wait_event_quiet(err_e etype, int unsigned prior, longint limit);
    longint start;
    start = cycle;
    while (rm.err_seen[etype] == prior && cycle - start < limit) @(posedge clk);
  endtask

  // Advisory: 1 must be flagged, 0 must not, -1 either
  function automatic void err_check_advisory(err_e etype, int unsigned prior, int advisory,
                                             string what);
    int unsigned got;
    got = err_advisory_seen[etype] - prior;
    if (advisory == 1 && got == 0)
      tb_fail($sformatf("%s: err_advisory bit %0d low, the error is Advisory Non-Fatal", what, etype));
    if (advisory == 0 && got != 0)
      tb_fail($sformatf("%s: err_advisory bit %0d high, the error is not Advisory Non-Fatal", what,
                        etype));
  endfunction

  task automatic err_wait_log(int unsigned limit);
    repeat (limit) begin
      if (hdr_log_valid) break;
      @(posedge clk);
    end
  endtask

  function automatic void err_check_log(logic [127:0] want, err_e etype, string what);
    if (!hdr_log_valid) tb_fail($sformatf("%s: no header logged", what));
    else if (hdr_log !== want || hdr_log_type !== etype)
      tb_fail($sformatf("%s: header log %h type %0d, expected %h type %0d", what, hdr_log,
                        hdr_log_type, want, etype));
    rm.n_misc++;
  endfunction

  task automatic err_release();
    @(posedge clk);
    hdr_log_release <= 1;
    @(posedge clk);
    hdr_log_release <= 0;
    @(posedge clk);
  endtask

  // ====================================================================
  // RECEIVE ERROR CASES

  // Queues one instance of a case; returns the error type, the header to be logged
  // (has_hdr low when the error carries none) and the advisory expectation
  task automatic err_inject(string name, int unsigned salt, output err_e etype,
                            output logic [127:0] hdr, output bit has_hdr, output int advisory);
    tb_tlp t;
    int tag;
    longint unsigned a;

    // Cleared here because one simulator keeps the handle of the previous call
    t = null;
    has_hdr = 1;
    advisory = 0;
    a = Bar0Base + 64'h2_0000 + 64'h1000 * salt;
    case (name)
      "malformed_length": begin
        t = make_mem(1, a + 64'h40, 16, HostRid, 8'(salt));
        repeat (4) t.data.push_back($urandom);
        host_bad(t, 1, -1);
        rm.err_expected[ErrMalformed]++;
        etype = ErrMalformed;
      end
      "malformed_mps": begin
        t = make_mem(1, a, 512, HostRid, 8'(salt));
        repeat (128) t.data.push_back($urandom);
        host_bad(t, 0, -1);
        rm.err_expected[ErrMalformed]++;
        etype = ErrMalformed;
      end
      "malformed_4k": begin
        t = make_mem(0, a + 64'hff0, 32, HostRid, 8'(salt));
        host_bad(t, 0, -1);
        rm.err_expected[ErrMalformed]++;
        etype = ErrMalformed;
      end
      "malformed_be": begin
        // One DW with a nonzero Last DW BE
        t = make_mem(1, a + 64'h80, 4, HostRid, 8'(salt));
        t.last_be = 4'h3;
        t.data.push_back($urandom);
        host_bad(t, 0, -1);
        rm.err_expected[ErrMalformed]++;
        etype = ErrMalformed;
      end
      "malformed_type": begin
        t = new();
        t.fmt = Fmt3DwNoData;
        t.typ = 5'b00011;
        t.length = 1;
        t.first_be = 4'hf;
        t.requester_id = HostRid;
        t.tag = 8'(salt);
        t.addr = a;
        host_bad(t, 0, -1);

        // A reserved type has no credit class of its own; it is charged as one posted header
        rx_q[rx_q.size()-1].fc = FcPosted;
        rm.err_expected[ErrMalformed]++;
        etype = ErrMalformed;
      end
      "ur_bar_miss_posted": begin
        host_bar_write(BarMiss + 64 * salt, 8);
        etype = ErrUnsupReq;
      end
      "ur_bar_miss_np": begin
        tag = host_bar_read(BarMiss + 64 * salt + 4, 4, 0);
        etype = ErrUnsupReq;
        advisory = 1;
      end
      "ur_io", "ur_cfg1", "ur_locked", "ur_atomic": begin
        tag = host_alloc_tag();
        t = new();
        t.requester_id = HostRid;
        t.tag = 8'(tag);
        t.length = 1;
        t.first_be = 4'hf;
        case (name)
          "ur_io": begin
            t.fmt = Fmt3DwNoData;
            t.typ = TypeIo;
            t.addr = 64'h3f00 + 4 * salt;
          end
          "ur_cfg1": begin
            t.fmt = Fmt3DwNoData;
            t.typ = TypeCfg1;
            t.target_id = 16'h0200;
            t.cfg_reg = 10'(4 + salt);
          end
          "ur_locked": begin
            t.fmt = Fmt3DwNoData;
            t.typ = TypeMemLk;
            t.addr = a + 64'h100;
          end
          default: begin
            t.fmt = Fmt3DwData;
            t.typ = TypeFetchAdd;
            t.addr = a + 64'h200;
            t.data.push_back($urandom);
          end
        endcase
        host_bad(t, 0, CplUr);
        rm.err_expected[ErrUnsupReq]++;
        etype = ErrUnsupReq;
        advisory = 1;
      end
      "ur_message": begin
        host_msg(8'h55, 3'b100, {$urandom, $urandom}, 0, 0, 0);
        rm.err_expected[ErrUnsupReq]++;
        etype = ErrUnsupReq;
      end
      "poisoned_write": begin
        t = make_mem(1, a + 64'h300, 8, HostRid, 8'(salt));
        t.ep = 1;
        repeat (2) t.data.push_back($urandom);
        host_bad(t, 0, -1);
        rm.err_expected[ErrPoisoned]++;
        etype = ErrPoisoned;
        advisory = -1;
      end
      "poisoned_np": begin
        // Configuration write with poisoned data
        tag = host_alloc_tag();
        t = new();
        t.fmt = Fmt3DwData;
        t.typ = TypeCfg0;
        t.length = 1;
        t.first_be = 4'hf;
        t.requester_id = HostRid;
        t.tag = 8'(tag);
        t.target_id = BlockRid;
        t.cfg_reg = 10'(8 + salt);
        t.ep = 1;
        t.data.push_back($urandom);
        host_bad(t, 0, CplUr);
        rm.err_expected[ErrPoisoned]++;
        etype = ErrPoisoned;
        advisory = -1;
      end
      "unexpected_cpl": begin
        // A tag that no read has used since the reads were stopped
        t = new();
        t.fmt = Fmt3DwData;
        t.typ = TypeCpl;
        t.completer_id = HostRid;
        t.requester_id = rm.cfg_now.requester_id;
        t.tag = 8'(200 + salt);
        t.byte_count = 12'd4;
        t.length = 1;
        t.data.push_back($urandom);
        host_bad(t, 0, -1);
        rm.err_expected[ErrUnexpCpl]++;
        etype = ErrUnexpCpl;
        advisory = 1;
      end
      "completer_abort": begin
        tag = host_bar_read(Bar2Base + Bar2CaOffset + 16 * salt, 8, 0);
        etype = ErrCplAbort;
        advisory = 1;
      end
      "ur_target": begin
        tag = host_bar_read(Bar2Base + Bar2UrOffset + 16 * salt, 4, 0);
        etype = ErrUnsupReq;
        advisory = 1;
      end
      "cpl_timeout": begin
        host_ignore_next = 1;
        rm.err_expected[ErrCplTimeout]++;
        dma_read(RdRegionHigh + 64'h50_0000 + 64'h1000 * salt + 5, 100, 3, 0, 0);
        etype = ErrCplTimeout;
        has_hdr = 0;
      end
      "fc_protocol": begin
        bogus_fc = tx_limit;
        bogus_fc.ph = tx_limit.ph + 8'd200;
        bogus_fc_pending = 1;
        rm.err_expected[ErrFcProtocol]++;
        etype = ErrFcProtocol;
        has_hdr = 0;
      end
      default: tb_fail($sformatf("unknown error case %s", name));
    endcase
    if (has_hdr) hdr = (t != null) ? tlp_hdr(t) : last_rx_hdr();
  endtask

  // Three instances: the first is logged and held over the second, then released,
  // and the third is logged in turn
  task automatic err_case(string name);
    err_e etype;
    logic [127:0] hdr[3];
    bit has_hdr;
    int advisory;
    $display("cycle %0d: error case %s", cycle, name);
    if (hdr_log_valid) tb_fail($sformatf("%s: header log already valid", name));
    for (int k = 0; k < 3; k++) begin
      string what;
      what = $sformatf("%s, instance %0d", name, k);
      begin
        int unsigned prior[NumErrTypes];
        int unsigned adv_prior[NumErrTypes];
        prior = rm.err_seen;
        adv_prior = err_advisory_seen;
        err_inject(name, k, etype, hdr[k], has_hdr, advisory);
        err_wait_event(etype, prior[etype], what);
        repeat (20) @(posedge clk);
        err_check_advisory(etype, adv_prior[etype], advisory, what);
        for (int e = 0; e < NumErrTypes; e++)
          if (e != etype && rm.err_seen[e] != prior[e])
            tb_fail($sformatf("%s: err_event bit %0d pulsed as well", what, e));
      end
      if (!has_hdr) begin
        if (hdr_log_valid)
          tb_fail($sformatf("%s: header logged for an error without a header (%h type %0d)", what,
                            hdr_log, hdr_log_type));
        rm.n_misc++;
        return;
      end
      case (k)
        0: err_check_log(hdr[0], etype, what);
        1: begin
          err_check_log(hdr[0], etype, {what, ", first one held"});
          err_release();
          if (hdr_log_valid)
            tb_fail($sformatf("%s: header log still valid after release (%h)", what, hdr_log));
        end
        default: begin
          err_check_log(hdr[2], etype, {what, ", logged after release"});
          err_release();
        end
      endcase
    end
  endtask

  // Writes or reads past the advertised credit while the target holds every request
  task automatic err_overflow(bit posted);
    int unsigned prior;
    int unsigned adv_prior;
    int unsigned lost;
    int unsigned count;
    int unsigned credits;
    int unsigned freed;
    logic [7:0] alloc_start;
    logic [127:0] hdrs[$];
    string what;
    what = posted ? "overflow_posted" : "overflow_np";
    credits = posted ? RxPostedHdrCredits : RxNonPostedHdrCredits;
    count = credits + 8;
    $display("cycle %0d: error case %s", cycle, what);
    err_quiet_host(1);
    prior = rm.err_seen[ErrRxOverflow];
    adv_prior = err_advisory_seen[ErrRxOverflow];
    tgt_ready_pct = 0;
    repeat (3) @(posedge clk);
    alloc_start = posted ? fc_alloc.ph : fc_alloc.nph;
    if (((alloc_start - (posted ? rx_used.ph : rx_used.nph)) & 8'hff) != credits)
      tb_fail($sformatf("%s: %0d header credits free before the burst, %0d advertised", what,
                        (alloc_start - (posted ? rx_used.ph : rx_used.nph)) & 8'hff, credits));
    rx_overflow_ok = 1;
    fc_alloc_check = 0;
    for (int k = 0; k < count; k++) begin
      if (posted) host_bar_write(Bar0Base + 64'h6000 + 4 * k, 4);
      else void'(host_bar_read(Bar0Base + 64'h7000 + 4 * k, 4, 0));
      hdrs.push_back(last_rx_hdr());
    end
    while (rx_q.size() != 0 || rx_cur != null) @(posedge clk);
    repeat (50) @(posedge clk);

    // Credits freed while the burst arrived (requests moved on inside the block) count too
    freed = 8'((posted ? fc_alloc.ph : fc_alloc.nph) - alloc_start);
    rx_overflow_ok = 0;
    tgt_ready_pct = 100;
    repeat (400) @(posedge clk);

    // The dropped requests are the last ones sent
    lost = posted ? rm.tgt_p_exp.size() : rm.tgt_np_exp.size();
    $display("%s: %0d of %0d requests handed on, %0d dropped, %0d credits freed during the burst, %0d Receiver Overflow events",
             what, count - lost, count, lost, freed, rm.err_seen[ErrRxOverflow] - prior);
    if (lost != count - credits - freed)
      tb_fail($sformatf("%s: %0d requests dropped, %0d sent against %0d header credits and %0d freed during the burst",
                        what, lost, count, credits, freed));
    if (rm.err_seen[ErrRxOverflow] - prior < (lost + 1) / 2 ||
        rm.err_seen[ErrRxOverflow] - prior > lost || lost == 0)
      tb_fail($sformatf("%s: %0d Receiver Overflow events for %0d dropped requests", what,
                        rm.err_seen[ErrRxOverflow] - prior, lost));
    err_check_advisory(ErrRxOverflow, adv_prior, 0, what);
    if (hdr_log_valid && lost != 0 && lost <= count)
      err_check_log(hdrs[count-lost], ErrRxOverflow, {what, ", first dropped request"});
    $display("%s: header log %s", what, hdr_log_valid ? "valid" : "empty");
    if (hdr_log_valid) err_release();
    rm.err_expected[ErrRxOverflow] += rm.err_seen[ErrRxOverflow] - prior;
    if (posted) begin
      rm.posted_sent -= lost;
      rm.tgt_p_exp.delete();
      rx_used.ph -= lost;
      rx_used.pd -= lost;
    end else begin
      foreach (rm.tgt_np_exp[i]) begin
        host_reqs[rm.tgt_np_exp[i].host_tag].busy = 0;
        host_req_busy--;
      end
      rm.tgt_np_exp.delete();
      rx_used.nph -= lost;
    end
    fc_alloc_check = 1;
    err_bg_host = 1;
    err_bg_reads = 1;
    rm.n_misc++;
  endtask

  task automatic test_err_each_case();
    string cases[$] = '{"malformed_length", "malformed_mps", "malformed_4k", "malformed_be",
                        "malformed_type", "ur_bar_miss_posted", "ur_bar_miss_np", "ur_io",
                        "ur_cfg1", "ur_locked", "ur_atomic", "ur_message", "poisoned_write",
                        "poisoned_np", "completer_abort", "ur_target"};
    hnt_cfg_t c;
    int lat;
    c = rm.cfg_now;
    c.cpl_timeout_range = 4'ha;
    cfg_change(c, "cpl_timeout", lat);
    cycle_limit = cycle_limit < 400_000 ? 400_000 : cycle_limit;
    err_bg_start();
    repeat (500) @(posedge clk);
    foreach (cases[i]) begin
      err_case(cases[i]);
      repeat ($urandom_range(200, 20)) @(posedge clk);
    end

    // No read may hold the tags of the stray completions
    err_quiet_host(1);
    err_case("unexpected_cpl");
    err_bg_host = 1;
    err_bg_reads = 1;
    repeat (200) @(posedge clk);
    err_case("cpl_timeout");
    err_case("fc_protocol");
    err_overflow(1);
    repeat (200) @(posedge clk);
    err_overflow(0);
    repeat (500) @(posedge clk);
    err_bg_on = 0;
    drain(100_000);
    $display("err_event counts %p, of them advisory %p; error messages by code %p", rm.err_seen,
             err_advisory_seen, rm.err_msg_by_code);
    min_checks = 150;
  endtask

  // ====================================================================
  // ERROR MESSAGES

  // Message the PCIe rules give for one error, 0 for none
  function automatic bit [7:0] err_msg_expected(hnt_cfg_t c, err_e etype, bit advisory_case);
    bit fatal;
    bit ur_blocked;
    fatal = c.err_fatal[etype];
    // A UR with its reporting enable clear sends nothing, the advisory ERR_COR included
    ur_blocked = (etype == ErrUnsupReq) && !c.ur_report_en;
    if (c.err_mask[etype] || ur_blocked) return 8'h00;
    if (advisory_case && !fatal) return c.cor_err_en ? MsgErrCor : 8'h00;
    if (fatal) return (c.fatal_err_en || c.serr_en) ? MsgErrFatal : 8'h00;
    return (c.nonfatal_err_en || c.serr_en) ? MsgErrNonFatal : 8'h00;
  endfunction

  // Error messages in the transmit log from an index on; checks their fields
  function automatic int unsigned err_msgs_since(int unsigned from, hnt_cfg_t c,
                                                 ref bit [7:0] codes[$]);
    codes.delete();
    for (int k = from; k < tx_log.size(); k++) begin
      tb_tlp t = logged(k);
      if (t == null || !(t.kind() inside {KindMsg, KindMsgD})) continue;
      if (!(t.msg_code inside {MsgErrCor, MsgErrNonFatal, MsgErrFatal})) continue;
      codes.push_back(t.msg_code);
      if (t.fmt != Fmt4DwNoData || t.typ != {TypeMsgTop, 3'b000} || t.requester_id != c.requester_id ||
          t.tc != 0 || t.length != 0 || t.msg_hdr != 0)
        tb_fail($sformatf("error message fields: fmt %0d type %h tc %0d length %0d rid %h hdr %h, expected Msg to the Root Complex from %h",
                          t.fmt, t.typ, t.tc, t.length, t.requester_id, t.msg_hdr,
                          c.requester_id));
    end
    return codes.size();
  endfunction

  task automatic test_err_messages();
    string sources[4] = '{"malformed_mps", "ur_bar_miss_posted", "ur_bar_miss_np", "unexpected_cpl"};
    hnt_cfg_t c;
    int lat;
    int unsigned bad;
    int unsigned combos;
    int unsigned by_code[bit [7:0]];
    int unsigned wrong[4];
    int unsigned silent[4];
    bad = 0;
    combos = 0;
    cycle_limit = cycle_limit < 800_000 ? 800_000 : cycle_limit;
    for (int s = 0; s < 4; s++) begin
      for (int combo = 0; combo < 128; combo++) begin
        err_e etype;
        logic [127:0] hdr;
        bit has_hdr;
        int advisory;
        int unsigned mark;
        int unsigned prior;
        bit [7:0] want;
        bit [7:0] codes[$];
        c = rm.cfg_now;
        etype = (s == 0) ? ErrMalformed : (s == 3 ? ErrUnexpCpl : ErrUnsupReq);
        c.requester_id = 16'h0100 + 16'(combo);
        {c.err_fatal[etype], c.err_mask[etype], c.cor_err_en, c.nonfatal_err_en, c.fatal_err_en,
         c.ur_report_en, c.serr_en} = 7'(combo);
        cfg_change(c, "error enables", lat);
        repeat (5) @(posedge clk);
        mark = tx_log.size();
        prior = rm.err_seen[etype];
        err_inject(sources[s], combo % 16, etype, hdr, has_hdr, advisory);
        err_wait_event_quiet(etype, prior, 400);
        if (rm.err_seen[etype] == prior) begin
          silent[s]++;
          if (silent[s] <= 2)
            tb_fail($sformatf("%s with mask %0b: no err_event bit %0d", sources[s],
                              c.err_mask[etype], etype));
          else tb_errors++;
        end
        repeat (300) @(posedge clk);
        want = err_msg_expected(c, etype, advisory == 1);
        void'(err_msgs_since(mark, c, codes));
        combos++;
        if (!(codes.size() == (want != 0) && (want == 0 || codes[0] == want))) begin
          bad++;
          wrong[s]++;
          if (wrong[s] <= 4)
            tb_fail($sformatf("%s with fatal %0b mask %0b cor %0b nonfatal %0b fatal %0b ur %0b serr %0b: messages %p, expected %s",
                              sources[s], c.err_fatal[etype], c.err_mask[etype], c.cor_err_en,
                              c.nonfatal_err_en, c.fatal_err_en, c.ur_report_en, c.serr_en, codes,
                              want == 0 ? "none" : $sformatf("%h", want)));
          else tb_errors++;
        end
        if (want != 0) by_code[want]++;

        // Logged unless masked, advisory handling included
        if (c.err_mask[etype] && hdr_log_valid)
          tb_fail($sformatf("%s masked, header logged", sources[s]));
        if (!c.err_mask[etype]) err_check_log(hdr, etype, sources[s]);
        if (hdr_log_valid) err_release();
        rm.n_misc++;
      end
      drain(20_000);
    end
    foreach (sources[s])
      $display("%s: %0d of 128 combinations with the wrong messages, %0d without err_event",
               sources[s], wrong[s], silent[s]);
    $display("%0d combinations, %0d with the wrong messages; expected messages by code %p", combos,
             bad, by_code);
    min_checks = 512;
  endtask

  // ====================================================================
  // MESSAGES BOTH WAYS

  task automatic test_msg_both_ways();
    int unsigned discarded;
    int unsigned order_checked;
    int unsigned sent_msgs;
    int unsigned on_link;

    // Application messages between DMA writes
    for (int k = 0; k < 24; k++) begin
      dma_write(WrRegionLow + 64'h10_0000 + 64'h4000 * k + $urandom_range(63, 0),
                $urandom_range(1500, 1), 0, chance(30));
      app_msg(chance(50) ? MsgVendor0 : MsgVendor1, chance(50) ? 3'b000 : 3'b100, chance(50));
      if (chance(50)) app_msg(MsgVendor1, 3'b010, chance(50));
    end
    sent_msgs = msg_tx_q.size();

    // Host posted traffic with supported, discarded and unsupported messages
    for (int k = 0; k < 30; k++) begin
      host_bar_write(Bar0Base + 64'h1_0000 + 128 * k + $urandom_range(3, 0), $urandom_range(120, 1));
      case (k % 5)
        0: host_msg(MsgSetSlotPower, 3'b100, 0, 1, $urandom, 1);
        1: host_msg(MsgPmeTurnOff, 3'b011, 0, 0, 0, 1);
        2: host_msg(MsgVendor0, 3'b100, {$urandom, $urandom}, chance(50), $urandom, 1);
        3: host_msg(MsgVendor1, 3'b011, {$urandom, $urandom}, chance(50), $urandom, 1);
        default: begin
          host_msg(MsgUnlock, 3'b011, 0, 0, 0, 0);
          host_msg(8'h20, 3'b100, 0, 0, 0, 0);  // Assert_INTA
          host_msg(8'h14, 3'b100, 0, 0, 0, 0);  // PM_Active_State_Nak
          host_msg(8'h66, 3'b100, 0, 0, 0, 0);
          rm.err_expected[ErrUnsupReq]++;
        end
      endcase
      if (chance(30)) void'(host_bar_read(Bar0Base + 64'h1_0000 + 128 * k, 16, 0));
    end

    // More discarded messages than the posted header credits, then a write
    for (int k = 0; k < 2 * RxPostedHdrCredits; k++)
      host_msg(k % 2 ? MsgUnlock : MsgPmeToAck, k % 2 ? 3'b011 : 3'b101, 0, 0, 0, 0);
    discarded = 2 * RxPostedHdrCredits;
    host_bar_write(Bar0Base + 64'h3_0000, 64);
    host_msg(MsgVendor0, 3'b100, {$urandom, $urandom}, 1, $urandom, 1);
    drain(60_000);

    // Write requests taken after a message must not reach the link before it
    on_link = 0;
    foreach (tx_log[k]) begin
      tb_tlp m = logged(k);
      if (m == null || !(m.kind() inside {KindMsg, KindMsgD})) continue;
      if (m.msg_code inside {MsgErrCor, MsgErrNonFatal, MsgErrFatal}) continue;
      on_link++;
    end
    if (on_link != sent_msgs)
      tb_fail($sformatf("%0d application messages on the link, %0d sent", on_link, sent_msgs));
    order_checked = 0;
    for (int k = 0; k < tx_log.size(); k++) begin
      tb_tlp m = logged(k);
      longint taken;
      if (m == null || !(m.kind() inside {KindMsg, KindMsgD})) continue;
      if (m.msg_code inside {MsgErrCor, MsgErrNonFatal, MsgErrFatal}) continue;
      taken = -1;
      foreach (msg_takes[i]) if (msg_takes[i].hdr == m.msg_hdr) taken = msg_takes[i].cycle;
      if (taken < 0) continue;
      for (int j = 0; j < k; j++) begin
        tb_tlp w = logged(j);
        if (w == null || w.kind() != KindMemWr || w.attr[1]) continue;
        foreach (wr_takes[i])
          if (w.byte_addr() >= wr_takes[i].addr && w.byte_addr() < wr_takes[i].addr + wr_takes[i].len
              && wr_takes[i].cycle > taken)
            tb_fail($sformatf("write TLP at %h (request taken in cycle %0d, sent in %0d) passed message %h (taken in cycle %0d, sent in %0d)",
                              w.byte_addr(), wr_takes[i].cycle, link_cycle(w), m.msg_code, taken,
                              link_cycle(m)));
      end
      order_checked++;
    end
    if (order_checked != sent_msgs)
      tb_fail($sformatf("%0d of %0d messages found for the order check", order_checked, sent_msgs));

    // Every posted credit came back
    if (((rx_alloc.ph - rx_used.ph) & 8'hff) != rx_init.ph ||
        ((rx_alloc.pd - rx_used.pd) & 12'hfff) != rx_init.pd)
      tb_fail($sformatf("posted credits not all returned: %0d header, %0d data free",
                        (rx_alloc.ph - rx_used.ph) & 8'hff, (rx_alloc.pd - rx_used.pd) & 12'hfff));
    $display("%0d application messages checked against later writes, %0d discarded messages",
             order_checked, discarded);
    rm.n_misc += order_checked;
    min_checks = 100;
  endtask

  // ====================================================================
  // COMPLETER, 128-BYTE RCB

  task automatic test_completer_rcb128();
    hnt_cfg_t c;
    int lat;
    int unsigned reads;
    c = rm.cfg_now;
    c.rcb_128 = 1;
    tgt_lat_max = 6;
    for (int m = 0; m < 3; m++) begin
      c.mps = size_e'(m);
      cfg_change(c, "mps", lat);
      for (int k = 0; k < 40; k++) begin
        longint unsigned a;
        int unsigned len;
        int unsigned room;
        int unsigned mark;
        int tag;
        a = Bar0Base + 64'h1000 * $urandom_range(255, 0) + $urandom_range(4095, 0);
        room = 4096 - a[11:0];
        case ($urandom_range(3, 0))
          0: len = $urandom_range(8, 1);
          1: len = $urandom_range(300, 1);
          default: len = $urandom_range(4096, 1);
        endcase
        if (len > room) len = room;
        mark = tx_log.size();
        tag = host_bar_read(a, len, chance(20) ? 3'b010 : 3'b000);
        while (host_reqs[tag].busy) @(posedge clk);
        check_cpl_shape(mark, tx_log.size(), tag, a, len, 128 << m, 128,
                        $sformatf("read of %0d bytes at %h, MPS %0d", len, a, 128 << m));
        reads++;
      end
    end
    drain(20_000);
    $display("%0d BAR reads checked with a 128-byte RCB", reads);
    min_checks = 200;
  endtask

  // ====================================================================
  // DISPATCH

  task automatic run_error_test(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "err_each_case": test_err_each_case();
      "err_messages": test_err_messages();
      "msg_both_ways": test_msg_both_ways();
      "completer_rcb128": test_completer_rcb128();
      default: handled = 1'b0;
    endcase
  endtask
