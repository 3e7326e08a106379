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

  localparam int unsigned PendDepth = 4;  // write requests whose data is still due
  localparam int unsigned BeatsW = DmaLenW - 5;

  // DESIGN
  // Payload bits are tied to zero. No property here reads them, and the header
  // is formed from the request alone.
  beat_t            dma_wr_data_i;
  logic             cfg_adopted;
  logic             dma_wr_req_ready;
  logic             dma_wr_data_ready;
  logic             dma_wr_done_valid;
  hnt_dma_wr_done_t dma_wr_done;
  logic             dma_rd_req_ready;
  logic             tag_req_valid;
  hnt_tag_req_t     tag_req;
  logic             p_valid;
  hnt_tx_beat_t     p_beat;
  hnt_tx_meta_t     p_meta;
  logic             np_valid;
  hnt_tx_beat_t     np_beat;
  hnt_tx_meta_t     np_meta;
  logic             fn_idle;

  assign dma_wr_data_i = '0;

  // MESSAGE PORT
  // A message is accepted when offered with none waiting, waits from the next cycle and is
  // queued in any cycle of its release.
  logic msg_accept;
  logic msg_wait_q;
  logic msg_release;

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

  hnt_tx_req u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_next_i         (cfg_next_i),
      .cfg_pend_i         (cfg_pend_i),
      .cfg_adopted_o      (cfg_adopted),
      .fn_reset_i         (fn_reset_i),
      .dma_wr_req_valid_i (dma_wr_req_valid_i),
      .dma_wr_req_ready_o (dma_wr_req_ready),
      .dma_wr_req_i       (dma_wr_req_i),
      .dma_wr_data_valid_i(dma_wr_data_valid_i),
      .dma_wr_data_ready_o(dma_wr_data_ready),
      .dma_wr_data_i      (dma_wr_data_i),
      .dma_wr_data_last_i (dma_wr_data_last_i),
      .dma_wr_done_valid_o(dma_wr_done_valid),
      .dma_wr_done_o      (dma_wr_done),
      .dma_rd_req_valid_i (dma_rd_req_valid_i),
      .dma_rd_req_ready_o (dma_rd_req_ready),
      .dma_rd_req_i       (dma_rd_req_i),
      .tag_req_valid_o    (tag_req_valid),
      .tag_req_ready_i    (tag_req_ready_i),
      .tag_req_o          (tag_req),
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
      .fn_idle_o          (fn_idle)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // CONFIGURATION
  // A new struct comes only with the rise of the pending flag.
  hnt_cfg_t cfg_q;
  logic     pend_q;

  always_ff @(posedge clk) begin
    cfg_q  <= cfg_next_i;
    pend_q <= cfg_pend_i;
  end

  always_comb begin
    if (started_q && rst_n && !(cfg_pend_i && !pend_q)) begin
      assume (cfg_next_i == cfg_q);
    end
  end

  // APPLICATION HANDSHAKES
  logic            wr_req_stall_q;
  logic            wr_data_stall_q;
  logic            rd_req_stall_q;
  hnt_dma_wr_req_t wr_req_q;
  logic            wr_last_q;
  hnt_dma_rd_req_t rd_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_stall_q  <= 1'b0;
      wr_data_stall_q <= 1'b0;
      rd_req_stall_q  <= 1'b0;
    end else begin
      wr_req_stall_q  <= dma_wr_req_valid_i && !dma_wr_req_ready && !fn_reset_i;
      wr_data_stall_q <= dma_wr_data_valid_i && !dma_wr_data_ready && !fn_reset_i;
      rd_req_stall_q  <= dma_rd_req_valid_i && !dma_rd_req_ready && !fn_reset_i;
    end
  end

  always_ff @(posedge clk) begin
    wr_req_q  <= dma_wr_req_i;
    wr_last_q <= dma_wr_data_last_i;
    rd_req_q  <= dma_rd_req_i;
  end

  // Data beats per write request: ceil(len/64), last on the final one
  logic [PendDepth-1:0][BeatsW-1:0] pend_beats_q;
  logic [$clog2(PendDepth):0]       pend_count_q;
  logic [BeatsW-1:0]                taken_q;  // beats of the head request taken
  logic                             wr_req_fire;
  logic                             wr_data_fire;
  logic [BeatsW-1:0]                new_beats;

  assign wr_req_fire  = dma_wr_req_valid_i && dma_wr_req_ready;
  assign wr_data_fire = dma_wr_data_valid_i && dma_wr_data_ready;
  assign new_beats    = BeatsW'(((DmaLenW + 1)'(dma_wr_req_i.len) + (DmaLenW + 1)'(63)) >> 6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_count_q <= '0;
      taken_q      <= '0;
    end else if (fn_reset_i) begin
      pend_count_q <= '0;
      taken_q      <= '0;
    end else begin
      logic pop;
      pop = wr_data_fire && dma_wr_data_last_i;
      if (pop) begin
        for (int i = 0; i < PendDepth - 1; i++) begin
          pend_beats_q[i] <= pend_beats_q[i+1];
        end
        taken_q <= '0;
      end else if (wr_data_fire) begin
        taken_q <= taken_q + 1'b1;
      end
      if (wr_req_fire) begin
        pend_beats_q[pend_count_q-$clog2(PendDepth)'(pop)] <= new_beats;
      end
      pend_count_q <= pend_count_q + ($clog2(PendDepth) + 1)'(wr_req_fire)
                      - ($clog2(PendDepth) + 1)'(pop);
    end
  end

  always_comb begin
    if (started_q && rst_n && !fn_reset_i) begin
      if (wr_req_stall_q) begin
        assume (dma_wr_req_valid_i && (dma_wr_req_i == wr_req_q));
      end
      if (wr_data_stall_q) begin
        assume (dma_wr_data_valid_i && (dma_wr_data_last_i == wr_last_q));
      end
      if (rd_req_stall_q) begin
        assume (dma_rd_req_valid_i && (dma_rd_req_i == rd_req_q));
      end
      if (dma_wr_req_valid_i) begin
        assume ((dma_wr_req_i.len != '0) && (dma_wr_req_i.len <= DmaLenW'(MaxLen)));
        assume (pend_count_q < ($clog2(PendDepth) + 1)'(PendDepth));
      end
      if (dma_rd_req_valid_i) begin
        assume ((dma_rd_req_i.len != '0) && (dma_rd_req_i.len <= DmaLenW'(MaxLen)));
      end
      if (dma_wr_data_valid_i) begin
        assume (pend_count_q != '0);
        assume (dma_wr_data_last_i == (taken_q == pend_beats_q[0] - 1'b1));
      end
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
