// Drain tracking of the transmit arbiter for a marked point in the TLP stream.
module hnt_tx_arb_drain
  import hnt_tx_arb_pkg::*;
#(
    parameter int unsigned CountW = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           link_reset_i,
    input  logic                           mark_i,
    // QUEUE COUNTS
    input  logic [Classes-1:0]             in_sop_i,
    input  logic [Classes-1:0][CountW-1:0] dropped_i,
    input  logic [Classes-1:0][CountW-1:0] count_i,
    // OUTPUT COUNTS
    input  logic [ CountW-1:0]             chosen_i,
    input  logic [ CountW-1:0]             sent_i,
    output logic                           done_o
);

  typedef logic [CountW-1:0] count_t;

  // Marked TLPs have left their queues when each class has let out the count seen at the
  // mark, and have left the block once every TLP chosen until then has ended on the link.
  // Dropped TLPs are the youngest of their queue and are taken off both counts, so a drop
  // never stands in for an older TLP that is still queued.
  typedef enum logic [1:0] {
    DrainDone   = 2'd0,
    DrainQueues = 2'd1,
    DrainOutput = 2'd2
  } drain_e;

  drain_e               drain_q;
  count_t [Classes-1:0] queued_q;
  count_t [Classes-1:0] mark_q;
  count_t               chosen_mark_q;
  logic                 queues_clear;
  count_t [Classes-1:0] queued_next;
  count_t [Classes-1:0] mark_kept;
  count_t               sent_behind;

  // Two TLPs can end in one beat, so the sent count may step over the mark.
  assign sent_behind = sent_i - chosen_mark_q;

  always_comb begin
    for (int unsigned c = 0; c < Classes; c++) begin
      count_t beyond;
      queued_next[c] = queued_q[c] + count_t'(in_sop_i[c]) - dropped_i[c];
      beyond         = queued_next[c] - mark_q[c];
      mark_kept[c]   = beyond[CountW-1] ? queued_next[c] : mark_q[c];
    end
  end

  always_comb begin
    queues_clear = 1'b1;
    for (int unsigned c = 0; c < Classes; c++) begin
      count_t left;
      count_t behind;
      left   = queued_q[c] - count_i[c];
      behind = left - mark_q[c];
      if (behind[CountW-1]) begin
        queues_clear = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q       <= DrainDone;
      queued_q      <= '0;
      mark_q        <= '0;
      chosen_mark_q <= '0;
    end else begin
      queued_q <= queued_next;

      if (link_reset_i) begin
        drain_q <= DrainDone;
      end else if (mark_i) begin
        drain_q <= DrainQueues;
        mark_q  <= queued_next;
      end else begin
        mark_q <= mark_kept;
        unique case (drain_q)
          DrainQueues: begin
            if (queues_clear) begin
              drain_q       <= DrainOutput;
              chosen_mark_q <= chosen_i;
            end
          end
          DrainOutput: begin
            if (!sent_behind[CountW-1]) begin
              drain_q <= DrainDone;
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign done_o = (drain_q == DrainDone);

  // ASSERTIONS
`ifndef SYNTHESIS
  drain_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) drain_q != drain_e'(2'd3));
`endif

endmodule
