// CAN bus guardians of every channel.
module flm_can_guardians
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg = FLM_CFG_DEFAULT
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  flm_mode_e                          mode_i,
  input  logic                               fatal_i,
  input  logic                               gd_clear_i,
  input  can_timing_t [Cfg.can_channels-1:0] can_timing_i,
  input  can_timing_t [Cfg.can_channels-1:0] can_data_timing_i,
  input  logic        [                31:0] ftti_i,
  input  logic        [Cfg.can_channels-1:0] gd_inject_i,
  input  logic        [Cfg.can_channels-1:0] gd_inject_thd_i,
  input  logic        [Cfg.can_channels-1:0] main_can_tx_i,
  input  logic        [Cfg.can_channels-1:0] chk_can_tx_i,
  input  logic        [Cfg.can_channels-1:0] thd_can_tx_i,
  input  logic        [Cfg.can_channels-1:0] can_rxd_i,            // synchronized
  output logic        [Cfg.can_channels-1:0] can_txd_o,
  output logic        [Cfg.can_channels-1:0] gd_disagree_o,
  output logic                               gd_repeat_o,
  output logic        [Cfg.can_channels-1:0] gd_mask_o,
  output logic        [Cfg.can_channels-1:0] gd_bus_idle_o,
  output logic        [Cfg.can_channels-1:0] gd_armed_o,
  output logic        [Cfg.can_channels-1:0] gd_st_disagree_o,
  output logic        [Cfg.can_channels-1:0] gd_st_compare_o,
  output logic        [Cfg.can_channels-1:0] gd_st_compare_thd_o,
  output logic        [Cfg.can_channels-1:0] gd_restart_o          // main copy, can_ctl_t restart
);

  localparam int unsigned NumChannels = Cfg.can_channels;

  logic [NumChannels-1:0] repeat_ch;

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    flm_can_guardian #(
      .Cfg(Cfg)
    ) u_guardian (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mode_i          (mode_i),
      .clear_i         (gd_clear_i),
      .fatal_i         (fatal_i),
      .timing_i        (can_timing_i[c]),
      .data_timing_i   (can_data_timing_i[c]),
      .ftti_i          (ftti_i),
      .inject_i        (gd_inject_i[c]),
      .inject_thd_i    (gd_inject_thd_i[c]),
      .main_tx_i       (main_can_tx_i[c]),
      .chk_tx_i        (chk_can_tx_i[c]),
      .thd_tx_i        (thd_can_tx_i[c]),
      .rxd_i           (can_rxd_i[c]),
      .txd_o           (can_txd_o[c]),
      .disagree_o      (gd_disagree_o[c]),
      .repeat_o        (repeat_ch[c]),
      .mask_o          (gd_mask_o[c]),
      .bus_idle_o      (gd_bus_idle_o[c]),
      .armed_o         (gd_armed_o[c]),
      .st_disagree_o   (gd_st_disagree_o[c]),
      .st_compare_o    (gd_st_compare_o[c]),
      .st_compare_thd_o(gd_st_compare_thd_o[c]),
      .restart_o       (gd_restart_o[c])
    );
  end

  assign gd_repeat_o = |repeat_ch;

  // ASSERTIONS
`ifndef SYNTHESIS
  default disable iff (!rst_ni);
  default clocking cb @(posedge clk_i);
  endclocking

  a_repeat_is_disagree :
  assert property (gd_repeat_o |-> |gd_disagree_o);

  a_split_not_armed :
  assert property (mode_i == MODE_SPLIT && $past(mode_i) == MODE_SPLIT |-> gd_armed_o == '0);
`endif

endmodule
