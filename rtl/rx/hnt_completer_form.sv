// Completion former: split at RCB and MPS, header and two-slot data merge into the Cpl queue.
module hnt_completer_form
  import hnt_pkg::*;
  import hnt_completer_pkg::*;
(
    input  logic                          clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal, which is no
    // synchronous use in logic.
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          link_reset_i,
    input  logic                          cancel_open_i,     // first cycle of a function reset
    input  size_e                         mps_i,
    input  logic                          rcb_128_i,
    input  rid_t                          completer_id_i,
    output logic                          cfg_load_o,
    // CONTEXTS
    input  logic                          head_valid_i,
    input  ctx_t                          head_ctx_i,
    input  logic                          next_valid_i,
    input  ctx_t                          next_ctx_i,
    input  logic                          head_responded_i,
    output logic                          head_pop_o,
    // WINDOW
    input  logic         [WindowCntW-1:0] window_count_i,
    input  window_beat_t                  slot0_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // An error response is a single beat, so only slot 0's status is read.
    input  window_beat_t                  slot1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [WindowCntW-1:0] window_pop_o,
    // COMPLETION QUEUE
    output logic                          cpl_valid_o,
    input  logic                          cpl_ready_i,
    output hnt_tx_beat_t                  cpl_beat_o,
    output hnt_tx_meta_t                  cpl_meta_o,
    output logic                          cpl_abort_o,
    output hnt_err_evt_t                  err_o,
    output logic                          idle_o
);

  localparam int unsigned ShW = DwIdxW + 1;
  localparam int unsigned FirstShift = BeatDw - CplHdrDw;  // response DW 0 lands in DW 3

  // CURRENT CONTEXT
  logic                cur_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Length, byte count and address load the split state below instead.
  ctx_t                cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  TlpDwW-1:0] remain_dw_q;  // payload DWs not yet in a completion
  logic [ByteCntW-1:0] remain_bytes_q;
  logic [LowAddrW-1:0] addr_q;  // start of the next completion
  logic [  DwIdxW-1:0] dw_ptr_q;  // next payload DW inside slot 0
  logic                first_q;  // first completion, until its end beat
  logic                in_tlp_q;
  logic [  TlpDwW-1:0] tlp_left_q;
  logic                tlp_last_q;  // current TLP ends the context

  // SPLIT
  // The split of the next completion is worked out a cycle ahead from the
  // next length and address, so the remaining count stays off the valid path
  // toward the arbiter.
  typedef struct packed {
    logic              last;        // this completion ends the context
    logic [TlpDwW-1:0] dw;          // payload DWs of this completion
    logic [DwCntW-1:0] first_beat;  // payload DWs in its start beat
    logic              first_eop;   // it ends in its start beat
  } split_t;

  logic   [TlpDwW-1:0] mps_dw;
  logic   [   ShW-1:0] rcb_offset;
  logic                split_last;
  logic   [TlpDwW-1:0] split_dw;
  split_t              split_q;
  split_t              split_d;
  size_e               mps_prev_q;
  logic                rcb_128_prev_q;
  logic                split_fresh;

  function automatic split_t split_of(input logic [TlpDwW-1:0] remain,
                                      input logic [LowAddrW-3:0] addr_dw,
                                      input logic [TlpDwW-1:0] mps, input logic rcb_128);
    logic   [ShW-1:0] offset;
    split_t           split;
    offset           = rcb_128 ? addr_dw[4:0] : {1'b0, addr_dw[3:0]};
    split.last       = remain <= mps;
    split.dw         = split.last ? remain : mps - TlpDwW'(offset);
    split.first_eop  = split.dw <= TlpDwW'(FirstShift);
    split.first_beat = split.first_eop ? DwCntW'(split.dw) : DwCntW'(FirstShift);
    return split;
  endfunction

  always_comb begin
    if (mps_i > Size512) begin
      mps_dw = TlpDwW'(128);
    end else begin
      mps_dw = TlpDwW'(32) << mps_i;
    end
  end

  assign rcb_offset  = rcb_128_i ? addr_q[6:2] : {1'b0, addr_q[5:2]};
  assign split_last  = split_q.last;
  assign split_dw    = split_q.dw;

  // A configuration change leaves the split worked out with the old sizes, so
  // the next start beat waits one cycle for the new one.
  assign split_fresh = (mps_i == mps_prev_q) && (rcb_128_i == rcb_128_prev_q);

  // BEAT
  logic                     live;
  logic                     sop;
  logic                     error_rsp;
  logic                     no_data;
  cpl_status_e              status;
  logic        [TlpDwW-1:0] tlp_dw;
  logic        [TlpDwW-1:0] left_dw;
  logic        [DwCntW-1:0] beat_dw;
  logic                     eop;
  logic                     ends_ctx;
  logic        [  DwCntW:0] reach;
  logic                     need_two;
  logic                     have_data;
  logic                     fire;

  assign live      = cur_valid_q && !cur_q.cancelled;
  assign sop       = !in_tlp_q;
  assign error_rsp = cur_q.kind != CtxLocal && slot0_i.status != TgtOk;
  assign no_data   = cur_q.kind != CtxRead || (first_q && sop && error_rsp);

  always_comb begin
    if (cur_q.kind == CtxLocal || slot0_i.status == TgtUr) begin
      status = CplUr;
    end else if (slot0_i.status == TgtCa) begin
      status = CplCa;
    end else begin
      status = CplSc;
    end
  end

  assign tlp_dw = no_data ? '0 : split_dw;
  assign left_dw = sop ? split_dw : tlp_left_q;
  assign beat_dw  = !sop ? ((tlp_left_q < TlpDwW'(BeatDw)) ? DwCntW'(tlp_left_q) : DwCntW'(BeatDw))
                  : split_q.first_beat;
  assign eop = no_data || (sop ? split_q.first_eop : tlp_left_q <= TlpDwW'(BeatDw));
  assign ends_ctx = no_data || (eop && (sop ? split_last : tlp_last_q));
  assign reach = (DwCntW + 1)'(dw_ptr_q) + (DwCntW + 1)'(beat_dw);

  // Both cases are compared from flops so the start flag only selects.
  logic need_two_start;
  logic need_two_cont;

  assign need_two_start = (DwCntW + 1)'(dw_ptr_q) + (DwCntW + 1)'(split_q.first_beat)
                        > (DwCntW + 1)'(BeatDw);
  assign need_two_cont = (tlp_left_q >= TlpDwW'(BeatDw))
                       ? (dw_ptr_q != '0)
                       : ((DwCntW + 1)'(dw_ptr_q) + (DwCntW + 1)'(tlp_left_q)
                          > (DwCntW + 1)'(BeatDw));
  assign need_two = sop ? need_two_start : need_two_cont;

  always_comb begin
    have_data = 1'b0;
    unique case (cur_q.kind)
      CtxLocal: have_data = head_responded_i;
      CtxWrite: have_data = window_count_i != '0;
      default: begin
        have_data = window_count_i != '0 && (no_data || !need_two || window_count_i > WindowCntW'(1));
      end
    endcase
  end

  assign cpl_valid_o = !link_reset_i && live && have_data && split_fresh;
  assign fire = cpl_valid_o && cpl_ready_i;

  // WINDOW POP
  always_comb begin
    window_pop_o = '0;
    if (fire) begin
      if (no_data) begin
        window_pop_o = WindowCntW'(cur_q.kind != CtxLocal);
      end else if (ends_ctx) begin
        window_pop_o = need_two ? 2'd2 : 2'd1;
      end else begin
        window_pop_o = WindowCntW'(reach >= (DwCntW + 1)'(BeatDw));
      end
    end
  end

  // CONTEXT STEP
  logic cancelled_done;
  logic ctx_done;
  logic cancel_cur;

  // The current context is the head, so a function reset cancels it only if
  // its response is still owed. A beat offered in that cycle may still be
  // taken.
  assign cancel_cur = cur_valid_q && !cur_q.cancelled
      && (link_reset_i || (cancel_open_i && !head_responded_i && cur_q.kind != CtxLocal));

  // A cancelled context leaves once the response side has passed it.
  assign cancelled_done = cur_valid_q && cur_q.cancelled && head_responded_i;
  assign ctx_done = (fire && ends_ctx) || cancelled_done;
  assign head_pop_o = ctx_done;

  logic load;
  ctx_t load_ctx;

  assign load = ctx_done ? next_valid_i : (!cur_valid_q && head_valid_i);
  assign load_ctx = ctx_done ? next_ctx_i : head_ctx_i;

  // NEXT SPLIT
  logic   [  TlpDwW-1:0] step_remain;
  logic   [LowAddrW-1:0] step_addr;
  split_t                split_head;
  split_t                split_next;
  split_t                split_step;
  split_t                split_now;

  assign step_remain = remain_dw_q - split_q.dw;
  assign step_addr = {addr_q[LowAddrW-1:2] + split_q.dw[LowAddrW-3:0], 2'b00};
  assign split_head = split_of(
      head_ctx_i.len_dw, head_ctx_i.lower_addr[LowAddrW-1:2], mps_dw, rcb_128_i
  );
  assign split_next = split_of(
      next_ctx_i.len_dw, next_ctx_i.lower_addr[LowAddrW-1:2], mps_dw, rcb_128_i
  );
  assign split_step = split_of(step_remain, step_addr[LowAddrW-1:2], mps_dw, rcb_128_i);
  assign split_now = split_of(remain_dw_q, addr_q[LowAddrW-1:2], mps_dw, rcb_128_i);

  // Same choice as the context load below, arranged so that the late
  // handshake selects the last mux only.
  split_t split_fired;
  split_t split_held;

  always_comb begin
    if (ends_ctx) begin
      split_fired = next_valid_i ? split_next : split_now;
    end else begin
      split_fired = sop ? split_step : split_now;
    end
    if (cancelled_done) begin
      split_held = next_valid_i ? split_next : split_now;
    end else begin
      split_held = (!cur_valid_q && head_valid_i) ? split_head : split_now;
    end
    split_d = fire ? split_fired : split_held;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q        <= '0;
      mps_prev_q     <= Size128;
      rcb_128_prev_q <= 1'b0;
    end else begin
      split_q        <= split_d;
      mps_prev_q     <= mps_i;
      rcb_128_prev_q <= rcb_128_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q    <= 1'b0;
      cur_q          <= '0;
      remain_dw_q    <= '0;
      remain_bytes_q <= '0;
      addr_q         <= '0;
      dw_ptr_q       <= '0;
      first_q        <= 1'b0;
      in_tlp_q       <= 1'b0;
      tlp_left_q     <= '0;
      tlp_last_q     <= 1'b0;
    end else if (load) begin
      cur_valid_q    <= 1'b1;
      cur_q          <= load_ctx;
      remain_dw_q    <= load_ctx.len_dw;
      remain_bytes_q <= load_ctx.byte_count;
      addr_q         <= load_ctx.lower_addr;
      dw_ptr_q       <= '0;
      first_q        <= 1'b1;
      in_tlp_q       <= 1'b0;
    end else if (ctx_done) begin
      cur_valid_q <= 1'b0;
      in_tlp_q    <= 1'b0;
    end else begin
      if (fire) begin
        dw_ptr_q   <= dw_ptr_q + DwIdxW'(beat_dw);
        in_tlp_q   <= !eop;
        tlp_left_q <= left_dw - TlpDwW'(beat_dw);
        if (eop) begin
          first_q <= 1'b0;
        end
        if (sop) begin
          tlp_last_q     <= split_last;
          remain_dw_q    <= step_remain;
          remain_bytes_q <= remain_bytes_q - ByteCntW'({split_dw, 2'b00}) + ByteCntW'(addr_q[1:0]);
          addr_q         <= step_addr;
        end
      end
      // A cancelled context is never formed again, so its split state may
      // take a beat of this cycle without harm.
      if (cancel_cur) begin
        cur_q.cancelled <= 1'b1;
        in_tlp_q        <= 1'b0;
      end
    end
  end

  // HEADER
  dw_t  [CplHdrDw-1:0] hdr;
  logic [ TlpLenW-1:0] len_field;

  assign len_field = tlp_dw[TlpLenW-1:0];

  always_comb begin
    hdr[0] = {
      len_field[7:0],
      {1'b0, 1'b0, cur_q.attr[1], cur_q.attr[0], 2'b00, len_field[9:8]},
      {1'b0, cur_q.tc, 1'b0, cur_q.attr[2], 1'b0, 1'b0},
      {no_data ? Fmt3DwNoData : Fmt3DwData, TypeCpl}
    };
    hdr[1] = {
      remain_bytes_q[7:0],
      {status, 1'b0, remain_bytes_q[11:8]},
      completer_id_i[7:0],
      completer_id_i[15:8]
    };
    hdr[2] = {{1'b0, addr_q}, cur_q.tag, cur_q.requester_id[7:0], cur_q.requester_id[15:8]};
  end

  // DATA MERGE
  // The first completion places response DW 0 at DW 3, a fixed rotation of
  // the raw beat. Later ones start on an RCB boundary, so they all share the
  // context's rotation, which the window applied on arrival.
  logic  [   ShW-1:0] shift;
  logic               wrap;
  beat_t              lower_raw;
  beat_t              lower_rot;
  beat_t              upper_raw;
  beat_t              upper_rot;
  logic  [DwIdxW-1:0] first_dw;
  beat_t              merged;

  assign shift = first_q ? ShW'(FirstShift) : ShW'(cur_q.rot);
  assign wrap = dw_ptr_q < (sop ? DwIdxW'(CplHdrDw) : '0);
  assign lower_raw = slot0_i.raw;
  assign lower_rot = slot0_i.rot;
  assign upper_raw = wrap ? slot0_i.raw : slot1_i.raw;
  assign upper_rot = wrap ? slot0_i.rot : slot1_i.rot;
  assign first_dw = sop ? DwIdxW'(CplHdrDw) : '0;

  always_comb begin
    for (int j = 0; j < BeatDw; j++) begin
      beat_t              src_raw;
      beat_t              src_rot;
      logic  [DwIdxW-1:0] raw_idx;
      logic  [  DwCntW:0] out_end;

      if ((ShW + 1)'(j) + (ShW + 1)'(shift) < (ShW + 1)'(BeatDw)) begin
        src_raw = lower_raw;
        src_rot = lower_rot;
      end else begin
        src_raw = upper_raw;
        src_rot = upper_rot;
      end
      raw_idx = DwIdxW'(j) - DwIdxW'(CplHdrDw);
      out_end = (DwCntW + 1)'(first_dw) + (DwCntW + 1)'(beat_dw);
      if (no_data || (DwCntW + 1)'(j) >= out_end || (sop && j < CplHdrDw)) begin
        merged[j*DwW+:DwW] = '0;
      end else if (first_q) begin
        merged[j*DwW+:DwW] = src_raw[raw_idx*DwW+:DwW];
      end else begin
        merged[j*DwW+:DwW] = src_rot[j*DwW+:DwW];
      end
    end
    if (sop) begin
      merged[CplHdrDw*DwW-1:0] = hdr;
    end
  end

  // OUTPUT
  always_comb begin
    cpl_beat_o.data   = merged;
    cpl_beat_o.sop    = sop;
    cpl_beat_o.eop    = eop;
    cpl_beat_o.eop_dw = no_data ? DwIdxW'(CplHdrDw - 1) : first_dw + DwIdxW'(beat_dw - 1'b1);
  end

  always_comb begin
    cpl_meta_o              = '0;
    cpl_meta_o.fc_type      = FcCpl;
    cpl_meta_o.data_credits = DataCrW'((tlp_dw + TlpDwW'(3)) >> 2);
    cpl_meta_o.ro           = cur_q.attr[1];
    cpl_meta_o.is_read      = 1'b0;
    cpl_meta_o.tlp_dw       = (TlpDwW + 1)'(tlp_dw) + (TlpDwW + 1)'(CplHdrDw);
  end

  // The configuration copy is loaded only between completion TLPs, never
  // while a start beat waits, so the header offered stays stable.
  assign cfg_load_o = (!cpl_valid_o && !in_tlp_q) || (fire && eop);

  // ERRORS
  hnt_err_evt_t err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q.valid <= fire && no_data && cur_q.kind != CtxLocal && status != CplSc;
      err_q.etype <= (status == CplCa) ? ErrCplAbort : ErrUnsupReq;
      err_q.advisory_ok <= 1'b1;
      err_q.has_hdr <= 1'b1;
      err_q.hdr <= cur_q.hdr_raw;
    end
  end

  assign err_o  = err_q;
  assign idle_o = !live;

  // ABORT
  // A completion left partly written by a cancelled context is dropped from
  // the Cpl queue. Link down clears the queue on its own.
  logic abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= cancel_cur && !link_reset_i && (fire ? !eop : in_tlp_q);
    end
  end

  assign cpl_abort_o = abort_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [DwIdxW-1:0] expected_shift;

  assign expected_shift = dw_ptr_q - first_dw;

  cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset_i)
    cpl_valid_o && !cpl_ready_i && !cancel_cur |=> cpl_valid_o && $stable(
      cpl_beat_o
  ) && $stable(
      cpl_meta_o
  ));
  need_two_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    cur_valid_q |-> need_two == (reach > (DwCntW + 1)'(BeatDw)));
  split_ahead_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    cur_valid_q && split_fresh |-> split_q == split_now);
  cpl_within_mps :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire && sop && !no_data |-> split_dw <= mps_dw);
  cpl_ends_on_rcb :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire && sop && !no_data && !split_last
    |-> ((rcb_offset + ShW'(split_dw)) & (rcb_128_i ? 5'h1f : 5'h0f)) == '0);
  cpl_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fire && sop && !no_data |-> split_dw != '0);
  shift_matches_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire && !no_data |-> expected_shift == shift[DwIdxW-1:0]);
  bytes_cover_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire && sop && !no_data && split_last
    |-> ({remain_dw_q, 2'b00} >= (TlpDwW + 2)'(remain_bytes_q) + (TlpDwW + 2)'(addr_q[1:0])));
  no_valid_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_abort_o |-> !cpl_valid_o);
  cancel_matches_store :
  assert property (@(posedge clk) disable iff (!rst_n)
    cancel_cur == (cur_valid_q && head_ctx_i.cancelled && !cur_q.cancelled));
  ends_only_answered :
  assert property (@(posedge clk) disable iff (!rst_n) fire && ends_ctx |-> !cancel_cur);
  pop_only_responded :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop_o |-> head_responded_i);
  err_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_o.valid |-> err_o.etype inside {ErrUnsupReq, ErrCplAbort});
`endif

endmodule
