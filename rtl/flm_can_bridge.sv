// Routes released accesses of the CAN register window to the main CAN copies' register port.
module flm_can_bridge
  import flm_pkg::*;
#(
  // The bridge has no sizes of its own, but every unit takes the configuration.
  // verilator lint_off UNUSEDPARAM
  parameter flm_cfg_t Cfg       = FLM_CFG_DEFAULT,
  // verilator lint_on UNUSEDPARAM
  parameter type      axi_req_t = flm_pkg::axi_req_t,
  parameter type      axi_rsp_t = flm_pkg::axi_rsp_t
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  // Only the window fields of the register configuration are used.
  // verilator lint_off UNUSEDSIGNAL
  input  flm_regcfg_t  cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  axi_req_t     slv_req_i,
  input  logic         aw_can_i,   // presented AW was accepted into the CAN window
  output axi_rsp_t     slv_rsp_o,
  output axi_req_t     axi_req_o,
  input  axi_rsp_t     axi_rsp_i,
  output can_reg_req_t can_reg_o,
  input  can_reg_rsp_t can_reg_i
);

  localparam int unsigned WindowLsb = 16;  // 64 KiB window
  localparam int unsigned CountW = 6;  // outstanding bus writes, above the buffer's 32 entries
  localparam int unsigned RdCountW = 8;  // outstanding bus reads, up to 15 for each of 16 IDs
  localparam int unsigned LenW = 8;

  typedef enum logic [1:0] {
    RD_IDLE  = 2'd0,
    RD_ISSUE = 2'd1,
    RD_DATA  = 2'd2,
    RD_RESP  = 2'd3
  } rd_state_e;

  // WRITE ROUTING
  // CAN and bus writes are serialized. A CAN AW waits until every bus write has its
  // response, and a bus AW waits until the CAN write has been answered, so per-ID order
  // holds without tracking IDs.
  logic can_wr_active_q;
  logic [AXI_ID_W-1:0] can_wr_id_q;
  logic [AXI_ADDR_W-1:0] can_wr_addr_q;
  logic [2:0] can_wr_size_q;
  logic local_b_valid_q;
  logic [AXI_ID_W-1:0] local_b_id_q;
  logic [CountW-1:0] bus_wr_count_q;
  logic [CountW-1:0] w_queue_q;  // bus AWs accepted whose last W has not passed
  logic w_ahead_q;  // last W of the presented bus AW passed before its handshake
  logic can_wr_busy;
  logic bus_aw_valid;
  logic bus_aw_accept;
  logic can_aw_accept;
  logic w_to_bus;
  logic w_to_can;
  logic bus_w_accept;
  logic bus_w_last;
  logic can_w_accept;
  logic bus_b_accept;

  assign can_wr_busy = can_wr_active_q || local_b_valid_q;
  assign bus_aw_valid = slv_req_i.aw_valid && !aw_can_i && !can_wr_busy;
  assign bus_aw_accept = bus_aw_valid && axi_rsp_i.aw_ready;
  assign can_aw_accept = slv_req_i.aw_valid && aw_can_i && !can_wr_busy && bus_wr_count_q == '0
      && w_queue_q == '0 && !w_ahead_q;

  assign w_to_bus = w_queue_q != '0 || (bus_aw_valid && !w_ahead_q);
  assign w_to_can = can_wr_active_q && w_queue_q == '0;
  assign bus_w_accept = w_to_bus && slv_req_i.w_valid && axi_rsp_i.w_ready;
  assign bus_w_last = bus_w_accept && slv_req_i.w.last;
  assign can_w_accept = w_to_can && slv_req_i.w_valid;
  assign bus_b_accept = axi_rsp_i.b_valid && slv_req_i.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_queue_q <= '0;
      w_ahead_q <= 1'b0;
      bus_wr_count_q <= '0;
    end else begin
      bus_wr_count_q <= bus_wr_count_q + CountW'(bus_aw_accept) - CountW'(bus_b_accept);
      if (w_queue_q != '0) begin
        w_queue_q <= w_queue_q + CountW'(bus_aw_accept) - CountW'(bus_w_last);
      end else if (bus_aw_accept && !bus_w_last) begin
        if (w_ahead_q) begin
          w_ahead_q <= 1'b0;
        end else begin
          w_queue_q <= CountW'(1);
        end
      end else if (!bus_aw_accept && bus_w_last) begin
        w_ahead_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      can_wr_active_q <= 1'b0;
      can_wr_id_q <= '0;
      can_wr_addr_q <= '0;
      can_wr_size_q <= '0;
      local_b_valid_q <= 1'b0;
      local_b_id_q <= '0;
    end else begin
      if (can_aw_accept) begin
        can_wr_active_q <= 1'b1;
        can_wr_id_q <= slv_req_i.aw.id;
        can_wr_addr_q <= slv_req_i.aw.addr;
        can_wr_size_q <= slv_req_i.aw.size;
      end else if (can_w_accept) begin
        can_wr_addr_q <= can_wr_addr_q + (AXI_ADDR_W'(1) << can_wr_size_q);
        if (slv_req_i.w.last) begin
          can_wr_active_q <= 1'b0;
          local_b_valid_q <= 1'b1;
          local_b_id_q <= can_wr_id_q;
        end
      end
      if (local_b_valid_q && slv_req_i.b_ready) begin
        local_b_valid_q <= 1'b0;
      end
    end
  end

  // READ ROUTING
  // A CAN read is one register access per beat, with its data one cycle later. The target
  // of a waiting AR is kept, so a CAN_WIN write cannot withdraw an AR from the bus.
  logic ar_can;
  logic ar_can_now;
  logic ar_wait_q;
  logic ar_can_q;
  rd_state_e rd_state_q;
  logic [AXI_ID_W-1:0] can_rd_id_q;
  logic [AXI_ADDR_W-1:0] can_rd_addr_q;
  logic [2:0] can_rd_size_q;
  logic [LenW-1:0] can_rd_beats_q;  // beats left after the current one
  logic [DATA_W-1:0] can_rd_data_q;
  logic [RdCountW-1:0] bus_rd_count_q;
  logic bus_ar_valid;
  logic bus_ar_accept;
  logic can_ar_accept;
  logic bus_r_accept;
  logic can_rd_issue;

  assign ar_can_now = cfg_i.can_win_en
      && slv_req_i.ar.addr[AXI_ADDR_W-1:WindowLsb] == cfg_i.can_win_base[AXI_ADDR_W-1:WindowLsb];
  assign ar_can = ar_wait_q ? ar_can_q : ar_can_now;
  assign bus_ar_valid = slv_req_i.ar_valid && !ar_can && rd_state_q == RD_IDLE;
  assign bus_ar_accept = bus_ar_valid && axi_rsp_i.ar_ready;
  assign can_ar_accept = slv_req_i.ar_valid && ar_can && rd_state_q == RD_IDLE
      && bus_rd_count_q == '0;
  assign bus_r_accept = axi_rsp_i.r_valid && rd_state_q != RD_RESP && slv_req_i.r_ready;
  assign can_rd_issue = rd_state_q == RD_ISSUE && !can_w_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q <= 1'b0;
      ar_can_q  <= 1'b0;
    end else begin
      ar_wait_q <= slv_req_i.ar_valid && !bus_ar_accept && !can_ar_accept;
      ar_can_q  <= ar_can;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_rd_count_q <= '0;
    end else begin
      bus_rd_count_q <= bus_rd_count_q + RdCountW'(bus_ar_accept)
          - RdCountW'(bus_r_accept && axi_rsp_i.r.last);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RD_IDLE;
      can_rd_id_q <= '0;
      can_rd_addr_q <= '0;
      can_rd_size_q <= '0;
      can_rd_beats_q <= '0;
      can_rd_data_q <= '0;
    end else begin
      unique case (rd_state_q)
        RD_IDLE: begin
          if (can_ar_accept) begin
            rd_state_q <= RD_ISSUE;
            can_rd_id_q <= slv_req_i.ar.id;
            can_rd_addr_q <= slv_req_i.ar.addr;
            can_rd_size_q <= slv_req_i.ar.size;
            can_rd_beats_q <= slv_req_i.ar.len;
          end
        end
        RD_ISSUE: begin
          if (can_rd_issue) begin
            rd_state_q <= RD_DATA;
          end
        end
        RD_DATA: begin
          rd_state_q <= RD_RESP;
          can_rd_data_q <= can_reg_i.rdata;
        end
        default: begin
          if (slv_req_i.r_ready) begin
            if (can_rd_beats_q == '0) begin
              rd_state_q <= RD_IDLE;
            end else begin
              rd_state_q <= RD_ISSUE;
              can_rd_beats_q <= can_rd_beats_q - 1'b1;
              can_rd_addr_q <= can_rd_addr_q + (AXI_ADDR_W'(1) << can_rd_size_q);
            end
          end
        end
      endcase
    end
  end

  // OUTPUTS
  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw_valid = bus_aw_valid;
    axi_req_o.aw = slv_req_i.aw;
    axi_req_o.w_valid = w_to_bus && slv_req_i.w_valid;
    axi_req_o.w = slv_req_i.w;
    // No bus write is outstanding while the CAN write is answered, so b_ready need not
    // wait for it.
    axi_req_o.b_ready = slv_req_i.b_ready;
    axi_req_o.ar_valid = bus_ar_valid;
    axi_req_o.ar = slv_req_i.ar;
    axi_req_o.r_ready = slv_req_i.r_ready && rd_state_q != RD_RESP;

    slv_rsp_o = '0;
    slv_rsp_o.aw_ready = (bus_aw_valid && axi_rsp_i.aw_ready) || can_aw_accept;
    slv_rsp_o.w_ready = (w_to_bus && axi_rsp_i.w_ready) || w_to_can;
    if (local_b_valid_q) begin
      slv_rsp_o.b_valid = 1'b1;
      slv_rsp_o.b.id = local_b_id_q;
      slv_rsp_o.b.resp = AXI_RESP_OKAY;
    end else begin
      slv_rsp_o.b_valid = axi_rsp_i.b_valid;
      slv_rsp_o.b = axi_rsp_i.b;
    end
    slv_rsp_o.ar_ready = bus_ar_accept || can_ar_accept;
    if (rd_state_q == RD_RESP) begin
      slv_rsp_o.r_valid = 1'b1;
      slv_rsp_o.r.id = can_rd_id_q;
      slv_rsp_o.r.data = can_rd_data_q;
      slv_rsp_o.r.resp = AXI_RESP_OKAY;
      slv_rsp_o.r.last = can_rd_beats_q == '0;
    end else begin
      slv_rsp_o.r_valid = axi_rsp_i.r_valid;
      slv_rsp_o.r = axi_rsp_i.r;
    end

    can_reg_o = '0;
    if (can_w_accept) begin
      can_reg_o.valid = 1'b1;
      can_reg_o.write = 1'b1;
      can_reg_o.addr  = can_wr_addr_q[CAN_REG_AW-1:0];
      can_reg_o.wdata = slv_req_i.w.data;
      can_reg_o.strb  = slv_req_i.w.strb;
    end else if (can_rd_issue) begin
      can_reg_o.valid = 1'b1;
      can_reg_o.addr  = can_rd_addr_q[CAN_REG_AW-1:0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb_clk @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_aw_stable :
  assert property (axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));
  a_w_stable :
  assert property (axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));
  a_ar_stable :
  assert property (axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));
  a_slv_b_stable :
  assert property (slv_rsp_o.b_valid && !slv_req_i.b_ready |=> slv_rsp_o.b_valid && $stable(
      slv_rsp_o.b
  ));
  a_slv_r_stable :
  assert property (slv_rsp_o.r_valid && !slv_req_i.r_ready |=> slv_rsp_o.r_valid && $stable(
      slv_rsp_o.r
  ));
  a_bus_b_expected :
  assert property (bus_b_accept |-> bus_wr_count_q != '0);
  a_bus_r_expected :
  assert property (bus_r_accept |-> bus_rd_count_q != '0);
  a_no_overlap_b :
  assert property (local_b_valid_q |-> bus_wr_count_q == '0);
  a_no_overlap_r :
  assert property (rd_state_q != RD_IDLE |-> bus_rd_count_q == '0);
  a_count_no_wrap :
  assert property (bus_aw_accept |-> bus_wr_count_q != '1);
  a_w_ahead_single :
  assert property (w_ahead_q |-> w_queue_q == '0);
  a_ar_target_kept :
  assert property (slv_req_i.ar_valid && !slv_rsp_o.ar_ready |=> ar_can == $past(ar_can));
`endif

endmodule
