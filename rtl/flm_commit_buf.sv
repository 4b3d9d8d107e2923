// Output commit buffer on the main half's AXI4 port, with the CAN register bridge behind it.
module flm_commit_buf
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg       = FLM_CFG_DEFAULT,
  parameter type      axi_req_t = flm_pkg::axi_req_t,
  parameter type      axi_rsp_t = flm_pkg::axi_rsp_t
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  flm_mode_e                     mode_i,
  input  flm_regcfg_t                   cfg_i,
  input  logic                          snap_req_i,         // snap_req as the main sees it
  input  logic                          halt_i,             // halt as the main sees it
  input  logic                          log_snap_i,
  input  logic                          ckpt_commit_i,
  input  logic         [CKPT_SEQ_W-1:0] ckpt_commit_seq_i,
  input  logic                          rb_start_i,
  input  logic                          rb_done_i,
  input  logic         [CKPT_SEQ_W-1:0] rb_restored_seq_i,
  input  logic                          fatal_i,
  input  logic                          fatal_seen_i,       // fault collection sees a fatal fault
  input  logic                          mismatch_i,
  input  logic                          half_rst_next_i,    // the half resets assert next cycle
  input  axi_req_t                      main_axi_req_i,
  output axi_rsp_t                      main_axi_rsp_o,
  output axi_req_t                      axi_req_o,
  input  axi_rsp_t                      axi_rsp_i,
  output can_reg_req_t                  main_can_reg_o,
  input  can_reg_rsp_t                  main_can_reg_i,
  output logic                          cb_ckpt_req_o,
  output logic                          cb_bus_err_o,
  output logic                          cb_ce_o,            // corrected held beat
  output logic                          cb_cmd_ce_o,        // corrected held command
  output logic                          cb_ue_o,            // uncorrectable held beat or command
  output logic                          cb_se_replay_o,     // re-run read differs from its record
  output logic                          irq_mask_o
);

  localparam int unsigned WindowLsb = 16;  // 64 KiB CAN register window

  // REQUEST GATING
  // The rollback start and a fatal fault are seen late in their cycle S. A handshake in S
  // is discarded, nothing new enters the response registers from S on, and the ready
  // registers are 0 from S+1. They stay 0 up to the cycle after the release, because the
  // drop of the uncommitted writes happens in the release cycle. A response shown in S
  // stays until its handshake or the cycle before the main's reset asserts.
  logic ignore_q;
  logic stop;
  logic ignore;
  logic accept_en;
  logic rsp_drop;

  assign stop = rb_start_i || fatal_seen_i || (mismatch_i && mode_i == MODE_FAIL_SILENT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ignore_q <= 1'b0;
    end else if (rb_start_i) begin
      ignore_q <= 1'b1;
    end else if (rb_done_i) begin
      ignore_q <= 1'b0;
    end
  end

  // The main half is in reset during a rollback and under a fatal hold.
  assign ignore = ignore_q || stop || fatal_i;
  assign accept_en = !ignore;
  assign rsp_drop = ignore && half_rst_next_i;

  // WRITE AND READ SIDES
  // Each side drives its own channels of these structs, and the rest stays zero.
  // verilator lint_off UNUSEDSIGNAL
  axi_rsp_t wr_slv_rsp;
  axi_req_t wr_mst_req;
  axi_rsp_t rd_slv_rsp;
  axi_req_t rd_mst_req;
  // verilator lint_on UNUSEDSIGNAL
  axi_req_t mst_req;
  axi_rsp_t mst_rsp;
  logic [AXI_ADDR_W-1:0] page_addr;
  logic page_hit;
  logic page_open;
  logic drained;
  logic writes_held;
  logic wr_ckpt_req;
  logic rd_ckpt_req;
  logic aw_can;
  logic mst_aw_can;
  logic mst_ar_can;
  logic mst_aw_fwd;
  logic mst_w_can;
  logic can_done;
  logic mc_close;
  logic read_en;
  logic beat_ue;
  logic cmd_ue;

  // A write keeps the target that the window had when its AW was accepted.
  assign aw_can = cfg_i.can_win_en && main_axi_req_i.aw.addr[AXI_ADDR_W-1:WindowLsb]
      == cfg_i.can_win_base[AXI_ADDR_W-1:WindowLsb];

  // No AW or AR is taken while a snapshot is requested, so none is accepted in a snap_ack
  // cycle. A request waiting there belongs to the next interval.
  flm_cb_write #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_write (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mode_i       (mode_i),
    .aw_en_i      (accept_en && !snap_req_i),
    .w_en_i       (accept_en),
    .open_i       (accept_en),
    .ignore_i     (ignore),
    .half_rst_i   (half_rst_next_i),
    .log_snap_i   (log_snap_i),
    .ckpt_commit_i(ckpt_commit_i),
    .mismatch_i   (mismatch_i),
    .fatal_seen_i (fatal_seen_i),
    .fatal_i      (fatal_i),
    .rb_done_i    (rb_done_i),
    .halt_i       (halt_i),
    .slv_req_i    (main_axi_req_i),
    .aw_can_i     (aw_can),
    .slv_rsp_o    (wr_slv_rsp),
    .mst_req_o    (wr_mst_req),
    .mst_aw_can_o (mst_aw_can),
    .mst_aw_fwd_o (mst_aw_fwd),
    .mst_w_can_o  (mst_w_can),
    .can_done_i   (can_done),
    .mst_rsp_i    (mst_rsp),
    .page_addr_i  (page_addr),
    .page_hit_o   (page_hit),
    .page_open_o  (page_open),
    .drained_o    (drained),
    .writes_held_o(writes_held),
    .mc_close_o   (mc_close),
    .ckpt_req_o   (wr_ckpt_req),
    .bus_err_o    (cb_bus_err_o),
    .cb_ce_o      (cb_ce_o),
    .cb_ue_o      (beat_ue),
    .cmd_ce_o     (cb_cmd_ce_o),
    .cmd_ue_o     (cmd_ue)
  );

  assign cb_ue_o = beat_ue || cmd_ue;

  // The read side closes with the write side across a mode change.
  assign read_en = accept_en && !mc_close;

  flm_cb_read #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_read (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .mode_i           (mode_i),
    .cfg_i            (cfg_i),
    .accept_en_i      (read_en),
    .ar_en_i          (read_en && !snap_req_i),
    .ignore_i         (ignore),
    .rsp_drop_i       (rsp_drop),
    .log_snap_i       (log_snap_i),
    .ckpt_commit_i    (ckpt_commit_i),
    .ckpt_commit_seq_i(ckpt_commit_seq_i),
    .rb_start_i       (rb_start_i),
    .rb_done_i        (rb_done_i),
    .rb_restored_seq_i(rb_restored_seq_i),
    .fatal_i          (fatal_i),
    .slv_req_i        (main_axi_req_i),
    .slv_rsp_o        (rd_slv_rsp),
    .mst_req_o        (rd_mst_req),
    .mst_ar_can_o     (mst_ar_can),
    .mst_rsp_i        (mst_rsp),
    .page_addr_o      (page_addr),
    .page_hit_i       (page_hit),
    .page_open_i      (page_open),
    .drained_i        (drained),
    .writes_held_i    (writes_held),
    .ckpt_req_o       (rd_ckpt_req),
    .irq_mask_o       (irq_mask_o),
    .se_replay_o      (cb_se_replay_o)
  );

  assign cb_ckpt_req_o = wr_ckpt_req || rd_ckpt_req;

  // CHANNEL MERGE
  // Every field toward the main is a register. The readies of AW and AR are also 0 while
  // snap_req is 1.
  always_comb begin
    main_axi_rsp_o = '0;
    main_axi_rsp_o.aw_ready = wr_slv_rsp.aw_ready && !snap_req_i;
    main_axi_rsp_o.w_ready = wr_slv_rsp.w_ready;
    main_axi_rsp_o.b_valid = wr_slv_rsp.b_valid;
    main_axi_rsp_o.b = wr_slv_rsp.b;
    main_axi_rsp_o.ar_ready = rd_slv_rsp.ar_ready && !snap_req_i;
    main_axi_rsp_o.r_valid = rd_slv_rsp.r_valid;
    main_axi_rsp_o.r = rd_slv_rsp.r;

    mst_req = '0;
    mst_req.aw_valid = wr_mst_req.aw_valid;
    mst_req.aw = wr_mst_req.aw;
    mst_req.w_valid = wr_mst_req.w_valid;
    mst_req.w = wr_mst_req.w;
    mst_req.b_ready = wr_mst_req.b_ready;
    mst_req.ar_valid = rd_mst_req.ar_valid;
    mst_req.ar = rd_mst_req.ar;
    mst_req.r_ready = rd_mst_req.r_ready;
  end

  // SYSTEM MASTER AND CAN REGISTER BRIDGE
  flm_can_bridge #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_can_bridge (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .slv_req_i (mst_req),
    .aw_can_i  (mst_aw_can),
    .aw_fwd_i  (mst_aw_fwd),
    .w_can_i   (mst_w_can),
    .ar_can_i  (mst_ar_can),
    .slv_rsp_o (mst_rsp),
    .axi_req_o (axi_req_o),
    .axi_rsp_i (axi_rsp_i),
    .can_reg_o (main_can_reg_o),
    .can_reg_i (main_can_reg_i),
    .can_done_o(can_done)
  );

  // ASSERTIONS
  // A lockstep entry resets the halves while the port is closed for the mode change, so the
  // main may withdraw a request that waits there.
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
  // A response stays shown until its handshake, across a rollback start or a fatal fault,
  // up to the cycle before the main's reset asserts.
  a_main_b_stable :
  assert property (main_axi_rsp_o.b_valid && !main_axi_req_i.b_ready && !rsp_drop
      |=> main_axi_rsp_o.b_valid && $stable(
      main_axi_rsp_o.b
  ));
  a_main_r_stable :
  assert property (main_axi_rsp_o.r_valid && !main_axi_req_i.r_ready && !rsp_drop
      |=> main_axi_rsp_o.r_valid && $stable(
      main_axi_rsp_o.r
  ));
  // No assertion holds the main's waiting requests stable. An upset main may change a
  // waiting request, and the comparator reports it.

  // Readies from S+1 up to the cycle after the release
  a_no_accept_from_start :
  assert property (stop |=> !main_axi_rsp_o.aw_ready && !main_axi_rsp_o.w_ready
      && !main_axi_rsp_o.ar_ready);
  a_no_accept_in_rollback :
  assert property ($past(
      ignore_q || fatal_i
  ) |-> !main_axi_rsp_o.aw_ready && !main_axi_rsp_o.w_ready && !main_axi_rsp_o.ar_ready);
  a_start_discarded :
  assert property (stop |-> !u_write.aw_accept && !u_write.w_accept && !u_read.ar_accept);
  a_no_accept_in_snap :
  assert property (snap_req_i |-> !main_axi_rsp_o.aw_ready && !main_axi_rsp_o.ar_ready);
  a_no_accept_in_mode_change :
  assert property ($past(
      mc_close
  ) |-> !main_axi_rsp_o.aw_ready && !main_axi_rsp_o.w_ready && !main_axi_rsp_o.ar_ready);
  a_no_new_b_after_start :
  assert property (ignore && !(main_axi_rsp_o.b_valid && !main_axi_req_i.b_ready)
      |=> !main_axi_rsp_o.b_valid);
  a_no_new_r_after_start :
  assert property (ignore && !(main_axi_rsp_o.r_valid && !main_axi_req_i.r_ready)
      |=> !main_axi_rsp_o.r_valid);
  a_no_response_in_half_reset :
  assert property (rsp_drop |=> !main_axi_rsp_o.b_valid && !main_axi_rsp_o.r_valid);
  a_ctrl_known :
  assert property (!$isunknown(
      {
        main_axi_rsp_o.aw_ready,
        main_axi_rsp_o.w_ready,
        main_axi_rsp_o.b_valid,
        main_axi_rsp_o.ar_ready,
        main_axi_rsp_o.r_valid,
        axi_req_o.aw_valid,
        axi_req_o.w_valid,
        axi_req_o.ar_valid,
        main_can_reg_o.valid
      }
  ));
`endif

endmodule
