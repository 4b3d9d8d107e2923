// Layout unit of the reset and input synchronizers of flm_top.
module flm_synchronizers
  import flm_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [CAN_CH-1:0] can_rxd_i,
  input  logic [ IRQ_W-1:0] irq_i,
  output logic              rst_no,
  output logic [CAN_CH-1:0] rxd_sync_o,
  output logic [ IRQ_W-1:0] irq_sync_o
);

  flm_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_no)
  );

  flm_sync #(
    .Width     (CAN_CH),
    .ResetValue({CAN_CH{1'b1}})
  ) u_sync_rxd (
    .clk_i (clk_i),
    .rst_ni(rst_no),
    .d_i   (can_rxd_i),
    .q_o   (rxd_sync_o)
  );

  flm_sync #(
    .Width     (IRQ_W),
    .ResetValue('0)
  ) u_sync_irq (
    .clk_i (clk_i),
    .rst_ni(rst_no),
    .d_i   (irq_i),
    .q_o   (irq_sync_o)
  );

endmodule
