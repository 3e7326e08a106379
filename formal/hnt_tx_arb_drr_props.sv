// Contract of the class arbiter that the free-choice stand-in relies on.
module hnt_tx_arb_drr_props #(
    parameter  int unsigned Classes = 4,
    localparam int unsigned Cw      = $clog2(Classes)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            clear_i,
    input logic                            enable_i,
    input logic [Classes-1:0]              cand_i,
    input logic [Classes-1:0][Classes-1:0] pair_i,
    input logic                            grant_o,
    input logic [     Cw-1:0]              grant_class_o,
    input logic                            second_o,
    input logic [     Cw-1:0]              second_class_o
);

  grant_contract :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    !grant_o || (enable_i && cand_i[grant_class_o]));
  second_contract :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    !second_o || (grant_o && pair_i[grant_class_o][second_class_o]));

endmodule
