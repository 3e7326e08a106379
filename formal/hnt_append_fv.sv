// Formal harness of the append writer: one watched payload bit, committed counts and rollback.
module hnt_append_fv
  import hnt_pkg::*;
#(
    parameter  int unsigned LineAw = 2,
    parameter  int unsigned Bit    = 0,                // the DW bit that carries data
    localparam int unsigned PosW   = LineAw + DwIdxW,
    localparam int unsigned CountW = PosW + 1,
    localparam int unsigned IdxW   = 3,                // TLPs counted
    localparam int unsigned WatchW = IdxW + TlpDwW
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          clear_i,
    input logic [BeatDw-1:0]             dw_bits_i,    // bit Bit of every DW of the beat
    input logic [ Lanes-1:0]             seg_en_i,
    input logic [ Lanes-1:0][DwIdxW-1:0] seg_first_i,
    input logic [ Lanes-1:0][DwCntW-1:0] seg_cnt_i,
    input logic [ Lanes-1:0]             seg_sop_i,
    input logic [ Lanes-1:0]             seg_eop_i,
    input logic [ Lanes-1:0]             seg_drop_i,
    input logic [WatchW-1:0]             watch_i       // watched TLP and payload DW, held
);

  // DESIGN
  // The writer moves whole DWs, so one bit of each DW stands for the datapath
  // and the other bits are tied to zero.
  beat_t                        data_i;
  logic  [ Lanes-1:0][PosW-1:0] seg_pos;
  logic                         wr_en;
  logic  [LineAw-1:0]           wr_line;
  beat_t                        wr_data;
  logic  [LineAw-1:0]           open_line;
  beat_t                        open_data;
  logic  [CountW-1:0]           head;

  always_comb begin
    data_i = '0;
    for (int d = 0; d < BeatDw; d++) begin
      data_i[DwW*d+Bit] = dw_bits_i[d];
    end
  end

  hnt_append #(
      .LineAw(LineAw)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear_i),
      .data_i     (data_i),
      .seg_en_i   (seg_en_i),
      .seg_first_i(seg_first_i),
      .seg_cnt_i  (seg_cnt_i),
      .seg_sop_i  (seg_sop_i),
      .seg_eop_i  (seg_eop_i),
      .seg_drop_i (seg_drop_i),
      .seg_pos_o  (seg_pos),
      .wr_en_o    (wr_en),
      .wr_line_o  (wr_line),
      .wr_data_o  (wr_data),
      .open_line_o(open_line),
      .open_data_o(open_data),
      .head_o     (head)
  );

  // RESET AND HELD CHOICE
  logic              started_q = 1'b0;
  logic [WatchW-1:0] watch_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    watch_q   <= watch_i;
  end

  logic [  IdxW-1:0] w_idx;
  logic [TlpDwW-1:0] w_dw;  // payload DW of the watched TLP

  assign {w_idx, w_dw} = watch_i;

  // SEGMENT STREAM AS THE PARSER DELIVERS IT
  logic open_q;  // a TLP is open after the last beat

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (watch_i == watch_q);
    end
    assume (w_idx != '1);
    for (int l = 0; l < Lanes; l++) begin
      if (seg_en_i[l]) begin
        assume ((DwCntW + 1)'(seg_first_i[l]) + (DwCntW + 1)'(seg_cnt_i[l])
                <= (DwCntW + 1)'(BeatDw));
        assume (!seg_drop_i[l] || seg_eop_i[l]);
      end
    end
    // A start carries its header of three or four DWs ahead of the payload.
    if (seg_en_i[0]) begin
      assume (seg_sop_i[0] == !open_q);
      if (!seg_sop_i[0]) begin
        assume (seg_first_i[0] == '0);
      end else begin
        assume (seg_first_i[0] >= DwIdxW'(3));
      end
    end else begin
      assume (!seg_en_i[1] || !open_q);
    end
    if (seg_en_i[1]) begin
      assume (seg_sop_i[1]);
      assume (seg_first_i[1] >= DwIdxW'(LaneDw + 3));
      assume (!seg_en_i[0] || seg_eop_i[0]);
      assume (!seg_en_i[0] || ((DwCntW + 1)'(seg_first_i[0]) + (DwCntW + 1)'(seg_cnt_i[0])
                               <= (DwCntW + 1)'(LaneDw)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (clear_i) begin
      open_q <= 1'b0;
    end else if (seg_en_i[1]) begin
      open_q <= !seg_eop_i[1];
    end else if (seg_en_i[0]) begin
      open_q <= !seg_eop_i[0];
    end
  end

  // PORT CHECKS
  hnt_append_props #(
      .LineAw(LineAw)
  ) u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear_i),
      .seg_en_i   (seg_en_i),
      .seg_cnt_i  (seg_cnt_i),
      .seg_sop_i  (seg_sop_i),
      .seg_eop_i  (seg_eop_i),
      .seg_drop_i (seg_drop_i),
      .seg_pos_o  (seg_pos),
      .open_line_o(open_line),
      .head_o     (head)
  );

  // WATCHED PAYLOAD BIT
  // Segments are taken lane 0 first. The watched DW of the watched TLP is
  // followed to its log position and checked when its line is written.
  logic [CountW-1:0] open_dw_q;
  logic [  IdxW-1:0] tlp_count_q;
  logic [CountW-1:0] open_dw;
  logic [  IdxW-1:0] tlp_count;

  logic              w_open_q;  // the watched TLP is open
  logic              w_seen_q;  // its watched DW has been taken
  logic              w_armed_q;  // the line holding it is still to be written
  logic [CountW-1:0] w_start_q;  // log position of its first payload DW
  logic [CountW-1:0] w_pos_q;
  logic              w_value_q;
  logic              w_open;
  logic              w_seen;
  logic              w_armed;
  logic [CountW-1:0] w_start;
  logic [CountW-1:0] w_pos;
  logic              w_value;

  always_comb begin
    open_dw   = open_dw_q;
    tlp_count = tlp_count_q;
    w_open    = w_open_q;
    w_seen    = w_seen_q;
    w_armed   = w_armed_q;
    w_start   = w_start_q;
    w_pos     = w_pos_q;
    w_value   = w_value_q;

    // The line written in this cycle was filled by an earlier beat.
    if (wr_en && w_armed && (wr_line == w_pos[PosW-1:DwIdxW])) begin
      w_armed = 1'b0;
    end

    for (int l = 0; l < Lanes; l++) begin
      if (seg_en_i[l]) begin
        logic [CountW-1:0] taken;
        if (seg_sop_i[l]) begin
          open_dw = '0;
          if ((tlp_count == w_idx) && !w_seen) begin
            w_open  = 1'b1;
            w_start = CountW'(seg_pos[l]);
          end
          if (tlp_count != '1) begin
            tlp_count = tlp_count + 1'b1;
          end
        end
        taken   = open_dw;
        open_dw = open_dw + CountW'(seg_cnt_i[l]);
        if (w_open && !w_seen && (CountW'(w_dw) >= taken) && (CountW'(w_dw) < open_dw)) begin
          logic [DwIdxW-1:0] at;
          at      = seg_first_i[l] + DwIdxW'(CountW'(w_dw) - taken);
          w_seen  = 1'b1;
          w_armed = 1'b1;
          w_pos   = w_start + CountW'(w_dw);
          w_value = dw_bits_i[at];
        end
        if (seg_eop_i[l]) begin
          if (seg_drop_i[l] && w_open) begin
            w_armed = 1'b0;
          end
          w_open  = 1'b0;
          open_dw = '0;
        end
      end
    end
  end

  // A clear ends the watch, and later TLPs are not numbered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_dw_q   <= '0;
      tlp_count_q <= '0;
      w_open_q    <= 1'b0;
      w_seen_q    <= 1'b0;
      w_armed_q   <= 1'b0;
    end else if (clear_i) begin
      open_dw_q   <= '0;
      tlp_count_q <= '1;
      w_open_q    <= 1'b0;
      w_armed_q   <= 1'b0;
    end else begin
      open_dw_q   <= open_dw;
      tlp_count_q <= tlp_count;
      w_open_q    <= w_open;
      w_seen_q    <= w_seen;
      w_armed_q   <= w_armed;
    end
  end

  always_ff @(posedge clk) begin
    w_start_q <= w_start;
    w_pos_q   <= w_pos;
    w_value_q <= w_value;
  end

  // PROPERTIES
  logic [DwIdxW-1:0] w_slot;
  logic              w_in_open_line;

  assign w_slot = w_pos_q[DwIdxW-1:0];
  assign w_in_open_line = w_armed_q && !open_q && (w_pos_q[CountW-1:DwIdxW] == head[CountW-1:DwIdxW]);

  payload_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(wr_en && w_armed_q && (wr_line == w_pos_q[PosW-1:DwIdxW]))
    || (wr_data[DwW*w_slot+Bit] == w_value_q));
  // REACHABILITY
  payload_written :
  cover property (@(posedge clk) disable iff (!rst_n)
    wr_en && w_armed_q && (wr_line == w_pos_q[PosW-1:DwIdxW]));
  rollback_then_start :
  cover property (@(posedge clk) disable iff (!rst_n)
    seg_en_i[0] && !seg_sop_i[0] && seg_eop_i[0] && seg_drop_i[0] && seg_en_i[1]);

  open_payload_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !w_in_open_line || (open_data[DwW*w_slot+Bit] == w_value_q));

  // INDUCTION INVARIANTS
  // They make the payload check inductive. Each follows from the writer's
  // placement rules: a TLP starts at the committed end, and a watched DW stays
  // in the accumulator until its line leaves on wr_*, one cycle after the
  // beat that filled it.
  logic [LineAw-1:0] w_line;
  logic [CountW-1:0] span;
  logic              in_acc;  // the watched DW sits in the open line
  logic              in_write;  // the watched DW leaves on wr_* now
  logic [  PosW-1:0] head_pos;

  assign w_line = w_pos_q[PosW-1:DwIdxW];
  assign span = u_dut.wr_pos_q - u_dut.head_q;
  assign head_pos = head[PosW-1:0];
  assign in_acc = (open_line == w_line) && (seg_pos[0][DwIdxW-1:0] > w_slot)
      && !(wr_en && (wr_line == w_line)) && (open_data[DwW*w_slot+Bit] == w_value_q);
  assign in_write = wr_en && (wr_line == w_line) && (wr_data[DwW*w_slot+Bit] == w_value_q);

  same_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (open_q == u_props.open_q) && (open_dw_q == u_props.open_dw_q));
  open_span :
  assert property (@(posedge clk) disable iff (!rst_n) span == (open_q ? open_dw_q : '0));
  watched_starts_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    !w_open_q || (open_q && (w_start_q[PosW-1:0] == head_pos)));
  armed_seen :
  assert property (@(posedge clk) disable iff (!rst_n) !w_armed_q || w_seen_q);
  armed_placed :
  assert property (@(posedge clk) disable iff (!rst_n) !w_armed_q || in_acc || in_write);
  committed_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(w_armed_q && !w_open_q && in_acc)
    || ((head_pos[PosW-1:DwIdxW] == w_line) && (head_pos[DwIdxW-1:0] > w_slot)));
  checkpoint_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(w_armed_q && !w_open_q && open_q && in_acc)
    || (u_dut.ckpt_acc_q[w_slot][Bit] == w_value_q));

endmodule
