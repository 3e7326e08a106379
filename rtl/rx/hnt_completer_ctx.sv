// Context store of outstanding non-posted requests, read by the response and completion sides.
module hnt_completer_ctx
  import hnt_pkg::*;
  import hnt_completer_pkg::*;
(
    input  logic               clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal, which is no
    // synchronous use in logic.
    input  logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               cancel_open_i,     // first cycle of a function reset
    input  logic               cancel_all_i,      // link down
    input  logic               push_i,
    input  ctx_t               push_ctx_i,
    output logic [CtxCntW-1:0] count_o,
    // RESPONSE SIDE
    output logic               rsp_valid_o,
    output ctx_t               rsp_ctx_o,
    input  logic               rsp_advance_i,
    // COMPLETION SIDE
    output logic               head_valid_o,
    output ctx_t               head_ctx_o,
    output logic               next_valid_o,
    output ctx_t               next_ctx_o,
    output logic               head_responded_o,
    input  logic               head_pop_i,
    output logic               live_o
);

  ctx_t               mem_q                                                              [NumCtx];
  logic [ NumCtx-1:0] cancelled_q;
  logic [ NumCtx-1:0] live_q;
  logic [CtxPtrW-1:0] wr_ptr_q;
  logic [CtxPtrW-1:0] rsp_ptr_q;
  logic [CtxPtrW-1:0] head_ptr_q;
  logic [CtxCntW-1:0] count_q;
  logic [CtxCntW-1:0] responded_q;  // contexts between the head and the response pointer
  logic [CtxIdxW-1:0] wr_idx;
  logic [CtxIdxW-1:0] rsp_idx;
  logic [CtxIdxW-1:0] head_idx;
  logic [CtxIdxW-1:0] next_idx;

  assign wr_idx   = wr_ptr_q[CtxIdxW-1:0];
  assign rsp_idx  = rsp_ptr_q[CtxIdxW-1:0];
  assign head_idx = head_ptr_q[CtxIdxW-1:0];
  assign next_idx = head_idx + 1'b1;

  // CANCEL MASK
  // A function reset keeps the contexts already answered, and the local ones
  // before the first target request still owed a response. The mask counts
  // from the response pointer, since every context behind it is answered.
  logic [CtxPtrW-1:0] owed;
  logic [ NumCtx-1:0] cancel_now;

  assign owed = wr_ptr_q - rsp_ptr_q;

  always_comb begin
    logic seen_target;
    seen_target = 1'b0;
    cancel_now  = '0;
    for (int k = 0; k < NumCtx; k++) begin
      logic [CtxIdxW-1:0] idx;
      idx = rsp_idx + CtxIdxW'(k);
      if (CtxPtrW'(k) < owed) begin
        seen_target = seen_target || (mem_q[idx].kind != CtxLocal);
        cancel_now[idx] = cancel_open_i && seen_target;
      end
    end
    if (cancel_all_i) begin
      cancel_now = '1;
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= '0;
      rsp_ptr_q  <= '0;
      head_ptr_q <= '0;
      count_q    <= '0;
      responded_q <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rsp_advance_i) begin
        rsp_ptr_q <= rsp_ptr_q + 1'b1;
      end
      if (head_pop_i) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      count_q <= count_q + CtxCntW'(push_i) - CtxCntW'(head_pop_i);
      responded_q <= responded_q + CtxCntW'(rsp_advance_i) - CtxCntW'(head_pop_i);
    end
  end

  // FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancelled_q <= '0;
      live_q      <= '0;
    end else begin
      for (int e = 0; e < NumCtx; e++) begin
        if (cancel_now[e]) begin
          cancelled_q[e] <= 1'b1;
          live_q[e]      <= 1'b0;
        end else if (push_i && wr_idx == CtxIdxW'(e)) begin
          cancelled_q[e] <= 1'b0;
          live_q[e]      <= 1'b1;
        end else if (head_pop_i && head_idx == CtxIdxW'(e)) begin
          live_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_i) begin
      mem_q[wr_idx] <= push_ctx_i;
    end
  end

  // READ PORTS
  always_comb begin
    rsp_ctx_o            = mem_q[rsp_idx];
    rsp_ctx_o.cancelled  = cancelled_q[rsp_idx];
    head_ctx_o           = mem_q[head_idx];
    head_ctx_o.cancelled = cancelled_q[head_idx] || cancel_now[head_idx];
    next_ctx_o           = mem_q[next_idx];
    next_ctx_o.cancelled = cancelled_q[next_idx] || cancel_now[next_idx];
  end

  assign count_o          = count_q;
  assign rsp_valid_o      = rsp_ptr_q != wr_ptr_q;
  assign head_valid_o     = count_q != '0;
  assign next_valid_o     = count_q > CtxCntW'(1);
  // The responded flag comes from its own count, because the response
  // pointer fans out widely and the flag gates the completion valid.
  assign head_responded_o = responded_q != '0;
  assign live_o           = |live_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CtxPtrW-1:0] rsp_ahead;
  logic [CtxPtrW-1:0] wr_ahead;

  assign rsp_ahead = rsp_ptr_q - head_ptr_q;
  assign wr_ahead  = wr_ptr_q - rsp_ptr_q;

  responded_matches_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    CtxPtrW'(responded_q) == rsp_ptr_q - head_ptr_q);
  count_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CtxCntW'(NumCtx));
  count_matches_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) CtxPtrW'(count_q) == wr_ptr_q - head_ptr_q);
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> count_q < CtxCntW'(NumCtx));
  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_pop_i |-> head_valid_o && head_responded_o);
  response_side_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_ahead <= CtxPtrW'(count_q) && wr_ahead <= CtxPtrW'(count_q));
  no_advance_past_writer :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_advance_i |-> rsp_valid_o);
  no_push_in_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_open_i || cancel_all_i |-> !push_i);
  answered_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    cancel_open_i && !cancel_all_i && head_valid_o && head_responded_o |-> !cancel_now[head_idx]);
`endif

endmodule
