// Transaction-level reference model of the block for the top-level testbench.
package hnt_ref_pkg;
  import hnt_pkg::*;
  import hnt_tb_pkg::*;

  // DMA WRITE REQUEST
  class ref_wr;
    hnt_dma_wr_req_t  req;
    byte unsigned     bytes[$];
    int unsigned      beats_taken;
    int unsigned      nbeats;
    longint unsigned  cursor;  // next byte address expected on the link
    longint unsigned  global_base;  // bytes of all earlier requests
    bit               done_seen;
    bit               aborted;
    bit               skipped;  // later TLPs seen before this request ended
    bit               stopped;  // no TLP may start after stop_cycle
    longint           stop_cycle;
    bit               must_abort;  // accepted while BME was low
    bit               none_if_aborted;  // an abort leaves this request without TLPs
    bit               abort_allowed;  // open while BME was cleared, so it may end aborted
    int unsigned      tlps;

    function automatic longint unsigned req_end();
      return req.addr + req.len;
    endfunction
  endclass

  // DMA READ REQUEST
  class ref_rd;
    hnt_dma_rd_req_t  req;
    longint unsigned  cursor;  // next byte expected in a read TLP
    longint unsigned  wr_mark;  // write bytes accepted when the read was accepted
    int unsigned      next_beat;
    int unsigned      nbeats;
    byte unsigned     host_bytes[longint unsigned];  // data the host returned
    bit               failed_chunk[longint unsigned];  // chunks whose TLP failed or was never sent
    longint unsigned  tlp_end[$];
    int unsigned      posted_need[longint unsigned];  // per chunk, posted requests to hand on first
    bit               unsent_ok;  // an abort may leave TLPs unsent
    bit               must_abort;  // accepted while BME was low
    bit               sent_flagged;
    bit               err_seen;

    function automatic longint unsigned req_end();
      return req.addr + req.len;
    endfunction
  endclass

  // REQUEST EXPECTED ON THE TARGET PORT
  class ref_tgt;
    tgt_op_e          op;
    int unsigned      bar_id;
    longint unsigned  addr;
    int unsigned      len_dw;
    bit [3:0]         first_be;
    bit [3:0]         last_be;
    bit [9:0]         cfg_reg;
    logic [31:0]      data[$];
    int unsigned      posted_before;
    int unsigned      beats_seen;
    int               host_tag = -1;  // host request answered by this one
  endclass

  // MESSAGE EXPECTED ON msg_rx
  class ref_msg;
    hnt_msg_t msg;
    int unsigned posted_before;
  endclass

  class hnt_ref_model;
    // CONFIGURATION STATE
    hnt_cfg_t cfg_now;
    hnt_cfg_t cfg_new;
    hnt_cfg_t cfg_old;
    bit       pend;
    longint   ack_cycle;
    bit       abort_ok;  // BME or a reset may end requests early
    bit       order_check;

    // DMA STATE
    ref_wr           wr_list[$];
    ref_wr           wr_all[$];  // every write taken, for the end-to-end memory check
    longint unsigned wr_accepted;  // global write bytes accepted on the data port
    int unsigned     wr_complete;  // requests whose TLPs have all been seen, a prefix
    int unsigned     wr_done_ok;  // done responses without abort
    longint unsigned wr_total;
    ref_rd           rd_np[$];
    ref_rd           rd_stream[NumStreams][$];
    int              lock_stream;

    // TARGET AND MESSAGE STATE
    ref_tgt      tgt_p_exp[$];
    ref_tgt      tgt_np_exp[$];
    ref_msg      msg_rx_exp[$];
    hnt_msg_t    msg_tx_exp[$];
    longint unsigned msg_tx_before[$];  // write bytes accepted before each message
    longint unsigned msg_tx_after[$];  // and up to the end of its own cycle
    int unsigned msg_tx_mark[$];  // write requests done before each message was taken
    bit          msg_order_strict;  // messages checked against write TLPs, not done responses
    bit          bme_low_strict;  // reads taken while BME is low must be aborted
    int unsigned posted_sent;  // host posted requests that must reach the application
    int unsigned posted_done;  // handed to the target or to msg_rx

    // ERROR ACCOUNTING
    int unsigned err_expected[NumErrTypes];
    int unsigned err_seen[NumErrTypes];
    int unsigned err_slack[NumErrTypes];  // expected errors whose TLP a reset may have dropped

    // COUNTS
    int unsigned errors;
    int unsigned n_wr_tlps;
    int unsigned n_rd_tlps;
    int unsigned n_rd_beats;
    int unsigned n_wr_done;
    int unsigned n_tgt;
    int unsigned n_cpl;
    int unsigned n_msg;
    int unsigned n_hdr;
    int unsigned n_misc;
    int unsigned n_err_msg;
    int unsigned err_msg_by_code[bit [7:0]];

    function new();
      lock_stream = -1;
      order_check = 1;
      msg_order_strict = 1;
      bme_low_strict = 1;
    endfunction

    bit          loose;  // reset window: traffic from before the reset is tolerated
    int unsigned tolerated;

    function automatic void fail(string what);
      if (loose) begin
        tolerated++;
        $display("REF: tolerated in reset window: %s", what);
        return;
      end
      errors++;
      $error("REF: %s", what);
    endfunction

    // ------------------------------------------------------------------
    // CONFIGURATION

    function automatic void cfg_request(hnt_cfg_t c);
      cfg_new = c;
      pend = 1;

      // A clear may cut an open write after some of its TLPs
      if (!c.bme) foreach (wr_list[i]) if (!wr_list[i].must_abort) wr_list[i].none_if_aborted = 0;

      // Requests open at a clear may end aborted
      if (!c.bme) begin
        foreach (wr_list[i]) if (!wr_list[i].done_seen) wr_list[i].abort_allowed = 1;
        foreach (rd_stream[s, i]) rd_stream[s][i].unsent_ok = 1;
      end
    endfunction

    function automatic void cfg_acked(hnt_cfg_t c, longint cycle);
      cfg_old = cfg_now;
      cfg_now = c;
      pend = 0;
      ack_cycle = cycle;

      // Writes still open when BME is low send nothing after the acknowledge
      if (!c.bme)
        foreach (wr_list[i])
          if (!wr_list[i].stopped && wr_list[i].cursor < wr_list[i].req_end()) begin
            wr_list[i].stopped = 1;
            wr_list[i].stop_cycle = cycle;
          end
    endfunction

    function automatic void cfg_force(hnt_cfg_t c);
      cfg_now = c;
      cfg_old = c;
      cfg_new = c;
      pend = 0;
    endfunction

    // Configurations a TLP that started in the given cycle may follow
    function automatic void allowed(longint sop_cycle, output hnt_cfg_t c[$]);
      c.delete();
      c.push_back(cfg_now);
      if (pend) c.push_back(cfg_new);
      if (sop_cycle <= ack_cycle) c.push_back(cfg_old);
    endfunction

    function automatic bit rid_ok(bit [15:0] rid, hnt_cfg_t c[$]);
      foreach (c[i]) if (c[i].requester_id == rid) return 1;
      return 0;
    endfunction

    function automatic bit attr_ok(bit [2:0] attr, bit ro, bit ns, hnt_cfg_t c[$]);
      foreach (c[i]) if (attr == {1'b0, ro & c[i].ro_en, ns & c[i].ns_en}) return 1;
      return 0;
    endfunction

    // ------------------------------------------------------------------
    // DMA WRITES

    function automatic void on_wr_req(hnt_dma_wr_req_t r, longint cycle);
      ref_wr w = new();
      bit acked_now;
      w.req = r;
      w.cursor = r.addr;
      w.nbeats = (r.len + 63) / 64;

      // BME as the block may have seen it in this cycle
      acked_now = cycle <= ack_cycle && cfg_old.bme != cfg_now.bme;
      if (!cfg_now.bme && !(pend && cfg_new.bme)) begin
        w.stopped = 1;
        w.stop_cycle = ack_cycle;
        w.must_abort = !acked_now;
      end
      w.none_if_aborted = !cfg_now.bme || acked_now;
      w.abort_allowed = !cfg_now.bme || acked_now || (pend && !cfg_new.bme);
      w.global_base = wr_total;
      wr_total += r.len;
      wr_list.push_back(w);
      wr_all.push_back(w);
    endfunction

    function automatic void on_wr_data(beat_t d, bit last);
      foreach (wr_list[i]) begin
        ref_wr w = wr_list[i];
        if (w.beats_taken < w.nbeats) begin
          int unsigned n;
          n = w.req.len - 64 * w.beats_taken;
          if (n > 64) n = 64;
          for (int b = 0; b < n; b++) w.bytes.push_back(d[8*b+:8]);
          if (last != (w.beats_taken == w.nbeats - 1))
            fail($sformatf("write id %0d beat %0d: last %0b accepted, request has %0d beats",
                           w.req.id, w.beats_taken, last, w.nbeats));
          w.beats_taken++;
          wr_accepted += n;
          return;
        end
      end
      fail("write data beat accepted with no request waiting for data");
    endfunction

    function automatic void on_wr_done(hnt_dma_wr_done_t d);
      foreach (wr_list[i]) begin
        ref_wr w = wr_list[i];
        if (!w.done_seen) begin
          w.done_seen = 1;
          n_wr_done++;
          if (d.id != w.req.id) fail($sformatf("done id %0d, expected %0d", d.id, w.req.id));
          if (d.aborted) begin
            if (!abort_ok && !w.abort_allowed)
              fail($sformatf("write id %0d aborted with BME set", w.req.id));
            w.aborted = 1;
          end else if (w.must_abort) begin
            fail($sformatf("write id %0d accepted while BME was low but not aborted", w.req.id));
          end else if (w.skipped) begin
            fail($sformatf("write id %0d was passed by later writes but not aborted", w.req.id));
          end else if (w.beats_taken != w.nbeats) begin
            fail($sformatf("write id %0d done after %0d of %0d data beats", w.req.id,
                           w.beats_taken, w.nbeats));
          end else begin
            wr_done_ok++;
          end
          return;
        end
      end
      fail($sformatf("done id %0d with no request outstanding", d.id));
    endfunction

    // A request may send a TLP starting in this cycle
    function automatic bit can_send(ref_wr w, longint sop_cycle);
      if (w.cursor >= w.req_end() || w.skipped) return 0;
      if (w.stopped && sop_cycle > w.stop_cycle) return 0;
      if (w.aborted && w.none_if_aborted) return 0;
      return 1;
    endfunction

    // No TLP yet, and the done response may still say aborted
    function automatic bit may_vanish(ref_wr w);
      return w.none_if_aborted && !w.done_seen && w.cursor == w.req.addr;
    endfunction

    // Payload bytes of a TLP that differ from the request's data at its address
    function automatic int unsigned payload_diff(ref_wr w, tb_tlp t);
      int unsigned bad;
      longint unsigned start;
      start = t.byte_addr();
      bad = 0;
      for (int i = 0; i < t.byte_len(); i++) begin
        int unsigned pos;
        longint unsigned idx;
        pos = t.first_offset() + i;
        idx = start - w.req.addr + i;
        if (pos / 4 < t.data.size() && start >= w.req.addr && idx < w.bytes.size()) begin
          if (t.data[pos/4][8*(pos%4)+:8] !== w.bytes[idx]) bad++;
        end else begin
          bad++;
        end
      end
      return bad;
    endfunction

    function automatic void on_memwr(tb_tlp t, longint sop_cycle);
      hnt_cfg_t c[$];
      ref_wr w;
      longint unsigned start;
      longint unsigned stop;
      int unsigned nbytes;
      bit split_ok;
      int unsigned bad;
      int first;
      int chosen;
      allowed(sop_cycle, c);

      // Drop finished requests from the head
      while (wr_list.size() > 0 && wr_list[0].done_seen && !can_send(wr_list[0], sop_cycle) &&
             wr_list[0].beats_taken == wr_list[0].nbeats &&
             (wr_list[0].cursor == wr_list[0].req_end() || wr_list[0].aborted || wr_list[0].skipped))
        void'(wr_list.pop_front());

      // Oldest request whose next TLP this is. A request that may still be aborted without
      // TLPs is passed only by a TLP that carries another request's data.
      w = null;
      first = -1;
      chosen = -1;
      foreach (wr_list[i]) begin
        if (!can_send(wr_list[i], sop_cycle)) continue;
        if (first < 0) first = i;
        if (wr_list[i].cursor == t.byte_addr()) begin
          if (chosen < 0) chosen = i;
          if (payload_diff(wr_list[i], t) == 0) begin
            chosen = i;
            break;
          end
        end
        if (!may_vanish(wr_list[i])) break;
      end

      // A TLP of a request cut by BME is an error, charged to it to keep the rest in step
      if (chosen < 0)
        foreach (wr_list[i])
          if (wr_list[i].stopped && wr_list[i].cursor == t.byte_addr() &&
              wr_list[i].cursor < wr_list[i].req_end() && !wr_list[i].skipped &&
              !(wr_list[i].aborted && wr_list[i].none_if_aborted) &&
              payload_diff(wr_list[i], t) == 0) begin
            fail($sformatf("write id %0d TLP at %h started in cycle %0d, after BME was low (%s)",
                           wr_list[i].req.id, t.byte_addr(), sop_cycle,
                           wr_list[i].must_abort ? "accepted while low" :
                           $sformatf("cut in cycle %0d", wr_list[i].stop_cycle)));
            chosen = i;
            break;
          end
      if (chosen < 0) chosen = first;
      if (chosen >= 0) begin
        w = wr_list[chosen];
        foreach (wr_list[i]) begin
          if (i >= chosen) break;
          if (can_send(wr_list[i], sop_cycle)) wr_list[i].skipped = 1;
        end
      end
      if (w == null) begin
        fail($sformatf("unexpected write TLP %s, started in cycle %0d", t.sprint(), sop_cycle));
        return;
      end
      n_wr_tlps++;
      w.tlps++;
      start = t.byte_addr();
      nbytes = t.byte_len();
      stop = start + nbytes;
      if (start != w.cursor) begin
        fail($sformatf("write id %0d TLP starts at %h, expected %h (%s), started in cycle %0d",
                       w.req.id, start, w.cursor, t.sprint(), sop_cycle));
        return;
      end
      if (stop > w.req_end() || nbytes == 0) begin
        fail($sformatf("write id %0d TLP ends at %h past request end %h", w.req.id, stop,
                       w.req_end()));
        return;
      end

      // A write TLP whose first byte came after a message was taken follows the message
      if (msg_tx_after.size() != 0 && !t.attr[1] && !loose &&
          w.global_base + (start - w.req.addr) >= msg_tx_after[0])
        fail($sformatf("write id %0d TLP at %h (write byte %0d) passed message %h taken after %0d write bytes",
                       w.req.id, start, w.global_base + (start - w.req.addr),
                       msg_tx_exp[0].code, msg_tx_after[0]));

      // Header fields
      if (t.four_dw() != (t.addr >= 64'h1_0000_0000))
        fail($sformatf("write TLP header size wrong for address %h", t.addr));
      if (t.tc != 0 || t.tag != 0 || t.ep || t.td || t.th || t.at != 0)
        fail($sformatf("write TLP fields: %s tc %0d ep %0b td %0b", t.sprint(), t.tc, t.ep, t.td));
      if (!rid_ok(t.requester_id, c)) fail($sformatf("write TLP requester ID %h", t.requester_id));
      if (!attr_ok(t.attr, w.req.ro, w.req.ns, c))
        fail($sformatf("write TLP attr %0d for ro %0b ns %0b", t.attr, w.req.ro, w.req.ns));
      if (t.len_dw() == 1 ? !(be_contiguous_single(t.first_be) && t.last_be == 0)
                          : !(be_contiguous_first(t.first_be) && be_contiguous_last(t.last_be)))
        fail($sformatf("write TLP byte enables %h/%h", t.first_be, t.last_be));
      if (t.data.size() != t.len_dw())
        fail($sformatf("write TLP payload %0d DWs, Length %0d", t.data.size(), t.len_dw()));

      // Split at the next MPS boundary or the request end
      split_ok = 0;
      foreach (c[i]) begin
        longint unsigned m;
        longint unsigned bound;
        m = size_of(c[i].mps, 512);
        bound = (start / m + 1) * m;
        if (bound > w.req_end()) bound = w.req_end();
        if (stop == bound) split_ok = 1;
      end
      if (!split_ok)
        fail($sformatf("write id %0d TLP %h..%h not split at MPS %0d", w.req.id, start, stop,
                       size_of(cfg_now.mps, 512)));

      // Payload
      bad = payload_diff(w, t);
      if (bad != 0) fail($sformatf("write id %0d TLP at %h: %0d payload bytes differ", w.req.id,
                                   start, bad));
      w.cursor = stop;
      if (stop == w.req_end()) wr_complete++;
    endfunction

    // Largest MPS a TLP being formed may have been split at
    function automatic longint unsigned mps_widest();
      longint unsigned m;
      m = size_of(cfg_now.mps, 512);
      if (pend && size_of(cfg_new.mps, 512) > m) m = size_of(cfg_new.mps, 512);
      if (size_of(cfg_old.mps, 512) > m) m = size_of(cfg_old.mps, 512);
      return m;
    endfunction

    // Global write position on the link, for read and message ordering. The next TLP is
    // owed when its last byte was accepted under the widest split it may have, so an MPS
    // change never makes a TLP look owed that the block could not yet have formed.
    function automatic bit write_owed(longint unsigned mark, output string why);
      foreach (wr_list[i]) begin
        ref_wr w = wr_list[i];
        if (w.cursor < w.req_end() && !w.aborted && !w.skipped && !w.stopped && !may_vanish(w))
        begin
          longint unsigned m;
          longint unsigned bound;
          m = mps_widest();
          bound = (w.cursor / m + 1) * m;
          if (bound > w.req_end()) bound = w.req_end();
          if (w.global_base + (bound - w.req.addr) <= mark) begin
            why = $sformatf("write id %0d TLP at %h (ends at write byte %0d, %0d taken) not yet sent",
                            w.req.id, w.cursor, w.global_base + (bound - w.req.addr), mark);
            return 1;
          end
          return 0;
        end
      end
      return 0;
    endfunction

    // ------------------------------------------------------------------
    // DMA READS

    function automatic void on_rd_req(hnt_dma_rd_req_t r, longint cycle = -1);
      ref_rd d = new();
      bit acked_now;
      d.req = r;
      d.cursor = r.addr;
      d.wr_mark = wr_accepted;
      d.nbeats = ((r.addr + r.len - 1) >> 6) - (r.addr >> 6) + 1;

      // BME as the block may have seen it in this cycle
      acked_now = cycle >= 0 && cycle <= ack_cycle && cfg_old.bme != cfg_now.bme;
      d.must_abort = !cfg_now.bme && !(pend && cfg_new.bme) && !acked_now && cycle >= 0;
      d.unsent_ok = !cfg_now.bme || abort_ok || acked_now || (pend && !cfg_new.bme);
      rd_np.push_back(d);
      rd_stream[r.stream].push_back(d);
    endfunction

    // Checks a read TLP and returns the request it belongs to
    function automatic ref_rd on_memrd(tb_tlp t, longint sop_cycle);
      hnt_cfg_t c[$];
      ref_rd d;
      longint unsigned start;
      longint unsigned stop;
      int unsigned nbytes;
      bit split_ok;
      bit ext_ok;
      string why;
      allowed(sop_cycle, c);
      start = t.byte_addr();
      nbytes = t.byte_len();
      stop = start + nbytes;

      while (rd_np.size() > 0) begin
        d = rd_np[0];
        if (d.cursor >= d.req_end()) begin
          void'(rd_np.pop_front());
          continue;
        end
        if ((abort_ok || d.unsent_ok) && start != d.cursor) begin
          for (longint unsigned a = d.cursor & ~64'd63; a < d.req_end(); a += 64)
            d.failed_chunk[a] = 1;
          void'(rd_np.pop_front());
          continue;
        end
        break;
      end
      if (rd_np.size() == 0) begin
        fail($sformatf("unexpected read TLP %s", t.sprint()));
        return null;
      end
      d = rd_np[0];
      n_rd_tlps++;
      if (bme_low_strict && d.must_abort && !d.sent_flagged) begin
        d.sent_flagged = 1;
        fail($sformatf("read id %0d accepted while BME was low was sent (%s)", d.req.id,
                       t.sprint()));
      end
      if (start != d.cursor) begin
        fail($sformatf("read id %0d TLP starts at %h, expected %h", d.req.id, start, d.cursor));
        return d;
      end
      if (d.cursor == d.req.addr && order_check && write_owed(d.wr_mark, why))
        fail($sformatf("read id %0d passed a write: %s", d.req.id, why));
      if (stop > d.req_end() || nbytes == 0)
        fail($sformatf("read id %0d TLP ends at %h past %h", d.req.id, stop, d.req_end()));
      if (t.four_dw() != (t.addr >= 64'h1_0000_0000))
        fail($sformatf("read TLP header size wrong for address %h", t.addr));
      if (t.tc != 0 || t.ep || t.td || t.th || t.at != 0 || t.data.size() != 0)
        fail($sformatf("read TLP fields: %s", t.sprint()));
      if (!rid_ok(t.requester_id, c)) fail($sformatf("read TLP requester ID %h", t.requester_id));
      if (!attr_ok(t.attr, d.req.ro, d.req.ns, c))
        fail($sformatf("read TLP attr %0d for ro %0b ns %0b", t.attr, d.req.ro, d.req.ns));
      if (t.len_dw() == 1 ? !(be_contiguous_single(t.first_be) && t.last_be == 0)
                          : !(be_contiguous_first(t.first_be) && be_contiguous_last(t.last_be)))
        fail($sformatf("read TLP byte enables %h/%h", t.first_be, t.last_be));
      ext_ok = 0;
      foreach (c[i]) if (c[i].ext_tag_en) ext_ok = 1;
      if (!ext_ok && t.tag >= NumBasicTags)
        fail($sformatf("read tag %0d with extended tags disabled", t.tag));
      split_ok = 0;
      foreach (c[i]) begin
        longint unsigned m;
        longint unsigned bound;
        m = size_of(c[i].mrrs, 4096);
        bound = (start / m + 1) * m;
        if (bound > d.req_end()) bound = d.req_end();
        if (stop == bound) split_ok = 1;
      end
      if (!split_ok)
        fail($sformatf("read id %0d TLP %h..%h not split at MRRS %0d", d.req.id, start, stop,
                       size_of(cfg_now.mrrs, 4096)));
      d.tlp_end.push_back(stop);
      d.cursor = stop;
      return d;
    endfunction

    // Host failed a read TLP: its chunks carry err
    function automatic void mark_failed(ref_rd d, longint unsigned start, longint unsigned stop);
      for (longint unsigned a = start & ~64'd63; a < stop; a += 64) d.failed_chunk[a] = 1;
    endfunction

    // Errors of the given types expected but not yet seen when a reset starts may never be
    // raised, because the reset drops their TLPs
    function automatic void settle_errors(bit [NumErrTypes-1:0] types);
      for (int e = 0; e < NumErrTypes; e++)
        if (types[e] && err_expected[e] > err_seen[e] + err_slack[e])
          err_slack[e] = err_expected[e] - err_seen[e];
    endfunction

    // A request ended by a reset: its beats are never delivered
    function automatic void drop_dma();
      msg_tx_before.delete();
      msg_tx_after.delete();
      msg_tx_mark.delete();
      wr_complete = 0;
      wr_done_ok = 0;
      wr_list.delete();
      rd_np.delete();
      foreach (rd_stream[s]) rd_stream[s].delete();
      lock_stream = -1;
      wr_accepted = 0;
      wr_total = 0;
    endfunction

    function automatic void on_rd_beat(hnt_dma_rd_data_t b);
      ref_rd d;
      longint unsigned chunk;
      bit [63:0] be;
      int unsigned bad;
      int unsigned missing;
      int first_bad;
      bit fail_ok;
      if (rd_stream[b.stream].size() == 0) begin
        fail($sformatf("read beat on stream %0d with no request", b.stream));
        return;
      end
      if (lock_stream >= 0 && lock_stream != b.stream)
        fail($sformatf("stream %0d beat inside a read TLP of stream %0d", b.stream, lock_stream));
      d = rd_stream[b.stream][0];
      chunk = (d.req.addr & ~64'd63) + 64 * d.next_beat;
      n_rd_beats++;
      if (b.id != d.req.id || b.first != (d.next_beat == 0) ||
          b.last != (d.next_beat == d.nbeats - 1))
        fail($sformatf("read beat stream %0d id %0d first %0b last %0b, expected id %0d beat %0d of %0d",
                       b.stream, b.id, b.first, b.last, d.req.id, d.next_beat, d.nbeats));
      for (int i = 0; i < 64; i++) be[i] = (chunk + i >= d.req.addr) && (chunk + i < d.req_end());
      if (b.be !== be) fail($sformatf("read id %0d beat %0d be %h, expected %h", d.req.id,
                                      d.next_beat, b.be, be));
      fail_ok = d.failed_chunk.exists(chunk) || (d.unsent_ok || abort_ok) && (chunk + 64 > d.cursor);
      if (bme_low_strict && d.must_abort && !b.err)
        fail($sformatf("read id %0d accepted while BME was low: beat %0d lacks err", d.req.id,
                       d.next_beat));
      if (b.err) begin
        d.err_seen = 1;
        if (!fail_ok && !(b.last && d.err_seen))
          fail($sformatf("read id %0d beat %0d at %h has err (request %h+%0d, TLPs sent up to %h, abort allowed %0b)",
                         d.req.id, d.next_beat, chunk, d.req.addr, d.req.len, d.cursor,
                         d.unsent_ok));
      end else begin
        if (d.failed_chunk.exists(chunk))
          fail($sformatf("read id %0d beat %0d at %h: failed data delivered without err",
                         d.req.id, d.next_beat, chunk));
        if (b.last && d.err_seen) fail($sformatf("read id %0d: last beat lacks err", d.req.id));
        bad = 0;
        missing = 0;
        first_bad = -1;
        for (int i = 0; i < 64; i++)
          if (be[i]) begin
            if (!d.host_bytes.exists(chunk + i)) missing++;
            else if (b.data[8*i+:8] !== d.host_bytes[chunk+i]) begin
              bad++;
              if (first_bad < 0) first_bad = i;
            end
          end
        if (missing != 0)
          fail($sformatf("read id %0d beat %0d at %h: %0d bytes delivered before the host sent them",
                         d.req.id, d.next_beat, chunk, missing));
        if (bad != 0)
          fail($sformatf("read id %0d beat %0d at %h: %0d bytes differ, first at byte %0d: %h, host sent %h",
                         d.req.id, d.next_beat, chunk, bad, first_bad, b.data[8*first_bad+:8],
                         d.host_bytes[chunk+first_bad]));
      end

      // Completion data waits for posted requests that arrived before it
      if (d.posted_need.exists(chunk) && posted_done < d.posted_need[chunk])
        fail($sformatf("read id %0d beat %0d delivered before %0d earlier posted requests were handed on (%0d), oldest waiting: %s",
                       d.req.id, d.next_beat, d.posted_need[chunk], posted_done, oldest_posted()));

      // Streams interleave only at TLP boundaries of the split
      lock_stream = -1;
      if (!b.last) begin
        bit boundary;
        boundary = 0;
        foreach (d.tlp_end[i]) if (d.tlp_end[i] == chunk + 64) boundary = 1;
        if (!boundary && !d.unsent_ok && !abort_ok && d.failed_chunk.size() == 0)
          lock_stream = b.stream;
      end
      d.next_beat++;
      if (d.next_beat == d.nbeats) void'(rd_stream[b.stream].pop_front());
    endfunction

    // ------------------------------------------------------------------
    // TARGET PORT

    function automatic void expect_tgt(ref_tgt e, bit posted);
      if (posted) begin
        tgt_p_exp.push_back(e);
        posted_sent++;
      end else begin
        e.posted_before = posted_sent;
        tgt_np_exp.push_back(e);
      end
    endfunction

    function automatic void check_tgt_fields(ref_tgt e, hnt_tgt_req_t q, string port);
      bit mem;
      mem = (e.op == TgtMemWr || e.op == TgtMemRd);
      if (q.op != e.op || (mem && (q.bar_id != e.bar_id || q.addr != e.addr)) ||
          q.len_dw != e.len_dw || q.first_be != e.first_be || q.last_be != e.last_be ||
          (!mem && q.cfg_reg != e.cfg_reg))
        fail($sformatf("%s: op %0d bar %0d addr %h len %0d be %h/%h reg %h, expected op %0d bar %0d addr %h len %0d be %h/%h reg %h",
                       port, q.op, q.bar_id, q.addr, q.len_dw, q.first_be, q.last_be, q.cfg_reg,
                       e.op, e.bar_id, e.addr, e.len_dw, e.first_be, e.last_be, e.cfg_reg));
    endfunction

    function automatic bit [3:0] dw_be(ref_tgt e, int unsigned i);
      if (i == 0) return e.first_be;
      if (i == e.len_dw - 1) return e.last_be;
      return 4'hf;
    endfunction

    function automatic string oldest_posted();
      string w;
      w = "";
      if (tgt_p_exp.size() != 0)
        w = $sformatf("target write at %h (%0d DWs, %0d beats seen)", tgt_p_exp[0].addr,
                      tgt_p_exp[0].len_dw, tgt_p_exp[0].beats_seen);
      if (msg_rx_exp.size() != 0)
        w = {w, $sformatf(" message %h (number %0d)", msg_rx_exp[0].msg.code,
                          msg_rx_exp[0].posted_before)};
      return w;
    endfunction

    function automatic void on_tgt_p(hnt_tgt_req_t q);
      ref_tgt e;
      int unsigned nbeats;
      if (tgt_p_exp.size() == 0) begin
        fail($sformatf("unexpected posted target request addr %h", q.addr));
        return;
      end
      e = tgt_p_exp[0];
      nbeats = (e.len_dw + 15) / 16;
      if (e.beats_seen == 0) check_tgt_fields(e, q, "posted target request");
      for (int i = 0; i < 16; i++) begin
        int unsigned k;
        k = 16 * e.beats_seen + i;
        if (k < e.len_dw)
          for (int b = 0; b < 4; b++)
            if (dw_be(e, k)[b] && q.data[32*i+8*b+:8] !== e.data[k][8*b+:8])
              fail($sformatf("posted target data DW %0d byte %0d: %h, expected %h", k, b,
                             q.data[32*i+8*b+:8], e.data[k][8*b+:8]));
      end
      if (q.last != (e.beats_seen == nbeats - 1))
        fail($sformatf("posted target request beat %0d of %0d has last %0b", e.beats_seen,
                       nbeats, q.last));
      e.beats_seen++;
      if (q.last || e.beats_seen == nbeats) begin
        void'(tgt_p_exp.pop_front());
        posted_done++;
        n_tgt++;
      end
    endfunction

    function automatic ref_tgt on_tgt_np(hnt_tgt_req_t q);
      ref_tgt e;
      if (tgt_np_exp.size() == 0) begin
        fail($sformatf("unexpected non-posted target request op %0d addr %h", q.op, q.addr));
        return null;
      end
      e = tgt_np_exp.pop_front();
      check_tgt_fields(e, q, "non-posted target request");
      if (!q.last) fail("non-posted target request without last");
      if (e.op == TgtCfgWr && q.data[31:0] !== e.data[0])
        fail($sformatf("configuration write data %h, expected %h", q.data[31:0], e.data[0]));
      if (posted_done < e.posted_before)
        fail($sformatf("non-posted request op %0d at %h passed posted requests: %0d of %0d handed on, oldest waiting: %s",
                       q.op, q.addr, posted_done, e.posted_before, oldest_posted()));
      n_tgt++;
      return e;
    endfunction

    // ------------------------------------------------------------------
    // MESSAGES

    // Bytes of the write data beat that the next data transfer carries
    function automatic int unsigned next_beat_bytes();
      foreach (wr_list[i])
        if (wr_list[i].beats_taken < wr_list[i].nbeats) begin
          int unsigned n;
          n = wr_list[i].req.len - 64 * wr_list[i].beats_taken;
          return (n > 64) ? 64 : n;
        end
      return 0;
    endfunction

    // Application message taken; data_now tells a write data beat moves in the same cycle
    function automatic void on_msg_taken(hnt_msg_t m, bit data_now);
      msg_tx_exp.push_back(m);
      msg_tx_before.push_back(wr_accepted);
      msg_tx_after.push_back(wr_accepted + (data_now ? next_beat_bytes() : 0));
      msg_tx_mark.push_back(wr_done_ok);
    endfunction

    function automatic void expect_msg_rx(hnt_msg_t m);
      ref_msg e = new();
      e.msg = m;
      posted_sent++;
      e.posted_before = posted_sent - 1;
      msg_rx_exp.push_back(e);
    endfunction

    function automatic void on_msg_rx(hnt_msg_t m);
      ref_msg e;
      if (msg_rx_exp.size() == 0) begin
        fail($sformatf("unexpected received message code %h", m.code));
        return;
      end
      e = msg_rx_exp.pop_front();
      if (m.code != e.msg.code || m.routing != e.msg.routing ||
          m.requester_id != e.msg.requester_id || m.hdr_dw23 != e.msg.hdr_dw23 ||
          m.has_data != e.msg.has_data || (m.has_data && m.data != e.msg.data))
        fail($sformatf("received message %h/%0d rid %h hdr %h data %0b %h, expected %h/%0d rid %h hdr %h data %0b %h",
                       m.code, m.routing, m.requester_id, m.hdr_dw23, m.has_data, m.data,
                       e.msg.code, e.msg.routing, e.msg.requester_id, e.msg.hdr_dw23,
                       e.msg.has_data, e.msg.data));
      if (posted_done < e.posted_before)
        fail("received message passed an earlier posted request");
      posted_done++;
      n_msg++;
    endfunction

    function automatic void on_msg_tlp(tb_tlp t, longint sop_cycle);
      hnt_cfg_t c[$];
      hnt_msg_t e;
      allowed(sop_cycle, c);
      if (t.msg_code inside {MsgErrCor, MsgErrNonFatal, MsgErrFatal}) begin
        n_err_msg++;
        err_msg_by_code[t.msg_code]++;
        return;
      end
      n_msg++;
      if (msg_tx_exp.size() == 0) begin
        fail($sformatf("unexpected message TLP %s", t.sprint()));
        return;
      end
      e = msg_tx_exp.pop_front();
      if (msg_tx_before.size() != 0) begin
        longint unsigned mark;
        int unsigned done_mark;
        string why;
        mark = msg_tx_before.pop_front();
        done_mark = msg_tx_mark.pop_front();
        void'(msg_tx_after.pop_front());

        // The weaker form orders a message only behind writes already done when it was taken
        if (msg_order_strict && !loose && write_owed(mark, why))
          fail($sformatf("message %h passed a write whose last byte was taken before it: %s",
                         t.msg_code, why));
        if (!msg_order_strict && !abort_ok && !loose && wr_complete < done_mark)
          fail($sformatf("message %h passed a write: %0d writes complete on the link, %0d done first",
                         t.msg_code, wr_complete, done_mark));
      end
      if (t.msg_code != e.code || t.typ[2:0] != e.routing || t.msg_hdr != e.hdr_dw23 ||
          t.has_data() != e.has_data || !t.four_dw() || !rid_ok(t.requester_id, c) ||
          (e.has_data && (t.data.size() != 1 || t.length != 1 || t.data[0] != e.data)) ||
          (!e.has_data && t.length != 0))
        fail($sformatf("message TLP %s, expected code %h routing %0d hdr %h", t.sprint(),
                       e.code, e.routing, e.hdr_dw23));
    endfunction

    // ------------------------------------------------------------------
    // END OF TEST

    function automatic int unsigned checked();
      return n_wr_tlps + n_rd_tlps + n_rd_beats + n_wr_done + n_tgt + n_cpl + n_msg + n_hdr +
          n_misc;
    endfunction

    function automatic bit dma_idle();
      foreach (wr_list[i])
        if (!wr_list[i].done_seen ||
            (!wr_list[i].aborted && !wr_list[i].skipped && wr_list[i].cursor < wr_list[i].req_end()))
          return 0;
      foreach (rd_stream[s]) if (rd_stream[s].size() != 0) return 0;
      return 1;
    endfunction

    function automatic bit tgt_idle();
      return tgt_p_exp.size() == 0 && tgt_np_exp.size() == 0 && msg_rx_exp.size() == 0 &&
          msg_tx_exp.size() == 0;
    endfunction

    function automatic void final_check();
      foreach (wr_list[i])
        if (!wr_list[i].done_seen) fail($sformatf("write id %0d got no done", wr_list[i].req.id));
        else if (!wr_list[i].aborted && wr_list[i].cursor != wr_list[i].req_end())
          fail($sformatf("write id %0d sent up to %h of %h", wr_list[i].req.id,
                         wr_list[i].cursor, wr_list[i].req_end()));
      foreach (rd_stream[s])
        if (rd_stream[s].size() != 0)
          fail($sformatf("stream %0d: %0d reads not delivered (id %0d at beat %0d)", s,
                         rd_stream[s].size(), rd_stream[s][0].req.id, rd_stream[s][0].next_beat));
      foreach (tgt_p_exp[i]) fail($sformatf("posted target request at %h never seen", tgt_p_exp[i].addr));
      foreach (tgt_np_exp[i])
        fail($sformatf("non-posted target request op %0d at %h never seen", tgt_np_exp[i].op,
                       tgt_np_exp[i].addr));
      foreach (msg_rx_exp[i]) fail($sformatf("message %h never received", msg_rx_exp[i].msg.code));
      foreach (msg_tx_exp[i]) fail($sformatf("message %h never sent", msg_tx_exp[i].code));
      if (n_err_msg != 0 && err_expected.sum() == 0)
        fail($sformatf("%0d error messages sent with no error expected", n_err_msg));
      for (int e = 0; e < NumErrTypes; e++)
        if (err_seen[e] > err_expected[e] || err_seen[e] + err_slack[e] < err_expected[e])
          fail($sformatf("err_event bit %0d pulsed %0d times, expected %0d (%0d of them may have been dropped by a reset)",
                         e, err_seen[e], err_expected[e], err_slack[e]));
    endfunction
  endclass

endpackage
