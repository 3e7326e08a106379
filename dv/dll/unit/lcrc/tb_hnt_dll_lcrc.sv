// Unit testbench of the transmit and receive LCRC instances against a bit-serial CRC-32.
module tb_hnt_dll_lcrc;
  import hnt_dll_pkg::*;

  localparam int Latency = LcrcLatency;

  typedef logic [DllDwW-1:0] dw_t;

  // BIT-SERIAL LCRC
  // Polynomial 04C11DB7h, seed all ones, bit 0 of each byte first, over the two
  // sequence bytes and then the TLP. The remainder is complemented and bit
  // reversed, and LCRC byte 0 lands in bits 7:0 of the DW.
  function automatic dw_t lcrc_bitserial(hnt_dll_seq_t seq, dw_t dws[$], int count);
    logic [31:0] crc;
    logic [ 7:0] bytes_in [$];
    logic        feedback;
    dw_t         result;
    bytes_in.push_back({4'b0000, seq[11:8]});
    bytes_in.push_back(seq[7:0]);
    for (int dw = 0; dw < count; dw++) begin
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        bytes_in.push_back(dws[dw][8*byte_index+:8]);
      end
    end
    crc = 32'hffff_ffff;
    foreach (bytes_in[index]) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        feedback = bytes_in[index][bit_index] ^ crc[31];
        crc      = {crc[30:0], 1'b0} ^ (feedback ? 32'h04c1_1db7 : 32'h0);
      end
    end
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      result[bit_index] = !crc[31-bit_index];
    end
    return result;
  endfunction

  // The same register from a zero seed and without the sequence bytes: what a
  // lane would carry if the DWs before it were taken as part of a packet.
  function automatic dw_t crc_from_zero(dw_t dws[$]);
    logic [31:0] crc;
    logic        feedback;
    dw_t         result;
    crc = '0;
    foreach (dws[dw]) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        feedback = dws[dw][bit_index] ^ crc[31];
        crc      = {crc[30:0], 1'b0} ^ (feedback ? 32'h04c1_1db7 : 32'h0);
      end
    end
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      result[bit_index] = !crc[31-bit_index];
    end
    return result;
  endfunction

  function automatic dw_t random_dw();
    return $urandom();
  endfunction

  function automatic int random_length();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 45) begin
      return $urandom_range(3, 7);
    end else if (pick < 75) begin
      return $urandom_range(8, 40);
    end else if (pick < 95) begin
      return $urandom_range(41, 300);
    end
    return $urandom_range(301, 1030);
  endfunction

  // DUT SIGNALS
  logic                            clk;
  logic                            rst_n;
  logic                            clear;
  logic             [DllLanes-1:0] tx_in_valid;
  hnt_dll_lane_t    [DllLanes-1:0] tx_in_lane;
  logic             [DllLanes-1:0] tx_out_valid;
  hnt_dll_lane_t    [DllLanes-1:0] tx_out_lane;
  logic             [DllLanes-1:0] tx_out_ok;
  logic             [DllLanes-1:0] rx_in_valid;
  hnt_dll_rx_lane_t [DllLanes-1:0] rx_in_lane;
  logic             [DllLanes-1:0] rx_out_valid;
  hnt_dll_rx_lane_t [DllLanes-1:0] rx_out_lane;
  logic             [DllLanes-1:0] rx_out_ok;

  hnt_dll_lcrc #(
      .lane_t(hnt_dll_lane_t),
      .Insert(1'b1)
  ) dut_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_i     (clear),
      .in_valid_i  (tx_in_valid),
      .in_lane_i   (tx_in_lane),
      .out_valid_o (tx_out_valid),
      .out_lane_o  (tx_out_lane),
      .out_crc_ok_o(tx_out_ok)
  );

  hnt_dll_lcrc #(
      .lane_t(hnt_dll_rx_lane_t),
      .Insert(1'b0)
  ) dut_rx (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_i     (1'b0),
      .in_valid_i  (rx_in_valid),
      .in_lane_i   (rx_in_lane),
      .out_valid_o (rx_out_valid),
      .out_lane_o  (rx_out_lane),
      .out_crc_ok_o(rx_out_ok)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // TRANSMIT STREAM
  // Logical lanes with the LCRC slot zero, and beside each the lane expected out.
  hnt_dll_lane_t tx_queue                                                         [$];
  hnt_dll_lane_t tx_expect_queue                                                  [$];
  int            tx_tlps;
  int            tx_ends_pair;  // cycles with two TLP ends in the transmit stream

  task automatic make_tx_tlp();
    int            length;
    int            lanes;
    hnt_dll_seq_t  seq;
    dw_t           dws      [$];
    dw_t           crc;
    hnt_dll_lane_t lane;
    hnt_dll_lane_t expected;
    bit            junk;
    length = random_length();
    seq    = $urandom();
    for (int dw = 0; dw < length; dw++) begin
      dws.push_back(random_dw());
    end
    crc   = lcrc_bitserial(seq, dws, length);
    lanes = (length + 1 + DllLaneDw - 1) / DllLaneDw;
    junk  = ($urandom_range(0, 3) == 0);
    for (int index = 0; index < lanes; index++) begin
      lane = '0;
      for (int dw = 0; dw < DllLaneDw; dw++) begin
        int position;
        position = index * DllLaneDw + dw;
        if (position < length) begin
          lane.data[dw*DllDwW+:DllDwW] = dws[position];
        end else if (junk) begin
          // The LCRC slot is replaced whatever it holds, and DWs after it pass.
          lane.data[dw*DllDwW+:DllDwW] = random_dw();
        end
      end
      lane.sop = (index == 0);
      lane.eop = (index == lanes - 1);
      if (lane.eop) begin
        lane.eop_dw = 3'(length % DllLaneDw);
      end
      if (lane.sop) begin
        lane.seq    = seq;
        lane.len_dw = TlpLenW'(length + 1);
      end
      expected = lane;
      if (lane.eop) begin
        expected.data[lane.eop_dw*DllDwW+:DllDwW] = crc;
      end
      tx_queue.push_back(lane);
      tx_expect_queue.push_back(expected);
    end
    tx_tlps++;
  endtask

  // RECEIVE STREAM
  // Physical lanes of PHY beats. Every TLP may carry a corrupted bit, and the
  // expected verdict comes from the bit-serial LCRC of what was received.
  hnt_dll_rx_lane_t rx_queue     [$];
  logic             rx_ok_queue  [$];
  int               rx_tlps;
  int               rx_good;
  int               rx_ends_pair;

  task automatic make_rx_tlp();
    int               length;
    int               lanes;
    hnt_dll_seq_t     seq;
    dw_t              dws    [$];
    dw_t              crc;
    hnt_dll_rx_lane_t lane;
    int               flip;
    length = random_length();
    seq    = $urandom();
    for (int dw = 0; dw < length; dw++) begin
      dws.push_back(random_dw());
    end
    dws.push_back(lcrc_bitserial(seq, dws, length));
    flip = $urandom_range(0, 99);
    if (flip < 30) begin
      int position;
      position = $urandom_range(0, length);
      dws[position][$urandom_range(0, 31)] ^= 1'b1;
    end else if (flip < 35) begin
      seq ^= 12'(1 << $urandom_range(0, 11));
    end
    crc   = lcrc_bitserial(seq, dws, length);
    lanes = (length + 1 + DllLaneDw - 1) / DllLaneDw;
    for (int index = 0; index < lanes; index++) begin
      lane = '0;
      for (int dw = 0; dw < DllLaneDw; dw++) begin
        int position;
        position = index * DllLaneDw + dw;
        if (position <= length) begin
          lane.data[dw*DllDwW+:DllDwW] = dws[position];
        end else begin
          lane.data[dw*DllDwW+:DllDwW] = random_dw();
        end
      end
      lane.valid = $urandom_range(0, 1);
      lane.sop   = (index == 0);
      lane.eop   = (index == lanes - 1);
      lane.seq   = lane.sop ? seq : 12'($urandom());
      if (lane.eop) begin
        lane.eop_dw = 3'(length % DllLaneDw);
        lane.bad    = ($urandom_range(0, 9) == 0);
      end
      rx_queue.push_back(lane);
      rx_ok_queue.push_back(lane.eop && (crc == dws[length]));
    end
    rx_tlps++;
    rx_good += (crc == dws[length]);
  endtask

  // LANES WITHOUT A START
  // After a reset the PHY may still deliver the rest of a TLP. Those lanes are
  // idle however they end: two idle lanes, then an end lane whose DW at eop_dw
  // matches the register over all of them from a zero state.
  typedef hnt_dll_rx_lane_t [DllLanes-1:0] rx_beat_t;

  rx_beat_t orphan_queue[$];
  int       orphans;

  task automatic make_orphan();
    rx_beat_t first;
    rx_beat_t second;
    dw_t      dws    [$];
    int       end_dw;
    first  = '0;
    second = '0;
    for (int lane = 0; lane < DllLanes; lane++) begin
      first[lane].valid = $urandom_range(0, 1);
      for (int dw = 0; dw < DllLaneDw; dw++) begin
        first[lane].data[dw*DllDwW+:DllDwW] = random_dw();
        dws.push_back(first[lane].data[dw*DllDwW+:DllDwW]);
      end
    end
    end_dw = $urandom_range(0, DllLaneDw - 1);
    for (int dw = 0; dw < DllLaneDw; dw++) begin
      second[0].data[dw*DllDwW+:DllDwW] = random_dw();
      second[1].data[dw*DllDwW+:DllDwW] = random_dw();
      if (dw < end_dw) begin
        dws.push_back(second[0].data[dw*DllDwW+:DllDwW]);
      end
    end
    second[0].data[end_dw*DllDwW+:DllDwW] = crc_from_zero(dws);
    second[0].eop    = 1'b1;
    second[0].eop_dw = 3'(end_dw);
    orphan_queue.push_back(first);
    orphan_queue.push_back(second);
    orphans++;
  endtask

  // EXPECTATION PIPE
  typedef struct {
    logic [DllLanes-1:0]             valid;
    hnt_dll_lane_t [DllLanes-1:0]    tx_lane;
    logic [DllLanes-1:0]             rx_valid;
    hnt_dll_rx_lane_t [DllLanes-1:0] rx_lane;
    logic [DllLanes-1:0]             rx_ok;
  } expect_t;

  expect_t expect_pipe     [Latency];
  expect_t applied;
  int      errors;
  int      checked_tx_ends;
  int      checked_rx_ends;
  int      clears;
  int      resets;
  int      cycles;

  task automatic check_outputs();
    expect_t expected;
    expected = expect_pipe[Latency-1];
    if (tx_out_valid !== expected.valid) begin
      $error("transmit valid %b, expected %b", tx_out_valid, expected.valid);
      errors++;
    end
    for (int lane = 0; lane < DllLanes; lane++) begin
      if (expected.valid[lane]) begin
        if (tx_out_lane[lane] !== expected.tx_lane[lane]) begin
          $error("transmit lane %0d differs: seen %h expected %h (eop %b eop_dw %0d)", lane,
                 tx_out_lane[lane].data, expected.tx_lane[lane].data, expected.tx_lane[lane].eop,
                 expected.tx_lane[lane].eop_dw);
          errors++;
        end
        checked_tx_ends += expected.tx_lane[lane].eop;
      end
      if (tx_out_ok[lane] !== 1'b0) begin
        $error("transmit instance shows a check result");
        errors++;
      end
    end
    if (rx_out_valid !== expected.rx_valid) begin
      $error("receive valid %b, expected %b", rx_out_valid, expected.rx_valid);
      errors++;
    end
    for (int lane = 0; lane < DllLanes; lane++) begin
      if (expected.rx_valid[lane]) begin
        if (rx_out_lane[lane] !== expected.rx_lane[lane]) begin
          $error("receive lane %0d changed on its way through", lane);
          errors++;
        end
        if (rx_out_ok[lane] !== expected.rx_ok[lane]) begin
          $error("receive lane %0d crc_ok %b, expected %b (sop %b eop %b eop_dw %0d)", lane,
                 rx_out_ok[lane], expected.rx_ok[lane], expected.rx_lane[lane].sop,
                 expected.rx_lane[lane].eop, expected.rx_lane[lane].eop_dw);
          errors++;
        end
        checked_rx_ends += expected.rx_lane[lane].eop;
      end else if (rx_out_ok[lane] !== 1'b0) begin
        $error("receive crc_ok on an idle cycle");
        errors++;
      end
    end
  endtask

  // STIMULUS
  int tx_in_packet;  // transmit stream is inside a TLP
  int rx_in_packet;

  task automatic drive_next();
    int                              lanes;
    hnt_dll_rx_lane_t                idle;
    hnt_dll_lane_t    [DllLanes-1:0] tx_lanes;
    applied = '{default: '0};
    tx_lanes = '0;

    // Transmit: zero, one or two logical lanes, also inside a TLP
    lanes = $urandom_range(0, 9);
    lanes = (lanes < 2) ? 0 : ((lanes < 4) ? 1 : 2);
    for (int lane = 0; lane < lanes; lane++) begin
      if (tx_queue.size() == 0) begin
        make_tx_tlp();
      end
      applied.valid[lane]   = 1'b1;
      applied.tx_lane[lane] = tx_expect_queue.pop_front();
      tx_lanes[lane]        = tx_queue.pop_front();
    end
    tx_in_lane <= tx_lanes;
    if (applied.valid == 2'b11 && applied.tx_lane[0].eop && applied.tx_lane[1].eop) begin
      tx_ends_pair++;
    end
    tx_in_valid <= applied.valid;

    // Receive: a whole beat or an idle cycle, idle cycles also inside a TLP
    if (orphan_queue.size() != 0) begin
      applied.rx_valid = 2'b11;
      applied.rx_lane  = orphan_queue.pop_front();
    end else if ($urandom_range(0, 9) < 7) begin
      applied.rx_valid = 2'b11;
      for (int lane = 0; lane < DllLanes; lane++) begin
        if (rx_queue.size() == 0) begin
          if ($urandom_range(0, 9) < 8) begin
            make_rx_tlp();
          end
        end
        if (rx_queue.size() == 0) begin
          idle                  = '0;
          idle.data             = {8{random_dw()}};
          idle.valid            = $urandom_range(0, 1);
          idle.seq              = $urandom();
          applied.rx_lane[lane] = idle;
          applied.rx_ok[lane]   = 1'b0;
        end else begin
          applied.rx_lane[lane] = rx_queue.pop_front();
          applied.rx_ok[lane]   = rx_ok_queue.pop_front();
        end
      end
      if (applied.rx_lane[0].eop && applied.rx_lane[1].eop) begin
        rx_ends_pair++;
      end
    end
    rx_in_valid <= applied.rx_valid;
    rx_in_lane  <= applied.rx_lane;
  endtask

  // MAIN
  int total_cycles;

  initial begin
    if (!$value$plusargs("cycles=%d", total_cycles)) begin
      total_cycles = 20000;
    end
    errors          = 0;
    tx_tlps         = 0;
    rx_tlps         = 0;
    rx_good         = 0;
    checked_tx_ends = 0;
    checked_rx_ends = 0;
    clears          = 0;
    resets          = 0;
    orphans         = 0;
    rst_n           = 1'b0;
    clear           = 1'b0;
    tx_in_valid     = '0;
    tx_in_lane      = '0;
    rx_in_valid     = '0;
    rx_in_lane      = '0;
    applied         = '{default: '0};
    foreach (expect_pipe[stage]) expect_pipe[stage] = '{default: '0};
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    make_orphan();

    // An input in the first cycle after reset is taken.
    for (cycles = 0; cycles < total_cycles; cycles++) begin
      @(posedge clk);
      if (!rst_n) begin
        // A reset drops every lane on its way and shows none.
        if (tx_out_valid !== '0 || rx_out_valid !== '0 || rx_out_ok !== '0) begin
          $error("output during reset");
          errors++;
        end
        foreach (expect_pipe[stage]) expect_pipe[stage] = '{default: '0};
        applied = '{default: '0};
        tx_queue.delete();
        tx_expect_queue.delete();
        rx_queue.delete();
        rx_ok_queue.delete();
        tx_in_valid <= '0;
        rx_in_valid <= '0;
        clear       <= 1'b0;
        if ($urandom_range(0, 1) == 0) begin
          // The first cycle after the reset takes the orphan beats.
          rst_n <= 1'b1;
          make_orphan();
          drive_next();
        end
        continue;
      end
      check_outputs();
      for (int stage = Latency - 1; stage > 0; stage--) begin
        expect_pipe[stage] = expect_pipe[stage-1];
      end
      expect_pipe[0] = applied;
      if ((cycles > 100) && ($urandom_range(0, 1999) == 0)) begin
        rst_n <= 1'b0;
        resets++;
        tx_in_valid <= '0;
        rx_in_valid <= '0;
        clear       <= 1'b0;
        continue;
      end
      if (clear) begin
        // A clear drops the transmit lanes taken in its cycle and the two before.
        for (int stage = 0; stage < Latency; stage++) begin
          expect_pipe[stage].valid = '0;
        end
      end
      if (clear) begin
        // Lanes after a clear start a new TLP.
        tx_queue.delete();
        tx_expect_queue.delete();
      end
      drive_next();
      if ((cycles > 100) && ($urandom_range(0, 999) == 0)) begin
        clear <= 1'b1;
        clears++;
      end else begin
        clear <= 1'b0;
      end
    end

    $display("FIGURE lcrc transmit TLPs %0d, receive TLPs %0d (%0d good), clears %0d", tx_tlps,
             rx_tlps, rx_good, clears);
    $display("checked %0d transmit and %0d receive ends, %0d and %0d beats with two ends",
             checked_tx_ends, checked_rx_ends, tx_ends_pair, rx_ends_pair);
    $display("resets %0d, end lanes without a start after reset %0d", resets, orphans);
    if (errors == 0 && checked_tx_ends > 100 && checked_rx_ends > 100 && tx_ends_pair > 0 &&
        rx_ends_pair > 0 && rx_good > 0 && rx_good < rx_tlps && orphans > 1) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
