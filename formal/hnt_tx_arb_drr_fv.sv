// Formal harness of the class arbiter: the contract that the ordering proofs assume, and the
// charge of both TLPs chosen in one cycle.
module hnt_tx_arb_drr_fv
  import hnt_pkg::*;
#(
    parameter int unsigned Classes = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            clear_i,
    input logic                            enable_i,
    input logic [Classes-1:0]              cand_i,
    input logic [Classes-1:0][ TlpDwW:0]   size_i,
    input logic [Classes-1:0][Classes-1:0] pair_i,
    input logic [Classes-1:0][ TlpDwW:0]   second_size_i
);

  localparam int unsigned Cw = $clog2(Classes);
  localparam int unsigned DeficitW = TlpDwW + 4;
  localparam logic [Classes-1:0][DeficitW-1:0] Quantum = {
    DeficitW'(32), DeficitW'(160), DeficitW'(32), DeficitW'(160)
  };

  logic          grant;
  logic [Cw-1:0] grant_class;
  logic          second;
  logic [Cw-1:0] second_class;

  hnt_tx_arb_drr #(
      .Classes(Classes)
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

  hnt_tx_arb_drr_props #(
      .Classes(Classes)
  ) u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear_i       (clear_i),
      .enable_i      (enable_i),
      .cand_i        (cand_i),
      .pair_i        (pair_i),
      .grant_o       (grant),
      .grant_class_o (grant_class),
      .second_o      (second),
      .second_class_o(second_class)
  );

  // TLP sizes of the link, 1 to 1,028 DWs
  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      assume ((size_i[c] != '0) && (size_i[c] <= (TlpDwW + 1)'(1028)));
      assume ((second_size_i[c] != '0) && (second_size_i[c] <= (TlpDwW + 1)'(1028)));
    end
  end

  // CHARGES
  // Each TLP chosen is taken off its class deficit in the cycle of the choice: the first
  // after its quantum when the class is newly visited, and a second of the same class on
  // top of it. A second of another class is taken off what the first choice leaves that
  // class (its quantum added when the round passed it).
  logic                                 started_q = 1'b0;
  logic                                 grant_q;
  logic                                 second_q;
  logic [      Cw-1:0]                  grant_class_q;
  logic [      Cw-1:0]                  second_class_q;
  logic [DeficitW-1:0]                  first_expect_q;
  logic [DeficitW-1:0]                  second_expect_q;

  always_ff @(posedge clk) begin
    started_q      <= 1'b1;
    grant_q        <= rst_n && !clear_i && grant;
    second_q       <= rst_n && !clear_i && second;
    grant_class_q  <= grant_class;
    second_class_q <= second_class;
    first_expect_q <= u_dut.deficit_q[grant_class] + (u_dut.stay ? '0 : Quantum[grant_class])
                      - DeficitW'(size_i[grant_class])
                      - ((second && (second_class == grant_class))
                         ? DeficitW'(second_size_i[grant_class]) : '0);
    second_expect_q <= u_dut.deficit_q[second_class]
                       + ((!u_dut.stay && u_dut.passed[second_class]) ? Quantum[second_class] : '0)
                       - DeficitW'(size_i[second_class]);
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (started_q && rst_n && !clear_i) begin
      if (grant_q) begin
        first_charged : assert (u_dut.deficit_q[grant_class_q] == first_expect_q);
      end
      if (second_q && (second_class_q != grant_class_q)) begin
        second_charged : assert (u_dut.deficit_q[second_class_q] == second_expect_q);
      end
    end
  end

  // The signs kept in flops for the choice match the deficits.
  for (genvar c = 0; c < Classes; c++) begin : g_sign
    always_comb begin
      if (started_q && rst_n) begin
        positive_kept : assert (u_dut.positive_q[c] == ($signed(u_dut.deficit_q[c]) > 0));
        room_kept : assert (u_dut.room_q[c] == ($signed(u_dut.deficit_q[c] + Quantum[c]) > 0));
      end
    end
  end

endmodule
