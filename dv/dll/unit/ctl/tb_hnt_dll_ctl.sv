// Data link control unit testbench: link partner and PHY models with a reference of the link states.
module tb_hnt_dll_ctl;
  import hnt_dll_pkg::*;

  localparam int Slots = DllDllpSlots;
  localparam int Hist = 8;

  // DUT
  logic                         clk;
  logic                         rst_n;
  logic                         cfg_req;
  hnt_dll_cfg_t                 cfg;
  logic                         cfg_ack;
  hnt_dll_cfg_t                 cfg_now;
  logic                         phy_link_up;
  hnt_dll_state_e               state;
  logic                         link_reset;
  logic                         dl_up;
  logic                         dl_active;
  logic                         scaled_fc;
  hnt_dll_dllp_t   [ Slots-1:0] dllp;
  logic                         fi1_done;
  logic                         tlp_accepted;
  logic                         feat_valid;
  logic            [DllDwW-1:0] feat_body;
  logic                         feat_taken;
  hnt_dll_status_t              status;

  hnt_dll_ctl dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_req_i     (cfg_req),
      .cfg_i         (cfg),
      .cfg_ack_o     (cfg_ack),
      .cfg_o         (cfg_now),
      .phy_link_up_i (phy_link_up),
      .state_o       (state),
      .link_reset_o  (link_reset),
      .dl_up_o       (dl_up),
      .dl_active_o   (dl_active),
      .scaled_fc_o   (scaled_fc),
      .dllp_i        (dllp),
      .fi1_done_i    (fi1_done),
      .tlp_accepted_i(tlp_accepted),
      .feat_valid_o  (feat_valid),
      .feat_body_o   (feat_body),
      .feat_taken_i  (feat_taken),
      .status_o      (status)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // KNOBS
  int cycles = 30000;
  int down_permil = 20;  // link down chance per 10,000 cycles, in every state
  int rst_permil = 0;  // rst_n chance per 10,000 cycles
  int part_pct = 70;  // links where the partner takes part in the feature exchange
  int cfg_permil = 10;  // new configuration chance per 10,000 cycles
  int need_downs = 0;  // require link down in every state but DL_Inactive
  int errors = 0;

  // REFERENCE STATE
  int cyc = 0;
  hnt_dll_state_e m_state;
  hnt_dll_cfg_t m_cfg;
  bit m_cfg_seen;
  bit m_feature_en;
  bit m_scaled_en;
  bit m_remote_valid;
  logic [22:0] m_remote;
  bit m_remote_ack;
  bit m_ack_sent;
  bit m_scaled;
  bit hist_remote_valid[Hist];
  bit checking = 1'b0;  // the reference has seen a reset

  // Observations
  int feat_form_at = -1;  // last Feature DLLP formed
  bit feat_last_ack = 1'b0;
  int limit_min_since_form = 0;  // smallest repetition limit in force since then
  int limit_since_form = 0;  // largest repetition limit in force since then
  int feature_entry = -1;
  int ack_due_at = -1;  // cycle from which a Feature DLLP with Feature Ack is owed
  bit feat_prev_valid = 1'b0;
  bit feat_prev_taken = 1'b0;
  logic [31:0] feat_prev_body;
  int cfg_wait = 0;
  bit cfg_ack_prev = 1'b0;
  int visits[5];
  int downs_in[5];
  int exits_by_initfc1 = 0;
  int exits_by_ack = 0;
  int scaled_links = 0;
  int resets = 0;

  // Partner and PHY model
  int link_wait = 0;
  bit partner_takes_part;
  bit partner_racing;  // its first Feature DLLP shares a cycle with its first InitFC1
  bit partner_scaled;
  logic [22:0] partner_features;
  bit partner_heard_us;  // our Feature DLLP has reached it
  bit partner_heard_ack;
  int partner_initfc_at;
  int fi1_at;
  int active_at;
  int take_delay = 0;
  int take_wait = 0;
  int rst_left = 0;
  hnt_dll_cfg_t cfg_pending;
  int cfg_hold = 0;

  task automatic fail(string what);
    $error("cycle %0d: %s", cyc, what);
    errors++;
  endtask

  function automatic hnt_dll_dllp_t any_dllp(hnt_dll_dllp_kind_e kind);
    hnt_dll_dllp_t x;
    x             = '0;
    x.valid       = 1'b1;
    x.kind        = kind;
    x.fc_type     = hnt_dll_fc_type_e'($urandom_range(0, 2));
    x.hdr_fc      = 8'($urandom);
    x.data_fc     = 12'($urandom);
    x.seq         = 12'($urandom);
    x.feature_ack = 1'($urandom);
    x.features    = 23'($urandom);
    return x;
  endfunction

  // REFERENCE STEP FOR ONE CYCLE
  task automatic step();
    hnt_dll_state_e next;
    bit exit_feature;
    bit initfc1_first;
    int now;

    now = cyc % Hist;

    if (!rst_n) begin
      if (cfg_ack || dl_up || dl_active || !link_reset || state != DlInactive || feat_valid
          || scaled_fc || cfg_now != '0 || status != '0) begin
        fail("outputs not at their reset values during rst_n");
      end
      m_state        = DlInactive;
      m_cfg          = '0;
      m_cfg_seen     = 1'b0;
      m_feature_en   = 1'b0;
      m_scaled_en    = 1'b0;
      m_remote_valid = 1'b0;
      m_remote       = '0;
      m_remote_ack   = 1'b0;
      m_ack_sent     = 1'b0;
      m_scaled       = 1'b0;
      for (int i = 0; i < Hist; i++) hist_remote_valid[i] = 1'b0;
      checking        = 1'b1;
      feat_prev_valid = 1'b0;
      feat_prev_taken = 1'b0;
      cfg_ack_prev    = 1'b0;
      cfg_wait        = 0;
      ack_due_at      = -1;
      return;
    end
    if (!checking) return;

    // Outputs of this cycle against the reference
    if (state != m_state) fail($sformatf("state %s, expected %s", state.name(), m_state.name()));
    if (link_reset != (m_state == DlInactive)) fail("link_reset");
    if (dl_up != (m_state == DlInit2 || m_state == DlActive)) fail("dl_up");
    if (dl_active != (m_state == DlActive)) fail("dl_active");
    if (scaled_fc != m_scaled) begin
      fail($sformatf("scaled_fc %0b, expected %0b", scaled_fc, m_scaled));
    end
    if (status.state != m_state || status.scaled_fc != scaled_fc
        || status.remote_feature_valid != m_remote_valid
        || (m_remote_valid && status.remote_features != m_remote)) begin
      fail("status");
    end
    visits[int'(m_state)]++;

    // Configuration handshake
    if (cfg_ack && cfg_ack_prev) fail("cfg_ack longer than one cycle");
    if (cfg_ack && !cfg_req) fail("cfg_ack without a request");
    cfg_wait = (cfg_req && !cfg_ack) ? cfg_wait + 1 : 0;
    if (cfg_wait > 4) fail("cfg_req not acknowledged within 4 cycles");
    if (cfg_ack) begin
      m_cfg      = cfg;
      m_cfg_seen = 1'b1;
    end
    if (cfg_now != m_cfg) fail("cfg_o is not the last acknowledged configuration");
    cfg_ack_prev = cfg_ack;

    // Feature DLLP handshake and contents
    if (feat_prev_valid && !feat_prev_taken && m_state != DlInactive
        && (!feat_valid || feat_body != feat_prev_body)) begin
      fail("Feature DLLP withdrawn or changed before it was taken");
    end
    if (feat_taken && !feat_valid) fail("feat_taken without feat_valid");
    if (feat_valid && (!feat_prev_valid || feat_prev_taken)) begin
      bit ack_expect;
      if (m_state != DlFeature) fail($sformatf("Feature DLLP formed in %s", m_state.name()));
      if (feat_body[7:0] != DllpFeature || feat_body[14:8] != 7'd0 || feat_body[23:16] != 8'd0
          || feat_body[31:24] != {7'd0, m_scaled_en}) begin
        fail($sformatf("Feature DLLP body %h", feat_body));
      end
      ack_expect = hist_remote_valid[(cyc+Hist-2)%Hist];
      if (feat_body[15] != ack_expect) begin
        fail($sformatf("Feature Ack %0b, expected %0b", feat_body[15], ack_expect));
      end
      // Requests come on entry, from the repetition timer and once for the
      // Feature Ack change, so two DLLPs without an Ack change are a
      // repetition interval apart, less the wait of the first for the mux
      if (feat_form_at >= 0 && feat_body[15] == feat_last_ack
          && cyc - feat_form_at < limit_min_since_form - 4) begin
        fail($sformatf("Feature DLLP repeated after only %0d cycles", cyc - feat_form_at));
      end
      feat_last_ack = feat_body[15];
      if (feat_body[15]) ack_due_at = -1;
      if (feat_form_at >= 0 && cyc - feat_form_at > limit_since_form + 4) begin
        fail($sformatf("Feature DLLP repeated after %0d cycles", cyc - feat_form_at));
      end
      feat_form_at         = cyc;
      limit_since_form     = m_cfg.initfc_limit;
      limit_min_since_form = m_cfg.initfc_limit;
    end
    if (m_cfg.initfc_limit > limit_since_form) limit_since_form = m_cfg.initfc_limit;
    if (m_cfg.initfc_limit < limit_min_since_form) limit_min_since_form = m_cfg.initfc_limit;
    if (m_state == DlFeature && feat_form_at < feature_entry && cyc - feature_entry > 2) begin
      fail("no Feature DLLP on entry to DL_Feature");
    end
    if (m_state == DlFeature && ack_due_at >= 0 && cyc - ack_due_at > 8) begin
      fail("Feature Ack change not sent at once");
      ack_due_at = -1;
    end
    feat_prev_valid = feat_valid;
    feat_prev_taken = feat_taken;
    feat_prev_body = feat_body;

    // Next state from the inputs of this cycle
    next = m_state;
    case (m_state)
      DlInactive: begin
        if (m_cfg_seen) begin
          next         = m_cfg.feature_en ? DlFeature : DlInit1;
          m_feature_en = m_cfg.feature_en;
          m_scaled_en  = m_cfg.scaled_fc_en;
        end
      end
      DlFeature: begin
        exit_feature = 1'b0;
        for (int s = 0; s < Slots; s++) begin
          if (!dllp[s].valid) continue;
          if (dllp[s].kind == DllpKindInitFc1) begin
            exit_feature = 1'b1;
            break;
          end
          if (dllp[s].kind == DllpKindFeature) begin
            if (!m_remote_valid) ack_due_at = cyc;
            m_remote_valid = 1'b1;
            m_remote       = dllp[s].features;
            if (dllp[s].feature_ack) m_remote_ack = 1'b1;
          end
        end
        if (feat_taken && feat_body[15]) m_ack_sent = 1'b1;
        if (exit_feature) exits_by_initfc1++;
        else if (m_remote_ack && m_ack_sent) exits_by_ack++;
        if (exit_feature || (m_remote_ack && m_ack_sent)) begin
          next     = DlInit1;
          m_scaled = m_feature_en && m_scaled_en && m_remote_valid && m_remote[0];
          if (m_scaled) scaled_links++;
        end
      end
      DlInit1: begin
        if (fi1_done) next = DlInit2;
      end
      DlInit2: begin
        bit fi2;
        fi2 = tlp_accepted;
        for (int s = 0; s < Slots; s++) begin
          if (dllp[s].valid && (dllp[s].kind == DllpKindInitFc2 || dllp[s].kind == DllpKindUpdFc))
            fi2 = 1'b1;
        end
        if (fi2) next = DlActive;
      end
      default: ;
    endcase
    if (!phy_link_up) begin
      if (m_state != DlInactive) downs_in[int'(m_state)]++;
      next = DlInactive;
    end
    if (next == DlInactive) begin
      m_feature_en   = 1'b0;
      m_scaled_en    = 1'b0;
      m_remote_valid = 1'b0;
      m_remote       = '0;
      m_remote_ack   = 1'b0;
      m_ack_sent     = 1'b0;
      m_scaled       = 1'b0;
      ack_due_at     = -1;
    end
    if (next == DlFeature && m_state != DlFeature) begin
      feature_entry = cyc + 1;
      feat_form_at  = -1;
    end
    hist_remote_valid[now] = m_remote_valid;
    m_state = next;
  endtask

  // STIMULUS FOR THE NEXT CYCLE
  task automatic drive();
    // rst_n alone, in mid-traffic
    if (rst_left > 0) begin
      rst_left--;
      if (rst_left == 0) rst_n = 1'b1;
    end else if ($urandom_range(0, 9999) < rst_permil) begin
      rst_n    = 1'b0;
      rst_left = $urandom_range(1, 4);
      resets++;
    end

    // Configuration requests, held until acknowledged
    if (cfg_req && cfg_ack_prev) begin
      cfg_req = 1'b0;
    end else if (!cfg_req && (rst_left == 0) && (cfg_hold > 0 || $urandom_range(
            0, 9999
        ) < cfg_permil)) begin
      cfg_hold            = 0;
      cfg_req             = 1'b1;
      cfg                 = '0;
      cfg.feature_en      = ($urandom_range(0, 99) < 75);
      cfg.scaled_fc_en    = ($urandom_range(0, 99) < 75);
      cfg.mps             = 3'($urandom_range(0, 5));
      cfg.acknak_limit    = 16'($urandom);
      cfg.replay_limit    = 16'($urandom);
      cfg.fc_update_limit = 16'($urandom);
      cfg.initfc_limit    = 16'($urandom_range(16, 60));
    end
    // A request in the first cycle after each reset
    if (!rst_n) cfg_hold = 1;

    // PHY link, which also drops in every state
    if (!phy_link_up) begin
      if (link_wait > 0) link_wait--;
      else phy_link_up = 1'b1;
      if (phy_link_up) begin
        partner_takes_part = ($urandom_range(0, 99) < part_pct);
        partner_racing     = !partner_takes_part && ($urandom_range(0, 1) == 1);
        partner_scaled     = $urandom_range(0, 1);
        partner_features   = {22'($urandom), partner_scaled};
        partner_heard_us   = 1'b0;
        partner_heard_ack  = 1'b0;
        partner_initfc_at  = cyc + $urandom_range(5, 200);
        fi1_at             = -1;
        active_at          = -1;
      end
    end else if ($urandom_range(0, 9999) < down_permil) begin
      phy_link_up = 1'b0;
      link_wait   = $urandom_range(0, 6);
    end

    // Partner DLLPs
    dllp = '0;
    if (phy_link_up && $urandom_range(0, 99) < 40) begin
      int n;
      n = $urandom_range(1, 4);
      for (int i = 0; i < n; i++) begin
        hnt_dll_dllp_t x;
        int r;
        r = $urandom_range(0, 99);
        if (partner_takes_part && r < 40) begin
          x             = any_dllp(DllpKindFeature);
          x.features    = partner_features;
          x.feature_ack = partner_heard_us;
        end else if ((partner_heard_ack || !partner_takes_part) && cyc >= partner_initfc_at
                     && r < 70) begin
          x = any_dllp(DllpKindInitFc1);
        end else if (state == DlInit2 && r < 75) begin
          x = any_dllp($urandom_range(0, 1) ? DllpKindInitFc2 : DllpKindUpdFc);
        end else if (r < 80) begin
          x = any_dllp(DllpKindAck);
        end else if (r < 85) begin
          x = any_dllp(DllpKindNak);
        end else begin
          x = any_dllp(DllpKindInitFc1);
          x.valid = 1'b0;
        end
        dllp[$urandom_range(0, Slots-1)] = x;
      end
    end

    // A Feature DLLP beside the first InitFC1 counts only ahead of it in wire order
    if (phy_link_up && partner_racing && cyc >= partner_initfc_at) begin
      int first;
      int second;
      hnt_dll_dllp_t feature;
      first               = $urandom_range(0, Slots - 2);
      second              = $urandom_range(first + 1, Slots - 1);
      feature             = any_dllp(DllpKindFeature);
      feature.features    = partner_features;
      feature.feature_ack = 1'b0;
      dllp                = '0;
      if ($urandom_range(0, 1)) begin
        dllp[first]  = feature;
        dllp[second] = any_dllp(DllpKindInitFc1);
      end else begin
        dllp[first]  = any_dllp(DllpKindInitFc1);
        dllp[second] = feature;
      end
      partner_racing = 1'b0;
    end

    // Flow control progress as the FC unit reports it
    if (state == DlInit1 && fi1_at < 0) fi1_at = cyc + $urandom_range(1, 40);
    if (state == DlInactive) fi1_at = -1;
    fi1_done = (state == DlInit1 || state == DlInit2 || state == DlActive) && fi1_at >= 0
               && cyc >= fi1_at;
    tlp_accepted = (state == DlInit2 || state == DlActive) && ($urandom_range(0, 99) < 3);

    // Mux model
    feat_taken = 1'b0;
    if (feat_valid && rst_n) begin
      if (take_wait == 0) take_delay = $urandom_range(0, 3);
      if (take_wait >= take_delay) begin
        feat_taken = 1'b1;
        take_wait  = 0;
        if (phy_link_up) begin
          partner_heard_us  = partner_heard_us || partner_takes_part;
          partner_heard_ack = partner_heard_ack || feat_body[15];
        end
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
    void'($value$plusargs("down=%d", down_permil));
    void'($value$plusargs("rst=%d", rst_permil));
    void'($value$plusargs("part=%d", part_pct));
    void'($value$plusargs("cfg=%d", cfg_permil));
    void'($value$plusargs("need_downs=%d", need_downs));

    cfg_req      = 1'b0;
    cfg          = '0;
    phy_link_up  = 1'b0;
    link_wait    = 20;
    dllp         = '0;
    fi1_done     = 1'b0;
    tlp_accepted = 1'b0;
    feat_taken   = 1'b0;
    cfg_hold     = 0;
    m_state      = DlInactive;

    // Reset values are checked from the second edge, since the reset may begin
    // without a falling edge of rst_n.
    rst_n        = 1'b0;
    @(posedge clk);
    @(posedge clk);
    step();
    @(negedge clk);
    rst_n    = 1'b1;
    // The first configuration arrives late, so the link waits for it
    cfg_hold = 0;
    repeat (cycles) begin
      @(posedge clk);
      step();
      cyc++;
      @(negedge clk);
      if (cyc == 40) cfg_hold = 1;
      drive();
    end

    $display("FIGURE ctl visits inactive=%0d feature=%0d init1=%0d init2=%0d active=%0d",
             visits[0], visits[1], visits[2], visits[3], visits[4]);
    $display("FIGURE ctl downs feature=%0d init1=%0d init2=%0d active=%0d", downs_in[1],
             downs_in[2], downs_in[3], downs_in[4]);
    $display("FIGURE ctl exits by_ack=%0d by_initfc1=%0d scaled_links=%0d resets=%0d",
             exits_by_ack, exits_by_initfc1, scaled_links, resets);
    if (need_downs != 0 && (downs_in[1] == 0 || downs_in[2] == 0 || downs_in[3] == 0
                            || downs_in[4] == 0)) begin
      $error("link down was not seen in every state");
      errors++;
    end
    if (visits[4] == 0 || exits_by_ack == 0 || exits_by_initfc1 == 0) begin
      $error("a path of the state machine was not taken");
      errors++;
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
