// Random DLLP slots against a bit-serial CRC16 and a decode model of the DLLP table.
module tb_hnt_dll_rx_dllp;
  import hnt_dll_pkg::*;

  localparam int unsigned Slots = DllDllpSlots;
  localparam int unsigned NumKinds = 6;

  // DUT
  logic                                   clk;
  logic                                   rst_n;
  logic          [       Slots-1:0]       phy_dllp_valid;
  logic          [       Slots-1:0][31:0] phy_dllp_data;
  logic          [       Slots-1:0][15:0] phy_dllp_crc;
  hnt_dll_dllp_t [DllDllpSlots-1:0]       dllp;
  logic                                   err_bad_dllp;

  hnt_dll_rx_dllp dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .phy_dllp_valid_i(phy_dllp_valid),
      .phy_dllp_data_i (phy_dllp_data),
      .phy_dllp_crc_i  (phy_dllp_crc),
      .dllp_o          (dllp),
      .err_bad_dllp_o  (err_bad_dllp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CRC16 REFERENCE
  // Reflected shift register: bit 0 of each byte enters first, so the register
  // holds the CRC bit-reversed and its complement is bytes 4 and 5 as sent.
  function automatic logic [15:0] crc16_serial(logic [31:0] body);
    logic [15:0] state;
    state = 16'hffff;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        logic in_bit;
        in_bit = body[8*byte_index+bit_index];
        if (state[0] ^ in_bit) begin
          state = (state >> 1) ^ 16'hd008;
        end else begin
          state = state >> 1;
        end
      end
    end
    return ~state;
  endfunction

  // DECODE MODEL
  typedef struct {
    bit          take;
    bit          bad;
    int          kind;         // index into the kind counters, -1 when dropped
    logic [11:0] seq;
    logic [1:0]  fc_type;
    logic [1:0]  hdr_scale;
    logic [7:0]  hdr_fc;
    logic [1:0]  data_scale;
    logic [11:0] data_fc;
    logic        feature_ack;
    logic [22:0] features;
  } expect_t;

  function automatic expect_t model(logic valid, logic [31:0] body, logic [15:0] crc);
    expect_t       e;
    logic    [7:0] b0;
    logic    [7:0] b1;
    logic    [7:0] b2;
    logic    [7:0] b3;
    b0            = body[7:0];
    b1            = body[15:8];
    b2            = body[23:16];
    b3            = body[31:24];
    e.take        = 1'b0;
    e.bad         = valid && (crc16_serial(body) != crc);
    e.kind        = -1;
    e.seq         = {b2[3:0], b3};
    e.fc_type     = b0[5:4];
    e.hdr_scale   = b1[7:6];
    e.hdr_fc      = {b1[5:0], b2[7:6]};
    e.data_scale  = b2[5:4];
    e.data_fc     = {b2[3:0], b3};
    e.feature_ack = b1[7];
    e.features    = {b1[6:0], b2, b3};
    case (b0)
      8'h00: e.kind = 0;
      8'h10: e.kind = 1;
      8'h40, 8'h50, 8'h60: e.kind = 2;
      8'hc0, 8'hd0, 8'he0: e.kind = 3;
      8'h80, 8'h90, 8'ha0: e.kind = 4;
      8'h02: e.kind = 5;
      default: e.kind = -1;
    endcase
    e.take = valid && !e.bad && (e.kind >= 0);
    return e;
  endfunction

  function automatic int kind_index(hnt_dll_dllp_kind_e kind);
    case (kind)
      DllpKindAck: return 0;
      DllpKindNak: return 1;
      DllpKindInitFc1: return 2;
      DllpKindInitFc2: return 3;
      DllpKindUpdFc: return 4;
      DllpKindFeature: return 5;
      default: return -1;
    endcase
  endfunction

  // STIMULUS
  // Type bytes in the table and around it: every kind, other VCs, MR-IOV,
  // power management, vendor, NOP and random bytes.
  localparam int unsigned NumPicks = 22;
  logic [7:0] picks[NumPicks] = '{
      8'h00,
      8'h10,
      8'h02,
      8'h40,
      8'h50,
      8'h60,
      8'hc0,
      8'hd0,
      8'he0,
      8'h80,
      8'h90,
      8'ha0,
      8'h41,
      8'hd7,
      8'h70,
      8'hf0,
      8'hb0,
      8'h88,
      8'h20,
      8'h30,
      8'h31,
      8'h01
  };

  function automatic logic [7:0] pick_type();
    if ($urandom_range(9) == 0) begin
      return 8'($urandom);
    end
    return picks[$urandom_range(NumPicks-1)];
  endfunction

  int unsigned errors;
  int unsigned taken_count  [NumKinds];
  int unsigned dropped_good;
  int unsigned bad_count;
  int unsigned full_cycles;
  int unsigned resets;
  int unsigned valid_pct;
  int unsigned bad_pct;

  task automatic fail(input string msg);
    $error("%s", msg);
    errors++;
    if (errors > 20) begin
      $fatal(1, "too many mismatches");
    end
  endtask

  task automatic drive_random();
    for (int slot = 0; slot < Slots; slot++) begin
      logic [31:0] body;
      logic [15:0] crc;
      body = {8'($urandom), 8'($urandom), 8'($urandom), pick_type()};
      crc  = crc16_serial(body);
      if ($urandom_range(99) < bad_pct) begin
        if ($urandom_range(1) == 0) begin
          crc[$urandom_range(15)] ^= 1'b1;
        end else begin
          body[$urandom_range(31)] ^= 1'b1;
        end
      end
      phy_dllp_valid[slot] <= ($urandom_range(99) < valid_pct);
      phy_dllp_data[slot]  <= body;
      phy_dllp_crc[slot]   <= crc;
    end
  endtask

  // CHECKER
  // The output of cycle n is compared with the model of the inputs sampled at
  // edge n, one cycle later.
  expect_t expect_slots[Slots];
  bit      expect_bad;
  bit      expect_live;

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_live <= 1'b0;
    end else begin
      if (expect_live) begin
        for (int slot = 0; slot < Slots; slot++) begin
          expect_t e;
          e = expect_slots[slot];
          if (dllp[slot].valid !== e.take) begin
            fail($sformatf("slot %0d valid %0b, expected %0b", slot, dllp[slot].valid, e.take));
          end else if (e.take) begin
            if (kind_index(dllp[slot].kind) != e.kind) begin
              fail($sformatf("slot %0d kind %0d, expected %0d", slot, dllp[slot].kind, e.kind));
            end
            if ((e.kind <= 1) && (dllp[slot].seq !== e.seq)) begin
              fail($sformatf("slot %0d seq %h, expected %h", slot, dllp[slot].seq, e.seq));
            end
            if ((e.kind >= 2) && (e.kind <= 4) &&
                ({dllp[slot].fc_type, dllp[slot].hdr_scale, dllp[slot].hdr_fc,
                  dllp[slot].data_scale, dllp[slot].data_fc} !==
                 {e.fc_type, e.hdr_scale, e.hdr_fc, e.data_scale, e.data_fc})) begin
              fail($sformatf("slot %0d FC fields differ", slot));
            end
            if ((e.kind == 5) && ({dllp[slot].feature_ack, dllp[slot].features} !==
                                  {e.feature_ack, e.features})) begin
              fail($sformatf("slot %0d feature fields differ", slot));
            end
            taken_count[e.kind]++;
          end
        end
        if (err_bad_dllp !== expect_bad) begin
          fail($sformatf("err_bad_dllp %0b, expected %0b", err_bad_dllp, expect_bad));
        end
      end
      expect_bad  <= 1'b0;
      expect_live <= 1'b1;
      for (int slot = 0; slot < Slots; slot++) begin
        expect_t e;
        e = model(phy_dllp_valid[slot], phy_dllp_data[slot], phy_dllp_crc[slot]);
        expect_slots[slot] <= e;
        if (e.bad) begin
          expect_bad <= 1'b1;
          bad_count++;
        end
        if (phy_dllp_valid[slot] && !e.bad && !e.take) begin
          dropped_good++;
        end
      end
      if (&phy_dllp_valid) begin
        full_cycles++;
      end
    end
  end

  // Nothing is presented while reset is asserted.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (dllp[slot].valid !== 1'b0) begin
          fail($sformatf("slot %0d valid during reset", slot));
        end
      end
      if (err_bad_dllp !== 1'b0) begin
        fail("err_bad_dllp during reset");
      end
    end
  end

  // SEQUENCE
  int unsigned cycles;

  initial begin
    errors = 0;
    dropped_good = 0;
    bad_count = 0;
    full_cycles = 0;
    resets = 0;
    foreach (taken_count[k]) taken_count[k] = 0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    valid_pct      = 60;
    bad_pct        = 10;
    phy_dllp_valid = '0;
    phy_dllp_data  = '0;
    phy_dllp_crc   = '0;
    rst_n          = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      // Phases of density, all eight slots valid among them
      if (cycle % 1000 == 0) begin
        case ($urandom_range(
            3
        ))
          0: valid_pct = 100;
          1: valid_pct = 50;
          2: valid_pct = 10;
          default: valid_pct = 85;
        endcase
        bad_pct = $urandom_range(25);
      end
      drive_random();
      // Reset in mid-traffic, with traffic in the first cycle after it
      if (cycle % 4999 == 4998) begin
        rst_n <= 1'b0;
        resets++;
        repeat (2) @(posedge clk);
        drive_random();
        rst_n <= 1'b1;
      end
      @(posedge clk);
    end
    phy_dllp_valid <= '0;
    repeat (3) @(posedge clk);

    $display("taken ack %0d nak %0d initfc1 %0d initfc2 %0d updatefc %0d feature %0d",
             taken_count[0], taken_count[1], taken_count[2], taken_count[3], taken_count[4],
             taken_count[5]);
    $display("dropped good %0d bad crc %0d full cycles %0d resets %0d", dropped_good, bad_count,
             full_cycles, resets);
    for (int k = 0; k < NumKinds; k++) begin
      if (taken_count[k] == 0) fail($sformatf("kind %0d never decoded", k));
    end
    if (dropped_good == 0 || bad_count == 0 || full_cycles == 0 || resets == 0) begin
      fail("a required scenario was not reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
