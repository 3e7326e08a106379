// Target-side completer for BAR and configuration requests.
module hnt_completer
  import hnt_pkg::*;
  import hnt_completer_pkg::*;
#(
    parameter type tgt_req_t = hnt_tgt_req_t,
    parameter type tgt_rsp_t = hnt_tgt_rsp_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only MPS, RCB and the requester ID are used here, and a copy is taken at
    // each completion boundary whatever cfg_pend_i says.
    input  hnt_cfg_t                   cfg_next_i,
    input  logic                       cfg_pend_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       cfg_adopted_o,
    input  logic                       fn_reset_i,
    input  logic                       link_reset_i,
    // BUFFERS
    input  logic                       p_hdr_valid_i,
    output logic                       p_hdr_ready_o,
    input  hnt_rx_req_t                p_hdr_i,
    input  logic                       p_data_valid_i,
    output logic                       p_data_ready_o,
    input  beat_t                      p_data_i,
    input  logic                       p_data_last_i,
    input  logic                       np_hdr_valid_i,
    output logic                       np_hdr_ready_o,
    input  hnt_rx_req_t                np_hdr_i,
    output logic         [PStampW-1:0] p_done_count_o,
    // TARGET
    output logic                       tgt_p_valid_o,
    input  logic                       tgt_p_ready_i,
    output tgt_req_t                   tgt_p_req_o,
    output logic                       tgt_np_valid_o,
    input  logic                       tgt_np_ready_i,
    output tgt_req_t                   tgt_np_req_o,
    input  logic                       tgt_rsp_valid_i,
    output logic                       tgt_rsp_ready_o,
    input  tgt_rsp_t                   tgt_rsp_i,
    // COMPLETION QUEUE
    output logic                       cpl_valid_o,
    input  logic                       cpl_ready_i,
    output hnt_tx_beat_t               cpl_beat_o,
    output hnt_tx_meta_t               cpl_meta_o,
    output logic                       cpl_abort_o,
    // RECEIVED MESSAGES
    output logic                       rx_msg_valid_o,
    input  logic                       rx_msg_ready_i,
    output hnt_msg_t                   rx_msg_o,
    output hnt_err_evt_t               err_o,
    output logic                       fn_idle_o
);

  // CONFIGURATION COPY
  size_e mps_q;
  logic  rcb_128_q;
  rid_t  completer_id_q;
  logic  cfg_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mps_q          <= Size128;
      rcb_128_q      <= 1'b0;
      completer_id_q <= '0;
    end else if (cfg_load) begin
      mps_q          <= cfg_next_i.mps;
      rcb_128_q      <= cfg_next_i.rcb_128;
      completer_id_q <= cfg_next_i.requester_id;
    end
  end

  assign cfg_adopted_o = mps_q == cfg_next_i.mps && rcb_128_q == cfg_next_i.rcb_128
      && completer_id_q == cfg_next_i.requester_id;

  // RESET START
  // A function reset cancels only the requests still owed a response, decided
  // once in its first cycle. Link down cancels every request.
  logic fn_reset_q;
  logic reset_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_reset_q <= 1'b1;
    end else begin
      fn_reset_q <= fn_reset_i;
    end
  end

  assign reset_start = fn_reset_i && !fn_reset_q;

  // POSTED PATH
  logic post_idle;

  hnt_completer_post #(
      .tgt_req_t(tgt_req_t)
  ) u_post (
      .clk           (clk),
      .rst_n         (rst_n),
      .fn_reset_i    (fn_reset_i),
      .p_hdr_valid_i (p_hdr_valid_i),
      .p_hdr_ready_o (p_hdr_ready_o),
      .p_hdr_i       (p_hdr_i),
      .p_data_valid_i(p_data_valid_i),
      .p_data_ready_o(p_data_ready_o),
      .p_data_i      (p_data_i),
      .p_data_last_i (p_data_last_i),
      .p_done_count_o(p_done_count_o),
      .tgt_p_valid_o (tgt_p_valid_o),
      .tgt_p_ready_i (tgt_p_ready_i),
      .tgt_p_req_o   (tgt_p_req_o),
      .rx_msg_valid_o(rx_msg_valid_o),
      .rx_msg_ready_i(rx_msg_ready_i),
      .rx_msg_o      (rx_msg_o),
      .idle_o        (post_idle)
  );

  // NON-POSTED ISSUE
  logic               ctx_push;
  ctx_t               push_ctx;
  logic [CtxCntW-1:0] ctx_count;
  logic               issue_idle;

  hnt_completer_issue #(
      .tgt_req_t(tgt_req_t)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fn_reset_i    (fn_reset_i),
      .np_hdr_valid_i(np_hdr_valid_i),
      .np_hdr_ready_o(np_hdr_ready_o),
      .np_hdr_i      (np_hdr_i),
      .p_done_count_i(p_done_count_o),
      .ctx_count_i   (ctx_count),
      .tgt_np_valid_o(tgt_np_valid_o),
      .tgt_np_ready_i(tgt_np_ready_i),
      .tgt_np_req_o  (tgt_np_req_o),
      .ctx_push_o    (ctx_push),
      .ctx_o         (push_ctx),
      .idle_o        (issue_idle)
  );

  // CONTEXT STORE
  logic rsp_ctx_valid;
  ctx_t rsp_ctx;
  logic rsp_advance;
  logic head_valid;
  ctx_t head_ctx;
  logic next_valid;
  ctx_t next_ctx;
  logic head_responded;
  logic head_pop;
  logic ctx_live;

  hnt_completer_ctx u_ctx (
      .clk             (clk),
      .rst_n           (rst_n),
      .cancel_open_i   (reset_start),
      .cancel_all_i    (link_reset_i),
      .push_i          (ctx_push),
      .push_ctx_i      (push_ctx),
      .count_o         (ctx_count),
      .rsp_valid_o     (rsp_ctx_valid),
      .rsp_ctx_o       (rsp_ctx),
      .rsp_advance_i   (rsp_advance),
      .head_valid_o    (head_valid),
      .head_ctx_o      (head_ctx),
      .next_valid_o    (next_valid),
      .next_ctx_o      (next_ctx),
      .head_responded_o(head_responded),
      .head_pop_i      (head_pop),
      .live_o          (ctx_live)
  );

  // RESPONSE WINDOW
  logic         [WindowCntW-1:0] window_count;
  window_beat_t                  slot0;
  window_beat_t                  slot1;
  logic         [WindowCntW-1:0] window_pop;

  hnt_completer_window #(
      .tgt_rsp_t(tgt_rsp_t)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .fn_reset_i     (fn_reset_i),
      .trim_i         (reset_start),
      .clear_i        (link_reset_i),
      .tgt_rsp_valid_i(tgt_rsp_valid_i),
      .tgt_rsp_ready_o(tgt_rsp_ready_o),
      .tgt_rsp_i      (tgt_rsp_i),
      .ctx_valid_i    (rsp_ctx_valid),
      .ctx_i          (rsp_ctx),
      .ctx_advance_o  (rsp_advance),
      .count_o        (window_count),
      .slot0_o        (slot0),
      .slot1_o        (slot1),
      .pop_i          (window_pop)
  );

  // COMPLETION FORMER
  logic form_idle;

  hnt_completer_form u_form (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_reset_i    (link_reset_i),
      .cancel_open_i   (reset_start),
      .mps_i           (mps_q),
      .rcb_128_i       (rcb_128_q),
      .completer_id_i  (completer_id_q),
      .cfg_load_o      (cfg_load),
      .head_valid_i    (head_valid),
      .head_ctx_i      (head_ctx),
      .next_valid_i    (next_valid),
      .next_ctx_i      (next_ctx),
      .head_responded_i(head_responded),
      .head_pop_o      (head_pop),
      .window_count_i  (window_count),
      .slot0_i         (slot0),
      .slot1_i         (slot1),
      .window_pop_o    (window_pop),
      .cpl_valid_o     (cpl_valid_o),
      .cpl_ready_i     (cpl_ready_i),
      .cpl_beat_o      (cpl_beat_o),
      .cpl_meta_o      (cpl_meta_o),
      .cpl_abort_o     (cpl_abort_o),
      .err_o           (err_o),
      .idle_o          (form_idle)
  );

  // FUNCTION RESET
  // Idle once the answered contexts have left as whole completions.
  assign fn_idle_o = fn_reset_i && !reset_start && post_idle && issue_idle && window_count == '0
      && form_idle && !ctx_live;

endmodule
