// DMA write engine: MPS split, header formation and beat sequencing.
module hnt_tx_req_wr
  import hnt_pkg::*;
  import hnt_tx_req_pkg::*;
#(
    parameter type dma_wr_req_t = hnt_dma_wr_req_t
) (
    input  logic                            clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal.
    input  logic                            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            clear_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields of the write copy are read.
    input  hnt_cfg_t                        cfg_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            cfg_pend_i,
    output logic                            cfg_match_o,
    // DMA WRITE
    input  logic                            req_valid_i,
    output logic                            req_ready_o,
    input  dma_wr_req_t                     req_i,
    input  logic                            data_valid_i,
    output logic                            data_ready_o,
    input  beat_t                           data_i,
    input  logic                            data_last_i,
    output logic                            done_valid_o,
    output hnt_dma_wr_done_t                done_o,
    // POSTED QUEUE
    output logic                            p_valid_o,
    input  logic                            p_ready_i,
    output hnt_tx_beat_t                    p_beat_o,
    output hnt_tx_meta_t                    p_meta_o,
    // READ ORDERING
    output logic                            data_fire_o,
    output logic             [BeatCntW-1:0] data_count_o,
    output logic                            front_none_o,
    output logic                            front_known_o,
    output logic             [BeatCntW-1:0] front_end_o,
    // MESSAGE ORDERING
    input  logic                            msg_accept_i,
    input  logic                            msg_wait_i,
    output logic                            msg_release_o,
    output logic                            idle_o
);

  localparam int unsigned ReqDepth = 2;
  localparam int unsigned InDepth = 8;  // data beats of a whole TLP at MPS 512
  localparam int unsigned TrackDepth = 4;
  localparam int unsigned Hdr3Bytes = 12;
  localparam int unsigned Hdr4Bytes = 16;
  localparam int unsigned PageLoW = PageW / 2;
  localparam int unsigned PageHiW = PageW - PageLoW;
  localparam int unsigned SopPendW = 3;  // TLPs started and not yet at the queue, up to four

  typedef struct packed {
    size_e mps;
    logic  ro_en;
    logic  ns_en;
    rid_t  requester_id;
    logic  bme;
  } wr_cfg_t;

  // One entry per TLP started and per aborted request, in request order
  typedef struct packed {
    logic                aborted;
    logic                last;
    logic [DmaIdW-1:0]   id;
    logic [BeatCntW-1:0] end_beat;
  } track_entry_t;

  // CONFIGURATION COPY
  wr_cfg_t cfg_q;
  wr_cfg_t cfg_next;
  logic    cfg_hold;
  logic    cfg_safe;
  logic    cfg_adopt;

  assign cfg_next.mps          = cfg_next_i.mps;
  assign cfg_next.ro_en        = cfg_next_i.ro_en;
  assign cfg_next.ns_en        = cfg_next_i.ns_en;
  assign cfg_next.requester_id = cfg_next_i.requester_id;
  assign cfg_next.bme          = cfg_next_i.bme;

  assign cfg_match_o           = (cfg_q == cfg_next);
  assign cfg_hold              = !cfg_match_o && cfg_pend_i;
  assign cfg_adopt             = !cfg_match_o && cfg_safe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (cfg_adopt) begin
      cfg_q <= cfg_next;
    end
  end

  // REQUEST QUEUE
  logic        [  $clog2(ReqDepth+1)-1:0] req_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // Fill levels of the data and tracking queues are not needed, their ready says enough.
  logic        [   $clog2(InDepth+1)-1:0] in_count;
  logic        [$clog2(TrackDepth+1)-1:0] track_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   req_in_ready;
  logic                                   req_out_valid;
  logic                                   req_pop;
  dma_wr_req_t                            req_head;

  assign req_ready_o = req_in_ready && !clear_i;

  hnt_fifo #(
      .data_t(dma_wr_req_t),
      .Depth (ReqDepth)
  ) u_req_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (req_valid_i && !clear_i),
      .in_ready_o (req_in_ready),
      .in_data_i  (req_i),
      .out_valid_o(req_out_valid),
      .out_ready_i(req_pop),
      .out_data_o (req_head),
      .count_o    (req_count)
  );

  // DATA INTAKE
  // Data is taken only for requests already accepted.
  logic  [   PendW-1:0] due_q;
  logic  [BeatCntW-1:0] data_count_q;
  logic                 in_ready;
  logic                 in_valid;
  logic                 in_pop;
  beat_t                in_data;
  logic                 data_fire;
  logic                 req_fire;

  assign req_fire     = req_valid_i && req_ready_o;
  assign data_ready_o = in_ready && (due_q != '0) && !clear_i;
  assign data_fire    = data_valid_i && data_ready_o;
  assign data_fire_o  = data_fire;
  assign data_count_o = data_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q        <= '0;
      data_count_q <= '0;
    end else if (clear_i) begin
      due_q        <= '0;
      data_count_q <= '0;
    end else begin
      due_q        <= due_q + PendW'(req_fire) - PendW'(data_fire && data_last_i);
      data_count_q <= data_count_q + BeatCntW'(data_fire);
    end
  end

  hnt_fifo #(
      .data_t(beat_t),
      .Depth (InDepth)
  ) u_in_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (data_fire),
      .in_ready_o (in_ready),
      .in_data_i  (data_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_pop),
      .out_data_o (in_data),
      .count_o    (in_count)
  );

  // SPLIT STATE
  logic                s_valid_q;
  logic [   PageW-1:0] s_page_q;
  logic [   PageLoW:0] s_page_lo_inc_q;  // low half plus one, with its carry
  logic [ PageHiW-1:0] s_page_hi_inc_q;
  logic                s_cross_q;  // page step still to apply
  logic [    OffW-1:0] s_off_q;
  logic [ DmaLenW-1:0] s_rem_q;
  logic [ DmaLenW-1:0] s_pos_q;  // request bytes already split
  logic [ReqBeatW-1:0] s_beats_q;
  logic                s_first_q;
  logic [    RotW-1:0] s_start_q;
  logic [BeatCntW-1:0] s_base_q;
  logic [  DmaIdW-1:0] s_id_q;
  logic                s_ro_q;
  logic                s_ns_q;
  logic [BeatCntW-1:0] run_base_q;

  logic [  ChunkW-1:0] size;
  logic [  ChunkW-1:0] to_bound;
  logic                fits;
  logic [  ChunkW-1:0] chunk;
  logic                s_abort;
  logic                s_killed_q;
  logic                s_end;
  logic [      OffW:0] off_sum;
  logic                a_load;
  logic                a_free;
  logic                s_load;
  logic [   DmaLenW:0] head_beats;
  logic [   PageW-1:0] head_page;
  logic [   PageW-1:0] page_inc;

  assign size = mps_bytes(cfg_q.mps);
  assign to_bound = size - (ChunkW'(s_off_q) & (size - 1'b1));
  assign fits = s_rem_q <= DmaLenW'(to_bound);
  assign chunk = fits ? ChunkW'(s_rem_q) : to_bound;
  assign s_abort = !cfg_q.bme || s_killed_q;
  assign s_end = s_abort || fits;
  assign off_sum = (OffW + 1)'(s_off_q) + (OffW + 1)'(chunk);

  assign a_load = s_valid_q && a_free && !cfg_hold;
  assign s_load = (!s_valid_q || (a_load && s_end)) && req_out_valid;
  assign req_pop = s_load;
  assign head_beats = ((DmaLenW + 1)'(req_head.len) + (DmaLenW + 1)'(BeatBytes - 1)) >> 6;

  // NEXT PAGE
  // The page increment is split into two halves with a carry select, so neither half is a
  // 52-bit chain behind the request queue read.
  assign head_page = req_head.addr[AddrW-1:OffW];
  assign page_inc = {
    s_page_lo_inc_q[PageLoW] ? s_page_hi_inc_q : s_page_q[PageW-1:PageLoW],
    s_page_lo_inc_q[PageLoW-1:0]
  };

  // BUS MASTER ENABLE KILL
  // Every request accepted before or while bme was low is aborted, also when it
  // reaches the split only after bme is set again. While bme is low the count of
  // requests to kill follows the queue's fill level, and each load takes one.
  logic [$clog2(ReqDepth+1)-1:0] kill_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_left_q <= '0;
      s_killed_q  <= 1'b0;
    end else if (clear_i) begin
      kill_left_q <= '0;
      s_killed_q  <= 1'b0;
    end else begin
      if (!cfg_q.bme) begin
        kill_left_q <= req_count + ($clog2(ReqDepth + 1))'(req_fire) -
            ($clog2(ReqDepth + 1))'(s_load);
      end else if (s_load && kill_left_q != '0) begin
        kill_left_q <= kill_left_q - 1'b1;
      end
      if (s_load) begin
        s_killed_q <= !cfg_q.bme || (kill_left_q != '0);
      end else if (!cfg_q.bme && s_valid_q) begin
        s_killed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_valid_q  <= 1'b0;
      s_cross_q  <= 1'b0;
      run_base_q <= '0;
    end else if (clear_i) begin
      s_valid_q  <= 1'b0;
      s_cross_q  <= 1'b0;
      run_base_q <= '0;
    end else begin
      s_cross_q <= !s_load && a_load && off_sum[OffW];
      if (s_load) begin
        s_valid_q  <= 1'b1;
        run_base_q <= run_base_q + BeatCntW'(head_beats);
      end else if (a_load && s_end) begin
        s_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_load) begin
      s_page_q        <= head_page;
      s_page_lo_inc_q <= (PageLoW + 1)'(head_page[PageLoW-1:0]) + 1'b1;
      s_page_hi_inc_q <= head_page[PageW-1:PageLoW] + 1'b1;
      s_off_q         <= req_head.addr[OffW-1:0];
      s_rem_q         <= req_head.len;
      s_pos_q         <= '0;
      s_beats_q       <= ReqBeatW'(head_beats);
      s_first_q       <= 1'b1;
      s_start_q       <= req_head.addr[RotW-1:0];
      s_base_q        <= run_base_q;
      s_id_q          <= req_head.id;
      s_ro_q          <= req_head.ro;
      s_ns_q          <= req_head.ns;
    end else if (a_load) begin
      s_off_q   <= off_sum[OffW-1:0];
      s_rem_q   <= s_rem_q - DmaLenW'(chunk);
      s_pos_q   <= s_pos_q + DmaLenW'(chunk);
      s_first_q <= 1'b0;
    end
    // The page steps in the cycle after the split that crossed it, so the wide enable comes
    // from a flop and not from the offset sum. Stage A takes the stepped page meanwhile.
    if (!s_load && s_cross_q) begin
      s_page_q        <= page_inc;
      s_page_lo_inc_q <= (PageLoW + 1)'(page_inc[PageLoW-1:0]) + 1'b1;
      s_page_hi_inc_q <= page_inc[PageW-1:PageLoW] + 1'b1;
    end
  end

  // STAGE A: SPLIT
  logic                a_valid_q;
  logic                a_abort_q;
  logic [   PageW-1:0] a_page_q;
  logic [    OffW-1:0] a_off_q;
  logic [  ChunkW-1:0] a_chunk_q;
  logic                a_last_q;
  logic                a_first_q;
  logic [ DmaLenW-1:0] a_pos_q;
  logic [ReqBeatW-1:0] a_beats_q;
  logic [    RotW-1:0] a_start_q;
  logic [BeatCntW-1:0] a_base_q;
  logic [  DmaIdW-1:0] a_id_q;
  logic                a_ro_q;
  logic                a_ns_q;
  logic [   DmaLenW:0] a_pos_end_q;  // request bytes up to the end of this TLP
  logic                b_load;
  logic                b_free;

  assign a_free = !a_valid_q || b_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else if (clear_i) begin
      a_valid_q <= 1'b0;
    end else if (a_free) begin
      a_valid_q <= a_load;
    end
  end

  always_ff @(posedge clk) begin
    if (a_load) begin
      a_abort_q <= s_abort;
      a_page_q  <= s_cross_q ? page_inc : s_page_q;
      a_off_q   <= s_off_q;
      a_chunk_q <= chunk;
      a_last_q  <= s_end;
      a_first_q <= s_first_q;
      a_pos_q   <= s_pos_q;
      a_beats_q <= s_beats_q;
      a_start_q <= s_start_q;
      a_base_q  <= s_base_q;
      a_id_q    <= s_id_q;
      a_ro_q    <= s_ro_q && cfg_q.ro_en;
      a_ns_q    <= s_ns_q && cfg_q.ns_en;
      a_pos_end_q <= (DmaLenW + 1)'(s_pos_q) + (DmaLenW + 1)'(chunk);
    end
  end

  // STAGE B: HEADER AND BEAT PLAN
  logic                        four_dw;
  logic         [         1:0] lead;
  logic         [    ChunkW:0] span;
  logic         [  TlpDwW-1:0] len_dw;
  logic                        one_dw;
  logic         [         1:0] tail;
  logic         [    RotW-1:0] hdr_bytes;
  logic         [    TlpDwW:0] tlp_dw;
  logic         [TlpBeatW-1:0] n_beats;
  logic         [    RotW-1:0] lead_bytes;
  logic         [    RotW-1:0] rotation;
  logic         [      RotW:0] last_bytes;
  logic         [    RotW-1:0] first_need;
  logic         [    RotW-1:0] gap;
  logic         [      RotW:0] gap_need;
  logic                        advance_first;
  logic                        advance_last;
  logic                        newest_mid;
  logic                        newest_last;
  logic         [ DmaLenW-1:0] end_pos;
  logic         [BeatCntW-1:0] end_beat;
  logic         [ReqBeatW-1:0] done_beats;
  logic         [ReqBeatW-1:0] discard;
  logic         [    HdrW-1:0] hdr;
  hnt_tx_meta_t                meta;
  logic         [   AddrW-1:2] a_addr_dw;
  logic         [         3:0] fbe;
  logic         [         3:0] lbe;
  logic                        one_beat;

  assign a_addr_dw = {a_page_q, a_off_q[OffW-1:2]};
  assign four_dw = |a_page_q[PageW-1:HiAddrBit];
  assign lead = a_off_q[1:0];
  assign span = (ChunkW + 1)'(lead) + (ChunkW + 1)'(a_chunk_q);
  assign len_dw = TlpDwW'((span + (ChunkW + 1)'(3)) >> 2);
  assign one_dw = (len_dw == TlpDwW'(1));
  assign tail = 2'(span - 1'b1);
  assign hdr_bytes = four_dw ? RotW'(Hdr4Bytes) : RotW'(Hdr3Bytes);
  assign tlp_dw = (TlpDwW + 1)'(four_dw ? 4 : 3) + (TlpDwW + 1)'(len_dw);
  assign n_beats = TlpBeatW'((tlp_dw + (TlpDwW + 1)'(BeatDw - 1)) >> DwIdxW);
  assign lead_bytes = hdr_bytes + RotW'(lead);

  // One beat when header, pad and payload fit in 64 bytes, taken from bytes
  // rather than from the DW count to keep it off the Length adder.
  assign one_beat = (ChunkW + 1)'(a_chunk_q) <= (ChunkW + 1)'(BeatBytes) - (ChunkW + 1)'(lead_bytes);

  // Rotation from packed data to TLP position, the same for every beat of the TLP
  assign rotation = {a_off_q[RotW-1:2], 2'b00} - a_start_q - hdr_bytes;

  // Bytes of the last beat up to the last payload byte, 1..64
  assign last_bytes = (RotW + 1)'(RotW'(lead_bytes + RotW'(a_chunk_q) - 1'b1)) + 1'b1;

  // Window plan. A TLP beat takes a new data beat only when its last needed
  // byte lies past the newest beat held, so the first beat of a TLP may reuse
  // the beat that ended the previous one. Middle beats always take one. A beat
  // reads only the newest data beat when its first byte lies there.
  assign first_need = one_beat ? RotW'(a_chunk_q - 1'b1) : RotW'(BeatBytes - 1) - lead_bytes;
  assign gap = a_off_q[RotW-1:0] - a_start_q;
  assign gap_need = (RotW + 1)'(gap) + (RotW + 1)'(first_need);
  assign advance_first = a_first_q || (gap == '0) || gap_need[RotW];
  assign advance_last = (RotW + 1)'(RotW'(rotation - 1'b1)) + last_bytes > (RotW + 1)'(BeatBytes - 1);
  assign newest_mid = (rotation == '0);
  assign newest_last = (RotW + 1)'(rotation) + last_bytes <= (RotW + 1)'(BeatBytes);

  assign end_pos = a_pos_q + DmaLenW'(a_chunk_q) - 1'b1;
  assign done_beats = ReqBeatW'(((DmaLenW + 1)'(a_pos_q) + (DmaLenW + 1)'(BeatBytes - 1)) >> 6);
  assign discard = a_beats_q - done_beats;
  assign end_beat   = a_abort_q ? a_base_q + BeatCntW'(a_beats_q) - 1'b1
                                : a_base_q + BeatCntW'(end_pos >> 6);

  assign fbe = first_be(lead, tail, one_dw);
  assign lbe = last_be(tail, one_dw);
  assign hdr = mem_header(
      1'b1, four_dw, TlpLenW'(len_dw), cfg_q.requester_id, fbe, lbe, a_addr_dw, a_ro_q, a_ns_q
  );

  always_comb begin
    meta              = '0;
    meta.fc_type      = FcPosted;
    meta.data_credits = DataCrW'((len_dw + TlpDwW'(3)) >> 2);
    meta.ro           = a_ro_q;
    meta.is_read      = 1'b0;
    meta.tag          = '0;
    meta.tlp_dw       = tlp_dw;
  end

  logic                        b_valid_q;
  logic                        b_abort_q;
  logic         [    HdrW-1:0] b_hdr_q;
  logic                        b_four_dw_q;
  logic         [TlpBeatW-1:0] b_beats_q;
  logic         [    RotW-1:0] b_rotation_q;
  logic                        b_advance_first_q;
  logic                        b_advance_last_q;
  logic                        b_newest_mid_q;
  logic                        b_newest_last_q;
  logic         [  DwIdxW-1:0] b_eop_dw_q;
  hnt_tx_meta_t                b_meta_q;
  logic                        b_last_q;
  logic         [  DmaIdW-1:0] b_id_q;
  logic         [BeatCntW-1:0] b_end_q;
  logic         [ReqBeatW-1:0] b_discard_q;
  logic                        b_take;

  assign b_free = !b_valid_q || b_take;
  assign b_load = a_valid_q && b_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (clear_i) begin
      b_valid_q <= 1'b0;
    end else if (b_free) begin
      b_valid_q <= b_load;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_abort_q         <= a_abort_q;
      b_hdr_q           <= hdr;
      b_four_dw_q       <= four_dw;
      b_beats_q         <= n_beats;
      b_rotation_q      <= rotation;
      b_advance_first_q <= advance_first;
      b_advance_last_q  <= advance_last;
      b_newest_mid_q    <= newest_mid;
      b_newest_last_q   <= newest_last;
      b_eop_dw_q        <= DwIdxW'(tlp_dw - 1'b1);
      b_meta_q          <= meta;
      b_last_q          <= a_last_q;
      b_id_q            <= a_id_q;
      b_end_q           <= end_beat;
      b_discard_q       <= discard;
    end
  end

  // BEAT SEQUENCER
  logic                seq_busy_q;
  logic [TlpBeatW-1:0] seq_beat_q;
  logic [TlpBeatW-1:0] seq_beats_q;
  logic [    RotW-1:0] seq_rotation_q;
  logic                seq_advance_last_q;
  logic                seq_newest_mid_q;
  logic                seq_newest_last_q;
  logic [  DwIdxW-1:0] seq_eop_dw_q;
  logic [ReqBeatW-1:0] discard_left_q;
  logic                discarding;
  logic [BeatCntW-1:0] data_behind;
  logic                data_whole;
  logic                tlp_ready;
  logic                room;
  logic                track_full;
  logic                at_boundary;
  logic                start_tlp;
  logic                start_abort;
  logic                mid_last;
  logic                advance;
  logic                issue;
  logic                issue_sop;
  logic                issue_eop;
  logic                issue_newest_only;
  logic [    RotW-1:0] issue_rotation;
  logic [  DwIdxW-1:0] issue_eop_dw;
  logic                align_busy;
  logic                single;

  // A TLP starts only once its last data beat has been taken. The arbiter orders a read behind
  // every posted TLP whose first beat it holds, so a TLP handed over while it still lacked data
  // could hold a later read that its own data waits on.
  // The check is registered, so its compare stays out of the path from the sequencer to the
  // stage loads. A TLP entering stage B is checked from stage A, where it is whole once the
  // beats taken for its request cover its end: 64 * (data_count - base) >= end position.
  logic                whole_q;
  logic                msg_hold;
  logic [BeatCntW-1:0] a_data_ahead;
  logic [BeatCntW+5:0] a_data_bytes;
  logic                a_whole;

  assign data_behind = data_count_q - b_end_q - 1'b1;
  assign data_whole = !data_behind[BeatCntW-1];
  assign a_data_ahead = data_count_q - a_base_q;
  assign a_data_bytes = {a_data_ahead, 6'b000000};
  assign a_whole = !a_data_ahead[BeatCntW-1] && (a_data_bytes >= (BeatCntW + 6)'(a_pos_end_q));
  assign tlp_ready = room && whole_q && !msg_hold && (!b_advance_first_q || in_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      whole_q <= 1'b0;
    end else if (clear_i) begin
      whole_q <= 1'b0;
    end else begin
      whole_q <= b_load ? a_whole : data_whole;
    end
  end

  assign discarding  = (discard_left_q != '0);
  assign at_boundary = !seq_busy_q && !discarding && b_valid_q && !track_full;
  assign single      = (b_beats_q == TlpBeatW'(1));
  assign start_abort = at_boundary && b_abort_q;
  assign start_tlp   = at_boundary && !b_abort_q && tlp_ready;
  assign b_take      = start_abort || start_tlp;
  assign mid_last    = (seq_beat_q == seq_beats_q - 1'b1);

  always_comb begin
    if (seq_busy_q) begin
      advance           = mid_last ? seq_advance_last_q : 1'b1;
      issue             = room && (!advance || in_valid);
      issue_sop         = 1'b0;
      issue_eop         = mid_last;
      issue_newest_only = mid_last ? seq_newest_last_q : seq_newest_mid_q;
      issue_rotation    = seq_rotation_q;
      issue_eop_dw      = seq_eop_dw_q;
    end else begin
      advance           = b_advance_first_q;
      issue             = start_tlp;
      issue_sop         = 1'b1;
      issue_eop         = single;
      issue_newest_only = single ? b_newest_last_q : b_newest_mid_q;
      issue_rotation    = b_rotation_q;
      issue_eop_dw      = b_eop_dw_q;
    end
  end

  assign in_pop = (issue && advance) || (discarding && in_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy_q     <= 1'b0;
      seq_beat_q     <= '0;
      discard_left_q <= '0;
    end else if (clear_i) begin
      seq_busy_q     <= 1'b0;
      seq_beat_q     <= '0;
      discard_left_q <= '0;
    end else begin
      if (start_tlp) begin
        seq_busy_q <= !single;
        seq_beat_q <= TlpBeatW'(1);
      end else if (seq_busy_q && issue) begin
        seq_busy_q <= !mid_last;
        seq_beat_q <= seq_beat_q + 1'b1;
      end
      if (start_abort) begin
        discard_left_q <= b_discard_q;
      end else if (discarding && in_valid) begin
        discard_left_q <= discard_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_tlp) begin
      seq_beats_q        <= b_beats_q;
      seq_rotation_q     <= b_rotation_q;
      seq_advance_last_q <= b_advance_last_q;
      seq_newest_mid_q   <= b_newest_mid_q;
      seq_newest_last_q  <= b_newest_last_q;
      seq_eop_dw_q       <= b_eop_dw_q;
    end
  end

  // REALIGNMENT AND OUTPUT
  logic eop_fire;

  hnt_tx_req_align u_align (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_i      (clear_i),
      .issue_i      (issue),
      .advance_i    (advance),
      .data_i       (in_data),
      .rotation_i   (issue_rotation),
      .newest_only_i(issue_newest_only),
      .sop_i        (issue_sop),
      .eop_i        (issue_eop),
      .eop_dw_i     (issue_eop_dw),
      .hdr_i        (b_hdr_q),
      .four_dw_i    (b_four_dw_q),
      .meta_i       (b_meta_q),
      .room_o       (room),
      .busy_o       (align_busy),
      .p_valid_o    (p_valid_o),
      .p_ready_i    (p_ready_i),
      .p_beat_o     (p_beat_o),
      .p_meta_o     (p_meta_o),
      .eop_fire_o   (eop_fire)
  );

  // TLP TRACKER
  // The copy of bme changes only with the tracker empty and with nothing but aborts ahead,
  // so aborts never queue behind a TLP. An abort leaves the head in the cycle after its
  // push, before any later TLP can end, and an end of packet handed over therefore always
  // belongs to the head entry.
  logic         track_in_ready;
  logic         track_valid;
  logic         track_pop;
  track_entry_t track_in;
  track_entry_t track_head;


  assign track_in.aborted  = b_abort_q;
  assign track_in.last     = b_last_q;
  assign track_in.id       = b_id_q;
  assign track_in.end_beat = b_end_q;
  assign track_full        = !track_in_ready;
  assign track_pop         = track_valid && (track_head.aborted || eop_fire);

  hnt_fifo #(
      .data_t(track_entry_t),
      .Depth (TrackDepth)
  ) u_track_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (b_take),
      .in_ready_o (track_in_ready),
      .in_data_i  (track_in),
      .out_valid_o(track_valid),
      .out_ready_i(track_pop),
      .out_data_o (track_head),
      .count_o    (track_count)
  );



  // DONE
  // Registered, so the application port does not see the queue's ready.
  logic             done_valid_q;
  hnt_dma_wr_done_t done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= track_pop && (track_head.aborted || track_head.last) && !clear_i;
    end
  end

  always_ff @(posedge clk) begin
    if (track_pop) begin
      done_q.id      <= track_head.id;
      done_q.aborted <= track_head.aborted;
    end
  end

  assign done_valid_o = done_valid_q && !clear_i;
  assign done_o       = done_q;

  // ORDERING FRONT
  // The oldest write TLP not yet handed over, for reads waiting on write data.
  always_comb begin
    front_none_o  = 1'b0;
    front_known_o = 1'b0;
    front_end_o   = b_end_q;
    if (track_valid) begin
      front_known_o = !track_head.aborted;
      front_end_o   = track_head.end_beat;
    end else if (b_valid_q) begin
      front_known_o = 1'b1;
    end else begin
      front_none_o = !a_valid_q && !s_valid_q && !req_out_valid;
    end
  end

  // MESSAGE ORDER
  // An application message is queued after every write TLP whose last beat was taken before it
  // or in the same cycle, and before every other write TLP. Its mark is the count of beats taken
  // by then. Release comes once no started TLP still has its start beat short of the queue and
  // the next TLP to start ends at or past the mark. A TLP ending at or past the mark does not
  // start while the message waits, so the message is numbered first.
  logic                sop_fire;
  logic [SopPendW-1:0] sop_pend_q;
  logic [BeatCntW-1:0] msg_mark_q;
  logic                msg_mark_new_q;
  logic                msg_block_q;
  logic                msg_release_q;
  logic [BeatCntW-1:0] mark_dist;
  logic                front_later;
  logic [BeatCntW-1:0] a_mark_ahead;
  logic [BeatCntW+5:0] a_mark_bytes;
  logic                a_before_mark;

  assign sop_fire = p_valid_o && p_ready_i && p_beat_o.sop;
  assign mark_dist = b_end_q - msg_mark_q;
  assign front_later = b_valid_q ? !mark_dist[BeatCntW-1]
                                 : (!a_valid_q && !s_valid_q && !req_out_valid);

  // The registered block is taken from stage A for a TLP entering stage B, as for whole_q.
  // It is one cycle old, so it also holds in the cycle after a new mark.
  assign a_mark_ahead = msg_mark_q - a_base_q;
  assign a_mark_bytes = {a_mark_ahead, 6'b000000};
  assign a_before_mark = !a_mark_ahead[BeatCntW-1] && (a_mark_bytes >= (BeatCntW + 6)'(a_pos_end_q));
  assign msg_hold = msg_wait_i && (msg_block_q || msg_mark_new_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sop_pend_q     <= '0;
      msg_mark_new_q <= 1'b0;
      msg_block_q    <= 1'b0;
      msg_release_q  <= 1'b0;
    end else if (clear_i) begin
      sop_pend_q     <= '0;
      msg_mark_new_q <= 1'b0;
      msg_block_q    <= 1'b0;
      msg_release_q  <= 1'b0;
    end else begin
      sop_pend_q     <= sop_pend_q + SopPendW'(start_tlp) - SopPendW'(sop_fire);
      msg_mark_new_q <= msg_accept_i;
      msg_block_q    <= b_load ? !a_before_mark : !mark_dist[BeatCntW-1];
      msg_release_q  <= msg_wait_i && (msg_release_q || ((sop_pend_q == '0) && front_later));
    end
  end

  always_ff @(posedge clk) begin
    if (msg_accept_i) begin
      msg_mark_q <= data_count_q + BeatCntW'(data_fire);
    end
  end

  assign msg_release_o = msg_release_q && !clear_i;

  // SAFE POINT AND IDLE
  // An abort waiting in stage A or B for earlier data to be discarded has its outcome fixed
  // and reads no configuration, so the copy may change under it. Otherwise setting bme again
  // would wait for the application to supply a whole aborted request.
  assign cfg_safe = (!a_valid_q || a_abort_q) && (!b_valid_q || b_abort_q) && !seq_busy_q
                    && !track_valid && !align_busy;
  assign idle_o = !a_valid_q && !b_valid_q && !seq_busy_q && !track_valid && !align_busy
                  && !s_valid_q && !req_out_valid && !discarding;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ChunkW:0] a_in_page;
  logic [ChunkW:0] a_in_size;
  assign a_in_page = (ChunkW + 1)'(a_off_q) + (ChunkW + 1)'(a_chunk_q);
  assign a_in_size = (ChunkW + 1)'(ChunkW'(a_off_q) & (size - 1'b1)) + (ChunkW + 1)'(a_chunk_q);

  tlp_within_mps :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_valid_q && !a_abort_q |-> a_chunk_q != '0 && a_chunk_q <= size && a_in_size <= (ChunkW + 1)'(size));
  tlp_within_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_valid_q && !a_abort_q |-> a_in_page <= (ChunkW + 1)'(4096));
  be_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_valid_q && !a_abort_q |->
      (one_dw && lbe == 4'h0 && fbe != 4'h0) || (!one_dw && fbe[3] && lbe[0]));
  single_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_valid_q && !a_abort_q |-> one_beat == (n_beats == TlpBeatW'(1)));
  due_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> due_q != '1);
  data_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) data_fire |-> due_q != '0);
  in_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) in_pop |-> in_valid);
  track_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> track_in_ready);
  eop_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i) eop_fire |-> track_valid && !track_head.aborted);
  discard_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) discarding |-> !seq_busy_q);

  // Data still due for the waiting TLP fits the intake, so it never waits on itself
  logic [BeatCntW-1:0] head_dist;
  logic [BeatCntW-1:0] sop_dist;
  assign head_dist = b_end_q - (data_count_q - BeatCntW'(in_count));
  assign sop_dist  = data_count_q - track_head.end_beat - 1'b1;

  tlp_fits_intake :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    at_boundary && !b_abort_q |-> head_dist[BeatCntW-1] || head_dist < BeatCntW'(InDepth));
  sop_pend_bound :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    sop_pend_q <= SopPendW'(4) && (sop_pend_q != '0 || !sop_fire));
  held_tlp_past_mark :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    start_tlp && msg_wait_i |-> mark_dist[BeatCntW-1]);
  // No write start beat reaches the queue while a released message waits, so the order
  // holds whatever the arbiter does with starts that meet in one cycle.
  no_start_at_release :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    msg_wait_i && msg_release_q |-> !sop_fire);
  whole_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i) start_tlp |-> data_whole);
  sop_after_last_data :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    p_valid_o && p_ready_i && p_beat_o.sop |->
      track_valid && !track_head.aborted && !sop_dist[BeatCntW-1]);
`endif

endmodule
