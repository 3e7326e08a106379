// Receive DLLP check and decode, eight slots a cycle in wire order.
module hnt_dll_rx_dllp
  import hnt_dll_pkg::*;
(
    input  logic                                   clk,
    /* verilator lint_off SYNCASYNCNET */
    // Only the assertions' disable iff reads rst_n synchronously.
    input  logic                                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [DllDllpSlots-1:0]       phy_dllp_valid_i,
    input  logic          [DllDllpSlots-1:0][31:0] phy_dllp_data_i,
    input  logic          [DllDllpSlots-1:0][15:0] phy_dllp_crc_i,
    output hnt_dll_dllp_t [DllDllpSlots-1:0]       dllp_o,
    output logic                                   err_bad_dllp_o
);

  // CRC MATRIX
  // The CRC16 is affine in the DLLP body: each CRC bit is the parity of a fixed
  // set of body bits, inverted or not. The sets are taken from the package's
  // bit-serial function at elaboration, so each check bit is one balanced
  // parity tree over those body bits and the received CRC bit.
  typedef logic [15:0][DllDwW-1:0] crc_rows_t;

  function automatic crc_rows_t crc_rows();
    crc_rows_t rows;
    logic [15:0] base;
    logic [15:0] response;
    base = dllp_crc16('0);
    for (int unsigned column = 0; column < DllDwW; column++) begin
      response = dllp_crc16(DllDwW'(1) << column) ^ base;
      for (int unsigned row = 0; row < 16; row++) begin
        rows[row][column] = response[row];
      end
    end
    return rows;
  endfunction

  localparam crc_rows_t CrcRows = crc_rows();
  localparam logic [15:0] CrcBase = dllp_crc16('0);

  // SLOT DECODE
  logic          [DllDllpSlots-1:0] crc_good;
  logic          [DllDllpSlots-1:0] known;
  logic          [DllDllpSlots-1:0] slot_take;
  logic          [DllDllpSlots-1:0] slot_bad;
  hnt_dll_dllp_t [DllDllpSlots-1:0] slot;

  for (genvar index = 0; index < DllDllpSlots; index++) begin : g_slot
    logic [ 7:0] type_byte;
    logic [ 7:0] byte1;
    logic [ 7:0] byte2;
    logic [ 7:0] byte3;
    logic        fc_kind;  // InitFC1, InitFC2 or UpdateFC pattern
    logic        fc_vc0;  // FC type P, NP or Cpl on VC0
    logic [15:0] crc_mismatch;

    assign type_byte = phy_dllp_data_i[index][7:0];
    assign byte1 = phy_dllp_data_i[index][15:8];
    assign byte2 = phy_dllp_data_i[index][23:16];
    assign byte3 = phy_dllp_data_i[index][31:24];

    for (genvar row = 0; row < 16; row++) begin : g_row
      assign crc_mismatch[row] = ^{phy_dllp_data_i[index] & CrcRows[row],
                                   phy_dllp_crc_i[index][row], CrcBase[row]};
    end

    assign crc_good[index] = (crc_mismatch == '0);

    // Bit 3 set or an FC type of 11b are reserved or MR-IOV encodings.
    assign fc_kind = ({type_byte[7:6], 2'b00} == DllpInitFc1) ||
        ({type_byte[7:6], 2'b00} == DllpInitFc2) || ({type_byte[7:6], 2'b00} == DllpUpdateFc);
    assign fc_vc0 = (type_byte[5:4] != 2'b11) && (type_byte[3:0] == 4'b0000);

    always_comb begin
      slot[index]             = '0;
      slot[index].seq         = {byte2[3:0], byte3};
      slot[index].fc_type     = hnt_dll_fc_type_e'(type_byte[5:4]);
      slot[index].hdr_scale   = byte1[7:6];
      slot[index].hdr_fc      = {byte1[5:0], byte2[7:6]};
      slot[index].data_scale  = byte2[5:4];
      slot[index].data_fc     = {byte2[3:0], byte3};
      slot[index].feature_ack = byte1[7];
      slot[index].features    = {byte1[6:0], byte2, byte3};
      known[index]            = 1'b1;
      if (type_byte == DllpAck) begin
        slot[index].kind = DllpKindAck;
      end else if (type_byte == DllpNak) begin
        slot[index].kind = DllpKindNak;
      end else if (type_byte == DllpFeature) begin
        slot[index].kind = DllpKindFeature;
      end else if (fc_kind && fc_vc0 && (type_byte[7:6] == DllpInitFc1[3:2])) begin
        slot[index].kind = DllpKindInitFc1;
      end else if (fc_kind && fc_vc0 && (type_byte[7:6] == DllpInitFc2[3:2])) begin
        slot[index].kind = DllpKindInitFc2;
      end else if (fc_kind && fc_vc0) begin
        slot[index].kind = DllpKindUpdFc;
      end else begin
        known[index] = 1'b0;
      end
      slot[index].valid = 1'b1;
    end

    assign slot_take[index] = phy_dllp_valid_i[index] && crc_good[index] && known[index];
    assign slot_bad[index]  = phy_dllp_valid_i[index] && !crc_good[index];
  end

  // OUTPUT REGISTERS
  // Only the valid bits are reset. Fields load with every valid slot, which
  // keeps the CRC check out of their enable, and are masked by the valid bit.
  logic          [DllDllpSlots-1:0] valid_q;
  hnt_dll_dllp_t [DllDllpSlots-1:0] slot_q;
  logic                             bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      bad_q   <= 1'b0;
    end else begin
      valid_q <= slot_take;
      bad_q   <= |slot_bad;
    end
  end

  for (genvar index = 0; index < DllDllpSlots; index++) begin : g_out
    always_ff @(posedge clk) begin
      if (phy_dllp_valid_i[index]) begin
        slot_q[index] <= slot[index];
      end
    end

    always_comb begin
      dllp_o[index]       = slot_q[index];
      dllp_o[index].valid = valid_q[index];
    end
  end

  assign err_bad_dllp_o = bad_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar index = 0; index < DllDllpSlots; index++) begin : g_assert
    out_from_valid_slot :
    assert property (@(posedge clk) disable iff (!rst_n) dllp_o[index].valid |-> $past(
        phy_dllp_valid_i[index]
    ) && $past(
        crc_good[index]
    ));
    out_kind_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      dllp_o[index].valid |-> dllp_o[index].kind inside {DllpKindAck, DllpKindNak,
          DllpKindInitFc1, DllpKindInitFc2, DllpKindUpdFc, DllpKindFeature});
    fc_type_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      dllp_o[index].valid && (dllp_o[index].kind inside {DllpKindInitFc1, DllpKindInitFc2,
          DllpKindUpdFc}) |-> dllp_o[index].fc_type inside {FcP, FcNp, FcCpl});
    bad_not_taken :
    assert property (@(posedge clk) disable iff (!rst_n) !(slot_take[index] && slot_bad[index]));
  end
  bad_event :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && |slot_bad |=> err_bad_dllp_o);
  no_bad_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(|slot_bad) |=> !err_bad_dllp_o);
`endif

endmodule
