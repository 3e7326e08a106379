// Transmit class queues, ordering, credit gating and arbitration.
module hnt_tx_arb
  import hnt_pkg::*;
  import hnt_tx_arb_pkg::*;
#(
    parameter int unsigned QuantumP   = 160,
    parameter int unsigned QuantumNp  = 32,
    parameter int unsigned QuantumCpl = 160,
    parameter int unsigned QuantumMsg = 32
) (
    input  logic                          clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal, which is no
    // synchronous use in logic.
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          fn_reset_i,
    input  logic                          link_reset_i,
    input  logic                          cpl_abort_i,       // drop a partly written completion
    // PRODUCERS
    input  logic                          p_valid_i,
    output logic                          p_ready_o,
    input  hnt_tx_beat_t                  p_beat_i,
    input  hnt_tx_meta_t                  p_meta_i,
    input  logic                          np_valid_i,
    output logic                          np_ready_o,
    input  hnt_tx_beat_t                  np_beat_i,
    input  hnt_tx_meta_t                  np_meta_i,
    input  logic                          cpl_valid_i,
    output logic                          cpl_ready_o,
    input  hnt_tx_beat_t                  cpl_beat_i,
    input  hnt_tx_meta_t                  cpl_meta_i,
    input  logic                          msg_valid_i,
    output logic                          msg_ready_o,
    input  hnt_tx_beat_t                  msg_beat_i,
    input  hnt_tx_meta_t                  msg_meta_i,
    // DLL TRANSMIT
    output logic                          tx_valid_o,
    output beat_t                         tx_data_o,
    output logic         [Lanes-1:0]      tx_sop_o,
    output logic         [Lanes-1:0]      tx_eop_o,
    output logic         [Lanes-1:0][2:0] tx_eop_dw_o,
    input  logic                          tx_wait_i,
    // LINK-PARTNER CREDITS
    input  hnt_fc_cnt_t                   fc_limit_i,
    input  logic                          fc_limit_valid_i,
    // STATUS
    output logic         [Lanes-1:0]      rd_sent_valid_o,   // slot 0 is the older read
    output tag_t         [Lanes-1:0]      rd_sent_tag_o,
    input  logic                          drain_mark_i,
    output logic                          drain_done_o,
    output hnt_err_evt_t                  err_o,
    output logic                          fn_idle_o
);

  // QUEUE SIZES
  localparam int unsigned PDepth = 32;  // two 9-beat TLPs and more
  localparam int unsigned PEntries = 16;
  localparam int unsigned NpDepth = 8;
  localparam int unsigned CplDepth = 32;
  localparam int unsigned CplEntries = 16;
  localparam int unsigned MsgDepth = 4;
  localparam int unsigned HdrQueueDw = LaneDw;  // NP and Msg TLPs fit in one lane
  localparam int unsigned CountW = 8;  // drain and in-flight counters

  typedef logic [TxSeqW-1:0] seq_t;
  typedef logic [CountW-1:0] count_t;

  // PRODUCER VIEW PER CLASS
  logic         [Classes-1:0] in_valid;
  logic         [Classes-1:0] in_ready;
  hnt_tx_beat_t [Classes-1:0] in_beat;
  hnt_tx_meta_t [Classes-1:0] in_meta;
  logic         [Classes-1:0] in_sop;

  assign in_valid[ClassP]   = p_valid_i;
  assign in_valid[ClassNp]  = np_valid_i;
  assign in_valid[ClassCpl] = cpl_valid_i;
  assign in_valid[ClassMsg] = msg_valid_i;
  assign in_beat[ClassP]    = p_beat_i;
  assign in_beat[ClassNp]   = np_beat_i;
  assign in_beat[ClassCpl]  = cpl_beat_i;
  assign in_beat[ClassMsg]  = msg_beat_i;
  assign in_meta[ClassP]    = p_meta_i;
  assign in_meta[ClassNp]   = np_meta_i;
  assign in_meta[ClassCpl]  = cpl_meta_i;
  assign in_meta[ClassMsg]  = msg_meta_i;
  assign p_ready_o          = in_ready[ClassP];
  assign np_ready_o         = in_ready[ClassNp];
  assign cpl_ready_o        = in_ready[ClassCpl];
  assign msg_ready_o        = in_ready[ClassMsg];

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      in_sop[c] = in_valid[c] && in_ready[c] && in_beat[c].sop;
    end
  end

  // POSTED SEQUENCE NUMBERS
  // A read or completion that starts in the same cycle as a posted TLP is stamped behind it.
  seq_t               post_seq_q;
  seq_t [Classes-1:0] in_seq;

  assign in_seq[ClassP]   = post_seq_q;
  assign in_seq[ClassMsg] = post_seq_q + seq_t'(in_sop[ClassP]);
  assign in_seq[ClassNp]  = post_seq_q + seq_t'(in_sop[ClassP]) + seq_t'(in_sop[ClassMsg]);
  assign in_seq[ClassCpl] = in_seq[ClassNp];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_seq_q <= '0;
    end else begin
      post_seq_q <= in_seq[ClassNp];
    end
  end

  // LINK DOWN
  // A TLP already started on the link is finished before link down clears the arbiter, so
  // the clear waits for its end while no new TLP is chosen or started.
  logic open_q;  // a TLP has started on the link and not ended
  logic link_down_q;  // link down seen, clear still waiting
  logic link_down;
  logic link_clear;
  logic queue_drop;
  logic cpl_drop;

  // A function reset keeps the completions, whole or still being written. The completer
  // finishes a partly written one, or drops it with cpl_abort_i.
  assign link_down  = link_reset_i || link_down_q;
  assign link_clear = link_down && !open_q;
  assign queue_drop = fn_reset_i || link_down_q;
  assign cpl_drop   = cpl_abort_i || link_down_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_down_q <= 1'b0;
    end else begin
      link_down_q <= link_down && open_q;
    end
  end

  // CLASS QUEUES
  // Every class has the same head signals, and some feed only the rules of other classes.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [Classes-1:0]              head_any;
  logic         [Classes-1:0]              head_whole;
  hnt_tx_meta_t [Classes-1:0]              head_meta;
  seq_t         [Classes-1:0]              head_seq;
  logic         [Classes-1:0]              head_met;
  logic         [Classes-1:0]              second_whole;
  hnt_tx_meta_t [Classes-1:0]              second_meta;
  logic         [Classes-1:0]              second_met;
  logic         [Classes-1:0][DataCrW-1:0] pair_data;
  logic         [Classes-1:0]              pop;
  logic         [Classes-1:0]              pop_two;
  logic         [Classes-1:0]              queue_empty;
  logic         [Classes-1:0][        1:0] slot_valid;
  beat_t        [Classes-1:0][        1:0] slot_data;
  logic         [Classes-1:0][        1:0] slot_take;
  logic         [Classes-1:0][ CountW-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_t                                    oldest_p;
  seq_t                                    oldest_msg;

  // Oldest unchosen posted TLP per queue, or the next number when the queue has none.
  assign oldest_p   = head_any[ClassP] ? head_seq[ClassP] : post_seq_q;
  assign oldest_msg = head_any[ClassMsg] ? head_seq[ClassMsg] : post_seq_q;

  // A TLP that starts now has its order met when no posted TLP ahead of it is unchosen,
  // which is an empty posted queue and no posted start ahead of it in this cycle. This is
  // the compare of its stamp with the marks, without the adders of the stamp.
  logic [Classes-1:0] in_met;

  assign in_met[ClassP] = !head_any[ClassMsg];
  assign in_met[ClassMsg] = !head_any[ClassP] && !in_sop[ClassP];
  assign in_met[ClassNp]  = !head_any[ClassP] && !head_any[ClassMsg] && !in_sop[ClassP]
                            && !in_sop[ClassMsg];
  assign in_met[ClassCpl] = in_met[ClassNp];

  logic [$clog2(PEntries):0]   p_count;
  logic [$clog2(NpDepth):0]    np_count;
  logic [$clog2(CplEntries):0] cpl_count;
  logic [$clog2(MsgDepth):0]   msg_count;

  logic [$clog2(PEntries):0]   p_dropped;
  logic [$clog2(NpDepth):0]    np_dropped;
  logic [$clog2(CplEntries):0] cpl_dropped;
  logic [$clog2(MsgDepth):0]   msg_dropped;
  logic [Classes-1:0][CountW-1:0] queue_dropped;

  assign queue_dropped[ClassP] = CountW'(p_dropped);
  assign queue_dropped[ClassNp] = CountW'(np_dropped);
  assign queue_dropped[ClassCpl] = CountW'(cpl_dropped);
  assign queue_dropped[ClassMsg] = CountW'(msg_dropped);
  assign queue_count[ClassP] = CountW'(p_count);
  assign queue_count[ClassNp] = CountW'(np_count);
  assign queue_count[ClassCpl] = CountW'(cpl_count);
  assign queue_count[ClassMsg] = CountW'(msg_count);

  hnt_tx_arb_queue #(
      .Depth(PDepth),
      .StoreDw(BeatDw),
      .Entries(PEntries),
      .ReadPorts(1),
      .DropAll(1'b1)
  ) u_p_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_i       (link_clear),
      .drop_i        (queue_drop),
      .in_valid_i    (in_valid[ClassP]),
      .in_ready_o    (in_ready[ClassP]),
      .in_beat_i     (in_beat[ClassP]),
      .in_meta_i     (in_meta[ClassP]),
      .in_seq_i      (in_seq[ClassP]),
      .in_met_i      (in_met[ClassP]),
      .withdraw_i    (1'b0),
      .mark_a_i      (oldest_msg),
      .mark_b_i      (oldest_msg),
      .head_any_o    (head_any[ClassP]),
      .head_whole_o  (head_whole[ClassP]),
      .head_meta_o   (head_meta[ClassP]),
      .head_seq_o    (head_seq[ClassP]),
      .head_met_o    (head_met[ClassP]),
      .second_whole_o(second_whole[ClassP]),
      .second_meta_o (second_meta[ClassP]),
      .second_met_o  (second_met[ClassP]),
      .pair_data_o   (pair_data[ClassP]),
      .pop_i         (pop[ClassP]),
      .pop_two_i     (pop_two[ClassP]),
      .count_o       (p_count),
      .dropped_o     (p_dropped),
      .empty_o       (queue_empty[ClassP]),
      .beat_valid_o  (slot_valid[ClassP]),
      .beat_data_o   (slot_data[ClassP]),
      .beat_take_i   (slot_take[ClassP])
  );

  hnt_tx_arb_queue #(
      .Depth(NpDepth),
      .StoreDw(HdrQueueDw),
      .Entries(NpDepth),
      .ReadPorts(2),
      .DropAll(1'b1)
  ) u_np_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_i       (link_clear),
      .drop_i        (queue_drop),
      .in_valid_i    (in_valid[ClassNp]),
      .in_ready_o    (in_ready[ClassNp]),
      .in_beat_i     (in_beat[ClassNp]),
      .in_meta_i     (in_meta[ClassNp]),
      .in_seq_i      (in_seq[ClassNp]),
      .in_met_i      (in_met[ClassNp]),
      .withdraw_i    (1'b0),
      .mark_a_i      (oldest_p),
      .mark_b_i      (oldest_msg),
      .head_any_o    (head_any[ClassNp]),
      .head_whole_o  (head_whole[ClassNp]),
      .head_meta_o   (head_meta[ClassNp]),
      .head_seq_o    (head_seq[ClassNp]),
      .head_met_o    (head_met[ClassNp]),
      .second_whole_o(second_whole[ClassNp]),
      .second_meta_o (second_meta[ClassNp]),
      .second_met_o  (second_met[ClassNp]),
      .pair_data_o   (pair_data[ClassNp]),
      .pop_i         (pop[ClassNp]),
      .pop_two_i     (pop_two[ClassNp]),
      .count_o       (np_count),
      .dropped_o     (np_dropped),
      .empty_o       (queue_empty[ClassNp]),
      .beat_valid_o  (slot_valid[ClassNp]),
      .beat_data_o   (slot_data[ClassNp]),
      .beat_take_i   (slot_take[ClassNp])
  );

  hnt_tx_arb_queue #(
      .Depth(CplDepth),
      .StoreDw(BeatDw),
      .Entries(CplEntries),
      .ReadPorts(2),
      .DropAll(1'b0)
  ) u_cpl_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_i       (link_clear),
      .drop_i        (cpl_drop),
      .in_valid_i    (in_valid[ClassCpl]),
      .in_ready_o    (in_ready[ClassCpl]),
      .in_beat_i     (in_beat[ClassCpl]),
      .in_meta_i     (in_meta[ClassCpl]),
      .in_seq_i      (in_seq[ClassCpl]),
      .in_met_i      (in_met[ClassCpl]),
      .withdraw_i    (fn_reset_i),
      .mark_a_i      (oldest_p),
      .mark_b_i      (oldest_msg),
      .head_any_o    (head_any[ClassCpl]),
      .head_whole_o  (head_whole[ClassCpl]),
      .head_meta_o   (head_meta[ClassCpl]),
      .head_seq_o    (head_seq[ClassCpl]),
      .head_met_o    (head_met[ClassCpl]),
      .second_whole_o(second_whole[ClassCpl]),
      .second_meta_o (second_meta[ClassCpl]),
      .second_met_o  (second_met[ClassCpl]),
      .pair_data_o   (pair_data[ClassCpl]),
      .pop_i         (pop[ClassCpl]),
      .pop_two_i     (pop_two[ClassCpl]),
      .count_o       (cpl_count),
      .dropped_o     (cpl_dropped),
      .empty_o       (queue_empty[ClassCpl]),
      .beat_valid_o  (slot_valid[ClassCpl]),
      .beat_data_o   (slot_data[ClassCpl]),
      .beat_take_i   (slot_take[ClassCpl])
  );

  hnt_tx_arb_queue #(
      .Depth(MsgDepth),
      .StoreDw(HdrQueueDw),
      .Entries(MsgDepth),
      .ReadPorts(2),
      .DropAll(1'b1)
  ) u_msg_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_i       (link_clear),
      .drop_i        (queue_drop),
      .in_valid_i    (in_valid[ClassMsg]),
      .in_ready_o    (in_ready[ClassMsg]),
      .in_beat_i     (in_beat[ClassMsg]),
      .in_meta_i     (in_meta[ClassMsg]),
      .in_seq_i      (in_seq[ClassMsg]),
      .in_met_i      (in_met[ClassMsg]),
      .withdraw_i    (1'b0),
      .mark_a_i      (oldest_p),
      .mark_b_i      (oldest_p),
      .head_any_o    (head_any[ClassMsg]),
      .head_whole_o  (head_whole[ClassMsg]),
      .head_meta_o   (head_meta[ClassMsg]),
      .head_seq_o    (head_seq[ClassMsg]),
      .head_met_o    (head_met[ClassMsg]),
      .second_whole_o(second_whole[ClassMsg]),
      .second_meta_o (second_meta[ClassMsg]),
      .second_met_o  (second_met[ClassMsg]),
      .pair_data_o   (pair_data[ClassMsg]),
      .pop_i         (pop[ClassMsg]),
      .pop_two_i     (pop_two[ClassMsg]),
      .count_o       (msg_count),
      .dropped_o     (msg_dropped),
      .empty_o       (queue_empty[ClassMsg]),
      .beat_valid_o  (slot_valid[ClassMsg]),
      .beat_data_o   (slot_data[ClassMsg]),
      .beat_take_i   (slot_take[ClassMsg])
  );

  // CREDIT CHECK
  fc_type_e  [Classes-1:0]              head_type;
  logic      [Classes-1:0][DataCrW-1:0] head_data;
  logic      [Classes-1:0]              credit_ok;
  logic      [Classes-1:0]              pair_credit_ok;
  logic                                 grant;
  logic      [ ClassW-1:0]              grant_index;
  tx_class_e                            grant_class;
  logic                                 second;
  logic      [ ClassW-1:0]              second_index;
  tx_class_e                            second_class;

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      head_type[c] = head_meta[c].fc_type;
      head_data[c] = head_meta[c].data_credits;
    end
  end

  hnt_tx_arb_credit #(
      .Heads(Classes)
  ) u_credit (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_i         (link_reset_i),
      .fc_limit_i      (fc_limit_i),
      .fc_limit_valid_i(fc_limit_valid_i),
      .head_type_i     (head_type),
      .head_data_i     (head_data),
      .head_ok_o       (credit_ok),
      .pair_data_i     (pair_data),
      .pair_ok_o       (pair_credit_ok),
      .consume_i       (grant),
      .consume_head_i  (grant_index),
      .consume_two_i   (second),
      .consume_second_i(second_index),
      .err_o           (err_o)
  );

  // ELIGIBLE HEADS
  logic [Classes-1:0] order_ok;
  logic [Classes-1:0] cand;

  assign order_ok[ClassP]   = head_meta[ClassP].ro || head_met[ClassP];
  assign order_ok[ClassMsg] = head_meta[ClassMsg].ro || head_met[ClassMsg];
  assign order_ok[ClassNp]  = head_met[ClassNp];
  assign order_ok[ClassCpl] = head_meta[ClassCpl].ro || head_met[ClassCpl];

  logic [Classes-1:0] allowed;

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      allowed[c] = !link_down && (!fn_reset_i || (tx_class_e'(c) == ClassCpl));
      cand[c]    = head_whole[c] && order_ok[c] && credit_ok[c] && allowed[c];
    end
  end

  // SECOND TLP OF THE CYCLE
  // A second TLP is chosen only behind a single-lane first, so both can start in one beat.
  // Its order flags do not count the first as chosen, which can only hold it back. It is
  // the second head of the same queue, checked against the credits of both, or the head
  // of a queue of another credit type, checked alone.
  logic [Classes-1:0]              second_order_ok;
  logic [Classes-1:0]              single_lane;
  logic [Classes-1:0][Classes-1:0] pair;

  assign second_order_ok[ClassP]   = second_meta[ClassP].ro || second_met[ClassP];
  assign second_order_ok[ClassMsg] = second_meta[ClassMsg].ro || second_met[ClassMsg];
  assign second_order_ok[ClassNp]  = second_met[ClassNp];
  assign second_order_ok[ClassCpl] = second_meta[ClassCpl].ro || second_met[ClassCpl];

  always_comb begin
    for (int unsigned f = 0; f < Classes; f++) begin
      single_lane[f] = (head_meta[f].tlp_dw <= (TlpDwW + 1)'(LaneDw));
      for (int unsigned c = 0; c < Classes; c++) begin
        if (c == f) begin
          pair[f][c] = single_lane[f] && second_whole[c] && second_order_ok[c]
                       && pair_credit_ok[c] && allowed[c];
        end else begin
          pair[f][c] = single_lane[f] && cand[c] && (head_type[c] != head_type[f]);
        end
      end
    end
  end

  // ARBITRATION
  logic                         grant_ready;
  logic [Classes-1:0][TlpDwW:0] head_size;
  logic [Classes-1:0][TlpDwW:0] second_size;

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      head_size[c]   = head_meta[c].tlp_dw;
      second_size[c] = second_meta[c].tlp_dw;
    end
  end

  hnt_tx_arb_drr #(
      .Classes   (Classes),
      .QuantumP  (QuantumP),
      .QuantumNp (QuantumNp),
      .QuantumCpl(QuantumCpl),
      .QuantumMsg(QuantumMsg)
  ) u_drr (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_i       (link_clear),
      .enable_i      (grant_ready),
      .cand_i        (cand),
      .size_i        (head_size),
      .pair_i        (pair),
      .second_size_i (second_size),
      .grant_o       (grant),
      .grant_class_o (grant_index),
      .second_o      (second),
      .second_class_o(second_index)
  );

  assign grant_class  = tx_class_e'(grant_index);
  assign second_class = tx_class_e'(second_index);

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      pop[c]     = (grant && (grant_class == tx_class_e'(c)))
                   || (second && (second_class == tx_class_e'(c)));
      pop_two[c] = grant && second && (grant_class == tx_class_e'(c))
                   && (second_class == tx_class_e'(c));
    end
  end

  // CHOSEN TLPS

  tx_grant_t [Classes-1:0] head_entry;
  tx_grant_t [Classes-1:0] second_entry;
  tx_grant_t               first_entry;
  tx_grant_t               behind_entry;

  // The credit fields of the entry are not needed once it is chosen.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tx_grant_t grant_of(hnt_tx_meta_t meta, tx_class_e cls);
    tx_grant_t            entry;
    logic      [TlpDwW:0] last_dw;
    last_dw        = meta.tlp_dw - 1'b1;
    entry.cls      = cls;
    entry.beats    = BeatCntW'((meta.tlp_dw + (TlpDwW + 1)'(BeatDw - 1)) >> DwIdxW);
    entry.last_two = last_dw[LaneDwIdxW];
    entry.eop_dw   = last_dw[LaneDwIdxW-1:0];
    entry.is_read  = meta.is_read;
    entry.tag      = meta.tag;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Entries are formed for every head ahead of the choice, which then only selects.
  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      head_entry[c]   = grant_of(head_meta[c], tx_class_e'(c));
      second_entry[c] = grant_of(second_meta[c], tx_class_e'(c));
    end
  end

  assign first_entry = head_entry[grant_class];
  assign behind_entry = (second_class == grant_class) ? second_entry[grant_class]
                                                      : head_entry[second_class];

  // OUTPUT SIDE
  count_t  chosen_count;
  count_t  sent_count;
  count_t  pnm_inflight;
  logic    out_xfer;
  // The order checks read part of the packed beat.
  /* verilator lint_off UNUSEDSIGNAL */
  tx_out_t out_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  hnt_tx_arb_out #(
      .CountW(CountW)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_down_i    (link_down),
      .link_clear_i   (link_clear),
      .grant_i        (grant),
      .grant_class_i  (grant_class),
      .grant_entry_i  (first_entry),
      .second_i       (second),
      .second_class_i (second_class),
      .second_entry_i (behind_entry),
      .grant_ready_o  (grant_ready),
      .slot_valid_i   (slot_valid),
      .slot_data_i    (slot_data),
      .slot_take_o    (slot_take),
      .tx_valid_o     (tx_valid_o),
      .tx_data_o      (tx_data_o),
      .tx_sop_o       (tx_sop_o),
      .tx_eop_o       (tx_eop_o),
      .tx_eop_dw_o    (tx_eop_dw_o),
      .tx_wait_i      (tx_wait_i),
      .rd_sent_valid_o(rd_sent_valid_o),
      .rd_sent_tag_o  (rd_sent_tag_o),
      .open_o         (open_q),
      .chosen_o       (chosen_count),
      .sent_o         (sent_count),
      .pnm_inflight_o (pnm_inflight),
      .out_xfer_o     (out_xfer),
      .out_beat_o     (out_beat)
  );

  // FUNCTION RESET STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_idle_o <= 1'b0;
    end else begin
      fn_idle_o <= queue_empty[ClassP] && queue_empty[ClassNp] && queue_empty[ClassMsg]
                   && (pnm_inflight == '0) && !open_q;
    end
  end

  // DRAIN TRACKING
  hnt_tx_arb_drain #(
      .CountW(CountW)
  ) u_drain (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_reset_i(link_reset_i),
      .mark_i      (drain_mark_i),
      .in_sop_i    (in_sop),
      .dropped_i   (queue_dropped),
      .count_i     (queue_count),
      .chosen_i    (chosen_count),
      .sent_i      (sent_count),
      .done_o      (drain_done_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Input framing
  abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_abort_i |-> !cpl_valid_i);
  for (genvar c = 0; c < Classes; c++) begin : g_input
    // verilog_format: off
    in_stable :
    assert property (@(posedge clk) disable iff (!rst_n || link_reset_i || fn_reset_i)
      in_valid[c] && !in_ready[c] && !link_reset_i && !fn_reset_i
      |=> in_valid[c] && $stable({in_beat[c], in_meta[c]}));
    // verilog_format: on
    in_size :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_sop[c] |-> (in_meta[c].tlp_dw != '0)
                    && ((in_meta[c].tlp_dw <= (TlpDwW + 1)'(LaneDw)) || (c == ClassP) || (c == ClassCpl))
                    && (in_beat[c].eop == (in_meta[c].tlp_dw <= (TlpDwW + 1)'(BeatDw))));
    if (c != ClassNp) begin : g_no_read
      in_read_class :
      assert property (@(posedge clk) disable iff (!rst_n) !(in_sop[c] && in_meta[c].is_read));
    end
  end

  // Credits and choice
  grant_whole :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset_i)
    grant |-> head_whole[grant_class] && credit_ok[grant_class]);
  // verilog_format: off
  second_whole_checked :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset_i)
    second |-> grant && single_lane[grant_class]
               && ((second_class == grant_class)
                   ? (second_whole[second_class] && pair_credit_ok[second_class])
                   : (head_whole[second_class] && credit_ok[second_class])));
  // verilog_format: on
  grant_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant && fn_reset_i |-> grant_class == ClassCpl);
  second_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    second && fn_reset_i |-> second_class == ClassCpl);
  // Output held under wait
  // verilog_format: off
  out_held :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset_i)
    tx_valid_o && tx_wait_i
    |=> tx_valid_o && $stable({tx_data_o, tx_sop_o, tx_eop_o, tx_eop_dw_o}));
  // verilog_format: on
  // Reference queues for order and passing rules, with wide sequence numbers. They are
  // updated in program order within a cycle, and the functions look at part of a beat.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */
  typedef struct {
    int unsigned      seq;
    int unsigned      dw;
    bit               ro;
    logic [LaneW-1:0] lane0;
  } ghost_t;

  ghost_t      ghost_waiting  [Classes] [$];
  ghost_t      ghost_chosen   [Classes] [$];
  bit          ghost_partial  [Classes];
  int unsigned ghost_next_seq;
  bit          order_fail_q;
  bit          passing_fail_q;

  function automatic logic [LaneW-1:0] lane0_of(hnt_tx_beat_t beat, hnt_tx_meta_t meta);
    logic [LaneW-1:0] lane;
    lane = beat.data[LaneW-1:0];
    for (int unsigned d = 0; d < LaneDw; d++) begin
      if (d >= meta.tlp_dw) begin
        lane[d*DwW+:DwW] = '0;
      end
    end
    return lane;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Classes; c++) begin
        ghost_waiting[c].delete();
        ghost_chosen[c].delete();
        ghost_partial[c] = 1'b0;
      end
      ghost_next_seq = 0;
      order_fail_q   <= 1'b0;
      passing_fail_q <= 1'b0;
    end else if (link_clear) begin
      for (int c = 0; c < Classes; c++) begin
        ghost_waiting[c].delete();
        ghost_chosen[c].delete();
        ghost_partial[c] = 1'b0;
      end
      order_fail_q   <= 1'b0;
      passing_fail_q <= 1'b0;
    end else begin
      bit order_fail;
      bit passing_fail;
      order_fail   = 1'b0;
      passing_fail = 1'b0;

      // drops on function reset, and of a completion aborted while written
      if (fn_reset_i) begin
        for (int c = 0; c < Classes; c++) begin
          if (tx_class_e'(c) != ClassCpl) begin
            ghost_waiting[c].delete();
            ghost_partial[c] = 1'b0;
          end
        end
      end
      if (cpl_abort_i && ghost_partial[ClassCpl]) begin
        void'(ghost_waiting[ClassCpl].pop_back());
        ghost_partial[ClassCpl] = 1'b0;
      end

      // choices against the rules, the second after the first
      for (int pick = 0; pick < 2; pick++) begin
        if (pick == 0 ? grant : second) begin
          ghost_t chosen;
          tx_class_e pick_class;
          int unsigned oldest_posted;
          bit posted_waiting;
          pick_class = pick == 0 ? grant_class : second_class;
          chosen = ghost_waiting[pick_class][0];
          posted_waiting = 1'b0;
          oldest_posted = 0;
          for (int c = 0; c < Classes; c++) begin
            if ((tx_class_e'(c) == ClassP || tx_class_e'(c) == ClassMsg) && tx_class_e'(c) != pick_class
                && ghost_waiting[c].size() != 0) begin
              if (!posted_waiting || ghost_waiting[c][0].seq < oldest_posted) begin
                oldest_posted = ghost_waiting[c][0].seq;
              end
              posted_waiting = 1'b1;
            end
          end
          if (posted_waiting && !chosen.ro && oldest_posted < chosen.seq) begin
            passing_fail = 1'b1;
          end
          if (posted_waiting && (pick_class == ClassNp) && oldest_posted < chosen.seq) begin
            passing_fail = 1'b1;
          end
          void'(ghost_waiting[pick_class].pop_front());
          ghost_chosen[pick_class].push_back(chosen);
        end
      end

      // one-to-one order per class on the link
      if (out_xfer) begin
        for (int l = 0; l < Lanes; l++) begin
          if (out_beat.sop[l]) begin
            ghost_t sent;
            logic [LaneW-1:0] lane;
            if (ghost_chosen[out_beat.lane_class[l]].size() == 0) begin
              order_fail = 1'b1;
            end else begin
              sent = ghost_chosen[out_beat.lane_class[l]].pop_front();
              lane = out_beat.data[l*LaneW+:LaneW];
              for (int unsigned d = 0; d < LaneDw; d++) begin
                if (d >= sent.dw) begin
                  lane[d*DwW+:DwW] = '0;
                end
              end
              if (lane != sent.lane0) begin
                order_fail = 1'b1;
              end
            end
          end
        end
      end

      // new TLPs, posted numbered P first
      for (int c = 0; c < Classes; c++) begin
        if (in_valid[c] && in_ready[c]) begin
          if (in_beat[c].sop) begin
            ghost_t entry;
            entry.ro    = in_meta[c].ro;
            entry.dw    = 32'(in_meta[c].tlp_dw);
            entry.lane0 = lane0_of(in_beat[c], in_meta[c]);
            ghost_waiting[c].push_back(entry);
            ghost_partial[c] = !in_beat[c].eop;
          end else if (in_beat[c].eop) begin
            ghost_partial[c] = 1'b0;
          end
        end
      end
      begin
        int unsigned base;
        base = ghost_next_seq;
        if (in_sop[ClassP]) begin
          ghost_waiting[ClassP][$].seq = base;
          ghost_next_seq++;
        end
        if (in_sop[ClassMsg]) begin
          ghost_waiting[ClassMsg][$].seq = ghost_next_seq;
          ghost_next_seq++;
        end
        if (in_sop[ClassNp]) begin
          ghost_waiting[ClassNp][$].seq = ghost_next_seq;
        end
        if (in_sop[ClassCpl]) begin
          ghost_waiting[ClassCpl][$].seq = ghost_next_seq;
        end
      end

      order_fail_q   <= order_fail;
      passing_fail_q <= passing_fail;
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

  order_per_class :
  assert property (@(posedge clk) disable iff (!rst_n) !order_fail_q);
  passing_rules :
  assert property (@(posedge clk) disable iff (!rst_n) !passing_fail_q);
`endif

endmodule
