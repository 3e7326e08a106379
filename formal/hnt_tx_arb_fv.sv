// Formal harness of the transmit arbiter with staged constraints and two watched TLPs.
module hnt_tx_arb_fv
  import hnt_pkg::*;
  import hnt_tx_arb_pkg::*;
#(
    parameter  int unsigned Stage  = 1,   // 1 posted, 2 all classes, 3 resets and credit updates
    parameter  int unsigned MaxDw  = 24,  // longest posted write or completion in the proof
    localparam int unsigned IdxW   = 4,   // TLPs counted per class
    localparam int unsigned BitW   = $clog2(hnt_tx_arb_pkg::LaneW),
    localparam int unsigned WatchW = 2 * (hnt_tx_arb_pkg::ClassW + IdxW)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       fn_reset_i,
    input logic                       link_reset_i,
    input logic                       cpl_abort_i,
    input logic         [Classes-1:0] valid_i,
    input hnt_tx_beat_t [Classes-1:0] beat_i,
    input hnt_tx_meta_t [Classes-1:0] meta_i,
    input logic                       tx_wait_i,
    input hnt_fc_cnt_t                fc_limit_i,
    input logic                       fc_limit_valid_i,
    input logic                       drain_mark_i,
    input logic         [ WatchW-1:0] watch_i       // choice of the watched TLPs, held
);

  localparam int unsigned Types = 3;

  // DESIGN
  logic         [Classes-1:0]      ready;
  logic                            tx_valid;
  beat_t                           tx_data;
  logic         [  Lanes-1:0]      tx_sop;
  logic         [  Lanes-1:0]      tx_eop;
  logic         [  Lanes-1:0][2:0] tx_eop_dw;
  logic [Lanes-1:0]                rd_sent_valid;
  tag_t [Lanes-1:0]                rd_sent_tag;
  logic                            drain_done;
  hnt_err_evt_t                    err;
  logic                            fn_idle;

  hnt_tx_arb u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .fn_reset_i      (fn_reset_i),
      .link_reset_i    (link_reset_i),
      .cpl_abort_i     (cpl_abort_i),
      .p_valid_i       (valid_i[ClassP]),
      .p_ready_o       (ready[ClassP]),
      .p_beat_i        (beat_i[ClassP]),
      .p_meta_i        (meta_i[ClassP]),
      .np_valid_i      (valid_i[ClassNp]),
      .np_ready_o      (ready[ClassNp]),
      .np_beat_i       (beat_i[ClassNp]),
      .np_meta_i       (meta_i[ClassNp]),
      .cpl_valid_i     (valid_i[ClassCpl]),
      .cpl_ready_o     (ready[ClassCpl]),
      .cpl_beat_i      (beat_i[ClassCpl]),
      .cpl_meta_i      (meta_i[ClassCpl]),
      .msg_valid_i     (valid_i[ClassMsg]),
      .msg_ready_o     (ready[ClassMsg]),
      .msg_beat_i      (beat_i[ClassMsg]),
      .msg_meta_i      (meta_i[ClassMsg]),
      .tx_valid_o      (tx_valid),
      .tx_data_o       (tx_data),
      .tx_sop_o        (tx_sop),
      .tx_eop_o        (tx_eop),
      .tx_eop_dw_o     (tx_eop_dw),
      .tx_wait_i       (tx_wait_i),
      .fc_limit_i      (fc_limit_i),
      .fc_limit_valid_i(fc_limit_valid_i),
      .rd_sent_valid_o (rd_sent_valid),
      .rd_sent_tag_o   (rd_sent_tag),
      .drain_mark_i    (drain_mark_i),
      .drain_done_o    (drain_done),
      .err_o           (err),
      .fn_idle_o       (fn_idle)
  );

  // RESET AND STAGE CONSTRAINTS
  logic started_q = 1'b0;
  logic link_up_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else if (!link_reset_i) begin
      link_up_q <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    // The completer aborts a completion only while it writes none.
    if (cpl_abort_i) begin
      assume (!valid_i[ClassCpl]);
    end
    if (Stage < 3) begin
      assume (!fn_reset_i);
      assume (!cpl_abort_i);
      assume (!(link_up_q && link_reset_i));
    end
    if (Stage < 2) begin
      assume (!valid_i[ClassNp]);
      assume (!valid_i[ClassCpl]);
    end
  end

  // PRODUCERS, AS PROVED ON THE TRANSMIT REQUEST UNIT
  logic clear;

  assign clear = fn_reset_i || link_reset_i;

  hnt_tx_stream_props #(
      .Assume(1'b1),
      .Cls   (ClassP),
      .MaxDw (MaxDw)
  ) u_p_props (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(clear),
      .valid_i(valid_i[ClassP]),
      .ready_i(ready[ClassP]),
      .beat_i (beat_i[ClassP]),
      .meta_i (meta_i[ClassP])
  );

  hnt_tx_stream_props #(
      .Assume(1'b1),
      .Cls   (ClassNp),
      .MaxDw (4)
  ) u_np_props (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(clear),
      .valid_i(valid_i[ClassNp]),
      .ready_i(ready[ClassNp]),
      .beat_i (beat_i[ClassNp]),
      .meta_i (meta_i[ClassNp])
  );

  hnt_tx_stream_props #(
      .Assume(1'b1),
      .Cls   (ClassCpl),
      .MaxDw (MaxDw)
  ) u_cpl_props (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear_i   (cpl_abort_i || link_reset_i),
      .withdraw_i(fn_reset_i),
      .valid_i   (valid_i[ClassCpl]),
      .ready_i   (ready[ClassCpl]),
      .beat_i    (beat_i[ClassCpl]),
      .meta_i    (meta_i[ClassCpl])
  );

  hnt_tx_stream_props #(
      .Assume(1'b1),
      .Cls   (ClassMsg),
      .MaxDw (5)
  ) u_msg_props (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear_i(clear),
      .valid_i(valid_i[ClassMsg]),
      .ready_i(ready[ClassMsg]),
      .beat_i (beat_i[ClassMsg]),
      .meta_i (meta_i[ClassMsg])
  );

  // WATCHED TLPS
  // Two TLPs are chosen by a class and arrival index each, held from the first
  // cycle. Each carries a
  // one at its own free bit of its first lane, and every other beat a zero
  // there, so the marks follow them through the queues.
  logic [WatchW-1:0] watch_q;

  always_ff @(posedge clk) begin
    watch_q <= watch_i;
  end

  always_comb begin
    if (started_q) begin
      assume (watch_i == watch_q);
    end
  end

  tx_class_e                                      x_cls;
  tx_class_e                                      y_cls;
  logic      [IdxW-1:0]                           x_idx;
  logic      [IdxW-1:0]                           y_idx;
  logic      [BitW-1:0]                           x_bit;
  logic      [BitW-1:0]                           y_bit;

  // The marks sit in the first two bits of DW 1 of a TLP's first lane. The arbiter moves
  // data only by whole lanes and beats and treats every bit of a lane alike, so one bit
  // stands for any other, and with fixed positions the data bits that no property reads
  // drop out of the model.
  assign {x_cls, y_cls, x_idx, y_idx} = watch_i;
  assign x_bit = BitW'(DwW);
  assign y_bit = BitW'(DwW + 1);

  logic [Classes-1:0][IdxW-1:0] in_count_q;
  logic [Classes-1:0]           in_start;
  logic [Classes-1:0]           x_here;
  logic [Classes-1:0]           y_here;

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      in_start[c] = valid_i[c] && ready[c] && beat_i[c].sop;
      x_here[c] = valid_i[c] && beat_i[c].sop && (tx_class_e'(c) == x_cls)
                  && (in_count_q[c] == x_idx);
      y_here[c] = valid_i[c] && beat_i[c].sop && (tx_class_e'(c) == y_cls)
                  && (in_count_q[c] == y_idx);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q <= '0;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        if (in_start[c] && (in_count_q[c] != '1)) begin
          in_count_q[c] <= in_count_q[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    assume ((x_cls != y_cls) || (x_idx != y_idx));
    assume ((x_idx != '1) && (y_idx != '1));
    assume ((x_bit >= BitW'(DwW)) && (y_bit >= BitW'(DwW)) && (x_bit != y_bit));
    for (int c = 0; c < Classes; c++) begin
      if (valid_i[c]) begin
        assume (beat_i[c].data[x_bit] == x_here[c]);
        assume (beat_i[c].data[y_bit] == y_here[c]);
        assume (!beat_i[c].data[LaneW+x_bit] && !beat_i[c].data[LaneW+y_bit]);
      end
      if (x_here[c]) begin
        assume ((TlpDwW + 1)'(x_bit >> 5) < meta_i[c].tlp_dw);
      end
      if (y_here[c]) begin
        assume ((TlpDwW + 1)'(y_bit >> 5) < meta_i[c].tlp_dw);
      end
    end
  end

  // ENTRY, ORDER REQUIREMENT AND RESET HITS
  logic x_in;
  logic y_in;
  logic x_in_q;
  logic y_in_q;
  logic y_ro;
  logic x_first_now;
  logic related;
  logic x_pending;
  logic x_hit_q;  // a reset came while X was queued
  logic x_hit_early_q;  // and before Y was queued
  logic required_q;

  assign x_in = in_start[x_cls] && x_here[x_cls];
  assign y_in = in_start[y_cls] && y_here[y_cls];
  assign y_ro = meta_i[y_cls].ro;

  // Posted TLPs starting in one cycle are numbered P first, and reads and
  // completions are placed behind both.
  assign x_first_now = x_in && ((x_cls == ClassP) ? (y_cls != ClassP)
                                                  : ((x_cls == ClassMsg)
                                                     && ((y_cls == ClassNp) || (y_cls == ClassCpl))));

  always_comb begin
    logic x_posted;
    x_posted = (x_cls == ClassP) || (x_cls == ClassMsg);
    related  = (x_cls == y_cls)
               || (x_posted && ((y_cls == ClassNp) || !y_ro));
  end

  // OUTPUT MARKS
  logic                   out_xfer;
  logic [Lanes-1:0]       x_out_lane;
  logic [Lanes-1:0]       y_out_lane;
  logic [Lanes-1:0]       x_mark;
  logic [Lanes-1:0]       y_mark;
  logic                   x_out;
  logic                   y_out;
  logic                   x_left_q;
  logic                   y_left_q;

  assign out_xfer = tx_valid && !tx_wait_i;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      x_mark[l]     = out_xfer && tx_data[l*LaneW+x_bit];
      y_mark[l]     = out_xfer && tx_data[l*LaneW+y_bit];
      x_out_lane[l] = x_mark[l] && tx_sop[l];
      y_out_lane[l] = y_mark[l] && tx_sop[l];
    end
  end

  assign x_out     = |x_out_lane;
  assign y_out     = |y_out_lane;
  assign x_pending = x_in_q && !x_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_in_q        <= 1'b0;
      y_in_q        <= 1'b0;
      x_left_q      <= 1'b0;
      y_left_q      <= 1'b0;
      x_hit_q       <= 1'b0;
      x_hit_early_q <= 1'b0;
      required_q    <= 1'b0;
    end else begin
      if (x_in) begin
        x_in_q <= 1'b1;
      end
      if (y_in) begin
        y_in_q        <= 1'b1;
        required_q    <= related && (x_in_q || x_first_now);
        x_hit_early_q <= x_hit_q;
      end
      if (x_out) begin
        x_left_q <= 1'b1;
      end
      if (y_out) begin
        y_left_q <= 1'b1;
      end
      if ((fn_reset_i || link_reset_i || cpl_abort_i) && x_pending) begin
        x_hit_q <= 1'b1;
      end
    end
  end

  // A reset or an abort may drop X. Y is then free when it was queued after
  // that, or when it is a completion, which survives a function reset unchosen.
  logic excused;

  assign excused = x_hit_early_q || ((y_cls == ClassCpl) && x_hit_q);

  // CREDIT REFERENCE
  // Limits as the link partner gave them, and credits of the TLPs that started
  // on the link, taken from their headers.
  logic                          lim_seen_q;
  logic [Types-1:0]              hdr_inf_q;
  logic [Types-1:0]              data_inf_q;
  logic [Types-1:0][ HdrCrW-1:0] hdr_lim_q;
  logic [Types-1:0][DataCrW-1:0] data_lim_q;
  logic [Types-1:0][ HdrCrW-1:0] hdr_sent_q;
  logic [Types-1:0][DataCrW-1:0] data_sent_q;
  logic [Types-1:0][ HdrCrW-1:0] hdr_sent;
  logic [Types-1:0][DataCrW-1:0] data_sent;
  logic [Types-1:0][ HdrCrW-1:0] new_hdr;
  logic [Types-1:0][DataCrW-1:0] new_data;
  logic                          credit_ok;

  assign new_hdr[FcPosted]     = fc_limit_i.ph;
  assign new_hdr[FcNonPosted]  = fc_limit_i.nph;
  assign new_hdr[FcCpl]        = fc_limit_i.cplh;
  assign new_data[FcPosted]    = fc_limit_i.pd;
  assign new_data[FcNonPosted] = fc_limit_i.npd;
  assign new_data[FcCpl]       = fc_limit_i.cpld;

  always_comb begin
    hdr_sent  = hdr_sent_q;
    data_sent = data_sent_q;
    credit_ok = 1'b1;
    for (int l = 0; l < Lanes; l++) begin
      if (out_xfer && tx_sop[l]) begin
        logic [7:0]          fmt_type;
        logic [TlpLenW-1:0]  length;
        logic [TlpDwW:0]     payload;
        int                  t;
        fmt_type = tx_data[l*LaneW+:8];
        length   = {tx_data[l*LaneW+16+:2], tx_data[l*LaneW+24+:8]};
        payload  = !fmt_type[6] ? '0 : ((length == '0) ? (TlpDwW + 1)'(1024) : (TlpDwW + 1)'(length));
        if (fmt_type[4:0] == TypeCpl) begin
          t = FcCpl;
        end else if ((fmt_type[4:0] == TypeMem) && !fmt_type[6]) begin
          t = FcNonPosted;
        end else begin
          t = FcPosted;
        end
        hdr_sent[t]  = hdr_sent[t] + 1'b1;
        data_sent[t] = data_sent[t] + DataCrW'((payload + (TlpDwW + 1)'(3)) >> 2);
        if (!lim_seen_q) begin
          credit_ok = 1'b0;
        end
        if (!hdr_inf_q[t] && (HdrCrW'(hdr_lim_q[t] - hdr_sent[t]) > HdrCrW'(MaxHdrOutstanding))) begin
          credit_ok = 1'b0;
        end
        if (!data_inf_q[t]
            && (DataCrW'(data_lim_q[t] - data_sent[t]) > DataCrW'(MaxDataOutstanding))) begin
          credit_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lim_seen_q  <= 1'b0;
      hdr_inf_q   <= '0;
      data_inf_q  <= '0;
      hdr_lim_q   <= '0;
      data_lim_q  <= '0;
      hdr_sent_q  <= '0;
      data_sent_q <= '0;
    end else if (link_reset_i) begin
      lim_seen_q  <= 1'b0;
      hdr_inf_q   <= '0;
      data_inf_q  <= '0;
      hdr_lim_q   <= '0;
      data_lim_q  <= '0;
      hdr_sent_q  <= '0;
      data_sent_q <= '0;
    end else begin
      hdr_sent_q  <= hdr_sent;
      data_sent_q <= data_sent;
      if (fc_limit_valid_i) begin
        lim_seen_q <= 1'b1;
        hdr_lim_q  <= new_hdr;
        data_lim_q <= new_data;
        if (!lim_seen_q) begin
          for (int t = 0; t < Types; t++) begin
            hdr_inf_q[t]  <= (new_hdr[t] == '0);
            data_inf_q[t] <= (new_data[t] == '0);
          end
        end
      end
    end
  end

  // A legal link partner never lowers a limit and never grants more than the
  // outstanding maximum beyond what it has received. Before stage 3 only the
  // InitFC values arrive.
  always_comb begin
    if (fc_limit_valid_i && !link_reset_i) begin
      if (Stage < 3) begin
        assume (!lim_seen_q);
      end
      for (int t = 0; t < Types; t++) begin
        logic [ HdrCrW-1:0] hdr_gap;
        logic [DataCrW-1:0] data_gap;
        hdr_gap  = new_hdr[t] - hdr_sent_q[t];
        data_gap = new_data[t] - data_sent_q[t];
        if (!lim_seen_q) begin
          assume ((new_hdr[t] == '0) || (hdr_gap <= HdrCrW'(MaxHdrOutstanding)));
          assume ((new_data[t] == '0) || (data_gap <= DataCrW'(MaxDataOutstanding)));
        end else begin
          assume (hdr_inf_q[t] || ((hdr_gap <= HdrCrW'(MaxHdrOutstanding))
                                   && (hdr_gap >= HdrCrW'(hdr_lim_q[t] - hdr_sent_q[t]))));
          assume (data_inf_q[t] || ((data_gap <= DataCrW'(MaxDataOutstanding))
                                    && (data_gap >= DataCrW'(data_lim_q[t] - data_sent_q[t]))));
        end
      end
    end
  end

  // PROPERTIES
  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    mark_at_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(x_mark[l] || y_mark[l]) || tx_sop[l]);
  end

  x_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !x_out || (!x_left_q && (x_out_lane != '1)));
  y_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !y_out || (!y_left_q && (y_out_lane != '1)));
  x_after_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !x_out || x_in_q);
  y_after_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !y_out || y_in_q);
  order :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(y_out && required_q && !excused) || x_left_q || (x_out_lane[0] && y_out_lane[1]));
  credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_ok);

  // REACHABILITY
  order_checked :
  cover property (@(posedge clk) disable iff (!rst_n) y_out && required_q && !excused && x_left_q);
  read_behind_posted :
  cover property (@(posedge clk) disable iff (!rst_n)
    y_out && required_q && (y_cls == ClassNp) && (x_cls != y_cls));
  start_behind_end :
  cover property (@(posedge clk) disable iff (!rst_n) out_xfer && tx_eop[0] && tx_sop[1]);
  two_starts :
  cover property (@(posedge clk) disable iff (!rst_n) out_xfer && (tx_sop == '1));
  pair_ordered :
  cover property (@(posedge clk) disable iff (!rst_n)
    y_out && required_q && !excused && x_out_lane[0] && y_out_lane[1]);
  pair_chosen :
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.second);
  dropped_then_sent :
  cover property (@(posedge clk) disable iff (!rst_n) y_out && x_hit_q);

endmodule
