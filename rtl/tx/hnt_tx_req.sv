// DMA write and read splitter.
module hnt_tx_req
  import hnt_pkg::*;
  import hnt_tx_req_pkg::*;
#(
    parameter type dma_wr_req_t = hnt_dma_wr_req_t,
    parameter type dma_rd_req_t = hnt_dma_rd_req_t
) (
    input  logic             clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal.
    input  logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  hnt_cfg_t         cfg_next_i,
    input  logic             cfg_pend_i,
    output logic             cfg_adopted_o,
    input  logic             fn_reset_i,
    // DMA WRITE
    input  logic             dma_wr_req_valid_i,
    output logic             dma_wr_req_ready_o,
    input  dma_wr_req_t      dma_wr_req_i,
    input  logic             dma_wr_data_valid_i,
    output logic             dma_wr_data_ready_o,
    input  beat_t            dma_wr_data_i,
    input  logic             dma_wr_data_last_i,
    output logic             dma_wr_done_valid_o,
    output hnt_dma_wr_done_t dma_wr_done_o,
    // DMA READ
    input  logic             dma_rd_req_valid_i,
    output logic             dma_rd_req_ready_o,
    input  dma_rd_req_t      dma_rd_req_i,
    // TAGS
    output logic             tag_req_valid_o,
    input  logic             tag_req_ready_i,
    output hnt_tag_req_t     tag_req_o,
    input  tag_t             tag_gnt_i,
    // TRANSMIT QUEUES
    output logic             p_valid_o,
    input  logic             p_ready_i,
    output hnt_tx_beat_t     p_beat_o,
    output hnt_tx_meta_t     p_meta_o,
    output logic             np_valid_o,
    input  logic             np_ready_i,
    output hnt_tx_beat_t     np_beat_o,
    output hnt_tx_meta_t     np_meta_o,
    // MESSAGE ORDERING
    input  logic             msg_accept_i,
    input  logic             msg_wait_i,
    output logic             msg_release_o,
    output logic             fn_idle_o
);

  // WRITE ENGINE
  logic                wr_match;
  logic                wr_idle;
  logic                data_fire;
  logic [BeatCntW-1:0] data_count;
  logic                front_none;
  logic                front_known;
  logic [BeatCntW-1:0] front_end;

  hnt_tx_req_wr #(
      .dma_wr_req_t(dma_wr_req_t)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_i      (fn_reset_i),
      .cfg_next_i   (cfg_next_i),
      .cfg_pend_i   (cfg_pend_i),
      .cfg_match_o  (wr_match),
      .req_valid_i  (dma_wr_req_valid_i),
      .req_ready_o  (dma_wr_req_ready_o),
      .req_i        (dma_wr_req_i),
      .data_valid_i (dma_wr_data_valid_i),
      .data_ready_o (dma_wr_data_ready_o),
      .data_i       (dma_wr_data_i),
      .data_last_i  (dma_wr_data_last_i),
      .done_valid_o (dma_wr_done_valid_o),
      .done_o       (dma_wr_done_o),
      .p_valid_o    (p_valid_o),
      .p_ready_i    (p_ready_i),
      .p_beat_o     (p_beat_o),
      .p_meta_o     (p_meta_o),
      .data_fire_o  (data_fire),
      .data_count_o (data_count),
      .front_none_o (front_none),
      .front_known_o(front_known),
      .front_end_o  (front_end),
      .msg_accept_i (msg_accept_i),
      .msg_wait_i   (msg_wait_i),
      .msg_release_o(msg_release_o),
      .idle_o       (wr_idle)
  );

  // READ ENGINE
  logic rd_match;
  logic rd_idle;

  hnt_tx_req_rd #(
      .dma_rd_req_t(dma_rd_req_t)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_i        (fn_reset_i),
      .cfg_next_i     (cfg_next_i),
      .cfg_pend_i     (cfg_pend_i),
      .cfg_match_o    (rd_match),
      .req_valid_i    (dma_rd_req_valid_i),
      .req_ready_o    (dma_rd_req_ready_o),
      .req_i          (dma_rd_req_i),
      .data_fire_i    (data_fire),
      .data_count_i   (data_count),
      .front_none_i   (front_none),
      .front_known_i  (front_known),
      .front_end_i    (front_end),
      .tag_req_valid_o(tag_req_valid_o),
      .tag_req_ready_i(tag_req_ready_i),
      .tag_req_o      (tag_req_o),
      .tag_gnt_i      (tag_gnt_i),
      .np_valid_o     (np_valid_o),
      .np_ready_i     (np_ready_i),
      .np_beat_o      (np_beat_o),
      .np_meta_o      (np_meta_o),
      .idle_o         (rd_idle)
  );

  assign cfg_adopted_o = wr_match && rd_match;

  // FUNCTION RESET
  // Every register is cleared in the first cycle of the reset.
  logic cleared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else begin
      cleared_q <= fn_reset_i;
    end
  end

  assign fn_idle_o = fn_reset_i && cleared_q && wr_idle && rd_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [15:0] wr_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open_q <= '0;
    end else if (fn_reset_i) begin
      wr_open_q <= '0;
    end else begin
      wr_open_q <= wr_open_q + 16'(dma_wr_req_valid_i && dma_wr_req_ready_o)
                             - 16'(dma_wr_done_valid_o);
    end
  end

  wr_req_held :
  assume property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    dma_wr_req_valid_i && !dma_wr_req_ready_o |=> dma_wr_req_valid_i && $stable(
      dma_wr_req_i
  ));
  wr_data_held :
  assume property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    dma_wr_data_valid_i && !dma_wr_data_ready_o |=>
      dma_wr_data_valid_i && $stable(
      dma_wr_data_i
  ) && $stable(
      dma_wr_data_last_i
  ));
  rd_req_held :
  assume property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    dma_rd_req_valid_i && !dma_rd_req_ready_o |=> dma_rd_req_valid_i && $stable(
      dma_rd_req_i
  ));
  done_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) dma_wr_done_valid_o |-> wr_open_q != '0);
  quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    fn_reset_i |-> !dma_wr_req_ready_o && !dma_wr_data_ready_o && !dma_rd_req_ready_o &&
                   !dma_wr_done_valid_o && !p_valid_o && !np_valid_o && !tag_req_valid_o &&
                   !msg_release_o);
`endif

endmodule
