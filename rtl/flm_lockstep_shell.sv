// Stagger delay lines, split-mode routing and half resets of the core pair.
module flm_lockstep_shell
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg       = FLM_CFG_DEFAULT,
  parameter type      axi_req_t = flm_pkg::axi_req_t,
  parameter type      axi_rsp_t = flm_pkg::axi_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,
  input logic split_i,         // registered, the effective mode is split
  input logic half_rst_req_i,
  input logic fatal_i,
  input logic irq_mask_i,
  input logic thd_run_i,       // the third half may leave reset from the next cycle

  // HALF RESETS
  output logic main_rst_no,
  output logic chk_rst_no,
  output logic thd_rst_no,

  // MAIN HALF INPUTS
  input  axi_rsp_t                         main_axi_rsp_i,
  input  tcm_rsp_t                         main_tcm_rsp_i,
  input  core_ctrl_t                       main_ctrl_i,
  input  logic         [Cfg.irq_width-1:0] irq_sync_i,
  output logic         [Cfg.irq_width-1:0] main_irq_o,
  input  logic         [       CAN_CH-1:0] main_can_rx_i,
  input  logic         [       CAN_CH-1:0] gd_restart_i,
  input  logic         [       CAN_CH-1:0] mode_can_reset_i,
  output can_ctl_t                         main_can_ctl_o,
  input  can_reg_req_t                     main_can_reg_req_i,

  // CHECKER HALF INPUTS
  output axi_rsp_t                         chk_axi_rsp_o,
  output tcm_rsp_t                         chk_tcm_rsp_o,
  output core_ctrl_t                       chk_ctrl_o,
  output logic         [Cfg.irq_width-1:0] chk_irq_o,
  output logic         [       CAN_CH-1:0] chk_can_rx_o,
  output can_ctl_t                         chk_can_ctl_o,
  output can_reg_req_t                     chk_can_reg_o,

  // CHECKER SPLIT-MODE PORTS
  input  axi_req_t     chk_axi_req_i,
  output axi_req_t     chk_axi_req_o,
  input  axi_rsp_t     chk_axi_rsp_i,
  input  tcm_req_t     chk_tcm_req_i,
  output tcm_mem_req_t chk_tcm_mem_req_o,
  input  tcm_mem_rsp_t chk_tcm_mem_rsp_i,

  // MAIN HALF COMPARED OUTPUTS
  input  axi_req_t                main_axi_req_i,
  input  tcm_req_t                main_tcm_req_i,
  input  retire_t                 main_retire_i,
  input  core_stat_t              main_stat_i,
  input  logic       [CAN_CH-1:0] main_can_tx_i,
  output axi_req_t                main_dly_axi_req_o,
  output tcm_req_t                main_dly_tcm_req_o,
  output retire_t                 main_dly_retire_o,
  output core_stat_t              main_dly_stat_o,
  output logic       [CAN_CH-1:0] main_dly_can_tx_o
);

  localparam int unsigned Stagger = Cfg.stagger;

  typedef struct packed {
    axi_rsp_t                 axi_rsp;
    tcm_rsp_t                 tcm_rsp;
    core_ctrl_t               ctrl;
    logic [Cfg.irq_width-1:0] irq;
    logic [CAN_CH-1:0]        can_rx;
    can_ctl_t                 can_ctl;
    can_reg_req_t             can_reg;
  } to_checker_t;

  typedef struct packed {
    axi_req_t          axi_req;
    tcm_req_t          tcm_req;
    retire_t           retire;
    core_stat_t        stat;
    logic [CAN_CH-1:0] can_tx;
  } from_main_t;

  logic lockstep;

  assign lockstep = !split_i;

  // MAIN INTERRUPTS AND CAN CONTROL
  // Interrupts are masked ahead of the delay line, so the checker sees exactly the masked
  // value the main saw.
  assign main_irq_o = irq_mask_i ? '0 : irq_sync_i;

  // The mode controller's reset register is 1 while the block is in reset.
  assign main_can_ctl_o.reset = mode_can_reset_i;
  assign main_can_ctl_o.restart = gd_restart_i;

  // INPUT DELAY LINE
  to_checker_t to_checker;
  to_checker_t [Stagger-1:0] in_line_q;

  always_comb begin
    to_checker.axi_rsp = main_axi_rsp_i;
    to_checker.tcm_rsp = main_tcm_rsp_i;
    to_checker.ctrl = main_ctrl_i;
    to_checker.irq = main_irq_o;
    to_checker.can_rx = main_can_rx_i;
    to_checker.can_ctl = main_can_ctl_o;
    to_checker.can_reg = main_can_reg_req_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Stagger; i++) begin
        in_line_q[i] <= '0;
        in_line_q[i].can_rx <= '1;
        in_line_q[i].can_ctl.reset <= '1;
      end
    end else begin
      in_line_q[0] <= to_checker;
      for (int i = 1; i < Stagger; i++) in_line_q[i] <= in_line_q[i-1];
    end
  end

  // OUTPUT DELAY LINE
  from_main_t from_main;
  from_main_t [Stagger-1:0] out_line_q;

  always_comb begin
    from_main.axi_req = main_axi_req_i;
    from_main.tcm_req = main_tcm_req_i;
    from_main.retire = main_retire_i;
    from_main.stat = main_stat_i;
    from_main.can_tx = main_can_tx_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Stagger; i++) begin
        out_line_q[i] <= '0;
        out_line_q[i].can_tx <= '1;
      end
    end else begin
      out_line_q[0] <= from_main;
      for (int i = 1; i < Stagger; i++) out_line_q[i] <= out_line_q[i-1];
    end
  end

  assign main_dly_axi_req_o = out_line_q[Stagger-1].axi_req;
  assign main_dly_tcm_req_o = out_line_q[Stagger-1].tcm_req;
  assign main_dly_retire_o = out_line_q[Stagger-1].retire;
  assign main_dly_stat_o = out_line_q[Stagger-1].stat;
  assign main_dly_can_tx_o = out_line_q[Stagger-1].can_tx;

  // SPLIT-MODE TCM PORT
  logic chk_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_load_q <= 1'b0;
    end else begin
      chk_load_q <= !lockstep && chk_tcm_req_i.valid && !chk_tcm_req_i.write;
    end
  end

  always_comb begin
    chk_tcm_mem_req_o = '0;
    if (!lockstep) begin
      chk_tcm_mem_req_o.re = chk_tcm_req_i.valid && !chk_tcm_req_i.write;
      chk_tcm_mem_req_o.raddr = chk_tcm_req_i.addr;
      chk_tcm_mem_req_o.we = chk_tcm_req_i.valid && chk_tcm_req_i.write;
      chk_tcm_mem_req_o.waddr = chk_tcm_req_i.addr;
      chk_tcm_mem_req_o.wdata = chk_tcm_req_i.wdata;
      chk_tcm_mem_req_o.wstrb = chk_tcm_req_i.strb;
    end
  end

  // CHECKER ROUTING
  to_checker_t delayed;

  assign delayed = in_line_q[Stagger-1];

  always_comb begin
    chk_axi_req_o = '0;
    chk_axi_rsp_o = delayed.axi_rsp;
    chk_tcm_rsp_o = delayed.tcm_rsp;
    if (!lockstep) begin
      chk_axi_req_o = chk_axi_req_i;
      chk_axi_rsp_o = chk_axi_rsp_i;
      chk_tcm_rsp_o.ready = 1'b1;
      chk_tcm_rsp_o.rvalid = chk_load_q;
      chk_tcm_rsp_o.rdata = chk_tcm_mem_rsp_i.rdata;
    end
  end

  assign chk_ctrl_o = delayed.ctrl;
  assign chk_irq_o = delayed.irq;
  assign chk_can_rx_o = delayed.can_rx;
  assign chk_can_ctl_o = delayed.can_ctl;
  assign chk_can_reg_o = delayed.can_reg;

  // HALF RESETS
  // Every half enters reset in the same cycle, and the checker leaves it Stagger cycles after
  // the main. The third half takes the checker's inputs, so it leaves reset only in the cycle
  // in which the checker does. A run permission that comes while the checker runs waits for
  // the next release. Every reset output comes straight from a flop, so it cannot glitch.
  logic hold_reset;
  logic main_rst_q;
  logic [Stagger-1:0] chk_rst_q;
  logic chk_release;  // the last checker stage is 1 in the next cycle
  logic thd_rst_q;

  assign hold_reset = half_rst_req_i || fatal_i;

  if (Stagger == 1) begin : gen_release_after_main
    assign chk_release = main_rst_q && !hold_reset;
  end else begin : gen_release_in_line
    assign chk_release = chk_rst_q[Stagger-2] && !hold_reset;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_rst_q <= 1'b0;
      chk_rst_q  <= '0;
      thd_rst_q  <= 1'b0;
    end else begin
      main_rst_q   <= !hold_reset;
      chk_rst_q[0] <= main_rst_q && !hold_reset;
      for (int i = 1; i < Stagger; i++) chk_rst_q[i] <= chk_rst_q[i-1] && !hold_reset;
      thd_rst_q <= chk_release && (thd_rst_q || !chk_rst_q[Stagger-1]) && thd_run_i;
    end
  end

  assign main_rst_no = main_rst_q;
  assign chk_rst_no  = chk_rst_q[Stagger-1];
  assign thd_rst_no  = thd_rst_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  initial assert (Stagger >= 1);

  // Edges since the last reset, up to Stagger. A reset that spans one edge, or that falls
  // between two edges, clears it as well, so the delay-line checks below wait for Stagger
  // edges with rst_ni high.
  localparam int unsigned AgeW = $clog2(Stagger + 1);
  logic [AgeW-1:0] reset_age_q;
  logic settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_age_q <= '0;
    else if (reset_age_q != AgeW'(Stagger)) reset_age_q <= reset_age_q + 1'b1;
  end

  assign settled = reset_age_q == AgeW'(Stagger);

  // Port groups of each half
  typedef struct packed {
    core_ctrl_t               ctrl;
    logic [Cfg.irq_width-1:0] irq;
    logic [CAN_CH-1:0]        can_rx;
    can_ctl_t                 can_ctl;
    can_reg_req_t             can_reg;
  } sideband_t;

  typedef struct packed {
    axi_rsp_t axi;
    tcm_rsp_t tcm;
  } response_t;

  sideband_t  main_sideband;
  sideband_t  chk_sideband;
  response_t  main_rsp;
  response_t  chk_rsp;
  from_main_t main_outputs;
  from_main_t main_dly_outputs;

  assign main_sideband = {
    main_ctrl_i, main_irq_o, main_can_rx_i, main_can_ctl_o, main_can_reg_req_i
  };
  assign chk_sideband = {chk_ctrl_o, chk_irq_o, chk_can_rx_o, chk_can_ctl_o, chk_can_reg_o};
  assign main_rsp = {main_axi_rsp_i, main_tcm_rsp_i};
  assign chk_rsp = {chk_axi_rsp_o, chk_tcm_rsp_o};
  assign main_outputs = {main_axi_req_i, main_tcm_req_i, main_retire_i, main_stat_i, main_can_tx_i};
  assign main_dly_outputs = {
    main_dly_axi_req_o, main_dly_tcm_req_o, main_dly_retire_o, main_dly_stat_o, main_dly_can_tx_o
  };

  a_ctrl_aligned :
  assert property (settled |-> chk_sideband == $past(main_sideband, Stagger));

  a_lockstep_rsp_aligned :
  assert property (settled && lockstep |-> chk_rsp == $past(main_rsp, Stagger));

  a_output_aligned :
  assert property (settled |-> main_dly_outputs == $past(main_outputs, Stagger));

  a_checker_port_idle_in_lockstep :
  assert property (lockstep |-> chk_axi_req_o == '0 && chk_tcm_mem_req_o == '0);

  a_irq_masked :
  assert property (irq_mask_i |-> main_irq_o == '0);

  a_checker_reset_follows :
  assert property (!main_rst_no |-> !chk_rst_no);

  a_checker_release_staggered :
  assert property ($rose(chk_rst_no) |-> $past(main_rst_no, Stagger));

  a_reset_together :
  assert property (hold_reset |=> !main_rst_no && !chk_rst_no && !thd_rst_no);

  a_third_only_with_checker :
  assert property (thd_rst_no |-> chk_rst_no);

  a_third_released_with_checker :
  assert property ($rose(thd_rst_no) |-> $rose(chk_rst_no));

  a_third_held_without_run :
  assert property (!thd_run_i |=> !thd_rst_no);

  // COVER POINTS
  // Interrupt held back by the mask
  c_irq_masked :
  cover property (irq_mask_i && irq_sync_i != '0);

  // Third half released with the checker
  c_third_released :
  cover property ($rose(thd_rst_no) && $rose(chk_rst_no));
`endif

endmodule
