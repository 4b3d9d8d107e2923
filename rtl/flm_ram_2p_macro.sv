// One IHP SG13G2 two-port SRAM macro of the requested size, port A writing and port B reading.
module flm_ram_2p_macro #(
  parameter  int unsigned Depth = 256,
  parameter  int unsigned Width = 32,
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

  logic [Width-1:0] unused_dout;

  // The macro's delay selects must be tied high, and its BIST ports are unused.
  `define FLM_RAM_2P_MACRO(NAME) \
  NAME u_sram ( \
    .A_CLK      (clk_i), \
    .A_MEN      (we_i), \
    .A_WEN      (1'b1), \
    .A_REN      (1'b0), \
    .A_ADDR     (waddr_i), \
    .A_DIN      (wdata_i), \
    .A_DLY      (1'b1), \
    .A_DOUT     (unused_dout), \
    .A_BM       ({Width{1'b1}}), \
    .A_BIST_CLK (1'b0), \
    .A_BIST_EN  (1'b0), \
    .A_BIST_MEN (1'b0), \
    .A_BIST_WEN (1'b0), \
    .A_BIST_REN (1'b0), \
    .A_BIST_ADDR({AddrW{1'b0}}), \
    .A_BIST_DIN ({Width{1'b0}}), \
    .A_BIST_BM  ({Width{1'b0}}), \
    .B_CLK      (clk_i), \
    .B_MEN      (re_i), \
    .B_WEN      (1'b0), \
    .B_REN      (1'b1), \
    .B_ADDR     (raddr_i), \
    .B_DIN      ({Width{1'b0}}), \
    .B_DLY      (1'b1), \
    .B_DOUT     (rdata_o), \
    .B_BM       ({Width{1'b0}}), \
    .B_BIST_CLK (1'b0), \
    .B_BIST_EN  (1'b0), \
    .B_BIST_MEN (1'b0), \
    .B_BIST_WEN (1'b0), \
    .B_BIST_REN (1'b0), \
    .B_BIST_ADDR({AddrW{1'b0}}), \
    .B_BIST_DIN ({Width{1'b0}}), \
    .B_BIST_BM  ({Width{1'b0}}) \
  );

  // SIZE SELECTION
  if (Depth == 256 && Width == 32) begin : gen_256x32
    `FLM_RAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
  end else if (Depth == 256 && Width == 16) begin : gen_256x16
    `FLM_RAM_2P_MACRO(RM_IHPSG13_2P_256x16_c2_bm_bist)
  end else if (Depth == 256 && Width == 8) begin : gen_256x8
    `FLM_RAM_2P_MACRO(RM_IHPSG13_2P_256x8_c2_bm_bist)
  end else if (Depth == 512 && Width == 32) begin : gen_512x32
    `FLM_RAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
  end else if (Depth == 512 && Width == 16) begin : gen_512x16
    `FLM_RAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
  end else if (Depth == 512 && Width == 8) begin : gen_512x8
    `FLM_RAM_2P_MACRO(RM_IHPSG13_2P_512x8_c2_bm_bist)
  end else if (Depth == 1024 && Width == 32) begin : gen_1024x32
    `FLM_RAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
  end else if (Depth == 1024 && Width == 16) begin : gen_1024x16
    `FLM_RAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
  end else begin : gen_unsupported
    $error("flm_ram_2p_macro: no macro of %0d x %0d", Depth, Width);
  end

  `undef FLM_RAM_2P_MACRO

endmodule
