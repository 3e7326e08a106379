// Error events, header log and message queues.
module hnt_msg_err
  import hnt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // only the requester ID and the error fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  hnt_cfg_t                       cfg_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           cfg_pend_i,
    output logic                           cfg_adopted_o,
    input  logic                           fn_reset_i,
    // ERROR EVENTS
    input  hnt_err_evt_t [  NumErrSrc-1:0] err_i,
    output logic         [NumErrTypes-1:0] err_event_o,
    output logic         [NumErrTypes-1:0] err_advisory_o,
    output logic                           hdr_log_valid_o,
    output logic         [          127:0] hdr_log_o,
    output err_e                           hdr_log_type_o,
    input  logic                           hdr_log_release_i,
    // APPLICATION MESSAGES
    input  logic                           msg_tx_valid_i,
    output logic                           msg_tx_ready_o,
    // the requester ID of a transmitted message comes from the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  hnt_msg_t                       msg_tx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           msg_rx_valid_o,
    input  logic                           msg_rx_ready_i,
    output hnt_msg_t                       msg_rx_o,
    // RECEIVED MESSAGES FROM THE COMPLETER
    input  logic                           rx_msg_valid_i,
    output logic                           rx_msg_ready_o,
    input  hnt_msg_t                       rx_msg_i,
    // MESSAGE QUEUE
    output logic                           msg_valid_o,
    input  logic                           msg_ready_i,
    output hnt_tx_beat_t                   msg_beat_o,
    output hnt_tx_meta_t                   msg_meta_o,
    // WRITE ORDERING
    output logic                           msg_accept_o,
    output logic                           msg_wait_o,
    input  logic                           msg_release_i,
    output logic                           fn_idle_o
);

  localparam int unsigned MsgDw = 5;  // 4-DW header and one data DW
  localparam int unsigned HdrBytes = 16;

  localparam int unsigned NumKinds = 3;
  localparam int unsigned KindW = 2;

  typedef enum logic [KindW-1:0] {
    KindCor      = 2'd0,
    KindNonFatal = 2'd1,
    KindFatal    = 2'd2
  } err_kind_e;

  // fields of the configuration used here
  typedef struct packed {
    rid_t                   requester_id;
    logic                   cor_err_en;
    logic                   nonfatal_err_en;
    logic                   fatal_err_en;
    logic                   ur_report_en;
    logic                   serr_en;
    logic [NumErrTypes-1:0] err_mask;
    logic [NumErrTypes-1:0] err_fatal;
  } err_cfg_t;

  function automatic logic [HdrBytes*8-1:0] msg_header(logic has_data, logic [2:0] routing,
                                                       rid_t requester_id, logic [7:0] code,
                                                       logic [63:0] hdr_dw23);
    fmt_e       fmt;
    logic [7:0] length;
    dw_t        dw0;
    dw_t        dw1;
    fmt    = has_data ? Fmt4DwData : Fmt4DwNoData;
    length = has_data ? 8'd1 : 8'd0;
    dw0    = {length, 8'h00, 8'h00, fmt, TypeMsgTop, routing};
    dw1    = {code, 8'h00, requester_id[7:0], requester_id[15:8]};
    return {hdr_dw23, dw1, dw0};
  endfunction

  // Kind rotation and ready flag, with no arithmetic on the kind so every index is in range
  function automatic err_kind_e next_kind(err_kind_e kind);
    case (kind)
      KindCor:      return KindNonFatal;
      KindNonFatal: return KindFatal;
      default:      return KindCor;
    endcase
  endfunction

  function automatic logic kind_ready(logic [NumKinds-1:0] ready, err_kind_e kind);
    case (kind)
      KindCor:      return ready[KindCor];
      KindNonFatal: return ready[KindNonFatal];
      KindFatal:    return ready[KindFatal];
      default:      return 1'b0;
    endcase
  endfunction

  // CONFIGURATION COPY
  err_cfg_t cfg_q;
  err_cfg_t cfg_new;
  logic     out_valid_q;
  dw_t      out_dw_q    [MsgDw];
  rid_t     out_rid;

  assign cfg_new = '{
          requester_id: cfg_next_i.requester_id,
          cor_err_en: cfg_next_i.cor_err_en,
          nonfatal_err_en: cfg_next_i.nonfatal_err_en,
          fatal_err_en: cfg_next_i.fatal_err_en,
          ur_report_en: cfg_next_i.ur_report_en,
          serr_en: cfg_next_i.serr_en,
          err_mask: cfg_next_i.err_mask,
          err_fatal: cfg_next_i.err_fatal
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (cfg_pend_i) begin
      cfg_q <= cfg_new;
    end
  end

  // A message already formed with the old requester ID must leave first.
  assign out_rid       = {out_dw_q[1][7:0], out_dw_q[1][15:8]};
  assign cfg_adopted_o = (cfg_q == cfg_new) && !(out_valid_q && (out_rid != cfg_q.requester_id));

  // EVENT CLASSIFICATION
  logic [NumErrTypes-1:0] event_d;
  logic [NumErrTypes-1:0] advisory_d;
  logic [   NumKinds-1:0] need_d;
  logic                   cand_found;
  logic [          127:0] cand_hdr;
  err_e                   cand_type;

  always_comb begin
    event_d    = '0;
    advisory_d = '0;
    need_d     = '0;
    cand_found = 1'b0;
    cand_hdr   = '0;
    cand_type  = ErrMalformed;
    for (int src = 0; src < NumErrSrc; src++) begin
      logic fatal;
      logic advisory;
      logic report_ok;
      fatal     = cfg_q.err_fatal[err_i[src].etype];
      advisory  = err_i[src].advisory_ok && !fatal;
      report_ok = (err_i[src].etype != ErrUnsupReq) || cfg_q.ur_report_en;

      // A masked error still sets its status, so only the event is given.
      if (err_i[src].valid) begin
        event_d[err_i[src].etype] = 1'b1;
      end

      if (err_i[src].valid && !cfg_q.err_mask[err_i[src].etype]) begin
        if (advisory) begin
          advisory_d[err_i[src].etype] = 1'b1;
          need_d[KindCor] = need_d[KindCor] || (report_ok && cfg_q.cor_err_en);
        end else begin
          if (report_ok && (cfg_q.nonfatal_err_en || cfg_q.serr_en) && !fatal) begin
            need_d[KindNonFatal] = 1'b1;
          end
          if (report_ok && (cfg_q.fatal_err_en || cfg_q.serr_en) && fatal) begin
            need_d[KindFatal] = 1'b1;
          end
        end

        // An Advisory Non-Fatal error is still uncorrectable, so its header is
        // logged like any other. The lower source index wins.
        if (err_i[src].has_hdr && !cand_found) begin
          cand_found = 1'b1;
          cand_hdr   = err_i[src].hdr;
          cand_type  = err_i[src].etype;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_event_o    <= '0;
      err_advisory_o <= '0;
    end else begin
      err_event_o    <= event_d;
      err_advisory_o <= advisory_d;
    end
  end

  // HEADER LOG
  logic log_capture;

  // A candidate in the cycle of a release is logged.
  assign log_capture = cand_found && (!hdr_log_valid_o || hdr_log_release_i) && !fn_reset_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_log_valid_o <= 1'b0;
      hdr_log_type_o  <= ErrMalformed;
    end else if (fn_reset_i) begin
      hdr_log_valid_o <= 1'b0;
    end else if (log_capture) begin
      hdr_log_valid_o <= 1'b1;
      hdr_log_type_o  <= cand_type;
    end else if (hdr_log_release_i) begin
      hdr_log_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (log_capture) begin
      hdr_log_o <= cand_hdr;
    end
  end

  // APPLICATION MESSAGES
  // A message is taken only while the output register is empty and the Msg queue has room,
  // and it waits there until the request unit releases it, once every write TLP whose last
  // beat was taken before it has reached the posted queue. Write TLPs with data taken later
  // are held back in the request unit meanwhile. The room stays, because only this unit fills
  // the Msg queue.
  logic app_take;
  logic out_take;
  logic out_is_err_q;

  assign msg_tx_ready_o = !out_valid_q && msg_ready_i && !fn_reset_i;
  assign app_take       = msg_tx_valid_i && msg_tx_ready_o;
  assign msg_accept_o   = app_take;
  assign msg_wait_o     = out_valid_q && !out_is_err_q;

  // ERROR MESSAGE FLAGS
  // A flag stays set until its message is taken, so events that arrive while
  // the message waits are merged into it.
  logic      [NumKinds-1:0] err_pend_q;
  logic      [NumKinds-1:0] in_flight;
  logic      [NumKinds-1:0] err_sent;
  logic      [NumKinds-1:0] err_ready;
  err_kind_e                out_kind_q;
  logic                     out_has_data_q;

  assign out_take = msg_valid_o && msg_ready_i;

  always_comb begin
    for (int kind = 0; kind < NumKinds; kind++) begin
      in_flight[kind] = out_valid_q && out_is_err_q && (out_kind_q == err_kind_e'(kind));
      err_sent[kind]  = out_take && in_flight[kind];
    end
  end

  assign err_ready = err_pend_q & ~in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pend_q <= '0;
    end else begin
      err_pend_q <= (err_pend_q & ~err_sent) | need_d;
    end
  end

  // MESSAGE SELECTION
  // An application message goes first whenever it can be taken. After each
  // error message a waiting application message gets the register, so errors
  // that keep coming cannot hold the port.
  logic                       err_load;
  logic                       out_load;
  logic                       last_err_q;
  err_kind_e                  last_kind_q;
  err_kind_e                  pick_kind;
  logic      [           7:0] pick_code;
  logic      [HdrBytes*8-1:0] pick_hdr;

  assign err_load = (|err_ready) && !fn_reset_i && (!out_valid_q || out_take) && !app_take
                    && !(msg_tx_valid_i && last_err_q);
  assign out_load = app_take || err_load;

  // Error kinds take turns, starting after the kind sent last. A fixed
  // priority would starve ERR_COR while fatal and non-fatal errors keep coming.
  err_kind_e first_kind;
  err_kind_e second_kind;

  always_comb begin
    first_kind  = next_kind(last_kind_q);
    second_kind = next_kind(first_kind);
    if (kind_ready(err_ready, first_kind)) begin
      pick_kind = first_kind;
    end else if (kind_ready(err_ready, second_kind)) begin
      pick_kind = second_kind;
    end else if (kind_ready(err_ready, last_kind_q)) begin
      pick_kind = last_kind_q;
    end else begin
      pick_kind = KindCor;
    end

    case (pick_kind)
      KindFatal:    pick_code = MsgErrFatal;
      KindNonFatal: pick_code = MsgErrNonFatal;
      default:      pick_code = MsgErrCor;
    endcase
  end

  // an error message goes to the Root Complex (routing 000) with no data
  assign pick_hdr = app_take ? msg_header(
      msg_tx_i.has_data, msg_tx_i.routing, cfg_q.requester_id, msg_tx_i.code, msg_tx_i.hdr_dw23
  ) : msg_header(
      1'b0, 3'b000, cfg_q.requester_id, pick_code, 64'd0
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q    <= 1'b0;
      out_is_err_q   <= 1'b0;
      out_kind_q     <= KindCor;
      out_has_data_q <= 1'b0;
      last_err_q     <= 1'b0;
      last_kind_q    <= KindCor;
    end else if (fn_reset_i) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q    <= 1'b1;
      out_is_err_q   <= !app_take;
      out_kind_q     <= pick_kind;
      out_has_data_q <= app_take && msg_tx_i.has_data;
      last_err_q     <= !app_take;
      if (!app_take) begin
        last_kind_q <= pick_kind;
      end
    end else if (out_take) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      for (int dw = 0; dw < 4; dw++) begin
        out_dw_q[dw] <= pick_hdr[dw*DwW+:DwW];
      end
      out_dw_q[4] <= (app_take && msg_tx_i.has_data) ? msg_tx_i.data : '0;
    end
  end

  // OUTPUT BEAT
  always_comb begin
    msg_beat_o        = '0;
    msg_beat_o.sop    = 1'b1;
    msg_beat_o.eop    = 1'b1;
    msg_beat_o.eop_dw = out_has_data_q ? DwIdxW'(4) : DwIdxW'(3);
    for (int dw = 0; dw < MsgDw; dw++) begin
      msg_beat_o.data[dw*DwW+:DwW] = out_dw_q[dw];
    end

    msg_meta_o              = '0;
    msg_meta_o.fc_type      = FcPosted;
    msg_meta_o.data_credits = DataCrW'(out_has_data_q);
    msg_meta_o.tlp_dw       = out_has_data_q ? (TlpDwW + 1)'(5) : (TlpDwW + 1)'(4);
  end

  assign msg_valid_o    = out_valid_q && (out_is_err_q || msg_release_i);

  // RECEIVED MESSAGES
  // Pass messages straight through, because the completer counts a message as
  // done when it is taken here and a held copy would let a later non-posted
  // request reach the target first. Messages still arriving during a function
  // reset are taken and dropped.
  assign msg_rx_valid_o = rx_msg_valid_i && !fn_reset_i;
  assign msg_rx_o       = rx_msg_i;
  assign rx_msg_ready_o = msg_rx_ready_i || fn_reset_i;

  // FUNCTION RESET
  // Every clear above takes one edge, so the unit is idle from the second
  // cycle of the reset.
  logic fn_idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_idle_q <= 1'b0;
    end else begin
      fn_idle_q <= fn_reset_i;
    end
  end

  assign fn_idle_o = fn_idle_q && fn_reset_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset is used synchronously only to disable the properties below.
  /* verilator lint_off SYNCASYNCNET */
  tx_valid_held :
  assume property (@(posedge clk) disable iff (!rst_n)
    msg_tx_valid_i && !msg_tx_ready_o && !fn_reset_i |=> msg_tx_valid_i && $stable(
      msg_tx_i
  ) || fn_reset_i);
  rx_in_held :
  assume property (@(posedge clk) disable iff (!rst_n)
    rx_msg_valid_i && !rx_msg_ready_o |=> rx_msg_valid_i && $stable(
      rx_msg_i
  ));
  msg_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_valid_o && !msg_ready_i && !fn_reset_i
    |=> msg_valid_o && $stable(
      msg_beat_o
  ) && $stable(
      msg_meta_o
  ));
  rx_msg_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (msg_rx_valid_o && msg_rx_ready_i) == (rx_msg_valid_i && rx_msg_ready_o && !fn_reset_i));
  msg_rx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_rx_valid_o && !msg_rx_ready_i |=> msg_rx_valid_o && $stable(
      msg_rx_o
  ) || fn_reset_i);
  no_ready_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    fn_reset_i |-> !msg_tx_ready_o && !msg_rx_valid_o);
  log_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_log_valid_o && !hdr_log_release_i && !fn_reset_i
    |=> hdr_log_valid_o && $stable(
      hdr_log_o
  ) && $stable(
      hdr_log_type_o
  ));
  log_cleared_by_reset :
  assert property (@(posedge clk) disable iff (!rst_n) fn_reset_i |=> !hdr_log_valid_o);
  need_kept :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (err_pend_q & $past(
      need_d
  )) == $past(
      need_d
  ));
  one_message_form :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_valid_o |-> msg_beat_o.sop && msg_beat_o.eop && (msg_meta_o.fc_type == FcPosted));
  idle_is_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fn_idle_o |-> !msg_valid_o);
  // The Msg queue frees room only by sending, and empties on a function reset.
  queue_room_kept :
  assume property (@(posedge clk) disable iff (!rst_n) msg_wait_o |-> msg_ready_i || fn_reset_i);
  app_held_for_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_wait_o && !msg_release_i |-> !msg_valid_o);
  app_handed_on :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_wait_o && msg_release_i && !fn_reset_i |-> msg_valid_o && msg_ready_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
