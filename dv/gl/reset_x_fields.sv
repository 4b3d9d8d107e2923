// Writes the widths and bit positions of flm_top's control fields for the from-X testbench.
module reset_x_fields;
  import flm_pkg::*;

  localparam int unsigned VectorW = 256;

  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  tcm_rsp_t tcm_rsp;
  tcm_mem_req_t tcm_mem_req;
  core_ctrl_t core_ctrl;
  can_ctl_t can_ctl;
  can_reg_req_t can_reg;
  apb_rsp_t apb_rsp;

  // Lowest set bit of a field mask
  function automatic int lowest(logic [VectorW-1:0] mask);
    for (int bit_index = 0; bit_index < VectorW; bit_index++) begin
      if (mask[bit_index]) begin
        return bit_index;
      end
    end
    $fatal(1, "reset_x_fields: empty field mask");
    return -1;
  endfunction

  task automatic emit(string name, int value);
    $display("localparam int %s = %0d;", name, value);
  endtask

  initial begin
    // PORT WIDTHS
    emit("AXI_REQ_W", $bits(axi_req_t));
    emit("AXI_RSP_W", $bits(axi_rsp_t));
    emit("TCM_REQ_W", $bits(tcm_req_t));
    emit("TCM_RSP_W", $bits(tcm_rsp_t));
    emit("RETIRE_W", $bits(retire_t));
    emit("CORE_STAT_W", $bits(core_stat_t));
    emit("CORE_CTRL_W", $bits(core_ctrl_t));
    emit("TCM_MEM_REQ_W", $bits(tcm_mem_req_t));
    emit("TCM_MEM_RSP_W", $bits(tcm_mem_rsp_t));
    emit("CAN_CTL_W", $bits(can_ctl_t));
    emit("CAN_REG_REQ_W", $bits(can_reg_req_t));
    emit("CAN_REG_RSP_W", $bits(can_reg_rsp_t));
    emit("APB_REQ_W", $bits(apb_req_t));
    emit("APB_RSP_W", $bits(apb_rsp_t));
    emit("CAN_CH", CAN_CH);
    emit("IRQ_W", IRQ_W);

    // AXI4 REQUEST
    axi_req = '0;
    axi_req.aw_valid = 1'b1;
    emit("AXI_REQ_AW_VALID", lowest(VectorW'(axi_req)));
    axi_req = '0;
    axi_req.w_valid = 1'b1;
    emit("AXI_REQ_W_VALID", lowest(VectorW'(axi_req)));
    axi_req = '0;
    axi_req.b_ready = 1'b1;
    emit("AXI_REQ_B_READY", lowest(VectorW'(axi_req)));
    axi_req = '0;
    axi_req.ar_valid = 1'b1;
    emit("AXI_REQ_AR_VALID", lowest(VectorW'(axi_req)));
    axi_req = '0;
    axi_req.r_ready = 1'b1;
    emit("AXI_REQ_R_READY", lowest(VectorW'(axi_req)));

    // AXI4 RESPONSE
    axi_rsp = '0;
    axi_rsp.aw_ready = 1'b1;
    emit("AXI_RSP_AW_READY", lowest(VectorW'(axi_rsp)));
    axi_rsp = '0;
    axi_rsp.w_ready = 1'b1;
    emit("AXI_RSP_W_READY", lowest(VectorW'(axi_rsp)));
    axi_rsp = '0;
    axi_rsp.b_valid = 1'b1;
    emit("AXI_RSP_B_VALID", lowest(VectorW'(axi_rsp)));
    axi_rsp = '0;
    axi_rsp.ar_ready = 1'b1;
    emit("AXI_RSP_AR_READY", lowest(VectorW'(axi_rsp)));
    axi_rsp = '0;
    axi_rsp.r_valid = 1'b1;
    emit("AXI_RSP_R_VALID", lowest(VectorW'(axi_rsp)));

    // TCM
    tcm_rsp = '0;
    tcm_rsp.ready = 1'b1;
    emit("TCM_RSP_READY", lowest(VectorW'(tcm_rsp)));
    tcm_rsp = '0;
    tcm_rsp.rvalid = 1'b1;
    emit("TCM_RSP_RVALID", lowest(VectorW'(tcm_rsp)));
    tcm_mem_req = '0;
    tcm_mem_req.re = 1'b1;
    emit("TCM_MEM_REQ_RE", lowest(VectorW'(tcm_mem_req)));
    tcm_mem_req = '0;
    tcm_mem_req.we = 1'b1;
    emit("TCM_MEM_REQ_WE", lowest(VectorW'(tcm_mem_req)));

    // CORE CONTROL
    core_ctrl = '0;
    core_ctrl.halt = 1'b1;
    emit("CORE_CTRL_HALT", lowest(VectorW'(core_ctrl)));
    core_ctrl = '0;
    core_ctrl.snap_req = 1'b1;
    emit("CORE_CTRL_SNAP_REQ", lowest(VectorW'(core_ctrl)));
    core_ctrl = '0;
    core_ctrl.ckpt_ready = 1'b1;
    emit("CORE_CTRL_CKPT_READY", lowest(VectorW'(core_ctrl)));
    core_ctrl = '0;
    core_ctrl.restore_valid = 1'b1;
    emit("CORE_CTRL_RESTORE_VALID", lowest(VectorW'(core_ctrl)));

    // CAN CONTROLLER COPIES
    can_ctl = '0;
    can_ctl.reset = '1;
    emit("CAN_CTL_RESET", lowest(VectorW'(can_ctl)));
    can_ctl = '0;
    can_ctl.restart = '1;
    emit("CAN_CTL_RESTART", lowest(VectorW'(can_ctl)));
    can_reg = '0;
    can_reg.valid = 1'b1;
    emit("CAN_REG_REQ_VALID", lowest(VectorW'(can_reg)));

    // APB4
    apb_rsp = '0;
    apb_rsp.pready = 1'b1;
    emit("APB_RSP_PREADY", lowest(VectorW'(apb_rsp)));
    $finish;
  end

endmodule
