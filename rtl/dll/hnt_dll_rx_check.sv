// Receive TLP check, cut-through delivery to the TL and Ack/Nak scheduling.
module hnt_dll_rx_check
  import hnt_dll_pkg::*;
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
  localparam hnt_dll_seq_t DupWindow = hnt_dll_seq_t'(MaxUnacked);  // farthest duplicate distance

  typedef logic [DllLanes-1:0][DllLaneDw-1:0] dw_mask_t;

  // LINK UP AT THE PHY
  // A TLP is delivered when its start beat reached the PHY port in DL_Up. The
  // flag travels beside the LCRC pipeline and is cleared with the link.
  logic [LcrcLatency-1:0] up_pipe_q;
  logic                   up_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_pipe_q <= '0;
    end else if (link_reset_i) begin
      up_pipe_q <= '0;
    end else begin
      up_pipe_q <= {up_pipe_q[LcrcLatency-2:0], dl_up_i};
    end
  end

  assign up_now = up_pipe_q[LcrcLatency-1];

  // INPUT FRAMING
  logic                           beat;
  logic                           open_q;  // a TLP continues past the last beat
  logic                           open_live_q;  // and it is delivered
  hnt_dll_seq_t                   open_seq_q;
  hnt_dll_tlp_cr_t                open_cr_q;
  logic            [DllLanes-1:0] active;  // lane carries part of a TLP
  logic            [DllLanes-1:0] live;  // and that TLP is delivered
  logic            [DllLanes-1:0] sop;
  logic            [DllLanes-1:0] eop;
  logic            [DllLanes-1:0] lcrc_only;  // end lane holding only the LCRC DW
  logic            [DllLanes-1:0] short_tlp;  // a start and end lane with no DW before the LCRC
  hnt_dll_seq_t    [DllLanes-1:0] lane_seq;  // sequence number of the lane's TLP
  hnt_dll_tlp_cr_t [DllLanes-1:0] lane_cr;
  hnt_dll_tlp_cr_t [DllLanes-1:0] sop_cr;
  hnt_dll_seq_t    [DllLanes-1:0] distance;  // NEXT_RCV_SEQ - seq before lane 0
  hnt_dll_seq_t    [DllLanes-1:0] distance_next;  // the same after one acceptance
  hnt_dll_seq_t    [DllLanes-1:0] sop_distance;
  hnt_dll_seq_t    [DllLanes-1:0] sop_distance_next;
  hnt_dll_seq_t                   open_distance;
  hnt_dll_seq_t                   open_distance_next;
  hnt_dll_seq_t                   nrs_q;  // NEXT_RCV_SEQ

  assign beat               = in_valid_i[0];

  // Distances to NEXT_RCV_SEQ are formed for every source of a sequence number
  // beside the framing, which then only selects.
  assign open_distance      = nrs_q - open_seq_q;
  assign open_distance_next = nrs_q - open_seq_q + hnt_dll_seq_t'(1);

  for (genvar lane = 0; lane < DllLanes; lane++) begin : g_sop_distance
    assign sop_distance[lane]      = nrs_q - in_lane_i[lane].seq;
    assign sop_distance_next[lane] = nrs_q - in_lane_i[lane].seq + hnt_dll_seq_t'(1);
  end

  for (genvar lane = 0; lane < DllLanes; lane++) begin : g_sop_cr
    assign sop_cr[lane] = tlp_credits(in_lane_i[lane].data[DllDwW-1:0]);
  end

  always_comb begin
    logic carry;  // lane continues the TLP of the lane before
    logic carry_live;
    hnt_dll_seq_t carry_seq;
    hnt_dll_tlp_cr_t carry_cr;
    hnt_dll_seq_t carry_distance;
    hnt_dll_seq_t carry_distance_next;
    carry               = open_q;
    carry_live          = open_live_q;
    carry_seq           = open_seq_q;
    carry_cr            = open_cr_q;
    carry_distance      = open_distance;
    carry_distance_next = open_distance_next;
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      sop[lane]    = beat && in_lane_i[lane].sop;
      active[lane] = beat && (in_lane_i[lane].sop || carry);
      eop[lane]    = active[lane] && in_lane_i[lane].eop;
      if (sop[lane]) begin
        live[lane]          = up_now;
        lane_seq[lane]      = in_lane_i[lane].seq;
        lane_cr[lane]       = sop_cr[lane];
        distance[lane]      = sop_distance[lane];
        distance_next[lane] = sop_distance_next[lane];
      end else begin
        live[lane]          = active[lane] && carry_live;
        lane_seq[lane]      = carry_seq;
        lane_cr[lane]       = carry_cr;
        distance[lane]      = carry_distance;
        distance_next[lane] = carry_distance_next;
      end
      lcrc_only[lane]     = eop[lane] && !sop[lane] && (in_lane_i[lane].eop_dw == 3'd0);
      short_tlp[lane]     = eop[lane] && sop[lane] && (in_lane_i[lane].eop_dw == 3'd0);
      carry               = active[lane] && !eop[lane];
      carry_live          = live[lane];
      carry_seq           = lane_seq[lane];
      carry_cr            = lane_cr[lane];
      carry_distance      = distance[lane];
      carry_distance_next = distance_next[lane];
    end
  end

  logic open_next;
  logic open_live_next;

  assign open_next      = beat ? (active[DllLanes-1] && !eop[DllLanes-1]) : open_q;
  assign open_live_next = (beat ? live[DllLanes-1] : open_live_q) && open_next && !link_reset_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      open_live_q <= 1'b0;
    end else begin
      open_q      <= open_next;
      open_live_q <= open_live_next;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      open_seq_q <= lane_seq[DllLanes-1];
      open_cr_q  <= lane_cr[DllLanes-1];
    end
  end

  // TLP VERDICTS
  // Ends are decided in lane order, the second against the receive state the
  // first one leaves, so lane 0's outcome selects between lane 1's distances.
  logic                        nak_scheduled_q;
  logic         [DllLanes-1:0] tlp_end;
  logic         [DllLanes-1:0] dropped;  // ended bad by the PHY
  logic         [DllLanes-1:0] accept;
  logic         [DllLanes-1:0] duplicate;
  logic         [DllLanes-1:0] bad_tlp;
  logic         [DllLanes-1:0] nak_new;
  hnt_dll_seq_t                nrs_next;
  logic                        nak_scheduled_next;

  for (genvar lane = 0; lane < DllLanes; lane++) begin : g_distance
    assign tlp_end[lane] = eop[lane] && live[lane];
    assign dropped[lane] = in_lane_i[lane].bad || short_tlp[lane];
  end

  always_comb begin
    logic         accepted_before;
    logic         scheduled;
    hnt_dll_seq_t gap;
    accepted_before = 1'b0;
    scheduled       = nak_scheduled_q;
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      gap             = accepted_before ? distance_next[lane] : distance[lane];
      accept[lane]    = 1'b0;
      duplicate[lane] = 1'b0;
      bad_tlp[lane]   = 1'b0;
      nak_new[lane]   = 1'b0;
      if (tlp_end[lane] && !dropped[lane]) begin
        if (!in_crc_ok_i[lane] || (gap > DupWindow)) begin
          bad_tlp[lane] = 1'b1;
          nak_new[lane] = !scheduled;
          scheduled     = 1'b1;
        end else if (gap == '0) begin
          accept[lane]    = 1'b1;
          scheduled       = 1'b0;
          accepted_before = 1'b1;
        end else begin
          duplicate[lane] = 1'b1;
        end
      end
    end
    nak_scheduled_next = scheduled;
  end

  hnt_dll_seq_t acknak_seq_q;  // NEXT_RCV_SEQ - 1
  hnt_dll_seq_t acknak_seq_next;

  always_comb begin
    case (accept)
      2'b11: begin
        nrs_next        = nrs_q + hnt_dll_seq_t'(2);
        acknak_seq_next = acknak_seq_q + hnt_dll_seq_t'(2);
      end
      2'b01, 2'b10: begin
        nrs_next        = nrs_q + hnt_dll_seq_t'(1);
        acknak_seq_next = acknak_seq_q + hnt_dll_seq_t'(1);
      end
      default: begin
        nrs_next        = nrs_q;
        acknak_seq_next = acknak_seq_q;
      end
    endcase
  end

  // TL VIEW OF THE BEAT
  // Lanes keep their place. The LCRC DW and the DWs after it are zeroed, a lane
  // holding only the LCRC is empty, and its TLP ends at DW 7 of the lane before.
  // When that lane is lane 1 of an earlier beat, the held beat is patched.
  logic          [DllLanes-1:0]      tl_present;
  logic          [DllLanes-1:0]      tl_sop;
  logic          [DllLanes-1:0]      tl_eop;
  logic          [DllLanes-1:0][2:0] tl_eop_dw;
  logic          [DllLanes-1:0]      tl_discard;
  logic                              tl_pending;  // lane 1 may still become the TL end
  logic                              patch_held;
  dw_mask_t                          tl_keep;
  hnt_dll_beat_t                     tl_data;

  always_comb begin
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      tl_present[lane] = active[lane] && live[lane] && !lcrc_only[lane];
      tl_sop[lane]     = sop[lane] && live[lane];
      tl_eop[lane]     = tl_present[lane] && eop[lane];
      tl_eop_dw[lane]  = short_tlp[lane] ? 3'd0 : (in_lane_i[lane].eop_dw - 3'd1);
      tl_discard[lane] = tl_eop[lane] && !accept[lane];
    end
    // Lane 0 ends where lane 1 holds only the LCRC of the same TLP
    if (tl_present[0] && lcrc_only[1]) begin
      tl_eop[0]     = 1'b1;
      tl_eop_dw[0]  = 3'd7;
      tl_discard[0] = !accept[1];
    end
    tl_pending = tl_present[1] && !eop[1];
    patch_held = lcrc_only[0] && live[0];
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      for (int unsigned dw = 0; dw < DllLaneDw; dw++) begin
        tl_keep[lane][dw] = tl_present[lane] && (!tl_eop[lane] || (3'(dw) <= tl_eop_dw[lane]));
      end
    end
  end

  for (genvar lane = 0; lane < DllLanes; lane++) begin : g_keep
    for (genvar dw = 0; dw < DllLaneDw; dw++) begin : g_dw
      assign tl_data[(lane*DllLaneDw+dw)*DllDwW+:DllDwW] =
          tl_keep[lane][dw] ? in_lane_i[lane].data[dw*DllDwW+:DllDwW] : '0;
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
      if (patch_held) begin
        out_eop[1]     = 1'b1;
        out_eop_dw[1]  = 3'd7;
        out_discard[1] = !accept[0];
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
      held_present_q <= tl_present;
      held_sop_q     <= tl_sop;
      held_eop_q     <= tl_eop;
      held_eop_dw_q  <= tl_eop_dw;
      held_discard_q <= tl_discard;
      held_pending_q <= tl_pending;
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
      held_data_q <= tl_data;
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
      nrs_q           <= '0;
      acknak_seq_q    <= '1;
      nak_scheduled_q <= 1'b0;
    end else if (link_reset_i) begin
      nrs_q           <= '0;
      acknak_seq_q    <= '1;
      nak_scheduled_q <= 1'b0;
    end else begin
      nrs_q           <= nrs_next;
      acknak_seq_q    <= acknak_seq_next;
      nak_scheduled_q <= nak_scheduled_next;
    end
  end

  assign acknak_seq_o = acknak_seq_q;

  // ACK AND NAK SCHEDULE
  // An Ack or Nak sent in this cycle carries the present NEXT_RCV_SEQ - 1, so a
  // TLP accepted in the same cycle stays uncovered and restarts the timer.
  logic                 covered;
  logic                 accepted_any;
  logic                 ack_pending_q;  // accepted TLPs not yet covered by an Ack
  logic [AckTimerW-1:0] ack_timer_q;
  logic                 ack_timer_done;
  logic                 ack_due_q;
  logic                 nak_due_q;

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
      ack_due_q <= (ack_due_q && !covered) || (ack_timer_done && !covered) || (|duplicate);
      nak_due_q <= (nak_due_q && !nak_sent_i) || (|nak_new);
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
      rcvd_q[0] <= accept[0] ? lane_cr[0] : lane_cr[1];
      rcvd_q[1] <= lane_cr[1];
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

  lanes_valid_together :
  assert property (in_valid_i[0] == in_valid_i[1]);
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
  assert property (beat && patch_held |-> held_present_q[1] && held_pending_q);
  open_lane_continues :
  assert property (beat && held_pending_q && !link_reset_i |-> active[0] && !sop[0]);
  pending_lane_open :
  assert property (held_pending_q |-> held_present_q[1] && !held_eop_q[1]);
  end_leaves_next_cycle :
  assert property (held_eop_q != '0 |-> (release_lane & held_eop_q) == held_eop_q);
  one_outcome :
  assert property ((accept & duplicate) == '0 && (accept & bad_tlp) == '0
                   && (duplicate & bad_tlp) == '0);
  outcome_at_end :
  assert property (((accept | duplicate | bad_tlp) & ~tlp_end) == '0);
  ack_sent_when_due :
  assert property (ack_sent_i |-> ack_due_o);
  nak_sent_when_due :
  assert property (nak_sent_i |-> nak_due_o);
  not_both_sent :
  assert property (!(ack_sent_i && nak_sent_i));
  acknak_seq_tracks :
  assert property (acknak_seq_q == nrs_q - hnt_dll_seq_t'(1));
  one_nak_per_beat :
  assert property ($onehot0(nak_new));
  rcvd_slot_order :
  assert property (rcvd_valid_o[1] |-> rcvd_valid_o[0]);
  accepted_pulse :
  assert property (tlp_accepted_o == rcvd_valid_o[0]);
`endif

endmodule
