// Write tap on the main half's TCM port that reads ahead and feeds the undo log.
module flm_tcm_tap
  import flm_pkg::*;
#(
  // Cfg is unused here but kept so that every unit takes the same parameter list.
  // verilator lint_off UNUSEDPARAM
  parameter flm_cfg_t Cfg           = FLM_CFG_DEFAULT,
  // verilator lint_on UNUSEDPARAM
  parameter type      tcm_req_t     = flm_pkg::tcm_req_t,
  parameter type      tcm_rsp_t     = flm_pkg::tcm_rsp_t,
  parameter type      tcm_mem_req_t = flm_pkg::tcm_mem_req_t,
  parameter type      tcm_mem_rsp_t = flm_pkg::tcm_mem_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  // MAIN HALF PORT
  input  tcm_req_t main_tcm_req_i,
  output tcm_rsp_t main_tcm_rsp_o,

  // TCM MACRO PORT
  output tcm_mem_req_t tcm_mem_req_o,
  input  tcm_mem_rsp_t tcm_mem_rsp_i,

  // CONTROL
  input  logic tap_hold_i,
  input  logic log_enable_i,
  output logic tap_idle_o,

  // UNDO LOG
  input  logic       [ SEQ_W-1:0] log_seq_i,
  input  logic                    log_full_i,
  input  logic                    replay_busy_i,
  output logic                    seq_take_o,
  output logic                    append_valid_o,
  output log_entry_t              append_entry_o,
  input  logic                    replay_wr_valid_i,
  input  logic       [TCM_AW-1:0] replay_wr_addr_i,
  input  logic       [DATA_W-1:0] replay_wr_data_i
);

  // STATE
  logic                    active_q;  // first cycle after reset accepts nothing
  logic                    ready;
  logic                    accept;
  logic                    store_accept;
  logic                    forward_d;

  logic                    s1_valid_q;  // request accepted last cycle
  logic                    s1_write_q;
  logic                    s1_logged_q;
  logic                    s1_forward_q;
  logic       [TCM_AW-1:0] s1_addr_q;
  logic       [DATA_W-1:0] s1_wdata_q;
  logic       [STRB_W-1:0] s1_strb_q;
  logic       [ SEQ_W-1:0] s1_seq_q;
  logic                    s1_store;
  logic       [DATA_W-1:0] s1_old;
  logic       [DATA_W-1:0] s1_merged;
  logic       [DATA_W-1:0] last_data_q;  // doubleword written in the previous cycle

  logic                    s2_valid_q;
  log_entry_t              s2_entry_q;

  // ACCEPT
  // The full check has to cover stores in flight, so it uses the count taken at acceptance
  // rather than the append pointer.
  assign ready = active_q & ~tap_hold_i & ~replay_busy_i & ~(log_enable_i & log_full_i);
  assign accept = main_tcm_req_i.valid & ready;
  assign store_accept = accept & main_tcm_req_i.write;
  assign seq_take_o = store_accept & log_enable_i;
  assign forward_d = s1_store & (main_tcm_req_i.addr == s1_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s1_write_q <= 1'b0;
      s1_logged_q <= 1'b0;
      s1_forward_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      s1_valid_q <= accept;
      s1_write_q <= store_accept;
      s1_logged_q <= seq_take_o;
      s1_forward_q <= accept & forward_d;
      s2_valid_q <= s1_store & s1_logged_q;
    end
  end

  // Datapath registers are qualified by the valid bits above.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_addr_q  <= main_tcm_req_i.addr;
      s1_wdata_q <= main_tcm_req_i.wdata;
      s1_strb_q  <= main_tcm_req_i.strb;
      s1_seq_q   <= log_seq_i;
    end
    if (s1_store) begin
      last_data_q <= s1_merged;
    end
    if (s1_store && s1_logged_q) begin
      s2_entry_q.seq  <= s1_seq_q;
      s2_entry_q.addr <= s1_addr_q;
      s2_entry_q.data <= s1_old;
    end
  end

  // MERGE
  // The TCM returns the old doubleword for a read of the address written in the same
  // cycle, so the doubleword written last cycle is forwarded in its place.
  assign s1_store = s1_valid_q & s1_write_q;
  assign s1_old   = s1_forward_q ? last_data_q : tcm_mem_rsp_i.rdata;

  always_comb begin
    for (int unsigned i = 0; i < STRB_W; i++) begin
      s1_merged[i*8+:8] = s1_strb_q[i] ? s1_wdata_q[i*8+:8] : s1_old[i*8+:8];
    end
  end

  // TCM PORTS
  always_comb begin
    tcm_mem_req_o = '0;
    tcm_mem_req_o.re = accept;
    tcm_mem_req_o.raddr = main_tcm_req_i.addr;
    tcm_mem_req_o.we = s1_store | replay_wr_valid_i;
    tcm_mem_req_o.waddr = replay_wr_valid_i ? replay_wr_addr_i : s1_addr_q;
    tcm_mem_req_o.wdata = replay_wr_valid_i ? replay_wr_data_i : s1_merged;
    tcm_mem_req_o.wstrb = '1;
  end

  always_comb begin
    main_tcm_rsp_o = '0;
    main_tcm_rsp_o.ready = ready;
    main_tcm_rsp_o.rvalid = s1_valid_q & ~s1_write_q;
    main_tcm_rsp_o.rdata = s1_old;
  end

  // LOG APPEND
  assign append_valid_o = s2_valid_q;
  assign append_entry_o = s2_entry_q;
  assign tap_idle_o = ~s1_store & ~s2_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [TCM_AW-1:0] req_addr;

  assign req_addr = main_tcm_req_i.addr;

  a_ready_known :
  assert property (!$isunknown(ready));

  a_no_accept_while_held :
  assert property (accept |-> !tap_hold_i && !replay_busy_i);

  a_no_store_while_full :
  assert property (seq_take_o |-> !log_full_i);

  a_load_answered :
  assert property (accept && !main_tcm_req_i.write |=> main_tcm_rsp_o.rvalid);

  a_store_written :
  assert property (store_accept |=> tcm_mem_req_o.we && tcm_mem_req_o.waddr == $past(req_addr));

  a_store_appended :
  assert property (seq_take_o |=> ##1 append_valid_o && append_entry_o.seq == $past(log_seq_i, 2));

  a_write_port_free :
  assert property (replay_wr_valid_i |-> !s1_store);

  a_forward_from_store :
  assert property (s1_forward_q |-> $past(s1_store));
`endif

endmodule
