// Ack and Nak slots of one cycle applied in slot order to ACKD_SEQ.
module hnt_dll_replay_acknak
  import hnt_dll_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             link_reset_i,
    input  logic                             dl_active_i,
    input  hnt_dll_dllp_t [DllDllpSlots-1:0] dllp_i,
    input  hnt_dll_seq_t                     sent_seq_i,        // newest TLP sent whole
    input  hnt_dll_seq_t                     started_seq_i,     // newest TLP started
    output hnt_dll_seq_t                     ackd_seq_o,
    output logic                             progress_o,
    output logic                             nak_o,
    output logic                             nak_pending_o,     // Nak in the state stage
    output logic                             nak_counted_o,     // Nak counted in REPLAY_NUM
    output logic                             all_acked_o,       // nothing started is left
    output logic                             err_dl_protocol_o
);

  localparam int unsigned Slots = DllDllpSlots;

  // SLOT STAGE
  // Inside the unacknowledged window, which is under 2,048, whether one
  // number lies at or after another depends on the slots alone. The pairwise
  // order and equality are registered here, and only the window check is
  // left for the state stage.
  logic         [Slots-1:0]            act_q;
  logic         [Slots-1:0]            nak_q;
  hnt_dll_seq_t [Slots-1:0]            seq_q;
  logic         [Slots-1:0][Slots-1:0] after_q;  // after_q[j][k]: slot j at or after slot k
  logic         [Slots-1:0][Slots-1:0] same_q;  // same_q[j][k]: slot j equal to slot k

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q <= '0;
      nak_q <= '0;
    end else if (link_reset_i) begin
      act_q <= '0;
      nak_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        act_q[slot] <= dl_active_i && dllp_i[slot].valid &&
            (dllp_i[slot].kind == DllpKindAck || dllp_i[slot].kind == DllpKindNak);
        nak_q[slot] <= dllp_i[slot].kind == DllpKindNak;
      end
    end
  end

  logic [Slots-1:0][Slots-1:0] after;
  logic [Slots-1:0][Slots-1:0] same;

  always_comb begin
    hnt_dll_seq_t distance;
    for (int slot = 0; slot < Slots; slot++) begin
      for (int other = 0; other < Slots; other++) begin
        distance = dllp_i[slot].seq - dllp_i[other].seq;
        after[slot][other] = !distance[SeqW-1];
        same[slot][other] = distance == '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      seq_q[slot] <= dllp_i[slot].seq;
    end
    after_q <= after;
    same_q  <= same;
  end

  // STATE STAGE
  hnt_dll_seq_t             ackd_next;
  hnt_dll_seq_t             ackd_q;
  hnt_dll_seq_t             window;
  hnt_dll_seq_t [Slots-1:0] offset;
  logic         [Slots-1:0] in_window;
  logic         [Slots-1:0] valid;
  logic         [Slots-1:0] moves;

  assign window = sent_seq_i - ackd_q;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      offset[slot] = seq_q[slot] - ackd_q;
      in_window[slot] = act_q[slot] && offset[slot] <= window;
      moves[slot] = offset[slot] != '0;
    end
    for (int slot = 0; slot < Slots; slot++) begin
      valid[slot] = in_window[slot];
      for (int other = 0; other < slot; other++) begin
        if (in_window[other] && !after_q[slot][other]) begin
          valid[slot] = 1'b0;
        end
      end
    end
  end

  // The comparison with the newest started TLP is made per slot beside the
  // window check and selected like ACKD_SEQ, so no 12-bit compare follows
  // the select.
  always_comb begin
    ackd_next   = ackd_q;
    all_acked_o = ackd_q == started_seq_i;
    for (int slot = 0; slot < Slots; slot++) begin
      if (valid[slot]) begin
        ackd_next   = seq_q[slot];
        all_acked_o = seq_q[slot] == started_seq_i;
      end
    end
  end

  // REPLAY_NUM EVENTS
  // A slot makes progress when it moves ACKD_SEQ past every valid slot
  // before it. A Nak counts for REPLAY_NUM when it leaves a TLP outstanding
  // and no later slot of the cycle makes progress, which clears the count.
  logic [Slots-1:0] advances;
  logic [Slots-1:0] replays;

  always_comb begin
    logic later;
    for (int slot = 0; slot < Slots; slot++) begin
      advances[slot] = valid[slot] && moves[slot];
      for (int other = 0; other < slot; other++) begin
        if (valid[other] && same_q[slot][other]) begin
          advances[slot] = 1'b0;
        end
      end
      replays[slot] = valid[slot] && nak_q[slot] && seq_q[slot] != started_seq_i;
    end
    nak_counted_o = 1'b0;
    later = 1'b0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (replays[slot] && !later) begin
        nak_counted_o = 1'b1;
      end
      later = later || advances[slot];
    end
  end

  assign progress_o    = (valid & moves) != '0;
  assign nak_o         = (valid & nak_q) != '0;
  assign nak_pending_o = (act_q & nak_q) != '0;
  assign ackd_seq_o    = ackd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ackd_q            <= '1;
      err_dl_protocol_o <= 1'b0;
    end else if (link_reset_i) begin
      ackd_q            <= '1;
      err_dl_protocol_o <= 1'b0;
    end else begin
      ackd_q            <= ackd_next;
      err_dl_protocol_o <= (act_q & ~valid) != '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Slots one at a time
  typedef struct packed {
    hnt_dll_seq_t ackd;
    logic         progress;
    logic         nak;
    logic         counted;
    logic         error;
  } in_order_t;

  in_order_t in_order;

  always_comb begin
    in_order = '{ackd: ackd_q, default: 1'b0};
    for (int slot = 0; slot < Slots; slot++) begin
      if (act_q[slot]) begin
        if (SeqW'(seq_q[slot] - in_order.ackd) <= SeqW'(sent_seq_i - in_order.ackd)) begin
          if (seq_q[slot] != in_order.ackd) begin
            in_order.progress = 1'b1;
            in_order.counted  = 1'b0;
          end
          in_order.ackd = seq_q[slot];
          if (nak_q[slot]) begin
            in_order.nak     = 1'b1;
            in_order.counted = in_order.counted || seq_q[slot] != started_seq_i;
          end
        end else begin
          in_order.error = 1'b1;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || link_reset_i); window_under_half :
  assert property (window < SeqW'(MaxUnacked));
  ackd_inside_window :
  assert property (SeqW'(ackd_next - ackd_q) <= window);
  progress_moves_ackd :
  assert property (progress_o == (ackd_next != ackd_q));
  all_acked_matches :
  assert property (all_acked_o == (ackd_next == started_seq_i));
  progress_has_a_slot :
  assert property (progress_o == (advances != '0));
  slots_in_order :
  assert property ({ackd_next, progress_o, nak_o, nak_counted_o} ==
                   {in_order.ackd, in_order.progress, in_order.nak, in_order.counted});
  error_in_order :
  assert property (rst_n |=> err_dl_protocol_o == $past(in_order.error));
`endif

endmodule
