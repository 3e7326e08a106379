// Flow control unit testbench: link partner, transaction layer and transmit mux models with a reference of the credit rules.
module tb_hnt_dll_fc;
  import hnt_dll_pkg::*;

  localparam int Types = 3;
  localparam int Slots = DllDllpSlots;
  localparam int Hist = 16;
  localparam int RequiredBound = 8;  // cycles from the acknowledge to the urgent UpdateFC
  localparam int SlowTake = 20;  // longest wait of the mux model for an ordinary UpdateFC

  // DUT
  logic                           clk;
  logic                           rst_n;
  hnt_dll_cfg_t                   cfg;
  hnt_dll_state_e                 state;
  logic                           link_reset;
  logic                           scaled_fc;
  hnt_dll_dllp_t   [   Slots-1:0] dllp;
  logic                           fi1_done;
  hnt_dll_fc_cnt_t                fc_limit;
  logic                           fc_limit_valid;
  hnt_dll_fc_cnt_t                fc_alloc;
  logic                           fc_update_req;
  logic                           fc_update_ack;
  logic            [DllLanes-1:0] cons_valid;
  hnt_dll_tlp_cr_t [DllLanes-1:0] cons;
  logic            [DllLanes-1:0] rcvd_valid;
  hnt_dll_tlp_cr_t [DllLanes-1:0] rcvd;
  logic                           fc_dllp_valid;
  logic            [  DllDwW-1:0] fc_dllp_body;
  logic                           fc_dllp_urgent;
  logic                           fc_dllp_taken;
  logic                           err_fc_protocol;

  hnt_dll_fc dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_i            (cfg),
      .state_i          (state),
      .link_reset_i     (link_reset),
      .scaled_fc_i      (scaled_fc),
      .dllp_i           (dllp),
      .fi1_done_o       (fi1_done),
      .fc_limit_o       (fc_limit),
      .fc_limit_valid_o (fc_limit_valid),
      .fc_alloc_i       (fc_alloc),
      .fc_update_req_i  (fc_update_req),
      .fc_update_ack_o  (fc_update_ack),
      .cons_valid_i     (cons_valid),
      .cons_i           (cons),
      .rcvd_valid_i     (rcvd_valid),
      .rcvd_i           (rcvd),
      .fc_dllp_valid_o  (fc_dllp_valid),
      .fc_dllp_body_o   (fc_dllp_body),
      .fc_dllp_urgent_o (fc_dllp_urgent),
      .fc_dllp_taken_i  (fc_dllp_taken),
      .err_fc_protocol_o(err_fc_protocol)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // KNOBS
  int cycles = 40000;
  int scaled_pct = 100;  // links with Scaled Flow Control
  int err_pct = 0;  // partner FC DLLPs that break a rule
  int down_permil = 0;  // link down chance per 10,000 cycles
  int inf_pct = 20;  // partner fields given as infinite
  int dllp_pct = 30;  // cycles with partner DLLPs
  int tlp_pct = 60;  // cycles with TL starts
  int small_buffers = 0;  // partner buffers near the TL maximum or below
  int rx_pct = 50;  // cycles with partner TLPs to us
  int quiet = 0;  // no credit changes: UpdateFCs come from the timer alone
  int init2_hold = 40;  // longest stay in FC_INIT2
  int rst_permil = 0;  // rst_n chance per 10,000 cycles
  int rst_left = 0;
  int resets = 0;
  int direct_pct = 0;  // links with a direct reset
  int errors = 0;
  int checks = 0;

  // Direct resets, with link_reset low and the state input held
  bit direct_reset = 1'b0;  // the present rst_n is one
  hnt_dll_state_e direct_at = DlInactive;  // state of the next one, DlInactive for none
  int direct_wait = 0;  // cycles in that state before it
  int direct_hold = 0;  // cycles left in FC_INIT2 or DL_Active before link down
  bit direct_watch = 1'b0;  // no InitFC recorded yet since a direct reset in FC_INIT1
  int direct_resets = 0;
  int direct_in_init1 = 0;
  int direct_in_init2 = 0;
  int direct_in_active = 0;
  int direct_recorded = 0;  // direct resets followed by a recorded InitFC

  // REFERENCE STATE
  int cyc = 0;
  int part_lim_h[Types];  // partner limits, in credits
  int part_lim_d[Types];
  int code_h[Types];  // scale code 0, 1, 2 for x1, x4, x16
  int code_d[Types];
  bit [1:0] field_sc_h[Types];
  bit [1:0] field_sc_d[Types];
  bit inf_h[Types];
  bit inf_d[Types];
  bit recorded[Types];
  int cons_h[Types];
  int cons_d[Types];
  // History by cycle: limits after the DLLPs of a cycle, consumed after its starts
  int hist_lim_h[Hist][Types];
  int hist_lim_d[Hist][Types];
  bit hist_inf_h[Hist][Types];
  bit hist_inf_d[Hist][Types];
  int hist_code_h[Hist][Types];
  int hist_code_d[Hist][Types];
  bit hist_rec[Hist][Types];
  int hist_cons_h[Hist][Types];
  int hist_cons_d[Hist][Types];
  bit hist_err[Hist];
  bit hist_valid[Hist];  // the cycle was after the last link reset
  hnt_dll_fc_cnt_t hist_alloc[Hist];
  hnt_dll_fc_cnt_t hist_taken[Hist];

  // Partner model
  int buf_h[Types];  // partner receive buffer in credits
  int buf_d[Types];
  int init_field_h[Types];
  int init_field_d[Types];
  bit [1:0] init_sc_h[Types];
  bit [1:0] init_sc_d[Types];
  int part_freed_h[Types];  // credits the partner has freed
  int part_freed_d[Types];
  int part_rcvd_h[Types];  // our TLPs the partner has received
  int part_rcvd_d[Types];
  int adv_h[Types];  // our credits as the partner last heard them
  int adv_d[Types];
  bit adv_known[Types];
  int sent_rx_h[Types];  // TLPs the partner sent us
  int sent_rx_d[Types];

  // TL model
  hnt_dll_fc_cnt_t tl_limit;
  bit tl_limit_seen;
  bit tl_inf_h[Types];  // from the first strobe of the link
  bit tl_inf_d[Types];
  bit fi1_seen = 1'b0;
  int tl_cons_h[Types];
  int tl_cons_d[Types];
  int tl_alloc_h[Types];
  int tl_alloc_d[Types];
  hnt_dll_fc_cnt_t tl_taken;
  int tl_free_h[$];  // credits the TL will free, one entry per received TLP
  int tl_free_d[$];
  int tl_free_t[$];
  int tl_free_at[$];
  int req_wait = 0;

  // Own DLLP tracking
  int sent_h[Types];  // our last formed values per type
  int sent_d[Types];
  bit own_inf_h[Types];
  bit own_inf_d[Types];
  int required_at[Types];  // first acknowledge of a required update still owed, or -1
  int required_last[Types];  // last such acknowledge
  int fast_due = -1;  // cycle in which a required UpdateFC must be formed
  int read_h[Types];  // fc_alloc at the last request or acknowledge
  int read_d[Types];
  int short_for[Types];  // cycles the partner has been short while freed credits wait
  localparam int ShortBound = 12;
  int adv_h_old[Types];  // partner view and received counts one and two steps back
  int adv_d_old[Types];
  int rx_h_old[Types];
  int rx_d_old[Types];
  int adv_h_new[Types];
  int adv_d_new[Types];
  int rx_h_new[Types];
  int rx_d_new[Types];
  bit [Types-1:0] fast_types;
  int last_form[Types];
  int init_seen_at[Types];
  int take_wait = 0;
  int take_delay = 0;
  bit valid_prev = 1'b0;
  logic [31:0] body_prev;
  bit urgent_prev = 1'b0;
  int replaced = 0;
  bit scaled_prev = 1'b0;
  bit taken_prev = 1'b0;
  hnt_dll_fc_cnt_t limit_prev;
  hnt_dll_state_e state_prev;
  int state_since = 0;
  int state_hold = 0;
  int link_count = 0;
  int required_seen = 0;
  int urgent_seen = 0;
  int strobes = 0;
  int err_seen = 0;
  int updates_seen = 0;
  int wraps_h = 0;
  int clamped = 0;  // reference fields held at the TL maximum

  function automatic int mask(int width);
    return (1 << width) - 1;
  endfunction

  function automatic int tl_field(int lim, int consumed, int width, int maximum, int tl_width,
                                  bit infinite);
    int avail;
    if (infinite) return 0;
    avail = (lim - consumed) & mask(width);
    if (avail > mask(width - 1)) begin
      $error("partner limit %0d below consumed %0d at width %0d", lim, consumed, width);
      errors++;
      avail = 0;
    end
    if (avail > maximum) begin
      avail = maximum;
      clamped++;
    end
    return (consumed + avail) & mask(tl_width);
  endfunction

  function automatic hnt_dll_fc_cnt_t expected_limit(int lim_idx, int cons_idx);
    hnt_dll_fc_cnt_t e;
    int h[Types];
    int d[Types];
    for (int t = 0; t < Types; t++) begin
      h[t] = tl_field(
          hist_lim_h[lim_idx][t],
          hist_cons_h[cons_idx][t],
          FcHdrW + 2 * hist_code_h[lim_idx][t],
          FcHdrMax,
          FcHdrW,
          hist_inf_h[lim_idx][t]
      );
      d[t] = tl_field(
          hist_lim_d[lim_idx][t],
          hist_cons_d[cons_idx][t],
          FcDataW + 2 * hist_code_d[lim_idx][t],
          FcDataMax,
          FcDataW,
          hist_inf_d[lim_idx][t]
      );
    end
    e.ph   = FcHdrW'(h[0]);
    e.pd   = FcDataW'(d[0]);
    e.nph  = FcHdrW'(h[1]);
    e.npd  = FcDataW'(d[1]);
    e.cplh = FcHdrW'(h[2]);
    e.cpld = FcDataW'(d[2]);
    return e;
  endfunction

  function automatic int cnt_h(hnt_dll_fc_cnt_t c, int t);
    return (t == 0) ? int'(c.ph) : (t == 1) ? int'(c.nph) : int'(c.cplh);
  endfunction

  function automatic int cnt_d(hnt_dll_fc_cnt_t c, int t);
    return (t == 0) ? int'(c.pd) : (t == 1) ? int'(c.npd) : int'(c.cpld);
  endfunction

  function automatic int code_of(bit [1:0] field);
    if (!scaled_fc) return 0;
    return (field == Scale4) ? 1 : (field == Scale16) ? 2 : 0;
  endfunction

  task automatic fail(string what);
    $error("cycle %0d: %s", cyc, what);
    errors++;
  endtask

  // Reference state into one cycle of the history
  task automatic hist_write(int idx);
    for (int t = 0; t < Types; t++) begin
      hist_lim_h[idx][t]  = part_lim_h[t];
      hist_lim_d[idx][t]  = part_lim_d[t];
      hist_inf_h[idx][t]  = inf_h[t];
      hist_inf_d[idx][t]  = inf_d[t];
      hist_code_h[idx][t] = code_h[t];
      hist_code_d[idx][t] = code_d[t];
      hist_rec[idx][t]    = recorded[t];
      hist_cons_h[idx][t] = cons_h[t];
      hist_cons_d[idx][t] = cons_d[t];
    end
  endtask

  // CHECKS AND REFERENCE, ONE CALL PER CYCLE
  task automatic step();
    int now;
    int prev;
    bit up_now;
    bit err_expect;
    bit recorded_before[Types];
    hnt_dll_fc_cnt_t expect_limit;

    now = cyc % Hist;
    for (int t = 0; t < Types; t++) begin
      adv_h_old[t] = adv_h_new[t];
      adv_d_old[t] = adv_d_new[t];
      rx_h_old[t]  = rx_h_new[t];
      rx_d_old[t]  = rx_d_new[t];
      adv_h_new[t] = adv_h[t];
      adv_d_new[t] = adv_d[t];
      rx_h_new[t]  = sent_rx_h[t];
      rx_d_new[t]  = sent_rx_d[t];
    end
    prev   = (cyc + Hist - 1) % Hist;
    up_now = (state == DlInit2) || (state == DlActive);

    // Nothing is presented during rst_n
    if (!rst_n) begin
      if (fc_limit_valid || fc_update_ack || fc_dllp_valid || err_fc_protocol || fi1_done) begin
        fail("output active during rst_n");
      end
      hist_valid[now] = 1'b0;
      hist_err[now]   = 1'b0;
      hist_alloc[now] = fc_alloc;
      hist_taken[now] = hist_taken[prev];
      limit_prev      = fc_limit;
      valid_prev      = 1'b0;
      taken_prev      = 1'b0;
      req_wait        = 0;
      fi1_seen        = 1'b0;
      return;
    end

    if (link_reset) direct_watch = 1'b0;

    // DLLPs of this cycle against the consumed count left by earlier cycles. Every
    // InitFC of a type not recorded before this cycle is checked, and the first good
    // one is recorded.
    err_expect = 1'b0;
    for (int t = 0; t < Types; t++) recorded_before[t] = recorded[t];
    for (int s = 0; s < Slots; s++) begin
      int t;
      int h;
      int d;
      bit bad;
      if (!dllp[s].valid || dllp[s].fc_type == hnt_dll_fc_type_e'(2'd3)) continue;
      t = int'(dllp[s].fc_type);
      if ((dllp[s].kind == DllpKindInitFc1 || dllp[s].kind == DllpKindInitFc2)
          && state == DlInit1 && !recorded_before[t]) begin
        h = int'(dllp[s].hdr_fc) << (2 * code_of(dllp[s].hdr_scale));
        d = int'(dllp[s].data_fc) << (2 * code_of(dllp[s].data_scale));
        bad = (h > mask(FcHdrW + 2 * code_of(dllp[s].hdr_scale) - 1)) ||
            (d > mask(FcDataW + 2 * code_of(dllp[s].data_scale) - 1));
        if (bad) begin
          err_expect = 1'b1;
        end else if (!recorded[t]) begin
          if (direct_watch) direct_recorded++;
          direct_watch  = 1'b0;
          recorded[t]   = 1'b1;
          part_lim_h[t] = h;
          part_lim_d[t] = d;
          inf_h[t]      = (h == 0);
          inf_d[t]      = (d == 0);
          code_h[t]     = code_of(dllp[s].hdr_scale);
          code_d[t]     = code_of(dllp[s].data_scale);
          field_sc_h[t] = dllp[s].hdr_scale;
          field_sc_d[t] = dllp[s].data_scale;
        end
      end else if (dllp[s].kind == DllpKindUpdFc && up_now) begin
        int wh;
        int wd;
        wh = FcHdrW + 2 * code_h[t];
        wd = FcDataW + 2 * code_d[t];
        h = int'(dllp[s].hdr_fc) << (2 * code_h[t]);
        d = int'(dllp[s].data_fc) << (2 * code_d[t]);
        bad = (!inf_h[t] && (((h - hist_cons_h[prev][t]) & mask(wh)) > mask(wh - 1))) ||
            (!inf_d[t] && (((d - hist_cons_d[prev][t]) & mask(wd)) > mask(wd - 1))) ||
            (scaled_fc &&
             (dllp[s].hdr_scale != field_sc_h[t] || dllp[s].data_scale != field_sc_d[t]));
        if (bad) begin
          err_expect = 1'b1;
        end else begin
          if (!inf_h[t]) part_lim_h[t] = h;
          if (!inf_d[t]) part_lim_d[t] = d;
        end
      end
    end

    // Starts taken from the TL in this cycle
    for (int lane = 0; lane < DllLanes; lane++) begin
      if (cons_valid[lane]) begin
        int t;
        t = int'(cons[lane].fc_type);
        cons_h[t] = cons_h[t] + 1;
        cons_d[t] = cons_d[t] + int'(cons[lane].data);
        if ((cons_h[t] & mask(FcHdrFullW)) == 0) wraps_h++;
      end
    end

    hist_write(now);
    hist_err[now]   = err_expect;
    hist_valid[now] = !link_reset;
    hist_alloc[now] = fc_alloc;

    // Link state cleared: no limit and no InitFC progress once the link has
    // been down for a cycle
    if (state == DlInactive && state_prev == DlInactive) begin
      if (fc_limit != '0) fail("fc_limit not cleared while the link is down");
      if (fi1_done) fail("fi1_done while the link is down");
    end

    // Protocol error one cycle after the DLLP
    if (hist_valid[prev] && (err_fc_protocol != hist_err[prev])) begin
      fail($sformatf("err_fc_protocol %0b, expected %0b", err_fc_protocol, hist_err[prev]));
    end
    if (err_fc_protocol) err_seen++;
    checks++;

    // fi1_done three cycles after the last InitFC recorded, and never while a
    // type is not recorded
    if (hist_valid[(cyc+Hist-3)%Hist]) begin
      bit all_rec;
      all_rec = hist_rec[(cyc + Hist - 3) % Hist][0] && hist_rec[(cyc + Hist - 3) % Hist][1]
                && hist_rec[(cyc + Hist - 3) % Hist][2];
      if (state == DlInit1 && fi1_done != all_rec) begin
        fail($sformatf("fi1_done %0b, expected %0b", fi1_done, all_rec));
      end else if (fi1_done && !all_rec) begin
        fail($sformatf("fi1_done in %s with a type not recorded", state.name()));
      end
    end

    // TL limits: limits of three cycles ago, consumed of two
    if (up_now) begin
      expect_limit = expected_limit((cyc + Hist - 3) % Hist, (cyc + Hist - 2) % Hist);
      if (fc_limit != expect_limit) begin
        fail($sformatf("fc_limit %h, expected %h", fc_limit, expect_limit));
      end
      if (fc_limit_valid != ((state_prev == DlInit1) || (fc_limit != limit_prev))) begin
        fail($sformatf(
             "fc_limit_valid %0b with limit %h after %h", fc_limit_valid, fc_limit, limit_prev));
      end
      checks++;
    end else if (fc_limit_valid) begin
      fail("fc_limit_valid outside DL_Up");
    end
    if (fc_limit_valid) begin
      strobes++;
      if (!tl_limit_seen) begin
        for (int t = 0; t < Types; t++) begin
          tl_inf_h[t] = (cnt_h(fc_limit, t) == 0);
          tl_inf_d[t] = (cnt_d(fc_limit, t) == 0);
        end
      end
      tl_limit      = fc_limit;
      tl_limit_seen = 1'b1;
    end
    fi1_seen   = fi1_done && (state == DlInit1);
    limit_prev = fc_limit;

    // Update handshake
    if (fc_update_ack && !fc_update_req) fail("fc_update_ack without a request");
    req_wait = (fc_update_req && !fc_update_ack) ? req_wait + 1 : 0;
    if (req_wait > 4) fail("fc_update_req not acknowledged within 4 cycles");

    // InitFC repetition is measured from the entry to each state
    if ((state == DlInit1 || state == DlInit2) && state != state_prev) begin
      for (int t = 0; t < Types; t++) init_seen_at[t] = cyc;
    end

    // FC DLLP formed in this cycle
    // An ordinary UpdateFC still held may be replaced by a required one, and
    // its type is then owed again
    if (fc_dllp_valid && valid_prev && !taken_prev && fc_dllp_body != body_prev) begin
      int held;
      held = int'(body_prev[5:4]);
      if (urgent_prev) fail("urgent FC DLLP replaced before it was taken");
      if (held < Types) begin
        sent_h[held] = adv_h[held];
        sent_d[held] = adv_d[held];
      end
      replaced++;
      form_dllp();
    end else if (fc_dllp_valid && (!valid_prev || taken_prev)) begin
      form_dllp();
    end
    if (!fc_dllp_valid && fc_dllp_taken) fail("fc_dllp_taken without valid");

    // fc_alloc read at a request or an acknowledge: a change is required when
    // the partner had no header credit or less than one MPS of data credit of
    // the type, counted from the last formed values. When the output register
    // is free, a required type must be formed in the next cycle.
    hist_taken[now] = hist_taken[prev];
    if (fc_update_ack) hist_taken[now] = fc_alloc;
    if (fast_due == cyc) begin
      fail("required UpdateFC not formed in the cycle after the request");
    end
    fast_due = -1;
    // A partner short of credit of a type must hear of credits freed for it
    // soon, also when it ran short after the request: an UpdateFC of the type
    // reaches the mux within a few cycles
    for (int t = 0; t < Types; t++) begin
      bit waiting;
      bit short;
      waiting = (read_h[t] != adv_h[t]) || (read_d[t] != adv_d[t]);
      short = (!own_inf_h[t] && (((adv_h[t] - sent_rx_h[t]) & mask(FcHdrW)) == 0)) ||
          (!own_inf_d[t] && (((adv_d[t] - sent_rx_d[t]) & mask(FcDataW)) < (8 << cfg.mps)));
      if (state == DlActive && adv_known[t] && waiting && short) short_for[t]++;
      else short_for[t] = 0;
      if (short_for[t] > ShortBound) begin
        fail($sformatf(
             "partner short of type %0d credit for %0d cycles with freed credits waiting",
             t,
             short_for[t]
             ));
        short_for[t] = 0;
      end
    end
    if (fc_update_req || fc_update_ack) begin
      for (int t = 0; t < Types; t++) begin
        read_h[t] = cnt_h(fc_alloc, t);
        read_d[t] = cnt_d(fc_alloc, t);
      end
    end
    if ((fc_update_req || fc_update_ack) && state == DlActive) begin
      int mps_cr;
      bit any_now;
      mps_cr = 8 << cfg.mps;
      any_now = 1'b0;
      fast_types = '0;
      for (int t = 0; t < Types; t++) begin
        bit changed;
        bit hdr_out;
        bit data_low;
        changed  = (cnt_h(fc_alloc, t) != sent_h[t]) || (cnt_d(fc_alloc, t) != sent_d[t]);
        hdr_out  = !own_inf_h[t] && (((adv_h[t] - sent_rx_h[t]) & mask(FcHdrW)) == 0);
        data_low = !own_inf_d[t] && (((adv_d[t] - sent_rx_d[t]) & mask(FcDataW)) < mps_cr);
        if (changed && (hdr_out || data_low)) begin
          if (required_at[t] < 0) required_at[t] = cyc;
          required_last[t] = cyc;
          required_seen++;
          any_now = 1'b1;
        end
      end
      for (int t = 0; t < Types; t++) begin
        if (required_at[t] >= 0) fast_types[t] = 1'b1;
      end
      if (any_now && (!fc_dllp_valid || fc_dllp_taken || !fc_dllp_urgent)) fast_due = cyc + 1;
    end
    for (int t = 0; t < Types; t++) begin
      if (required_at[t] >= 0 && cyc - required_at[t] > RequiredBound) begin
        fail($sformatf("required UpdateFC of type %0d not sent within %0d cycles", t, RequiredBound
             ));
        required_at[t] = -1;
      end
    end

    // Credits the partner's TLPs use in this cycle
    for (int lane = 0; lane < DllLanes; lane++) begin
      if (rcvd_valid[lane]) begin
        int t;
        t = int'(rcvd[lane].fc_type);
        sent_rx_h[t] = sent_rx_h[t] + 1;
        sent_rx_d[t] = sent_rx_d[t] + int'(rcvd[lane].data);
      end
    end

    // Taken by the mux model
    if (fc_dllp_taken) begin
      take_dllp();
    end

    valid_prev  = fc_dllp_valid;
    taken_prev  = fc_dllp_taken;
    body_prev   = fc_dllp_body;
    urgent_prev = fc_dllp_urgent;
    scaled_prev = scaled_fc;
  endtask

  // A DLLP loaded at the end of the last cycle, from the state and values of that cycle
  task automatic form_dllp();
    int t;
    int h;
    int d;
    bit [1:0] kind;
    int prev;
    int prev2;
    hnt_dll_state_e form_state;
    prev       = (cyc + Hist - 1) % Hist;
    prev2      = (cyc + Hist - 2) % Hist;
    form_state = state_prev;
    kind       = fc_dllp_body[7:6];
    t          = int'(fc_dllp_body[5:4]);
    h          = int'({fc_dllp_body[13:8], fc_dllp_body[23:22]});
    d          = int'({fc_dllp_body[19:16], fc_dllp_body[31:24]});
    if (fc_dllp_body[3:0] != 4'b0000 || t >= Types) fail("FC DLLP type byte");
    if (fc_dllp_body[15:14] != (scaled_prev ? Scale1 : ScaleNone)
        || fc_dllp_body[21:20] != (scaled_prev ? Scale1 : ScaleNone)) begin
      fail("FC DLLP scale fields");
    end
    if (t >= Types) return;
    if (form_state == DlInit1 || form_state == DlInit2) begin
      if (kind != (form_state == DlInit1 ? DllpInitFc1[3:2] : DllpInitFc2[3:2])) begin
        fail($sformatf("DLLP kind %b formed in state %s", kind, form_state.name()));
      end
      if (h != cnt_h(hist_alloc[prev], t) || d != cnt_d(hist_alloc[prev], t)) begin
        fail($sformatf(
             "InitFC type %0d carries %0d/%0d, fc_alloc was %0d/%0d",
             t,
             h,
             d,
             cnt_h(
                 hist_alloc[prev], t
             ),
             cnt_d(
                 hist_alloc[prev], t
             )
             ));
      end
      if (!fc_dllp_urgent) fail("InitFC not urgent");
      own_inf_h[t] = (h == 0);
      own_inf_d[t] = (d == 0);
      if (init_seen_at[t] >= 0 && cyc - init_seen_at[t] > cfg.initfc_limit + 4) begin
        fail($sformatf("InitFC of type %0d repeated after %0d cycles", t, cyc - init_seen_at[t]));
      end
      init_seen_at[t] = cyc;
    end else if (form_state == DlActive) begin
      if (kind != DllpUpdateFc[3:2]) fail($sformatf("DLLP kind %b formed in DL_Active", kind));
      if (h != cnt_h(hist_alloc[prev], t) || d != cnt_d(hist_alloc[prev], t)) begin
        fail($sformatf(
             "UpdateFC type %0d carries %0d/%0d, fc_alloc was %0d/%0d",
             t,
             h,
             d,
             cnt_h(
                 hist_alloc[prev], t
             ),
             cnt_d(
                 hist_alloc[prev], t
             )
             ));
      end
      if (own_inf_h[t] && own_inf_d[t]) fail("UpdateFC for an infinite type");
      // A required change still owed for this type makes it urgent, and an
      // urgent one needs the partner short of credit of the type, counted as
      // the unit saw it when forming the DLLP (mux takes and received TLPs up
      // to two cycles back).
      if (required_at[t] >= 0 && required_at[t] <= cyc - 1 && !fc_dllp_urgent) begin
        fail($sformatf("UpdateFC of type %0d not urgent with a required change owed", t));
      end
      if (fc_dllp_urgent) begin
        bit starving;
        starving = (!own_inf_h[t] && (((adv_h_old[t] - rx_h_old[t]) & mask(FcHdrW)) == 0)) ||
            (!own_inf_d[t] && (((adv_d_old[t] - rx_d_old[t]) & mask(FcDataW)) < (8 << cfg.mps)));
        if (!starving) fail($sformatf("UpdateFC of type %0d urgent with the partner not short", t));
      end
      if (fc_dllp_urgent) urgent_seen++;
      // An UpdateFC carries fc_alloc of the cycle it was formed in, which meets
      // every required change read up to then
      if (fast_due == cyc) begin
        if (!fast_types[t])
          fail($sformatf("UpdateFC of type %0d formed ahead of a required one", t));
        fast_due = -1;
      end
      if (required_at[t] >= 0 && required_last[t] <= cyc - 1) begin
        required_at[t] = -1;
      end else if (required_at[t] >= 0 && required_at[t] <= cyc - 1) begin
        required_at[t] = required_last[t];
      end
      if (last_form[t] >= 0 && cyc - last_form[t] > cfg.fc_update_limit + 3 * SlowTake + 8) begin
        fail($sformatf("UpdateFC of type %0d after %0d cycles", t, cyc - last_form[t]));
      end
      if (quiet != 0 && last_form[t] >= 0 && cyc - last_form[t] < cfg.fc_update_limit) begin
        fail($sformatf(
             "UpdateFC of type %0d after %0d cycles with no credit change", t, cyc - last_form[t]));
      end
      last_form[t] = cyc;
      updates_seen++;
    end else begin
      fail($sformatf("FC DLLP formed in state %s", form_state.name()));
    end
    sent_h[t] = h;
    sent_d[t] = d;
    read_h[t] = h;
    read_d[t] = d;
  endtask

  // The partner hears our credits when the mux takes the DLLP. Any UpdateFC
  // of a type that reaches the link after a required change meets it, as the
  // partner then has credit again.
  task automatic take_dllp();
    int t;
    t = int'(fc_dllp_body[5:4]);
    if (t >= Types) return;
    if (fc_dllp_body[7:6] == DllpUpdateFc[3:2]) begin
      required_at[t] = -1;
      short_for[t]   = 0;
    end
    adv_h[t]     = int'({fc_dllp_body[13:8], fc_dllp_body[23:22]});
    adv_d[t]     = int'({fc_dllp_body[19:16], fc_dllp_body[31:24]});
    adv_known[t] = 1'b1;
  endtask

  // STIMULUS FOR THE NEXT CYCLE
  task automatic new_link();
    link_count++;
    for (int t = 0; t < Types; t++) begin
      int sh;
      int sd;
      recorded[t] = 1'b0;
      part_lim_h[t] = 0;
      part_lim_d[t] = 0;
      inf_h[t] = 1'b0;
      inf_d[t] = 1'b0;
      code_h[t] = 0;
      code_d[t] = 0;
      field_sc_h[t] = 2'b00;
      field_sc_d[t] = 2'b00;
      cons_h[t] = 0;
      cons_d[t] = 0;
      tl_cons_h[t] = 0;
      tl_cons_d[t] = 0;
      part_freed_h[t] = 0;
      part_freed_d[t] = 0;
      part_rcvd_h[t] = 0;
      part_rcvd_d[t] = 0;
      adv_known[t] = 1'b0;
      sent_rx_h[t] = 0;
      sent_rx_d[t] = 0;
      sent_h[t] = 0;
      sent_d[t] = 0;
      own_inf_h[t] = 1'b0;
      own_inf_d[t] = 1'b0;
      required_at[t] = -1;
      required_last[t] = -1;
      short_for[t] = 0;
      last_form[t] = -1;
      init_seen_at[t] = -1;
      // Partner buffer and scale
      sh = scaled_fc ? $urandom_range(1, 3) : $urandom_range(0, 3);
      sd = scaled_fc ? $urandom_range(1, 3) : $urandom_range(0, 3);
      init_sc_h[t] = 2'(sh);
      init_sc_d[t] = 2'(sd);
      if (small_buffers) begin
        init_field_h[t] = $urandom_range(1, 12);
        init_field_d[t] = $urandom_range(1, 200);
      end else begin
        init_field_h[t] = $urandom_range(1, 127);
        init_field_d[t] = $urandom_range(1, 2047);
      end
      if ($urandom_range(0, 99) < inf_pct) init_field_h[t] = 0;
      if ($urandom_range(0, 99) < inf_pct) init_field_d[t] = 0;
      buf_h[t] = init_field_h[t] << (2 * code_of(init_sc_h[t]));
      buf_d[t] = init_field_d[t] << (2 * code_of(init_sc_d[t]));
    end
    tl_limit_seen = 1'b0;
    tl_free_h.delete();
    tl_free_d.delete();
    tl_free_t.delete();
    tl_free_at.delete();
  endtask

  function automatic hnt_dll_dllp_t fc_dllp(hnt_dll_dllp_kind_e kind, int t, int hdr_field,
                                            int data_field, bit [1:0] hsc, bit [1:0] dsc);
    hnt_dll_dllp_t x;
    x            = '0;
    x.valid      = 1'b1;
    x.kind       = kind;
    x.fc_type    = hnt_dll_fc_type_e'(t);
    x.hdr_fc     = FcHdrW'(hdr_field);
    x.data_fc    = FcDataW'(data_field);
    x.hdr_scale  = hsc;
    x.data_scale = dsc;
    return x;
  endfunction

  // One partner DLLP for the present state
  function automatic hnt_dll_dllp_t partner_dllp();
    int t;
    int r;
    int ch;
    int cd;
    int fh;
    int fd;
    bit [1:0] hsc;
    bit [1:0] dsc;
    t = $urandom_range(0, Types - 1);
    r = $urandom_range(0, 99);
    if (state == DlInit1 || (state != DlActive && r < 10)) begin
      fh  = init_field_h[t];
      fd  = init_field_d[t];
      hsc = init_sc_h[t];
      dsc = init_sc_d[t];
      if ($urandom_range(0, 99) < err_pct) begin
        if ($urandom_range(0, 1)) fh = fh | 8'h80;
        else fd = fd | 12'h800;
      end
      return fc_dllp($urandom_range(0, 1) ? DllpKindInitFc1 : DllpKindInitFc2, t, fh, fd, hsc, dsc);
    end
    if (r < 3) begin
      hnt_dll_dllp_t x;
      x       = '0;
      x.valid = 1'b1;
      x.kind  = hnt_dll_dllp_kind_e'($urandom_range(0, 1) ? DllpKindAck : DllpKindFeature);
      x.seq   = SeqW'($urandom);
      return x;
    end
    // UpdateFC from the credits the partner has freed
    ch  = code_of(init_sc_h[t]);
    cd  = code_of(init_sc_d[t]);
    fh  = ((part_freed_h[t] + buf_h[t]) >> (2 * ch)) & mask(FcHdrW);
    fd  = ((part_freed_d[t] + buf_d[t]) >> (2 * cd)) & mask(FcDataW);
    hsc = init_sc_h[t];
    dsc = init_sc_d[t];
    if (init_field_h[t] == 0) fh = $urandom_range(0, 255);
    if (init_field_d[t] == 0) fd = $urandom_range(0, 4095);
    if ($urandom_range(0, 99) < err_pct) begin
      case ($urandom_range(
          0, 2
      ))
        0: fh = (fh + (1 << (FcHdrW - 1))) & mask(FcHdrW);
        1: fd = (fd + (1 << (FcDataW - 1))) & mask(FcDataW);
        default: begin
          if (scaled_fc) hsc = 2'(hsc + 1);
          else fh = (fh + (1 << (FcHdrW - 1))) & mask(FcHdrW);
        end
      endcase
    end
    return fc_dllp(DllpKindUpdFc, t, fh, fd, hsc, dsc);
  endfunction

  function automatic bit tl_fits(int limit, int consumed, int need, int width, bit infinite);
    if (infinite) return 1'b1;
    return ((limit - (consumed + need)) & mask(width)) <= (1 << (width - 1));
  endfunction

  // The next direct reset of this link: in which state and after how many
  // cycles in it
  task automatic direct_schedule();
    int pick;
    direct_at = DlInactive;
    if ($urandom_range(0, 99) >= direct_pct) return;
    pick = $urandom_range(0, 9);
    if (pick < 6) begin
      direct_at   = DlInit1;
      direct_wait = $urandom_range(0, 4);
    end else if (pick < 8) begin
      direct_at   = DlInit2;
      direct_wait = $urandom_range(0, 2);
    end else begin
      direct_at   = DlActive;
      direct_wait = $urandom_range(0, 400);
    end
  endtask

  // rst_n with link_reset low. The unit then holds the state of a link
  // reset, so the reference, the partner and the TL model start a link, and
  // the pipeline history is that of a link that has seen nothing.
  task automatic direct_assert();
    rst_n        = 1'b0;
    rst_left     = $urandom_range(1, 3);
    direct_reset = 1'b1;
    direct_at    = DlInactive;
    direct_watch = 1'b0;
    direct_resets++;
    if (state == DlInit1) direct_in_init1++;
    else if (state == DlInit2) direct_in_init2++;
    else direct_in_active++;
    new_link();
    for (int t = 0; t < Types; t++) begin
      adv_h[t]     = 0;
      adv_d[t]     = 0;
      adv_h_new[t] = 0;
      adv_d_new[t] = 0;
      adv_h_old[t] = 0;
      adv_d_old[t] = 0;
      rx_h_new[t]  = 0;
      rx_d_new[t]  = 0;
      rx_h_old[t]  = 0;
      rx_d_old[t]  = 0;
      read_h[t]    = 0;
      read_d[t]    = 0;
    end
    fast_due = -1;
    for (int i = 0; i < Hist; i++) begin
      hist_write(i);
      hist_valid[i] = 1'b0;
      hist_err[i]   = 1'b0;
    end
  endtask

  // Out of a direct reset the partner goes on with InitFC1 in FC_INIT1,
  // where a further direct reset may come. In FC_INIT2 and DL_Active the
  // unit has nothing recorded, and the link goes down after a few cycles.
  task automatic direct_release();
    direct_reset = 1'b0;
    if (state == DlInit1 || state == DlInit2) begin
      for (int t = 0; t < Types; t++) init_seen_at[t] = cyc;
    end
    if (state == DlInit1) begin
      direct_watch = 1'b1;
      direct_schedule();
    end else begin
      direct_hold = $urandom_range(2, 40);
    end
  endtask

  task automatic drive();
    // rst_n of the unit alone, with the link state reset with it or, for a
    // direct reset, held as it is
    if (rst_left > 0) begin
      rst_left--;
      // An update request in the first cycle after the reset
      if (rst_left == 0) begin
        rst_n         = 1'b1;
        tl_alloc_h[0] = (tl_alloc_h[0] + 1) & mask(FcHdrW);
        if (direct_reset) direct_release();
      end
    end else if (state != DlInactive && $urandom_range(0, 9999) < rst_permil) begin
      rst_n        = 1'b0;
      rst_left     = $urandom_range(1, 3);
      direct_reset = 1'b0;
      resets++;
    end else if (direct_at != DlInactive && state == direct_at && direct_hold == 0) begin
      if (direct_wait > 0) direct_wait--;
      else direct_assert();
    end
    if (!rst_n && !direct_reset) begin
      state      = DlInactive;
      state_hold = 0;
    end

    // Link state, as the control unit moves it. A direct reset in FC_INIT2 or
    // DL_Active stays there for a while and ends with link down.
    state_prev = state;
    state_hold++;
    if (!rst_n) begin
      direct_hold = 0;
    end else if (direct_hold > 0) begin
      direct_hold--;
      if (direct_hold == 0) begin
        state      = DlInactive;
        state_hold = 0;
      end
    end else begin
      case (state)
        DlInactive: begin
          if (state_hold > 3) begin
            scaled_fc = ($urandom_range(0, 99) < scaled_pct);
            new_link();
            if (direct_pct > 0) direct_schedule();
            state      = DlInit1;
            state_hold = 0;
          end
        end
        DlInit1: begin
          if (fi1_seen) begin
            state      = DlInit2;
            state_hold = 0;
          end
        end
        DlInit2: begin
          if (state_hold > $urandom_range(2, init2_hold)) begin
            state      = DlActive;
            state_hold = 0;
          end
        end
        default: ;
      endcase
    end
    if (rst_n && state != DlInactive && $urandom_range(0, 9999) < down_permil) begin
      state       = DlInactive;
      state_hold  = 0;
      direct_hold = 0;
    end
    if (state == DlInactive) scaled_fc = 1'b0;
    link_reset = (state == DlInactive);

    // Partner DLLPs, and its view of our TLPs
    dllp = '0;
    if (state != DlInactive && $urandom_range(0, 99) < dllp_pct) begin
      int n;
      n = $urandom_range(1, Slots);
      for (int s = 0; s < n; s++) begin
        dllp[$urandom_range(0, Slots-1)] = partner_dllp();
      end
    end
    for (int t = 0; t < Types; t++) begin
      if ($urandom_range(0, 7) == 0) begin
        part_freed_h[t] = cons_h[t];
        part_freed_d[t] = cons_d[t];
      end
    end

    // TL starts within the strobed limits
    cons_valid = '0;
    cons       = '0;
    if (state == DlActive && tl_limit_seen && direct_hold == 0) begin
      for (int lane = 0; lane < DllLanes; lane++) begin
        int t;
        int need;
        if ($urandom_range(0, 99) >= tlp_pct) break;
        t = $urandom_range(0, Types - 1);
        case ($urandom_range(
            0, 5
        ))
          0: need = 0;
          1: need = 1;
          2: need = $urandom_range(2, 16);
          3: need = 16;
          4: need = 64;
          default: need = $urandom_range(1, 256);
        endcase
        if (!tl_fits(
                cnt_h(tl_limit, t), tl_cons_h[t], 1, FcHdrW, tl_inf_h[t]
            ) || !tl_fits(
                cnt_d(tl_limit, t), tl_cons_d[t], need, FcDataW, tl_inf_d[t]
            )) begin
          break;
        end
        tl_cons_h[t]       = (tl_cons_h[t] + 1) & mask(FcHdrW);
        tl_cons_d[t]       = (tl_cons_d[t] + need) & mask(FcDataW);
        cons_valid[lane]   = 1'b1;
        cons[lane].fc_type = hnt_dll_fc_type_e'(t);
        cons[lane].data    = FcDataW'(need);
      end
    end

    // Partner TLPs to us within the credits it has heard
    rcvd_valid = '0;
    rcvd       = '0;
    if ((state == DlInit2 || state == DlActive)) begin
      for (int lane = 0; lane < DllLanes; lane++) begin
        int t;
        int need;
        if ($urandom_range(0, 99) >= rx_pct) break;
        t    = $urandom_range(0, Types - 1);
        need = $urandom_range(0, 1) ? 0 : $urandom_range(1, 16);
        if (!adv_known[t]) break;
        if (!tl_fits(
                adv_h[t], sent_rx_h[t] + part_rcvd_h[t], 1, FcHdrW, own_inf_h[t]
            ) || !tl_fits(
                adv_d[t], sent_rx_d[t] + part_rcvd_d[t], need, FcDataW, own_inf_d[t]
            )) begin
          break;
        end
        // Credits of earlier lanes of this cycle are counted by part_rcvd until the next step
        part_rcvd_h[t]     = part_rcvd_h[t] + 1;
        part_rcvd_d[t]     = part_rcvd_d[t] + need;
        rcvd_valid[lane]   = 1'b1;
        rcvd[lane].fc_type = hnt_dll_fc_type_e'(t);
        rcvd[lane].data    = FcDataW'(need);
        tl_free_h.push_back(own_inf_h[t] ? 0 : 1);
        tl_free_d.push_back(own_inf_d[t] ? 0 : need);
        tl_free_t.push_back(t);
        tl_free_at.push_back(cyc + $urandom_range(1, 60));
      end
    end
    for (int t = 0; t < Types; t++) begin
      part_rcvd_h[t] = 0;
      part_rcvd_d[t] = 0;
    end

    // The TL frees credits in receive order
    while (tl_free_at.size() > 0 && tl_free_at[0] <= cyc) begin
      int t;
      t = tl_free_t.pop_front();
      void'(tl_free_at.pop_front());
      tl_alloc_h[t] = (tl_alloc_h[t] + tl_free_h.pop_front()) & mask(FcHdrW);
      tl_alloc_d[t] = (tl_alloc_d[t] + tl_free_d.pop_front()) & mask(FcDataW);
    end
    fc_alloc.ph   = FcHdrW'(tl_alloc_h[0]);
    fc_alloc.pd   = FcDataW'(tl_alloc_d[0]);
    fc_alloc.nph  = FcHdrW'(tl_alloc_h[1]);
    fc_alloc.npd  = FcDataW'(tl_alloc_d[1]);
    fc_alloc.cplh = FcHdrW'(tl_alloc_h[2]);
    fc_alloc.cpld = FcDataW'(tl_alloc_d[2]);
    fc_update_req = (fc_alloc != tl_taken);
    if (fc_update_ack) tl_taken = fc_alloc;

    // Mux model: urgent DLLPs at once or next cycle, others after a while
    fc_dllp_taken = 1'b0;
    if (fc_dllp_valid) begin
      if (take_wait == 0)
        take_delay = fc_dllp_urgent ? $urandom_range(0, 1) : $urandom_range(0, SlowTake);
      if (fc_dllp_urgent && take_delay > 1) take_delay = 1;
      if (take_wait >= take_delay) begin
        fc_dllp_taken = 1'b1;
        take_wait     = 0;
      end else begin
        take_wait++;
      end
    end else begin
      take_wait = 0;
    end
  endtask

  // RUN
  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("scaled=%d", scaled_pct));
    void'($value$plusargs("err=%d", err_pct));
    void'($value$plusargs("down=%d", down_permil));
    void'($value$plusargs("inf=%d", inf_pct));
    void'($value$plusargs("dllp=%d", dllp_pct));
    void'($value$plusargs("tlp=%d", tlp_pct));
    void'($value$plusargs("small=%d", small_buffers));
    void'($value$plusargs("quiet=%d", quiet));
    void'($value$plusargs("init2=%d", init2_hold));
    void'($value$plusargs("rst=%d", rst_permil));
    void'($value$plusargs("rstdirect=%d", direct_pct));
    if (quiet != 0) begin
      rx_pct  = 0;
      tlp_pct = 0;
    end

    cfg                 = '0;
    cfg.mps             = 3'($urandom_range(0, 5));
    cfg.initfc_limit    = 16'($urandom_range(16, 80));
    cfg.fc_update_limit = 16'($urandom_range(64, 300));
    begin
      int limit;
      if ($value$plusargs("initfc=%d", limit)) cfg.initfc_limit = 16'(limit);
      if ($value$plusargs("fcupd=%d", limit)) cfg.fc_update_limit = 16'(limit);
    end

    state         = DlInactive;
    state_prev    = DlInactive;
    link_reset    = 1'b1;
    scaled_fc     = 1'b0;
    dllp          = '0;
    cons_valid    = '0;
    cons          = '0;
    rcvd_valid    = '0;
    rcvd          = '0;
    fc_dllp_taken = 1'b0;
    for (int t = 0; t < Types; t++) begin
      tl_alloc_h[t] = (t == 2) ? 0 : $urandom_range(1, 40);
      tl_alloc_d[t] = (t == 2) ? 0 : $urandom_range(1, 300);
    end
    if ($urandom_range(0, 1)) tl_alloc_d[1] = 0;
    fc_alloc.ph   = FcHdrW'(tl_alloc_h[0]);
    fc_alloc.pd   = FcDataW'(tl_alloc_d[0]);
    fc_alloc.nph  = FcHdrW'(tl_alloc_h[1]);
    fc_alloc.npd  = FcDataW'(tl_alloc_d[1]);
    fc_alloc.cplh = FcHdrW'(tl_alloc_h[2]);
    fc_alloc.cpld = FcDataW'(tl_alloc_d[2]);
    tl_taken      = fc_alloc;
    fc_update_req = 1'b0;
    limit_prev    = '0;
    new_link();
    for (int i = 0; i < Hist; i++) begin
      hist_valid[i] = 1'b0;
      hist_err[i]   = 1'b0;
      hist_alloc[i] = fc_alloc;
      hist_taken[i] = fc_alloc;
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    repeat (cycles) begin
      @(posedge clk);
      step();
      cyc++;
      @(negedge clk);
      drive();
    end

    $display("FIGURE fc resets=%0d clamped_fields=%0d replaced=%0d", resets, clamped, replaced);
    $display(
        "FIGURE fc links=%0d strobes=%0d updates=%0d required=%0d urgent=%0d errors_seen=%0d header_wraps=%0d",
        link_count, strobes, updates_seen, required_seen, urgent_seen, err_seen, wraps_h);
    if (strobes == 0 || updates_seen == 0) begin
      $error("no limit strobe or no UpdateFC in the run");
      errors++;
    end
    if (direct_pct > 0) begin
      $display(
          "FIGURE fc direct_resets=%0d in_init1=%0d in_init2=%0d in_active=%0d followed_by_initfc=%0d",
          direct_resets, direct_in_init1, direct_in_init2, direct_in_active, direct_recorded);
      if (direct_recorded == 0) begin
        $error("no direct reset was followed by a recorded InitFC");
        errors++;
      end
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
