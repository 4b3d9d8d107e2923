// Write side of the commit buffer: held AXI4 writes, their beats, commit and release.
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
  input  logic                       accept_en_i,    // requests of the main may be taken
  input  logic                       ignore_i,       // main in reset, it gets no responses
  input  logic                       log_snap_i,
  input  logic                       ckpt_commit_i,
  input  logic                       mismatch_i,
  input  logic                       fatal_seen_i,   // fault collection sees a fatal fault
  input  logic                       fatal_i,
  input  logic                       rb_done_i,
  // The write side sees whole port structs and the read address, and uses the
  // write channels and the page bits only.
  // verilator lint_off UNUSEDSIGNAL
  input  axi_req_t                   slv_req_i,
  input  logic                       aw_can_i,       // presented AW lies in the CAN window
  output axi_rsp_t                   slv_rsp_o,
  output axi_req_t                   mst_req_o,
  output logic                       mst_aw_can_o,
  input  axi_rsp_t                   mst_rsp_i,
  input  logic      [AXI_ADDR_W-1:0] page_addr_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic                       page_hit_o,
  output logic                       page_open_o,
  output logic                       drained_o,
  output logic                       writes_busy_o,  // some write waits for its bus B
  output logic                       ckpt_req_o,
  output logic                       bus_err_o,
  output logic                       cb_ce_o,
  output logic                       cb_ue_o
);

  localparam int unsigned Writes = Cfg.cb_writes;
  localparam int unsigned Beats = Cfg.cb_beats;
  localparam int unsigned MaxBurst = Cfg.cb_max_burst;
  localparam int unsigned EntryW = $clog2(Writes);
  localparam int unsigned EntryPtrW = EntryW + 1;
  localparam int unsigned BeatW = $clog2(Beats);
  localparam int unsigned BeatPtrW = BeatW + 1;
  localparam int unsigned LenW = 8;
  localparam int unsigned PageLsb = 12;
  localparam int unsigned FsDelay = 3;  // fill to commit stages in fail-silent mode

  typedef logic [EntryPtrW-1:0] entry_ptr_t;
  typedef logic [EntryW-1:0] entry_idx_t;
  typedef logic [BeatPtrW-1:0] beat_ptr_t;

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
  logic [Writes-1:0][AXI_ID_W-1:0] id_q;
  logic [Writes-1:0][AXI_ADDR_W-1:0] addr_q;
  logic [Writes-1:0][LenW-1:0] len_q;
  logic [Writes-1:0][2:0] size_q;
  logic [Writes-1:0][1:0] burst_q;
  logic [Writes-1:0] lock_q;
  logic [Writes-1:0][3:0] cache_q;
  logic [Writes-1:0][2:0] prot_q;
  logic [Writes-1:0][3:0] qos_q;
  logic [Writes-1:0] bad_q;  // burst too long, answered SLVERR
  logic [Writes-1:0] fwd_q;  // accepted in split mode, bus B goes to the main
  logic [Writes-1:0] can_q;  // target is the CAN window
  beat_ptr_t [Writes-1:0] base_q;
  logic [Writes-1:0] bdone_q;
  logic [Writes-1:0] bdone_d;

  // Queue order: head <= w_ptr <= aw_ptr <= chk_ptr <= commit <= tail,
  // w_ptr <= rd_ptr <= commit and fill, head <= b_ptr <= fill <= tail
  entry_ptr_t head_q, head_d;
  entry_ptr_t w_ptr_q, w_ptr_d;
  entry_ptr_t aw_ptr_q, aw_ptr_d;
  entry_ptr_t chk_ptr_q, chk_ptr_d;
  entry_ptr_t rd_ptr_q, rd_ptr_d;
  entry_ptr_t commit_q, commit_d;
  entry_ptr_t snap_q, snap_d;
  entry_ptr_t b_ptr_q, b_ptr_d;
  entry_ptr_t fill_q, fill_d;
  entry_ptr_t tail_q, tail_d;
  entry_ptr_t [FsDelay-1:0] fs_pipe_q;
  entry_ptr_t [FsDelay-1:0] fs_pipe_d;
  logic [LenW-1:0] fill_count_q, fill_count_d;
  logic [LenW-1:0] read_count_q, read_count_d;
  beat_ptr_t beat_alloc_q, beat_alloc_d;
  beat_ptr_t beat_wr_q, beat_wr_d;
  beat_ptr_t beat_rd_q, beat_rd_d;

  // ACCEPT AW
  entry_ptr_t entries_used;
  beat_ptr_t beats_used;
  logic [LenW:0] beats_need;
  logic long_burst;
  logic split;
  logic error_burst;
  logic room_entry;
  logic room_beats;
  logic aw_ready;
  logic aw_accept;
  entry_idx_t tail_idx;
  entry_ptr_t tail_alloc;

  assign entries_used = tail_q - head_q;
  assign beats_used = beat_alloc_q - beat_rd_q;
  assign beats_need = {1'b0, slv_req_i.aw.len} + 1'b1;
  assign long_burst = 32'(slv_req_i.aw.len) >= MaxBurst;
  assign split = mode_i == MODE_SPLIT;
  assign error_burst = long_burst && !split;
  assign room_entry = 32'(entries_used) < Writes;
  assign room_beats = 32'(beats_used) + 32'(beats_need) <= Beats;
  assign tail_idx = tail_q[EntryW-1:0];

  // Split writes and error bursts take no beat space.
  assign aw_ready = accept_en_i && room_entry && (split || error_burst || room_beats);

  assign aw_accept = slv_req_i.aw_valid && aw_ready;
  assign tail_alloc = tail_q + entry_ptr_t'(aw_accept);

  always_ff @(posedge clk_i) begin
    if (aw_accept) begin
      id_q[tail_idx] <= slv_req_i.aw.id;
      addr_q[tail_idx] <= slv_req_i.aw.addr;
      len_q[tail_idx] <= slv_req_i.aw.len;
      size_q[tail_idx] <= slv_req_i.aw.size;
      burst_q[tail_idx] <= slv_req_i.aw.burst;
      lock_q[tail_idx] <= slv_req_i.aw.lock;
      cache_q[tail_idx] <= slv_req_i.aw.cache;
      prot_q[tail_idx] <= slv_req_i.aw.prot;
      qos_q[tail_idx] <= slv_req_i.aw.qos;
      bad_q[tail_idx] <= error_burst;
      fwd_q[tail_idx] <= split;
      can_q[tail_idx] <= aw_can_i;
      base_q[tail_idx] <= beat_alloc_q;
    end
  end

  // ACCEPT W
  // A beat that arrives before its AW is taken only together with that AW. A split write
  // takes its beats once every older beat has been read, straight into the check pipeline.
  entry_idx_t fill_idx;
  logic fill_open;
  logic [LenW-1:0] target_len;
  logic target_bad;
  logic target_fwd;
  logic bypass_ready;
  logic w_ready;
  logic w_accept;
  logic w_store;
  logic w_bypass;
  logic w_done;

  assign fill_idx = fill_q[EntryW-1:0];
  assign fill_open = fill_q != tail_q;
  assign target_len = fill_open ? len_q[fill_idx] : slv_req_i.aw.len;
  assign target_bad = fill_open ? bad_q[fill_idx] : error_burst;
  assign target_fwd = fill_open ? fwd_q[fill_idx] : split;
  assign w_ready = accept_en_i && (target_fwd ? bypass_ready : fill_open || aw_accept);
  assign w_accept = slv_req_i.w_valid && w_ready;
  assign w_store = w_accept && !target_bad && !target_fwd;
  assign w_bypass = w_accept && target_fwd;
  assign w_done = w_accept && fill_count_q == target_len;

  // CHECK READ
  // Beats of committed, filled writes are read in release order. An error burst sends a
  // token without a beat, so the check pointer passes every entry in order.
  entry_idx_t rd_idx;
  logic ue_stop;  // an uncorrectable beat froze the release
  logic rd_avail;
  logic rd_room;
  logic rd_issue;
  logic rd_skip;
  logic rd_last;
  logic bypass_room;
  logic check_end;

  assign rd_idx = rd_ptr_q[EntryW-1:0];
  assign rd_avail = rd_ptr_q != commit_q && rd_ptr_q != fill_q && !ue_stop;
  assign rd_issue = rd_avail && !bad_q[rd_idx] && rd_room;
  assign rd_skip = rd_avail && bad_q[rd_idx];
  assign rd_last = read_count_q == len_q[rd_idx];
  assign bypass_ready = fill_open && rd_ptr_q == fill_q && bypass_room;

  // CHECK POINTER
  // A split write has no check, so its AW may follow the older ones at once.
  entry_idx_t chk_idx;
  logic chk_pass;

  assign chk_idx  = chk_ptr_q[EntryW-1:0];
  assign chk_pass = chk_ptr_q != commit_q && fwd_q[chk_idx];

  // RELEASE AW
  entry_idx_t aw_idx;
  logic aw_avail;
  logic aw_load;
  logic aw_skip;
  logic aw_out_valid_q;
  logic aw_out_can_q;
  axi_ax_t aw_out_q;

  assign aw_idx   = aw_ptr_q[EntryW-1:0];
  assign aw_avail = aw_ptr_q != chk_ptr_q;
  assign aw_load  = aw_avail && !bad_q[aw_idx] && (!aw_out_valid_q || mst_rsp_i.aw_ready);
  assign aw_skip  = aw_avail && bad_q[aw_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_out_valid_q <= 1'b0;
      aw_out_can_q   <= 1'b0;
    end else if (aw_load) begin
      aw_out_valid_q <= 1'b1;
      aw_out_can_q   <= can_q[aw_idx];
    end else if (mst_rsp_i.aw_ready) begin
      aw_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_out_q.id <= id_q[aw_idx];
      aw_out_q.addr <= addr_q[aw_idx];
      aw_out_q.len <= len_q[aw_idx];
      aw_out_q.size <= size_q[aw_idx];
      aw_out_q.burst <= burst_q[aw_idx];
      aw_out_q.lock <= lock_q[aw_idx];
      aw_out_q.cache <= cache_q[aw_idx];
      aw_out_q.prot <= prot_q[aw_idx];
      aw_out_q.qos <= qos_q[aw_idx];
    end
  end

  // RELEASE W
  // W beats leave only for an entry whose AW is already presented, so the bridge can
  // always route them.
  entry_idx_t w_idx;
  logic w_avail;
  logic w_skip;
  logic stage_valid;
  logic [DATA_W-1:0] stage_data;
  logic [STRB_W-1:0] stage_strb;
  logic stage_last;
  logic w_out_valid;
  logic w_out_accept;

  assign w_idx = w_ptr_q[EntryW-1:0];
  assign w_avail = w_ptr_q != aw_ptr_q;
  assign w_skip = w_avail && bad_q[w_idx];
  assign w_out_valid = w_avail && !bad_q[w_idx] && stage_valid;
  assign w_out_accept = w_out_valid && mst_rsp_i.w_ready;

  // BEAT STORE
  flm_cb_beats #(
    .Cfg(Cfg)
  ) u_beats (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .w_data_i      (slv_req_i.w.data),
    .w_strb_i      (slv_req_i.w.strb),
    .store_i       (w_store),
    .store_addr_i  (beat_wr_q[BeatW-1:0]),
    .bypass_i      (w_bypass),
    .bypass_last_i (w_done),
    .read_i        (rd_issue),
    .read_addr_i   (beat_rd_q[BeatW-1:0]),
    .read_last_i   (rd_last),
    .skip_i        (rd_skip),
    .read_room_o   (rd_room),
    .bypass_ready_o(bypass_room),
    .stop_o        (ue_stop),
    .check_end_o   (check_end),
    .ce_o          (cb_ce_o),
    .ue_o          (cb_ue_o),
    .stage_valid_o (stage_valid),
    .stage_data_o  (stage_data),
    .stage_strb_o  (stage_strb),
    .stage_last_o  (stage_last),
    .stage_pop_i   (w_out_accept)
  );

  // BUS B
  // Bus responses are registered before the ID lookup, so b_ready never waits on the
  // search over the entries. The two places keep one response per cycle.
  localparam int unsigned BStage = 2;

  axi_b_t [BStage-1:0] bq_q;
  logic [1:0] bq_count_q;
  logic bq_valid;
  logic bq_push;
  logic bq_pop;
  logic mst_b_ready;

  assign bq_valid = bq_count_q != '0;
  // The synchronized reset gates b_ready directly, so responses are taken from the first
  // cycle out of reset and never during it.
  assign mst_b_ready = rst_ni && 32'(bq_count_q) < BStage;
  assign bq_push = mst_rsp_i.b_valid && mst_b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_count_q <= '0;
    end else begin
      bq_count_q <= bq_count_q + 2'(bq_push) - 2'(bq_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (bq_push && (bq_count_q == 2'd0 || (bq_count_q == 2'd1 && bq_pop))) begin
      bq_q[0] <= mst_rsp_i.b;
    end else if (bq_pop) begin
      bq_q[0] <= bq_q[1];
    end
    if (bq_push && bq_count_q == 2'd1 && !bq_pop) begin
      bq_q[1] <= mst_rsp_i.b;
    end
  end

  // A bus response belongs to the oldest entry of its ID whose AW has left and
  // whose response has not come back.
  logic [Writes-1:0] issued;
  logic [Writes-1:0] b_cand;
  logic b_hit;
  entry_idx_t b_hit_idx;
  logic b_fwd;

  assign issued = entry_range(head_q, aw_ptr_q);

  always_comb begin
    for (int unsigned i = 0; i < Writes; i++) begin
      b_cand[i] = issued[i] && !bad_q[i] && !bdone_q[i] && id_q[i] == bq_q[0].id;
    end
  end

  always_comb begin
    entry_idx_t idx;
    b_hit = 1'b0;
    b_hit_idx = '0;
    for (int k = Writes - 1; k >= 0; k--) begin
      idx = head_q[EntryW-1:0] + entry_idx_t'(k);
      if (b_cand[idx]) begin
        b_hit = 1'b1;
        b_hit_idx = idx;
      end
    end
  end

  // EARLY B TOWARD THE MAIN
  entry_idx_t b_idx;
  logic b_pend;
  logic b_skip;
  logic early_valid;
  logic early_accept;

  assign b_idx = b_ptr_q[EntryW-1:0];
  assign b_pend = b_ptr_q != fill_q;
  assign b_skip = b_pend && fwd_q[b_idx] && !bad_q[b_idx];
  assign early_valid = b_pend && !b_skip && !ignore_i;
  assign early_accept = early_valid && slv_req_i.b_ready;

  // Only split mode forwards bus responses. Early responses are older than forwarded
  // ones and go first. In the lockstep modes every response is absorbed in the cycle
  // after it arrives, so b_ready stays 1 there.
  assign b_fwd = bq_valid && fwd_q[b_hit_idx] && mode_i == MODE_SPLIT && !ignore_i;
  assign bq_pop = bq_valid && (!b_fwd || (!early_valid && slv_req_i.b_ready));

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
  assign fs_ok = fs_pipe_q[FsDelay-1] - commit_q <= tail_q - commit_q;
  assign snap_ok = snap_q - commit_q <= tail_q - commit_q;
  assign drop = mode_i != MODE_SPLIT && (rb_done_i || fatal_i);

  always_comb begin
    commit_d = commit_q;
    unique case (mode_i)
      MODE_SPLIT: commit_d = tail_alloc;
      MODE_FAIL_SILENT: begin
        if (!fs_halt && !fs_stop_q && !fatal_i && fs_ok) begin
          commit_d = fs_pipe_q[FsDelay-1];
        end
      end
      default: begin
        if (ckpt_commit_i && snap_ok) begin
          commit_d = snap_q;
        end
      end
    endcase
  end

  // POINTER UPDATE
  logic pop;
  entry_idx_t head_idx;

  assign head_idx = head_q[EntryW-1:0];
  assign pop = head_q != b_ptr_q && head_q != w_ptr_q && (bad_q[head_idx] || bdone_q[head_idx]);

  always_comb begin
    head_d = head_q + entry_ptr_t'(pop);
    aw_ptr_d = aw_ptr_q + entry_ptr_t'(aw_load || aw_skip);
    chk_ptr_d = chk_ptr_q + entry_ptr_t'(check_end || chk_pass);
    w_ptr_d = w_ptr_q + entry_ptr_t'(w_skip || (w_out_accept && stage_last));
    rd_ptr_d = rd_ptr_q;
    read_count_d = read_count_q;
    beat_rd_d = beat_rd_q;
    if (rd_skip || (w_bypass && w_done)) begin
      rd_ptr_d = rd_ptr_q + 1'b1;
    end else if (rd_issue) begin
      beat_rd_d = beat_rd_q + 1'b1;
      if (rd_last) begin
        rd_ptr_d = rd_ptr_q + 1'b1;
        read_count_d = '0;
      end else begin
        read_count_d = read_count_q + 1'b1;
      end
    end

    tail_d = tail_alloc;
    beat_alloc_d = beat_alloc_q;
    if (aw_accept && !error_burst && !split) begin
      beat_alloc_d = beat_alloc_q + beat_ptr_t'(beats_need);
    end
    fill_d = fill_q;
    fill_count_d = fill_count_q;
    beat_wr_d = beat_wr_q + beat_ptr_t'(w_store);
    if (w_done) begin
      fill_d = fill_q + 1'b1;
      fill_count_d = '0;
    end else if (w_accept) begin
      fill_count_d = fill_count_q + 1'b1;
    end

    snap_d = log_snap_i ? tail_alloc : snap_q;
    fs_pipe_d[0] = fill_q;
    for (int unsigned s = 1; s < FsDelay; s++) begin
      fs_pipe_d[s] = fs_pipe_q[s-1];
    end

    if (ignore_i) begin
      b_ptr_d = fill_q;
    end else begin
      b_ptr_d = b_ptr_q + entry_ptr_t'(b_skip || early_accept);
    end

    bdone_d = bdone_q;
    if (bq_pop && b_hit) begin
      bdone_d[b_hit_idx] = 1'b1;
    end
    if (aw_accept) begin
      bdone_d[tail_idx] = 1'b0;
    end

    // Uncommitted writes, with their beat space, are dropped.
    if (drop) begin
      tail_d = commit_d;
      fill_d = commit_d;
      snap_d = commit_d;
      fill_count_d = '0;
      for (int unsigned s = 0; s < FsDelay; s++) begin
        fs_pipe_d[s] = commit_d;
      end
      if (commit_d != tail_q) begin
        beat_alloc_d = base_q[commit_d[EntryW-1:0]];
      end
      beat_wr_d = beat_alloc_d;
      if (b_ptr_d - head_q > commit_d - head_q) begin
        b_ptr_d = commit_d;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      w_ptr_q <= '0;
      aw_ptr_q <= '0;
      chk_ptr_q <= '0;
      rd_ptr_q <= '0;
      commit_q <= '0;
      snap_q <= '0;
      b_ptr_q <= '0;
      fill_q <= '0;
      tail_q <= '0;
      for (int unsigned s = 0; s < FsDelay; s++) begin
        fs_pipe_q[s] <= '0;
      end
      fill_count_q <= '0;
      read_count_q <= '0;
      beat_alloc_q <= '0;
      beat_wr_q <= '0;
      beat_rd_q <= '0;
      bdone_q <= '0;
    end else begin
      head_q <= head_d;
      w_ptr_q <= w_ptr_d;
      aw_ptr_q <= aw_ptr_d;
      chk_ptr_q <= chk_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      commit_q <= commit_d;
      snap_q <= snap_d;
      b_ptr_q <= b_ptr_d;
      fill_q <= fill_d;
      tail_q <= tail_d;
      fs_pipe_q <= fs_pipe_d;
      fill_count_q <= fill_count_d;
      read_count_q <= read_count_d;
      beat_alloc_q <= beat_alloc_d;
      beat_wr_q <= beat_wr_d;
      beat_rd_q <= beat_rd_d;
      bdone_q <= bdone_d;
    end
  end

  // PAGE LOOKUP AND DRAIN STATE
  // The page compare of the presented read is registered, so the hit is valid from its
  // second cycle at the port. An entry taken in the same cycle is compared with its AW.
  logic [Writes-1:0] live;
  logic [Writes-1:0] open;
  logic [Writes-1:0] busy;
  logic [Writes-1:0] page_match_q;

  assign live = entry_range(head_q, tail_q);
  assign open = entry_range(commit_q, tail_q);

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Writes; i++) begin
      if (aw_accept && entry_idx_t'(i) == tail_idx) begin
        page_match_q[i] <= slv_req_i.aw.addr[AXI_ADDR_W-1:PageLsb]
            == page_addr_i[AXI_ADDR_W-1:PageLsb];
      end else begin
        page_match_q[i] <= addr_q[i][AXI_ADDR_W-1:PageLsb] == page_addr_i[AXI_ADDR_W-1:PageLsb];
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Writes; i++) begin
      busy[i] = live[i] && !bad_q[i] && !bdone_q[i];
    end
  end

  assign page_hit_o = |(busy & page_match_q);
  assign page_open_o = |(busy & page_match_q & open);
  assign drained_o = !(|(busy & ~open));
  assign writes_busy_o = |busy;

  // A full buffer forces a checkpoint only while it holds a write of an uncommitted
  // interval. Committed writes leave without one, and a request then would only start
  // checkpoint after checkpoint while they drain.
  assign ckpt_req_o = mode_i == MODE_ROLLBACK && commit_q != tail_q
      && (!room_entry || (slv_req_i.aw_valid && !long_burst && !room_beats));
  assign bus_err_o = bq_pop && b_hit && !fwd_q[b_hit_idx] && bq_q[0].resp[1];

  // OUTPUTS
  always_comb begin
    slv_rsp_o = '0;
    slv_rsp_o.aw_ready = aw_ready;
    slv_rsp_o.w_ready = w_ready;
    if (early_valid) begin
      slv_rsp_o.b_valid = 1'b1;
      slv_rsp_o.b.id = id_q[b_idx];
      slv_rsp_o.b.resp = bad_q[b_idx] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (b_fwd) begin
      slv_rsp_o.b_valid = 1'b1;
      slv_rsp_o.b = bq_q[0];
    end

    mst_req_o = '0;
    mst_req_o.aw_valid = aw_out_valid_q;
    mst_req_o.aw = aw_out_q;
    mst_req_o.w_valid = w_out_valid;
    mst_req_o.w.data = stage_data;
    mst_req_o.w.strb = stage_strb;
    mst_req_o.w.last = stage_last;
    mst_req_o.b_ready = mst_b_ready;
  end

  assign mst_aw_can_o = aw_out_can_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb_clk @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_aw_stable :
  assert property (mst_req_o.aw_valid && !mst_rsp_i.aw_ready |=> mst_req_o.aw_valid && $stable(
      mst_req_o.aw
  ));
  a_w_stable :
  assert property (mst_req_o.w_valid && !mst_rsp_i.w_ready |=> mst_req_o.w_valid && $stable(
      mst_req_o.w
  ));
  a_slv_b_stable :
  assert property (slv_rsp_o.b_valid && !slv_req_i.b_ready && !ignore_i |=> ignore_i || slv_rsp_o.b_valid
      && $stable(
      slv_rsp_o.b
  ));
  a_entries_bound :
  assert property (32'(entries_used) <= Writes);
  a_beats_bound :
  assert property (32'(beats_used) <= Beats);
  a_beat_wr_order :
  assert property (beat_wr_q - beat_rd_q <= beat_alloc_q - beat_rd_q);
  a_release_order :
  assert property (w_ptr_q - head_q <= aw_ptr_q - head_q && aw_ptr_q - head_q <= chk_ptr_q - head_q
      && chk_ptr_q - head_q <= commit_q - head_q && commit_q - head_q <= tail_q - head_q);
  a_read_order :
  assert property (w_ptr_q - head_q <= rd_ptr_q - head_q && rd_ptr_q - head_q <= commit_q - head_q
      && rd_ptr_q - head_q <= fill_q - head_q);
  a_b_ptr_order :
  assert property (b_ptr_q - head_q <= fill_q - head_q && fill_q - head_q <= tail_q - head_q);
  a_release_committed :
  assert property (aw_load |-> aw_ptr_q - head_q < commit_q - head_q);
  a_write_space :
  assert property (w_store |-> beat_wr_q != beat_alloc_q || !fill_open);
  a_bus_b_known :
  assert property (bq_valid |-> b_hit);
  a_b_stage_bound :
  assert property (32'(bq_count_q) <= BStage);
  a_b_ready_lockstep :
  assert property (mode_i != MODE_SPLIT && $past(mode_i != MODE_SPLIT) |-> mst_b_ready);
  a_pop_released :
  assert property (pop |-> bad_q[head_idx] || head_q != aw_ptr_q);

  // Held beat check
  a_check_committed :
  assert property (rd_issue |-> !fwd_q[rd_idx] && rd_ptr_q - head_q < commit_q - head_q
      && rd_ptr_q - head_q < fill_q - head_q);
  a_check_in_order :
  assert property (check_end |-> !fwd_q[chk_idx] && chk_ptr_q - head_q < rd_ptr_q - head_q);
  a_aw_after_check :
  assert property (aw_load && !fwd_q[aw_idx] |-> aw_ptr_q - head_q < rd_ptr_q - head_q);
  a_staged_before_w :
  assert property (w_avail && !bad_q[w_idx] && !fwd_q[w_idx] |-> stage_valid);
  a_w_after_aw :
  assert property (mst_req_o.w_valid |-> w_ptr_q != aw_ptr_q);
  a_bypass_split :
  assert property (w_bypass |-> fwd_q[fill_idx] && rd_ptr_q == fill_q);
  a_ue_holds_check :
  assert property (ue_stop |=> chk_ptr_q == $past(chk_ptr_q));
`endif

endmodule
