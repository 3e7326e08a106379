// Log lines reserved per tag at the grant and released at delivery, and the bank rule.
module hnt_cpl_space
  import hnt_pkg::*;
  import hnt_cpl_pkg::*;
#(
    parameter  int unsigned CountW   = 7,
    parameter  int unsigned NumLines = 512,
    localparam int unsigned Banks    = CplBanks,
    localparam int unsigned BankAw   = CplBankAw
) (
    input logic clk,
    input logic rst_n,
    input logic fn_reset_i,
    // RESERVATION
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the address range of a request takes space
    input hnt_tag_req_t req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic grant_i,
    output logic space_ok_o,
    output logic [CountW-1:0] chunks_o,  // lines of the last grant, a cycle later
    // BANKS
    input logic [Banks-1:0][BankAw:0] bank_free_i,
    input logic [1:0] free_transit_i,
    // DELIVERY
    input logic free_i,
    input logic [CountW-1:0] free_chunks_i
);

  localparam int unsigned FreeW = $clog2(NumLines + 1);
  localparam int unsigned SpanSumW = DmaLenW + 1;
  localparam int unsigned CountBW = BankAw + 1;
  localparam int unsigned BankW = CplBankW;
  localparam int unsigned RankW = CplRankW;
  localparam int unsigned Top = 3;  // drain width less one
  localparam int unsigned SumW = FreeW + 3;  // bounds up to 4 * NumLines
  localparam int unsigned BudW = SumW + 1;  // signed

  // One line per 64-byte chunk of the read's address range. The check
  // compares the last chunk's number, one less than the count, to keep an
  // adder off the ready path.
  /* verilator lint_off UNUSEDSIGNAL */
  // The offset inside the last chunk is not needed
  logic [SpanSumW-1:0] end_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SpanSumW-7:0] last_chunk;
  logic [  CountW-1:0] chunks;
  logic [   FreeW-1:0] free_q;  // a grant is taken off a cycle later
  logic [   FreeW-1:0] unreserved;
  logic                reserve_ok;
  logic                bank_ok;
  logic [  CountW-1:0] granted;
  logic [  CountW-1:0] granted_q;
  logic [  CountW-1:0] released;
  logic [  CountW-1:0] released_q;

  assign end_offset = SpanSumW'(req_i.addr[5:0]) + SpanSumW'(req_i.len) - 1'b1;
  assign last_chunk = end_offset[SpanSumW-1:6];
  assign chunks     = req_i.aborted ? '0 : CountW'(last_chunk + 1'b1);
  assign granted    = grant_i ? chunks : '0;
  assign released   = free_i ? free_chunks_i : '0;
  assign unreserved = free_q - FreeW'(granted_q);
  assign reserve_ok = 32'(last_chunk) < 32'(unreserved);
  assign space_ok_o = req_i.aborted || (reserve_ok && bank_ok);

  // The count takes a grant off a cycle later, which keeps the request port
  // off its adder. The check takes the last grant off first, so it sees them
  // all.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q     <= FreeW'(NumLines);
      granted_q  <= '0;
      released_q <= '0;
    end else if (fn_reset_i) begin
      free_q     <= FreeW'(NumLines);
      granted_q  <= '0;
      released_q <= '0;
    end else begin
      free_q     <= unreserved + FreeW'(released);
      granted_q  <= granted;
      released_q <= released;
    end
  end

  always_ff @(posedge clk) begin
    chunks_o <= chunks;
  end

  // BANK RULE
  // The drain places at most one line per bank and four a cycle. Lines of
  // granted reads that still need a bank must never outrun it, and with the
  // fullest banks drained first that holds while, for every k, the free
  // lines that k cycles can reach (g(k), each bank giving at most k) are at
  // least the lesser of 4k and the lines outstanding. The largest total
  // that passes is the least of S_j + j * (floor(S_j / (4 - j)) + 1), j = 0
  // to 3, where S_j is the sum outside the j fullest banks. Lines read out
  // but still reserved count as outstanding, which costs nothing while the
  // free lines are spread evenly, because the bound is then the free total.
  // The bound takes four cycles, so the grants of those cycles are taken off.
  // Reservations released in the first two are added back, because every
  // line of such a read had been read out before the snapshot, and so was
  // counted as outstanding without needing a bank. Every correction comes
  // from registers, which keeps the request port off these adders.
  logic        [Banks-1:0][  RankW-1:0] bank_rank;
  logic        [  Top-1:0][CountBW-1:0] top;
  logic        [ SumW-1:0]              total;
  logic        [ SumW-1:0]              outstanding;
  logic        [  Top-1:0][CountBW-1:0] s1_top_q;
  logic        [ SumW-1:0]              s1_total_q;
  logic        [ SumW-1:0]              s1_out_q;
  logic        [ SumW-1:0]              s2_total_q;
  logic        [ SumW-1:0]              s2_rest1_q;
  logic        [ SumW-1:0]              s2_rest2_q;
  logic        [ SumW-1:0]              s2_rest3_q;
  logic        [ SumW-1:0]              s2_third_q;
  logic        [ BudW-1:0]              s2_adj_q;
  logic        [ SumW-1:0]              bound;
  logic        [ SumW-1:0]              s3_bound_q;
  logic        [ BudW-1:0]              s3_adj_q;
  logic        [      3:0]              clear_q;  // stages holding a snapshot from a reset
  logic signed [ BudW-1:0]              budget_q;
  logic signed [ BudW-1:0]              limit;

  // Stage 1: the three fullest banks, equal counts ranked by bank number
  always_comb begin
    logic [Banks-1:0][BankW-1:0] number;
    total = '0;
    for (int b = 0; b < Banks; b++) begin
      total     = total + SumW'(bank_free_i[b]);
      number[b] = BankW'(b);
    end
    bank_rank = rank_banks(bank_free_i, '1, '0, number);
    for (int j = 0; j < Top; j++) begin
      top[j] = '0;
      for (int b = 0; b < Banks; b++) begin
        if (bank_rank[b] == RankW'(j)) begin
          top[j] = bank_free_i[b];
        end
      end
    end
    outstanding = total + SumW'(free_transit_i) - SumW'(unreserved);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= '1;
    end else begin
      clear_q <= {clear_q[2:0], fn_reset_i};
    end
  end

  always_ff @(posedge clk) begin
    s1_top_q   <= top;
    s1_total_q <= total;
    s1_out_q   <= outstanding;
  end

  // Stage 2: the sums outside the fullest banks. Division by three is a
  // multiply by 683 / 2048, exact below 2,048.
  always_ff @(posedge clk) begin
    logic [SumW-1:0] rest1;
    logic [SumW-1:0] rest2;
    logic [SumW+11-1:0] product;
    rest1   = s1_total_q - SumW'(s1_top_q[0]);
    rest2   = rest1 - SumW'(s1_top_q[1]);
    product = (SumW + 11)'(rest1) * (SumW + 11)'(683);
    s2_total_q <= s1_total_q;
    s2_rest1_q <= rest1;
    s2_rest2_q <= rest2;
    s2_rest3_q <= rest2 - SumW'(s1_top_q[2]);
    s2_third_q <= SumW'(product >> 11);
    s2_adj_q   <= BudW'(s1_out_q) + BudW'(granted_q) - BudW'(released_q);
  end

  // Stage 3: the least candidate
  always_comb begin
    logic [SumW-1:0] cand1;
    logic [SumW-1:0] cand2;
    logic [SumW-1:0] cand3;
    cand1 = s2_rest1_q + s2_third_q + 1'b1;
    cand2 = s2_rest2_q + {s2_rest2_q[SumW-1:1], 1'b0} + SumW'(2);
    cand3 = (s2_rest3_q << 2) + SumW'(3);
    bound = s2_total_q;
    if (cand1 < bound) begin
      bound = cand1;
    end
    if (cand2 < bound) begin
      bound = cand2;
    end
    if (cand3 < bound) begin
      bound = cand3;
    end
  end

  always_ff @(posedge clk) begin
    s3_bound_q <= bound;
    s3_adj_q   <= s2_adj_q + BudW'(granted_q) - BudW'(released_q);
  end

  // Stage 4: the budget. After a reset every line is free and none is
  // outstanding, so the budget is the whole log less the grants since.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_q <= BudW'(NumLines);
    end else if (fn_reset_i) begin
      budget_q <= BudW'(NumLines);
    end else if (clear_q[2:0] != '0) begin
      budget_q <= budget_q - BudW'(granted_q);
    end else begin
      budget_q <= BudW'(s3_bound_q) - s3_adj_q - BudW'(granted_q);
    end
  end

  // The grant of the last cycle is taken off here
  assign limit   = budget_q - $signed(BudW'(granted_q));
  assign bank_ok = limit > $signed(BudW'(last_chunk));

  // ASSERTIONS
`ifndef SYNTHESIS
  free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) unreserved <= FreeW'(NumLines));
  grant_fits :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    grant_i |-> FreeW'(chunks) <= unreserved);

  // Lines held in banks all belong to reserved reads
  outstanding_covered :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    32'(total) + 32'(free_transit_i) >= 32'(unreserved));

  // Reference bound, found by stepping k from 1 until g(k) falls below 4k
  function automatic int most_lines(logic [Banks-1:0][BankAw:0] counts);
    for (int k = 1; k <= 2 * NumLines; k++) begin
      int reach;
      reach = 0;
      for (int b = 0; b < Banks; b++) begin
        reach += (int'(counts[b]) < k) ? int'(counts[b]) : k;
      end
      if (reach < 4 * k) begin
        return reach;
      end
    end
    return 4 * NumLines;
  endfunction

  // Lines outstanding, releases, grants and bank counts of the last four
  // cycles, index 0 the last
  localparam int unsigned Depth = 4;

  int                         past_out     [Depth];
  int                         past_released[Depth];
  int                         past_granted [Depth];
  logic [Banks-1:0][BankAw:0] past_free    [Depth];
  logic [Depth-1:0]           past_clear;
  int                         need;

  always_ff @(posedge clk) begin
    past_out[0]      <= int'(outstanding);
    past_released[0] <= int'(released);
    past_granted[0]  <= int'(granted);
    past_free[0]     <= bank_free_i;
    past_clear[0]    <= fn_reset_i || !rst_n;
    for (int i = 1; i < Depth; i++) begin
      past_out[i]      <= past_out[i-1];
      past_released[i] <= past_released[i-1];
      past_granted[i]  <= past_granted[i-1];
      past_free[i]     <= past_free[i-1];
      past_clear[i]    <= past_clear[i-1];
    end
  end

  // The stage-3 bound matches the reference for the snapshot two cycles ago
  bound_is_reference :
  assert property (@(posedge clk) disable iff (!rst_n || clear_q != '0) int'(bound) == most_lines(
      past_free[1]
  ));

  // A grant keeps the lines outstanding four cycles ago, less two cycles of
  // releases and with every grant since, within the reference bound of the
  // banks as they were then
  assign need = past_out[3] - past_released[3] - past_released[2] + past_granted[3] +
      past_granted[2] + past_granted[1] + past_granted[0] + int'(chunks);

  grant_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i || past_clear != '0)
    grant_i && !req_i.aborted |-> need <= most_lines(
      past_free[3]
  ));
`endif

endmodule
