// One transmit class queue: store-and-forward beats, per-TLP entries, beat stream.
module hnt_tx_arb_queue
  import hnt_pkg::*;
#(
    parameter int unsigned Depth = 32,  // beats
    parameter int unsigned StoreDw = 16,  // DWs kept of every beat
    parameter int unsigned Entries = 16,  // TLPs
    parameter bit DropAll = 1'b1,  // drop every unchosen TLP on function reset
    parameter int unsigned ReadPorts = 1,  // beats read per cycle, 1 or 2
    localparam int unsigned Aw = $clog2(Depth),
    localparam int unsigned Ew = $clog2(Entries),
    localparam int unsigned StoreW = StoreDw * DwW
) (
    input  logic                       clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal, which is no
    // synchronous use in logic.
    input  logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       clear_i,
    input  logic                       drop_i,
    // WRITE
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  hnt_tx_beat_t               in_beat_i,
    input  hnt_tx_meta_t               in_meta_i,
    input  logic         [ TxSeqW-1:0] in_seq_i,
    input  logic                       in_met_i,        // order met for a TLP that starts now
    input  logic                       withdraw_i,      // a waiting beat may be withdrawn
    // ORDER MARKS
    input  logic         [ TxSeqW-1:0] mark_a_i,
    input  logic         [ TxSeqW-1:0] mark_b_i,
    // HEAD
    output logic                       head_any_o,
    output logic                       head_whole_o,
    output hnt_tx_meta_t               head_meta_o,
    output logic         [ TxSeqW-1:0] head_seq_o,
    output logic                       head_met_o,
    // SECOND HEAD
    output logic                       second_whole_o,
    output hnt_tx_meta_t               second_meta_o,
    output logic                       second_met_o,
    output logic         [DataCrW-1:0] pair_data_o,     // data credits of the head and the second
    input  logic                       pop_i,
    input  logic                       pop_two_i,       // the second head leaves with the head
    output logic         [       Ew:0] count_o,
    output logic         [       Ew:0] dropped_o,
    output logic                       empty_o,
    // BEAT STREAM
    output logic         [        1:0] beat_valid_o,    // the next two beats
    output beat_t        [        1:0] beat_data_o,
    input  logic         [        1:0] beat_take_i      // beats taken, 0 to 2
);

  typedef logic [Aw:0] ptr_t;
  typedef logic [Ew:0] eptr_t;

  // ENTRY STORE
  hnt_tx_meta_t               entry_meta                                             [Entries];
  logic         [ TxSeqW-1:0] entry_seq                                              [Entries];
  ptr_t                       entry_start                                            [Entries];
  logic         [Entries-1:0] entry_met_q;
  hnt_tx_meta_t               head_meta_q;
  logic                       any_q;  // count is not zero
  logic                       whole_q;  // head entry fully written
  logic         [ TxSeqW-1:0] head_seq_q;
  hnt_tx_meta_t               second_meta_q;
  logic                       second_whole_q;  // entry behind the head fully written
  logic         [ TxSeqW-1:0] second_seq_q;

  eptr_t                      head_q;
  eptr_t                      tail_q;
  logic                       partial_q;  // tail entry still being written
  eptr_t                      count;
  logic         [     Ew-1:0] head_idx;
  logic         [     Ew-1:0] tail_idx;
  logic         [     Ew-1:0] last_idx;

  // BEAT POINTERS
  ptr_t                       wr_q;
  ptr_t                       rd_q;  // next beat read from the RAM
  ptr_t                       cons_q;  // beat held in the stream slot
  logic         [        1:0] fresh_q;  // beats read in the last cycle
  logic         [        1:0] hold_count_q;  // beats kept in the hold registers
  logic         [        1:0] occupied_q;  // hold and fresh beats together
  logic         [ StoreW-1:0] hold_q                                                 [      2];

  logic                       beats_full;
  logic                       entries_full;
  logic                       push_beat;
  logic                       push_entry;
  logic                       end_entry;
  logic                       drop_now;
  ptr_t                       drop_to;

  assign count = tail_q - head_q;
  assign head_idx = head_q[Ew-1:0];
  assign tail_idx = tail_q[Ew-1:0];
  assign last_idx = tail_idx - 1'b1;

  // WRITE SIDE
  // A beat that continues a TLP needs no entry, so a partial TLP never waits for a pop.
  // Full tests compare the pointers, which is shorter than their difference.
  assign beats_full = (wr_q[Aw] != cons_q[Aw]) && (wr_q[Aw-1:0] == cons_q[Aw-1:0]);
  assign entries_full = (tail_q[Ew] != head_q[Ew]) && (tail_idx == head_idx);
  assign in_ready_o = !clear_i && !drop_i && !beats_full && (partial_q || !entries_full);
  assign push_beat = in_valid_i && in_ready_o;
  assign push_entry = push_beat && in_beat_i.sop;
  assign end_entry = push_beat && in_beat_i.eop;

  // DROPS ON FUNCTION RESET
  always_comb begin
    drop_now = 1'b0;
    drop_to  = wr_q;
    if (drop_i) begin
      if (DropAll && (count != '0)) begin
        drop_now = 1'b1;
        drop_to  = entry_start[head_idx];
      end else if (!DropAll && partial_q) begin
        drop_now = 1'b1;
        drop_to  = entry_start[last_idx];
      end
    end
  end

  // HEAD
  assign head_any_o     = any_q;
  assign head_whole_o   = whole_q;
  assign head_meta_o    = head_meta_q;
  assign head_seq_o     = head_seq_q;
  assign second_whole_o = second_whole_q;
  assign second_meta_o  = second_meta_q;
  assign count_o        = count;
  assign dropped_o      = !drop_now ? '0 : (DropAll ? count : eptr_t'(1));
  assign empty_o        = (count == '0) && (wr_q == cons_q);

  function automatic logic seq_reached(logic [TxSeqW-1:0] mark, logic [TxSeqW-1:0] seq);
    logic [TxSeqW-1:0] diff;
    diff = mark - seq;
    return !diff[TxSeqW-1];
  endfunction

  // ORDER FLAGS
  // The marks are the oldest unchosen posted TLPs of this cycle, and an entry is met from
  // the next cycle on. Every flag the next heads can take is formed ahead of the pop, which
  // only selects, so the order check of the choice starts from flops. A mark one cycle old
  // is never ahead of the present one, so it can only hold a TLP back for a cycle.
  logic [Entries-1:0] met_now;
  logic               met_in;
  logic               head_met_q;
  logic               second_met_q;
  logic [     Ew-1:0] second_idx;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      met_now[i] = entry_met_q[i] ||
          (seq_reached(mark_a_i, entry_seq[i]) && seq_reached(mark_b_i, entry_seq[i]));
    end
  end

  assign met_in       = in_met_i;
  assign second_idx   = head_idx + 1'b1;
  assign head_met_o   = head_met_q;
  assign second_met_o = second_met_q;

  // HEAD FLAGS
  // Every outcome of a pop is formed from early signals, and the pop only selects one.
  eptr_t count_keep;
  logic  partial_d;
  logic  any_d;
  logic  whole_d;
  logic  second_whole_d;

  always_comb begin
    if (drop_now) begin
      count_keep = DropAll ? '0 : (count - 1'b1);
      partial_d  = 1'b0;
    end else begin
      count_keep = count + eptr_t'(push_entry);
      partial_d  = (push_entry && !in_beat_i.eop) || (partial_q && !end_entry);
    end
    // Entries left after a pop of none, one or two, compared ahead of the pop
    any_d          = (count_keep != '0);
    whole_d        = (count_keep > eptr_t'(partial_d));
    second_whole_d = (count_keep > (eptr_t'(partial_d) + eptr_t'(1)));
    if (pop_i && pop_two_i) begin
      any_d          = (count_keep > eptr_t'(2));
      whole_d        = (count_keep > (eptr_t'(partial_d) + eptr_t'(2)));
      second_whole_d = (count_keep > (eptr_t'(partial_d) + eptr_t'(3)));
    end else if (pop_i) begin
      any_d          = (count_keep > eptr_t'(1));
      whole_d        = (count_keep > (eptr_t'(partial_d) + eptr_t'(1)));
      second_whole_d = (count_keep > (eptr_t'(partial_d) + eptr_t'(2)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_q          <= 1'b0;
      whole_q        <= 1'b0;
      second_whole_q <= 1'b0;
    end else if (clear_i || (DropAll && drop_now)) begin
      any_q          <= 1'b0;
      whole_q        <= 1'b0;
      second_whole_q <= 1'b0;
    end else begin
      any_q          <= any_d;
      whole_q        <= whole_d;
      second_whole_q <= second_whole_d;
    end
  end

  // HEAD REGISTERS
  // The two oldest entries are kept in flops so the choice starts from registers. A pop
  // loads the entries behind them, taken from the input when it is written in that cycle.
  hnt_tx_meta_t [3:0]             ahead_meta;
  logic         [3:0][TxSeqW-1:0] ahead_seq;
  logic         [3:0]             ahead_met;

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      logic [Ew-1:0] idx;
      idx = head_idx + Ew'(k);
      if (push_entry && (tail_idx == idx)) begin
        ahead_meta[k] = in_meta_i;
        ahead_seq[k]  = in_seq_i;
        ahead_met[k]  = met_in;
      end else begin
        ahead_meta[k] = entry_meta[idx];
        ahead_seq[k]  = entry_seq[idx];
        ahead_met[k]  = met_now[idx];
      end
    end
  end

  // The data credits of each two neighbours are summed before the pop selects.
  logic [        2:0][DataCrW-1:0] ahead_pair;
  logic [DataCrW-1:0]              pair_data_q;

  always_comb begin
    for (int unsigned k = 0; k < 3; k++) begin
      ahead_pair[k] = ahead_meta[k].data_credits + ahead_meta[k+1].data_credits;
    end
  end

  assign pair_data_o = pair_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_met_q   <= 1'b0;
      second_met_q <= 1'b0;
      pair_data_q  <= '0;
    end else if (pop_two_i) begin
      head_met_q   <= ahead_met[2];
      second_met_q <= ahead_met[3];
      pair_data_q  <= ahead_pair[2];
    end else if (pop_i) begin
      head_met_q   <= ahead_met[1];
      second_met_q <= ahead_met[2];
      pair_data_q  <= ahead_pair[1];
    end else begin
      head_met_q   <= ahead_met[0];
      second_met_q <= ahead_met[1];
      pair_data_q  <= ahead_pair[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_meta_q   <= '0;
      head_seq_q    <= '0;
      second_meta_q <= '0;
      second_seq_q  <= '0;
    end else if (pop_two_i) begin
      head_meta_q   <= ahead_meta[2];
      head_seq_q    <= ahead_seq[2];
      second_meta_q <= ahead_meta[3];
      second_seq_q  <= ahead_seq[3];
    end else if (pop_i) begin
      head_meta_q   <= ahead_meta[1];
      head_seq_q    <= ahead_seq[1];
      second_meta_q <= ahead_meta[2];
      second_seq_q  <= ahead_seq[2];
    end else begin
      if (push_entry && (count == '0)) begin
        head_meta_q <= ahead_meta[0];
        head_seq_q  <= ahead_seq[0];
      end
      if (push_entry && (count == eptr_t'(1))) begin
        second_meta_q <= ahead_meta[1];
        second_seq_q  <= ahead_seq[1];
      end
    end
  end

  // ENTRY CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= '0;
      tail_q      <= '0;
      partial_q   <= 1'b0;
      entry_met_q <= '0;
    end else if (clear_i) begin
      head_q      <= '0;
      tail_q      <= '0;
      partial_q   <= 1'b0;
      entry_met_q <= '0;
    end else begin
      entry_met_q <= met_now;
      head_q      <= head_q + eptr_t'(pop_i) + eptr_t'(pop_two_i);
      if (drop_now) begin
        partial_q <= 1'b0;
        if (DropAll) begin
          tail_q <= head_q;
        end else begin
          tail_q <= tail_q - 1'b1;
        end
      end else begin
        if (push_entry) begin
          tail_q                <= tail_q + 1'b1;
          entry_met_q[tail_idx] <= met_in;
        end
        if (push_entry && !in_beat_i.eop) begin
          partial_q <= 1'b1;
        end else if (end_entry) begin
          partial_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_entry) begin
      entry_meta[tail_idx]  <= in_meta_i;
      entry_seq[tail_idx]   <= in_seq_i;
      entry_start[tail_idx] <= wr_q;
    end
  end

  // BEAT RAM
  // With two read ports the RAM is kept twice, so two beats of one class can be read in a
  // cycle, and two TLPs of one class can start in every beat.
  // Each copy has its own write pointer register, so the pointer that sets the ready of the
  // queue drives no RAM. The copies are read in every cycle, because the stream takes their
  // data only in the cycle after it counted a read, and the count comes too late for the
  // read enable.

  logic [ReadPorts-1:0][StoreW-1:0] port_rdata;
  logic [ReadPorts-1:0][    Aw-1:0] port_waddr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_waddr_q <= '0;
    end else begin
      for (int unsigned port = 0; port < ReadPorts; port++) begin
        if (clear_i) begin
          port_waddr_q[port] <= '0;
        end else if (drop_now) begin
          port_waddr_q[port] <= drop_to[Aw-1:0];
        end else if (push_beat) begin
          port_waddr_q[port] <= port_waddr_q[port] + 1'b1;
        end
      end
    end
  end

  for (genvar port = 0; port < ReadPorts; port++) begin : g_port
    hnt_ram_1r1w #(
        .Depth(Depth),
        .Width(StoreW)
    ) u_ram (
        .clk    (clk),
        .we_i   (push_beat),
        .waddr_i(port_waddr_q[port]),
        .wdata_i(in_beat_i.data[StoreW-1:0]),
        .re_i   (!clear_i),
        .raddr_i(rd_q[Aw-1:0] + Aw'(port)),
        .rdata_o(port_rdata[port])
    );
  end

  // STREAM SLOTS
  // The next two beats are shown from the hold registers and the beats read in the last
  // cycle. Reads run ahead until two beats wait. The count of waiting beats has a register
  // of its own, formed for every take like the others, because the take path of the output
  // stage starts from it and has no time for the sum of the hold and fresh counts.
  logic [       1:0] occupied;
  logic [       1:0] reads;
  logic [StoreW-1:0] fresh    [2];
  logic [StoreW-1:0] view     [2];

  assign fresh[0] = port_rdata[0];
  assign fresh[1] = port_rdata[ReadPorts-1];
  assign occupied = occupied_q;
  assign view[0] = (hold_count_q != '0) ? hold_q[0] : fresh[0];
  assign view[1]  = (hold_count_q == 2'd2) ? hold_q[1] : ((hold_count_q == 2'd1) ? fresh[0] : fresh[1]);

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      beat_valid_o[k]            = (occupied > 2'(k));
      beat_data_o[k]             = '0;
      beat_data_o[k][StoreW-1:0] = view[k];
    end
  end

  // A drop cuts the waiting beats at the drop point, and reads stop there. The outcome of
  // every take count is formed ahead, and the take only selects, because it comes late
  // from the output stage.
  // A take of three never comes. Its entry is formed like the others, so that every
  // index of the selects below is defined.
  logic [3:0][1:0] kept_by;
  logic [3:0][1:0] reads_by;
  logic [3:0][1:0] occupied_by;
  logic [3:0]      trim_by;
  ptr_t [3:0]      cons_by;
  ptr_t [3:0]      rd_by;
  ptr_t            readable;

  assign readable = (drop_now ? drop_to : wr_q) - rd_q;

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      logic [1:0] left;
      ptr_t       room;
      left        = occupied - 2'(k);
      cons_by[k]  = cons_q + ptr_t'(k);
      room        = drop_to - cons_by[k];
      trim_by[k]  = drop_now && (room < ptr_t'(left));
      kept_by[k]  = trim_by[k] ? 2'(room) : left;
      reads_by[k] = 2'd2 - left;
      if (reads_by[k] > 2'(ReadPorts)) begin
        reads_by[k] = 2'(ReadPorts);
      end
      if (ptr_t'(reads_by[k]) > readable) begin
        reads_by[k] = 2'(readable);
      end
      if (clear_i || trim_by[k] || (2'(k) > occupied)) begin
        reads_by[k] = '0;
      end
      rd_by[k] = trim_by[k] ? (cons_by[k] + ptr_t'(kept_by[k])) : (rd_q + ptr_t'(reads_by[k]));
      occupied_by[k] = kept_by[k] + reads_by[k];
    end
  end

  assign reads = reads_by[beat_take_i];


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q         <= '0;
      rd_q         <= '0;
      cons_q       <= '0;
      fresh_q      <= '0;
      hold_count_q <= '0;
      occupied_q   <= '0;
    end else if (clear_i) begin
      wr_q         <= '0;
      rd_q         <= '0;
      cons_q       <= '0;
      fresh_q      <= '0;
      hold_count_q <= '0;
      occupied_q   <= '0;
    end else begin
      if (drop_now) begin
        wr_q <= drop_to;
      end else if (push_beat) begin
        wr_q <= wr_q + 1'b1;
      end

      cons_q       <= cons_by[beat_take_i];
      fresh_q      <= reads;
      hold_count_q <= kept_by[beat_take_i];
      occupied_q   <= occupied_by[beat_take_i];
      rd_q         <= rd_by[beat_take_i];
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take_i == 2'd1) begin
      hold_q[0] <= view[1];
    end else if (beat_take_i == 2'd0) begin
      hold_q[0] <= view[0];
      hold_q[1] <= view[1];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilog_format: off
  in_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i || drop_i || withdraw_i)
    in_valid_i && !in_ready_o && !clear_i && !drop_i
    |=> in_valid_i && $stable({in_beat_i, in_meta_i}));
  // verilog_format: on
  sop_opens :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    push_beat |-> (in_beat_i.sop == !partial_q));
  pop_whole :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    pop_i |-> head_whole_o && !(DropAll && drop_i));
  pop_two_whole :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    pop_two_i |-> pop_i && second_whole_o);
  take_valid :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    (beat_take_i <= occupied) && (beat_take_i != 2'd3));
  take_before_drop :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    drop_now |-> (drop_to - cons_q) >= ptr_t'(beat_take_i));
  take_written :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    (wr_q - cons_q) >= ptr_t'(beat_take_i));
  beats_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_q - cons_q) <= ptr_t'(Depth));
  occupied_sum :
  assert property (@(posedge clk) disable iff (!rst_n) occupied_q == hold_count_q + fresh_q);
  slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_q == cons_q + ptr_t'(occupied)) && (occupied <= 2'd2));
  entries_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= eptr_t'(Entries));
  head_flags_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (any_q == (count != '0)) && (whole_q == (count > eptr_t'(partial_q))));
  head_meta_kept :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    head_any_o |-> (head_meta_q == entry_meta[head_idx]) && (head_seq_q == entry_seq[head_idx]));
  met_flags_kept :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    ((count == '0) || (head_met_q == entry_met_q[head_idx]))
    && ((count < eptr_t'(2)) || (second_met_q == entry_met_q[second_idx])));
  second_flags_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    second_whole_q == (count > (eptr_t'(partial_q) + eptr_t'(1))));
  second_meta_kept :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    (count > eptr_t'(1)) |-> (second_meta_q == entry_meta[second_idx])
                             && (second_seq_q == entry_seq[second_idx]));
`endif

endmodule
