// Chosen TLPs to the DLL: grant FIFO, output stage, link-down cut and transfer counts.
module hnt_tx_arb_out
  import hnt_pkg::*;
  import hnt_tx_arb_pkg::*;
#(
    parameter int unsigned CountW = 8
) (
    input  logic                         clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal, which is no
    // synchronous use in logic.
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         link_down_i,
    input  logic                         link_clear_i,
    // CHOICE
    input  logic                         grant_i,
    input  tx_class_e                    grant_class_i,
    input  tx_grant_t                    grant_entry_i,
    input  logic                         second_i,
    input  tx_class_e                    second_class_i,
    input  tx_grant_t                    second_entry_i,
    output logic                         grant_ready_o,
    // QUEUE BEAT STREAMS
    input  logic      [Classes-1:0][1:0] slot_valid_i,
    input  beat_t     [Classes-1:0][1:0] slot_data_i,
    output logic      [Classes-1:0][1:0] slot_take_o,
    // DLL TRANSMIT
    output logic                         tx_valid_o,
    output beat_t                        tx_data_o,
    output logic      [  Lanes-1:0]      tx_sop_o,
    output logic      [  Lanes-1:0]      tx_eop_o,
    output logic      [  Lanes-1:0][2:0] tx_eop_dw_o,
    input  logic                         tx_wait_i,
    output logic      [  Lanes-1:0]      rd_sent_valid_o,  // slot 0 is the older read
    output tag_t      [  Lanes-1:0]      rd_sent_tag_o,
    // TRANSFER STATUS
    output logic                         open_o,           // a TLP has started and not ended
    output logic      [ CountW-1:0]      chosen_o,
    output logic      [ CountW-1:0]      sent_o,
    output logic      [ CountW-1:0]      pnm_inflight_o,
    // The beat as packed, before the link-down cut, for the order checks of the arbiter.
    output logic                         out_xfer_o,
    output tx_out_t                      out_beat_o
);

  typedef logic [CountW-1:0] count_t;

  // GRANT FIFO
  // Two in and two out per cycle. It shifts toward entry 0, so the two oldest grants reach
  // the output stage from flops.
  localparam int unsigned GrantDepth = 4;
  localparam int unsigned GrantAw = $clog2(GrantDepth);

  tx_grant_t [GrantDepth-1:0] grant_mem_q;
  logic      [     GrantAw:0] grant_count_q;
  logic      [           1:0] out_grant_valid;
  tx_grant_t [           1:0] out_grant;
  logic      [           1:0] out_grant_take;
  tx_grant_t [GrantDepth-1:0] grant_mem_d;

  assign grant_ready_o = (grant_count_q <= (GrantAw + 1)'(GrantDepth - 2));

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      out_grant_valid[k] = (grant_count_q > (GrantAw + 1)'(k));
      out_grant[k]       = grant_mem_q[k];
    end
  end

  always_comb begin
    logic [GrantAw:0] kept;
    kept = grant_count_q - (GrantAw + 1)'(out_grant_take);
    for (int unsigned i = 0; i < GrantDepth; i++) begin
      logic [GrantAw+1:0] from;
      from = (GrantAw + 2)'(i) + (GrantAw + 2)'(out_grant_take);
      grant_mem_d[i] = grant_mem_q[i];
      if (from < (GrantAw + 2)'(GrantDepth)) begin
        grant_mem_d[i] = grant_mem_q[from[GrantAw-1:0]];
      end
      if ((GrantAw + 1)'(i) == kept) begin
        grant_mem_d[i] = grant_entry_i;
      end else if ((GrantAw + 1)'(i) == kept + 1'b1) begin
        grant_mem_d[i] = second_entry_i;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_count_q <= '0;
    end else if (link_clear_i) begin
      grant_count_q <= '0;
    end else begin
      grant_count_q <= grant_count_q - (GrantAw + 1)'(out_grant_take) + (GrantAw + 1)'(grant_i)
                       + (GrantAw + 1)'(second_i);
    end
  end

  always_ff @(posedge clk) begin
    grant_mem_q <= grant_mem_d;
  end

  // OUTPUT STAGE
  // No TLP starts after link down, only the one already open is finished.
  logic    [1:0] pack_grant_valid;
  logic          out_valid;
  tx_out_t       out_beat;
  logic          out_xfer;
  logic          open_q;

  assign pack_grant_valid = out_grant_valid & {2{!link_down_i}};

  hnt_tx_arb_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_i      (link_clear_i),
      .grant_valid_i(pack_grant_valid),
      .grant_i      (out_grant),
      .grant_take_o (out_grant_take),
      .slot_valid_i (slot_valid_i),
      .slot_data_i  (slot_data_i),
      .slot_take_o  (slot_take_o),
      .out_valid_o  (out_valid),
      .out_ready_i  (!tx_wait_i),
      .out_o        (out_beat)
  );

  // A beat packed before link down can hold a new start behind the end of the open TLP. The
  // start and its lanes are cut from the beat, so only the open TLP is finished.
  logic [Lanes-1:0] lane_cut;

  always_comb begin
    logic cut;
    cut = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      cut         = cut || (link_down_i && out_beat.sop[l]);
      lane_cut[l] = cut;
    end
  end

  assign tx_valid_o = out_valid && !link_clear_i;
  assign tx_sop_o   = out_beat.sop & ~lane_cut;
  assign tx_eop_o   = out_beat.eop & ~lane_cut;
  assign out_xfer   = tx_valid_o && !tx_wait_i;
  assign out_xfer_o = out_xfer;
  assign out_beat_o = out_beat;

  // READ STARTS
  // Reads fill slot 0 first, so slot 1 holds the read in lane 1 when lane 0 has one too.
  logic report;

  assign report             = out_xfer && !link_down_i;
  assign rd_sent_valid_o[0] = report && (out_beat.read_end != '0);
  assign rd_sent_tag_o[0]   = out_beat.read_end[0] ? out_beat.tag[0] : out_beat.tag[1];
  assign rd_sent_valid_o[1] = report && (out_beat.read_end == '1);
  assign rd_sent_tag_o[1]   = out_beat.tag[1];

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      tx_data_o[l*LaneW+:LaneW] = lane_cut[l] ? '0 : out_beat.data[l*LaneW+:LaneW];
      tx_eop_dw_o[l]            = lane_cut[l] ? '0 : out_beat.eop_dw[l];
    end
  end

  // TRANSFER ACCOUNTING
  logic   [1:0] xfer_ends;
  logic   [1:0] xfer_pnm_ends;
  logic         open_d;
  count_t       chosen_q;
  count_t       sent_q;
  count_t       pnm_inflight_q;

  always_comb begin
    xfer_ends     = '0;
    xfer_pnm_ends = '0;
    open_d        = open_q;
    if (out_xfer) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        xfer_ends = xfer_ends + 2'(tx_eop_o[l]);
        xfer_pnm_ends = xfer_pnm_ends + 2'(tx_eop_o[l] && (out_beat.lane_class[l] != ClassCpl));
        if (tx_sop_o[l]) begin
          open_d = 1'b1;
        end
        if (tx_eop_o[l]) begin
          open_d = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 1'b0;
      chosen_q       <= '0;
      sent_q         <= '0;
      pnm_inflight_q <= '0;
    end else if (link_clear_i) begin
      open_q         <= 1'b0;
      chosen_q       <= '0;
      sent_q         <= '0;
      pnm_inflight_q <= '0;
    end else begin
      open_q <= open_d;
      chosen_q <= chosen_q + count_t'(grant_i) + count_t'(second_i);
      sent_q <= sent_q + count_t'(xfer_ends);
      pnm_inflight_q <= pnm_inflight_q + count_t'(grant_i && (grant_class_i != ClassCpl))
                        + count_t'(second_i && (second_class_i != ClassCpl))
                        - count_t'(xfer_pnm_ends);
    end
  end

  assign open_o         = open_q;
  assign chosen_o       = chosen_q;
  assign sent_o         = sent_q;
  assign pnm_inflight_o = pnm_inflight_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  grant_fifo_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) grant_count_q <= (GrantAw + 1)'(GrantDepth));
  grant_take_held :
  assert property (@(posedge clk) disable iff (!rst_n || link_clear_i)
    (GrantAw + 1)'(out_grant_take) <= grant_count_q);

  // Output framing under wait
  logic frame_bad;

  always_comb begin
    logic open_lane;
    open_lane = open_q;
    frame_bad = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (tx_sop_o[l]) begin
        frame_bad = frame_bad || open_lane;
        open_lane = 1'b1;
      end
      if (tx_eop_o[l]) begin
        frame_bad = frame_bad || !open_lane;
        open_lane = 1'b0;
      end
    end
  end

  out_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || link_clear_i) open_q |-> tx_valid_o);
  out_framing :
  assert property (@(posedge clk) disable iff (!rst_n || link_clear_i) tx_valid_o |-> !frame_bad);
  out_lane0_used :
  assert property (@(posedge clk) disable iff (!rst_n || link_clear_i)
    tx_valid_o |-> open_q || tx_sop_o[0] || tx_sop_o[1]);
  idle_counts :
  assert property (@(posedge clk) disable iff (!rst_n || link_clear_i)
    (chosen_q - sent_q) <= count_t'(10) && pnm_inflight_q <= count_t'(10));
`endif

endmodule
