// Unit testbench of the transmit arbiter against a model of the transmit rules.
module tb_hnt_tx_arb;
  import hnt_pkg::*;

  localparam int Classes = 4;
  localparam int ClsP = 0;
  localparam int ClsNp = 1;
  localparam int ClsCpl = 2;
  localparam int ClsMsg = 3;
  localparam int Types = 3;
  localparam int DoneWindow = 40;  // cycles from the last marked end to drain_done
  localparam int ErrWindow = 4;  // cycles from an illegal update to its error event

  // TLP RECORD
  class Tlp;
    int     id;
    int     cls;
    int     dw;
    bit     ro;
    bit     is_read;
    tag_t   tag;
    int     data_cr;
    int     fc;
    dw_t    data                                                     [];
    int     order;  // posted number, or posted TLPs queued before it
    bit     queued;
    bit     whole;
    bit     started;
    bit     done;
    bit     droppable;
    bit     must_drop;
    bit     dropped;
    bit     marked;
    longint sop_in;
    longint sop_out;
  endclass

  // DUT SIGNALS
  logic                            clk;
  logic                            rst_n;
  logic                            fn_reset;
  logic                            link_reset;
  logic                            cpl_abort;
  logic         [Classes-1:0]      in_valid;
  logic         [Classes-1:0]      in_ready;
  hnt_tx_beat_t [Classes-1:0]      in_beat;
  hnt_tx_meta_t [Classes-1:0]      in_meta;
  logic                            tx_valid;
  beat_t                           tx_data;
  logic         [  Lanes-1:0]      tx_sop;
  logic         [  Lanes-1:0]      tx_eop;
  logic         [  Lanes-1:0][2:0] tx_eop_dw;
  logic                            tx_wait;
  hnt_fc_cnt_t                     fc_limit;
  logic                            fc_limit_valid;
  logic [Lanes-1:0]                rd_sent_valid;
  tag_t [Lanes-1:0]                rd_sent_tag;
  logic                            drain_mark;
  logic                            drain_done;
  hnt_err_evt_t                    err;
  logic                            fn_idle;

  hnt_tx_arb dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .fn_reset_i      (fn_reset),
      .link_reset_i    (link_reset),
      .cpl_abort_i     (cpl_abort),
      .p_valid_i       (in_valid[ClsP]),
      .p_ready_o       (in_ready[ClsP]),
      .p_beat_i        (in_beat[ClsP]),
      .p_meta_i        (in_meta[ClsP]),
      .np_valid_i      (in_valid[ClsNp]),
      .np_ready_o      (in_ready[ClsNp]),
      .np_beat_i       (in_beat[ClsNp]),
      .np_meta_i       (in_meta[ClsNp]),
      .cpl_valid_i     (in_valid[ClsCpl]),
      .cpl_ready_o     (in_ready[ClsCpl]),
      .cpl_beat_i      (in_beat[ClsCpl]),
      .cpl_meta_i      (in_meta[ClsCpl]),
      .msg_valid_i     (in_valid[ClsMsg]),
      .msg_ready_o     (in_ready[ClsMsg]),
      .msg_beat_i      (in_beat[ClsMsg]),
      .msg_meta_i      (in_meta[ClsMsg]),
      .tx_valid_o      (tx_valid),
      .tx_data_o       (tx_data),
      .tx_sop_o        (tx_sop),
      .tx_eop_o        (tx_eop),
      .tx_eop_dw_o     (tx_eop_dw),
      .tx_wait_i       (tx_wait),
      .fc_limit_i      (fc_limit),
      .fc_limit_valid_i(fc_limit_valid),
      .rd_sent_valid_o (rd_sent_valid),
      .rd_sent_tag_o   (rd_sent_tag),
      .drain_mark_i    (drain_mark),
      .drain_done_o    (drain_done),
      .err_o           (err),
      .fn_idle_o       (fn_idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TEST STATE
  string test_name;
  int errors;
  longint cycle;
  longint last_progress;
  int watchdog_cycles;
  int wait_pct;  // chance of tx_wait per cycle
  int gap_pct;  // chance of an idle input cycle
  int next_id;
  Tlp all_tlps[$];
  Tlp source[Classes][$];
  Tlp pending[Classes][$];  // queued, not yet seen on the link
  int posted_count;
  bit trace;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // TLP FACTORY
  function automatic Tlp make_tlp(int cls, int dw, bit ro);
    Tlp t;
    int hdr;
    t = new();
    t.id = next_id++;
    t.cls = cls;
    t.dw = dw;
    t.ro = ro;
    t.is_read = (cls == ClsNp);
    t.tag = tag_t'(t.id);
    hdr = (cls == ClsCpl) ? 3 : 4;
    t.data_cr = (cls == ClsNp || dw <= hdr) ? 0 : (dw - hdr + 3) / 4;
    t.fc = (cls == ClsP || cls == ClsMsg) ? FcPosted : (cls == ClsNp) ? FcNonPosted : FcCpl;
    t.data = new[dw];
    t.data[0] = {4'(cls), 28'(t.id)};
    for (int i = 1; i < dw; i++) t.data[i] = $urandom;
    all_tlps.push_back(t);
    return t;
  endfunction

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic int rand_size(int cls);
    case (cls)
      ClsNp: return ($urandom_range(1) != 0) ? 4 : 3;
      ClsMsg: return ($urandom_range(1) != 0) ? 5 : 4;
      ClsCpl:
      return ($urandom_range(3) == 0) ? 3 : rand_range(4, 3 + 64 * (1 + int'($urandom_range(1))));
      default: return ($urandom_range(3) == 0) ? rand_range(5, 20) : rand_range(5, 132);
    endcase
  endfunction

  task automatic queue_tlp(int cls, int dw, bit ro);
    source[cls].push_back(make_tlp(cls, dw, ro));
  endtask

  // PRODUCERS
  Tlp driving[Classes];
  int beat_index[Classes];
  bit producer_reset_q;  // function reset seen at the last edge

  function automatic hnt_tx_beat_t beat_of(Tlp t, int k);
    hnt_tx_beat_t b;
    int beats;
    beats  = (t.dw + 15) / 16;
    b.data = '0;
    for (int d = 0; d < 16; d++) begin
      if (16 * k + d < t.dw) b.data[32*d+:32] = t.data[16*k+d];
      else b.data[32*d+:32] = {16'hf111, 16'(d)};
    end
    b.sop = (k == 0);
    b.eop = (k == beats - 1);
    b.eop_dw = DwIdxW'((t.dw - 1) % 16);
    return b;
  endfunction

  function automatic hnt_tx_meta_t meta_of(Tlp t);
    hnt_tx_meta_t m;
    m.fc_type = fc_type_e'(t.fc);
    m.data_credits = DataCrW'(t.data_cr);
    m.ro = t.ro;
    m.is_read = t.is_read;
    m.tag = t.tag;
    m.tlp_dw = (TlpDwW + 1)'(t.dw);
    return m;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= '0;
      cpl_abort <= 1'b0;
      producer_reset_q = 1'b0;
      for (int c = 0; c < Classes; c++) driving[c] = null;
    end else begin
      // handshakes of this edge, posted numbered P first
      for (int step = 0; step < Classes; step++) begin
        int c;
        c = (step == 0) ? ClsP : (step == 1) ? ClsMsg : (step == 2) ? ClsNp : ClsCpl;
        if (in_valid[c] && in_ready[c]) begin
          Tlp t;
          t = driving[c];
          if (beat_index[c] == 0) begin
            if (trace) $display("[%0d] TLP %0d class %0d queued", cycle, t.id, c);
            t.queued = 1'b1;
            t.sop_in = cycle;
            pending[c].push_back(t);
            t.order = posted_count;
            if (c == ClsP || c == ClsMsg) posted_count++;
          end
          beat_index[c]++;
          if (beat_index[c] == (t.dw + 15) / 16) begin
            t.whole = 1'b1;
            driving[c] = null;
          end
        end
      end

      // next beats
      cpl_abort <= 1'b0;
      for (int c = 0; c < Classes; c++) begin
        // At a function reset the completion being written is finished, or at times
        // abandoned with an abort pulse, as the completer does for a cancelled request.
        if (c == ClsCpl && fn_reset && !link_reset && !producer_reset_q && driving[c] != null
            && beat_index[c] != 0 && $urandom_range(1) == 0) begin
          in_valid[c] <= 1'b0;
          cpl_abort <= 1'b1;
          driving[c].must_drop = 1'b1;
          driving[c].droppable = 1'b1;
          if (trace) $display("[%0d] TLP %0d aborted", cycle, driving[c].id);
          driving[c] = null;
        end else if (link_reset || (fn_reset && c != ClsCpl)) begin
          in_valid[c] <= 1'b0;
          if (driving[c] != null && beat_index[c] != 0) begin
            driving[c].must_drop = 1'b1;
          end
          driving[c] = null;
        end else begin
          if (driving[c] == null && source[c].size() != 0 && int'($urandom_range(
                  99
              )) >= gap_pct) begin
            driving[c] = source[c].pop_front();
            beat_index[c] = 0;
          end
          if (driving[c] != null && (in_valid[c] && !in_ready[c] || int'($urandom_range(
                  99
              )) >= gap_pct)) begin
            in_valid[c] <= 1'b1;
            in_beat[c]  <= beat_of(driving[c], beat_index[c]);
            in_meta[c]  <= meta_of(driving[c]);
          end else begin
            in_valid[c] <= 1'b0;
          end
        end
      end
      producer_reset_q = fn_reset;
    end
  end

  // LINK CREDITS MODEL
  int     lim_h        [Types];
  int     lim_d        [Types];
  bit     inf_h        [Types];
  bit     inf_d        [Types];
  int     used_h       [Types];  // credits of TLPs seen on the link
  int     used_d       [Types];
  bit     init_seen;
  longint err_due      [    $];
  int     err_expected;

  function automatic int field_h(hnt_fc_cnt_t f, int t);
    return (t == 0) ? int'(f.ph) : (t == 1) ? int'(f.nph) : int'(f.cplh);
  endfunction

  function automatic int field_d(hnt_fc_cnt_t f, int t);
    return (t == 0) ? int'(f.pd) : (t == 1) ? int'(f.npd) : int'(f.cpld);
  endfunction

  function automatic void apply_update(hnt_fc_cnt_t f);
    bit bad;
    bad = 1'b0;
    for (int t = 0; t < Types; t++) begin
      bit type_bad;
      bit h_inf;
      bit d_inf;
      h_inf = init_seen ? inf_h[t] : (field_h(f, t) == 0);
      d_inf = init_seen ? inf_d[t] : (field_d(f, t) == 0);
      type_bad = (!h_inf && ((field_h(f, t) - used_h[t]) & 255) > 127) ||
          (!d_inf && ((field_d(f, t) - used_d[t]) & 4095) > 2047);
      if (!init_seen) begin
        inf_h[t] = h_inf;
        inf_d[t] = d_inf;
      end
      if (!type_bad) begin
        lim_h[t] = field_h(f, t);
        lim_d[t] = field_d(f, t);
      end
      bad |= type_bad;
    end
    init_seen = 1'b1;
    if (bad) begin
      err_due.push_back(cycle + ErrWindow);
      err_expected++;
    end
  endfunction

  function automatic void check_credit(Tlp t);
    int need_h;
    int need_d;
    if (!init_seen) fail($sformatf("TLP %0d sent before InitFC", t.id));
    need_h = (used_h[t.fc] + 1) & 255;
    need_d = (used_d[t.fc] + t.data_cr) & 4095;
    if (!inf_h[t.fc] && ((lim_h[t.fc] - need_h) & 255) > 128) begin
      fail($sformatf(
           "TLP %0d sent without header credit (limit %0d, consumed %0d)",
           t.id,
           lim_h[t.fc],
           used_h[t.fc]
           ));
    end
    if (!inf_d[t.fc] && ((lim_d[t.fc] - need_d) & 4095) > 2048) begin
      fail($sformatf(
           "TLP %0d sent without data credit (limit %0d, consumed %0d, needs %0d)",
           t.id,
           lim_d[t.fc],
           used_d[t.fc],
           t.data_cr
           ));
    end
    used_h[t.fc] = need_h;
    used_d[t.fc] = need_d;
  endfunction

  task automatic send_fc(int ph, int pd, int nph, int npd, int cplh, int cpld);
    @(posedge clk);
    fc_limit.ph <= HdrCrW'(ph);
    fc_limit.pd <= DataCrW'(pd);
    fc_limit.nph <= HdrCrW'(nph);
    fc_limit.npd <= DataCrW'(npd);
    fc_limit.cplh <= HdrCrW'(cplh);
    fc_limit.cpld <= DataCrW'(cpld);
    fc_limit_valid <= 1'b1;
    @(posedge clk);
    fc_limit_valid <= 1'b0;
  endtask

  // Legal limits: a limit advances only while it stays within 120 header or 2,000 data
  // credits of what has been seen on the link, which leaves room for TLPs in flight.
  function automatic int legal_h(int t, int add);
    int h;
    h = (lim_h[t] + add) & 255;
    if (((h - used_h[t]) & 255) > 120) h = lim_h[t];
    return inf_h[t] ? 0 : h;
  endfunction

  function automatic int legal_d(int t, int add);
    int d;
    d = (lim_d[t] + add) & 4095;
    if (((d - used_d[t]) & 4095) > 2000) d = lim_d[t];
    return inf_d[t] ? 0 : d;
  endfunction

  task automatic grant_more(int hdr, int data);
    send_fc(legal_h(0, hdr), legal_d(0, data), legal_h(1, hdr), legal_d(1, data), legal_h(2, hdr),
            legal_d(2, data));
  endtask

  // LINK MONITOR AND RULE CHECKS
  Tlp                      open_tlp;
  dw_t                     open_dws          [$];
  bit                      hold_seen;
  beat_t                   hold_data;
  logic   [Lanes-1:0]      hold_sop;
  logic   [Lanes-1:0]      hold_eop;
  logic   [Lanes-1:0][2:0] hold_eop_dw;
  longint                  first_sop_cycle;
  longint                  last_eop_cycle;
  longint                  payload_bytes;
  int                      lane1_starts;
  int                      held_pairs;  // beats with two starts held by tx_wait
  int                      pair_seen         [Classes] [Classes];  // lane 0 class, lane 1 class
  longint                  starts_total;
  longint                  beats_total;
  int                      sent_count;
  bit                      fn_reset_seen;
  bit                      idle_seen;
  longint                  fn_reset_since;
  bit                      drain_open;
  longint                  drain_clear_since;

  function automatic Tlp find_tlp(dw_t dw0);
    int id;
    id = int'(dw0[27:0]);
    if (id < 0 || id >= all_tlps.size()) return null;
    return all_tlps[id];
  endfunction

  // Rules on the order of starts, with the order numbers given at the producers.
  function automatic void check_passing(Tlp t);
    for (int c = 0; c < Classes; c++) begin
      if (c != ClsP && c != ClsMsg) continue;
      for (int i = 0; i < pending[c].size(); i++) begin
        Tlp o;
        bit older;
        o = pending[c][i];
        if (o == t || o.started || o.dropped) continue;
        if (t.cls == ClsP || t.cls == ClsMsg) older = !t.ro && (o.order < t.order);
        else if (t.cls == ClsNp) older = (o.order < t.order);
        else older = !t.ro && (o.order < t.order);
        if (!older) continue;
        if (o.droppable) o.must_drop = 1'b1;
        else fail($sformatf("TLP %0d (class %0d) passed posted TLP %0d", t.id, t.cls, o.id));
      end
    end
  endfunction

  function automatic void start_tlp(Tlp t);
    // earlier TLPs of the class that never showed must have been dropped
    while (pending[t.cls].size() != 0 && pending[t.cls][0] != t) begin
      Tlp skipped;
      skipped = pending[t.cls].pop_front();
      if (!skipped.droppable) begin
        fail($sformatf(
             "TLP %0d of class %0d lost or out of order before %0d", skipped.id, skipped.cls, t.id
             ));
      end
      skipped.dropped = 1'b1;
    end
    if (pending[t.cls].size() == 0) begin
      fail($sformatf("TLP %0d seen on the link but not queued", t.id));
      return;
    end
    if (t.must_drop) fail($sformatf("TLP %0d sent although it had to be dropped", t.id));
    if (fn_reset && idle_seen && t.cls != ClsCpl) begin
      fail($sformatf("TLP %0d of class %0d started after fn_idle under function reset", t.id, t.cls
           ));
    end
    check_passing(t);
    check_credit(t);
    t.started = 1'b1;
    if (trace) $display("[%0d] TLP %0d class %0d started", cycle, t.id, t.cls);
    t.sop_out = cycle;
    if (first_sop_cycle < 0) first_sop_cycle = cycle;
  endfunction

  function automatic void end_tlp(Tlp t, ref tag_t read_tags[$]);
    if (open_dws.size() != t.dw) begin
      fail($sformatf("TLP %0d has %0d DWs on the link, %0d queued", t.id, open_dws.size(), t.dw));
    end else begin
      for (int i = 0; i < t.dw; i++) begin
        if (open_dws[i] !== t.data[i]) begin
          fail($sformatf("TLP %0d DW %0d is %h, queued %h", t.id, i, open_dws[i], t.data[i]));
          break;
        end
      end
    end
    void'(pending[t.cls].pop_front());
    t.done = 1'b1;
    sent_count++;
    last_eop_cycle = cycle;
    payload_bytes += 4 * (t.dw - ((t.cls == ClsCpl) ? 3 : 4));
    if (t.is_read) read_tags.push_back(t.tag);
    last_progress = cycle;
  endfunction

  function automatic bit marked_all_done();
    foreach (all_tlps[i]) begin
      if (all_tlps[i].marked && !all_tlps[i].done && !all_tlps[i].droppable) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    // A TLP partly sent when link reset comes is finished, so the monitor keeps it open.
    if (rst_n && link_reset && open_tlp == null) begin
      if (tx_valid) fail("valid beat outside a TLP at link reset");
      if (rd_sent_valid != '0) fail("read reported sent at link reset with no TLP open");
    end
    if (!rst_n || (link_reset && open_tlp == null)) begin
      open_tlp = null;
      open_dws.delete();
      hold_seen = 1'b0;
      if (!rst_n) begin
        init_seen = 1'b0;
        for (int t = 0; t < Types; t++) begin
          lim_h[t]  = 0;
          lim_d[t]  = 0;
          used_h[t] = 0;
          used_d[t] = 0;
          inf_h[t]  = 1'b0;
          inf_d[t]  = 1'b0;
        end
      end
    end else begin
      tag_t read_tags[$];
      int   beat_starts;
      read_tags.delete();
      beat_starts = 0;

      // drain: done may only show once every marked TLP has ended
      if (drain_open && drain_done && !marked_all_done()) begin
        fail("drain_done high while a marked TLP has not ended");
      end

      // held beat and no gap inside a TLP
      // A start held behind the open TLP is cut from the beat when link reset comes.
      if (hold_seen && !link_reset) begin
        if (!tx_valid || tx_data !== hold_data || tx_sop !== hold_sop || tx_eop !== hold_eop
            || tx_eop_dw !== hold_eop_dw) begin
          fail("beat changed while tx_wait was high");
        end
      end
      // Under link reset a held beat loses its first start and every lane after it.
      if (hold_seen && link_reset) begin
        bit cut;
        cut = 1'b0;
        for (int l = 0; l < Lanes; l++) begin
          cut = cut || hold_sop[l];
          if (cut) begin
            if (tx_valid && (tx_sop[l] || tx_eop[l] || tx_data[256*l+:256] !== '0
                             || tx_eop_dw[l] !== '0)) begin
              fail($sformatf("lane %0d of a held beat not cut at link reset", l));
            end
          end else if (!tx_valid || tx_data[256*l+:256] !== hold_data[256*l+:256]
                       || tx_sop[l] !== hold_sop[l] || tx_eop[l] !== hold_eop[l]
                       || tx_eop_dw[l] !== hold_eop_dw[l]) begin
            fail($sformatf("lane %0d of an open TLP changed in a held beat at link reset", l));
          end
        end
      end
      hold_seen = tx_valid && tx_wait;
      hold_data = tx_data;
      hold_sop = tx_sop;
      hold_eop = tx_eop;
      hold_eop_dw = tx_eop_dw;
      if (open_tlp != null && !tx_valid) fail("idle beat inside a TLP");

      if (tx_valid && tx_wait && tx_sop == 2'b11) held_pairs++;
      if (tx_valid && !tx_wait) begin
        if (tx_sop[1]) lane1_starts++;
        if (tx_sop == 2'b11) begin
          Tlp a;
          Tlp b;
          a = find_tlp(tx_data[31:0]);
          b = find_tlp(tx_data[256+:32]);
          if (a != null && b != null) pair_seen[a.cls][b.cls]++;
        end
        for (int l = 0; l < Lanes; l++) begin
          int last;
          if (tx_sop[l]) begin
            Tlp t;
            if (open_tlp != null)
              fail($sformatf("start in lane %0d inside TLP %0d", l, open_tlp.id));
            t = find_tlp(tx_data[256*l+:32]);
            if (t == null) begin
              fail($sformatf("unknown TLP start %h", tx_data[256*l+:32]));
              continue;
            end
            open_tlp = t;
            open_dws.delete();
            start_tlp(t);
            beat_starts++;
          end
          if (open_tlp == null) begin
            if (tx_eop[l]) fail($sformatf("end in lane %0d outside a TLP", l));
            continue;
          end
          last = tx_eop[l] ? int'(tx_eop_dw[l]) : 7;
          for (int d = 0; d <= last; d++) open_dws.push_back(tx_data[256*l+32*d+:32]);
          if (tx_eop[l]) begin
            end_tlp(open_tlp, read_tags);
            open_tlp = null;
          end
        end
      end
      // sent reports, slot 0 the older read of the beat
      if (tx_valid && !tx_wait) begin
        starts_total += beat_starts;
        beats_total++;
      end
      for (int k = 0; k < Lanes; k++) begin
        if (rd_sent_valid[k] !== (read_tags.size() > k)) begin
          fail($sformatf("rd_sent_valid[%0d] %b with %0d reads ended", k, rd_sent_valid[k],
                         read_tags.size()));
        end else if (read_tags.size() > k && rd_sent_tag[k] !== read_tags[k]) begin
          fail($sformatf("rd_sent_tag[%0d] %0d, expected %0d", k, rd_sent_tag[k], read_tags[k]));
        end
      end

      // credit updates seen at this edge apply to later starts
      if (fc_limit_valid) apply_update(fc_limit);
    end

    // flow-control protocol error events
    if (rst_n && err.valid) begin
      if (err_expected == 0) fail("unexpected error event");
      else begin
        err_expected--;
        void'(err_due.pop_front());
        if (err.etype != ErrFcProtocol || err.has_hdr) fail("error event of the wrong kind");
      end
    end
    if (err_due.size() != 0 && cycle > err_due[0]) begin
      fail("flow-control protocol error not reported");
      void'(err_due.pop_front());
      err_expected--;
    end

    // function reset: P, NP and Msg TLPs not started may go, a partial completion must
    if (rst_n && fn_reset && !fn_reset_seen) begin
      if (trace) $display("[%0d] function reset", cycle);
      fn_reset_since = cycle;
      idle_seen = 1'b0;
      for (int c = 0; c < Classes; c++) begin
        for (int i = 0; i < pending[c].size(); i++) begin
          Tlp t;
          t = pending[c][i];
          if (t.started) continue;
          if (c != ClsCpl) t.droppable = 1'b1;
        end
      end
    end
    // after fn_idle the droppable TLPs are gone for good
    if (rst_n && fn_reset_seen && !fn_reset && idle_seen) begin
      for (int c = 0; c < Classes; c++) begin
        Tlp kept[$];
        kept.delete();
        for (int i = 0; i < pending[c].size(); i++) begin
          if (pending[c][i].droppable && !pending[c][i].started) begin
            pending[c][i].dropped = 1'b1;
            if (trace) $display("[%0d] TLP %0d taken as dropped", cycle, pending[c][i].id);
          end else kept.push_back(pending[c][i]);
        end
        pending[c] = kept;
      end
    end
    fn_reset_seen = rst_n && fn_reset;
    if (!fn_reset) idle_seen = 1'b0;
    if (rst_n && fn_reset && fn_idle) begin
      idle_seen = 1'b1;
      if (open_tlp != null && open_tlp.cls != ClsCpl)
        fail("fn_idle high while a TLP is partly sent");
    end
    if (rst_n && fn_reset && !idle_seen && cycle - fn_reset_since > 400) begin
      fail("fn_idle not reached under function reset");
      fn_reset_since = cycle;
    end

    // link reset drops everything and clears the credits
    if (rst_n && link_reset) begin
      for (int c = 0; c < Classes; c++) begin
        Tlp kept[$];
        kept.delete();
        while (pending[c].size() != 0) begin
          Tlp t;
          t = pending[c].pop_front();
          if (t == open_tlp) begin
            kept.push_back(t);
          end else begin
            t.droppable = 1'b1;
            t.dropped = 1'b1;
          end
        end
        pending[c] = kept;
      end
      // a link reset abandons the drain, so done may rise before the open TLP ends
      drain_open = 1'b0;
      init_seen = 1'b0;
      for (int t = 0; t < Types; t++) begin
        lim_h[t]  = 0;
        lim_d[t]  = 0;
        used_h[t] = 0;
        used_d[t] = 0;
      end
    end

    // drain mark: everything queued so far, this edge included
    if (rst_n && drain_mark) begin
      foreach (all_tlps[i]) begin
        if (all_tlps[i].queued) all_tlps[i].marked = 1'b1;
        else all_tlps[i].marked = 1'b0;
      end
      drain_open = 1'b1;
      drain_clear_since = -1;
    end else if (drain_open) begin
      if (drain_done) begin
        drain_open = 1'b0;
      end else if (marked_all_done()) begin
        if (drain_clear_since < 0) drain_clear_since = cycle;
        else if (cycle - drain_clear_since > DoneWindow) begin
          fail("drain_done not raised after every marked TLP ended");
          drain_open = 1'b0;
        end
      end
    end
  end

  // REPLAY WAIT
  bit hold_wait;  // a test holds the DLL in replay wait

  always @(posedge clk) begin
    tx_wait <= hold_wait || (int'($urandom_range(99)) < wait_pct);
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle - last_progress > watchdog_cycles) begin
      $fatal(1, "no TLP ended for %0d cycles", watchdog_cycles);
    end
  end

  // SCENARIO HELPERS
  task automatic reset_dut();
    rst_n = 1'b0;
    fn_reset = 1'b0;
    link_reset = 1'b1;
    cpl_abort = 1'b0;
    fc_limit_valid = 1'b0;
    fc_limit = '0;
    drain_mark = 1'b0;
    in_beat = '0;
    in_meta = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    link_reset <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wait_drained(int limit);
    int n;
    n = 0;
    while (n < limit) begin
      bit busy;
      busy = 1'b0;
      for (int c = 0; c < Classes; c++) begin
        if (source[c].size() != 0 || driving[c] != null || pending[c].size() != 0) busy = 1'b1;
      end
      if (!busy && open_tlp == null) break;
      @(posedge clk);
      n++;
    end
    if (n >= limit) begin
      fail("traffic did not drain");
      for (int c = 0; c < Classes; c++) begin
        $display("  class %0d: source %0d, driving %0d, pending %0d", c, source[c].size(),
                 driving[c] != null, pending[c].size());
        if (pending[c].size() != 0) begin
          $display("  head %0d whole %0d started %0d droppable %0d", pending[c][0].id,
                   pending[c][0].whole, pending[c][0].started, pending[c][0].droppable);
        end
      end
    end
  endtask

  function automatic int class_left(int c);
    int n;
    n = source[c].size() + ((driving[c] != null) ? 1 : 0);
    for (int i = 0; i < pending[c].size(); i++) if (!pending[c][i].done) n++;
    return n;
  endfunction

  task automatic mark_drain();
    @(posedge clk);
    drain_mark <= 1'b1;
    @(posedge clk);
    drain_mark <= 1'b0;
  endtask

  // The function reset lasts at least len cycles and until fn_idle, as a controller would hold it.
  task automatic pulse_fn_reset(int len);
    int n;
    @(posedge clk);
    fn_reset <= 1'b1;
    repeat (len) @(posedge clk);
    n = 0;
    while (!idle_seen && n < 2000) begin
      @(posedge clk);
      n++;
    end
    fn_reset <= 1'b0;
    @(posedge clk);
  endtask

  task automatic pulse_link_reset(int len);
    @(posedge clk);
    link_reset <= 1'b1;
    repeat (len) @(posedge clk);
    link_reset <= 1'b0;
    @(posedge clk);
  endtask

  // SCENARIOS
  task automatic run_random(int per_class);
    send_fc(40, 400, 8, 0, 0, 0);
    for (int i = 0; i < per_class; i++) begin
      for (int c = 0; c < Classes; c++) queue_tlp(c, rand_size(c), ($urandom_range(3) == 0));
    end
    while (class_left(
        ClsP
    ) + class_left(
        ClsNp
    ) + class_left(
        ClsCpl
    ) + class_left(
        ClsMsg
    ) != 0) begin
      repeat (rand_range(5, 60)) @(posedge clk);
      grant_more(rand_range(1, 12), rand_range(8, 200));
      if ($urandom_range(9) == 0) mark_drain();
    end
    wait_drained(2000);
  endtask

  task automatic run_order();
    // one 132-DW write fits the data credits, the next three wait
    send_fc(60, 40, 0, 0, 0, 0);
    for (int i = 0; i < 4; i++) queue_tlp(ClsP, 132, 1'b0);
    while (!all_tlps[3].queued) @(posedge clk);

    // MSI-X message behind the completion-queue writes
    queue_tlp(ClsMsg, 5, 1'b0);

    // a read waits for the writes, a completion with RO passes them, one without waits
    queue_tlp(ClsNp, 4, 1'b0);
    queue_tlp(ClsCpl, 4, 1'b1);
    repeat (200) @(posedge clk);
    if (!all_tlps[6].done) fail("RO completion held behind writes that lack credit");
    queue_tlp(ClsCpl, 4, 1'b0);
    repeat (100) @(posedge clk);
    if (all_tlps[4].started) fail("message passed writes that lack credit");
    if (all_tlps[5].started) fail("read passed writes that lack credit");
    if (all_tlps[7].started) fail("completion passed writes that lack credit");
    grant_more(8, 200);
    wait_drained(2000);

    // posted TLPs pass reads and completions that lack credit
    pulse_link_reset(3);
    send_fc(100, 2000, 1, 0, 1, 8);
    for (int i = 0; i < 6; i++) begin
      queue_tlp(ClsNp, 4, 1'b0);
      queue_tlp(ClsCpl, 20, 1'b0);
    end
    repeat (40) @(posedge clk);
    for (int i = 0; i < 10; i++) begin
      queue_tlp(ClsP, rand_size(ClsP), 1'b0);
      queue_tlp(ClsMsg, 4, 1'b0);
    end
    repeat (600) @(posedge clk);
    if (class_left(ClsP) + class_left(ClsMsg) != 0) fail("posted held behind reads or completions");
    if (class_left(ClsNp) != 5 || class_left(ClsCpl) != 5)
      fail("reads or completions beyond their credit");
    grant_more(20, 100);
    wait_drained(2000);
  endtask

  task automatic run_credit();
    // starvation of each type in turn with traffic in every class
    send_fc(2, 40, 2, 0, 2, 40);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 8; i++) begin
        for (int c = 0; c < Classes; c++) queue_tlp(c, rand_size(c), ($urandom_range(2) == 0));
      end
      for (int step = 0; step < 30; step++) begin
        repeat (rand_range(20, 120)) @(posedge clk);
        begin
          int v[6];
          // only the type of this round advances for a while, then all
          for (int t = 0; t < Types; t++) begin
            v[2*t]   = legal_h(t, (step > 10) ? 2 : 0);
            v[2*t+1] = legal_d(t, (step > 10) ? 40 : 0);
          end
          if (step <= 10) begin
            v[2*round]   = legal_h(round, 3);
            v[2*round+1] = legal_d(round, 60);
          end
          send_fc(v[0], v[1], v[2], v[3], v[4], v[5]);
        end
      end
      grant_more(60, 1500);
      wait_drained(4000);
    end

    // illegal update: 128 headers beyond consumed, ignored with an error
    repeat (20) @(posedge clk);
    begin
      int keep_h;
      keep_h = lim_h[0];
      send_fc((used_h[0] + 128) & 255, lim_d[0], lim_h[1], lim_d[1], lim_h[2], lim_d[2]);
      repeat (8) @(posedge clk);
      if (lim_h[0] != keep_h) fail("model took an illegal update");
      for (int i = 0; i < 5; i++) queue_tlp(ClsMsg, 4, 1'b0);
      repeat (100) @(posedge clk);
      send_fc(lim_h[0], (used_d[0] + 2048) & 4095, lim_h[1], lim_d[1], lim_h[2], lim_d[2]);
      repeat (8) @(posedge clk);
      grant_more(10, 100);
      wait_drained(2000);
    end

    // infinite credits after a link reset
    pulse_link_reset(4);
    send_fc(0, 0, 0, 0, 0, 0);
    for (int i = 0; i < 30; i++) begin
      for (int c = 0; c < Classes; c++) queue_tlp(c, rand_size(c), 1'b0);
    end
    wait_drained(6000);
  endtask

  task automatic run_reset();
    send_fc(0, 0, 0, 0, 0, 0);
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 12; i++) begin
        for (int c = 0; c < Classes; c++) queue_tlp(c, rand_size(c), ($urandom_range(3) == 0));
      end
      repeat (rand_range(20, 200)) @(posedge clk);
      if ($urandom_range(1) == 0) mark_drain();
      repeat (rand_range(0, 30)) @(posedge clk);
      if (round == 3) begin
        pulse_link_reset(rand_range(2, 6));
        send_fc(0, 0, 0, 0, 0, 0);
      end else begin
        // every other function reset lands inside a completion being written
        if (round % 2 == 0) begin
          int n;
          n = 0;
          for (int i = 0; i < 6; i++) queue_tlp(ClsCpl, 131, 1'b0);
          while (n < 400 && !(driving[ClsCpl] != null && beat_index[ClsCpl] > 0
                              && !(in_valid[ClsCpl] && in_ready[ClsCpl]))) begin
            @(posedge clk);
            n++;
          end
        end
        pulse_fn_reset(rand_range(60, 150));
        if (!idle_seen) fail("fn_idle not raised during function reset");
      end
      for (int c = 0; c < Classes; c++) source[c].delete();
      // an access in the first cycle after the reset ends
      queue_tlp(ClsCpl, 4, 1'b0);
      queue_tlp(ClsP, 20, 1'b0);
      wait_drained(4000);
      mark_drain();
      repeat (DoneWindow + 4) @(posedge clk);
      if (!drain_done) fail("drain_done low with nothing queued");
    end
  endtask

  task automatic run_perf();
    int     dws   [2];
    longint start;
    real    rate;
    send_fc(0, 0, 0, 0, 0, 0);
    gap_pct  = 0;
    wait_pct = 0;

    // BAR read completion latency into an idle arbiter
    repeat (10) @(posedge clk);
    queue_tlp(ClsCpl, 4, 1'b0);
    wait_drained(100);
    begin
      Tlp t;
      t = all_tlps[$];
      $display("FIGURE tx_arb_cpl_latency_cycles %0d", t.sop_out - t.sop_in);
      if (t.sop_out - t.sop_in > 3)
        fail($sformatf("completion latency %0d cycles", t.sop_out - t.sop_in));
    end

    // back-to-back posted writes
    dws[0] = 132;
    dws[1] = 68;
    for (int k = 0; k < 2; k++) begin
      repeat (10) @(posedge clk);
      first_sop_cycle = -1;
      payload_bytes   = 0;
      for (int i = 0; i < 40; i++) queue_tlp(ClsP, dws[k], 1'b0);
      wait_drained(2000);
      rate = real'(payload_bytes) / real'(last_eop_cycle - first_sop_cycle + 1);
      $display("FIGURE tx_arb_posted_%0ddw_bytes_per_cycle %0.1f", dws[k], rate);
      if (rate < 40.0) fail($sformatf("posted throughput %0.1f bytes per cycle", rate));
    end

    // share of the link among backlogged classes follows the quanta, with RO completions
    // so that no ordering rule holds a class back
    for (int phase = 0; phase < 2; phase++) begin
      int sent_dw[Classes];
      int other;
      int low;
      int high;
      int first_empty;
      other = (phase == 0) ? ClsP : ClsNp;
      for (int i = 0; i < 40; i++) begin
        queue_tlp(ClsCpl, 131, 1'b1);
        if (phase == 0) queue_tlp(ClsP, 132, 1'b0);
        else for (int j = 0; j < 10; j++) queue_tlp(ClsNp, 4, 1'b0);
      end
      repeat (30) @(posedge clk);
      first_empty = -1;
      while (first_empty < 0) begin
        @(posedge clk);
        if (class_left(ClsCpl) == 0 || class_left(other) == 0) first_empty = 1;
      end
      foreach (sent_dw[c]) sent_dw[c] = 0;
      foreach (all_tlps[i]) begin
        if (all_tlps[i].done && all_tlps[i].sop_out > cycle - 300) begin
          sent_dw[all_tlps[i].cls] += all_tlps[i].dw;
        end
      end
      $display("FIGURE tx_arb_share_dw_%s cpl %0d other %0d", (phase == 0) ? "p" : "np",
               sent_dw[ClsCpl], sent_dw[other]);
      // equal quanta for P and Cpl, and 32 against 160 DWs for NP
      low  = (phase == 0) ? 7 : 1;
      high = (phase == 0) ? 14 : 4;
      if (sent_dw[other] * 10 < sent_dw[ClsCpl] * low || sent_dw[other] * 10 > sent_dw[ClsCpl] * high) begin
        fail("share of the link does not follow the quanta");
      end
      wait_drained(6000);
    end

    // straddled starts with mixed classes and waits
    wait_pct = 20;
    lane1_starts = 0;
    for (int i = 0; i < 60; i++) begin
      queue_tlp(ClsCpl, rand_range(3, 40), 1'b0);
      queue_tlp(ClsP, rand_range(5, 40), 1'b0);
      queue_tlp(ClsNp, 4, 1'b0);
      queue_tlp(ClsMsg, 5, 1'b0);
    end
    wait_drained(4000);
    $display("FIGURE tx_arb_lane1_starts %0d", lane1_starts);
    if (lane1_starts == 0) fail("no TLP started in lane 1");
  endtask

  // Reads and short TLPs queued while no credit limit is known start two per beat once the
  // limits arrive. The header limit of step 4 lets exactly three reads go, and the data
  // limit of step 5 exactly one completion of two data credits, where a pair would need four.
  task automatic run_pairs();
    int  kinds;
    kinds = 7;
    gap_pct = 0;
    for (int kind = 0; kind < kinds; kind++) begin
      int  first;
      int  second;
      int  seen;
      longint starts0;
      longint beats0;
      real per_beat;
      string name;
      pulse_link_reset(3);
      foreach (pair_seen[a, b]) pair_seen[a][b] = 0;
      case (kind)
        0: begin
          name = "np_np";
          first = ClsNp;
          second = ClsNp;
          for (int i = 0; i < 8; i++) queue_tlp(ClsNp, rand_range(3, 4), 1'b0);
        end
        1: begin
          name = "cpl_cpl";
          first = ClsCpl;
          second = ClsCpl;
          for (int i = 0; i < 14; i++) queue_tlp(ClsCpl, 4, 1'b0);
        end
        2: begin
          name = "msg_np";
          first = ClsMsg;
          second = ClsNp;
          // reads stamped ahead of the messages, so neither waits for the other
          for (int i = 0; i < 6; i++) queue_tlp(ClsNp, 4, 1'b0);
          while (class_left(ClsNp) != 0 && !all_tlps[$].queued) @(posedge clk);
          for (int i = 0; i < 4; i++) queue_tlp(ClsMsg, rand_range(4, 5), 1'b0);
        end
        3: begin
          name = "np_cpl";
          first = ClsNp;
          second = ClsCpl;
          for (int i = 0; i < 8; i++) begin
            queue_tlp(ClsNp, 4, 1'b0);
            queue_tlp(ClsCpl, rand_range(3, 8), ($urandom_range(1) == 0));
          end
        end
        4: begin
          name = "np_exact";
          first = ClsNp;
          second = ClsNp;
          for (int i = 0; i < 8; i++) queue_tlp(ClsNp, 4, 1'b0);
        end
        6: begin
          name = "np_one_header";
          first = ClsNp;
          second = ClsNp;
          for (int i = 0; i < 2; i++) queue_tlp(ClsNp, rand_range(3, 4), 1'b0);
        end
        default: begin
          name = "cpl_data_exact";
          first = ClsCpl;
          second = ClsCpl;
          for (int i = 0; i < 6; i++) queue_tlp(ClsCpl, 8, 1'b0);
        end
      endcase
      // every TLP stored whole before the limits come
      repeat (60) @(posedge clk);
      starts0 = starts_total;
      beats0  = beats_total;
      // With waits on, the DLL holds every beat of the first step and lets one pass at a
      // time until a beat with two starts has been held.
      if (wait_pct != 0 && kind == 0) hold_wait <= 1'b1;
      if (kind == 4) send_fc(100, 2000, 3, 0, 100, 2000);
      else if (kind == 5) send_fc(100, 2000, 100, 0, 100, 3);
      else if (kind == 6) send_fc(100, 2000, 1, 0, 100, 2000);
      else send_fc(100, 2000, 100, 0, 100, 2000);
      if (wait_pct != 0 && kind == 0) begin
        int n;
        n = 0;
        while (n < 100 && held_pairs == 0) begin
          @(posedge clk);
          if (tx_valid && tx_wait && tx_sop != 2'b11) begin
            hold_wait <= 1'b0;
            @(posedge clk);
            hold_wait <= 1'b1;
          end
          n++;
        end
        hold_wait <= 1'b0;
      end
      repeat (60) @(posedge clk);
      per_beat = real'(starts_total - starts0) / real'(beats_total - beats0);
      seen = pair_seen[first][second] + pair_seen[second][first];
      $display("FIGURE tx_arb_pair_%s two_start_beats %0d short_tlps_per_beat %0.2f", name, seen,
               per_beat);
      // the data limit of step 5 leaves room for one completion, not a pair
      if (seen == 0 && kind != 5 && kind != 6) fail($sformatf("no beat with two starts for pair %s", name));
      if (kind == 4) begin
        if (class_left(ClsNp) != 5) fail($sformatf("%0d reads left, 5 expected", class_left(ClsNp)));
        grant_more(10, 0);
      end else if (kind == 6) begin
        if (seen != 0) fail("two reads in one beat with one header credit");
        if (class_left(ClsNp) != 1) fail($sformatf("%0d reads left, 1 expected", class_left(ClsNp)));
        grant_more(10, 0);
      end else if (kind == 5) begin
        if (class_left(ClsCpl) != 5) begin
          fail($sformatf("%0d completions left, 5 expected", class_left(ClsCpl)));
        end
        grant_more(10, 20);
      end else if (wait_pct == 0 && per_beat < 1.5) begin
        fail($sformatf("short TLPs per beat %0.2f while queued", per_beat));
      end
      wait_drained(2000);
    end
    if (wait_pct != 0 && held_pairs == 0) fail("no beat with two starts met tx_wait");
    $display("FIGURE tx_arb_held_two_start_beats %0d", held_pairs);
  endtask

  // A beat is held by the DLL until it has the shape of the round, then the link goes down
  // under the hold. Even rounds hold starts only, one of them a read, odd rounds the end of
  // an open TLP with a read starting behind it in lane 1.
  function automatic bit read_at(int lane);
    Tlp t;
    if (!tx_sop[lane]) return 1'b0;
    t = find_tlp(tx_data[256*lane+:32]);
    return (t != null) && t.is_read;
  endfunction

  task automatic run_link_down();
    int rounds;
    int found[2];
    rounds = 12;
    gap_pct = 0;
    found = '{0, 0};
    for (int round = 0; round < rounds; round++) begin
      int  n;
      bit  hit;
      pulse_link_reset(3);
      for (int i = 0; i < 6; i++) begin
        queue_tlp(ClsNp, rand_range(3, 4), 1'b0);
        queue_tlp(ClsP, rand_range(17, 24), 1'b0);
        queue_tlp(ClsCpl, rand_range(3, 20), 1'b1);
      end
      repeat (40) @(posedge clk);
      hold_wait <= 1'b1;
      send_fc(100, 2000, 100, 0, 100, 2000);
      n   = 0;
      hit = 1'b0;
      while (n < 400 && !hit) begin
        @(posedge clk);
        if (tx_valid && tx_wait) begin
          if (round % 2 == 0) hit = (open_tlp == null) && (read_at(0) || read_at(1));
          else hit = (open_tlp != null) && !tx_sop[0] && tx_eop[0] && read_at(1);
          if (!hit) begin
            hold_wait <= 1'b0;
            @(posedge clk);
            hold_wait <= 1'b1;
          end
        end
        n++;
      end
      if (hit) begin
        found[round%2]++;
        link_reset <= 1'b1;
        repeat (rand_range(1, 4)) @(posedge clk);
        hold_wait <= 1'b0;
        repeat (rand_range(4, 10)) @(posedge clk);
        link_reset <= 1'b0;
        @(posedge clk);
      end else begin
        hold_wait <= 1'b0;
      end
      send_fc(100, 2000, 100, 0, 100, 2000);
      wait_drained(2000);
    end
    if (found[0] == 0) fail("no held beat of starts only met link reset");
    if (found[1] == 0) fail("no held beat ending a TLP with a start behind it met link reset");
    $display("FIGURE tx_arb_link_down_held starts_only %0d end_and_start %0d", found[0], found[1]);
  endtask

  // MAIN
  initial begin
    int per_class;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    next_id = 0;
    posted_count = 0;
    first_sop_cycle = -1;
    drain_open = 1'b0;
    held_pairs = 0;
    hold_wait = 1'b0;
    starts_total = 0;
    beats_total = 0;
    fn_reset_seen = 1'b0;
    idle_seen = 1'b0;
    tx_wait = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    trace = $test$plusargs("trace");
    if (!$value$plusargs("wait_pct=%d", wait_pct)) wait_pct = 25;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("tlps=%d", per_class)) per_class = 150;
    watchdog_cycles = 5000;
    reset_dut();
    case (test_name)
      "random": run_random(per_class);
      "order":  run_order();
      "credit": run_credit();
      "reset":  run_reset();
      "perf":   run_perf();
      "pairs":  run_pairs();
      "link_down": run_link_down();
      default:  fail({"unknown test ", test_name});
    endcase
    repeat (20) @(posedge clk);
    foreach (all_tlps[i]) begin
      if (all_tlps[i].queued && !all_tlps[i].done && !all_tlps[i].droppable) begin
        fail($sformatf("TLP %0d of class %0d never sent", all_tlps[i].id, all_tlps[i].cls));
      end
    end
    $display("%0d TLPs sent, %0d errors", sent_count, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
