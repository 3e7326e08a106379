// Random testbench of error handling and the message queues.
module tb_hnt_msg_err;
  import hnt_pkg::*;

  localparam int unsigned NumKinds = 3;
  localparam int unsigned KindCor = 0;
  localparam int unsigned KindNonFatal = 1;
  localparam int unsigned KindFatal = 2;
  localparam int unsigned DrainCycles = 200;
  localparam int unsigned AdoptLimit = 300;
  localparam int unsigned LatencyLimit = 300;
  localparam int unsigned ArbDepth = 4;  // Msg queue of the arbiter
  // Cycles from a message taken to its release: the first cycle, then the waits that the request
  // unit's testbench sees for a message taken in the cycle after the last beat of a 16-byte write
  // (7), of a 4 KB write at MPS 256 (15) and of a 4 KB write with the posted queue stalling (up
  // to about 80)
  localparam int unsigned NumReleaseCases = 4;
  localparam int unsigned ReleaseCases[NumReleaseCases] = '{1, 7, 15, 80};

  // DUT
  logic                           clk;
  logic                           rst_n;
  hnt_cfg_t                       cfg_next;
  logic                           cfg_pend;
  logic                           cfg_adopted;
  logic                           fn_reset;
  hnt_err_evt_t [  NumErrSrc-1:0] err;
  logic         [NumErrTypes-1:0] err_event;
  logic         [NumErrTypes-1:0] err_advisory;
  logic                           hdr_log_valid;
  logic         [          127:0] hdr_log;
  err_e                           hdr_log_type;
  logic                           hdr_log_release;
  logic                           msg_tx_valid;
  logic                           msg_tx_ready;
  hnt_msg_t                       msg_tx;
  logic                           msg_rx_valid;
  logic                           msg_rx_ready;
  hnt_msg_t                       msg_rx;
  logic                           rx_msg_valid;
  logic                           rx_msg_ready;
  hnt_msg_t                       rx_msg;
  logic                           msg_valid;
  logic                           msg_ready;
  hnt_tx_beat_t                   msg_beat;
  hnt_tx_meta_t                   msg_meta;
  logic                           msg_accept;
  logic                           msg_wait;
  logic                           msg_release;
  logic                           fn_idle;

  hnt_msg_err dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_next_i       (cfg_next),
      .cfg_pend_i       (cfg_pend),
      .cfg_adopted_o    (cfg_adopted),
      .fn_reset_i       (fn_reset),
      .err_i            (err),
      .err_event_o      (err_event),
      .err_advisory_o   (err_advisory),
      .hdr_log_valid_o  (hdr_log_valid),
      .hdr_log_o        (hdr_log),
      .hdr_log_type_o   (hdr_log_type),
      .hdr_log_release_i(hdr_log_release),
      .msg_tx_valid_i   (msg_tx_valid),
      .msg_tx_ready_o   (msg_tx_ready),
      .msg_tx_i         (msg_tx),
      .msg_rx_valid_o   (msg_rx_valid),
      .msg_rx_ready_i   (msg_rx_ready),
      .msg_rx_o         (msg_rx),
      .rx_msg_valid_i   (rx_msg_valid),
      .rx_msg_ready_o   (rx_msg_ready),
      .rx_msg_i         (rx_msg),
      .msg_valid_o      (msg_valid),
      .msg_ready_i      (msg_ready),
      .msg_beat_o       (msg_beat),
      .msg_meta_o       (msg_meta),
      .msg_accept_o     (msg_accept),
      .msg_wait_o       (msg_wait),
      .msg_release_i    (msg_release),
      .fn_idle_o        (fn_idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // MODEL STATE
  hnt_cfg_t cfg_force;  // configuration in force
  rid_t old_rid;
  logic rid_settled;
  logic [NumErrTypes-1:0] exp_event;
  logic [NumErrTypes-1:0] exp_advisory;
  logic exp_log_valid;
  logic [127:0] exp_log;
  err_e exp_log_type;
  int unsigned causes[NumKinds];
  hnt_msg_t app_queue[$];
  hnt_msg_t rx_queue[$];
  logic prev_reset;
  int unsigned reset_len;
  int unsigned cycle;
  int unsigned errors;
  int unsigned change_wait;
  logic draining;
  logic tx_taken;
  int unsigned out_stall;
  logic directed;
  logic hold_ready;
  int unsigned arb_count;
  logic app_sent;
  int unsigned directed_reset;
  logic inject_pending;
  hnt_err_evt_t inject_evt;
  int unsigned cause_since[NumKinds];
  logic rx_taken;
  real err_rate;
  // The request unit releases an application message once the write TLPs ahead of it are
  // queued. The model gives the release after a random delay, or a directed one, and keeps it
  // until the message is queued.
  logic app_waiting;
  logic offer_now;  // offer a directed message in the next cycle
  logic rst_first;  // first cycle after rst_n
  int unsigned release_delay;
  int unsigned release_max;
  int directed_delay;  // -1 when not directed
  int unsigned app_taken_cycle;
  int unsigned held_cycles;  // cycles the last message waited for release

  // coverage
  int unsigned sent_kind[NumKinds];
  int unsigned merged;
  int unsigned sent_app_data;
  int unsigned sent_app_plain;
  int unsigned advisories;
  int unsigned log_captures;
  int unsigned advisory_logs;
  int unsigned resets;
  int unsigned cfg_changes;
  int unsigned rx_passed;
  int unsigned masked_events;
  int unsigned ur_cor_blocked;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic hnt_cfg_t random_cfg();
    hnt_cfg_t c;
    c                 = '0;
    c.requester_id    = 16'($urandom);
    c.cor_err_en      = 1'($urandom);
    c.nonfatal_err_en = 1'($urandom);
    c.fatal_err_en    = 1'($urandom);
    c.ur_report_en    = 1'($urandom);
    c.serr_en         = ($urandom_range(3) == 0);
    c.err_mask        = 8'($urandom) & 8'($urandom);
    c.err_fatal       = 8'($urandom);
    c.mps             = size_e'($urandom_range(5));
    c.bme             = 1'($urandom);
    return c;
  endfunction

  function automatic hnt_msg_t random_msg();
    hnt_msg_t m;
    logic [2:0] routes[4] = '{3'b000, 3'b010, 3'b011, 3'b100};
    m.code         = 8'($urandom);
    m.routing      = routes[$urandom_range(3)];
    m.requester_id = 16'($urandom);
    m.hdr_dw23     = {32'($urandom), 32'($urandom)};
    m.has_data     = 1'($urandom);
    m.data         = 32'($urandom);
    return m;
  endfunction

  function automatic hnt_err_evt_t random_evt();
    hnt_err_evt_t e;
    e.valid       = 1'b1;
    e.etype       = err_e'($urandom_range(7));
    e.advisory_ok = 1'($urandom);
    e.has_hdr     = ($urandom_range(3) != 0);
    e.hdr         = {32'($urandom), 32'($urandom), 32'($urandom), 32'($urandom)};
    return e;
  endfunction

  // Builds the transmitted TLP byte by byte as the PCIe specification lays
  // out a 4-DW message header.
  task automatic check_tlp(string what, logic has_data, logic [2:0] routing, rid_t rid,
                           logic [7:0] code, logic [63:0] bytes_8_15, dw_t data);
    logic [  7:0] tlp_byte    [20];
    logic [511:0] expect_data;
    logic [511:0] tlp_mask;
    int           last_byte;
    tlp_byte[0] = {has_data ? 3'b011 : 3'b001, 2'b10, routing};
    tlp_byte[1] = 8'h00;  // TC 0
    tlp_byte[2] = 8'h00;  // TD, EP, attributes, Length[9:8]
    tlp_byte[3] = has_data ? 8'd1 : 8'd0;
    tlp_byte[4] = rid[15:8];
    tlp_byte[5] = rid[7:0];
    tlp_byte[6] = 8'h00;  // tag
    tlp_byte[7] = code;
    for (int b = 0; b < 8; b++) begin
      tlp_byte[8+b] = bytes_8_15[8*b+:8];
    end
    for (int b = 0; b < 4; b++) begin
      tlp_byte[16+b] = data[8*b+:8];
    end
    last_byte   = has_data ? 20 : 16;
    expect_data = '0;
    tlp_mask    = '0;
    for (int b = 0; b < last_byte; b++) begin
      expect_data[8*b+:8] = tlp_byte[b];
      tlp_mask[8*b+:8]    = 8'hff;
    end
    // bytes past the end of the TLP are not compared
    if ((msg_beat.data & tlp_mask) !== expect_data) begin
      fail($sformatf("%s: beat data %h, expected %h", what, msg_beat.data[159:0], expect_data[159:0]
           ));
    end
    if (!msg_beat.sop || !msg_beat.eop || msg_beat.eop_dw != (has_data ? 4 : 3)) begin
      fail($sformatf(
           "%s: framing sop %b eop %b eop_dw %0d", what, msg_beat.sop, msg_beat.eop, msg_beat.eop_dw
           ));
    end
    if (msg_meta.fc_type != FcPosted || msg_meta.data_credits != (has_data ? 1 : 0)
        || msg_meta.ro || msg_meta.is_read || msg_meta.tlp_dw != (has_data ? 5 : 4)) begin
      fail($sformatf("%s: meta %p", what, msg_meta));
    end
  endtask

  task automatic model_reset();
    cfg_force     = '0;
    cfg_next      = '0;
    cfg_pend      = 1'b0;
    rid_settled   = 1'b1;
    old_rid       = '0;
    exp_event     = '0;
    exp_advisory  = '0;
    exp_log_valid = 1'b0;
    for (int k = 0; k < NumKinds; k++) begin
      causes[k] = 0;
    end
    app_queue.delete();
    rx_queue.delete();
    prev_reset      = 1'b0;
    reset_len       = 0;
    fn_reset        = 1'b0;
    err             = '0;
    hdr_log_release = 1'b0;
    msg_tx_valid    = 1'b0;
    rx_msg_valid    = 1'b0;
    msg_ready       = 1'b0;
    msg_rx_ready    = 1'b0;
    change_wait     = 0;
    tx_taken        = 1'b0;
    out_stall       = 0;
    directed_reset  = 0;
    inject_pending  = 1'b0;
    hold_ready      = 1'b0;
    arb_count       = 0;
    rx_taken        = 1'b0;
    app_waiting     = 1'b0;
    release_delay   = 0;
    msg_release     = 1'b0;
  endtask

  // ONE CYCLE
  task automatic step();
    logic        [NumErrTypes-1:0] next_event;
    logic        [NumErrTypes-1:0] next_advisory;
    logic        [   NumKinds-1:0] cause_now;
    logic                          cand_found;
    logic                          cand_advisory;
    logic        [          127:0] cand_hdr;
    err_e                          cand_type;
    hnt_msg_t                      head;
    logic                          is_error;
    int unsigned                   kind;
    rid_t                          rid;

    // compare registered outputs with the model of the last cycle
    if (err_event !== exp_event) begin
      fail($sformatf("err_event %b, expected %b", err_event, exp_event));
    end
    if (err_advisory !== exp_advisory) begin
      fail($sformatf("err_advisory %b, expected %b", err_advisory, exp_advisory));
    end
    if (hdr_log_valid !== exp_log_valid) begin
      fail($sformatf("hdr_log_valid %b, expected %b", hdr_log_valid, exp_log_valid));
    end else if (exp_log_valid && (hdr_log !== exp_log || hdr_log_type !== exp_log_type)) begin
      fail("header log content differs");
    end

    // DRIVE
    // function reset
    if (fn_reset) begin
      if (reset_len != 0) begin
        reset_len--;
      end else begin
        fn_reset = 1'b0;
      end
    end else if (directed) begin
      fn_reset = (directed_reset != 0);
      if (directed_reset != 0) begin
        reset_len = directed_reset - 1;
        directed_reset = 0;
        resets++;
      end
    end else if (!draining && $urandom_range(249) == 0) begin
      fn_reset  = 1'b1;
      reset_len = $urandom_range(10);
      resets++;
    end

    // configuration change, with no error events until it is adopted
    if (cfg_pend) begin
      if (cfg_adopted) begin
        cfg_pend    = 1'b0;
        cfg_force   = cfg_next;
        rid_settled = 1'b1;
      end else if (change_wait++ > AdoptLimit) begin
        fail("configuration not adopted");
        change_wait = 0;
      end
    end else if (!draining && !directed && $urandom_range(299) == 0) begin
      old_rid     = cfg_force.requester_id;
      cfg_next    = random_cfg();
      cfg_pend    = 1'b1;
      rid_settled = 1'b0;
      change_wait = 0;
      cfg_changes++;
    end

    // error events, in bursts
    if ($urandom_range(199) == 0) begin
      err_rate = ($urandom_range(1) == 0) ? $urandom_range(40) / 100.0 : 0.001;
    end
    for (int src = 0; src < NumErrSrc; src++) begin
      err[src] = '0;
      if (!draining && !directed && !cfg_pend && $urandom_range(999) < 1000 * err_rate) begin
        err[src] = random_evt();
      end
    end
    if (inject_pending) begin
      err[0]         = inject_evt;
      inject_pending = 1'b0;
    end
    hdr_log_release = hdr_log_valid && ($urandom_range(15) == 0);

    // application sources and sinks
    if (tx_taken) begin
      msg_tx_valid = 1'b0;
    end
    if (rx_taken) begin
      rx_msg_valid = 1'b0;
    end
    if (!msg_tx_valid && ((!draining && !directed && $urandom_range(3) == 0) || offer_now)) begin
      msg_tx_valid = 1'b1;
      msg_tx       = random_msg();
      offer_now    = 1'b0;
    end
    if (!rx_msg_valid && !draining && $urandom_range(3) == 0) begin
      rx_msg_valid = 1'b1;
      rx_msg       = random_msg();
    end
    // The arbiter's Msg queue sends now and then, stalls for a while and
    // drops everything on a function reset. Its room therefore shrinks only
    // by a message handed over.
    if (out_stall != 0) begin
      out_stall--;
    end else if ($urandom_range(99) == 0) begin
      out_stall = $urandom_range(60);
    end
    if (fn_reset) begin
      arb_count  = 0;
      hold_ready = 1'b0;
    end else if (arb_count != 0) begin
      if (draining || directed || (out_stall == 0 && $urandom_range(2) != 0)) begin
        arb_count--;
      end
    end
    msg_ready    = !fn_reset && !(directed && hold_ready) && (arb_count < ArbDepth);
    msg_rx_ready = draining || ($urandom_range(3) != 0);
    if (release_delay != 0) begin
      release_delay--;
    end
    msg_release = app_waiting && (release_delay == 0) && !fn_reset;

    #1;

    // CHECKS IN THIS CYCLE
    if (fn_reset && (msg_tx_ready || msg_rx_valid)) begin
      fail("message port active during function reset");
    end
    if (prev_reset && !fn_reset && !msg_tx_ready) begin
      fail("message port not ready in the first cycle after reset");
    end
    if (rst_first && !(msg_tx_valid && msg_tx_ready)) begin
      fail("message not taken in the first cycle after rst_n");
    end
    if (fn_reset && prev_reset && !fn_idle) begin
      fail("not idle in the second cycle of a function reset");
    end

    // transmitted messages
    app_sent = 1'b0;
    if (msg_valid && msg_ready) begin
      arb_count++;
      rid      = msg_beat.data[39:32] << 8 | msg_beat.data[47:40];
      // an application message matches the head of its queue
      is_error = 1'b1;
      if (app_queue.size() != 0) begin
        head = app_queue[0];
        is_error = !(msg_beat.data[63:56] == head.code
                     && msg_beat.data[7:0] == {(head.has_data ? 3'b011 : 3'b001), 2'b10, head.routing}
                     && msg_beat.data[127:64] == head.hdr_dw23);
      end
      if (rid_settled && rid != cfg_force.requester_id) begin
        fail($sformatf("requester ID %h, expected %h", rid, cfg_force.requester_id));
      end
      if (!rid_settled && rid != old_rid && rid != cfg_next.requester_id) begin
        fail($sformatf("requester ID %h during a change", rid));
      end

      if (is_error) begin
        kind = (msg_beat.data[63:56] == MsgErrCor) ? KindCor :
            (msg_beat.data[63:56] == MsgErrNonFatal) ? KindNonFatal :
            (msg_beat.data[63:56] == MsgErrFatal) ? KindFatal : NumKinds;
        if (kind == NumKinds) begin
          fail($sformatf("unexpected message code %h", msg_beat.data[63:56]));
        end else begin
          check_tlp("error message", 1'b0, 3'b000, rid, msg_beat.data[63:56], 64'd0, 32'd0);
          if (causes[kind] == 0) begin
            fail($sformatf("error message %0d without a cause", kind));
          end
          if (causes[kind] > 1) begin
            merged++;
          end
          causes[kind] = 0;
          sent_kind[kind]++;
        end
      end else begin
        app_sent = 1'b1;
        head     = app_queue.pop_front();
        check_tlp("application message", head.has_data, head.routing, rid, head.code, head.hdr_dw23,
                  head.has_data ? head.data : 32'd0);
        if (head.has_data) begin
          sent_app_data++;
        end else begin
          sent_app_plain++;
        end
      end
    end

    // A taken message waits for its release and is handed to the arbiter in the first cycle
    // of it. The arbiter's Msg queue keeps its room meanwhile.
    if (msg_accept !== (msg_tx_valid && msg_tx_ready)) begin
      fail("accept flag differs from the msg_tx handshake");
    end
    if (!fn_reset && !prev_reset && msg_wait !== app_waiting) begin
      fail($sformatf("wait flag %b, expected %b", msg_wait, app_waiting));
    end
    if (app_sent && !msg_release) begin
      fail("application message handed to the arbiter before its release");
    end
    if (app_waiting && msg_release && !fn_reset && !app_sent) begin
      fail("application message not handed to the arbiter in the cycle of its release");
    end
    if (app_sent) begin
      app_waiting = 1'b0;
      held_cycles = cycle - app_taken_cycle;
    end

    tx_taken = msg_tx_valid && msg_tx_ready;
    if (tx_taken) begin
      app_queue.push_back(msg_tx);
      app_waiting     = 1'b1;
      app_taken_cycle = cycle;
      release_delay   = (directed_delay >= 0) ? directed_delay : $urandom_range(release_max);
    end

    // received messages
    rx_taken = rx_msg_valid && rx_msg_ready;
    if (rx_taken && !fn_reset) begin
      rx_queue.push_back(rx_msg);
    end
    if (msg_rx_valid && msg_rx_ready) begin
      if (rx_queue.size() == 0) begin
        fail("received message out of nothing");
      end else begin
        head = rx_queue.pop_front();
        if (msg_rx !== head) begin
          fail("received message differs");
        end
        rx_passed++;
      end
    end
    // The completer counts a message as done when it is taken, so none may
    // wait inside the unit.
    if (rx_queue.size() != 0) begin
      fail("received message held after it was taken");
      rx_queue.delete();
    end

    if (fn_reset) begin
      app_queue.delete();
      rx_queue.delete();
      app_waiting = 1'b0;
    end

    // ERROR MODEL
    next_event    = '0;
    next_advisory = '0;
    cause_now     = '0;
    cand_found    = 1'b0;
    cand_advisory = 1'b0;
    cand_hdr      = '0;
    cand_type     = ErrMalformed;
    for (int src = 0; src < NumErrSrc; src++) begin
      logic fatal;
      logic unsupported;
      if (!err[src].valid) begin
        continue;
      end
      // a masked error still sets its status, and nothing else
      next_event[err[src].etype] = 1'b1;
      if (cfg_force.err_mask[err[src].etype]) begin
        masked_events++;
        continue;
      end
      fatal       = cfg_force.err_fatal[err[src].etype];
      unsupported = (err[src].etype == ErrUnsupReq);
      if (err[src].advisory_ok && !fatal) begin
        // Advisory Non-Fatal: signalled as correctable, for a UR only with
        // its reporting enable
        next_advisory[err[src].etype] = 1'b1;
        advisories++;
        if (cfg_force.cor_err_en && (!unsupported || cfg_force.ur_report_en)) begin
          cause_now[KindCor] = 1'b1;
        end else if (cfg_force.cor_err_en) begin
          ur_cor_blocked++;
        end
      end else if (!unsupported || cfg_force.ur_report_en) begin
        if (fatal && (cfg_force.fatal_err_en || cfg_force.serr_en)) begin
          cause_now[KindFatal] = 1'b1;
        end
        if (!fatal && (cfg_force.nonfatal_err_en || cfg_force.serr_en)) begin
          cause_now[KindNonFatal] = 1'b1;
        end
      end
      // every uncorrectable error with a header, advisory or not
      if (err[src].has_hdr && !cand_found) begin
        cand_found    = 1'b1;
        cand_advisory = err[src].advisory_ok && !fatal;
        cand_hdr      = err[src].hdr;
        cand_type     = err[src].etype;
      end
    end
    exp_event    = next_event;
    exp_advisory = next_advisory;
    for (int k = 0; k < NumKinds; k++) begin
      if (cause_now[k] && causes[k] == 0) begin
        cause_since[k] = cycle;
      end
      causes[k] += cause_now[k];
      if (causes[k] != 0 && cycle - cause_since[k] > LatencyLimit) begin
        fail($sformatf("error message %0d not sent %0d cycles after its cause", k, LatencyLimit));
        causes[k] = 0;
      end
    end

    if (fn_reset) begin
      exp_log_valid = 1'b0;
    end else if (cand_found && (!exp_log_valid || hdr_log_release)) begin
      exp_log_valid = 1'b1;
      exp_log       = cand_hdr;
      exp_log_type  = cand_type;
      log_captures++;
      advisory_logs += cand_advisory;
    end else if (hdr_log_release) begin
      exp_log_valid = 1'b0;
    end

    prev_reset = fn_reset;
    cycle++;
  endtask

  // CYCLE HELPERS
  task automatic run_cycles(int unsigned count);
    repeat (count) begin
      @(negedge clk);
      step();
    end
  endtask

  // The count goes on from the caller's, which a later wait may share.
  task automatic wait_taken(string what, inout int unsigned count);
    while (!tx_taken) begin
      @(negedge clk);
      step();
      if (++count > 50) begin
        $fatal(1, "%s", what);
      end
    end
  endtask

  // SEQUENCE
  initial begin
    int unsigned total;
    if (!$value$plusargs("cycles=%d", total)) begin
      total = 40000;
    end
    errors         = 0;
    cycle          = 0;
    directed_delay = -1;
    offer_now      = 1'b0;
    rst_first      = 1'b0;
    release_max    = 12;
    held_cycles    = 0;
    draining       = 1'b0;
    directed       = 1'b0;
    err_rate       = 0.05;
    merged         = 0;
    sent_app_data  = 0;
    sent_app_plain = 0;
    advisories     = 0;
    log_captures   = 0;
    advisory_logs  = 0;
    resets         = 0;
    cfg_changes    = 0;
    rx_passed      = 0;
    masked_events  = 0;
    ur_cor_blocked = 0;
    for (int k = 0; k < NumKinds; k++) begin
      sent_kind[k] = 0;
    end
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n                    = 1'b1;

    // directed: an error message waiting in the queue when a function reset
    // starts must still be sent after it
    directed                 = 1'b1;
    cfg_next                 = '0;
    cfg_next.requester_id    = 16'($urandom);
    cfg_next.cor_err_en      = 1'b1;
    cfg_next.nonfatal_err_en = 1'b1;
    cfg_next.fatal_err_en    = 1'b1;
    cfg_next.ur_report_en    = 1'b1;
    cfg_next.err_fatal       = 8'($urandom);
    cfg_pend                 = 1'b1;
    rid_settled              = 1'b0;
    while (cfg_pend) begin
      @(negedge clk);
      step();
    end
    for (int n = 0; n < 24; n++) begin
      hold_ready       = 1'b1;
      inject_evt       = random_evt();
      inject_evt.etype = err_e'(n % NumErrTypes);
      inject_pending   = 1'b1;
      run_cycles(6);
      if (!msg_valid) begin
        fail("no error message formed");
      end
      directed_reset = 1 + n % 3;
      run_cycles(5);
      hold_ready = 1'b0;
      run_cycles(20);
      for (int k = 0; k < NumKinds; k++) begin
        if (causes[k] != 0) begin
          fail($sformatf("error message %0d lost across a function reset", k));
          causes[k] = 0;
        end
      end
    end
    // directed: a message taken in the cycle after the last beat of a 16-byte write and of a
    // 4 KB write waits while that write's TLPs are still in the realigner or the intake, and
    // leaves in the first cycle of its release
    foreach (ReleaseCases[i]) begin
      int unsigned n;
      directed_delay = ReleaseCases[i];
      offer_now      = 1'b1;
      n              = 0;
      wait_taken("directed message not taken", n);
      // an error while the message waits must not overtake it
      inject_evt             = random_evt();
      inject_evt.etype       = ErrPoisoned;
      inject_evt.advisory_ok = 1'b0;
      inject_pending         = 1'b1;
      while (app_waiting) begin
        @(negedge clk);
        step();
        if (!app_waiting && msg_valid && msg_ready && app_queue.size() != 0) begin
          fail("a second message left with the directed one");
        end
        if (++n > ReleaseCases[i] + 50) begin
          $fatal(1, "directed message not queued");
        end
      end
      if (held_cycles != ReleaseCases[i]) begin
        fail($sformatf(
             "directed message queued %0d cycles after it was taken, release after %0d",
             held_cycles,
             ReleaseCases[i]
             ));
      end
      run_cycles(20);
    end
    // directed: an application message still waiting for its release when a function reset
    // starts is dropped with the write TLPs it waits for, and the next one is sent as usual
    for (int n = 0; n < 6; n++) begin
      int unsigned k;
      int unsigned sent;
      directed_delay = 1000;
      offer_now      = 1'b1;
      k              = 0;
      wait_taken("directed message not taken", k);
      run_cycles(1 + n * 3);
      if (!msg_wait || msg_valid) begin
        fail("directed message not waiting for its release");
      end
      sent           = sent_app_data + sent_app_plain;
      directed_reset = 1 + n % 3;
      repeat (40) begin
        @(negedge clk);
        step();
        if (msg_valid) begin
          fail("message dropped by a function reset still presented");
        end
      end
      if (msg_wait) begin
        fail("message dropped by a function reset still waiting");
      end
      directed_delay = n;
      offer_now      = 1'b1;
      k              = 0;
      wait_taken("message after a function reset not taken", k);
      while (app_waiting) begin
        @(negedge clk);
        step();
        if (++k > 100) begin
          $fatal(1, "message after a function reset not queued");
        end
      end
      if (sent_app_data + sent_app_plain != sent + 1) begin
        fail($sformatf(
             "%0d messages sent across a function reset, want the later one only",
             sent_app_data + sent_app_plain - sent
             ));
      end
    end
    directed_delay = -1;
    directed       = 1'b0;

    while (cycle < total) begin
      @(negedge clk);
      step();
      if (cycle == total / 2) begin
        // reset in mid-traffic
        rst_n = 1'b0;
        model_reset();
        @(negedge clk);
        rst_n = 1'b1;
        // a message offered in the first cycle after rst_n must be taken
        offer_now = 1'b1;
        rst_first = 1'b1;
        step();
        rst_first = 1'b0;
      end
    end

    // drain: every cause must have been answered
    draining = 1'b1;
    run_cycles(DrainCycles);
    for (int k = 0; k < NumKinds; k++) begin
      if (causes[k] != 0) begin
        fail($sformatf("error message %0d never sent", k));
      end
    end
    if (app_queue.size() != 0 || rx_queue.size() != 0) begin
      fail("messages left undelivered");
    end

    $display("error messages: %0d COR, %0d NONFATAL, %0d FATAL, %0d merged", sent_kind[KindCor],
             sent_kind[KindNonFatal], sent_kind[KindFatal], merged);
    $display("application messages: %0d with data, %0d without, %0d received passed",
             sent_app_data, sent_app_plain, rx_passed);
    $display(
        "%0d advisory, %0d logged (%0d advisory), %0d function resets, %0d configuration changes",
        advisories, log_captures, advisory_logs, resets, cfg_changes);
    $display("%0d masked events, %0d advisory URs kept from ERR_COR", masked_events,
             ur_cor_blocked);
    if (sent_kind[KindCor] == 0 || sent_kind[KindNonFatal] == 0 || sent_kind[KindFatal] == 0
        || merged == 0 || sent_app_data == 0 || sent_app_plain == 0 || log_captures == 0
        || advisory_logs == 0 || resets == 0 || cfg_changes == 0 || rx_passed == 0
        || masked_events == 0 || ur_cor_blocked == 0) begin
      fail("a case was never exercised");
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // cycle watchdog
  initial begin
    int unsigned limit;
    if (!$value$plusargs("cycles=%d", limit)) begin
      limit = 40000;
    end
    forever begin
      @(negedge clk);
      if (cycle > limit + 2 * DrainCycles) begin
        $fatal(1, "watchdog at cycle %0d", cycle);
      end
    end
  end

endmodule
