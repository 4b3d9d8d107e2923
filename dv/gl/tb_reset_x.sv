`timescale 1ns / 10ps
// Resets the flm_top netlist from an all-X start and checks that every control output is known.
module tb_reset_x;
  `include "reset_x_fields.svh"

  localparam real ClockPeriod = 12.5;
  localparam int IdleCycles = 4;  // clock running before reset
  localparam int ResetCycles = 16;
  localparam int SettleCycles = 3;  // from the fall of rst_ni to the first check
  localparam int RunCycles = 2000;  // after release
  localparam int MaxChecks = 256;

  // STIMULUS
  logic clk;
  logic rst_ni;
  logic [AXI_REQ_W-1:0] main_axi_req;
  logic [AXI_REQ_W-1:0] chk_axi_req;
  logic [TCM_REQ_W-1:0] main_tcm_req;
  logic [TCM_REQ_W-1:0] chk_tcm_req;
  logic [RETIRE_W-1:0] main_retire;
  logic [RETIRE_W-1:0] chk_retire;
  logic [CORE_STAT_W-1:0] main_stat;
  logic [CORE_STAT_W-1:0] chk_stat;
  logic [CAN_CH-1:0] main_can_tx;
  logic [CAN_CH-1:0] chk_can_tx;
  logic [CAN_REG_RSP_W-1:0] main_can_reg_rsp;
  logic [AXI_RSP_W-1:0] axi_rsp;
  logic [AXI_RSP_W-1:0] chk_axi_rsp;
  logic [TCM_MEM_RSP_W-1:0] tcm_mem_rsp;
  logic [TCM_MEM_RSP_W-1:0] chk_tcm_mem_rsp;
  logic [CAN_CH-1:0] can_rxd;
  logic [IRQ_W-1:0] irq;
  logic [APB_REQ_W-1:0] apb_req;

  // OUTPUTS
  wire main_rst_n;
  wire [AXI_RSP_W-1:0] main_axi_rsp;
  wire [TCM_RSP_W-1:0] main_tcm_rsp;
  wire [CORE_CTRL_W-1:0] main_ctrl;
  wire [IRQ_W-1:0] main_irq;
  wire chk_rst_n;
  wire [AXI_RSP_W-1:0] chk_axi_rsp_out;
  wire [TCM_RSP_W-1:0] chk_tcm_rsp;
  wire [CORE_CTRL_W-1:0] chk_ctrl;
  wire [IRQ_W-1:0] chk_irq;
  wire [CAN_CH-1:0] main_can_rx;
  wire [CAN_CTL_W-1:0] main_can_ctl;
  wire [CAN_REG_REQ_W-1:0] main_can_reg;
  wire [CAN_CH-1:0] chk_can_rx;
  wire [CAN_CTL_W-1:0] chk_can_ctl;
  wire [CAN_REG_REQ_W-1:0] chk_can_reg;
  wire [AXI_REQ_W-1:0] axi_req_out;
  wire [AXI_REQ_W-1:0] chk_axi_req_out;
  wire [TCM_MEM_REQ_W-1:0] tcm_mem_req;
  wire [TCM_MEM_REQ_W-1:0] chk_tcm_mem_req;
  wire [CAN_CH-1:0] can_txd;
  wire [APB_RSP_W-1:0] apb_rsp;
  wire err;
  wire irq_out;
  wire rst_req;

  flm_top u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_ni),
    .main_rst_no      (main_rst_n),
    .main_axi_req_i   (main_axi_req),
    .main_axi_rsp_o   (main_axi_rsp),
    .main_tcm_req_i   (main_tcm_req),
    .main_tcm_rsp_o   (main_tcm_rsp),
    .main_retire_i    (main_retire),
    .main_stat_i      (main_stat),
    .main_ctrl_o      (main_ctrl),
    .main_irq_o       (main_irq),
    .chk_rst_no       (chk_rst_n),
    .chk_axi_req_i    (chk_axi_req),
    .chk_axi_rsp_o    (chk_axi_rsp_out),
    .chk_tcm_req_i    (chk_tcm_req),
    .chk_tcm_rsp_o    (chk_tcm_rsp),
    .chk_retire_i     (chk_retire),
    .chk_stat_i       (chk_stat),
    .chk_ctrl_o       (chk_ctrl),
    .chk_irq_o        (chk_irq),
    .main_can_tx_i    (main_can_tx),
    .main_can_rx_o    (main_can_rx),
    .main_can_ctl_o   (main_can_ctl),
    .main_can_reg_o   (main_can_reg),
    .main_can_reg_i   (main_can_reg_rsp),
    .chk_can_tx_i     (chk_can_tx),
    .chk_can_rx_o     (chk_can_rx),
    .chk_can_ctl_o    (chk_can_ctl),
    .chk_can_reg_o    (chk_can_reg),
    .axi_req_o        (axi_req_out),
    .axi_rsp_i        (axi_rsp),
    .chk_axi_req_o    (chk_axi_req_out),
    .chk_axi_rsp_i    (chk_axi_rsp),
    .tcm_mem_req_o    (tcm_mem_req),
    .tcm_mem_rsp_i    (tcm_mem_rsp),
    .chk_tcm_mem_req_o(chk_tcm_mem_req),
    .chk_tcm_mem_rsp_i(chk_tcm_mem_rsp),
    .can_txd_o        (can_txd),
    .can_rxd_i        (can_rxd),
    .irq_i            (irq),
    .apb_req_i        (apb_req),
    .apb_rsp_o        (apb_rsp),
    .err_o            (err),
    .irq_o            (irq_out),
    .rst_req_o        (rst_req)
  );

  // UNKNOWN OUTPUT RECORD
  // Checks run in a fixed order every cycle, so a check's position names it.
  int cycle;
  int check_index;
  int checks_per_cycle;
  bit seen[MaxChecks];
  int unknown_count;
  string unknown_list;

  task automatic check(input logic value, input string name);
    if (check_index < MaxChecks && $isunknown(value) && !seen[check_index]) begin
      seen[check_index] = 1'b1;
      unknown_count++;
      unknown_list = {unknown_list, $sformatf(" %s(cycle %0d)", name, cycle)};
    end
    check_index++;
  endtask

  task automatic check_axi_req(input logic [AXI_REQ_W-1:0] value, input string name);
    check(value[AXI_REQ_AW_VALID], {name, ".aw_valid"});
    check(value[AXI_REQ_W_VALID], {name, ".w_valid"});
    check(value[AXI_REQ_B_READY], {name, ".b_ready"});
    check(value[AXI_REQ_AR_VALID], {name, ".ar_valid"});
    check(value[AXI_REQ_R_READY], {name, ".r_ready"});
  endtask

  task automatic check_axi_rsp(input logic [AXI_RSP_W-1:0] value, input string name);
    check(value[AXI_RSP_AW_READY], {name, ".aw_ready"});
    check(value[AXI_RSP_W_READY], {name, ".w_ready"});
    check(value[AXI_RSP_B_VALID], {name, ".b_valid"});
    check(value[AXI_RSP_AR_READY], {name, ".ar_ready"});
    check(value[AXI_RSP_R_VALID], {name, ".r_valid"});
  endtask

  task automatic check_ctrl(input logic [CORE_CTRL_W-1:0] value, input string name);
    check(value[CORE_CTRL_HALT], {name, ".halt"});
    check(value[CORE_CTRL_SNAP_REQ], {name, ".snap_req"});
    check(value[CORE_CTRL_CKPT_READY], {name, ".ckpt_ready"});
    check(value[CORE_CTRL_RESTORE_VALID], {name, ".restore_valid"});
  endtask

  task automatic check_lines(input logic [CAN_CH-1:0] value, input string name);
    for (int line = 0; line < CAN_CH; line++) begin
      check(value[line], $sformatf("%s[%0d]", name, line));
    end
  endtask

  task automatic check_can_ctl(input logic [CAN_CTL_W-1:0] value, input string name);
    for (int channel = 0; channel < CAN_CH; channel++) begin
      check(value[CAN_CTL_RESET+channel], $sformatf("%s.reset[%0d]", name, channel));
      check(value[CAN_CTL_RESTART+channel], $sformatf("%s.restart[%0d]", name, channel));
    end
  endtask

  task automatic check_outputs;
    check_index = 0;

    // RESETS AND SAFETY OUTPUTS
    check(main_rst_n, "main_rst_no");
    check(chk_rst_n, "chk_rst_no");
    check(err, "err_o");
    check(irq_out, "irq_o");
    check(rst_req, "rst_req_o");
    check_lines(can_txd, "can_txd_o");

    // AXI4 PORTS
    check_axi_req(axi_req_out, "axi_req_o");
    check_axi_req(chk_axi_req_out, "chk_axi_req_o");
    check_axi_rsp(main_axi_rsp, "main_axi_rsp_o");
    check_axi_rsp(chk_axi_rsp_out, "chk_axi_rsp_o");

    // TCM PORTS
    check(main_tcm_rsp[TCM_RSP_READY], "main_tcm_rsp_o.ready");
    check(main_tcm_rsp[TCM_RSP_RVALID], "main_tcm_rsp_o.rvalid");
    check(chk_tcm_rsp[TCM_RSP_READY], "chk_tcm_rsp_o.ready");
    check(chk_tcm_rsp[TCM_RSP_RVALID], "chk_tcm_rsp_o.rvalid");
    check(tcm_mem_req[TCM_MEM_REQ_RE], "tcm_mem_req_o.re");
    check(tcm_mem_req[TCM_MEM_REQ_WE], "tcm_mem_req_o.we");
    check(chk_tcm_mem_req[TCM_MEM_REQ_RE], "chk_tcm_mem_req_o.re");
    check(chk_tcm_mem_req[TCM_MEM_REQ_WE], "chk_tcm_mem_req_o.we");

    // CORE CONTROL AND INTERRUPTS
    check_ctrl(main_ctrl, "main_ctrl_o");
    check_ctrl(chk_ctrl, "chk_ctrl_o");
    check_lines(main_irq, "main_irq_o");
    check_lines(chk_irq, "chk_irq_o");

    // CAN CONTROLLER COPIES
    check_lines(main_can_rx, "main_can_rx_o");
    check_lines(chk_can_rx, "chk_can_rx_o");
    check_can_ctl(main_can_ctl, "main_can_ctl_o");
    check_can_ctl(chk_can_ctl, "chk_can_ctl_o");
    check(main_can_reg[CAN_REG_REQ_VALID], "main_can_reg_o.valid");
    check(chk_can_reg[CAN_REG_REQ_VALID], "chk_can_reg_o.valid");

    // APB4
    check(apb_rsp[APB_RSP_PREADY], "apb_rsp_o.pready");

    checks_per_cycle = check_index;
  endtask

  // CLOCK AND SEQUENCE
  // Inputs are held known and idle, CAN receive lines recessive. Nothing in the
  // netlist is initialized, so every flop and macro output starts at X.
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  initial begin
    string netlist;
    if (!$value$plusargs("netlist=%s", netlist)) begin
      netlist = "flm_top";
    end
    rst_ni = 1'b1;
    main_axi_req = '0;
    chk_axi_req = '0;
    main_tcm_req = '0;
    chk_tcm_req = '0;
    main_retire = '0;
    chk_retire = '0;
    main_stat = '0;
    chk_stat = '0;
    main_can_tx = '1;
    chk_can_tx = '1;
    main_can_reg_rsp = '0;
    axi_rsp = '0;
    chk_axi_rsp = '0;
    tcm_mem_rsp = '0;
    chk_tcm_mem_rsp = '0;
    can_rxd = '1;
    irq = '0;
    apb_req = '0;
    unknown_count = 0;
    unknown_list = "";

    repeat (IdleCycles) @(posedge clk);
    #(ClockPeriod / 4) rst_ni = 1'b0;
    for (cycle = 0; cycle < ResetCycles + RunCycles; cycle++) begin
      if (cycle == ResetCycles) begin
        rst_ni = 1'b1;
      end
      @(negedge clk);
      if (cycle >= SettleCycles) begin
        check_outputs();
      end
      @(posedge clk);
      #(ClockPeriod / 4);
    end

    // A netlist that never leaves reset would pass the checks above.
    if (main_rst_n !== 1'b1 || chk_rst_n !== 1'b1) begin
      $display("gl-reset: FAIL the halves are still in reset %0d cycles after release (%s)",
               RunCycles, netlist);
    end else if (unknown_count == 0) begin
      $display("gl-reset: PASS %0d control bits known from reset cycle %0d to %0d cycles %s (%s)",
               checks_per_cycle, SettleCycles, RunCycles, "after release", netlist);
    end else begin
      $display("gl-reset: FAIL %0d of %0d control bits unknown, %s %0d:%s", unknown_count,
               checks_per_cycle, "cycles count from the fall of rst_ni and release is in cycle",
               ResetCycles, unknown_list);
    end
    $finish;
  end

endmodule
