// Unit testbench of the checkpoint controller, slot store and rollback engine.
module tb_rollback;
  import flm_pkg::*;

  localparam int unsigned Words = FLM_CFG_DEFAULT.ckpt_words;
  localparam int unsigned TcmWords = 256;
  localparam int unsigned LogDepth = FLM_CFG_DEFAULT.log_depth;
  localparam int unsigned BudgetCycles = 1300 - 3;
  localparam int unsigned Watchdog = 400000;

  typedef logic [DATA_W-1:0] state_t[Words];
  typedef logic [DATA_W-1:0] tcm_t[TcmWords];

  // CLOCK, RESET AND SCOREBOARD
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned seed = 1;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("tb_rollback: watchdog at cycle %0d", cycle);
      $display("rollback: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // REFERENCE CRC-32 AND HSIAO CODE
  function automatic logic [31:0] ref_crc32(input byte unsigned bytes[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc ^= 32'(bytes[i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic void push_word(ref byte unsigned bytes[$], input logic [63:0] word);
    for (int i = 0; i < 8; i++) begin
      bytes.push_back(word[8*i+:8]);
    end
  endfunction

  // Columns are the weight-3, then weight-5, then weight-7 codes in rising order.
  function automatic logic [7:0] ref_check(input logic [63:0] data);
    logic [7:0] check;
    int n;
    check = '0;
    n = 0;
    for (int weight = 3; weight <= 7; weight += 2) begin
      for (int code = 0; code < 256; code++) begin
        if ($countones(code[7:0]) == weight && n < 64) begin
          if (data[n]) begin
            check ^= code[7:0];
          end
          n++;
        end
      end
    end
    return check;
  endfunction

  function automatic bit same_state(input state_t a, input state_t b);
    foreach (a[i]) if (a[i] !== b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit same_tcm(input tcm_t a, input tcm_t b);
    foreach (a[i]) if (a[i] !== b[i]) return 1'b0;
    return 1'b1;
  endfunction

  // DESIGN
  flm_regcfg_t cfg;
  flm_mode_e mode;
  core_stat_t main_stat;
  logic snap_req;
  logic ckpt_ready;
  logic ckpt_hold;
  logic [SEQ_W-1:0] log_mark;
  logic log_high_water;
  logic cb_ckpt_req;
  logic mode_ckpt_req;
  logic mode_ckpt_main_only;
  logic mode_ckpt_hold;
  logic st_start;
  logic st_done;
  logic st_pass;
  logic rb_start;
  logic restore_req;
  logic fatal;
  logic rb_active;
  logic ckpt_busy;
  logic ckpt_commit;
  logic [CKPT_SEQ_W-1:0] ckpt_commit_seq;
  logic ckpt_abort;
  logic [1:0] slot_valid;
  logic newest_slot;
  logic committed;
  logic [CKPT_SEQ_W-1:0] committed_seq;
  logic [SEQ_W-1:0] committed_mark;
  logic [1:0][CKPT_SEQ_W-1:0] slot_seq;
  logic slot_torn;
  logic wr_en;
  logic wr_slot;
  logic [SLOT_AW-1:0] wr_addr;
  logic [DATA_W-1:0] wr_data;
  logic init_done;
  slot_status_t [1:0] status;
  logic scan_req;
  logic scan_slot;
  logic store_busy;
  logic scan_done;
  logic slot_ce;
  logic stream_valid;
  logic [DATA_W-1:0] stream_data;
  logic stream_last;
  logic stream_ready;
  logic tap_idle;
  logic half_rst_req;
  logic rb_halt;
  logic cmp_rearm;
  logic replay_req;
  logic [SEQ_W-1:0] replay_mark;
  logic replay_done;
  logic log_ue;
  logic restore_valid;
  logic [DATA_W-1:0] restore_data;
  logic restore_last;
  logic rb_done;
  logic [CKPT_SEQ_W-1:0] rb_restored_seq;
  logic restore_done;
  logic rb_no_slot;
  logic rb_repeat;
  logic rb_slot_torn;

  flm_slot_store u_store (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .wr_en_i       (wr_en),
      .wr_slot_i     (wr_slot),
      .wr_addr_i     (wr_addr),
      .wr_data_i     (wr_data),
      .scan_req_i    (scan_req),
      .scan_slot_i   (scan_slot),
      .busy_o        (store_busy),
      .init_done_o   (init_done),
      .scan_done_o   (scan_done),
      .status_o      (status),
      .slot_ce_o     (slot_ce),
      .stream_valid_o(stream_valid),
      .stream_data_o (stream_data),
      .stream_last_o (stream_last),
      .stream_ready_i(stream_ready)
  );

  flm_ckpt_ctrl u_ckpt (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .mode_i               (mode),
      .cfg_i                (cfg),
      .log_high_water_i     (log_high_water),
      .cb_ckpt_req_i        (cb_ckpt_req),
      .mode_ckpt_req_i      (mode_ckpt_req),
      .mode_ckpt_main_only_i(mode_ckpt_main_only),
      .mode_ckpt_hold_i     (mode_ckpt_hold),
      .main_stat_i          (main_stat),
      .snap_req_o           (snap_req),
      .ckpt_ready_o         (ckpt_ready),
      .ckpt_hold_o          (ckpt_hold),
      .log_mark_i           (log_mark),
      .st_start_o           (st_start),
      .st_done_i            (st_done),
      .st_pass_i            (st_pass),
      .rb_start_i           (rb_start),
      .rb_active_i          (rb_active),
      .fatal_i              (fatal),
      .ckpt_busy_o          (ckpt_busy),
      .ckpt_commit_o        (ckpt_commit),
      .ckpt_commit_seq_o    (ckpt_commit_seq),
      .ckpt_abort_o         (ckpt_abort),
      .slot_valid_o         (slot_valid),
      .newest_slot_o        (newest_slot),
      .committed_o          (committed),
      .committed_seq_o      (committed_seq),
      .committed_mark_o     (committed_mark),
      .slot_seq_o           (slot_seq),
      .slot_torn_o          (slot_torn),
      .wr_en_o              (wr_en),
      .wr_slot_o            (wr_slot),
      .wr_addr_o            (wr_addr),
      .wr_data_o            (wr_data),
      .init_done_i          (init_done),
      .status_i             (status)
  );

  flm_rollback u_rb (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .rb_start_i       (rb_start),
      .restore_req_i    (restore_req),
      .fatal_i          (fatal),
      .tap_idle_i       (tap_idle),
      .half_rst_req_o   (half_rst_req),
      .rb_halt_o        (rb_halt),
      .cmp_rearm_o      (cmp_rearm),
      .rb_active_o      (rb_active),
      .replay_req_o     (replay_req),
      .replay_mark_o    (replay_mark),
      .replay_done_i    (replay_done),
      .log_ue_i         (log_ue),
      .scan_req_o       (scan_req),
      .scan_slot_o      (scan_slot),
      .store_busy_i     (store_busy),
      .scan_done_i      (scan_done),
      .status_i         (status),
      .stream_valid_i   (stream_valid),
      .stream_data_i    (stream_data),
      .stream_last_i    (stream_last),
      .stream_ready_o   (stream_ready),
      .restore_valid_o  (restore_valid),
      .restore_data_o   (restore_data),
      .restore_last_o   (restore_last),
      .restore_ready_i  (main_stat.restore_ready),
      .committed_i      (committed),
      .committed_slot_i (newest_slot),
      .committed_seq_i  (committed_seq),
      .committed_mark_i (committed_mark),
      .ckpt_commit_i    (ckpt_commit),
      .rb_done_o        (rb_done),
      .rb_restored_seq_o(rb_restored_seq),
      .restore_done_o   (restore_done),
      .rb_no_slot_o     (rb_no_slot),
      .rb_repeat_o      (rb_repeat),
      .rb_slot_torn_o   (rb_slot_torn)
  );

  // SLOT RAM ACCESS
  // Slot 0 is the lower half of the one slot RAM and slot 1 the upper half.
  function automatic logic [SLOT_WORD_W-1:0] ram_peek(input bit slot, input int addr);
    return u_store.u_ram.mem[int'(slot)*int'(SLOT_DEPTH)+addr];
  endfunction

  task automatic ram_poke(input bit slot, input int addr, input logic [SLOT_WORD_W-1:0] word);
    u_store.u_ram.mem[int'(slot)*int'(SLOT_DEPTH)+addr] = word;
  endtask

  // MODEL STATE
  logic main_rst_n;
  logic halt;
  logic [DATA_W-1:0] core_state[Words];
  logic [DATA_W-1:0] shadow[Words];
  logic [DATA_W-1:0] restore_buffer[Words];
  int stream_index;
  bit streaming;
  int restore_index;
  int snap_wait;
  logic [DATA_W-1:0] tcm[TcmWords];
  logic [DATA_W-1:0] tcm_at_snap[TcmWords];
  logic [SEQ_W-1:0] next_seq;
  logic [SEQ_W-1:0] base;
  logic [SEQ_W-1:0] mark_q;
  logic [TCM_AW-1:0] log_addr[LogDepth];
  logic [DATA_W-1:0] log_old[LogDepth];
  int idle_count;
  bit replaying;
  int replay_wait;
  logic [SEQ_W-1:0] replay_to;
  int replay_count;
  int st_count;
  int store_percent = 30;
  bit high_water_on = 1'b1;
  bit st_fail = 1'b0;
  bit restore_eager = 1'b0;
  int log_ue_at = -1;
  int ce_seen;
  int torn_seen;
  int replay_reqs;
  int restore_streams;
  int check_pending;
  bit check_slot;
  logic [CKPT_SEQ_W-1:0] check_seq;
  logic [CKPT_SEQ_W-1:0] exp_next_seq;
  logic [CKPT_SEQ_W-1:0] exp_cur_seq;
  logic snap_req_q;
  longint unsigned last_word_cycle;
  longint unsigned commit_cycle;
  longint unsigned snap_rise_cycle;
  longint unsigned release_cycle;

  // Expected committed checkpoints by sequence number
  state_t words_by_seq[int unsigned];
  tcm_t tcm_by_seq[int unsigned];
  logic [SEQ_W-1:0] mark_by_seq[int unsigned];

  // Slot contents as the model expects them
  bit exp_valid[2];
  logic [CKPT_SEQ_W-1:0] exp_seq[2];
  bit exp_newest;

  assign main_rst_n = rst_n && !half_rst_req;
  assign halt = ckpt_hold || rb_halt;
  assign log_high_water = high_water_on && (next_seq - base) >= SEQ_W'(768);
  assign log_mark = mark_q;
  assign fatal = 1'b0;

  // Slot check after each commit, against the reference CRC and Hsiao code
  task automatic check_committed_slot(input bit slot, input logic [CKPT_SEQ_W-1:0] seq);
    byte unsigned bytes[$];
    logic [SLOT_WORD_W-1:0] word;
    slot_hdr0_t h0;
    slot_hdr1_t h1;
    bit ok;
    ok = 1'b1;
    for (int i = 0; i < int'(Words); i++) begin
      word = ram_peek(slot, i);
      if (word[63:0] !== words_by_seq[seq][i] || word[71:64] !== ref_check(word[63:0])) begin
        ok = 1'b0;
      end
      push_word(bytes, word[63:0]);
    end
    word = ram_peek(slot, SLOT_HDR0_ADDR);
    h0   = word[63:0];
    ok &= word[71:64] === ref_check(word[63:0]);
    push_word(bytes, word[63:0]);
    word = ram_peek(slot, SLOT_HDR1_ADDR);
    h1   = word[63:0];
    ok &= word[71:64] === ref_check(word[63:0]);
    check(ok, $sformatf("slot %0d words and check bits of checkpoint %0d", slot, seq));
    check(h0.seq == seq && h1.seq == seq && h0.count == 16'(Words) && h0.mark == mark_by_seq[seq],
          $sformatf("slot %0d header fields", slot));
    check(h1.crc == ref_crc32(bytes), $sformatf(
          "slot %0d CRC %08x, zlib crc32 %08x", slot, h1.crc, ref_crc32(bytes)));
  endtask

  // CORE, LOG, TCM AND SELF-TEST MODELS
  always @(posedge clk) begin
    bit store;
    int unsigned address;
    store = 1'b0;

    if (!rst_n) begin
      next_seq = '0;
      base = '0;
      mark_q <= '0;
      replaying = 1'b0;
      replay_done <= 1'b0;
      log_ue <= 1'b0;
      st_done <= 1'b0;
      st_pass <= 1'b0;
      st_count = 0;
      check_pending = 0;
      idle_count = 0;
    end else begin
      // Slot check once header word 1 has reached the RAM, a cycle after the commit
      if (check_pending > 0) begin
        check_pending--;
        if (check_pending == 0) begin
          check_committed_slot(check_slot, check_seq);
        end
      end

      // Commit
      if (ckpt_commit) begin
        words_by_seq[ckpt_commit_seq] = shadow;
        tcm_by_seq[ckpt_commit_seq] = tcm_at_snap;
        mark_by_seq[ckpt_commit_seq] = mark_q;
        base = mark_q;
        exp_valid[!exp_newest] = 1'b1;
        exp_seq[!exp_newest] = ckpt_commit_seq;
        check_slot = !exp_newest;
        exp_newest = !exp_newest;
        check_seq = ckpt_commit_seq;
        check_pending = 2;
      end

      // Release after a rollback
      if (rb_done) begin
        check(words_by_seq.exists(rb_restored_seq) && same_state(
              core_state, words_by_seq[rb_restored_seq]), $sformatf(
              "architectural state of checkpoint %0d after rollback", rb_restored_seq));
        check(tcm_by_seq.exists(rb_restored_seq) && same_tcm(tcm, tcm_by_seq[rb_restored_seq]),
              $sformatf("TCM of checkpoint %0d after rollback", rb_restored_seq));
        check(next_seq == mark_by_seq[rb_restored_seq], "log sequence back at the mark");
      end
      if (restore_done) begin
        check(same_state(core_state, words_by_seq[committed_seq]), "state after restore request");
      end

      // Log replay, newest first
      replay_done <= 1'b0;
      log_ue <= 1'b0;
      if (replay_req) begin
        replaying = 1'b1;
        replay_wait = 3;
        replay_to = replay_mark;
        replay_count = 0;
        replay_reqs++;
      end else if (replaying) begin
        if (replay_wait > 0) begin
          replay_wait--;
        end else if (log_ue_at >= 0 && replay_count == log_ue_at) begin
          log_ue <= 1'b1;
          replaying = 1'b0;
          log_ue_at = -1;
        end else if (next_seq != replay_to) begin
          next_seq = next_seq - 1'b1;
          tcm[log_addr[next_seq%LogDepth]] = log_old[next_seq%LogDepth];
          replay_count++;
        end else begin
          replay_done <= 1'b1;
          replaying = 1'b0;
        end
      end

      // Stores of a running main
      if (main_rst_n && !halt && !rb_active && (next_seq - base) < SEQ_W'(LogDepth) &&
          $urandom_range(
              99
          ) < store_percent) begin
        address = $urandom_range(TcmWords - 1);
        log_addr[next_seq%LogDepth] = TCM_AW'(address);
        log_old[next_seq%LogDepth] = tcm[address];
        tcm[address] = {$urandom, $urandom};
        next_seq = next_seq + 1'b1;
        store = 1'b1;
      end
      idle_count = store ? 0 : idle_count + 1;

      // Self-test
      st_done <= 1'b0;
      if (st_start) begin
        st_count = 12;
      end else if (st_count > 0) begin
        st_count--;
        if (st_count == 0) begin
          st_done <= 1'b1;
          st_pass <= !st_fail;
        end
      end
    end

    // Main half
    if (!main_rst_n) begin
      main_stat <= '0;
      streaming = 1'b0;
      restore_index = 0;
      snap_wait = -1;
      foreach (core_state[i]) core_state[i] = 64'hDEAD_0000_0000_0000 | 64'(i);
    end else begin
      // Snapshot at an instruction boundary
      main_stat.snap_ack <= 1'b0;
      if (snap_req && snap_wait < 0 && !main_stat.snap_ack) begin
        snap_wait = $urandom_range(3);
      end
      if (snap_wait == 0) begin
        main_stat.snap_ack <= 1'b1;
        shadow = core_state;
        tcm_at_snap = tcm;
        mark_q <= next_seq;
        streaming = 1'b1;
        stream_index = 0;
        snap_wait = -1;
        foreach (exp_valid[s]) if (s != exp_newest) exp_valid[s] = 1'b0;
      end else if (snap_wait > 0) begin
        snap_wait--;
      end

      // Checkpoint stream
      if (main_stat.ckpt_valid && ckpt_ready) begin
        stream_index++;
        if (stream_index == int'(Words)) begin
          streaming = 1'b0;
        end
      end
      if (streaming && (main_stat.ckpt_valid && !ckpt_ready || $urandom_range(3) != 0)) begin
        main_stat.ckpt_valid <= 1'b1;
        main_stat.ckpt_data  <= shadow[stream_index];
        main_stat.ckpt_last  <= stream_index == int'(Words) - 1;
      end else begin
        main_stat.ckpt_valid <= 1'b0;
        main_stat.ckpt_last  <= 1'b0;
      end

      // Restore stream while halted
      if (restore_valid && main_stat.restore_ready) begin
        restore_buffer[restore_index] = restore_data;
        restore_index++;
        if (restore_last) begin
          check(restore_index == int'(Words), "restore stream length");
          core_state = restore_buffer;
          restore_index = 0;
          restore_streams++;
        end
      end
      main_stat.restore_ready <= halt && (restore_eager || $urandom_range(3) != 0);
      main_stat.halt_ack <= halt;

      // Running state changes
      if (!halt) begin
        core_state[$urandom_range(Words-1)] = {$urandom, $urandom};
      end
    end
  end

  assign tap_idle = idle_count >= 3;

  // Event counters
  int st_starts;
  always @(posedge clk) begin
    if (st_start) st_starts++;
    if ($test$plusargs("trace")) begin
      if (scan_done) $display("%0d scan status %p", cycle, status);
      if (replay_req) $display("%0d replay_req mark %0d next %0d", cycle, replay_mark, next_seq);
      if (rb_start) $display("%0d rb_start", cycle);
      if (ckpt_commit) $display("%0d commit %0d", cycle, ckpt_commit_seq);
    end
  end

  longint unsigned init_done_cycle;
  always @(posedge clk) begin
    if (slot_ce) ce_seen++;
    if (slot_torn || rb_slot_torn) torn_seen++;
    if (init_done) init_done_cycle = cycle;
  end

  // Sequence numbers are taken when snap_req rises, and the commit is at L+8
  bit slot_check_ended;
  always @(posedge clk) begin
    if (!rst_n) begin
      snap_req_q <= 1'b0;
      slot_check_ended = 1'b0;
    end else begin
      snap_req_q <= snap_req;
      if (init_done) slot_check_ended = 1'b1;
      if (snap_req && !snap_req_q) begin
        check(slot_check_ended, "no snapshot before the slot check after reset has ended");
        exp_cur_seq = exp_next_seq;
        exp_next_seq = exp_next_seq + 1'b1;
        snap_rise_cycle = cycle;
      end
      if (main_stat.ckpt_valid && ckpt_ready && main_stat.ckpt_last) begin
        last_word_cycle = cycle;
      end
      if (ckpt_commit) begin
        check(ckpt_commit_seq == exp_cur_seq, $sformatf(
              "commit sequence %0d, taken at snap_req %0d", ckpt_commit_seq, exp_cur_seq));
        check(cycle == last_word_cycle + 8, $sformatf(
              "commit %0d cycles after the last word", cycle - last_word_cycle));
        commit_cycle = cycle;
      end
    end
  end

  // STIMULUS HELPERS
  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    rb_start = 1'b0;
    restore_req = 1'b0;
    cfg.ckpt_sw_req = 1'b0;
    cycles(3);
    torn_seen = 0;
    ce_seen = 0;
    rst_n = 1'b1;
    release_cycle = cycle;
  endtask

  // Power-up check: the controller must agree with the slots the model wrote
  task automatic expect_power_up(input int torn);
    int valid_count;
    bit newest;
    while (!init_done) cycles(1);
    cycles(1);
    check(cycle - release_cycle < 240, $sformatf(
          "slot check took %0d cycles", cycle - release_cycle));
    cycles(2);
    check(torn_seen == torn, $sformatf("torn slots %0d, expected %0d", torn_seen, torn));
    check(slot_valid == {exp_valid[1], exp_valid[0]}, $sformatf(
          "slot valid %b after power-up check", slot_valid));
    valid_count = exp_valid[0] + exp_valid[1];
    if (valid_count == 2) begin
      newest = $signed(exp_seq[1] - exp_seq[0]) > 0;
    end else begin
      newest = exp_valid[1] || valid_count == 0;
    end
    exp_newest = newest;
    exp_next_seq = valid_count != 0 ? exp_seq[newest] + 1'b1 : 32'd1;
    if (valid_count != 0) begin
      check(newest_slot == newest && slot_seq[newest] == exp_seq[newest], $sformatf(
            "newest slot %0d with sequence %0d after power-up check", newest_slot,
            slot_seq[newest]));
    end
    check(!committed, "no commit since reset after the power-up check");
  endtask

  // Sequence of the newest valid slot, 0 with none
  function automatic logic [CKPT_SEQ_W-1:0] newest_seq();
    return slot_valid[newest_slot] ? slot_seq[newest_slot] : '0;
  endfunction

  task automatic checkpoint();
    logic [CKPT_SEQ_W-1:0] previous;
    previous = committed ? committed_seq : newest_seq();
    cfg.ckpt_sw_req = 1'b1;
    cycles(1);
    cfg.ckpt_sw_req = 1'b0;
    while (!ckpt_commit) cycles(1);
    check($signed(ckpt_commit_seq - previous) > 0, $sformatf(
          "checkpoint sequence %0d follows %0d", ckpt_commit_seq, previous));
    cycles(2);
  endtask

  // Starts a rollback in the current cycle and waits for its end
  task automatic rollback(output int result, output int latency);
    longint unsigned start;
    rb_start = 1'b1;
    start = cycle;
    cycles(1);
    rb_start = 1'b0;
    result   = 0;
    while (result == 0) begin
      if (rb_done) result = 1;
      else if (rb_no_slot) result = 2;
      else if (rb_repeat) result = 3;
      else if (log_ue) result = 4;
      else cycles(1);
    end
    latency = int'(cycle - start);
  endtask

  task automatic expect_rollback(input logic [CKPT_SEQ_W-1:0] seq, input string what);
    int result;
    int latency;
    rollback(result, latency);
    check(result == 1 && rb_restored_seq == seq, $sformatf(
          "%s: result %0d, restored %0d, expected %0d", what, result, rb_restored_seq, seq));
    cycles(5);
  endtask

  task automatic wait_stream_words(input int n);
    while (!(ckpt_ready && int'(u_ckpt.count_q) >= n)) cycles(1);
  endtask

  // TESTS
  initial begin
    int result;
    int latency;
    logic [CKPT_SEQ_W-1:0] seq;
    logic [SLOT_WORD_W-1:0] word;
    slot_hdr0_t h0;
    slot_hdr1_t h1;
    byte unsigned probe[$];
    int streams;
    static string text = "123456789";

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_rollback: seed %0d", seed);

    cfg = '0;
    cfg.rb_limit = 8'd0;
    mode = MODE_ROLLBACK;
    cb_ckpt_req = 1'b0;
    mode_ckpt_req = 1'b0;
    mode_ckpt_main_only = 1'b0;
    mode_ckpt_hold = 1'b0;
    rb_start = 1'b0;
    restore_req = 1'b0;
    foreach (tcm[i]) tcm[i] = {$urandom, $urandom};
    for (int s = 0; s < 2; s++) begin
      exp_valid[s] = 1'b0;
      exp_seq[s]   = '0;
      for (int a = 0; a < int'(SLOT_DEPTH); a++) ram_poke(s[0], a, {$urandom, $urandom, $urandom});
    end

    // Reference self-check on the standard test string
    for (int i = 0; i < text.len(); i++) probe.push_back(text[i]);
    check(ref_crc32(probe) == 32'hCBF4_3926, "reference crc32 of 123456789");

    // Power-up with both slots holding noise
    do_reset();
    expect_power_up(2);

    // Checkpoints on software request, timer and log high water
    repeat (3) checkpoint();
    cfg.ckpt_timer = 32'd400;
    while (!ckpt_commit) cycles(1);
    cycles(1);
    while (!ckpt_commit) cycles(1);
    check(snap_rise_cycle >= commit_cycle + 400 && snap_rise_cycle <= commit_cycle + 403,
          $sformatf("timer checkpoint %0d cycles after the commit", snap_rise_cycle - commit_cycle));
    cfg.ckpt_timer = 32'd0;
    cycles(3);
    store_percent = 90;
    while (!ckpt_commit) cycles(1);
    check(log_high_water, "high water checkpoint");
    store_percent = 30;
    cycles(5);
    check(slot_valid == 2'b11, "both slots valid");

    // Rollback to the newest committed checkpoint
    cycles(200);
    expect_rollback(committed_seq, "plain rollback");

    // Mismatch in mid-stream aborts the checkpoint
    seq = committed_seq;
    cfg.ckpt_sw_req = 1'b1;
    cycles(1);
    cfg.ckpt_sw_req = 1'b0;
    wait_stream_words(40);
    torn_seen = 0;
    expect_rollback(seq, "mismatch in mid-stream");
    check(torn_seen == 1, $sformatf("rollback check counts the torn slot once (%0d)", torn_seen));
    check(slot_valid[!newest_slot] == 1'b0, "torn slot marked invalid");

    // Mismatch during the header writes
    cycles(50);
    cfg.ckpt_sw_req = 1'b1;
    cycles(1);
    cfg.ckpt_sw_req = 1'b0;
    while (!(wr_en && wr_addr == SLOT_AW'(SLOT_HDR0_ADDR))) cycles(1);
    h0 = wr_data;
    cycles(2);
    check(ram_peek(!newest_slot, SLOT_HDR0_ADDR) == {ref_check(h0), h0},
          "header word 0 in the RAM a cycle after its write");
    expect_rollback(seq, "mismatch after header word 0");

    // Mismatch in the commit cycle: the commit stands
    cycles(50);
    cfg.ckpt_sw_req = 1'b1;
    cycles(1);
    cfg.ckpt_sw_req = 1'b0;
    while (!ckpt_commit) cycles(1);
    seq = ckpt_commit_seq;
    expect_rollback(seq, "mismatch in the commit cycle");
    cycles(50);
    expect_rollback(seq, "next rollback restores the same commit");

    // Repeat limit
    cfg.rb_limit = 8'd2;
    cycles(50);
    rollback(result, latency);
    check(result == 3, $sformatf("third rollback to one checkpoint is rb_repeat (%0d)", result));
    cfg.rb_limit = 8'd0;

    // Reset in mid-checkpoint, then one torn slot
    do_reset();
    expect_power_up(0);
    seq = newest_seq();
    cycles(100);
    cfg.ckpt_sw_req = 1'b1;
    cycles(1);
    cfg.ckpt_sw_req = 1'b0;
    wait_stream_words(30);
    do_reset();
    expect_power_up(1);
    check(newest_seq() == seq, "sequence continues from the newest valid slot");
    checkpoint();
    check(ckpt_commit_seq == seq + 1 && newest_slot == exp_newest, "next checkpoint after reset");

    // Single-bit upset in the committed slot is corrected
    cycles(100);
    word = ram_peek(newest_slot, 17);
    ram_poke(newest_slot, 17, word ^ (72'd1 << 5));
    word = ram_peek(newest_slot, 60);
    ram_poke(newest_slot, 60, word ^ (72'd1 << 70));
    ce_seen = 0;
    expect_rollback(committed_seq, "rollback with corrected slot words");
    check(ce_seen == 1, $sformatf("a slot with corrected words counts once (%0d)", ce_seen));

    // A newer agreeing header in the other slot is never restored
    checkpoint();
    seq = committed_seq;
    cycles(150);
    h0 = '{seq: seq + 1, mark: next_seq - 16'd20, count: 16'(Words)};
    h1 = '{crc: 32'h1234_5678, seq: seq + 1};
    ram_poke(!newest_slot, SLOT_HDR0_ADDR, {ref_check(h0), h0});
    ram_poke(!newest_slot, SLOT_HDR1_ADDR, {ref_check(h1), h1});
    torn_seen   = 0;
    replay_reqs = 0;
    expect_rollback(seq, "newer header in the other slot");
    check(torn_seen == 0 && replay_reqs == 1, $sformatf(
          "one replay (%0d) and no torn slot (%0d) with the other slot unread", replay_reqs,
          torn_seen));

    // Disagreeing header copies in the other slot change nothing
    checkpoint();
    if (newest_slot != 1'b0) checkpoint();
    seq = committed_seq;
    cycles(150);
    h0 = '{seq: seq + 1, mark: next_seq - 16'd20, count: 16'(Words)};
    h1 = '{crc: 32'h1234_5678, seq: seq - 1};
    ram_poke(1'b1, SLOT_HDR0_ADDR, {ref_check(h0), h0});
    ram_poke(1'b1, SLOT_HDR1_ADDR, {ref_check(h1), h1});
    replay_reqs = 0;
    streams = restore_streams;
    expect_rollback(seq, "disagreeing header copies in slot 1");
    check(replay_reqs == 1 && restore_streams == streams + 1, $sformatf(
          "slot 0 restored without a fallback (%0d replays, %0d streams)",
          replay_reqs,
          restore_streams - streams
          ));

    // Restore request from the mode controller
    checkpoint();
    cycles(60);
    replay_reqs = 0;
    restore_req = 1'b1;
    cycles(1);
    restore_req = 1'b0;
    while (!restore_done) cycles(1);
    check(replay_reqs == 0, "restore request replays nothing");
    cycles(5);

    // Failed self-test abandons the checkpoint
    cycles(50);
    st_fail = 1'b1;
    cfg.ckpt_sw_req = 1'b1;
    cycles(1);
    cfg.ckpt_sw_req = 1'b0;
    while (!ckpt_abort && !ckpt_commit) cycles(1);
    check(ckpt_abort, "failed self-test aborts the checkpoint");
    st_fail = 1'b0;
    cycles(200);

    // Split mode ignores ordinary triggers
    mode = MODE_SPLIT;
    seq = committed_seq;
    cfg.ckpt_sw_req = 1'b1;
    cycles(1);
    cfg.ckpt_sw_req = 1'b0;
    cycles(300);
    check(committed_seq == seq && !ckpt_busy, "no checkpoint in split mode");

    // Mode-change checkpoint out of split reads the main alone and keeps the halves held
    st_starts = 0;
    mode_ckpt_req = 1'b1;
    mode_ckpt_main_only = 1'b1;
    mode_ckpt_hold = 1'b1;
    while (!ckpt_commit) cycles(1);
    mode_ckpt_req = 1'b0;
    check(ckpt_hold && halt && st_starts == 0, "main-only checkpoint held, without self-test");
    cycles(20);
    check(ckpt_hold && !ckpt_busy, "halves held until the mode controller releases them");
    mode_ckpt_hold = 1'b0;
    mode_ckpt_main_only = 1'b0;
    cycles(2);
    check(!ckpt_hold, "hold released");
    mode = MODE_ROLLBACK;
    cycles(20);

    // Full log rollback within the budget
    checkpoint();
    high_water_on = 1'b0;
    store_percent = 100;
    while ((next_seq - base) < SEQ_W'(LogDepth)) cycles(1);
    store_percent = 30;
    seq = committed_seq;
    rollback(result, latency);
    check(result == 1 && rb_restored_seq == seq, "full log rollback");
    $display("tb_rollback: full log rollback of %0d entries took %0d cycles (limit %0d)", LogDepth,
             latency, BudgetCycles);
    check(latency < int'(BudgetCycles), "rollback budget");
    high_water_on = 1'b1;
    cycles(5);

    // Double-bit upset in the committed slot is fatal
    cycles(100);
    word = ram_peek(newest_slot, 40);
    ram_poke(newest_slot, 40, word ^ (72'd3 << 9));
    exp_valid[newest_slot] = 1'b0;
    rollback(result, latency);
    check(result == 2, $sformatf("double upset ends in rb_no_slot (%0d)", result));

    // Reset in mid-replay, then a clean power-up check
    do_reset();
    expect_power_up(1);
    checkpoint();
    checkpoint();
    high_water_on = 1'b0;
    store_percent = 100;
    while ((next_seq - base) < SEQ_W'(600)) cycles(1);
    store_percent = 30;
    rb_start = 1'b1;
    cycles(1);
    rb_start = 1'b0;
    while (!(replaying && replay_count > 200)) cycles(1);
    high_water_on = 1'b1;
    do_reset();
    expect_power_up(0);
    seq = newest_seq();
    checkpoint();
    check(ckpt_commit_seq == seq + 1, "sequence continues after reset in mid-replay");

    // Uncorrectable log entry during replay stops the rollback
    cycles(300);
    log_ue_at = 5;
    rollback(result, latency);
    check(result == 4, "log_ue during replay");
    cycles(20);
    check(rb_active && half_rst_req && !rb_done, "rollback held after log_ue");
    do_reset();
    expect_power_up(0);

    // Bits 3 and 23 of word 7 in the committed slot: the restore is never completed
    // The main takes every word at once, so the last word would beat the slot verdict.
    restore_eager = 1'b1;
    checkpoint();
    checkpoint();
    cycles(200);
    word = ram_peek(newest_slot, 7);
    ram_poke(newest_slot, 7, word ^ (72'd1 << 3) ^ (72'd1 << 23));
    exp_valid[newest_slot] = 1'b0;
    streams = restore_streams;
    rollback(result, latency);
    check(result == 2, $sformatf("uncorrectable committed slot ends in rb_no_slot (%0d)", result));
    cycles(300);
    check(restore_streams == streams && !rb_done, "no restore completed from the failed slot");
    restore_eager = 1'b0;
    do_reset();
    expect_power_up(1);

    // Uncorrectable header word of the committed slot, with the older slot valid
    checkpoint();
    checkpoint();
    cycles(100);
    word = ram_peek(newest_slot, SLOT_HDR0_ADDR);
    ram_poke(newest_slot, SLOT_HDR0_ADDR, word ^ (72'd1 << 40) ^ (72'd1 << 2));
    exp_valid[newest_slot] = 1'b0;
    torn_seen = 0;
    replay_reqs = 0;
    rollback(result, latency);
    cycles(1);
    check(result == 2 && torn_seen == 1, $sformatf(
          "uncorrectable committed header ends in rb_no_slot (%0d) and one torn slot (%0d)",
          result, torn_seen));
    check(replay_reqs <= 1, "the replay never runs toward the older slot's mark");
    do_reset();
    expect_power_up(1);

    // Power-up noise in slot 1 that reads as an agreeing header of checkpoint 1
    // Checkpoint 1 goes to slot 0 after an empty check, so slot 1 still holds the noise when
    // the rollback compares the two headers.
    for (int s = 0; s < 2; s++) begin
      exp_valid[s] = 1'b0;
      for (int a = 0; a < int'(SLOT_DEPTH); a++) ram_poke(s[0], a, {$urandom, $urandom, $urandom});
    end
    h0 = '{seq: 32'd1, mark: 16'd0, count: 16'(Words)};
    h1 = '{crc: 32'h1234_5678, seq: 32'd1};
    ram_poke(1'b1, SLOT_HDR0_ADDR, {ref_check(h0), h0});
    ram_poke(1'b1, SLOT_HDR1_ADDR, {ref_check(h1), h1});
    do_reset();
    expect_power_up(2);
    checkpoint();
    check(ckpt_commit_seq == 32'd1 && newest_slot == 1'b0,
          "checkpoint 1 goes to slot 0 after an empty check");
    cycles(100);
    expect_rollback(32'd1, "noise header with the committed sequence in the other slot");

    // Software trigger during the slot check after reset waits for its end
    do_reset();
    cycles(2);
    cfg.ckpt_sw_req = 1'b1;
    cycles(1);
    cfg.ckpt_sw_req = 1'b0;
    check(!snap_req && ckpt_busy, "trigger pending while the slot check runs");
    expect_power_up(1);
    seq = newest_seq();
    while (!ckpt_commit) cycles(1);
    check(snap_rise_cycle > init_done_cycle && ckpt_commit_seq == seq + 1, $sformatf(
          "pending checkpoint %0d after the slot check (snap_req %0d, check end %0d)",
          ckpt_commit_seq, snap_rise_cycle, init_done_cycle));
    cycles(5);

    $display("rollback: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rollback failed");
    $finish;
  end

endmodule
