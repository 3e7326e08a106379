// Deficit round robin among the class heads that may be sent.
module hnt_tx_arb_drr
  import hnt_pkg::*;
#(
    parameter int unsigned Classes = 4,
    parameter int unsigned QuantumP = 160,
    parameter int unsigned QuantumNp = 32,
    parameter int unsigned QuantumCpl = 160,
    parameter int unsigned QuantumMsg = 32,
    localparam int unsigned Cw = $clog2(Classes)
) (
    input  logic                            clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal, which is no
    // synchronous use in logic.
    input  logic                            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            clear_i,
    input  logic                            enable_i,
    input  logic [Classes-1:0]              cand_i,
    input  logic [Classes-1:0][   TlpDwW:0] size_i,
    // SECOND TLP BEHIND EACH POSSIBLE FIRST
    // Entry [f][c] is the head of class c, or the second head of class f when c is f.
    input  logic [Classes-1:0][Classes-1:0] pair_i,
    input  logic [Classes-1:0][   TlpDwW:0] second_size_i,
    output logic                            grant_o,
    output logic [     Cw-1:0]              grant_class_o,
    output logic                            second_o,
    output logic [     Cw-1:0]              second_class_o
);

  localparam int unsigned DeficitW = TlpDwW + 4;
  typedef logic signed [DeficitW-1:0] deficit_t;

  localparam deficit_t [Classes-1:0] Quantum = {
    deficit_t'(QuantumMsg), deficit_t'(QuantumCpl), deficit_t'(QuantumNp), deficit_t'(QuantumP)
  };

  logic     [     Cw-1:0] cur_q;
  deficit_t [Classes-1:0] deficit_q;
  deficit_t [Classes-1:0] deficit_d;
  deficit_t [Classes-1:0] topped;
  deficit_t [Classes-1:0] stay_after;
  deficit_t [Classes-1:0] topped_after;
  deficit_t [Classes-1:0] stay_after_two;  // the head and the second head of the class
  deficit_t [Classes-1:0] topped_after_two;
  logic     [Classes-1:0] positive;
  logic     [Classes-1:0] ready;
  logic     [Classes-1:0] positive_q;  // deficit above zero
  logic     [Classes-1:0] room_q;  // deficit above zero with one quantum added
  logic     [Classes-1:0] positive_d;
  logic     [Classes-1:0] room_d;
  logic                   stay;
  logic                   found;
  logic     [     Cw-1:0] next;
  logic     [Classes-1:0] passed;

  // SUMS AHEAD OF THE CHOICE
  // Every deficit a choice can write, a second TLP of the class included, is formed from
  // registers, so the choice only selects.
  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      deficit_t both;
      both                = deficit_t'(size_i[c]) + deficit_t'(second_size_i[c]);
      topped[c]           = deficit_q[c] + Quantum[c];
      stay_after[c]       = deficit_q[c] - deficit_t'(size_i[c]);
      topped_after[c]     = deficit_q[c] + (Quantum[c] - deficit_t'(size_i[c]));
      stay_after_two[c]   = deficit_q[c] - both;
      topped_after_two[c] = deficit_q[c] + (Quantum[c] - both);
      positive[c]         = positive_q[c];
      ready[c]            = cand_i[c] && room_q[c];
    end
  end

  // The signs that the next choice reads are kept in flops beside the deficits. They are
  // formed for every value a choice can write and selected with it.
  function automatic logic above(deficit_t value);
    return (value > 0);
  endfunction

  logic [Classes-1:0] topped_room;
  logic [Classes-1:0] stay_after_positive;
  logic [Classes-1:0] stay_after_room;
  logic [Classes-1:0] topped_after_positive;
  logic [Classes-1:0] topped_after_room;
  logic [Classes-1:0] stay_two_positive;
  logic [Classes-1:0] stay_two_room;
  logic [Classes-1:0] topped_two_positive;
  logic [Classes-1:0] topped_two_room;

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      topped_room[c]           = above(topped[c] + Quantum[c]);
      stay_after_positive[c]   = above(stay_after[c]);
      stay_after_room[c]       = above(stay_after[c] + Quantum[c]);
      topped_after_positive[c] = above(topped_after[c]);
      topped_after_room[c]     = above(topped_after[c] + Quantum[c]);
      stay_two_positive[c]     = above(stay_after_two[c]);
      stay_two_room[c]         = above(stay_after_two[c] + Quantum[c]);
      topped_two_positive[c]   = above(topped_after_two[c]);
      topped_two_room[c]       = above(topped_after_two[c] + Quantum[c]);
    end
  end

  assign stay = cand_i[cur_q] && positive[cur_q];

  // NEXT CLASS IN ROUND-ROBIN ORDER AFTER THE CURRENT ONE
  always_comb begin
    found  = 1'b0;
    next   = cur_q;
    passed = '0;
    for (int unsigned step = 1; step <= Classes; step++) begin
      logic [Cw-1:0] c;
      c = cur_q + Cw'(step);
      if (!found) begin
        if (ready[c]) begin
          found = 1'b1;
          next  = c;
        end else if (step < Classes) begin
          passed[c] = 1'b1;
        end
      end
    end
  end

  assign grant_o       = enable_i && (stay || found);
  assign grant_class_o = stay ? cur_q : next;

  // SECOND CHOICE
  // Behind every possible first class the second is found ahead of the first choice, in
  // round-robin order after that class and the class itself last, and the first choice
  // only selects it. A second needs a class that would be ready for a first choice, so
  // the deficits and not the sizes gate it, and its size is charged like any other.
  logic [Classes-1:0][Classes-1:0] pair_fair;
  logic [Classes-1:0]              second_found;
  logic [Classes-1:0][     Cw-1:0] second_pick;

  always_comb begin
    for (int unsigned f = 0; f < Classes; f++) begin
      for (int unsigned c = 0; c < Classes; c++) begin
        pair_fair[f][c] = pair_i[f][c] && room_q[c];
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < Classes; f++) begin
      second_found[f] = 1'b0;
      second_pick[f]  = Cw'(f);
      for (int unsigned step = 1; step <= Classes; step++) begin
        logic [Cw-1:0] c;
        c = Cw'(f) + Cw'(step);
        if (!second_found[f] && pair_fair[f][c]) begin
          second_found[f] = 1'b1;
          second_pick[f]  = c;
        end
      end
    end
  end

  assign second_o       = grant_o && second_found[grant_class_o];
  assign second_class_o = second_pick[grant_class_o];

  // DEFICIT UPDATE
  // A second TLP of another class is charged on top of what the first choice leaves it.
  logic [Classes-1:0] second_here;
  logic [Classes-1:0] second_same;

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      second_here[c] = second_o && (second_class_o == Cw'(c)) && (grant_class_o != Cw'(c));
      second_same[c] = second_o && (second_class_o == Cw'(c)) && (grant_class_o == Cw'(c));
    end
  end

  always_comb begin
    deficit_d  = deficit_q;
    positive_d = positive_q;
    room_d     = room_q;
    for (int unsigned c = 0; c < Classes; c++) begin
      if (enable_i && stay) begin
        if ((Cw'(c) == cur_q) && second_same[c]) begin
          deficit_d[c]  = stay_after_two[c];
          positive_d[c] = stay_two_positive[c];
          room_d[c]     = stay_two_room[c];
        end else if ((Cw'(c) == cur_q) || second_here[c]) begin
          deficit_d[c]  = stay_after[c];
          positive_d[c] = stay_after_positive[c];
          room_d[c]     = stay_after_room[c];
        end
      end else if (enable_i && found) begin
        if (passed[c]) begin
          // Visited but still short: keep the quantum, or forget a credit of an idle class.
          if (cand_i[c]) begin
            deficit_d[c]  = topped[c];
            positive_d[c] = room_q[c];
            room_d[c]     = topped_room[c];
          end else if (positive_q[c]) begin
            deficit_d[c]  = '0;
            positive_d[c] = 1'b0;
            room_d[c]     = 1'b1;
          end
        end
        if ((Cw'(c) == cur_q) && (next != cur_q) && !cand_i[c] && positive_q[c]) begin
          deficit_d[c]  = '0;
          positive_d[c] = 1'b0;
          room_d[c]     = 1'b1;
        end
        if (second_here[c]) begin
          if (passed[c]) begin
            deficit_d[c]  = topped_after[c];
            positive_d[c] = topped_after_positive[c];
            room_d[c]     = topped_after_room[c];
          end else begin
            deficit_d[c]  = stay_after[c];
            positive_d[c] = stay_after_positive[c];
            room_d[c]     = stay_after_room[c];
          end
        end
        if ((Cw'(c) == next) && second_same[c]) begin
          deficit_d[c]  = topped_after_two[c];
          positive_d[c] = topped_two_positive[c];
          room_d[c]     = topped_two_room[c];
        end else if (Cw'(c) == next) begin
          deficit_d[c]  = topped_after[c];
          positive_d[c] = topped_after_positive[c];
          room_d[c]     = topped_after_room[c];
        end
      end else if (enable_i && (cand_i != '0)) begin
        // Every candidate is still short after its quantum: one round passes without a choice.
        if (cand_i[c]) begin
          deficit_d[c]  = topped[c];
          positive_d[c] = room_q[c];
          room_d[c]     = topped_room[c];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q      <= '0;
      deficit_q  <= '0;
      positive_q <= '0;
      room_q     <= '1;
    end else if (clear_i) begin
      cur_q      <= '0;
      deficit_q  <= '0;
      positive_q <= '0;
      room_q     <= '1;
    end else begin
      deficit_q  <= deficit_d;
      positive_q <= positive_d;
      room_q     <= room_d;
      if (grant_o) begin
        cur_q <= grant_class_o;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [Classes-1:0] positive_now;
  logic [Classes-1:0] room_now;

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      positive_now[c] = (deficit_q[c] > 0);
      room_now[c]     = (deficit_q[c] + Quantum[c] > 0);
    end
  end

  grant_candidate :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    grant_o |-> cand_i[grant_class_o]);
  signs_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (positive_q == positive_now) && (room_q == room_now));
  second_candidate :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    second_o |-> grant_o && pair_i[grant_class_o][second_class_o]);
  work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    enable_i && (cand_i != '0) && (deficit_q[cur_q] > 0) && cand_i[cur_q] |-> grant_o);
  second_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    grant_o && (pair_fair[grant_class_o] != '0) |-> second_o);

  // PROGRESS
  // A candidate class is chosen, first or second, within WaitLimit cycles of enable. The
  // limit allows the deepest deficit that two TLPs of 1,028 DWs leave, one quantum added
  // each time the round passes the class, and a full turn of every other class per round.
  localparam int unsigned MaxTlpDw = 1028;
  localparam int unsigned QuantumSum = QuantumP + QuantumNp + QuantumCpl + QuantumMsg;

  logic [Classes-1:0] served;

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      served[c] = (grant_o && (grant_class_o == Cw'(c))) || (second_o && (second_class_o == Cw'(c)));
    end
  end

  // The progress proof assumes that another class is offered as a second only when it is a
  // candidate. Without that, a class charged as a second can keep a positive deficit after
  // its turn ends.
  for (genvar f = 0; f < Classes; f++) begin : g_pair
    for (genvar c = 0; c < Classes; c++) begin : g_other
      if (f != c) begin : g_check
        second_is_candidate :
        assert property (@(posedge clk) disable iff (!rst_n || clear_i) pair_i[f][c] |-> cand_i[c]);
      end
    end
  end

  for (genvar c = 0; c < Classes; c++) begin : g_progress
    localparam int unsigned Share = int'(Quantum[c]);
    localparam int unsigned Debt = MaxTlpDw + ((MaxTlpDw > Share) ? MaxTlpDw : Share) - 1;
    localparam int unsigned WaitLimit = (Debt / Share + 1) * (QuantumSum - Share) + 1;

    chosen_in_time :
    assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      (enable_i && cand_i[c] && !served[c]) [* WaitLimit - 1] ##1 (enable_i && cand_i[c])
      |-> served[c]);
  end
`endif

endmodule
