// Completion log banks, line reads and the read data output queue.
module hnt_cpl_log
  import hnt_pkg::*;
#(
    parameter  int unsigned CountW = 7,
    localparam int unsigned Banks  = 8,
    localparam int unsigned BankW  = $clog2(Banks),
    localparam int unsigned BankAw = 6,
    localparam int unsigned LineAw = BankAw + BankW
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         fn_reset_i,
    // LINE WRITES
    input  logic             [    Banks-1:0]             bank_we_i,
    input  logic             [    Banks-1:0][BankAw-1:0] bank_addr_i,
    input  beat_t            [    Banks-1:0]             bank_wdata_i,
    // BEAT COMMANDS
    input  logic                                         cmd_valid_i,
    output logic                                         cmd_ready_o,
    input  logic                                         cmd_read_i,
    input  logic             [   LineAw-1:0]             cmd_line_i,
    input  logic             [BeatBytes-1:0]             cmd_be_i,
    input  logic             [  StreamW-1:0]             cmd_stream_i,
    input  logic             [   DmaIdW-1:0]             cmd_id_i,
    input  logic                                         cmd_first_i,
    input  logic                                         cmd_last_i,
    input  logic                                         cmd_err_i,
    input  logic                                         cmd_free_i,
    input  tag_t                                         cmd_tag_i,
    input  logic             [   CountW-1:0]             cmd_chunks_i,
    // LINE READS
    output logic             [    Banks-1:0]             rd_busy_next_o,
    output logic                                         rd_free_o,
    output logic             [   LineAw-1:0]             rd_free_line_o,
    // READ DATA
    output logic                                         dma_rd_valid_o,
    input  logic                                         dma_rd_ready_i,
    output hnt_dma_rd_data_t                             dma_rd_o,
    // DELIVERY
    output logic                                         free_o,
    output tag_t                                         free_tag_o,
    output logic             [   CountW-1:0]             free_chunks_o
);

  localparam int unsigned OutDepth = 4;

  typedef struct packed {
    logic [BeatBytes-1:0] be;
    logic [StreamW-1:0]   stream;
    logic [DmaIdW-1:0]    id;
    logic                 first;
    logic                 last;
    logic                 err;
    logic                 free;
    tag_t                 tag;
    logic [CountW-1:0]    chunks;
  } meta_t;

  typedef struct packed {
    hnt_dma_rd_data_t  beat;
    logic              free;
    tag_t              tag;
    logic [CountW-1:0] chunks;
  } out_entry_t;

  // COMMAND AND ISSUE STAGES
  // A command waits a cycle in e0, so the bank that the issue stage reads in
  // the next cycle is known from registers and the write side can avoid it.
  // When the read may not issue then (the output queue may be full), the
  // bank stays open to writes and a read that meets a write waits a cycle.
  logic               e0_valid_q;
  logic               e0_read_q;
  logic  [LineAw-1:0] e0_line_q;
  meta_t              e0_meta_q;
  logic               e1_valid_q;
  logic               e1_read_q;
  logic  [LineAw-1:0] e1_line_q;
  meta_t              e1_meta_q;
  logic               e1_load;
  logic               issue;
  logic               credit;
  logic               e2_valid_q;
  logic  [       2:0] out_count;
  logic  [ Banks-1:0] rd_busy;

  assign credit = (32'(out_count) + 32'(e2_valid_q)) < OutDepth;
  assign issue       = e1_valid_q && credit && !(e1_read_q && bank_we_i[e1_line_q[BankW-1:0]]) &&
                       !fn_reset_i;
  assign e1_load = e0_valid_q && (!e1_valid_q || issue);
  assign cmd_ready_o = !e0_valid_q || e1_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e0_valid_q <= 1'b0;
      e1_valid_q <= 1'b0;
    end else if (fn_reset_i) begin
      e0_valid_q <= 1'b0;
      e1_valid_q <= 1'b0;
    end else begin
      if (cmd_ready_o) begin
        e0_valid_q <= cmd_valid_i;
      end
      if (e1_load) begin
        e1_valid_q <= 1'b1;
      end else if (issue) begin
        e1_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_ready_o && cmd_valid_i) begin
      e0_read_q        <= cmd_read_i;
      e0_line_q        <= cmd_line_i;
      e0_meta_q.be     <= cmd_be_i;
      e0_meta_q.stream <= cmd_stream_i;
      e0_meta_q.id     <= cmd_id_i;
      e0_meta_q.first  <= cmd_first_i;
      e0_meta_q.last   <= cmd_last_i;
      e0_meta_q.err    <= cmd_err_i;
      e0_meta_q.free   <= cmd_free_i;
      e0_meta_q.tag    <= cmd_tag_i;
      e0_meta_q.chunks <= cmd_chunks_i;
    end
    if (e1_load) begin
      e1_read_q <= e0_read_q;
      e1_line_q <= e0_line_q;
      e1_meta_q <= e0_meta_q;
    end
  end

  // Banks that e1 may read in the next cycle, taken from registers alone:
  // the line e1 holds and the line e0 holds, while the output queue has room
  // for both. A read outside them that meets a write waits a cycle.
  always_comb begin
    logic sure;
    sure = (32'(out_count) + 32'(e2_valid_q) + 32'(1)) < OutDepth;
    for (int b = 0; b < Banks; b++) begin
      rd_busy_next_o[b] = sure &&
          ((e1_valid_q && e1_read_q && e1_line_q[BankW-1:0] == BankW'(b)) ||
           (e0_valid_q && e0_read_q && e0_line_q[BankW-1:0] == BankW'(b)));
    end
  end

  // A line is free for new data once its read is issued, because the beat
  // then lives in the output pipeline
  assign rd_free_o      = issue && e1_read_q;
  assign rd_free_line_o = e1_line_q;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      rd_busy[b] = rd_free_o && e1_line_q[BankW-1:0] == BankW'(b);
    end
  end

  // LOG BANKS
  // The write side never picks a bank that is read in the same cycle
  beat_t [Banks-1:0] bank_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    hnt_ram_1p #(
        .Depth(1 << BankAw),
        .Width(DataW)
    ) u_bank (
        .clk    (clk),
        .en_i   (bank_we_i[b] || rd_busy[b]),
        .we_i   (bank_we_i[b]),
        .addr_i (bank_we_i[b] ? bank_addr_i[b] : e1_line_q[LineAw-1:BankW]),
        .wdata_i(bank_wdata_i[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // READ STAGE
  logic              e2_read_q;
  logic  [BankW-1:0] e2_bank_q;
  meta_t             e2_meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      e2_read_q <= e1_read_q;
      e2_bank_q <= e1_line_q[BankW-1:0];
      e2_meta_q <= e1_meta_q;
    end
  end

  // OUTPUT QUEUE
  out_entry_t out_entry;
  out_entry_t out_head;
  logic       out_in_ready;
  logic       out_valid;

  always_comb begin
    out_entry.beat.data   = e2_read_q ? bank_rdata[e2_bank_q] : '0;
    out_entry.beat.be     = e2_meta_q.be;
    out_entry.beat.stream = e2_meta_q.stream;
    out_entry.beat.id     = e2_meta_q.id;
    out_entry.beat.first  = e2_meta_q.first;
    out_entry.beat.last   = e2_meta_q.last;
    out_entry.beat.err    = e2_meta_q.err;
    out_entry.free        = e2_meta_q.free;
    out_entry.tag         = e2_meta_q.tag;
    out_entry.chunks      = e2_meta_q.chunks;
  end

  hnt_fifo #(
      .data_t(out_entry_t),
      .Depth (OutDepth)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (fn_reset_i),
      .in_valid_i (e2_valid_q && !fn_reset_i),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_entry),
      .out_valid_o(out_valid),
      .out_ready_i(dma_rd_ready_i && !fn_reset_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign dma_rd_valid_o = out_valid && !fn_reset_i;
  assign dma_rd_o       = out_head.beat;

  // DELIVERY
  // A tag and its reservation are freed when its last beat is accepted
  assign free_o         = dma_rd_valid_o && dma_rd_ready_i && out_head.free;
  assign free_tag_o     = out_head.tag;
  assign free_chunks_o  = out_head.chunks;

  // ASSERTIONS
`ifndef SYNTHESIS
  out_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i) e2_valid_q |-> out_in_ready);
  no_read_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_busy & bank_we_i) == '0);
  rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    dma_rd_valid_o && !dma_rd_ready_i |=> dma_rd_valid_o && $stable(
      dma_rd_o
  ));
`endif

endmodule
