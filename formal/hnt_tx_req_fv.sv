// Formal harness of the transmit request unit: the queue contract on its P and NP outputs.
module hnt_tx_req_fv
  import hnt_pkg::*;
#(
    parameter int unsigned MaxLen = 1024  // longest DMA request in the proof, bytes
) (
    input logic            clk,
    input logic            rst_n,
    input hnt_cfg_t        cfg_next_i,
    input logic            cfg_pend_i,
    input logic            fn_reset_i,
    input logic            dma_wr_req_valid_i,
    input hnt_dma_wr_req_t dma_wr_req_i,
    input logic            dma_wr_data_valid_i,
    input logic            dma_wr_data_last_i,
    input logic            dma_rd_req_valid_i,
    input hnt_dma_rd_req_t dma_rd_req_i,
    input logic            tag_req_ready_i,
    input tag_t            tag_gnt_i,
    input logic            p_ready_i,
    input logic            np_ready_i,
    input logic            msg_offer_i,
    input logic            msg_take_i
);

  // DESIGN
  logic         p_valid;
  hnt_tx_beat_t p_beat;
  hnt_tx_meta_t p_meta;
  logic         np_valid;
  hnt_tx_beat_t np_beat;
  hnt_tx_meta_t np_meta;
  logic         started;

  // MESSAGE PORT
  // A message is accepted when offered with none waiting, waits from the next cycle and is
  // queued in any cycle of its release.
  logic         msg_accept;
  logic         msg_wait_q;
  logic         msg_release;

  assign msg_accept = msg_offer_i && !msg_wait_q && !fn_reset_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_wait_q <= 1'b0;
    end else if (fn_reset_i) begin
      msg_wait_q <= 1'b0;
    end else if (msg_accept) begin
      msg_wait_q <= 1'b1;
    end else if (msg_release && msg_take_i) begin
      msg_wait_q <= 1'b0;
    end
  end

  hnt_tx_req_env_fv #(
      .PendDepth(4),
      .MaxLen   (MaxLen)
  ) u_env (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_next_i         (cfg_next_i),
      .cfg_pend_i         (cfg_pend_i),
      .cfg_adopted_o      (),
      .fn_reset_i         (fn_reset_i),
      .dma_wr_req_valid_i (dma_wr_req_valid_i),
      .dma_wr_req_i       (dma_wr_req_i),
      .dma_wr_data_valid_i(dma_wr_data_valid_i),
      .dma_wr_data_last_i (dma_wr_data_last_i),
      .dma_rd_req_valid_i (dma_rd_req_valid_i),
      .dma_rd_req_i       (dma_rd_req_i),
      .tag_req_ready_i    (tag_req_ready_i),
      .tag_gnt_i          (tag_gnt_i),
      .p_valid_o          (p_valid),
      .p_ready_i          (p_ready_i),
      .p_beat_o           (p_beat),
      .p_meta_o           (p_meta),
      .np_valid_o         (np_valid),
      .np_ready_i         (np_ready_i),
      .np_beat_o          (np_beat),
      .np_meta_o          (np_meta),
      .msg_accept_i       (msg_accept),
      .msg_wait_i         (msg_wait_q),
      .msg_release_o      (msg_release),
      .started_o          (started),
      .wr_req_fire_o      (),
      .wr_data_fire_o     (),
      .head_low_o         (),
      .head_len_o         (),
      .taken_o            ()
  );

  // CONFIGURATION
  // A new struct comes only with the rise of the pending flag.
  hnt_cfg_t cfg_q;
  logic     pend_q;

  always_ff @(posedge clk) begin
    cfg_q  <= cfg_next_i;
    pend_q <= cfg_pend_i;
  end

  always_comb begin
    if (started && rst_n && !(cfg_pend_i && !pend_q)) begin
      assume (cfg_next_i == cfg_q);
    end
  end

  // GUARANTEES ON THE QUEUE OUTPUTS
  hnt_tx_stream_props #(
      .Assume(1'b0),
      .Cls   (hnt_tx_arb_pkg::ClassP),
      .MaxDw (4 + 128)
  ) u_p_props (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(fn_reset_i),
      .valid_i(p_valid),
      .ready_i(p_ready_i),
      .beat_i (p_beat),
      .meta_i (p_meta)
  );

  hnt_tx_stream_props #(
      .Assume(1'b0),
      .Cls   (hnt_tx_arb_pkg::ClassNp),
      .MaxDw (4)
  ) u_np_props (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(fn_reset_i),
      .valid_i(np_valid),
      .ready_i(np_ready_i),
      .beat_i (np_beat),
      .meta_i (np_meta)
  );

  // REACHABILITY
  long_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    p_valid && p_ready_i && !p_beat.sop && p_beat.eop);
  read_sent :
  cover property (@(posedge clk) disable iff (!rst_n) np_valid && np_ready_i);

  quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !fn_reset_i || (!p_valid && !np_valid));

endmodule
