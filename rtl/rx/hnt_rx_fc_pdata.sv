// Posted data ring with its append writer and the in-order beat reader.
module hnt_rx_fc_pdata
  import hnt_pkg::*;
#(
    parameter  int unsigned LineAw = 6,
    localparam int unsigned PosW   = LineAw + DwIdxW
) (
    input  logic                             clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal.
    input  logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             clear_i,
    // APPEND
    input  beat_t                            data_i,
    input  logic  [  Lanes-1:0]              seg_en_i,
    input  logic  [  Lanes-1:0][ DwIdxW-1:0] seg_first_i,
    input  logic  [  Lanes-1:0][ DwCntW-1:0] seg_cnt_i,
    input  logic  [  Lanes-1:0]              seg_sop_i,
    input  logic  [  Lanes-1:0]              seg_eop_i,
    input  logic  [  Lanes-1:0]              seg_drop_i,
    output logic  [  Lanes-1:0][   PosW-1:0] seg_pos_o,
    // ENTRIES WITH DATA, AT COMMIT
    input  logic  [  Lanes-1:0]              desc_push_i,
    input  logic  [  Lanes-1:0][   PosW-1:0] desc_pos_i,
    input  logic  [  Lanes-1:0][ TlpDwW-1:0] desc_len_i,
    input  logic  [  Lanes-1:0][DataCrW-1:0] desc_credits_i,
    // DATA OUT
    output logic                             out_valid_o,
    input  logic                             out_ready_i,
    output beat_t                            out_data_o,
    output logic                             out_last_o,
    output logic  [DataCrW-1:0]              credits_o,       // data credits freed this cycle
    output logic                             idle_o
);

  localparam int unsigned RingLines = 2 ** LineAw;
  localparam int unsigned BeatIdxW = TlpDwW - DwIdxW;
  localparam int unsigned LastCrW = 3;  // 1..4 credits in the last beat
  localparam int unsigned BeatCredits = BeatDw / 4;
  // Every queued descriptor holds at least one data credit that has not been
  // returned, while header credits return at the header pop, which may run
  // ahead of the data.
  localparam int unsigned DescDepth = RxPostedDataCredits;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCw = $clog2(OutDepth + 1);
  localparam int unsigned Stage1Dw = BeatDw + 3;

  typedef logic [BeatDw-1:0][DwW-1:0] line_t;
  typedef logic [2*BeatDw-1:0][DwW-1:0] window_t;
  typedef logic [Stage1Dw-1:0][DwW-1:0] stage1_t;

  typedef struct packed {
    logic [PosW-1:0]     pos;
    logic [LineAw-1:0]   end_line;
    logic [BeatIdxW-1:0] last_beat;
    logic [LastCrW-1:0]  last_credits;
  } desc_t;

  typedef struct packed {
    beat_t data;
    logic  last;
  } out_beat_t;

  typedef enum logic [1:0] {
    SrcRam  = 2'd0,
    SrcKept = 2'd1,
    SrcWr   = 2'd2,
    SrcAcc  = 2'd3
  } src_e;

  // APPEND WRITER AND RING
  logic               wr_en;
  logic  [LineAw-1:0] wr_line;
  beat_t              wr_data;
  logic  [LineAw-1:0] open_line;
  beat_t              open_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the line of the committed head is needed here
  logic  [    PosW:0] head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               ram_re;
  logic  [LineAw-1:0] ram_raddr;
  beat_t              ram_rdata;

  hnt_append #(
      .LineAw(LineAw)
  ) u_append (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear_i),
      .data_i     (data_i),
      .seg_en_i   (seg_en_i),
      .seg_first_i(seg_first_i),
      .seg_cnt_i  (seg_cnt_i),
      .seg_sop_i  (seg_sop_i),
      .seg_eop_i  (seg_eop_i),
      .seg_drop_i (seg_drop_i),
      .seg_pos_o  (seg_pos_o),
      .wr_en_o    (wr_en),
      .wr_line_o  (wr_line),
      .wr_data_o  (wr_data),
      .open_line_o(open_line),
      .open_data_o(open_data),
      .head_o     (head)
  );

  hnt_ram_1r1w #(
      .Depth(RingLines),
      .Width(DataW)
  ) u_ring (
      .clk    (clk),
      .we_i   (wr_en),
      .waddr_i(wr_line),
      .wdata_i(wr_data),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // DESCRIPTORS
  desc_t               desc_new    [Lanes];
  logic  [ TlpDwW-1:0] len_minus1  [Lanes];
  logic  [   PosW-1:0] end_pos     [Lanes];
  logic  [DataCrW-1:0] body_credits[Lanes];
  logic                fifo_valid;
  logic                fifo_pop;
  desc_t               fifo_desc;
  logic                desc_empty;
  logic                desc_valid;
  logic                desc_pop;
  desc_t               desc;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      len_minus1[lane]            = desc_len_i[lane] - 1'b1;
      end_pos[lane]               = desc_pos_i[lane] + PosW'(len_minus1[lane]);
      body_credits[lane]          = DataCrW'(len_minus1[lane][TlpDwW-1:DwIdxW]) << 2;
      desc_new[lane].pos          = desc_pos_i[lane];
      desc_new[lane].end_line     = end_pos[lane][PosW-1:DwIdxW];
      desc_new[lane].last_beat    = len_minus1[lane][TlpDwW-1:DwIdxW];
      desc_new[lane].last_credits = LastCrW'(desc_credits_i[lane] - body_credits[lane]);
    end
  end

  hnt_rx_fc_pair_fifo #(
      .data_t(desc_t),
      .Depth (DescDepth)
  ) u_desc (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_i     (clear_i),
      .push0_i     (desc_push_i[0]),
      .push0_data_i(desc_new[0]),
      .push1_i     (desc_push_i[1]),
      .push1_data_i(desc_new[1]),
      .out_valid_o (fifo_valid),
      .out_ready_i (fifo_pop),
      .out_data_o  (fifo_desc),
      .empty_o     (desc_empty)
  );

  // READ ISSUE
  logic [BeatIdxW-1:0] beat_q;
  logic [  LineAw-1:0] kept_line_q;
  logic                kept_valid_q;
  logic [  LineAw-1:0] head_line;
  logic [  LineAw-1:0] line_a;
  logic [  LineAw-1:0] line_b;
  logic [  DwIdxW-1:0] offset;
  logic                last;
  logic                need_b;
  src_e                src_a;
  src_e                src_b;
  logic                two_reads;
  logic [   OutCw-1:0] out_count;
  logic [     OutCw:0] out_owed;
  logic                out_pop;
  logic                room;
  logic                issue_beat;
  logic                issue_fill;
  logic                s1_beat_q;
  logic                s2_valid_q;

  // DESCRIPTOR HEAD
  // The head descriptor and the lines of its next beat sit in flops, so the
  // read issue and the ring's read enable start from registers instead of the
  // FIFO's read mux and an adder.
  logic [  LineAw-1:0] line_a_q;
  logic [  LineAw-1:0] line_b_q;
  logic                head_load;

  assign head_load = !desc_valid || desc_pop;
  assign fifo_pop  = head_load && fifo_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
      desc       <= '0;
      line_a_q   <= '0;
      line_b_q   <= '0;
    end else if (clear_i) begin
      desc_valid <= 1'b0;
    end else if (head_load) begin
      desc_valid <= fifo_valid;
      desc       <= fifo_desc;
      line_a_q   <= fifo_desc.pos[PosW-1:DwIdxW];
      line_b_q   <= fifo_desc.pos[PosW-1:DwIdxW] + 1'b1;
    end else if (issue_beat) begin
      line_a_q <= line_a_q + 1'b1;
      line_b_q <= line_b_q + 1'b1;
    end
  end

  assign head_line = head[PosW-1:DwIdxW];
  assign line_a    = line_a_q;
  assign line_b    = line_b_q;
  assign offset    = desc.pos[DwIdxW-1:0];
  assign last      = (beat_q == desc.last_beat);
  assign need_b    = (offset != '0) && (line_a != desc.end_line);

  // Line sources, the accumulator first since it is the newest copy
  always_comb begin
    if (line_a == open_line) begin
      src_a = SrcAcc;
    end else if (wr_en && line_a == wr_line) begin
      src_a = SrcWr;
    end else if (kept_valid_q && line_a == kept_line_q) begin
      src_a = SrcKept;
    end else begin
      src_a = SrcRam;
    end
    if (line_b == open_line) begin
      src_b = SrcAcc;
    end else if (wr_en && line_b == wr_line) begin
      src_b = SrcWr;
    end else begin
      src_b = SrcRam;
    end
  end

  assign two_reads = need_b && src_a == SrcRam && src_b == SrcRam;

  // Beats in flight are counted against the output FIFO, so a beat is
  // issued only when it has a place there.
  assign out_owed   = (OutCw + 1)'(out_count) + (OutCw + 1)'(s1_beat_q) + (OutCw + 1)'(s2_valid_q)
                    - (OutCw + 1)'(out_pop);
  assign room = out_owed < (OutCw + 1)'(OutDepth);
  assign issue_beat = desc_valid && room && !two_reads;
  assign issue_fill = desc_valid && two_reads;
  assign desc_pop = issue_beat && last;
  assign ram_re = issue_fill || (issue_beat && (src_a == SrcRam || (need_b && src_b == SrcRam)));
  assign ram_raddr = (src_a == SrcRam) ? line_a : line_b;
  assign credits_o = !issue_beat ? '0 : last ? DataCrW'(desc.last_credits) : DataCrW'(BeatCredits);

  // Within a TLP the kept line always holds its DWs. Across TLPs it is used
  // again only if every DW of the line had committed when it was read,
  // because a line read while it was open lacks the DWs appended later.
  logic              kept_final_q;
  logic [LineAw-1:0] next_kept_line;
  logic              next_kept_final;

  assign next_kept_line = need_b ? line_b : line_a;
  assign next_kept_final = (!need_b && src_a == SrcKept) ? kept_final_q : (next_kept_line != head_line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= '0;
      kept_line_q  <= '0;
      kept_valid_q <= 1'b0;
      kept_final_q <= 1'b0;
    end else if (clear_i) begin
      beat_q       <= '0;
      kept_valid_q <= 1'b0;
    end else if (issue_fill) begin
      kept_line_q  <= line_a;
      kept_valid_q <= 1'b1;
      kept_final_q <= (line_a != head_line);
    end else if (issue_beat) begin
      beat_q       <= last ? '0 : beat_q + 1'b1;
      kept_line_q  <= next_kept_line;
      kept_valid_q <= !last || next_kept_final;
      kept_final_q <= next_kept_final;
    end
  end

  // STAGE 1: LINES AND COARSE ROTATION
  logic                 s1_fill_q;
  src_e                 s1_src_a_q;
  src_e                 s1_src_b_q;
  logic                 s1_need_b_q;
  logic    [DwIdxW-1:0] s1_offset_q;
  logic                 s1_last_q;
  line_t                cap_a_q;
  line_t                cap_b_q;
  line_t                kept_q;
  line_t                line_a_data;
  line_t                line_b_data;
  window_t              window;
  stage1_t              stage1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_beat_q <= 1'b0;
      s1_fill_q <= 1'b0;
    end else if (clear_i) begin
      s1_beat_q <= 1'b0;
      s1_fill_q <= 1'b0;
    end else begin
      s1_beat_q <= issue_beat;
      s1_fill_q <= issue_fill;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_beat) begin
      s1_src_a_q  <= src_a;
      s1_src_b_q  <= src_b;
      s1_need_b_q <= need_b;
      s1_offset_q <= offset;
      s1_last_q   <= last;
      cap_a_q     <= line_t'((src_a == SrcAcc) ? open_data : wr_data);
      cap_b_q     <= line_t'((src_b == SrcAcc) ? open_data : wr_data);
    end
  end

  always_comb begin
    case (s1_src_a_q)
      SrcRam:  line_a_data = line_t'(ram_rdata);
      SrcKept: line_a_data = kept_q;
      default: line_a_data = cap_a_q;
    endcase
    line_b_data = (s1_src_b_q == SrcRam) ? line_t'(ram_rdata) : cap_b_q;
    window      = {line_b_data, line_a_data};
    for (int dw = 0; dw < Stage1Dw; dw++) begin
      stage1[dw] = window[dw+4*int'(s1_offset_q[DwIdxW-1:2])];
    end
  end

  always_ff @(posedge clk) begin
    if (s1_fill_q) begin
      kept_q <= line_t'(ram_rdata);
    end else if (s1_beat_q) begin
      kept_q <= s1_need_b_q ? line_b_data : line_a_data;
    end
  end

  // STAGE 2: FINE ROTATION
  stage1_t         s2_window_q;
  logic      [1:0] s2_shift_q;
  logic            s2_last_q;
  line_t           s2_line;
  out_beat_t       out_in;
  logic            out_in_ready;
  out_beat_t       out_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (clear_i) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_beat_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_beat_q) begin
      s2_window_q <= stage1;
      s2_shift_q  <= s1_offset_q[1:0];
      s2_last_q   <= s1_last_q;
    end
  end

  always_comb begin
    for (int dw = 0; dw < BeatDw; dw++) begin
      s2_line[dw] = s2_window_q[dw+int'(s2_shift_q)];
    end
  end

  assign out_in.data = beat_t'(s2_line);
  assign out_in.last = s2_last_q;

  // OUTPUT
  hnt_fifo #(
      .data_t(out_beat_t),
      .Depth (OutDepth)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (s2_valid_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_beat),
      .count_o    (out_count)
  );

  assign out_pop = out_valid_o && out_ready_i;
  assign out_data_o = out_beat.data;
  assign out_last_o = out_beat.last;
  assign idle_o     = desc_empty && !desc_valid && !s1_beat_q && !s1_fill_q && !s2_valid_q && !out_valid_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [LineAw-1:0] writer_lead;

  assign writer_lead = open_line - line_a;

  head_lines :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    desc_valid |-> line_a_q == desc.pos[PosW-1:DwIdxW] + LineAw'(beat_q) && line_b_q == line_a_q + 1'b1);
  out_space :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i) s2_valid_q |-> out_in_ready);
  one_ram_read :
  assert property (@(posedge clk) disable iff (!rst_n) issue_beat |-> !two_reads);
  ring_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    desc_valid |-> writer_lead <= LineAw'(RingLines / 2 + 1));
  read_committed :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    desc_valid |-> LineAw'(head_line - line_a) <= LineAw'(RingLines / 2 + 1));
  last_credits_range :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    desc_valid |-> desc.last_credits >= 1 && desc.last_credits <= LastCrW'(BeatCredits));
  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ) && $stable(
      out_last_o
  ));
`endif

endmodule
