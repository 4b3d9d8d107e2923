// Registers the system master and routes accesses of the CAN register window to the main copies.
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
  input  axi_req_t     slv_req_i,
  input  logic         aw_can_i,   // offered AW was accepted into the CAN window
  input  logic         aw_fwd_i,   // offered AW is a split write
  input  logic         w_can_i,    // offered W beat belongs to a write to the CAN window
  input  logic         ar_can_i,   // offered AR was accepted into the CAN window
  output axi_rsp_t     slv_rsp_o,
  output axi_req_t     axi_req_o,
  input  axi_rsp_t     axi_rsp_i,
  output can_reg_req_t can_reg_o,
  input  can_reg_rsp_t can_reg_i,
  output logic         can_done_o  // last access of a held window write
);

  localparam int unsigned CountW = 6;  // outstanding bus writes, above the buffer's 32 entries
  localparam int unsigned RdCountW = 5;  // outstanding bus reads, at most 15
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;

  typedef logic [CAN_REG_AW-1:0] can_addr_t;

  typedef enum logic [2:0] {
    RD_IDLE   = 3'd0,
    RD_ISSUE  = 3'd1,
    RD_ACCESS = 3'd2,  // the read access is on the register port
    RD_DATA   = 3'd3,  // read data of that access
    RD_RESP   = 3'd4
  } rd_state_e;

  // BEAT ADDRESSES
  // The step mask covers the address bits that advance from beat to beat. It is 0 for
  // FIXED, the bits below the wrap boundary for a WRAP burst that AXI4 allows, and all
  // ones otherwise, so the reserved type and every malformed WRAP step as INCR.
  function automatic can_addr_t size_mask(input logic [2:0] size);
    return can_addr_t'((CAN_REG_AW'(1) << size) - 1'b1);
  endfunction

  function automatic can_addr_t step_mask(input logic [1:0] burst, input logic [7:0] len,
                                          input logic [2:0] size, input can_addr_t addr);
    can_addr_t low;
    logic wrap_ok;
    low = size_mask(size);
    wrap_ok = len inside {8'd1, 8'd3, 8'd7, 8'd15} && (addr & low) == '0;
    if (burst == BurstFixed) begin
      return '0;
    end else if (burst == BurstWrap && wrap_ok) begin
      return (can_addr_t'(len[3:0]) << size) | low;
    end
    return '1;
  endfunction

  function automatic can_addr_t beat_next(input can_addr_t addr, input can_addr_t low,
                                          input can_addr_t step);
    can_addr_t incr;
    incr = (addr | low) + 1'b1;
    return (addr & ~step) | (incr & step);
  endfunction

  // WRITE ROUTING
  // Every W beat on offer carries its target, so bus and window writes need not wait for
  // each other. Split writes answer the main, and there a window write waits for every bus
  // B and a bus AW for the window B, so that the B order per ID holds without tracking IDs.
  // A window write takes its first beat together with its AW when it can. Its first access
  // waits until the older bus write has handed its AW and last beat to the bus, and a younger
  // bus AW waits for that first access, so that release order holds on both ports.
  logic aw_valid_q;
  axi_ax_t aw_q;
  logic w_valid_q;
  axi_w_t w_q;
  logic can_wr_active_q;  // AW taken, beats to come
  logic can_wr_first_q;  // no beat taken yet
  logic can_wr_fwd_q;
  logic [AXI_ID_W-1:0] can_wr_id_q;
  can_addr_t can_wr_addr_q;  // start address, then the address of the last beat taken
  can_addr_t can_wr_low_q;  // address bits below the beat size
  can_addr_t can_wr_step_q;
  can_addr_t can_wr_next;
  logic local_b_valid_q;
  logic [AXI_ID_W-1:0] local_b_id_q;
  logic can_done_q;
  logic [CountW-1:0] bus_wr_count_q;
  logic fwd_busy;
  logic can_slot_free;
  logic can_fwd_ok;
  logic rd_holds;
  logic bus_clear;
  logic can_first_pending;
  logic bus_aw_take;
  logic can_aw_take;
  logic bus_w_take;
  logic can_w_cur;
  logic can_w_new;
  logic can_w_take;
  logic can_w_fwd;
  can_addr_t can_w_addr;
  logic bus_b_accept;

  assign fwd_busy = (can_wr_active_q && can_wr_fwd_q) || local_b_valid_q;
  assign bus_clear = (!aw_valid_q || axi_rsp_i.aw_ready) && (!w_valid_q || axi_rsp_i.w_ready);
  assign can_first_pending = can_wr_active_q && can_wr_first_q;
  assign can_w_cur = slv_req_i.w_valid && w_can_i && can_wr_active_q
      && !(can_wr_first_q && (rd_holds || !bus_clear));
  assign can_slot_free = !can_wr_active_q || (can_w_cur && slv_req_i.w.last);
  assign can_fwd_ok = !can_wr_active_q && !local_b_valid_q && bus_wr_count_q == '0;
  assign can_aw_take = slv_req_i.aw_valid && aw_can_i && (aw_fwd_i ? can_fwd_ok : can_slot_free);
  assign can_w_new = slv_req_i.w_valid && w_can_i && !can_wr_active_q && can_aw_take
      && !rd_holds && bus_clear;
  assign can_w_take = can_w_cur || can_w_new;
  assign can_w_fwd = can_w_new ? aw_fwd_i : can_wr_fwd_q;
  assign can_wr_next = beat_next(can_wr_addr_q, can_wr_low_q, can_wr_step_q);
  assign can_w_addr = can_w_new ? slv_req_i.aw.addr[CAN_REG_AW-1:0]
      : can_wr_first_q ? can_wr_addr_q : can_wr_next;
  assign bus_aw_take = slv_req_i.aw_valid && !aw_can_i && !fwd_busy && !can_first_pending
      && (!aw_valid_q || axi_rsp_i.aw_ready);
  assign bus_w_take = slv_req_i.w_valid && !w_can_i && (!w_valid_q || axi_rsp_i.w_ready);
  assign bus_b_accept = axi_rsp_i.b_valid && slv_req_i.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      w_valid_q <= 1'b0;
      w_q <= '0;
      bus_wr_count_q <= '0;
    end else begin
      if (bus_aw_take) begin
        aw_valid_q <= 1'b1;
        aw_q <= slv_req_i.aw;
      end else if (axi_rsp_i.aw_ready) begin
        aw_valid_q <= 1'b0;
      end
      if (bus_w_take) begin
        w_valid_q <= 1'b1;
        w_q <= slv_req_i.w;
      end else if (axi_rsp_i.w_ready) begin
        w_valid_q <= 1'b0;
      end
      bus_wr_count_q <= bus_wr_count_q + CountW'(bus_aw_take) - CountW'(bus_b_accept);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      can_wr_active_q <= 1'b0;
      can_wr_first_q <= 1'b0;
      can_wr_fwd_q <= 1'b0;
      can_wr_id_q <= '0;
      can_wr_addr_q <= '0;
      can_wr_low_q <= '0;
      can_wr_step_q <= '0;
      local_b_valid_q <= 1'b0;
      local_b_id_q <= '0;
      can_done_q <= 1'b0;
    end else begin
      if (can_aw_take) begin
        can_wr_active_q <= !(can_w_new && slv_req_i.w.last);
        can_wr_first_q <= !can_w_new;
        can_wr_fwd_q <= aw_fwd_i;
        can_wr_id_q <= slv_req_i.aw.id;
        can_wr_addr_q <= slv_req_i.aw.addr[CAN_REG_AW-1:0];
        can_wr_low_q <= size_mask(slv_req_i.aw.size);
        can_wr_step_q <= step_mask(
            slv_req_i.aw.burst,
            slv_req_i.aw.len,
            slv_req_i.aw.size,
            slv_req_i.aw.addr[CAN_REG_AW-1:0]
        );
      end else if (can_w_cur) begin
        can_wr_first_q <= 1'b0;
        can_wr_addr_q  <= can_w_addr;
        if (slv_req_i.w.last) begin
          can_wr_active_q <= 1'b0;
        end
      end

      // The write that ends here is the one already active, or a single beat taken with
      // its AW.
      can_done_q <= can_w_take && slv_req_i.w.last && !can_w_fwd;
      if (can_w_take && slv_req_i.w.last && can_w_fwd) begin
        local_b_valid_q <= 1'b1;
        local_b_id_q <= can_w_new ? slv_req_i.aw.id : can_wr_id_q;
      end else if (local_b_valid_q && slv_req_i.b_ready) begin
        local_b_valid_q <= 1'b0;
      end
    end
  end

  assign can_done_o = can_done_q;

  // READ ROUTING
  // A CAN read is one register access per beat, with its data one cycle after the access.
  // It starts once every bus read has its last beat, and a bus AR waits for it to end.
  logic ar_valid_q;
  axi_ax_t ar_q;
  rd_state_e rd_state_q;
  logic [AXI_ID_W-1:0] can_rd_id_q;
  can_addr_t can_rd_addr_q;  // address of the current beat
  can_addr_t can_rd_low_q;
  can_addr_t can_rd_step_q;
  logic [7:0] can_rd_beats_q;  // beats left after the current one
  logic [DATA_W-1:0] can_rd_data_q;
  logic [RdCountW-1:0] bus_rd_count_q;
  logic bus_ar_take;
  logic can_ar_take;
  logic bus_r_accept;
  logic can_rd_issue;
  logic can_rd_first_q;  // no access of the read made yet

  assign bus_ar_take = slv_req_i.ar_valid && !ar_can_i && rd_state_q == RD_IDLE
      && (!ar_valid_q || axi_rsp_i.ar_ready);
  assign can_ar_take = slv_req_i.ar_valid && ar_can_i && rd_state_q == RD_IDLE
      && bus_rd_count_q == '0;
  assign bus_r_accept = axi_rsp_i.r_valid && slv_req_i.r_ready;
  // A read holds the register port from its first access to its last, and a window write
  // that has made its first access keeps it up to its last.
  assign can_rd_issue = rd_state_q == RD_ISSUE && !can_w_take
      && !(can_wr_active_q && !can_wr_first_q);
  assign rd_holds = rd_state_q != RD_IDLE && !(rd_state_q == RD_ISSUE && can_rd_first_q)
      && !(rd_state_q != RD_ISSUE && can_rd_beats_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
      bus_rd_count_q <= '0;
    end else begin
      if (bus_ar_take) begin
        ar_valid_q <= 1'b1;
        ar_q <= slv_req_i.ar;
      end else if (axi_rsp_i.ar_ready) begin
        ar_valid_q <= 1'b0;
      end
      bus_rd_count_q <= bus_rd_count_q + RdCountW'(bus_ar_take)
          - RdCountW'(bus_r_accept && axi_rsp_i.r.last);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RD_IDLE;
      can_rd_id_q <= '0;
      can_rd_addr_q <= '0;
      can_rd_low_q <= '0;
      can_rd_step_q <= '0;
      can_rd_beats_q <= '0;
      can_rd_data_q <= '0;
      can_rd_first_q <= 1'b0;
    end else begin
      if (can_ar_take) begin
        can_rd_first_q <= 1'b1;
      end else if (can_rd_issue) begin
        can_rd_first_q <= 1'b0;
      end
      unique case (rd_state_q)
        RD_IDLE: begin
          if (can_ar_take) begin
            rd_state_q <= RD_ISSUE;
            can_rd_id_q <= slv_req_i.ar.id;
            can_rd_addr_q <= slv_req_i.ar.addr[CAN_REG_AW-1:0];
            can_rd_low_q <= size_mask(slv_req_i.ar.size);
            can_rd_step_q <= step_mask(
                slv_req_i.ar.burst,
                slv_req_i.ar.len,
                slv_req_i.ar.size,
                slv_req_i.ar.addr[CAN_REG_AW-1:0]
            );
            can_rd_beats_q <= slv_req_i.ar.len;
          end
        end
        RD_ISSUE: begin
          if (can_rd_issue) begin
            rd_state_q <= RD_ACCESS;
          end
        end
        RD_ACCESS: begin
          rd_state_q <= RD_DATA;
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
              can_rd_addr_q <= beat_next(can_rd_addr_q, can_rd_low_q, can_rd_step_q);
            end
          end
        end
      endcase
    end
  end

  // REGISTER PORT
  // One access per cycle, a write beat before a waiting read access
  can_reg_req_t can_reg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      can_reg_q <= '0;
    end else begin
      can_reg_q <= '0;
      if (can_w_take) begin
        can_reg_q.valid <= 1'b1;
        can_reg_q.write <= 1'b1;
        can_reg_q.addr  <= can_w_addr;
        can_reg_q.wdata <= slv_req_i.w.data;
        can_reg_q.strb  <= slv_req_i.w.strb;
      end else if (can_rd_issue) begin
        can_reg_q.valid <= 1'b1;
        can_reg_q.addr  <= can_rd_addr_q;
      end
    end
  end

  assign can_reg_o = can_reg_q;

  // OUTPUTS
  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.aw = aw_q;
    axi_req_o.w_valid = w_valid_q;
    axi_req_o.w = w_q;
    axi_req_o.b_ready = slv_req_i.b_ready;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.ar = ar_q;
    // No bus beat can arrive during a CAN read, so the register needs no gate.
    axi_req_o.r_ready = slv_req_i.r_ready;

    slv_rsp_o = '0;
    slv_rsp_o.aw_ready = bus_aw_take || can_aw_take;
    slv_rsp_o.w_ready = bus_w_take || can_w_take;
    if (local_b_valid_q) begin
      slv_rsp_o.b_valid = 1'b1;
      slv_rsp_o.b.id = local_b_id_q;
      slv_rsp_o.b.resp = AXI_RESP_OKAY;
    end else begin
      slv_rsp_o.b_valid = axi_rsp_i.b_valid;
      slv_rsp_o.b = axi_rsp_i.b;
    end
    slv_rsp_o.ar_ready = bus_ar_take || can_ar_take;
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
  a_bus_b_expected :
  assert property (bus_b_accept |-> bus_wr_count_q != '0);
  a_bus_r_expected :
  assert property (bus_r_accept |-> bus_rd_count_q != '0);
  a_no_overlap_b :
  assert property (local_b_valid_q |-> bus_wr_count_q == '0 && !axi_rsp_i.b_valid);
  a_no_overlap_r :
  assert property (rd_state_q != RD_IDLE |-> bus_rd_count_q == '0 && !axi_rsp_i.r_valid);
  a_count_no_wrap :
  assert property (bus_aw_take |-> bus_wr_count_q != '1);
  a_can_w_with_aw :
  assert property (slv_req_i.w_valid && w_can_i && !can_wr_active_q |-> slv_req_i.aw_valid
      && aw_can_i);
  a_can_w_after_read :
  assert property (can_w_take && (can_w_new || can_wr_first_q) |-> !rd_holds);
  a_can_w_after_bus :
  assert property (can_w_take && (can_w_new || can_wr_first_q) |=> !aw_valid_q && !w_valid_q);
  a_one_access :
  assert property (!(can_w_take && can_rd_issue));

  // Beat addresses
  function automatic can_addr_t expected_step(input logic [1:0] burst, input logic [7:0] len,
                                              input logic [2:0] size, input can_addr_t addr);
    int unsigned beats;
    beats = 32'(len) + 1;
    if (burst == BurstFixed) begin
      return '0;
    end
    if (burst == BurstWrap && beats inside {2, 4, 8, 16} && 32'(addr) % (32'(1) << size) == 0) begin
      return can_addr_t'((beats << size) - 1);
    end
    return '1;
  endfunction

  logic can_rd_step;
  assign can_rd_step = rd_state_q == RD_RESP && slv_req_i.r_ready && can_rd_beats_q != '0;

  a_wr_mask :
  assert property (can_aw_take |=> can_wr_step_q == $past(
      expected_step(
          slv_req_i.aw.burst, slv_req_i.aw.len, slv_req_i.aw.size, slv_req_i.aw.addr[CAN_REG_AW-1:0]
      )
  ) && can_wr_low_q == $past(
      can_addr_t'((32'(1) << slv_req_i.aw.size) - 1)
  ));
  a_wr_beat0_with_aw :
  assert property (can_w_new |=> can_reg_o.valid && can_reg_o.write && can_reg_o.addr == $past(
      slv_req_i.aw.addr[CAN_REG_AW-1:0]
  ));
  a_wr_start_loaded :
  assert property (can_aw_take |=> can_wr_addr_q == $past(slv_req_i.aw.addr[CAN_REG_AW-1:0]));
  a_wr_start_kept :
  assert property (can_wr_first_q && !can_aw_take |=> $stable(can_wr_addr_q));
  a_wr_beat0 :
  assert property (can_w_cur && can_wr_first_q |=> can_reg_o.addr == $past(can_wr_addr_q));
  a_wr_fixed :
  assert property (can_w_cur && !can_wr_first_q && can_wr_step_q == '0
      |-> can_w_addr == can_wr_addr_q);
  a_wr_in_block :
  assert property (can_w_cur && !can_wr_first_q
      |-> ((can_w_addr ^ can_wr_addr_q) & ~can_wr_step_q) == '0);
  a_wr_step_aligned :
  assert property (can_w_cur && !can_wr_first_q && can_wr_step_q != '0
      |-> (can_w_addr & can_wr_low_q) == '0 && can_w_addr != can_wr_addr_q);

  a_rd_mask :
  assert property (can_ar_take |=> can_rd_step_q == $past(
      expected_step(
          slv_req_i.ar.burst, slv_req_i.ar.len, slv_req_i.ar.size, slv_req_i.ar.addr[CAN_REG_AW-1:0]
      )
  ) && can_rd_low_q == $past(
      can_addr_t'((32'(1) << slv_req_i.ar.size) - 1)
  ));
  a_rd_start_loaded :
  assert property (can_ar_take |=> can_rd_addr_q == $past(slv_req_i.ar.addr[CAN_REG_AW-1:0]));
  a_rd_addr_kept :
  assert property (rd_state_q != RD_IDLE && !can_rd_step |=> $stable(can_rd_addr_q));
  a_rd_access :
  assert property (can_rd_issue |=> can_reg_o.valid && !can_reg_o.write && can_reg_o.addr == $past(
      can_rd_addr_q
  ));
  a_rd_fixed :
  assert property (can_rd_step && can_rd_step_q == '0 |=> $stable(can_rd_addr_q));
  a_rd_in_block :
  assert property (can_rd_step |=> ((can_rd_addr_q ^ $past(can_rd_addr_q)) & ~can_rd_step_q) == '0);
  a_rd_step_aligned :
  assert property (can_rd_step && can_rd_step_q != '0
      |=> (can_rd_addr_q & can_rd_low_q) == '0 && can_rd_addr_q != $past(
      can_rd_addr_q
  ));
`endif

endmodule
