// Replay ring of 512 lanes, even and odd lanes in two one-port banks.
module hnt_dll_replay_ring
  import hnt_dll_pkg::*;
#(
    localparam int unsigned LaneAw = $clog2(RingLanes)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         link_reset_i,
    // WRITE
    input  logic          [DllLanes-1:0] wr_valid_i,
    input  logic          [  LaneAw-1:0] wr_ptr_i,
    input  hnt_dll_lane_t [DllLanes-1:0] wr_lane_i,
    output logic                         wr_busy_o,
    // READ
    input  logic          [DllLanes-1:0] rd_valid_i,
    input  logic          [  LaneAw-1:0] rd_ptr_i,
    output logic          [DllLanes-1:0] rd_valid_o,
    output hnt_dll_lane_t [DllLanes-1:0] rd_lane_o
);

  localparam int unsigned BankAw = $clog2(RingBankDepth);

  // Lane fields kept beside the data
  typedef struct packed {
    logic               sop;
    logic               eop;
    logic [2:0]         eop_dw;
    logic [TlpLenW-1:0] len_dw;
  } meta_t;

  localparam int unsigned MetaW = $bits(meta_t);

  // WRITE STAGE
  // Taken lanes are registered before the write, so the RAM pins see no
  // path from the transmit mux.
  logic          [DllLanes-1:0] wr_valid_q;
  logic          [  LaneAw-1:0] wr_ptr_q;
  hnt_dll_lane_t [DllLanes-1:0] wr_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= '0;
    end else if (link_reset_i) begin
      wr_valid_q <= '0;
    end else begin
      wr_valid_q <= wr_valid_i;
    end
  end

  // The lanes load every cycle, so the take reaches only the valid bits and
  // not the enables of some 570 flops.
  always_ff @(posedge clk) begin
    wr_ptr_q  <= wr_ptr_i;
    wr_lane_q <= wr_lane_i;
  end

  assign wr_busy_o = wr_valid_q != '0;

  // BANK PORTS
  // A lane pair starting at an odd lane reads the odd bank at the pair's own
  // line and the even bank at the next line.
  logic          [DllLanes-1:0]             bank_en;
  logic          [DllLanes-1:0]             bank_we;
  logic          [DllLanes-1:0][BankAw-1:0] bank_addr;
  hnt_dll_lane_t [DllLanes-1:0]             bank_lane;
  logic          [DllLanes-1:0][ MetaW-1:0] bank_meta;

  always_comb begin
    logic [LaneAw-1:0] lane_ptr;
    logic              bank;
    bank_en   = '0;
    bank_we   = '0;
    bank_addr = '0;
    bank_lane = wr_lane_q;
    for (int slot = 0; slot < DllLanes; slot++) begin
      lane_ptr = wr_ptr_q + LaneAw'(slot);
      bank     = lane_ptr[0];
      if (wr_valid_q[slot]) begin
        bank_en[bank]   = 1'b1;
        bank_we[bank]   = 1'b1;
        bank_addr[bank] = lane_ptr[BankAw:1];
        bank_lane[bank] = wr_lane_q[slot];
      end
      lane_ptr = rd_ptr_i + LaneAw'(slot);
      bank     = lane_ptr[0];
      if (rd_valid_i[slot]) begin
        bank_en[bank]   = 1'b1;
        bank_addr[bank] = lane_ptr[BankAw:1];
      end
    end
    for (int bank_index = 0; bank_index < DllLanes; bank_index++) begin
      bank_meta[bank_index] = {
        bank_lane[bank_index].sop,
        bank_lane[bank_index].eop,
        bank_lane[bank_index].eop_dw,
        bank_lane[bank_index].len_dw
      };
    end
  end

  hnt_dll_lane_data_t [DllLanes-1:0] bank_rdata;
  meta_t              [DllLanes-1:0] bank_rmeta;

  for (genvar bank = 0; bank < DllLanes; bank++) begin : g_bank
    hnt_ram_1p #(
        .Depth(RingBankDepth),
        .Width(DllLaneW)
    ) u_data (
        .clk    (clk),
        .en_i   (bank_en[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(bank_lane[bank].data),
        .rdata_o(bank_rdata[bank])
    );

    hnt_ram_1p #(
        .Depth(RingBankDepth),
        .Width(MetaW)
    ) u_meta (
        .clk    (clk),
        .en_i   (bank_en[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(bank_meta[bank]),
        .rdata_o(bank_rmeta[bank])
    );
  end

  // READ DATA
  logic [DllLanes-1:0] rd_valid_q;
  logic                rd_first_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q      <= '0;
      rd_first_bank_q <= 1'b0;
    end else if (link_reset_i) begin
      rd_valid_q      <= '0;
      rd_first_bank_q <= 1'b0;
    end else begin
      rd_valid_q      <= rd_valid_i;
      rd_first_bank_q <= rd_ptr_i[0];
    end
  end

  always_comb begin
    meta_t meta;
    for (int slot = 0; slot < DllLanes; slot++) begin
      meta                   = bank_rmeta[rd_first_bank_q^slot[0]];
      rd_lane_o[slot].data   = bank_rdata[rd_first_bank_q^slot[0]];
      rd_lane_o[slot].sop    = meta.sop;
      rd_lane_o[slot].eop    = meta.eop;
      rd_lane_o[slot].eop_dw = meta.eop_dw;
      rd_lane_o[slot].len_dw = meta.len_dw;
      rd_lane_o[slot].seq    = '0;
    end
  end

  assign rd_valid_o = rd_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || link_reset_i); no_read_while_writing :
  assert property (!(wr_valid_q != '0 && rd_valid_i != '0));
  write_is_prefix :
  assert property (wr_valid_i[1] |-> wr_valid_i[0]);
  read_is_prefix :
  assert property (rd_valid_i[1] |-> rd_valid_i[0]);
`endif

endmodule
