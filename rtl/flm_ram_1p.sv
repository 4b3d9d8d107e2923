// Single-port RAM with registered read data.
module flm_ram_1p #(
  parameter int unsigned Depth = 128,
  parameter int unsigned Width = 72,
  parameter bit HeldInputs = 1'b0,  // address and data come from flops without reset
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             en_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

`ifdef FLM_SRAM_MACROS

  // MACRO TILES
  // Tiles are 64 bits wide, and the remainder is rounded up to bytes and
  // covered by 32, 16 and 8 bit macros where the depth has them.
  localparam int unsigned MacroDepth = Depth <= 64 ? 64 : Depth <= 256 ? 256 :
      Depth <= 512 ? 512 : Depth <= 1024 ? 1024 : 2048;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned WideW = 64;
  localparam int unsigned NumWide = Width / WideW;
  localparam int unsigned TailW = ((Width % WideW) + 7) / 8 * 8;
  localparam bit NarrowTail = MacroDepth inside {256, 512, 1024};
  localparam int unsigned Tail32 = NarrowTail ? (TailW & 32) : 0;
  localparam int unsigned Tail16 = NarrowTail ? (TailW & 16) : 0;
  localparam int unsigned Tail8 = NarrowTail ? (TailW & 8) : 0;
  localparam int unsigned Tail64 = (!NarrowTail && TailW != 0) ? WideW : 0;
  localparam int unsigned Offset32 = NumWide * WideW;
  localparam int unsigned Offset16 = Offset32 + Tail32;
  localparam int unsigned Offset8 = Offset16 + Tail16;
  localparam int unsigned Offset64 = Offset8 + Tail8;
  localparam int unsigned PadW = Offset64 + Tail64;

  logic [MacroAddrW-1:0] macro_addr;
  logic [PadW-1:0] macro_wdata;
  logic [PadW-1:0] macro_rdata;
  logic macro_ren;

  assign macro_addr = MacroAddrW'(addr_i);
  assign macro_wdata = PadW'(wdata_i);
  assign macro_ren = en_i & ~we_i;
  assign rdata_o = macro_rdata[Width-1:0];

  for (genvar tile = 0; tile < NumWide; tile++) begin : gen_wide
    flm_ram_1p_macro #(
      .Depth(MacroDepth),
      .Width(WideW)
    ) u_macro (
      .clk_i (clk_i),
      .men_i (en_i),
      .wen_i (we_i),
      .ren_i (macro_ren),
      .addr_i(macro_addr),
      .din_i (macro_wdata[tile*WideW+:WideW]),
      .dout_o(macro_rdata[tile*WideW+:WideW])
    );
  end

  if (Tail32 != 0) begin : gen_tail32
    flm_ram_1p_macro #(
      .Depth(MacroDepth),
      .Width(32)
    ) u_macro (
      .clk_i (clk_i),
      .men_i (en_i),
      .wen_i (we_i),
      .ren_i (macro_ren),
      .addr_i(macro_addr),
      .din_i (macro_wdata[Offset32+:32]),
      .dout_o(macro_rdata[Offset32+:32])
    );
  end

  if (Tail16 != 0) begin : gen_tail16
    flm_ram_1p_macro #(
      .Depth(MacroDepth),
      .Width(16)
    ) u_macro (
      .clk_i (clk_i),
      .men_i (en_i),
      .wen_i (we_i),
      .ren_i (macro_ren),
      .addr_i(macro_addr),
      .din_i (macro_wdata[Offset16+:16]),
      .dout_o(macro_rdata[Offset16+:16])
    );
  end

  if (Tail8 != 0) begin : gen_tail8
    flm_ram_1p_macro #(
      .Depth(MacroDepth),
      .Width(8)
    ) u_macro (
      .clk_i (clk_i),
      .men_i (en_i),
      .wen_i (we_i),
      .ren_i (macro_ren),
      .addr_i(macro_addr),
      .din_i (macro_wdata[Offset8+:8]),
      .dout_o(macro_rdata[Offset8+:8])
    );
  end

  if (Tail64 != 0) begin : gen_tail64
    flm_ram_1p_macro #(
      .Depth(MacroDepth),
      .Width(WideW)
    ) u_macro (
      .clk_i (clk_i),
      .men_i (en_i),
      .wen_i (we_i),
      .ren_i (macro_ren),
      .addr_i(macro_addr),
      .din_i (macro_wdata[Offset64+:WideW]),
      .dout_o(macro_rdata[Offset64+:WideW])
    );
  end

`else

  // SIMULATION MODEL
  logic [Width-1:0] mem[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem[addr_i] <= wdata_i;
    end
    if (en_i && !we_i) begin
      rdata_q <= mem[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  // INPUT TIMING CHECK
  // Inputs from flops change only in the clock's high phase after a rising edge. A
  // change in the low phase comes from an asynchronous reset or from logic, and a macro
  // would see it inside its setup window.
`ifndef SYNTHESIS
  if (HeldInputs) begin : gen_held_check
    logic [AddrW-1:0] addr_low;
    logic [Width-1:0] wdata_low;
    bit low_seen;  // no low phase before the first rising edge

    initial low_seen = 1'b0;

    always @(negedge clk_i) begin
      addr_low  <= addr_i;
      wdata_low <= wdata_i;
      low_seen  <= 1'b1;
    end

    a_inputs_after_edge :
    assert property (@(posedge clk_i) low_seen |-> addr_i == addr_low && wdata_i == wdata_low);
  end
`endif

`endif

  if (Depth < 2) begin : gen_bad_depth
    $error("flm_ram_1p: Depth %0d is below 2", Depth);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < Depth);
  a_ctrl_known :
  assert property (@(posedge clk_i) !$isunknown({en_i, we_i}));
`endif

endmodule
