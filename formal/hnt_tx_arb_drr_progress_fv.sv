// Formal harness of the class arbiter's progress bound.
module hnt_tx_arb_drr_progress_fv
  import hnt_pkg::*;
#(
    parameter int unsigned Classes = 4,
    parameter int unsigned QuantumP = 160,
    parameter int unsigned QuantumNp = 32,
    parameter int unsigned QuantumCpl = 160,
    parameter int unsigned QuantumMsg = 32,
    parameter int unsigned MaxTlpDw = 1028
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            clear_i,
    input logic                            enable_i,
    input logic [Classes-1:0]              cand_i,
    input logic [Classes-1:0][   TlpDwW:0] size_i,
    input logic [Classes-1:0][Classes-1:0] pair_i,
    input logic [Classes-1:0][   TlpDwW:0] second_size_i
);

  localparam int unsigned Cw = $clog2(Classes);
  localparam int unsigned DeficitW = TlpDwW + 4;
  localparam int unsigned CountW = 32;
  localparam logic [Classes-1:0][CountW-1:0] Share = {
    CountW'(QuantumMsg), CountW'(QuantumCpl), CountW'(QuantumNp), CountW'(QuantumP)
  };
  localparam int unsigned ShareSum = QuantumP + QuantumNp + QuantumCpl + QuantumMsg;

  logic          grant;
  logic [Cw-1:0] grant_class;
  logic          second;
  logic [Cw-1:0] second_class;

  hnt_tx_arb_drr #(
      .Classes   (Classes),
      .QuantumP  (QuantumP),
      .QuantumNp (QuantumNp),
      .QuantumCpl(QuantumCpl),
      .QuantumMsg(QuantumMsg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_i       (clear_i),
      .enable_i      (enable_i),
      .cand_i        (cand_i),
      .size_i        (size_i),
      .pair_i        (pair_i),
      .second_size_i (second_size_i),
      .grant_o       (grant),
      .grant_class_o (grant_class),
      .second_o      (second),
      .second_class_o(second_class)
  );

  // ENVIRONMENT
  // The transmit arbiter offers another class as a second only when that class is a
  // candidate itself.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    for (int unsigned c = 0; c < Classes; c++) begin
      assume ((size_i[c] != '0) && (size_i[c] <= (TlpDwW + 1)'(MaxTlpDw)));
      assume ((second_size_i[c] != '0) && (second_size_i[c] <= (TlpDwW + 1)'(MaxTlpDw)));
      for (int unsigned f = 0; f < Classes; f++) begin
        if (f != c) begin
          assume (!pair_i[f][c] || cand_i[c]);
        end
      end
    end
  end

  // WAIT COUNTS
  // A wait counts the enabled cycles in which the class is a candidate and not chosen, and
  // holds while enable is low, because the arbiter then keeps its state. A run counts them
  // only while enable stays high, as the simulation assertion does.
  logic [Classes-1:0]             served;
  logic [Classes-1:0][CountW-1:0] wait_q;
  logic [Classes-1:0][CountW-1:0] run_q;

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      served[c] = (grant && (grant_class == Cw'(c))) || (second && (second_class == Cw'(c)));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < Classes; c++) begin
      if (!rst_n || clear_i || !cand_i[c] || served[c]) begin
        wait_q[c] <= '0;
      end else if (enable_i) begin
        wait_q[c] <= wait_q[c] + 1'b1;
      end
      if (!rst_n || clear_i || !cand_i[c] || served[c] || !enable_i) begin
        run_q[c] <= '0;
      end else begin
        run_q[c] <= run_q[c] + 1'b1;
      end
    end
  end

  // DEFICIT BOUNDS
  logic [Cw-1:0] cur;
  logic [Classes-1:0][DeficitW-1:0] deficit;

  assign cur     = u_dut.cur_q;
  assign deficit = u_dut.deficit_q;

  function automatic int floor_of(int unsigned c);
    return 1 - int'(MaxTlpDw) - ((MaxTlpDw > Share[c]) ? int'(MaxTlpDw) : int'(Share[c]));
  endfunction

  for (genvar c = 0; c < Classes; c++) begin : g_bounds
    always_comb begin
      if (started_q && rst_n) begin
        positive_kept : assert (u_dut.positive_q[c] == ($signed(deficit[c]) > 0));
        room_kept : assert (u_dut.room_q[c] == ($signed(deficit[c] + DeficitW'(Share[c])) > 0));
        deficit_floor : assert ($signed(deficit[c]) >= DeficitW'(floor_of(c)));
        if (cur == Cw'(c)) begin
          turn_within_quantum : assert ($signed(deficit[c]) < $signed(DeficitW'(Share[c])));
        end else begin
          idle_not_ahead : assert ($signed(deficit[c]) <= 0);
        end
      end
    end
  end

  // PROGRESS
  // The rank bounds the cycles left before the class is chosen: the rest of the current
  // turn, a full quantum for every class still ahead in the round, and one full round for
  // every quantum the class still needs. Every waiting cycle lowers it by at least one, so
  // the wait and the rank together stay within the limit.
  for (genvar c = 0; c < Classes; c++) begin : g_progress
    localparam int unsigned Lap = ShareSum - Share[c];
    localparam int unsigned Rounds = (MaxTlpDw + ((MaxTlpDw > Share[c]) ? MaxTlpDw : Share[c])
                                      - 1) / Share[c];
    localparam int unsigned Limit = (Rounds + 1) * Lap + 1;

    logic [CountW-1:0] ahead;
    logic [CountW-1:0] owed;
    logic [CountW-1:0] rank;

    always_comb begin
      logic open;
      ahead = '0;
      if (cur == Cw'(c)) begin
        ahead = CountW'(Lap + 1);
      end else begin
        if ($signed(deficit[cur]) > 0) begin
          ahead = CountW'($unsigned(deficit[cur]));
        end
        open = 1'b1;
        for (int unsigned step = 1; step < Classes; step++) begin
          logic [Cw-1:0] x;
          x = cur + Cw'(step);
          if (x == Cw'(c)) begin
            open = 1'b0;
          end
          if (open) begin
            ahead = ahead + Share[x];
          end
        end
        ahead = ahead + 1'b1;
      end

      owed = '0;
      for (int unsigned k = 1; k <= Rounds; k++) begin
        if ($signed(deficit[c]) <= -$signed(DeficitW'(k * Share[c]))) begin
          owed = owed + 1'b1;
        end
      end
      rank = ahead + owed * CountW'(Lap);
    end

    always_comb begin
      if (started_q && rst_n) begin
        rank_within_limit : assert (wait_q[c] + rank <= CountW'(Limit));
        run_within_wait : assert (run_q[c] <= wait_q[c]);
        chosen_in_time : assert (wait_q[c] < CountW'(Limit));
        chosen_in_time_enabled : assert (run_q[c] < CountW'(Limit));
        long_wait_chosen : cover (served[c] && (wait_q[c] >= CountW'(8)));
      end
    end
  end

endmodule
