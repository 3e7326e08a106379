// Target responses into a three-beat window, each beat also rotated for later completions.
module hnt_completer_window
  import hnt_pkg::*;
  import hnt_completer_pkg::*;
#(
    parameter type tgt_rsp_t = hnt_tgt_rsp_t
) (
    input  logic                          clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal, which is no
    // synchronous use in logic.
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          fn_reset_i,
    input  logic                          trim_i,           // first cycle of a function reset
    input  logic                          clear_i,          // link down
    input  logic                          tgt_rsp_valid_i,
    output logic                          tgt_rsp_ready_o,
    input  tgt_rsp_t                      tgt_rsp_i,
    // CONTEXT AT THE RESPONSE POINTER
    input  logic                          ctx_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the kind, the cancel flag and the rotation matter on this side.
    input  ctx_t                          ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          ctx_advance_o,
    // WINDOW
    output logic         [WindowCntW-1:0] count_o,
    output window_beat_t                  slot0_o,
    output window_beat_t                  slot1_o,
    input  logic         [WindowCntW-1:0] pop_i
);

  logic         [WindowCntW-1:0] count_q;
  window_beat_t                  slot_q    [WindowSlots];
  logic                          local_ctx;
  logic                          take;
  logic                          push;
  logic                          skip;

  // ACCEPT
  assign local_ctx = ctx_i.kind == CtxLocal;
  assign tgt_rsp_ready_o = !fn_reset_i && ctx_valid_i && !local_ctx
      && (ctx_i.cancelled || count_q < WindowCntW'(WindowSlots));
  assign take = tgt_rsp_valid_i && tgt_rsp_ready_o;
  assign push = take && !ctx_i.cancelled;

  // A local context has no response, so the pointer steps over it, also in a
  // function reset, where the contexts behind it may still be completed.
  assign skip = ctx_valid_i && local_ctx;
  assign ctx_advance_o = skip || (take && tgt_rsp_i.last);

  // ROTATE
  window_beat_t in_beat;

  always_comb begin
    in_beat.raw    = tgt_rsp_i.data;
    in_beat.status = tgt_rsp_i.status;
    for (int j = 0; j < BeatDw; j++) begin
      logic [DwIdxW-1:0] src;
      src = DwIdxW'(j) + ctx_i.rot;
      in_beat.rot[j*DwW+:DwW] = tgt_rsp_i.data[src*DwW+:DwW];
    end
  end

  // OWED BEATS
  // Beats already taken for the context at the response pointer. They are the
  // youngest in the window, and a function reset drops them with the context.
  logic [WindowCntW-1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (ctx_advance_o || clear_i) begin
      owed_q <= '0;
    end else if (push && owed_q != WindowCntW'(WindowSlots)) begin
      owed_q <= owed_q + 1'b1;
    end
  end

  // SLOTS
  logic [WindowCntW-1:0] kept;
  logic [WindowCntW-1:0] trimmed;

  assign kept    = count_q - pop_i;
  assign trimmed = (owed_q < kept) ? kept - owed_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (trim_i) begin
      count_q <= trimmed;
    end else begin
      count_q <= kept + WindowCntW'(push);
    end
  end

  for (genvar s = 0; s < WindowSlots; s++) begin : g_slot
    window_beat_t after_one;
    window_beat_t after_two;

    if (s + 1 < WindowSlots) begin : g_one
      assign after_one = slot_q[s+1];
    end else begin : g_one_none
      assign after_one = slot_q[s];
    end
    if (s + 2 < WindowSlots) begin : g_two
      assign after_two = slot_q[s+2];
    end else begin : g_two_none
      assign after_two = slot_q[s];
    end

    always_ff @(posedge clk) begin
      if (WindowCntW'(s) < kept) begin
        unique case (pop_i)
          2'd1:    slot_q[s] <= after_one;
          2'd2:    slot_q[s] <= after_two;
          default: slot_q[s] <= slot_q[s];
        endcase
      end else if (push && WindowCntW'(s) == kept) begin
        slot_q[s] <= in_beat;
      end
    end
  end

  assign count_o = count_q;
  assign slot0_o = slot_q[0];
  assign slot1_o = slot_q[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TlpDwW-1:0] beat_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (take) begin
      beat_count_q <= tgt_rsp_i.last ? '0 : beat_count_q + 1'b1;
    end
  end

  last_at_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && tgt_rsp_i.status == TgtOk
    |-> tgt_rsp_i.last == (beat_count_q == ((ctx_i.len_dw - 1'b1) >> DwIdxW)));
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> kept < WindowCntW'(WindowSlots));
  pop_within_count :
  assert property (@(posedge clk) disable iff (!rst_n) pop_i <= count_q);
  no_take_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) fn_reset_i |-> !take);
  trim_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) trim_i |-> fn_reset_i);
  error_is_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && tgt_rsp_i.status != TgtOk |-> tgt_rsp_i.last);
`endif

endmodule
