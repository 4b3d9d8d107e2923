// Proof harness of the TCM write tap and the undo log at a two-entry log.
module flm_formal_tcm_log
  import flm_pkg::*;
#(
  parameter int unsigned TcmWords = 4  // the model TCM holds four doublewords
) (
  input logic clk_i,
  input logic rst_ni,

  input tcm_req_t                            tcm_req_i,
  input logic     [  STRB_W-1:0]             wdata_bits_i,
  input logic     [  STRB_W-1:0]             collision_bits_i,
  input logic                                tap_hold_i,
  input logic                                tap_discard_i,
  input logic                                log_enable_i,
  input logic                                log_snap_i,
  input logic                                ckpt_commit_i,
  input logic                                replay_req_i,
  input logic     [   SEQ_W-1:0]             replay_mark_i,
  input logic     [TcmWords-1:0][STRB_W-1:0] tcm_init_i
);

  localparam flm_cfg_t Cfg = '{
      log_depth: 2,
      log_high_water: 1,
      ckpt_words: 4,
      cb_writes: 4,
      cb_beats: 8,
      cb_max_burst: 4,
      can_channels: 4,
      stagger: 2,
      se_windows: 4,
      irq_width: 4,
      rb_quiesce: 8
  };
  localparam int unsigned Depth = Cfg.log_depth;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned TcmIdxW = $clog2(TcmWords);
  localparam int unsigned ReplayBound = Depth + 8;  // replay request to done, cycles
  localparam int unsigned TimerW = 5;

  // DESIGN
  // Stores and the model TCM carry one free bit per byte, which keeps the byte merge visible
  // and the state small.
  tcm_req_t                            main_tcm_req;
  logic     [TcmWords-1:0][DATA_W-1:0] tcm_init;
  logic     [  DATA_W-1:0]             collision_data;

  always_comb begin
    main_tcm_req = tcm_req_i;
    for (int unsigned i = 0; i < STRB_W; i++) begin
      main_tcm_req.wdata[i*8+:8] = 8'(wdata_bits_i[i]);
      collision_data[i*8+:8] = 8'(collision_bits_i[i]);
      for (int unsigned w = 0; w < TcmWords; w++) begin
        tcm_init[w][i*8+:8] = 8'(tcm_init_i[w][i]);
      end
    end
  end

  tcm_rsp_t                  main_tcm_rsp;
  tcm_mem_req_t              tcm_mem_req;
  tcm_mem_rsp_t              tcm_mem_rsp;
  logic                      tap_idle;
  logic         [ SEQ_W-1:0] log_seq;
  logic                      log_full;
  logic                      log_full_next;
  logic                      replay_busy;
  logic                      seq_take;
  logic                      append_valid;
  log_entry_t                append_entry;
  logic                      replay_wr_valid;
  logic         [TCM_AW-1:0] replay_wr_addr;
  logic         [DATA_W-1:0] replay_wr_data;
  logic         [ SEQ_W-1:0] log_mark;
  logic                      log_high_water;
  logic                      replay_done;
  logic                      log_ue;
  logic                      log_ce;

  flm_tcm_tap #(
    .Cfg(Cfg)
  ) u_tap (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .main_tcm_req_i   (main_tcm_req),
    .main_tcm_rsp_o   (main_tcm_rsp),
    .tcm_mem_req_o    (tcm_mem_req),
    .tcm_mem_rsp_i    (tcm_mem_rsp),
    .tap_hold_i       (tap_hold_i),
    .tap_discard_i    (tap_discard_i),
    .log_enable_i     (log_enable_i),
    .tap_idle_o       (tap_idle),
    .log_seq_i        (log_seq),
    .log_full_i       (log_full),
    .log_full_next_i  (log_full_next),
    .replay_busy_i    (replay_busy),
    .seq_take_o       (seq_take),
    .append_valid_o   (append_valid),
    .append_entry_o   (append_entry),
    .replay_wr_valid_i(replay_wr_valid),
    .replay_wr_addr_i (replay_wr_addr),
    .replay_wr_data_i (replay_wr_data)
  );

  flm_undo_log #(
    .Cfg(Cfg)
  ) u_log (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .log_enable_i     (log_enable_i),
    .seq_take_i       (seq_take),
    .log_seq_o        (log_seq),
    .log_full_o       (log_full),
    .log_full_next_o  (log_full_next),
    .append_valid_i   (append_valid),
    .append_entry_i   (append_entry),
    .tap_idle_i       (tap_idle),
    .replay_wr_valid_o(replay_wr_valid),
    .replay_wr_addr_o (replay_wr_addr),
    .replay_wr_data_o (replay_wr_data),
    .log_snap_i       (log_snap_i),
    .ckpt_commit_i    (ckpt_commit_i),
    .log_mark_o       (log_mark),
    .log_high_water_o (log_high_water),
    .replay_req_i     (replay_req_i),
    .replay_mark_i    (replay_mark_i),
    .replay_done_o    (replay_done),
    .replay_busy_o    (replay_busy),
    .log_ue_o         (log_ue),
    .log_ce_o         (log_ce)
  );

  // TCM MODEL
  // One read and one write per cycle with byte strobes. A read of the address written in
  // the same cycle returns a free value.
  logic [TcmWords-1:0][DATA_W-1:0] tcm_q;
  logic [DATA_W-1:0] tcm_rdata_q;
  logic collision;

  assign collision = tcm_mem_req.re && tcm_mem_req.we
      && TcmIdxW'(tcm_mem_req.raddr) == TcmIdxW'(tcm_mem_req.waddr);

  always_ff @(posedge clk_i) begin
    if (tcm_mem_req.re) begin
      tcm_rdata_q <= collision ? collision_data : tcm_q[TcmIdxW'(tcm_mem_req.raddr)];
    end
    if (tcm_mem_req.we) begin
      for (int unsigned i = 0; i < STRB_W; i++) begin
        if (tcm_mem_req.wstrb[i]) begin
          tcm_q[TcmIdxW'(tcm_mem_req.waddr)][i*8+:8] <= tcm_mem_req.wdata[i*8+:8];
        end
      end
    end
  end

  assign tcm_mem_rsp.rdata = tcm_rdata_q;

  // REFERENCE
  // The reference memory takes every store at acceptance and every replayed entry, and the
  // shadow log keeps the address and old doubleword of every sequence number.
  // The proof starts from this declared value, which only the harness relies on.
  // verilator lint_off PROCASSINIT
  logic init_q = 1'b1;  // first cycle of the proof
  // verilator lint_on PROCASSINIT
  logic accept;
  logic store;
  logic load;
  logic [TcmIdxW-1:0] req_idx;
  logic [DATA_W-1:0] ref_old;
  logic [DATA_W-1:0] ref_merged;
  logic [TcmWords-1:0][DATA_W-1:0] ref_q;
  logic [Depth-1:0][TCM_AW-1:0] shadow_addr_q;
  logic [Depth-1:0][DATA_W-1:0] shadow_data_q;
  logic [SEQ_W-1:0] next_q;
  logic [SEQ_W-1:0] next_d;
  logic [SEQ_W-1:0] base_q;
  logic [SEQ_W-1:0] mark_q;
  logic [SEQ_W-1:0] live;
  logic [SEQ_W-1:0] newest;
  logic [IndexW-1:0] newest_idx;
  logic snap_open_q;  // a snapshot has been taken and not committed
  logic replay_q;  // replay requested and not done
  logic load_q;
  logic [DATA_W-1:0] load_data_q;
  logic replay_seen_q;  // replay has written an entry
  // Read only by the immediate form of the properties
  // verilator lint_off UNUSEDSIGNAL
  logic replay_full_q;  // replay of a full log
  // verilator lint_on UNUSEDSIGNAL
  logic [SEQ_W-1:0] replay_target_q;
  logic [TimerW-1:0] replay_timer_q;
  logic replay_write_q;  // replay write in the tap's write register
  logic [TCM_AW-1:0] replay_write_addr_q;
  logic [DATA_W-1:0] replay_write_data_q;

  assign accept = main_tcm_req.valid & main_tcm_rsp.ready & ~tap_discard_i;
  assign store = accept & main_tcm_req.write;
  assign load = accept & ~main_tcm_req.write;
  assign req_idx = TcmIdxW'(main_tcm_req.addr);
  assign ref_old = ref_q[req_idx];
  assign live = next_q - base_q;
  assign newest = next_q - 1'b1;
  assign newest_idx = newest[IndexW-1:0];

  always_comb begin
    for (int unsigned i = 0; i < STRB_W; i++) begin
      ref_merged[i*8+:8] = main_tcm_req.strb[i] ? main_tcm_req.wdata[i*8+:8] : ref_old[i*8+:8];
    end
  end

  always_comb begin
    next_d = next_q;
    if (seq_take) begin
      next_d = next_q + 1'b1;
    end else if (replay_wr_valid) begin
      next_d = newest;
    end
  end

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    if (!rst_ni) begin
      next_q <= '0;
      base_q <= '0;
      mark_q <= '0;
      snap_open_q <= 1'b0;
      load_q <= 1'b0;
      replay_q <= 1'b0;
      replay_seen_q <= 1'b0;
      replay_full_q <= 1'b0;
      replay_timer_q <= '0;
      replay_write_q <= 1'b0;
    end else begin
      replay_write_q <= replay_wr_valid;
      next_q <= next_d;
      if (!log_enable_i) begin
        base_q <= next_d;
      end else if (ckpt_commit_i) begin
        base_q <= mark_q;
      end
      if (log_snap_i) begin
        mark_q <= next_d;
        snap_open_q <= 1'b1;
      end else if (ckpt_commit_i || replay_req_i) begin
        snap_open_q <= 1'b0;
      end
      load_q <= load;
      load_data_q <= ref_old;
      if (replay_req_i) begin
        replay_q <= 1'b1;
        replay_seen_q <= 1'b0;
        replay_full_q <= live == SEQ_W'(Depth) && replay_mark_i == base_q;
        replay_target_q <= replay_mark_i;
        replay_timer_q <= '0;
      end else if (replay_done) begin
        replay_q <= 1'b0;
      end else if (replay_q) begin
        replay_timer_q <= replay_timer_q + 1'b1;
      end
      if (replay_wr_valid) begin
        replay_seen_q <= 1'b1;
      end
    end

    if (init_q) begin
      ref_q <= tcm_init;
    end else if (store) begin
      ref_q[req_idx] <= ref_merged;
    end else if (replay_write_q) begin
      ref_q[TcmIdxW'(replay_write_addr_q)] <= replay_write_data_q;
    end
    replay_write_addr_q <= shadow_addr_q[newest_idx];
    replay_write_data_q <= shadow_data_q[newest_idx];
    if (seq_take) begin
      shadow_addr_q[log_seq[IndexW-1:0]] <= main_tcm_req.addr;
      shadow_data_q[log_seq[IndexW-1:0]] <= ref_old;
    end
  end

  // Expected append, two cycles after acceptance
  logic exp1_valid_q;
  log_entry_t exp1_q;
  logic exp2_valid_q;
  log_entry_t exp2_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      exp1_valid_q <= 1'b0;
      exp2_valid_q <= 1'b0;
    end else begin
      exp1_valid_q <= seq_take;
      exp2_valid_q <= exp1_valid_q;
    end
    exp1_q <= '{seq: log_seq, addr: main_tcm_req.addr, data: ref_old};
    exp2_q <= exp1_q;
  end

  // ENVIRONMENT
  // The rollback engine aborts the checkpoint and holds the mode while it replays, and asks
  // for one replay at a time down to a live mark. Logging switches only with the mode, which
  // changes at a committed checkpoint.
  logic env_ok;
  logic log_enable_q;

  always_ff @(posedge clk_i) begin
    log_enable_q <= log_enable_i;
  end

  assign env_ok = (init_q ? !rst_ni : rst_ni)
      && (!init_q || tcm_q == tcm_init)
      && 32'(main_tcm_req.addr) < TcmWords
      && (!ckpt_commit_i || (snap_open_q && !log_snap_i))
      && (!replay_req_i || (!ckpt_commit_i && !u_log.pending_q && !u_log.busy_q && !replay_q && replay_mark_i - base_q <= live))
      && (!(replay_req_i || replay_q || replay_busy) || (log_enable_i && !log_snap_i && !ckpt_commit_i))
      && (!(replay_q || replay_busy || !tap_idle || snap_open_q) || log_enable_i == log_enable_q);

  // INVARIANTS
  // The unbounded proof is by induction, which needs the state of the tap and the log tied to
  // the reference. Every live entry that has left the tap is in the log RAM, written there by
  // an append since reset, and the replay pipeline holds the entries below the next sequence
  // in order.
  logic [Depth-1:0][SEQ_W-1:0] entry_seq;
  logic [Depth-1:0] entry_stored;
  log_entry_t [Depth-1:0] entry;
  logic [Depth-1:0] written_q;  // the append has written this RAM word since reset
  logic [Depth-1:0] i_entry_stored;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (append_valid) begin
      written_q[append_entry.seq[IndexW-1:0]] <= 1'b1;
    end
  end

  for (genvar e = 0; e < Depth; e++) begin : g_entry
    logic [IndexW-1:0] offset;

    assign offset = IndexW'(e) - base_q[IndexW-1:0];
    assign entry_seq[e] = base_q + SEQ_W'(offset);
    assign entry_stored[e] = SEQ_W'(offset) < live
        && !(exp1_valid_q && exp1_q.seq == entry_seq[e])
        && !(exp2_valid_q && exp2_q.seq == entry_seq[e]);
    assign entry[e] = '{seq: entry_seq[e], addr: shadow_addr_q[e], data: shadow_data_q[e]};
    assign i_entry_stored[e] = !entry_stored[e]
        || (written_q[e] && u_log.u_ram.mem[e][LOG_PAYLOAD_W-1:0] == entry[e]);
  end

  logic [SEQ_W-1:0] stages;  // valid replay stages
  logic [SEQ_W-1:0] r1_seq;
  logic [SEQ_W-1:0] r2_seq;
  logic [SEQ_W-1:0] r3_seq;
  logic i_marks;
  logic i_snap_mark;
  logic i_tap_stages;
  logic i_tap_old;
  logic i_tap_merged;
  logic i_tap_write;
  logic i_tcm_pending;
  logic i_append_seq;
  logic i_replay_state;
  logic i_replay_drained;
  logic i_replay_range;
  logic i_replay_stages;
  logic i_replay_data;
  logic i_replay_timer;

  assign stages = SEQ_W'(u_log.r1_valid_q) + SEQ_W'(u_log.r2_valid_q) + SEQ_W'(u_log.r3_valid_q);
  assign r3_seq = next_q - 1'b1;
  assign r2_seq = r3_seq - SEQ_W'(u_log.r3_valid_q);
  assign r1_seq = r2_seq - SEQ_W'(u_log.r2_valid_q);

  assign i_marks = u_log.next_seq_q == next_q && u_log.base_q == base_q && u_log.mark_q == mark_q;
  assign i_snap_mark = (!snap_open_q || (!replay_q && mark_q - base_q <= live))
      && (log_enable_q || live == '0);
  assign i_tap_stages = u_tap.s1_logged_q == exp1_valid_q
      && u_tap.s2_valid_q == exp2_valid_q
      && !(u_tap.s1_load_q && u_tap.s1_store_q)
      && (!u_tap.s1_logged_q || u_tap.s1_store_q)
      && (!u_tap.s1_forward_q || u_tap.s1_load_q || u_tap.s1_store_q)
      && load_q == u_tap.s1_load_q
      && (!replay_q || !u_tap.ready_q)
      && (!u_tap.ready_q || !log_full);
  assign i_tap_old = !(u_tap.s1_load_q || u_tap.s1_store_q)
      || (32'(u_tap.write_addr_q) < TcmWords && u_tap.write_addr_q == exp1_q.addr
      && u_tap.s1_seq_q == exp1_q.seq
      && u_tap.s1_old == exp1_q.data && load_data_q == exp1_q.data);
  assign i_tap_merged = !u_tap.s1_store_q
      || (ref_q[TcmIdxW'(u_tap.write_addr_q)] == u_tap.s1_merged
      && tcm_q[TcmIdxW'(u_tap.write_addr_q)] == exp1_q.data);
  // The write register holds the store of the last cycle or the replayed entry, never both.
  assign i_tap_write = u_tap.write_q == (u_tap.s1_store_q || replay_write_q)
      && !(u_tap.s1_store_q && replay_write_q)
      && (!replay_write_q || (replay_q && !u_tap.ready_q && !u_tap.s1_load_q
      && u_tap.write_addr_q == replay_write_addr_q
      && u_tap.write_data_q == replay_write_data_q && u_tap.write_strb_q == '1));
  assign i_append_seq = (!exp1_valid_q || exp1_q.seq == next_q - 1'b1)
      && (!exp2_valid_q || exp2_q.seq == next_q - 1'b1 - SEQ_W'(exp1_valid_q))
      && (!u_tap.s2_valid_q || u_tap.s2_entry_q == exp2_q)
      && (!exp1_valid_q || (shadow_addr_q[exp1_q.seq[IndexW-1:0]] == exp1_q.addr
      && shadow_data_q[exp1_q.seq[IndexW-1:0]] == exp1_q.data))
      && (!exp2_valid_q || (shadow_addr_q[exp2_q.seq[IndexW-1:0]] == exp2_q.addr
      && shadow_data_q[exp2_q.seq[IndexW-1:0]] == exp2_q.data));
  assign i_replay_state = replay_q == (u_log.pending_q || u_log.busy_q)
      && !(u_log.pending_q && u_log.busy_q)
      && (!replay_q || (u_log.target_q == replay_target_q && next_q - replay_target_q <= live))
      && (!u_log.pending_q || stages == '0)
      && !u_log.ue_q && !u_log.ce_q;
  assign i_replay_drained = !u_log.busy_q
      || (!u_tap.s1_store_q && !u_tap.s2_valid_q && !exp1_valid_q && !exp2_valid_q);
  assign i_replay_range = !u_log.busy_q || (u_log.top_q + stages == next_q
      && u_log.top_q - u_log.target_q <= next_q - u_log.target_q);
  // Issues are back to back, so the valid stages have no hole, and below the last issue they
  // fill from the first stage.
  assign i_replay_stages = (u_log.busy_q || stages == '0)
      && !(u_log.r1_valid_q && !u_log.r2_valid_q && u_log.r3_valid_q)
      && (u_log.top_q == u_log.target_q
      || (!(u_log.r2_valid_q && !u_log.r1_valid_q) && !(u_log.r3_valid_q && !u_log.r2_valid_q)))
      && (!(u_log.busy_q && replay_seen_q) || u_log.r3_valid_q
      || (stages == '0 && u_log.top_q == u_log.target_q))
      && (!u_log.pending_q || !replay_seen_q);
  assign i_replay_data = (!u_log.r1_valid_q || (u_log.r1_seq_q == r1_seq
      && u_log.ram_rdata[LOG_PAYLOAD_W-1:0] == entry[r1_seq[IndexW-1:0]]
      && entry_seq[r1_seq[IndexW-1:0]] == r1_seq))
      && (!u_log.r2_valid_q || (u_log.r2_seq_q == r2_seq
      && u_log.r2_word_q[LOG_PAYLOAD_W-1:0] == entry[r2_seq[IndexW-1:0]]
      && entry_seq[r2_seq[IndexW-1:0]] == r2_seq))
      && (!u_log.r3_valid_q || (u_log.r3_seq_q == r3_seq
      && u_log.r3_entry_q == entry[r3_seq[IndexW-1:0]]
      && entry_seq[r3_seq[IndexW-1:0]] == r3_seq
      && !u_log.r3_ue_q && !u_log.r3_ce_q));
  // The replay waits at most two cycles for the tap to drain, then takes one cycle per issued
  // entry and three for the pipeline.
  logic [SEQ_W-1:0] drain_left;
  logic [SEQ_W-1:0] replay_left;

  assign drain_left = u_tap.s1_store_q ? SEQ_W'(2) : SEQ_W'(u_tap.s2_valid_q);
  assign replay_left = u_log.top_q != u_log.target_q ? u_log.top_q - u_log.target_q + SEQ_W'(3)
      : u_log.r1_valid_q ? SEQ_W'(3) : u_log.r2_valid_q ? SEQ_W'(2) : SEQ_W'(u_log.r3_valid_q);
  assign i_replay_timer = (!u_log.pending_q || SEQ_W'(replay_timer_q) + drain_left <= SEQ_W'(2))
      && (!u_log.busy_q || SEQ_W'(replay_timer_q) + replay_left <= SEQ_W'(Depth + 6));

  always_comb begin
    i_tcm_pending = 1'b1;
    for (int unsigned w = 0; w < TcmWords; w++) begin
      if (tcm_q[w] != ref_q[w] && !(u_tap.s1_store_q && TcmIdxW'(u_tap.write_addr_q) == TcmIdxW'(w))) begin
        i_tcm_pending = 1'b0;
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  // The induction cannot carry the check bits through the RAM, so the unbounded proof cuts the
  // replay decoder's outputs and assumes that it returns the payload of its word without a
  // flag. The codec proof shows that it does so for every word that the encoder produced, and
  // every word that the replay reads was written by an append (i_entry_stored and
  // i_replay_data).
`ifdef FORMAL_CUT_DECODER
  logic decoder_ideal;

  assign decoder_ideal = u_log.r2_entry == u_log.r2_word_q[LOG_PAYLOAD_W-1:0]
      && !u_log.r2_ce && !u_log.r2_ue;
`endif

  logic p_live_bound;
  logic p_full_flag;
  logic p_high_water_flag;
  logic p_no_take_full;
  logic p_next_seq;
  logic p_mark;
  logic p_append;
  logic p_load_data;
  logic p_replay_entry;
  logic p_replay_per_cycle;
  logic p_replay_stops;
  logic p_replay_done;
  logic p_replay_bound;
  logic p_no_error;
  logic p_tcm_match;

  assign p_live_bound = live <= SEQ_W'(Depth);
  assign p_full_flag = log_full == (live >= SEQ_W'(Depth));
  assign p_high_water_flag = log_high_water == (live >= SEQ_W'(Cfg.log_high_water));
  assign p_no_take_full = !(seq_take && live >= SEQ_W'(Depth)) && !(seq_take && replay_wr_valid);
  assign p_next_seq = log_seq == next_q;
  assign p_mark = log_mark == mark_q;
  assign p_append = append_valid == exp2_valid_q && (!append_valid || append_entry == exp2_q);
  assign p_load_data = !load_q || (main_tcm_rsp.rvalid && main_tcm_rsp.rdata == load_data_q);
  assign p_replay_entry = !replay_wr_valid
      || (replay_q && next_q != replay_target_q
      && replay_wr_addr == shadow_addr_q[newest_idx]
      && replay_wr_data == shadow_data_q[newest_idx]);
  assign p_replay_per_cycle = !(replay_q && replay_seen_q && next_q != replay_target_q) || replay_wr_valid;
  assign p_replay_stops = !replay_done || (replay_q && next_q == replay_target_q);
  assign p_replay_done = !replay_q || replay_busy || replay_done;
  assign p_replay_bound = 32'(replay_timer_q) <= ReplayBound;
  assign p_no_error = !log_ue && !log_ce;
  assign p_tcm_match = !tap_idle || tcm_q == ref_q;

  always @(posedge clk_i) begin
    assume (env_ok);
`ifdef FORMAL_CUT_DECODER
    assume (decoder_ideal);
`endif
    if (!init_q && rst_ni) begin
      assert (p_live_bound);
      assert (p_full_flag);
      assert (p_high_water_flag);
      assert (p_no_take_full);
      assert (p_next_seq);
      assert (p_mark);
      assert (p_append);
      assert (p_load_data);
      assert (p_replay_entry);
      assert (p_replay_per_cycle);
      assert (p_replay_stops);
      assert (p_replay_done);
      assert (p_replay_bound);
      assert (p_no_error);
      assert (p_tcm_match);
      assert (i_marks);
      assert (i_snap_mark);
      assert (i_tap_stages);
      assert (i_tap_old);
      assert (i_tap_merged);
      assert (i_tap_write);
      assert (i_tcm_pending);
      assert (i_append_seq);
      assert (i_replay_state);
      assert (i_replay_drained);
      assert (i_replay_range);
      assert (i_replay_stages);
      assert (i_replay_data);
      assert (i_replay_timer);
      assert (&i_entry_stored);
      cover (replay_done && replay_seen_q && log_seq == base_q);
      cover (replay_done && replay_full_q);
      cover (log_full && seq_take == 1'b0 && tcm_req_i.valid && tcm_req_i.write);
    end
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); m_env :
  assume property (env_ok);

  a_live_bound :
  assert property (live <= SEQ_W'(Depth));

  a_full_flag :
  assert property (log_full == (live >= SEQ_W'(Depth)));

  a_high_water_flag :
  assert property (log_high_water == (live >= SEQ_W'(Cfg.log_high_water)));

  a_no_take_full :
  assert property (seq_take |-> live < SEQ_W'(Depth) && !replay_wr_valid);

  a_next_seq :
  assert property (log_seq == next_q);

  a_mark :
  assert property (log_snap_i |=> log_mark == mark_q);

  a_append_once :
  assert property (seq_take |-> ##2 append_valid && append_entry == exp2_q);

  a_append_taken :
  assert property (append_valid |-> exp2_valid_q);

  a_load_data :
  assert property (load |=> main_tcm_rsp.rvalid && main_tcm_rsp.rdata == load_data_q);

  a_replay_entry :
  assert property (replay_wr_valid |-> replay_q && next_q != replay_target_q
      && replay_wr_addr == shadow_addr_q[newest_idx] && replay_wr_data == shadow_data_q[newest_idx]);

  a_replay_per_cycle :
  assert property (replay_wr_valid && newest != replay_target_q |=> replay_wr_valid);

  a_replay_stops :
  assert property (replay_done |-> replay_q && next_q == replay_target_q);

  a_replay_done :
  assert property (replay_q && !replay_busy |-> replay_done);

  a_replay_bound :
  assert property (replay_req_i |-> ##[1:ReplayBound] replay_done);

  a_no_error :
  assert property (!log_ue && !log_ce);

  a_tcm_match :
  assert property (tap_idle |-> tcm_q == ref_q);

  a_inv_marks :
  assert property (i_marks);

  a_inv_snap_mark :
  assert property (i_snap_mark);

  a_inv_tap_stages :
  assert property (i_tap_stages);

  a_inv_tap_old :
  assert property (i_tap_old);

  a_inv_tap_merged :
  assert property (i_tap_merged);

  a_inv_tap_write :
  assert property (i_tap_write);

  a_inv_tcm_pending :
  assert property (i_tcm_pending);

  a_inv_append_seq :
  assert property (i_append_seq);

  a_inv_replay_state :
  assert property (i_replay_state);

  a_inv_replay_drained :
  assert property (i_replay_drained);

  a_inv_replay_range :
  assert property (i_replay_range);

  a_inv_replay_stages :
  assert property (i_replay_stages);

  a_inv_replay_data :
  assert property (i_replay_data);

  a_inv_replay_timer :
  assert property (i_replay_timer);

  a_inv_entry_stored :
  assert property (&i_entry_stored);
`endif

endmodule
