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
  input  logic                       aw_en_i,        // an AW handshake of the main counts
  input  logic                       w_en_i,         // a W handshake of the main counts
  input  logic                       open_i,         // the readies may be 1 next cycle
  input  logic                       ignore_i,       // the main gets no responses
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
  output logic                       writes_held_o,  // a write holds a page next cycle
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

  // One held command: the AW fields and the tags decided at acceptance
  typedef struct packed {
    axi_ax_t   aw;
    logic      bad;   // burst too long, answered SLVERR
    logic      fwd;   // accepted in split mode, bus B goes to the main
    logic      can;   // target is the CAN window
    beat_ptr_t base;  // first beat RAM word
  } cmd_t;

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
  cmd_t [Writes-1:0] cmd_q;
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

  assign entries_used = tail_q - head_q;
  assign beats_used = beat_alloc_q - beat_rd_q;
  assign beats_need = {1'b0, slv_req_i.aw.len} + 1'b1;
  assign long_burst = 32'(slv_req_i.aw.len) >= MaxBurst;
  assign split = mode_i == MODE_SPLIT;
  assign error_burst = long_burst && !split;
  assign tail_idx = tail_q[EntryW-1:0];

  // Split writes and error bursts take no beat space.
  assign aw_accept = slv_req_i.aw_valid && aw_ready_q && aw_en_i;
  assign aw_takes_beats = aw_accept && !error_burst && !split;
  assign tail_alloc = tail_q + entry_ptr_t'(aw_accept);

  always_ff @(posedge clk_i) begin
    if (aw_accept) begin
      cmd_q[tail_idx] <= '{
          aw: slv_req_i.aw,
          bad: error_burst,
          fwd: split,
          can: aw_can_i,
          base: beat_alloc_q
      };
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
  assign target_bad = cmd_q[fill_idx].bad;
  assign target_fwd = cmd_q[fill_idx].fwd;
  assign w_accept = slv_req_i.w_valid && w_ready_q && w_en_i;
  assign w_store = w_accept && !target_bad && !target_fwd;
  assign w_bypass = w_accept && target_fwd;
  assign w_done = w_accept && fill_count_q == cmd_q[fill_idx].aw.len;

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

  assign rd_idx   = rd_ptr_q[EntryW-1:0];
  assign rd_avail = rd_ptr_q != commit_q && rd_ptr_q != fill_q && !ue_stop;
  assign rd_issue = rd_avail && !cmd_q[rd_idx].bad && rd_room;
  assign rd_skip  = rd_avail && cmd_q[rd_idx].bad;
  assign rd_last  = read_count_q == cmd_q[rd_idx].aw.len;

  // CHECK POINTER
  // A split write has no check, so its AW may follow the older ones at once.
  entry_idx_t chk_idx;
  logic chk_pass;

  assign chk_idx  = chk_ptr_q[EntryW-1:0];
  assign chk_pass = chk_ptr_q != commit_q && cmd_q[chk_idx].fwd;

  // RELEASE AW
  // The head command is offered to the bridge, which registers it for the bus.
  entry_idx_t aw_idx;
  logic aw_avail;
  logic aw_offer;
  logic aw_take;
  logic aw_skip;

  assign aw_idx   = aw_ptr_q[EntryW-1:0];
  assign aw_avail = aw_ptr_q != chk_ptr_q;
  assign aw_offer = aw_avail && !cmd_q[aw_idx].bad;
  assign aw_take  = aw_offer && mst_rsp_i.aw_ready;
  assign aw_skip  = aw_avail && cmd_q[aw_idx].bad;

  // RELEASE W
  // W beats leave only for an entry whose AW has been taken, so the bridge can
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
  assign w_skip = w_avail && cmd_q[w_idx].bad;
  assign w_out_valid = w_avail && !cmd_q[w_idx].bad && stage_valid;
  assign w_out_accept = w_out_valid && mst_rsp_i.w_ready;

  // BEAT STORE
  flm_cb_beats #(
    .Cfg(Cfg)
  ) u_beats (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .w_data_i     (slv_req_i.w.data),
    .w_strb_i     (slv_req_i.w.strb),
    .store_i      (w_store),
    .store_addr_i (beat_wr_q[BeatW-1:0]),
    .bypass_i     (w_bypass),
    .bypass_last_i(w_done),
    .read_i       (rd_issue),
    .read_addr_i  (beat_rd_q[BeatW-1:0]),
    .read_last_i  (rd_last),
    .skip_i       (rd_skip),
    .read_room_o  (rd_room),
    .bypass_room_o(bypass_room),
    .stop_o       (ue_stop),
    .check_end_o  (check_end),
    .ce_o         (cb_ce_o),
    .ue_o         (cb_ue_o),
    .stage_valid_o(stage_valid),
    .stage_data_o (stage_data),
    .stage_strb_o (stage_strb),
    .stage_last_o (stage_last),
    .stage_pop_i  (w_out_accept)
  );

  // BUS B
  // Bus responses are registered before the ID lookup. The two places keep one response
  // per cycle, and b_ready is a register that promises a free place.
  localparam int unsigned BStage = 2;

  axi_b_t [BStage-1:0] bq_q;
  logic [1:0] bq_count_q;
  logic [1:0] bq_count_d;
  logic bq_valid;
  logic bq_push;
  logic bq_pop;
  logic b_room_q;
  logic mst_b_ready;

  assign bq_valid = bq_count_q != '0;
  // The synchronized reset gates the register, so no response is taken during reset.
  assign mst_b_ready = rst_ni && b_room_q;
  assign bq_push = mst_rsp_i.b_valid && mst_b_ready;
  assign bq_count_d = bq_count_q + 2'(bq_push) - 2'(bq_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_count_q <= '0;
      b_room_q   <= 1'b1;
    end else begin
      bq_count_q <= bq_count_d;
      b_room_q   <= 32'(bq_count_d) < BStage;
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
      b_cand[i] = issued[i] && !cmd_q[i].bad && !bdone_q[i] && cmd_q[i].aw.id == bq_q[0].id;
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
  assign b_skip = b_pend && cmd_q[b_idx].fwd && !cmd_q[b_idx].bad;
  assign b_now = (b_pend && !b_skip) || (!b_pend && w_done && !target_fwd);
  assign b_slot_free = !b_valid_q || slv_req_i.b_ready;
  assign early_load = b_now && b_slot_free && !ignore_i;

  // Only split mode forwards bus responses. Early responses are older than forwarded
  // ones and go first. In the lockstep modes every response is absorbed in the cycle
  // after it arrives, so b_ready stays 1 there.
  assign b_fwd = bq_valid && cmd_q[b_hit_idx].fwd && split && !ignore_i;
  assign fwd_load = b_fwd && !b_now && b_slot_free;
  assign bq_pop = bq_valid && (!b_fwd || fwd_load);

  // The register is emptied at the rollback start, and what it showed in that cycle is
  // withdrawn from the next.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_q <= '0;
    end else if (ignore_i) begin
      b_valid_q <= 1'b0;
    end else if (early_load) begin
      b_valid_q <= 1'b1;
      b_q.id <= cmd_q[b_idx].aw.id;
      b_q.resp <= cmd_q[b_idx].bad ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (fwd_load) begin
      b_valid_q <= 1'b1;
      b_q <= bq_q[0];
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
  assign pop = head_q != b_ptr_q && head_q != w_ptr_q && (cmd_q[head_idx].bad || bdone_q[head_idx]);

  always_comb begin
    head_d = head_q + entry_ptr_t'(pop);
    aw_ptr_d = aw_ptr_q + entry_ptr_t'(aw_take || aw_skip);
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
    if (aw_takes_beats) begin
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
      b_ptr_d = b_ptr_q + entry_ptr_t'(b_skip || early_load);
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
        beat_alloc_d = cmd_q[commit_d[EntryW-1:0]].base;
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

  // READIES FOR THE NEXT CYCLE
  // The room is counted after this cycle's acceptance and frees, without looking at the
  // next request, so aw_ready asks for a whole burst of beats. A cycle that drops writes
  // always closes the port, so the counts need not follow the drop.
  entry_ptr_t entries_next;
  beat_ptr_t beats_next;
  entry_ptr_t open_writes;
  entry_ptr_t open_next;
  logic room_next;

  assign entries_next = entries_used + entry_ptr_t'(aw_accept) - entry_ptr_t'(pop);
  assign beats_next = beats_used + (aw_takes_beats ? beat_ptr_t'(beats_need) : '0)
      - beat_ptr_t'(rd_issue);
  assign room_next = 32'(entries_next) < Writes && (split || 32'(beats_next) <= Beats - MaxBurst);
  assign open_writes = tail_q - fill_q;
  assign open_next = open_writes + entry_ptr_t'(aw_accept) - entry_ptr_t'(w_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      full_q     <= 1'b0;
    end else begin
      aw_ready_q <= open_i && room_next;
      w_ready_q  <= open_i && open_next != '0 && (!split || (rd_ptr_q == fill_q && bypass_room));
      full_q     <= !room_next;
    end
  end

  // PAGE LOOKUP AND DRAIN STATE
  // The presented read is compared with every held write and with an AW accepted in this
  // cycle, whose page is held from the next cycle on.
  logic [Writes-1:0] live;
  logic [Writes-1:0] open;
  logic [Writes-1:0] busy;
  logic [Writes-1:0] page_match;
  logic aw_page_match;

  assign live = entry_range(head_q, tail_q);
  assign open = entry_range(commit_q, tail_q);
  assign aw_page_match = aw_accept && !error_burst
      && slv_req_i.aw.addr[AXI_ADDR_W-1:PageLsb] == page_addr_i[AXI_ADDR_W-1:PageLsb];

  always_comb begin
    for (int unsigned i = 0; i < Writes; i++) begin
      busy[i] = live[i] && !cmd_q[i].bad && !bdone_q[i];
      page_match[i] = cmd_q[i].aw.addr[AXI_ADDR_W-1:PageLsb] == page_addr_i[AXI_ADDR_W-1:PageLsb];
    end
  end

  assign page_hit_o = |(busy & page_match) || aw_page_match;
  assign page_open_o = |(busy & page_match & open) || aw_page_match;
  assign drained_o = !(|(busy & ~open));
  assign writes_held_o = |busy || (aw_accept && !error_burst);

  // A full buffer forces a checkpoint only while it holds a write of an uncommitted
  // interval. Committed writes leave without one, and a request then would only start
  // checkpoint after checkpoint while they drain.
  assign ckpt_req_o = mode_i == MODE_ROLLBACK && commit_q != tail_q && full_q;
  assign bus_err_o = bq_pop && b_hit && !cmd_q[b_hit_idx].fwd && bq_q[0].resp[1];

  // OUTPUTS
  always_comb begin
    slv_rsp_o = '0;
    slv_rsp_o.aw_ready = aw_ready_q;
    slv_rsp_o.w_ready = w_ready_q;
    slv_rsp_o.b_valid = b_valid_q;
    slv_rsp_o.b = b_q;

    mst_req_o = '0;
    mst_req_o.aw_valid = aw_offer;
    mst_req_o.aw = cmd_q[aw_idx].aw;
    mst_req_o.w_valid = w_out_valid;
    mst_req_o.w.data = stage_data;
    mst_req_o.w.strb = stage_strb;
    mst_req_o.w.last = stage_last;
    mst_req_o.b_ready = mst_b_ready;
  end

  assign mst_aw_can_o = cmd_q[aw_idx].can;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb_clk @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_aw_offer_stable :
  assert property (mst_req_o.aw_valid && !mst_rsp_i.aw_ready |=> mst_req_o.aw_valid && $stable(
      mst_req_o.aw
  ));
  a_w_offer_stable :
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
  assert property (aw_take |-> aw_ptr_q - head_q < commit_q - head_q);
  a_write_space :
  assert property (w_store |-> beat_wr_q != beat_alloc_q || !fill_open);
  a_bus_b_known :
  assert property (bq_valid |-> b_hit);
  a_b_stage_bound :
  assert property (32'(bq_count_q) <= BStage);
  a_b_stage_room :
  assert property (bq_push |-> 32'(bq_count_q) < BStage || bq_pop);
  a_b_ready_lockstep :
  assert property (mode_i != MODE_SPLIT && $past(mode_i != MODE_SPLIT) |-> mst_b_ready);
  a_pop_released :
  assert property (pop |-> cmd_q[head_idx].bad || head_q != aw_ptr_q);

  // Readies from registered state
  a_aw_ready_room :
  assert property (aw_ready_q |-> 32'(entries_used) < Writes
      && (split || 32'(beats_used) <= Beats - MaxBurst));
  a_aw_ready_exact :
  assert property ($past(
      rst_ni && open_i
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
  assert property ($past(rst_ni && open_i) && !split && !$past(split) && fill_open |-> w_ready_q);
  a_w_not_own_cycle :
  assert property (aw_accept && !fill_open |-> !w_accept);
  a_fill_mode :
  assert property (w_accept |-> target_fwd == split);
  a_closed_no_ready :
  assert property (!$past(rst_ni && open_i) |-> !aw_ready_q && !w_ready_q);

  // Held beat check
  a_check_committed :
  assert property (rd_issue |-> !cmd_q[rd_idx].fwd && rd_ptr_q - head_q < commit_q - head_q
      && rd_ptr_q - head_q < fill_q - head_q);
  a_check_in_order :
  assert property (check_end |-> !cmd_q[chk_idx].fwd && chk_ptr_q - head_q < rd_ptr_q - head_q);
  a_aw_after_check :
  assert property (aw_take && !cmd_q[aw_idx].fwd |-> aw_ptr_q - head_q < rd_ptr_q - head_q);
  a_staged_before_w :
  assert property (w_avail && !cmd_q[w_idx].bad && !cmd_q[w_idx].fwd |-> stage_valid);
  a_w_after_aw :
  assert property (mst_req_o.w_valid |-> w_ptr_q != aw_ptr_q);
  a_bypass_split :
  assert property (w_bypass |-> cmd_q[fill_idx].fwd && rd_ptr_q == fill_q);
  a_ue_holds_check :
  assert property (ue_stop |=> chk_ptr_q == $past(chk_ptr_q));
`endif

endmodule
