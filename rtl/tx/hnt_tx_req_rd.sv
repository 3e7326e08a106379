// DMA read engine: MRRS split, tag requests and Memory Read TLPs.
module hnt_tx_req_rd
  import hnt_pkg::*;
  import hnt_tx_req_pkg::*;
#(
    parameter type dma_rd_req_t = hnt_dma_rd_req_t
) (
    input  logic                        clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal.
    input  logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        clear_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields of the read copy and ext_tag_en are read.
    input  hnt_cfg_t                    cfg_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        cfg_pend_i,
    output logic                        cfg_match_o,
    // DMA READ
    input  logic                        req_valid_i,
    output logic                        req_ready_o,
    input  dma_rd_req_t                 req_i,
    // WRITE ORDERING
    input  logic                        data_fire_i,
    input  logic         [BeatCntW-1:0] data_count_i,
    input  logic                        front_none_i,
    input  logic                        front_known_i,
    input  logic         [BeatCntW-1:0] front_end_i,
    // TAGS
    output logic                        tag_req_valid_o,
    input  logic                        tag_req_ready_i,
    output hnt_tag_req_t                tag_req_o,
    input  tag_t                        tag_gnt_i,
    // NON-POSTED QUEUE
    output logic                        np_valid_o,
    input  logic                        np_ready_i,
    output hnt_tx_beat_t                np_beat_o,
    output hnt_tx_meta_t                np_meta_o,
    output logic                        idle_o
);

  localparam int unsigned TagByte = 6;

  typedef struct packed {
    size_e mrrs;
    logic  ro_en;
    logic  ns_en;
    rid_t  requester_id;
    logic  bme;
  } rd_cfg_t;

  typedef struct packed {
    dma_rd_req_t         req;
    logic [BeatCntW-1:0] data_mark;  // write data beats taken before the read
  } rd_entry_t;

  // CONFIGURATION COPY
  rd_cfg_t cfg_q;
  rd_cfg_t cfg_next;
  logic    cfg_hold;
  logic    cfg_safe;
  logic    cfg_adopt;
  logic    stale_tag;

  assign cfg_next.mrrs         = cfg_next_i.mrrs;
  assign cfg_next.ro_en        = cfg_next_i.ro_en;
  assign cfg_next.ns_en        = cfg_next_i.ns_en;
  assign cfg_next.requester_id = cfg_next_i.requester_id;
  assign cfg_next.bme          = cfg_next_i.bme;

  assign cfg_match_o           = (cfg_q == cfg_next) && !stale_tag;
  assign cfg_hold              = (cfg_q != cfg_next) && cfg_pend_i;
  assign cfg_adopt             = (cfg_q != cfg_next) && cfg_safe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (cfg_adopt) begin
      cfg_q <= cfg_next;
    end
  end

  // REQUEST QUEUE
  // A write data beat taken in the same cycle counts as taken before the read.
  logic      [ReqCountW-1:0] req_count;
  rd_entry_t                 req_in;
  rd_entry_t                 req_head;
  logic                      req_in_ready;
  logic                      req_out_valid;
  logic                      req_pop;

  assign req_in.req       = req_i;
  assign req_in.data_mark = data_count_i + BeatCntW'(data_fire_i);
  assign req_ready_o      = req_in_ready && !clear_i;

  hnt_fifo #(
      .data_t(rd_entry_t),
      .Depth (ReqDepth)
  ) u_req_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (req_valid_i && !clear_i),
      .in_ready_o (req_in_ready),
      .in_data_i  (req_in),
      .out_valid_o(req_out_valid),
      .out_ready_i(req_pop),
      .out_data_o (req_head),
      .count_o    (req_count)
  );

  // SPLIT STATE
  // The state moves on only at a tag handshake, so the stages below can be
  // dropped and formed again at any time before the grant.
  logic                        r_valid_q;
  logic         [   PageW-1:0] r_page_q;
  page_inc_t                   r_page_inc_q;
  logic         [   PageW-1:0] head_page;
  logic         [   PageW-1:0] page_inc;
  logic         [    OffW-1:0] r_off_q;
  logic         [ DmaLenW-1:0] r_rem_q;
  logic                        r_first_q;
  logic                        r_ordered_q;
  logic         [BeatCntW-1:0] r_mark_q;
  logic         [ StreamW-1:0] r_stream_q;
  logic         [  DmaIdW-1:0] r_id_q;
  logic                        r_ro_q;
  logic                        r_ns_q;
  logic                        r_abort_q;  // rest of the read is a placeholder
  logic                        tag_fire;
  logic                        req_fire;
  logic                        drop;
  logic                        front_clear;
  logic         [BeatCntW-1:0] front_dist;
  logic                        rb_load;
  logic                        np_valid_q;
  logic                        ra_load;
  logic                        ra_abort;

  logic                        ra_valid_q;
  logic                        ra_abort_q;
  logic         [ DmaLenW-1:0] ra_chunk_q;
  logic                        ra_last_q;
  logic                        rb_valid_q;
  logic                        rb_abort_q;
  logic         [ DmaLenW-1:0] rb_chunk_q;
  logic                        rb_last_q;
  logic         [    HdrW-1:0] rb_hdr_q;
  logic                        rb_four_dw_q;
  hnt_tag_req_t                rb_tag_req_q;

  logic         [  ChunkW-1:0] size;
  logic         [  ChunkW-1:0] to_bound;
  logic                        fits;
  logic         [      OffW:0] off_sum;

  assign req_pop = !r_valid_q && req_out_valid;
  assign req_fire = req_valid_i && req_ready_o;
  assign tag_fire = tag_req_valid_o && tag_req_ready_i;
  // A tag request still waiting for its grant is withdrawn for a pending
  // change, so the adoption never waits for a free tag or log space. A grant
  // in the same cycle clears the stages anyway.
  assign drop = cfg_hold;

  // Distance of the oldest unsent write TLP past the read's mark, sign bit clear
  // when that TLP still lacks data taken before the read.
  assign front_dist = front_end_i - r_mark_q;
  assign front_clear = front_none_i || (front_known_i && !front_dist[BeatCntW-1]);

  assign off_sum = (OffW + 1)'(r_off_q) + (OffW + 1)'(rb_chunk_q);

  // NEXT PAGE
  assign head_page = req_head.req.addr[AddrW-1:OffW];
  assign page_inc = next_page(r_page_q[PageW-1:PageLoW], r_page_inc_q);

  // BUS MASTER ENABLE KILL
  logic [ReqCountW-1:0] kill_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_left_q <= '0;
    end else if (clear_i) begin
      kill_left_q <= '0;
    end else begin
      kill_left_q <= kill_left_next(cfg_q.bme, kill_left_q, req_count, req_fire, req_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q   <= 1'b0;
      r_ordered_q <= 1'b0;
      r_abort_q   <= 1'b0;
    end else if (clear_i) begin
      r_valid_q   <= 1'b0;
      r_ordered_q <= 1'b0;
      r_abort_q   <= 1'b0;
    end else begin
      if (req_pop) begin
        r_valid_q   <= 1'b1;
        r_ordered_q <= 1'b0;
        r_abort_q   <= kill_on_leave(cfg_q.bme, kill_left_q);
      end else if (tag_fire && rb_last_q) begin
        r_valid_q <= 1'b0;
      end
      if (r_valid_q && front_clear) begin
        r_ordered_q <= 1'b1;
      end
      if ((ra_load && ra_abort) || (r_valid_q && !cfg_q.bme)) begin
        r_abort_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_pop) begin
      r_page_q     <= head_page;
      r_page_inc_q <= page_halves_inc(head_page);
      r_off_q      <= req_head.req.addr[OffW-1:0];
      r_rem_q      <= req_head.req.len;
      r_first_q    <= 1'b1;
      r_mark_q     <= req_head.data_mark;
      r_stream_q   <= req_head.req.stream;
      r_id_q       <= req_head.req.id;
      r_ro_q       <= req_head.req.ro;
      r_ns_q       <= req_head.req.ns;
    end else if (tag_fire) begin
      r_off_q   <= off_sum[OffW-1:0];
      r_rem_q   <= r_rem_q - rb_chunk_q;
      r_first_q <= 1'b0;
      if (off_sum[OffW]) begin
        r_page_q     <= page_inc;
        r_page_inc_q <= page_halves_inc(page_inc);
      end
    end
  end

  // STAGE A: SPLIT
  // A placeholder withdrawn for a later change is formed again as a
  // placeholder, even when that change sets bme again.
  assign size     = mrrs_bytes(cfg_q.mrrs);
  assign to_bound = size - (ChunkW'(r_off_q) & (size - 1'b1));
  assign fits     = r_rem_q <= DmaLenW'(to_bound);
  assign ra_load  = r_valid_q && !ra_valid_q && !rb_valid_q && !cfg_hold;
  assign ra_abort = !cfg_q.bme || r_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_valid_q <= 1'b0;
    end else if (clear_i || drop || tag_fire) begin
      ra_valid_q <= 1'b0;
    end else if (ra_load) begin
      ra_valid_q <= 1'b1;
    end else if (rb_load) begin
      ra_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ra_load) begin
      ra_abort_q <= ra_abort;
      ra_chunk_q <= (ra_abort || fits) ? r_rem_q : DmaLenW'(to_bound);
      ra_last_q  <= ra_abort || fits;
    end
  end

  // STAGE B: HEADER AND TAG REQUEST
  addr_t                     r_addr;
  logic                      four_dw;
  logic         [       1:0] lead;
  logic         [ DmaLenW:0] span;
  logic         [TlpDwW-1:0] len_dw;
  logic                      one_dw;
  logic         [       3:0] fbe;
  logic         [       3:0] lbe;
  logic         [       1:0] tail;
  logic                      ro;
  logic                      ns;
  hnt_tag_req_t              tag_req;

  assign r_addr  = {r_page_q, r_off_q};
  assign four_dw = |r_page_q[PageW-1:HiAddrBit];
  assign lead    = r_off_q[1:0];
  assign span    = (DmaLenW + 1)'(lead) + (DmaLenW + 1)'(ra_chunk_q);
  assign len_dw  = TlpDwW'((span + (DmaLenW + 1)'(3)) >> 2);
  assign one_dw  = (len_dw == TlpDwW'(1));
  assign tail    = 2'(span - 1'b1);
  assign fbe     = first_be(lead, tail, one_dw);
  assign lbe     = last_be(tail, one_dw);
  assign ro      = r_ro_q && cfg_q.ro_en;
  assign ns      = r_ns_q && cfg_q.ns_en;
  assign rb_load = ra_valid_q && !rb_valid_q && !drop;

  always_comb begin
    tag_req              = '0;
    tag_req.addr         = r_addr;
    tag_req.len          = ra_chunk_q;
    tag_req.stream       = r_stream_q;
    tag_req.id           = r_id_q;
    tag_req.first        = r_first_q;
    tag_req.last         = ra_last_q;
    tag_req.aborted      = ra_abort_q;
    tag_req.attr         = {1'b0, ro, ns};
    tag_req.requester_id = cfg_q.requester_id;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_valid_q <= 1'b0;
    end else if (clear_i || drop || tag_fire) begin
      rb_valid_q <= 1'b0;
    end else if (rb_load) begin
      rb_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rb_load) begin
      rb_abort_q <= ra_abort_q;
      rb_chunk_q <= ra_chunk_q;
      rb_last_q <= ra_last_q;
      rb_four_dw_q <= four_dw;
      rb_tag_req_q <= tag_req;
      rb_hdr_q <= mem_header(
          1'b0, four_dw, TlpLenW'(len_dw), cfg_q.requester_id, fbe, lbe, r_addr[AddrW-1:2], ro, ns
      );
    end
  end

  // A tag is asked for only while the queue register is free, so the granted
  // TLP always has a place.
  assign tag_req_valid_o = rb_valid_q && r_ordered_q && !np_valid_q && !clear_i;
  assign tag_req_o       = rb_tag_req_q;

  // NON-POSTED OUTPUT
  hnt_tx_beat_t            np_beat_q;
  hnt_tx_meta_t            np_meta_q;
  logic         [HdrW-1:0] tag_hdr;

  // A read granted an extended tag before the tag unit took a cleared ext_tag_en must reach
  // the queue before the drain mark, so the copy is not reported equal until it has.
  assign stale_tag = !cfg_next_i.ext_tag_en
                     && ((np_valid_q && (np_meta_q.tag >= tag_t'(NumBasicTags)))
                         || (tag_fire && !rb_abort_q && (tag_gnt_i >= tag_t'(NumBasicTags))));

  always_comb begin
    tag_hdr                  = rb_hdr_q;
    tag_hdr[8*TagByte+:TagW] = tag_gnt_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_valid_q <= 1'b0;
    end else if (clear_i) begin
      np_valid_q <= 1'b0;
    end else if (tag_fire && !rb_abort_q) begin
      np_valid_q <= 1'b1;
    end else if (np_ready_i) begin
      np_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_fire) begin
      np_beat_q.data         <= DataW'(tag_hdr);
      np_beat_q.sop          <= 1'b1;
      np_beat_q.eop          <= 1'b1;
      np_beat_q.eop_dw       <= rb_four_dw_q ? DwIdxW'(3) : DwIdxW'(2);
      np_meta_q              <= '0;
      np_meta_q.fc_type      <= FcNonPosted;
      np_meta_q.data_credits <= '0;
      np_meta_q.ro           <= rb_tag_req_q.attr[1];
      np_meta_q.is_read      <= 1'b1;
      np_meta_q.tag          <= tag_gnt_i;
      np_meta_q.tlp_dw       <= rb_four_dw_q ? (TlpDwW + 1)'(4) : (TlpDwW + 1)'(3);
    end
  end

  assign np_valid_o = np_valid_q && !clear_i;
  assign np_beat_o = np_beat_q;
  assign np_meta_o = np_meta_q;

  // SAFE POINT AND IDLE
  assign cfg_safe = !ra_valid_q && !rb_valid_q && !np_valid_q;
  assign idle_o = cfg_safe && !r_valid_q && !req_out_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [DmaLenW:0] rb_in_size;
  logic [DmaLenW:0] rb_in_page;
  assign rb_in_size = (DmaLenW + 1)'(ChunkW'(rb_tag_req_q.addr[OffW-1:0]) & ChunkW'(size - 1'b1)) +
                      (DmaLenW + 1)'(rb_chunk_q);
  assign rb_in_page = (DmaLenW + 1)'(rb_tag_req_q.addr[OffW-1:0]) + (DmaLenW + 1)'(rb_chunk_q);

  tlp_within_mrrs :
  assert property (@(posedge clk) disable iff (!rst_n)
    rb_valid_q && !rb_abort_q |-> rb_chunk_q != '0 && rb_in_size <= (DmaLenW + 1)'(size));
  tlp_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    rb_valid_q && !rb_abort_q |-> rb_in_page <= (DmaLenW + 1)'(4096));
  be_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    ra_valid_q && !ra_abort_q |->
      (one_dw && lbe == 4'h0 && fbe != 4'h0) || (!one_dw && fbe[3] && lbe[0]));
  // Only a pending change may withdraw a waiting tag request
  tag_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    tag_req_valid_o && !tag_req_ready_i && !cfg_hold |=> tag_req_valid_o);
  tag_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    tag_req_valid_o && !tag_req_ready_i |=> !tag_req_valid_o || $stable(
      tag_req_o
  ));
  np_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    np_valid_o && !np_ready_i |=> np_valid_o && $stable(
      np_beat_o
  ) && $stable(
      np_meta_o
  ));
  read_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) tag_fire |-> r_ordered_q);
  no_placeholder_tlp :
  assert property (@(posedge clk) disable iff (!rst_n) tag_fire && rb_abort_q |-> rb_last_q);
`endif

endmodule
