// One-port RAM, one read or one write per cycle, read data next cycle.
module hnt_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256,
    localparam int unsigned Aw = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [   Aw-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned MacroDepth = 64;
  localparam int unsigned DeepMacroDepth = 256;
  localparam int unsigned MacroWidth = 256;
  localparam bit UseMacro = (Depth * Width > 4096) && (Depth <= MacroDepth);
  localparam bit UseDeepMacro = (Depth * Width > 4096) && (Depth > MacroDepth) &&
      (Depth <= DeepMacroDepth);
  localparam int unsigned Tiles = (Width + MacroWidth - 1) / MacroWidth;

`ifdef HNT_MACROS
  localparam bit MacrosOn = 1'b1;
`else
  localparam bit MacrosOn = 1'b0;
`endif

  if (MacrosOn && UseMacro) begin : g_macro
    logic [Tiles*MacroWidth-1:0] wide_wdata;
    logic [Tiles*MacroWidth-1:0] wide_rdata;
    logic [                 5:0] macro_addr;

    assign wide_wdata = {{(Tiles * MacroWidth - Width) {1'b0}}, wdata_i};
    assign macro_addr = 6'(addr_i);
    assign rdata_o    = wide_rdata[Width-1:0];

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wide_wdata[tile*MacroWidth+:MacroWidth]),
          .rd_out (wide_rdata[tile*MacroWidth+:MacroWidth])
      );
    end
  end else if (MacrosOn && UseDeepMacro) begin : g_deep_macro
    logic [Tiles*MacroWidth-1:0] wide_wdata;
    logic [Tiles*MacroWidth-1:0] wide_rdata;
    logic [                 7:0] macro_addr;

    assign wide_wdata = {{(Tiles * MacroWidth - Width) {1'b0}}, wdata_i};
    assign macro_addr = 8'(addr_i);
    assign rdata_o    = wide_rdata[Width-1:0];

    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wide_wdata[tile*MacroWidth+:MacroWidth]),
          .rd_out (wide_rdata[tile*MacroWidth+:MacroWidth])
      );
    end
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
      if (en_i && !we_i) begin
        rdata_o <= mem[addr_i];
      end
    end
  end

endmodule
