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
  input logic tap_hold_i,  // accept nothing in the next cycle
  input logic tap_discard_i,  // drop the handshake of this cycle
  input logic log_enable_i,
  output logic tap_idle_o,

  // UNDO LOG
  input  logic       [ SEQ_W-1:0] log_seq_i,
  input  logic                    log_full_i,
  input  logic                    log_full_next_i,
  input  logic                    replay_busy_i,
  output logic                    seq_take_o,
  output logic                    append_valid_o,
  output log_entry_t              append_entry_o,
  input  logic                    replay_wr_valid_i,
  input  logic       [TCM_AW-1:0] replay_wr_addr_i,
  input  logic       [DATA_W-1:0] replay_wr_data_i
);

  // STATE
  logic                    ready_q;  // port ready, decided a cycle ahead
  logic                    ready_d;
  logic                    accept;
  logic                    kept;  // accepted and not discarded
  logic                    store_accept;
  logic                    forward_d;

  logic                    s1_load_q;  // load accepted last cycle
  logic                    s1_store_q;  // store accepted last cycle
  logic                    s1_logged_q;
  logic                    s1_forward_q;  // select of the forward mux
  logic                    write_q;  // macro write enable
  logic       [TCM_AW-1:0] write_addr_q;
  logic       [DATA_W-1:0] write_data_q;
  logic       [STRB_W-1:0] write_strb_q;
  logic       [ SEQ_W-1:0] s1_seq_q;
  logic       [DATA_W-1:0] s1_old;
  logic       [DATA_W-1:0] s1_merged;
  logic       [DATA_W-1:0] forward_data_q;  // merged doubleword to forward, else 0

  logic                    s2_valid_q;
  log_entry_t              s2_entry_q;

  // ACCEPT
  // Ready is a flop, so it is decided from the state the next cycle starts with. The full
  // flag of that state already counts a store accepted in this cycle.
  assign ready_d = ~tap_hold_i & ~replay_busy_i & ~log_full_next_i;
  // A handshake in the rollback start cycle is discarded. Its read is harmless, but nothing
  // is written, logged or answered.
  assign accept = main_tcm_req_i.valid & ready_q;
  assign kept = accept & ~tap_discard_i;
  assign store_accept = kept & main_tcm_req_i.write;
  assign seq_take_o = store_accept & log_enable_i;
  assign forward_d = s1_store_q & (main_tcm_req_i.addr == write_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      s1_load_q <= 1'b0;
      s1_store_q <= 1'b0;
      s1_logged_q <= 1'b0;
      s1_forward_q <= 1'b0;
      write_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
      s1_load_q <= kept & ~main_tcm_req_i.write;
      s1_store_q <= store_accept;
      s1_logged_q <= seq_take_o;
      s1_forward_q <= kept & forward_d;
      write_q <= store_accept | replay_wr_valid_i;
      s2_valid_q <= s1_store_q & s1_logged_q;
    end
  end

  // WRITE REGISTER
  // The request is loaded whenever ready is 1, valid or not, so that valid only drives the
  // read enable and the stage flags. A store and a replay write never meet, because ready is
  // 0 from the replay request on.
  always_ff @(posedge clk_i) begin
    if (replay_wr_valid_i) begin
      write_addr_q <= replay_wr_addr_i;
      write_data_q <= replay_wr_data_i;
      write_strb_q <= '1;
    end else if (ready_q) begin
      write_addr_q <= main_tcm_req_i.addr;
      write_data_q <= main_tcm_req_i.wdata;
      write_strb_q <= main_tcm_req_i.strb;
    end
    if (ready_q) begin
      s1_seq_q <= log_seq_i;
    end
  end

  // MERGE
  // A request right after a store to its doubleword read the macro in the cycle of that
  // store's write, so its read data is undefined and the forwarding register stands in. The
  // register holds 0 unless it forwards, so the mux is one AND-OR gate behind the macro's
  // late read data.
  assign s1_old = (tcm_mem_rsp_i.rdata & {DATA_W{~s1_forward_q}}) | forward_data_q;

  always_comb begin
    for (int unsigned i = 0; i < STRB_W; i++) begin
      s1_merged[i*8+:8] = write_strb_q[i] ? write_data_q[i*8+:8] : s1_old[i*8+:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_data_q <= '0;
    end else begin
      forward_data_q <= kept && forward_d ? s1_merged : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_store_q && s1_logged_q) begin
      s2_entry_q.seq  <= s1_seq_q;
      s2_entry_q.addr <= write_addr_q;
      s2_entry_q.data <= s1_old;
    end
  end

  // TCM PORTS
  always_comb begin
    tcm_mem_req_o = '0;
    tcm_mem_req_o.re = accept;
    tcm_mem_req_o.raddr = main_tcm_req_i.addr;
    tcm_mem_req_o.we = write_q;
    tcm_mem_req_o.waddr = write_addr_q;
    tcm_mem_req_o.wdata = write_data_q;
    tcm_mem_req_o.wstrb = write_strb_q;
  end

  always_comb begin
    main_tcm_rsp_o = '0;
    main_tcm_rsp_o.ready = ready_q;
    main_tcm_rsp_o.rvalid = s1_load_q;
    main_tcm_rsp_o.rdata = s1_old;
  end

  // LOG APPEND
  assign append_valid_o = s2_valid_q;
  assign append_entry_o = s2_entry_q;
  assign tap_idle_o = ~s1_store_q & ~s2_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [TCM_AW-1:0] req_addr;
  logic [DATA_W-1:0] req_wdata;
  logic [STRB_W-1:0] req_strb;

  assign req_addr  = main_tcm_req_i.addr;
  assign req_wdata = main_tcm_req_i.wdata;
  assign req_strb  = main_tcm_req_i.strb;

  a_ready_known :
  assert property (!$isunknown(ready_q));

  a_no_accept_after_hold :
  assert property (tap_hold_i || replay_busy_i |=> !ready_q);

  a_no_store_while_full :
  assert property (seq_take_o |-> !log_full_i);

  a_load_answered :
  assert property (kept && !main_tcm_req_i.write |=> main_tcm_rsp_o.rvalid);

  a_discarded :
  assert property (accept && tap_discard_i |-> !seq_take_o ##1 !main_tcm_rsp_o.rvalid
      && !tcm_mem_req_o.we);

  a_store_written :
  assert property (store_accept |=> tcm_mem_req_o.we && tcm_mem_req_o.waddr == $past(
      req_addr
  ) && tcm_mem_req_o.wdata == $past(
      req_wdata
  ) && tcm_mem_req_o.wstrb == $past(
      req_strb
  ));

  a_store_appended :
  assert property (seq_take_o |=> ##1 append_valid_o && append_entry_o.seq == $past(log_seq_i, 2));

  a_write_port_free :
  assert property (replay_wr_valid_i |-> !accept && !s1_store_q);

  a_replay_write_full :
  assert property (replay_wr_valid_i |=> tcm_mem_req_o.we && tcm_mem_req_o.wstrb == '1);

  a_forward_from_store :
  assert property (s1_forward_q |-> $past(s1_store_q));

  a_forward_zero :
  assert property (!s1_forward_q |-> forward_data_q == '0);

  // COVER POINTS
  // Store waiting at a full log
  c_store_at_full_log :
  cover property (main_tcm_req_i.valid && main_tcm_req_i.write && log_full_i && !ready_q);

  // Stores to one doubleword back to back
  c_store_after_store :
  cover property (store_accept && forward_d);

  // Load right after a store
  c_load_forwarded :
  cover property (kept && !main_tcm_req_i.write && forward_d);

  // Handshake in the rollback start cycle
  c_discard_at_rollback :
  cover property (accept && tap_discard_i);
`endif

endmodule
