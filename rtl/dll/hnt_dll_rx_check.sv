// Receive TLP check, cut-through delivery to the TL and Ack/Nak scheduling.
module hnt_dll_rx_check
  import hnt_dll_pkg::*;
  import hnt_dll_rx_check_pkg::*;
(
    input  logic                                 clk,
    /* verilator lint_off SYNCASYNCNET */
    // Only the assertions' disable iff reads rst_n synchronously.
    input  logic                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the AckNak latency limit is read.
    input  hnt_dll_cfg_t                         cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 link_reset_i,
    input  logic                                 dl_up_i,
    // LANES FROM THE LCRC CHECK
    input  logic             [DllLanes-1:0]      in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The lane's valid copies in_valid_i, and its crc_ok is unset before the check.
    input  hnt_dll_rx_lane_t [DllLanes-1:0]      in_lane_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [DllLanes-1:0]      in_crc_ok_i,
    // TL RECEIVE
    output logic                                 rx_valid_o,
    output hnt_dll_beat_t                        rx_data_o,
    output logic             [DllLanes-1:0]      rx_sop_o,
    output logic             [DllLanes-1:0]      rx_eop_o,
    output logic             [DllLanes-1:0][2:0] rx_eop_dw_o,
    output logic             [DllLanes-1:0]      rx_discard_o,
    // ACK AND NAK
    output logic                                 ack_due_o,
    output logic                                 nak_due_o,
    output hnt_dll_seq_t                         acknak_seq_o,
    input  logic                                 ack_sent_i,
    input  logic                                 nak_sent_i,
    // CREDITS AND EVENTS
    output logic             [DllLanes-1:0]      rcvd_valid_o,
    output hnt_dll_tlp_cr_t  [DllLanes-1:0]      rcvd_o,
    output logic                                 tlp_accepted_o,
    output logic                                 err_bad_tlp_o
);

  localparam int unsigned AckTimerW = 16;

  // FRAMING STAGE
  hnt_dll_rx_frame_t                  frame;
  hnt_dll_beat_t                      frame_data;
  hnt_dll_seq_t      [SeqOffsets-1:0] nrs_span;  // NEXT_RCV_SEQ + 0 to 3
  logic                               beat;

  hnt_dll_rx_check_frame u_frame (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_reset_i(link_reset_i),
      .dl_up_i     (dl_up_i),
      .in_valid_i  (in_valid_i),
      .in_lane_i   (in_lane_i),
      .in_crc_ok_i (in_crc_ok_i),
      .nrs_span_i  (nrs_span),
      .frame_o     (frame),
      .frame_data_o(frame_data)
  );

  assign beat = frame.valid;

  // TLP VERDICTS
  // Ends are decided in lane order, the second against the receive state the
  // first one leaves. The framing stage classified each lane against every
  // NEXT_RCV_SEQ reachable by now, and the advance of the last beat and lane 0's
  // outcome select the class. The outcomes assume a valid beat, and the beat
  // valid selects their effect last.
  // A Nak still due when a TLP is accepted in order is replaced by an Ack due
  // at once, so the partner does not replay what has now arrived.
  logic                nak_scheduled_q;
  logic                nak_due_q;
  logic                nak_due_next;
  logic                nak_replaced;  // a due Nak became an Ack
  logic [         1:0] advance_q;  // TLPs accepted in the last cycle
  logic [         1:0] advance;
  logic [DllLanes-1:0] accept_raw;  // outcomes if the beat is valid
  logic [DllLanes-1:0] accept;
  logic [DllLanes-1:0] duplicate;
  logic [DllLanes-1:0] bad_tlp;
  logic [DllLanes-1:0] nak_new;
  logic                nak_scheduled_next;

  always_comb begin
    logic [1:0] offset;
    logic       scheduled;
    logic       nak_waiting;
    logic       replaced;
    logic       in_order;
    logic       is_duplicate;
    offset      = advance_q;
    scheduled   = nak_scheduled_q;
    nak_waiting = nak_due_q && !nak_sent_i;
    replaced    = 1'b0;
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      in_order         = frame.lane[lane].in_order[offset];
      is_duplicate     = frame.lane[lane].duplicate[offset];
      accept_raw[lane] = 1'b0;
      duplicate[lane]  = 1'b0;
      bad_tlp[lane]    = 1'b0;
      nak_new[lane]    = 1'b0;
      if (frame.lane[lane].tlp_end && !frame.lane[lane].dropped) begin
        if (!frame.lane[lane].crc_ok || (!in_order && !is_duplicate)) begin
          bad_tlp[lane] = 1'b1;
          nak_new[lane] = !scheduled;
          nak_waiting   = nak_waiting || !scheduled;
          scheduled     = 1'b1;
        end else if (in_order) begin
          accept_raw[lane] = 1'b1;
          replaced         = replaced || nak_waiting;
          nak_waiting      = 1'b0;
          scheduled        = 1'b0;
          offset           = offset + 2'd1;
        end else begin
          duplicate[lane] = 1'b1;
        end
      end
    end
    accept             = accept_raw & {DllLanes{beat}};
    duplicate          = duplicate & {DllLanes{beat}};
    bad_tlp            = bad_tlp & {DllLanes{beat}};
    nak_new            = nak_new & {DllLanes{beat}};
    nak_replaced       = replaced && beat;
    nak_scheduled_next = beat ? scheduled : nak_scheduled_q;
    nak_due_next       = beat ? nak_waiting : (nak_due_q && !nak_sent_i);
    advance            = beat ? (2'(accept_raw[0]) + 2'(accept_raw[1])) : 2'd0;
  end

  // RECEIVE SEQUENCE NUMBERS
  // NEXT_RCV_SEQ is kept with its neighbours, from NEXT_RCV_SEQ - 1 (the Ack
  // and Nak number) to NEXT_RCV_SEQ + 3, so an advance by one or two TLPs
  // selects registers, and only the two new top values need an adder.
  localparam int unsigned SeqSpan = SeqOffsets + 1;
  localparam hnt_dll_seq_t [SeqSpan-1:0] SeqSpanReset = {
    hnt_dll_seq_t'(3), hnt_dll_seq_t'(2), hnt_dll_seq_t'(1), hnt_dll_seq_t'(0), hnt_dll_seq_t'(4095)
  };

  hnt_dll_seq_t [SeqSpan-1:0] seq_span_q;
  hnt_dll_seq_t [SeqSpan+1:0] seq_span_ahead;
  hnt_dll_seq_t [SeqSpan-1:0] seq_span_next;

  assign nrs_span = seq_span_q[SeqSpan-1:1];

  always_comb begin
    seq_span_ahead[SeqSpan-1:0] = seq_span_q;
    seq_span_ahead[SeqSpan]     = seq_span_q[SeqSpan-1] + hnt_dll_seq_t'(1);
    seq_span_ahead[SeqSpan+1]   = seq_span_q[SeqSpan-1] + hnt_dll_seq_t'(2);
    for (int unsigned index = 0; index < SeqSpan; index++) begin
      case (advance)
        2'd2: seq_span_next[index] = seq_span_ahead[index+2];
        2'd1: seq_span_next[index] = seq_span_ahead[index+1];
        default: seq_span_next[index] = seq_span_q[index];
      endcase
    end
  end

  // TL VIEW OF THE BEAT
  logic [DllLanes-1:0] tl_discard;

  always_comb begin
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      tl_discard[lane] = frame.lane[lane].tl_eop && !accept_raw[lane];
    end
    if (frame.lane0_for_lane1) begin
      tl_discard[0] = !accept_raw[1];
    end
  end

  // HELD BEAT
  // A beat waits here until the next beat shows whether its open lane 1 ends
  // the TLP. Without a next beat it leaves at once unless lane 1 is still open,
  // and then lane 0 leaves alone if it ends a TLP, so an end is never kept
  // waiting for the PHY.
  logic          [DllLanes-1:0]      held_present_q;
  logic          [DllLanes-1:0]      held_sop_q;
  logic          [DllLanes-1:0]      held_eop_q;
  logic          [DllLanes-1:0][2:0] held_eop_dw_q;
  logic          [DllLanes-1:0]      held_discard_q;
  logic                              held_pending_q;
  hnt_dll_beat_t                     held_data_q;

  logic          [DllLanes-1:0]      release_lane;
  logic          [DllLanes-1:0]      out_eop;
  logic          [DllLanes-1:0][2:0] out_eop_dw;
  logic          [DllLanes-1:0]      out_discard;
  logic          [DllLanes-1:0]      keep_lane;  // held lanes still waiting after this cycle

  always_comb begin
    out_eop     = held_eop_q;
    out_eop_dw  = held_eop_dw_q;
    out_discard = held_discard_q;
    if (beat) begin
      release_lane = held_present_q;
      if (frame.patch_held) begin
        out_eop[1]     = 1'b1;
        out_eop_dw[1]  = 3'd7;
        out_discard[1] = !accept_raw[0];
      end
    end else if (!held_pending_q) begin
      release_lane = held_present_q;
    end else if (held_eop_q[0]) begin
      release_lane = 2'b01;
    end else begin
      release_lane = 2'b00;
    end
    keep_lane = held_present_q & ~release_lane;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_present_q <= '0;
      held_sop_q     <= '0;
      held_eop_q     <= '0;
      held_eop_dw_q  <= '0;
      held_discard_q <= '0;
      held_pending_q <= 1'b0;
    end else if (link_reset_i) begin
      held_present_q <= '0;
      held_sop_q     <= '0;
      held_eop_q     <= '0;
      held_eop_dw_q  <= '0;
      held_discard_q <= '0;
      held_pending_q <= 1'b0;
    end else if (beat) begin
      for (int unsigned lane = 0; lane < DllLanes; lane++) begin
        held_present_q[lane] <= frame.lane[lane].tl_present;
        held_sop_q[lane]     <= frame.lane[lane].tl_sop;
        held_eop_q[lane]     <= frame.lane[lane].tl_eop;
        held_eop_dw_q[lane]  <= frame.lane[lane].tl_eop_dw;
      end
      held_discard_q <= tl_discard;
      held_pending_q <= frame.pending;
    end else begin
      held_present_q <= keep_lane;
      held_sop_q     <= held_sop_q & keep_lane;
      held_eop_q     <= held_eop_q & keep_lane;
      held_discard_q <= held_discard_q & keep_lane;
      held_pending_q <= held_pending_q && keep_lane[1];
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      held_data_q <= frame_data;
    end
  end

  // TL BEAT REGISTER
  logic                              rx_valid_q;
  logic          [DllLanes-1:0]      rx_sop_q;
  logic          [DllLanes-1:0]      rx_eop_q;
  logic          [DllLanes-1:0][2:0] rx_eop_dw_q;
  logic          [DllLanes-1:0]      rx_discard_q;
  hnt_dll_beat_t                     rx_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q   <= 1'b0;
      rx_sop_q     <= '0;
      rx_eop_q     <= '0;
      rx_eop_dw_q  <= '0;
      rx_discard_q <= '0;
    end else if (link_reset_i) begin
      rx_valid_q   <= 1'b0;
      rx_sop_q     <= '0;
      rx_eop_q     <= '0;
      rx_eop_dw_q  <= '0;
      rx_discard_q <= '0;
    end else begin
      rx_valid_q   <= |release_lane;
      rx_sop_q     <= held_sop_q & release_lane;
      rx_eop_q     <= out_eop & release_lane;
      rx_eop_dw_q  <= out_eop_dw;
      rx_discard_q <= out_discard & release_lane;
    end
  end

  for (genvar lane = 0; lane < DllLanes; lane++) begin : g_rx_data
    always_ff @(posedge clk) begin
      if (|release_lane) begin
        rx_data_q[lane*DllLaneW+:DllLaneW] <=
            release_lane[lane] ? held_data_q[lane*DllLaneW+:DllLaneW] : '0;
      end
    end
  end

  // LINK DOWN CLOSE
  // The link state falls in the same cycle as fc_link_up, so the closing beat
  // replaces the registered beat there. A TLP ending in that beat is cut too.
  logic tl_open_q;  // the TL holds a TLP without its end
  logic tl_open_next;

  always_comb begin
    tl_open_next = tl_open_q;
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      if (rx_valid_q && rx_sop_q[lane]) begin
        tl_open_next = 1'b1;
      end
      if (rx_valid_q && rx_eop_q[lane]) begin
        tl_open_next = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_open_q <= 1'b0;
    end else if (link_reset_i) begin
      tl_open_q <= 1'b0;
    end else begin
      tl_open_q <= tl_open_next;
    end
  end

  always_comb begin
    rx_data_o = rx_data_q;
    if (link_reset_i) begin
      rx_valid_o   = tl_open_q;
      rx_sop_o     = '0;
      rx_eop_o     = {1'b0, tl_open_q};
      rx_eop_dw_o  = '0;
      rx_discard_o = {1'b0, tl_open_q};
    end else begin
      rx_valid_o   = rx_valid_q;
      rx_sop_o     = rx_sop_q;
      rx_eop_o     = rx_eop_q;
      rx_eop_dw_o  = rx_eop_dw_q;
      rx_discard_o = rx_discard_q;
    end
  end

  // RECEIVE SEQUENCE STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_span_q      <= SeqSpanReset;
      advance_q       <= '0;
      nak_scheduled_q <= 1'b0;
    end else if (link_reset_i) begin
      seq_span_q      <= SeqSpanReset;
      advance_q       <= '0;
      nak_scheduled_q <= 1'b0;
    end else begin
      seq_span_q      <= seq_span_next;
      advance_q       <= advance;
      nak_scheduled_q <= nak_scheduled_next;
    end
  end

  assign acknak_seq_o = seq_span_q[0];

  // ACK AND NAK SCHEDULE
  // An Ack or Nak sent in this cycle carries the present NEXT_RCV_SEQ - 1, so a
  // TLP accepted in the same cycle stays uncovered and restarts the timer.
  logic                 covered;
  logic                 accepted_any;
  logic                 ack_pending_q;  // accepted TLPs not yet covered by an Ack
  logic [AckTimerW-1:0] ack_timer_q;
  logic                 ack_timer_done;
  logic                 ack_due_q;

  assign covered        = ack_sent_i || nak_sent_i;
  assign accepted_any   = |accept;
  assign ack_timer_done = ack_pending_q && (ack_timer_q >= cfg_i.acknak_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_pending_q <= 1'b0;
      ack_timer_q   <= '0;
      ack_due_q     <= 1'b0;
      nak_due_q     <= 1'b0;
    end else if (link_reset_i) begin
      ack_pending_q <= 1'b0;
      ack_timer_q   <= '0;
      ack_due_q     <= 1'b0;
      nak_due_q     <= 1'b0;
    end else begin
      ack_pending_q <= (ack_pending_q && !covered) || accepted_any;
      if (covered || !ack_pending_q) begin
        ack_timer_q <= '0;
      end else if (ack_timer_q != '1) begin
        ack_timer_q <= ack_timer_q + 1'b1;
      end
      ack_due_q <= (ack_due_q && !covered) || (ack_timer_done && !covered) || (|duplicate) ||
          nak_replaced;
      nak_due_q <= nak_due_next;
    end
  end

  assign ack_due_o = ack_due_q;
  assign nak_due_o = nak_due_q;

  // CREDITS AND EVENTS
  logic                           tlp_accepted_q;
  logic                           err_bad_tlp_q;
  logic            [DllLanes-1:0] rcvd_valid_q;
  hnt_dll_tlp_cr_t [DllLanes-1:0] rcvd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlp_accepted_q <= 1'b0;
      err_bad_tlp_q  <= 1'b0;
      rcvd_valid_q   <= '0;
    end else if (link_reset_i) begin
      tlp_accepted_q <= 1'b0;
      err_bad_tlp_q  <= 1'b0;
      rcvd_valid_q   <= '0;
    end else begin
      tlp_accepted_q <= accepted_any;
      err_bad_tlp_q  <= |bad_tlp;
      rcvd_valid_q   <= {&accept, accepted_any};
    end
  end

  // Accepted TLPs fill slot 0 first
  always_ff @(posedge clk) begin
    if (accepted_any) begin
      rcvd_q[0] <= accept_raw[0] ? frame.lane[0].credits : frame.lane[1].credits;
      rcvd_q[1] <= frame.lane[1].credits;
    end
  end

  assign tlp_accepted_o = tlp_accepted_q;
  assign err_bad_tlp_o  = err_bad_tlp_q;
  assign rcvd_valid_o   = rcvd_valid_q;
  assign rcvd_o         = rcvd_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // TL framing as presented, lane by lane
  logic tl_open_check;
  logic tl_framing_ok;

  always_comb begin
    tl_open_check = tl_open_q;
    tl_framing_ok = 1'b1;
    if (rx_valid_o) begin
      for (int unsigned lane = 0; lane < DllLanes; lane++) begin
        if (rx_sop_o[lane]) begin
          tl_framing_ok = tl_framing_ok && !tl_open_check;
          tl_open_check = 1'b1;
        end
        if (rx_eop_o[lane]) begin
          tl_framing_ok = tl_framing_ok && tl_open_check;
          tl_open_check = 1'b0;
        end
      end
    end
  end

  tl_framing :
  assert property (tl_framing_ok);
  tl_discard_with_end :
  assert property (rx_valid_o |-> (rx_discard_o & ~rx_eop_o) == '0);
  no_tl_beat_outside_up :
  assert property (rx_valid_o && !dl_up_i |-> rx_eop_o == 2'b01 && rx_discard_o == 2'b01
                   && rx_sop_o == '0);
  close_once :
  assert property (link_reset_i |=> !tl_open_q);
  patch_meets_open_lane :
  assert property (beat && frame.patch_held |-> held_present_q[1] && held_pending_q);
  open_lane_continues :
  assert property (beat && held_pending_q && !link_reset_i |-> (frame.lane[0].tl_present ||
                   frame.patch_held) && !frame.lane[0].tl_sop);
  pending_lane_open :
  assert property (held_pending_q |-> held_present_q[1] && !held_eop_q[1]);
  end_leaves_next_cycle :
  assert property (held_eop_q != '0 |-> (release_lane & held_eop_q) == held_eop_q);
  one_outcome :
  assert property ((accept & duplicate) == '0 && (accept & bad_tlp) == '0
                   && (duplicate & bad_tlp) == '0);
  outcome_at_end :
  assert property (((accept | duplicate | bad_tlp) & ~{frame.lane[1].tlp_end,
                                                       frame.lane[0].tlp_end}) == '0);
  advance_bounded :
  assert property (advance_q != 2'd3);
  ack_sent_when_due :
  assert property (ack_sent_i |-> ack_due_o);
  nak_sent_when_due :
  assert property (nak_sent_i |-> nak_due_o);
  not_both_sent :
  assert property (!(ack_sent_i && nak_sent_i));
  seq_span_consecutive :
  assert property ((seq_span_q[1] == seq_span_q[0] + hnt_dll_seq_t'(1)) &&
                   (seq_span_q[2] == seq_span_q[0] + hnt_dll_seq_t'(2)) &&
                   (seq_span_q[3] == seq_span_q[0] + hnt_dll_seq_t'(3)) &&
                   (seq_span_q[4] == seq_span_q[0] + hnt_dll_seq_t'(4)));
  one_nak_per_beat :
  assert property ($onehot0(nak_new));
  nak_due_while_scheduled :
  assert property (nak_due_q |-> nak_scheduled_q);
  rcvd_slot_order :
  assert property (rcvd_valid_o[1] |-> rcvd_valid_o[0]);
  accepted_pulse :
  assert property (tlp_accepted_o == rcvd_valid_o[0]);
`endif

endmodule
