// Data link control state machine, feature exchange, configuration and status.
module hnt_dll_ctl
  import hnt_dll_pkg::*;
(
    input  logic                               clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal, which is no
    // synchronous use in logic.
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // CONFIGURATION
    input  logic                               cfg_req_i,
    input  hnt_dll_cfg_t                       cfg_i,
    output logic                               cfg_ack_o,
    output hnt_dll_cfg_t                       cfg_o,
    // LINK STATE
    input  logic                               phy_link_up_i,
    output hnt_dll_state_e                     state_o,
    output logic                               link_reset_o,
    output logic                               dl_up_o,
    output logic                               dl_active_o,
    output logic                               scaled_fc_o,
    // RECEIVED DLLPS AND INIT PROGRESS
    input  hnt_dll_dllp_t   [DllDllpSlots-1:0] dllp_i,
    input  logic                               fi1_done_i,
    input  logic                               tlp_accepted_i,
    // FEATURE DLLP TO SEND
    output logic                               feat_valid_o,
    output logic            [      DllDwW-1:0] feat_body_o,
    input  logic                               feat_taken_i,
    // STATUS
    output hnt_dll_status_t                    status_o
);

  localparam int unsigned FeatureW = 23;
  localparam int unsigned TimerW = 16;
  localparam int unsigned FeatureAckBit = 15;  // Feature Ack in the DLLP body

  typedef logic [FeatureW-1:0] features_t;

  // CONFIGURATION HANDSHAKE
  // A request is acknowledged in the cycle after it is seen, and cfg_o changes
  // with the acknowledge. The two fields that shape the feature exchange are
  // copied again when the link leaves DL_Inactive.
  hnt_dll_cfg_t cfg_q;
  logic         cfg_ack_q;
  logic         cfg_seen_q;
  logic         cfg_take;

  assign cfg_take = cfg_req_i && !cfg_ack_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q      <= '0;
      cfg_ack_q  <= 1'b0;
      cfg_seen_q <= 1'b0;
    end else begin
      cfg_ack_q <= cfg_take;
      if (cfg_take) begin
        cfg_q      <= cfg_i;
        cfg_seen_q <= 1'b1;
      end
    end
  end

  assign cfg_ack_o = cfg_ack_q;
  assign cfg_o     = cfg_q;

  // RECEIVED DLLPS
  // In DL_Feature a Feature DLLP counts only if no InitFC1 comes before it in
  // wire order, because that InitFC1 has already ended the exchange.
  hnt_dll_state_e                    state_q;
  hnt_dll_state_e                    state_d;
  logic           [DllDllpSlots-1:0] slot_initfc1;
  logic           [DllDllpSlots-1:0] slot_feature;
  logic           [DllDllpSlots-1:0] slot_fi2;
  logic           [DllDllpSlots-1:0] feature_in_time;
  logic                              initfc1_seen;
  logic                              fi2_seen;
  logic                              feature_seen;
  logic                              feature_ack_seen;
  features_t                         feature_last;

  always_comb begin
    for (int unsigned slot = 0; slot < DllDllpSlots; slot++) begin
      slot_initfc1[slot] = dllp_i[slot].valid && (dllp_i[slot].kind == DllpKindInitFc1);
      slot_feature[slot] = dllp_i[slot].valid && (dllp_i[slot].kind == DllpKindFeature);
      slot_fi2[slot] = dllp_i[slot].valid
                       && ((dllp_i[slot].kind == DllpKindInitFc2)
                           || (dllp_i[slot].kind == DllpKindUpdFc));
    end
  end

  always_comb begin
    logic before_initfc1;
    before_initfc1   = 1'b1;
    feature_in_time  = '0;
    feature_seen     = 1'b0;
    feature_ack_seen = 1'b0;
    feature_last     = '0;
    for (int unsigned slot = 0; slot < DllDllpSlots; slot++) begin
      feature_in_time[slot] = slot_feature[slot] && before_initfc1;
      if (feature_in_time[slot]) begin
        feature_seen     = 1'b1;
        feature_ack_seen = feature_ack_seen || dllp_i[slot].feature_ack;
        feature_last     = dllp_i[slot].features;
      end
      before_initfc1 = before_initfc1 && !slot_initfc1[slot];
    end
  end

  assign initfc1_seen = |slot_initfc1;
  assign fi2_seen     = |slot_fi2;

  // FEATURE EXCHANGE STATE
  logic      link_feature_en_q;  // cfg feature_en for this link
  logic      link_scaled_en_q;  // cfg scaled_fc_en for this link
  logic      remote_valid_q;
  logic      remote_valid_d;
  features_t remote_q;
  features_t remote_d;
  logic      remote_ack_q;  // a Feature DLLP with Feature Ack has arrived
  logic      ack_sent_q;  // one with Feature Ack has been sent
  logic      in_feature;
  logic      feature_done;
  logic      scaled_fc_q;
  logic      scaled_fc_d;

  assign in_feature = (state_q == DlFeature);

  always_comb begin
    remote_valid_d = remote_valid_q;
    remote_d       = remote_q;
    if (in_feature && feature_seen) begin
      remote_valid_d = 1'b1;
      remote_d       = feature_last;
    end
  end

  assign feature_done = (remote_ack_q || (in_feature && feature_ack_seen))
                        && (ack_sent_q || (feat_taken_i && feat_body_o[FeatureAckBit]));
  assign scaled_fc_d = link_feature_en_q && link_scaled_en_q && remote_valid_d && remote_d[0];

  // LINK STATE MACHINE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DlInactive: begin
        if (cfg_seen_q) begin
          state_d = cfg_q.feature_en ? DlFeature : DlInit1;
        end
      end
      DlFeature: begin
        if (feature_done || initfc1_seen) begin
          state_d = DlInit1;
        end
      end
      DlInit1: begin
        if (fi1_done_i) begin
          state_d = DlInit2;
        end
      end
      DlInit2: begin
        if (fi2_seen || tlp_accepted_i) begin
          state_d = DlActive;
        end
      end
      DlActive: begin
        state_d = DlActive;
      end
      default: begin
        state_d = DlInactive;
      end
    endcase
    if (!phy_link_up_i) begin
      state_d = DlInactive;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= DlInactive;
      link_reset_o <= 1'b1;
      dl_up_o      <= 1'b0;
      dl_active_o  <= 1'b0;
    end else begin
      state_q      <= state_d;
      link_reset_o <= (state_d == DlInactive);
      dl_up_o      <= (state_d == DlInit2) || (state_d == DlActive);
      dl_active_o  <= (state_d == DlActive);
    end
  end

  assign state_o = state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_feature_en_q <= 1'b0;
      link_scaled_en_q  <= 1'b0;
      remote_valid_q    <= 1'b0;
      remote_q          <= '0;
      remote_ack_q      <= 1'b0;
      ack_sent_q        <= 1'b0;
      scaled_fc_q       <= 1'b0;
    end else if (state_d == DlInactive) begin
      link_feature_en_q <= 1'b0;
      link_scaled_en_q  <= 1'b0;
      remote_valid_q    <= 1'b0;
      remote_q          <= '0;
      remote_ack_q      <= 1'b0;
      ack_sent_q        <= 1'b0;
      scaled_fc_q       <= 1'b0;
    end else begin
      if (state_q == DlInactive) begin
        link_feature_en_q <= cfg_q.feature_en;
        link_scaled_en_q  <= cfg_q.scaled_fc_en;
      end
      remote_valid_q <= remote_valid_d;
      remote_q       <= remote_d;
      remote_ack_q   <= remote_ack_q || (in_feature && feature_ack_seen);
      ack_sent_q     <= ack_sent_q || (feat_taken_i && feat_body_o[FeatureAckBit]);
      if (in_feature && (state_d == DlInit1)) begin
        scaled_fc_q <= scaled_fc_d;
      end
    end
  end

  assign scaled_fc_o = scaled_fc_q;

  // FEATURE DLLP REQUESTS
  // A request made while a DLLP is held waits for it to be taken, so a change
  // of Feature Ack always reaches the link in a DLLP of its own.
  logic [TimerW-1:0] feat_timer_q;
  logic              feat_timer_fire;
  logic              feat_enter;
  logic              feat_want_q;
  logic              feat_request;
  logic              feat_load;
  logic              feat_valid_q;
  logic [DllDwW-1:0] feat_body_q;
  logic [DllDwW-1:0] feat_body_d;

  assign feat_enter = (state_q == DlInactive) && (state_d == DlFeature);
  assign feat_timer_fire = in_feature && (feat_timer_q >= cfg_q.initfc_limit);
  assign feat_request    = feat_enter || feat_timer_fire
                           || (in_feature && remote_valid_d && !remote_valid_q);
  assign feat_load       = feat_want_q && in_feature && (state_d == DlFeature)
                           && (!feat_valid_q || feat_taken_i);

  always_comb begin
    features_t local_features;
    local_features     = features_t'(link_scaled_en_q);
    feat_body_d[7:0]   = DllpFeature;
    feat_body_d[15:8]  = {remote_valid_q, local_features[22:16]};
    feat_body_d[23:16] = local_features[15:8];
    feat_body_d[31:24] = local_features[7:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feat_timer_q <= '0;
      feat_want_q  <= 1'b0;
      feat_valid_q <= 1'b0;
    end else if (state_d == DlInactive) begin
      feat_timer_q <= '0;
      feat_want_q  <= 1'b0;
      feat_valid_q <= 1'b0;
    end else begin
      if (feat_enter || feat_timer_fire) begin
        feat_timer_q <= TimerW'(1);
      end else if (in_feature && (feat_timer_q != '1)) begin
        feat_timer_q <= feat_timer_q + 1'b1;
      end
      feat_want_q <= (feat_want_q && !feat_load && in_feature) || feat_request;
      if (feat_load) begin
        feat_valid_q <= 1'b1;
      end else if (feat_taken_i) begin
        feat_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (feat_load) begin
      feat_body_q <= feat_body_d;
    end
  end

  assign feat_valid_o                  = feat_valid_q;
  assign feat_body_o                   = feat_body_q;

  // STATUS
  assign status_o.state                = state_q;
  assign status_o.scaled_fc            = scaled_fc_q;
  assign status_o.remote_feature_valid = remote_valid_q;
  assign status_o.remote_features      = remote_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking

  hnt_dll_state_e state_last;
  logic           legal_step;

  always_ff @(posedge clk) begin
    state_last <= state_o;
  end

  assign legal_step = (state_o == state_last) || (state_o == DlInactive)
                      || ((state_last == DlInactive) && (state_o inside {DlFeature, DlInit1}))
                      || ((state_last == DlFeature) && (state_o == DlInit1))
                      || ((state_last == DlInit1) && (state_o == DlInit2))
                      || ((state_last == DlInit2) && (state_o == DlActive));

  cfg_ack_one_cycle :
  assert property (disable iff (!rst_n) cfg_ack_o |=> !cfg_ack_o);
  cfg_ack_after_request :
  assert property (disable iff (!rst_n) cfg_ack_o |-> $past(cfg_req_i));
  cfg_request_ends :
  assume property (disable iff (!rst_n) cfg_ack_o |=> !cfg_req_i);
  cfg_request_held :
  assume property (disable iff (!rst_n) cfg_req_i && !cfg_ack_o |=> cfg_req_i && $stable(cfg_i));
  link_down_to_inactive :
  assert property (disable iff (!rst_n) !phy_link_up_i |=> state_o == DlInactive);
  outputs_follow_state :
  assert property (disable iff (!rst_n)
    link_reset_o == (state_o == DlInactive)
    && dl_up_o == (state_o inside {DlInit2, DlActive})
    && dl_active_o == (state_o == DlActive));
  no_link_without_cfg :
  assert property (disable iff (!rst_n) !cfg_seen_q |-> state_o == DlInactive);
  state_steps :
  assert property (disable iff (!rst_n) ##1 legal_step);
  feature_only_if_enabled :
  assert property (disable iff (!rst_n) state_o == DlFeature |-> link_feature_en_q);
  scaled_needs_both :
  assert property (disable iff (!rst_n)
    scaled_fc_o |-> link_scaled_en_q && remote_valid_q && remote_q[0]);
  scaled_low_when_inactive :
  assert property (disable iff (!rst_n) state_o == DlInactive |-> !scaled_fc_o);
  feat_held :
  assert property (disable iff (!rst_n || link_reset_o)
    feat_valid_o && !feat_taken_i && state_d != DlInactive |=> feat_valid_o);
  feat_body_held :
  assert property (disable iff (!rst_n || link_reset_o)
    feat_valid_o && !feat_taken_i && state_d != DlInactive |=> $stable(
      feat_body_o
  ));
  feat_taken_when_valid :
  assert property (disable iff (!rst_n) feat_taken_i |-> feat_valid_o);
  feat_only_in_feature :
  assert property (disable iff (!rst_n) $rose(feat_valid_o) |-> $past(in_feature));
`endif

endmodule
