// Formal harness of message order against write TLPs across the request and message units.
module hnt_tx_req_order_fv
  import hnt_pkg::*;
#(
    parameter int unsigned MaxLen = 128  // longest DMA write in the proof, bytes
) (
    input logic            clk,
    input logic            rst_n,
    input hnt_cfg_t        cfg_i,
    input logic            dma_wr_req_valid_i,
    input hnt_dma_wr_req_t dma_wr_req_i,
    input logic            dma_wr_data_valid_i,
    input logic            dma_wr_data_last_i,
    input logic            msg_tx_valid_i,
    input logic            p_ready_i,
    input logic            msg_ready_i
);

  localparam int unsigned PendDepth = 2;  // write requests whose data is still due
  localparam int unsigned BeatsW = DmaLenW - 5;
  localparam int unsigned CountW = 8;  // TLP counts, modular
  localparam int unsigned LowW = 12;  // address bits that decide the split at MPS

  typedef logic [CountW-1:0] count_t;

  // DESIGN
  // Message content, reads and error events are tied off. The order rule reads only
  // handshakes, start beats and the split of the write data.
  hnt_msg_t                     msg_tx;
  hnt_err_evt_t [NumErrSrc-1:0] err;
  logic                         cfg_adopted;
  logic                         p_valid;
  hnt_tx_beat_t                 p_beat;
  hnt_tx_meta_t                 p_meta;
  logic                         np_valid;
  hnt_tx_beat_t                 np_beat;
  hnt_tx_meta_t                 np_meta;
  logic                         msg_accept;
  logic                         msg_wait;
  logic                         msg_release;
  logic                         started_q;
  logic                         wr_req_fire;
  logic                         wr_data_fire;
  logic         [     LowW-1:0] head_low;
  logic         [  DmaLenW-1:0] head_len;
  logic         [   BeatsW-1:0] taken_q;  // beats of the head write taken

  assign msg_tx = '0;
  assign err    = '0;

  hnt_tx_req_env_fv #(
      .PendDepth(PendDepth),
      .MaxLen   (MaxLen),
      .LowW     (LowW)
  ) u_env (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_next_i         (cfg_i),
      .cfg_pend_i         (1'b0),
      .cfg_adopted_o      (cfg_adopted),
      .fn_reset_i         (1'b0),
      .dma_wr_req_valid_i (dma_wr_req_valid_i),
      .dma_wr_req_i       (dma_wr_req_i),
      .dma_wr_data_valid_i(dma_wr_data_valid_i),
      .dma_wr_data_last_i (dma_wr_data_last_i),
      .dma_rd_req_valid_i (1'b0),
      .dma_rd_req_i       ('0),
      .tag_req_ready_i    (1'b0),
      .tag_gnt_i          ('0),
      .p_valid_o          (p_valid),
      .p_ready_i          (p_ready_i),
      .p_beat_o           (p_beat),
      .p_meta_o           (p_meta),
      .np_valid_o         (np_valid),
      .np_ready_i         (1'b1),
      .np_beat_o          (np_beat),
      .np_meta_o          (np_meta),
      .msg_accept_i       (msg_accept),
      .msg_wait_i         (msg_wait),
      .msg_release_o      (msg_release),
      .started_o          (started_q),
      .wr_req_fire_o      (wr_req_fire),
      .wr_data_fire_o     (wr_data_fire),
      .head_low_o         (head_low),
      .head_len_o         (head_len),
      .taken_o            (taken_q)
  );

  logic                           msg_err_adopted;
  logic         [NumErrTypes-1:0] err_event;
  logic         [NumErrTypes-1:0] err_advisory;
  logic                           hdr_log_valid;
  logic         [          127:0] hdr_log;
  err_e                           hdr_log_type;
  logic                           msg_tx_ready;
  logic                           msg_rx_valid;
  hnt_msg_t                       msg_rx;
  logic                           rx_msg_ready;
  logic                           msg_valid;
  hnt_tx_beat_t                   msg_beat;
  hnt_tx_meta_t                   msg_meta;
  logic                           msg_idle;

  hnt_msg_err u_msg_err (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_next_i       (cfg_i),
      .cfg_pend_i       (1'b0),
      .cfg_adopted_o    (msg_err_adopted),
      .fn_reset_i       (1'b0),
      .err_i            (err),
      .err_event_o      (err_event),
      .err_advisory_o   (err_advisory),
      .hdr_log_valid_o  (hdr_log_valid),
      .hdr_log_o        (hdr_log),
      .hdr_log_type_o   (hdr_log_type),
      .hdr_log_release_i(1'b0),
      .msg_tx_valid_i   (msg_tx_valid_i),
      .msg_tx_ready_o   (msg_tx_ready),
      .msg_tx_i         (msg_tx),
      .msg_rx_valid_o   (msg_rx_valid),
      .msg_rx_ready_i   (1'b1),
      .msg_rx_o         (msg_rx),
      .rx_msg_valid_i   (1'b0),
      .rx_msg_ready_o   (rx_msg_ready),
      .rx_msg_i         ('0),
      .msg_valid_o      (msg_valid),
      .msg_ready_i      (msg_ready_i),
      .msg_beat_o       (msg_beat),
      .msg_meta_o       (msg_meta),
      .msg_accept_o     (msg_accept),
      .msg_wait_o       (msg_wait),
      .msg_release_i    (msg_release),
      .fn_idle_o        (msg_idle)
  );

  // RESET AND CONFIGURATION
  // The configuration is fixed with bme set, and writes come only once the request unit has
  // taken it, so no write is aborted.
  hnt_cfg_t cfg_q;
  logic     adopted_q;

  always_ff @(posedge clk) begin
    cfg_q <= cfg_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adopted_q <= 1'b0;
    end else if (cfg_adopted) begin
      adopted_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q) begin
      assume (cfg_i == cfg_q);
    end
    assume (cfg_i.bme);
  end

  // MESSAGE HANDSHAKE AND WRITE PLACEMENT
  logic msg_stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_stall_q <= 1'b0;
    end else begin
      msg_stall_q <= msg_tx_valid_i && !msg_tx_ready;
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      if (msg_stall_q) begin
        assume (msg_tx_valid_i);
      end
      if (dma_wr_req_valid_i) begin
        assume (adopted_q);
        assume (dma_wr_req_i.addr[AddrW-1:LowW] == '0);
      end
    end
  end

  // WRITE SPLIT REFERENCE
  // Writes lie in the first 4 KB page, since the split at MPS and 4 KB depends on the address
  // bits below 4 KB alone, and every 4 KB boundary is an MPS boundary.
  // A data beat holds a TLP end where a byte is followed by an MPS boundary, and at the last
  // byte of the write.
  logic   [           3:0] mps_shift;
  logic   [DmaLenW+LowW:0] beat_lo;
  logic   [DmaLenW+LowW:0] beat_hi;
  logic                    beat_has_last;
  count_t                  beat_ends;
  count_t                  ends_taken_q;  // write TLPs whose last byte was taken
  count_t                  ends_now;

  // MPS of 128 << mps bytes, at most 512
  assign mps_shift = (cfg_q.mps == Size128) ? 4'd7 : (cfg_q.mps == Size256) ? 4'd8 : 4'd9;

  // Absolute byte positions of the beat's first and last byte, from the 4 KB page start
  assign beat_has_last = dma_wr_data_last_i;
  assign beat_lo = (DmaLenW + LowW + 1)'(head_low) + ((DmaLenW + LowW + 1)'(taken_q) << 6);
  assign beat_hi = beat_has_last
      ? (DmaLenW + LowW + 1)'(head_low) + (DmaLenW + LowW + 1)'(head_len) - 1'b1
      : beat_lo + (DmaLenW + LowW + 1)'(63);
  assign beat_ends = count_t'(((beat_hi + 1'b1) >> mps_shift) - (beat_lo >> mps_shift))
      + count_t'(beat_has_last && (((beat_hi + 1'b1) & ((1 << mps_shift) - 1)) != '0));
  assign ends_now = ends_taken_q + (wr_data_fire ? beat_ends : count_t'(0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_taken_q <= '0;
    end else begin
      ends_taken_q <= ends_now;
    end
  end

  // MESSAGE AND START BEAT COUNTS
  // The arbiter numbers a posted start beat before a message that enters in the same cycle,
  // and its Msg queue keeps the room a message was taken with until that message enters.
  logic   msg_take;
  logic   msg_enter;
  logic   sop_fire;
  logic   msg_held_q;
  count_t sops_q;
  count_t sops_now;
  count_t mark_q;
  logic   waited_q;

  assign msg_take  = msg_tx_valid_i && msg_tx_ready;
  assign msg_enter = msg_valid && msg_ready_i;
  assign sop_fire  = p_valid && p_ready_i && p_beat.sop;
  assign sops_now  = sops_q + count_t'(sop_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_held_q <= 1'b0;
      sops_q     <= '0;
      mark_q     <= '0;
      waited_q   <= 1'b0;
    end else begin
      sops_q <= sops_now;
      if (msg_take) begin
        msg_held_q <= 1'b1;
        mark_q     <= ends_now;
        waited_q   <= (sops_now != ends_now);
      end else if (msg_enter) begin
        msg_held_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (started_q && rst_n && msg_held_q) begin
      assume (msg_ready_i);
    end
  end

  // PROPERTIES
  // Every message here is an application message, since no error event comes. It enters
  // after the start beat of every write TLP whose last byte was taken before it or in the
  // same cycle, and before the start beat of every other write TLP.
  msg_after_earlier_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !msg_enter || (sops_now == mark_q));
  only_app_messages :
  assert property (@(posedge clk) disable iff (!rst_n) !msg_valid || msg_held_q);

  // REACHABILITY
  msg_waited_for_write :
  cover property (@(posedge clk) disable iff (!rst_n) msg_enter && waited_q);
  msg_ahead_of_whole_write :
  cover property (@(posedge clk) disable iff (!rst_n) msg_enter && (ends_taken_q != mark_q));

endmodule
