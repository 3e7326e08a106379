// Configuration safe points, function-level reset and link down.
module hnt_cfg_ctl
  import hnt_pkg::*;
#(
    parameter int unsigned NumUnits = 5
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    cfg_req_i,
    input  hnt_cfg_t                cfg_i,
    output logic                    cfg_ack_o,
    input  logic                    fc_link_up_i,
    output hnt_cfg_t                cfg_next_o,
    output logic                    cfg_pend_o,
    input  logic     [NumUnits-1:0] cfg_adopted_i,
    output logic                    drain_mark_o,
    input  logic                    drain_done_i,
    output logic                    fn_reset_o,
    output logic                    link_reset_o,
    input  logic     [NumUnits+1:0] fn_idle_i,
    input  logic                    tags_pending_i,
    output logic                    tx_pending_o
);

  // Units answer from a registered compare, so a status input is trusted only
  // from the second cycle after the change it answers.
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  typedef enum logic [2:0] {
    StIdle,
    StAdopt,
    StDrain,
    StReset,
    StAck
  } state_e;

  state_e                 state_q;
  state_e                 state_d;
  hnt_cfg_t               cfg_next_q;
  logic                   flr_active_q;
  logic                   flr_active_d;
  logic                   link_reset_d;
  logic                   link_reset_q;
  logic                   fn_reset_q;
  logic     [SettleW-1:0] settle_q;
  logic     [SettleW-1:0] settle_d;
  logic                   settled;
  logic                   load_cfg;
  logic                   flr_replace;
  logic                   all_adopted;
  logic                   all_idle;
  logic                   drain_mark_d;
  logic                   drain_mark_q;

  // LINK RESET
  // Both resets leave from flops because they fan out to every unit, so link
  // down takes effect, and ends, one cycle after fc_link_up changes.
  // rst_n is legal only while the link is down, so the link has been seen
  // low at every reset and the first link up after it ends link down.
  assign link_reset_d = !fc_link_up_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_reset_q <= 1'b1;
      fn_reset_q   <= 1'b1;
    end else begin
      link_reset_q <= link_reset_d;
      fn_reset_q   <= flr_active_d || link_reset_d;
    end
  end

  // The reset also forces both outputs, so every port is quiet from the start
  // of a reset even where the flops have not yet seen a reset edge.
  assign link_reset_o = link_reset_q || !rst_n;
  assign fn_reset_o = fn_reset_q || !rst_n;

  assign tx_pending_o = tags_pending_i;

  // REQUEST SEQUENCE
  assign all_adopted = &cfg_adopted_i;
  assign all_idle = &fn_idle_i;
  assign settled = (settle_q == '0);

  // Only a struct with flr set may replace a pending one.
  assign flr_replace = cfg_req_i && cfg_i.flr && !cfg_next_q.flr
                       && ((state_q == StAdopt) || (state_q == StDrain));

  always_comb begin
    state_d      = state_q;
    flr_active_d = flr_active_q;
    settle_d     = settled ? settle_q : settle_q - 1'b1;
    load_cfg     = 1'b0;
    drain_mark_d = 1'b0;

    unique case (state_q)
      StIdle: begin
        if (cfg_req_i) begin
          load_cfg = 1'b1;
          settle_d = SettleW'(SettleCycles - 1);
          if (cfg_i.flr) begin
            flr_active_d = 1'b1;
            state_d      = StReset;
          end else begin
            state_d = StAdopt;
          end
        end
      end

      StAdopt: begin
        if (flr_replace) begin
          load_cfg     = 1'b1;
          settle_d     = SettleW'(SettleCycles - 1);
          flr_active_d = 1'b1;
          state_d      = StReset;
        end else if (settled && all_adopted) begin
          drain_mark_d = 1'b1;
          settle_d     = SettleW'(SettleCycles);
          state_d      = StDrain;
        end
      end

      StDrain: begin
        if (flr_replace) begin
          load_cfg     = 1'b1;
          settle_d     = SettleW'(SettleCycles - 1);
          flr_active_d = 1'b1;
          state_d      = StReset;
        end else if (settled && drain_done_i) begin
          // leaving function reset: fn_reset_o falls with the acknowledge
          flr_active_d = 1'b0;
          state_d      = StAck;
        end
      end

      StReset: begin
        if (settled && all_idle) begin
          state_d = StAck;
        end
      end

      StAck: begin
        state_d = StIdle;
      end

      default: begin
        state_d = StIdle;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= StIdle;
      flr_active_q <= 1'b0;
      settle_q     <= '0;
      drain_mark_q <= 1'b0;
      cfg_next_q   <= '0;
    end else begin
      state_q      <= state_d;
      flr_active_q <= flr_active_d;
      settle_q     <= settle_d;
      drain_mark_q <= drain_mark_d;
      if (load_cfg) begin
        cfg_next_q <= cfg_i;
      end
    end
  end

  assign cfg_next_o   = cfg_next_q;
  assign cfg_pend_o   = (state_q == StAdopt) || (state_q == StDrain) || (state_q == StReset);
  assign cfg_ack_o    = (state_q == StAck);
  assign drain_mark_o = drain_mark_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The reset is used synchronously only to disable the properties below.
  /* verilator lint_off SYNCASYNCNET */
  req_held_until_ack :
  assume property (@(posedge clk) disable iff (!rst_n) cfg_req_i && !cfg_ack_o |=> cfg_req_i);
  req_low_after_ack :
  assume property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |=> !cfg_req_i);
  ack_only_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |-> cfg_req_i);
  ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |=> !cfg_ack_o);
  fn_reset_covers_link :
  assert property (@(posedge clk) disable iff (!rst_n) link_reset_o |-> fn_reset_o);
  next_stable_pending :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_pend_o && $past(
      cfg_pend_o
  ) |-> $stable(
      cfg_next_o
  ) || (cfg_next_o.flr && !$past(
      cfg_next_o.flr
  )));
  mark_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_mark_o |-> cfg_pend_o && !cfg_next_o.flr);
  ack_answers_request :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack_o |-> cfg_next_o == cfg_i);
  flr_holds_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_next_o.flr && !cfg_pend_o |-> fn_reset_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
