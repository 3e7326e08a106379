// Output stage: streams chosen TLPs, packs starts at lane boundaries, drives the DLL register.
module hnt_tx_arb_pack
  import hnt_pkg::*;
  import hnt_tx_arb_pkg::*;
(
    input  logic                         clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal, which is no
    // synchronous use in logic.
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         clear_i,
    // CHOSEN TLPS, OLDEST FIRST
    input  logic      [        1:0]      grant_valid_i,
    input  tx_grant_t [        1:0]      grant_i,
    output logic      [        1:0]      grant_take_o,   // grants taken, 0 to 2
    // QUEUE BEAT STREAMS, NEXT TWO BEATS PER CLASS
    input  logic      [Classes-1:0][1:0] slot_valid_i,
    input  beat_t     [Classes-1:0][1:0] slot_data_i,
    output logic      [Classes-1:0][1:0] slot_take_o,    // beats taken, 0 to 2
    // OUTPUT REGISTER
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output tx_out_t                      out_o
);

  typedef logic [LaneW-1:0] lane_t;

  // CURRENT TLP
  logic                       cur_valid_q;
  tx_class_e                  cur_class_q;
  logic      [  BeatCntW-1:0] beats_left_q;  // stored beats not yet taken
  logic                       last_two_q;
  logic      [LaneDwIdxW-1:0] eop_dw_q;
  logic                       shift_q;  // started in lane 1, carrying the upper lane
  lane_t                      carry_q;

  logic                       cur_valid_d;
  tx_class_e                  cur_class_d;
  logic      [  BeatCntW-1:0] beats_left_d;
  logic                       last_two_d;
  logic      [LaneDwIdxW-1:0] eop_dw_d;
  logic                       shift_d;
  lane_t                      carry_d;

  logic                       push;
  logic                       push_ready;
  tx_out_t                    beat_out;
  logic                       cur_slot_valid;
  beat_t                      cur_beat;
  logic                       first_slot_valid;
  beat_t                      first_beat;
  logic                       streaming;
  logic                       carrying;
  logic                       starting;
  logic                       lane1_free;
  tx_grant_t                  next;
  logic                       next_valid;
  logic                       next_behind;  // the next start takes the second beat of its class
  logic                       next_slot_valid;
  beat_t                      next_beat;
  logic                       merge;
  logic                       hole;

  assign cur_slot_valid   = slot_valid_i[cur_class_q][0];
  assign cur_beat         = slot_data_i[cur_class_q][0];
  assign first_slot_valid = slot_valid_i[grant_i[0].cls][0];
  assign first_beat       = slot_data_i[grant_i[0].cls][0];

  // LANE 0 SOURCE
  assign streaming        = cur_valid_q && (beats_left_q != '0);
  assign carrying         = cur_valid_q && (beats_left_q == '0);
  assign starting         = !cur_valid_q && grant_valid_i[0] && first_slot_valid;

  // LANE 1 IS FREE WHEN THE TLP IN LANE 0 ENDS THERE
  // Behind the current TLP the next start is the oldest grant. Behind a single-lane TLP
  // that starts in lane 0 it is the grant after that one, so two TLPs start in the beat.
  always_comb begin
    if (starting) begin
      lane1_free  = (grant_i[0].beats == BeatCntW'(1)) && !grant_i[0].last_two;
      next        = grant_i[1];
      next_valid  = grant_valid_i[1];
      next_behind = (grant_i[1].cls == grant_i[0].cls);
    end else begin
      lane1_free  = carrying
                    || (streaming && !shift_q && (beats_left_q == BeatCntW'(1)) && !last_two_q
                        && cur_slot_valid);
      next = grant_i[0];
      next_valid = grant_valid_i[0];
      next_behind = streaming && (grant_i[0].cls == cur_class_q);
    end
  end

  assign next_slot_valid = slot_valid_i[next.cls][next_behind];
  assign next_beat       = slot_data_i[next.cls][next_behind];
  assign merge           = lane1_free && next_valid && next_slot_valid;

  always_comb begin
    cur_valid_d  = cur_valid_q;
    cur_class_d  = cur_class_q;
    beats_left_d = beats_left_q;
    last_two_d   = last_two_q;
    eop_dw_d     = eop_dw_q;
    shift_d      = shift_q;
    carry_d      = carry_q;
    push         = 1'b0;
    hole         = 1'b0;
    slot_take_o  = '0;
    grant_take_o = '0;
    beat_out     = '0;

    if (streaming) begin
      // STREAM THE CURRENT TLP
      push                     = cur_slot_valid;
      hole                     = !cur_slot_valid;
      slot_take_o[cur_class_q] = 2'(cur_slot_valid && push_ready);
      beat_out.lane_class      = {cur_class_q, cur_class_q};
      beats_left_d             = beats_left_q - 1'b1;
      if (!shift_q) begin
        beat_out.data = cur_beat;
        if ((beats_left_q == BeatCntW'(1)) && !last_two_q) begin
          beat_out.eop[0]    = 1'b1;
          beat_out.eop_dw[0] = eop_dw_q;
          cur_valid_d        = 1'b0;
        end else if (beats_left_q == BeatCntW'(1)) begin
          beat_out.eop[1]    = 1'b1;
          beat_out.eop_dw[1] = eop_dw_q;
          cur_valid_d        = 1'b0;
        end
      end else begin
        beat_out.data = {cur_beat[LaneW-1:0], carry_q};
        carry_d       = cur_beat[DataW-1:LaneW];
        if ((beats_left_q == BeatCntW'(1)) && !last_two_q) begin
          beat_out.eop[1]    = 1'b1;
          beat_out.eop_dw[1] = eop_dw_q;
          cur_valid_d        = 1'b0;
        end
      end
    end else if (carrying) begin
      // LAST LANE FROM THE CARRY
      push                = 1'b1;
      beat_out.data       = {{LaneW{1'b0}}, carry_q};
      beat_out.lane_class = {cur_class_q, cur_class_q};
      beat_out.eop[0]     = 1'b1;
      beat_out.eop_dw[0]  = eop_dw_q;
      cur_valid_d         = 1'b0;
    end else if (starting) begin
      // START IN LANE 0
      push                        = 1'b1;
      grant_take_o                = 2'(push_ready);
      slot_take_o[grant_i[0].cls] = 2'(push_ready);
      beat_out.data               = first_beat;
      beat_out.sop[0]             = 1'b1;
      beat_out.lane_class         = {grant_i[0].cls, grant_i[0].cls};
      if (grant_i[0].beats == BeatCntW'(1)) begin
        beat_out.eop[grant_i[0].last_two]    = 1'b1;
        beat_out.eop_dw[grant_i[0].last_two] = grant_i[0].eop_dw;
        beat_out.read_end[0]                 = grant_i[0].is_read;
        beat_out.tag[0]                      = grant_i[0].tag;
      end else begin
        cur_valid_d  = 1'b1;
        cur_class_d  = grant_i[0].cls;
        beats_left_d = grant_i[0].beats - 1'b1;
        last_two_d   = grant_i[0].last_two;
        eop_dw_d     = grant_i[0].eop_dw;
        shift_d      = 1'b0;
      end
    end

    // START IN LANE 1 BEHIND A TLP THAT ENDS IN LANE 0
    if (merge) begin
      grant_take_o                 = grant_take_o + 2'(push_ready);
      slot_take_o[next.cls]        = slot_take_o[next.cls] + 2'(push_ready);
      beat_out.data[DataW-1:LaneW] = next_beat[LaneW-1:0];
      beat_out.sop[1]              = 1'b1;
      beat_out.lane_class[1]       = next.cls;
      if ((next.beats == BeatCntW'(1)) && !next.last_two) begin
        beat_out.eop[1]      = 1'b1;
        beat_out.eop_dw[1]   = next.eop_dw;
        beat_out.read_end[1] = next.is_read;
        beat_out.tag[1]      = next.tag;
      end else begin
        cur_valid_d  = 1'b1;
        cur_class_d  = next.cls;
        beats_left_d = next.beats - 1'b1;
        last_two_d   = next.last_two;
        eop_dw_d     = next.eop_dw;
        shift_d      = 1'b1;
        carry_d      = next_beat[DataW-1:LaneW];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q  <= 1'b0;
      cur_class_q  <= ClassP;
      beats_left_q <= '0;
      last_two_q   <= 1'b0;
      eop_dw_q     <= '0;
      shift_q      <= 1'b0;
    end else if (clear_i) begin
      cur_valid_q  <= 1'b0;
      cur_class_q  <= ClassP;
      beats_left_q <= '0;
      shift_q      <= 1'b0;
    end else if (push && push_ready) begin
      cur_valid_q  <= cur_valid_d;
      cur_class_q  <= cur_class_d;
      beats_left_q <= beats_left_d;
      last_two_q   <= last_two_d;
      eop_dw_q     <= eop_dw_d;
      shift_q      <= shift_d;
    end
  end

  always_ff @(posedge clk) begin
    if (push && push_ready) begin
      carry_q <= carry_d;
    end
  end

  // OUTPUT REGISTER WITH SKID
  hnt_skid #(
      .data_t(tx_out_t)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (beat_out),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  no_hole :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i) !hole);
  take_with_push :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    (slot_take_o != '0) |-> push && push_ready);
  for (genvar c = 0; c < Classes; c++) begin : g_take
    take_valid_slot :
    assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      (slot_take_o[c] == 2'd0)
      || ((slot_take_o[c] == 2'd1) && slot_valid_i[c][0])
      || ((slot_take_o[c] == 2'd2) && slot_valid_i[c][1]));
  end
  grant_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    (grant_take_o == 2'd0) || ((grant_take_o == 2'd1) && grant_valid_i[0])
    || ((grant_take_o == 2'd2) && grant_valid_i[1]));
  for (genvar g = 0; g < 2; g++) begin : g_grant
    read_single_lane :
    assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      grant_valid_i[g] && grant_i[g].is_read
      |-> (grant_i[g].beats == BeatCntW'(1)) && !grant_i[g].last_two);
    grant_beats :
    assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      grant_valid_i[g] |-> grant_i[g].beats != '0);
  end
`endif

endmodule
