// Reset check of hnt_top from an unknown start, for the gate-level netlist.
module hnt_gate_reset_tb;
  import hnt_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned LinkDownCycles = 16;
  localparam int unsigned LinkUpCycles = 16;

  // CLOCK
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  `include "hnt_tb_ports.svh"

  hnt_top u_dut (.*);

  // CONTROL OUTPUTS
  // Data outputs are qualified by these and may stay unknown.
  typedef struct packed {
    logic                   tx_valid;
    logic [Lanes-1:0]       tx_sop;
    logic [Lanes-1:0]       tx_eop;
    hnt_fc_cnt_t            fc_alloc;
    logic                   fc_update_req;
    logic                   cfg_ack;
    logic [NumErrTypes-1:0] err_event;
    logic [NumErrTypes-1:0] err_advisory;
    logic                   hdr_log_valid;
    logic                   tx_pending;
    logic                   tgt_p_valid;
    logic                   tgt_np_valid;
    logic                   tgt_rsp_ready;
    logic                   dma_wr_req_ready;
    logic                   dma_wr_data_ready;
    logic                   dma_wr_done_valid;
    logic                   dma_rd_req_ready;
    logic                   dma_rd_valid;
    logic                   msg_tx_ready;
    logic                   msg_rx_valid;
  } control_t;

  control_t control;

  assign control = '{
          tx_valid: tx_valid,
          tx_sop: tx_sop,
          tx_eop: tx_eop,
          fc_alloc: fc_alloc,
          fc_update_req: fc_update_req,
          cfg_ack: cfg_ack,
          err_event: err_event,
          err_advisory: err_advisory,
          hdr_log_valid: hdr_log_valid,
          tx_pending: tx_pending,
          tgt_p_valid: tgt_p_valid,
          tgt_np_valid: tgt_np_valid,
          tgt_rsp_ready: tgt_rsp_ready,
          dma_wr_req_ready: dma_wr_req_ready,
          dma_wr_data_ready: dma_wr_data_ready,
          dma_wr_done_valid: dma_wr_done_valid,
          dma_rd_req_ready: dma_rd_req_ready,
          dma_rd_valid: dma_rd_valid,
          msg_tx_ready: msg_tx_ready,
          msg_rx_valid: msg_rx_valid
      };

  int unsigned checked;
  int unsigned unknown;

  task automatic check_known(string phase);
    checked++;
    if ($isunknown(control)) begin
      unknown++;
      $error("%s: control outputs unknown: %b", phase, control);
    end
  endtask

  // STIMULUS
  // Every input is held at a known idle value, and only the reset and the
  // link state move.
  initial begin
    rst_n             = 1'b0;
    rx_valid          = 1'b0;
    rx_data           = '0;
    rx_sop            = '0;
    rx_eop            = '0;
    rx_eop_dw         = '0;
    rx_discard        = '0;
    tx_wait           = 1'b0;
    fc_link_up        = 1'b0;
    fc_limit          = '0;
    fc_limit_valid    = 1'b0;
    fc_update_ack     = 1'b0;
    cfg_req           = 1'b0;
    cfg               = '0;
    hdr_log_release   = 1'b0;
    tgt_p_ready       = 1'b0;
    tgt_np_ready      = 1'b0;
    tgt_rsp_valid     = 1'b0;
    tgt_rsp           = '0;
    dma_wr_req_valid  = 1'b0;
    dma_wr_req        = '0;
    dma_wr_data_valid = 1'b0;
    dma_wr_data       = '0;
    dma_wr_data_last  = 1'b0;
    dma_rd_req_valid  = 1'b0;
    dma_rd_req        = '0;
    dma_rd_ready      = 1'b0;
    msg_tx_valid      = 1'b0;
    msg_tx            = '0;
    msg_rx_ready      = 1'b0;

    // The reset is asynchronous, so outputs are checked from the first edge
    repeat (ResetCycles) begin
      @(posedge clk);
      #1 check_known("in reset");
    end
    @(negedge clk) rst_n = 1'b1;

    repeat (LinkDownCycles) begin
      @(posedge clk);
      #1 check_known("after reset, link down");
    end
    @(negedge clk) fc_link_up = 1'b1;

    repeat (LinkUpCycles) begin
      @(posedge clk);
      #1 check_known("after reset, link up");
    end

    $display("FIGURE gate_reset_checked_cycles %0d", checked);
    if (unknown == 0 && checked == ResetCycles + LinkDownCycles + LinkUpCycles) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d of %0d cycles had unknown control outputs", unknown, checked);
    end
    $finish;
  end

endmodule
