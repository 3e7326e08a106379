// Log lines reserved per tag at the grant and released at delivery.
module hnt_cpl_space
  import hnt_pkg::*;
#(
    parameter int unsigned CountW   = 7,
    parameter int unsigned NumLines = 512
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      fn_reset_i,
    // RESERVATION
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the address range of a request takes space
    input  hnt_tag_req_t              req_i,
    input  logic                      alloc_i,
    input  hnt_tag_req_t              alloc_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      space_ok_o,
    output logic         [CountW-1:0] chunks_o,
    // DELIVERY
    input  logic                      free_i,
    input  logic         [CountW-1:0] free_chunks_i
);

  localparam int unsigned FreeW = $clog2(NumLines + 1);
  localparam int unsigned SpanSumW = DmaLenW + 1;

  // One line per 64-byte chunk of the read's address range
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CountW-1:0] req_chunks(hnt_tag_req_t req);
    logic [SpanSumW-1:0] end_offset;
    end_offset = SpanSumW'(req.addr[5:0]) + SpanSumW'(req.len) - 1'b1;
    return req.aborted ? '0 : CountW'((end_offset >> 6) + 1'b1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CountW-1:0] chunks;
  logic [CountW-1:0] alloc_chunks;
  logic [ FreeW-1:0] free_q;
  logic [ FreeW-1:0] avail;

  assign chunks       = req_chunks(req_i);
  assign alloc_chunks = req_chunks(alloc_req_i);
  assign chunks_o     = alloc_chunks;

  // A grant takes its lines a cycle later, when it is recorded, so the check
  // of the next request sees the recorded one as already taken
  assign avail        = free_q - (alloc_i ? FreeW'(alloc_chunks) : '0);
  assign space_ok_o   = FreeW'(chunks) <= avail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= FreeW'(NumLines);
    end else if (fn_reset_i) begin
      free_q <= FreeW'(NumLines);
    end else begin
      free_q <= avail + (free_i ? FreeW'(free_chunks_i) : '0);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_q <= FreeW'(NumLines));
  alloc_fits :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    alloc_i |-> FreeW'(alloc_chunks) <= free_q);
`endif

endmodule
