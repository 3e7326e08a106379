// Huntite-TL on Huntite-DLL against the link partner model playing the host.
module hnt_dll_loop_tb;
  import hnt_pkg::*;
  import hnt_dll_pkg::*;
  import hnt_dll_tb_pkg::*;

  localparam longint CycleLimit = 60_000;
  localparam logic [15:0] BlockRid = 16'h0100;
  localparam logic [15:0] HostRid = 16'h0008;
  localparam logic [63:0] Bar0Base = 64'h0000_0000_f000_0000;  // 1 MB
  localparam logic [63:0] DmaAddr = 64'h0000_0000_4000_0040;
  localparam int unsigned DmaLen = 256;
  localparam logic [7:0] DmaId = 8'h05;
  localparam logic [31:0] BarOffset = 32'h0000_0100;
  localparam int unsigned BarLenDw = 4;
  localparam logic [7:0] HostTag = 8'h21;

  // CLOCK AND CYCLE COUNT
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // TL TO DLL
  logic                                rx_valid;
  hnt_dll_beat_t                       rx_data;
  logic            [DllLanes-1:0]      rx_sop;
  logic            [DllLanes-1:0]      rx_eop;
  logic            [DllLanes-1:0][2:0] rx_eop_dw;
  logic            [DllLanes-1:0]      rx_discard;
  logic                                tx_valid;
  hnt_dll_beat_t                       tx_data;
  logic            [DllLanes-1:0]      tx_sop;
  logic            [DllLanes-1:0]      tx_eop;
  logic            [DllLanes-1:0][2:0] tx_eop_dw;
  logic                                tx_wait;
  logic                                fc_link_up;
  hnt_dll_fc_cnt_t                     fc_limit;
  logic                                fc_limit_valid;
  hnt_dll_fc_cnt_t                     fc_alloc;
  logic                                fc_update_req;
  logic                                fc_update_ack;

  // PHY
  logic                                              phy_tx_valid;
  hnt_dll_beat_t                                     phy_tx_data;
  logic            [    DllLanes-1:0]                phy_tx_sop;
  logic            [    DllLanes-1:0]                phy_tx_eop;
  logic            [    DllLanes-1:0][          2:0] phy_tx_eop_dw;
  logic            [    DllLanes-1:0]                phy_tx_dllp;
  hnt_dll_seq_t    [    DllLanes-1:0]                phy_tx_seq;
  logic            [    DllLanes-1:0][hnt_dll_pkg::TlpLenW-1:0] phy_tx_len;
  logic                                              phy_tx_ready;
  logic                                              phy_rx_valid;
  hnt_dll_beat_t                                     phy_rx_data;
  logic            [    DllLanes-1:0]                phy_rx_sop;
  logic            [    DllLanes-1:0]                phy_rx_eop;
  logic            [    DllLanes-1:0][          2:0] phy_rx_eop_dw;
  hnt_dll_seq_t    [    DllLanes-1:0]                phy_rx_seq;
  logic            [    DllLanes-1:0]                phy_rx_bad;
  logic            [DllDllpSlots-1:0]                phy_dllp_valid;
  logic            [DllDllpSlots-1:0][   DllDwW-1:0] phy_dllp_data;
  logic            [DllDllpSlots-1:0][         15:0] phy_dllp_crc;
  logic                                              phy_link_up;
  logic                                              phy_recovery;
  logic                                              retrain_req;
  logic                                              dl_up;
  logic                                              dl_active;
  logic                                              dll_cfg_req;
  hnt_dll_cfg_t                                      dll_cfg;
  logic                                              dll_cfg_ack;
  logic            [   NumDllErr-1:0]                dll_err_event;
  hnt_dll_status_t                                   dll_status;

  // TL APPLICATION SIDE
  logic                          tl_cfg_req;
  hnt_cfg_t                      tl_cfg;
  logic                          tl_cfg_ack;
  logic     [NumErrTypes-1:0]    tl_err_event;
  logic     [NumErrTypes-1:0]    tl_err_advisory;
  logic                          hdr_log_valid;
  logic     [127:0]              hdr_log;
  err_e                          hdr_log_type;
  logic                          tx_pending;
  logic                          tgt_p_valid;
  logic                          tgt_p_ready;
  hnt_tgt_req_t                  tgt_p_req;
  logic                          tgt_np_valid;
  logic                          tgt_np_ready;
  hnt_tgt_req_t                  tgt_np_req;
  logic                          tgt_rsp_valid;
  logic                          tgt_rsp_ready;
  hnt_tgt_rsp_t                  tgt_rsp;
  logic                          dma_wr_req_ready;
  logic                          dma_wr_data_ready;
  logic                          dma_wr_done_valid;
  hnt_dma_wr_done_t              dma_wr_done;
  logic                          dma_rd_req_valid;
  logic                          dma_rd_req_ready;
  hnt_dma_rd_req_t               dma_rd_req;
  logic                          dma_rd_valid;
  logic                          dma_rd_ready;
  hnt_dma_rd_data_t              dma_rd;
  logic                          msg_tx_ready;
  logic                          msg_rx_valid;
  hnt_msg_t                      msg_rx;

  hnt_top u_tl (
      .clk              (clk),
      .rst_n            (rst_n),
      .rx_valid         (rx_valid),
      .rx_data          (rx_data),
      .rx_sop           (rx_sop),
      .rx_eop           (rx_eop),
      .rx_eop_dw        (rx_eop_dw),
      .rx_discard       (rx_discard),
      .tx_valid         (tx_valid),
      .tx_data          (tx_data),
      .tx_sop           (tx_sop),
      .tx_eop           (tx_eop),
      .tx_eop_dw        (tx_eop_dw),
      .tx_wait          (tx_wait),
      .fc_link_up       (fc_link_up),
      .fc_limit         (fc_limit),
      .fc_limit_valid   (fc_limit_valid),
      .fc_alloc         (fc_alloc),
      .fc_update_req    (fc_update_req),
      .fc_update_ack    (fc_update_ack),
      .cfg_req          (tl_cfg_req),
      .cfg              (tl_cfg),
      .cfg_ack          (tl_cfg_ack),
      .err_event        (tl_err_event),
      .err_advisory     (tl_err_advisory),
      .hdr_log_valid    (hdr_log_valid),
      .hdr_log          (hdr_log),
      .hdr_log_type     (hdr_log_type),
      .hdr_log_release  (1'b0),
      .tx_pending       (tx_pending),
      .tgt_p_valid      (tgt_p_valid),
      .tgt_p_ready      (tgt_p_ready),
      .tgt_p_req        (tgt_p_req),
      .tgt_np_valid     (tgt_np_valid),
      .tgt_np_ready     (tgt_np_ready),
      .tgt_np_req       (tgt_np_req),
      .tgt_rsp_valid    (tgt_rsp_valid),
      .tgt_rsp_ready    (tgt_rsp_ready),
      .tgt_rsp          (tgt_rsp),
      .dma_wr_req_valid (1'b0),
      .dma_wr_req_ready (dma_wr_req_ready),
      .dma_wr_req       ('0),
      .dma_wr_data_valid(1'b0),
      .dma_wr_data_ready(dma_wr_data_ready),
      .dma_wr_data      ('0),
      .dma_wr_data_last (1'b0),
      .dma_wr_done_valid(dma_wr_done_valid),
      .dma_wr_done      (dma_wr_done),
      .dma_rd_req_valid (dma_rd_req_valid),
      .dma_rd_req_ready (dma_rd_req_ready),
      .dma_rd_req       (dma_rd_req),
      .dma_rd_valid     (dma_rd_valid),
      .dma_rd_ready     (dma_rd_ready),
      .dma_rd           (dma_rd),
      .msg_tx_valid     (1'b0),
      .msg_tx_ready     (msg_tx_ready),
      .msg_tx           ('0),
      .msg_rx_valid     (msg_rx_valid),
      .msg_rx_ready     (1'b1),
      .msg_rx           (msg_rx)
  );

  hnt_dll_top u_dll (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_valid      (rx_valid),
      .rx_data       (rx_data),
      .rx_sop        (rx_sop),
      .rx_eop        (rx_eop),
      .rx_eop_dw     (rx_eop_dw),
      .rx_discard    (rx_discard),
      .tx_valid      (tx_valid),
      .tx_data       (tx_data),
      .tx_sop        (tx_sop),
      .tx_eop        (tx_eop),
      .tx_eop_dw     (tx_eop_dw),
      .tx_wait       (tx_wait),
      .fc_link_up    (fc_link_up),
      .fc_limit      (fc_limit),
      .fc_limit_valid(fc_limit_valid),
      .fc_alloc      (fc_alloc),
      .fc_update_req (fc_update_req),
      .fc_update_ack (fc_update_ack),
      .phy_tx_valid  (phy_tx_valid),
      .phy_tx_data   (phy_tx_data),
      .phy_tx_sop    (phy_tx_sop),
      .phy_tx_eop    (phy_tx_eop),
      .phy_tx_eop_dw (phy_tx_eop_dw),
      .phy_tx_dllp   (phy_tx_dllp),
      .phy_tx_seq    (phy_tx_seq),
      .phy_tx_len    (phy_tx_len),
      .phy_tx_ready  (phy_tx_ready),
      .phy_rx_valid  (phy_rx_valid),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_sop    (phy_rx_sop),
      .phy_rx_eop    (phy_rx_eop),
      .phy_rx_eop_dw (phy_rx_eop_dw),
      .phy_rx_seq    (phy_rx_seq),
      .phy_rx_bad    (phy_rx_bad),
      .phy_dllp_valid(phy_dllp_valid),
      .phy_dllp_data (phy_dllp_data),
      .phy_dllp_crc  (phy_dllp_crc),
      .phy_link_up   (phy_link_up),
      .phy_recovery  (phy_recovery),
      .retrain_req   (retrain_req),
      .dl_up         (dl_up),
      .dl_active     (dl_active),
      .cfg_req       (dll_cfg_req),
      .cfg           (dll_cfg),
      .cfg_ack       (dll_cfg_ack),
      .err_event     (dll_err_event),
      .status        (dll_status)
  );

  // MODELS
  dll_ref     rm;
  dll_link    link;
  dll_partner partner;
  int unsigned errors;

  function automatic void fail(string what);
    errors++;
    $error("%0d: %s", cycle, what);
  endfunction

  // HOST MEMORY
  function automatic logic [7:0] host_byte(logic [63:0] addr);
    return 8'(addr[7:0] * 8'd7 + addr[15:8] + 8'h3c);
  endfunction

  function automatic logic [31:0] bar_dw(logic [63:0] addr);
    return 32'(addr) ^ 32'h5a5a_0f0f;
  endfunction

  // TLP HEADERS
  // Header DWs hold PCIe byte 0 in bits 7:0.
  function automatic logic [31:0] hdr_dw(logic [7:0] b0, logic [7:0] b1, logic [7:0] b2,
                                         logic [7:0] b3);
    return {b3, b2, b1, b0};
  endfunction

  function automatic tb_tlp host_mrd32(logic [31:0] addr, int unsigned len_dw, logic [7:0] tag);
    tb_tlp t;
    int unsigned fc;
    int unsigned data;
    t = new();
    t.dws.push_back(hdr_dw(8'h00, 8'h00, {6'b0, 2'(len_dw >> 8)}, 8'(len_dw)));
    t.dws.push_back(hdr_dw(HostRid[15:8], HostRid[7:0], tag, 8'hff));
    t.dws.push_back(hdr_dw(addr[31:24], addr[23:16], addr[15:8], {addr[7:2], 2'b00}));
    header_credits(t.dws[0], fc, data);
    t.fc = fc;
    t.data_credits = data;
    return t;
  endfunction

  function automatic tb_tlp host_cpld(logic [15:0] requester, logic [7:0] tag,
                                      logic [63:0] addr, int unsigned len_dw,
                                      int unsigned byte_count);
    tb_tlp t;
    int unsigned fc;
    int unsigned data;
    logic [63:0] dw_addr;
    t = new();
    t.dws.push_back(hdr_dw(8'h4a, 8'h00, {6'b0, 2'(len_dw >> 8)}, 8'(len_dw)));
    t.dws.push_back(hdr_dw(HostRid[15:8], HostRid[7:0], {3'b000, 1'b0, 4'(byte_count >> 8)},
                           8'(byte_count)));
    t.dws.push_back(hdr_dw(requester[15:8], requester[7:0], tag, {1'b0, addr[6:0]}));
    dw_addr = {addr[63:2], 2'b00};
    for (int k = 0; k < len_dw; k++) begin
      logic [31:0] dw;
      for (int b = 0; b < 4; b++) dw[8*b+:8] = host_byte(dw_addr + 4 * k + b);
      t.dws.push_back(dw);
    end
    header_credits(t.dws[0], fc, data);
    t.fc = fc;
    t.data_credits = data;
    return t;
  endfunction

  // HOST
  // Answers the block's memory reads with one completion each and checks the
  // completion of its own BAR read.
  int unsigned host_reads_answered;
  int unsigned host_cpl_checked;
  bit          host_read_sent;

  function automatic void host_cycle();
    while (partner.tl_rx_q.size() > 0) begin
      tb_tlp t;
      logic [7:0] fmt_type;
      int unsigned length;
      t = partner.tl_rx_q.pop_front();
      fmt_type = t.dws[0][7:0];
      length = {t.dws[0][17:16], t.dws[0][31:24]};
      if (length == 0) length = 1024;
      if (fmt_type == 8'h00 || fmt_type == 8'h20) begin
        logic [15:0] requester;
        logic [7:0] tag;
        logic [3:0] first_be;
        logic [63:0] addr;
        int unsigned byte_count;
        int unsigned lead;
        requester = {t.dws[1][7:0], t.dws[1][15:8]};
        tag = t.dws[1][23:16];
        first_be = t.dws[1][27:24];
        if (fmt_type == 8'h20) begin
          addr = {t.dws[2][7:0], t.dws[2][15:8], t.dws[2][23:16], t.dws[2][31:24],
                  t.dws[3][7:0], t.dws[3][15:8], t.dws[3][23:16], t.dws[3][31:24]};
        end else begin
          addr = {32'h0, t.dws[2][7:0], t.dws[2][15:8], t.dws[2][23:16], t.dws[2][31:24]};
        end
        addr[1:0] = 2'b00;
        if (requester != BlockRid) fail($sformatf("memory read with requester ID %h", requester));
        lead = first_be[0] ? 0 : first_be[1] ? 1 : first_be[2] ? 2 : 3;
        byte_count = 4 * length - lead;
        if (t.dws[1][31:28] != 4'h0 || length == 1) begin
          logic [3:0] last_be;
          last_be = (length == 1) ? first_be : t.dws[1][31:28];
          byte_count -= last_be[3] ? 0 : last_be[2] ? 1 : last_be[1] ? 2 : 3;
        end
        if (addr + lead < DmaAddr || addr + lead + byte_count > DmaAddr + DmaLen)
          fail($sformatf("memory read at %h of %0d bytes is outside the DMA request", addr + lead,
                         byte_count));
        partner.tl_tx_q.push_back(host_cpld(requester, tag, addr + lead, length, byte_count));
        host_reads_answered++;
      end else if (fmt_type == 8'h4a) begin
        logic [15:0] requester;
        logic [2:0] status;
        int unsigned byte_count;
        requester = {t.dws[2][7:0], t.dws[2][15:8]};
        status = t.dws[1][23:21];
        byte_count = {t.dws[1][19:16], t.dws[1][31:24]};
        if (requester != HostRid || t.dws[2][23:16] != HostTag)
          fail($sformatf("completion for requester %h tag %h", requester, t.dws[2][23:16]));
        if (status != 3'b000) fail($sformatf("completion status %0d", status));
        if (byte_count != 4 * BarLenDw || length != BarLenDw)
          fail($sformatf("completion of %0d DWs, byte count %0d", length, byte_count));
        if (t.dws[2][30:24] != BarOffset[6:0])
          fail($sformatf("completion lower address %h", t.dws[2][30:24]));
        if (t.dws.size() != 3 + BarLenDw) begin
          fail($sformatf("completion of %0d DWs in all", t.dws.size()));
        end else begin
          for (int k = 0; k < BarLenDw; k++) begin
            if (t.dws[3+k] !== bar_dw(Bar0Base + BarOffset + 4 * k))
              fail($sformatf("completion DW %0d is %h, expected %h", k, t.dws[3+k],
                             bar_dw(Bar0Base + BarOffset + 4 * k)));
          end
        end
        host_cpl_checked++;
      end else begin
        fail($sformatf("host got an unexpected TLP, DW 0 %h", t.dws[0]));
      end
    end
  endfunction

  // PHY TRANSMIT MONITOR
  bit          mon_open;
  logic [31:0] mon_dws[$];
  logic [11:0] mon_seq;

  function automatic void phy_tx_monitor();
    if (!phy_link_up) begin
      mon_open = 0;
      return;
    end
    if (!(phy_tx_valid && phy_tx_ready)) return;
    for (int unsigned lane = 0; lane < DllLanes; lane++) begin
      if (phy_tx_dllp[lane]) begin
        link.send_dllp_to_partner(phy_tx_data[256*lane+:32], phy_tx_data[256*lane+32+:16], cycle);
        continue;
      end
      if (phy_tx_sop[lane]) begin
        mon_open = 1;
        mon_dws.delete();
        mon_seq = phy_tx_seq[lane];
      end
      if (!mon_open) continue;
      for (int k = 0; k < (phy_tx_eop[lane] ? phy_tx_eop_dw[lane] + 1 : DllLaneDw); k++) begin
        mon_dws.push_back(phy_tx_data[32*(DllLaneDw*lane+k)+:32]);
      end
      if (phy_tx_eop[lane]) begin
        tb_wire w;
        w = new();
        w.seq = mon_seq;
        w.dws = mon_dws;
        w.tlp = new();
        w.tlp.dws = mon_dws[0:mon_dws.size()-2];
        link.send_tlp_to_partner(w, cycle);
        mon_open = 0;
      end
    end
  endfunction

  // LINK TO PARTNER
  function automatic void partner_deliver();
    while (link.to_partner_dllp.size() > 0 && link.to_partner_dllp[0].due <= cycle) begin
      dllp_item_t d;
      d = link.to_partner_dllp.pop_front();
      partner.rx_dllp(d.body, d.crc == dllp_crc(d.body));
    end
    while (link.to_partner_tlp.size() > 0 && link.to_partner_tlp[0].due <= cycle) begin
      partner.rx_tlp(link.to_partner_tlp.pop_front());
    end
  endfunction

  // PHY RECEIVE DRIVER
  tb_wire      rx_cur;
  int unsigned rx_off;

  function automatic void phy_rx_drive();
    hnt_dll_beat_t data;
    logic [1:0] sop;
    logic [1:0] eop;
    logic [1:0][2:0] eop_dw;
    logic [1:0][11:0] seq;
    logic [7:0] valid;
    logic [7:0][31:0] dllp_data;
    logic [7:0][15:0] dllp_crc_bits;
    int unsigned slot;
    bit any;
    any = 0;
    data = '0;
    sop = '0;
    eop = '0;
    eop_dw = '0;
    seq = '0;
    if (phy_link_up) begin
      for (int unsigned lane = 0; lane < DllLanes; lane++) begin
        if (rx_cur == null && link.to_dut_tlp.size() > 0 && link.to_dut_tlp[0].due <= cycle) begin
          rx_cur = link.to_dut_tlp.pop_front();
          rx_off = 0;
          sop[lane] = 1'b1;
          seq[lane] = rx_cur.seq;
        end
        if (rx_cur == null) continue;
        any = 1;
        for (int k = 0; k < DllLaneDw && rx_off < rx_cur.dws.size(); k++) begin
          data[32*(DllLaneDw*lane+k)+:32] = rx_cur.dws[rx_off];
          rx_off++;
          if (rx_off == rx_cur.dws.size()) begin
            eop[lane] = 1'b1;
            eop_dw[lane] = 3'(k);
          end
        end
        if (eop[lane]) rx_cur = null;
      end
    end
    phy_rx_valid <= any;
    phy_rx_data <= data;
    phy_rx_sop <= sop;
    phy_rx_eop <= eop;
    phy_rx_eop_dw <= eop_dw;
    phy_rx_seq <= seq;
    phy_rx_bad <= '0;

    valid = '0;
    dllp_data = '0;
    dllp_crc_bits = '0;
    slot = 0;
    while (phy_link_up && slot < DllDllpSlots && link.to_dut_dllp.size() > 0 &&
           link.to_dut_dllp[0].due <= cycle) begin
      dllp_item_t d;
      d = link.to_dut_dllp.pop_front();
      valid[slot] = 1'b1;
      dllp_data[slot] = d.body;
      dllp_crc_bits[slot] = d.crc;
      slot++;
    end
    phy_dllp_valid <= valid;
    phy_dllp_data <= dllp_data;
    phy_dllp_crc <= dllp_crc_bits;
  endfunction

  // ONE CYCLE OF THE LINK
  bit link_running;

  always @(posedge clk) begin
    if (link_running) begin
      phy_tx_monitor();
      partner_deliver();
      partner.step(cycle);
      host_cycle();
      phy_rx_drive();
    end
  end

  // APPLICATION: TARGET
  // BAR reads are answered one beat per 16 DWs, in request order.
  hnt_tgt_req_t np_q[$];
  int unsigned  np_beat;
  int unsigned  bar_reads;

  always @(posedge clk) begin
    if (!rst_n) begin
      np_q.delete();
      np_beat = 0;
      tgt_rsp_valid <= 1'b0;
    end else begin
      if (tgt_np_valid && tgt_np_ready) begin
        if (tgt_np_req.op != TgtMemRd || tgt_np_req.bar_id != 0)
          fail($sformatf("target request op %0d BAR %0d", tgt_np_req.op, tgt_np_req.bar_id));
        if (tgt_np_req.len_dw != BarLenDw)
          fail($sformatf("target read of %0d DWs", tgt_np_req.len_dw));
        np_q.push_back(tgt_np_req);
        bar_reads++;
      end
      if (tgt_rsp_valid && tgt_rsp_ready) begin
        np_beat++;
        if (np_beat * 16 >= np_q[0].len_dw) begin
          void'(np_q.pop_front());
          np_beat = 0;
        end
      end
      if (np_q.size() > 0) begin
        hnt_tgt_rsp_t rsp;
        rsp = '0;
        for (int k = 0; k < 16; k++) begin
          logic [63:0] addr;
          addr = np_q[0].addr + 4 * (16 * np_beat + k);
          if (16 * np_beat + k < np_q[0].len_dw) rsp.data[32*k+:32] = bar_dw(addr);
        end
        rsp.status = TgtOk;
        rsp.last = (np_beat + 1) * 16 >= np_q[0].len_dw;
        tgt_rsp <= rsp;
        tgt_rsp_valid <= 1'b1;
      end else begin
        tgt_rsp_valid <= 1'b0;
      end
    end
  end

  assign tgt_np_ready = 1'b1;
  assign tgt_p_ready = 1'b1;

  // APPLICATION: DMA READ DATA
  int unsigned dma_beats;
  bit          dma_done;

  assign dma_rd_ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && dma_rd_valid && dma_rd_ready) begin
      logic [63:0] base;
      base = {DmaAddr[63:6], 6'b0} + 64 * dma_beats;
      if (dma_rd.id != DmaId || dma_rd.stream != 0) fail("DMA read beat of another request");
      if (dma_rd.err) fail($sformatf("DMA read beat %0d has err", dma_beats));
      if (dma_rd.first != (dma_beats == 0)) fail($sformatf("DMA read beat %0d first %b", dma_beats,
                                                           dma_rd.first));
      for (int b = 0; b < 64; b++) begin
        bit in_request;
        in_request = (base + b >= DmaAddr) && (base + b < DmaAddr + DmaLen);
        if (dma_rd.be[b] != in_request) begin
          fail($sformatf("DMA read beat %0d byte %0d enable %b", dma_beats, b, dma_rd.be[b]));
          break;
        end
        if (in_request && dma_rd.data[8*b+:8] !== host_byte(base + b)) begin
          fail($sformatf("DMA read beat %0d byte %0d is %h, expected %h", dma_beats, b,
                         dma_rd.data[8*b+:8], host_byte(base + b)));
          break;
        end
      end
      dma_beats++;
      if (dma_rd.last) begin
        dma_done = 1;
        if (dma_beats != (DmaAddr % 64 + DmaLen + 63) / 64)
          fail($sformatf("DMA read of %0d beats", dma_beats));
      end
    end
  end

  // ERROR EVENTS
  always @(posedge clk) begin
    if (rst_n && link_running) begin
      if (dll_err_event != 0) fail($sformatf("DLL error event %b", dll_err_event));
      if (tl_err_event != 0) fail($sformatf("TL error event %b", tl_err_event));
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      $display("watchdog: %0d cycles, DMA beats %0d, host reads answered %0d, completions %0d",
               cycle, dma_beats, host_reads_answered, host_cpl_checked);
      $fatal(1, "watchdog expired");
    end
  end

  // CONFIGURATION
  task automatic configure();
    tl_cfg = '0;
    tl_cfg.requester_id = BlockRid;
    tl_cfg.mps = Size256;
    tl_cfg.mrrs = Size512;
    tl_cfg.rcb_128 = 1'b0;
    tl_cfg.ext_tag_en = 1'b1;
    tl_cfg.bme = 1'b1;
    tl_cfg.mse = 1'b1;
    tl_cfg.bar[0].base = Bar0Base;
    tl_cfg.bar[0].size_log2 = 6'd20;
    tl_cfg.cpl_timeout_dis = 1'b1;
    tl_cfg.cor_err_en = 1'b1;
    tl_cfg.nonfatal_err_en = 1'b1;
    tl_cfg.fatal_err_en = 1'b1;
    dll_cfg = '0;
    dll_cfg.feature_en = 1'b1;
    dll_cfg.scaled_fc_en = 1'b1;
    dll_cfg.mps = 3'd1;
    dll_cfg.acknak_limit = 16'd60;
    dll_cfg.replay_limit = 16'd3000;
    dll_cfg.fc_update_limit = 16'd800;
    dll_cfg.initfc_limit = 16'd40;
    fork
      begin
        tl_cfg_req <= 1'b1;
        do @(posedge clk); while (!tl_cfg_ack);
        tl_cfg_req <= 1'b0;
      end
      begin
        dll_cfg_req <= 1'b1;
        do @(posedge clk); while (!dll_cfg_ack);
        dll_cfg_req <= 1'b0;
      end
    join
  endtask

  // TEST
  initial begin
    errors = 0;
    rm = new();
    rm.new_epoch();
    link = new();
    link.latency_min = 4;
    link.latency_max = 10;
    partner = new(link, rm);
    // reset from a falling edge, so that it reaches every flop before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    link_running = 0;
    phy_link_up = 1'b0;
    phy_recovery = 1'b0;
    phy_tx_ready = 1'b1;
    phy_rx_valid = 1'b0;
    phy_rx_data = '0;
    phy_rx_sop = '0;
    phy_rx_eop = '0;
    phy_rx_eop_dw = '0;
    phy_rx_seq = '0;
    phy_rx_bad = '0;
    phy_dllp_valid = '0;
    phy_dllp_data = '0;
    phy_dllp_crc = '0;
    tl_cfg_req = 1'b0;
    dll_cfg_req = 1'b0;
    tl_cfg = '0;
    dll_cfg = '0;
    dma_rd_req_valid = 1'b0;
    dma_rd_req = '0;
    tgt_rsp = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    configure();

    // Link up
    @(posedge clk);
    phy_link_up <= 1'b1;
    partner.link_up();
    link_running = 1;
    do @(posedge clk); while (!(fc_link_up && dl_active));
    $display("%0d: link active", cycle);

    // DMA read from the block, and the host's BAR read
    dma_rd_req.addr <= DmaAddr;
    dma_rd_req.len <= 17'(DmaLen);
    dma_rd_req.stream <= '0;
    dma_rd_req.id <= DmaId;
    dma_rd_req.ro <= 1'b0;
    dma_rd_req.ns <= 1'b0;
    dma_rd_req_valid <= 1'b1;
    do @(posedge clk); while (!dma_rd_req_ready);
    dma_rd_req_valid <= 1'b0;
    partner.tl_tx_q.push_back(host_mrd32(32'(Bar0Base) + BarOffset, BarLenDw, HostTag));
    host_read_sent = 1;

    wait (dma_done && host_cpl_checked > 0);
    repeat (400) @(posedge clk);

    $display("host answered %0d reads, checked %0d completions; %0d DMA beats; %0d BAR reads",
             host_reads_answered, host_cpl_checked, dma_beats, bar_reads);
    if (host_reads_answered < 1 || host_cpl_checked != 1 || bar_reads != 1)
      fail("the DMA read or the BAR read did not loop exactly once");
    if (partner.errors != 0 || rm.errors != 0)
      fail($sformatf("partner %0d and reference %0d errors", partner.errors, rm.errors));
    if (partner.replay_buf.size() != 0) fail("partner TLPs left unacknowledged");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
