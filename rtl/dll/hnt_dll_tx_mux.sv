// Transmit lane selection between TLPs and DLLPs, with DLLP formation.
module hnt_dll_tx_mux
  import hnt_dll_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      link_reset_i,
    // TLP LANES
    input  logic          [DllLanes-1:0]              tlp_valid_i,
    input  hnt_dll_lane_t [DllLanes-1:0]              tlp_lane_i,
    input  logic                                      tlp_replay_i,
    output logic          [DllLanes-1:0]              tlp_take_o,
    // ACK AND NAK
    input  logic                                      ack_due_i,
    input  logic                                      nak_due_i,
    input  hnt_dll_seq_t                              acknak_seq_i,
    output logic                                      ack_sent_o,
    output logic                                      nak_sent_o,
    // FLOW CONTROL AND FEATURE DLLPS
    input  logic                                      fc_valid_i,
    input  logic          [  DllDwW-1:0]              fc_body_i,
    input  logic                                      fc_urgent_i,
    output logic                                      fc_taken_o,
    input  logic                                      feat_valid_i,
    input  logic          [  DllDwW-1:0]              feat_body_i,
    output logic                                      feat_taken_o,
    // PHY TRANSMIT
    output logic                                      phy_tx_valid_o,
    output hnt_dll_beat_t                             phy_tx_data_o,
    output logic          [DllLanes-1:0]              phy_tx_sop_o,
    output logic          [DllLanes-1:0]              phy_tx_eop_o,
    output logic          [DllLanes-1:0][        2:0] phy_tx_eop_dw_o,
    output logic          [DllLanes-1:0]              phy_tx_dllp_o,
    output hnt_dll_seq_t  [DllLanes-1:0]              phy_tx_seq_o,
    output logic          [DllLanes-1:0][TlpLenW-1:0] phy_tx_len_o,
    input  logic                                      phy_tx_ready_i
);

  // A non-required UpdateFC moves up to the required tier after this many
  // ready cycles, which leaves room inside the 64-cycle bound for the lanes
  // ahead of it once a TLP in progress ends, and for the other types of the
  // same update behind it.
  localparam int unsigned FcAgeLimit = 32;
  localparam int unsigned FcAgeW = $clog2(FcAgeLimit + 1);
  // Beats a TLP start may still take ahead of a waiting UpdateFC. A TLP of
  // MPS 4096 takes 65 beats, more than the whole bound, so a start that
  // would end past it lets the UpdateFC go first whatever its age. The value
  // keeps room in the 64 cycles for lane alignment, an Ack or Nak, and the
  // other types of the same update.
  localparam int unsigned FcStartRoom = 54;
  localparam int unsigned FcRoomW = $clog2(FcStartRoom + 1);

  typedef enum logic [2:0] {
    PickNone,
    PickTlp,
    PickAckNak,
    PickFc,
    PickFeat
  } pick_e;

  // DLLP BODIES
  logic [DllDwW-1:0] acknak_body;
  logic [      15:0] acknak_crc;
  logic [      15:0] fc_crc;
  logic [      15:0] feat_crc;
  logic              acknak_due;

  assign acknak_due = ack_due_i || nak_due_i;
  assign acknak_body = {
    acknak_seq_i[7:0], 4'b0000, acknak_seq_i[11:8], 8'h00, nak_due_i ? DllpNak : DllpAck
  };
  assign acknak_crc = dllp_crc16(acknak_body);
  assign fc_crc = dllp_crc16(fc_body_i);
  assign feat_crc = dllp_crc16(feat_body_i);

  // OUTPUT BEAT
  logic                                      out_valid_q;
  hnt_dll_beat_t                             out_data_q;
  logic          [DllLanes-1:0]              out_sop_q;
  logic          [DllLanes-1:0]              out_eop_q;
  logic          [DllLanes-1:0][        2:0] out_eop_dw_q;
  logic          [DllLanes-1:0]              out_dllp_q;
  hnt_dll_seq_t  [DllLanes-1:0]              out_seq_q;
  logic          [DllLanes-1:0][TlpLenW-1:0] out_len_q;
  logic                                      in_tlp_q;  // a TLP is open on the port
  logic                                      open_replay_q;
  logic          [  FcAgeW-1:0]              fc_age_q;
  logic          [ FcRoomW-1:0]              fc_room_q;
  logic                                      load;

  assign load = !link_reset_i && (!out_valid_q || phy_tx_ready_i);

  // LANE CHOICE
  // Lane 0 is chosen first and lane 1 from what is left. Every DLLP source
  // gives at most one DLLP per beat, and TLP slots are taken as a prefix.
  logic fc_high;
  pick_e [DllLanes-1:0] pick;
  logic [DllLanes-1:0] pick_slot;  // TLP slot placed in the lane
  logic [DllLanes-1:0] take;
  logic acknak_used;
  logic fc_used;
  logic feat_used;

  // A start's length in beats is taken as len_dw / 16, and the room holds
  // the two beats that estimate may miss.
  logic [DllLanes-1:0] fc_long_start;

  always_comb begin
    for (int slot = 0; slot < DllLanes; slot++) begin
      fc_long_start[slot] = tlp_valid_i[slot] && tlp_lane_i[slot].sop &&
          {1'b0, tlp_lane_i[slot].len_dw[TlpLenW-1:4]} >= (TlpLenW - 3)'(fc_room_q);
    end
  end

  assign fc_high = fc_valid_i &&
      (fc_urgent_i || fc_age_q >= FcAgeW'(FcAgeLimit) || fc_long_start != '0);

  always_comb begin
    logic open;
    logic next_slot;
    logic slot_avail;
    open        = in_tlp_q;
    next_slot   = 1'b0;
    acknak_used = 1'b0;
    fc_used     = 1'b0;
    feat_used   = 1'b0;
    take        = '0;
    pick        = {PickNone, PickNone};
    pick_slot   = '0;

    for (int lane = 0; lane < DllLanes; lane++) begin
      slot_avail = !take[DllLanes-1] && tlp_valid_i[next_slot];
      if (open) begin
        if (slot_avail) begin
          pick[lane] = PickTlp;
        end
      end else if (acknak_due && !acknak_used) begin
        pick[lane] = PickAckNak;
      end else if (fc_high && !fc_used) begin
        pick[lane] = PickFc;
      end else if (feat_valid_i && !feat_used) begin
        pick[lane] = PickFeat;
      end else if (slot_avail && !(fc_used && fc_high)) begin
        // Replayed or new lanes, never both in one cycle. No TLP starts
        // behind a required UpdateFC in its beat, because the flow-control
        // unit offers the next type of the same update one cycle later and
        // it must not wait behind a whole TLP.
        pick[lane] = PickTlp;
      end else if (fc_valid_i && !fc_used) begin
        pick[lane] = PickFc;
      end

      case (pick[lane])
        PickTlp: begin
          pick_slot[lane] = next_slot;
          take[next_slot] = 1'b1;
          open            = !tlp_lane_i[next_slot].eop;
          next_slot       = 1'b1;
        end
        PickAckNak: acknak_used = 1'b1;
        PickFc: fc_used = 1'b1;
        PickFeat: feat_used = 1'b1;
        default: ;
      endcase
    end
  end

  assign tlp_take_o   = load ? take : '0;
  assign ack_sent_o   = load && acknak_used && !nak_due_i;
  assign nak_sent_o   = load && acknak_used && nak_due_i;
  assign fc_taken_o   = load && fc_used;
  assign feat_taken_o = load && feat_used;

  // LANE CONTENTS
  hnt_dll_lane_data_t [DllLanes-1:0] lane_data;
  logic [DllLanes-1:0] lane_sop;
  logic [DllLanes-1:0] lane_eop;
  logic [DllLanes-1:0][2:0] lane_eop_dw;
  logic [DllLanes-1:0] lane_dllp;
  hnt_dll_seq_t [DllLanes-1:0] lane_seq;
  logic [DllLanes-1:0][TlpLenW-1:0] lane_len;

  function automatic hnt_dll_lane_data_t dllp_lane(logic [DllDwW-1:0] body, logic [15:0] crc);
    return {{(DllLaneW - 2 * DllDwW) {1'b0}}, 16'h0000, crc, body};
  endfunction

  always_comb begin
    hnt_dll_lane_t slot;
    for (int lane = 0; lane < DllLanes; lane++) begin
      slot              = tlp_lane_i[pick_slot[lane]];
      lane_data[lane]   = '0;
      lane_sop[lane]    = 1'b0;
      lane_eop[lane]    = 1'b0;
      lane_eop_dw[lane] = '0;
      lane_dllp[lane]   = 1'b0;
      lane_seq[lane]    = '0;
      lane_len[lane]    = '0;
      case (pick[lane])
        PickTlp: begin
          lane_data[lane]   = slot.data;
          lane_sop[lane]    = slot.sop;
          lane_eop[lane]    = slot.eop;
          lane_eop_dw[lane] = slot.eop ? slot.eop_dw : 3'd0;
          lane_seq[lane]    = slot.sop ? slot.seq : '0;
          lane_len[lane]    = slot.sop ? slot.len_dw : '0;
        end
        PickAckNak: begin
          lane_data[lane] = dllp_lane(acknak_body, acknak_crc);
          lane_dllp[lane] = 1'b1;
        end
        PickFc: begin
          lane_data[lane] = dllp_lane(fc_body_i, fc_crc);
          lane_dllp[lane] = 1'b1;
        end
        PickFeat: begin
          lane_data[lane] = dllp_lane(feat_body_i, feat_crc);
          lane_dllp[lane] = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // OUTPUT REGISTERS
  logic in_tlp_next;

  always_comb begin
    in_tlp_next = in_tlp_q;
    for (int lane = 0; lane < DllLanes; lane++) begin
      if (pick[lane] == PickTlp) begin
        in_tlp_next = !lane_eop[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      in_tlp_q    <= 1'b0;
      fc_age_q    <= '0;
      fc_room_q   <= FcRoomW'(FcStartRoom);
    end else if (link_reset_i) begin
      out_valid_q <= 1'b0;
      in_tlp_q    <= 1'b0;
      fc_age_q    <= '0;
      fc_room_q   <= FcRoomW'(FcStartRoom);
    end else begin
      if (load) begin
        out_valid_q <= (pick[0] != PickNone);
        in_tlp_q    <= in_tlp_next;
      end
      // The age carries over to an UpdateFC that follows the one taken
      // with no idle cycle, because both answer the same update request.
      if (!fc_valid_i) begin
        fc_age_q  <= '0;
        fc_room_q <= FcRoomW'(FcStartRoom);
      end else if (phy_tx_ready_i) begin
        if (fc_age_q < FcAgeW'(FcAgeLimit)) begin
          fc_age_q <= fc_age_q + 1'b1;
        end
        if (fc_room_q != '0) begin
          fc_room_q <= fc_room_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_replay_q <= 1'b0;
    end else if (tlp_take_o != '0) begin
      open_replay_q <= tlp_replay_i;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int lane = 0; lane < DllLanes; lane++) begin
        out_data_q[lane*DllLaneW+:DllLaneW] <= lane_data[lane];
      end
      out_sop_q    <= lane_sop;
      out_eop_q    <= lane_eop;
      out_eop_dw_q <= lane_eop_dw;
      out_dllp_q   <= lane_dllp;
      out_seq_q    <= lane_seq;
      out_len_q    <= lane_len;
    end
  end

  assign phy_tx_valid_o  = out_valid_q;
  assign phy_tx_data_o   = out_data_q;
  assign phy_tx_sop_o    = out_valid_q ? out_sop_q : '0;
  assign phy_tx_eop_o    = out_valid_q ? out_eop_q : '0;
  assign phy_tx_eop_dw_o = out_valid_q ? out_eop_dw_q : '0;
  assign phy_tx_dllp_o   = out_valid_q ? out_dllp_q : '0;
  assign phy_tx_seq_o    = out_valid_q ? out_seq_q : '0;
  assign phy_tx_len_o    = out_valid_q ? out_len_q : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || link_reset_i); tlp_slots_prefix :
  assert property (tlp_valid_i[1] |-> tlp_valid_i[0]);
  take_is_prefix :
  assert property (tlp_take_o != 2'b10);
  take_only_offered :
  assert property ((tlp_take_o & ~tlp_valid_i) == '0);
  no_gap_inside_tlp :
  assert property (load && in_tlp_q |-> tlp_valid_i[0]);
  no_gap_inside_beat :
  assert property (load && pick[0] == PickTlp && !lane_eop[0] && !in_tlp_q |-> pick[1] == PickTlp);
  open_tlp_keeps_source :
  assert property (load && in_tlp_q |-> tlp_replay_i == open_replay_q);
  open_lane_continues :
  assert property (load && in_tlp_q |-> !tlp_lane_i[0].sop);
  new_packet_is_start :
  assert property (load && !in_tlp_q && take[0] && !tlp_take_o[1] |-> tlp_lane_i[0].sop);
  beat_held_while_not_ready :
  assert property (out_valid_q && !phy_tx_ready_i |=> $stable(
      {out_valid_q, out_data_q, out_sop_q, out_eop_q, out_dllp_q, out_seq_q, out_len_q}
  ));
  one_acknak_pulse :
  assert property (!(ack_sent_o && nak_sent_o));
  fc_taken_when_valid :
  assert property (fc_taken_o |-> fc_valid_i);
  feat_taken_when_valid :
  assert property (feat_taken_o |-> feat_valid_i);
  dllp_lane_outside_tlp :
  assert property ((phy_tx_dllp_o & (phy_tx_sop_o | phy_tx_eop_o)) == '0);
  aged_fc_leaves :
  assert property (fc_high && load && !in_tlp_q |-> fc_taken_o);
`endif

endmodule
