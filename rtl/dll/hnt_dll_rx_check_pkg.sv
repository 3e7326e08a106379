// Types between the framing and decision stages of the receive check.
package hnt_dll_rx_check_pkg;

  // A lane is classified against NEXT_RCV_SEQ plus 0 to 3, because the
  // decision stage can advance it by two for the beat ahead and by one more
  // for lane 0 of the beat itself.
  localparam int unsigned SeqOffsets = 4;

  // One lane after framing, as the decision stage needs it
  typedef struct packed {
    logic                         tlp_end;     // a delivered TLP ends here
    logic                         dropped;     // ended bad by the PHY, or no DW before the LCRC
    logic                         crc_ok;
    logic [SeqOffsets-1:0]        in_order;    // seq is NEXT_RCV_SEQ + offset
    logic [SeqOffsets-1:0]        duplicate;   // seq 1 to 2,048 before it
    hnt_dll_pkg::hnt_dll_tlp_cr_t credits;
    logic                         tl_present;  // lane shown to the TL
    logic                         tl_sop;
    logic                         tl_eop;
    logic [2:0]                   tl_eop_dw;
  } hnt_dll_rx_frame_lane_t;

  typedef struct packed {
    logic valid;
    hnt_dll_rx_frame_lane_t [hnt_dll_pkg::DllLanes-1:0] lane;
    logic lane0_for_lane1;  // lane 0 is the TL end of lane 1's TLP
    logic patch_held;  // lane 0 ends the held TLP
    logic pending;  // lane 1 may still become a TL end
  } hnt_dll_rx_frame_t;

endpackage
