// Line write buffer, free-line lists per bank and the line chain of each tag.
module hnt_cpl_store
  import hnt_pkg::*;
#(
    parameter  int unsigned CountW   = 7,
    parameter  int unsigned BufDepth = 16,
    parameter  int unsigned DrainMax = 4,
    localparam int unsigned Banks    = 8,
    localparam int unsigned BankW    = $clog2(Banks),
    localparam int unsigned BankAw   = 6,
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
    input  logic  [   Banks-1:0]             rd_busy_i,
    input  logic                             rd_free_i,
    input  logic  [  LineAw-1:0]             rd_free_line_i,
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

  // A tag is not granted again while a line of its earlier read waits here,
  // so a line left by a failed read is never chained into the next one
  always_comb begin
    logic [PtrW-1:0] used;
    used         = tail_q - head_q;
    query_held_o = 1'b0;
    for (int i = 0; i < BufDepth; i++) begin
      if (PtrW'(i) < used && buf_entry_q[BufAw'(head_q+PtrW'(i))].tag == query_tag_i) begin
        query_held_o = 1'b1;
      end
    end
  end

  // FREE LINES
  // Each bank keeps a bitmap of its free lines and a registered pick, so one
  // line per bank can be taken every cycle.
  function automatic logic [2*InGroupW+1:0] lowest_two8(logic [GroupW-1:0] bits);
    logic [InGroupW-1:0] first;
    logic [InGroupW-1:0] second;
    logic [  GroupW-1:0] rest;
    first  = '0;
    second = '0;
    for (int b = GroupW - 1; b >= 0; b--) begin
      if (bits[b]) begin
        first = InGroupW'(b);
      end
    end
    rest        = bits;
    rest[first] = 1'b0;
    for (int b = GroupW - 1; b >= 0; b--) begin
      if (rest[b]) begin
        second = InGroupW'(b);
      end
    end
    return {|bits, first, |rest, second};
  endfunction

  logic [Banks-1:0][(1<<BankAw)-1:0] free_q;
  logic [Banks-1:0][     BankAw-1:0] pick_q;
  logic [Banks-1:0]                  pick_valid_q;
  logic [Banks-1:0]                  pick_ok;
  logic [Banks-1:0]                  take;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      pick_ok[b] = pick_valid_q[b] && free_q[b][pick_q[b]];
    end
  end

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
      for (int g = 0; g < Groups; g++) begin
        {group_any[g], group_first[g], group_two[g], group_second[g]} =
            lowest_two8(free_q[b][g*GroupW+:GroupW]);
      end
      {first_any, first_group, second_any, second_group} = lowest_two8(group_any);
      first_free = {first_any, GroupIdxW'(first_group), group_first[first_group]};
      if (group_two[first_group]) begin
        second_free = {1'b1, GroupIdxW'(first_group), group_second[first_group]};
      end else begin
        second_free = {second_any, GroupIdxW'(second_group), group_first[second_group]};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_q[b]       <= '1;
        pick_q[b]       <= '0;
        pick_valid_q[b] <= 1'b1;
      end else if (fn_reset_i) begin
        free_q[b]       <= '1;
        pick_q[b]       <= '0;
        pick_valid_q[b] <= 1'b1;
      end else begin
        if (take[b]) begin
          free_q[b][pick_q[b]] <= 1'b0;
        end
        if (rd_free_i && rd_free_line_i[BankW-1:0] == BankW'(b)) begin
          free_q[b][rd_free_line_i[LineAw-1:BankW]] <= 1'b1;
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

  // DRAIN
  // Up to DrainMax final lines leave in buffer order each cycle, each to a
  // bank with a free line that is not being read. A line whose read has
  // failed or ended is dropped without a bank.
  logic   [   BankW-1:0]             rr_q;
  logic   [DrainMax-1:0]             go;
  logic   [DrainMax-1:0]             keep;
  logic   [DrainMax-1:0][ BankW-1:0] go_bank;
  logic   [DrainMax-1:0][LineAw-1:0] go_line;
  entry_t [DrainMax-1:0]             go_entry;
  logic   [DrainMax-1:0][ BufAw-1:0] go_idx;
  logic   [    PtrW-1:0]             ready_count;

  assign ready_count = commit_q - head_q;

  always_comb begin
    logic [Banks-1:0] used;
    logic             stop;
    used    = '0;
    stop    = fn_reset_i;
    drained = '0;
    take    = '0;
    for (int k = 0; k < DrainMax; k++) begin
      logic found;
      go_idx[k]   = BufAw'(head_q + PtrW'(k));
      go_entry[k] = buf_entry_q[go_idx[k]];
      keep[k]     = live_i[go_entry[k].tag] && !failed_i[go_entry[k].tag];
      go[k]       = 1'b0;
      go_bank[k]  = '0;
      found       = 1'b0;
      for (int step = Banks - 1; step >= 0; step--) begin
        logic [BankW-1:0] b;
        b = rr_q + BankW'(step);
        if (pick_ok[b] && !rd_busy_i[b] && !used[b]) begin
          found      = 1'b1;
          go_bank[k] = b;
        end
      end
      go_line[k] = {pick_q[go_bank[k]], go_bank[k]};
      if (!stop && PtrW'(k) < ready_count && (!keep[k] || found)) begin
        go[k]   = 1'b1;
        drained = drained + 1'b1;
        if (keep[k]) begin
          used[go_bank[k]] = 1'b1;
          take[go_bank[k]] = 1'b1;
        end
      end else begin
        stop = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (go[0] && keep[0]) begin
      rr_q <= go_bank[0] + 1'b1;
    end
  end

  always_comb begin
    bank_we_o    = '0;
    bank_addr_o  = '0;
    bank_wdata_o = '0;
    for (int k = 0; k < DrainMax; k++) begin
      if (go[k] && keep[k]) begin
        bank_we_o[go_bank[k]]    = 1'b1;
        bank_addr_o[go_bank[k]]  = pick_q[go_bank[k]];
        bank_wdata_o[go_bank[k]] = buf_data_q[go_idx[k]];
      end
    end
  end

  // LINE CHAINS
  // The lines of a tag are written in host address order, so the n-th line
  // chained to a tag holds the n-th 64-byte chunk of its read.
  logic [NumTags-1:0][LineAw-1:0] last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linked_o <= '0;
    end else begin
      // the last line of a tag in the group writes the count of them all
      for (int k = 0; k < DrainMax; k++) begin
        if (go[k] && keep[k]) begin
          logic [CountW-1:0] lines;
          lines = CountW'(1);
          for (int j = 0; j < k; j++) begin
            if (go[j] && keep[j] && go_entry[j].tag == go_entry[k].tag) begin
              lines = lines + 1'b1;
            end
          end
          linked_o[go_entry[k].tag] <= linked_o[go_entry[k].tag] + lines;
        end
      end
      if (alloc_i) begin
        linked_o[alloc_tag_i] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < DrainMax; k++) begin
      if (go[k] && keep[k]) begin
        logic              chained;
        logic [LineAw-1:0] prev_line;
        chained   = 1'b0;
        prev_line = last_q[go_entry[k].tag];
        for (int j = 0; j < k; j++) begin
          if (go[j] && keep[j] && go_entry[j].tag == go_entry[k].tag) begin
            chained   = 1'b1;
            prev_line = go_line[j];
          end
        end
        last_q[go_entry[k].tag] <= go_line[k];
        if (!chained && linked_o[go_entry[k].tag] == '0) begin
          first_o[go_entry[k].tag] <= go_line[k];
        end else begin
          next_o[prev_line] <= go_line[k];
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

  buffer_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i) 32'(next_count) <= BufDepth);
  commit_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(ready_count) <= 32'(used_count) && 32'(pending_count) <= 32'(used_count));
  write_not_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_we_o & rd_busy_i) == '0);
  for (genvar b = 0; b < Banks; b++) begin : g_take
    take_is_free :
    assert property (@(posedge clk) disable iff (!rst_n) take[b] |-> free_q[b][pick_q[b]]);
    free_was_used :
    assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
      rd_free_i && rd_free_line_i[BankW-1:0] == BankW'(b) |->
      !free_q[b][rd_free_line_i[LineAw-1:BankW]]);
  end
`endif

endmodule
