// Formal harness of the Ack and Nak slots against a slot-by-slot reference.
module hnt_dll_replay_acknak_fv
  import hnt_dll_pkg::*;
#(
    parameter int unsigned Step = DllDllpSlots,  // slot whose lemma is proved, or the outputs
    parameter bit Lemmas = 1'b1  // lower slot lemmas assumed
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    link_reset_i,
    input logic                                    dl_active_i,
    input hnt_dll_dllp_t [DllDllpSlots-1:0]        dllp_i,
    input hnt_dll_seq_t                            sent_seq_i,
    input logic                                    started_open_i  // a TLP start taken, its end not yet
);

  localparam int unsigned Slots = DllDllpSlots;

  hnt_dll_seq_t started_seq;
  hnt_dll_seq_t ackd_seq;
  logic         progress;
  logic         nak;
  logic         nak_pending;
  logic         nak_counted;
  logic         all_acked;
  logic         err_dl_protocol;

  // A TLP whose start was taken is open until its end is taken, and at most
  // one is open, so the newest start is the newest whole TLP or the one after.
  assign started_seq = sent_seq_i + hnt_dll_seq_t'(started_open_i);

  hnt_dll_replay_acknak u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_reset_i     (link_reset_i),
      .dl_active_i      (dl_active_i),
      .dllp_i           (dllp_i),
      .sent_seq_i       (sent_seq_i),
      .started_seq_i    (started_seq),
      .ackd_seq_o       (ackd_seq),
      .progress_o       (progress),
      .nak_o            (nak),
      .nak_pending_o    (nak_pending),
      .nak_counted_o    (nak_counted),
      .all_acked_o      (all_acked),
      .err_dl_protocol_o(err_dl_protocol)
  );

  // ENVIRONMENT
  // Fewer than 2,048 whole TLPs are unacknowledged, which the start window of
  // the framer keeps (the replay ring alone keeps it under 512).
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (SeqW'(sent_seq_i - ackd_seq) < SeqW'(MaxUnacked));
  end

  // REFERENCE SLOT STAGE
  logic         [Slots-1:0] ref_act_q;
  logic         [Slots-1:0] ref_nak_q;
  hnt_dll_seq_t [Slots-1:0] ref_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_act_q <= '0;
    end else if (link_reset_i) begin
      ref_act_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        ref_act_q[slot] <= dl_active_i && dllp_i[slot].valid &&
            (dllp_i[slot].kind inside {DllpKindAck, DllpKindNak});
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      ref_nak_q[slot] <= dllp_i[slot].kind == DllpKindNak;
      ref_seq_q[slot] <= dllp_i[slot].seq;
    end
  end

  // REFERENCE SLOTS IN ORDER
  // Each slot is checked against ACKD_SEQ as the slots before it left it. A
  // progress clears the replay count and a replaying Nak sets it afterwards.
  // The slots start from the unit's ACKD_SEQ, which ackd_seq_equal holds to the
  // reference's own register, so the reference still runs from 4,095 alone.
  hnt_dll_seq_t [Slots-1:0] ref_run;  // ACKD_SEQ after the slot
  logic         [Slots-1:0] ref_valid;
  logic         [Slots-1:0] ref_moves;
  logic         [Slots-1:0] ref_moved;  // some slot up to here made progress
  logic         [Slots-1:0] ref_counted_at;
  hnt_dll_seq_t             ref_ackd_q;
  hnt_dll_seq_t             ref_next;
  logic                     ref_progress;
  logic                     ref_nak;
  logic                     ref_nak_pending;
  logic                     ref_counted;
  logic                     ref_error;
  logic                     ref_err_q;

  always_comb begin
    hnt_dll_seq_t run;
    logic         moved;
    logic         counted;
    run             = ackd_seq;
    moved           = 1'b0;
    counted         = 1'b0;
    ref_nak         = 1'b0;
    ref_nak_pending = 1'b0;
    ref_error       = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      ref_valid[slot] = ref_act_q[slot] &&
          SeqW'(ref_seq_q[slot] - run) <= SeqW'(sent_seq_i - run);
      ref_moves[slot] = ref_valid[slot] && ref_seq_q[slot] != run;
      if (ref_act_q[slot]) begin
        ref_nak_pending = ref_nak_pending || ref_nak_q[slot];
        ref_error = ref_error || !ref_valid[slot];
      end
      if (ref_moves[slot]) begin
        moved   = 1'b1;
        counted = 1'b0;
      end
      if (ref_valid[slot]) begin
        run = ref_seq_q[slot];
        if (ref_nak_q[slot]) begin
          ref_nak = 1'b1;
          if (run != started_seq) begin
            counted = 1'b1;
          end
        end
      end
      ref_run[slot]        = run;
      ref_moved[slot]      = moved;
      ref_counted_at[slot] = counted;
    end
    ref_next     = run;
    ref_progress = moved;
    ref_counted  = counted;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ackd_q <= '1;
      ref_err_q  <= 1'b0;
    end else if (link_reset_i) begin
      ref_ackd_q <= '1;
      ref_err_q  <= 1'b0;
    end else begin
      ref_ackd_q <= ref_next;
      ref_err_q  <= ref_error;
    end
  end

  // SLOT LEMMAS
  // The reference's running values against the unit's valid and progress flags
  // and its own running ACKD_SEQ. Task Step proves the lemma of slot Step and
  // assumes those of the slots before it, and the output task assumes them all,
  // so no single solver call relates all eight slots at once.
  logic [Slots-1:0] lemma;

  always_comb begin
    hnt_dll_seq_t unit;
    hnt_dll_seq_t top;
    logic         unit_moved;
    logic         unit_counted;
    unit         = ackd_seq;
    unit_moved   = 1'b0;
    unit_counted = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (u_dut.valid[slot]) begin
        unit = u_dut.seq_q[slot];
      end
      unit_moved = unit_moved || (u_dut.valid[slot] && u_dut.moves[slot]);
      unit_counted = (unit_counted && !u_dut.advances[slot]) || u_dut.replays[slot];
      top = SeqW'(unit - ackd_seq);
      lemma[slot] = ref_valid[slot] == u_dut.valid[slot] &&
          ref_moves[slot] == u_dut.advances[slot] && ref_run[slot] == unit &&
          top <= u_dut.window && ref_moved[slot] == (unit != ackd_seq) &&
          unit_moved == (unit != ackd_seq) && ref_counted_at[slot] == unit_counted &&
          ref_act_q[slot] == u_dut.act_q[slot] && ref_seq_q[slot] == u_dut.seq_q[slot] &&
          (!ref_act_q[slot] || ref_nak_q[slot] == u_dut.nak_q[slot]);
      for (int unsigned other = 0; other <= slot; other++) begin
        if (u_dut.in_window[other] && u_dut.offset[other] > top) begin
          lemma[slot] = 1'b0;
        end
      end
    end
  end

  logic settled_q = 1'b0;  // the slot stage holds a cycle of inputs

  always_ff @(posedge clk) begin
    settled_q <= started_q;
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_lemma
    always_comb begin
      if (settled_q) begin
        if (slot < Step && Lemmas) begin
          assume (lemma[slot]);
        end else if (slot == Step) begin
          slot_lemma : assert (lemma[slot]);
        end
      end
    end
  end

  // CHECKS
  always_comb begin
    if (Step == Slots && started_q && rst_n) begin
      ackd_seq_equal : assert (ackd_seq == ref_ackd_q);
      all_acked_equal : assert (all_acked == (ref_next == started_seq));
      progress_equal : assert (progress == ref_progress);
      nak_equal : assert (nak == ref_nak);
      nak_pending_equal : assert (nak_pending == ref_nak_pending);
      nak_counted_equal : assert (nak_counted == ref_counted);
      error_equal : assert (err_dl_protocol == ref_err_q);
    end
  end

  // COVERS
  logic [Slots-1:0] ref_valid_nak;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      ref_valid_nak[slot] = ref_act_q[slot] && ref_nak_q[slot];
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      progress_then_error : cover (ref_progress && ref_error && ref_act_q[Slots-1]);
      nak_cleared_by_ack : cover (ref_nak && !ref_counted && ref_progress && ref_valid_nak[0]);
      nak_counted_late : cover (ref_counted && ref_progress && ref_valid_nak[Slots-1] &&
                                $countones(ref_act_q) >= 4);
      window_wrapped : cover (ref_progress && ref_next < ref_ackd_q);
    end
  end

endmodule
