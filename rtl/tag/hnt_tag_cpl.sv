// Read tags, completion log and per-stream reassembly.
module hnt_tag_cpl
  import hnt_pkg::*;
#(
    parameter int unsigned TimeoutShift = 0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only three fields are used, and all of them are adopted at once, so the
    // pending flag is read by the assertions alone
    input  hnt_cfg_t                       cfg_next_i,
    input  logic                           cfg_pend_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           cfg_adopted_o,
    input  logic                           fn_reset_i,
    // ALLOCATION
    input  logic                           tag_req_valid_i,
    output logic                           tag_req_ready_o,
    input  hnt_tag_req_t                   tag_req_i,
    output tag_t                           tag_gnt_o,
    input  logic             [  Lanes-1:0] rd_sent_valid_i,   // slot 0 is the older read
    input  tag_t             [  Lanes-1:0] rd_sent_tag_i,
    // COMPLETIONS
    input  logic                           seg_beat_valid_i,
    input  beat_t                          seg_data_i,
    input  hnt_rx_seg_t      [  Lanes-1:0] seg_i,
    input  logic             [PStampW-1:0] p_rcv_count_i,
    input  logic             [PStampW-1:0] p_done_count_i,
    // READ DATA
    output logic                           dma_rd_valid_o,
    input  logic                           dma_rd_ready_i,
    output hnt_dma_rd_data_t               dma_rd_o,
    // STATUS
    output logic                           tags_pending_o,
    output logic                           tags_busy_o,       // live or in quarantine
    output hnt_err_evt_t     [  Lanes-1:0] err_o,
    output hnt_err_evt_t                   timeout_err_o,
    output logic                           fn_idle_o
);

  localparam int unsigned LineAw = 9;  // 512 lines of 64 bytes
  localparam int unsigned NumLines = 1 << LineAw;
  localparam int unsigned Banks = 8;
  localparam int unsigned BankAw = LineAw - $clog2(Banks);
  localparam int unsigned RemW = 13;  // bytes left of a read TLP, up to 4,096
  localparam int unsigned NaW = 7;  // Lower Address bits tracked
  localparam int unsigned CountW = 7;  // completions or lines of one tag, up to 65
  localparam int unsigned CntW = TlpDwW;  // DWs of one completion

  // CONFIGURATION
  typedef struct packed {
    logic       ext_tag_en;
    logic [3:0] cpl_timeout_range;
    logic       cpl_timeout_dis;
  } own_cfg_t;

  own_cfg_t cfg_q;
  own_cfg_t cfg_next;

  assign cfg_next.ext_tag_en        = cfg_next_i.ext_tag_en;
  assign cfg_next.cpl_timeout_range = cfg_next_i.cpl_timeout_range;
  assign cfg_next.cpl_timeout_dis   = cfg_next_i.cpl_timeout_dis;

  // Every field is safe to take at once, outstanding tags keep their own state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_next;
    end
  end

  assign cfg_adopted_o = (cfg_q == cfg_next);

  // TAG TABLE
  tag_t                                   next_tag;
  logic                                   next_valid;
  logic                                   space_ok;
  logic                                   next_held;
  logic                                   grant;
  logic                                   alloc_q;
  tag_t                                   alloc_tag_q;
  hnt_tag_req_t                           alloc_req_q;
  logic         [ CountW-1:0]             alloc_chunks;
  logic         [  Lanes-1:0]             upd_valid;
  tag_t         [  Lanes-1:0]             upd_tag;
  logic         [  Lanes-1:0]             upd_commit;
  logic         [  Lanes-1:0]             upd_fail;
  logic         [  Lanes-1:0]             upd_quar;
  logic         [  Lanes-1:0][  RemW-1:0] upd_rem;
  logic         [  Lanes-1:0][   NaW-1:0] upd_na;
  logic         [  Lanes-1:0][CountW-1:0] upd_count;
  logic         [  Lanes-1:0]             upd_ro;
  logic         [PStampW-1:0]             stamp;
  logic                                   free;
  tag_t                                   free_tag;
  logic         [ CountW-1:0]             free_chunks;
  logic         [NumTags-1:0]             live;
  logic         [NumTags-1:0]             sent;
  logic         [NumTags-1:0]             done;
  logic         [NumTags-1:0]             failed;
  logic         [NumTags-1:0]             quar;
  logic         [NumTags-1:0]             ordered;
  logic         [NumTags-1:0][  RemW-1:0] rem;
  logic         [NumTags-1:0][   NaW-1:0] na;
  logic         [NumTags-1:0][CountW-1:0] count;
  logic         [NumTags-1:0][       1:0] attr;
  rid_t         [NumTags-1:0]             rid;
  logic                                   timeout;

  assign tag_req_ready_o = next_valid && space_ok && !next_held && !fn_reset_i;
  assign tag_gnt_o       = next_tag;
  assign grant           = tag_req_valid_i && tag_req_ready_o;

  // A grant is recorded in the tables a cycle later, which keeps the ready
  // path off the wide per-tag write enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= 1'b0;
    end else begin
      alloc_q <= grant;
    end
  end

  always_ff @(posedge clk) begin
    alloc_tag_q <= next_tag;
    alloc_req_q <= tag_req_i;
  end

  hnt_tag_table #(
      .TimeoutShift(TimeoutShift),
      .RemW        (RemW),
      .CountW      (CountW),
      .NaW         (NaW)
  ) u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .fn_reset_i     (fn_reset_i),
      .ext_tag_en_i   (cfg_q.ext_tag_en),
      .timeout_range_i(cfg_q.cpl_timeout_range),
      .timeout_dis_i  (cfg_q.cpl_timeout_dis),
      .next_tag_o     (next_tag),
      .next_valid_o   (next_valid),
      .grant_i        (grant),
      .alloc_i        (alloc_q),
      .alloc_tag_i    (alloc_tag_q),
      .alloc_req_i    (alloc_req_q),
      .rd_sent_valid_i(rd_sent_valid_i),
      .rd_sent_tag_i  (rd_sent_tag_i),
      .upd_valid_i    (upd_valid),
      .upd_tag_i      (upd_tag),
      .upd_commit_i   (upd_commit),
      .upd_fail_i     (upd_fail),
      .upd_quar_i     (upd_quar),
      .upd_rem_i      (upd_rem),
      .upd_na_i       (upd_na),
      .upd_count_i    (upd_count),
      .upd_ro_i       (upd_ro),
      .stamp_i        (stamp),
      .p_done_count_i (p_done_count_i),
      .free_i         (free),
      .free_tag_i     (free_tag),
      .live_o         (live),
      .sent_o         (sent),
      .done_o         (done),
      .failed_o       (failed),
      .quar_o         (quar),
      .ordered_o      (ordered),
      .rem_o          (rem),
      .na_o           (na),
      .count_o        (count),
      .attr_o         (attr),
      .rid_o          (rid),
      .timeout_o      (timeout),
      .pending_o      (tags_pending_o),
      .busy_o         (tags_busy_o)
  );

  // COMPLETION CHECKS
  beat_t                         app_data;
  logic  [Lanes-1:0]             app_en;
  logic  [Lanes-1:0][DwIdxW-1:0] app_first;
  logic  [Lanes-1:0][DwCntW-1:0] app_cnt;
  logic  [Lanes-1:0]             app_sop;
  logic  [Lanes-1:0]             app_eop;
  logic  [Lanes-1:0]             app_drop;
  tag_t  [Lanes-1:0]             app_tag;
  logic  [Lanes-1:0][DwIdxW-1:0] app_start;

  hnt_cpl_check #(
      .RemW  (RemW),
      .CountW(CountW),
      .NaW   (NaW),
      .CntW  (CntW)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .fn_reset_i      (fn_reset_i),
      .seg_beat_valid_i(seg_beat_valid_i),
      .seg_data_i      (seg_data_i),
      .seg_i           (seg_i),
      .p_rcv_count_i   (p_rcv_count_i),
      .live_i          (live),
      .sent_i          (sent),
      .done_i          (done),
      .failed_i        (failed),
      .quar_i          (quar),
      .rem_i           (rem),
      .na_i            (na),
      .count_i         (count),
      .attr_i          (attr),
      .rid_i           (rid),
      .upd_valid_o     (upd_valid),
      .upd_tag_o       (upd_tag),
      .upd_commit_o    (upd_commit),
      .upd_fail_o      (upd_fail),
      .upd_quar_o      (upd_quar),
      .upd_rem_o       (upd_rem),
      .upd_na_o        (upd_na),
      .upd_count_o     (upd_count),
      .upd_ro_o        (upd_ro),
      .stamp_o         (stamp),
      .app_data_o      (app_data),
      .app_en_o        (app_en),
      .app_first_o     (app_first),
      .app_cnt_o       (app_cnt),
      .app_sop_o       (app_sop),
      .app_eop_o       (app_eop),
      .app_drop_o      (app_drop),
      .app_tag_o       (app_tag),
      .app_start_o     (app_start),
      .err_o           (err_o)
  );

  // SPACE
  logic [Banks-1:0][BankAw:0] bank_free;
  logic [      1:0]           free_transit;

  hnt_cpl_space #(
      .CountW  (CountW),
      .NumLines(NumLines)
  ) u_space (
      .clk           (clk),
      .rst_n         (rst_n),
      .fn_reset_i    (fn_reset_i),
      .req_i         (tag_req_i),
      .grant_i       (grant),
      .space_ok_o    (space_ok),
      .chunks_o      (alloc_chunks),
      .bank_free_i   (bank_free),
      .free_transit_i(free_transit),
      .free_i        (free),
      .free_chunks_i (free_chunks)
  );

  // LINE ASSEMBLY
  logic                rewind;
  logic  [  Lanes-1:0] commit;
  logic  [2*Lanes-1:0] slot_valid;
  tag_t  [2*Lanes-1:0] slot_tag;
  beat_t [2*Lanes-1:0] slot_data;

  hnt_cpl_lines u_lines (
      .clk         (clk),
      .rst_n       (rst_n),
      .fn_reset_i  (fn_reset_i),
      .data_i      (app_data),
      .en_i        (app_en),
      .sop_i       (app_sop),
      .eop_i       (app_eop),
      .drop_i      (app_drop),
      .first_i     (app_first),
      .cnt_i       (app_cnt),
      .tag_i       (app_tag),
      .start_i     (app_start),
      .rewind_o    (rewind),
      .commit_o    (commit),
      .slot_valid_o(slot_valid),
      .slot_tag_o  (slot_tag),
      .slot_data_o (slot_data)
  );

  // LINE STORE
  logic  [   Banks-1:0]             rd_busy_next;
  logic                             rd_free;
  logic  [  LineAw-1:0]             rd_free_line;
  logic  [   Banks-1:0]             bank_we;
  logic  [   Banks-1:0][BankAw-1:0] bank_addr;
  beat_t [   Banks-1:0]             bank_wdata;
  logic  [ NumTags-1:0][LineAw-1:0] first_line;
  logic  [ NumTags-1:0][CountW-1:0] linked;
  logic  [NumLines-1:0][LineAw-1:0] next_line;

  hnt_cpl_store #(
      .CountW(CountW)
  ) u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .fn_reset_i    (fn_reset_i),
      .rewind_i      (rewind),
      .commit_i      (commit),
      .slot_valid_i  (slot_valid),
      .slot_tag_i    (slot_tag),
      .slot_data_i   (slot_data),
      .alloc_i       (alloc_q),
      .alloc_tag_i   (alloc_tag_q),
      .live_i        (live),
      .failed_i      (failed),
      .query_tag_i   (next_tag),
      .query_held_o  (next_held),
      .rd_busy_next_i(rd_busy_next),
      .rd_free_i     (rd_free),
      .rd_free_line_i(rd_free_line),
      .bank_free_o   (bank_free),
      .free_transit_o(free_transit),
      .bank_we_o     (bank_we),
      .bank_addr_o   (bank_addr),
      .bank_wdata_o  (bank_wdata),
      .first_o       (first_line),
      .linked_o      (linked),
      .next_o        (next_line)
  );

  // READER
  logic                 cmd_valid;
  logic                 cmd_ready;
  logic                 cmd_read;
  logic [   LineAw-1:0] cmd_line;
  logic [BeatBytes-1:0] cmd_be;
  logic [  StreamW-1:0] cmd_stream;
  logic [   DmaIdW-1:0] cmd_id;
  logic                 cmd_first;
  logic                 cmd_last;
  logic                 cmd_err;
  logic                 cmd_free;
  tag_t                 cmd_tag;
  logic [   CountW-1:0] cmd_chunks;

  hnt_cpl_reader #(
      .CountW(CountW),
      .LineAw(LineAw)
  ) u_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .fn_reset_i    (fn_reset_i),
      .alloc_i       (alloc_q && !fn_reset_i),
      .alloc_tag_i   (alloc_tag_q),
      .alloc_req_i   (alloc_req_q),
      .alloc_chunks_i(alloc_chunks),
      .done_i        (done),
      .failed_i      (failed),
      .ordered_i     (ordered),
      .first_i       (first_line),
      .linked_i      (linked),
      .next_i        (next_line),
      .cmd_valid_o   (cmd_valid),
      .cmd_ready_i   (cmd_ready),
      .cmd_read_o    (cmd_read),
      .cmd_line_o    (cmd_line),
      .cmd_be_o      (cmd_be),
      .cmd_stream_o  (cmd_stream),
      .cmd_id_o      (cmd_id),
      .cmd_first_o   (cmd_first),
      .cmd_last_o    (cmd_last),
      .cmd_err_o     (cmd_err),
      .cmd_free_o    (cmd_free),
      .cmd_tag_o     (cmd_tag),
      .cmd_chunks_o  (cmd_chunks)
  );

  hnt_cpl_log #(
      .CountW(CountW)
  ) u_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .fn_reset_i    (fn_reset_i),
      .bank_we_i     (bank_we),
      .bank_addr_i   (bank_addr),
      .bank_wdata_i  (bank_wdata),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_read_i    (cmd_read),
      .cmd_line_i    (cmd_line),
      .cmd_be_i      (cmd_be),
      .cmd_stream_i  (cmd_stream),
      .cmd_id_i      (cmd_id),
      .cmd_first_i   (cmd_first),
      .cmd_last_i    (cmd_last),
      .cmd_err_i     (cmd_err),
      .cmd_free_i    (cmd_free),
      .cmd_tag_i     (cmd_tag),
      .cmd_chunks_i  (cmd_chunks),
      .rd_busy_next_o(rd_busy_next),
      .rd_free_o     (rd_free),
      .rd_free_line_o(rd_free_line),
      .dma_rd_valid_o(dma_rd_valid_o),
      .dma_rd_ready_i(dma_rd_ready_i),
      .dma_rd_o      (dma_rd_o),
      .free_o        (free),
      .free_tag_o    (free_tag),
      .free_chunks_o (free_chunks)
  );

  // STATUS
  logic fn_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_reset_q <= 1'b0;
      fn_idle_o  <= 1'b0;
    end else begin
      fn_reset_q <= fn_reset_i;
      fn_idle_o  <= fn_reset_i && fn_reset_q;
    end
  end

  always_comb begin
    timeout_err_o             = '0;
    timeout_err_o.valid       = timeout;
    timeout_err_o.etype       = ErrCplTimeout;
    timeout_err_o.advisory_ok = 1'b0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The requester may withdraw a request that waits for its grant while a
  // configuration change is pending or when the function reset starts. The
  // grant and the reservation follow only from the handshake cycle.
  gnt_stable :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    tag_req_valid_i && !tag_req_ready_o && !cfg_pend_i |=> tag_req_valid_i);
  alloc_only_at_grant :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_q == $past(
      tag_req_valid_i && tag_req_ready_o
  ));
`endif

endmodule
