// Transmit request unit under the application's write and read handshakes, for the proofs.
module hnt_tx_req_env_fv
  import hnt_pkg::*;
#(
    parameter int unsigned PendDepth = 4,  // write requests whose data is still due
    parameter int unsigned MaxLen = 1024,  // longest DMA request in the proof, bytes
    parameter int unsigned LowW = 12  // address bits kept for each pending write
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  hnt_cfg_t                        cfg_next_i,
    input  logic                            cfg_pend_i,
    output logic                            cfg_adopted_o,
    input  logic                            fn_reset_i,
    // APPLICATION
    input  logic                            dma_wr_req_valid_i,
    input  hnt_dma_wr_req_t                 dma_wr_req_i,
    input  logic                            dma_wr_data_valid_i,
    input  logic                            dma_wr_data_last_i,
    input  logic                            dma_rd_req_valid_i,
    input  hnt_dma_rd_req_t                 dma_rd_req_i,
    input  logic                            tag_req_ready_i,
    input  tag_t                            tag_gnt_i,
    // TRANSMIT QUEUES
    output logic                            p_valid_o,
    input  logic                            p_ready_i,
    output hnt_tx_beat_t                    p_beat_o,
    output hnt_tx_meta_t                    p_meta_o,
    output logic                            np_valid_o,
    input  logic                            np_ready_i,
    output hnt_tx_beat_t                    np_beat_o,
    output hnt_tx_meta_t                    np_meta_o,
    // MESSAGE ORDERING
    input  logic                            msg_accept_i,
    input  logic                            msg_wait_i,
    output logic                            msg_release_o,
    // WRITE STATE
    output logic                            started_o,
    output logic                            wr_req_fire_o,
    output logic                            wr_data_fire_o,
    output logic            [     LowW-1:0] head_low_o,
    output logic            [  DmaLenW-1:0] head_len_o,
    output logic            [DmaLenW-5-1:0] taken_o
);

  localparam int unsigned BeatsW = DmaLenW - 5;

  // DESIGN
  // Payload bits are tied to zero. No property reads them, and the header is formed from
  // the request alone.
  beat_t            dma_wr_data;
  logic             dma_wr_req_ready;
  logic             dma_wr_data_ready;
  logic             dma_wr_done_valid;
  hnt_dma_wr_done_t dma_wr_done;
  logic             dma_rd_req_ready;
  logic             tag_req_valid;
  hnt_tag_req_t     tag_req;
  logic             fn_idle;

  assign dma_wr_data = '0;

  hnt_tx_req u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_next_i         (cfg_next_i),
      .cfg_pend_i         (cfg_pend_i),
      .cfg_adopted_o      (cfg_adopted_o),
      .fn_reset_i         (fn_reset_i),
      .dma_wr_req_valid_i (dma_wr_req_valid_i),
      .dma_wr_req_ready_o (dma_wr_req_ready),
      .dma_wr_req_i       (dma_wr_req_i),
      .dma_wr_data_valid_i(dma_wr_data_valid_i),
      .dma_wr_data_ready_o(dma_wr_data_ready),
      .dma_wr_data_i      (dma_wr_data),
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
      .p_valid_o          (p_valid_o),
      .p_ready_i          (p_ready_i),
      .p_beat_o           (p_beat_o),
      .p_meta_o           (p_meta_o),
      .np_valid_o         (np_valid_o),
      .np_ready_i         (np_ready_i),
      .np_beat_o          (np_beat_o),
      .np_meta_o          (np_meta_o),
      .msg_accept_i       (msg_accept_i),
      .msg_wait_i         (msg_wait_i),
      .msg_release_o      (msg_release_o),
      .fn_idle_o          (fn_idle)
  );

  // RESET
  // Reset is held in the first cycle alone.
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

  assign started_o = started_q;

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

  // PENDING WRITES
  // Per write: the low address bits, the length and the data beats, ceil(len/64). The last
  // flag comes on the final beat.
  logic [      PendDepth-1:0][   LowW-1:0] pend_low_q;
  logic [      PendDepth-1:0][DmaLenW-1:0] pend_len_q;
  logic [      PendDepth-1:0][ BeatsW-1:0] pend_beats_q;
  logic [$clog2(PendDepth):0]              pend_count_q;
  logic [         BeatsW-1:0]              taken_q;  // beats of the head request taken
  logic                                    wr_req_fire;
  logic                                    wr_data_fire;
  logic [         BeatsW-1:0]              new_beats;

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
          pend_low_q[i]   <= pend_low_q[i+1];
          pend_len_q[i]   <= pend_len_q[i+1];
          pend_beats_q[i] <= pend_beats_q[i+1];
        end
        taken_q <= '0;
      end else if (wr_data_fire) begin
        taken_q <= taken_q + 1'b1;
      end
      if (wr_req_fire) begin
        pend_low_q[pend_count_q-$clog2(PendDepth)'(pop)]   <= dma_wr_req_i.addr[LowW-1:0];
        pend_len_q[pend_count_q-$clog2(PendDepth)'(pop)]   <= dma_wr_req_i.len;
        pend_beats_q[pend_count_q-$clog2(PendDepth)'(pop)] <= new_beats;
      end
      pend_count_q <= pend_count_q + ($clog2(
          PendDepth
      ) + 1)'(wr_req_fire) - ($clog2(
          PendDepth
      ) + 1)'(pop);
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

  assign wr_req_fire_o  = wr_req_fire;
  assign wr_data_fire_o = wr_data_fire;
  assign head_low_o     = pend_low_q[0];
  assign head_len_o     = pend_len_q[0];
  assign taken_o        = taken_q;

endmodule
