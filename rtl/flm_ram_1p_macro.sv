// One IHP SG13G2 single-port SRAM macro of the requested size.
module flm_ram_1p_macro #(
  parameter  int unsigned Depth = 256,
  parameter  int unsigned Width = 64,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             men_i,
  input  logic             wen_i,
  input  logic             ren_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] din_i,
  output logic [Width-1:0] dout_o
);

  // The macro's delay select must be tied high, and its BIST port is unused.
  `define FLM_RAM_1P_MACRO(NAME) \
  NAME u_sram ( \
    .A_CLK      (clk_i), \
    .A_MEN      (men_i), \
    .A_WEN      (wen_i), \
    .A_REN      (ren_i), \
    .A_ADDR     (addr_i), \
    .A_DIN      (din_i), \
    .A_DLY      (1'b1), \
    .A_DOUT     (dout_o), \
    .A_BM       ({Width{1'b1}}), \
    .A_BIST_CLK (1'b0), \
    .A_BIST_EN  (1'b0), \
    .A_BIST_MEN (1'b0), \
    .A_BIST_WEN (1'b0), \
    .A_BIST_REN (1'b0), \
    .A_BIST_ADDR({AddrW{1'b0}}), \
    .A_BIST_DIN ({Width{1'b0}}), \
    .A_BIST_BM  ({Width{1'b0}}) \
  );

  // SIZE SELECTION
  if (Depth == 64 && Width == 64) begin : gen_64x64
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
  end else if (Depth == 256 && Width == 64) begin : gen_256x64
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (Depth == 256 && Width == 32) begin : gen_256x32
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
  end else if (Depth == 256 && Width == 16) begin : gen_256x16
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
  end else if (Depth == 256 && Width == 8) begin : gen_256x8
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist)
  end else if (Depth == 512 && Width == 64) begin : gen_512x64
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (Depth == 512 && Width == 32) begin : gen_512x32
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
  end else if (Depth == 512 && Width == 16) begin : gen_512x16
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
  end else if (Depth == 512 && Width == 8) begin : gen_512x8
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist)
  end else if (Depth == 1024 && Width == 64) begin : gen_1024x64
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (Depth == 1024 && Width == 32) begin : gen_1024x32
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
  end else if (Depth == 1024 && Width == 16) begin : gen_1024x16
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
  end else if (Depth == 1024 && Width == 8) begin : gen_1024x8
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
  end else if (Depth == 2048 && Width == 64) begin : gen_2048x64
    `FLM_RAM_1P_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else begin : gen_unsupported
    $error("flm_ram_1p_macro: no macro of %0d x %0d", Depth, Width);
  end

  `undef FLM_RAM_1P_MACRO

endmodule
