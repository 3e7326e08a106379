// Producer contract of one transmit queue input: handshake, framing, meta and header.
module hnt_tx_stream_props
  import hnt_pkg::*;
  import hnt_tx_arb_pkg::*;
#(
    parameter bit          Assume = 1'b0,      // constrain the inputs instead of checking them
    parameter tx_class_e   Cls    = ClassP,
    parameter int unsigned MaxDw  = 4 + 128    // longest TLP of the producer
) (
    input logic         clk,
    input logic         rst_n,
    input logic         clear_i,  // producer and queue restart between TLPs
    input logic         withdraw_i = 1'b0,  // a beat not yet taken may be withdrawn
    input logic         valid_i,
    input logic         ready_i,
    input hnt_tx_beat_t beat_i,
    input hnt_tx_meta_t meta_i
);

  localparam int unsigned CountW = TlpDwW + 1;

  // HEADER FIELDS OF THE START BEAT
  logic [7:0]        fmt_type;
  logic [2:0]        fmt;
  logic [4:0]        typ;
  logic              four_dw;
  logic              has_data;
  logic [TlpLenW-1:0] length;
  logic [CountW-1:0] payload_dw;
  logic [CountW-1:0] header_dw;
  logic              hdr_ro;
  tag_t              hdr_tag;
  logic              kind_ok;

  assign fmt_type   = beat_i.data[7:0];
  assign fmt        = fmt_type[7:5];
  assign typ        = fmt_type[4:0];
  assign four_dw    = fmt[0];
  assign has_data   = fmt[1];
  assign length     = {beat_i.data[17:16], beat_i.data[31:24]};
  assign payload_dw = !has_data ? '0 : ((length == '0) ? CountW'(1024) : CountW'(length));
  assign header_dw  = four_dw ? CountW'(4) : CountW'(3);
  assign hdr_ro     = beat_i.data[21];
  assign hdr_tag    = beat_i.data[55:48];

  always_comb begin
    unique case (Cls)
      ClassP:   kind_ok = has_data && !fmt[2] && (typ == TypeMem);
      ClassNp:  kind_ok = !has_data && !fmt[2] && (typ == TypeMem);
      ClassCpl: kind_ok = !fmt[2] && !four_dw && (typ == TypeCpl);
      default:  kind_ok = !fmt[2] && (typ[4:3] == TypeMsgTop) && four_dw;
    endcase
  end

  // Meta of a start beat, as the arbiter reads it
  logic meta_ok;
  logic size_ok;

  assign size_ok = (meta_i.tlp_dw == header_dw + payload_dw) && (meta_i.tlp_dw <= CountW'(MaxDw));
  assign meta_ok = (meta_i.fc_type == ((Cls == ClassNp) ? FcNonPosted
                                       : (Cls == ClassCpl) ? FcCpl : FcPosted))
                   && (meta_i.data_credits == DataCrW'((payload_dw + CountW'(3)) >> 2))
                   && (meta_i.is_read == (Cls == ClassNp))
                   && (meta_i.ro == hdr_ro)
                   && (!meta_i.is_read || (meta_i.tag == hdr_tag));

  // BEATS OF THE OPEN TLP
  logic              xfer;
  logic              open_q;
  logic [CountW-1:0] left_q;  // beats still due after the last one taken
  logic [DwIdxW-1:0] eop_dw_q;
  logic [CountW-1:0] start_beats;
  logic [DwIdxW-1:0] start_eop_dw;

  assign xfer         = valid_i && ready_i;
  assign start_beats  = (meta_i.tlp_dw + CountW'(BeatDw - 1)) >> DwIdxW;
  assign start_eop_dw = DwIdxW'(meta_i.tlp_dw - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      left_q   <= '0;
      eop_dw_q <= '0;
    end else if (clear_i) begin
      open_q <= 1'b0;
      left_q <= '0;
    end else if (xfer) begin
      if (beat_i.sop) begin
        left_q   <= start_beats - 1'b1;
        eop_dw_q <= start_eop_dw;
      end else begin
        left_q <= left_q - 1'b1;
      end
      open_q <= !beat_i.eop;
    end
  end

  logic framing_ok;
  logic length_ok;

  assign framing_ok = (beat_i.sop == !open_q);
  assign length_ok  = beat_i.sop
                      ? (beat_i.eop == (start_beats == CountW'(1)))
                        && (!beat_i.eop || (beat_i.eop_dw == start_eop_dw))
                      : (beat_i.eop == (left_q == CountW'(1)))
                        && (!beat_i.eop || (beat_i.eop_dw == eop_dw_q));

  // HELD WHILE STALLED
  logic         stall_q;
  hnt_tx_beat_t beat_q;
  hnt_tx_meta_t meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= valid_i && !ready_i && !clear_i && !withdraw_i;
    end
  end

  always_ff @(posedge clk) begin
    beat_q <= beat_i;
    meta_q <= meta_i;
  end

  // PROPERTIES
`ifdef FORMAL
  logic held_ok;

  assign held_ok = !stall_q || (valid_i && (beat_i == beat_q) && (meta_i == meta_q));

  if (Assume) begin : g_assume
    held : assume property (@(posedge clk) disable iff (!rst_n || clear_i || withdraw_i) held_ok);
    framing : assume property (@(posedge clk) disable iff (!rst_n || clear_i)
      !valid_i || framing_ok);
    beats : assume property (@(posedge clk) disable iff (!rst_n || clear_i)
      !valid_i || length_ok);
    header : assume property (@(posedge clk) disable iff (!rst_n || clear_i)
      !(valid_i && beat_i.sop) || (kind_ok && size_ok));
    meta : assume property (@(posedge clk) disable iff (!rst_n || clear_i)
      !(valid_i && beat_i.sop) || meta_ok);
  end else begin : g_assert
    held : assert property (@(posedge clk) disable iff (!rst_n || clear_i || withdraw_i) held_ok);
    framing : assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      !valid_i || framing_ok);
    beats : assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      !valid_i || length_ok);
    header : assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      !(valid_i && beat_i.sop) || (kind_ok && size_ok));
    meta : assert property (@(posedge clk) disable iff (!rst_n || clear_i)
      !(valid_i && beat_i.sop) || meta_ok);
  end
`else
  // verilog_format: off
  held :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i || withdraw_i)
    valid_i && !ready_i |=> clear_i || (valid_i && $stable(beat_i) && $stable(meta_i)));
  // verilog_format: on
  framing :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i) valid_i |-> framing_ok);
  beats :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i) valid_i |-> length_ok);
  header :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    valid_i && beat_i.sop |-> kind_ok && size_ok);
  meta :
  assert property (@(posedge clk) disable iff (!rst_n || clear_i)
    valid_i && beat_i.sop |-> meta_ok);
`endif

endmodule
