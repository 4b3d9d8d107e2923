// Unit testbench of the TCM write tap with the undo log.
module tb_tcm_log;
  import flm_pkg::*;

  localparam int unsigned TcmDepth = 2 ** TCM_AW;
  localparam int unsigned LogDepth = FLM_CFG_DEFAULT.log_depth;
  localparam int unsigned HighWater = FLM_CFG_DEFAULT.log_high_water;
  localparam int unsigned SeqSpace = 2 ** SEQ_W;
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned ReplayTimeout = 2 * LogDepth + 64;

  // Bit positions of the fields in a stored log word
  localparam int unsigned DataLsb = 0;
  localparam int unsigned AddrLsb = DATA_W;
  localparam int unsigned SeqLsb = DATA_W + TCM_AW;
  localparam int unsigned CheckLsb = LOG_PAYLOAD_W;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  tcm_req_t                  req;
  tcm_rsp_t                  rsp;
  tcm_mem_req_t              mem_req;
  tcm_mem_rsp_t              mem_rsp;
  logic                      tap_hold;
  logic                      discard;
  logic                      log_enable;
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
  logic                      log_snap;
  logic                      ckpt_commit;
  logic         [ SEQ_W-1:0] log_mark;
  logic                      log_high_water;
  logic                      replay_req;
  logic         [ SEQ_W-1:0] replay_mark;
  logic                      replay_done;
  logic                      log_ue;
  logic                      log_ce;

  flm_tcm_tap u_tap (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .main_tcm_req_i   (req),
    .main_tcm_rsp_o   (rsp),
    .tcm_mem_req_o    (mem_req),
    .tcm_mem_rsp_i    (mem_rsp),
    .tap_hold_i       (tap_hold),
    .tap_discard_i    (discard),
    .log_enable_i     (log_enable),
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

  flm_undo_log u_log (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .log_enable_i     (log_enable),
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
    .log_snap_i       (log_snap),
    .ckpt_commit_i    (ckpt_commit),
    .log_mark_o       (log_mark),
    .log_high_water_o (log_high_water),
    .replay_req_i     (replay_req),
    .replay_mark_i    (replay_mark),
    .replay_done_o    (replay_done),
    .replay_busy_o    (replay_busy),
    .log_ue_o         (log_ue),
    .log_ce_o         (log_ce)
  );

  // TCM MODEL
  // One read and one write port, read data in the next cycle. A read of the doubleword
  // written in the same cycle returns random data, which the design must never use.
  logic        [DATA_W-1:0] tcm         [TcmDepth];
  logic        [DATA_W-1:0] tcm_rdata_q;
  int unsigned              collisions;

  always @(posedge clk) begin
    logic [DATA_W-1:0] word;
    if (mem_req.re && mem_req.we && mem_req.raddr == mem_req.waddr) begin
      tcm_rdata_q <= {$urandom, $urandom};
      collisions++;
    end else if (mem_req.re) begin
      tcm_rdata_q <= tcm[mem_req.raddr];
    end
    if (mem_req.we) begin
      word = tcm[mem_req.waddr];
      for (int b = 0; b < STRB_W; b++) begin
        if (mem_req.wstrb[b]) begin
          word[b*8+:8] = mem_req.wdata[b*8+:8];
        end
      end
      tcm[mem_req.waddr] <= word;
    end
  end

  assign mem_rsp.rdata = tcm_rdata_q;

  // REFERENCE MODEL
  // Images are read through a ref argument, which the lint does not follow.
  // verilator lint_off UNUSEDSIGNAL
  logic [DATA_W-1:0] ref_img                                         [TcmDepth];
  logic [DATA_W-1:0] snap_img                                        [TcmDepth];
  logic [DATA_W-1:0] commit_img                                      [TcmDepth];
  // verilator lint_on UNUSEDSIGNAL
  logic [TCM_AW-1:0] ref_log_addr                                    [SeqSpace];
  logic [DATA_W-1:0] ref_log_data                                    [SeqSpace];
  logic [ SEQ_W-1:0] ref_next;
  logic [ SEQ_W-1:0] ref_base;
  logic [ SEQ_W-1:0] ref_mark;
  logic [ SEQ_W-1:0] commit_mark;
  logic              snap_open;  // snapshot taken, not committed yet

  function automatic int unsigned ref_live();
    return int'(SEQ_W'(ref_next - ref_base));
  endfunction

  function automatic logic [DATA_W-1:0] merge(logic [DATA_W-1:0] old, logic [DATA_W-1:0] data,
                                              logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] word;
    word = old;
    for (int b = 0; b < STRB_W; b++) begin
      if (strb[b]) begin
        word[b*8+:8] = data[b*8+:8];
      end
    end
    return word;
  endfunction

  // Undo every logged store from the newest down to the mark
  task automatic ref_undo(logic [SEQ_W-1:0] mark);
    while (ref_next != mark) begin
      ref_next = ref_next - 1'b1;
      ref_img[ref_log_addr[ref_next]] = ref_log_data[ref_next];
    end
  endtask

  // RESULTS
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycles;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 60) begin
        $display("FAIL cycle %0d: %s", cycles, what);
      end
    end
  endtask

  // Count words of the TCM model that differ from an image
  function automatic int unsigned image_diff(ref logic [DATA_W-1:0] image[TcmDepth]);
    int unsigned count;
    count = 0;
    for (int i = 0; i < TcmDepth; i++) begin
      if (tcm[i] !== image[i]) begin
        if (count < 3) begin
          $display("  word %0h: tcm %h expected %h", i, tcm[i], image[i]);
        end
        count++;
      end
    end
    return count;
  endfunction

  // TRAFFIC
  int unsigned                  valid_pct;  // chance of a new request in a cycle
  int unsigned                  store_pct;
  int unsigned                  near_pct;  // chance of reusing one of a few hot doublewords
  int unsigned                  hold_pct;
  bit                           traffic_on;
  logic            [TCM_AW-1:0] hot_addr                                                    [4];

  // Control pulses and levels driven for the next cycle
  bit                           ctl_snap;
  bit                           ctl_commit;
  bit                           ctl_replay;
  logic            [ SEQ_W-1:0] ctl_mark;
  bit                           ctl_hold;
  bit                           ctl_reset;
  bit                           ctl_log_enable;
  bit                           force_req;  // drive forced_req in the next cycle
  tcm_req_t                     forced_req;
  bit                           last_store;  // a store was accepted in the previous cycle
  logic            [TCM_AW-1:0] last_store_addr;
  logic            [DATA_W-1:0] last_store_old;

  bit                           load_due;
  logic            [DATA_W-1:0] load_data;
  bit                           in_reset;
  bit                           replay_window;
  bit                           first_after_reset;
  bit                           accepted;
  bit                           kept;  // accepted and not discarded
  int unsigned                  discard_pct;
  int unsigned                  discarded;
  bit                           held_before;  // hold or replay seen in the previous cycle
  longint unsigned              stall_cycles;
  longint unsigned              offered_cycles;
  longint unsigned              logged_stores;
  int unsigned                  ce_seen;
  int unsigned                  ue_seen;

  task automatic new_request();
    logic [TCM_AW-1:0] addr;
    addr = ($urandom_range(99) < near_pct) ? hot_addr[$urandom_range(3)] : TCM_AW'($urandom);
    req.valid = 1'b1;
    req.write = $urandom_range(99) < store_pct;
    req.addr = addr;
    req.wdata = {$urandom, $urandom};
    req.strb = ($urandom_range(9) == 0) ? STRB_W'($urandom) : '1;
  endtask

  // One clock cycle. Everything is sampled and driven at the falling edge, where the
  // design's outputs of the current cycle have settled.
  task automatic cycle();
    @(negedge clk);
    cycles++;
    if (cycles > WatchdogCycles) begin
      $display("tcm_log: watchdog expired");
      $display("tcm_log: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end

    // RESPONSES
    check(rsp.rvalid === load_due, "rvalid");
    if (load_due) begin
      check(rsp.rdata === load_data, $sformatf("load data %h expected %h", rsp.rdata, load_data));
    end
    load_due = 1'b0;
    if (!replay_window && !in_reset) begin
      check(log_high_water === (log_enable && ref_live() >= HighWater), "high water level");
      check(log_full === (log_enable && ref_live() >= LogDepth), "full level");
      check(log_mark === ref_mark, "snapshot mark");
      check(log_seq === ref_next, $sformatf(
            "next sequence %h expected %h mark %h %h", log_seq, ref_next, log_mark, ref_mark));
    end
    if (replay_done) begin
      replay_window = 1'b0;
    end

    // REQUEST
    rst_n = !ctl_reset;
    log_enable = ctl_log_enable;
    if (force_req) begin
      req = forced_req;
      force_req = 1'b0;
    end else if (accepted || !req.valid) begin
      req.valid = 1'b0;
      if (traffic_on && !in_reset && $urandom_range(99) < valid_pct) begin
        new_request();
      end
    end
    tap_hold = ctl_hold || ($urandom_range(99) < hold_pct);
    discard = $urandom_range(999) < discard_pct;
    log_snap = ctl_snap;
    ckpt_commit = ctl_commit;
    replay_req = ctl_replay;
    replay_mark = ctl_mark;

    // ACCEPTANCE
    // Ready is a flop that follows a hold or a replay request of the previous cycle.
    #1;
    accepted = req.valid && rsp.ready;
    kept = accepted && !discard;
    discarded += int'(accepted && discard);
    if (accepted) begin
      check(!held_before, "accepted in the cycle after a hold");
      check(!(replay_window && replay_busy), "accepted during replay");
      check(!(req.write && log_enable && ref_live() >= LogDepth), "store accepted while full");
      check(!in_reset, "accepted in reset");
    end
    if (!held_before && !first_after_reset && !in_reset) begin
      check(rsp.ready === !(log_enable && ref_live() >= LogDepth), $sformatf(
            "ready %b with %0d live entries", rsp.ready, ref_live()));
    end
    if (req.valid && !held_before && !first_after_reset &&
        !(log_enable && ref_live() >= LogDepth)) begin
      offered_cycles++;
      if (!rsp.ready) begin
        stall_cycles++;
      end
    end
    first_after_reset = 1'b0;
    held_before = tap_hold || replay_busy;

    // REFERENCE UPDATE
    last_store = kept && req.write;
    if (kept && req.write) begin
      last_store_addr = req.addr;
      last_store_old  = ref_img[req.addr];
      if (log_enable) begin
        ref_log_addr[ref_next] = req.addr;
        ref_log_data[ref_next] = ref_img[req.addr];
        ref_next = ref_next + 1'b1;
        logged_stores++;
      end
      ref_img[req.addr] = merge(ref_img[req.addr], req.wdata, req.strb);
    end
    if (kept && !req.write) begin
      load_due  = 1'b1;
      load_data = ref_img[req.addr];
    end
    if (!log_enable) begin
      ref_base = ref_next;
    end else if (ctl_commit) begin
      ref_base = ref_mark;
      commit_mark = ref_mark;
      commit_img = snap_img;
      snap_open = 1'b0;
    end
    if (ctl_snap) begin
      ref_mark  = ref_next;
      snap_img  = ref_img;
      snap_open = 1'b1;
    end
    if (ctl_replay) begin
      replay_window = 1'b1;
    end
    if (log_ce) begin
      ce_seen++;
    end
    if (log_ue) begin
      ue_seen++;
    end
    ctl_snap   = 1'b0;
    ctl_commit = 1'b0;
    ctl_replay = 1'b0;
  endtask

  task automatic run(int unsigned count);
    repeat (count) cycle();
  endtask

  // Wait until the tap and the log have drained
  task automatic drain();
    int unsigned guard;
    guard = 0;
    traffic_on = 1'b0;
    while ((req.valid || !tap_idle || load_due) && guard < 100) begin
      cycle();
      guard++;
    end
    cycle();
    check(tap_idle && !req.valid, "drain");
  endtask

  // CHECKPOINT AND ROLLBACK STIMULUS
  // The snapshot is taken at high water or at random, and commits a while later.
  int unsigned commit_wait;

  task automatic checkpoint_stimulus();
    if (!snap_open && (ref_live() >= HighWater || $urandom_range(999) == 0)) begin
      ctl_snap = 1'b1;
      commit_wait = $urandom_range(20, 150);
    end else if (snap_open) begin
      if (commit_wait == 0) begin
        ctl_commit = 1'b1;
      end else begin
        commit_wait--;
      end
    end
  endtask

  // Replay down to a mark
  int unsigned latency;  // cycles from the last replay request to done

  task automatic replay(logic [SEQ_W-1:0] mark, output bit ue);
    int unsigned entries;
    ctl_replay = 1'b1;
    ctl_mark = mark;
    latency = 0;
    ue = 1'b0;
    cycle();
    entries = int'(SEQ_W'(ref_next - mark));
    while (latency < ReplayTimeout) begin
      cycle();
      latency++;
      if (replay_done) begin
        break;
      end
      if (log_ue) begin
        ue = 1'b1;
        break;
      end
    end
    check(latency < ReplayTimeout, "replay finished");
    // The last replay write is on the macro port in the cycle of done.
    if (replay_done) begin
      check(mem_req.we && mem_req.wstrb == '1, "last replay write in the done cycle");
      replay_window = 1'b1;
      cycle();
      replay_window = 1'b0;
    end
    if (!ue) begin
      check(latency <= entries + 7, $sformatf("replay latency %0d for %0d", latency, entries));
    end
  endtask

  // Roll back to the committed checkpoint and compare the TCM with its image
  task automatic rollback(string what);
    bit ue;
    replay(commit_mark, ue);
    check(!ue, {what, ": no log error"});
    ref_undo(commit_mark);
    check(image_diff(ref_img) == 0, {what, ": TCM equals reference"});
    check(image_diff(commit_img) == 0, {what, ": TCM equals checkpoint image"});
    snap_open = 1'b0;
  endtask

  task automatic reset_dut(int unsigned length);
    in_reset   = 1'b1;
    ctl_reset  = 1'b1;
    traffic_on = 1'b0;
    forced_req = '0;
    force_req  = 1'b1;
    // A store accepted in the cycle before rst_n is lost with the pipeline.
    if (last_store) begin
      ref_img[last_store_addr] = last_store_old;
    end
    run(length);
    replay_window = 1'b0;
    load_due = 1'b0;
    ctl_reset = 1'b0;
    cycle();
    in_reset = 1'b0;
    ref_next = '0;
    ref_base = '0;
    ref_mark = '0;
    commit_mark = '0;
    commit_img = ref_img;
    snap_open = 1'b0;
    first_after_reset = 1'b1;
  endtask

  // Fill the log with back-to-back stores until it holds a number of live entries
  task automatic fill(int unsigned live);
    int unsigned saved_store;
    int unsigned saved_valid;
    saved_store = store_pct;
    saved_valid = valid_pct;
    store_pct   = 100;
    valid_pct   = 100;
    traffic_on  = 1'b1;
    while (ref_live() < live) begin
      cycle();
    end
    traffic_on = 1'b0;
    store_pct  = saved_store;
    valid_pct  = saved_valid;
  endtask

  // SCENARIOS
  task automatic random_phase(int unsigned length, int unsigned stores, bit rollbacks);
    store_pct  = stores;
    traffic_on = 1'b1;
    for (int unsigned i = 0; i < length; i++) begin
      checkpoint_stimulus();
      cycle();
      if (rollbacks && !snap_open && $urandom_range(2999) == 0) begin
        rollback("random rollback");
        traffic_on = 1'b1;
      end
    end
    drain();
    check(image_diff(ref_img) == 0, "random phase image");
  endtask

  task automatic commit_now();
    ctl_snap = 1'b1;
    cycle();
    ctl_commit = 1'b1;
    cycle();
  endtask

  // A store, then the snapshot in the same cycle or one to three cycles later
  task automatic snapshot_offsets();
    bit ue;
    // verilator lint_off UNUSEDSIGNAL
    logic [DATA_W-1:0] saved_img[TcmDepth];
    // verilator lint_on UNUSEDSIGNAL
    logic [SEQ_W-1:0] saved_mark;
    for (int k = 0; k <= 3; k++) begin
      for (int pattern = 0; pattern < 2; pattern++) begin
        drain();
        commit_now();
        // a store accepted in cycle t
        forced_req.valid = 1'b1;
        forced_req.write = 1'b1;
        forced_req.addr = hot_addr[0];
        forced_req.wdata = {$urandom, $urandom};
        forced_req.strb = '1;
        force_req = 1'b1;
        if (k == 0) begin
          ctl_snap = 1'b1;
        end
        traffic_on = pattern == 1;
        valid_pct  = 100;
        store_pct  = 100;
        near_pct   = 100;
        cycle();
        check(accepted, "directed store accepted");
        for (int j = 1; j <= k; j++) begin
          if (j == k) begin
            ctl_snap = 1'b1;
          end
          cycle();
        end
        saved_img  = snap_img;
        saved_mark = ref_mark;
        traffic_on = 1'b1;
        run(20);
        traffic_on = 1'b0;
        replay(saved_mark, ue);
        ref_undo(saved_mark);
        check(!ue, "snapshot offset replay");
        check(image_diff(saved_img) == 0, $sformatf(
              "snapshot %0d cycles after a store, pattern %0d", k, pattern));
      end
    end
    valid_pct = 60;
    near_pct  = 30;
  endtask

  // Replay to mark B, then continue to the lower mark A, once after B and once during it
  task automatic lower_mark();
    bit ue;
    // verilator lint_off UNUSEDSIGNAL
    logic [DATA_W-1:0] image_a[TcmDepth];
    logic [DATA_W-1:0] image_b[TcmDepth];
    // verilator lint_on UNUSEDSIGNAL
    logic [SEQ_W-1:0] mark_a;
    logic [SEQ_W-1:0] mark_b;
    for (int during = 0; during < 2; during++) begin
      drain();
      commit_now();
      traffic_on = 1'b1;
      run(200);
      ctl_snap = 1'b1;
      cycle();
      image_a = snap_img;
      mark_a  = ref_mark;
      run(300);
      ctl_snap = 1'b1;
      cycle();
      image_b = snap_img;
      mark_b  = ref_mark;
      run(300);
      traffic_on = 1'b0;
      if (during == 0) begin
        replay(mark_b, ue);
        ref_undo(mark_b);
        check(!ue && image_diff(image_b) == 0, "replay to the upper mark");
        replay(mark_a, ue);
        ref_undo(mark_a);
        check(!ue && image_diff(image_a) == 0, "replay continued to the lower mark");
      end else begin
        ctl_replay = 1'b1;
        ctl_mark = mark_b;
        replay_window = 1'b1;
        run(40);
        replay(mark_a, ue);
        ref_undo(mark_a);
        check(!ue && image_diff(image_a) == 0, "lower mark given during a replay");
      end
      check(log_seq == mark_a, "next sequence ends at the mark");
    end
  endtask

  // 1,023 live entries with two stores in flight, then a full-log replay
  task automatic full_log();
    bit ue;
    logic [LOG_WORD_W-1:0] base_word;
    drain();
    commit_now();
    fill(LogDepth - 1);
    base_word  = u_log.u_ram.mem[ref_base[$clog2(LogDepth)-1:0]];
    valid_pct  = 100;
    store_pct  = 100;
    traffic_on = 1'b1;
    run(30);
    check(ref_live() == LogDepth, "log holds exactly 1,024 entries");
    check(!rsp.ready, "store stalls at 1,024 live entries");
    traffic_on = 1'b0;
    forced_req = '0;
    force_req  = 1'b1;
    drain();
    check(ref_live() == LogDepth, "no store past the limit");
    check(u_log.u_ram.mem[ref_base[$clog2(LogDepth)-1:0]] == base_word,
          "base entry not overwritten");
    replay(commit_mark, ue);
    $display("tcm_log: full-log replay of %0d entries took %0d cycles from request to done",
             LogDepth, latency);
    ref_undo(commit_mark);
    check(!ue, "full-log replay without error");
    check(image_diff(commit_img) == 0, "full-log replay equals checkpoint image");
    check(image_diff(ref_img) == 0, "full-log replay equals reference");
  endtask

  // SECDED errors in every field of a stored entry
  task automatic secded_errors();
    bit ue;
    int unsigned field_lsb[4];
    int unsigned field_w[4];
    string field_name[4];
    logic [SEQ_W-1:0] victim;
    int unsigned index;
    // Only the low bits index a log word.
    // verilator lint_off UNUSEDSIGNAL
    int unsigned first_bit;
    int unsigned second_bit;
    // verilator lint_on UNUSEDSIGNAL
    int unsigned ce_before;
    int unsigned live;
    field_lsb = '{DataLsb, AddrLsb, SeqLsb, CheckLsb};
    field_w = '{DATA_W, TCM_AW, SEQ_W, LOG_CHECK_W};
    field_name = '{"data", "address", "sequence", "check"};
    for (int field = 0; field < 4; field++) begin
      for (int errors = 1; errors <= 2; errors++) begin
        drain();
        commit_now();
        fill(40);
        drain();
        live = ref_live();
        victim = SEQ_W'($urandom_range(live - 1));
        index = int'(SEQ_W'(ref_base + victim)) % LogDepth;
        first_bit = field_lsb[field] + $urandom_range(field_w[field] - 1);
        second_bit = field_lsb[field] + (first_bit - field_lsb[field] + 1 +
                                         $urandom_range(field_w[field] - 2)) % field_w[field];
        u_log.u_ram.mem[index][first_bit] = ~u_log.u_ram.mem[index][first_bit];
        if (errors == 2) begin
          u_log.u_ram.mem[index][second_bit] = ~u_log.u_ram.mem[index][second_bit];
        end
        ce_before = ce_seen;
        replay(commit_mark, ue);
        if (errors == 1) begin
          ref_undo(commit_mark);
          run(2);
          check(!ue, {"single error in ", field_name[field], " corrected"});
          check(ce_seen == ce_before + 1, {"single error in ", field_name[field], " reported"});
          check(image_diff(commit_img) == 0, {"single error in ", field_name[field], " image"});
        end else begin
          check(ue, {"double error in ", field_name[field], " stops the replay"});
          check(!replay_busy, "replay stopped");
          ref_undo(SEQ_W'(ref_base + victim + 1'b1));
          check(image_diff(ref_img) == 0, {"double error in ", field_name[field], " partial undo"});
          reset_dut(3);
        end
      end
    end

    // A valid word from another index carries the wrong sequence
    drain();
    commit_now();
    fill(40);
    drain();
    victim = 17;
    index = int'(SEQ_W'(ref_base + victim)) % LogDepth;
    u_log.u_ram.mem[index] = u_log.u_ram.mem[(index+3)%LogDepth];
    replay(commit_mark, ue);
    check(ue, "entry out of sequence stops the replay");
    ref_undo(SEQ_W'(ref_base + victim + 1'b1));
    check(image_diff(ref_img) == 0, "out-of-sequence partial undo");
    reset_dut(3);

    // A mark below base is refused
    drain();
    commit_now();
    fill(10);
    drain();
    replay(SEQ_W'(ref_base - 1), ue);
    check(ue, "mark below base refused");
    check(image_diff(ref_img) == 0, "refused replay leaves the TCM alone");
    reset_dut(3);
  endtask

  // Reset in the middle of a replay, and an access in the first cycle after it
  task automatic reset_in_replay();
    int unsigned delay;
    int unsigned live;
    int unsigned undone;
    bit found;
    logic [SEQ_W-1:0] top;
    for (int round = 0; round < 4; round++) begin
      drain();
      commit_now();
      fill(200 + 100 * round);
      drain();
      live = ref_live();
      top = ref_next;
      delay = (round == 0) ? 0 : $urandom_range(live + 4);
      ctl_replay = 1'b1;
      ctl_mark = commit_mark;
      cycle();
      run(delay);
      reset_dut(2 + round);

      // Some newest entries are undone and every other word is unchanged
      found  = 1'b0;
      undone = 0;
      for (int j = 0; j <= live; j++) begin
        if (image_diff_quiet() == 0) begin
          found  = 1'b1;
          undone = j;
          break;
        end
        if (j < live) begin
          top = top - 1'b1;
          ref_img[ref_log_addr[top]] = ref_log_data[top];
        end
      end
      check(found, $sformatf("reset after %0d replay cycles leaves a clean partial undo", delay));
      $display("tcm_log: reset %0d cycles into a replay of %0d entries, %0d undone", delay, live,
               undone);
      ref_img = tcm;
      commit_img = tcm;

      // Access in the first cycle after reset
      forced_req.valid = 1'b1;
      forced_req.write = 1'b1;
      forced_req.addr = hot_addr[1];
      forced_req.wdata = {$urandom, $urandom};
      forced_req.strb = '1;
      force_req = 1'b1;
      traffic_on = 1'b0;
      cycle();
      while (!accepted) begin
        cycle();
      end
      forced_req.write = 1'b0;
      force_req = 1'b1;
      cycle();
      check(accepted, "load back to back after the first store");
      drain();
      check(image_diff(ref_img) == 0, "store after reset");
    end
  endtask

  function automatic int unsigned image_diff_quiet();
    int unsigned count;
    count = 0;
    for (int i = 0; i < TcmDepth; i++) begin
      if (tcm[i] !== ref_img[i]) begin
        count++;
      end
    end
    return count;
  endfunction

  // Present one request from the next cycle on until it is accepted
  task automatic issue(bit write, logic [TCM_AW-1:0] addr, logic [STRB_W-1:0] strb);
    forced_req.valid = 1'b1;
    forced_req.write = write;
    forced_req.addr  = addr;
    forced_req.wdata = {$urandom, $urandom};
    forced_req.strb  = strb;
    do begin
      force_req = 1'b1;
      checkpoint_stimulus();
      cycle();
    end while (!accepted);
  endtask

  task automatic idle();
    forced_req = '0;
    force_req  = 1'b1;
    checkpoint_stimulus();
    cycle();
  endtask

  // Loads and stores right after a store to the same doubleword, for every pair of store
  // strobes, back to back and one cycle apart, then a rollback over all of them
  task automatic forward_cases();
    logic [TCM_AW-1:0] addr;
    logic [TCM_AW-1:0] other;
    int unsigned collisions_before;
    drain();
    commit_now();
    collisions_before = collisions;
    traffic_on = 1'b0;
    for (int first = 0; first < 2 ** STRB_W; first++) begin
      for (int second = 0; second < 2 ** STRB_W; second++) begin
        addr  = hot_addr[(first+second)%4];
        other = hot_addr[(first+second+1)%4];
        case ((first * 7 + second) % 4)
          // store, store, load, back to back
          0: begin
            issue(1'b1, addr, STRB_W'(first));
            issue(1'b1, addr, STRB_W'(second));
            issue(1'b0, addr, '1);
          end
          // store, load, store, load, back to back
          1: begin
            issue(1'b1, addr, STRB_W'(first));
            issue(1'b0, addr, '1);
            issue(1'b1, addr, STRB_W'(second));
            issue(1'b0, addr, '1);
          end
          // store, other store, store, load one apart
          2: begin
            issue(1'b1, addr, STRB_W'(first));
            issue(1'b1, other, STRB_W'(second));
            issue(1'b1, addr, STRB_W'(second));
            idle();
            issue(1'b0, addr, '1);
          end
          // store, idle, store, load
          default: begin
            issue(1'b1, addr, STRB_W'(first));
            idle();
            issue(1'b1, addr, STRB_W'(second));
            issue(1'b0, addr, '1);
          end
        endcase
      end
      if (first % 64 == 63) begin
        drain();
        check(image_diff(ref_img) == 0, "image after forwarding cases");
        rollback("rollback over forwarding cases");
        commit_now();
      end
    end
    drain();
    $display("tcm_log: %0d same-cycle read and write collisions in the forwarding cases",
             collisions - collisions_before);
    check(collisions - collisions_before > 2 ** (2 * STRB_W), "forwarding cases collided");
  endtask

  // Split mode passes stores unlogged and starts the log empty
  task automatic split_mode();
    drain();
    ctl_log_enable = 1'b0;
    traffic_on = 1'b1;
    store_pct = 50;
    run(3000);
    check(ref_live() == 0, "log empty in split mode");
    drain();
    check(image_diff(ref_img) == 0, "split mode image");
    ctl_log_enable = 1'b1;
    cycle();
    commit_now();
    traffic_on = 1'b1;
    run(400);
    drain();
    rollback("rollback after split mode");
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tcm_log: seed %0d", seed);

    for (int i = 0; i < TcmDepth; i++) begin
      tcm[i] = {$urandom, $urandom};
      ref_img[i] = tcm[i];
    end
    for (int i = 0; i < 4; i++) begin
      hot_addr[i] = TCM_AW'($urandom);
    end
    passed = 0;
    failed = 0;
    cycles = 0;
    req = '0;
    tap_hold = 1'b0;
    log_enable = 1'b1;
    ctl_log_enable = 1'b1;
    ctl_reset = 1'b0;
    force_req = 1'b0;
    forced_req = '0;
    log_snap = 1'b0;
    ckpt_commit = 1'b0;
    replay_req = 1'b0;
    replay_mark = '0;
    ctl_hold = 1'b0;
    valid_pct = 60;
    near_pct = 30;
    hold_pct = 0;
    traffic_on = 1'b0;
    accepted = 1'b0;
    discard = 1'b0;
    discard_pct = 0;
    discarded = 0;
    stall_cycles = 0;
    offered_cycles = 0;
    logged_stores = 0;
    rst_n = 1'b0;
    reset_dut(4);

    // Logging stall on a 30 % store stream with checkpoints at high water
    valid_pct = 100;
    random_phase(30000, 30, 1'b0);
    $display("tcm_log: logging stall %0d of %0d offered cycles on a 30%% store stream",
             stall_cycles, offered_cycles);
    check(stall_cycles == 0, "no logging stall at 30 % stores");

    // Random traffic with holds and rollbacks
    valid_pct = 60;
    hold_pct = 5;
    discard_pct = 20;
    random_phase(20000, 30, 1'b1);
    random_phase(20000, 100, 1'b1);
    discard_pct = 0;
    check(discarded > 100, "handshakes discarded");
    hold_pct  = 0;
    valid_pct = 100;
    random_phase(60000, 100, 1'b1);
    check(logged_stores > longint'(SeqSpace) + longint'(LogDepth), "sequence number wrapped");
    valid_pct = 60;
    snapshot_offsets();
    forward_cases();
    lower_mark();
    full_log();
    secded_errors();
    reset_in_replay();
    split_mode();

    // Reset under back-to-back traffic
    for (int round = 0; round < 8; round++) begin
      valid_pct  = 100;
      store_pct  = (round % 2 == 0) ? 100 : 50;
      traffic_on = 1'b1;
      run($urandom_range(50, 400));
      reset_dut(1 + round % 3);
      check(image_diff(ref_img) == 0, "image after reset under traffic");
      commit_now();
      traffic_on = 1'b1;
      run(300);
      rollback("rollback after reset under traffic");
    end
    valid_pct = 80;
    random_phase(10000, 50, 1'b1);
    drain();
    rollback("final rollback");

    $display("tcm_log: %0d logged stores, %0d corrected, %0d uncorrectable events", logged_stores,
             ce_seen, ue_seen);
    $display("tcm_log: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tcm_log failed");
    end
    $finish;
  end

endmodule
