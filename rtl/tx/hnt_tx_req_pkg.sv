// Widths and header helpers shared by the transmit request engines.
package hnt_tx_req_pkg;
  import hnt_pkg::*;

  // WIDTHS
  localparam int unsigned BeatCntW = 24;  // write data beats since reset, modular
  localparam int unsigned ReqBeatW = 11;  // data beats of one request, 1..1,024
  localparam int unsigned OffW = 12;  // byte offset inside a 4 KB page
  localparam int unsigned PageW = AddrW - OffW;
  localparam int unsigned ChunkW = 13;  // TLP payload bytes, 1..4,096
  localparam int unsigned RotW = 6;  // byte rotation inside a beat
  localparam int unsigned TlpBeatW = 4;  // output beats of a write TLP, 1..9
  localparam int unsigned PendW = 4;  // requests whose data is still due
  localparam int unsigned HdrW = 4 * DwW;
  localparam int unsigned HiAddrBit = 32 - OffW;  // first page bit above 4 GB

  localparam int unsigned MaxMps = 512;
  localparam int unsigned MaxMrrs = 4096;

  // REQUEST QUEUES
  localparam int unsigned ReqDepth = 2;  // requests queued ahead of each engine
  localparam int unsigned ReqCountW = $clog2(ReqDepth + 1);

  // NEXT PAGE
  // A page is kept beside both of its halves plus one, so the step to the next
  // page is a carry select and neither half is a 52-bit chain.
  localparam int unsigned PageLoW = PageW / 2;
  localparam int unsigned PageHiW = PageW - PageLoW;

  typedef struct packed {
    logic [PageLoW:0]   lo;  // low half plus one, with its carry
    logic [PageHiW-1:0] hi;
  } page_inc_t;

  function automatic page_inc_t page_halves_inc(logic [PageW-1:0] page);
    page_inc_t inc;
    inc.lo = (PageLoW + 1)'(page[PageLoW-1:0]) + 1'b1;
    inc.hi = page[PageW-1:PageLoW] + 1'b1;
    return inc;
  endfunction

  function automatic logic [PageW-1:0] next_page(logic [PageHiW-1:0] page_hi, page_inc_t inc);
    return {inc.lo[PageLoW] ? inc.hi : page_hi, inc.lo[PageLoW-1:0]};
  endfunction

  // BUS MASTER ENABLE KILL
  // Every request accepted before or while bme was low is aborted, also when
  // it leaves the queue only after bme is set again. While bme is low the
  // count of requests to kill follows the queue's fill level, and each
  // request leaving the queue takes one.
  function automatic logic [ReqCountW-1:0] kill_left_next(logic bme, logic [ReqCountW-1:0] left,
                                                          logic [ReqCountW-1:0] queued,
                                                          logic accepted, logic leaving);
    if (!bme) begin
      return queued + ReqCountW'(accepted) - ReqCountW'(leaving);
    end
    if (leaving && left != '0) begin
      return left - 1'b1;
    end
    return left;
  endfunction

  // A request leaving the queue is killed while bme is low or kills are left
  function automatic logic kill_on_leave(logic bme, logic [ReqCountW-1:0] left);
    return !bme || left != '0;
  endfunction

  // WRITE ENGINE
  typedef struct packed {
    size_e mps;
    logic  ro_en;
    logic  ns_en;
    rid_t  requester_id;
    logic  bme;
  } wr_cfg_t;

  // Header and beat plan of one write TLP, or of an aborted request
  typedef struct packed {
    logic                aborted;
    logic [HdrW-1:0]     hdr;
    logic                four_dw;
    logic [TlpBeatW-1:0] beats;
    logic [RotW-1:0]     rotation;
    logic                advance_first;  // first beat takes a new data beat
    logic                advance_last;
    logic                newest_mid;     // middle beats read the newest data beat alone
    logic                newest_last;
    logic [DwIdxW-1:0]   eop_dw;
    hnt_tx_meta_t        meta;
    logic                last;           // last TLP of its request
    logic [DmaIdW-1:0]   id;
    logic [BeatCntW-1:0] end_beat;
    logic [ReqBeatW-1:0] discard;        // data beats to drop for an abort
  } wr_plan_t;

  // SIZES
  function automatic logic [ChunkW-1:0] mps_bytes(size_e size);
    logic [ChunkW-1:0] bytes;
    bytes = ChunkW'(size_bytes(size));
    if (size > Size512 || bytes > ChunkW'(MaxMps)) begin
      bytes = ChunkW'(MaxMps);
    end
    return bytes;
  endfunction

  function automatic logic [ChunkW-1:0] mrrs_bytes(size_e size);
    if (size > Size4096) begin
      return ChunkW'(MaxMrrs);
    end
    return ChunkW'(size_bytes(size));
  endfunction

  // BYTE ENABLES
  function automatic logic [3:0] first_be(logic [1:0] lead, logic [1:0] tail, logic one_dw);
    logic [3:0] be;
    be = 4'hf << lead;
    if (one_dw) begin
      be = be & (4'hf >> (2'd3 - tail));
    end
    return be;
  endfunction

  function automatic logic [3:0] last_be(logic [1:0] tail, logic one_dw);
    return one_dw ? 4'h0 : (4'hf >> (2'd3 - tail));
  endfunction

  // MEMORY REQUEST HEADER
  // Header byte k lands in bits 8k+7:8k. The address is big-endian, as on the wire.
  function automatic logic [HdrW-1:0] mem_header(
      logic has_data, logic four_dw, logic [TlpLenW-1:0] length, rid_t rid, logic [3:0] fbe,
      logic [3:0] lbe, logic [AddrW-1:2] addr, logic ro, logic ns);
    logic [15:0][7:0] hdr;
    fmt_e fmt;
    if (has_data) begin
      fmt = four_dw ? Fmt4DwData : Fmt3DwData;
    end else begin
      fmt = four_dw ? Fmt4DwNoData : Fmt3DwNoData;
    end
    hdr    = '0;
    hdr[0] = {fmt, TypeMem};
    hdr[1] = 8'h00;
    hdr[2] = {2'b00, ro, ns, 2'b00, length[9:8]};
    hdr[3] = length[7:0];
    hdr[4] = rid[15:8];
    hdr[5] = rid[7:0];
    hdr[6] = 8'h00;
    hdr[7] = {lbe, fbe};
    if (four_dw) begin
      hdr[8]  = addr[63:56];
      hdr[9]  = addr[55:48];
      hdr[10] = addr[47:40];
      hdr[11] = addr[39:32];
      hdr[12] = addr[31:24];
      hdr[13] = addr[23:16];
      hdr[14] = addr[15:8];
      hdr[15] = {addr[7:2], 2'b00};
    end else begin
      hdr[8]  = addr[31:24];
      hdr[9]  = addr[23:16];
      hdr[10] = addr[15:8];
      hdr[11] = {addr[7:2], 2'b00};
    end
    return hdr;
  endfunction

endpackage
