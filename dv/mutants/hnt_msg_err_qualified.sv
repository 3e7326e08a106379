// Error and message unit with the message beat reduced to the fields that a valid beat carries.
module hnt_msg_err_qualified
  import hnt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  hnt_cfg_t                       cfg_next_i,
    input  logic                           cfg_pend_i,
    output logic                           cfg_adopted_o,
    input  logic                           fn_reset_i,
    input  hnt_err_evt_t [  NumErrSrc-1:0] err_i,
    output logic         [NumErrTypes-1:0] err_event_o,
    output logic         [NumErrTypes-1:0] err_advisory_o,
    output logic                           hdr_log_valid_o,
    output logic         [          127:0] hdr_log_o,
    output err_e                           hdr_log_type_o,
    input  logic                           hdr_log_release_i,
    input  logic                           msg_tx_valid_i,
    output logic                           msg_tx_ready_o,
    input  hnt_msg_t                       msg_tx_i,
    output logic                           msg_rx_valid_o,
    input  logic                           msg_rx_ready_i,
    output hnt_msg_t                       msg_rx_o,
    input  logic                           rx_msg_valid_i,
    output logic                           rx_msg_ready_o,
    input  hnt_msg_t                       rx_msg_i,
    output logic                           msg_valid_o,
    input  logic                           msg_ready_i,
    output hnt_tx_beat_t                   msg_beat_o,
    output hnt_tx_meta_t                   msg_meta_o,
    output logic                           msg_accept_o,
    output logic                           msg_wait_o,
    input  logic                           msg_release_i,
    output logic                           fn_idle_o
);

  hnt_tx_beat_t beat;

  hnt_msg_err msg_err (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_next_i       (cfg_next_i),
      .cfg_pend_i       (cfg_pend_i),
      .cfg_adopted_o    (cfg_adopted_o),
      .fn_reset_i       (fn_reset_i),
      .err_i            (err_i),
      .err_event_o      (err_event_o),
      .err_advisory_o   (err_advisory_o),
      .hdr_log_valid_o  (hdr_log_valid_o),
      .hdr_log_o        (hdr_log_o),
      .hdr_log_type_o   (hdr_log_type_o),
      .hdr_log_release_i(hdr_log_release_i),
      .msg_tx_valid_i   (msg_tx_valid_i),
      .msg_tx_ready_o   (msg_tx_ready_o),
      .msg_tx_i         (msg_tx_i),
      .msg_rx_valid_o   (msg_rx_valid_o),
      .msg_rx_ready_i   (msg_rx_ready_i),
      .msg_rx_o         (msg_rx_o),
      .rx_msg_valid_i   (rx_msg_valid_i),
      .rx_msg_ready_o   (rx_msg_ready_o),
      .rx_msg_i         (rx_msg_i),
      .msg_valid_o      (msg_valid_o),
      .msg_ready_i      (msg_ready_i),
      .msg_beat_o       (beat),
      .msg_meta_o       (msg_meta_o),
      .msg_accept_o     (msg_accept_o),
      .msg_wait_o       (msg_wait_o),
      .msg_release_i    (msg_release_i),
      .fn_idle_o        (fn_idle_o)
  );

  // QUALIFIED BEAT
  // A beat that ends its TLP carries nothing after its end DW. Every DW of a
  // beat that does not end its TLP belongs to the TLP, so all are kept.
  always_comb begin
    msg_beat_o = '0;
    if (msg_valid_o) begin
      msg_beat_o.sop    = beat.sop;
      msg_beat_o.eop    = beat.eop;
      msg_beat_o.eop_dw = beat.eop_dw;
      for (int dw = 0; dw < BeatDw; dw++) begin
        if (!beat.eop || (DwIdxW'(dw) <= beat.eop_dw)) begin
          msg_beat_o.data[dw*DwW+:DwW] = beat.data[dw*DwW+:DwW];
        end
      end
    end
  end

endmodule
