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
  input logic                                tap_hold_i,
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

  always_comb begin
    main_tcm_req = tcm_req_i;
    for (int unsigned i = 0; i < STRB_W; i++) begin
      main_tcm_req.wdata[i*8+:8] = 8'(wdata_bits_i[i]);
      for (int unsigned w = 0; w < TcmWords; w++) begin
        tcm_init[w][i*8+:8] = 8'(tcm_init_i[w][i]);
      end
    end
  end

  tcm_rsp_t                  main_tcm_rsp;
  // The model TCM ignores the write strobes, which the tap always sets.
  // verilator lint_off UNUSEDSIGNAL
  tcm_mem_req_t              tcm_mem_req;
  // verilator lint_on UNUSEDSIGNAL
  tcm_mem_rsp_t              tcm_mem_rsp;
  logic                      tap_idle;
  logic         [ SEQ_W-1:0] log_seq;
  logic                      log_full;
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
    .log_enable_i     (log_enable_i),
    .tap_idle_o       (tap_idle),
    .log_seq_i        (log_seq),
    .log_full_i       (log_full),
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
  // One read and one write per cycle, and a read of the address written in the same cycle
  // returns the old data, as the macro does.
  logic [TcmWords-1:0][DATA_W-1:0] tcm_q;
  logic [DATA_W-1:0] tcm_rdata_q;

  always_ff @(posedge clk_i) begin
    if (tcm_mem_req.re) begin
      tcm_rdata_q <= tcm_q[TcmIdxW'(tcm_mem_req.raddr)];
    end
    if (tcm_mem_req.we) begin
      tcm_q[TcmIdxW'(tcm_mem_req.waddr)] <= tcm_mem_req.wdata;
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
  // Read only by the immediate form of the properties
  // verilator lint_off UNUSEDSIGNAL
  logic load_q;
  logic [DATA_W-1:0] load_data_q;
  logic replay_seen_q;  // replay has written an entry
  // verilator lint_on UNUSEDSIGNAL
  logic [SEQ_W-1:0] replay_target_q;
  logic [TimerW-1:0] replay_timer_q;

  assign accept = main_tcm_req.valid & main_tcm_rsp.ready;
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
      replay_timer_q <= '0;
    end else begin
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
    end else if (replay_wr_valid) begin
      ref_q[TcmIdxW'(shadow_addr_q[newest_idx])] <= shadow_data_q[newest_idx];
    end
    if (seq_take) begin
      shadow_addr_q[log_seq[IndexW-1:0]] <= main_tcm_req.addr;
      shadow_data_q[log_seq[IndexW-1:0]] <= ref_old;
    end
  end

  // Expected append, two cycles after acceptance
  logic exp1_valid_q;
  log_entry_t exp1_q;
  // Read only by the immediate form of the properties
  // verilator lint_off UNUSEDSIGNAL
  logic exp2_valid_q;
  log_entry_t exp2_q;
  // verilator lint_on UNUSEDSIGNAL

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
      && (!replay_req_i || (!ckpt_commit_i && !replay_busy && !replay_q && replay_mark_i - base_q <= live))
      && (!(replay_req_i || replay_q || replay_busy) || (log_enable_i && !log_snap_i && !ckpt_commit_i))
      && (!(replay_q || replay_busy || !tap_idle || snap_open_q) || log_enable_i == log_enable_q);

  // PROPERTIES
`ifdef FORMAL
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
      cover (replay_done && replay_seen_q && log_seq == base_q);
      cover (log_full && seq_take == 1'b0 && tcm_req_i.valid && tcm_req_i.write);
    end
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); m_env :
  assume property (env_ok);
  a_live_bound :
  assert property (next_q - base_q <= SEQ_W'(Depth));
  a_full_flag :
  assert property (log_full == (live >= SEQ_W'(Depth)));
  a_high_water_flag :
  assert property (log_high_water == (live >= SEQ_W'(Cfg.log_high_water)));
  a_no_take_full :
  assert property (seq_take |-> live < SEQ_W'(Depth) && !replay_wr_valid);
  a_next_seq :
  assert property (log_seq == next_q);
  a_mark :
  assert property (log_snap_i |=> log_mark == $past(next_d));
  a_append_once :
  assert property (seq_take |-> ##2 append_valid && append_entry.seq == $past(
      log_seq, 2
  ) && append_entry.addr == $past(
      main_tcm_req.addr, 2
  ) && append_entry.data == $past(
      ref_old, 2
  ));
  a_append_taken :
  assert property (append_valid |-> $past(seq_take, 2));
  a_load_data :
  assert property (load |=> main_tcm_rsp.rvalid && main_tcm_rsp.rdata == $past(ref_old));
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
`endif

endmodule
