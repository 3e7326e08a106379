// Read tag state, free pool, completion timers and quarantine.
module hnt_tag_table
  import hnt_pkg::*;
#(
    parameter int unsigned TimeoutShift = 0,
    parameter int unsigned RemW         = 13,
    parameter int unsigned CountW       = 7,
    parameter int unsigned NaW          = 7
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   fn_reset_i,
    input  logic                                   ext_tag_en_i,
    input  logic         [        3:0]             timeout_range_i,
    input  logic                                   timeout_dis_i,
    // ALLOCATION
    output tag_t                                   next_tag_o,
    output logic                                   next_valid_o,
    input  logic                                   grant_i,
    input  logic                                   alloc_i,
    input  tag_t                                   alloc_tag_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Identity and order fields of the request are kept by the reader
    input  hnt_tag_req_t                           alloc_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  Lanes-1:0]             rd_sent_valid_i,
    input  tag_t         [  Lanes-1:0]             rd_sent_tag_i,
    // COMPLETION UPDATES, LANE 1 AFTER LANE 0
    input  logic         [  Lanes-1:0]             upd_valid_i,
    input  tag_t         [  Lanes-1:0]             upd_tag_i,
    input  logic         [  Lanes-1:0]             upd_commit_i,
    input  logic         [  Lanes-1:0]             upd_fail_i,
    input  logic         [  Lanes-1:0]             upd_quar_i,
    input  logic         [  Lanes-1:0][  RemW-1:0] upd_rem_i,
    input  logic         [  Lanes-1:0][   NaW-1:0] upd_na_i,
    input  logic         [  Lanes-1:0][CountW-1:0] upd_count_i,
    input  logic         [  Lanes-1:0]             upd_ro_i,
    input  logic         [PStampW-1:0]             stamp_i,
    input  logic         [PStampW-1:0]             p_done_count_i,
    // DELIVERY
    input  logic                                   free_i,
    input  tag_t                                   free_tag_i,
    // STATE
    output logic         [NumTags-1:0]             live_o,
    output logic         [NumTags-1:0]             sent_o,
    output logic         [NumTags-1:0]             done_o,
    output logic         [NumTags-1:0]             failed_o,
    output logic         [NumTags-1:0]             quar_o,
    output logic         [NumTags-1:0]             ordered_o,
    output logic         [NumTags-1:0][  RemW-1:0] rem_o,
    output logic         [NumTags-1:0][   NaW-1:0] na_o,
    output logic         [NumTags-1:0][CountW-1:0] count_o,
    output logic         [NumTags-1:0][       1:0] attr_o,
    output rid_t         [NumTags-1:0]             rid_o,
    output logic                                   timeout_o,
    output logic                                   pending_o,
    output logic                                   busy_o
);

  localparam int unsigned PrescW = 33;
  localparam int unsigned TimerW = 2;
  localparam logic [TimerW-1:0] TimerLast = TimerW'(2);
  localparam int unsigned GroupW = PickW;
  localparam int unsigned Groups = NumTags / GroupW;
  localparam int unsigned GroupIdxW = $clog2(Groups);
  localparam int unsigned InGroupW = $clog2(GroupW);
  localparam logic [PStampW-1:0] StampHalf = PStampW'(1 << (PStampW - 1));

  // PRESCALER
  // A tag times out on the third tick after it was sent, so the timeout lies
  // between two and three tick periods. Each period is picked so that this
  // window falls inside its Device Control 2 range.
  function automatic logic [PrescW-1:0] tick_period(logic dis, logic [3:0] range);
    logic [PrescW-1:0] cycles;
    logic [PrescW-1:0] shifted;
    unique case (dis ? 4'he : range)
      4'h1:    cycles = PrescW'(64'd10_625);  // 25 us
      4'h2:    cycles = PrescW'(64'd425_000);  // 1 ms
      4'h5:    cycles = PrescW'(64'd4_250_000);  // 10 ms
      4'h6:    cycles = PrescW'(64'd17_000_000);  // 40 ms
      4'h9:    cycles = PrescW'(64'd63_750_000);  // 150 ms
      4'ha:    cycles = PrescW'(64'd255_000_000);  // 600 ms
      4'hd:    cycles = PrescW'(64'd1_062_500_000);  // 2.5 s
      4'he:    cycles = PrescW'(64'd4_250_000_000);  // 10 s
      default: cycles = PrescW'(64'd425_000);  // 1 ms for the default range
    endcase
    shifted = cycles >> TimeoutShift;
    return (shifted == '0) ? PrescW'(1) : shifted;
  endfunction

  logic [PrescW-1:0] presc_q;
  logic [PrescW-1:0] period_q;  // a tick every period_q + 1 cycles
  logic              tick;

  assign tick = (presc_q == '0);

  // The period is registered, and a lowered period cuts the count at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q <= '0;
      presc_q  <= '0;
    end else begin
      period_q <= tick_period(timeout_dis_i, timeout_range_i) - 1'b1;
      if (tick || presc_q > period_q) begin
        presc_q <= period_q;
      end else begin
        presc_q <= presc_q - 1'b1;
      end
    end
  end

  // FREE POOL

  logic [ NumTags-1:0]               avail;
  logic [  Groups-1:0][InGroupW-1:0] group_first;
  logic [  Groups-1:0][InGroupW-1:0] group_second;
  logic [  Groups-1:0]               group_any;
  logic [  Groups-1:0]               group_two;
  logic [InGroupW-1:0]               first_group;
  logic [InGroupW-1:0]               second_group;
  logic                              first_any;
  logic                              second_any;
  logic [      TagW:0]               first_free;
  logic [      TagW:0]               second_free;
  tag_t                              next_tag_q;
  logic                              next_valid_q;
  logic                              next_taken;
  logic [ NumTags-1:0]               granted_q;

  // A grant is recorded in the state a cycle later, so its tag is kept out of
  // the pool for that cycle by a one-hot flag set at the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        granted_q[t] <= grant_i && (next_tag_q == tag_t'(t));
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      avail[t] = !live_o[t] && !quar_o[t] && (ext_tag_en_i || t < NumBasicTags) && !granted_q[t];
    end
  end

  // The two lowest free tags are found side by side in groups of 16, and the
  // grant of this cycle only picks between them
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      {group_any[g], group_first[g], group_two[g], group_second[g]} =
          lowest_two(avail[g*GroupW+:GroupW]);
    end
    {first_any, first_group, second_any, second_group} = lowest_two(group_any);
    first_free = {first_any, GroupIdxW'(first_group), group_first[first_group]};
    if (group_two[first_group]) begin
      second_free = {1'b1, GroupIdxW'(first_group), group_second[first_group]};
    end else begin
      second_free = {second_any, GroupIdxW'(second_group), group_first[second_group]};
    end
  end

  assign next_taken = grant_i && first_free[TagW] && (first_free[TagW-1:0] == next_tag_q);

  // Tag 0 is free and in range after every reset, so the pick starts valid
  // and a request in the first cycle after reset is granted at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag_q   <= '0;
      next_valid_q <= 1'b1;
    end else if (next_taken) begin
      next_tag_q   <= second_free[TagW-1:0];
      next_valid_q <= second_free[TagW];
    end else begin
      next_tag_q   <= first_free[TagW-1:0];
      next_valid_q <= first_free[TagW];
    end
  end

  // The pick is a cycle old, so it is checked again against the pool and
  // the tag range of this cycle.
  assign next_tag_o   = next_tag_q;
  assign next_valid_o = next_valid_q && avail[next_tag_q];

  // PER-TAG STATE
  logic [NumTags-1:0][ TimerW-1:0] timer_q;
  logic [NumTags-1:0]              ro_q;
  logic [NumTags-1:0][PStampW-1:0] stamp_q;
  logic [NumTags-1:0]              timed_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_o    <= '0;
      sent_o    <= '0;
      done_o    <= '0;
      failed_o  <= '0;
      quar_o    <= '0;
      ro_q      <= '0;
      ordered_o <= '0;
      rem_o     <= '0;
      na_o      <= '0;
      count_o   <= '0;
      attr_o    <= '0;
      stamp_q   <= '0;
      timer_q   <= '0;
      timed_out <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        logic hit_upd;
        hit_upd = 1'b0;
        for (int lane = 0; lane < Lanes; lane++) begin
          hit_upd |= upd_valid_i[lane] && (upd_tag_i[lane] == tag_t'(t));
        end
        timed_out[t] <= 1'b0;

        // Read data waits for the posted requests that arrived before its
        // last completion. The result is kept, so it holds however far the
        // posted count runs on while the tag waits for its turn.
        if (done_o[t] && (ro_q[t] || (p_done_count_i - stamp_q[t]) < StampHalf)) begin
          ordered_o[t] <= 1'b1;
        end

        // timers
        if (tick) begin
          if (live_o[t] && sent_o[t] && !done_o[t] && !failed_o[t] && !quar_o[t]) begin
            if (!timeout_dis_i && !hit_upd) begin
              if (timer_q[t] == TimerLast) begin
                failed_o[t]  <= 1'b1;
                quar_o[t]    <= 1'b1;
                timer_q[t]   <= '0;
                timed_out[t] <= 1'b1;
              end else begin
                timer_q[t] <= timer_q[t] + 1'b1;
              end
            end
          end else if (quar_o[t]) begin
            if (timer_q[t] == TimerLast) begin
              quar_o[t] <= 1'b0;
            end else begin
              timer_q[t] <= timer_q[t] + 1'b1;
            end
          end
        end

        // read sent
        // A read chosen before a function reset may leave after it. Its
        // retired tag then counts the quarantine again from the send, because
        // completions for it can come up to a timeout later.
        for (int slot = 0; slot < Lanes; slot++) begin
          if (rd_sent_valid_i[slot] && rd_sent_tag_i[slot] == tag_t'(t)) begin
            if (live_o[t] && !sent_o[t]) begin
              sent_o[t]  <= 1'b1;
              timer_q[t] <= '0;
            end else if (!live_o[t] && quar_o[t]) begin
              quar_o[t]  <= 1'b1;
              timer_q[t] <= '0;
            end
          end
        end

        // completions
        for (int lane = 0; lane < Lanes; lane++) begin
          if (upd_valid_i[lane] && upd_tag_i[lane] == tag_t'(t)) begin
            if (upd_commit_i[lane]) begin
              rem_o[t]   <= upd_rem_i[lane];
              na_o[t]    <= upd_na_i[lane];
              count_o[t] <= upd_count_i[lane];
              if (upd_rem_i[lane] == '0) begin
                done_o[t]  <= 1'b1;
                stamp_q[t] <= stamp_i;
                ro_q[t]    <= upd_ro_i[lane];
              end
            end
            if (upd_fail_i[lane]) begin
              failed_o[t] <= 1'b1;
            end
            if (upd_quar_i[lane] && !quar_o[t]) begin
              quar_o[t]  <= 1'b1;
              timer_q[t] <= '0;
            end
          end
        end

        // delivery
        if (free_i && free_tag_i == tag_t'(t)) begin
          live_o[t] <= 1'b0;
        end

        // allocation
        if (alloc_i && alloc_tag_i == tag_t'(t)) begin
          live_o[t]    <= 1'b1;
          sent_o[t]    <= 1'b0;
          done_o[t]    <= 1'b0;
          ordered_o[t] <= 1'b0;
          failed_o[t]  <= alloc_req_i.aborted;
          quar_o[t]    <= 1'b0;
          timer_q[t]   <= '0;
          rem_o[t]     <= alloc_req_i.aborted ? '0 : RemW'(alloc_req_i.len);
          na_o[t]      <= alloc_req_i.addr[NaW-1:0];
          count_o[t]   <= '0;
          attr_o[t]    <= alloc_req_i.attr[1:0];
        end

        // function reset retires every outstanding tag, the one being
        // recorded from the last grant included
        if (fn_reset_i && (live_o[t] || (alloc_i && alloc_tag_i == tag_t'(t)))) begin
          live_o[t]  <= 1'b0;
          quar_o[t]  <= 1'b1;
          timer_q[t] <= '0;
        end
      end
    end
  end

  // REQUESTER ID OF EACH READ
  // Data only, read with a live tag
  always_ff @(posedge clk) begin
    for (int t = 0; t < NumTags; t++) begin
      if (alloc_i && alloc_tag_i == tag_t'(t)) begin
        rid_o[t] <= alloc_req_i.requester_id;
      end
    end
  end

  // STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_o <= 1'b0;
      pending_o <= 1'b0;
      busy_o    <= 1'b0;
    end else begin
      timeout_o <= |timed_out;
      pending_o <= |(live_o & ~quar_o);
      busy_o    <= |(live_o | quar_o) || alloc_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  grant_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_i |-> next_valid_o && !live_o[next_tag_q] && !quar_o[next_tag_q]);
  grant_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_i |-> ext_tag_en_i || next_tag_q < tag_t'(NumBasicTags));
  grant_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) grant_i |=> alloc_i && alloc_tag_i == $past(
      next_tag_q
  ));
  alloc_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_i |-> !live_o[alloc_tag_i] && !quar_o[alloc_tag_i]);
  free_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n) free_i |-> live_o[free_tag_i]);
  no_grant_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) fn_reset_i |-> !grant_i);
  update_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_valid_i[0] && upd_commit_i[0] |-> live_o[upd_tag_i[0]]);
  sent_after_record_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_sent_valid_i[0] && !fn_reset_i |-> live_o[rd_sent_tag_i[0]] || quar_o[rd_sent_tag_i[0]]);
  sent_after_record_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_sent_valid_i[1] && !fn_reset_i |-> live_o[rd_sent_tag_i[1]] || quar_o[rd_sent_tag_i[1]]);
  sent_slots_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    &rd_sent_valid_i |-> rd_sent_tag_i[0] != rd_sent_tag_i[1]);
`endif

endmodule
