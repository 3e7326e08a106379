// Unit testbench of the transmit mux against a model of the transmit priority.
module tb_hnt_dll_tx_mux;
  import hnt_dll_pkg::*;

  localparam int FcBound = 64;  // ready cycles an UpdateFC that is not required may wait
  localparam int FcAgeLimit = 32;  // age at which an ordinary UpdateFC moves up
  localparam int FcStartRoom = 54;  // beats a start may take ahead of a new UpdateFC

  // DUT SIGNALS
  logic                                      clk;
  logic                                      rst_n;
  logic                                      link_reset;
  logic          [DllLanes-1:0]              tlp_valid;
  hnt_dll_lane_t [DllLanes-1:0]              tlp_lane;
  logic                                      tlp_replay;
  logic          [DllLanes-1:0]              tlp_take;
  logic                                      ack_due;
  logic                                      nak_due;
  hnt_dll_seq_t                              acknak_seq;
  logic                                      ack_sent;
  logic                                      nak_sent;
  logic                                      fc_valid;
  logic          [  DllDwW-1:0]              fc_body;
  logic                                      fc_urgent;
  logic                                      fc_taken;
  logic                                      feat_valid;
  logic          [  DllDwW-1:0]              feat_body;
  logic                                      feat_taken;
  logic                                      phy_tx_valid;
  hnt_dll_beat_t                             phy_tx_data;
  logic          [DllLanes-1:0]              phy_tx_sop;
  logic          [DllLanes-1:0]              phy_tx_eop;
  logic          [DllLanes-1:0][        2:0] phy_tx_eop_dw;
  logic          [DllLanes-1:0]              phy_tx_dllp;
  hnt_dll_seq_t  [DllLanes-1:0]              phy_tx_seq;
  logic          [DllLanes-1:0][TlpLenW-1:0] phy_tx_len;
  logic                                      phy_tx_ready;

  hnt_dll_tx_mux dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_reset_i   (link_reset),
      .tlp_valid_i    (tlp_valid),
      .tlp_lane_i     (tlp_lane),
      .tlp_replay_i   (tlp_replay),
      .tlp_take_o     (tlp_take),
      .ack_due_i      (ack_due),
      .nak_due_i      (nak_due),
      .acknak_seq_i   (acknak_seq),
      .ack_sent_o     (ack_sent),
      .nak_sent_o     (nak_sent),
      .fc_valid_i     (fc_valid),
      .fc_body_i      (fc_body),
      .fc_urgent_i    (fc_urgent),
      .fc_taken_o     (fc_taken),
      .feat_valid_i   (feat_valid),
      .feat_body_i    (feat_body),
      .feat_taken_o   (feat_taken),
      .phy_tx_valid_o (phy_tx_valid),
      .phy_tx_data_o  (phy_tx_data),
      .phy_tx_sop_o   (phy_tx_sop),
      .phy_tx_eop_o   (phy_tx_eop),
      .phy_tx_eop_dw_o(phy_tx_eop_dw),
      .phy_tx_dllp_o  (phy_tx_dllp),
      .phy_tx_seq_o   (phy_tx_seq),
      .phy_tx_len_o   (phy_tx_len),
      .phy_tx_ready_i (phy_tx_ready)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  string  test_name;
  int     errors;
  longint cycle;
  int     ready_pct;
  int     tlp_pct;
  int     acknak_pct;
  int     fc_pct;
  int     urgent_pct;
  int     feat_pct;
  int     cycles;
  int     min_len_dw;
  int     max_len_dw;
  int     min_boundary;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // DLLP CRC
  // Bit-serial from the definition: polynomial 100Bh, seed FFFFh, bit 0 of
  // each byte first, the remainder complemented and bit-reversed, byte 4 in
  // bits 7:0.
  function automatic logic [15:0] crc16(logic [31:0] body);
    logic [15:0] remainder;
    logic [15:0] result;
    logic        in_bit;
    remainder = 16'hffff;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        in_bit = body[8*byte_index+bit_index];
        if (in_bit ^ remainder[15]) begin
          remainder = (remainder << 1) ^ 16'h100b;
        end else begin
          remainder = remainder << 1;
        end
      end
    end
    remainder = ~remainder;
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      result[bit_index] = remainder[15-bit_index];
    end
    return result;
  endfunction

  function automatic hnt_dll_lane_data_t dllp_lane(logic [31:0] body);
    hnt_dll_lane_data_t lane;
    lane        = '0;
    lane[31:0]  = body;
    lane[47:32] = crc16(body);
    return lane;
  endfunction

  // LANE SOURCE
  // Whole TLPs are queued before their lanes are offered, so the rest of a
  // TLP is always at hand once its start is taken. A run of TLPs is either
  // replayed or new, and the flag changes only between TLPs.
  hnt_dll_lane_t src_queue                                              [$];
  bit            src_replay                                             [$];
  int            src_seq;
  bit            src_open;  // the mux has taken a start and not its end

  task automatic src_fill();
    int            count;
    int            len_dw;
    bit            replay;
    hnt_dll_lane_t lane;
    if (src_queue.size() > 12 || $urandom_range(99) >= tlp_pct) begin
      return;
    end
    len_dw = $urandom_range(min_len_dw, max_len_dw);
    count  = (len_dw + 7) / 8;
    replay = (src_replay.size() > 0) ? src_replay[$] : 1'b0;
    if ($urandom_range(9) == 0) begin
      replay = !replay;
    end
    for (int index = 0; index < count; index++) begin
      // fields that are valid only with sop or eop carry noise elsewhere
      lane = '0;
      for (int dw = 0; dw < 8; dw++) begin
        lane.data[dw*32+:32] = $urandom();
      end
      lane.eop_dw = 3'($urandom());
      lane.seq = SeqW'($urandom());
      lane.len_dw = TlpLenW'($urandom());
      lane.sop = index == 0;
      lane.eop = index == count - 1;
      if (lane.eop) begin
        lane.eop_dw = 3'((len_dw - 1) % 8);
      end
      if (lane.sop) begin
        lane.seq    = SeqW'(src_seq);
        lane.len_dw = TlpLenW'(len_dw);
        src_seq++;
      end
      src_queue.push_back(lane);
      src_replay.push_back(replay);
    end
  endtask

  task automatic src_offer();
    tlp_valid  = '0;
    tlp_lane   = '0;
    tlp_replay = 1'b0;
    if (src_queue.size() == 0) begin
      return;
    end
    if (!src_open && $urandom_range(9) == 0) begin
      return;
    end
    tlp_valid[0] = 1'b1;
    tlp_lane[0]  = src_queue[0];
    tlp_replay   = src_replay[0];
    if (src_queue.size() > 1 && src_replay[1] == src_replay[0]) begin
      tlp_valid[1] = 1'b1;
      tlp_lane[1]  = src_queue[1];
    end
  endtask

  // REFERENCE CHOICE
  // The lane kinds of a beat from the inputs of its load cycle, lane 0
  // first. fc_moved_up ranks an ordinary UpdateFC with the required ones.
  typedef enum int {
    KindNone,
    KindTlp,
    KindAckNak,
    KindFc,
    KindFeat
  } kind_e;

  typedef struct {
    kind_e kind[DllLanes];
    int    slot[DllLanes];
    int    taken;
  } choice_t;

  function automatic choice_t reference(bit open, bit fc_moved_up);
    choice_t choice;
    bit      acknak_left;
    bit      fc_left;
    bit      feat_left;
    int      next_slot;
    bit      fc_first;
    acknak_left  = ack_due || nak_due;
    fc_left      = fc_valid;
    feat_left    = feat_valid;
    fc_first     = fc_valid && (fc_urgent || fc_moved_up);
    next_slot    = 0;
    choice.taken = 0;
    for (int lane = 0; lane < DllLanes; lane++) begin
      bit slot_ok;
      choice.kind[lane] = KindNone;
      choice.slot[lane] = -1;
      slot_ok = next_slot < DllLanes && tlp_valid[next_slot];
      if (open) begin
        if (slot_ok) begin
          choice.kind[lane] = KindTlp;
        end
      end else if (acknak_left) begin
        choice.kind[lane] = KindAckNak;
        acknak_left = 1'b0;
      end else if (fc_first && fc_left) begin
        choice.kind[lane] = KindFc;
        fc_left = 1'b0;
      end else if (feat_left) begin
        choice.kind[lane] = KindFeat;
        feat_left = 1'b0;
      end else if (slot_ok && !(fc_first && !fc_left)) begin
        // no start behind a required UpdateFC in its beat
        choice.kind[lane] = KindTlp;
      end else if (fc_left) begin
        choice.kind[lane] = KindFc;
        fc_left = 1'b0;
      end
      if (choice.kind[lane] == KindTlp) begin
        choice.slot[lane] = next_slot;
        open = !tlp_lane[next_slot].eop;
        next_slot++;
        choice.taken = next_slot;
      end
    end
    return choice;
  endfunction

  // CHECKED BEAT
  // What the beat register must hold after a load, built from the reference
  // choice and the inputs of the load cycle.
  typedef struct {
    bit                 valid;
    hnt_dll_lane_data_t data[DllLanes];
    bit                 sop[DllLanes];
    bit                 eop[DllLanes];
    logic [2:0]         eop_dw[DllLanes];
    bit                 dllp[DllLanes];
    hnt_dll_seq_t       seq[DllLanes];
    logic [TlpLenW-1:0] len[DllLanes];
  } beat_t;

  function automatic logic [DllLanes-1:0] take_bits(int taken);
    return (taken == 0) ? 2'b00 : (taken == 1) ? 2'b01 : 2'b11;
  endfunction

  function automatic beat_t beat_of(choice_t choice);
    beat_t beat;
    beat.valid = choice.kind[0] != KindNone;
    for (int lane = 0; lane < DllLanes; lane++) begin
      hnt_dll_lane_t slot_lane;
      beat.data[lane]   = '0;
      beat.sop[lane]    = 1'b0;
      beat.eop[lane]    = 1'b0;
      beat.eop_dw[lane] = '0;
      beat.dllp[lane]   = 1'b0;
      beat.seq[lane]    = '0;
      beat.len[lane]    = '0;
      case (choice.kind[lane])
        KindTlp: begin
          slot_lane = tlp_lane[choice.slot[lane]];
          beat.data[lane] = slot_lane.data;
          beat.sop[lane] = slot_lane.sop;
          beat.eop[lane] = slot_lane.eop;
          if (slot_lane.eop) beat.eop_dw[lane] = slot_lane.eop_dw;
          if (slot_lane.sop) begin
            beat.seq[lane] = slot_lane.seq;
            beat.len[lane] = slot_lane.len_dw;
          end
        end
        KindAckNak: begin
          beat.data[lane] =
              dllp_lane({acknak_seq[7:0], 4'h0, acknak_seq[11:8], 8'h00, nak_due ? 8'h10 : 8'h00});
          beat.dllp[lane] = 1'b1;
        end
        KindFc: begin
          beat.data[lane] = dllp_lane(fc_body);
          beat.dllp[lane] = 1'b1;
        end
        KindFeat: begin
          beat.data[lane] = dllp_lane(feat_body);
          beat.dllp[lane] = 1'b1;
        end
        default: ;
      endcase
    end
    return beat;
  endfunction

  function automatic bit beat_matches(beat_t beat);
    if (phy_tx_valid !== beat.valid) return 1'b0;
    // The STP token fields are zero where no TLP starts, an idle beat included
    if (!beat.valid) return phy_tx_seq === '0 && phy_tx_len === '0;
    for (int lane = 0; lane < DllLanes; lane++) begin
      if (phy_tx_data[lane*DllLaneW+:DllLaneW] !== beat.data[lane]) return 1'b0;
      if (phy_tx_sop[lane] !== beat.sop[lane] || phy_tx_eop[lane] !== beat.eop[lane]) return 1'b0;
      if (phy_tx_eop_dw[lane] !== beat.eop_dw[lane] || phy_tx_dllp[lane] !== beat.dllp[lane]) begin
        return 1'b0;
      end
      if (phy_tx_seq[lane] !== beat.seq[lane] || phy_tx_len[lane] !== beat.len[lane]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // CYCLE
  bit                   open;  // a TLP is open on the PHY port after the last load
  beat_t                expect_beat;
  bit                   expect_valid;  // a load happened at the last edge
  int                   fc_wait;  // ready cycles the UpdateFC has waited after the TLP in progress
  int                   fc_age;  // ready cycles since its request, saturating
  bit                   fc_blocked;  // the TLP in progress at its request has not ended
  int                   sent_tlp_lanes;
  int                   sent_dllps;
  int                   fc_early_count;
  int                   boundary_offered;
  int                   boundary_decided;
  bit                   held;
  logic  [DllDataW-1:0] held_data;

  // UPDATEFC RANK
  // The room is the beats an offered start may still take ahead of the
  // UpdateFC. A start whose len_dw / 16 reaches it moves the UpdateFC up.
  function automatic int fc_room();
    return FcStartRoom - fc_age;
  endfunction

  // Longest offered start in beats (len_dw / 16), or -1 with none offered
  function automatic int longest_start();
    int beats;
    beats = -1;
    for (int slot = 0; slot < DllLanes; slot++) begin
      if (tlp_valid[slot] && tlp_lane[slot].sop && int'(tlp_lane[slot].len_dw) / 16 > beats) begin
        beats = int'(tlp_lane[slot].len_dw) / 16;
      end
    end
    return beats;
  endfunction

  function automatic bit fc_moved_up();
    return fc_valid && (fc_age >= FcAgeLimit || longest_start() >= fc_room());
  endfunction

  task automatic step();
    choice_t                choice;
    choice_t                normal;
    bit                     moved_up;
    bit                     load;
    bit                     acknak_pulse;
    bit                     nak_win;
    logic    [DllLanes-1:0] take_seen;
    bit                     acknak_seen;
    bit                     fc_seen;
    bit                     feat_seen;

    // Beat left by the last edge
    @(negedge clk);
    cycle++;
    if (expect_valid) begin
      if (!beat_matches(expect_beat)) begin
        fail("PHY beat differs from the transmit priority or the lane contents");
      end
    end else if (held && phy_tx_valid && phy_tx_data !== held_data) begin
      fail("PHY beat changed while ready was low");
    end

    // This cycle's inputs
    src_fill();
    src_offer();
    if (!ack_due && !nak_due && $urandom_range(99) < acknak_pct) begin
      if ($urandom_range(2) == 0) nak_due = 1'b1;
      else ack_due = 1'b1;
    end
    if (ack_due && !nak_due && $urandom_range(99) < acknak_pct / 2) begin
      nak_due = 1'b1;
    end
    if ($urandom_range(3) == 0) begin
      acknak_seq = SeqW'($urandom());
    end
    if (!fc_valid && $urandom_range(99) < fc_pct) begin
      fc_valid   = 1'b1;
      fc_body    = $urandom();
      fc_urgent  = $urandom_range(99) < urgent_pct;
      fc_wait    = 0;
      fc_blocked = open;
    end
    if (!feat_valid && $urandom_range(99) < feat_pct) begin
      feat_valid = 1'b1;
      feat_body  = $urandom();
    end
    phy_tx_ready = $urandom_range(99) < ready_pct;
    #1;

    // Reference and handshakes of this cycle
    load = !phy_tx_valid || phy_tx_ready;
    moved_up = fc_moved_up();
    choice = reference(open, moved_up);
    normal = reference(open, 1'b0);
    expect_valid = load;
    held = !load;
    held_data = phy_tx_data;
    if (load) begin
      expect_beat = beat_of(choice);
      if (!fc_urgent && choice.taken < normal.taken) begin
        fc_early_count++;
      end

      // Boundary starts: the longest offered start's len_dw / 16 equals the
      // room, so only the equality moves the UpdateFC up.
      if (fc_valid && !fc_urgent && fc_age < FcAgeLimit && longest_start() == fc_room()) begin
        boundary_offered++;
        if (choice.kind != normal.kind) begin
          boundary_decided++;
        end
      end

      if (tlp_take !== take_bits(choice.taken)) begin
        fail($sformatf(
             "tlp_take %b, expected %0d slots (fc_age %0d, room %0d, sop %b len %0d %0d, open %0d, moved up %0d)",
             tlp_take,
             choice.taken,
             fc_age,
             fc_room(),
             {
               tlp_lane[1].sop, tlp_lane[0].sop
             },
             tlp_lane[0].len_dw,
             tlp_lane[1].len_dw,
             open,
             moved_up
             ));
      end
      acknak_pulse = choice.kind[0] == KindAckNak || choice.kind[1] == KindAckNak;
      nak_win = nak_due;
      if (ack_sent !== (acknak_pulse && !nak_win) || nak_sent !== (acknak_pulse && nak_win)) begin
        fail("ack_sent or nak_sent does not match the Ack/Nak lane");
      end
      if (fc_taken !== (choice.kind[0] == KindFc || choice.kind[1] == KindFc)) begin
        fail("fc_taken does not match the UpdateFC lane");
      end
      if (feat_taken !== (choice.kind[0] == KindFeat || choice.kind[1] == KindFeat)) begin
        fail("feat_taken does not match the Feature lane");
      end
      for (int lane = 0; lane < DllLanes; lane++) begin
        if (choice.kind[lane] == KindTlp) begin
          open = !tlp_lane[choice.slot[lane]].eop;
          sent_tlp_lanes++;
        end else if (choice.kind[lane] != KindNone) begin
          sent_dllps++;
        end
      end
      if (open && !tlp_valid[0] && choice.taken == 0) begin
        fail("TLP open with no lane offered");
      end
    end else if (tlp_take !== 2'b00 || ack_sent || nak_sent || fc_taken || feat_taken) begin
      fail("a transfer while the PHY beat is held");
    end

    // UpdateFC bound
    if (!open) begin
      fc_blocked = 1'b0;
    end

    // UpdateFC age at the edge
    // It clears only while no UpdateFC is offered, so the UpdateFCs of one
    // update request that follow without an idle cycle share one age.
    if (!fc_valid) begin
      fc_age = 0;
    end else if (phy_tx_ready && fc_age < FcAgeLimit) begin
      fc_age++;
    end
    if (fc_valid && !fc_urgent && !fc_taken && phy_tx_ready) begin
      if (!fc_blocked) begin
        fc_wait++;
      end
      if (fc_wait > FcBound) begin
        fail("UpdateFC waited more than 64 ready cycles");
      end
    end

    // Sources after the edge, from the handshakes seen before it
    take_seen = tlp_take;
    acknak_seen = ack_sent || nak_sent;
    fc_seen = fc_taken;
    feat_seen = feat_taken;
    @(posedge clk);
    #1;
    for (int slot = 0; slot < DllLanes; slot++) begin
      if (take_seen[slot]) begin
        void'(src_queue.pop_front());
        void'(src_replay.pop_front());
      end
    end
    src_open = open;
    if (acknak_seen) begin
      ack_due = 1'b0;
      nak_due = 1'b0;
    end
    if (fc_seen) fc_valid = 1'b0;
    if (feat_seen) feat_valid = 1'b0;
  endtask

  task automatic quiet();
    tlp_valid  = '0;
    tlp_lane   = '0;
    tlp_replay = 1'b0;
    ack_due    = 1'b0;
    nak_due    = 1'b0;
    acknak_seq = '0;
    fc_valid   = 1'b0;
    fc_body    = '0;
    fc_urgent  = 1'b0;
    feat_valid = 1'b0;
    feat_body  = '0;
    phy_tx_ready = 1'b1;
  endtask

  // Link reset in mid-traffic: the beat is cleared, the TLP in progress is
  // dropped with the lane source, and traffic starts again.
  task automatic do_link_reset();
    @(negedge clk);
    link_reset = 1'b1;
    quiet();
    src_queue.delete();
    src_replay.delete();
    @(negedge clk);
    @(negedge clk);
    if (phy_tx_valid) begin
      fail("PHY beat valid during link reset");
    end
    link_reset   = 1'b0;
    open         = 1'b0;
    src_open     = 1'b0;
    expect_valid = 1'b0;
    held         = 1'b0;
    fc_wait      = 0;
    fc_age       = 0;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    open = 1'b0;
    src_open = 1'b0;
    src_seq = 0;
    expect_valid = 1'b0;
    held = 1'b0;
    fc_wait = 0;
    fc_age = 0;
    fc_blocked = 1'b0;
    sent_tlp_lanes = 0;
    sent_dllps = 0;
    fc_early_count = 0;
    boundary_offered = 0;
    boundary_decided = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 75;
    if (!$value$plusargs("tlp_pct=%d", tlp_pct)) tlp_pct = 40;
    if (!$value$plusargs("acknak_pct=%d", acknak_pct)) acknak_pct = 10;
    if (!$value$plusargs("fc_pct=%d", fc_pct)) fc_pct = 10;
    if (!$value$plusargs("urgent_pct=%d", urgent_pct)) urgent_pct = 30;
    if (!$value$plusargs("feat_pct=%d", feat_pct)) feat_pct = 3;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("min_len_dw=%d", min_len_dw)) min_len_dw = 4;
    if (!$value$plusargs("max_len_dw=%d", max_len_dw)) max_len_dw = 48;
    if (!$value$plusargs("min_boundary=%d", min_boundary)) min_boundary = 0;
    quiet();
    link_reset = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random": begin
        repeat (cycles) step();
      end
      "link_reset": begin
        for (int round = 0; round < 10; round++) begin
          repeat ($urandom_range(50, 500)) step();
          do_link_reset();
        end
        repeat (500) step();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%0d TLP lanes and %0d DLLPs sent, %0d UpdateFCs ahead of TLPs", sent_tlp_lanes,
             sent_dllps, fc_early_count);
    $display("%0d boundary starts (len_dw / 16 equal to the room) offered, %0d changed the beat",
             boundary_offered, boundary_decided);
    if (sent_tlp_lanes == 0 || sent_dllps == 0) begin
      fail("no traffic");
    end
    if (boundary_decided < min_boundary) begin
      fail($sformatf(
           "%0d boundary starts changed the beat, %0d required", boundary_decided, min_boundary));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
