// Completion former with every output that has a valid forced to zero while that valid is low.
module hnt_completer_form_qualified
  import hnt_pkg::*;
  import hnt_completer_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          link_reset_i,
    input  size_e                         mps_i,
    input  logic                          rcb_128_i,
    input  rid_t                          completer_id_i,
    output logic                          cfg_load_o,
    input  logic                          head_valid_i,
    input  ctx_t                          head_ctx_i,
    input  logic                          next_valid_i,
    input  ctx_t                          next_ctx_i,
    input  logic                          head_responded_i,
    output logic                          head_pop_o,
    input  logic         [WindowCntW-1:0] window_count_i,
    input  window_beat_t                  slot0_i,
    input  window_beat_t                  slot1_i,
    output logic         [WindowCntW-1:0] window_pop_o,
    output logic                          cpl_valid_o,
    input  logic                          cpl_ready_i,
    output hnt_tx_beat_t                  cpl_beat_o,
    output hnt_tx_meta_t                  cpl_meta_o,
    output logic                          cpl_abort_o,
    output hnt_err_evt_t                  err_o,
    output logic                          idle_o
);

  hnt_tx_beat_t beat;
  hnt_tx_meta_t meta;
  hnt_err_evt_t err;

  hnt_completer_form form (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_reset_i    (link_reset_i),
      .mps_i           (mps_i),
      .rcb_128_i       (rcb_128_i),
      .completer_id_i  (completer_id_i),
      .cfg_load_o      (cfg_load_o),
      .head_valid_i    (head_valid_i),
      .head_ctx_i      (head_ctx_i),
      .next_valid_i    (next_valid_i),
      .next_ctx_i      (next_ctx_i),
      .head_responded_i(head_responded_i),
      .head_pop_o      (head_pop_o),
      .window_count_i  (window_count_i),
      .slot0_i         (slot0_i),
      .slot1_i         (slot1_i),
      .window_pop_o    (window_pop_o),
      .cpl_valid_o     (cpl_valid_o),
      .cpl_ready_i     (cpl_ready_i),
      .cpl_beat_o      (beat),
      .cpl_meta_o      (meta),
      .cpl_abort_o     (cpl_abort_o),
      .err_o           (err),
      .idle_o          (idle_o)
  );

  // QUALIFIED OUTPUTS
  assign cpl_beat_o = cpl_valid_o ? beat : '0;
  assign cpl_meta_o = cpl_valid_o ? meta : '0;
  assign err_o      = err.valid ? err : '0;

endmodule
