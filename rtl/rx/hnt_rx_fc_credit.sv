// Receive credit counters and the credit-update request.
module hnt_rx_fc_credit
  import hnt_pkg::*;
(
    input  logic                    clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal.
    input  logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    fn_reset_i,
    input  logic                    link_reset_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Completion credits are infinite, so their fields are never read
    input  hnt_fc_cnt_t [Lanes-1:0] lane_cr_i,        // credits of the TLP ending in each lane
    input  logic        [Lanes-1:0] lane_take_i,      // that TLP is received
    input  hnt_fc_cnt_t             release_i,        // credits of TLPs dropped this cycle
    input  hnt_fc_cnt_t             pop_i,            // credits freed by the buffer readers
    /* verilator lint_on UNUSEDSIGNAL */
    output hnt_fc_cnt_t             free_o,           // allocated minus received
    output hnt_fc_cnt_t             fc_alloc_o,
    output logic                    fc_update_req_o,
    input  logic                    fc_update_ack_i
);

  // ADVERTISED AMOUNTS
  localparam hnt_fc_cnt_t Advertised = '{
      ph: HdrCrW'(RxPostedHdrCredits),
      pd: DataCrW'(RxPostedDataCredits),
      nph: HdrCrW'(RxNonPostedHdrCredits),
      npd: DataCrW'(RxNonPostedDataCredits),
      cplh: '0,
      cpld: '0
  };

  hnt_fc_cnt_t alloc_q;  // CREDITS_ALLOCATED
  /* verilator lint_off UNUSEDSIGNAL */
  // Completion fields stay zero
  hnt_fc_cnt_t refill_q;  // CREDITS_RECEIVED plus the buffer sizes
  hnt_fc_cnt_t release_q;
  hnt_fc_cnt_t pop_q;
  /* verilator lint_on UNUSEDSIGNAL */
  hnt_fc_cnt_t free_q;
  hnt_fc_cnt_t taken_q;  // last value taken by the DLL
  hnt_fc_cnt_t alloc_d;
  hnt_fc_cnt_t refill_d;
  hnt_fc_cnt_t free_d;

  // RELEASE REGISTER
  // Returned credits come straight from the buffer read handshakes, so they
  // are counted one cycle late to keep the reads off the counter adders. A
  // function reset frees every credit at once, so a return in flight is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
      pop_q     <= '0;
    end else if (link_reset_i || fn_reset_i) begin
      release_q <= '0;
      pop_q     <= '0;
    end else begin
      release_q <= release_i;
      pop_q     <= pop_i;
    end
  end

  // NEXT COUNTS
  // The counts after every choice of received lanes are formed from the
  // early per-lane amounts, and the admission only picks one. A function
  // reset empties every buffer, so all credits are free again and allocated
  // is set to received plus the buffer sizes. This also returns the credits
  // of TLPs dropped while the reset lasts. The received count is kept with
  // the buffer sizes already added, and it takes the credits of each cycle
  // from a register one cycle later, so no adder sits between the admission
  // and a counter. The exact sum is formed from those two registers where it
  // is needed.
  localparam int unsigned Picks = 2 ** Lanes;

  /* verilator lint_off UNUSEDSIGNAL */
  // Completion fields stay zero
  function automatic hnt_fc_cnt_t add_cr(input hnt_fc_cnt_t a, input hnt_fc_cnt_t b);
    hnt_fc_cnt_t sum;
    sum     = '0;
    sum.ph  = a.ph + b.ph;
    sum.pd  = a.pd + b.pd;
    sum.nph = a.nph + b.nph;
    sum.npd = a.npd + b.npd;
    return sum;
  endfunction

  function automatic hnt_fc_cnt_t sub_cr(input hnt_fc_cnt_t a, input hnt_fc_cnt_t b);
    hnt_fc_cnt_t diff;
    diff     = '0;
    diff.ph  = a.ph - b.ph;
    diff.pd  = a.pd - b.pd;
    diff.nph = a.nph - b.nph;
    diff.npd = a.npd - b.npd;
    return diff;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  hnt_fc_cnt_t             returned;
  hnt_fc_cnt_t             free_base;
  hnt_fc_cnt_t [Picks-1:0] taken_pick;
  hnt_fc_cnt_t [Picks-1:0] free_pick;
  hnt_fc_cnt_t             take_q;  // credits received in the last cycle
  hnt_fc_cnt_t             refill_now;  // received plus the buffer sizes
  hnt_fc_cnt_t             alloc_out;
  logic                    refill_sel_q;  // function reset in the last cycle

  always_comb begin
    returned  = add_cr(release_q, pop_q);
    free_base = add_cr(free_q, returned);
    for (int unsigned pick = 0; pick < Picks; pick++) begin
      taken_pick[pick] = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (pick[lane]) begin
          taken_pick[pick] = add_cr(taken_pick[pick], lane_cr_i[lane]);
        end
      end
      free_pick[pick] = sub_cr(free_base, taken_pick[pick]);
    end
    refill_now = add_cr(refill_q, take_q);
    refill_d   = refill_now;
    if (fn_reset_i) begin
      alloc_d = refill_now;
      free_d  = Advertised;
    end else if (refill_sel_q) begin
      alloc_d = refill_now;
      free_d  = free_pick[lane_take_i];
    end else begin
      alloc_d = add_cr(alloc_q, returned);
      free_d  = free_pick[lane_take_i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q      <= Advertised;
      refill_q     <= Advertised;
      take_q       <= '0;
      refill_sel_q <= 1'b1;
      free_q       <= Advertised;
      taken_q      <= Advertised;
    end else if (link_reset_i) begin
      alloc_q      <= Advertised;
      refill_q     <= Advertised;
      take_q       <= '0;
      refill_sel_q <= 1'b1;
      free_q       <= Advertised;
      taken_q      <= Advertised;
    end else begin
      alloc_q      <= alloc_d;
      refill_q     <= refill_d;
      take_q       <= taken_pick[lane_take_i];
      refill_sel_q <= fn_reset_i;
      free_q       <= free_d;
      if (fc_update_ack_i) begin
        taken_q <= alloc_out;
      end
    end
  end

  // From the second cycle of a function reset to the first one after it, the
  // allocated count is received plus the buffer sizes, formed from the
  // registers above, and the counter itself catches up in that last cycle.
  assign alloc_out       = refill_sel_q ? refill_now : alloc_q;
  assign free_o          = free_q;
  assign fc_alloc_o      = alloc_out;
  assign fc_update_req_o = (alloc_out != taken_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  // Completion fields stay zero
  hnt_fc_cnt_t consume;
  /* verilator lint_on UNUSEDSIGNAL */

  assign consume = taken_pick[lane_take_i];

  /* verilator lint_off UNUSEDSIGNAL */
  // Completion fields stay zero
  hnt_fc_cnt_t received;
  /* verilator lint_on UNUSEDSIGNAL */

  assign received = sub_cr(refill_now, Advertised);

  free_is_difference :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_q.ph == alloc_out.ph - received.ph && free_q.pd == alloc_out.pd - received.pd
    && free_q.nph == alloc_out.nph - received.nph && free_q.npd == alloc_out.npd - received.npd);
  // Free credits above the buffer size would mean more returned than received
  returns_within_received :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_q.ph + returned.ph <= Advertised.ph
    && free_q.pd + returned.pd <= Advertised.pd
    && free_q.nph + returned.nph <= Advertised.nph
    && free_q.npd + returned.npd <= Advertised.npd);
  // A free count is negative for one cycle at most, after a lane-1 TLP used
  // the credits of a lane-0 TLP dropped in the same beat.
  hdr_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_q.ph[HdrCrW-1] || free_q.ph <= HdrCrW'(MaxHdrOutstanding))
    && (free_q.nph[HdrCrW-1] || free_q.nph <= HdrCrW'(MaxHdrOutstanding)));
  data_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_q.pd[DataCrW-1] || free_q.pd <= DataCrW'(MaxDataOutstanding))
    && (free_q.npd[DataCrW-1] || free_q.npd <= DataCrW'(MaxDataOutstanding)));
  negative_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset_i || fn_reset_i)
    free_q.ph[HdrCrW-1] || free_q.nph[HdrCrW-1] || free_q.pd[DataCrW-1] || free_q.npd[DataCrW-1]
    |=> !(free_q.ph[HdrCrW-1] || free_q.nph[HdrCrW-1] || free_q.pd[DataCrW-1]
          || free_q.npd[DataCrW-1]));
  no_consume_beyond_free :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset_i)
    consume.ph <= free_q.ph + returned.ph + release_i.ph
    && consume.pd <= free_q.pd + returned.pd + release_i.pd
    && consume.nph <= free_q.nph + returned.nph + release_i.nph
    && consume.npd <= free_q.npd + returned.npd + release_i.npd);
  completion_infinite :
  assert property (@(posedge clk) disable iff (!rst_n)
    fc_alloc_o.cplh == '0 && fc_alloc_o.cpld == '0);
  request_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n || link_reset_i)
    fc_update_req_o && !fc_update_ack_i && $stable(
      fc_alloc_o
  ) |=> fc_update_req_o);
`endif

endmodule
