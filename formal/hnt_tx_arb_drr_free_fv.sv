// Free-choice stand-in for the deficit round robin, used only by the ordering proofs.
module hnt_tx_arb_drr
  import hnt_pkg::*;
#(
    parameter  int unsigned Classes    = 4,
    parameter  int unsigned QuantumP   = 160,
    parameter  int unsigned QuantumNp  = 32,
    parameter  int unsigned QuantumCpl = 160,
    parameter  int unsigned QuantumMsg = 32,
    localparam int unsigned Cw         = $clog2(Classes)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear_i,
    input  logic                                  enable_i,
    input  logic [Classes-1:0]                    cand_i,
    input  logic [Classes-1:0][TlpDwW:0]          size_i,
    input  logic [Classes-1:0][Classes-1:0]       pair_i,
    input  logic [Classes-1:0][TlpDwW:0]          second_size_i,
    output logic                                  grant_o,
    output logic [     Cw-1:0]                    grant_class_o,
    output logic                                  second_o,
    output logic [     Cw-1:0]                    second_class_o
);

  // The choice is free each cycle, limited only by the contract that the real
  // arbiter is proved to keep: a grant goes to a candidate when enabled, and a
  // second grant to a TLP that may follow the first. The choices rotate out of a
  // register with no reset and no initial value, so every sequence of choices is
  // possible for Span cycles, which is more than any proof depth.
  localparam int unsigned Span = 32;

  logic [Span-1:0][2*Cw+1:0] choice_q;
  logic                      pick_valid;
  logic [    Cw-1:0]         pick;
  logic                      second_valid;
  logic [    Cw-1:0]         second_pick;

  always_ff @(posedge clk) begin
    choice_q <= {choice_q[0], choice_q[Span-1:1]};
  end

  assign {second_valid, second_pick, pick_valid, pick} = choice_q[0];
  assign grant_o        = enable_i && pick_valid && cand_i[pick];
  assign grant_class_o  = pick;
  assign second_o       = grant_o && second_valid && pair_i[pick][second_pick];
  assign second_class_o = second_pick;

endmodule
