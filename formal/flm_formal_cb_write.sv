// Proof harness of the commit buffer write side in rollback mode at two held writes.
module flm_formal_cb_write
  import flm_pkg::*;
#(
  parameter int unsigned TagW   = 4,  // acceptance order number of a write
  parameter int unsigned EpochW = 2   // rollback count, kept with every write
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  aw_valid_i,
  input logic [           1:0] aw_len_i,
  input logic                  w_valid_i,
  input logic [    STRB_W-1:0] w_strb_i,
  input logic                  b_ready_i,
  input logic                  mst_aw_ready_i,
  input logic                  mst_w_ready_i,
  input logic                  mst_b_valid_i,
  input logic                  accept_en_i,
  input logic                  log_snap_i,
  input logic                  ckpt_commit_i,
  input logic                  mismatch_i,
  input logic                  rb_start_i,
  input logic                  rb_done_i,
  input logic                  half_rst_i,
  input logic                  halt_i,
  input logic [AXI_ADDR_W-1:0] page_addr_i
);

  localparam flm_cfg_t Cfg = '{
      log_depth: 8,
      log_high_water: 6,
      ckpt_words: 4,
      cb_writes: 2,
      cb_beats: 4,
      cb_max_burst: 2,
      can_channels: 4,
      stagger: 2,
      se_windows: 4,
      irq_width: 4,
      rb_quiesce: 8
  };
  localparam int unsigned LenW = 2;
  localparam int unsigned Slots = 2 ** TagW;
  localparam int unsigned EntryW = $clog2(Cfg.cb_writes);
  localparam int unsigned PageW = AXI_ADDR_W - 12;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [EpochW-1:0] epoch_t;

  // Every write carries its order number and rollback count in its page and in its low bits.
  function automatic logic [PageW-1:0] page_of(epoch_t epoch, tag_t tag);
    return PageW'({epoch, tag});
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] addr_of(epoch_t epoch, tag_t tag);
    return {page_of(epoch, tag), 12'({epoch, tag})};
  endfunction

  // DESIGN
  // Read channels, early responses and status outputs are outside these properties.
  axi_req_t slv_req;
  axi_rsp_t mst_rsp;
  logic     ignore;
  logic     accept_en;
  logic     open_prev_q;  // the readies of this cycle were allowed
  // verilator lint_off UNUSEDSIGNAL
  axi_rsp_t slv_rsp;
  axi_req_t mst_req;
  logic     page_hit;
  logic     page_open;
  logic     drained;
  logic     writes_held;
  logic     ckpt_req;
  logic     bus_err;
  logic     mst_aw_can;
  logic     mst_aw_fwd;
  logic     mst_w_can;
  logic     mc_close;
  // verilator lint_on UNUSEDSIGNAL
  logic     beat_ce;
  logic     beat_ue;
  logic     cmd_ce;
  logic     cmd_ue;

  flm_cb_write #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mode_i       (MODE_ROLLBACK),
    .aw_en_i      (accept_en),
    .w_en_i       (accept_en),
    .open_i       (accept_en),
    .ignore_i     (ignore),
    .half_rst_i   (half_rst_i),
    .log_snap_i   (log_snap_i),
    .ckpt_commit_i(ckpt_commit_i),
    .mismatch_i   (mismatch_i),
    .fatal_seen_i (1'b0),
    .fatal_i      (1'b0),
    .rb_done_i    (rb_done_i),
    .halt_i       (halt_i),
    .slv_req_i    (slv_req),
    .aw_can_i     (1'b0),
    .slv_rsp_o    (slv_rsp),
    .mst_req_o    (mst_req),
    .mst_aw_can_o (mst_aw_can),
    .mst_aw_fwd_o (mst_aw_fwd),
    .mst_w_can_o  (mst_w_can),
    .can_done_i   (1'b0),
    .mst_rsp_i    (mst_rsp),
    .page_addr_i  (page_addr_i),
    .page_hit_o   (page_hit),
    .page_open_o  (page_open),
    .drained_o    (drained),
    .writes_held_o(writes_held),
    .mc_close_o   (mc_close),
    .ckpt_req_o   (ckpt_req),
    .bus_err_o    (bus_err),
    .cb_ce_o      (beat_ce),
    .cb_ue_o      (beat_ue),
    .cmd_ce_o     (cmd_ce),
    .cmd_ue_o     (cmd_ue)
  );

  // CORE SIDE
  // Every write carries its order number and rollback count in the address, and every beat
  // carries the order number and beat index in its data.
  // The proof starts from this declared value, which only the harness relies on.
  // verilator lint_off PROCASSINIT
  logic init_q = 1'b1;  // first cycle of the proof
  // verilator lint_on PROCASSINIT
  logic rollback_q;
  tag_t aw_tag_q;
  tag_t aw_tag_d;
  tag_t w_tag_q;
  tag_t w_tag_d;
  logic [LenW-1:0] w_beat_q;
  logic [LenW-1:0] w_beat_d;
  epoch_t epoch_q;
  logic [Slots-1:0][LenW-1:0] len_q;
  logic [Slots-1:0][EpochW-1:0] epoch_of_q;
  tag_t snap_q;
  tag_t commit_q;
  tag_t commit_d;
  logic snap_open_q;
  logic [LenW-1:0] w_len;
  logic aw_accept;
  logic w_accept;
  logic w_last;

  assign ignore = rb_start_i || rollback_q;
  assign accept_en = accept_en_i && !ignore;
  assign aw_accept = slv_req.aw_valid && slv_rsp.aw_ready && accept_en;
  assign w_accept = slv_req.w_valid && slv_rsp.w_ready && accept_en;
  assign w_len = (w_tag_q == aw_tag_q) ? aw_len_i : len_q[w_tag_q];
  assign w_last = w_beat_q == w_len;

  always_comb begin
    slv_req = '0;
    slv_req.aw_valid = aw_valid_i;
    slv_req.aw.addr = addr_of(epoch_q, aw_tag_q);
    slv_req.aw.len = 8'(aw_len_i);
    slv_req.aw.size = 3'd3;
    slv_req.aw.burst = AXI_BURST_INCR;
    slv_req.w_valid = w_valid_i;
    slv_req.w.data = DATA_W'({w_tag_q, w_beat_q});
    slv_req.w.strb = w_strb_i;
    slv_req.w.last = w_last;
    slv_req.b_ready = b_ready_i;
  end

  always_comb begin
    aw_tag_d = aw_tag_q + tag_t'(aw_accept);
    w_tag_d  = w_tag_q;
    w_beat_d = w_beat_q;
    if (w_accept) begin
      w_beat_d = w_beat_q + 1'b1;
      if (w_last) begin
        w_tag_d  = w_tag_q + 1'b1;
        w_beat_d = '0;
      end
    end
    commit_d = ckpt_commit_i ? snap_q : commit_q;
    if (rb_done_i) begin
      aw_tag_d = commit_d;
      w_tag_d  = commit_d;
      w_beat_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (!rst_ni) begin
      rollback_q <= 1'b0;
      aw_tag_q <= '0;
      w_tag_q <= '0;
      w_beat_q <= '0;
      epoch_q <= '0;
      snap_q <= '0;
      commit_q <= '0;
      snap_open_q <= 1'b0;
    end else begin
      if (rb_start_i) begin
        rollback_q <= 1'b1;
      end else if (rb_done_i) begin
        rollback_q <= 1'b0;
      end
      aw_tag_q <= aw_tag_d;
      w_tag_q  <= w_tag_d;
      w_beat_q <= w_beat_d;
      commit_q <= commit_d;
      if (rb_done_i) begin
        epoch_q <= epoch_q + 1'b1;
        snap_open_q <= 1'b0;
      end else if (log_snap_i) begin
        snap_q <= aw_tag_d;
        snap_open_q <= 1'b1;
      end else if (ckpt_commit_i) begin
        snap_open_q <= 1'b0;
      end
    end
    if (aw_accept) begin
      len_q[aw_tag_q] <= aw_len_i;
      epoch_of_q[aw_tag_q] <= epoch_q;
    end
  end

  // BUS SIDE
  // The bus answers a write only after its address and its last beat have left.
  tag_t rel_aw_q;
  tag_t rel_w_q;
  logic [LenW-1:0] rel_beat_q;
  tag_t rel_b_q;
  logic mst_aw_fire;
  logic [AXI_ADDR_W-1:0] rel_aw_addr;  // address of the next write to leave
  logic mst_w_fire;
  logic mst_b_fire;
  logic aw_hold_q;
  logic w_hold_q;
  axi_ax_t aw_prev_q;
  axi_w_t w_prev_q;
  logic b_hold_q;
  logic b_allowed;

  assign mst_aw_fire = mst_req.aw_valid && mst_aw_ready_i;
  assign rel_aw_addr = addr_of(epoch_of_q[rel_aw_q], rel_aw_q);
  assign mst_w_fire  = mst_req.w_valid && mst_w_ready_i;
  assign mst_b_fire  = mst_b_valid_i && mst_req.b_ready;
  assign b_allowed   = rel_b_q != rel_aw_q && rel_b_q != rel_w_q;

  always_comb begin
    mst_rsp = '0;
    mst_rsp.aw_ready = mst_aw_ready_i;
    mst_rsp.w_ready = mst_w_ready_i;
    mst_rsp.b_valid = mst_b_valid_i;
    mst_rsp.b.resp = AXI_RESP_OKAY;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rel_aw_q <= '0;
      rel_w_q <= '0;
      rel_beat_q <= '0;
      rel_b_q <= '0;
      aw_hold_q <= 1'b0;
      w_hold_q <= 1'b0;
      b_hold_q <= 1'b0;
    end else begin
      rel_aw_q <= rel_aw_q + tag_t'(mst_aw_fire);
      if (mst_w_fire) begin
        rel_beat_q <= rel_beat_q + 1'b1;
        if (mst_req.w.last) begin
          rel_w_q <= rel_w_q + 1'b1;
          rel_beat_q <= '0;
        end
      end
      rel_b_q   <= rel_b_q + tag_t'(mst_b_fire);
      aw_hold_q <= mst_req.aw_valid && !mst_aw_ready_i;
      w_hold_q  <= mst_req.w_valid && !mst_w_ready_i;
      b_hold_q  <= mst_b_valid_i && !mst_req.b_ready;
    end
    aw_prev_q <= mst_req.aw;
    w_prev_q  <= mst_req.w;
  end

  // A buffer filled with writes of two beats each, none of them answered yet
  // Read only by the immediate form of the properties
  // verilator lint_off UNUSEDSIGNAL
  logic full_seen_q;
  // verilator lint_on UNUSEDSIGNAL
  logic full_now;

  always_comb begin
    full_now = epoch_q == '0 && aw_tag_q == tag_t'(Cfg.cb_writes) && rel_b_q == '0
        && w_tag_q == aw_tag_q;
    for (int unsigned w = 0; w < Cfg.cb_writes; w++) begin
      if (len_q[w] != LenW'(1)) begin
        full_now = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      full_seen_q <= 1'b0;
    end else if (full_now) begin
      full_seen_q <= 1'b1;
    end
  end

  // CORE REQUESTS HELD UNTIL TAKEN
  logic core_aw_hold_q;
  logic core_w_hold_q;
  logic [LenW-1:0] aw_len_prev_q;
  logic [STRB_W-1:0] w_strb_prev_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_prev_q <= 1'b0;
    end else begin
      open_prev_q <= accept_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      core_aw_hold_q <= 1'b0;
      core_w_hold_q  <= 1'b0;
    end else begin
      core_aw_hold_q <= aw_valid_i && !aw_accept && !ignore;
      core_w_hold_q  <= w_valid_i && !w_accept && !ignore;
    end
    aw_len_prev_q <= aw_len_i;
    w_strb_prev_q <= w_strb_i;
  end

  // MODE CHANGE WINDOW
  // From the cycle after a snap_ack with halt up to and including the cycle after halt falls
  logic mc_win_q;
  logic mc_after_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mc_win_q   <= 1'b0;
      mc_after_q <= 1'b0;
    end else begin
      mc_win_q   <= halt_i && (mc_win_q || log_snap_i);
      mc_after_q <= mc_win_q && !halt_i;
    end
  end

  // PAGE RULE
  // A write holds its page from its AW acceptance at least until its bus B. The writes
  // accepted and not yet answered on the bus are the tags from rel_b_q up to aw_tag_q, at
  // most one per entry, and a write's entry is its tag modulo the entry count.
  logic page_held;  // a write holds the page of page_addr_i
  // Read only by the cut page assumption of the bmc task
  // verilator lint_off UNUSEDSIGNAL
  logic [Cfg.cb_writes-1:0] held_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic [Cfg.cb_writes-1:0][PageW-1:0] held_page;

  always_comb begin
    tag_t tag;
    page_held = aw_accept
        && slv_req.aw.addr[AXI_ADDR_W-1-:PageW] == page_addr_i[AXI_ADDR_W-1-:PageW];
    held_entry = '0;
    held_page = '0;
    for (int unsigned k = 0; k < Cfg.cb_writes; k++) begin
      tag = rel_b_q + tag_t'(k);
      if (tag_t'(aw_tag_q - rel_b_q) > tag_t'(k)) begin
        held_entry[tag[EntryW-1:0]] = 1'b1;
        held_page[tag[EntryW-1:0]]  = page_of(epoch_of_q[tag], tag);
        if (held_page[tag[EntryW-1:0]] == page_addr_i[AXI_ADDR_W-1-:PageW]) page_held = 1'b1;
      end
    end
  end

  // B TOWARD THE MAIN
  logic   b_main_hold_q;  // a shown B was not taken and the half resets did not assert
  axi_b_t b_main_prev_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_main_hold_q <= 1'b0;
    end else begin
      b_main_hold_q <= slv_rsp.b_valid && !b_ready_i && !half_rst_i;
    end
    b_main_prev_q <= slv_rsp.b;
  end

  // ENVIRONMENT
  // The core keeps a request until it is taken and sends beats in address order. Its snapshot
  // boundary leaves no burst half written. The rollback holds the core in reset and aborts
  // the checkpoint, and the checkpoint controller commits only a taken snapshot.
  logic env_ok;

  assign env_ok = (init_q ? !rst_ni : rst_ni)
      && 32'(aw_len_i) < Cfg.cb_max_burst
      && (!core_aw_hold_q || (aw_valid_i && aw_len_i == aw_len_prev_q))
      && (!core_w_hold_q || (w_valid_i && w_strb_i == w_strb_prev_q))
      && (!w_valid_i || w_tag_q != aw_tag_q || aw_valid_i)
      && (!ignore || (!aw_valid_i && !w_valid_i))
      && (!log_snap_i || (w_tag_d == aw_tag_d && w_beat_d == '0 && !ignore))
      && (!ckpt_commit_i || (snap_open_q && !log_snap_i && !ignore))
      && (!rb_start_i || !rollback_q)
      && (!rb_done_i || rollback_q)
      && (!half_rst_i || rollback_q)
      && (!mst_b_valid_i || b_allowed)
      && (!b_hold_q || mst_b_valid_i);

  // PROPERTIES
`ifdef FORMAL
  // The solver cannot follow the check bits of a symbolic beat through the RAM in reasonable
  // time, so the proof cuts the beat decoder's outputs and assumes that it returns the beat of
  // its word without a flag. The codec proof shows that it does so for every word that the
  // encoder produced. A read of a RAM word that no beat wrote would return a free value and
  // fail p_w_order.
`ifdef FORMAL_CUT_DECODER
  logic decoder_ideal;

  assign decoder_ideal = u_dut.u_release.u_beats.beat_fixed
      == u_dut.u_release.u_beats.word2_q[CB_BEAT_W-1:0]
      && !u_dut.u_release.u_beats.dec_ce && !u_dut.u_release.u_beats.dec_ue
      && u_dut.u_cmd.fixed == u_dut.u_cmd.take_word_q[CB_BEAT_W-1:0]
      && !u_dut.u_cmd.word_ce && !u_dut.u_cmd.word_ue;
`endif

  // The bmc task cuts the stored pages, parity bits, error-burst flags and both copies of
  // the split flags that the page compare reads, and both copies of the finished flags. The
  // split flag restored from them also drives the release, and the finished flags free the
  // head entry. The bits of each held write may then differ from the written ones in one
  // bit, in any cycle. The finished copies of every other entry agree but are otherwise
  // free.
`ifdef FORMAL_CUT_PAGE
  logic page_upset_single;
  logic [PageW+5:0] page_diff;

  always_comb begin
    page_upset_single = 1'b1;
    page_diff = '0;
    for (int unsigned e = 0; e < Cfg.cb_writes; e++) begin
      page_diff = {
        u_dut.page_par[e] ^ (^held_page[e]),
        u_dut.page[e] ^ held_page[e],
        u_dut.error_burst_flags[e],
        u_dut.split_flags[e],
        !u_dut.split_n_flags[e],
        u_dut.done[e],
        !u_dut.done_n[e]
      };
      if (held_entry[e] && (page_diff & (page_diff - 1'b1)) != '0) page_upset_single = 1'b0;
      if (!held_entry[e] && u_dut.done[e] == u_dut.done_n[e]) page_upset_single = 1'b0;
    end
  end
`endif

  logic p_page_hit;
  logic p_b_main_stable;
  logic p_aw_order;
  logic p_aw_committed;
  logic p_w_order;
  logic p_w_after_aw;
  logic p_aw_stable;
  logic p_w_stable;
  logic p_w_not_stalled;
  logic p_b_taken;
  logic p_no_beat_error;
  logic p_mode_change_closed;

  assign p_aw_order = !mst_aw_fire
      || (mst_req.aw.addr == rel_aw_addr && mst_req.aw.len == 8'(len_q[rel_aw_q]));
  assign p_aw_committed = !mst_aw_fire || 32'(tag_t'(commit_q - rel_aw_q - 1'b1)) < Cfg.cb_writes;
  assign p_w_order = !mst_w_fire
      || (mst_req.w.data == DATA_W'({rel_w_q, rel_beat_q})
      && mst_req.w.last == (rel_beat_q == len_q[rel_w_q]));
  assign p_w_after_aw = !mst_w_fire || rel_w_q != rel_aw_q || mst_req.aw_valid;
  assign p_aw_stable = !aw_hold_q || (mst_req.aw_valid && mst_req.aw == aw_prev_q);
  assign p_w_stable = !w_hold_q || (mst_req.w_valid && mst_req.w == w_prev_q);
  assign p_w_not_stalled = !(open_prev_q && w_tag_q != aw_tag_q) || slv_rsp.w_ready;
  assign p_b_taken = !mst_b_valid_i || mst_req.b_ready || b_hold_q;
  assign p_no_beat_error = !beat_ce && !beat_ue && !cmd_ce && !cmd_ue;
  assign p_mode_change_closed = !(mc_win_q || mc_after_q) || (!aw_accept && !w_accept);
  assign p_page_hit = !page_held || page_hit;
  assign p_b_main_stable = !b_main_hold_q || (slv_rsp.b_valid && slv_rsp.b == b_main_prev_q);

  always @(posedge clk_i) begin
    assume (env_ok);
`ifdef FORMAL_CUT_DECODER
    assume (decoder_ideal);
`endif
`ifdef FORMAL_CUT_PAGE
    assume (page_upset_single);
`endif
    if (!init_q && rst_ni) begin
      assert (p_aw_order);
      assert (p_aw_committed);
      assert (p_w_order);
      assert (p_w_after_aw);
      assert (p_aw_stable);
      assert (p_w_stable);
      assert (p_w_not_stalled);
      assert (p_b_taken);
      assert (p_no_beat_error);
      assert (p_mode_change_closed);
      assert (p_page_hit);
      assert (p_b_main_stable);
      cover (mst_w_fire && mst_req.w.last && rel_w_q == tag_t'(1) && epoch_q == epoch_t'(1));
      cover (full_seen_q && rel_b_q == tag_t'(Cfg.cb_writes));
    end
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); m_env :
  assume property (env_ok);

  a_aw_order :
  assert property (mst_aw_fire |-> mst_req.aw.addr == rel_aw_addr
      && mst_req.aw.len == 8'(len_q[rel_aw_q]));

  a_aw_committed :
  assert property (mst_aw_fire |-> 32'(tag_t'(commit_q - rel_aw_q - 1'b1)) < Cfg.cb_writes);

  a_w_order :
  assert property (mst_w_fire |-> mst_req.w.data == DATA_W'({rel_w_q, rel_beat_q})
      && mst_req.w.last == (rel_beat_q == len_q[rel_w_q]));

  a_w_after_aw :
  assert property (mst_w_fire && rel_w_q == rel_aw_q |-> mst_req.aw_valid);

  a_aw_stable :
  assert property (aw_hold_q |-> mst_req.aw_valid && mst_req.aw == aw_prev_q);

  a_w_stable :
  assert property (w_hold_q |-> mst_req.w_valid && mst_req.w == w_prev_q);

  a_w_not_stalled :
  assert property (open_prev_q && w_tag_q != aw_tag_q |-> slv_rsp.w_ready);

  a_b_taken :
  assert property (mst_b_valid_i && !b_hold_q |-> mst_req.b_ready);

  a_no_beat_error :
  assert property (!beat_ce && !beat_ue && !cmd_ce && !cmd_ue);

  a_mode_change_closed :
  assert property (mc_win_q || mc_after_q |-> !aw_accept && !w_accept);

  a_page_hit :
  assert property (page_held |-> page_hit);

  a_b_main_stable :
  assert property (b_main_hold_q |-> slv_rsp.b_valid && slv_rsp.b == b_main_prev_q);
`endif

endmodule
