// Layout top of the reduced size, with the ports of flm_top.
module flm_top_reduced
  import flm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // MAIN HALF
  output logic                   main_rst_no,
  input  axi_req_t               main_axi_req_i,
  output axi_rsp_t               main_axi_rsp_o,
  input  tcm_req_t               main_tcm_req_i,
  output tcm_rsp_t               main_tcm_rsp_o,
  input  retire_t                main_retire_i,
  input  core_stat_t             main_stat_i,
  output core_ctrl_t             main_ctrl_o,
  output logic       [IRQ_W-1:0] main_irq_o,

  // CHECKER HALF
  output logic                   chk_rst_no,
  input  axi_req_t               chk_axi_req_i,
  output axi_rsp_t               chk_axi_rsp_o,
  input  tcm_req_t               chk_tcm_req_i,
  output tcm_rsp_t               chk_tcm_rsp_o,
  input  retire_t                chk_retire_i,
  input  core_stat_t             chk_stat_i,
  output core_ctrl_t             chk_ctrl_o,
  output logic       [IRQ_W-1:0] chk_irq_o,

  // THIRD HALF
  output logic       thd_rst_no,
  input  axi_req_t   thd_axi_req_i,
  input  tcm_req_t   thd_tcm_req_i,
  input  retire_t    thd_retire_i,
  input  core_stat_t thd_stat_i,

  // CAN CONTROLLER COPIES
  input  logic         [CAN_CH-1:0] main_can_tx_i,
  output logic         [CAN_CH-1:0] main_can_rx_o,
  output can_ctl_t                  main_can_ctl_o,
  output can_reg_req_t              main_can_reg_o,
  input  can_reg_rsp_t              main_can_reg_i,
  input  logic         [CAN_CH-1:0] chk_can_tx_i,
  output logic         [CAN_CH-1:0] chk_can_rx_o,
  output can_ctl_t                  chk_can_ctl_o,
  output can_reg_req_t              chk_can_reg_o,
  input  logic         [CAN_CH-1:0] thd_can_tx_i,

  // SYSTEM AXI4 MASTERS
  output axi_req_t axi_req_o,
  input  axi_rsp_t axi_rsp_i,
  output axi_req_t chk_axi_req_o,
  input  axi_rsp_t chk_axi_rsp_i,

  // TCM MACROS
  output tcm_mem_req_t tcm_mem_req_o,
  input  tcm_mem_rsp_t tcm_mem_rsp_i,
  output tcm_mem_req_t chk_tcm_mem_req_o,
  input  tcm_mem_rsp_t chk_tcm_mem_rsp_i,

  // CAN TRANSCEIVERS
  output logic [CAN_CH-1:0] can_txd_o,
  input  logic [CAN_CH-1:0] can_rxd_i,

  // EXTERNAL INTERRUPTS
  input logic [IRQ_W-1:0] irq_i,

  // APB4
  input  apb_req_t apb_req_i,
  output apb_rsp_t apb_rsp_o,

  // SAFETY OUTPUTS
  output logic err_o,
  output logic irq_o,
  output logic rst_req_o
);

  // REDUCED CONFIGURATION
  // Only the commit buffer shrinks, to 4 writes and two longest bursts of
  // beats. The beats still map to the 256-deep two-port macros of the full
  // size, and everything that sets a port width stays at its default.
  localparam flm_cfg_t ReducedCfg = '{
      log_depth: FLM_CFG_DEFAULT.log_depth,
      log_high_water: FLM_CFG_DEFAULT.log_high_water,
      ckpt_words: FLM_CFG_DEFAULT.ckpt_words,
      cb_writes: 4,
      cb_beats: 32,
      cb_max_burst: FLM_CFG_DEFAULT.cb_max_burst,
      can_channels: FLM_CFG_DEFAULT.can_channels,
      stagger: FLM_CFG_DEFAULT.stagger,
      se_windows: FLM_CFG_DEFAULT.se_windows,
      irq_width: FLM_CFG_DEFAULT.irq_width,
      rb_quiesce: FLM_CFG_DEFAULT.rb_quiesce
  };

  flm_top #(
    .Cfg(ReducedCfg)
  ) u_top (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .main_rst_no      (main_rst_no),
    .main_axi_req_i   (main_axi_req_i),
    .main_axi_rsp_o   (main_axi_rsp_o),
    .main_tcm_req_i   (main_tcm_req_i),
    .main_tcm_rsp_o   (main_tcm_rsp_o),
    .main_retire_i    (main_retire_i),
    .main_stat_i      (main_stat_i),
    .main_ctrl_o      (main_ctrl_o),
    .main_irq_o       (main_irq_o),
    .chk_rst_no       (chk_rst_no),
    .chk_axi_req_i    (chk_axi_req_i),
    .chk_axi_rsp_o    (chk_axi_rsp_o),
    .chk_tcm_req_i    (chk_tcm_req_i),
    .chk_tcm_rsp_o    (chk_tcm_rsp_o),
    .chk_retire_i     (chk_retire_i),
    .chk_stat_i       (chk_stat_i),
    .chk_ctrl_o       (chk_ctrl_o),
    .chk_irq_o        (chk_irq_o),
    .thd_rst_no       (thd_rst_no),
    .thd_axi_req_i    (thd_axi_req_i),
    .thd_tcm_req_i    (thd_tcm_req_i),
    .thd_retire_i     (thd_retire_i),
    .thd_stat_i       (thd_stat_i),
    .main_can_tx_i    (main_can_tx_i),
    .main_can_rx_o    (main_can_rx_o),
    .main_can_ctl_o   (main_can_ctl_o),
    .main_can_reg_o   (main_can_reg_o),
    .main_can_reg_i   (main_can_reg_i),
    .chk_can_tx_i     (chk_can_tx_i),
    .chk_can_rx_o     (chk_can_rx_o),
    .chk_can_ctl_o    (chk_can_ctl_o),
    .chk_can_reg_o    (chk_can_reg_o),
    .thd_can_tx_i     (thd_can_tx_i),
    .axi_req_o        (axi_req_o),
    .axi_rsp_i        (axi_rsp_i),
    .chk_axi_req_o    (chk_axi_req_o),
    .chk_axi_rsp_i    (chk_axi_rsp_i),
    .tcm_mem_req_o    (tcm_mem_req_o),
    .tcm_mem_rsp_i    (tcm_mem_rsp_i),
    .chk_tcm_mem_req_o(chk_tcm_mem_req_o),
    .chk_tcm_mem_rsp_i(chk_tcm_mem_rsp_i),
    .can_txd_o        (can_txd_o),
    .can_rxd_i        (can_rxd_i),
    .irq_i            (irq_i),
    .apb_req_i        (apb_req_i),
    .apb_rsp_o        (apb_rsp_o),
    .err_o            (err_o),
    .irq_o            (irq_o),
    .rst_req_o        (rst_req_o)
  );

endmodule
