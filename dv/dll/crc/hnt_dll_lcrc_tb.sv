// Drives the generated LCRC vectors through hnt_dll_lcrc in both modes and checks its outputs against them.
module hnt_dll_lcrc_tb;
  import hnt_dll_pkg::*;
  import hnt_dll_vec_pkg::*;

  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned Passes = 2;
  localparam int unsigned MinTlp = 3;  // shortest TLP on either PHY port, LCRC aside

  // CLOCK, RESET AND CLEAR
  logic   clk;
  logic   rst_n;
  logic   clear;
  longint cycle;
  int     errors;
  int     checks;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > MaxCycles) begin
      $display("watchdog: %0d cycles, %0d checks, %0d errors", cycle, checks, errors);
      $fatal(1, "watchdog expired");
    end
  end

  // INSERTING INSTANCE
  logic          [DllLanes-1:0] ins_in_valid;
  hnt_dll_lane_t [DllLanes-1:0] ins_in_lane;
  logic          [DllLanes-1:0] ins_out_valid;
  hnt_dll_lane_t [DllLanes-1:0] ins_out_lane;
  logic          [DllLanes-1:0] ins_out_crc_ok;

  hnt_dll_lcrc #(
      .lane_t(hnt_dll_lane_t),
      .Insert(1'b1)
  ) u_insert (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_i     (clear),
      .in_valid_i  (ins_in_valid),
      .in_lane_i   (ins_in_lane),
      .out_valid_o (ins_out_valid),
      .out_lane_o  (ins_out_lane),
      .out_crc_ok_o(ins_out_crc_ok)
  );

  // CHECKING INSTANCE
  logic             [DllLanes-1:0] chk_in_valid;
  hnt_dll_rx_lane_t [DllLanes-1:0] chk_in_lane;
  logic             [DllLanes-1:0] chk_out_valid;
  hnt_dll_rx_lane_t [DllLanes-1:0] chk_out_lane;
  logic             [DllLanes-1:0] chk_out_crc_ok;

  hnt_dll_lcrc #(
      .lane_t(hnt_dll_rx_lane_t),
      .Insert(1'b0)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_i     (clear),
      .in_valid_i  (chk_in_valid),
      .in_lane_i   (chk_in_lane),
      .out_valid_o (chk_out_valid),
      .out_lane_o  (chk_out_lane),
      .out_crc_ok_o(chk_out_crc_ok)
  );

  // STREAMS
  // Each lane carries the index of its TLP so that the rest of a TLP cut by a
  // clear or reset can be dropped at drive time.
  typedef struct packed {
    int            tlp;
    hnt_dll_lane_t lane;
    hnt_dll_lane_t expected;
  } ins_item_t;

  typedef struct packed {
    int               tlp;       // -1 for an idle lane
    hnt_dll_rx_lane_t lane;
    logic             crc_good;  // expected out_crc_ok_o at the end lane
  } chk_item_t;

  ins_item_t ins_stream[$];
  chk_item_t chk_stream[$];  // two lanes per beat, lane 0 first
  bit        chk_gap[$];  // one per beat pair: an idle beat before it
  bit        abandoned[int];

  lcrc_vector vectors[$];
  bit gaps;
  bit slot_junk;  // junk in the LCRC slot on input to the inserting instance

  function automatic logic [DllLaneW-1:0] random_lane_data();
    logic [DllLaneW-1:0] data;
    for (int i = 0; i < DllLaneDw; i++) data[32*i+:32] = $urandom();
    return data;
  endfunction

  // Inserting mode: lanes in stream order, the LCRC slot zero unless SLOT_JUNK.
  task automatic build_insert_stream(input int order[$]);
    int tlp;
    tlp = 0;
    foreach (order[n]) begin
      lcrc_vector vector;
      int length;
      int lanes;
      vector = vectors[order[n]];
      length = vector.dw.size();
      lanes = (length + DllLaneDw) / DllLaneDw;
      for (int k = 0; k < lanes; k++) begin
        ins_item_t item;
        item.tlp = tlp;
        item.lane.data = '0;
        for (int j = 0; j < DllLaneDw; j++) begin
          int index;
          index = DllLaneDw * k + j;
          if (index < length) item.lane.data[32*j+:32] = vector.dw[index];
          else if (index == length && slot_junk) item.lane.data[32*j+:32] = $urandom();
        end
        item.lane.sop = (k == 0);
        item.lane.eop = (k == lanes - 1);
        item.lane.eop_dw = item.lane.eop ? 3'(length % DllLaneDw) : 3'($urandom());
        item.lane.seq = (k == 0) ? vector.seq : SeqW'($urandom());
        item.lane.len_dw = (k == 0) ? TlpLenW'(length + 1) : TlpLenW'($urandom());
        item.expected = item.lane;
        if (item.lane.eop) item.expected.data[32*(length%DllLaneDw)+:32] = vector.lcrc;
        ins_stream.push_back(item);
      end
      tlp++;
    end
  endtask

  // Checking mode: lanes in beat position, idle lanes and idle beats between
  // and inside TLPs, and a third of the TLPs corrupted.
  task automatic build_check_stream(input int order[$]);
    int tlp;
    int position;
    chk_item_t idle;
    idle = '0;
    idle.tlp = -1;
    tlp = 0;
    position = 0;
    foreach (order[n]) begin
      lcrc_vector vector;
      int length;
      int lanes;
      int corrupt;
      int corrupt_dw;
      logic [31:0] lcrc_dw;
      vector = vectors[order[n]];
      length = vector.dw.size();
      lanes = (length + DllLaneDw) / DllLaneDw;
      corrupt = $urandom_range(0, 5);
      corrupt_dw = $urandom_range(0, length - 1);
      lcrc_dw = vector.lcrc;
      if (corrupt == 0 || corrupt == 1) lcrc_dw ^= (32'h1 << $urandom_range(0, 31));
      if (corrupt == 2) lcrc_dw ^= $urandom() | 32'h8000_0000;
      while ($urandom_range(0, 3) == 0) begin
        chk_stream.push_back(idle);
        position ^= 1;
      end
      for (int k = 0; k < lanes; k++) begin
        chk_item_t item;
        item.tlp = tlp;
        item.lane.data = '0;
        for (int j = 0; j < DllLaneDw; j++) begin
          int index;
          index = DllLaneDw * k + j;
          if (index < length) item.lane.data[32*j+:32] = vector.dw[index];
          else if (index == length) item.lane.data[32*j+:32] = lcrc_dw;
        end
        if (corrupt == 3 && corrupt_dw / DllLaneDw == k) begin
          item.lane.data[32*(corrupt_dw%DllLaneDw)+$urandom_range(0, 31)] ^= 1'b1;
        end
        item.lane.valid = 1'b1;
        item.lane.sop = (k == 0);
        item.lane.eop = (k == lanes - 1);
        item.lane.eop_dw = item.lane.eop ? 3'(length % DllLaneDw) : 3'($urandom());
        item.lane.seq = (k == 0) ? vector.seq : SeqW'($urandom());
        item.lane.bad = item.lane.eop && ($urandom_range(0, 9) == 0);
        item.lane.crc_ok = 1'($urandom());
        item.crc_good = (corrupt > 3);
        chk_stream.push_back(item);
        position ^= 1;
      end
      tlp++;
    end
    if (position != 0) chk_stream.push_back(idle);
    for (int b = 0; b < chk_stream.size() / 2; b++) chk_gap.push_back($urandom_range(0, 11) == 0);
  endtask

  // EXPECTED OUTPUTS
  // One entry per input cycle, checked LcrcLatency cycles later.
  typedef struct packed {
    logic [DllLanes-1:0]                 ins_valid;
    hnt_dll_lane_t [DllLanes-1:0]        ins_lane;
    logic [DllLanes-1:0]                 chk_valid;
    hnt_dll_rx_lane_t [DllLanes-1:0]     chk_lane;
    logic [DllLanes-1:0]                 chk_packet;
    logic [DllLanes-1:0]                 chk_good;
    logic                                checked;
  } expect_t;

  expect_t expected[$];
  int      ins_done;
  int      chk_done;
  int      ends_checked;
  int      bad_ends_checked;
  int      ins_open;  // TLP with its start driven and not its end, or -1
  int      chk_open;

  function automatic void check_outputs(input expect_t entry);
    if (!entry.checked) return;
    checks++;
    if (ins_out_valid !== entry.ins_valid) begin
      $error("cycle %0d: inserting out_valid %b, expected %b", cycle, ins_out_valid,
             entry.ins_valid);
      errors++;
    end
    for (int s = 0; s < DllLanes; s++) begin
      if (!entry.ins_valid[s]) continue;
      if (ins_out_lane[s] !== entry.ins_lane[s]) begin
        $error("cycle %0d: inserting slot %0d lane differs (sop %b eop %b eop_dw %0d seq %03h)",
               cycle, s, entry.ins_lane[s].sop, entry.ins_lane[s].eop, entry.ins_lane[s].eop_dw,
               entry.ins_lane[s].seq);
        if (entry.ins_lane[s].eop) begin
          $display("  LCRC DW %08h, expected %08h",
                   ins_out_lane[s].data[32*entry.ins_lane[s].eop_dw+:32],
                   entry.ins_lane[s].data[32*entry.ins_lane[s].eop_dw+:32]);
        end
        errors++;
      end
      if (entry.ins_lane[s].eop) ends_checked++;
    end
    if (chk_out_valid !== entry.chk_valid) begin
      $error("cycle %0d: checking out_valid %b, expected %b", cycle, chk_out_valid,
             entry.chk_valid);
      errors++;
    end
    for (int s = 0; s < DllLanes; s++) begin
      hnt_dll_rx_lane_t seen;
      hnt_dll_rx_lane_t want;
      if (!entry.chk_valid[s] || !entry.chk_packet[s]) continue;
      seen = chk_out_lane[s];
      want = entry.chk_lane[s];
      seen.crc_ok = 1'b0;
      want.crc_ok = 1'b0;
      if (seen !== want) begin
        $error("cycle %0d: checking slot %0d lane not passed through unchanged", cycle, s);
        errors++;
      end
      if (want.eop) begin
        ends_checked++;
        if (!entry.chk_good[s]) bad_ends_checked++;
        if (chk_out_crc_ok[s] !== entry.chk_good[s]) begin
          $error("cycle %0d: slot %0d out_crc_ok %b, expected %b (seq %03h)", cycle, s,
                 chk_out_crc_ok[s], entry.chk_good[s], want.seq);
          errors++;
        end
      end
    end
  endfunction

  // DRIVERS
  function automatic void drive_insert(output logic [DllLanes-1:0] valid,
                                       output hnt_dll_lane_t [DllLanes-1:0] lanes,
                                       output hnt_dll_lane_t [DllLanes-1:0] want);
    int slots;
    valid = '0;
    lanes = '0;
    want  = '0;
    while (ins_stream.size() > 0 && abandoned.exists(ins_stream[0].tlp)) begin
      void'(ins_stream.pop_front());
    end
    if (ins_stream.size() == 0) return;
    slots = ($urandom_range(0, 2) == 0) ? 1 : 2;
    if ($urandom_range(0, 9) == 0 && (gaps || ins_stream[0].lane.sop)) slots = 0;
    for (int s = 0; s < slots; s++) begin
      ins_item_t item;
      if (ins_stream.size() == 0 || abandoned.exists(ins_stream[0].tlp)) break;
      item = ins_stream.pop_front();
      valid[s] = 1'b1;
      lanes[s] = item.lane;
      want[s] = item.expected;
      if (item.lane.sop) ins_open = item.tlp;
      if (item.lane.eop) begin
        ins_open = -1;
        ins_done++;
      end
    end
  endfunction

  function automatic void drive_check(output logic [DllLanes-1:0] valid,
                                      output hnt_dll_rx_lane_t [DllLanes-1:0] lanes,
                                      output logic [DllLanes-1:0] packet,
                                      output logic [DllLanes-1:0] good);
    chk_item_t pair[DllLanes];
    valid  = '0;
    lanes  = '0;
    packet = '0;
    good   = '0;
    if (chk_stream.size() < DllLanes) return;
    if (chk_gap[0]) begin
      chk_gap[0] = 1'b0;
      return;
    end
    for (int s = 0; s < DllLanes; s++) begin
      pair[s] = chk_stream.pop_front();
      if (pair[s].tlp >= 0 && abandoned.exists(pair[s].tlp)) pair[s].tlp = -1;
    end
    void'(chk_gap.pop_front());
    if (pair[0].tlp < 0 && pair[1].tlp < 0) return;
    for (int s = 0; s < DllLanes; s++) begin
      valid[s] = 1'b1;
      if (pair[s].tlp < 0) continue;
      lanes[s] = pair[s].lane;
      packet[s] = 1'b1;
      good[s] = pair[s].crc_good;
      if (pair[s].lane.sop) chk_open = pair[s].tlp;
      if (pair[s].lane.eop) begin
        chk_open = -1;
        chk_done++;
      end
    end
  endfunction

  // Each TLP index is shared by the two streams, so an abandoned index drops
  // the rest of that TLP in both.
  function automatic void abandon_open();
    if (ins_open >= 0) abandoned[ins_open] = 1'b1;
    if (chk_open >= 0) abandoned[chk_open] = 1'b1;
    ins_open = -1;
    chk_open = -1;
  endfunction

  // MAIN LOOP
  // Inputs change at the falling edge. Outputs are read there too, before
  // new inputs, for the input cycle LcrcLatency cycles earlier.
  task automatic run_cycle(input bit do_clear, input bit in_reset, input bit uncheck);
    expect_t entry;
    @(negedge clk);
    if (expected.size() >= LcrcLatency) begin
      check_outputs(expected.pop_front());
    end
    entry = '0;
    entry.checked = !uncheck;
    clear = do_clear;
    rst_n = !in_reset;
    if (!do_clear && !in_reset) begin
      drive_insert(entry.ins_valid, ins_in_lane, entry.ins_lane);
      drive_check(entry.chk_valid, chk_in_lane, entry.chk_packet, entry.chk_good);
      entry.chk_lane = chk_in_lane;
    end else begin
      ins_in_lane = '0;
      chk_in_lane = '0;
    end
    ins_in_valid = entry.ins_valid;
    chk_in_valid = entry.chk_valid;
    expected.push_back(entry);
  endtask

  // Outputs that were in flight at a clear or reset are not checked, because
  // the contract leaves open whether the pipeline drains or flushes.
  task automatic uncheck_recent();
    foreach (expected[i]) expected[i].checked = 1'b0;
  endtask

  task automatic run_traffic(input int clear_every, input int reset_at);
    int since_clear;
    int total;
    since_clear = 0;
    total = 0;
    while (ins_stream.size() > 0 || chk_stream.size() >= DllLanes) begin
      if (clear_every > 0 && since_clear >= clear_every && ins_open >= 0 && chk_open >= 0) begin
        uncheck_recent();
        abandon_open();
        run_cycle(1'b1, 1'b0, 1'b1);
        since_clear = 0;
      end else if (total == reset_at) begin
        uncheck_recent();
        abandon_open();
        repeat ($urandom_range(1, 4)) run_cycle(1'b0, 1'b1, 1'b1);
        for (int i = 0; i < LcrcLatency; i++) run_cycle(1'b0, 1'b0, 1'b1);
        total++;
      end else begin
        run_cycle(1'b0, 1'b0, 1'b0);
        since_clear++;
        total++;
      end
    end
    repeat (LcrcLatency + 2) run_cycle(1'b0, 1'b0, 1'b0);
  endtask

  // TEST
  initial begin
    string path;
    int order[$];
    int count;
    int tlps;
    errors = 0;
    checks = 0;
    ins_done = 0;
    chk_done = 0;
    ends_checked = 0;
    bad_ends_checked = 0;
    ins_open = -1;
    chk_open = -1;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    clear = 1'b0;
    ins_in_valid = '0;
    ins_in_lane = '0;
    chk_in_valid = '0;
    chk_in_lane = '0;
    gaps = $test$plusargs("GAPS");
    slot_junk = $test$plusargs("SLOT_JUNK");
    if (!$value$plusargs("LCRC_VECTORS=%s", path)) path = "dv/tests/cases/dll_lcrc_vectors.txt";
    count = load_lcrc(path, vectors);
    if (count < 300) $fatal(1, "%s: %0d LCRC vectors, expected at least 300", path, count);

    for (int p = 0; p < Passes; p++) begin
      int pass_order[$];
      foreach (vectors[i]) if (vectors[i].dw.size() >= MinTlp) pass_order.push_back(i);
      pass_order.shuffle();
      order = {order, pass_order};
    end
    tlps = order.size();
    build_insert_stream(order);
    build_check_stream(order);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    run_traffic($test$plusargs("CLEARS") ? 900 : 0,
                $test$plusargs("CLEARS") ? 3000 : -1);

    $display("%0d and %0d TLPs driven, %0d ends checked (%0d with a bad LCRC), %0d cycles",
             ins_done, chk_done, ends_checked, bad_ends_checked, checks);
    if (ins_done + abandoned.num() < tlps || chk_done + abandoned.num() < tlps) begin
      $error("streams not drained: %0d and %0d of %0d TLPs", ins_done, chk_done, tlps);
      errors++;
    end
    if (ends_checked < tlps || bad_ends_checked < tlps / 5) begin
      $error("too few ends checked: %0d (%0d bad)", ends_checked, bad_ends_checked);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
