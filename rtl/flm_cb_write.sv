// Write side of the commit buffer: port handshakes, command store, commit and B responses.
module flm_cb_write
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg       = FLM_CFG_DEFAULT,
  parameter type      axi_req_t = flm_pkg::axi_req_t,
  parameter type      axi_rsp_t = flm_pkg::axi_rsp_t
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  flm_mode_e                  mode_i,
  input  logic                       aw_en_i,        // an AW handshake of the main counts
  input  logic                       w_en_i,         // a W handshake of the main counts
  input  logic                       open_i,         // the readies may be 1 next cycle
  input  logic                       ignore_i,       // the main gets no responses
  input  logic                       half_rst_i,     // the half resets assert next cycle
  input  logic                       log_snap_i,
  input  logic                       ckpt_commit_i,
  input  logic                       mismatch_i,
  input  logic                       fatal_seen_i,   // fault collection sees a fatal fault
  input  logic                       fatal_i,
  input  logic                       rb_done_i,
  input  logic                       halt_i,         // the main's halt
  // The write side sees whole port structs and the read address, and uses the
  // write channels and the page bits only.
  // verilator lint_off UNUSEDSIGNAL
  input  axi_req_t                   slv_req_i,
  input  logic                       aw_can_i,       // presented AW lies in the CAN window
  output axi_rsp_t                   slv_rsp_o,
  output axi_req_t                   mst_req_o,
  output logic                       mst_aw_can_o,
  output logic                       mst_aw_fwd_o,   // offered AW is a split write
  output logic                       mst_w_can_o,    // offered W beat goes to the CAN copies
  input  logic                       can_done_i,     // last access of a held window write
  input  axi_rsp_t                   mst_rsp_i,
  input  logic      [AXI_ADDR_W-1:0] page_addr_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                       page_hit_o,
  output logic                       page_open_o,
  output logic                       drained_o,
  output logic                       writes_held_o,  // a write holds a page next cycle
  output logic                       mc_close_o,     // port closed for a mode change
  output logic                       ckpt_req_o,
  output logic                       bus_err_o,
  output logic                       cb_ce_o,        // corrected beat
  output logic                       cb_ue_o,        // uncorrectable beat
  output logic                       cmd_ce_o,       // corrected command
  output logic                       cmd_ue_o        // uncorrectable command
);

  localparam int unsigned Writes = Cfg.cb_writes;
  localparam int unsigned Beats = Cfg.cb_beats;
  localparam int unsigned MaxBurst = Cfg.cb_max_burst;
  localparam int unsigned EntryW = $clog2(Writes);
  localparam int unsigned EntryPtrW = EntryW + 1;
  localparam int unsigned BeatW = $clog2(Beats);
  localparam int unsigned BeatPtrW = BeatW + 1;
  localparam int unsigned LenW = 8;
  localparam int unsigned PageW = AXI_ADDR_W - 12;
  localparam int unsigned FsDelay = 3;  // fill to commit stages in fail-silent mode

  typedef logic [EntryPtrW-1:0] entry_ptr_t;
  typedef logic [EntryW-1:0] entry_idx_t;
  typedef logic [BeatPtrW-1:0] beat_ptr_t;

  // Fields the main's port needs before the release: beats to take and the B to give
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [LenW-1:0]     len;
  } port_t;

  // A position in the entry order together with the beat RAM word that belongs to it
  typedef struct packed {
    entry_ptr_t entry;
    beat_ptr_t  beat;
  } mark_t;

  // Entries from one pointer up to, not including, another
  function automatic logic [Writes-1:0] entry_range(entry_ptr_t from, entry_ptr_t to);
    logic [Writes-1:0] mask;
    entry_ptr_t count;
    entry_idx_t offset;
    count = to - from;
    for (int unsigned i = 0; i < Writes; i++) begin
      offset  = entry_idx_t'(i) - from[EntryW-1:0];
      mask[i] = {1'b0, offset} < count;
    end
    return mask;
  endfunction

  // ENTRY STATE
  port_t port_q[Writes];
  logic error_burst_q[Writes];  // burst too long, answered SLVERR
  logic split_q[Writes];  // accepted in split mode, bus B goes to the main
  logic split_n_q[Writes];  // complement copy of split_q
  logic [Writes-1:0] error_burst_flags;
  logic [Writes-1:0] split_flags;
  logic [Writes-1:0] split_n_flags;
  logic [Writes-1:0] fwd;  // split write, after the copy check
  logic [Writes-1:0] rel_bad;  // decoded error burst
  logic [Writes-1:0] done;  // write finished
  logic [Writes-1:0] done_n;  // complement copy of done
  logic [Writes-1:0] waiting;  // write left, completion not yet seen

  // Queue order: head <= commit <= tail, head <= b_ptr <= fill <= tail. The release
  // pointers run from head to commit.
  entry_ptr_t head_q, head_d;
  entry_ptr_t commit_q, commit_d;
  entry_ptr_t snap_q, snap_d;
  entry_ptr_t b_ptr_q, b_ptr_d;
  entry_ptr_t fill_q, fill_d;
  entry_ptr_t tail_q, tail_d;
  mark_t [FsDelay-1:0] fs_pipe_q;
  mark_t [FsDelay-1:0] fs_pipe_d;
  logic [LenW-1:0] fill_count_q, fill_count_d;
  beat_ptr_t beat_alloc_q, beat_alloc_d;
  beat_ptr_t beat_wr_q, beat_wr_d;
  beat_ptr_t beat_rd;
  beat_ptr_t fill_base_q, fill_base_d;  // first word of the write at fill_q
  beat_ptr_t snap_beat_q, snap_beat_d;
  beat_ptr_t commit_beat_q, commit_beat_d;
  logic interval_q;

  // MODE CHANGE CLOSE
  // A mode-change checkpoint keeps the pair halted after its snap_ack. A request that waits
  // at that boundary must not be taken until the cycle after the release, or the restored
  // or rolled-back main would issue it a second time.
  logic mc_closed_q;
  logic mc_close;
  logic port_open;

  assign mc_close   = (log_snap_i && halt_i) || mc_closed_q;
  assign port_open  = open_i && !mc_close;
  assign mc_close_o = mc_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mc_closed_q <= 1'b0;
    end else begin
      mc_closed_q <= halt_i && mc_close;
    end
  end

  // PORT READIES
  logic aw_ready_q;
  logic w_ready_q;
  logic full_q;  // no entry or fewer than CB_MAX_BURST beats free

  // ACCEPT AW
  entry_ptr_t entries_used;
  beat_ptr_t beats_used;
  logic [LenW:0] beats_need;
  logic long_burst;
  logic split;
  logic error_burst;
  logic aw_accept;
  logic aw_takes_beats;
  entry_idx_t tail_idx;
  entry_ptr_t tail_alloc;
  cb_cmd_t store_cmd;

  assign entries_used = tail_q - head_q;
  assign beats_used = beat_alloc_q - beat_rd;
  assign beats_need = {1'b0, slv_req_i.aw.len} + 1'b1;
  assign long_burst = 32'(slv_req_i.aw.len) >= MaxBurst;
  assign split = mode_i == MODE_SPLIT;
  assign error_burst = long_burst && !split;
  assign tail_idx = tail_q[EntryW-1:0];

  // Split writes and error bursts take no beat space.
  assign aw_accept = slv_req_i.aw_valid && aw_ready_q && aw_en_i;
  assign aw_takes_beats = aw_accept && !error_burst && !split;
  assign tail_alloc = tail_q + entry_ptr_t'(aw_accept);

  always_comb begin
    store_cmd = '0;
    store_cmd.aw = slv_req_i.aw;
    store_cmd.interval = interval_q;
    store_cmd.can = aw_can_i;
    store_cmd.error_burst = error_burst;
    store_cmd.base = CB_BASE_W'(beat_alloc_q[BeatW-1:0]);
  end

  always_ff @(posedge clk_i) begin
    if (aw_accept) begin
      port_q[tail_idx] <= '{id: slv_req_i.aw.id, len: slv_req_i.aw.len};
      error_burst_q[tail_idx] <= error_burst;
      split_q[tail_idx] <= split;
      split_n_q[tail_idx] <= !split;
    end
  end

  // The tag of a write accepted in the snap_ack cycle is the one from before the switch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_q <= 1'b0;
    end else if (log_snap_i) begin
      interval_q <= !interval_q;
    end
  end

  // ACCEPT W
  // Beats are taken only for an AW accepted in an earlier cycle. A split write takes its
  // beats once every older beat has been read, straight into the check pipeline.
  entry_idx_t fill_idx;
  logic fill_open;
  logic target_bad;
  logic target_fwd;
  logic w_accept;
  logic w_store;
  logic w_bypass;
  logic w_done;

  assign fill_idx = fill_q[EntryW-1:0];
  assign fill_open = fill_q != tail_q;
  assign target_bad = error_burst_q[fill_idx];
  assign target_fwd = fwd[fill_idx];
  assign w_accept = slv_req_i.w_valid && w_ready_q && w_en_i;
  assign w_store = w_accept && !target_bad && !target_fwd;
  assign w_bypass = w_accept && target_fwd;
  assign w_done = w_accept && fill_count_q == port_q[fill_idx].len;

  // COMMAND STORE
  entry_idx_t take_idx;
  entry_idx_t raw_idx;
  logic take;
  logic dec_valid;
  entry_idx_t dec_idx;
  cb_cmd_t dec_cmd;
  logic dec_ce;
  logic dec_ue;
  axi_ax_t raw_aw;
  logic raw_can;
  logic [Writes-1:0][PageW-1:0] page;
  logic [Writes-1:0] page_par;

  flm_cb_cmd #(
    .Cfg(Cfg)
  ) u_cmd (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .store_i      (aw_accept),
    .store_idx_i  (tail_idx),
    .store_cmd_i  (store_cmd),
    .store_split_i(split),
    .raw_idx_i    (raw_idx),
    .raw_aw_o     (raw_aw),
    .raw_can_o    (raw_can),
    .page_o       (page),
    .page_par_o   (page_par),
    .take_i       (take),
    .take_idx_i   (take_idx),
    .dec_valid_o  (dec_valid),
    .dec_idx_o    (dec_idx),
    .dec_cmd_o    (dec_cmd),
    .dec_ce_o     (dec_ce),
    .dec_ue_o     (dec_ue)
  );

  // RELEASE
  logic aw_take;
  logic aw_out_fwd;
  axi_ax_t aw_out;
  logic aw_out_can;
  logic aw_out_valid;
  logic w_out_valid;
  axi_w_t w_out;
  entry_ptr_t w_ptr;
  entry_ptr_t rd_ptr;
  logic rd_issue;
  logic bypass_room;

  always_comb begin
    for (int unsigned i = 0; i < Writes; i++) begin
      split_flags[i] = split_q[i];
      split_n_flags[i] = split_n_q[i];
      error_burst_flags[i] = error_burst_q[i];
    end
  end

  flm_cb_release #(
    .Cfg(Cfg)
  ) u_release (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .head_i        (head_q),
    .commit_i      (commit_q),
    .fill_i        (fill_q),
    .fwd_i         (fwd),
    .clear_i       (aw_accept),
    .clear_idx_i   (tail_idx),
    .w_data_i      (slv_req_i.w.data),
    .w_strb_i      (slv_req_i.w.strb),
    .w_store_i     (w_store),
    .w_store_addr_i(beat_wr_q[BeatW-1:0]),
    .w_bypass_i    (w_bypass),
    .w_done_i      (w_done),
    .take_o        (take),
    .take_idx_o    (take_idx),
    .dec_valid_i   (dec_valid),
    .dec_idx_i     (dec_idx),
    .dec_cmd_i     (dec_cmd),
    .dec_ue_i      (dec_ue),
    .raw_idx_o     (raw_idx),
    .raw_aw_i      (raw_aw),
    .raw_can_i     (raw_can),
    .mst_aw_valid_o(aw_out_valid),
    .mst_aw_o      (aw_out),
    .mst_aw_can_o  (aw_out_can),
    .mst_aw_fwd_o  (aw_out_fwd),
    .mst_aw_ready_i(mst_rsp_i.aw_ready),
    .mst_w_valid_o (w_out_valid),
    .mst_w_o       (w_out),
    .mst_w_can_o   (mst_w_can_o),
    .mst_w_ready_i (mst_rsp_i.w_ready),
    .aw_take_o     (aw_take),
    .w_ptr_o       (w_ptr),
    .rd_ptr_o      (rd_ptr),
    .rel_bad_o     (rel_bad),
    .beat_rd_o     (beat_rd),
    .rd_issue_o    (rd_issue),
    .bypass_room_o (bypass_room),
    .ce_o          (cb_ce_o),
    .ue_o          (cb_ue_o)
  );

  // COMMAND CHECK RESULT
  logic cmd_ce_q;
  logic cmd_ue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_ce_q <= 1'b0;
      cmd_ue_q <= 1'b0;
    end else begin
      cmd_ce_q <= dec_ce;
      cmd_ue_q <= dec_ue;
    end
  end

  assign cmd_ce_o = cmd_ce_q;
  assign cmd_ue_o = cmd_ue_q;

  // BUS B AND WINDOW COMPLETION
  logic bq_valid;
  axi_b_t bq_head;
  logic bq_pop;
  logic b_hit;
  entry_idx_t b_hit_idx;
  logic mst_b_ready;
  logic b_fwd;

  flm_cb_done #(
    .Cfg(Cfg)
  ) u_done (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .head_idx_i   (head_q[EntryW-1:0]),
    .clear_i      (aw_accept),
    .clear_idx_i  (tail_idx),
    .sent_i       (aw_take),
    .sent_idx_i   (raw_idx),
    .sent_id_i    (aw_out.id),
    .sent_local_i (aw_out_can && !aw_out_fwd),
    .local_done_i (can_done_i),
    .mst_b_valid_i(mst_rsp_i.b_valid),
    .mst_b_i      (mst_rsp_i.b),
    .mst_b_ready_o(mst_b_ready),
    .b_valid_o    (bq_valid),
    .b_o          (bq_head),
    .b_hit_o      (b_hit),
    .b_hit_idx_o  (b_hit_idx),
    .b_pop_i      (bq_pop),
    .done_o       (done),
    .done_n_o     (done_n),
    .waiting_o    (waiting)
  );

  // B TOWARD THE MAIN
  // The B register takes the oldest write with all its beats. A write whose last beat is
  // taken in this cycle and that has no older B waiting is loaded straight away.
  entry_idx_t b_idx;
  logic b_pend;
  logic b_skip;
  logic b_now;
  logic b_slot_free;
  logic early_load;
  logic fwd_load;
  logic b_valid_q;
  axi_b_t b_q;

  assign b_idx = b_ptr_q[EntryW-1:0];
  assign b_pend = b_ptr_q != fill_q;
  assign b_skip = b_pend && fwd[b_idx] && !error_burst_q[b_idx];
  assign b_now = (b_pend && !b_skip) || (!b_pend && w_done && !target_fwd);
  assign b_slot_free = !b_valid_q || slv_req_i.b_ready;
  assign early_load = b_now && b_slot_free && !ignore_i;

  // Only split mode forwards bus responses. Early responses are older than forwarded
  // ones and go first. In the lockstep modes every response is absorbed in the cycle
  // after it arrives, so b_ready stays 1 there.
  assign b_fwd = bq_valid && fwd[b_hit_idx] && split && !ignore_i;
  assign fwd_load = b_fwd && !b_now && b_slot_free;
  assign bq_pop = bq_valid && (!b_fwd || fwd_load);

  // From the rollback start or a fatal fault nothing new is loaded, and a response already
  // shown stays until its handshake. It is dropped only when the half resets assert, so
  // the register is empty in every cycle of the main's reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_q <= '0;
    end else if (half_rst_i) begin
      b_valid_q <= 1'b0;
    end else if (early_load) begin
      b_valid_q <= 1'b1;
      b_q.id <= port_q[b_idx].id;
      b_q.resp <= error_burst_q[b_idx] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (fwd_load) begin
      b_valid_q <= 1'b1;
      b_q <= bq_head;
    end else if (slv_req_i.b_ready) begin
      b_valid_q <= 1'b0;
    end
  end

  // COMMIT
  // A mismatch or any other fatal fault in fail-silent mode stops every later commit. The
  // writes left over are dropped by the fatal hold that follows, when the main is already
  // in reset, so no B response shown to a running main is ever withdrawn.
  logic fs_stop_q;
  logic fs_halt;
  logic drop;
  logic fs_ok;
  logic snap_ok;

  assign fs_halt = mismatch_i || fatal_seen_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_stop_q <= 1'b0;
    end else if (fs_halt && mode_i == MODE_FAIL_SILENT) begin
      fs_stop_q <= 1'b1;
    end
  end

  // A candidate pointer is taken only when it lies between commit and tail, so a
  // stale value can never move commit backward.
  assign fs_ok = fs_pipe_q[FsDelay-1].entry - commit_q <= tail_q - commit_q;
  assign snap_ok = snap_q - commit_q <= tail_q - commit_q;
  assign drop = mode_i != MODE_SPLIT && (rb_done_i || fatal_i);

  always_comb begin
    commit_d = commit_q;
    commit_beat_d = commit_beat_q;
    unique case (mode_i)
      MODE_SPLIT: begin
        commit_d = tail_alloc;
        commit_beat_d = beat_alloc_q;
      end
      MODE_FAIL_SILENT: begin
        if (!fs_halt && !fs_stop_q && !fatal_i && fs_ok) begin
          commit_d = fs_pipe_q[FsDelay-1].entry;
          commit_beat_d = fs_pipe_q[FsDelay-1].beat;
        end
      end
      default: begin
        if (ckpt_commit_i && snap_ok) begin
          commit_d = snap_q;
          commit_beat_d = snap_beat_q;
        end
      end
    endcase
  end

  // POINTER UPDATE
  // The head entry is freed on its finished flag, or as an error burst that never left. The
  // decoded flag and the two copies of the finished flag are unprotected, so a flag that
  // would free a write still waiting for its completion is not trusted, and copies that
  // differ are settled by the wait.
  logic pop;
  logic head_finished;
  entry_idx_t head_idx;

  assign head_idx = head_q[EntryW-1:0];
  assign head_finished = done[head_idx] == done_n[head_idx] ? !waiting[head_idx] : done[head_idx];
  assign pop = head_q != b_ptr_q && head_q != w_ptr
      && ((rel_bad[head_idx] && !waiting[head_idx]) || head_finished);

  always_comb begin
    head_d = head_q + entry_ptr_t'(pop);

    tail_d = tail_alloc;
    beat_alloc_d = beat_alloc_q;
    if (aw_takes_beats) begin
      beat_alloc_d = beat_alloc_q + beat_ptr_t'(beats_need);
    end
    fill_d = fill_q;
    fill_count_d = fill_count_q;
    beat_wr_d = beat_wr_q + beat_ptr_t'(w_store);
    fill_base_d = fill_base_q;
    if (w_done) begin
      fill_d = fill_q + 1'b1;
      fill_count_d = '0;
      fill_base_d = beat_wr_d;
    end else if (w_accept) begin
      fill_count_d = fill_count_q + 1'b1;
    end

    snap_d = log_snap_i ? tail_alloc : snap_q;
    snap_beat_d = log_snap_i ? beat_alloc_d : snap_beat_q;
    fs_pipe_d[0] = '{entry: fill_q, beat: fill_base_q};
    for (int unsigned s = 1; s < FsDelay; s++) begin
      fs_pipe_d[s] = fs_pipe_q[s-1];
    end

    if (ignore_i) begin
      b_ptr_d = fill_q;
    end else begin
      b_ptr_d = b_ptr_q + entry_ptr_t'(b_skip || early_load);
    end

    // Uncommitted writes, with their beat space, are dropped.
    if (drop) begin
      tail_d = commit_d;
      fill_d = commit_d;
      snap_d = commit_d;
      fill_count_d = '0;
      beat_alloc_d = commit_beat_d;
      beat_wr_d = commit_beat_d;
      fill_base_d = commit_beat_d;
      snap_beat_d = commit_beat_d;
      for (int unsigned s = 0; s < FsDelay; s++) begin
        fs_pipe_d[s] = '{entry: commit_d, beat: commit_beat_d};
      end
      if (b_ptr_d - head_q > commit_d - head_q) begin
        b_ptr_d = commit_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      commit_q <= '0;
      snap_q <= '0;
      b_ptr_q <= '0;
      fill_q <= '0;
      tail_q <= '0;
      fs_pipe_q <= '0;
      fill_count_q <= '0;
      beat_alloc_q <= '0;
      beat_wr_q <= '0;
      fill_base_q <= '0;
      snap_beat_q <= '0;
      commit_beat_q <= '0;
    end else begin
      head_q <= head_d;
      commit_q <= commit_d;
      snap_q <= snap_d;
      b_ptr_q <= b_ptr_d;
      fill_q <= fill_d;
      tail_q <= tail_d;
      fs_pipe_q <= fs_pipe_d;
      fill_count_q <= fill_count_d;
      beat_alloc_q <= beat_alloc_d;
      beat_wr_q <= beat_wr_d;
      fill_base_q <= fill_base_d;
      snap_beat_q <= snap_beat_d;
      commit_beat_q <= commit_beat_d;
    end
  end

  // READIES FOR THE NEXT CYCLE
  // The room is counted after this cycle's acceptance and frees, without looking at the
  // next request, so aw_ready asks for a whole burst of beats. A cycle that drops writes
  // always closes the port, so the counts need not follow the drop.
  entry_ptr_t entries_next;
  beat_ptr_t beats_next;
  entry_ptr_t open_writes;
  entry_ptr_t open_next;
  logic room_ok_next;

  assign entries_next = entries_used + entry_ptr_t'(aw_accept) - entry_ptr_t'(pop);
  assign beats_next = beats_used + (aw_takes_beats ? beat_ptr_t'(beats_need) : '0)
      - beat_ptr_t'(rd_issue);
  assign room_ok_next = 32'(entries_next) < Writes
      && (split || 32'(beats_next) <= Beats - MaxBurst);
  assign open_writes = tail_q - fill_q;
  assign open_next = open_writes + entry_ptr_t'(aw_accept) - entry_ptr_t'(w_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      full_q     <= 1'b0;
    end else begin
      aw_ready_q <= port_open && room_ok_next;
      w_ready_q  <= port_open && open_next != '0 && (!split || (rd_ptr == fill_q && bypass_room));
      full_q     <= !room_ok_next;
    end
  end

  // PAGE LOOKUP AND DRAIN STATE
  logic [Writes-1:0] live;
  logic [Writes-1:0] open;

  assign live = entry_range(head_q, tail_q);
  assign open = entry_range(commit_q, tail_q);

  flm_cb_page #(
    .Cfg(Cfg)
  ) u_page (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .read_page_i  (page_addr_i[AXI_ADDR_W-1-:PageW]),
    .aw_hold_i    (aw_accept && !error_burst),
    .aw_page_i    (slv_req_i.aw.addr[AXI_ADDR_W-1-:PageW]),
    .live_i       (live),
    .open_i       (open),
    .page_i       (page),
    .page_par_i   (page_par),
    .error_burst_i(error_burst_flags),
    .split_i      (split_flags),
    .split_n_i    (split_n_flags),
    .done_i       (done),
    .done_n_i     (done_n),
    .page_hit_o   (page_hit_o),
    .page_open_o  (page_open_o),
    .drained_o    (drained_o),
    .writes_held_o(writes_held_o),
    .split_o      (fwd)
  );

  // A full buffer forces a checkpoint only while it holds a write of an uncommitted
  // interval. Committed writes leave without one, and a request then would only start
  // checkpoint after checkpoint while they drain.
  assign ckpt_req_o = mode_i == MODE_ROLLBACK && commit_q != tail_q && full_q;
  assign bus_err_o  = bq_pop && b_hit && !fwd[b_hit_idx] && bq_head.resp[1];

  // OUTPUTS
  always_comb begin
    slv_rsp_o = '0;
    slv_rsp_o.aw_ready = aw_ready_q;
    slv_rsp_o.w_ready = w_ready_q;
    slv_rsp_o.b_valid = b_valid_q;
    slv_rsp_o.b = b_q;

    mst_req_o = '0;
    mst_req_o.aw_valid = aw_out_valid;
    mst_req_o.aw = aw_out;
    mst_req_o.w_valid = w_out_valid;
    mst_req_o.w = w_out;
    mst_req_o.b_ready = mst_b_ready;
  end

  assign mst_aw_can_o = aw_out_can;
  assign mst_aw_fwd_o = aw_out_fwd;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb_clk @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // A shown B stays until its handshake, also across the rollback start and a fatal fault.
  a_slv_b_stable :
  assert property (slv_rsp_o.b_valid && !slv_req_i.b_ready && !half_rst_i
      |=> slv_rsp_o.b_valid && $stable(
      slv_rsp_o.b
  ));
  a_slv_b_reset :
  assert property (half_rst_i |=> !slv_rsp_o.b_valid);
  a_slv_b_no_load :
  assert property (ignore_i && !slv_rsp_o.b_valid |=> !slv_rsp_o.b_valid);
  a_entries_bound :
  assert property (32'(entries_used) <= Writes);
  a_beats_bound :
  assert property (32'(beats_used) <= Beats);
  a_beat_wr_order :
  assert property (beat_wr_q - beat_rd <= beat_alloc_q - beat_rd);
  a_commit_order :
  assert property (commit_q - head_q <= tail_q - head_q && w_ptr - head_q <= commit_q - head_q);
  a_b_ptr_order :
  assert property (b_ptr_q - head_q <= fill_q - head_q && fill_q - head_q <= tail_q - head_q);
  a_write_space :
  assert property (w_store |-> beat_wr_q != beat_alloc_q || !fill_open);
  // A beat is read only after its store, and a store stays inside the allocated words, so
  // the beat RAM never sees a read and a write of one word in a cycle.
  a_read_after_store :
  assert property (rd_issue |-> beat_wr_q != beat_rd);
  a_b_ready_lockstep :
  assert property (mode_i != MODE_SPLIT && $past(mode_i != MODE_SPLIT) |-> mst_b_ready);
  a_pop_released :
  assert property (pop |-> head_q != w_ptr);

  // Readies from registered state
  a_aw_ready_room :
  assert property (aw_ready_q |-> 32'(entries_used) < Writes
      && (split || 32'(beats_used) <= Beats - MaxBurst));
  a_aw_ready_exact :
  assert property ($past(
      rst_ni && port_open
  ) && $past(
      mode_i
  ) == mode_i && 32'(entries_used) < Writes &&
      (split || 32'(beats_used) <= Beats - MaxBurst) |-> aw_ready_q);
  a_aw_accept_room :
  assert property (aw_accept |-> 32'(entries_used) < Writes
      && (split || error_burst || 32'(beats_used) + 32'(beats_need) <= Beats));
  a_w_ready_open :
  assert property (w_ready_q |-> fill_open);
  a_w_ready_exact :
  assert property ($past(
      rst_ni && port_open
  ) && !split && !$past(
      split
  ) && fill_open |-> w_ready_q);
  a_w_not_own_cycle :
  assert property (aw_accept && !fill_open |-> !w_accept);
  a_fill_mode :
  assert property (w_accept |-> target_fwd == split);
  a_closed_no_ready :
  assert property (!$past(rst_ni && port_open) |-> !aw_ready_q && !w_ready_q);

  // Mode change
  a_mode_change_closed :
  assert property ($past(mc_close) |-> !aw_ready_q && !w_ready_q);
  a_mode_change_no_accept :
  assert property ($past(mc_close) |-> !aw_accept && !w_accept);

  // Freeing
  a_pop_finished :
  assert property (pop |-> !waiting[head_idx]);

  // COVER POINTS
  // Snapshot forced by a full buffer
  c_full_snapshot :
  cover property (ckpt_req_o && log_snap_i);
`endif

endmodule
