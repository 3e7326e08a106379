// Types shared by the transmit arbiter and its sub-modules.
package hnt_tx_arb_pkg;
  import hnt_pkg::*;

  localparam int unsigned Classes = 4;
  localparam int unsigned ClassW = 2;
  localparam int unsigned BeatCntW = 7;  // stored beats of one TLP, 1..65
  localparam int unsigned LaneW = DataW / Lanes;

  typedef enum logic [ClassW-1:0] {
    ClassP   = 2'd0,
    ClassNp  = 2'd1,
    ClassCpl = 2'd2,
    ClassMsg = 2'd3
  } tx_class_e;

  // Chosen TLP waiting for the output stage
  typedef struct packed {
    tx_class_e             cls;
    logic [BeatCntW-1:0]   beats;
    logic                  last_two;  // final stored beat fills both lanes
    logic [LaneDwIdxW-1:0] eop_dw;    // last DW inside its lane
    logic                  is_read;
    tag_t                  tag;
  } tx_grant_t;

  // Output beat as it waits in the output register
  typedef struct packed {
    beat_t                            data;
    logic [Lanes-1:0]                 sop;
    logic [Lanes-1:0]                 eop;
    logic [Lanes-1:0][LaneDwIdxW-1:0] eop_dw;
    tx_class_e [Lanes-1:0]            lane_class;
    logic [Lanes-1:0]                 read_end;    // a read starts and ends in the lane
    tag_t [Lanes-1:0]                 tag;
  } tx_out_t;

endpackage
