// Line write buffer, free-line lists per bank and the line chain of each tag.
module hnt_cpl_store
  import hnt_pkg::*;
  import hnt_cpl_pkg::*;
#(
    parameter  int unsigned CountW   = 7,
    parameter  int unsigned BufDepth = 16,
    parameter  int unsigned DrainMax = 4,
    localparam int unsigned Banks    = CplBanks,
    localparam int unsigned BankW    = CplBankW,
    localparam int unsigned BankAw   = CplBankAw,
    localparam int unsigned LineAw   = BankAw + BankW,
    localparam int unsigned NumLines = 1 << LineAw
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             fn_reset_i,
    // LINE WRITES
    input  logic                             rewind_i,
    input  logic  [   Lanes-1:0]             commit_i,
    input  logic  [ 2*Lanes-1:0]             slot_valid_i,
    input  tag_t  [ 2*Lanes-1:0]             slot_tag_i,
    input  beat_t [ 2*Lanes-1:0]             slot_data_i,
    // TAG STATE
    input  logic                             alloc_i,
    input  tag_t                             alloc_tag_i,
    input  logic  [ NumTags-1:0]             live_i,
    input  logic  [ NumTags-1:0]             failed_i,
    input  tag_t                             query_tag_i,
    output logic                             query_held_o,    // a line of the tag waits
    // BANK WRITES AND LINE READS
    input  logic  [   Banks-1:0]             rd_busy_next_i,  // banks read in the next cycle
    input  logic                             rd_free_i,
    input  logic  [  LineAw-1:0]             rd_free_line_i,
    output logic  [   Banks-1:0][  BankAw:0] bank_free_o,     // free lines the drain can take
    output logic  [         1:0]             free_transit_o,  // lines read, not yet counted
    output logic  [   Banks-1:0]             bank_we_o,
    output logic  [   Banks-1:0][BankAw-1:0] bank_addr_o,
    output beat_t [   Banks-1:0]             bank_wdata_o,
    // LINE CHAINS
    output logic  [ NumTags-1:0][LineAw-1:0] first_o,
    output logic  [ NumTags-1:0][CountW-1:0] linked_o,
    output logic  [NumLines-1:0][LineAw-1:0] next_o
);

  localparam int unsigned BufAw = $clog2(BufDepth);
  localparam int unsigned PtrW = BufAw + 1;
  localparam int unsigned Slots = 2 * Lanes;
  localparam int unsigned GroupW = 8;
  localparam int unsigned Groups = (1 << BankAw) / GroupW;
  localparam int unsigned GroupIdxW = $clog2(Groups);
  localparam int unsigned InGroupW = $clog2(GroupW);

  typedef struct packed {tag_t tag;} entry_t;

  // WRITE BUFFER
  // Lines of a completion wait here until its end, and are dropped if it is
  // nullified or malformed. Lane 0 ends or continues the open completion,
  // lane 1 starts one.
  beat_t  [BufDepth-1:0]           buf_data_q;
  entry_t [BufDepth-1:0]           buf_entry_q;
  logic   [    PtrW-1:0]           head_q;
  logic   [    PtrW-1:0]           commit_q;
  logic   [    PtrW-1:0]           tail_q;
  logic   [    PtrW-1:0]           base;
  logic   [   Slots-1:0][PtrW-1:0] slot_pos;
  logic   [    PtrW-1:0]           after0;
  logic   [    PtrW-1:0]           after1;
  logic   [    PtrW-1:0]           drained;

  always_comb begin
    logic [PtrW-1:0] pos;
    base = rewind_i ? commit_q : tail_q;
    pos  = base;
    for (int slot = 0; slot < Slots; slot++) begin
      slot_pos[slot] = pos;
      pos            = pos + PtrW'(slot_valid_i[slot]);
      if (slot == 1) begin
        after0 = pos;
      end
    end
    after1 = pos;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      commit_q <= '0;
      tail_q   <= '0;
    end else if (fn_reset_i) begin
      head_q   <= '0;
      commit_q <= '0;
      tail_q   <= '0;
    end else begin
      head_q <= head_q + drained;
      tail_q <= after1;
      if (commit_i[1]) begin
        commit_q <= after1;
      end else if (commit_i[0]) begin
        commit_q <= after0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_valid_i[slot]) begin
        buf_data_q[BufAw'(slot_pos[slot])]      <= slot_data_i[slot];
        buf_entry_q[BufAw'(slot_pos[slot])].tag <= slot_tag_i[slot];
      end
    end
  end

  // FREE LINES
  // Each bank keeps a bitmap of its free lines and a registered pick, so one
  // line per bank can be taken every cycle.
  logic [ Banks-1:0][(1<<BankAw)-1:0] free_q;
  logic [ Banks-1:0][     BankAw-1:0] pick_q;
  logic [ Banks-1:0]                  pick_valid_q;
  logic [ Banks-1:0][       BankAw:0] count_q;  // as count, before the last takes
  logic [ Banks-1:0][       BankAw:0] count;  // free lines as the pick sees them
  logic [ Banks-1:0]                  take;
  logic [ Banks-1:0]                  take_q;
  logic                               rd_free_q;  // lines read go back a cycle later
  logic [LineAw-1:0]                  rd_free_line_q;
  logic                               rd_count_q;  // and are counted a cycle after that
  logic [ BankW-1:0]                  rd_count_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_free_q  <= 1'b0;
      rd_count_q <= 1'b0;
    end else begin
      rd_free_q  <= rd_free_i && !fn_reset_i;
      rd_count_q <= rd_free_q && !fn_reset_i;
    end
  end

  always_ff @(posedge clk) begin
    rd_free_line_q  <= rd_free_line_i;
    rd_count_bank_q <= rd_free_line_q[BankW-1:0];
  end

  assign free_transit_o = 2'(rd_free_q) + 2'(rd_count_q);

  for (genvar b = 0; b < Banks; b++) begin : g_free
    logic [  Groups-1:0][InGroupW-1:0] group_first;
    logic [  Groups-1:0][InGroupW-1:0] group_second;
    logic [  Groups-1:0]               group_any;
    logic [  Groups-1:0]               group_two;
    logic [InGroupW-1:0]               first_group;
    logic [InGroupW-1:0]               second_group;
    logic                              first_any;
    logic                              second_any;
    logic [    BankAw:0]               first_free;
    logic [    BankAw:0]               second_free;

    always_comb begin
      lowest_two_t in_group;
      lowest_two_t of_groups;
      for (int g = 0; g < Groups; g++) begin
        in_group        = lowest_two(PickW'(free_q[b][g*GroupW+:GroupW]));
        group_any[g]    = in_group.any;
        group_first[g]  = InGroupW'(in_group.first);
        group_two[g]    = in_group.two;
        group_second[g] = InGroupW'(in_group.second);
      end
      of_groups    = lowest_two(PickW'(group_any));
      first_any    = of_groups.any;
      first_group  = GroupIdxW'(of_groups.first);
      second_any   = of_groups.two;
      second_group = GroupIdxW'(of_groups.second);
      first_free = {first_any, GroupIdxW'(first_group), group_first[first_group]};
      if (group_two[first_group]) begin
        second_free = {1'b1, GroupIdxW'(first_group), group_second[first_group]};
      end else begin
        second_free = {second_any, GroupIdxW'(second_group), group_first[second_group]};
      end
    end

    // The count follows the pick, which sees a line freed to the bitmap a
    // cycle after it lands there. The register takes the drain's takes a
    // cycle late, which keeps the drain choice off its adder, and the count
    // that the ranking and the bank rule read takes them off again.
    assign count[b] = count_q[b] - (BankAw + 1)'(take_q[b]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_q[b]       <= '1;
        pick_q[b]       <= '0;
        pick_valid_q[b] <= 1'b1;
        count_q[b]      <= (BankAw + 1)'(1 << BankAw);
      end else if (fn_reset_i) begin
        free_q[b]       <= '1;
        pick_q[b]       <= '0;
        pick_valid_q[b] <= 1'b1;
        count_q[b]      <= (BankAw + 1)'(1 << BankAw);
      end else begin
        count_q[b] <= count[b] + (BankAw + 1)'(rd_count_q && rd_count_bank_q == BankW'(b));
        if (take[b]) begin
          free_q[b][pick_q[b]] <= 1'b0;
        end
        if (rd_free_q && rd_free_line_q[BankW-1:0] == BankW'(b)) begin
          free_q[b][rd_free_line_q[LineAw-1:BankW]] <= 1'b1;
        end
        if (take[b] && first_free[BankAw] && first_free[BankAw-1:0] == pick_q[b]) begin
          pick_q[b]       <= second_free[BankAw-1:0];
          pick_valid_q[b] <= second_free[BankAw];
        end else begin
          pick_q[b]       <= first_free[BankAw-1:0];
          pick_valid_q[b] <= first_free[BankAw];
        end
      end
    end
  end

  assign bank_free_o = count;

  // DRAIN
  // Up to DrainMax final lines leave in buffer order each cycle. A line of a
  // read that is live and has not failed takes a free line, each in another
  // bank, and a line of any other read is dropped without one. The banks
  // with the most free lines are taken first, because the grant rule counts
  // on that choice. Among equal counts a bank that the reader leaves alone in
  // the next cycle comes first, then the round robin. A bank that the reader
  // needs is still taken when it is among the fullest, and the read waits.
  localparam int unsigned RankW = CplRankW;
  localparam int unsigned DrainIdxW = $clog2(DrainMax);

  logic   [   BankW-1:0]             rr_q;
  logic   [   Banks-1:0]             avail;
  logic   [   Banks-1:0][ BankW-1:0] order;  // position counted from rr_q
  logic   [   Banks-1:0][ RankW-1:0] rank;
  logic   [   RankW-1:0]             navail;
  logic   [    PtrW-1:0]             ready_count;
  beat_t  [DrainMax-1:0]             head_data;
  entry_t [DrainMax-1:0]             head_entry;
  logic   [DrainMax-1:0]             head_keep;
  logic   [DrainMax-1:0][ RankW-1:0] kept_before;  // kept lines ahead in the buffer
  logic   [DrainMax-1:0]             go;
  logic   [DrainMax-1:0]             go_keep;
  logic   [   RankW-1:0]             nkept;
  logic   [DrainMax-1:0][LineAw-1:0] go_line;
  logic   [   Banks-1:0][ RankW-1:0] source;  // entry that each bank writes

  assign ready_count = commit_q - head_q;

  // Bank ranks
  always_comb begin
    navail = '0;
    for (int b = 0; b < Banks; b++) begin
      avail[b] = pick_valid_q[b] && !fn_reset_i;
      order[b] = BankW'(b) - rr_q;
      navail   = navail + RankW'(avail[b]);
    end
    rank = rank_banks(count, avail, rd_busy_next_i, order);
  end

  // Lines leaving
  always_comb begin
    logic [RankW-1:0] kept;
    kept = '0;
    for (int k = 0; k < DrainMax; k++) begin
      head_data[k] = buf_data_q[BufAw'(head_q+PtrW'(k))];
      head_entry[k] = buf_entry_q[BufAw'(head_q+PtrW'(k))];
      head_keep[k] = live_i[head_entry[k].tag] && !failed_i[head_entry[k].tag];
      kept_before[k] = kept;
      go[k] = PtrW'(k) < ready_count && kept + RankW'(head_keep[k]) <= navail && !fn_reset_i;
      go_keep[k] = go[k] && head_keep[k];
      kept = kept + RankW'(head_keep[k]);
    end
    drained = '0;
    nkept   = '0;
    for (int k = 0; k < DrainMax; k++) begin
      drained = drained + PtrW'(go[k]);
      nkept   = nkept + RankW'(go_keep[k]);
    end
    for (int k = 0; k < DrainMax; k++) begin
      go_line[k] = '0;
    end
    for (int b = 0; b < Banks; b++) begin
      take[b]   = avail[b] && rank[b] < nkept;
      source[b] = '0;
      for (int k = 0; k < DrainMax; k++) begin
        if (go_keep[k] && kept_before[k] == rank[b]) begin
          source[b] = RankW'(k);
        end
        if (avail[b] && rank[b] == kept_before[k]) begin
          go_line[k] = {pick_q[b], BankW'(b)};
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q   <= '0;
      take_q <= '0;
    end else begin
      rr_q   <= rr_q + 1'b1;
      take_q <= take;
    end
  end

  assign bank_we_o = take_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      bank_addr_o[b]  <= pick_q[b];
      bank_wdata_o[b] <= head_data[source[b][DrainIdxW-1:0]];
    end
  end

  // LINE CHAINS
  // A cycle after the drain each kept line is chained to its tag. The lines
  // of a tag arrive in host address order, so the n-th line chained holds the
  // n-th 64-byte chunk of its read. The tag state is looked up at the drain. A read that
  // fails in between may still get the line, which is safe because the
  // reader counts a failed read's lines at least three cycles after its
  // failure shows, and the count includes such a line two cycles after the
  // drain.
  logic   [DrainMax-1:0]             ch_valid_q;
  entry_t [DrainMax-1:0]             ch_entry_q;
  logic   [DrainMax-1:0][LineAw-1:0] ch_line_q;
  logic   [DrainMax-1:0]             keep;
  logic   [ NumTags-1:0][LineAw-1:0] last_q;
  logic   [ NumTags-1:0]             has_line_q;
  logic   [DrainMax-1:0]             c2_valid_q;
  logic   [DrainMax-1:0]             c2_first_q;
  tag_t   [DrainMax-1:0]             c2_tag_q;
  logic   [DrainMax-1:0][LineAw-1:0] c2_line_q;
  logic   [DrainMax-1:0][LineAw-1:0] c2_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_valid_q <= '0;
    end else begin
      ch_valid_q <= go_keep & {DrainMax{!fn_reset_i}};
    end
  end

  always_ff @(posedge clk) begin
    ch_entry_q <= head_entry;
    ch_line_q  <= go_line;
  end

  always_comb begin
    for (int k = 0; k < DrainMax; k++) begin
      keep[k] = ch_valid_q[k] && !fn_reset_i;
    end
  end

  // A tag is not granted again while a line of its earlier read waits in the
  // buffer or to be chained, so such a line is never chained into the next one
  always_comb begin
    logic [PtrW-1:0] used;
    used         = tail_q - head_q;
    query_held_o = 1'b0;
    for (int i = 0; i < BufDepth; i++) begin
      if (PtrW'(i) < used && buf_entry_q[BufAw'(head_q+PtrW'(i))].tag == query_tag_i) begin
        query_held_o = 1'b1;
      end
    end
    for (int k = 0; k < DrainMax; k++) begin
      if ((ch_valid_q[k] && ch_entry_q[k].tag == query_tag_i) ||
          (c2_valid_q[k] && c2_tag_q[k] == query_tag_i)) begin
        query_held_o = 1'b1;
      end
    end
  end

  // The link of each kept line is worked out here and written in the next
  // cycle, which keeps the lookup of the tag's last line off the decode of
  // the link. The count that the reader sees moves with the links.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_line_q <= '0;
      c2_valid_q <= '0;
    end else begin
      c2_valid_q <= keep;
      for (int k = 0; k < DrainMax; k++) begin
        if (keep[k]) begin
          has_line_q[ch_entry_q[k].tag] <= 1'b1;
        end
      end
      if (alloc_i) begin
        has_line_q[alloc_tag_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < DrainMax; k++) begin
      logic              chained;
      logic [LineAw-1:0] prev_line;
      chained   = 1'b0;
      prev_line = last_q[ch_entry_q[k].tag];
      for (int j = 0; j < k; j++) begin
        if (keep[j] && ch_entry_q[j].tag == ch_entry_q[k].tag) begin
          chained   = 1'b1;
          prev_line = ch_line_q[j];
        end
      end
      c2_first_q[k] <= !chained && !has_line_q[ch_entry_q[k].tag];
      c2_prev_q[k]  <= prev_line;
      c2_tag_q[k]   <= ch_entry_q[k].tag;
      c2_line_q[k]  <= ch_line_q[k];
      if (keep[k]) begin
        last_q[ch_entry_q[k].tag] <= ch_line_q[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linked_o <= '0;
    end else begin
      // the last line of a tag in the group writes the count of them all
      for (int k = 0; k < DrainMax; k++) begin
        if (c2_valid_q[k]) begin
          logic [CountW-1:0] lines;
          lines = CountW'(1);
          for (int j = 0; j < k; j++) begin
            if (c2_valid_q[j] && c2_tag_q[j] == c2_tag_q[k]) begin
              lines = lines + 1'b1;
            end
          end
          linked_o[c2_tag_q[k]] <= linked_o[c2_tag_q[k]] + lines;
        end
      end
      if (alloc_i) begin
        linked_o[alloc_tag_i] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < DrainMax; k++) begin
      if (c2_valid_q[k]) begin
        if (c2_first_q[k]) begin
          first_o[c2_tag_q[k]] <= c2_line_q[k];
        end else begin
          next_o[c2_prev_q[k]] <= c2_line_q[k];
        end
      end
    end
  end


  // ASSERTIONS
`ifndef SYNTHESIS
  logic [PtrW-1:0] used_count;
  logic [PtrW-1:0] pending_count;
  logic [PtrW-1:0] next_count;

  assign used_count    = tail_q - head_q;
  assign pending_count = tail_q - commit_q;
  assign next_count    = after1 - head_q;

  for (genvar k = 0; k < DrainMax; k++) begin : g_keep
    kept_line_live :
    assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
      keep[k] |-> live_i[ch_entry_q[k].tag]);
  end

  buffer_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i) 32'(next_count) <= BufDepth);
  commit_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(ready_count) <= 32'(used_count) && 32'(pending_count) <= 32'(used_count));
  // The grant rule leaves enough banks for every line that is ready
  drain_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    32'(drained) == ((32'(ready_count) < DrainMax) ? 32'(ready_count) : DrainMax));
  for (genvar b = 0; b < Banks; b++) begin : g_take
    take_rank_in_drain :
    assert property (@(posedge clk) disable iff (!rst_n) take[b] |-> 32'(rank[b]) < DrainMax);
    count_is_pick :
    assert property (@(posedge clk) disable iff (!rst_n) (count[b] != '0) == pick_valid_q[b]);
    count_is_bitmap :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(count[b]) + 32'(rd_count_q && rd_count_bank_q == BankW'(b)) == $countones(
        free_q[b]
    ));
    take_is_free :
    assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
      take[b] |-> free_q[b][pick_q[b]]);
    free_was_used :
    assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
      rd_free_q && rd_free_line_q[BankW-1:0] == BankW'(b) |->
      !free_q[b][rd_free_line_q[LineAw-1:BankW]]);
  end
`endif

endmodule
