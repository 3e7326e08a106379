// Lane FIFO, two lanes in and two lanes out a cycle, over two flop FIFOs.
module hnt_dll_replay_lanes
  import hnt_dll_pkg::*;
#(
    parameter  int unsigned BankDepth = 16,
    localparam int unsigned Depth     = 2 * BankDepth,
    localparam int unsigned CountW    = $clog2(Depth + 1),
    localparam int unsigned BankCw    = $clog2(BankDepth + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear_i,
    input  logic          [DllLanes-1:0] in_valid_i,
    input  hnt_dll_lane_t [DllLanes-1:0] in_lane_i,
    output hnt_dll_lane_t [DllLanes-1:0] out_lane_o,
    input  logic          [DllLanes-1:0] pop_i,
    output logic          [  CountW-1:0] count_o
);

  // Lane k of a cycle goes to the bank after the one that took lane k-1, so
  // the two heads are always the two oldest lanes.
  logic                                     wr_bank_q;
  logic                                     rd_bank_q;
  logic          [DllLanes-1:0]             bank_push;
  hnt_dll_lane_t [DllLanes-1:0]             bank_in;
  logic          [DllLanes-1:0]             bank_ready;
  logic          [DllLanes-1:0]             bank_valid;
  logic          [DllLanes-1:0]             bank_pop;
  hnt_dll_lane_t [DllLanes-1:0]             bank_out;
  logic          [DllLanes-1:0][BankCw-1:0] bank_count;

  always_comb begin
    bank_push = '0;
    bank_pop  = '0;
    bank_in   = in_lane_i;
    for (int slot = 0; slot < DllLanes; slot++) begin
      if (in_valid_i[slot]) begin
        bank_push[wr_bank_q^slot[0]] = 1'b1;
        bank_in[wr_bank_q^slot[0]]   = in_lane_i[slot];
      end
      if (pop_i[slot]) begin
        bank_pop[rd_bank_q^slot[0]] = 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < DllLanes; bank++) begin : g_bank
    hnt_fifo #(
        .data_t(hnt_dll_lane_t),
        .Depth (BankDepth)
    ) u_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear_i    (clear_i),
        .in_valid_i (bank_push[bank]),
        .in_ready_o (bank_ready[bank]),
        .in_data_i  (bank_in[bank]),
        .out_valid_o(bank_valid[bank]),
        .out_ready_i(bank_pop[bank]),
        .out_data_o (bank_out[bank]),
        .count_o    (bank_count[bank])
    );
  end

  assign out_lane_o[0] = bank_out[rd_bank_q];
  assign out_lane_o[1] = bank_out[!rd_bank_q];
  assign count_o = CountW'(bank_count[0]) + CountW'(bank_count[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_bank_q <= 1'b0;
      rd_bank_q <= 1'b0;
    end else if (clear_i) begin
      wr_bank_q <= 1'b0;
      rd_bank_q <= 1'b0;
    end else begin
      wr_bank_q <= wr_bank_q ^ (^in_valid_i);
      rd_bank_q <= rd_bank_q ^ (^pop_i);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || clear_i); in_is_prefix :
  assert property (in_valid_i[1] |-> in_valid_i[0]);
  pop_is_prefix :
  assert property (pop_i[1] |-> pop_i[0]);
  never_refused :
  assert property ((bank_push & ~bank_ready) == '0);
  pop_only_present :
  assert property ((bank_pop & ~bank_valid) == '0);
  banks_balanced :
  assert property (bank_count[rd_bank_q] == bank_count[!rd_bank_q] ||
                   bank_count[rd_bank_q] == bank_count[!rd_bank_q] + 1'b1);
`endif

endmodule
