// RAM with one read and one write port and registered read data.
module flm_ram_1r1w #(
  parameter  int unsigned Depth = 128,
  parameter  int unsigned Width = 72,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             re_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [Width-1:0] rdata_o,
  input  logic             we_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [Width-1:0] wdata_i
);

`ifdef FLM_SRAM_MACROS

  // MACRO TILES
  // Port A of each two-port macro writes and port B reads. Tiles are 32 bits
  // wide, and the remainder is covered by 16 and 8 bit macros (16 bits at the
  // 1024 depth, which has no 8 bit macro).
  localparam int unsigned MacroDepth = Depth <= 256 ? 256 : Depth <= 512 ? 512 : 1024;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned WideW = 32;
  localparam int unsigned Grain = MacroDepth == 1024 ? 16 : 8;
  localparam int unsigned TailW = ((Width % WideW) + Grain - 1) / Grain * Grain;
  localparam int unsigned NumWide = Width / WideW + (TailW == WideW ? 1 : 0);
  localparam int unsigned Tail16 = TailW & 16;
  localparam int unsigned Tail8 = TailW & 8;
  localparam int unsigned Offset16 = NumWide * WideW;
  localparam int unsigned Offset8 = Offset16 + Tail16;
  localparam int unsigned PadW = Offset8 + Tail8;

  logic [MacroAddrW-1:0] macro_raddr;
  logic [MacroAddrW-1:0] macro_waddr;
  logic [PadW-1:0] macro_wdata;
  logic [PadW-1:0] macro_rdata;

  assign macro_raddr = MacroAddrW'(raddr_i);
  assign macro_waddr = MacroAddrW'(waddr_i);
  assign macro_wdata = PadW'(wdata_i);
  assign rdata_o = macro_rdata[Width-1:0];

  for (genvar tile = 0; tile < NumWide; tile++) begin : gen_wide
    flm_ram_2p_macro #(
      .Depth(MacroDepth),
      .Width(WideW)
    ) u_macro (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .raddr_i(macro_raddr),
      .rdata_o(macro_rdata[tile*WideW+:WideW]),
      .we_i   (we_i),
      .waddr_i(macro_waddr),
      .wdata_i(macro_wdata[tile*WideW+:WideW])
    );
  end

  if (Tail16 != 0) begin : gen_tail16
    flm_ram_2p_macro #(
      .Depth(MacroDepth),
      .Width(16)
    ) u_macro (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .raddr_i(macro_raddr),
      .rdata_o(macro_rdata[Offset16+:16]),
      .we_i   (we_i),
      .waddr_i(macro_waddr),
      .wdata_i(macro_wdata[Offset16+:16])
    );
  end

  if (Tail8 != 0) begin : gen_tail8
    flm_ram_2p_macro #(
      .Depth(MacroDepth),
      .Width(8)
    ) u_macro (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .raddr_i(macro_raddr),
      .rdata_o(macro_rdata[Offset8+:8]),
      .we_i   (we_i),
      .waddr_i(macro_waddr),
      .wdata_i(macro_wdata[Offset8+:8])
    );
  end

`else

  // SIMULATION MODEL
  logic [Width-1:0] mem[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

`endif

  if (Depth < 2) begin : gen_bad_depth
    $error("flm_ram_1r1w: Depth %0d is below 2", Depth);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_raddr_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth);
  a_waddr_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth);
  a_ctrl_known :
  assert property (@(posedge clk_i) !$isunknown({re_i, we_i}));

  // The macro has no conflict handling, so a read and a write of one address in
  // the same cycle return undefined data. Every user keeps them apart.
  a_no_same_address :
  assert property (@(posedge clk_i) !(re_i && we_i && raddr_i == waddr_i));
`endif

endmodule
