// Lane FIFO, two lanes in and two lanes out a cycle, over two flop FIFOs.
module hnt_dll_replay_lanes
  import hnt_dll_pkg::*;
#(
    parameter  int unsigned Banks     = 2,
    parameter  int unsigned BankDepth = 16,
    localparam int unsigned Depth     = Banks * BankDepth,
    localparam int unsigned CountW    = $clog2(Depth + 1),
    localparam int unsigned BankCw    = $clog2(BankDepth + 1),
    localparam int unsigned BankW     = $clog2(Banks)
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

  // Lanes go to the banks in turn, so the heads of the next banks in turn
  // are always the oldest lanes. Banks keep each flop array under the
  // synthesis memory limit.
  logic          [BankW-1:0]             wr_bank_q;
  logic          [BankW-1:0]             rd_bank_q;
  logic          [Banks-1:0]             bank_push;
  hnt_dll_lane_t [Banks-1:0]             bank_in;
  logic          [Banks-1:0]             bank_ready;
  logic          [Banks-1:0]             bank_valid;
  logic          [Banks-1:0]             bank_pop;
  hnt_dll_lane_t [Banks-1:0]             bank_out;
  logic          [Banks-1:0][BankCw-1:0] bank_count;

  always_comb begin
    logic [BankW-1:0] bank;
    bank_push = '0;
    bank_pop  = '0;
    bank_in   = '0;
    for (int slot = 0; slot < DllLanes; slot++) begin
      bank = wr_bank_q + BankW'(slot);
      if (in_valid_i[slot]) begin
        bank_push[bank] = 1'b1;
        bank_in[bank]   = in_lane_i[slot];
      end
      bank = rd_bank_q + BankW'(slot);
      if (pop_i[slot]) begin
        bank_pop[bank] = 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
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

  always_comb begin
    for (int slot = 0; slot < DllLanes; slot++) begin
      out_lane_o[slot] = bank_out[rd_bank_q+BankW'(slot)];
    end
    count_o = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      count_o = count_o + CountW'(bank_count[bank]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_bank_q <= '0;
      rd_bank_q <= '0;
    end else if (clear_i) begin
      wr_bank_q <= '0;
      rd_bank_q <= '0;
    end else begin
      wr_bank_q <= wr_bank_q + BankW'(in_valid_i[0]) + BankW'(in_valid_i[1]);
      rd_bank_q <= rd_bank_q + BankW'(pop_i[0]) + BankW'(pop_i[1]);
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
  for (genvar bank = 0; bank < Banks; bank++) begin : g_balance
    oldest_bank_fullest :
    assert property (bank_count[bank] <= bank_count[rd_bank_q] &&
                     {1'b0, bank_count[bank]} + 1'b1 >= {1'b0, bank_count[rd_bank_q]});
  end
`endif

endmodule
