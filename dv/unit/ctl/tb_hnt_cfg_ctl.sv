// Random testbench of the configuration control unit against unit models.
module tb_hnt_cfg_ctl;
  import hnt_pkg::*;

  localparam int unsigned NumUnits = 5;
  localparam int unsigned NumIdle = NumUnits + 2;
  localparam int unsigned AckWatchdog = 8192;
  localparam int OverheadLimit = 4;  // cycles the unit may add to each wait
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned MaxAdoptDelay = 40;
  localparam int unsigned MaxIdleDelay = 40;
  localparam int unsigned CfgBits = $bits(hnt_cfg_t);

  // DUT
  logic                    clk;
  logic                    rst_n;
  logic                    cfg_req;
  hnt_cfg_t                cfg;
  logic                    cfg_ack;
  logic                    fc_link_up;
  hnt_cfg_t                cfg_next;
  logic                    cfg_pend;
  logic     [NumUnits-1:0] cfg_adopted;
  logic                    drain_mark;
  logic                    drain_done;
  logic                    fn_reset;
  logic                    link_reset;
  logic     [ NumIdle-1:0] fn_idle;
  logic                    tags_pending;
  logic                    tx_pending;

  hnt_cfg_ctl #(
      .NumUnits(NumUnits)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_req_i     (cfg_req),
      .cfg_i         (cfg),
      .cfg_ack_o     (cfg_ack),
      .fc_link_up_i  (fc_link_up),
      .cfg_next_o    (cfg_next),
      .cfg_pend_o    (cfg_pend),
      .cfg_adopted_i (cfg_adopted),
      .drain_mark_o  (drain_mark),
      .drain_done_i  (drain_done),
      .fn_reset_o    (fn_reset),
      .link_reset_o  (link_reset),
      .fn_idle_i     (fn_idle),
      .tags_pending_i(tags_pending),
      .tx_pending_o  (tx_pending)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // MODEL STATE
  hnt_cfg_t                   unit_copy      [NumUnits];
  int unsigned                unit_version   [NumUnits];
  int unsigned                adopt_wait     [NumUnits];
  logic                       idle_cleared   [ NumIdle];
  int unsigned                idle_wait      [ NumIdle];
  int unsigned                queue_version  [       $];
  hnt_cfg_t                   last_next;
  int unsigned                version;
  int unsigned                enq_total;
  int unsigned                sent_total;
  int unsigned                mark_target;
  logic                       seen_down;
  logic                       link_was_down;
  logic                       flr_in_force;
  logic                       prev_req;
  logic                       prev_ack;
  logic                       prev_pend;
  int unsigned                gap;
  int unsigned                req_start;
  int unsigned                replace_at;
  int unsigned                link_hold;
  int unsigned                cycle;
  int unsigned                errors;
  int unsigned                requests_left;
  logic                       mid_reset_done;
  logic                       first_drop;
  int unsigned                tx_stall;
  logic        [NumUnits-1:0] adopted_next;
  logic        [ NumIdle-1:0] idle_next;
  logic                       done_next;

  // coverage of the sequences
  int unsigned                acks_normal;
  int unsigned                acks_flr;
  int unsigned                acks_release;
  int unsigned                acks_link_down;
  int unsigned                replacements;
  int unsigned                max_latency;
  int                         adopted_since;
  int                         load_cycle;
  int                         cleared_since;
  int                         drained_since;
  logic                       marked;

  function automatic hnt_cfg_t random_cfg(logic flr);
    logic [CfgBits-1:0] bits;
    for (int i = 0; i < CfgBits; i += 32) begin
      bits = {bits[CfgBits-1:0], 32'($urandom)};
    end
    random_cfg     = hnt_cfg_t'(bits);
    random_cfg.flr = flr;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic model_reset();
    for (int u = 0; u < NumUnits; u++) begin
      unit_copy[u]    = '0;
      unit_version[u] = 0;
      adopt_wait[u]   = pick(0, MaxAdoptDelay);
    end
    for (int i = 0; i < NumIdle; i++) begin
      idle_cleared[i] = 1'b0;
      idle_wait[i]    = pick(0, MaxIdleDelay);
    end
    queue_version.delete();
    last_next     = '0;
    version       = 0;
    enq_total     = 0;
    sent_total    = 0;
    mark_target   = 0;
    adopted_since = -1;
    load_cycle    = 0;
    cleared_since = -1;
    drained_since = -1;
    marked        = 1'b0;
    tx_stall      = 0;
    // a reset comes only with the link down, which counts as seen low
    seen_down     = 1'b1;
    link_was_down = 1'b1;
    flr_in_force  = 1'b0;
    prev_req      = 1'b0;
    prev_ack      = 1'b0;
    prev_pend     = 1'b0;
    gap           = pick(0, 20);
    cfg_req       = 1'b0;
    adopted_next  = '1;
    done_next     = 1'b1;
    idle_next     = '1;
  endtask

  // ONE CYCLE
  // Inputs are driven at the falling edge from the state of this cycle, then
  // outputs are checked and the state of the next cycle is computed.
  task automatic step();
    logic        ack;
    logic        pend;
    logic        mark;
    hnt_cfg_t    next;
    logic        link_reset_exp;
    logic        fn_reset_exp;
    logic        all_adopted;
    logic        all_cleared;
    int unsigned pick_unit;

    ack         = cfg_ack;
    pend        = cfg_pend;
    mark        = drain_mark;
    next        = cfg_next;

    // registered unit answers
    cfg_adopted = adopted_next;
    fn_idle     = idle_next;
    drain_done  = done_next;

    // request driver
    if (prev_req && prev_ack) begin
      cfg_req = 1'b0;
      gap     = pick(0, 30);
    end else if (!cfg_req) begin
      if (gap != 0) begin
        gap--;
      end else if (requests_left != 0) begin
        requests_left--;
        cfg_req    = 1'b1;
        cfg        = random_cfg($urandom_range(3) == 0);
        req_start  = cycle;
        replace_at = (!cfg.flr && $urandom_range(2) == 0) ? cycle + pick(1, 120) : 0;
      end
    end else if (!ack && cycle == replace_at) begin
      cfg = random_cfg(1'b1);
      replacements++;
    end

    // link
    if (link_hold != 0) begin
      link_hold--;
    end else if (fc_link_up) begin
      if (first_drop || $urandom_range(1499) == 0) begin
        first_drop = 1'b0;
        fc_link_up = 1'b0;
        link_hold  = pick(2, 40);
      end
    end else begin
      fc_link_up = 1'b1;
      link_hold  = pick(20, 200);
    end

    if ($urandom_range(15) == 0) begin
      tags_pending = !tags_pending;
    end

    #1;

    // CHECKS
    // both resets follow the link one cycle late
    link_reset_exp = link_was_down;
    fn_reset_exp   = link_reset_exp || (flr_in_force && !(ack && !cfg.flr));
    if (link_reset !== link_reset_exp) begin
      fail($sformatf("link_reset %b, expected %b", link_reset, link_reset_exp));
    end
    if (fn_reset !== fn_reset_exp) begin
      fail($sformatf("fn_reset %b, expected %b", fn_reset, fn_reset_exp));
    end
    if (tx_pending !== tags_pending) begin
      fail("tx_pending differs from tags_pending");
    end
    if (pend && !cfg_req) begin
      fail("pending without a request");
    end
    if (prev_req && cfg_req && !prev_ack && !(pend || ack)) begin
      fail("request neither pending nor acknowledged");
    end
    if (mark && !(pend && !next.flr)) begin
      fail("drain mark outside a normal pending change");
    end
    if (prev_pend && pend && next != last_next && !(next.flr && !last_next.flr)) begin
      fail("cfg_next changed while pending");
    end

    // when each wait ended in the models
    all_adopted = 1'b1;
    all_cleared = fn_reset;
    for (int u = 0; u < NumUnits; u++) begin
      all_adopted = all_adopted && (unit_copy[u] == next);
    end
    for (int i = 0; i < NumIdle; i++) begin
      all_cleared = all_cleared && idle_cleared[i];
    end
    adopted_since = !all_adopted ? -1 : (adopted_since < 0) ? int'(cycle) : adopted_since;
    cleared_since = !all_cleared ? -1 : (cleared_since < 0) ? int'(cycle) : cleared_since;
    // a wait counts from the cycle its struct was loaded
    if (next != last_next) begin
      load_cycle = cycle;
    end
    if (marked && sent_total >= mark_target && drained_since < 0) begin
      drained_since = cycle;
    end

    if (mark && (adopted_since < 0 || int'(cycle) - adopted_since > OverheadLimit)) begin
      fail($sformatf("drain mark %0d cycles after every unit adopted", int'(cycle) - adopted_since
           ));
    end

    if (ack) begin
      if (!cfg_req) begin
        fail("acknowledge without a request");
      end
      if (next != cfg) begin
        fail("acknowledged struct differs from the requested one");
      end
      if (cycle - req_start > max_latency) begin
        max_latency = cycle - req_start;
      end
      if (link_reset_exp) begin
        acks_link_down++;
      end
      if (cfg.flr) begin
        acks_flr++;
        if (cleared_since < 0) begin
          fail("FLR acknowledged before every unit was idle");
        end else if (int'(cycle) - ((cleared_since > load_cycle) ? cleared_since : load_cycle)
                     > OverheadLimit) begin
          fail("FLR acknowledged late after every unit was idle");
        end
        for (int i = 0; i < NumIdle; i++) begin
          if (!idle_cleared[i]) begin
            fail($sformatf("FLR acknowledged before unit %0d was cleared", i));
          end
        end
      end else begin
        if (flr_in_force) begin
          acks_release++;
        end else begin
          acks_normal++;
        end
        for (int u = 0; u < NumUnits; u++) begin
          if (unit_copy[u] != next) begin
            fail($sformatf("acknowledged before unit %0d adopted", u));
          end
        end
        if (drained_since < 0) begin
          fail("acknowledged before the drain");
        end else if (int'(cycle) - drained_since > OverheadLimit) begin
          fail("acknowledged late after the drain");
        end
        foreach (queue_version[i]) begin
          if (queue_version[i] != version) begin
            fail("acknowledged with a TLP formed under old values still queued");
            break;
          end
        end
      end
    end

    // NEXT STATE
    if (next != last_next) begin
      version++;
    end
    last_next = next;

    for (int u = 0; u < NumUnits; u++) begin
      adopted_next[u] = (unit_copy[u] == next);
      if (unit_copy[u] != next) begin
        if (adopt_wait[u] == 0) begin
          unit_copy[u]    = next;
          unit_version[u] = version;
          adopt_wait[u]   = pick(0, MaxAdoptDelay);
        end else begin
          adopt_wait[u]--;
        end
      end
    end

    for (int i = 0; i < NumIdle; i++) begin
      if (fn_reset) begin
        idle_next[i] = idle_cleared[i];
        if (!idle_cleared[i]) begin
          if (idle_wait[i] == 0) begin
            idle_cleared[i] = 1'b1;
          end else begin
            idle_wait[i]--;
          end
        end
      end else begin
        idle_next[i]    = ($urandom_range(7) != 0);
        idle_cleared[i] = 1'b0;
        idle_wait[i]    = pick(0, MaxIdleDelay);
      end
    end

    // transmit queue: stale drain_done in the cycle after a mark
    done_next = (sent_total >= mark_target);
    if (link_reset_exp) begin
      sent_total += queue_version.size();
      queue_version.delete();
    end else begin
      if ($urandom_range(2) == 0) begin
        pick_unit = pick(0, NumUnits - 1);
        queue_version.push_back(unit_version[pick_unit]);
        enq_total++;
      end
      // the link partner withholds credit in bursts
      if (tx_stall != 0) begin
        tx_stall--;
      end else if ($urandom_range(63) == 0) begin
        tx_stall = pick(1, 120);
      end else if (queue_version.size() != 0 && $urandom_range(3) != 0) begin
        void'(queue_version.pop_front());
        sent_total++;
      end
    end
    if (mark) begin
      mark_target   = enq_total;
      marked        = 1'b1;
      drained_since = -1;
    end
    if (ack) begin
      marked        = 1'b0;
      drained_since = -1;
    end

    link_was_down = !fc_link_up || !seen_down;
    seen_down = seen_down || !fc_link_up;
    if (cfg_req && cfg.flr && !ack) begin
      flr_in_force = 1'b1;
    end
    if (ack && !cfg.flr) begin
      flr_in_force = 1'b0;
    end
    prev_req  = cfg_req;
    prev_ack  = ack;
    prev_pend = pend;
    cycle++;
  endtask

  // SEQUENCE
  initial begin
    int unsigned total;
    if (!$value$plusargs("requests=%d", total)) begin
      total = 400;
    end
    requests_left  = total / 2;
    errors         = 0;
    cycle          = 0;
    acks_normal    = 0;
    acks_flr       = 0;
    acks_release   = 0;
    acks_link_down = 0;
    replacements   = 0;
    max_latency    = 0;
    mid_reset_done = 1'b0;
    tags_pending   = 1'b0;
    // The link is down through the reset and comes up as the reset ends,
    // which inside the block is a few cycles before its synchronized reset.
    fc_link_up     = 1'b0;
    link_hold      = 30;
    first_drop     = 1'b1;
    cfg            = '0;
    rst_n          = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n         = 1'b1;
    fc_link_up    = 1'b1;
    link_was_down = 1'b0;
    // until the first acknowledge the units see an all-zero configuration
    if (cfg_next != '0) begin
      fail("configuration not all zero after reset");
    end

    while (requests_left != 0 || cfg_req || gap != 0) begin
      @(negedge clk);
      step();
      if (cycle > WatchdogCycles) begin
        $fatal(1, "watchdog: %0d requests left", requests_left);
      end
      if (cfg_req && cycle - req_start > AckWatchdog) begin
        $fatal(1, "watchdog: request from cycle %0d never acknowledged", req_start);
      end
      if (requests_left == 0 && !mid_reset_done) begin
        // reset in the middle of a run, legal only with the link down
        mid_reset_done = 1'b1;
        requests_left  = total - total / 2;
        fc_link_up     = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b0;
        model_reset();
        repeat (2) @(negedge clk);
        rst_n         = 1'b1;
        fc_link_up    = 1'b1;
        link_was_down = 1'b0;
        if (cfg_next != '0) begin
          fail("configuration not all zero after a reset in mid-run");
        end
        link_hold = pick(20, 200);
      end
    end
    repeat (5) @(negedge clk);

    $display("acks: %0d normal, %0d FLR, %0d release, %0d during link down, %0d replacements",
             acks_normal, acks_flr, acks_release, acks_link_down, replacements);
    $display("longest acknowledge %0d cycles", max_latency);
    if (acks_normal == 0 || acks_flr == 0 || acks_release == 0 || acks_link_down == 0
        || replacements == 0) begin
      fail("a sequence was never exercised");
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
