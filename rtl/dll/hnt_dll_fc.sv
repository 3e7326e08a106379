// Flow control: partner credits, limits for the transaction layer and FC DLLPs to send.
module hnt_dll_fc
  import hnt_dll_pkg::*;
(
    input  logic                               clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal, which is no
    // synchronous use in logic.
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the FC fields of the DLLP slots and the configuration's limits and
    // mps are read here.
    input  hnt_dll_cfg_t                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hnt_dll_state_e                     state_i,
    input  logic                               link_reset_i,
    input  logic                               scaled_fc_i,
    // RECEIVED DLLPS
    /* verilator lint_off UNUSEDSIGNAL */
    input  hnt_dll_dllp_t   [DllDllpSlots-1:0] dllp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               fi1_done_o,
    // TL CREDIT PATH
    output hnt_dll_fc_cnt_t                    fc_limit_o,
    output logic                               fc_limit_valid_o,
    input  hnt_dll_fc_cnt_t                    fc_alloc_i,
    input  logic                               fc_update_req_i,
    output logic                               fc_update_ack_o,
    // CREDITS CONSUMED AND RECEIVED
    input  logic            [    DllLanes-1:0] cons_valid_i,
    input  hnt_dll_tlp_cr_t [    DllLanes-1:0] cons_i,
    input  logic            [    DllLanes-1:0] rcvd_valid_i,
    input  hnt_dll_tlp_cr_t [    DllLanes-1:0] rcvd_i,
    // FC DLLP TO SEND
    output logic                               fc_dllp_valid_o,
    output logic            [      DllDwW-1:0] fc_dllp_body_o,
    output logic                               fc_dllp_urgent_o,
    input  logic                               fc_dllp_taken_i,
    // ERROR
    output logic                               err_fc_protocol_o
);

  localparam int unsigned Types = 3;
  localparam int unsigned Slots = DllDllpSlots;
  localparam int unsigned TimerW = 16;

  typedef logic [FcHdrFullW-1:0] hdr_full_t;
  typedef logic [FcDataFullW-1:0] data_full_t;
  typedef logic [FcHdrW-1:0] hdr_t;
  typedef logic [FcDataW-1:0] data_t;
  typedef logic [1:0] scale_t;  // 0: x1, 1: x4, 2: x16

  // Scale code of a received scale field
  function automatic scale_t scale_code(logic scaled, logic [1:0] field);
    if (!scaled) begin
      return scale_t'(0);
    end
    unique case (field)
      Scale4:  return scale_t'(1);
      Scale16: return scale_t'(2);
      default: return scale_t'(0);
    endcase
  endfunction

  // Headroom checks of a modular difference at the field width of the scale.
  // Each scale reads different bits of the difference.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic hdr_negative(hdr_full_t diff, scale_t code);
    unique case (code)
      scale_t'(1): return diff[9];
      scale_t'(2): return diff[11];
      default:     return diff[7];
    endcase
  endfunction

  function automatic logic hdr_over(hdr_full_t diff, scale_t code);
    unique case (code)
      scale_t'(1): return |diff[8:7];
      scale_t'(2): return |diff[10:7];
      default:     return 1'b0;
    endcase
  endfunction

  function automatic logic data_negative(data_full_t diff, scale_t code);
    unique case (code)
      scale_t'(1): return diff[13];
      scale_t'(2): return diff[15];
      default:     return diff[11];
    endcase
  endfunction

  function automatic logic data_over(data_full_t diff, scale_t code);
    unique case (code)
      scale_t'(1): return |diff[12:11];
      scale_t'(2): return |diff[14:11];
      default:     return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // TL counter fields per type
  hdr_t  [Types-1:0] alloc_hdr;
  data_t [Types-1:0] alloc_data;

  assign alloc_hdr[FcP]    = fc_alloc_i.ph;
  assign alloc_hdr[FcNp]   = fc_alloc_i.nph;
  assign alloc_hdr[FcCpl]  = fc_alloc_i.cplh;
  assign alloc_data[FcP]   = fc_alloc_i.pd;
  assign alloc_data[FcNp]  = fc_alloc_i.npd;
  assign alloc_data[FcCpl] = fc_alloc_i.cpld;

  logic link_up_state;
  logic init1_state;

  assign link_up_state = (state_i == DlInit2) || (state_i == DlActive);
  assign init1_state   = (state_i == DlInit1);

  // CREDITS CONSUMED
  hdr_full_t  [Types-1:0] cons_hdr_q;
  data_full_t [Types-1:0] cons_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_hdr_q  <= '0;
      cons_data_q <= '0;
    end else if (link_reset_i) begin
      cons_hdr_q  <= '0;
      cons_data_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Types; t++) begin
        hdr_full_t  hdr_add;
        data_full_t data_add;
        hdr_add  = '0;
        data_add = '0;
        for (int unsigned lane = 0; lane < DllLanes; lane++) begin
          if (cons_valid_i[lane] && (cons_i[lane].fc_type == hnt_dll_fc_type_e'(t))) begin
            hdr_add  = hdr_add + 1'b1;
            data_add = data_add + data_full_t'(cons_i[lane].data);
          end
        end
        cons_hdr_q[t]  <= cons_hdr_q[t] + hdr_add;
        cons_data_q[t] <= cons_data_q[t] + data_add;
      end
    end
  end

  // PARTNER STATE
  logic       [Types-1:0]      recorded_q;
  logic       [Types-1:0]      hdr_inf_q;
  logic       [Types-1:0]      data_inf_q;
  scale_t     [Types-1:0]      hdr_code_q;
  scale_t     [Types-1:0]      data_code_q;
  logic       [Types-1:0][1:0] hdr_field_scale_q;  // InitFC scale fields
  logic       [Types-1:0][1:0] data_field_scale_q;
  hdr_full_t  [Types-1:0]      hdr_limit_q;
  data_full_t [Types-1:0]      data_limit_q;

  // RECEIVE STAGE 1: PER-SLOT CHECK
  // Each slot is checked on its own against the consumed count, and the last
  // good value per type is chosen in the next cycle. The check of one slot
  // does not depend on the slots before it, because a limit update replaces
  // the limit rather than adding to it.
  logic       [Slots-1:0]      s1_init_q;
  logic       [Slots-1:0]      s1_upd_q;
  logic       [Slots-1:0][1:0] s1_type_q;
  hdr_full_t  [Slots-1:0]      s1_hdr_q;
  data_full_t [Slots-1:0]      s1_data_q;
  logic       [Slots-1:0][1:0] s1_hdr_scale_q;
  logic       [Slots-1:0][1:0] s1_data_scale_q;
  logic                        err_q;

  logic       [Slots-1:0]      slot_init;
  logic       [Slots-1:0]      slot_upd;
  logic       [Slots-1:0]      slot_err;
  hdr_full_t  [Slots-1:0]      slot_hdr;
  data_full_t [Slots-1:0]      slot_data;

  // A type whose InitFC sits in stage 1 counts as recorded, so a later
  // InitFC of that type is neither checked nor recorded.
  logic       [Types-1:0]      recorded_soon;

  always_comb begin
    recorded_soon = recorded_q;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (s1_init_q[slot] && (s1_type_q[slot] < 2'(Types))) begin
        recorded_soon[s1_type_q[slot]] = 1'b1;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      hnt_dll_dllp_t dllp;
      int unsigned   t;
      logic          fc_kind;
      logic          init_kind;
      logic          hdr_bad;
      logic          data_bad;
      logic          scale_bad;
      scale_t        hdr_code;
      scale_t        data_code;
      hdr_full_t     hdr_diff;
      data_full_t    data_diff;

      dllp      = dllp_i[slot];
      t         = int'(dllp.fc_type);
      fc_kind   = dllp.valid && (dllp.fc_type != hnt_dll_fc_type_e'(2'd3));
      init_kind = (dllp.kind == DllpKindInitFc1) || (dllp.kind == DllpKindInitFc2);
      if (t >= Types) begin
        t = 0;
      end

      slot_init[slot] = fc_kind && init_kind && init1_state && !recorded_soon[t];
      slot_upd[slot] = fc_kind && (dllp.kind == DllpKindUpdFc) && link_up_state;

      // The value path is steered by the DLLP kind alone, so the recorded
      // flags stay off it. InitFC values are checked against zero consumed.
      hdr_code = init_kind ? scale_code(scaled_fc_i, dllp.hdr_scale) : hdr_code_q[t];
      data_code = init_kind ? scale_code(scaled_fc_i, dllp.data_scale) : data_code_q[t];
      slot_hdr[slot] = hdr_full_t'(dllp.hdr_fc) << (2 * hdr_code);
      slot_data[slot] = data_full_t'(dllp.data_fc) << (2 * data_code);

      hdr_diff = slot_hdr[slot] - (init_kind ? '0 : cons_hdr_q[t]);
      data_diff = slot_data[slot] - (init_kind ? '0 : cons_data_q[t]);
      hdr_bad = hdr_negative(hdr_diff, hdr_code) && !(slot_upd[slot] && hdr_inf_q[t]);
      data_bad = data_negative(data_diff, data_code) && !(slot_upd[slot] && data_inf_q[t]);
      scale_bad = slot_upd[slot] && scaled_fc_i
                  && ((dllp.hdr_scale != hdr_field_scale_q[t])
                      || (dllp.data_scale != data_field_scale_q[t]));
      slot_err[slot] = (slot_init[slot] || slot_upd[slot]) && (hdr_bad || data_bad || scale_bad);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_init_q <= '0;
      s1_upd_q  <= '0;
      err_q     <= 1'b0;
    end else if (link_reset_i) begin
      s1_init_q <= '0;
      s1_upd_q  <= '0;
      err_q     <= 1'b0;
    end else begin
      s1_init_q <= slot_init & ~slot_err;
      s1_upd_q  <= slot_upd & ~slot_err;
      err_q     <= |slot_err;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      s1_type_q[slot]       <= dllp_i[slot].fc_type;
      s1_hdr_q[slot]        <= slot_hdr[slot];
      s1_data_q[slot]       <= slot_data[slot];
      s1_hdr_scale_q[slot]  <= dllp_i[slot].hdr_scale;
      s1_data_scale_q[slot] <= dllp_i[slot].data_scale;
    end
  end

  assign err_fc_protocol_o = err_q;

  // RECEIVE STAGE 2: APPLY PER TYPE
  // InitFC takes the first good slot of a type, UpdateFC the last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recorded_q         <= '0;
      hdr_inf_q          <= '0;
      data_inf_q         <= '0;
      hdr_code_q         <= '0;
      data_code_q        <= '0;
      hdr_field_scale_q  <= '0;
      data_field_scale_q <= '0;
      hdr_limit_q        <= '0;
      data_limit_q       <= '0;
    end else if (link_reset_i) begin
      recorded_q         <= '0;
      hdr_inf_q          <= '0;
      data_inf_q         <= '0;
      hdr_code_q         <= '0;
      data_code_q        <= '0;
      hdr_field_scale_q  <= '0;
      data_field_scale_q <= '0;
      hdr_limit_q        <= '0;
      data_limit_q       <= '0;
    end else begin
      for (int unsigned t = 0; t < Types; t++) begin
        logic init_hit;
        logic upd_hit;
        int unsigned init_slot;
        int unsigned upd_slot;
        init_hit  = 1'b0;
        upd_hit   = 1'b0;
        init_slot = 0;
        upd_slot  = 0;
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          if (s1_type_q[slot] == 2'(t)) begin
            if (s1_init_q[slot] && !init_hit) begin
              init_hit  = 1'b1;
              init_slot = slot;
            end
            if (s1_upd_q[slot]) begin
              upd_hit  = 1'b1;
              upd_slot = slot;
            end
          end
        end
        if (init_hit && !recorded_q[t]) begin
          recorded_q[t]         <= 1'b1;
          hdr_limit_q[t]        <= s1_hdr_q[init_slot];
          data_limit_q[t]       <= s1_data_q[init_slot];
          hdr_inf_q[t]          <= (s1_hdr_q[init_slot] == '0);
          data_inf_q[t]         <= (s1_data_q[init_slot] == '0);
          hdr_code_q[t]         <= scale_code(scaled_fc_i, s1_hdr_scale_q[init_slot]);
          data_code_q[t]        <= scale_code(scaled_fc_i, s1_data_scale_q[init_slot]);
          hdr_field_scale_q[t]  <= s1_hdr_scale_q[init_slot];
          data_field_scale_q[t] <= s1_data_scale_q[init_slot];
        end else if (upd_hit) begin
          if (!hdr_inf_q[t]) begin
            hdr_limit_q[t] <= s1_hdr_q[upd_slot];
          end
          if (!data_inf_q[t]) begin
            data_limit_q[t] <= s1_data_q[upd_slot];
          end
        end
      end
    end
  end

  logic fi1_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fi1_done_q <= 1'b0;
    end else if (link_reset_i) begin
      fi1_done_q <= 1'b0;
    end else begin
      fi1_done_q <= &recorded_q;
    end
  end

  assign fi1_done_o = fi1_done_q;

  // LIMITS FOR THE TL
  // limit = consumed + min(limit - consumed, maximum), which is either the
  // partner limit itself or consumed plus the maximum, so the subtraction and
  // the addition run side by side. A negative headroom gives the consumed
  // count, which leaves the TL nothing to send.
  hnt_dll_fc_cnt_t tl_limit_d;
  hnt_dll_fc_cnt_t tl_limit_q;
  hdr_t [Types-1:0] tl_hdr;
  data_t [Types-1:0] tl_data;

  always_comb begin
    for (int unsigned t = 0; t < Types; t++) begin
      hdr_full_t  hdr_diff;
      data_full_t data_diff;
      hdr_diff  = hdr_limit_q[t] - cons_hdr_q[t];
      data_diff = data_limit_q[t] - cons_data_q[t];
      if (hdr_inf_q[t]) begin
        tl_hdr[t] = '0;
      end else if (hdr_negative(hdr_diff, hdr_code_q[t])) begin
        tl_hdr[t] = hdr_t'(cons_hdr_q[t]);
      end else if (hdr_over(hdr_diff, hdr_code_q[t])) begin
        tl_hdr[t] = hdr_t'(cons_hdr_q[t]) + hdr_t'(FcHdrMax);
      end else begin
        tl_hdr[t] = hdr_t'(hdr_limit_q[t]);
      end
      if (data_inf_q[t]) begin
        tl_data[t] = '0;
      end else if (data_negative(data_diff, data_code_q[t])) begin
        tl_data[t] = data_t'(cons_data_q[t]);
      end else if (data_over(data_diff, data_code_q[t])) begin
        tl_data[t] = data_t'(cons_data_q[t]) + data_t'(FcDataMax);
      end else begin
        tl_data[t] = data_t'(data_limit_q[t]);
      end
    end
    tl_limit_d.ph   = tl_hdr[FcP];
    tl_limit_d.pd   = tl_data[FcP];
    tl_limit_d.nph  = tl_hdr[FcNp];
    tl_limit_d.npd  = tl_data[FcNp];
    tl_limit_d.cplh = tl_hdr[FcCpl];
    tl_limit_d.cpld = tl_data[FcCpl];
  end

  // The first strobe leaves with the state change to DL_Init FC_INIT2, which
  // the control unit takes on the same fi1_done. Link down in that cycle is
  // masked at the output, since this unit sees the state one cycle late.
  logic strobe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_limit_q <= '0;
      strobe_q   <= 1'b0;
    end else if (link_reset_i) begin
      tl_limit_q <= '0;
      strobe_q   <= 1'b0;
    end else begin
      tl_limit_q <= tl_limit_d;
      strobe_q   <= (init1_state && fi1_done_q) || (link_up_state && (tl_limit_d != tl_limit_q));
    end
  end

  assign fc_limit_o       = tl_limit_q;
  assign fc_limit_valid_o = strobe_q && !link_reset_i;

  // CREDITS RECEIVED
  hdr_t  [Types-1:0] rcvd_hdr_q;
  data_t [Types-1:0] rcvd_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcvd_hdr_q  <= '0;
      rcvd_data_q <= '0;
    end else if (link_reset_i) begin
      rcvd_hdr_q  <= '0;
      rcvd_data_q <= '0;
    end else begin
      for (int unsigned t = 0; t < Types; t++) begin
        hdr_t  hdr_add;
        data_t data_add;
        hdr_add  = '0;
        data_add = '0;
        for (int unsigned lane = 0; lane < DllLanes; lane++) begin
          if (rcvd_valid_i[lane] && (rcvd_i[lane].fc_type == hnt_dll_fc_type_e'(t))) begin
            hdr_add  = hdr_add + 1'b1;
            data_add = data_add + rcvd_i[lane].data;
          end
        end
        rcvd_hdr_q[t]  <= rcvd_hdr_q[t] + hdr_add;
        rcvd_data_q[t] <= rcvd_data_q[t] + data_add;
      end
    end
  end

  // UPDATE REQUEST FROM THE TL
  // A request is acknowledged in the next cycle, and fc_alloc is read in the
  // request cycle and again in the acknowledge cycle. Reading it a cycle early
  // lets a required UpdateFC reach the mux in the acknowledge cycle, ahead of
  // a TLP chosen then. Every FC DLLP carries fc_alloc as it is when formed, so
  // it is never older than the values taken, and a change after it is sent
  // again. An update of a type is required while credits freed for it have
  // not yet been taken by the mux and the partner has no header credit or
  // less than one Max_Payload_Size of data credit of it left, counted from the
  // values last taken. This holds at the acknowledge, and it also catches
  // TLPs received after the request.
  logic              ack_q;
  logic              sample;  // fc_alloc is read in this cycle
  hdr_t  [Types-1:0] sent_hdr_q;  // last formed
  data_t [Types-1:0] sent_data_q;
  hdr_t  [Types-1:0] wire_hdr_q;  // last taken by the mux
  data_t [Types-1:0] wire_data_q;
  logic  [Types-1:0] own_hdr_inf_q;
  logic  [Types-1:0] own_data_inf_q;
  logic  [Types-1:0] changed_q;  // read values not yet sent
  logic  [Types-1:0] force_q;  // FC update timer expired
  logic  [Types-1:0] changed_now;
  logic  [Types-1:0] freed;  // credits freed and not yet taken by the mux
  logic  [Types-1:0] required_now;
  logic  [Types-1:0] pending;
  logic  [Types-1:0] finite;
  logic              in_active;
  data_t             mps_credits;

  assign in_active   = (state_i == DlActive);
  assign mps_credits = (cfg_i.mps > 3'd5) ? data_t'(256) : data_t'(8) << cfg_i.mps;
  assign sample      = fc_update_req_i || ack_q;

  always_comb begin
    for (int unsigned t = 0; t < Types; t++) begin
      hdr_t  hdr_avail;
      data_t data_avail;
      hdr_avail = wire_hdr_q[t] - rcvd_hdr_q[t];
      data_avail = wire_data_q[t] - rcvd_data_q[t];
      changed_now[t] = sample
                       && ((alloc_hdr[t] != sent_hdr_q[t]) || (alloc_data[t] != sent_data_q[t]));
      freed[t] = changed_q[t] || changed_now[t] || (sent_hdr_q[t] != wire_hdr_q[t])
                 || (sent_data_q[t] != wire_data_q[t]);
      required_now[t] = in_active && freed[t]
                        && ((!own_hdr_inf_q[t] && (hdr_avail == '0))
                            || (!own_data_inf_q[t] && (data_avail < mps_credits)));
      finite[t] = !(own_hdr_inf_q[t] && own_data_inf_q[t]);
      pending[t] = in_active && (force_q[t] || changed_q[t] || changed_now[t]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
    end else begin
      ack_q <= fc_update_req_i && !ack_q;
    end
  end

  assign fc_update_ack_o = ack_q;

  // FC DLLP OUTPUT
  // One DLLP is held until the transmit mux takes it. Required types are
  // formed first and urgent. An ordinary UpdateFC still held when another
  // type becomes required is replaced by it and owed again, or turns urgent
  // itself when its own type becomes required. An urgent DLLP is never
  // replaced.
  logic           [ Types-1:0]             init_pend_q;
  logic           [TimerW-1:0]             init_timer_q;
  hnt_dll_state_e                          state_last_q;
  logic                                    init_enter;
  logic                                    init_fire;
  logic                                    init_state;
  logic           [ Types-1:0][TimerW-1:0] upd_timer_q;

  logic                                    out_valid_q;
  logic           [DllDwW-1:0]             out_body_q;
  logic                                    out_urgent_q;
  logic           [ Types-1:0]             held_type_q;  // one-hot
  logic                                    replace;
  logic                                    load;
  logic                                    load_init;
  logic                                    load_upd;
  logic           [ Types-1:0]             load_type;  // one-hot
  logic           [DllDwW-1:0]             body_d;
  logic           [ Types-1:0]             urgent_types;

  // UPDATE ROUNDS
  // The types pending when a round starts are sent in the order P, NP, Cpl
  // before any type goes again, so steady updates of one type never hold
  // back another.
  logic           [ Types-1:0]             round_q;  // still to send in this round
  logic           [ Types-1:0]             round_now;

  assign round_now = ((round_q & pending) != '0) ? (round_q & pending) : pending;

  assign urgent_types = required_now & pending;

  assign init_state   = (state_i == DlInit1) || (state_i == DlInit2);
  assign init_enter   = init_state && (state_i != state_last_q);
  assign init_fire    = init_state && (init_timer_q >= cfg_i.initfc_limit);

  always_comb begin
    logic        [Types-1:0] candidates;
    int unsigned             pick;
    logic        [      1:0] kind_bits;
    replace = out_valid_q && !fc_dllp_taken_i && !out_urgent_q && in_active && (urgent_types != '0);
    load = !out_valid_q || fc_dllp_taken_i || replace;
    candidates = '0;
    load_init = 1'b0;
    load_upd = 1'b0;
    if (init_state && !init_enter) begin
      candidates = init_pend_q;
      load_init  = load && (init_pend_q != '0);
    end else if (in_active) begin
      candidates = (urgent_types != '0) ? urgent_types : round_now;
      load_upd   = load && (pending != '0);
    end
    pick = 0;
    for (int t = Types - 1; t >= 0; t--) begin
      if (candidates[t]) begin
        pick = t;
      end
    end
    load_type = '0;
    if (load_init || load_upd) begin
      load_type[pick] = 1'b1;
    end
    if (!load_init) begin
      kind_bits = DllpUpdateFc[3:2];
    end else if (state_i == DlInit1) begin
      kind_bits = DllpInitFc1[3:2];
    end else begin
      kind_bits = DllpInitFc2[3:2];
    end
    body_d[7:0] = {kind_bits, 2'(pick), 4'b0000};
    body_d[15:8] = {scaled_fc_i ? Scale1 : ScaleNone, alloc_hdr[pick][7:2]};
    body_d[23:16] = {
      alloc_hdr[pick][1:0], scaled_fc_i ? Scale1 : ScaleNone, alloc_data[pick][11:8]
    };
    body_d[31:24] = alloc_data[pick][7:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_last_q   <= DlInactive;
      init_pend_q    <= '0;
      init_timer_q   <= '0;
      upd_timer_q    <= '0;
      sent_hdr_q     <= '0;
      sent_data_q    <= '0;
      wire_hdr_q     <= '0;
      wire_data_q    <= '0;
      own_hdr_inf_q  <= '0;
      own_data_inf_q <= '0;
      changed_q      <= '0;
      force_q        <= '0;
      out_valid_q    <= 1'b0;
      out_urgent_q   <= 1'b0;
      round_q        <= '0;
    end else if (link_reset_i) begin
      state_last_q   <= DlInactive;
      init_pend_q    <= '0;
      init_timer_q   <= '0;
      upd_timer_q    <= '0;
      sent_hdr_q     <= '0;
      sent_data_q    <= '0;
      wire_hdr_q     <= '0;
      wire_data_q    <= '0;
      own_hdr_inf_q  <= '0;
      own_data_inf_q <= '0;
      changed_q      <= '0;
      force_q        <= '0;
      out_valid_q    <= 1'b0;
      out_urgent_q   <= 1'b0;
      round_q        <= '0;
    end else begin
      state_last_q <= state_i;

      // InitFC sets
      if (init_enter || init_fire) begin
        init_pend_q  <= '1;
        init_timer_q <= TimerW'(1);
      end else begin
        if (!init_state) begin
          init_pend_q <= '0;
        end else if (load_init) begin
          init_pend_q <= init_pend_q & ~load_type;
        end
        if (init_state && (init_timer_q != '1)) begin
          init_timer_q <= init_timer_q + 1'b1;
        end
      end

      // Values sent, and changes and requirements still owed. A DLLP formed
      // now carries every change read so far.
      for (int unsigned t = 0; t < Types; t++) begin
        if (fc_dllp_taken_i && held_type_q[t]) begin
          wire_hdr_q[t]  <= {out_body_q[13:8], out_body_q[23:22]};
          wire_data_q[t] <= {out_body_q[19:16], out_body_q[31:24]};
        end
        if (load_type[t]) begin
          sent_hdr_q[t]  <= alloc_hdr[t];
          sent_data_q[t] <= alloc_data[t];
          changed_q[t]   <= 1'b0;
        end else if (replace && held_type_q[t]) begin
          sent_hdr_q[t]  <= wire_hdr_q[t];
          sent_data_q[t] <= wire_data_q[t];
          changed_q[t]   <= 1'b1;
        end else begin
          changed_q[t] <= changed_q[t] || changed_now[t];
        end
        if (load_init && load_type[t]) begin
          own_hdr_inf_q[t]  <= (alloc_hdr[t] == '0);
          own_data_inf_q[t] <= (alloc_data[t] == '0);
        end
      end

      // Update timers
      for (int unsigned t = 0; t < Types; t++) begin
        if (!in_active || !finite[t]) begin
          upd_timer_q[t] <= '0;
          force_q[t]     <= 1'b0;
        end else if (load_upd && load_type[t]) begin
          upd_timer_q[t] <= TimerW'(1);
          force_q[t]     <= 1'b0;
        end else if (upd_timer_q[t] >= cfg_i.fc_update_limit) begin
          upd_timer_q[t] <= TimerW'(1);
          force_q[t]     <= 1'b1;
        end else begin
          upd_timer_q[t] <= upd_timer_q[t] + 1'b1;
        end
      end

      if (!in_active) begin
        round_q <= '0;
      end else if (load_upd) begin
        round_q <= round_now & ~load_type;
      end else begin
        round_q <= round_q & pending;
      end

      // Output register
      if (load_init || load_upd) begin
        out_valid_q  <= 1'b1;
        out_urgent_q <= load_init || ((load_type & required_now) != '0);
      end else if (fc_dllp_taken_i) begin
        out_valid_q <= 1'b0;
      end else if ((required_now & held_type_q) != '0) begin
        out_urgent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_init || load_upd) begin
      out_body_q  <= body_d;
      held_type_q <= load_type;
    end
  end

  assign fc_dllp_valid_o  = out_valid_q;
  assign fc_dllp_body_o   = out_body_q;
  assign fc_dllp_urgent_o = out_urgent_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking

  dllp_held :
  assert property (disable iff (!rst_n || link_reset_i)
    fc_dllp_valid_o && !fc_dllp_taken_i |=> fc_dllp_valid_o);
  urgent_dllp_held :
  assert property (disable iff (!rst_n || link_reset_i)
    fc_dllp_valid_o && fc_dllp_urgent_o && !fc_dllp_taken_i
    |=> fc_dllp_urgent_o && $stable(
      fc_dllp_body_o
  ));
  replaced_by_urgent :
  assert property (disable iff (!rst_n || link_reset_i)
    fc_dllp_valid_o && !fc_dllp_taken_i ##1 $changed(
      fc_dllp_body_o
  ) |-> fc_dllp_urgent_o);
  taken_when_valid :
  assert property (disable iff (!rst_n) fc_dllp_taken_i |-> fc_dllp_valid_o);
  ack_answers_request :
  assert property (disable iff (!rst_n) fc_update_ack_o |-> $past(
      fc_update_req_i
  ) && !$past(
      fc_update_ack_o
  ));
  strobe_only_up :
  assert property (disable iff (!rst_n) fc_limit_valid_o |-> link_up_state);
  first_strobe_with_up :
  assert property (disable iff (!rst_n)
    init1_state && fi1_done_o ##1 link_up_state |-> fc_limit_valid_o);
  fi1_done_all_types :
  assert property (disable iff (!rst_n) fi1_done_o |-> recorded_q == '1);
  consumed_types_valid :
  assert property (disable iff (!rst_n)
    (!cons_valid_i[0] || cons_i[0].fc_type != hnt_dll_fc_type_e'(2'd3))
    && (!cons_valid_i[1] || cons_i[1].fc_type != hnt_dll_fc_type_e'(2'd3)));
  received_types_valid :
  assert property (disable iff (!rst_n)
    (!rcvd_valid_i[0] || rcvd_i[0].fc_type != hnt_dll_fc_type_e'(2'd3))
    && (!rcvd_valid_i[1] || rcvd_i[1].fc_type != hnt_dll_fc_type_e'(2'd3)));

  // The TL is never given more than its maximum outstanding
  for (genvar t = 0; t < Types; t++) begin : g_tl_bound
    tl_hdr_bounded :
    assert property (disable iff (!rst_n || link_reset_i)
      !hdr_inf_q[t] |-> hdr_t'(tl_hdr[t] - hdr_t'(cons_hdr_q[t])) <= hdr_t'(FcHdrMax));
    tl_data_bounded :
    assert property (disable iff (!rst_n || link_reset_i)
      !data_inf_q[t] |-> data_t'(tl_data[t] - data_t'(cons_data_q[t])) <= data_t'(FcDataMax));
  end
`endif

endmodule
