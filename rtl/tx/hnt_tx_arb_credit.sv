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
    // CHECK OF A SECOND TLP BEHIND EACH HEAD
    // Entry [f][s] is the head of queue s, or the second head of queue f when s is f.
    input  fc_type_e     [Heads-1:0]              second_type_i,
    input  logic         [Heads-1:0][DataCrW-1:0] second_data_i,
    output logic         [Heads-1:0][  Heads-1:0] pair_ok_o,
    // CONSUME AT CHOICE
    input  logic                                  consume_i,
    input  logic         [HeadW-1:0]              consume_head_i,
    input  logic                                  consume_two_i,
    input  logic         [HeadW-1:0]              consume_second_i,
    // STATUS
    output hnt_err_evt_t                          err_o
);

  localparam int unsigned Types = 3;
  localparam logic [HdrCrW-1:0] HdrHalf = HdrCrW'(1) << (HdrCrW - 1);
  localparam logic [DataCrW-1:0] DataHalf = DataCrW'(1) << (DataCrW - 1);

  // LIMIT INPUT REGISTER
  logic        strobe_q;
  hnt_fc_cnt_t limit_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_q <= 1'b0;
    end else begin
      strobe_q <= fc_limit_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk) begin
    if (fc_limit_valid_i) begin
      limit_in_q <= fc_limit_i;
    end
  end

  // PER-TYPE VIEW OF THE NEW LIMITS
  logic [Types-1:0][ HdrCrW-1:0] new_hdr;
  logic [Types-1:0][DataCrW-1:0] new_data;

  assign new_hdr[FcPosted]     = limit_in_q.ph;
  assign new_hdr[FcNonPosted]  = limit_in_q.nph;
  assign new_hdr[FcCpl]        = limit_in_q.cplh;
  assign new_data[FcPosted]    = limit_in_q.pd;
  assign new_data[FcNonPosted] = limit_in_q.npd;
  assign new_data[FcCpl]       = limit_in_q.cpld;

  // CREDIT STATE
  // The counters hold what is left (limit minus consumed) so the send check is one subtract.
  logic                          init_seen_q;
  logic [Types-1:0]              hdr_inf_q;
  logic [Types-1:0]              data_inf_q;
  logic [Types-1:0][ HdrCrW-1:0] hdr_limit_q;
  logic [Types-1:0][DataCrW-1:0] data_limit_q;
  logic [Types-1:0][ HdrCrW-1:0] hdr_avail_q;
  logic [Types-1:0][DataCrW-1:0] data_avail_q;

  // UPDATE CHECK
  // The new limit less the consumed count is the current headroom plus the limit step.
  logic [Types-1:0][ HdrCrW-1:0] hdr_gap;
  logic [Types-1:0][DataCrW-1:0] data_gap;
  logic [Types-1:0]              type_bad;
  logic [Types-1:0]              apply;
  logic [Types-1:0][ HdrCrW-1:0] hdr_base;
  logic [Types-1:0][DataCrW-1:0] data_base;

  always_comb begin
    for (int unsigned t = 0; t < Types; t++) begin
      hdr_gap[t] = hdr_avail_q[t] + (new_hdr[t] - hdr_limit_q[t]);
      data_gap[t] = data_avail_q[t] + (new_data[t] - data_limit_q[t]);
      type_bad[t] = (!(init_seen_q ? hdr_inf_q[t] : (new_hdr[t] == '0))
                     && (hdr_gap[t] > HdrCrW'(MaxHdrOutstanding)))
                    || (!(init_seen_q ? data_inf_q[t] : (new_data[t] == '0))
                     && (data_gap[t] > DataCrW'(MaxDataOutstanding)));
      apply[t] = strobe_q && !type_bad[t];
      hdr_base[t] = apply[t] ? hdr_gap[t] : hdr_avail_q[t];
      data_base[t] = apply[t] ? data_gap[t] : data_avail_q[t];
    end
  end

  // SEND CHECK AND HEADROOM AFTER EACH HEAD
  // The modular rule of the flow-control chapter, one header credit per TLP. The headroom
  // after a head is ready before the choice, which then only selects it.
  logic [Heads-1:0][  Types-1:0] head_is;
  logic [Heads-1:0][ HdrCrW-1:0] hdr_after;
  logic [Heads-1:0][DataCrW-1:0] data_after;

  always_comb begin
    for (int unsigned h = 0; h < Heads; h++) begin
      logic [ HdrCrW-1:0] hdr_left;
      logic [DataCrW-1:0] data_left;
      logic               hdr_ok;
      logic               data_ok;
      hdr_left      = '0;
      data_left     = '0;
      hdr_ok        = 1'b0;
      data_ok       = 1'b0;
      hdr_after[h]  = '0;
      data_after[h] = '0;
      for (int unsigned t = 0; t < Types; t++) begin
        head_is[h][t] = (head_type_i[h] == fc_type_e'(t));
        if (head_is[h][t]) begin
          hdr_left      = hdr_avail_q[t] - 1'b1;
          data_left     = data_avail_q[t] - head_data_i[h];
          hdr_ok        = hdr_inf_q[t] || (hdr_left <= HdrHalf);
          data_ok       = data_inf_q[t] || (data_left <= DataHalf);
          hdr_after[h]  = apply[t] ? (hdr_gap[t] - 1'b1) : hdr_left;
          data_after[h] = apply[t] ? (data_gap[t] - head_data_i[h]) : data_left;
        end
      end
      head_ok_o[h] = init_seen_q && (head_is[h] != '0) && hdr_ok && data_ok;
    end
  end

  // SEND CHECK AND HEADROOM AFTER EACH PAIR
  // A second TLP of the same type as the first is checked against the headroom left by
  // both. One of another type is checked alone.
  logic [Heads-1:0][Heads-1:0][  Types-1:0] pair_is;
  logic [Heads-1:0][Heads-1:0]              pair_same;
  logic [Heads-1:0][Heads-1:0][ HdrCrW-1:0] pair_hdr_after;
  logic [Heads-1:0][Heads-1:0][DataCrW-1:0] pair_data_after;

  always_comb begin
    for (int unsigned f = 0; f < Heads; f++) begin
      for (int unsigned h = 0; h < Heads; h++) begin
        fc_type_e               second_type;
        logic     [DataCrW-1:0] second_data;
        logic     [DataCrW-1:0] both_data;
        logic     [ HdrCrW-1:0] hdr_left;
        logic     [DataCrW-1:0] data_left;
        logic                   hdr_ok;
        logic                   data_ok;
        second_type = (h == f) ? second_type_i[f] : head_type_i[h];
        second_data = (h == f) ? second_data_i[f] : head_data_i[h];
        pair_same[f][h] = (second_type == head_type_i[f]);
        both_data = second_data + (pair_same[f][h] ? head_data_i[f] : '0);
        hdr_left = '0;
        data_left = '0;
        hdr_ok = 1'b0;
        data_ok = 1'b0;
        pair_hdr_after[f][h] = '0;
        pair_data_after[f][h] = '0;
        for (int unsigned t = 0; t < Types; t++) begin
          pair_is[f][h][t] = (second_type == fc_type_e'(t));
          if (pair_is[f][h][t]) begin
            hdr_left = hdr_avail_q[t] - (pair_same[f][h] ? HdrCrW'(2) : HdrCrW'(1));
            data_left = data_avail_q[t] - both_data;
            hdr_ok = hdr_inf_q[t] || (hdr_left <= HdrHalf);
            data_ok = data_inf_q[t] || (data_left <= DataHalf);
            pair_hdr_after[f][h]  = apply[t] ? (hdr_gap[t] - (pair_same[f][h] ? HdrCrW'(2)
                                                                               : HdrCrW'(1)))
                                             : hdr_left;
            pair_data_after[f][h] = apply[t] ? (data_gap[t] - both_data) : data_left;
          end
        end
        pair_ok_o[f][h] = init_seen_q && (pair_is[f][h] != '0) && hdr_ok && data_ok;
      end
    end
  end

  // UPDATE
  // The headroom after the chosen heads is picked by an AND-OR of the decoded choice.
  // Written as an indexed select, synthesis shares one subtractor behind the late choice.
  logic [Heads-1:0]              consume_hot;
  logic [Heads-1:0][  Heads-1:0] consume_pair;
  logic [Types-1:0]              consume_is;
  logic [Types-1:0][ HdrCrW-1:0] hdr_chosen;
  logic [Types-1:0][DataCrW-1:0] data_chosen;

  always_comb begin
    for (int unsigned f = 0; f < Heads; f++) begin
      consume_hot[f] = consume_i && !consume_two_i && (consume_head_i == HeadW'(f));
      for (int unsigned h = 0; h < Heads; h++) begin
        consume_pair[f][h] = consume_i && consume_two_i && (consume_head_i == HeadW'(f))
                             && (consume_second_i == HeadW'(h));
      end
    end
    for (int unsigned t = 0; t < Types; t++) begin
      consume_is[t]  = 1'b0;
      hdr_chosen[t]  = '0;
      data_chosen[t] = '0;
      for (int unsigned f = 0; f < Heads; f++) begin
        consume_is[t] = consume_is[t] | (consume_hot[f] & head_is[f][t]);
        hdr_chosen[t] = hdr_chosen[t] | ({HdrCrW{consume_hot[f] & head_is[f][t]}} & hdr_after[f]);
        data_chosen[t] = data_chosen[t]
                         | ({DataCrW{consume_hot[f] & head_is[f][t]}} & data_after[f]);
        for (int unsigned h = 0; h < Heads; h++) begin
          // The second's headroom covers the first when both are of this type.
          logic second_here;
          logic first_only;
          second_here = consume_pair[f][h] & pair_is[f][h][t];
          first_only = consume_pair[f][h] & head_is[f][t] & !pair_is[f][h][t];
          consume_is[t] = consume_is[t] | second_here | first_only;
          hdr_chosen[t] = hdr_chosen[t] | ({HdrCrW{second_here}} & pair_hdr_after[f][h])
                          | ({HdrCrW{first_only}} & hdr_after[f]);
          data_chosen[t] = data_chosen[t] | ({DataCrW{second_here}} & pair_data_after[f][h])
                           | ({DataCrW{first_only}} & data_after[f]);
        end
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
          hdr_inf_q[t]  <= (new_hdr[t] == '0);
          data_inf_q[t] <= (new_data[t] == '0);
        end
        if (apply[t]) begin
          hdr_limit_q[t]  <= new_hdr[t];
          data_limit_q[t] <= new_data[t];
        end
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
    if (consume_i) begin
      hdr_taken[head_type_i[consume_head_i]]  = HdrCrW'(1);
      data_taken[head_type_i[consume_head_i]] = head_data_i[consume_head_i];
    end
    if (consume_i && consume_two_i) begin
      if (consume_second_i == consume_head_i) begin
        hdr_taken[second_type_i[consume_head_i]] = hdr_taken[second_type_i[consume_head_i]] + 1'b1;
        data_taken[second_type_i[consume_head_i]] = data_taken[second_type_i[consume_head_i]]
                                                    + second_data_i[consume_head_i];
      end else begin
        hdr_taken[head_type_i[consume_second_i]] = hdr_taken[head_type_i[consume_second_i]] + 1'b1;
        data_taken[head_type_i[consume_second_i]] = data_taken[head_type_i[consume_second_i]]
                                                    + head_data_i[consume_second_i];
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
  consume_initialized :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i) consume_i |-> init_seen_q);
  consume_checked :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    consume_i |-> head_ok_o[consume_head_i]);
  consume_two_checked :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    consume_two_i |-> consume_i && pair_ok_o[consume_head_i][consume_second_i]);
`endif

endmodule
