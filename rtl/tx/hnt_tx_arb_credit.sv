// Link-partner credit limits, consumed counters and the send check per class head.
module hnt_tx_arb_credit
  import hnt_pkg::*;
#(
    parameter  int unsigned Heads = 4,
    localparam int unsigned HeadW = $clog2(Heads)
) (
    input  logic                                  clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads rst_n as a plain signal, which is no
    // synchronous use in logic.
    input  logic                                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                  clear_i,
    // LIMITS FROM THE DLL
    input  hnt_fc_cnt_t                           fc_limit_i,
    input  logic                                  fc_limit_valid_i,
    // CHECK PER HEAD
    input  fc_type_e     [Heads-1:0]              head_type_i,
    input  logic         [Heads-1:0][DataCrW-1:0] head_data_i,
    output logic         [Heads-1:0]              head_ok_o,
    // CHECK OF THE SECOND HEAD BEHIND THE HEAD OF ITS QUEUE
    input  logic         [Heads-1:0][DataCrW-1:0] pair_data_i,       // data of both
    output logic         [Heads-1:0]              pair_ok_o,
    // CONSUME AT CHOICE
    // Two TLPs chosen in one cycle are of one queue or of two credit types.
    input  logic                                  consume_i,
    input  logic         [HeadW-1:0]              consume_head_i,
    input  logic                                  consume_two_i,
    input  logic         [HeadW-1:0]              consume_second_i,
    // STATUS
    output hnt_err_evt_t                          err_o
);

  localparam int unsigned Types = 3;

  // CREDIT STATE
  // The counters hold what is left (limit minus consumed) so the send check is one compare.
  logic                          init_seen_q;
  logic [Types-1:0]              hdr_inf_q;
  logic [Types-1:0]              data_inf_q;
  logic [Types-1:0][ HdrCrW-1:0] hdr_limit_q;
  logic [Types-1:0][DataCrW-1:0] data_limit_q;
  logic [Types-1:0][ HdrCrW-1:0] hdr_avail_q;
  logic [Types-1:0][DataCrW-1:0] data_avail_q;
  logic [Types-1:0]              apply;

  // PER-TYPE VIEW OF THE LIMITS AT THE INPUT
  logic [Types-1:0][ HdrCrW-1:0] in_hdr;
  logic [Types-1:0][DataCrW-1:0] in_data;

  assign in_hdr[FcPosted]     = fc_limit_i.ph;
  assign in_hdr[FcNonPosted]  = fc_limit_i.nph;
  assign in_hdr[FcCpl]        = fc_limit_i.cplh;
  assign in_data[FcPosted]    = fc_limit_i.pd;
  assign in_data[FcNonPosted] = fc_limit_i.npd;
  assign in_data[FcCpl]       = fc_limit_i.cpld;

  // UPDATE CHECK, ONE CYCLE AHEAD
  // A new limit is checked in the cycle it arrives and applied in the next. The headroom it
  // leaves (new limit less consumed) is the headroom now plus the step from the present
  // limit. The check counts one cycle less of consumption than the apply, so it never
  // passes an update that breaks the outstanding maximum. The step is taken from the limit
  // as it will stand when the update applies.
  logic                          strobe_q;
  logic [Types-1:0]              hdr_zero_q;  // the new limit is zero
  logic [Types-1:0]              data_zero_q;
  logic [Types-1:0]              hdr_over_q;  // the new limit is beyond the maximum
  logic [Types-1:0]              data_over_q;
  logic [Types-1:0][ HdrCrW-1:0] hdr_new_q;
  logic [Types-1:0][DataCrW-1:0] data_new_q;
  logic [Types-1:0][ HdrCrW-1:0] hdr_step_q;
  logic [Types-1:0][DataCrW-1:0] data_step_q;
  logic [Types-1:0][ HdrCrW-1:0] hdr_limit_d;
  logic [Types-1:0][DataCrW-1:0] data_limit_d;

  always_comb begin
    for (int unsigned t = 0; t < Types; t++) begin
      hdr_limit_d[t]  = apply[t] ? hdr_new_q[t] : hdr_limit_q[t];
      data_limit_d[t] = apply[t] ? data_new_q[t] : data_limit_q[t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_q <= 1'b0;
    end else begin
      strobe_q <= fc_limit_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk) begin
    if (fc_limit_valid_i) begin
      for (int unsigned t = 0; t < Types; t++) begin
        logic [ HdrCrW-1:0] hdr_gap;
        logic [DataCrW-1:0] data_gap;
        hdr_gap  = hdr_avail_q[t] + (in_hdr[t] - hdr_limit_q[t]);
        data_gap = data_avail_q[t] + (in_data[t] - data_limit_q[t]);
        hdr_over_q[t]  <= (hdr_gap > HdrCrW'(MaxHdrOutstanding));
        data_over_q[t] <= (data_gap > DataCrW'(MaxDataOutstanding));
        hdr_zero_q[t]  <= (in_hdr[t] == '0);
        data_zero_q[t] <= (in_data[t] == '0);
        hdr_new_q[t]   <= in_hdr[t];
        data_new_q[t]  <= in_data[t];
        hdr_step_q[t]  <= in_hdr[t] - hdr_limit_d[t];
        data_step_q[t] <= in_data[t] - data_limit_d[t];
      end
    end
  end

  // UPDATE
  logic [Types-1:0]              type_bad;
  logic [Types-1:0][ HdrCrW-1:0] hdr_gap;
  logic [Types-1:0][DataCrW-1:0] data_gap;
  logic [Types-1:0][ HdrCrW-1:0] hdr_base;
  logic [Types-1:0][DataCrW-1:0] data_base;

  always_comb begin
    for (int unsigned t = 0; t < Types; t++) begin
      type_bad[t]  = (!(init_seen_q ? hdr_inf_q[t] : hdr_zero_q[t]) && hdr_over_q[t])
                     || (!(init_seen_q ? data_inf_q[t] : data_zero_q[t]) && data_over_q[t]);
      apply[t] = strobe_q && !type_bad[t];
      hdr_gap[t] = hdr_avail_q[t] + hdr_step_q[t];
      data_gap[t] = data_avail_q[t] + data_step_q[t];
      hdr_base[t] = apply[t] ? hdr_gap[t] : hdr_avail_q[t];
      data_base[t] = apply[t] ? data_gap[t] : data_avail_q[t];
    end
  end

  // SEND CHECK AND HEADROOM AFTER EACH HEAD
  // The modular rule of the flow-control chapter, one header credit per TLP. A finite
  // headroom never exceeds the outstanding maximum, and a TLP or a pair needs fewer than
  // 1,024 data credits, so the rule reduces to short compares. The headroom after a head
  // is ready before the choice, which then only selects it.
  localparam int unsigned NeedW = 10;

  function automatic logic data_fits(logic [DataCrW-1:0] avail, logic [NeedW-1:0] need);
    return (avail[DataCrW-1:NeedW] != '0) || (avail[NeedW-1:0] >= need);
  endfunction

  logic [Heads-1:0][  Types-1:0] head_is;
  logic [Heads-1:0][ HdrCrW-1:0] hdr_after;
  logic [Heads-1:0][DataCrW-1:0] data_after;
  logic [Heads-1:0][ HdrCrW-1:0] pair_hdr_after;
  logic [Heads-1:0][DataCrW-1:0] pair_data_after;

  always_comb begin
    for (int unsigned h = 0; h < Heads; h++) begin
      head_ok_o[h]       = 1'b0;
      pair_ok_o[h]       = 1'b0;
      hdr_after[h]       = '0;
      data_after[h]      = '0;
      pair_hdr_after[h]  = '0;
      pair_data_after[h] = '0;
      for (int unsigned t = 0; t < Types; t++) begin
        head_is[h][t] = (head_type_i[h] == fc_type_e'(t));
        if (head_is[h][t]) begin
          head_ok_o[h] = init_seen_q
                         && (hdr_inf_q[t] || (hdr_avail_q[t] != '0))
                         && (data_inf_q[t] || data_fits(data_avail_q[t], head_data_i[h][NeedW-1:0]))
              ;
          pair_ok_o[h] = init_seen_q
                         && (hdr_inf_q[t] || (hdr_avail_q[t] > HdrCrW'(1)))
                         && (data_inf_q[t] || data_fits(data_avail_q[t], pair_data_i[h][NeedW-1:0]))
              ;
          hdr_after[h] = apply[t] ? (hdr_gap[t] - 1'b1) : (hdr_avail_q[t] - 1'b1);
          data_after[h] = apply[t] ? (data_gap[t] - head_data_i[h])
                                   : (data_avail_q[t] - head_data_i[h]);
          pair_hdr_after[h] = apply[t] ? (hdr_gap[t] - HdrCrW'(2)) : (hdr_avail_q[t] - HdrCrW'(2));
          pair_data_after[h] = apply[t] ? (data_gap[t] - pair_data_i[h])
                                        : (data_avail_q[t] - pair_data_i[h]);
        end
      end
    end
  end

  // UPDATE
  // The headroom after the chosen heads is picked by an AND-OR of the decoded choice.
  logic [Heads-1:0]              first_hot;
  logic [Heads-1:0]              pair_hot;
  logic [Heads-1:0]              second_hot;
  logic [Types-1:0]              consume_is;
  logic [Types-1:0][ HdrCrW-1:0] hdr_chosen;
  logic [Types-1:0][DataCrW-1:0] data_chosen;

  always_comb begin
    for (int unsigned h = 0; h < Heads; h++) begin
      logic is_first;
      logic is_second;
      is_first      = consume_i && (consume_head_i == HeadW'(h));
      is_second     = consume_i && consume_two_i && (consume_second_i == HeadW'(h));
      pair_hot[h]   = is_first && is_second;
      first_hot[h]  = is_first && !is_second;
      second_hot[h] = is_second && !is_first;
    end
    for (int unsigned t = 0; t < Types; t++) begin
      consume_is[t]  = 1'b0;
      hdr_chosen[t]  = '0;
      data_chosen[t] = '0;
      for (int unsigned h = 0; h < Heads; h++) begin
        logic single;
        logic both;
        single = (first_hot[h] || second_hot[h]) && head_is[h][t];
        both = pair_hot[h] && head_is[h][t];
        consume_is[t] = consume_is[t] | single | both;
        hdr_chosen[t] = hdr_chosen[t] | ({HdrCrW{single}} & hdr_after[h])
                        | ({HdrCrW{both}} & pair_hdr_after[h]);
        data_chosen[t] = data_chosen[t] | ({DataCrW{single}} & data_after[h])
                         | ({DataCrW{both}} & pair_data_after[h]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q  <= 1'b0;
      hdr_inf_q    <= '0;
      data_inf_q   <= '0;
      hdr_limit_q  <= '0;
      data_limit_q <= '0;
      hdr_avail_q  <= '0;
      data_avail_q <= '0;
    end else if (clear_i) begin
      init_seen_q  <= 1'b0;
      hdr_inf_q    <= '0;
      data_inf_q   <= '0;
      hdr_limit_q  <= '0;
      data_limit_q <= '0;
      hdr_avail_q  <= '0;
      data_avail_q <= '0;
    end else begin
      if (strobe_q) begin
        init_seen_q <= 1'b1;
      end
      for (int unsigned t = 0; t < Types; t++) begin
        if (strobe_q && !init_seen_q) begin
          hdr_inf_q[t]  <= hdr_zero_q[t];
          data_inf_q[t] <= data_zero_q[t];
        end
        hdr_limit_q[t]  <= hdr_limit_d[t];
        data_limit_q[t] <= data_limit_d[t];
        if (consume_is[t]) begin
          hdr_avail_q[t]  <= hdr_chosen[t];
          data_avail_q[t] <= data_chosen[t];
        end else begin
          hdr_avail_q[t]  <= hdr_base[t];
          data_avail_q[t] <= data_base[t];
        end
      end
    end
  end

  // PROTOCOL ERROR EVENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_o <= '0;
    end else begin
      err_o.valid       <= strobe_q && !clear_i && (type_bad != '0);
      err_o.etype       <= ErrFcProtocol;
      err_o.advisory_ok <= 1'b0;
      err_o.has_hdr     <= 1'b0;
      err_o.hdr         <= '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Credits taken per type this cycle, counted from the inputs apart from the selects above
  logic [Types-1:0][ HdrCrW-1:0] hdr_taken;
  logic [Types-1:0][DataCrW-1:0] data_taken;

  always_comb begin
    hdr_taken  = '0;
    data_taken = '0;
    if (consume_i && consume_two_i && (consume_second_i == consume_head_i)) begin
      hdr_taken[head_type_i[consume_head_i]]  = HdrCrW'(2);
      data_taken[head_type_i[consume_head_i]] = pair_data_i[consume_head_i];
    end else begin
      if (consume_i) begin
        hdr_taken[head_type_i[consume_head_i]]  = HdrCrW'(1);
        data_taken[head_type_i[consume_head_i]] = head_data_i[consume_head_i];
      end
      if (consume_i && consume_two_i) begin
        hdr_taken[head_type_i[consume_second_i]]  = HdrCrW'(1);
        data_taken[head_type_i[consume_second_i]] = head_data_i[consume_second_i];
      end
    end
  end

  for (genvar t = 0; t < Types; t++) begin : g_check
    hdr_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      !hdr_inf_q[t] |-> hdr_avail_q[t] <= HdrCrW'(MaxHdrOutstanding));
    data_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      !data_inf_q[t] |-> data_avail_q[t] <= DataCrW'(MaxDataOutstanding));
    hdr_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      !hdr_inf_q[t] |-> hdr_avail_q[t] >= hdr_taken[t]);
    data_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      !data_inf_q[t] |-> data_avail_q[t] >= data_taken[t]);
    // verilog_format: off
    consumed_exact :
    assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      consume_is[t] && !strobe_q
      |=> (hdr_avail_q[t] == $past(hdr_avail_q[t] - hdr_taken[t]))
          && (data_avail_q[t] == $past(data_avail_q[t] - data_taken[t])));
    // verilog_format: on
  end
  need_short :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    consume_i |-> (head_data_i[consume_head_i] < DataCrW'(1 << NeedW))
                  && (!consume_two_i || (head_data_i[consume_second_i] < DataCrW'(1 << NeedW)))
                  && (!consume_two_i || (consume_second_i != consume_head_i)
                      || (pair_data_i[consume_head_i] < DataCrW'(1 << NeedW))));
  consume_initialized :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i) consume_i |-> init_seen_q);
  consume_checked :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    consume_i |-> head_ok_o[consume_head_i]);
  // verilog_format: off
  consume_two_checked :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    consume_two_i
    |-> consume_i && ((consume_second_i == consume_head_i)
                      ? pair_ok_o[consume_head_i]
                      : (head_ok_o[consume_second_i]
                         && (head_type_i[consume_second_i] != head_type_i[consume_head_i]))));
  // verilog_format: on
`endif

endmodule
