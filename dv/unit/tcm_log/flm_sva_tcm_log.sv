// Undo log and write tap properties of the formal proof, bound into the unit testbench.
module flm_sva_tcm_log
  import flm_pkg::*;
#(
  parameter  flm_cfg_t    Cfg      = FLM_CFG_DEFAULT,
  parameter  int unsigned TcmDepth = 2 ** TCM_AW,
  localparam int unsigned Depth    = Cfg.log_depth,
  localparam int unsigned IndexW   = $clog2(Depth)
) (
  input logic clk_i,
  input logic rst_ni,

  // TAP
  input tcm_req_t                  main_tcm_req_i,
  input tcm_rsp_t                  main_tcm_rsp_i,
  input logic                      tap_discard_i,
  // Only the write enable and address of the TCM port are read.
  // verilator lint_off UNUSEDSIGNAL
  input tcm_mem_req_t              tcm_mem_req_i,
  // verilator lint_on UNUSEDSIGNAL
  input logic         [DATA_W-1:0] tcm_i         [TcmDepth],  // TCM model contents
  input logic                      log_enable_i,
  input logic                      tap_idle_i,
  input logic                      seq_take_i,
  input logic                      append_valid_i,
  input log_entry_t                append_entry_i,

  // LOG
  input logic [ SEQ_W-1:0] log_seq_i,
  input logic              log_full_i,
  input logic              log_high_water_i,
  input logic              replay_wr_valid_i,
  input logic [TCM_AW-1:0] replay_wr_addr_i,
  input logic [DATA_W-1:0] replay_wr_data_i,
  input logic              log_snap_i,
  input logic              ckpt_commit_i,
  input logic [ SEQ_W-1:0] log_mark_i,
  input logic              replay_req_i,
  input logic [ SEQ_W-1:0] replay_mark_i,
  input logic              replay_done_i,
  input logic              replay_busy_i,
  input logic              log_ue_i,
  input logic              log_ce_i,

  // LOG RAM
  input logic                  ram_en_i,
  input logic                  ram_we_i,
  input logic [    IndexW-1:0] ram_addr_i,
  input logic [LOG_WORD_W-1:0] ram_wdata_i,
  input logic [LOG_WORD_W-1:0] ram_rdata_i,
  input logic [LOG_WORD_W-1:0] ram_mem_i  [Depth],

  // TAP STATE
  input logic                    s1_valid_i,
  input logic                    s1_write_i,
  input logic                    s1_logged_i,
  input logic                    s1_store_i,
  input logic                    s1_forward_i,
  input logic       [DATA_W-1:0] forward_data_i,
  input logic                    ready_q_i,
  input logic                    s1_load_i,
  input logic                    write_q_i,
  input logic       [DATA_W-1:0] write_data_i,
  input logic       [STRB_W-1:0] write_strb_i,
  input logic       [TCM_AW-1:0] s1_addr_i,
  input logic       [ SEQ_W-1:0] s1_seq_i,
  input logic       [DATA_W-1:0] s1_old_i,
  input logic       [DATA_W-1:0] s1_merged_i,
  input logic                    s2_valid_i,
  input log_entry_t              s2_entry_i,

  // LOG STATE
  input logic       [        SEQ_W-1:0] state_next_i,
  input logic       [        SEQ_W-1:0] state_base_i,
  input logic       [        SEQ_W-1:0] state_mark_i,
  input logic                           pending_i,
  input logic                           busy_i,
  input logic       [        SEQ_W-1:0] target_i,
  input logic       [        SEQ_W-1:0] top_i,
  input logic                           r1_valid_i,
  input logic                           r2_valid_i,
  input logic                           r3_valid_i,
  input logic       [        SEQ_W-1:0] r1_seq_i,
  input logic       [        SEQ_W-1:0] r2_seq_i,
  input logic       [        SEQ_W-1:0] r3_seq_i,
  input logic       [LOG_PAYLOAD_W-1:0] r2_word_i,
  input log_entry_t                     r3_entry_i,
  input logic                           r3_ue_i,
  input logic                           r3_ce_i,
  input logic                           ue_q_i,
  input logic                           ce_q_i
);

  localparam int unsigned ReplayBound = Depth + 8;  // replay request to done, cycles
  localparam int unsigned TimerW = $clog2(ReplayBound + 2);

  // The reference memory and the RAM shadow are sparse and filled with blocking assignments
  // in their clocked processes.
  // verilator lint_off BLKSEQ

  // REFERENCE
  logic                    accept;
  logic                    store;
  logic                    load;
  logic       [ SEQ_W-1:0] next_q;
  logic       [ SEQ_W-1:0] next_d;
  logic       [ SEQ_W-1:0] base_q;
  logic       [ SEQ_W-1:0] mark_q;
  logic       [ SEQ_W-1:0] live;
  logic       [ SEQ_W-1:0] newest;
  logic       [IndexW-1:0] newest_idx;
  logic                    snap_open_q;  // a snapshot has been taken and not committed
  logic                    replay_q;  // replay requested and not done
  logic                    replay_seen_q;  // replay has written an entry
  logic       [ SEQ_W-1:0] replay_target_q;
  logic       [TimerW-1:0] replay_timer_q;
  logic                    log_enable_q;
  logic       [TCM_AW-1:0] shadow_addr_q                                                [Depth];
  logic       [DATA_W-1:0] shadow_data_q                                                [Depth];
  logic       [TCM_AW-1:0] replay_addr;  // entry that the replay writes next
  logic       [DATA_W-1:0] replay_data;
  logic                    load_q;
  logic       [DATA_W-1:0] load_data_q;  // old doubleword at the last acceptance
  logic                    append_due1_q;  // store taken one and two cycles ago
  logic                    append_due2_q;
  log_entry_t              append_exp1_q;
  log_entry_t              append_exp2_q;
  logic       [ Depth-1:0] written_q;  // the append has written this RAM word
  logic                    restart;  // window restarts without a reset
  logic                    replay_write_q;  // replay write on the macro port this cycle
  logic       [TCM_AW-1:0] replay_write_addr_q;
  logic       [DATA_W-1:0] replay_write_data_q;

  assign accept = main_tcm_req_i.valid & main_tcm_rsp_i.ready & ~tap_discard_i;
  assign store = accept & main_tcm_req_i.write;
  assign load = accept & ~main_tcm_req_i.write;
  assign live = next_q - base_q;
  assign newest = next_q - 1'b1;
  assign newest_idx = newest[IndexW-1:0];
  assign replay_addr = shadow_addr_q[newest_idx];
  assign replay_data = shadow_data_q[newest_idx];

  always_comb begin
    next_d = next_q;
    if (seq_take_i) begin
      next_d = next_q + 1'b1;
    end else if (replay_wr_valid_i) begin
      next_d = newest;
    end
  end

  always_ff @(posedge clk_i) begin
    log_enable_q <= log_enable_i;
    if (!rst_ni || restart) begin
      next_q <= rst_ni ? log_seq_i : '0;
      base_q <= rst_ni ? log_seq_i : '0;
      mark_q <= rst_ni ? log_seq_i : '0;
      snap_open_q <= 1'b0;
      replay_q <= 1'b0;
      replay_seen_q <= 1'b0;
      replay_timer_q <= '0;
      load_q <= 1'b0;
      replay_write_q <= 1'b0;
      append_due1_q <= 1'b0;
      append_due2_q <= 1'b0;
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
      if (replay_req_i) begin
        replay_q <= 1'b1;
        replay_seen_q <= 1'b0;
        replay_target_q <= replay_mark_i;
        replay_timer_q <= '0;
      end else if (replay_done_i) begin
        replay_q <= 1'b0;
      end else if (replay_q) begin
        replay_timer_q <= replay_timer_q + 1'b1;
      end
      if (replay_wr_valid_i) begin
        replay_seen_q <= 1'b1;
      end
      replay_write_q <= replay_wr_valid_i;
      replay_write_addr_q <= replay_addr;
      replay_write_data_q <= replay_data;
      load_q <= load;
      append_due1_q <= seq_take_i;
      append_due2_q <= append_due1_q;
    end
  end

  // REFERENCE MEMORY
  // A doubleword enters the reference at its first use with the TCM's own value. Every TCM
  // write is a use, so that value is still the one from the start of the window.
  logic [DATA_W-1:0] ref_mem[int unsigned];
  bit dirty[int unsigned];  // doublewords where the TCM may differ from the reference

  function automatic logic [DATA_W-1:0] ref_word(input logic [TCM_AW-1:0] addr);
    if (!ref_mem.exists(int'(addr))) begin
      ref_mem[int'(addr)] = tcm_i[addr];
    end
    dirty[int'(addr)] = 1'b1;
    return ref_mem[int'(addr)];
  endfunction

  always @(posedge clk_i) begin
    logic [DATA_W-1:0] old;
    logic [DATA_W-1:0] merged;
    if (!rst_ni || restart) begin
      ref_mem.delete();
      dirty.delete();
      written_q <= '0;
    end else begin
      if (tcm_mem_req_i.we) begin
        void'(ref_word(tcm_mem_req_i.waddr));
      end
      old = accept ? ref_word(main_tcm_req_i.addr) : '0;
      for (int unsigned i = 0; i < STRB_W; i++) begin
        merged[i*8+:8] = main_tcm_req_i.strb[i] ? main_tcm_req_i.wdata[i*8+:8] : old[i*8+:8];
      end
      // The replay write reaches the macro from the tap's write register a cycle later.
      if (store) begin
        ref_mem[int'(main_tcm_req_i.addr)] = merged;
      end else if (replay_write_q) begin
        void'(ref_word(replay_write_addr_q));
        ref_mem[int'(replay_write_addr_q)] = replay_write_data_q;
      end
      if (seq_take_i) begin
        shadow_addr_q[log_seq_i[IndexW-1:0]] <= main_tcm_req_i.addr;
        shadow_data_q[log_seq_i[IndexW-1:0]] <= old;
      end
      if (append_valid_i) begin
        written_q[append_entry_i.seq[IndexW-1:0]] <= 1'b1;
      end
      load_data_q   <= old;
      append_exp1_q <= '{seq: log_seq_i, addr: main_tcm_req_i.addr, data: old};
      append_exp2_q <= append_exp1_q;
    end
  end

  // STATE CHECKS
  // The checks over the TCM and the log RAM are counted at the falling edge, where both
  // memories and the reference hold the values of the cycle.
  int unsigned tcm_diff;  // differing doublewords
  int unsigned tcm_diff_settled;  // differing doublewords other than a store in the tap
  logic tap_merged_ok;
  int unsigned entries_bad;  // live entries out of the tap that the RAM does not hold
  logic ram_lost;  // a live entry differs from the word written to it
  logic [LOG_WORD_W-1:0] ram_shadow[int unsigned];  // last word written to each RAM address

  function automatic log_entry_t expected_entry(input logic [SEQ_W-1:0] seq);
    return
    '{seq: seq, addr: shadow_addr_q[seq[IndexW-1:0]], data: shadow_data_q[seq[IndexW-1:0]]}
    ;
  endfunction

  always @(negedge clk_i) begin
    int unsigned differ;
    int unsigned settled;
    int unsigned bad;
    logic lost;
    logic [SEQ_W-1:0] seq;
    differ  = 0;
    settled = 0;
    foreach (dirty[addr]) begin
      if (tcm_i[addr] === ref_mem[addr]) begin
        dirty.delete(addr);
      end else begin
        differ++;
        if (!(s1_store_i && addr == int'(s1_addr_i))) begin
          settled++;
        end
      end
    end
    tcm_diff = differ;
    tcm_diff_settled = settled;
    tap_merged_ok = !s1_store_i ||
        (ref_mem.exists(int'(s1_addr_i)) && ref_mem[int'(s1_addr_i)] == s1_merged_i);

    bad = 0;
    lost = 1'b0;
    for (int unsigned offset = 0; offset < int'(live); offset++) begin
      seq = base_q + SEQ_W'(offset);
      if (ram_shadow.exists(
              int'(seq[IndexW-1:0])
          ) && ram_mem_i[seq[IndexW-1:0]] != ram_shadow[int'(seq[IndexW-1:0])]) begin
        lost = 1'b1;
      end
      if (!(append_due1_q && append_exp1_q.seq == seq)
          && !(append_due2_q && append_exp2_q.seq == seq)
          && !(written_q[seq[IndexW-1:0]]
          && ram_mem_i[seq[IndexW-1:0]][LOG_PAYLOAD_W-1:0] == expected_entry(
              seq
          ))) begin
        bad++;
      end
    end
    entries_bad = bad;
    ram_lost = lost;
  end

  // CODEC ROUND TRIP
  // Every word written to the log RAM decodes to its own entry without a flag.
  log_entry_t round_trip_entry;
  logic round_trip_ce;
  logic round_trip_ue;

  flm_secded_dec #(
    .DataW(LOG_PAYLOAD_W)
  ) u_round_trip (
    .data_i (ram_wdata_i[LOG_PAYLOAD_W-1:0]),
    .check_i(ram_wdata_i[LOG_WORD_W-1:LOG_PAYLOAD_W]),
    .data_o (round_trip_entry),
    .ce_o   (round_trip_ce),
    .ue_o   (round_trip_ue)
  );

  // ENVIRONMENT
  // The properties hold while the testbench stays inside the environment of the proof, from
  // reset on. The log RAM of the proof never loses data, so a live word or a word read back
  // that differs from what was written, as an injected upset does, ends the window as well.
  logic ram_check_q;
  logic [LOG_WORD_W-1:0] ram_expect_q;
  logic ram_ok;
  logic env_ok;
  bit env_held_q;  // environment held since reset
  logic window;

  always @(posedge clk_i) begin
    ram_check_q <= 1'b0;
    if (ram_en_i && ram_we_i) begin
      ram_shadow[int'(ram_addr_i)] = ram_wdata_i;
    end else if (ram_en_i && ram_shadow.exists(int'(ram_addr_i))) begin
      ram_check_q  <= 1'b1;
      ram_expect_q <= ram_shadow[int'(ram_addr_i)];
    end
  end

  assign ram_ok = (!ram_check_q || ram_rdata_i == ram_expect_q) && !ram_lost;

  assign env_ok = ram_ok
      && (!ckpt_commit_i || (snap_open_q && !log_snap_i))
      && (!replay_req_i || (!ckpt_commit_i && !pending_i && !busy_i && !replay_q
      && replay_mark_i - base_q <= live))
      && (!(replay_req_i || replay_q || replay_busy_i)
      || (log_enable_i && !log_snap_i && !ckpt_commit_i))
      && (!(replay_q || replay_busy_i || !tap_idle_i || snap_open_q) || log_enable_i == log_enable_q);

  // After the testbench has left the environment, a commit that empties the log while the
  // tap and the replay are idle restarts the window. The reference starts there as at reset,
  // at the sequence number that the log shows.
  assign restart = rst_ni && !env_held_q && ckpt_commit_i && !log_snap_i && !seq_take_i
      && log_mark_i == log_seq_i && tap_idle_i && !replay_busy_i && log_enable_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      env_held_q <= 1'b1;
    end else if (!env_ok) begin
      env_held_q <= 1'b0;
    end
  end

  assign window = env_held_q && env_ok;

  // INVARIANTS OF THE INDUCTION
  logic [SEQ_W-1:0] stages;  // valid replay stages
  logic [SEQ_W-1:0] r1_seq;
  logic [SEQ_W-1:0] r2_seq;
  logic [SEQ_W-1:0] r3_seq;
  logic [SEQ_W-1:0] drain_left;
  logic [SEQ_W-1:0] replay_left;

  assign stages = SEQ_W'(r1_valid_i) + SEQ_W'(r2_valid_i) + SEQ_W'(r3_valid_i);
  assign r3_seq = next_q - 1'b1;
  assign r2_seq = r3_seq - SEQ_W'(r3_valid_i);
  assign r1_seq = r2_seq - SEQ_W'(r2_valid_i);
  assign drain_left = s1_store_i ? SEQ_W'(2) : SEQ_W'(s2_valid_i);
  assign replay_left = top_i != target_i ? top_i - target_i + SEQ_W'(3)
      : r1_valid_i ? SEQ_W'(3) : r2_valid_i ? SEQ_W'(2) : SEQ_W'(r3_valid_i);

  logic i_marks;
  logic i_snap_mark;
  logic i_tap_stages;
  logic i_tap_old;
  logic i_tap_write;
  logic i_append_seq;
  logic i_replay_state;
  logic i_replay_drained;
  logic i_replay_range;
  logic i_replay_stages;
  logic i_replay_data;
  logic i_replay_timer;

  assign i_marks = state_next_i == next_q && state_base_i == base_q && state_mark_i == mark_q;
  assign i_snap_mark = (!snap_open_q || (!replay_q && mark_q - base_q <= live))
      && (log_enable_q || live == '0);
  assign i_tap_stages = s1_logged_i == append_due1_q
      && s2_valid_i == append_due2_q
      && (!s1_write_i || s1_valid_i)
      && (!s1_logged_i || s1_write_i)
      && load_q == (s1_valid_i && !s1_write_i);
  assign i_tap_old = !s1_valid_i
      || (s1_addr_i == append_exp1_q.addr && s1_seq_i == append_exp1_q.seq
      && s1_old_i == append_exp1_q.data && load_data_q == append_exp1_q.data
      && (!s1_forward_i || forward_data_i == append_exp1_q.data));
  assign i_tap_write = write_q_i == (s1_store_i || replay_write_q)
      && !(s1_store_i && replay_write_q)
      && (!replay_write_q || (replay_q && !ready_q_i && !s1_load_i
      && s1_addr_i == replay_write_addr_q && write_data_i == replay_write_data_q
      && write_strb_i == '1))
      && (!s1_store_i || tcm_i[s1_addr_i] == append_exp1_q.data);
  assign i_append_seq = (!append_due1_q || append_exp1_q.seq == next_q - 1'b1)
      && (!append_due2_q || append_exp2_q.seq == next_q - 1'b1 - SEQ_W'(append_due1_q))
      && (!s2_valid_i || s2_entry_i == append_exp2_q)
      && (!append_due1_q || expected_entry(
      append_exp1_q.seq
  ) == append_exp1_q) && (!append_due2_q || expected_entry(
      append_exp2_q.seq
  ) == append_exp2_q);
  assign i_replay_state = replay_q == (pending_i || busy_i)
      && !(pending_i && busy_i)
      && (!replay_q || (target_i == replay_target_q && next_q - replay_target_q <= live))
      && (!pending_i || stages == '0)
      && !ue_q_i && !ce_q_i;
  assign i_replay_drained = !busy_i
      || (!s1_store_i && !s2_valid_i && !append_due1_q && !append_due2_q);
  assign i_replay_range = !busy_i
      || (top_i + stages == next_q && top_i - target_i <= next_q - target_i);
  assign i_replay_stages = (busy_i || stages == '0)
      && !(r1_valid_i && !r2_valid_i && r3_valid_i)
      && (top_i == target_i || (!(r2_valid_i && !r1_valid_i) && !(r3_valid_i && !r2_valid_i)))
      && (!(busy_i && replay_seen_q) || r3_valid_i || (stages == '0 && top_i == target_i))
      && (!pending_i || !replay_seen_q);
  assign i_replay_data = (!r1_valid_i || (r1_seq_i == r1_seq
      && ram_rdata_i[LOG_PAYLOAD_W-1:0] == expected_entry(
      r1_seq
  ))) && (!r2_valid_i || (r2_seq_i == r2_seq && r2_word_i[LOG_PAYLOAD_W-1:0] == expected_entry(
      r2_seq
  ))) && (!r3_valid_i || (r3_seq_i == r3_seq && r3_entry_i == expected_entry(
      r3_seq
  ) && !r3_ue_i && !r3_ce_i));
  assign i_replay_timer = (!pending_i || SEQ_W'(replay_timer_q) + drain_left <= SEQ_W'(2))
      && (!busy_i || SEQ_W'(replay_timer_q) + replay_left <= SEQ_W'(Depth + 6));

  // WINDOW STATISTICS
  longint unsigned cycles;
  longint unsigned window_cycles;
  longint unsigned window_stores;
  longint unsigned window_replay_writes;
  longint unsigned window_full;
  longint unsigned restarts;

  initial begin
    cycles = 0;
    window_cycles = 0;
    window_stores = 0;
    window_replay_writes = 0;
    window_full = 0;
    restarts = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycles   <= cycles + 1;
      restarts <= restarts + longint'(restart);
      if (window) begin
        window_cycles <= window_cycles + 1;
        window_stores <= window_stores + longint'(seq_take_i);
        window_replay_writes <= window_replay_writes + longint'(replay_wr_valid_i);
        window_full <= window_full + longint'(log_full_i);
      end
    end
  end

  final begin
    $display("tcm_log: formal properties checked in %0d of %0d cycles (%0d restarts)",
             window_cycles, cycles, restarts);
    $display("tcm_log: checked %0d stores, %0d replay writes, %0d cycles with a full log",
             window_stores, window_replay_writes, window_full);
    if (window_stores == 0 || window_replay_writes == 0 || window_full == 0) begin
      $error("tcm_log: formal properties not exercised");
    end
  end

  // PROPERTIES
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !window); a_live_bound :
  assert property (live <= SEQ_W'(Depth));

  a_full_flag :
  assert property (log_full_i == (live >= SEQ_W'(Depth)));

  a_high_water_flag :
  assert property (log_high_water_i == (live >= SEQ_W'(Cfg.log_high_water)));

  a_no_take_full :
  assert property (seq_take_i |-> live < SEQ_W'(Depth) && !replay_wr_valid_i);

  a_next_seq :
  assert property (log_seq_i == next_q);

  a_mark :
  assert property (log_snap_i |=> log_mark_i == mark_q);

  a_append_once :
  assert property (seq_take_i |-> ##2 append_valid_i && append_entry_i == append_exp2_q);

  a_append_taken :
  assert property (append_valid_i |-> append_due2_q);

  a_load_data :
  assert property (load |=> main_tcm_rsp_i.rvalid && main_tcm_rsp_i.rdata == load_data_q);

  a_replay_entry :
  assert property (replay_wr_valid_i |-> replay_q && next_q != replay_target_q
      && replay_wr_addr_i == replay_addr && replay_wr_data_i == replay_data);

  a_replay_per_cycle :
  assert property (replay_wr_valid_i && newest != replay_target_q |=> replay_wr_valid_i);

  a_replay_stops :
  assert property (replay_done_i |-> replay_q && next_q == replay_target_q);

  a_replay_done :
  assert property (replay_q && !replay_busy_i |-> replay_done_i);

  a_replay_bound :
  assert property (replay_req_i |-> ##[1:ReplayBound] replay_done_i);

  a_no_error :
  assert property (!log_ue_i && !log_ce_i);

  a_tcm_match :
  assert property (tap_idle_i |-> tcm_diff == 0);

  a_codec_round_trip :
  assert property (ram_en_i && ram_we_i |-> round_trip_entry == ram_wdata_i[LOG_PAYLOAD_W-1:0]
      && !round_trip_ce && !round_trip_ue);

  a_inv_marks :
  assert property (i_marks);

  a_inv_snap_mark :
  assert property (i_snap_mark);

  a_inv_tap_stages :
  assert property (i_tap_stages);

  a_inv_tap_old :
  assert property (i_tap_old);

  a_inv_tap_merged :
  assert property (tap_merged_ok);

  a_inv_tcm_pending :
  assert property (tcm_diff_settled == 0);

  a_inv_tap_write :
  assert property (i_tap_write);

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
  assert property (entries_bad == 0);

  // verilator lint_on BLKSEQ

endmodule

bind tb_tcm_log flm_sva_tcm_log u_sva (
  .clk_i            (clk),
  .rst_ni           (rst_n),
  .main_tcm_req_i   (req),
  .main_tcm_rsp_i   (rsp),
  .tap_discard_i    (discard),
  .tcm_mem_req_i    (mem_req),
  .tcm_i            (tcm),
  .log_enable_i     (log_enable),
  .tap_idle_i       (tap_idle),
  .seq_take_i       (seq_take),
  .append_valid_i   (append_valid),
  .append_entry_i   (append_entry),
  .log_seq_i        (log_seq),
  .log_full_i       (log_full),
  .log_high_water_i (log_high_water),
  .replay_wr_valid_i(replay_wr_valid),
  .replay_wr_addr_i (replay_wr_addr),
  .replay_wr_data_i (replay_wr_data),
  .log_snap_i       (log_snap),
  .ckpt_commit_i    (ckpt_commit),
  .log_mark_i       (log_mark),
  .replay_req_i     (replay_req),
  .replay_mark_i    (replay_mark),
  .replay_done_i    (replay_done),
  .replay_busy_i    (replay_busy),
  .log_ue_i         (log_ue),
  .log_ce_i         (log_ce),
  .ram_en_i         (u_log.ram_en),
  .ram_we_i         (u_log.ram_we),
  .ram_addr_i       (u_log.ram_addr),
  .ram_wdata_i      (u_log.ram_wdata),
  .ram_rdata_i      (u_log.ram_rdata),
  .ram_mem_i        (u_log.u_ram.mem),
  .s1_valid_i       (u_tap.s1_load_q | u_tap.s1_store_q),
  .s1_write_i       (u_tap.s1_store_q),
  .s1_logged_i      (u_tap.s1_logged_q),
  .s1_store_i       (u_tap.s1_store_q),
  .s1_forward_i     (u_tap.s1_forward_q),
  .forward_data_i   (u_tap.forward_data_q),
  .ready_q_i        (u_tap.ready_q),
  .s1_load_i        (u_tap.s1_load_q),
  .write_q_i        (u_tap.write_q),
  .write_data_i     (u_tap.write_data_q),
  .write_strb_i     (u_tap.write_strb_q),
  .s1_addr_i        (u_tap.write_addr_q),
  .s1_seq_i         (u_tap.s1_seq_q),
  .s1_old_i         (u_tap.s1_old),
  .s1_merged_i      (u_tap.s1_merged),
  .s2_valid_i       (u_tap.s2_valid_q),
  .s2_entry_i       (u_tap.s2_entry_q),
  .state_next_i     (u_log.next_seq_q),
  .state_base_i     (u_log.base_q),
  .state_mark_i     (u_log.mark_q),
  .pending_i        (u_log.pending_q),
  .busy_i           (u_log.busy_q),
  .target_i         (u_log.target_q),
  .top_i            (u_log.top_q),
  .r1_valid_i       (u_log.r1_valid_q),
  .r2_valid_i       (u_log.r2_valid_q),
  .r3_valid_i       (u_log.r3_valid_q),
  .r1_seq_i         (u_log.r1_seq_q),
  .r2_seq_i         (u_log.r2_seq_q),
  .r3_seq_i         (u_log.r3_seq_q),
  .r2_word_i        (u_log.r2_word_q[LOG_PAYLOAD_W-1:0]),
  .r3_entry_i       (u_log.r3_entry_q),
  .r3_ue_i          (u_log.r3_ue_q),
  .r3_ce_i          (u_log.r3_ce_q),
  .ue_q_i           (u_log.ue_q),
  .ce_q_i           (u_log.ce_q)
);
