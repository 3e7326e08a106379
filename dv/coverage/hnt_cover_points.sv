// Port-level cover points of the test plan, bound into hnt_top for coverage runs.
module hnt_cover_points
  import hnt_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               rx_valid,
    input beat_t                              rx_data,
    input logic             [      Lanes-1:0] rx_sop,
    input logic             [      Lanes-1:0] rx_eop,
    input logic             [      Lanes-1:0] rx_discard,
    input logic                               tx_valid,
    input beat_t                              tx_data,
    input logic             [      Lanes-1:0] tx_sop,
    input logic             [      Lanes-1:0] tx_eop,
    input logic                               tx_wait,
    input logic                               fc_link_up,
    input logic                               cfg_req,
    input hnt_cfg_t                           cfg,
    input logic                               cfg_ack,
    input logic             [NumErrTypes-1:0] err_event,
    input logic                               dma_wr_req_valid,
    input logic                               dma_wr_req_ready,
    input hnt_dma_wr_req_t                    dma_wr_req,
    input logic                               dma_wr_done_valid,
    input hnt_dma_wr_done_t                   dma_wr_done,
    input logic                               dma_rd_valid,
    input logic                               dma_rd_ready,
    input hnt_dma_rd_data_t                   dma_rd
);

  localparam int unsigned CountW = 10;
  localparam int unsigned ManyTags = 200;
  localparam int unsigned CqEntryBytes = 16;
  localparam int unsigned MsixBytes = 4;
  localparam int unsigned PageBytes = 4096;

  // HEADER FIELDS
  function automatic dw_t header_dw(beat_t data, int unsigned lane, int unsigned index);
    return data[DwW*(LaneDw*lane+index)+:DwW];
  endfunction

  function automatic logic [TlpDwW-1:0] length_dw(dw_t dw0);
    logic [TlpLenW-1:0] length;
    length = {dw0[17:16], dw0[31:24]};
    return (length == '0) ? TlpDwW'(1024) : TlpDwW'(length);
  endfunction

  function automatic logic is_mem_read(dw_t dw0);
    return (dw0[4:0] == TypeMem) && !dw0[6];
  endfunction

  function automatic logic is_mem_write(dw_t dw0);
    return (dw0[4:0] == TypeMem) && dw0[6];
  endfunction

  function automatic logic is_cpl(dw_t dw0);
    return dw0[4:0] == TypeCpl;
  endfunction

  function automatic logic is_ur_cpl(dw_t dw0, dw_t dw1);
    return is_cpl(dw0) && !dw0[6] && (dw1[23:21] == CplUr);
  endfunction

  // A completion with data ends its read when its Byte Count fits in its own payload.
  function automatic logic is_final_cpl(dw_t dw0, dw_t dw1, dw_t dw2);
    logic [11:0] byte_count;
    logic [13:0] reach;
    byte_count = {dw1[19:16], dw1[31:24]};
    reach = 14'(byte_count) + 14'(dw2[25:24]) + 14'd3;
    if (!dw0[6]) begin
      return dw1[23:21] != CplSc;
    end
    return (reach >> 2) <= 14'(length_dw(dw0));
  endfunction

  // CONFIGURATION IN FORCE
  logic  cfg_taken;
  logic  flr_taken;
  size_e mps_q;
  size_e mrrs_q;
  logic  rcb_q;
  logic  bme_q;
  logic  link_down;

  assign cfg_taken = cfg_req && cfg_ack;
  assign flr_taken = cfg_taken && cfg.flr;
  assign link_down = !fc_link_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mps_q  <= Size128;
      mrrs_q <= Size128;
      rcb_q  <= 1'b0;
      bme_q  <= 1'b0;
    end else if (cfg_taken) begin
      mps_q  <= cfg.mps;
      mrrs_q <= cfg.mrrs;
      rcb_q  <= cfg.rcb_128;
      bme_q  <= cfg.bme;
    end
  end

  // RECEIVED COMPLETIONS
  // A TLP may span beats, so the kind of the open one is kept until its end.
  logic             rx_open_final_q;
  logic             rx_open_final_d;
  logic [Lanes-1:0] rx_end_final;

  always_comb begin
    rx_open_final_d = rx_open_final_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (rx_valid && rx_sop[lane]) begin
        rx_open_final_d = is_cpl(header_dw(rx_data, lane, 0)) && is_final_cpl(
            header_dw(rx_data, lane, 0), header_dw(rx_data, lane, 1), header_dw(rx_data, lane, 2));
      end
      rx_end_final[lane] = rx_valid && rx_eop[lane] && !rx_discard[lane] && rx_open_final_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_open_final_q <= 1'b0;
    end else begin
      rx_open_final_q <= rx_open_final_d;
    end
  end

  // TRANSMITTED MAXIMUM-SIZE WRITES
  // A held beat is seen again, so the open TLP advances only on a transfer.
  logic             tx_open_max_q;
  logic             tx_open_max_d;
  logic [Lanes-1:0] tx_end_max;

  always_comb begin
    tx_open_max_d = tx_open_max_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (tx_valid && tx_sop[lane]) begin
        tx_open_max_d = is_mem_write(header_dw(tx_data, lane, 0)) &&
            (length_dw(header_dw(tx_data, lane, 0)) == TlpDwW'(size_bytes(mps_q) >> 2));
      end
      tx_end_max[lane] = tx_valid && tx_eop[lane] && tx_open_max_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_open_max_q <= 1'b0;
    end else if (tx_valid && !tx_wait) begin
      tx_open_max_q <= tx_open_max_d;
    end
  end

  // OUTSTANDING READS AND WRITES
  logic              tx_move;
  logic [ Lanes-1:0] tx_read_start;
  logic [ Lanes-1:0] tx_ur_start;
  logic [ Lanes-1:0] rx_cpl_start;
  logic              link_fell;
  logic              link_up_q;
  logic [CountW-1:0] reads_open_q;
  logic [CountW-1:0] reads_open_d;
  logic [CountW-1:0] writes_open_q;
  logic [CountW-1:0] writes_open_d;

  assign tx_move = tx_valid && !tx_wait;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    dw_t tx_dw0;
    dw_t tx_dw1;

    assign tx_dw0 = header_dw(tx_data, lane, 0);
    assign tx_dw1 = header_dw(tx_data, lane, 1);
    assign tx_read_start[lane] = tx_sop[lane] && is_mem_read(tx_dw0);
    assign tx_ur_start[lane] = tx_sop[lane] && is_ur_cpl(tx_dw0, tx_dw1);
    assign rx_cpl_start[lane] = is_cpl(header_dw(rx_data, lane, 0));
  end

  always_comb begin
    reads_open_d = reads_open_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (tx_move && tx_read_start[lane]) begin
        reads_open_d = reads_open_d + 1'b1;
      end
      if (rx_end_final[lane] && (reads_open_d != '0)) begin
        reads_open_d = reads_open_d - 1'b1;
      end
    end
    writes_open_d = writes_open_q;
    if (dma_wr_req_valid && dma_wr_req_ready) begin
      writes_open_d = writes_open_d + 1'b1;
    end
    if (dma_wr_done_valid && (writes_open_d != '0)) begin
      writes_open_d = writes_open_d - 1'b1;
    end
  end

  // OPEN WRITES BY SIZE
  // Done responses carry the request id, so the size class of each open id is
  // kept. A reused id that is still open replaces its earlier request.
  typedef enum logic [1:0] {
    WrOther,
    WrCqEntry,
    WrPage
  } wr_class_e;

  wr_class_e                 wr_class_q      [2**DmaIdW];
  logic      [2**DmaIdW-1:0] wr_open_q;
  logic      [   CountW-1:0] cq_open_q;
  logic      [   CountW-1:0] page_open_q;
  logic      [   CountW-1:0] cq_open_d;
  logic      [   CountW-1:0] page_open_d;
  logic                      wr_accept;
  wr_class_e                 wr_accept_class;

  assign wr_accept = dma_wr_req_valid && dma_wr_req_ready;

  always_comb begin
    if (dma_wr_req.len == DmaLenW'(CqEntryBytes)) begin
      wr_accept_class = WrCqEntry;
    end else if (dma_wr_req.len >= DmaLenW'(PageBytes)) begin
      wr_accept_class = WrPage;
    end else begin
      wr_accept_class = WrOther;
    end
  end

  always_comb begin
    cq_open_d   = cq_open_q;
    page_open_d = page_open_q;
    if (dma_wr_done_valid && wr_open_q[dma_wr_done.id]) begin
      cq_open_d   = cq_open_d - CountW'(wr_class_q[dma_wr_done.id] == WrCqEntry);
      page_open_d = page_open_d - CountW'(wr_class_q[dma_wr_done.id] == WrPage);
    end
    if (wr_accept && wr_open_q[dma_wr_req.id]
        && !(dma_wr_done_valid && (dma_wr_done.id == dma_wr_req.id))) begin
      cq_open_d   = cq_open_d - CountW'(wr_class_q[dma_wr_req.id] == WrCqEntry);
      page_open_d = page_open_d - CountW'(wr_class_q[dma_wr_req.id] == WrPage);
    end
    if (wr_accept) begin
      cq_open_d   = cq_open_d + CountW'(wr_accept_class == WrCqEntry);
      page_open_d = page_open_d + CountW'(wr_accept_class == WrPage);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open_q   <= '0;
      cq_open_q   <= '0;
      page_open_q <= '0;
    end else if (flr_taken || link_down) begin
      wr_open_q   <= '0;
      cq_open_q   <= '0;
      page_open_q <= '0;
    end else begin
      if (dma_wr_done_valid) begin
        wr_open_q[dma_wr_done.id] <= 1'b0;
      end
      if (wr_accept) begin
        wr_open_q[dma_wr_req.id] <= 1'b1;
      end
      cq_open_q   <= cq_open_d;
      page_open_q <= page_open_d;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_accept) begin
      wr_class_q[dma_wr_req.id] <= wr_accept_class;
    end
  end

  assign link_fell = link_up_q && !fc_link_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= fc_link_up;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else if (flr_taken || link_down) begin
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else begin
      reads_open_q  <= reads_open_d;
      writes_open_q <= writes_open_d;
    end
  end

  // RECEIVE
  rx_two_starts :
  cover property (@(posedge clk) disable iff (!rst_n) rx_valid && (&rx_sop));

  rx_two_cpl_starts :
  cover property (@(posedge clk) disable iff (!rst_n) rx_valid && (&rx_sop) && (&rx_cpl_start));

  // TRANSMIT
  tx_end_then_start :
  cover property (@(posedge clk) disable iff (!rst_n) tx_move && tx_eop[0] && tx_sop[1]);

  tx_wait_on_end :
  cover property (@(posedge clk) disable iff (!rst_n) tx_valid && tx_wait && (|tx_eop));

  tx_ur_completion :
  cover property (@(posedge clk) disable iff (!rst_n) tx_move && (|tx_ur_start));

  // ERROR RESPONSES
  err_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[ErrMalformed]);

  err_unsupported_request :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[ErrUnsupReq]);

  err_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[ErrPoisoned]);

  err_unexpected_cpl :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[ErrUnexpCpl]);

  err_cpl_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[ErrCplTimeout]);

  err_cpl_abort :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[ErrCplAbort]);

  err_rx_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[ErrRxOverflow]);

  err_fc_protocol :
  cover property (@(posedge clk) disable iff (!rst_n) err_event[ErrFcProtocol]);

  // RECONFIGURATION UNDER TRAFFIC
  cfg_mps_change_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_taken && (cfg.mps != mps_q) && (writes_open_q != '0));

  cfg_mrrs_change_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_taken && (cfg.mrrs != mrrs_q) && (reads_open_q != '0));

  cfg_rcb_change_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_taken && (cfg.rcb_128 != rcb_q) && (reads_open_q != '0));

  cfg_bme_clear_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_taken && bme_q && !cfg.bme && ((writes_open_q != '0) || (reads_open_q != '0)));

  flr_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      flr_taken && ((writes_open_q != '0) || (reads_open_q != '0)));

  link_down_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      link_fell && ((writes_open_q != '0) || (reads_open_q != '0)));

  dma_write_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) dma_wr_done_valid && dma_wr_done.aborted);

  dma_read_error_beat :
  cover property (@(posedge clk) disable iff (!rst_n) dma_rd_valid && dma_rd_ready && dma_rd.err);

  // CORNER CASES
  corner_ur_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_valid && tx_wait && (|tx_end_max) && (|tx_ur_start));

  corner_mps_512_to_128 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_taken && (mps_q == Size512) && (cfg.mps == Size128) && (page_open_q != '0));

  corner_discard_then_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_valid && rx_eop[0] && rx_discard[0] && rx_sop[1]);

  corner_flr_200_tags :
  cover property (@(posedge clk) disable iff (!rst_n)
      flr_taken && (reads_open_q >= CountW'(ManyTags)));

  corner_msix_behind_cq :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_accept && (dma_wr_req.len == DmaLenW'(MsixBytes)) && (cq_open_q != '0));

endmodule

bind hnt_top hnt_cover_points u_cover_points (
    .clk              (clk),
    .rst_n            (rst_n),
    .rx_valid         (rx_valid),
    .rx_data          (rx_data),
    .rx_sop           (rx_sop),
    .rx_eop           (rx_eop),
    .rx_discard       (rx_discard),
    .tx_valid         (tx_valid),
    .tx_data          (tx_data),
    .tx_sop           (tx_sop),
    .tx_eop           (tx_eop),
    .tx_wait          (tx_wait),
    .fc_link_up       (fc_link_up),
    .cfg_req          (cfg_req),
    .cfg              (cfg),
    .cfg_ack          (cfg_ack),
    .err_event        (err_event),
    .dma_wr_req_valid (dma_wr_req_valid),
    .dma_wr_req_ready (dma_wr_req_ready),
    .dma_wr_req       (dma_wr_req),
    .dma_wr_done_valid(dma_wr_done_valid),
    .dma_wr_done      (dma_wr_done),
    .dma_rd_valid     (dma_rd_valid),
    .dma_rd_ready     (dma_rd_ready),
    .dma_rd           (dma_rd)
);
