// Formal harness of the tag table: exclusive ownership of one watched tag.
module hnt_tag_table_fv
  import hnt_pkg::*;
#(
    parameter int unsigned RemW   = 13,
    parameter int unsigned CountW = 7,
    parameter int unsigned NaW    = 7
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 fn_reset_i,
    input logic                                 ext_tag_en_i,
    input logic         [        3:0]           timeout_range_i,
    input logic                                 timeout_dis_i,
    input logic                                 grant_i,
    input hnt_tag_req_t                         alloc_req_i,
    input logic         [Lanes-1:0]             rd_sent_valid_i,
    input tag_t         [Lanes-1:0]             rd_sent_tag_i,
    input logic         [  Lanes-1:0]           upd_valid_i,
    input tag_t         [  Lanes-1:0]           upd_tag_i,
    input logic         [  Lanes-1:0]           upd_commit_i,
    input logic         [  Lanes-1:0]           upd_fail_i,
    input logic         [  Lanes-1:0]           upd_quar_i,
    input logic         [  Lanes-1:0][RemW-1:0] upd_rem_i,
    input logic         [  Lanes-1:0][ NaW-1:0] upd_na_i,
    input logic         [  Lanes-1:0][CountW-1:0] upd_count_i,
    input logic         [  Lanes-1:0]           upd_ro_i,
    input logic         [PStampW-1:0]           stamp_i,
    input logic         [PStampW-1:0]           p_done_count_i,
    input logic                                 free_i,
    input tag_t                                 free_tag_i,
    input tag_t                                 watch_i       // watched tag, held
);

  // DESIGN
  tag_t                                next_tag;
  logic                                next_valid;
  logic                                alloc;
  tag_t                                alloc_tag;
  logic [NumTags-1:0]                  live;
  logic [NumTags-1:0]                  sent;
  logic [NumTags-1:0]                  done;
  logic [NumTags-1:0]                  failed;
  logic [NumTags-1:0]                  quar;
  logic [NumTags-1:0]                  ordered;
  logic [NumTags-1:0][   RemW-1:0]     rem;
  logic [NumTags-1:0][    NaW-1:0]     na;
  logic [NumTags-1:0][ CountW-1:0]     count;
  logic [NumTags-1:0][        1:0]     attr;
  rid_t [NumTags-1:0]                  rid;
  logic                                timeout;
  logic                                pending;
  logic                                busy;

  // The requester ID is data kept per tag and no property reads it, so it is
  // tied off to keep 4,096 free state bits out of the proof
  hnt_tag_req_t alloc_req_id0;

  always_comb begin
    alloc_req_id0              = alloc_req_i;
    alloc_req_id0.requester_id = '0;
  end

  hnt_tag_table #(
      .TimeoutShift(24),
      .RemW        (RemW),
      .CountW      (CountW),
      .NaW         (NaW)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fn_reset_i     (fn_reset_i),
      .ext_tag_en_i   (ext_tag_en_i),
      .timeout_range_i(timeout_range_i),
      .timeout_dis_i  (timeout_dis_i),
      .next_tag_o     (next_tag),
      .next_valid_o   (next_valid),
      .grant_i        (grant_i),
      .alloc_i        (alloc),
      .alloc_tag_i    (alloc_tag),
      .alloc_req_i    (alloc_req_id0),
      .rd_sent_valid_i(rd_sent_valid_i),
      .rd_sent_tag_i  (rd_sent_tag_i),
      .upd_valid_i    (upd_valid_i),
      .upd_tag_i      (upd_tag_i),
      .upd_commit_i   (upd_commit_i),
      .upd_fail_i     (upd_fail_i),
      .upd_quar_i     (upd_quar_i),
      .upd_rem_i      (upd_rem_i),
      .upd_na_i       (upd_na_i),
      .upd_count_i    (upd_count_i),
      .upd_ro_i       (upd_ro_i),
      .stamp_i        (stamp_i),
      .p_done_count_i (p_done_count_i),
      .free_i         (free_i),
      .free_tag_i     (free_tag_i),
      .live_o         (live),
      .sent_o         (sent),
      .done_o         (done),
      .failed_o       (failed),
      .quar_o         (quar),
      .ordered_o      (ordered),
      .rem_o          (rem),
      .na_o           (na),
      .count_o        (count),
      .attr_o         (attr),
      .rid_o          (rid),
      .timeout_o      (timeout),
      .pending_o      (pending),
      .busy_o         (busy)
  );

  // USE BY THE COMPLETION UNIT
  // A grant takes the offered tag, and is recorded in the next cycle.
  logic started_q = 1'b0;
  tag_t watch_q;
  logic grant_q;
  tag_t grant_tag_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    watch_q   <= watch_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= grant_i;
    end
  end

  always_ff @(posedge clk) begin
    grant_tag_q <= next_tag;
  end

  assign alloc     = grant_q;
  assign alloc_tag = grant_tag_q;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (watch_i == watch_q);
    end
    if (grant_i) begin
      assume (next_valid && !fn_reset_i);
    end
    if (free_i) begin
      assume (live[free_tag_i] && !(alloc && (alloc_tag == free_tag_i)));
    end
    for (int l = 0; l < Lanes; l++) begin
      if (upd_valid_i[l] && upd_commit_i[l]) begin
        assume (live[upd_tag_i[l]]);
      end
    end
  end

  // OWNERSHIP REFERENCE
  // The watched tag is owned from the cycle its grant is recorded until the
  // reader frees it or a function reset retires it.
  logic owned_q;
  logic offered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= 1'b0;
    end else if (fn_reset_i || (free_i && (free_tag_i == watch_i))) begin
      owned_q <= 1'b0;
    end else if (alloc && (alloc_tag == watch_i)) begin
      owned_q <= 1'b1;
    end
  end

  assign offered = grant_i && (next_tag == watch_i);

  logic freed_q;  // the watched tag has been owned and given back

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= 1'b0;
    end else if (owned_q && (fn_reset_i || (free_i && (free_tag_i == watch_i)))) begin
      freed_q <= 1'b1;
    end
  end

  // PROPERTIES
  grant_unowned :
  assert property (@(posedge clk) disable iff (!rst_n)
    !offered || (!owned_q && !(grant_q && (grant_tag_q == watch_i))));
  grant_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    !offered || ext_tag_en_i || (watch_i < tag_t'(NumBasicTags)));
  grant_not_retired :
  assert property (@(posedge clk) disable iff (!rst_n) !offered || !quar[watch_i]);
  live_is_owned :
  assert property (@(posedge clk) disable iff (!rst_n) live[watch_i] == owned_q);

  // REACHABILITY
  granted_again :
  cover property (@(posedge clk) disable iff (!rst_n) offered && freed_q);

endmodule
