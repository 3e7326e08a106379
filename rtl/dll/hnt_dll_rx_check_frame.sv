// Receive check framing stage: TLP membership, sequence classes and the TL view of a beat.
module hnt_dll_rx_check_frame
  import hnt_dll_pkg::*;
  import hnt_dll_rx_check_pkg::*;
(
    input  logic                               clk,
    /* verilator lint_off SYNCASYNCNET */
    // Only the assertions' disable iff reads rst_n synchronously.
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               link_reset_i,
    input  logic                               dl_up_i,
    input  logic              [  DllLanes-1:0] in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The lane's valid copies in_valid_i, and its crc_ok is unset before the check.
    input  hnt_dll_rx_lane_t  [  DllLanes-1:0] in_lane_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [  DllLanes-1:0] in_crc_ok_i,
    input  hnt_dll_seq_t      [SeqOffsets-1:0] nrs_span_i,    // NEXT_RCV_SEQ + 0 to 3
    output hnt_dll_rx_frame_t                  frame_o,
    output hnt_dll_beat_t                      frame_data_o
);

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

  // LANE MEMBERSHIP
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

  assign beat = in_valid_i[0];

  for (genvar lane = 0; lane < DllLanes; lane++) begin : g_sop_cr
    assign sop_cr[lane] = tlp_credits(in_lane_i[lane].data[DllDwW-1:0]);
  end

  always_comb begin
    logic carry;  // lane continues the TLP of the lane before
    logic carry_live;
    hnt_dll_seq_t carry_seq;
    hnt_dll_tlp_cr_t carry_cr;
    carry      = open_q;
    carry_live = open_live_q;
    carry_seq  = open_seq_q;
    carry_cr   = open_cr_q;
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      sop[lane]    = beat && in_lane_i[lane].sop;
      active[lane] = beat && (in_lane_i[lane].sop || carry);
      eop[lane]    = active[lane] && in_lane_i[lane].eop;
      if (sop[lane]) begin
        live[lane]     = up_now && !link_reset_i;
        lane_seq[lane] = in_lane_i[lane].seq;
        lane_cr[lane]  = sop_cr[lane];
      end else begin
        live[lane]     = active[lane] && carry_live && !link_reset_i;
        lane_seq[lane] = carry_seq;
        lane_cr[lane]  = carry_cr;
      end
      lcrc_only[lane] = eop[lane] && !sop[lane] && (in_lane_i[lane].eop_dw == 3'd0);
      short_tlp[lane] = eop[lane] && sop[lane] && (in_lane_i[lane].eop_dw == 3'd0);
      carry           = active[lane] && !eop[lane];
      carry_live      = live[lane];
      carry_seq       = lane_seq[lane];
      carry_cr        = lane_cr[lane];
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

  // SEQUENCE CLASSES
  // Each lane's number is compared with every NEXT_RCV_SEQ the decision stage
  // may hold when it takes this beat, so that stage only selects.
  logic [DllLanes-1:0][SeqOffsets-1:0] in_order;
  logic [DllLanes-1:0][SeqOffsets-1:0] duplicate;

  for (genvar lane = 0; lane < DllLanes; lane++) begin : g_class
    for (genvar offset = 0; offset < SeqOffsets; offset++) begin : g_offset
      hnt_dll_seq_t distance;

      assign distance                = nrs_span_i[offset] - lane_seq[lane];
      assign in_order[lane][offset]  = (distance == '0);
      assign duplicate[lane][offset] = (distance != '0) && (distance <= DupWindow);
    end
  end

  // TL VIEW
  // Lanes keep their place. The LCRC DW and the DWs after it are zeroed, a lane
  // holding only the LCRC is empty, and its TLP ends at DW 7 of the lane before.
  // When that lane is lane 1 of an earlier beat, the decision stage patches the
  // beat it holds.
  logic          [DllLanes-1:0]      tl_present;
  logic          [DllLanes-1:0]      tl_sop;
  logic          [DllLanes-1:0]      tl_eop;
  logic          [DllLanes-1:0][2:0] tl_eop_dw;
  logic                              lane0_for_lane1;
  dw_mask_t                          keep;
  hnt_dll_beat_t                     data_d;

  always_comb begin
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      tl_present[lane] = active[lane] && live[lane] && !lcrc_only[lane];
      tl_sop[lane]     = sop[lane] && live[lane];
      tl_eop[lane]     = tl_present[lane] && eop[lane];
      tl_eop_dw[lane]  = short_tlp[lane] ? 3'd0 : (in_lane_i[lane].eop_dw - 3'd1);
    end
    lane0_for_lane1 = tl_present[0] && lcrc_only[1];
    if (lane0_for_lane1) begin
      tl_eop[0]    = 1'b1;
      tl_eop_dw[0] = 3'd7;
    end
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      for (int unsigned dw = 0; dw < DllLaneDw; dw++) begin
        keep[lane][dw] = tl_present[lane] && (!tl_eop[lane] || (3'(dw) <= tl_eop_dw[lane]));
      end
    end
  end

  hnt_dll_rx_frame_t frame_d;

  always_comb begin
    frame_d = '0;
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      frame_d.lane[lane].tlp_end    = eop[lane] && live[lane];
      frame_d.lane[lane].dropped    = in_lane_i[lane].bad || short_tlp[lane];
      frame_d.lane[lane].crc_ok     = in_crc_ok_i[lane];
      frame_d.lane[lane].in_order   = in_order[lane];
      frame_d.lane[lane].duplicate  = duplicate[lane];
      frame_d.lane[lane].credits    = lane_cr[lane];
      frame_d.lane[lane].tl_present = tl_present[lane];
      frame_d.lane[lane].tl_sop     = tl_sop[lane];
      frame_d.lane[lane].tl_eop     = tl_eop[lane];
      frame_d.lane[lane].tl_eop_dw  = tl_eop_dw[lane];
    end
    frame_d.valid           = beat;
    frame_d.lane0_for_lane1 = lane0_for_lane1;
    frame_d.patch_held      = lcrc_only[0] && live[0];
    frame_d.pending         = tl_present[1] && !eop[1];
  end

  for (genvar lane = 0; lane < DllLanes; lane++) begin : g_keep
    for (genvar dw = 0; dw < DllLaneDw; dw++) begin : g_dw
      assign data_d[(lane*DllLaneDw+dw)*DllDwW+:DllDwW] =
          keep[lane][dw] ? in_lane_i[lane].data[dw*DllDwW+:DllDwW] : '0;
    end
  end

  // STAGE REGISTER
  // Only the valid bit is reset. The rest loads with a valid beat.
  logic              valid_q;
  hnt_dll_rx_frame_t frame_q;
  hnt_dll_beat_t     data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (link_reset_i) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= beat;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      frame_q <= frame_d;
      data_q  <= data_d;
    end
  end

  always_comb begin
    frame_o       = frame_q;
    frame_o.valid = valid_q;
  end

  assign frame_data_o = data_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  lanes_valid_together :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_i[0] == in_valid_i[1]);
  one_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!frame_d.lane[0].tlp_end || ((in_order[0] & duplicate[0]) == '0))
    && (!frame_d.lane[1].tlp_end || ((in_order[1] & duplicate[1]) == '0)));
  patch_after_open_lane :
  assert property (@(posedge clk) disable iff (!rst_n) frame_d.patch_held |-> !sop[0]);
  nothing_live_at_link_reset :
  assert property (@(posedge clk) disable iff (!rst_n) link_reset_i |-> live == '0);
`endif

endmodule
