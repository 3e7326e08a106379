// Receive-side LCRC checker as hnt_dll_top instantiates it, for layout as a unit.
module hnt_dll_lcrc_rx
  import hnt_dll_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear_i,
    input  logic             [DllLanes-1:0] in_valid_i,
    input  hnt_dll_rx_lane_t [DllLanes-1:0] in_lane_i,
    output logic             [DllLanes-1:0] out_valid_o,
    output hnt_dll_rx_lane_t [DllLanes-1:0] out_lane_o,
    output logic             [DllLanes-1:0] out_crc_ok_o
);

  hnt_dll_lcrc #(
      .lane_t(hnt_dll_rx_lane_t),
      .Insert(1'b0)
  ) u_lcrc (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_i     (clear_i),
      .in_valid_i  (in_valid_i),
      .in_lane_i   (in_lane_i),
      .out_valid_o (out_valid_o),
      .out_lane_o  (out_lane_o),
      .out_crc_ok_o(out_crc_ok_o)
  );

endmodule
