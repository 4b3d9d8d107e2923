// Read side of the commit buffer: ordering holds, side-effecting read record and discards.
module flm_cb_read
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg       = FLM_CFG_DEFAULT,
  parameter type      axi_req_t = flm_pkg::axi_req_t,
  parameter type      axi_rsp_t = flm_pkg::axi_rsp_t
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  flm_mode_e                    mode_i,
  // Only the side-effecting windows of the register configuration are used.
  // verilator lint_off UNUSEDSIGNAL
  input  flm_regcfg_t                  cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                         run_i,
  input  logic                         accept_en_i,
  input  logic                         ignore_i,
  input  logic                         log_snap_i,
  input  logic                         ckpt_commit_i,
  input  logic        [CKPT_SEQ_W-1:0] ckpt_commit_seq_i,
  input  logic                         rb_start_i,
  // The release and the restored sequence are only checked by an assertion.
  // verilator lint_off UNUSEDSIGNAL
  input  logic                         rb_done_i,
  input  logic        [CKPT_SEQ_W-1:0] rb_restored_seq_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                         fatal_i,
  // The read side uses the read channels of the port structs only.
  // verilator lint_off UNUSEDSIGNAL
  input  axi_req_t                     slv_req_i,
  output axi_rsp_t                     slv_rsp_o,
  output axi_req_t                     mst_req_o,
  input  axi_rsp_t                     mst_rsp_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic        [AXI_ADDR_W-1:0] page_addr_o,
  input  logic                         page_hit_i,
  input  logic                         page_open_i,
  input  logic                         drained_i,
  input  logic                         writes_busy_i,
  output logic                         ckpt_req_o,
  output logic                         irq_mask_o
);

  localparam int unsigned NumIds = 1 << AXI_ID_W;
  localparam int unsigned CountW = 4;  // outstanding reads per ID
  localparam int unsigned LenW = 8;
  localparam int unsigned SeWindows = Cfg.se_windows;

  typedef enum logic [1:0] {
    SE_IDLE        = 2'd0,
    SE_WAIT_SNAP   = 2'd1,  // the boundary after the read has not been taken
    SE_WAIT_COMMIT = 2'd2,  // that checkpoint is streaming
    SE_GO          = 2'd3   // committed, waiting for earlier writes to finish
  } se_state_e;

  // CLASSIFY AR
  // The wide compares of a presented AR are registered, and a read is decided from its
  // second cycle at the port, since AXI4 keeps it stable until accepted. Only a read that
  // nothing can hold is accepted in its first cycle.
  logic se_window;
  logic se_now;
  logic seen_q;  // the AR at the port was there last cycle, unaccepted
  logic se_window_q;
  logic single_q;
  logic addr_match_q;
  logic is_se;
  logic replay_q;
  logic replay_match;
  logic present;
  logic [NumIds-1:0][CountW-1:0] out_count_q;
  logic [NumIds-1:0][CountW-1:0] out_count_d;
  logic [NumIds-1:0][CountW-1:0] discard_q;
  logic [NumIds-1:0][CountW-1:0] discard_d;
  logic id_idle;
  logic id_room;
  logic bus_r_shown;
  logic ar_out_valid_q;
  axi_ax_t ar_out_q;
  logic ar_free;

  logic rec_valid_q;  // the record lives
  logic rec_answered_q;  // its read was answered to the main since the last rollback
  logic rec_snap_after_q;  // a snapshot came after that answer
  logic [CKPT_SEQ_W-1:0] rec_seq_q;
  logic [AXI_ADDR_W-1:0] rec_addr_q;
  logic rec_filled_q;
  logic [DATA_W-1:0] rec_data_q;
  logic [1:0] rec_resp_q;
  logic se_out_q;  // the recorded read is on the bus
  logic [AXI_ID_W-1:0] se_id_q;
  se_state_e se_state_q, se_state_d;
  logic [CKPT_SEQ_W-1:0] last_seq_q;  // last committed checkpoint

  logic local_valid_q;
  logic [AXI_ID_W-1:0] local_id_q;
  logic [DATA_W-1:0] local_data_q;
  logic [1:0] local_resp_q;
  logic [LenW-1:0] local_beats_q;  // beats left after the current one
  logic local_replay_q;
  logic local_accept;

  always_comb begin
    se_window = 1'b0;
    for (int unsigned i = 0; i < SeWindows; i++) begin
      if (cfg_i.se_en[i]
          && (slv_req_i.ar.addr & cfg_i.se_mask[i]) == (cfg_i.se_base[i] & cfg_i.se_mask[i]))
      begin
        se_window = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else begin
      seen_q <= slv_req_i.ar_valid && !slv_rsp_o.ar_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    se_window_q  <= se_window;
    single_q     <= slv_req_i.ar.len == '0;
    addr_match_q <= slv_req_i.ar.addr == rec_addr_q;
  end

  assign se_now = mode_i == MODE_ROLLBACK && se_window;
  assign is_se = mode_i == MODE_ROLLBACK && se_window_q;
  assign replay_match = replay_q && rec_valid_q && single_q && addr_match_q;
  assign present = slv_req_i.ar_valid;
  assign id_idle = out_count_q[slv_req_i.ar.id] == '0;
  assign id_room = out_count_q[slv_req_i.ar.id] != '1;
  assign ar_free = !ar_out_valid_q || mst_rsp_i.ar_ready;
  assign bus_r_shown = mst_rsp_i.r_valid && discard_q[mst_rsp_i.r.id] == '0;
  assign page_addr_o = slv_req_i.ar.addr;

  // ACCEPT AR
  // Local answers wait until their ID has nothing on the bus, so per-ID order holds.
  logic accept_bus;
  logic accept_error;
  logic accept_replay;
  logic accept_se;
  logic replay_abandon;
  logic se_enter;
  logic page_wait;
  logic take_any;

  always_comb begin
    accept_bus = 1'b0;
    accept_error = 1'b0;
    accept_replay = 1'b0;
    accept_se = 1'b0;
    replay_abandon = 1'b0;
    se_enter = 1'b0;
    page_wait = 1'b0;
    if (mode_i == MODE_SPLIT) begin
      accept_bus = present && ar_free && id_room;
    end else if (!seen_q) begin
      accept_bus = present && !writes_busy_i && !replay_q && !se_now && ar_free && id_room;
    end else if (is_se) begin
      // A local answer must not displace a bus beat already shown to the main.
      if (replay_match) begin
        accept_replay = present && rec_filled_q && !local_valid_q && !bus_r_shown && id_idle;
      end else if (replay_q) begin
        replay_abandon = present;
      end else if (!single_q) begin
        accept_error = present && !local_valid_q && !bus_r_shown && id_idle;
      end else begin
        se_enter = present && se_state_q == SE_IDLE;
        accept_se = present && se_state_q == SE_GO && drained_i && !page_hit_i && id_idle
            && !se_out_q && ar_free;
      end
    end else begin
      page_wait  = present && page_hit_i;
      accept_bus = present && !page_hit_i && ar_free && id_room;
    end

    // The enable falls in the rollback start cycle, which is decided late, so it is
    // applied last.
    take_any = accept_bus || accept_error || accept_replay || accept_se;
    accept_bus = accept_bus && accept_en_i;
    accept_error = accept_error && accept_en_i;
    accept_replay = accept_replay && accept_en_i;
    accept_se = accept_se && accept_en_i;
    replay_abandon = replay_abandon && accept_en_i;
    se_enter = se_enter && accept_en_i;
    page_wait = page_wait && accept_en_i;
  end

  // SIDE-EFFECTING READ HOLD
  always_comb begin
    se_state_d = se_state_q;
    unique case (se_state_q)
      SE_IDLE: begin
        if (se_enter) begin
          se_state_d = log_snap_i ? SE_WAIT_COMMIT : SE_WAIT_SNAP;
        end
      end
      SE_WAIT_SNAP: begin
        if (log_snap_i) begin
          se_state_d = SE_WAIT_COMMIT;
        end
      end
      SE_WAIT_COMMIT: begin
        if (ckpt_commit_i) begin
          se_state_d = SE_GO;
        end
      end
      default: begin
        if (accept_se) begin
          se_state_d = SE_IDLE;
        end
      end
    endcase
    if (rb_start_i || fatal_i || mode_i != MODE_ROLLBACK) begin
      se_state_d = SE_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      se_state_q <= SE_IDLE;
      last_seq_q <= '0;
    end else begin
      se_state_q <= se_state_d;
      if (ckpt_commit_i) begin
        last_seq_q <= ckpt_commit_seq_i;
      end
    end
  end

  // AR TOWARD THE BUS
  // Once presented, the AR stays until accepted, through a rollback or a fatal hold.
  logic ar_load;

  assign ar_load = accept_bus || accept_se;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_out_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_out_valid_q <= 1'b1;
    end else if (mst_rsp_i.ar_ready) begin
      ar_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_out_q.id <= slv_req_i.ar.id;
      ar_out_q.addr <= slv_req_i.ar.addr;
      ar_out_q.len <= slv_req_i.ar.len;
      ar_out_q.size <= slv_req_i.ar.size;
      ar_out_q.burst <= slv_req_i.ar.burst;
      ar_out_q.lock <= slv_req_i.ar.lock;
      ar_out_q.cache <= slv_req_i.ar.cache;
      ar_out_q.prot <= slv_req_i.ar.prot;
      ar_out_q.qos <= slv_req_i.ar.qos;
    end
  end

  // BUS R
  logic [AXI_ID_W-1:0] r_id;
  logic r_discard;
  logic mst_r_ready;
  logic r_accept;
  logic r_done;
  logic rec_fill;

  assign r_id = mst_rsp_i.r.id;
  assign r_discard = discard_q[r_id] != '0;
  // Under a fatal hold every response is absorbed, so the bus is never blocked.
  assign mst_r_ready = run_i && (r_discard || fatal_i
      || (!local_valid_q && slv_req_i.r_ready && !ignore_i));
  assign r_accept = mst_rsp_i.r_valid && mst_r_ready;
  assign r_done = r_accept && mst_rsp_i.r.last;
  assign rec_fill = r_accept && se_out_q && r_id == se_id_q;

  // Every read still outstanding when a rollback starts is discarded, the one in the
  // AR register included. Nothing is accepted in the start cycle, so the counts to discard
  // are taken from the outstanding counts and the beat that ends this cycle alone. That
  // keeps the late start signal off the acceptance logic.
  logic start_r_done;

  assign start_r_done = run_i && mst_rsp_i.r_valid && mst_rsp_i.r.last && (r_discard || fatal_i);

  always_comb begin
    for (int unsigned i = 0; i < NumIds; i++) begin
      out_count_d[i] = out_count_q[i];
      discard_d[i]   = discard_q[i];
    end
    if (ar_load) begin
      out_count_d[slv_req_i.ar.id] = out_count_d[slv_req_i.ar.id] + 1'b1;
    end
    if (r_done) begin
      out_count_d[r_id] = out_count_d[r_id] - 1'b1;
      if (r_discard) begin
        discard_d[r_id] = discard_d[r_id] - 1'b1;
      end
    end
    if (rb_start_i) begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        discard_d[i] = out_count_q[i] - CountW'(start_r_done && r_id == AXI_ID_W'(i));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        out_count_q[i] <= '0;
        discard_q[i]   <= '0;
      end
    end else begin
      out_count_q <= out_count_d;
      discard_q   <= discard_d;
    end
  end

  // SIDE-EFFECTING READ RECORD
  // The record lives until a checkpoint commits whose snapshot came after the read was
  // answered to the main. A snapshot in the answer cycle counts, because the shadow holds
  // the results of that cycle. Any rollback while the record lives restores a state from
  // before the answer, so the record turns pending and the re-executed read is answered
  // from it. A commit in the rollback start cycle stands, and if it frees the record the
  // rollback restores a state after the answer.
  logic answer_bus;
  logic answer_replay;
  logic answered;
  logic rec_free;
  logic rec_pend;

  assign answer_bus = rec_fill && !r_discard;
  assign answer_replay = local_accept && local_replay_q;
  assign answered = rec_answered_q || answer_bus || answer_replay;
  assign rec_free = rec_valid_q && ckpt_commit_i && rec_snap_after_q;
  assign rec_pend = rb_start_i && rec_valid_q && !rec_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_answered_q <= 1'b0;
      rec_snap_after_q <= 1'b0;
      rec_seq_q <= '0;
      rec_addr_q <= '0;
      rec_filled_q <= 1'b0;
      rec_data_q <= '0;
      rec_resp_q <= '0;
      se_out_q <= 1'b0;
      se_id_q <= '0;
      replay_q <= 1'b0;
    end else begin
      if (rb_start_i) begin
        rec_answered_q   <= 1'b0;
        rec_snap_after_q <= 1'b0;
      end else begin
        rec_answered_q <= answered;
        if (log_snap_i && answered) begin
          rec_snap_after_q <= 1'b1;
        end
      end

      if (rec_pend) begin
        replay_q <= 1'b1;
      end else if (replay_abandon || answer_replay || mode_i != MODE_ROLLBACK) begin
        replay_q <= 1'b0;
      end

      // Another side-effecting read in place of the recorded one makes the record useless.
      if (rec_free || replay_abandon || mode_i != MODE_ROLLBACK) begin
        rec_valid_q <= 1'b0;
      end

      if (rec_fill) begin
        rec_filled_q <= 1'b1;
        rec_data_q <= mst_rsp_i.r.data;
        rec_resp_q <= mst_rsp_i.r.resp;
        se_out_q <= 1'b0;
      end

      if (accept_se) begin
        rec_valid_q <= 1'b1;
        rec_answered_q <= 1'b0;
        rec_snap_after_q <= 1'b0;
        rec_seq_q <= last_seq_q;
        rec_addr_q <= slv_req_i.ar.addr;
        rec_filled_q <= 1'b0;
        se_out_q <= 1'b1;
        se_id_q <= slv_req_i.ar.id;
      end
    end
  end

  // LOCAL R
  // SLVERR for a side-effecting burst and answers from the record.
  assign local_accept = local_valid_q && slv_req_i.r_ready && !ignore_i && local_beats_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_valid_q <= 1'b0;
      local_id_q <= '0;
      local_data_q <= '0;
      local_resp_q <= '0;
      local_beats_q <= '0;
      local_replay_q <= 1'b0;
    end else if (rb_start_i || fatal_i) begin
      local_valid_q <= 1'b0;
    end else if (accept_error) begin
      local_valid_q <= 1'b1;
      local_id_q <= slv_req_i.ar.id;
      local_data_q <= '0;
      local_resp_q <= AXI_RESP_SLVERR;
      local_beats_q <= slv_req_i.ar.len;
      local_replay_q <= 1'b0;
    end else if (accept_replay) begin
      local_valid_q <= 1'b1;
      local_id_q <= slv_req_i.ar.id;
      local_data_q <= rec_data_q;
      local_resp_q <= rec_resp_q;
      local_beats_q <= '0;
      local_replay_q <= 1'b1;
    end else if (local_valid_q && slv_req_i.r_ready && !ignore_i) begin
      if (local_beats_q == '0) begin
        local_valid_q <= 1'b0;
      end else begin
        local_beats_q <= local_beats_q - 1'b1;
      end
    end
  end

  // OUTPUTS
  assign ckpt_req_o = se_state_q == SE_WAIT_SNAP || (se_enter && !log_snap_i)
      || (page_wait && page_open_i && mode_i == MODE_ROLLBACK);
  assign irq_mask_o = replay_q;

  always_comb begin
    slv_rsp_o = '0;
    slv_rsp_o.ar_ready = accept_en_i && take_any;
    if (local_valid_q) begin
      slv_rsp_o.r_valid = !ignore_i;
      slv_rsp_o.r.id = local_id_q;
      slv_rsp_o.r.data = local_data_q;
      slv_rsp_o.r.resp = local_resp_q;
      slv_rsp_o.r.last = local_beats_q == '0;
    end else begin
      slv_rsp_o.r_valid = run_i && mst_rsp_i.r_valid && !r_discard && !ignore_i;
      slv_rsp_o.r = mst_rsp_i.r;
    end

    mst_req_o = '0;
    mst_req_o.ar_valid = ar_out_valid_q;
    mst_req_o.ar = ar_out_q;
    mst_req_o.r_ready = mst_r_ready;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb_clk @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_ar_stable :
  assert property (mst_req_o.ar_valid && !mst_rsp_i.ar_ready |=> mst_req_o.ar_valid && $stable(
      mst_req_o.ar
  ));
  a_slv_r_stable :
  assert property (slv_rsp_o.r_valid && !slv_req_i.r_ready && !ignore_i && !rb_start_i
      |=> ignore_i || slv_rsp_o.r_valid && $stable(
      slv_rsp_o.r
  ));
  a_r_expected :
  assert property (r_accept |-> out_count_q[r_id] != '0);
  a_discard_bound :
  assert property (r_accept |-> discard_q[r_id] <= out_count_q[r_id]);
  a_count_no_wrap :
  assert property (ar_load |-> out_count_q[slv_req_i.ar.id] != '1);
  a_se_single :
  assert property (accept_se |-> slv_req_i.ar.len == '0);
  a_start_no_accept :
  assert property (rb_start_i |-> !ar_load && (r_done == start_r_done));
  a_one_record :
  assert property (accept_se |-> !rec_valid_q || rec_free);
  a_replay_live :
  assert property (replay_q && mode_i == MODE_ROLLBACK |-> rec_valid_q);
  a_mask_from_start :
  assert property (rb_start_i && rec_valid_q && !rec_free |=> irq_mask_o);
  a_restore_not_older :
  assert property (rb_done_i && replay_q |-> rb_restored_seq_i - rec_seq_q < 32'h8000_0000);
  a_one_accept :
  assert property ($onehot0({accept_bus, accept_error, accept_replay, accept_se}));
  a_no_accept_held :
  assert property (!accept_en_i |-> !slv_rsp_o.ar_ready);
`endif

endmodule
