// Completion header checks against the tag table, commit and append control.
module hnt_cpl_check
  import hnt_pkg::*;
#(
    parameter int unsigned RemW   = 13,
    parameter int unsigned CountW = 7,
    parameter int unsigned NaW    = 7,
    parameter int unsigned CntW   = 11
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   fn_reset_i,
    // SEGMENT STREAM
    input  logic                                   seg_beat_valid_i,
    input  beat_t                                  seg_data_i,
    input  hnt_rx_seg_t  [  Lanes-1:0]             seg_i,
    input  logic         [PStampW-1:0]             p_rcv_count_i,
    // TAG STATE
    input  logic         [NumTags-1:0]             live_i,
    input  logic         [NumTags-1:0]             sent_i,
    input  logic         [NumTags-1:0]             done_i,
    input  logic         [NumTags-1:0]             failed_i,
    input  logic         [NumTags-1:0]             quar_i,
    input  logic         [NumTags-1:0][  RemW-1:0] rem_i,
    input  logic         [NumTags-1:0][   NaW-1:0] na_i,
    input  logic         [NumTags-1:0][CountW-1:0] count_i,
    input  logic         [NumTags-1:0][       1:0] attr_i,
    input  rid_t         [NumTags-1:0]             rid_i,
    // TAG UPDATES
    output logic         [  Lanes-1:0]             upd_valid_o,
    output tag_t         [  Lanes-1:0]             upd_tag_o,
    output logic         [  Lanes-1:0]             upd_commit_o,
    output logic         [  Lanes-1:0]             upd_fail_o,
    output logic         [  Lanes-1:0]             upd_quar_o,
    output logic         [  Lanes-1:0][  RemW-1:0] upd_rem_o,
    output logic         [  Lanes-1:0][   NaW-1:0] upd_na_o,
    output logic         [  Lanes-1:0][CountW-1:0] upd_count_o,
    output logic         [  Lanes-1:0]             upd_ro_o,
    output logic         [PStampW-1:0]             stamp_o,
    // ACCEPTED PAYLOAD
    output beat_t                                  app_data_o,
    output logic         [  Lanes-1:0]             app_en_o,
    output logic         [  Lanes-1:0][DwIdxW-1:0] app_first_o,
    output logic         [  Lanes-1:0][DwCntW-1:0] app_cnt_o,
    output logic         [  Lanes-1:0]             app_sop_o,
    output logic         [  Lanes-1:0]             app_eop_o,
    output logic         [  Lanes-1:0]             app_drop_o,
    output tag_t         [  Lanes-1:0]             app_tag_o,
    output logic         [  Lanes-1:0][DwIdxW-1:0] app_start_o,
    // ERRORS
    output hnt_err_evt_t [  Lanes-1:0]             err_o
);

  localparam logic [RemW-1:0] MaxBytes = RemW'(4096);
  localparam logic [CntW-1:0] MaxDw = CntW'(1024);

  typedef struct packed {
    logic              live;
    logic              sent;
    logic              done;
    logic              failed;
    logic              quar;
    logic [RemW-1:0]   rem;
    logic [NaW-1:0]    na;
    logic [CountW-1:0] count;
    logic [1:0]        attr;
  } look_t;

  typedef struct packed {
    logic              acc;          // append and commit at the end
    logic              fail;
    logic              quar;
    logic              matched;      // tag waits for this completion
    logic              evt;
    err_e              etype;
    logic              advisory;
    tag_t              tag;
    logic [RemW-1:0]   rem_after;
    logic [NaW-1:0]    na_after;
    logic [CountW-1:0] count_after;
    logic [CntW-1:0]   dw_count;
  } verdict_t;

  // Header arithmetic that needs no tag state, done a stage early
  typedef struct packed {
    logic [CntW-1:0] dw_count;
    logic [RemW-1:0] bc_full;
    logic [RemW-1:0] bytes;
    logic [RemW-1:0] rem_after;    // valid when the Byte Count matches the tag
    logic [NaW-1:0]  na_after;
    logic            length_ok;
    logic            id_ok;        // requester ID and TC
    logic            status_ok;
    logic            status_fail;  // UR or CA
  } pre_t;

  typedef struct packed {
    logic              valid;
    logic              sop;
    logic              eop;
    logic [DwIdxW-1:0] pay_first;
    logic [DwCntW-1:0] pay_cnt;
    logic              nullified;
    logic              malformed;
    hnt_tlp_hdr_t      hdr;
    pre_t              pre;
  } lane_t;

  // TABLE LOOKUP WITH BYPASS
  function automatic look_t merge_update(
      look_t base, tag_t tag, logic [Lanes-1:0] valid, tag_t [Lanes-1:0] utag,
      logic [Lanes-1:0] commit, logic [Lanes-1:0] fail, logic [Lanes-1:0] quar,
      logic [Lanes-1:0][RemW-1:0] rem, logic [Lanes-1:0][NaW-1:0] na,
      logic [Lanes-1:0][CountW-1:0] count);
    look_t result;
    result = base;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (valid[lane] && utag[lane] == tag) begin
        if (commit[lane]) begin
          result.rem   = rem[lane];
          result.na    = na[lane];
          result.count = count[lane];
          result.done  = (rem[lane] == '0);
        end
        result.failed |= fail[lane];
        result.quar |= quar[lane];
      end
    end
    return result;
  endfunction

  logic        [  Lanes-1:0]             upd_valid_c;
  tag_t        [  Lanes-1:0]             upd_tag_c;
  logic        [  Lanes-1:0]             upd_commit_c;
  logic        [  Lanes-1:0]             upd_fail_c;
  logic        [  Lanes-1:0]             upd_quar_c;
  logic        [  Lanes-1:0][  RemW-1:0] upd_rem_c;
  logic        [  Lanes-1:0][   NaW-1:0] upd_na_c;
  logic        [  Lanes-1:0][CountW-1:0] upd_count_c;
  logic        [  Lanes-1:0]             upd_ro_c;
  look_t       [  Lanes-1:0]             look_c;
  look_t       [  Lanes-1:0]             look_q;
  lane_t       [  Lanes-1:0]             lane_q;
  beat_t                                 data_q;

  // PORT REGISTERS
  // The segment stream is registered where it enters, because the tag lookup
  // and the header arithmetic do not fit behind the port's input budget. The
  // posted count moves with it, so the stamp still counts the posted requests
  // up to the end beat.
  logic                                  in_beat_valid_q;
  beat_t                                 in_data_q;
  hnt_rx_seg_t [  Lanes-1:0]             in_seg_q;
  logic        [PStampW-1:0]             in_rcv_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_valid_q <= 1'b0;
    end else begin
      in_beat_valid_q <= seg_beat_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    in_data_q      <= seg_data_i;
    in_seg_q       <= seg_i;
    in_rcv_count_q <= p_rcv_count_i;
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      tag_t  tag;
      look_t raw;
      tag = in_seg_q[lane].hdr.tag;
      raw.live = live_i[tag];
      raw.sent = sent_i[tag];
      raw.done = done_i[tag];
      raw.failed = failed_i[tag];
      raw.quar = quar_i[tag];
      raw.rem = rem_i[tag];
      raw.na = na_i[tag];
      raw.count = count_i[tag];
      raw.attr = attr_i[tag];
      look_c[lane] = merge_update(
        merge_update(
          raw,
          tag,
          upd_valid_o,
          upd_tag_o,
          upd_commit_o,
          upd_fail_o,
          upd_quar_o,
          upd_rem_o,
          upd_na_o,
          upd_count_o
        ),
        tag,
        upd_valid_c,
        upd_tag_c,
        upd_commit_c,
        upd_fail_c,
        upd_quar_c,
        upd_rem_c,
        upd_na_c,
        upd_count_c
      );
    end
  end

  // HEADER ARITHMETIC
  /* verilator lint_off UNUSEDSIGNAL */
  // Address, byte enables and message fields do not apply to completions
  function automatic pre_t header_math(hnt_tlp_hdr_t hdr, rid_t rid);
    pre_t              pre;
    logic [  RemW-1:0] covered;
    logic              final_part;
    logic [DwIdxW-1:0] end_dw;

    pre.dw_count    = (hdr.length == '0) ? MaxDw : CntW'(hdr.length);
    pre.bc_full     = (hdr.byte_count == '0) ? MaxBytes : RemW'(hdr.byte_count);
    covered         = RemW'({pre.dw_count, 2'b00}) - RemW'(hdr.lower_addr[1:0]);
    final_part      = (covered >= pre.bc_full);
    end_dw          = hdr.lower_addr[5:2] + DwIdxW'(pre.dw_count);

    // A part other than the last ends on a 64-byte boundary
    pre.length_ok   = final_part ? ((covered - pre.bc_full) < RemW'(4)) : (end_dw == '0);
    pre.bytes       = final_part ? pre.bc_full : covered;
    pre.na_after    = hdr.lower_addr + NaW'(pre.bytes);
    pre.rem_after   = pre.bc_full - pre.bytes;
    pre.id_ok       = (hdr.requester_id == rid) && (hdr.tc == '0);
    pre.status_ok   = (hdr.cpl_status == CplSc) && hdr.fmt[1];
    pre.status_fail = (hdr.cpl_status == CplUr) || (hdr.cpl_status == CplCa);
    return pre;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGE 1 REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        lane_q[lane].valid <= in_beat_valid_q && in_seg_q[lane].valid &&
                              in_seg_q[lane].route == RouteCpl;
        lane_q[lane].sop <= in_seg_q[lane].sop;
        lane_q[lane].eop <= in_seg_q[lane].eop;
        lane_q[lane].pay_first <= in_seg_q[lane].pay_first;
        lane_q[lane].pay_cnt <= in_seg_q[lane].pay_cnt;
        lane_q[lane].nullified <= in_seg_q[lane].nullified;
        lane_q[lane].malformed <= in_seg_q[lane].malformed;
        lane_q[lane].hdr <= in_seg_q[lane].hdr;
        lane_q[lane].pre <= header_math(in_seg_q[lane].hdr, rid_i[in_seg_q[lane].hdr.tag]);
      end
    end
  end

  always_ff @(posedge clk) begin
    look_q <= look_c;
    data_q <= in_data_q;
  end

  // CHECKS
  /* verilator lint_off UNUSEDSIGNAL */
  // Address, byte enables and message fields do not apply to completions
  function automatic verdict_t judge(hnt_tlp_hdr_t hdr, pre_t pre, look_t base);
    verdict_t v;

    v             = '0;
    v.tag         = hdr.tag;
    v.dw_count    = pre.dw_count;
    // An accepted completion's Byte Count equals the bytes the tag expects,
    // so the count left is taken from the header, off the lookup loop
    v.rem_after   = pre.rem_after;
    v.na_after    = pre.na_after;
    v.count_after = base.count + 1'b1;
    v.matched     = base.live && base.sent && !base.failed && !base.done && !base.quar;
    v.etype       = ErrUnexpCpl;
    v.advisory    = 1'b1;

    if (!base.live && !base.quar) begin
      v.evt = 1'b1;
    end else if (base.quar || base.failed) begin
      v.evt = 1'b0;
    end else if (base.done) begin
      v.evt = 1'b1;
    end else if (!base.sent || !pre.id_ok || hdr.attr[1:0] != base.attr) begin
      v.evt  = 1'b1;
      v.fail = 1'b1;
      v.quar = 1'b1;
    end else if (pre.status_fail) begin
      v.fail = 1'b1;
    end else if (!pre.status_ok || hdr.lower_addr != base.na || pre.bc_full != base.rem ||
                 !pre.length_ok) begin
      v.evt  = 1'b1;
      v.fail = 1'b1;
      v.quar = 1'b1;
    end else if (hdr.ep) begin
      v.evt      = 1'b1;
      v.etype    = ErrPoisoned;
      v.advisory = 1'b0;
      v.fail     = 1'b1;
      v.quar     = 1'b1;
    end else begin
      v.acc = 1'b1;
    end
    return v;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  verdict_t open_q;
  verdict_t verdict0;
  verdict_t verdict1;
  look_t    base1;
  logic     end0;
  logic     end1;
  logic     commit0;
  logic     commit1;
  logic     fail0;
  logic     fail1;
  logic     accept0;  // commit0 and fail0 before the function reset
  logic     reject0;

  // Lane 0 is a new completion or the end of the open one. Lane 1 sees the
  // effect of lane 0 when both carry the same tag, and sees lane 0 rolled
  // back when lane 0 is nullified or malformed. Lane 1 takes lane 0's result
  // before the function reset gate, because nothing of lane 1 leaves during
  // the reset and the reset port's input budget leaves no time for the judge
  // behind it.
  always_comb begin
    verdict0 = lane_q[0].sop ? judge(lane_q[0].hdr, lane_q[0].pre, look_q[0]) : open_q;
    end0 = lane_q[0].valid && lane_q[0].eop && !lane_q[0].nullified;
    accept0 = end0 && !lane_q[0].malformed && verdict0.acc;
    reject0 = end0 && (verdict0.fail || (lane_q[0].malformed && verdict0.matched));
    commit0 = accept0 && !fn_reset_i;
    fail0 = reject0 && !fn_reset_i;

    base1 = look_q[1];
    if (lane_q[0].valid && lane_q[0].eop && verdict0.tag == lane_q[1].hdr.tag) begin
      if (accept0) begin
        base1.rem   = verdict0.rem_after;
        base1.na    = verdict0.na_after;
        base1.count = verdict0.count_after;
        base1.done  = (verdict0.rem_after == '0);
      end
      if (reject0) begin
        base1.failed = 1'b1;
        base1.quar   = base1.quar | verdict0.quar | lane_q[0].malformed;
      end
    end
    verdict1 = judge(lane_q[1].hdr, lane_q[1].pre, base1);
    end1    = lane_q[1].valid && lane_q[1].eop && !lane_q[1].nullified;
    commit1 = end1 && !lane_q[1].malformed && verdict1.acc && !fn_reset_i;
    fail1   = end1 && (verdict1.fail || (lane_q[1].malformed && verdict1.matched)) && !fn_reset_i;
  end

  // TAG UPDATES
  always_comb begin
    verdict_t v     [Lanes];
    logic     commit[Lanes];
    logic     fail  [Lanes];
    v[0]      = verdict0;
    v[1]      = verdict1;
    commit[0] = commit0;
    commit[1] = commit1;
    fail[0]   = fail0;
    fail[1]   = fail1;
    for (int lane = 0; lane < Lanes; lane++) begin
      upd_valid_c[lane]  = commit[lane] || fail[lane];
      upd_tag_c[lane]    = v[lane].tag;
      upd_commit_c[lane] = commit[lane];
      upd_fail_c[lane]   = fail[lane];
      upd_quar_c[lane]   = fail[lane] && (v[lane].quar || lane_q[lane].malformed);
      upd_rem_c[lane]    = v[lane].rem_after;
      upd_na_c[lane]     = v[lane].na_after;
      upd_count_c[lane]  = v[lane].count_after;
      upd_ro_c[lane]     = lane_q[lane].hdr.attr[1];
    end
  end

  // The table takes the updates a cycle later, which keeps the checks off its
  // per-tag write enables. The lookup merges both the registered updates and
  // those of this cycle. Posted requests that committed up to the end beat
  // are counted in the cycle after it, which is this one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_o <= '0;
    end else begin
      upd_valid_o <= upd_valid_c;
    end
  end

  always_ff @(posedge clk) begin
    upd_tag_o    <= upd_tag_c;
    upd_commit_o <= upd_commit_c;
    upd_fail_o   <= upd_fail_c;
    upd_quar_o   <= upd_quar_c;
    upd_rem_o    <= upd_rem_c;
    upd_na_o     <= upd_na_c;
    upd_count_o  <= upd_count_c;
    upd_ro_o     <= upd_ro_c;
    stamp_o      <= in_rcv_count_q;
  end

  // OPEN COMPLETION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (fn_reset_i) begin
      open_q <= '0;
    end else begin
      if (lane_q[1].valid && !lane_q[1].eop) begin
        open_q <= verdict1;
      end else if (lane_q[0].valid && lane_q[0].sop && !lane_q[0].eop) begin
        open_q <= verdict0;
      end
    end
  end

  // STAGE 2 REGISTERS: APPEND CONTROL AND EVENTS
  logic [Lanes-1:0] app_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app_en_q   <= '0;
      app_sop_o  <= '0;
      app_eop_o  <= '0;
      app_drop_o <= '0;
      err_o      <= '0;
    end else begin
      app_en_q[0] <= lane_q[0].valid && verdict0.acc && !fn_reset_i;
      app_en_q[1] <= lane_q[1].valid && verdict1.acc && !fn_reset_i;
      for (int lane = 0; lane < Lanes; lane++) begin
        app_sop_o[lane]  <= lane_q[lane].sop;
        app_eop_o[lane]  <= lane_q[lane].eop;
        app_drop_o[lane] <= lane_q[lane].eop && (lane_q[lane].nullified || lane_q[lane].malformed);
      end
      // A completion judged during a function reset raises no event. Its
      // lookup may lack the commit of an earlier part that the reset dropped.
      err_o[0].valid <= end0 && !lane_q[0].malformed && verdict0.evt && !fn_reset_i;
      err_o[1].valid <= end1 && !lane_q[1].malformed && verdict1.evt && !fn_reset_i;
      err_o[0].etype <= verdict0.etype;
      err_o[1].etype <= verdict1.etype;
      err_o[0].advisory_ok <= verdict0.advisory;
      err_o[1].advisory_ok <= verdict1.advisory;
      for (int lane = 0; lane < Lanes; lane++) begin
        err_o[lane].has_hdr <= 1'b1;
        err_o[lane].hdr     <= lane_q[lane].hdr.raw;
      end
    end
  end

  always_ff @(posedge clk) begin
    app_data_o <= data_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      app_first_o[lane] <= lane_q[lane].pay_first;
      app_cnt_o[lane]   <= lane_q[lane].pay_cnt;
      app_tag_o[lane]   <= lane_q[lane].hdr.tag;
      app_start_o[lane] <= lane_q[lane].hdr.lower_addr[5:2];
    end
  end

  assign app_en_o = app_en_q & {Lanes{!fn_reset_i}};

  // ASSERTIONS
`ifndef SYNTHESIS
  lane1_starts :
  assert property (@(posedge clk) disable iff (!rst_n) lane_q[1].valid |-> lane_q[1].sop);
  lane1_after_lane0_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_q[1].valid && lane_q[0].valid |-> lane_q[0].eop);
  commit_in_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit0 |-> verdict0.rem_after <= look_q[0].rem || !lane_q[0].sop);
  commit_live :
  assert property (@(posedge clk) disable iff (!rst_n) commit1 |-> base1.live);
`endif

endmodule
