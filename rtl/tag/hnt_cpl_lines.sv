// Completion payload placed by host address into whole 64-byte log lines.
module hnt_cpl_lines
  import hnt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fn_reset_i,
    // ACCEPTED PAYLOAD
    input beat_t data_i,
    input logic [Lanes-1:0] en_i,
    input logic [Lanes-1:0] sop_i,
    input logic [Lanes-1:0] eop_i,
    input logic [Lanes-1:0] drop_i,
    input logic [Lanes-1:0][DwIdxW-1:0] first_i,
    input logic [Lanes-1:0][DwCntW-1:0] cnt_i,
    input tag_t [Lanes-1:0] tag_i,
    input logic [Lanes-1:0][DwIdxW-1:0] start_i,  // host DW of the first payload DW
    // LINE WRITES, TWO PER LANE, LANE 0 FIRST
    output logic rewind_o,  // drop the open completion's lines
    output logic [Lanes-1:0] commit_o,  // lines of the lane's completion are final
    output logic [2*Lanes-1:0] slot_valid_o,
    output tag_t [2*Lanes-1:0] slot_tag_o,
    output beat_t [2*Lanes-1:0] slot_data_o
);

  typedef logic [BeatDw-1:0][DwW-1:0] line_t;

  // STAGE A: POSITIONS AND ROTATION
  // Payload DW i of a lane goes to line position start + i. A lane fills
  // the rest of its current line and at most the head of one more.
  logic  [DwIdxW-1:0]             open_pos_q;
  tag_t                           open_tag_q;
  logic                           open_q;
  line_t                          data;
  line_t [ Lanes-1:0]             rotated;
  logic  [ Lanes-1:0][DwIdxW-1:0] pos;
  logic  [ Lanes-1:0][  DwCntW:0] reach;  // position after the lane's last DW
  logic  [ Lanes-1:0]             emit_cur;
  logic  [ Lanes-1:0]             emit_next;
  logic  [ Lanes-1:0]             keep_next;
  tag_t  [ Lanes-1:0]             lane_tag;

  assign data = line_t'(data_i);

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [DwIdxW-1:0] shift;
      pos[lane]      = sop_i[lane] ? start_i[lane] : open_pos_q;
      lane_tag[lane] = sop_i[lane] ? tag_i[lane] : open_tag_q;
      shift          = pos[lane] - first_i[lane];
      for (int d = 0; d < BeatDw; d++) begin
        rotated[lane][d] = data[DwIdxW'(d-32'(shift))];
      end
      reach[lane] = (DwCntW + 1)'(pos[lane]) + (DwCntW + 1)'(cnt_i[lane]);
      // the current line leaves when full or at the end of the completion
      // An end beat with no payload (a digest alone) after a full line has
      // nothing left to write.
      emit_cur[lane]  = en_i[lane] && !(eop_i[lane] && drop_i[lane]) &&
                        (reach[lane] >= (DwCntW + 1)'(BeatDw) ||
                         (eop_i[lane] && reach[lane] != '0));
      emit_next[lane] = en_i[lane] && eop_i[lane] && !drop_i[lane] &&
                        reach[lane] > (DwCntW + 1)'(BeatDw);
      keep_next[lane] = reach[lane] >= (DwCntW + 1)'(BeatDw);
    end
  end

  // A TLP that does not end in lane 0 leaves its open line to the next beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      open_pos_q <= '0;
      open_tag_q <= '0;
    end else if (fn_reset_i) begin
      open_q <= 1'b0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (en_i[lane]) begin
          open_q     <= !eop_i[lane];
          open_pos_q <= DwIdxW'(reach[lane]);
          open_tag_q <= lane_tag[lane];
        end
      end
    end
  end

  // STAGE B: MERGE WITH THE OPEN LINE
  logic  [Lanes-1:0]             b_en_q;
  logic  [Lanes-1:0]             b_sop_q;
  logic  [Lanes-1:0]             b_eop_q;
  logic  [Lanes-1:0]             b_drop_q;
  logic  [Lanes-1:0][DwIdxW-1:0] b_pos_q;
  logic  [Lanes-1:0][  DwCntW:0] b_reach_q;
  logic  [Lanes-1:0]             b_emit_cur_q;
  logic  [Lanes-1:0]             b_emit_next_q;
  logic  [Lanes-1:0]             b_keep_next_q;
  tag_t  [Lanes-1:0]             b_tag_q;
  line_t [Lanes-1:0]             b_rot_q;
  line_t                         acc_q;
  line_t [Lanes-1:0]             cur_line;
  line_t [Lanes-1:0]             next_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_en_q        <= '0;
      b_emit_cur_q  <= '0;
      b_emit_next_q <= '0;
    end else begin
      b_en_q        <= en_i & {Lanes{!fn_reset_i}};
      b_emit_cur_q  <= emit_cur & {Lanes{!fn_reset_i}};
      b_emit_next_q <= emit_next & {Lanes{!fn_reset_i}};
    end
  end

  always_ff @(posedge clk) begin
    b_sop_q       <= sop_i;
    b_eop_q       <= eop_i;
    b_drop_q      <= drop_i;
    b_pos_q       <= pos;
    b_reach_q     <= reach;
    b_keep_next_q <= keep_next;
    b_tag_q       <= lane_tag;
    b_rot_q       <= rotated;
  end

  // Lane 1 always starts a TLP, so only lane 0 continues the open line. The
  // DWs below the start of a read's first line stay undefined.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int d = 0; d < BeatDw; d++) begin
        logic in_cur;
        in_cur = (DwIdxW'(d) >= b_pos_q[lane]) && ((DwCntW + 1)'(d) < b_reach_q[lane]);
        cur_line[lane][d] = (in_cur || b_sop_q[lane]) ? b_rot_q[lane][d] : acc_q[d];
      end
      next_line[lane] = b_rot_q[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (b_en_q[lane] && !b_eop_q[lane]) begin
        acc_q <= b_keep_next_q[lane] ? next_line[lane] : cur_line[lane];
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      slot_valid_o[2*lane]   = b_emit_cur_q[lane] && !fn_reset_i;
      slot_valid_o[2*lane+1] = b_emit_next_q[lane] && !fn_reset_i;
      slot_tag_o[2*lane]     = b_tag_q[lane];
      slot_tag_o[2*lane+1]   = b_tag_q[lane];
      slot_data_o[2*lane]    = beat_t'(cur_line[lane]);
      slot_data_o[2*lane+1]  = beat_t'(next_line[lane]);
      commit_o[lane]         = b_en_q[lane] && b_eop_q[lane] && !b_drop_q[lane] && !fn_reset_i;
    end
  end

  assign rewind_o = b_en_q[0] && !b_sop_q[0] && b_eop_q[0] && b_drop_q[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  lane1_starts :
  assert property (@(posedge clk) disable iff (!rst_n) en_i[1] |-> sop_i[1]);
  continue_open :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    en_i[0] && !sop_i[0] |-> open_q);
  start_closed :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    en_i[0] && sop_i[0] |-> !open_q);
  lane1_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || fn_reset_i)
    en_i[1] |-> !open_q || (en_i[0] && eop_i[0]));
  one_more_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    en_i[0] |-> reach[0] <= (DwCntW + 1)'(2 * BeatDw));
`endif

endmodule
