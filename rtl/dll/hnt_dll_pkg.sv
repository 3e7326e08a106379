// Huntite-DLL widths, configuration, DLLP encodings and unit-to-unit structs.
package hnt_dll_pkg;

  // DATAPATH
  localparam int unsigned DllDataW = 512;
  localparam int unsigned DllLaneW = 256;
  localparam int unsigned DllLanes = 2;
  localparam int unsigned DllLaneDw = 8;
  localparam int unsigned DllDwW = 32;
  localparam int unsigned DllDllpSlots = 8;  // receive DLLPs per cycle

  // SEQUENCE NUMBERS
  localparam int unsigned SeqW = 12;
  localparam int unsigned MaxUnacked = 2048;
  localparam int unsigned TlpLenW = 11;  // TLP length in DWs on the PHY ports, LCRC included
  localparam int unsigned LcrcLatency = 3;  // cycles through the LCRC unit

  // REPLAY RING
  localparam int unsigned RingLanes = 512;
  localparam int unsigned RingBankDepth = 256;
  localparam int unsigned RingRoomW = $clog2(RingLanes + 1);  // free ring lanes, 0 to 512
  localparam int unsigned TlpLanesW = TlpLenW - 2;  // lanes of a TLP, up to 129

  // FLOW CONTROL
  localparam int unsigned FcHdrW = 8;
  localparam int unsigned FcDataW = 12;
  localparam int unsigned FcHdrMax = 127;  // the TL's outstanding limits
  localparam int unsigned FcDataMax = 2047;
  localparam int unsigned FcHdrFullW = 12;  // partner limits with scale 16
  localparam int unsigned FcDataFullW = 16;

  // ERROR EVENTS, bit order of err_event
  localparam int unsigned DllErrBadTlp = 0;
  localparam int unsigned DllErrBadDllp = 1;
  localparam int unsigned DllErrReplayTimeout = 2;
  localparam int unsigned DllErrReplayRollover = 3;
  localparam int unsigned DllErrDlProtocol = 4;
  localparam int unsigned DllErrFcProtocol = 5;
  localparam int unsigned NumDllErr = 6;

  typedef logic [DllDataW-1:0] hnt_dll_beat_t;
  typedef logic [DllLaneW-1:0] hnt_dll_lane_data_t;
  typedef logic [SeqW-1:0] hnt_dll_seq_t;

  // CONFIGURATION
  // Timer limits count core clock cycles.
  typedef struct packed {
    logic        feature_en;       // take part in the Data Link Feature exchange
    logic        scaled_fc_en;     // advertise Scaled Flow Control
    logic [2:0]  mps;              // Max_Payload_Size, Device Control encoding
    logic [15:0] acknak_limit;     // AckNak latency timer
    logic [15:0] replay_limit;     // REPLAY_TIMER
    logic [15:0] fc_update_limit;  // UpdateFC timer per type
    logic [15:0] initfc_limit;     // InitFC1 and InitFC2 repetition
  } hnt_dll_cfg_t;

  // LINK STATE
  typedef enum logic [2:0] {
    DlInactive = 3'd0,
    DlFeature  = 3'd1,
    DlInit1    = 3'd2,
    DlInit2    = 3'd3,
    DlActive   = 3'd4
  } hnt_dll_state_e;

  typedef struct packed {
    hnt_dll_state_e state;
    logic           scaled_fc;             // Scaled Flow Control active on this link
    logic           remote_feature_valid;
    logic [22:0]    remote_features;
  } hnt_dll_status_t;

  // FLOW-CONTROL COUNTERS, same bit layout as the transaction layer's
  typedef struct packed {
    logic [FcHdrW-1:0]  ph;
    logic [FcDataW-1:0] pd;
    logic [FcHdrW-1:0]  nph;
    logic [FcDataW-1:0] npd;
    logic [FcHdrW-1:0]  cplh;
    logic [FcDataW-1:0] cpld;
  } hnt_dll_fc_cnt_t;

  typedef enum logic [1:0] {
    FcP   = 2'd0,
    FcNp  = 2'd1,
    FcCpl = 2'd2
  } hnt_dll_fc_type_e;

  // Credits of one TLP, decoded from its header
  typedef struct packed {
    hnt_dll_fc_type_e fc_type;
    logic [FcDataW-1:0] data;  // data credits, one header credit implied
  } hnt_dll_tlp_cr_t;

  // DLLP TYPE BYTE
  localparam logic [7:0] DllpAck = 8'h00;
  localparam logic [7:0] DllpNak = 8'h10;
  localparam logic [7:0] DllpFeature = 8'h02;
  localparam logic [7:0] DllpVendor = 8'h30;
  localparam logic [7:0] DllpNop = 8'h31;
  localparam logic [3:0] DllpInitFc1 = 4'b0100;  // type[7:4], then FC type and VC
  localparam logic [3:0] DllpInitFc2 = 4'b1100;
  localparam logic [3:0] DllpUpdateFc = 4'b1000;
  localparam logic [1:0] DllpFcTypeP = 2'b00;  // type[5:4] with type[7:6]
  localparam logic [1:0] DllpFcTypeNp = 2'b01;
  localparam logic [1:0] DllpFcTypeCpl = 2'b10;

  // Scale field of an FC DLLP
  localparam logic [1:0] ScaleNone = 2'b00;
  localparam logic [1:0] Scale1 = 2'b01;
  localparam logic [1:0] Scale4 = 2'b10;
  localparam logic [1:0] Scale16 = 2'b11;

  // DECODED RECEIVE DLLP
  typedef enum logic [2:0] {
    DllpKindAck     = 3'd0,
    DllpKindNak     = 3'd1,
    DllpKindInitFc1 = 3'd2,
    DllpKindInitFc2 = 3'd3,
    DllpKindUpdFc   = 3'd4,
    DllpKindFeature = 3'd5
  } hnt_dll_dllp_kind_e;

  typedef struct packed {
    logic               valid;
    hnt_dll_dllp_kind_e kind;
    hnt_dll_seq_t       seq;          // Ack and Nak
    hnt_dll_fc_type_e   fc_type;      // FC DLLPs
    logic [1:0]         hdr_scale;
    logic [FcHdrW-1:0]  hdr_fc;
    logic [1:0]         data_scale;
    logic [FcDataW-1:0] data_fc;
    logic               feature_ack;  // Feature DLLP
    logic [22:0]        features;
  } hnt_dll_dllp_t;

  // TRANSMIT LANE STREAM
  // One lane of a TLP after framing. eop_dw points at the LCRC DW, and seq and
  // len_dw are valid with sop.
  typedef struct packed {
    hnt_dll_lane_data_t data;
    logic               sop;
    logic               eop;
    logic [2:0]         eop_dw;
    hnt_dll_seq_t       seq;
    logic [TlpLenW-1:0] len_dw;
  } hnt_dll_lane_t;

  // RECEIVE LANE STREAM
  // One lane of a received TLP in its beat position. eop_dw points at the
  // LCRC DW, seq is valid with sop, bad and crc_ok with eop.
  typedef struct packed {
    hnt_dll_lane_data_t data;
    logic               valid;
    logic               sop;
    logic               eop;
    logic [2:0]         eop_dw;
    hnt_dll_seq_t       seq;
    logic               bad;     // ended bad by the PHY
    logic               crc_ok;  // LCRC check, from the LCRC unit
  } hnt_dll_rx_lane_t;

  // Four header DWs of a TLP give its flow-control class and data credits.
  function automatic hnt_dll_tlp_cr_t tlp_credits(logic [DllDwW-1:0] dw0);
    hnt_dll_tlp_cr_t cr;
    logic [2:0] fmt;
    logic [4:0] typ;
    logic [9:0] length;
    logic [10:0] dw_count;
    fmt      = dw0[7:5];
    typ      = dw0[4:0];
    length   = {dw0[17:16], dw0[31:24]};
    dw_count = (length == '0) ? 11'd1024 : {1'b0, length};
    if (typ[4:1] == 4'b0101) begin
      cr.fc_type = FcCpl;
    end else if (typ[4:3] == 2'b10 || (fmt[1] && typ == 5'b00000)) begin
      cr.fc_type = FcP;
    end else begin
      cr.fc_type = FcNp;
    end
    cr.data = fmt[1] ? FcDataW'((dw_count + 11'd3) >> 2) : '0;
    return cr;
  endfunction

  // Ring lanes of a TLP of len_dw DWs, LCRC included
  function automatic logic [TlpLanesW-1:0] tlp_lanes(logic [TlpLenW-1:0] len_dw);
    return TlpLanesW'(len_dw[TlpLenW-1:3]) + TlpLanesW'(len_dw[2:0] != '0);
  endfunction

  // DLLP CRC16, polynomial 100Bh seeded with all ones, over DLLP bytes 0 to 3
  // (byte 0 in bits 7:0, bit 0 of each byte first). The result is complemented
  // and placed so that bits 7:0 are DLLP byte 4.
  function automatic logic [15:0] dllp_crc16(logic [31:0] body);
    logic [15:0] crc;
    logic        feedback;
    crc = 16'hffff;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      feedback = body[bit_index] ^ crc[15];
      crc      = {crc[14:0], 1'b0} ^ (feedback ? 16'h100b : 16'h0000);
    end
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      dllp_crc16[bit_index] = !crc[15-bit_index];
    end
  endfunction

endpackage
