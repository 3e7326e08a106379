// Per-stream delivery order and beat commands of the log reader.
module hnt_cpl_reader
  import hnt_pkg::*;
#(
    parameter  int unsigned CountW   = 7,
    parameter  int unsigned LineAw   = 9,
    localparam int unsigned NumLines = 1 << LineAw
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     fn_reset_i,
    // ALLOCATION
    input  logic                                     alloc_i,
    input  tag_t                                     alloc_tag_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Attributes and the abort flag live in the tag table
    input  hnt_tag_req_t                             alloc_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [   CountW-1:0]             alloc_chunks_i,
    // TAG STATE
    input  logic         [  NumTags-1:0]             done_i,
    input  logic         [  NumTags-1:0]             failed_i,
    input  logic         [  NumTags-1:0]             ordered_i,
    // LINE CHAINS
    input  logic         [  NumTags-1:0][LineAw-1:0] first_i,
    input  logic         [  NumTags-1:0][CountW-1:0] linked_i,
    input  logic         [ NumLines-1:0][LineAw-1:0] next_i,
    // BEAT COMMANDS
    output logic                                     cmd_valid_o,
    input  logic                                     cmd_ready_i,
    output logic                                     cmd_read_o,
    output logic         [   LineAw-1:0]             cmd_line_o,
    output logic         [BeatBytes-1:0]             cmd_be_o,
    output logic         [  StreamW-1:0]             cmd_stream_o,
    output logic         [   DmaIdW-1:0]             cmd_id_o,
    output logic                                     cmd_first_o,
    output logic                                     cmd_last_o,
    output logic                                     cmd_err_o,
    output logic                                     cmd_free_o,
    output tag_t                                     cmd_tag_o,
    output logic         [   CountW-1:0]             cmd_chunks_o
);

  // Tags wait about three cycles from the pick to their first beat, so eight
  // queue entries keep single-beat tags at one per cycle
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCw = $clog2(QueueDepth + 1);
  localparam int unsigned BeatCntW = DmaLenW - 6;  // chunks of a 64 KB placeholder
  localparam int unsigned ListW = TagW + 1;
  localparam int unsigned OffsetW = 6;

  typedef struct packed {
    logic [OffsetW-1:0] offset;
    logic [DmaLenW-1:0] len;
    logic [DmaIdW-1:0]  id;
    logic               first;
    logic               last;
    logic [CountW-1:0]  chunks;
  } static_t;

  typedef struct packed {
    tag_t                tag;
    logic [StreamW-1:0]  stream;
    logic                failed;
    logic [OffsetW-1:0]  offset;
    logic [OffsetW-1:0]  end_offset;
    logic [BeatCntW-1:0] last_beat;
    logic [DmaIdW-1:0]   id;
    logic                first;
    logic                last;
    logic [CountW-1:0]   chunks;
  } tag_entry_t;

  // STATIC TAG FIELDS
  static_t alloc_static;
  static_t picked_static;
  logic    pick;
  tag_t    pick_tag;

  assign alloc_static.offset = alloc_req_i.addr[OffsetW-1:0];
  assign alloc_static.len    = alloc_req_i.len;
  assign alloc_static.id     = alloc_req_i.id;
  assign alloc_static.first  = alloc_req_i.first;
  assign alloc_static.last   = alloc_req_i.last;
  assign alloc_static.chunks = alloc_chunks_i;

  hnt_ram_1r1w #(
      .Depth(NumTags),
      .Width($bits(static_t))
  ) u_static (
      .clk    (clk),
      .we_i   (alloc_i),
      .waddr_i(alloc_tag_i),
      .wdata_i(alloc_static),
      .re_i   (pick),
      .raddr_i(pick_tag),
      .rdata_o(picked_static)
  );

  // STREAM LISTS
  tag_t [   NumTags-1:0]            link_q;
  tag_t [NumStreams-1:0]            head_q;
  tag_t [NumStreams-1:0]            tail_q;
  logic [NumStreams-1:0][ListW-1:0] len_q;
  tag_t [NumStreams-1:0]            head_d;
  logic [NumStreams-1:0][ListW-1:0] len_d;
  logic [NumStreams-1:0]            append;
  logic [NumStreams-1:0]            pop;
  logic [NumStreams-1:0]            ready_d;
  logic [NumStreams-1:0]            ready_q;

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      append[s] = alloc_i && alloc_req_i.stream == StreamW'(s);
      len_d[s]  = len_q[s] + ListW'(append[s]) - ListW'(pop[s]);
      if (pop[s] && len_q[s] == ListW'(1)) begin
        head_d[s] = alloc_tag_i;
      end else if (pop[s]) begin
        head_d[s] = link_q[head_q[s]];
      end else if (len_q[s] == '0) begin
        head_d[s] = alloc_tag_i;
      end else begin
        head_d[s] = head_q[s];
      end
      // A tag granted in this cycle still shows its previous owner's state
      ready_d[s] = (len_d[s] != '0) && !(append[s] && head_d[s] == alloc_tag_i) &&
                   (failed_i[head_d[s]] || ordered_i[head_d[s]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      len_q   <= '0;
      ready_q <= '0;
    end else if (fn_reset_i) begin
      len_q   <= '0;
      ready_q <= '0;
    end else begin
      head_q  <= head_d;
      len_q   <= len_d;
      ready_q <= ready_d;
      for (int s = 0; s < NumStreams; s++) begin
        if (append[s]) begin
          tail_q[s] <= alloc_tag_i;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumStreams; s++) begin
      if (append[s] && len_q[s] != '0) begin
        link_q[tail_q[s]] <= alloc_tag_i;
      end
    end
  end

  // PICK, ROUND ROBIN OVER STREAMS
  logic [StreamW-1:0] rr_q;
  logic [StreamW-1:0] pick_stream;
  logic               pick_any;
  logic               room;
  logic               f1_valid_q;
  tag_t               f1_tag_q;
  logic [StreamW-1:0] f1_stream_q;
  logic [QueueCw-1:0] tag_count;

  always_comb begin
    pick_any    = 1'b0;
    pick_stream = rr_q;
    for (int step = NumStreams - 1; step >= 0; step--) begin
      logic [StreamW-1:0] s;
      s = rr_q + StreamW'(step);
      if (ready_q[s]) begin
        pick_any    = 1'b1;
        pick_stream = s;
      end
    end
  end

  assign room = 32'(tag_count) + 32'(f1_valid_q) < QueueDepth;
  assign pick = pick_any && room && !fn_reset_i;
  assign pick_tag = head_q[pick_stream];

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      pop[s] = pick && pick_stream == StreamW'(s);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q        <= '0;
      f1_valid_q  <= 1'b0;
      f1_tag_q    <= '0;
      f1_stream_q <= '0;
    end else begin
      f1_valid_q <= pick;
      if (pick) begin
        rr_q        <= pick_stream + 1'b1;
        f1_tag_q    <= pick_tag;
        f1_stream_q <= pick_stream;
      end
    end
  end


  // TAG QUEUE
  tag_entry_t             f1_entry;
  logic       [DmaLenW:0] f1_end;
  logic                   tag_in_ready;
  logic                   tag_valid;
  logic                   tag_pop;
  tag_entry_t             cur;

  assign f1_end = (DmaLenW + 1)'(picked_static.offset) + (DmaLenW + 1)'(picked_static.len) - 1'b1;
  assign f1_entry.tag = f1_tag_q;
  assign f1_entry.stream = f1_stream_q;
  assign f1_entry.failed = failed_i[f1_tag_q];
  assign f1_entry.offset = picked_static.offset;
  assign f1_entry.end_offset = f1_end[OffsetW-1:0];
  assign f1_entry.last_beat = BeatCntW'(f1_end >> OffsetW);
  assign f1_entry.id = picked_static.id;
  assign f1_entry.first = picked_static.first;
  assign f1_entry.last = picked_static.last;
  assign f1_entry.chunks = picked_static.chunks;

  hnt_fifo #(
      .data_t(tag_entry_t),
      .Depth (QueueDepth)
  ) u_tag_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (fn_reset_i),
      .in_valid_i (f1_valid_q && !fn_reset_i),
      .in_ready_o (tag_in_ready),
      .in_data_i  (f1_entry),
      .out_valid_o(tag_valid),
      .out_ready_i(tag_pop),
      .out_data_o (cur),
      .count_o    (tag_count)
  );

  // BEAT COMMANDS
  // Beat k of a tag carries host chunk k, which is the k-th line chained to
  // the tag. A tag starts only when all its lines are chained, because a line
  // is freed when its read issues and its link must not change before the
  // next beat has followed it. A failed tag gets no further lines, so its
  // beats read and free the lines it has and deliver the rest without a read.
  logic [  BeatCntW-1:0] beat_q;
  logic [    LineAw-1:0] line_q;
  logic [NumStreams-1:0] req_failed_q;
  logic                  last_beat;
  logic [   OffsetW-1:0] lo;
  logic [   OffsetW-1:0] hi;
  logic                  has_line;
  logic [    LineAw-1:0] line;
  logic                  fire;
  logic                  req_last;

  assign last_beat   = (beat_q == cur.last_beat);
  assign lo          = (beat_q == '0) ? cur.offset : '0;
  assign hi          = last_beat ? cur.end_offset : '1;
  assign has_line    = BeatCntW'(linked_i[cur.tag]) > beat_q;
  assign line        = (beat_q == '0) ? first_i[cur.tag] : next_i[line_q];
  assign req_last    = cur.last && last_beat;

  assign cmd_valid_o = tag_valid && (cur.failed || linked_i[cur.tag] == cur.chunks) && !fn_reset_i;
  assign fire        = cmd_valid_o && cmd_ready_i;
  assign tag_pop     = fire && last_beat;

  always_comb begin
    for (int b = 0; b < BeatBytes; b++) begin
      cmd_be_o[b] = (OffsetW'(b) >= lo) && (OffsetW'(b) <= hi);
    end
  end

  assign cmd_read_o   = has_line;
  assign cmd_line_o   = line;
  assign cmd_stream_o = cur.stream;
  assign cmd_id_o     = cur.id;
  assign cmd_first_o  = cur.first && (beat_q == '0);
  assign cmd_last_o   = req_last;
  assign cmd_err_o    = cur.failed || (req_last && req_failed_q[cur.stream]);
  assign cmd_free_o   = last_beat;
  assign cmd_tag_o    = cur.tag;
  assign cmd_chunks_o = cur.chunks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= '0;
      line_q       <= '0;
      req_failed_q <= '0;
    end else if (fn_reset_i) begin
      beat_q       <= '0;
      req_failed_q <= '0;
    end else if (fire) begin
      beat_q <= last_beat ? '0 : beat_q + 1'b1;
      line_q <= line;
      if (req_last) begin
        req_failed_q[cur.stream] <= 1'b0;
      end else if (cur.failed) begin
        req_failed_q[cur.stream] <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  queue_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i) f1_valid_q |-> tag_in_ready);
  lines_within_read :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    tag_valid |-> linked_i[cur.tag] <= cur.chunks);
  done_tag_has_lines :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    tag_valid && !cur.failed |-> done_i[cur.tag]);
  tag_deliverable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick |-> done_i[pick_tag] || failed_i[pick_tag]);
  list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) len_q[0] <= ListW'(NumTags));
  cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(
      cmd_be_o
  ) && ($stable(
      cmd_line_o
  ) || !cmd_read_o));
`endif

endmodule
