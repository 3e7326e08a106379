  // ====================================================================
  // PROBES
  // Port-level records for the review tests and figures, kept beside the
  // models and independent of them.

  typedef struct {
    logic [11:0] seq;
    longint      start;
    longint      stop;
    int unsigned bytes;  // payload bytes from the header
  } probe_tlp_t;

  typedef struct {
    longint      when;
    logic [31:0] body;
  } probe_dllp_t;

  typedef struct {
    longint      when;
    bit          nak_wanted;  // a Nak must follow (spec receive table)
  } probe_rx_end_t;

  // PHY transmit
  bit          probe_tx_open;
  bit          probe_tx_sop_now;  // a TLP start in this cycle's beat
  bit          probe_tx_acknak_now;
  bit          probe_tx_open_new;
  longint      probe_tx_open_start;
  logic [11:0] probe_tx_open_seq;
  int unsigned probe_tx_open_bytes;
  int unsigned probe_tx_new;  // new TLPs started on the PHY this link
  longint      probe_tx_last_end;
  logic [11:0] probe_tx_last_end_seq;
  probe_tlp_t  probe_new_q[$];  // new TLPs, completed
  probe_tlp_t  probe_replay_q[$];  // replayed TLP starts
  probe_dllp_t probe_dllp_tx_q[$];
  probe_tlp_t  probe_start_q[$];  // every TLP start, new or replayed

  // DLLP receive port
  longint      probe_nak_in_q[$];

  // PHY receive, with a receive model of its own
  bit          probe_rx_open;
  bit          probe_rx_open_up;
  logic [11:0] probe_rx_seq;
  logic [31:0] probe_rx_dws[$];
  logic [11:0] probe_rx_next;
  bit          probe_rx_nak_sched;
  probe_rx_end_t probe_rx_end_q[$];
  longint      probe_dup_q[$];  // ends of duplicates

  // TL receive
  longint      probe_tl_end_q[$];

  // TL transmit: open TLP and tx_wait inside it
  bit          probe_tl_open;
  int unsigned probe_tl_starts_up;
  int unsigned probe_wait_run;
  int unsigned probe_wait_worst;

  // Acks returned a fixed time after each new TLP
  int unsigned probe_ack_delay;
  probe_dllp_t probe_ack_q[$];

  // Own credits of the block as the partner sees them (DL-5)
  typedef struct {
    longint      ack;
    longint      base;
    int unsigned fc;
    bit          behind_tlp;
    logic [11:0] behind_seq;  // the TLP whose end the count waits for
    int unsigned excused;  // cycles carrying an Ack or Nak
  } dl5_due_t;
  bit          dl5_on;
  int unsigned dl5_mps_credits;
  int unsigned dl5_adv_hdr[3];
  int unsigned dl5_adv_data[3];
  int unsigned dl5_rcvd_hdr[3];
  int unsigned dl5_rcvd_data[3];
  int unsigned dl5_pending_fc[$];
  int unsigned dl5_pending_data[$];
  dl5_due_t    dl5_due_q[$];
  int unsigned dl5_required;
  int unsigned dl5_worst;

  // Link state of the previous edge, and closing beats at link down
  bit          probe_up_q;
  int unsigned probe_closing_beats;

  // Naks due after bad TLPs, with the cycle they count from
  typedef struct {
    longint base;
    bit          behind_tlp;  // a transmit TLP was in progress, base moves to its end
    logic [11:0] behind_seq;
    bit          replaceable;  // the missing TLP came since, an Ack may replace the Nak
  } probe_due_t;
  probe_due_t  probe_nak_due_q[$];
  int unsigned probe_nak_worst;
  int unsigned probe_nak_count;
  int unsigned probe_nak_replaced;

  function automatic int unsigned probe_payload_bytes(logic [31:0] dw0, logic [31:0] dw1);
    int unsigned length;
    logic [3:0] first_be;
    logic [3:0] last_be;
    if (!dw0[6]) return 0;
    length = {dw0[17:16], dw0[31:24]};
    if (length == 0) length = 1024;
    first_be = dw1[27:24];
    last_be = dw1[31:28];
    if (dw0[4:0] != 5'b00000) return 4 * length;
    if (length == 1) return $countones(first_be);
    return $countones(first_be) + $countones(last_be) + 4 * (length - 2);
  endfunction

  function automatic void probe_reset_link();
    probe_tx_open = 0;
    probe_tx_new = 0;
    probe_rx_open = 0;
    probe_rx_next = 0;
    probe_rx_nak_sched = 0;
    probe_rx_end_q.delete();
    probe_tl_end_q.delete();
    probe_tl_open = 0;
    probe_tl_starts_up = 0;
    probe_wait_run = 0;
    probe_ack_q.delete();
    probe_nak_due_q.delete();
    dl5_due_q.delete();
  endfunction

  function automatic void probe_phy_tx();
    bit beat_new;
    bit beat_replay;
    probe_tx_sop_now = 0;
    probe_tx_acknak_now = 0;
    beat_new = 0;
    beat_replay = 0;
    if (!(phy_tx_valid && phy_tx_ready && phy_link_up)) return;
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      if (!phy_tx_dllp[lane] && (phy_tx_sop[lane] ? (phy_tx_seq[lane] == 12'(probe_tx_new)) : probe_tx_open_new) &&
          (phy_tx_sop[lane] || probe_tx_open))
        beat_new = 1;
      else if (!phy_tx_dllp[lane] && (phy_tx_sop[lane] || probe_tx_open))
        beat_replay = 1;
      if (phy_tx_dllp[lane]) begin
        probe_dllp_tx_q.push_back('{when: cycle, body: phy_tx_data[256*lane+:32]});
        if (phy_tx_data[256*lane+:8] == 8'h00 || phy_tx_data[256*lane+:8] == 8'h10) probe_tx_acknak_now = 1;
        if (phy_tx_data[256*lane+:8] == 8'h10 && probe_nak_due_q.size() > 0) begin
          probe_due_t due;
          due = probe_nak_due_q.pop_front();
          if (!due.behind_tlp && cycle - due.base > probe_nak_worst) probe_nak_worst = cycle - due.base;
          probe_nak_count++;
        end
        if (phy_tx_data[256*lane+:8] == 8'h00)
          while (probe_nak_due_q.size() > 0 && probe_nak_due_q[0].replaceable) begin
            void'(probe_nak_due_q.pop_front());
            probe_nak_replaced++;
          end
        dl5_dllp(phy_tx_data[256*lane+:32]);
        continue;
      end
      if (phy_tx_sop[lane]) begin
        probe_tx_sop_now = 1;
        probe_tx_open = 1;
        probe_tx_open_start = cycle;
        probe_tx_open_seq = phy_tx_seq[lane];
        probe_tx_open_new = (phy_tx_seq[lane] == 12'(probe_tx_new));
        probe_tx_open_bytes = probe_payload_bytes(phy_tx_data[256*lane+:32],
                                                  phy_tx_data[256*lane+32+:32]);
        probe_start_q.push_back('{seq: phy_tx_seq[lane], start: cycle, stop: 0, bytes: 0});
        if (probe_tx_open_new) probe_tx_new++;
        else probe_replay_q.push_back('{seq: phy_tx_seq[lane], start: cycle, stop: 0, bytes: 0});
      end
      if (phy_tx_eop[lane] && probe_tx_open) begin
        probe_tx_open = 0;
        probe_tx_last_end = cycle;
        probe_tx_last_end_seq = probe_tx_open_seq;
        if (probe_tx_open_new) begin
          probe_new_q.push_back('{seq: probe_tx_open_seq, start: probe_tx_open_start, stop: cycle,
                                  bytes: probe_tx_open_bytes});
          if (probe_ack_delay > 0)
            probe_ack_q.push_back('{when: cycle + probe_ack_delay - link.latency_min,
                                    body: dllp_acknak(0, probe_tx_open_seq)});
        end
      end
    end
    if (beat_new && beat_replay) tb_fail("a new and a replayed TLP share a beat on the PHY");
  endfunction

  function automatic void probe_dllp_rx();
    for (int k = 0; k < DllDllpSlots; k++) begin
      if (!phy_dllp_valid[k] || phy_dllp_crc[k] != dllp_crc(phy_dllp_data[k])) continue;
      if (phy_dllp_data[k][7:0] == 8'h10 && dl_active) probe_nak_in_q.push_back(cycle);
    end
  endfunction

  // Receive decisions as in the specification's table of TLP checks
  function automatic void probe_rx_decide(logic [31:0] dws[$], logic [11:0] seq, bit bad);
    probe_rx_end_t entry;
    logic [31:0] body[$];
    entry.when = cycle;
    entry.nak_wanted = 0;
    if (!bad && dws.size() >= 2) begin
      body = dws[0:dws.size()-2];
      if (tlp_lcrc(seq, body) !== dws[dws.size()-1]) begin
        entry.nak_wanted = !probe_rx_nak_sched;
        probe_rx_nak_sched = 1;
      end else if (seq == probe_rx_next) begin
        probe_rx_next++;
        probe_rx_nak_sched = 0;
        foreach (probe_nak_due_q[k]) probe_nak_due_q[k].replaceable = 1;
      end else if (seq_dist(probe_rx_next, seq) >= 1 && seq_dist(probe_rx_next, seq) <= 2048) begin
        probe_dup_q.push_back(cycle);
      end else if (!(seq_dist(probe_rx_next, seq) >= 1 && seq_dist(probe_rx_next, seq) <= 2048)) begin
        entry.nak_wanted = !probe_rx_nak_sched;
        probe_rx_nak_sched = 1;
      end
    end
    probe_rx_end_q.push_back(entry);
    if (entry.nak_wanted)
      probe_nak_due_q.push_back('{base: cycle, behind_tlp: probe_tx_open, behind_seq: probe_tx_open_seq,
                                  replaceable: 0});
  endfunction

  function automatic void probe_phy_rx();
    if (!phy_rx_valid || !phy_link_up) return;
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      if (phy_rx_sop[lane]) begin
        probe_rx_open = 1;
        probe_rx_open_up = fc_link_up;
        probe_rx_seq = phy_rx_seq[lane];
        probe_rx_dws.delete();
      end
      if (!probe_rx_open) continue;
      for (int k = 0; k < (phy_rx_eop[lane] ? phy_rx_eop_dw[lane] + 1 : DllLaneDw); k++)
        probe_rx_dws.push_back(phy_rx_data[32*(DllLaneDw*lane+k)+:32]);
      if (phy_rx_eop[lane]) begin
        probe_rx_open = 0;
        if (probe_rx_open_up && fc_link_up) probe_rx_decide(probe_rx_dws, probe_rx_seq, phy_rx_bad[lane]);
      end
    end
  endfunction

  function automatic void probe_tl();
    if (rx_valid && fc_link_up)
      for (int unsigned lane = 0; lane < DllLanes; lane++) if (rx_eop[lane]) probe_tl_end_q.push_back(cycle);

    // TL transmit: tx_wait inside an open TLP whose start is already on the PHY
    if (fc_link_up && probe_tl_open && tx_valid && tx_wait && phy_tx_ready &&
        probe_tx_new >= probe_tl_starts_up) begin
      probe_wait_run++;
      if (probe_wait_run > probe_wait_worst) probe_wait_worst = probe_wait_run;
    end else begin
      probe_wait_run = 0;
    end
    if (tx_valid && !tx_wait) begin
      for (int unsigned lane = 0; lane < DllLanes; lane++) begin
        if (tx_sop[lane]) begin
          probe_tl_open = 1;
          if (fc_link_up) probe_tl_starts_up++;
        end
        if (tx_eop[lane]) probe_tl_open = 0;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (settled && probe_up_q && !fc_link_up && rx_valid) begin
      probe_closing_beats++;
      if (rx_eop != 2'b01 || rx_discard != 2'b01 || rx_eop_dw[0] != 3'd0 || rx_sop != 2'b00)
        tb_fail($sformatf("closing beat at link down: sop %b eop %b discard %b eop_dw %0d",
                          rx_sop, rx_eop, rx_discard, rx_eop_dw[0]));
    end
    if (!settled || !fc_link_up) begin
      probe_reset_link();
    end else begin
      if (!probe_up_q) probe_reset_link();
      probe_phy_tx();
      probe_dllp_rx();
      probe_phy_rx();
      probe_tl();
      dl5_cycle();
      foreach (probe_nak_due_q[k])
        if (probe_nak_due_q[k].behind_tlp && probe_tx_last_end == cycle &&
            probe_tx_last_end_seq == probe_nak_due_q[k].behind_seq) begin
          probe_nak_due_q[k].behind_tlp = 0;
          probe_nak_due_q[k].base = cycle;
        end
      while (probe_ack_q.size() > 0 && probe_ack_q[0].when <= cycle) begin
        probe_dllp_t a;
        a = probe_ack_q.pop_front();
        if (dl_active) partner.inject_dllp(a.body);
      end
    end
    probe_up_q = settled && fc_link_up;
  end

  // ====================================================================
  // HELPERS

  // Memory write TLP of a 32-bit address, payload bytes [addr, addr + len)
  function automatic tb_tlp mwr32(logic [31:0] addr, int unsigned len);
    tb_tlp t;
    int unsigned first_dw;
    int unsigned last_dw;
    int unsigned length;
    logic [3:0] first_be;
    logic [3:0] last_be;
    int unsigned fc;
    int unsigned data;
    first_dw = addr >> 2;
    last_dw = (addr + len - 1) >> 2;
    length = last_dw - first_dw + 1;
    first_be = 4'hf << addr[1:0];
    last_be = 4'hf >> (3 - 32'((addr + len - 1) % 4));
    if (length == 1) begin
      first_be = first_be & last_be;
      last_be = 4'h0;
    end
    t = new();
    t.id = rm.taken_total + tl_gen_q.size() + 1;
    t.dws.push_back({8'(length), 6'b0, 2'(length >> 8), 8'h00, 8'h40});
    t.dws.push_back({last_be, first_be, 8'h00, 8'h00, 8'h01});
    t.dws.push_back({addr[7:2], 2'b00, addr[15:8], addr[23:16], addr[31:24]});
    for (int k = 0; k < length; k++) t.dws.push_back($urandom);
    header_credits(t.dws[0], fc, data);
    t.fc = fc;
    t.data_credits = data;
    return t;
  endfunction

  // A write of len bytes split at MPS and 4 KB boundaries, as the TL splits it
  function automatic void queue_write(logic [31:0] addr, int unsigned len, int unsigned mps_bytes);
    while (len > 0) begin
      int unsigned piece;
      piece = mps_bytes - (addr % mps_bytes);
      if (piece > len) piece = len;
      tl_gen_q.push_back(mwr32(addr, piece));
      addr += piece;
      len -= piece;
    end
  endfunction

  // 64-byte completion from the partner
  function automatic tb_tlp cpld64(int unsigned tag);
    tb_tlp t;
    int unsigned fc;
    int unsigned data;
    t = new();
    t.id = 32'h8000_0000 + partner.tlps_sent + partner.tl_tx_q.size();
    t.dws.push_back({8'd16, 8'h00, 8'h00, 8'h4a});
    t.dws.push_back({8'd64, 8'h00, 8'h00, 8'h08});
    t.dws.push_back({8'h00, 8'(tag), 8'h00, 8'h01});
    for (int k = 0; k < 16; k++) t.dws.push_back($urandom);
    header_credits(t.dws[0], fc, data);
    t.fc = fc;
    t.data_credits = data;
    return t;
  endfunction

  function automatic void figure(string name, real value, string unit, string requirement);
    $display("FIGURE %s %0.2f %s (required %s)", name, value, unit, requirement);
  endfunction

  // Waits for a TLP start of at least min_dw DWs on the PHY transmit port
  task automatic wait_long_start(int unsigned min_dw, int unsigned limit, string what);
    longint begin_cycle;
    begin_cycle = cycle;
    while (1) begin
      @(posedge clk);
      if (phy_tx_valid && phy_tx_ready &&
          ((phy_tx_sop[0] && phy_tx_len[0] >= min_dw) || (phy_tx_sop[1] && phy_tx_len[1] >= min_dw)))
        break;
      if (cycle - begin_cycle > limit) begin
        tb_fail({"timed out waiting for ", what});
        break;
      end
    end
  endtask

  // ====================================================================
  // DL-1: transmit path while a TLP is open at the TL

  task automatic dl1_check_wait(string what);
    $display("FIGURE dll_%s_wait_inside_tlp %0d cycles", what, probe_wait_worst);
    require(probe_wait_worst <= 16,
            $sformatf("tx_wait high %0d cycles in a row inside a TLP already started on the PHY",
                      probe_wait_worst));
  endtask

  function automatic hnt_dll_cfg_t dl1_cfg();
    hnt_dll_cfg_t c;
    c = base_cfg();
    c.mps = 3'd2;  // 512 bytes
    c.replay_limit = 16'd20000;
    return c;
  endfunction

  // A Nak arrives while the first lanes of a 512-byte write are on the PHY
  // and the rest is still coming from the TL.
  task automatic test_dl1_nak_mid_write();
    int unsigned open_at_tl;
    partner.init_hdr = '{0, 32, 0};
    partner.init_data = '{0, 256, 0};
    link.latency_min = 2;
    link.latency_max = 2;
    tl_tx_idle_pct = 0;
    tl_tx_pack2_pct = 100;
    start(dl1_cfg());
    expect_no_timeout = 0;
    open_at_tl = 0;
    for (int round = 0; round < 6; round++) begin
      int unsigned replays;
      logic [11:0] open_seq;
      logic [11:0] first_seq;
      queue_tl(12, 2);
      partner.acks_on = 0;
      first_seq = 12'(rm.taken_total);
      // the third write of the round, with two before it unacknowledged
      do begin
        wait_long_start(100, 3000, "a 512-byte write on the PHY");
        open_seq = phy_tx_sop[1] ? phy_tx_seq[1] : phy_tx_seq[0];
      end while (seq_dist(open_seq, first_seq) < 2 && cycle < cycle_limit - 1000);
      if (probe_tl_open) open_at_tl++;
      replays = rm.replays_seen;
      if (round % 2 == 0) partner.inject_dllp(dllp_acknak(1, rm.ackd));
      else partner.inject_dllp(dllp_acknak(1, 12'(open_seq - 1)));
      `WAIT_FOR(rm.replays_seen > replays, 3000, "the replay after the Nak")
      partner.acks_on = 1;
      drain(20000);
    end
    $display("FIGURE dll_nak_mid_write_rounds_with_tl_open %0d of 6", open_at_tl);
    require(open_at_tl >= 3, "the TL inside the write when its start was on the PHY");
    dl1_check_wait("nak");
    min_checks = 72;
  endtask

  // REPLAY_TIMER expires while a 512-byte write is half on the PHY
  task automatic test_dl1_timer_mid_write();
    hnt_dll_cfg_t c;
    int unsigned mid_tlp;
    partner.init_hdr = '{0, 32, 0};
    partner.init_data = '{0, 256, 0};
    tl_tx_idle_pct = 0;
    tl_tx_pack2_pct = 100;
    c = dl1_cfg();
    c.replay_limit = 16'd150;
    start(c);
    expect_no_timeout = 0;
    retrain_recovery = 0;
    mid_tlp = 0;
    for (int round = 0; round < 4; round++) begin
      int unsigned seen;
      link.dut_acknak_drop = 1;
      queue_tl(40, 2);
      seen = timeout_cycles.size();
      // count expiries that fall inside a new TLP open at both ports
      for (int k = 0; k < 3000 && timeout_cycles.size() < seen + 3; k++) begin
        @(posedge clk);
        if (err_event[DllErrReplayTimeout] && probe_tx_open && probe_tx_open_new && probe_tl_open)
          mid_tlp++;
      end
      link.dut_acknak_drop = 0;
      drain(30000);
    end
    $display("FIGURE dll_timer_mid_write_expiries %0d", mid_tlp);
    require(mid_tlp >= 1, $sformatf("%0d timer expiries inside an open write", mid_tlp));
    dl1_check_wait("timer");
    min_checks = 160;
  endtask

  // The replay buffer runs out of room while 512-byte writes keep coming
  task automatic test_dl1_ring_mid_write();
    partner.init_hdr = '{0, 32, 0};
    partner.init_data = '{0, 256, 0};
    tl_tx_idle_pct = 0;
    tl_tx_pack2_pct = 100;
    ring_check_on = 1;
    start(dl1_cfg());
    for (int round = 0; round < 3; round++) begin
      int unsigned last;
      int unsigned sent;
      partner.acks_on = 0;
      sent = rm.sent_new;
      queue_tl(60, 2);
      `WAIT_FOR(rm.sent_new >= sent + 10, 3000, "writes on the PHY")
      last = rm.sent_new;
      while (cycle < cycle_limit - 20000) begin
        wait_cycles(200);
        if (rm.sent_new == last) break;
        last = rm.sent_new;
      end
      $display("FIGURE dll_ring_mid_write_unacked_lanes %0d", rm.unacked_lanes());
      require(rm.unacked_lanes() >= 512 - 4 * 17, $sformatf("ring filled, %0d lanes unacknowledged",
                                                            rm.unacked_lanes()));
      require(!probe_tl_open || probe_tx_new < probe_tl_starts_up,
              "no TLP left open at the TL at the stall once its start was on the PHY");
      // Acks come back one TLP at a time, so room frees while a write is open
      for (int k = 0; k < 40; k++) begin
        if (seq_dist(12'(rm.sent_new - 1), rm.ackd) >= 1) partner.inject_dllp(dllp_acknak(0, 12'(rm.ackd + 1)));
        wait_cycles($urandom_range(12, 3));
      end
      partner.acks_on = 1;
      drain(40000);
    end
    dl1_check_wait("ring");
    min_checks = 180;
  endtask

  // ====================================================================
  // DL-2: Nak at ACKD_SEQ

  task automatic dl2_check_no_protocol_error();
    require(rm.seen_err[DllErrDlProtocol] == 0,
            $sformatf("%0d Data Link Protocol Errors", rm.seen_err[DllErrDlProtocol]));
  endtask

  // All TLPs acknowledged, a pause, then the next TLP is corrupted and the
  // partner answers Nak ACKD_SEQ.
  task automatic test_dl2_nak_ackd_pause();
    hnt_dll_cfg_t c;
    c = base_cfg();
    c.replay_limit = 16'd20000;
    start(c);
    expect_no_timeout = 0;
    for (int round = 0; round < 5; round++) begin
      int unsigned replays;
      int unsigned naks;
      longint begin_cycle;
      traffic(20 + 40 * round, 10, 0);
      wait_cycles(300);
      replays = rm.replays_seen;
      naks = partner.naks_out;
      link.partner_tlp_corrupt_pct = 100;
      queue_tl(1, 1);
      begin_cycle = cycle;
      `WAIT_FOR(partner.naks_out > naks, 500, "the partner's Nak")
      link.partner_tlp_corrupt_pct = 0;
      `WAIT_FOR(rm.replays_seen > replays, 500, "the replay after the Nak at ACKD_SEQ")
      require(cycle - begin_cycle < 1000, "replay long before the replay timer");
      drain(5000);
    end
    dl2_check_no_protocol_error();
    min_checks = 400;
  endtask

  // The first TLP after link up is corrupted: Nak 4095
  task automatic test_dl2_nak_first_tlp();
    hnt_dll_cfg_t c;
    c = base_cfg();
    c.replay_limit = 16'd20000;
    start(c);
    expect_no_timeout = 0;
    for (int round = 0; round < 3; round++) begin
      int unsigned replays;
      int unsigned naks;
      require(rm.taken.size() == 0, "no TLP sent since link up");
      replays = rm.replays_seen;
      naks = partner.naks_out;
      link.partner_tlp_corrupt_pct = 100;
      queue_tl(1, 1);
      `WAIT_FOR(partner.naks_out > naks, 500, "the partner's Nak 4095")
      link.partner_tlp_corrupt_pct = 0;
      `WAIT_FOR(rm.replays_seen > replays, 500, "the replay of TLP 0")
      traffic(30, 30, 0);
      link_down();
      link_up_wait();
    end
    dl2_check_no_protocol_error();
    min_checks = 100;
  endtask

  // Repeated Acks at ACKD_SEQ while a replay runs
  task automatic test_dl2_acks_in_replay();
    hnt_dll_cfg_t c;
    c = base_cfg();
    c.mps = 3'd2;
    c.replay_limit = 16'd20000;
    partner.init_data = '{2047, 256, 0};
    start(c);
    expect_no_timeout = 0;
    for (int round = 0; round < 4; round++) begin
      int unsigned replays;
      partner.acks_on = 0;
      queue_tl(25, 2);
      `WAIT_FOR(rm.sent_new >= 25 * (round + 1), 5000, "25 TLPs sent")
      replays = rm.replays_seen;
      partner.inject_dllp(dllp_acknak(1, rm.ackd));
      `WAIT_FOR(rm.replays_seen > replays, 500, "the replay")
      for (int k = 0; k < 12; k++) begin
        partner.inject_dllp(dllp_acknak(0, rm.ackd));
        wait_cycles(3);
      end
      partner.acks_on = 1;
      drain(20000);
    end
    dl2_check_no_protocol_error();
    // TLPs acknowledged during a replay may be skipped, so only one replay a round is certain
    require(rm.replays_seen >= 4, "replays ran");
    min_checks = 100;
  endtask

  // ====================================================================
  // DL-3: link down and rst_n in mid-TLP

  task automatic test_dl3_down_rx_mid();
    hnt_dll_cfg_t c;
    int unsigned closed;
    c = base_cfg();
    c.mps = 3'd2;
    tl_alloc_init_hdr = '{64, 16, 0};
    tl_alloc_init_data = '{1024, 16, 0};
    link.dut_idle_pct = 20;
    start(c);
    closed = 0;
    for (int round = 0; round < 4; round++) begin
      queue_partner(40, 2);
      queue_tl(20, 0);
      `WAIT_FOR(rxo_open && rm.rx_delivered > 3, 5000, "a TLP open at the TL receive port")
      if (rxo_open) closed++;
      link_down();
      link_up_wait();
      traffic(30, 30, 0);
    end
    drain();
    require(probe_closing_beats >= closed, $sformatf("%0d closing beats for %0d open TLPs",
                                                   probe_closing_beats, closed));
    min_checks = 200;
  endtask

  task automatic test_dl3_down_tx_mid();
    hnt_dll_cfg_t c;
    int unsigned dropped;
    c = base_cfg();
    c.mps = 3'd2;
    partner.init_data = '{2047, 256, 0};
    tl_tx_idle_pct = 0;
    start(c);
    for (int round = 0; round < 4; round++) begin
      queue_tl(40, 2);
      `WAIT_FOR(probe_tl_open && tx_cur != null && rm.sent_new > 4, 5000, "a write open at the TL")
      dropped = tl_tx_dropped;
      link_down(40);
      // the tail of the open TLP is taken and dropped
      require(!(tx_valid && tx_wait), "no beat held under tx_wait while the link is down");
      link_up_wait();
      traffic(30, 30, 0);
    end
    drain();
    require(rm.lost_tx > 0, "TLPs lost at link down");
    min_checks = 200;
  endtask

  // Link down around the PHY beat that holds a TLP's LCRC, at offsets -2 to +4
  task automatic test_dl3_down_held_end();
    hnt_dll_cfg_t c;
    c = base_cfg();
    link.dut_idle_pct = 30;
    start(c);
    for (int offset = -2; offset <= 4; offset++) begin
      queue_partner(60, 0);
      queue_tl(10, 0);
      `WAIT_FOR(rm.rx_delivered > 5 && phy_rx_valid && phy_rx_eop != 0, 5000, "a PHY end beat")
      if (offset < 0) begin
        // two cycles ahead of the next end beat: wait for a start instead
        `WAIT_FOR(phy_rx_valid && phy_rx_sop != 0 && phy_rx_eop == 0, 2000, "a PHY start beat")
      end else begin
        wait_cycles(offset);
      end
      link_down();
      require(!rxo_open, "nothing left open at the TL after link down");
      link_up_wait();
      traffic(20, 20, 0);
    end
    drain();
    min_checks = 150;
  endtask

  // rst_n of the block alone with TLPs open at both TL ports, then a
  // transfer in the first cycle after it
  task automatic test_dl3_rst_mid();
    hnt_dll_cfg_t c;
    c = base_cfg();
    c.mps = 3'd2;
    partner.init_data = '{2047, 256, 0};
    tl_alloc_init_hdr = '{64, 16, 0};
    tl_alloc_init_data = '{1024, 16, 0};
    start(c);
    for (int round = 0; round < 3; round++) begin
      queue_tl(40, 2);
      queue_partner(40, 2);
      `WAIT_FOR(probe_tl_open && rxo_open, 8000, "TLPs open at both TL ports")
      rst_n <= 0;
      partner.link_down();
      link.flush();
      wait_cycles(3);
      rm.new_epoch();
      rm.rx_q.delete();
      rxo_open = 0;
      pred_cur = null;
      fc_model_reset();
      tl_alloc_reset();
      mon_open = 0;
      mon_ack_seen = 0;
      ack_wait_q.delete();
      rst_n <= 1;
      wait_cycles(2);
      // third edge: tx_wait must be low (outside DL_Up every beat is taken)
      cfg <= c;
      cfg_req <= 1;
      @(posedge clk);
      require(!tx_wait, "tx_wait low in the first cycle after rst_n");
      while (!cfg_ack) @(posedge clk);
      cfg_req <= 0;
      link_up_wait();
      traffic(30, 30, 0);
    end
    drain();
    min_checks = 150;
  endtask

  // ====================================================================
  // DL-4: eight DLLPs a cycle

  task automatic test_dl4_eight_dllps();
    int unsigned bursts;
    logic [11:0] last_nak;
    start(base_cfg());
    expect_no_timeout = 0;
    link.dut_dllp_burst_pct = 100;
    link.latency_min = 4;
    link.latency_max = 4;
    queue_tl(600, 0);
    queue_partner(300, 0);
    bursts = 0;
    partner.acks_on = 0;
    last_nak = rm.ackd;
    for (int k = 0; k < 1500; k++) begin
      @(posedge clk);
      if (!dl_active || partner.state != PartnerActive) continue;
      for (int slot = 0; slot < DllDllpSlots; slot++) begin
        int unsigned pick;
        logic [11:0] newest;
        // the newest TLP on the PHY: a valid number whenever the DLLP arrives
        newest = (rm.sent_new == 0) ? rm.ackd : 12'(rm.sent_new - 1);
        pick = $urandom_range(19, 0);
        // a Nak only with progress, so that REPLAY_NUM never rolls over
        if (pick == 6 && newest == last_nak) pick = 0;
        case (pick)
          0, 1, 2, 3, 4, 5: partner.inject_dllp(dllp_acknak(0, newest));
          6: begin
            partner.inject_dllp(dllp_acknak(1, newest));
            last_nak = newest;
          end
          7, 8, 9, 10: begin
            logic [1:0] hs, ds;
            logic [7:0] hfc;
            logic [11:0] dfc;
            int unsigned t;
            t = $urandom_range(2, 0);
            partner.own_fields(t, hs, hfc, ds, dfc);
            partner.inject_dllp(dllp_fc(KindUpdate, t, hs, hfc, ds, dfc));
          end
          11, 12: begin
            logic [1:0] hs, ds;
            logic [7:0] hfc;
            logic [11:0] dfc;
            int unsigned t;
            t = $urandom_range(2, 0);
            partner.own_fields(t, hs, hfc, ds, dfc);
            partner.inject_dllp(dllp_fc($urandom_range(1, 0) ? KindInit1 : KindInit2, t, hs, hfc, ds,
                                        dfc));
          end
          13: partner.inject_dllp(dllp_feature(1, 23'h1));
          14: partner.inject_dllp(dllp_acknak(0, newest), 1);
          15: partner.inject_dllp(32'h0000_0031);  // NOP
          default: partner.inject_dllp(dllp_acknak(0, newest));
        endcase
      end
      bursts++;
    end

    // End state: ACKD_SEQ of the block equals the model's, seen through the
    // first TLP a Nak at the model's ACKD_SEQ replays
    partner.acks_on = 1;
    drain();
    partner.acks_on = 0;
    begin
      logic [11:0] seqs[$];
      logic [11:0] next;
      longint from;
      next = 12'(rm.ackd + 1);
      queue_tl(3, 1);
      `WAIT_FOR(rm.sent_new == rm.taken.size() && tl_gen_q.size() == 0 && !probe_tx_open, 2000,
                "three TLPs sent after the bursts")
      from = cycle;
      partner.inject_dllp(dllp_acknak(1, rm.ackd));
      wait_cycles(60);
      starts_from(from, seqs);
      require(seqs.size() >= 3 && seqs[0] == next,
              $sformatf("replay from the model's ACKD_SEQ + 1 = %0d:%s", next, show_seqs(seqs)));
    end
    partner.acks_on = 1;
    drain();
    require(pk_full_slots > 1000, $sformatf("cycles with eight DLLPs: %0d", pk_full_slots));
    require(rm.exp_err[DllErrBadDllp] > 0, "bad DLLPs in the bursts");
    min_checks = 900;
  endtask

  // ====================================================================
  // DL-5: required UpdateFC ahead of new TLPs

  // At each fc_update_ack in DL_Active, a type whose UpdateFC is required
  // (header credits left zero, or data credits left below MPS) must have its
  // UpdateFC on the PHY within 8 cycles, counted after the rest of a TLP in
  // progress.
  function automatic void dl5_dllp(logic [31:0] body);
    dllp_t d;
    if (!dl5_on) return;
    d = dllp_decode(body);
    if (!(d.kind inside {KindInit1, KindInit2, KindUpdate})) return;
    if (d.kind != KindUpdate) begin
      dl5_adv_hdr[d.fc] = d.hdr_fc;
      dl5_adv_data[d.fc] = d.data_fc;
      return;
    end
    foreach (dl5_due_q[k])
      if (dl5_due_q[k].fc == d.fc) begin
        if (!dl5_due_q[k].behind_tlp && cycle - dl5_due_q[k].base - dl5_due_q[k].excused > dl5_worst)
          dl5_worst = cycle - dl5_due_q[k].base - dl5_due_q[k].excused;
        dl5_due_q.delete(k);
        break;
      end
  endfunction

  function automatic void dl5_cycle();
    int unsigned alloc_hdr[3];
    int unsigned alloc_data[3];
    if (!dl5_on) return;

    // credits received, from the TLPs delivered undiscarded
    if (rx_valid) begin
      for (int unsigned lane = 0; lane < DllLanes; lane++) begin
        if (rx_sop[lane]) begin
          int unsigned fc, data;
          header_credits(rx_data[256*lane+:32], fc, data);
          dl5_pending_fc.push_back(fc);
          dl5_pending_data.push_back(data);
        end
        if (rx_eop[lane] && dl5_pending_fc.size() > 0) begin
          int unsigned fc, data;
          fc = dl5_pending_fc.pop_front();
          data = dl5_pending_data.pop_front();
          if (!rx_discard[lane]) begin
            dl5_rcvd_hdr[fc] = (dl5_rcvd_hdr[fc] + 1) % 256;
            dl5_rcvd_data[fc] = (dl5_rcvd_data[fc] + data) % 4096;
          end
        end
      end
    end

    // A TLP in progress at the acknowledge, or starting up to two cycles
    // after it, and Acks and Naks due, are not counted.
    foreach (dl5_due_q[k]) begin
      if (probe_tx_sop_now && cycle <= dl5_due_q[k].ack + 2) begin
        if (probe_tx_open) begin
          dl5_due_q[k].behind_tlp = 1;
          dl5_due_q[k].behind_seq = probe_tx_open_seq;
        end else begin
          dl5_due_q[k].behind_tlp = 0;
          dl5_due_q[k].base = cycle;
        end
      end
      if (dl5_due_q[k].behind_tlp && probe_tx_last_end == cycle &&
          probe_tx_last_end_seq == dl5_due_q[k].behind_seq) begin
        dl5_due_q[k].behind_tlp = 0;
        dl5_due_q[k].base = cycle;
      end
      if (!dl5_due_q[k].behind_tlp && probe_tx_acknak_now && cycle > dl5_due_q[k].base)
        dl5_due_q[k].excused++;
    end

    if (dl_active && fc_update_ack) begin
      alloc_hdr = '{fc_alloc.ph, fc_alloc.nph, fc_alloc.cplh};
      alloc_data = '{fc_alloc.pd, fc_alloc.npd, fc_alloc.cpld};
      for (int unsigned t = 0; t < 3; t++) begin
        int unsigned hdr_left;
        int unsigned data_left;
        if (alloc_hdr[t] == dl5_adv_hdr[t] && alloc_data[t] == dl5_adv_data[t]) continue;
        hdr_left = (dl5_adv_hdr[t] - dl5_rcvd_hdr[t]) % 256;
        data_left = (dl5_adv_data[t] - dl5_rcvd_data[t]) % 4096;
        if ((tl_alloc_init_hdr[t] != 0 && hdr_left == 0) ||
            (tl_alloc_init_data[t] != 0 && data_left < dl5_mps_credits)) begin
          dl5_due_q.push_back('{ack: cycle, base: cycle, fc: t, behind_tlp: probe_tx_open,
                                behind_seq: probe_tx_open_seq, excused: 0});
          dl5_required++;
        end
        // the UpdateFC formed now is the last advertised for the next acknowledge
        dl5_adv_hdr[t] = alloc_hdr[t];
        dl5_adv_data[t] = alloc_data[t];
      end
    end

    foreach (dl5_due_q[k])
      if (!dl5_due_q[k].behind_tlp && cycle - dl5_due_q[k].base > 64) begin
        tb_fail($sformatf("required UpdateFC of type %0d not sent %0d cycles after its acknowledge",
                          dl5_due_q[k].fc, cycle - dl5_due_q[k].base));
        dl5_due_q.delete(k);
        break;
      end
  endfunction

  task automatic test_dl5_update_required();
    hnt_dll_cfg_t c;
    c = base_cfg();
    c.mps = 3'd2;  // 512 bytes, 32 data credits
    c.fc_update_limit = 16'd30000;
    dl5_mps_credits = 32;
    // the block leaves 16 posted data credits after four 512-byte writes
    tl_alloc_init_hdr = '{32, 16, 0};
    tl_alloc_init_data = '{144, 16, 0};
    tl_free_min = 120;
    tl_free_max = 200;
    partner.init_data = '{2047, 256, 0};
    tl_tx_idle_pct = 0;
    start(c);
    dl5_adv_hdr = '{32, 16, 0};
    dl5_adv_data = '{144, 16, 0};
    dl5_rcvd_hdr = '{0, 0, 0};
    dl5_rcvd_data = '{0, 0, 0};
    dl5_pending_fc.delete();
    dl5_pending_data.delete();
    dl5_on = 1;
    // host writes of MPS toward the block while the TL streams DMA writes
    queue_tl(300, 2);
    for (int k = 0; k < 40; k++) begin
      tb_tlp t;
      t = make_tlp(32'h8000_0000 + k, 128, 2);
      partner.tl_tx_q.push_back(t);
    end
    drain(60000);
    dl5_on = 0;
    $display("FIGURE dll_target_required_updatefc_latency %0d cycles (required at most 8, TLPs in progress and Acks not counted)",
             dl5_worst);
    require(dl5_required >= 5, $sformatf("%0d required UpdateFCs seen", dl5_required));
    require(dl5_worst <= 8, $sformatf("required UpdateFC %0d cycles after its acknowledge", dl5_worst));
    min_checks = 340;
  endtask

  // ====================================================================
  // LESSER POINTS OF THE PLAN REVIEW

  // An Ack that empties the buffer, then a long idle: no timeout, no
  // rollover. Then Recovery while TLPs are outstanding holds the timer.
  task automatic test_lp_timer_idle();
    hnt_dll_cfg_t c;
    int unsigned seen;
    longint gap;
    longint sent_cycle;
    c = base_cfg();
    c.replay_limit = 16'd200;
    start(c);
    retrain_recovery = 0;
    traffic(50, 50, 0);
    seen = rm.seen_err[DllErrReplayTimeout] + rm.seen_err[DllErrReplayRollover];
    wait_cycles(200 * 6);
    require(rm.seen_err[DllErrReplayTimeout] + rm.seen_err[DllErrReplayRollover] == seen,
            "no Replay Timer Timeout or rollover on an idle link with nothing unacknowledged");

    expect_no_timeout = 0;
    link.dut_acknak_drop = 1;
    seen = timeout_cycles.size();
    queue_tl(3, 1);
    `WAIT_FOR(rm.sent_new >= 51, 1000, "the first of three TLPs sent")
    sent_cycle = cycle;
    wait_cycles(100);
    recovery_left = 301;
    wait_cycles(300);
    require(timeout_cycles.size() == seen, "no timeout during 300 cycles of Recovery");
    `WAIT_FOR(timeout_cycles.size() > seen, 400, "the timeout after Recovery")
    if (timeout_cycles.size() > seen) begin
      gap = timeout_cycles[seen] - sent_cycle;
      $display("FIGURE dll_timer_with_recovery %0d cycles from the first TLP (limit 200 with 300 held)", gap);
      require(gap >= 500 - 20 && gap <= 500 + 30, $sformatf("timeout %0d cycles after the TLP, expected about 500", gap));
    end
    link.dut_acknak_drop = 0;
    traffic(50, 50, 0);
    min_checks = 200;
  endtask

  // Replays under scaled credits: the TL never sees more than the partner
  // granted, and no Flow Control Protocol Error
  task automatic test_lp_scaled_replay();
    partner.feature_mode = 1;
    partner.feature_scaled = 1;
    partner.hdr_scale = 2'b11;
    partner.data_scale = 2'b11;
    partner.init_hdr = '{100 * 16, 40 * 16, 0};
    partner.init_data = '{1800 * 16, 200 * 16, 0};
    partner.drain_max = 300;
    start(base_cfg());
    require(status.scaled_fc, "Scaled Flow Control active");
    expect_no_timeout = 0;
    link.partner_tlp_corrupt_pct = 8;
    traffic(1200, 100, 0, 200_000);
    require(rm.replays_seen > 20, $sformatf("%0d replays", rm.replays_seen));
    require(rm.seen_err[DllErrFcProtocol] == 0, "no Flow Control Protocol Error");
    min_checks = 1300;
  endtask

  // ====================================================================
  // FIGURES

  // Transmit rate: 4 KB writes at MPS 256, two from each start byte in turn,
  // back to back, Acks 300 cycles after each TLP. The figure is taken over the
  // whole run; the lowest rate of one start byte is printed beside it. Also
  // 16-byte writes, reported only.
  task automatic test_fig_tx(int unsigned write_len, int unsigned per_start);
    hnt_dll_cfg_t c;
    real worst;
    int unsigned worst_start;
    real total_bytes;
    longint span;
    int unsigned first_index[64];
    int unsigned counts[64];
    int unsigned write_first[$];
    int unsigned write_count[$];
    real single_worst;
    c = base_cfg();
    c.mps = 3'd1;
    c.replay_limit = 16'd4000;
    partner.init_hdr = '{0, 32, 0};
    partner.init_data = '{0, 256, 0};
    link.latency_min = 4;
    link.latency_max = 4;
    tl_tx_idle_pct = 0;
    tl_tx_pack2_pct = 100;
    phy_ready_pct = 100;
    start(c);
    partner.acks_on = 0;
    probe_ack_delay = 300;
    probe_new_q.delete();
    for (int s = 0; s < 64; s++) begin
      first_index[s] = tl_gen_q.size();
      for (int k = 0; k < per_start; k++) begin
        write_first.push_back(tl_gen_q.size());
        queue_write(32'h4000_0000 + 32'h1_0000 * (s * per_start + k) + s, write_len, 256);
        write_count.push_back(tl_gen_q.size() - write_first[$]);
      end
      counts[s] = tl_gen_q.size() - first_index[s];
    end
    `WAIT_FOR(probe_new_q.size() >= first_index[63] + counts[63], 200_000, "every write on the PHY")
    if (probe_new_q.size() < first_index[63] + counts[63]) return;
    worst = 1.0e9;
    worst_start = 0;
    total_bytes = 0;
    for (int s = 0; s < 64; s++) begin
      real bytes;
      real rate;
      bytes = 0;
      for (int k = 0; k < counts[s]; k++) bytes += probe_new_q[first_index[s] + k].bytes;
      span = probe_new_q[first_index[s] + counts[s] - 1].stop - probe_new_q[first_index[s]].start + 1;
      rate = bytes / span;
      total_bytes += bytes;
      if (rate < worst) begin
        worst = rate;
        worst_start = s;
      end
      if (bytes != write_len * per_start)
        tb_fail($sformatf("start byte %0d: %0d payload bytes on the PHY, %0d written", s, int'(bytes),
                          write_len * per_start));
    end
    // one write alone, for information: its window may fall on a stall of
    // the Ack loop
    single_worst = 1.0e9;
    foreach (write_first[w]) begin
      real bytes;
      bytes = 0;
      for (int k = 0; k < write_count[w]; k++) bytes += probe_new_q[write_first[w] + k].bytes;
      span = probe_new_q[write_first[w] + write_count[w] - 1].stop - probe_new_q[write_first[w]].start + 1;
      if (bytes / span < single_worst) single_worst = bytes / span;
    end
    $display("FIGURE dll_target_tx_%0db_single_write_worst %0.2f bytes/cycle (information)", write_len,
             single_worst);
    span = probe_new_q[probe_new_q.size()-1].stop - probe_new_q[0].start + 1;
    if (write_len >= 4096) begin
      figure("dll_target_tx_4k_mps256", total_bytes / span, "bytes/cycle", ">= 40");
      $display("FIGURE dll_target_tx_4k_mps256_lowest_start %0.2f bytes/cycle at start byte %0d (information)",
               worst, worst_start);
      require(total_bytes / span >= 40.0, $sformatf("transmit rate %0.2f bytes a cycle over the run",
                                                    total_bytes / span));
    end else begin
      figure($sformatf("dll_target_tx_%0db_mps256", write_len), total_bytes / span, "bytes/cycle",
             "none, reported");
      $display("FIGURE dll_target_tx_%0db_mps256_lowest_start %0.2f bytes/cycle at start byte %0d (information)",
               write_len, worst, worst_start);
    end
    // the Acks 300 cycles after each TLP acknowledge the rest
    drain(100_000);
    probe_ack_delay = 0;
    partner.acks_on = 1;
    min_checks = 64 * per_start;
  endtask

  // Receive rate: 64-byte completions back to back at two starts per beat
  task automatic test_fig_rx_64b();
    longint first_beat;
    longint last_beat;
    real bytes;
    int unsigned count;
    link.dut_idle_pct = 0;
    link.dut_pack2_pct = 100;
    link.dut_lane0_skip_pct = 0;
    link.latency_min = 4;
    link.latency_max = 4;
    partner.max_link_queue = 32;
    partner.max_unacked = 2000;
    start(base_cfg());
    count = 1500;
    for (int k = 0; k < count; k++) partner.tl_tx_q.push_back(cpld64(k % 256));
    first_beat = 0;
    last_beat = 0;
    bytes = 0;
    while (bytes < 64.0 * count) begin
      @(posedge clk);
      if (rx_valid && fc_link_up) begin
        if (first_beat == 0) first_beat = cycle;
        last_beat = cycle;
        for (int unsigned lane = 0; lane < DllLanes; lane++)
          if (rx_eop[lane] && !rx_discard[lane]) bytes += 64;
      end
      if (cycle > cycle_limit - 1000) break;
    end
    figure("dll_target_rx_64b_cpl", bytes / (last_beat - first_beat + 1), "bytes/cycle", ">= 40");
    require(bytes == 64.0 * count, $sformatf("%0d of %0d completions delivered", int'(bytes / 64), count));
    require(bytes / (last_beat - first_beat + 1) >= 40.0, "receive rate of 64-byte completions");
    drain();
    min_checks = count;
  endtask

  // Replay start after a Nak, less the rest of a TLP in progress
  task automatic test_fig_replay_start();
    int unsigned worst;
    int unsigned trials;
    hnt_dll_cfg_t c;
    c = base_cfg();
    c.replay_limit = 16'd20000;
    partner.init_hdr = '{0, 32, 0};
    partner.init_data = '{0, 256, 0};
    link.latency_min = 3;
    link.latency_max = 3;
    tl_tx_idle_pct = 0;
    start(c);
    expect_no_timeout = 0;
    worst = 0;
    trials = 0;
    for (int round = 0; round < 24; round++) begin
      longint nak_cycle;
      longint base;
      int unsigned replays;
      int unsigned naks;
      int unsigned sent;
      partner.acks_on = 0;
      sent = rm.sent_new;
      queue_tl(20, round % 3 == 0 ? 1 : 0);
      `WAIT_FOR(rm.sent_new >= sent + 8, 3000, "TLPs on the PHY")
      wait_cycles($urandom_range(6, 0));
      replays = probe_replay_q.size();
      naks = probe_nak_in_q.size();
      partner.inject_dllp(dllp_acknak(1, round % 2 ? rm.ackd : 12'(rm.sent_new - 3)));
      `WAIT_FOR(probe_nak_in_q.size() > naks, 100, "the Nak at the DLLP port")
      nak_cycle = probe_nak_in_q[probe_nak_in_q.size()-1];
      // a TLP in progress at the Nak moves the base to its end beat
      base = nak_cycle;
      `WAIT_FOR(probe_replay_q.size() > replays, 600, "the first replayed TLP")
      if (probe_replay_q.size() > replays) begin
        longint first;
        first = probe_replay_q[replays].start;
        foreach (probe_new_q[k])
          if (probe_new_q[k].start <= nak_cycle && probe_new_q[k].stop >= nak_cycle) base = probe_new_q[k].stop;
        if (first - base > worst) worst = first - base;
        trials++;
      end
      partner.acks_on = 1;
      drain(20000);
      probe_new_q.delete();
    end
    figure("dll_target_replay_start", worst, "cycles", "<= 16");
    require(trials >= 20, $sformatf("%0d replays measured", trials));
    require(worst <= 16, $sformatf("first replayed lane %0d cycles after the Nak", worst));
    min_checks = 400;
  endtask

  // Receive latency: PHY beat holding the LCRC to the TL end beat
  task automatic test_fig_rx_latency();
    int unsigned worst;
    int unsigned count;
    link.dut_idle_pct = 25;
    link.dut_pack2_pct = 70;
    start(base_cfg());
    expect_no_timeout = 0;
    link.dut_tlp_corrupt_pct = 3;
    link.dut_tlp_null_pct = 3;
    worst = 0;
    count = 0;
    fork
      traffic(300, 1500, 0);
      forever begin
        @(posedge clk);
        while (probe_rx_end_q.size() > 0 && probe_tl_end_q.size() > 0) begin
          probe_rx_end_t e;
          longint tl_end;
          e = probe_rx_end_q.pop_front();
          tl_end = probe_tl_end_q.pop_front();
          if (tl_end - e.when > worst) worst = tl_end - e.when;
          count++;
        end
        foreach (probe_rx_end_q[k])
          if (cycle - probe_rx_end_q[k].when > 8) begin
            tb_fail($sformatf("TLP ended on the PHY at %0d has no TL end after %0d cycles",
                              probe_rx_end_q[k].when, cycle - probe_rx_end_q[k].when));
            probe_rx_end_q.delete(k);
            break;
          end
      end
    join_any
    disable fork;
    figure("dll_target_rx_end_latency", worst, "cycles", "<= 8");
    require(count >= 1500, $sformatf("%0d TLP ends paired", count));
    require(worst <= 8, $sformatf("TL end beat %0d cycles after the PHY end beat", worst));
    min_checks = 1800;
  endtask

  // Nak latency: PHY beat holding a bad TLP's LCRC to its Nak on the PHY,
  // less the rest of a transmit TLP in progress
  task automatic test_fig_nak_latency();
    tl_tx_idle_pct = 0;
    partner.init_hdr = '{0, 32, 0};
    partner.init_data = '{0, 256, 0};
    start(base_cfg());
    expect_no_timeout = 0;
    probe_nak_worst = 0;
    probe_nak_count = 0;
    link.dut_tlp_corrupt_pct = 4;
    traffic(1500, 800, 0, 200_000);
    link.dut_tlp_corrupt_pct = 0;
    wait_cycles(100);
    figure("dll_target_nak_latency", probe_nak_worst, "cycles", "<= 16");
    $display("FIGURE dll_naks_measured %0d, replaced by an Ack %0d", probe_nak_count, probe_nak_replaced);
    require(probe_nak_count >= 15, $sformatf("%0d Naks measured", probe_nak_count));
    require(probe_nak_due_q.size() == 0, $sformatf("%0d Naks due and not sent", probe_nak_due_q.size()));
    require(probe_nak_worst <= 16, $sformatf("Nak %0d cycles after the bad TLP's end", probe_nak_worst));
    min_checks = 2300;
  endtask


  // ====================================================================
  // COUNTEREXAMPLES OF THE PROTOCOL MODELS

  // First Ack on the PHY transmit port at or after a cycle, with its number
  function automatic longint first_ack_after(longint from, output logic [11:0] seq);
    foreach (probe_dllp_tx_q[k])
      if (probe_dllp_tx_q[k].when >= from && probe_dllp_tx_q[k].body[7:0] == 8'h00) begin
        seq = {probe_dllp_tx_q[k].body[19:16], probe_dllp_tx_q[k].body[31:24]};
        return probe_dllp_tx_q[k].when;
      end
    seq = 0;
    return -1;
  endfunction

  // Sequence numbers of the TLP starts on the PHY from a cycle on
  function automatic void starts_from(longint from, ref logic [11:0] seqs[$]);
    seqs.delete();
    foreach (probe_start_q[k]) if (probe_start_q[k].start >= from) seqs.push_back(probe_start_q[k].seq);
  endfunction

  function automatic string show_seqs(logic [11:0] seqs[$]);
    string text;
    text = "";
    foreach (seqs[k]) text = {text, $sformatf(" %0d", seqs[k])};
    return text;
  endfunction

  // One MWr32 of 1 to 4 payload DWs (one lane with its LCRC), or of a given
  // number of DWs
  function automatic tb_tlp short_write(int unsigned payload_dw);
    return mwr32(32'h2000_0000 + 32'h100 * (rm.taken_total + tl_gen_q.size()), 4 * payload_dw);
  endfunction

  // Waits for a TLP start with the given sequence number on the PHY
  task automatic wait_start_seq(logic [11:0] seq, int unsigned limit, string what);
    longint begin_cycle;
    begin_cycle = cycle;
    while (1) begin
      @(posedge clk);
      if (phy_tx_valid && phy_tx_ready && ((phy_tx_sop[0] && phy_tx_seq[0] == seq) ||
                                           (phy_tx_sop[1] && phy_tx_seq[1] == seq)))
        break;
      if (cycle - begin_cycle > limit) begin
        tb_fail({"timed out waiting for ", what});
        break;
      end
    end
  endtask

  // C1: duplicates while NAK_SCHEDULED was set, with the block's Naks and
  // Acks lost, then the boundary of 2,048 behind NEXT_RCV_SEQ
  task automatic test_c1_dup_under_nak_scheduled();
    logic [11:0] seq;
    longint ack_at;
    hnt_dll_cfg_t c;
    c = base_cfg();
    c.acknak_limit = 16'd1000;  // Acks of accepted TLPs come late, duplicates at once
    partner.replay_limit = 300;
    partner.max_unacked = 3000;
    tl_alloc_init_hdr = '{128, 16, 0};
    tl_alloc_init_data = '{2047, 16, 0};
    start(c);
    expect_no_timeout = 0;
    link.partner_acknak_drop = 1;
    for (int k = 0; k < 4; k++) partner.tl_tx_q.push_back(short_write(2));
    `WAIT_FOR(partner.tlps_sent >= 1, 500, "the partner's first TLP")
    foreach (link.to_dut_tlp[k])
      if (link.to_dut_tlp[k].seq == 0) link.to_dut_tlp[k].dws[1] ^= 32'h0000_0100;
    `WAIT_FOR(rm.rx_delivered >= 4, 3000, "TLPs 0 to 3 delivered by replays")
    link.partner_acknak_drop = 0;
    probe_dup_q.delete();
    `WAIT_FOR(probe_dup_q.size() > 0, 1000, "a duplicate at the block")
    if (probe_dup_q.size() > 0) begin
      `WAIT_FOR(first_ack_after(probe_dup_q[0], seq) >= 0, 100, "an Ack after the duplicate")
      ack_at = first_ack_after(probe_dup_q[0], seq);
      $display("FIGURE dll_c1_ack_after_duplicate %0d cycles", ack_at - probe_dup_q[0]);
      require(ack_at >= 0 && ack_at - probe_dup_q[0] <= 40 && seq == 12'd3,
              $sformatf("Ack %0d %0d cycles after the first duplicate", seq, ack_at - probe_dup_q[0]));
    end
    drain(5000);

    // Boundary: 2,048 TLPs delivered with every Ack lost, then the oldest again
    partner.replay_limit = 60000;
    link.partner_acknak_drop = 1;
    begin
      int unsigned base;
      base = rm.rx_delivered;
      for (int k = 0; k < 2048; k++) partner.tl_tx_q.push_back(short_write(1));
      `WAIT_FOR(rm.rx_delivered >= base + 2048, 40000, "2,048 TLPs delivered")
      wait_cycles(50);
      link.partner_acknak_drop = 0;
      probe_dup_q.delete();
      require(partner.replay_buf.size() == 2048, $sformatf("%0d TLPs unacknowledged at the partner",
                                                            partner.replay_buf.size()));
      link.send_tlp_to_dut(partner.replay_buf[0], cycle);
      `WAIT_FOR(probe_dup_q.size() > 0, 200, "the oldest TLP at the block as a duplicate")
      if (probe_dup_q.size() > 0) begin
        `WAIT_FOR(first_ack_after(probe_dup_q[0], seq) >= 0, 100, "an Ack after the boundary duplicate")
        ack_at = first_ack_after(probe_dup_q[0], seq);
        require(ack_at >= 0 && ack_at - probe_dup_q[0] <= 40 && seq == 12'(partner.nts - 1),
                $sformatf("Ack %0d %0d cycles after the duplicate 2,048 behind", seq, ack_at - probe_dup_q[0]));
      end
    end
    partner.replay_limit = 4000;
    drain(20000);
    min_checks = 2000;
  endtask

  // C2: a Nak at ACKD_SEQ while the second of two 3-lane TLPs is on the PHY
  task automatic test_c2_replay_after_open_tlp();
    int unsigned hits;
    tl_tx_idle_pct = 0;
    tl_tx_pack2_pct = 100;
    link.latency_min = 1;
    link.latency_max = 1;
    start(base_cfg());
    expect_no_timeout = 0;
    hits = 0;
    for (int round = 0; round < 8; round++) begin
      int unsigned replays;
      int unsigned naks;
      longint nak_at;
      longint end_1;
      partner.acks_on = 0;
      tl_gen_q.push_back(short_write(16));
      tl_gen_q.push_back(short_write(16));
      wait_start_seq(12'd0, 2000, "TLP 0 on the PHY");
      replays = probe_replay_q.size();
      naks = probe_nak_in_q.size();
      repeat (round % 3) @(posedge clk);
      partner.inject_dllp(dllp_acknak(1, 12'hfff));
      `WAIT_FOR(probe_replay_q.size() > replays, 200, "the replay of TLPs 0 and 1")
      if (probe_nak_in_q.size() > naks && probe_new_q.size() >= 2) begin
        nak_at = probe_nak_in_q[naks];
        end_1 = probe_new_q[probe_new_q.size()-1].stop;
        if (probe_new_q[probe_new_q.size()-1].start <= nak_at && end_1 >= nak_at) begin
          hits++;
          require(probe_replay_q[replays].start - end_1 <= 16,
                  $sformatf("first replayed lane %0d cycles after TLP 1 ended", probe_replay_q[replays].start - end_1));
        end
      end
      partner.acks_on = 1;
      drain(5000);
      link_down();
      link_up_wait();
      probe_new_q.delete();
    end
    $display("FIGURE dll_c2_rounds_with_nak_inside_tlp1 %0d of 8", hits);
    require(hits >= 2, "the Nak fell inside TLP 1 at least twice");
    min_checks = 16;
  endtask

  // C3: a Nak at ACKD_SEQ while replayed lanes wait behind PHY ready low
  task automatic test_c3_nak_while_replay_queued();
    start(base_cfg());
    expect_no_timeout = 0;
    for (int round = 0; round < 4; round++) begin
      logic [11:0] seqs[$];
      logic [11:0] first;
      int unsigned replays;
      longint from;
      bit open_held;
      logic [11:0] open_seq;
      partner.acks_on = 0;
      first = 12'(rm.taken_total);
      tl_gen_q.push_back(short_write(4 + 8 * round));
      tl_gen_q.push_back(short_write(4 + 8 * round));
      `WAIT_FOR(rm.sent_new == rm.taken_total && rm.taken_total >= first + 2 && !probe_tx_open, 2000,
                "two TLPs sent")
      replays = probe_replay_q.size();
      partner.inject_dllp(dllp_acknak(1, rm.ackd));
      `WAIT_FOR(probe_nak_in_q.size() > 0 && probe_nak_in_q[probe_nak_in_q.size()-1] >= cycle - 1, 100,
                "the Nak at the port")
      phy_ready_pct = 0;
      wait_cycles(12);
      from = cycle;
      open_held = probe_tx_open;
      open_seq = probe_tx_open_seq;
      partner.inject_dllp(dllp_acknak(1, rm.ackd));
      wait_cycles(20);
      phy_ready_pct = 100;
      // Acks stay off until the replays are out, so no TLP may be skipped
      wait_cycles(60);
      starts_from(from, seqs);
      partner.acks_on = 1;
      drain(5000);
      // each pass of the replay runs oldest first from ACKD_SEQ + 1
      for (int k = 0; k < seqs.size(); k++) begin
        bit ok;
        ok = (seqs[k] == first) || (k > 0 && seqs[k] == 12'(seqs[k-1] + 1)) ||
             (k == 0 && open_held && seqs[k] == open_seq);
        require(ok, $sformatf("replay order after the Nak:%s", show_seqs(seqs)));
        if (!ok) break;
      end
      require(seqs.size() >= 2 && seqs[seqs.size()-1] == 12'(first + 1),
              $sformatf("TLP %0d last after the Nak:%s", 12'(first + 1), show_seqs(seqs)));
    end
    min_checks = 16;
  endtask

  // C4: two Naks a cycle apart while replayed TLP 2 is open, ready low between
  task automatic test_c4_double_nak_restart();
    tl_tx_idle_pct = 0;
    link.latency_min = 1;
    link.latency_max = 1;
    start(base_cfg());
    expect_no_timeout = 0;
    for (int round = 0; round < 4; round++) begin
      logic [11:0] seqs[$];
      logic [11:0] zero;
      longint from;
      zero = 12'(rm.taken_total);
      // TLP "0" of the round is acknowledged, "1" and "2" are not
      tl_gen_q.push_back(short_write(2));
      drain(3000);
      partner.acks_on = 0;
      tl_gen_q.push_back(short_write(14));
      tl_gen_q.push_back(short_write(14));
      `WAIT_FOR(rm.sent_new >= zero + 3 && !probe_tx_open, 2000, "TLPs 1 and 2 sent")
      partner.inject_dllp(dllp_acknak(1, zero));
      wait_start_seq(12'(zero + 2), 300, "the replayed TLP 2 on the PHY");
      from = cycle;
      phy_ready_pct = 0;
      partner.inject_dllp(dllp_acknak(1, zero));
      wait_cycles(1);
      partner.inject_dllp(dllp_acknak(1, zero));
      wait_cycles(3);
      phy_ready_pct = 100;
      wait_cycles(60);
      starts_from(from + 1, seqs);
      partner.acks_on = 1;
      drain(5000);
      require(seqs.size() >= 2 && seqs[0] == 12'(zero + 1) && seqs[1] == 12'(zero + 2),
              $sformatf("after TLP %0d's open copy, expected %0d then %0d:%s", 12'(zero + 2),
                        12'(zero + 1), 12'(zero + 2), show_seqs(seqs)));
    end
    min_checks = 16;
  endtask

  // C5: one TLP outstanding and a Nak at ACKD_SEQ
  task automatic test_c5_replay_single_tlp();
    start(base_cfg());
    expect_no_timeout = 0;
    for (int round = 0; round < 6; round++) begin
      logic [11:0] seqs[$];
      logic [11:0] only;
      longint from;
      int unsigned copies;
      tl_gen_q.push_back(short_write(3));
      drain(3000);
      partner.acks_on = 0;
      only = 12'(rm.taken_total);
      tl_gen_q.push_back(short_write(1 + 5 * round));
      `WAIT_FOR(rm.sent_new == rm.taken_total && rm.taken_total == only + 1 && !probe_tx_open, 2000,
                "the TLP sent")
      from = cycle;
      partner.inject_dllp(dllp_acknak(1, 12'(only - 1)));
      wait_cycles(40);
      queue_tl(4, 1);
      partner.acks_on = 1;
      drain(5000);
      starts_from(from, seqs);
      copies = 0;
      foreach (seqs[k]) if (seqs[k] == only) copies++;
      require(copies == 1 && seqs.size() >= 2 && seqs[0] == only && seqs[1] == 12'(only + 1),
              $sformatf("one copy of TLP %0d, then new TLPs:%s", only, show_seqs(seqs)));
    end
    min_checks = 30;
  endtask

  // C7: Ack n with n and n + 1 outstanding, then Nak n: TLP n + 1 replayed
  task automatic test_c7_ack_purge_exact();
    link.latency_min = 2;
    link.latency_max = 2;
    start(base_cfg());
    expect_no_timeout = 0;
    for (int round = 0; round < 6; round++) begin
      logic [11:0] seqs[$];
      logic [11:0] n;
      longint from;
      tl_gen_q.push_back(short_write(2));
      drain(3000);
      partner.acks_on = 0;
      n = 12'(rm.taken_total);
      tl_gen_q.push_back(short_write(2 + 7 * round));
      tl_gen_q.push_back(short_write(2 + 7 * round));
      `WAIT_FOR(rm.sent_new >= n + 2 && !probe_tx_open, 2000, "TLPs n and n + 1 sent")
      from = cycle;
      partner.inject_dllp(dllp_acknak(0, n));
      if (round % 2) wait_cycles(10);
      partner.inject_dllp(dllp_acknak(1, n));
      wait_cycles(60);
      partner.acks_on = 1;
      drain(5000);
      starts_from(from, seqs);
      require(seqs.size() >= 1 && seqs[0] == 12'(n + 1),
              $sformatf("TLP %0d replayed after Ack %0d and Nak %0d:%s", 12'(n + 1), n, n, show_seqs(seqs)));
    end
    min_checks = 30;
  endtask

  // C8: a TLP and the Nak for it lost, no further traffic: timer replay, then
  // REPLAY_NUM is zero again (the next rollover needs four more timeouts)
  function automatic int on_way_to_partner(logic [11:0] seq);
    foreach (link.to_partner_tlp[k]) if (link.to_partner_tlp[k].seq == seq) return k;
    return -1;
  endfunction

  task automatic test_c8_replay_timer_only();
    hnt_dll_cfg_t c;
    int unsigned seen;
    logic [11:0] lost;
    c = base_cfg();
    c.replay_limit = 16'd250;
    start(c);
    expect_no_timeout = 0;
    retrain_recovery = 0;
    traffic(10, 10, 0);
    link.dut_acknak_drop = 1;
    lost = 12'(rm.taken_total + 2);
    queue_tl(4, 1);
    // the copy of the third toward the partner is lost
    `WAIT_FOR(on_way_to_partner(lost) >= 0, 1000, "the third TLP on its way to the partner")
    if (on_way_to_partner(lost) >= 0) link.to_partner_tlp.delete(on_way_to_partner(lost));
    seen = timeout_cycles.size();
    `WAIT_FOR(timeout_cycles.size() > seen, 1000, "the replay timer")
    link.dut_acknak_drop = 0;
    drain(5000);
    require(rollover_cycles.size() == 0, "no rollover");
    // REPLAY_NUM back at zero: four more timeouts without progress for a rollover
    link.dut_acknak_drop = 1;
    seen = timeout_cycles.size();
    queue_tl(1, 1);
    `WAIT_FOR(timeout_cycles.size() >= seen + 4, 3000, "four timeouts")
    wait_cycles(10);
    require(rollover_cycles.size() == 1 && rollover_cycles[0] >= timeout_cycles[seen + 3] - 4,
            $sformatf("rollover at the fourth timeout after progress (%0d rollovers)", rollover_cycles.size()));
    link.dut_acknak_drop = 0;
    traffic(20, 20, 0);
    min_checks = 60;
  endtask

  // C9: an Ack covering a 17-lane replayed TLP while its middle lanes are read
  // C10: a Nak at that point instead: the TLP ends whole, then ACKD_SEQ + 1
  task automatic test_c9_c10_long_replay(bit nak);
    hnt_dll_cfg_t c;
    c = dl1_cfg();
    partner.init_hdr = '{0, 32, 0};
    partner.init_data = '{0, 256, 0};
    tl_tx_idle_pct = 0;
    link.latency_min = 1;
    link.latency_max = 1;
    start(c);
    expect_no_timeout = 0;
    for (int round = 0; round < 4; round++) begin
      logic [11:0] seqs[$];
      logic [11:0] first;
      longint from;
      int unsigned naks;
      partner.acks_on = 0;
      first = 12'(rm.ackd + 1);
      queue_tl(3, 2);
      `WAIT_FOR(rm.sent_new >= first + 3 && !probe_tx_open, 3000, "three 512-byte writes sent")
      partner.inject_dllp(dllp_acknak(1, rm.ackd));
      wait_start_seq(first, 300, "the replayed first write");
      wait_cycles(3);
      naks = probe_nak_in_q.size();
      if (nak) partner.inject_dllp(dllp_acknak(1, 12'(first - 1)));
      else partner.inject_dllp(dllp_acknak(0, first));
      wait_cycles(60);
      if (nak) begin
        // starts after the cycle the Nak is on the DLLP port, the TLP in
        // progress then excluded
        from = (probe_nak_in_q.size() > naks) ? probe_nak_in_q[naks] + 1 : cycle;
        starts_from(from, seqs);
        require(probe_nak_in_q.size() > naks && seqs.size() >= 1 && seqs[0] == first,
                $sformatf("restart at %0d after the TLP in progress:%s", first, show_seqs(seqs)));
      end
      partner.acks_on = 1;
      drain(5000);
    end
    min_checks = 12;
  endtask

  // C11: replays of 1-lane and 17-lane TLPs with PHY ready toggling
  task automatic test_c11_replay_ready_throttle();
    hnt_dll_cfg_t c;
    c = dl1_cfg();
    partner.init_hdr = '{0, 32, 0};
    partner.init_data = '{0, 256, 0};
    start(c);
    expect_no_timeout = 0;
    phy_ready_pct = 55;
    for (int round = 0; round < 6; round++) begin
      partner.acks_on = 0;
      for (int k = 0; k < 24; k++) begin
        if ($urandom_range(1, 0)) tl_gen_q.push_back(short_write($urandom_range(4, 1)));
        else tl_gen_q.push_back(make_tlp(rm.taken_total + tl_gen_q.size() + 1, 128, 2));
      end
      wait_cycles(150);
      for (int k = 0; k < 3; k++) begin
        partner.inject_dllp(dllp_acknak(1, rm.ackd));
        wait_cycles($urandom_range(60, 5));
      end
      partner.acks_on = 1;
      drain(20000);
    end
    phy_ready_pct = 100;
    require(rm.replays_seen >= 12, $sformatf("%0d replayed TLPs", rm.replays_seen));
    min_checks = 144;
  endtask

  // C12: the ring filled with 1-lane TLPs, then with 17-lane TLPs, a replay of
  // each, then delivery
  // C13: with the ring full, a Nak at ACKD_SEQ starts the replay at once
  task automatic test_c12_c13_ring_full();
    hnt_dll_cfg_t c;
    c = dl1_cfg();
    partner.init_hdr = '{0, 32, 0};
    partner.init_data = '{0, 256, 0};
    partner.max_unacked = 2000;
    tl_tx_idle_pct = 0;
    ring_check_on = 1;
    start(c);
    for (int round = 0; round < 2; round++) begin
      int unsigned last;
      int unsigned replays;
      longint nak_from;
      partner.acks_on = 0;
      for (int k = 0; k < (round == 0 ? 560 : 40); k++) begin
        if (round == 0) tl_gen_q.push_back(short_write($urandom_range(4, 1)));
        else tl_gen_q.push_back(make_tlp(rm.taken_total + tl_gen_q.size() + 1, 128, 2));
      end
      last = rm.sent_new;
      do begin
        last = rm.sent_new;
        wait_cycles(150);
      end while (rm.sent_new != last && cycle < cycle_limit - 30000);
      $display("FIGURE dll_c12_stall_round%0d_tlps %0d lanes %0d", round,
               seq_dist(12'(rm.sent_new), 12'(rm.ackd + 1)), rm.unacked_lanes());
      require(tx_valid && tx_wait, "the TL held by tx_wait at the full ring");
      require(!probe_tl_open || probe_tx_new < probe_tl_starts_up, "the stall falls between TLPs");
      replays = probe_replay_q.size();
      nak_from = cycle;
      partner.inject_dllp(dllp_acknak(1, rm.ackd));
      `WAIT_FOR(probe_replay_q.size() > replays, 200, "the replay with the ring full")
      if (probe_replay_q.size() > replays)
        $display("FIGURE dll_c13_replay_start_ring_full %0d cycles after the Nak was sent",
                 probe_replay_q[replays].start - nak_from);
      partner.acks_on = 1;
      drain(60000);
    end
    min_checks = 600;
  endtask


  // C14: four timer replays without progress: one rollover and retrain
  // request, the link state kept, the replay after Recovery, delivery in order
  task automatic test_c14_rollover_retrain();
    hnt_dll_cfg_t c;
    int unsigned seen;
    int unsigned epoch;
    bit link_fell;
    c = base_cfg();
    c.replay_limit = 16'd200;
    start(c);
    expect_no_timeout = 0;
    traffic(20, 20, 0);
    epoch = rm.epoch;
    seen = timeout_cycles.size();
    link.dut_acknak_drop = 1;
    queue_tl(3, 1);
    link_fell = 0;
    for (int k = 0; k < 3000 && timeout_cycles.size() < seen + 4; k++) begin
      @(posedge clk);
      if (!fc_link_up) link_fell = 1;
    end
    wait_cycles(8);
    require(timeout_cycles.size() >= seen + 4, "four timeouts");
    require(rollover_cycles.size() == 1 && retrain_count == 1,
            $sformatf("%0d rollovers and %0d retrain requests after four timeouts", rollover_cycles.size(),
                      retrain_count));
    `WAIT_FOR(recovery_left == 0, 300, "Recovery to end")
    begin
      longint fourth;
      longint recovered;
      longint first;
      fourth = (timeout_cycles.size() >= seen + 4) ? timeout_cycles[seen + 3] : cycle;
      recovered = cycle;
      first = -1;
      for (int k = 0; k < 300 && first < 0; k++) begin
        foreach (probe_replay_q[r]) if (probe_replay_q[r].start > fourth) begin
          first = probe_replay_q[r].start;
          break;
        end
        if (first < 0) @(posedge clk);
      end
      // the rollover's own replay, well before the next timer expiry
      require(first >= 0 && first <= recovered + 30,
              $sformatf("replay of the fourth timeout at %0d, Recovery ended at %0d", first, recovered));
    end
    link.dut_acknak_drop = 0;
    drain(5000);
    require(!link_fell && rm.epoch == epoch, "the link stayed up through the retrain request");
    traffic(20, 20, 0);
    min_checks = 80;
  endtask

  // ====================================================================
  // EXTRA TEST DISPATCH

  task automatic run_extra_test(input string name, output bit handled);
    handled = 1;
    case (name)
      "dl1_nak_mid_write": test_dl1_nak_mid_write();
      "dl1_timer_mid_write": test_dl1_timer_mid_write();
      "dl1_ring_mid_write": test_dl1_ring_mid_write();
      "dl2_nak_ackd_pause": test_dl2_nak_ackd_pause();
      "dl2_nak_first_tlp": test_dl2_nak_first_tlp();
      "dl2_acks_in_replay": test_dl2_acks_in_replay();
      "dl3_down_rx_mid": test_dl3_down_rx_mid();
      "dl3_down_tx_mid": test_dl3_down_tx_mid();
      "dl3_down_held_end": test_dl3_down_held_end();
      "dl3_rst_mid": test_dl3_rst_mid();
      "dl4_eight_dllps": test_dl4_eight_dllps();
      "dl5_update_required": test_dl5_update_required();
      "lp_timer_idle": test_lp_timer_idle();
      "lp_scaled_replay": test_lp_scaled_replay();
      "fig_tx_4k": test_fig_tx(4096, 2);
      "fig_tx_16b": test_fig_tx(16, 16);
      "fig_rx_64b": test_fig_rx_64b();
      "fig_replay_start": test_fig_replay_start();
      "fig_rx_latency": test_fig_rx_latency();
      "fig_nak_latency": test_fig_nak_latency();
      "c1_dup_under_nak_scheduled": test_c1_dup_under_nak_scheduled();
      "c2_replay_after_open_tlp": test_c2_replay_after_open_tlp();
      "c3_nak_while_replay_queued": test_c3_nak_while_replay_queued();
      "c4_double_nak_restart": test_c4_double_nak_restart();
      "c5_replay_single_tlp": test_c5_replay_single_tlp();
      "c7_ack_purge_exact": test_c7_ack_purge_exact();
      "c8_replay_timer_only": test_c8_replay_timer_only();
      "c9_ack_mid_read": test_c9_c10_long_replay(0);
      "c10_replay_long_restart": test_c9_c10_long_replay(1);
      "c11_replay_ready_throttle": test_c11_replay_ready_throttle();
      "c12_c13_ring_full": test_c12_c13_ring_full();
      "c14_rollover_retrain": test_c14_rollover_retrain();
      default: handled = 0;
    endcase
  endtask
