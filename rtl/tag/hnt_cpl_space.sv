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
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      grant_i,
    output logic                      space_ok_o,
    output logic         [CountW-1:0] chunks_o,      // lines of the last grant, a cycle later
    // DELIVERY
    input  logic                      free_i,
    input  logic         [CountW-1:0] free_chunks_i
);

  localparam int unsigned FreeW = $clog2(NumLines + 1);
  localparam int unsigned SpanSumW = DmaLenW + 1;

  // One line per 64-byte chunk of the read's address range. The check
  // compares the last chunk's number, one less than the count, to keep an
  // adder off the ready path.
  /* verilator lint_off UNUSEDSIGNAL */
  // The offset inside the last chunk is not needed
  logic [SpanSumW-1:0] end_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SpanSumW-7:0] last_chunk;
  logic [  CountW-1:0] chunks;
  logic [   FreeW-1:0] free_q;

  assign end_offset = SpanSumW'(req_i.addr[5:0]) + SpanSumW'(req_i.len) - 1'b1;
  assign last_chunk = end_offset[SpanSumW-1:6];
  assign chunks     = req_i.aborted ? '0 : CountW'(last_chunk + 1'b1);
  assign space_ok_o = req_i.aborted || 32'(last_chunk) < 32'(free_q);

  // A grant takes its lines at once, so the check of the next cycle sees them
  // taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= FreeW'(NumLines);
    end else if (fn_reset_i) begin
      free_q <= FreeW'(NumLines);
    end else begin
      free_q <= free_q - (grant_i ? FreeW'(chunks) : '0) + (free_i ? FreeW'(free_chunks_i) : '0);
    end
  end

  always_ff @(posedge clk) begin
    chunks_o <= chunks;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_q <= FreeW'(NumLines));
  grant_fits :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    grant_i |-> FreeW'(chunks) <= free_q);
`endif

endmodule
