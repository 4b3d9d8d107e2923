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
  // Only the side-effecting and CAN windows of the register configuration are used.
  // verilator lint_off UNUSEDSIGNAL
  input  flm_regcfg_t                  cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                         accept_en_i,        // the main's requests count
  input  logic                         ar_en_i,            // an AR handshake counts
  input  logic                         ignore_i,           // the main gets no responses
  input  logic                         rsp_drop_i,         // the main's reset asserts next cycle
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
  output logic                         mst_ar_can_o,       // queued read targets the CAN window
  input  axi_rsp_t                     mst_rsp_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic        [AXI_ADDR_W-1:0] page_addr_o,
  input  logic                         page_hit_i,
  input  logic                         page_open_i,
  input  logic                         drained_i,
  input  logic                         writes_held_i,
  output logic                         ckpt_req_o,
  output logic                         irq_mask_o,
  output logic                         se_replay_o         // re-run read differs from the record
);

  localparam int unsigned NumIds = 1 << AXI_ID_W;
  localparam int unsigned CountW = 4;  // outstanding reads per ID
  localparam int unsigned TotalW = 5;
  localparam int unsigned OutLimit = 15;  // outstanding reads, all IDs together
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned LenW = 8;
  localparam int unsigned SeWindows = Cfg.se_windows;
  localparam int unsigned WindowLsb = 16;  // 64 KiB CAN register window
  localparam int unsigned CompareWait = 4;  // acceptance to the cycle its compare is seen

  typedef enum logic [1:0] {
    SE_IDLE        = 2'd0,
    SE_WAIT_SNAP   = 2'd1,  // the boundary after the read has not been taken
    SE_WAIT_COMMIT = 2'd2,  // that checkpoint is streaming
    SE_GO          = 2'd3   // committed, waiting for earlier writes to finish
  } se_state_e;

  // What an AR accepted next cycle turns into
  typedef enum logic [1:0] {
    ACT_BUS    = 2'd0,
    ACT_SE     = 2'd1,
    ACT_REPLAY = 2'd2,
    ACT_ERROR  = 2'd3
  } ar_act_e;

  typedef struct packed {
    axi_ax_t ar;
    logic    can;
  } ar_entry_t;

  typedef struct packed {
    axi_r_t r;
    logic   replay;  // the answer from the record
  } r_entry_t;

  // CLASSIFY AR
  logic se_window;
  logic single;
  logic ar_match;
  logic is_se;
  logic replay_q;
  logic replay_match;
  logic ar_can_now;
  logic [NumIds-1:0][CountW-1:0] out_count_q;
  logic [NumIds-1:0][CountW-1:0] out_count_d;
  logic [NumIds-1:0][CountW-1:0] discard_q;
  logic [NumIds-1:0][CountW-1:0] discard_d;
  logic [TotalW-1:0] total_q;
  logic [TotalW-1:0] total_d;
  logic id_idle;

  logic rec_valid_q;  // the record lives
  logic rec_accepted_q;  // its read was accepted since the last rollback
  logic rec_snap_after_q;  // a snapshot came after that acceptance
  logic [CKPT_SEQ_W-1:0] rec_seq_q;
  axi_ax_t rec_ar_q;  // AR fields as issued
  logic rec_filled_q;
  logic [DATA_W-1:0] rec_data_q;
  logic [1:0] rec_resp_q;
  logic se_out_q;  // the recorded read is queued or on the bus
  logic [AXI_ID_W-1:0] se_id_q;
  se_state_e se_state_q, se_state_d;
  logic [CKPT_SEQ_W-1:0] last_seq_q;  // last committed checkpoint

  logic local_valid_q;
  logic local_valid_d;
  logic [AXI_ID_W-1:0] local_id_q;
  logic [DATA_W-1:0] local_data_q;
  logic [1:0] local_resp_q;
  logic [LenW-1:0] local_beats_q;  // beats left after the current one
  logic local_replay_q;
  logic local_push;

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

  assign single = slv_req_i.ar.len == '0;
  assign ar_match = slv_req_i.ar == rec_ar_q;
  assign is_se = mode_i == MODE_ROLLBACK && se_window;
  assign replay_match = replay_q && rec_valid_q && ar_match;
  assign id_idle = out_count_q[slv_req_i.ar.id] == '0;
  assign page_addr_o = slv_req_i.ar.addr;

  // A read keeps the target that the window had when the main's port accepted it.
  assign ar_can_now = cfg_i.can_win_en && slv_req_i.ar.addr[AXI_ADDR_W-1:WindowLsb]
      == cfg_i.can_win_base[AXI_ADDR_W-1:WindowLsb];

  // ACCEPT AR
  // The action of an accepted AR was decided at the end of the cycle before, together
  // with ar_ready.
  logic ar_ready_q;
  ar_act_e act_q;
  logic ar_accept;
  logic waiting;
  logic accept_bus;
  logic accept_error;
  logic accept_replay;
  logic accept_se;
  logic accept_window;
  logic wait_load;
  logic issue;
  logic ar_load;
  ar_entry_t ar_in;

  assign ar_accept = slv_req_i.ar_valid && ar_ready_q && ar_en_i;
  assign waiting = slv_req_i.ar_valid && !ar_accept;
  assign accept_bus = ar_accept && act_q == ACT_BUS;
  assign accept_se = ar_accept && act_q == ACT_SE;
  assign accept_replay = ar_accept && act_q == ACT_REPLAY;
  assign accept_error = ar_accept && act_q == ACT_ERROR;

  // In fail-silent mode a read in a window is judged like any other, so the window is
  // decoded again at acceptance.
  assign accept_window = accept_bus && mode_i == MODE_FAIL_SILENT && se_window;
  assign wait_load = accept_se || accept_window;
  assign ar_load = (accept_bus && !accept_window) || issue;

  // COMPARE WAIT
  // A read in a side-effecting window reaches the queue only once fault collection has
  // seen no fault up to the cycle that covers its acceptance. The port takes nothing else
  // meanwhile, so one stage of AR fields is enough and the queue order stays acceptance
  // order. A fault in between drops the read before it is counted or recorded.
  logic [CompareWait-1:0] wait_q;
  logic [CompareWait-1:0] wait_d;
  ar_entry_t wait_ar_q;
  logic wait_se_q;  // a rollback-mode read that takes the record
  logic wait_snap_q;  // a snapshot came after its acceptance

  always_comb begin
    wait_d[0] = wait_load;
    for (int unsigned s = 1; s < CompareWait; s++) begin
      wait_d[s] = wait_q[s-1] && !ignore_i;
    end
  end

  assign issue = wait_q[CompareWait-1] && !ignore_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      wait_se_q <= 1'b0;
      wait_snap_q <= 1'b0;
    end else begin
      wait_q <= wait_d;
      if (wait_load) begin
        wait_se_q <= accept_se;
      end
      if (wait_load) begin
        wait_snap_q <= 1'b0;
      end else if (log_snap_i) begin
        wait_snap_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wait_load) begin
      wait_ar_q <= '{ar: slv_req_i.ar, can: ar_can_now};
    end
  end

  assign ar_in = issue ? wait_ar_q : '{ar: slv_req_i.ar, can: ar_can_now};

  // READ QUEUE
  // Accepted reads wait here for the bus or the CAN copies. The queue is never flushed,
  // so a read accepted before a rollback still leaves and its response is discarded.
  ar_entry_t [QueueDepth-1:0] queue_q;
  logic [QueueDepth-1:0] queue_valid_q;
  logic queue_rd_q;
  logic queue_wr_q;
  logic queue_pop;
  logic [1:0] queue_count_d;

  assign queue_pop = queue_valid_q[queue_rd_q] && mst_rsp_i.ar_ready;
  assign queue_count_d = 2'(queue_valid_q[0]) + 2'(queue_valid_q[1]) + 2'(ar_load) - 2'(queue_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      queue_rd_q <= 1'b0;
      queue_wr_q <= 1'b0;
    end else begin
      if (ar_load) begin
        queue_valid_q[queue_wr_q] <= 1'b1;
        queue_wr_q <= !queue_wr_q;
      end
      if (queue_pop) begin
        queue_valid_q[queue_rd_q] <= 1'b0;
        queue_rd_q <= !queue_rd_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      queue_q[queue_wr_q] <= ar_in;
    end
  end

  // BUS R
  logic r_ready_q;
  logic mst_r_ready;
  logic [AXI_ID_W-1:0] r_id;
  logic r_discard;
  logic r_accept;
  logic r_done;
  logic rec_fill;
  logic bus_push;

  // The synchronized reset gates the register, so no beat is taken during reset.
  assign mst_r_ready = rst_ni && r_ready_q;
  assign r_id = mst_rsp_i.r.id;
  assign r_discard = discard_q[r_id] != '0;
  assign r_accept = mst_rsp_i.r_valid && mst_r_ready;
  assign r_done = r_accept && mst_rsp_i.r.last;
  assign rec_fill = r_accept && se_out_q && r_id == se_id_q;
  assign bus_push = r_accept && !r_discard && !ignore_i;

  // Every read still outstanding when a rollback starts is discarded, queued ones
  // included. Nothing is accepted in the start cycle, so the counts to discard are the
  // outstanding counts after the beat that ends in this cycle.
  always_comb begin
    for (int unsigned i = 0; i < NumIds; i++) begin
      out_count_d[i] = out_count_q[i];
      discard_d[i]   = discard_q[i];
    end
    if (ar_load) begin
      out_count_d[ar_in.ar.id] = out_count_d[ar_in.ar.id] + 1'b1;
    end
    if (r_done) begin
      out_count_d[r_id] = out_count_d[r_id] - 1'b1;
      if (r_discard) begin
        discard_d[r_id] = discard_d[r_id] - 1'b1;
      end
    end
    if (rb_start_i) begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        discard_d[i] = out_count_q[i] - CountW'(r_done && r_id == AXI_ID_W'(i));
      end
    end
  end

  assign total_d = total_q + TotalW'(ar_load) - TotalW'(r_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        out_count_q[i] <= '0;
        discard_q[i]   <= '0;
      end
      total_q <= '0;
    end else begin
      out_count_q <= out_count_d;
      discard_q   <= discard_d;
      total_q     <= total_d;
    end
  end

  // R REGISTER
  // Two beats toward the main. r_ready toward the bus promises a free place for the next
  // cycle. From a rollback start or a fatal fault nothing is loaded, the beat behind the
  // head is dropped, and the head stays shown until the main takes it or the main's reset
  // asserts.
  r_entry_t [1:0] rreg_q;
  logic [1:0] rreg_valid_q;
  logic rreg_rd_q;
  logic rreg_wr_q;
  logic [1:0] rreg_count;
  logic [1:0] rreg_count_d;
  logic r_push;
  logic r_pop;
  logic head_keep;
  r_entry_t r_in;
  r_entry_t r_head;

  assign rreg_count = 2'(rreg_valid_q[0]) + 2'(rreg_valid_q[1]);
  assign r_head = rreg_q[rreg_rd_q];
  assign r_pop = rreg_valid_q[rreg_rd_q] && slv_req_i.r_ready;
  assign head_keep = rreg_valid_q[rreg_rd_q] && !r_pop && !rsp_drop_i;
  assign local_push = local_valid_q && !bus_push && !ignore_i && (rreg_count != 2'd2 || r_pop);
  assign r_push = bus_push || local_push;
  assign rreg_count_d = ignore_i ? 2'(head_keep) : rreg_count + 2'(r_push) - 2'(r_pop);

  always_comb begin
    if (bus_push) begin
      r_in = '{r: mst_rsp_i.r, replay: 1'b0};
    end else begin
      r_in = '{
          r: '{
              id: local_id_q,
              data: local_data_q,
              resp: local_resp_q,
              last: local_beats_q == '0
          },
          replay: local_replay_q
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rreg_valid_q <= '0;
      rreg_rd_q <= 1'b0;
      rreg_wr_q <= 1'b0;
      r_ready_q <= 1'b1;
    end else begin
      if (ignore_i) begin
        for (int unsigned i = 0; i < 2; i++) begin
          rreg_valid_q[i] <= head_keep && 1'(i) == rreg_rd_q;
        end
        rreg_wr_q <= head_keep ? !rreg_rd_q : rreg_rd_q;
      end else begin
        // A local beat can enter a full register in the cycle its head leaves, into the
        // same place, so the push is applied after the pop.
        if (r_pop) begin
          rreg_valid_q[rreg_rd_q] <= 1'b0;
          rreg_rd_q <= !rreg_rd_q;
        end
        if (r_push) begin
          rreg_valid_q[rreg_wr_q] <= 1'b1;
          rreg_wr_q <= !rreg_wr_q;
        end
      end
      r_ready_q <= rreg_count_d != 2'd2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_push) begin
      rreg_q[rreg_wr_q] <= r_in;
    end
  end

  // LOCAL R
  // SLVERR for a side-effecting burst and answers from the record
  always_comb begin
    local_valid_d = local_valid_q;
    if (local_push && local_beats_q == '0) begin
      local_valid_d = 1'b0;
    end
    if (accept_error || accept_replay) begin
      local_valid_d = 1'b1;
    end
    if (ignore_i) begin
      local_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_valid_q <= 1'b0;
      local_id_q <= '0;
      local_data_q <= '0;
      local_resp_q <= '0;
      local_beats_q <= '0;
      local_replay_q <= 1'b0;
    end else begin
      local_valid_q <= local_valid_d;
      if (accept_error) begin
        local_id_q <= slv_req_i.ar.id;
        local_data_q <= '0;
        local_resp_q <= AXI_RESP_SLVERR;
        local_beats_q <= slv_req_i.ar.len;
        local_replay_q <= 1'b0;
      end else if (accept_replay) begin
        local_id_q <= slv_req_i.ar.id;
        local_data_q <= rec_data_q;
        local_resp_q <= rec_resp_q;
        local_beats_q <= '0;
        local_replay_q <= 1'b1;
      end else if (local_push && local_beats_q != '0) begin
        local_beats_q <= local_beats_q - 1'b1;
      end
    end
  end

  // AR DECISION
  // ar_ready of the next cycle. An AR that waits is judged with the state after this
  // cycle, and the port is otherwise opened only for a read that nothing could hold.
  // Local answers wait until their ID has nothing on the bus, so per-ID order holds.
  logic room;
  logic blind_ok;
  logic ready_d;
  ar_act_e act_d;
  logic replay_differs;
  logic se_enter;
  logic page_wait;
  logic page_wait_q;

  assign room = 32'(queue_count_d) < QueueDepth && 32'(total_d) < OutLimit && !local_valid_d;
  assign blind_ok = !writes_held_i && (mode_i == MODE_SPLIT || (!replay_q
      && !(mode_i == MODE_ROLLBACK && cfg_i.se_en != '0)));

  always_comb begin
    ready_d = 1'b0;
    act_d = ACT_BUS;
    replay_differs = 1'b0;
    se_enter = 1'b0;
    page_wait = 1'b0;
    if (!waiting) begin
      ready_d = room && blind_ok;
    end else if (mode_i == MODE_SPLIT) begin
      ready_d = room && !page_hit_i;
    end else if (is_se) begin
      if (replay_match) begin
        act_d   = ACT_REPLAY;
        ready_d = room && rec_filled_q && id_idle;
      end else if (replay_q) begin
        replay_differs = 1'b1;
      end else if (!single) begin
        act_d   = ACT_ERROR;
        ready_d = room && id_idle;
      end else begin
        act_d = ACT_SE;
        se_enter = se_state_q == SE_IDLE;
        ready_d = room && se_state_q == SE_GO && drained_i && !page_hit_i && id_idle && !se_out_q;
      end
    end else begin
      page_wait = page_hit_i;
      ready_d   = room && !page_hit_i;
    end
    ready_d = ready_d && accept_en_i && wait_d == '0;
    replay_differs = replay_differs && accept_en_i;
    se_enter = se_enter && accept_en_i;
    page_wait = page_wait && accept_en_i;
  end

  // A re-run read that differs from the record is never accepted, and the fault closes
  // the port, so the flag is a single pulse.
  logic se_replay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ready_q  <= 1'b0;
      act_q       <= ACT_BUS;
      page_wait_q <= 1'b0;
      se_replay_q <= 1'b0;
    end else begin
      ar_ready_q  <= ready_d;
      act_q       <= act_d;
      page_wait_q <= page_wait && page_open_i && mode_i == MODE_ROLLBACK;
      se_replay_q <= replay_differs;
    end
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

  // SIDE-EFFECTING READ RECORD
  // The record is taken when the read leaves the compare wait. It lives until a checkpoint
  // commits whose snapshot came after the read was accepted, snapshots in the compare wait
  // included, because that shadow already follows the read whether or not the bus has
  // answered. No AR is accepted in a snap_ack cycle. Any rollback while the record lives
  // restores a state from before the read, so the record turns pending and the re-run
  // read is answered from it. After that the record lives until a snapshot follows the
  // re-run read's acceptance and its checkpoint commits. A commit in the rollback start
  // cycle stands, and if it frees the record the rollback restores a state after the read.
  logic answer_replay;
  logic rec_free;
  logic rec_pend;
  logic rec_take;

  assign answer_replay = r_pop && r_head.replay && !ignore_i;
  assign rec_take = issue && wait_se_q;
  assign rec_free = rec_valid_q && ckpt_commit_i && rec_snap_after_q;
  assign rec_pend = rb_start_i && rec_valid_q && !rec_free;

  // The mask stays until the main takes the answer from the record, even where a commit
  // has freed the record after the re-run read's acceptance. A rollback that finds no
  // record restores a state after that read, so it drops the mask.
  logic mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= 1'b0;
    end else if (rec_pend) begin
      mask_q <= 1'b1;
    end else if (answer_replay || rb_start_i || mode_i != MODE_ROLLBACK) begin
      mask_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_accepted_q <= 1'b0;
      rec_snap_after_q <= 1'b0;
      rec_seq_q <= '0;
      rec_ar_q <= '0;
      rec_filled_q <= 1'b0;
      rec_data_q <= '0;
      rec_resp_q <= '0;
      se_out_q <= 1'b0;
      se_id_q <= '0;
      replay_q <= 1'b0;
    end else begin
      if (rb_start_i) begin
        rec_accepted_q   <= 1'b0;
        rec_snap_after_q <= 1'b0;
      end else begin
        if (accept_replay) begin
          rec_accepted_q <= 1'b1;
        end
        if (log_snap_i && rec_accepted_q) begin
          rec_snap_after_q <= 1'b1;
        end
      end

      // The record is pending from the rollback start until the re-run read is accepted.
      if (rec_pend) begin
        replay_q <= 1'b1;
      end else if (accept_replay || rec_free || mode_i != MODE_ROLLBACK) begin
        replay_q <= 1'b0;
      end

      if (rec_free || mode_i != MODE_ROLLBACK) begin
        rec_valid_q <= 1'b0;
      end

      if (rec_fill) begin
        rec_filled_q <= 1'b1;
        rec_data_q <= mst_rsp_i.r.data;
        rec_resp_q <= mst_rsp_i.r.resp;
        se_out_q <= 1'b0;
      end

      if (rec_take) begin
        rec_valid_q <= 1'b1;
        rec_accepted_q <= 1'b1;
        rec_snap_after_q <= wait_snap_q || log_snap_i;
        rec_seq_q <= last_seq_q;
        rec_ar_q <= wait_ar_q.ar;
        rec_filled_q <= 1'b0;
        se_out_q <= 1'b1;
        se_id_q <= wait_ar_q.ar.id;
      end
    end
  end

  // OUTPUTS
  assign ckpt_req_o   = se_state_q == SE_WAIT_SNAP || page_wait_q;
  assign irq_mask_o   = mask_q;
  assign se_replay_o  = se_replay_q;
  assign mst_ar_can_o = queue_q[queue_rd_q].can;

  always_comb begin
    slv_rsp_o = '0;
    slv_rsp_o.ar_ready = ar_ready_q;
    slv_rsp_o.r_valid = rreg_valid_q[rreg_rd_q];
    slv_rsp_o.r = r_head.r;

    mst_req_o = '0;
    mst_req_o.ar_valid = queue_valid_q[queue_rd_q];
    mst_req_o.ar = queue_q[queue_rd_q].ar;
    mst_req_o.r_ready = mst_r_ready;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb_clk @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_ar_offer_stable :
  assert property (mst_req_o.ar_valid && !mst_rsp_i.ar_ready |=> mst_req_o.ar_valid && $stable(
      mst_req_o.ar
  ));
  a_slv_r_stable :
  assert property (slv_rsp_o.r_valid && !slv_req_i.r_ready && !rsp_drop_i
      |=> slv_rsp_o.r_valid && $stable(
      slv_rsp_o.r
  ));
  a_slv_r_nothing_new :
  assert property (ignore_i && !(slv_rsp_o.r_valid && !slv_req_i.r_ready) |=> !slv_rsp_o.r_valid);
  a_slv_r_dropped :
  assert property (rsp_drop_i |=> !slv_rsp_o.r_valid);
  a_r_expected :
  assert property (r_accept |-> out_count_q[r_id] != '0);
  a_discard_bound :
  assert property (r_accept |-> discard_q[r_id] <= out_count_q[r_id]);
  a_count_no_wrap :
  assert property (ar_load |-> out_count_q[ar_in.ar.id] != '1);
  a_total_bound :
  assert property (32'(total_q) <= OutLimit);
  a_queue_room :
  assert property (ar_load |-> !queue_valid_q[queue_wr_q]);
  a_r_room :
  assert property (r_push |-> rreg_count != 2'd2 || r_pop);
  a_r_count :
  assert property (1'b1 |=> rreg_count == $past(rreg_count_d));
  a_se_single :
  assert property (accept_se |-> slv_req_i.ar.len == '0);
  a_start_no_accept :
  assert property (rb_start_i |-> !ar_accept);
  a_one_record :
  assert property (rec_take |-> !rec_valid_q || rec_free);
  a_replay_live :
  assert property (replay_q && mode_i == MODE_ROLLBACK |-> rec_valid_q);
  a_mask_from_start :
  assert property (rb_start_i && rec_valid_q && !rec_free |=> irq_mask_o);
  a_restore_not_older :
  assert property (rb_done_i && replay_q |-> rb_restored_seq_i - rec_seq_q < 32'h8000_0000);
  a_closed_no_ready :
  assert property (!$past(rst_ni && accept_en_i) |-> !ar_ready_q);
  a_se_not_held :
  assert property (accept_se |-> se_state_q == SE_GO && !se_out_q);

  // Compare wait
  a_window_read_waits :
  assert property (ar_accept && mode_i != MODE_SPLIT && se_window
      |-> wait_load || accept_error || accept_replay);
  a_wait_alone :
  assert property (wait_q != '0 |-> !ar_accept && !wait_load);
  a_wait_not_queued :
  assert property (wait_load |-> !ar_load);
  a_issue_cleared :
  assert property (issue |-> $past(
      wait_load, CompareWait
  ) && !$past(
      ignore_i, 1
  ) && !$past(
      ignore_i, 2
  ) && !$past(
      ignore_i, 3
  ));
  a_dropped_gone :
  assert property (wait_q != '0 && ignore_i |=> wait_q == '0);
  a_queue_from_issue :
  assert property (ar_load && !issue |-> accept_bus && !(mode_i == MODE_FAIL_SILENT && se_window));

  // Record compare
  a_replay_equal :
  assert property (accept_replay |-> slv_req_i.ar == rec_ar_q && replay_q && rec_valid_q);
  a_replay_differs :
  assert property (se_replay_o |-> $past(
      replay_q && rec_valid_q && is_se && slv_req_i.ar_valid && slv_req_i.ar != rec_ar_q
  ));
  a_differs_not_taken :
  assert property (replay_q && is_se && slv_req_i.ar_valid && slv_req_i.ar != rec_ar_q
      |-> !ar_accept);
  a_held_page_not_taken :
  assert property (accept_bus && mode_i != MODE_SPLIT && $past(
      slv_req_i.ar_valid && !ar_accept
  ) |-> !$past(
      page_hit_i
  ));

  // COVER POINTS
  // Rollback with the recorded read on the bus
  c_rollback_se_in_flight :
  cover property (rb_start_i && se_out_q);
  // Snapshot with the recorded read on the bus
  c_snap_se_in_flight :
  cover property (log_snap_i && rec_valid_q && se_out_q);
`endif

endmodule
