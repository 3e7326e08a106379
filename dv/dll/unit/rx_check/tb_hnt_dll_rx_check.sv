// Random received TLP streams against a receive-side model of the TLP checks and Ack/Nak rules.
module tb_hnt_dll_rx_check;
  import hnt_dll_pkg::*;

  // A TLP end at the unit input is decided in the next cycle (the framing
  // stage lies between), and its state and events show one cycle later. A TL
  // end beat may follow the input beat by the specification's 8 cycles less
  // the LCRC unit's latency.
  localparam int MaxTlEndDelay = 8 - LcrcLatency;
  localparam int LaneDw = DllLaneDw;
  localparam int MaxCycles = 2000000;

  // DUT
  logic                                 clk;
  logic                                 rst_n;
  hnt_dll_cfg_t                         cfg;
  logic                                 link_reset;
  logic                                 dl_up;
  logic             [DllLanes-1:0]      in_valid;
  hnt_dll_rx_lane_t [DllLanes-1:0]      in_lane;
  logic             [DllLanes-1:0]      in_crc_ok;
  logic                                 rx_valid;
  hnt_dll_beat_t                        rx_data;
  logic             [DllLanes-1:0]      rx_sop;
  logic             [DllLanes-1:0]      rx_eop;
  logic             [DllLanes-1:0][2:0] rx_eop_dw;
  logic             [DllLanes-1:0]      rx_discard;
  logic                                 ack_due;
  logic                                 nak_due;
  hnt_dll_seq_t                         acknak_seq;
  logic                                 ack_sent;
  logic                                 nak_sent;
  logic             [DllLanes-1:0]      rcvd_valid;
  hnt_dll_tlp_cr_t  [DllLanes-1:0]      rcvd;
  logic                                 tlp_accepted;
  logic                                 err_bad_tlp;

  hnt_dll_rx_check dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_i         (cfg),
      .link_reset_i  (link_reset),
      .dl_up_i       (dl_up),
      .in_valid_i    (in_valid),
      .in_lane_i     (in_lane),
      .in_crc_ok_i   (in_crc_ok),
      .rx_valid_o    (rx_valid),
      .rx_data_o     (rx_data),
      .rx_sop_o      (rx_sop),
      .rx_eop_o      (rx_eop),
      .rx_eop_dw_o   (rx_eop_dw),
      .rx_discard_o  (rx_discard),
      .ack_due_o     (ack_due),
      .nak_due_o     (nak_due),
      .acknak_seq_o  (acknak_seq),
      .ack_sent_i    (ack_sent),
      .nak_sent_i    (nak_sent),
      .rcvd_valid_o  (rcvd_valid),
      .rcvd_o        (rcvd),
      .tlp_accepted_o(tlp_accepted),
      .err_bad_tlp_o (err_bad_tlp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // KNOBS
  int unsigned idle_pct;  // idle PHY beats, also inside TLPs
  int unsigned gap_pct;  // idle lanes between TLPs
  int unsigned short_pct;  // TLPs that fit one lane with their LCRC
  int unsigned fill_pct;  // TLPs whose LCRC takes a lane of its own
  int unsigned crc_pct;
  int unsigned phy_bad_pct;
  int unsigned dup_pct;
  int unsigned ahead_pct;
  int unsigned send_pct;  // chance per cycle that a due Ack or Nak leaves
  int unsigned link_period;  // cycles between link resets, 0 for none
  int unsigned reset_period;  // cycles between core resets, 0 for none
  int unsigned num_cycles;

  // TLPS
  class tlp_c;
    int unsigned id;
    logic [31:0] dw[$];  // as the TL must see it
    int unsigned tl_len;
    logic [11:0] seq;
    int seq_offset;
    bit crc_bad;
    bit phy_bad;
    bit live;  // start reached the unit in DL_Up
    bit killed;  // cut by link down before its end
    bit ended;
    bit decided;
    bit accepted;
    int end_cycle;
    int sop_lane;
    bit has_cr;
    hnt_dll_fc_type_e fc_type;
    int unsigned data_cr;
  endclass

  class lane_c;
    bit idle;
    logic [LaneDw-1:0][31:0] data;
    bit sop;
    bit eop;
    logic [2:0] eop_dw;
    tlp_c tlp;
  endclass

  lane_c lane_queue[$];
  int unsigned next_id;
  int cycle;

  // Flow-control class and data credits from header DW 0, after the PCIe
  // specification's credit rules (4 DWs a data credit).
  function automatic void header_credits(tlp_c tlp);
    logic [2:0] fmt;
    logic [4:0] typ;
    int unsigned length;
    fmt    = tlp.dw[0][7:5];
    typ    = tlp.dw[0][4:0];
    length = {tlp.dw[0][17:16], tlp.dw[0][31:24]};
    if (length == 0) length = 1024;
    if (typ inside {5'b01010, 5'b01011}) tlp.fc_type = FcCpl;
    else if (typ[4:3] == 2'b10) tlp.fc_type = FcP;
    else if (fmt[1] && typ == 5'b00000) tlp.fc_type = FcP;
    else tlp.fc_type = FcNp;
    tlp.data_cr = fmt[1] ? (length + 3) / 4 : 0;
  endfunction

  function automatic int unsigned pick_length();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < short_pct) return $urandom_range(7, 3);
    if (pick < short_pct + fill_pct) return 8 * $urandom_range(1, 6);
    if ($urandom_range(199) == 0) return 1024 + 4;
    return $urandom_range(80, 8);
  endfunction

  function automatic tlp_c make_tlp();
    tlp_c               tlp;
    int unsigned        hdr;
    int unsigned        data;
    bit                 digest;
    logic        [31:0] dw0;
    int unsigned        pick;
    tlp         = new();
    tlp.id      = next_id++;
    tlp.tl_len  = pick_length();
    tlp.phy_bad = ($urandom_range(99) < phy_bad_pct);
    tlp.crc_bad = !tlp.phy_bad && ($urandom_range(99) < crc_pct);
    dw0         = $urandom;
    if (tlp.tl_len <= 4 && $urandom_range(1) == 0) begin
      // Without data: memory read, completion or message
      pick = $urandom_range(2);
      dw0[7:0] = (pick == 0) ? {2'b00, tlp.tl_len == 4, 5'b00000} :
          (pick == 1) ? {3'b000, 5'b01010} : {2'b00, 1'b1, 2'b10, 3'($urandom)};
      if (pick != 0) tlp.tl_len = (pick == 2) ? 4 : 3;
      dw0[23] = 1'b0;
    end else begin
      if (tlp.tl_len < 4) tlp.tl_len = 4;
      pick = $urandom_range(3);
      if (pick == 2 && tlp.tl_len < 5) pick = 0;
      // Completions have 3 header DWs and messages 4
      if (pick == 1) hdr = 3;
      else if (pick == 2) hdr = 4;
      else hdr = (tlp.tl_len >= 5 && $urandom_range(1) == 0) ? 4 : 3;
      digest = (tlp.tl_len - hdr >= 2) && ($urandom_range(9) == 0);
      data   = tlp.tl_len - hdr - digest;
      case (pick)
        0: dw0[7:0] = {2'b01, hdr == 4, 5'b00000};  // memory write
        1: dw0[7:0] = {3'b010, 5'b01010};  // completion with data
        2: dw0[7:0] = {2'b01, 1'b1, 2'b10, 3'($urandom)};  // message with data
        default: dw0[7:0] = {2'b01, hdr == 4, 5'b01100};  // atomic
      endcase
      dw0[23] = digest;
      dw0[17:16] = 2'(data >> 8);
      dw0[31:24] = 8'(data);
    end
    tlp.dw.push_back(dw0);
    for (int unsigned index = 1; index < tlp.tl_len; index++) begin
      tlp.dw.push_back($urandom);
    end
    header_credits(tlp);
    // The PHY may end a TLP bad after any number of DWs.
    if (tlp.phy_bad && $urandom_range(3) == 0) begin
      int unsigned cut;
      cut = $urandom_range(tlp.tl_len);
      while (tlp.dw.size() > cut) void'(tlp.dw.pop_back());
      tlp.tl_len = cut;
    end
    // Distance of the sequence number from the expected one, applied when the
    // start is driven
    pick = $urandom_range(99);
    if (pick < dup_pct) begin
      tlp.seq_offset = -(($urandom_range(3) == 0) ? 2048 : $urandom_range(40, 1));
    end else if (pick < dup_pct + ahead_pct) begin
      tlp.seq_offset = ($urandom_range(3) == 0) ? 2047 : $urandom_range(40, 1);
    end else begin
      tlp.seq_offset = 0;
    end
    return tlp;
  endfunction

  // Lanes of one TLP followed by its LCRC DW, then idle lanes
  task automatic queue_tlp();
    tlp_c        tlp;
    int unsigned phy_len;
    int unsigned lanes;
    tlp     = make_tlp();
    phy_len = tlp.tl_len + 1;
    lanes   = (phy_len + LaneDw - 1) / LaneDw;
    for (int unsigned lane = 0; lane < lanes; lane++) begin
      lane_c item;
      item        = new();
      item.idle   = 1'b0;
      item.tlp    = tlp;
      item.sop    = (lane == 0);
      item.eop    = (lane == lanes - 1);
      item.eop_dw = 3'((phy_len - 1) % LaneDw);
      for (int unsigned dw = 0; dw < LaneDw; dw++) begin
        int unsigned index;
        index = lane * LaneDw + dw;
        if (index < tlp.tl_len) item.data[dw] = tlp.dw[index];
        else if (index == tlp.tl_len) item.data[dw] = {8'hc3, 24'(tlp.id)};  // LCRC position
        else item.data[dw] = $urandom;
      end
      lane_queue.push_back(item);
    end
    while ($urandom_range(
        99
    ) < gap_pct) begin
      lane_c item;
      item      = new();
      item.idle = 1'b1;
      item.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      lane_queue.push_back(item);
    end
  endtask

  // MODEL STATE
  // The receive state seen at the outputs in the present cycle.
  logic [11:0] m_nrs;
  bit m_nak_scheduled;
  bit m_pending;
  int unsigned m_timer;
  bit m_ack_due;
  bit m_nak_due;
  bit m_accepted;
  bit m_bad_tlp;
  tlp_c m_rcvd[$];
  logic [11:0] m_nrs_work;  // state between the two ends of one beat
  bit m_nak_work;
  bit m_nak_waiting;  // a Nak due and not yet sent
  bit m_nak_replaced;
  tlp_c ends_waiting[$];  // decided next cycle

  task automatic model_reset();
    ends_waiting    = {};
    m_nrs           = '0;
    m_nak_scheduled = 1'b0;
    m_pending       = 1'b0;
    m_timer         = 0;
    m_ack_due       = 1'b0;
    m_nak_due       = 1'b0;
    m_accepted      = 1'b0;
    m_bad_tlp       = 1'b0;
    m_rcvd          = {};
  endtask

  // TL SIDE
  tlp_c tl_expect[$];  // live TLPs in start order
  tlp_c tl_current;  // open at the TL
  int unsigned tl_lane_count;
  logic [31:0] tl_got[$];

  // COUNTERS
  int unsigned errors;
  int unsigned n_accepted;
  int unsigned n_dup;
  int unsigned n_bad;
  int unsigned n_phy_bad;
  int unsigned n_dead;
  int unsigned n_two_ends;
  int unsigned n_lcrc_lane;
  int unsigned n_lcrc_next_beat;
  int unsigned n_acks;
  int unsigned n_replaced;
  int unsigned n_naks;
  int unsigned n_closes;
  int unsigned n_link_resets;
  int unsigned n_core_resets;
  int unsigned n_delivered;
  int unsigned max_delay;

  task automatic fail(input string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 20) begin
      $fatal(1, "too many mismatches");
    end
  endtask

  // DRIVE RECORDS
  lane_c       driven       [ DllLanes];
  bit          driven_valid;
  bit          up_hist      [MaxCycles];
  bit          reset_hist   [MaxCycles];
  int unsigned limit_now;

  function automatic bit start_live(int at);
    if (at < LcrcLatency) return 1'b0;
    if (!up_hist[at-LcrcLatency]) return 1'b0;
    for (int back = at - LcrcLatency + 1; back <= at; back++) begin
      if (reset_hist[back]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Decision of one TLP end, in wire order
  task automatic decide(tlp_c tlp, output bit accepted, output bit dup, output bit bad,
                        output bit nak);
    logic [11:0] back;
    accepted = 1'b0;
    dup      = 1'b0;
    bad      = 1'b0;
    nak      = 1'b0;
    back     = m_nrs_work - tlp.seq;
    if (tlp.phy_bad || tlp.tl_len == 0) begin
      n_phy_bad++;
      return;
    end
    if (tlp.crc_bad || (back != 0 && back > 2048)) begin
      bad = 1'b1;
      nak = !m_nak_work;
      if (nak) m_nak_waiting = 1'b1;
      m_nak_work = 1'b1;
      n_bad++;
    end else if (back == 0) begin
      // A Nak not yet sent gives way to an Ack now that the TLP is in.
      accepted = 1'b1;
      if (m_nak_waiting) begin
        m_nak_replaced = 1'b1;
        n_replaced++;
      end
      m_nak_waiting = 1'b0;
      m_nrs_work++;
      m_nak_work = 1'b0;
      n_accepted++;
    end else begin
      dup = 1'b1;
      n_dup++;
    end
  endtask

  // CHECK OF ONE CYCLE
  // Called at the edge that ends cycle `cycle`, with the outputs and inputs of
  // that cycle.
  task automatic check_cycle();
    bit   any_accept;
    bit   any_dup;
    bit   any_bad;
    bit   covered;
    int   ends;
    tlp_c accepted_now[$];

    // Ack and Nak state and events, cleared at once by the core reset
    if (!rst_n) model_reset();
    if (ack_due !== m_ack_due) fail($sformatf("ack_due %0b, expected %0b", ack_due, m_ack_due));
    if (nak_due !== m_nak_due) fail($sformatf("nak_due %0b, expected %0b", nak_due, m_nak_due));
    if (acknak_seq !== m_nrs - 12'd1) begin
      fail($sformatf("acknak_seq %0d, expected %0d", acknak_seq, m_nrs - 12'd1));
    end
    if (tlp_accepted !== m_accepted) fail("tlp_accepted differs");
    if (err_bad_tlp !== m_bad_tlp) fail("err_bad_tlp differs");
    if (rcvd_valid !== ((m_rcvd.size() == 2) ? 2'b11 : (m_rcvd.size() == 1) ? 2'b01 : 2'b00)) begin
      fail($sformatf("rcvd_valid %b, expected %0d entries", rcvd_valid, m_rcvd.size()));
    end else begin
      foreach (m_rcvd[index]) begin
        if (rcvd[index].fc_type !== m_rcvd[index].fc_type ||
            rcvd[index].data !== 12'(m_rcvd[index].data_cr)) begin
          fail($sformatf(
               "rcvd[%0d] %0d/%0d, expected %0d/%0d",
               index,
               rcvd[index].fc_type,
               rcvd[index].data,
               m_rcvd[index].fc_type,
               m_rcvd[index].data_cr
               ));
        end
      end
    end
    if (ack_sent) n_acks++;
    if (nak_sent) n_naks++;

    check_tl();

    // Ends that entered in the last cycle are decided now, against the Ack and
    // Nak sent in this cycle, unless the link resets now.
    m_nrs_work     = m_nrs;
    m_nak_work     = m_nak_scheduled;
    m_nak_waiting  = m_nak_due && !nak_sent;
    m_nak_replaced = 1'b0;
    any_accept     = 1'b0;
    any_dup        = 1'b0;
    any_bad        = 1'b0;
    ends           = 0;
    if (rst_n && !link_reset) begin
      foreach (ends_waiting[index]) begin
        tlp_c tlp;
        bit   accepted;
        bit   dup;
        bit   bad;
        bit   nak;
        tlp = ends_waiting[index];
        if (tlp.killed) continue;
        decide(tlp, accepted, dup, bad, nak);
        tlp.decided  = 1'b1;
        tlp.accepted = accepted;
        any_accept |= accepted;
        any_dup |= dup;
        any_bad |= bad;
        if (accepted) accepted_now.push_back(tlp);
        ends++;
      end
    end
    ends_waiting = {};

    // Lanes entering in this cycle
    if (driven_valid) begin
      for (int lane = 0; lane < DllLanes; lane++) begin
        lane_c item;
        item = driven[lane];
        if (item.idle) continue;
        if (item.sop) begin
          item.tlp.live     = start_live(cycle);
          item.tlp.sop_lane = lane;
          if (item.tlp.live) tl_expect.push_back(item.tlp);
          else n_dead++;
        end
        if (item.eop) begin
          item.tlp.ended     = 1'b1;
          item.tlp.end_cycle = cycle;
          if (item.eop_dw == 0 && !item.sop) begin
            n_lcrc_lane++;
            if (lane == 0) n_lcrc_next_beat++;
          end
          if (item.tlp.live && !item.tlp.killed && !link_reset && rst_n) begin
            ends_waiting.push_back(item.tlp);
          end
        end
      end
    end
    if (ends == 2) n_two_ends++;

    covered = ack_sent || nak_sent;
    if (!rst_n || link_reset) begin
      model_reset();
    end else begin
      m_ack_due = (m_ack_due && !covered) || (m_pending && !covered && m_timer >= limit_now) ||
          any_dup || m_nak_replaced;
      m_nak_due = m_nak_waiting;
      if (covered || !m_pending) m_timer = 0;
      else if (m_timer < 65535) m_timer++;
      m_pending       = (m_pending && !covered) || any_accept;
      m_nrs           = m_nrs_work;
      m_nak_scheduled = m_nak_work;
      m_accepted      = any_accept;
      m_bad_tlp       = any_bad;
      m_rcvd          = accepted_now;
    end
  endtask

  // TL beats against the expected TLPs, DW by DW
  task automatic check_tl();
    if (!rst_n) begin
      if (rx_valid !== 1'b0) fail("TL beat during reset");
      tl_current = null;
      tl_expect  = {};
      return;
    end
    if (link_reset) begin
      if (tl_current != null) begin
        if (rx_valid !== 1'b1 || rx_sop !== 2'b00 || rx_eop !== 2'b01 || rx_discard !== 2'b01 ||
            rx_eop_dw[0] !== 3'd0) begin
          fail("no closing beat at link down");
        end
        n_closes++;
        for (int index = 0; index < tl_got.size(); index++) begin
          if (index < tl_current.dw.size() && tl_got[index] !== tl_current.dw[index]) begin
            fail($sformatf("TLP %0d cut DW %0d differs", tl_current.id, index));
          end
        end
        tl_current.killed = !tl_current.ended;
        void'(tl_expect.pop_front());
        tl_current = null;
      end else if (rx_valid !== 1'b0) begin
        fail("TL beat at link down without an open TLP");
      end
      // TLPs not yet begun at the TL are never presented
      while (tl_expect.size() != 0) begin
        tlp_c tlp;
        tlp = tl_expect.pop_front();
        tlp.killed = !tlp.ended;
        if (tlp.ended && cycle - tlp.end_cycle > MaxTlEndDelay) begin
          fail($sformatf("TLP %0d never reached the TL", tlp.id));
        end
      end
      return;
    end
    if (!dl_up && rx_valid) fail("TL beat outside DL_Up");
    if (rx_valid) begin
      for (int lane = 0; lane < DllLanes; lane++) begin
        if (rx_sop[lane]) begin
          if (tl_current != null) begin
            fail("TL start inside a TLP");
          end
          if (tl_expect.size() == 0) begin
            fail("TL start with no TLP expected");
            continue;
          end
          tl_current = tl_expect[0];
          tl_got = {};
          if (tl_current.sop_lane != lane) begin
            fail($sformatf(
                 "TLP %0d starts in lane %0d, sent in lane %0d",
                 tl_current.id,
                 lane,
                 tl_current.sop_lane
                 ));
          end
        end
        if (tl_current == null) begin
          if (rx_eop[lane] || rx_discard[lane]) fail("TL end outside a TLP");
          continue;
        end
        for (int dw = 0; dw < LaneDw; dw++) begin
          if (rx_eop[lane] && dw > rx_eop_dw[lane]) break;
          tl_got.push_back(rx_data[(lane*LaneDw+dw)*32+:32]);
        end
        if (rx_eop[lane]) begin
          tlp_c tlp;
          int   delay;
          tlp = tl_expect.pop_front();
          if (!tlp.decided) begin
            fail($sformatf("TLP %0d ends at the TL before its check", tlp.id));
          end
          if (rx_discard[lane] !== !tlp.accepted) begin
            fail($sformatf(
                 "TLP %0d discard %0b, accepted %0b", tlp.id, rx_discard[lane], tlp.accepted));
          end
          if (tlp.tl_len == 0) begin
            if (tl_got.size() != 1)
              fail($sformatf("empty TLP %0d as %0d DWs", tlp.id, tl_got.size()));
          end else if (tl_got.size() != tlp.tl_len) begin
            fail($sformatf(
                 "TLP %0d has %0d DWs at the TL, sent %0d", tlp.id, tl_got.size(), tlp.tl_len));
          end else begin
            for (int index = 0; index < tlp.tl_len; index++) begin
              if (tl_got[index] !== tlp.dw[index]) begin
                fail($sformatf(
                     "TLP %0d DW %0d is %h, sent %h", tlp.id, index, tl_got[index], tlp.dw[index]));
                break;
              end
            end
          end
          delay = cycle - tlp.end_cycle;
          if (delay > max_delay) max_delay = delay;
          n_delivered++;
          tl_current = null;
        end
      end
    end
    // End beats are due within the latency bound
    foreach (tl_expect[index]) begin
      if (tl_expect[index].ended && cycle - tl_expect[index].end_cycle >= MaxTlEndDelay) begin
        fail($sformatf(
             "TLP %0d not ended at the TL %0d cycles after its end",
             tl_expect[index].id,
             cycle - tl_expect[index].end_cycle
             ));
        void'(tl_expect.pop_front());
        tl_current = null;
        break;
      end
    end
  endtask

  // DRIVER
  // NEXT_RCV_SEQ expected when the TLP being driven ends, predicted at drive
  // time from the TLPs driven before it
  logic [11:0] pred_nrs;

  function automatic void predict_end(tlp_c tlp, bit sop_now);
    if ((tlp.live || (sop_now && start_live(
            cycle
        ))) && !tlp.killed && !tlp.phy_bad && !tlp.crc_bad && tlp.tl_len != 0 &&
            tlp.seq == pred_nrs) begin
      pred_nrs++;
    end
  endfunction

  task automatic drive_lanes(bit no_new);
    bit                              idle_beat;
    hnt_dll_rx_lane_t [DllLanes-1:0] lanes;
    logic             [DllLanes-1:0] crc_ok;
    idle_beat = ($urandom_range(99) < idle_pct);
    crc_ok    = '0;
    for (int lane = 0; lane < DllLanes; lane++) begin
      hnt_dll_rx_lane_t value;
      value.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      value.valid = !idle_beat;
      value.sop = 1'b0;
      value.eop = 1'b0;
      value.eop_dw = 3'($urandom);
      value.seq = 12'($urandom);
      value.bad = 1'($urandom);
      value.crc_ok = 1'b0;
      if (!idle_beat) begin
        lane_c item;
        while (!no_new && lane_queue.size() < 4) queue_tlp();
        if (lane_queue.size() == 0) begin
          item      = new();
          item.idle = 1'b1;
          item.data = value.data;
        end else begin
          item = lane_queue.pop_front();
        end
        driven[lane] = item;
        if (!item.idle) begin
          value.data = item.data;
          value.sop  = item.sop;
          value.eop  = item.eop;
          if (item.sop) begin
            item.tlp.seq = pred_nrs + 12'(item.tlp.seq_offset);
            value.seq = item.tlp.seq;
          end
          if (item.eop) begin
            value.eop_dw = item.eop_dw;
            value.bad = item.tlp.phy_bad;
            crc_ok[lane] = item.tlp.phy_bad ? 1'($urandom) : !item.tlp.crc_bad;
            predict_end(item.tlp, item.sop);
          end
        end else begin
          value.data = item.data;
        end
      end
      lanes[lane] = value;
    end
    in_lane   <= lanes;
    in_valid  <= {DllLanes{!idle_beat}};
    in_crc_ok <= crc_ok;
    driven_valid = !idle_beat;
  endtask

  task automatic drive_idle();
    hnt_dll_rx_lane_t [DllLanes-1:0] lanes;
    for (int lane = 0; lane < DllLanes; lane++) begin
      lanes[lane]      = '0;
      lanes[lane].data = {8{$urandom}};
      lanes[lane].sop  = 1'($urandom);
      lanes[lane].eop  = 1'($urandom);
    end
    in_lane   <= lanes;
    in_valid  <= '0;
    in_crc_ok <= '0;
    driven_valid = 1'b0;
  endtask

  // Keeps only the rest of the TLP in progress
  task automatic cut_tail();
    lane_c tail[$];
    while (lane_queue.size() != 0 && !lane_queue[0].sop && !lane_queue[0].idle) begin
      tail.push_back(lane_queue.pop_front());
    end
    lane_queue = tail;
  endtask

  // Link down cuts the PHY stream: the lanes of the TLP in progress stop, or
  // come ended bad.
  task automatic cut_stream();
    lane_c tail[$];
    while (lane_queue.size() != 0 && !lane_queue[0].sop && !lane_queue[0].idle) begin
      tail.push_back(lane_queue.pop_front());
    end
    lane_queue = {};
    if (tail.size() != 0 && $urandom_range(1) == 0) begin
      tail[tail.size()-1].tlp.phy_bad = 1'b1;
      foreach (tail[index]) lane_queue.push_back(tail[index]);
    end
    pred_nrs = '0;
  endtask

  // ACK AND NAK SENDER
  // As in the transmit mux, a slot for a DLLP opens at random and takes the
  // Nak due, else the Ack due, of the same cycle.
  logic send_slot;

  assign nak_sent = send_slot && nak_due;
  assign ack_sent = send_slot && ack_due && !nak_due;

  task automatic drive_sender(bit quiet);
    send_slot <= !quiet && ($urandom_range(99) < send_pct);
  endtask

  // LINK AND RESET SCHEDULE
  int link_down_left;  // cycles of link reset left
  int up_wait_left;  // cycles between link reset and DL_Up
  int reset_left;

  // MAIN LOOP
  initial begin
    errors = 0;
    n_accepted = 0;
    n_dup = 0;
    n_bad = 0;
    n_phy_bad = 0;
    n_dead = 0;
    n_two_ends = 0;
    n_lcrc_lane = 0;
    n_lcrc_next_beat = 0;
    n_acks = 0;
    n_replaced = 0;
    n_naks = 0;
    n_closes = 0;
    n_link_resets = 0;
    n_core_resets = 0;
    n_delivered = 0;
    max_delay = 0;
    next_id = 0;
    pred_nrs = '0;
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 40000;
    if (!$value$plusargs("idle_pct=%d", idle_pct)) idle_pct = 20;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 30;
    if (!$value$plusargs("short_pct=%d", short_pct)) short_pct = 30;
    if (!$value$plusargs("fill_pct=%d", fill_pct)) fill_pct = 20;
    if (!$value$plusargs("crc_pct=%d", crc_pct)) crc_pct = 5;
    if (!$value$plusargs("phy_bad_pct=%d", phy_bad_pct)) phy_bad_pct = 4;
    if (!$value$plusargs("dup_pct=%d", dup_pct)) dup_pct = 5;
    if (!$value$plusargs("ahead_pct=%d", ahead_pct)) ahead_pct = 3;
    if (!$value$plusargs("send_pct=%d", send_pct)) send_pct = 40;
    if (!$value$plusargs("link_period=%d", link_period)) link_period = 3000;
    if (!$value$plusargs("reset_period=%d", reset_period)) reset_period = 0;
    if (!$value$plusargs("limit=%d", limit_now)) limit_now = 30;
    if (num_cycles + 100 > MaxCycles) $fatal(1, "cycles over %0d", MaxCycles);
    cfg              = '0;
    cfg.acknak_limit = 16'(limit_now);
    model_reset();
    tl_current     = null;
    link_down_left = 0;
    up_wait_left   = 4;
    reset_left     = 0;
    rst_n          = 1'b1;
    link_reset     = 1'b1;
    dl_up          = 1'b0;
    send_slot      = 1'b0;
    drive_idle();
    #1 rst_n = 1'b0;
    cycle = -1;
    repeat (3) @(posedge clk);
    // Lanes arrive in the first cycle after reset, outside DL_Up.
    rst_n <= 1'b1;
    link_reset <= 1'b0;
    cycle = 0;
    up_hist[0] = 1'b0;
    reset_hist[0] = 1'b0;
    drive_lanes(1'b0);

    // Cycle 0 starts at this edge.
    forever begin
      bit quiet;
      bit draining;
      bit next_rst_n;
      bit next_link_reset;
      bit next_dl_up;
      @(posedge clk);
      // Checks of the cycle that ends here
      check_cycle();
      quiet = !rst_n || link_reset;
      cycle++;
      if (cycle >= num_cycles + 60) break;
      draining        = (cycle >= num_cycles);

      // Link and reset schedule of the new cycle
      next_rst_n      = rst_n;
      next_link_reset = link_reset;
      next_dl_up      = dl_up;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) next_rst_n = 1'b1;
      end else if (!draining && reset_period != 0 && $urandom_range(reset_period - 1) == 0) begin
        next_rst_n = 1'b0;
        reset_left = $urandom_range(4, 1);
        n_core_resets++;
        cut_stream();
        link_down_left  = 0;
        up_wait_left    = $urandom_range(8, 1);
        next_link_reset = 1'b1;
        next_dl_up      = 1'b0;
      end
      if (next_rst_n) begin
        if (link_down_left > 0) begin
          link_down_left--;
          if (link_down_left == 0) next_link_reset = 1'b0;
        end else if (up_wait_left > 0) begin
          next_link_reset = 1'b0;
          up_wait_left--;
          if (up_wait_left == 0) next_dl_up = 1'b1;
        end else if (!draining && link_period != 0 && $urandom_range(link_period - 1) == 0) begin
          next_link_reset = 1'b1;
          next_dl_up      = 1'b0;
          link_down_left  = $urandom_range(12, 1);
          up_wait_left    = $urandom_range(10, 1);
          n_link_resets++;
          cut_stream();
        end
      end
      rst_n      <= next_rst_n;
      link_reset <= next_link_reset;
      dl_up      <= next_dl_up;
      up_hist[cycle]    = next_dl_up;
      reset_hist[cycle] = next_link_reset || !next_rst_n;

      // Inputs of the new cycle
      if (draining && cycle == num_cycles) begin
        cut_tail();
      end
      if (!next_rst_n) drive_idle();
      else drive_lanes(draining);
      drive_sender(quiet || !next_rst_n || next_link_reset || draining);
    end

    $display("accepted %0d duplicates %0d bad %0d phy-bad %0d dead %0d delivered %0d", n_accepted,
             n_dup, n_bad, n_phy_bad, n_dead, n_delivered);
    $display("two ends %0d LCRC lanes %0d of them in the next beat %0d acks %0d naks %0d",
             n_two_ends, n_lcrc_lane, n_lcrc_next_beat, n_acks, n_naks);
    $display("Naks replaced by Acks %0d", n_replaced);
    $display("link resets %0d closing beats %0d core resets %0d longest TL delay %0d",
             n_link_resets, n_closes, n_core_resets, max_delay);
    $display("FIGURE rx_check longest TL end delay %0d cycles after the PHY end beat",
             max_delay + LcrcLatency);
    if (tl_expect.size() != 0) fail($sformatf("%0d TLPs never reached the TL", tl_expect.size()));
    if (n_accepted == 0 || n_delivered == 0 || n_acks == 0) fail("no traffic accepted");
    if (crc_pct != 0 && n_naks == 0) fail("no Nak sent");
    if (dup_pct != 0 && n_dup == 0) fail("no duplicate");
    if (crc_pct != 0 && send_pct < 50 && n_replaced == 0) fail("no Nak replaced by an Ack");
    if (short_pct != 0 && n_two_ends == 0) fail("no beat with two ends");
    if (fill_pct != 0 && n_lcrc_next_beat == 0) fail("no LCRC alone in lane 0");
    if (link_period != 0 && (n_link_resets == 0 || n_closes == 0)) begin
      fail("no link reset with a TLP open at the TL");
    end
    if (reset_period != 0 && n_core_resets == 0) fail("no core reset");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
