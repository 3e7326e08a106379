// Shared widths, configuration, TLP fields and unit-to-unit structs.
package hnt_pkg;

  // DATAPATH
  localparam int unsigned DataW = 512;
  localparam int unsigned DwW = 32;
  localparam int unsigned BeatDw = 16;
  localparam int unsigned BeatBytes = 64;
  localparam int unsigned LaneDw = 8;
  localparam int unsigned Lanes = 2;
  localparam int unsigned DwIdxW = 4;  // DW index inside a beat
  localparam int unsigned DwCntW = 5;  // 0..16 DWs of a beat
  localparam int unsigned LaneDwIdxW = 3;

  // ADDRESSES AND LENGTHS
  localparam int unsigned AddrW = 64;
  localparam int unsigned DmaLenW = 17;  // 1..65,536 bytes
  localparam int unsigned TlpLenW = 10;  // header Length field, 0 means 1,024
  localparam int unsigned TlpDwW = 11;  // 1..1,024 DWs as a count

  // TAGS, STREAMS, IDS
  localparam int unsigned TagW = 8;
  localparam int unsigned NumTags = 256;
  localparam int unsigned NumBasicTags = 32;
  localparam int unsigned StreamW = 2;
  localparam int unsigned NumStreams = 4;
  localparam int unsigned DmaIdW = 8;
  localparam int unsigned RidW = 16;

  // FLOW CONTROL
  localparam int unsigned HdrCrW = 8;
  localparam int unsigned DataCrW = 12;
  localparam int unsigned MaxHdrOutstanding = 127;
  localparam int unsigned MaxDataOutstanding = 2047;
  localparam int unsigned RxPostedHdrCredits = 32;
  localparam int unsigned RxPostedDataCredits = 128;
  localparam int unsigned RxNonPostedHdrCredits = 16;
  localparam int unsigned RxNonPostedDataCredits = 16;

  // ORDERING STAMPS
  localparam int unsigned PStampW = 8;  // posted counters, receive side
  localparam int unsigned TxSeqW = 12;  // posted sequence, transmit side

  // BARS
  localparam int unsigned NumBars = 3;
  localparam int unsigned BarIdW = 2;

  // ERRORS
  localparam int unsigned NumErrTypes = 8;

  typedef logic [DataW-1:0] beat_t;
  typedef logic [DwW-1:0] dw_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [RidW-1:0] rid_t;

  // Size encodings as in the Device Control register
  typedef enum logic [2:0] {
    Size128  = 3'd0,
    Size256  = 3'd1,
    Size512  = 3'd2,
    Size1024 = 3'd3,
    Size2048 = 3'd4,
    Size4096 = 3'd5
  } size_e;

  // Error types, also the bit order of the event vector
  typedef enum logic [2:0] {
    ErrMalformed  = 3'd0,
    ErrUnsupReq   = 3'd1,
    ErrPoisoned   = 3'd2,
    ErrUnexpCpl   = 3'd3,
    ErrCplTimeout = 3'd4,
    ErrCplAbort   = 3'd5,
    ErrRxOverflow = 3'd6,
    ErrFcProtocol = 3'd7
  } err_e;

  // CONFIGURATION
  typedef struct packed {
    addr_t      base;       // bits below size_log2 are ignored
    logic [5:0] size_log2;  // 0 disables the BAR, else 12..63
  } bar_t;

  typedef struct packed {
    rid_t                   requester_id;
    size_e                  mps;
    size_e                  mrrs;
    logic                   rcb_128;
    logic                   ext_tag_en;
    logic                   ro_en;
    logic                   ns_en;
    logic                   bme;
    logic                   mse;
    bar_t [NumBars-1:0]     bar;
    logic [3:0]             cpl_timeout_range;
    logic                   cpl_timeout_dis;
    logic                   cor_err_en;
    logic                   nonfatal_err_en;
    logic                   fatal_err_en;
    logic                   ur_report_en;
    logic                   serr_en;
    logic [NumErrTypes-1:0] err_mask;
    logic [NumErrTypes-1:0] err_fatal;
    logic                   flr;
  } hnt_cfg_t;

  // TLP HEADER FIELDS
  typedef enum logic [2:0] {
    Fmt3DwNoData = 3'b000,
    Fmt4DwNoData = 3'b001,
    Fmt3DwData   = 3'b010,
    Fmt4DwData   = 3'b011,
    FmtPrefix    = 3'b100
  } fmt_e;

  localparam logic [4:0] TypeMem = 5'b00000;
  localparam logic [4:0] TypeMemLk = 5'b00001;
  localparam logic [4:0] TypeIo = 5'b00010;
  localparam logic [4:0] TypeCfg0 = 5'b00100;
  localparam logic [4:0] TypeCfg1 = 5'b00101;
  localparam logic [4:0] TypeCpl = 5'b01010;
  localparam logic [4:0] TypeCplLk = 5'b01011;
  localparam logic [4:0] TypeFetchAdd = 5'b01100;
  localparam logic [4:0] TypeSwap = 5'b01101;
  localparam logic [4:0] TypeCas = 5'b01110;
  localparam logic [1:0] TypeMsgTop = 2'b10;  // type[4:3], routing in type[2:0]

  typedef enum logic [2:0] {
    CplSc  = 3'b000,
    CplUr  = 3'b001,
    CplCrs = 3'b010,
    CplCa  = 3'b100
  } cpl_status_e;

  // Message codes
  localparam logic [7:0] MsgUnlock = 8'h00;
  localparam logic [7:0] MsgPmeTurnOff = 8'h19;
  localparam logic [7:0] MsgPmeToAck = 8'h1b;
  localparam logic [7:0] MsgErrCor = 8'h30;
  localparam logic [7:0] MsgErrNonFatal = 8'h31;
  localparam logic [7:0] MsgErrFatal = 8'h33;
  localparam logic [7:0] MsgSetSlotPower = 8'h50;
  localparam logic [7:0] MsgVendor0 = 8'h7e;
  localparam logic [7:0] MsgVendor1 = 8'h7f;

  // Decoded header as it leaves the receive parser
  typedef struct packed {
    logic [2:0]         fmt;
    logic [4:0]         typ;
    logic [2:0]         tc;
    logic [2:0]         attr;          // {ido, ro, ns}
    logic               td;
    logic               ep;
    logic [TlpLenW-1:0] length;
    rid_t               requester_id;
    tag_t               tag;
    logic [3:0]         last_be;
    logic [3:0]         first_be;
    addr_t              addr;          // bits 1:0 zero
    rid_t               completer_id;
    logic [2:0]         cpl_status;
    logic [11:0]        byte_count;
    logic [6:0]         lower_addr;
    logic [7:0]         msg_code;
    logic [9:0]         cfg_reg;       // DW register number, extended bits on top
    logic [127:0]       raw;           // header DWs 0..3 as received, DW 0 in bits 31:0
  } hnt_tlp_hdr_t;

  // RECEIVE SEGMENT STREAM
  typedef enum logic [2:0] {
    RouteNone      = 3'd0,
    RoutePosted    = 3'd1,
    RouteNonPosted = 3'd2,
    RouteCpl       = 3'd3,
    RouteDrop      = 3'd4
  } route_e;

  typedef enum logic [1:0] {
    FcPosted    = 2'd0,
    FcNonPosted = 2'd1,
    FcCpl       = 2'd2
  } fc_type_e;

  typedef enum logic [2:0] {
    ReqMemWr = 3'd0,
    ReqMemRd = 3'd1,
    ReqCfgRd = 3'd2,
    ReqCfgWr = 3'd3,
    ReqMsg   = 3'd4,
    ReqUr    = 3'd5,  // non-posted, answered with a UR completion
    ReqCpl   = 3'd6,
    ReqOther = 3'd7
  } req_kind_e;

  // One of the two segments of a receive beat. Segment 0 begins at DW 0
  // (continuation or start), segment 1 always starts at DW 8.
  typedef struct packed {
    logic               valid;
    logic               sop;
    logic               eop;
    logic [DwIdxW-1:0]  pay_first;     // first payload DW of the segment in this beat
    logic [DwCntW-1:0]  pay_cnt;       // payload DWs in this beat, digest excluded
    // decided with the header, held for the whole TLP
    route_e             route;
    req_kind_e          kind;
    logic [BarIdW-1:0]  bar_id;
    fc_type_e           fc_type;
    logic [DataCrW-1:0] data_credits;  // from the Length field, 0 without data
    logic               store;         // payload goes to a buffer
    hnt_tlp_hdr_t       hdr;
    // end of packet outcome
    logic               nullified;
    logic               malformed;
  } hnt_rx_seg_t;

  // INBOUND REQUESTS, BUFFER TO COMPLETER
  typedef struct packed {
    req_kind_e          kind;
    logic [BarIdW-1:0]  bar_id;
    addr_t              addr;
    logic [TlpDwW-1:0]  len_dw;        // 0 when the TLP has no data
    logic [3:0]         first_be;
    logic [3:0]         last_be;
    rid_t               requester_id;
    tag_t               tag;
    logic [2:0]         tc;
    logic [2:0]         attr;
    logic               poisoned;
    logic [9:0]         cfg_reg;
    logic [127:0]       hdr_raw;
    dw_t                data;          // inline DW of a non-posted request
    logic [PStampW-1:0] stamp;         // posted requests received before this one
  } hnt_rx_req_t;

  // TRANSMIT QUEUE ENTRY
  typedef struct packed {
    beat_t             data;    // TLP DW 16k..16k+15, header from DW 0
    logic              sop;
    logic              eop;
    logic [DwIdxW-1:0] eop_dw;  // last DW of the TLP in this beat
  } hnt_tx_beat_t;

  typedef struct packed {
    fc_type_e           fc_type;
    logic [DataCrW-1:0] data_credits;  // header credit is always one
    logic               ro;
    logic               is_read;
    tag_t               tag;
    logic [TlpDwW:0]    tlp_dw;        // header, payload and nothing else
  } hnt_tx_meta_t;

  // FLOW-CONTROL COUNTERS
  typedef struct packed {
    logic [HdrCrW-1:0]  ph;
    logic [DataCrW-1:0] pd;
    logic [HdrCrW-1:0]  nph;
    logic [DataCrW-1:0] npd;
    logic [HdrCrW-1:0]  cplh;
    logic [DataCrW-1:0] cpld;
  } hnt_fc_cnt_t;

  // READ TAG REQUEST, TRANSMIT TO TAG TABLE
  typedef struct packed {
    addr_t              addr;
    logic [DmaLenW-1:0] len;           // bytes, 1..4,096 for a TLP, up to 65,536 for a placeholder
    logic [StreamW-1:0] stream;
    logic [DmaIdW-1:0]  id;
    logic               first;         // first TLP of the DMA request
    logic               last;          // last TLP of the DMA request
    logic               aborted;       // placeholder with no TLP, delivers error beats
    logic [2:0]         attr;          // attributes the read TLP carries
    rid_t               requester_id;  // requester ID the read TLP carries
  } hnt_tag_req_t;

  // ERROR EVENTS
  typedef struct packed {
    logic         valid;
    err_e         etype;
    logic         advisory_ok;  // may be handled as Advisory Non-Fatal
    logic         has_hdr;
    logic [127:0] hdr;
  } hnt_err_evt_t;

  localparam int unsigned NumErrSrc = 9;
  localparam int unsigned ErrSrcParse0 = 0;
  localparam int unsigned ErrSrcParse1 = 1;
  localparam int unsigned ErrSrcFc0 = 2;
  localparam int unsigned ErrSrcFc1 = 3;
  localparam int unsigned ErrSrcCompleter = 4;
  localparam int unsigned ErrSrcTag0 = 5;
  localparam int unsigned ErrSrcTag1 = 6;
  localparam int unsigned ErrSrcTimeout = 7;
  localparam int unsigned ErrSrcTxArb = 8;

  // MESSAGES
  typedef struct packed {
    logic [7:0]  code;
    logic [2:0]  routing;
    rid_t        requester_id;  // received messages only
    logic [63:0] hdr_dw23;      // header bytes 8..15, DW 2 in bits 31:0
    logic        has_data;
    dw_t         data;
  } hnt_msg_t;

  // APPLICATION PORTS, DEFAULT TYPES
  typedef enum logic [1:0] {
    TgtMemWr = 2'd0,
    TgtMemRd = 2'd1,
    TgtCfgRd = 2'd2,
    TgtCfgWr = 2'd3
  } tgt_op_e;

  typedef enum logic [1:0] {
    TgtOk = 2'd0,
    TgtUr = 2'd1,
    TgtCa = 2'd2
  } tgt_status_e;

  typedef struct packed {
    tgt_op_e           op;
    logic [BarIdW-1:0] bar_id;
    addr_t             addr;      // DW address, bits 1:0 zero
    logic [TlpDwW-1:0] len_dw;
    logic [3:0]        first_be;
    logic [3:0]        last_be;
    logic [9:0]        cfg_reg;
    beat_t             data;      // write data packed from DW 0
    logic              last;      // last beat of the request
  } hnt_tgt_req_t;

  typedef struct packed {
    beat_t       data;    // read data packed from DW 0
    tgt_status_e status;
    logic        last;
  } hnt_tgt_rsp_t;

  typedef struct packed {
    addr_t              addr;
    logic [DmaLenW-1:0] len;   // bytes, 1..65,536
    logic [DmaIdW-1:0]  id;
    logic               ro;
    logic               ns;
  } hnt_dma_wr_req_t;

  typedef struct packed {
    logic [DmaIdW-1:0] id;
    logic              aborted;
  } hnt_dma_wr_done_t;

  typedef struct packed {
    addr_t              addr;
    logic [DmaLenW-1:0] len;
    logic [StreamW-1:0] stream;
    logic [DmaIdW-1:0]  id;
    logic               ro;
    logic               ns;
  } hnt_dma_rd_req_t;

  typedef struct packed {
    beat_t                data;
    logic [BeatBytes-1:0] be;
    logic [StreamW-1:0]   stream;
    logic [DmaIdW-1:0]    id;
    logic                 first;
    logic                 last;
    logic                 err;
  } hnt_dma_rd_data_t;

  // HELPERS
  function automatic logic [13:0] size_bytes(size_e size);
    return 14'd128 << size;
  endfunction

  // LOWEST TWO SET BITS
  // Narrower callers pad with zeros and keep the low index bits.
  localparam int unsigned PickW = 16;
  localparam int unsigned PickIdxW = $clog2(PickW);

  typedef struct packed {
    logic                any;
    logic [PickIdxW-1:0] first;
    logic                two;
    logic [PickIdxW-1:0] second;
  } lowest_two_t;

  function automatic lowest_two_t lowest_two(logic [PickW-1:0] bits);
    lowest_two_t result;
    logic [PickW-1:0] rest;
    result = '0;
    for (int b = PickW - 1; b >= 0; b--) begin
      if (bits[b]) begin
        result.first = PickIdxW'(b);
      end
    end
    rest = bits;
    rest[result.first] = 1'b0;
    for (int b = PickW - 1; b >= 0; b--) begin
      if (rest[b]) begin
        result.second = PickIdxW'(b);
      end
    end
    result.any = |bits;
    result.two = |rest;
    return result;
  endfunction

endpackage
