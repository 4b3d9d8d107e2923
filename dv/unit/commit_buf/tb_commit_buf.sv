// Unit testbench of the output commit buffer and the CAN register bridge.
// Lint reports the members of the transaction classes as unused, the clocked model
// process updates its own variables with blocking assignments on purpose, and the
// classes live in this file.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off BLKSEQ
// verilator lint_off DECLFILENAME
// verilator lint_off PROCASSINIT
module tb_commit_buf;
  import flm_pkg::*;

  localparam longint unsigned Watchdog = 400000;
  localparam logic [31:0] MemBase = 32'h1000_0000;
  localparam logic [31:0] SeBase = 32'h5000_0000;
  localparam logic [31:0] SeMask = 32'hFFFF_F000;
  localparam logic [31:0] CanBase = 32'h4001_0000;
  localparam int unsigned Writes = FLM_CFG_DEFAULT.cb_writes;
  localparam int unsigned MaxBurst = FLM_CFG_DEFAULT.cb_max_burst;
  localparam int unsigned BeatWords = FLM_CFG_DEFAULT.cb_beats;
  localparam int unsigned BeatWordW = 80;  // {check, strb, data}

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  flm_mode_e mode;
  flm_regcfg_t cfg;
  logic snap_req;
  logic halt = 1'b0;
  logic log_snap;
  logic ckpt_commit;
  logic [31:0] ckpt_commit_seq;
  logic rb_start;
  logic rb_done;
  logic [31:0] rb_restored_seq;
  logic fatal;
  logic fatal_seen;
  logic mismatch;
  logic half_rst_next;
  axi_req_t main_req;
  axi_rsp_t main_rsp;
  axi_req_t bus_req;
  axi_rsp_t bus_rsp;
  can_reg_req_t can_req;
  can_reg_rsp_t can_rsp;
  logic cb_ckpt_req;
  logic cb_bus_err;
  logic irq_mask;
  logic cb_ce;
  logic cb_cmd_ce;
  logic cb_ue;
  logic cb_se_replay;

  flm_commit_buf u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .mode_i           (mode),
    .cfg_i            (cfg),
    .snap_req_i       (snap_req),
    .halt_i           (halt),
    .log_snap_i       (log_snap),
    .ckpt_commit_i    (ckpt_commit),
    .ckpt_commit_seq_i(ckpt_commit_seq),
    .rb_start_i       (rb_start),
    .rb_done_i        (rb_done),
    .rb_restored_seq_i(rb_restored_seq),
    .fatal_i          (fatal),
    .fatal_seen_i     (fatal_seen),
    .mismatch_i       (mismatch),
    .half_rst_next_i  (half_rst_next),
    .main_axi_req_i   (main_req),
    .main_axi_rsp_o   (main_rsp),
    .axi_req_o        (bus_req),
    .axi_rsp_i        (bus_rsp),
    .main_can_reg_o   (can_req),
    .main_can_reg_i   (can_rsp),
    .cb_ckpt_req_o    (cb_ckpt_req),
    .cb_bus_err_o     (cb_bus_err),
    .cb_ce_o          (cb_ce),
    .cb_cmd_ce_o      (cb_cmd_ce),
    .cb_ue_o          (cb_ue),
    .cb_se_replay_o   (cb_se_replay),
    .irq_mask_o       (irq_mask)
  );

  // TRANSACTIONS
  class Wr;
    int uid;
    bit [3:0] id;
    bit [31:0] addr;
    int len;
    bit [63:0] data[];
    bit [7:0] strb[];
    bit long_burst;
    bit can;
    int interval;
    longint aw_cycle;
    longint done_cycle;
    bit committed;
    int w_sent;
    int w_seen;
    bit w_ahead;
    int aw_delay;
    bit bus_b;
    bit [1:0] bus_resp;
    bit can_done;  // every CAN register access made
    longint rel_cycle;
    int base_word;  // first beat RAM word
    int flips[];  // bits flipped in each stored beat
    bit [BeatWordW-1:0] flip_mask[];
    int ue_beat;  // first beat with two flips, -1 if none
    bit [3:0] qos;
    bit [2:0] prot;
    bit [3:0] cache;
    int seq;  // acceptance order
    int entry;  // command entry
    int cmd_seen;  // flipped command bits that the check sees
    int page_flips;  // flips applied to the stored page bits
    int plan_bits[$];  // command bits flipped in the cycle after acceptance
    int load_bit;  // command bit flipped in the acceptance cycle, -1 if none
    bit held;  // accepted in a lockstep mode, so its command and beats are checked
    longint may_leave;  // R, the first cycle in which it may leave
    longint take;  // cycle in which its command is taken, -1 before
    int beats_read;
  endclass

  class Rd;
    int uid;
    bit [3:0] id;
    bit [31:0] addr;
    int len;
    bit [63:0] expect_data[];
    bit check;
    bit se;
    bit can;
    bit presented;
    bit replay;  // answered from the read record
    int beat;
    longint acc_cycle;  // -1 until accepted
    bit snap_seen;  // a snapshot came while it was presented
    bit snap_committed;  // and that checkpoint has committed
  endclass

  // SCOREBOARD
  int errors = 0;
  int passed = 0;
  int failed = 0;
  longint unsigned cycle = 0;
  int uid_next = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  function automatic bit in_can(bit [31:0] addr);
    return addr[31:16] == CanBase[31:16];
  endfunction

  function automatic bit in_se(bit [31:0] addr);
    return (addr & SeMask) == (SeBase & SeMask);
  endfunction

  function automatic bit [63:0] init_word(bit [31:0] addr);
    return {addr ^ 32'hA5A5_0F0F, ~addr};
  endfunction

  function automatic bit [63:0] can_word(bit [11:0] addr);
    return {52'hCAB0_0000_0000_0, addr};
  endfunction

  bit [63:0] bus_mem[bit [31:0]];
  bit [63:0] arch_mem[bit [31:0]];
  int device_reads = 0;
  int can_writes = 0;
  int stat_released = 0;
  int stat_read_beats = 0;
  int stat_read_all = 0;
  int stat_snap_accept = 0;
  int stat_snap_wait = 0;  // AW presented and not taken in a snap_ack cycle
  int stat_start_hs = 0;  // handshakes of the main in a rollback start cycle
  int bus_reads_owed = 0;  // reads accepted from the main that must reach the bus
  bit seen_full = 1'b0;  // AW stalled for room with a checkpoint requested
  int stat_main_b = 0;
  int stat_bus_err = 0;
  longint unsigned bus_err_owed[$];

  // Held beat and command checks: results seen, and the cycles in which they are owed
  int ce_seen = 0;
  int ce_expected = 0;
  int ue_seen = 0;
  int ue_expected = 0;
  int cmd_ce_seen = 0;
  int cmd_ce_expected = 0;
  bit ue_since_reset = 1'b0;
  longint ce_cycles[$];
  longint ue_cycles[$];
  longint cmd_ce_cycles[$];
  longint ce_owed[$];
  longint ue_owed[$];
  longint cmd_ce_owed[$];

  // Command entries in release order
  Wr cmd_list[$];  // accepted writes, error bursts included, until they leave or are dropped
  int entry_alloc = 0;
  int seq_next = 0;

  function automatic bit [63:0] mem_read(ref bit [63:0] mem[bit [31:0]], input bit [31:0] addr);
    bit [31:0] key = {addr[31:3], 3'b0};
    return mem.exists(key) ? mem[key] : init_word(key);
  endfunction

  function automatic void mem_write(ref bit [63:0] mem[bit [31:0]], input bit [31:0] addr,
                                    input bit [63:0] data, input bit [7:0] strb);
    bit [31:0] key = {addr[31:3], 3'b0};
    bit [63:0] word = mem.exists(key) ? mem[key] : init_word(key);
    for (int b = 0; b < 8; b++) if (strb[b]) word[b*8+:8] = data[b*8+:8];
    mem[key] = word;
  endfunction

  // Expected order of writes leaving the buffer, oldest first, committed or not
  Wr exp_release[$];
  // Writes on the bus whose W beats are still coming
  Wr bus_w_list[$];
  // Writes waiting for their B at the main, in acceptance order
  Wr exp_b[$];
  // Released writes waiting for their bus B
  Wr bus_b_wait[$];
  // Outstanding reads of the main per ID
  Rd rd_out[16][$];

  int cur_interval = 0;
  int snapped_interval = -1;
  int committed_interval = -1;
  int committed_seq = 0;
  int beats_owed = 0;

  // STIMULUS KNOBS
  int p_aw = 30;
  int p_ar = 20;
  int p_bready = 80;
  int p_rready = 80;
  int p_awready = 80;
  int p_wready = 80;
  int p_arready = 80;
  int p_bresp_err = 0;
  int b_delay_max = 6;
  int r_delay_max = 6;
  int gen_enable = 0;
  int can_share = 0;
  int id_max = 3;
  int len_max = 3;
  int long_share = 0;
  bit ckpt_auto = 1'b1;
  int ckpt_timer = 60;
  int stream_min = 4;
  int stream_max = 30;
  bit hold_ar_ready = 1'b0;
  bit hold_aw_ready = 1'b0;
  bit hold_r = 1'b0;
  bit [15:0] hold_b_ids = '0;  // bus B of these IDs held back
  int p_flip = 0;  // share of beats stored with one flipped bit
  int p_cmd_flip = 0;  // share of commands with one flipped bit before and after the take
  int p_ue = 0;  // share of writes with one uncorrectable beat
  bit w_ready_free = 1'b0;  // bus W ready in every cycle

  // MAIN MASTER
  Wr aw_todo[$];
  Wr w_todo[$];
  Rd ar_todo[$];
  bit master_reset = 1'b0;
  bit w_pause = 1'b0;  // no new W beat is presented

  function automatic Wr new_write(bit [31:0] addr, int len, bit [3:0] id);
    Wr w = new();
    w.uid = uid_next++;
    w.id = id;
    w.addr = addr;
    w.len = len;
    w.data = new[len + 1];
    w.strb = new[len + 1];
    w.flips = new[len + 1];
    w.flip_mask = new[len + 1];
    w.ue_beat = -1;
    foreach (w.data[i]) begin
      w.data[i] = {$urandom(), $urandom()};
      w.strb[i] = ($urandom_range(0, 3) == 0) ? 8'($urandom()) : 8'hFF;
      w.flips[i] = 0;
      w.flip_mask[i] = '0;
    end
    w.long_burst = len >= MaxBurst;
    if (p_flip != 0 && !w.long_burst) begin
      foreach (w.data[i]) if (chance(p_flip)) set_flip(w, i, 1);
    end
    if (p_ue != 0 && !w.long_burst && chance(p_ue)) set_flip(w, pick(0, len), 2);
    w.can = in_can(addr);
    w.qos = 4'($urandom());
    w.prot = 3'($urandom());
    w.cache = 4'($urandom());
    w.entry = -1;
    w.cmd_seen = 0;
    w.page_flips = 0;
    w.load_bit = -1;
    w.may_leave = -1;
    w.take = -1;
    w.aw_delay = $urandom_range(0, 3) == 0 ? $urandom_range(1, 6) : 0;
    return w;
  endfunction

  function automatic Rd new_read(bit [31:0] addr, int len, bit [3:0] id);
    Rd r = new();
    r.uid = uid_next++;
    r.id = id;
    r.addr = addr;
    r.len = len;
    r.se = in_se(addr) && mode == MODE_ROLLBACK;
    r.can = in_can(addr);
    r.expect_data = new[len + 1];
    r.acc_cycle = -1;
    return r;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Marks a beat to be stored with nbits distinct flipped bits, check bits included.
  function automatic void set_flip(Wr w, int beat, int nbits);
    bit [BeatWordW-1:0] mask = '0;
    while ($countones(mask) < nbits) mask[$urandom_range(0, BeatWordW-1)] = 1'b1;
    w.flips[beat] = nbits;
    w.flip_mask[beat] = mask;
    if (nbits == 2 && (w.ue_beat < 0 || beat < w.ue_beat)) w.ue_beat = beat;
  endfunction

  // Flips bit b of a write's stored command word in cycle at, between the clock edges. Bits
  // 37 to 56 hold the page that the page rule compares without a decode.
  localparam int unsigned PageLowBit = 37;
  localparam int unsigned PageHighBit = 56;
  int cflip_entry[$];
  int cflip_bit[$];
  longint unsigned cflip_at[$];

  function automatic void flip_cmd(Wr w, int b, longint unsigned at, bit seen);
    cflip_entry.push_back(w.entry);
    cflip_bit.push_back(b);
    cflip_at.push_back(at);
    if (seen) w.cmd_seen++;
    if (b >= PageLowBit && b <= PageHighBit) w.page_flips++;
  endfunction

  function automatic int pick(int low, int high);
    return int'($urandom_range(low, high));
  endfunction

  function automatic bit [31:0] can_addr();
    return CanBase + 32'(pick(0, 63) * 8);
  endfunction

  function automatic bit [31:0] rand_addr(int len, int pages = 4);
    int page = $urandom_range(0, pages - 1);
    int slot = $urandom_range(0, 15 - (len > 15 ? 15 : len));
    return MemBase + page * 4096 + slot * 8;
  endfunction

  function automatic void push_write(Wr w);
    aw_todo.push_back(w);
    w_todo.push_back(w);
  endfunction

  function automatic void push_read(Rd r);
    ar_todo.push_back(r);
  endfunction

  function automatic void random_traffic();
    if (gen_enable == 0 || master_reset) return;
    if (aw_todo.size() < 4 && $urandom_range(0, 99) < p_aw) begin
      int len = chance(long_share) ? pick(MaxBurst, MaxBurst + 3) : pick(0, len_max);
      bit [31:0] addr = chance(can_share) ? can_addr() : rand_addr(len);
      push_write(new_write(addr, len, 4'($urandom_range(0, id_max))));
    end
    if (ar_todo.size() < 4 && $urandom_range(0, 99) < p_ar) begin
      int len = pick(0, len_max);
      bit [31:0] addr = chance(can_share) ? can_addr() : rand_addr(len, 8);
      push_read(new_read(addr, len, 4'($urandom_range(0, id_max))));
    end
  endfunction

  // Drive the next AW, W and AR of the main once the previous one has been taken.
  function automatic void drive_main(bit aw_hs, bit w_hs, bit ar_hs);
    random_traffic();
    if (aw_hs || !main_req.aw_valid) begin
      main_req.aw_valid <= 1'b0;
      if (aw_todo.size() != 0) begin
        if (aw_todo[0].aw_delay > 0) begin
          aw_todo[0].aw_delay--;
        end else begin
          main_req.aw_valid <= 1'b1;
          main_req.aw.id <= aw_todo[0].id;
          main_req.aw.addr <= aw_todo[0].addr;
          main_req.aw.len <= 8'(aw_todo[0].len);
          main_req.aw.size <= 3'd3;
          main_req.aw.burst <= AXI_BURST_INCR;
          main_req.aw.lock <= 1'b0;
          main_req.aw.cache <= aw_todo[0].cache;
          main_req.aw.prot <= aw_todo[0].prot;
          main_req.aw.qos <= aw_todo[0].qos;
        end
      end
    end
    if (w_hs || !main_req.w_valid) begin
      main_req.w_valid <= 1'b0;
      if (w_todo.size() != 0 && !w_pause && chance(75)) begin
        main_req.w_valid <= 1'b1;
        main_req.w.data  <= w_todo[0].data[w_todo[0].w_sent];
        main_req.w.strb  <= w_todo[0].strb[w_todo[0].w_sent];
        main_req.w.last  <= w_todo[0].w_sent == w_todo[0].len;
      end
    end
    if (ar_hs || !main_req.ar_valid) begin
      main_req.ar_valid <= 1'b0;
      if (ar_todo.size() != 0) begin
        main_req.ar_valid <= 1'b1;
        main_req.ar.id <= ar_todo[0].id;
        main_req.ar.addr <= ar_todo[0].addr;
        main_req.ar.len <= 8'(ar_todo[0].len);
        main_req.ar.size <= 3'd3;
        main_req.ar.burst <= AXI_BURST_INCR;
        main_req.ar.lock <= 1'b0;
        main_req.ar.cache <= 4'd2;
        main_req.ar.prot <= 3'd0;
        main_req.ar.qos <= 4'd0;
        if (!ar_todo[0].presented) snapshot_read(ar_todo[0]);
      end
    end
    main_req.b_ready <= chance(p_bready);
    main_req.r_ready <= chance(p_rready);
  endfunction

  function automatic void snapshot_read(Rd r);
    r.presented = 1'b1;
    // device data in the window, in every mode
    r.check = !r.se && !in_se(r.addr);
    for (int b = 0; b <= r.len; b++) begin
      bit [31:0] a = r.addr + 32'(b * 8);
      r.expect_data[b] = r.can ? can_word(a[11:0]) : mem_read(arch_mem, a);
    end
    // In split mode a read may pass a held write of its own address.
    if (mode == MODE_SPLIT) begin
      foreach (exp_b[i]) begin
        if (overlap(exp_b[i], r)) r.check = 1'b0;
      end
    end
  endfunction

  // A write accepted after a read was shown makes that read's data undefined.
  function automatic bit overlap(Wr w, Rd r);
    return w.addr < r.addr + 32'((r.len + 1) * 8) && r.addr < w.addr + 32'((w.len + 1) * 8);
  endfunction

  function automatic void dirty_reads(Wr w);
    foreach (ar_todo[i]) if (overlap(w, ar_todo[i])) ar_todo[i].check = 1'b0;
    for (int id = 0; id < 16; id++) begin
      foreach (rd_out[id][i]) if (overlap(w, rd_out[id][i])) rd_out[id][i].check = 1'b0;
    end
  endfunction

  function automatic void apply_arch(Wr w);
    if (w.long_burst || w.can) return;
    for (int b = 0; b <= w.len; b++) mem_write(arch_mem, w.addr + 32'(b * 8), w.data[b], w.strb[b]);
  endfunction

  // A write holds its page from its AW acceptance until its bus B, or until its last
  // access to the CAN copies.
  function automatic bit page_held(bit [31:0] addr);
    // The stored page has a parity bit, so one flipped page bit still holds the page. An
    // even number of flips passes the parity check and may let a read pass.
    foreach (exp_release[i])
    if (!page_blind(exp_release[i]) && exp_release[i].addr[31:12] == addr[31:12]) return 1'b1;
    foreach (bus_b_wait[i])
    if (!page_blind(bus_b_wait[i]) && bus_b_wait[i].addr[31:12] == addr[31:12]) return 1'b1;
    return can_cur != null && can_cur.addr[31:12] == addr[31:12];
  endfunction

  function automatic bit page_blind(Wr w);
    return w.page_flips != 0 && w.page_flips % 2 == 0;
  endfunction

  // A read that passes a write whose page flips cancel in the parity can see the data from
  // before that write.
  function automatic void blind_reads(Rd r);
    foreach (exp_release[i])
    if (page_blind(exp_release[i]) && overlap(exp_release[i], r)) r.check = 1'b0;
    foreach (bus_b_wait[i])
    if (page_blind(bus_b_wait[i]) && overlap(bus_b_wait[i], r)) r.check = 1'b0;
  endfunction

  // MAIN SIDE MONITOR
  Wr w_active[$];  // accepted AWs whose beats are still owed

  // Beat RAM words in the order the specification gives, and the upsets that are
  // applied to them once written
  int word_alloc = 0;
  int flip_word_q[$];
  bit [BeatWordW-1:0] flip_mask_q[$];

  function automatic void main_monitor();
    // A handshake in the cycle in which a rollback or a fatal fault starts is discarded.
    bit start = rb_start || fatal || fatal_seen || (mismatch && mode == MODE_FAIL_SILENT);
    bit aw_hs = main_req.aw_valid && main_rsp.aw_ready && !start;
    bit w_hs = main_req.w_valid && main_rsp.w_ready && !start;
    bit ar_hs = main_req.ar_valid && main_rsp.ar_ready && !start;
    if (main_req.aw_valid && !main_rsp.aw_ready && cb_ckpt_req) seen_full = 1'b1;
    if (log_snap && main_req.aw_valid && !aw_hs) stat_snap_wait++;
    if ((aw_hs || ar_hs) && snap_req) fail("AW or AR accepted while snap_req is 1");
    if (main_req.ar_valid && log_snap && ar_todo.size() != 0) ar_todo[0].snap_seen = 1'b1;
    if (main_req.ar_valid && m_pending && in_se(main_req.ar.addr) && !ar_is_record())
      m_replay_bad = 1'b1;
    if (ar_hs && page_held(main_req.ar.addr))
      fail($sformatf("read of %h accepted while a write holds its page", main_req.ar.addr));
    if (aw_hs) begin
      Wr w = aw_todo.pop_front();
      // Split mode has no burst limit, and its beats pass by the beat RAM unchecked.
      w.long_burst = w.len >= MaxBurst && mode != MODE_SPLIT;
      if (mode == MODE_SPLIT) begin
        foreach (w.flips[i]) w.flips[i] = 0;
        w.ue_beat = -1;
      end
      w.interval = cur_interval;
      w.aw_cycle = longint'(cycle);
      if (log_snap) stat_snap_accept++;
      w.committed = mode == MODE_SPLIT;
      w.done_cycle = -1;
      w.seq = seq_next++;
      w.held = mode != MODE_SPLIT;
      if (w.held) held_q.push_back(w);
      w.entry = entry_alloc;
      entry_alloc = (entry_alloc + 1) % Writes;
      cmd_list.push_back(w);
      // A flip in the cycle after acceptance is in the stored word and lies before the take.
      if (mode != MODE_SPLIT && chance(p_cmd_flip))
        flip_cmd(w, pick(0, BeatWordW - 1), cycle + 1, 1'b1);
      foreach (w.plan_bits[i]) flip_cmd(w, w.plan_bits[i], cycle + 1, 1'b1);
      // a write accepted once the release has stopped stays held too
      if (!w.long_burst && ue_since_reset) ue_held.push_back(w);
      else if (!w.long_burst) exp_release.push_back(w);
      if (!w.long_burst && mode != MODE_SPLIT) begin
        w.base_word = word_alloc;
        word_alloc  = (word_alloc + w.len + 1) % BeatWords;
      end
      exp_b.push_back(w);
      w_active.push_back(w);
      beats_owed += w.len + 1;
      dirty_reads(w);
      apply_arch(w);
    end
    if (w_hs) begin
      if (w_active.size() == 0) begin
        fail("W accepted before its AW");
      end else begin
        Wr w = w_active[0];
        beats_owed--;
        if (w.aw_cycle == longint'(cycle)) fail("W beat accepted in the cycle of its AW");
        if (w.flips[w.w_sent] != 0) begin
          flip_word_q.push_back((w.base_word + w.w_sent) % BeatWords);
          flip_mask_q.push_back(w.flip_mask[w.w_sent]);
        end
        if (w.w_sent == w.len) begin
          void'(w_active.pop_front());
          void'(w_todo.pop_front());
          w.done_cycle = longint'(cycle);
        end
        w.w_sent++;
      end
    end
    if (ar_hs) begin
      Rd r = ar_todo.pop_front();
      r.acc_cycle = longint'(cycle);
      blind_reads(r);
      rd_out[r.id].push_back(r);
      if (r.se && r.len == 0) record_accept(r);
      if (!(cfg.can_win_en && r.can) && !(r.se && (r.len != 0 || r.replay))) bus_reads_owed++;
    end
    if (main_rsp.b_valid && main_req.b_ready) check_main_b();
    if (main_rsp.r_valid && main_req.r_ready) check_main_r();
    drive_main(aw_hs, w_hs, ar_hs);
  endfunction

  function automatic void check_main_b();
    int idx = -1;
    if (mode == MODE_SPLIT) begin
      foreach (exp_b[i]) if (idx < 0 && exp_b[i].id == main_rsp.b.id) idx = i;
    end else if (exp_b.size() != 0) begin
      idx = 0;
    end
    if (idx < 0) begin
      fail($sformatf("unexpected B id %0d", main_rsp.b.id));
      return;
    end
    if (exp_b[idx].id != main_rsp.b.id)
      fail($sformatf("B id %0d, expected %0d", main_rsp.b.id, exp_b[idx].id));
    if (exp_b[idx].long_burst && main_rsp.b.resp != AXI_RESP_SLVERR) fail("long burst not SLVERR");
    if (!exp_b[idx].long_burst && mode != MODE_SPLIT && main_rsp.b.resp != AXI_RESP_OKAY)
      fail("held write not answered OKAY");
    if (exp_b[idx].done_cycle < 0) fail("B before the last W beat");
    else if (exp_b[idx].done_cycle == longint'(cycle)) fail("B in the cycle of its last W beat");
    if (mode == MODE_SPLIT && exp_b[idx].can) begin
      if (!exp_b[idx].can_done) fail("split mode B before the last CAN register access");
    end else if (mode == MODE_SPLIT && !exp_b[idx].long_burst) begin
      if (!exp_b[idx].bus_b) fail("split mode B before the bus response");
      else if (exp_b[idx].bus_resp != main_rsp.b.resp) fail("split mode B response differs");
    end
    stat_main_b++;
    exp_b.delete(idx);
  endfunction

  int se_answers[$];

  function automatic void check_main_r();
    Rd r;
    if (rd_out[main_rsp.r.id].size() == 0) begin
      fail($sformatf("unexpected R id %0d", main_rsp.r.id));
      return;
    end
    r = rd_out[main_rsp.r.id][0];
    if (r.se && r.len != 0) begin
      if (main_rsp.r.resp != AXI_RESP_SLVERR) fail("side-effecting burst not SLVERR");
    end else if (r.se) begin
      se_answers.push_back(int'(main_rsp.r.data));
      record_answer(r, main_rsp.r.data);
    end else if (r.check && main_rsp.r.data != r.expect_data[r.beat]) begin
      fail($sformatf(
           "R data %h, expected %h, addr %h beat %0d",
           main_rsp.r.data,
           r.expect_data[r.beat],
           r.addr,
           r.beat
           ));
    end
    if (r.check) stat_read_beats++;
    stat_read_all++;
    if (main_rsp.r.last != (r.beat == r.len)) fail("R last misplaced");
    r.beat++;
    if (main_rsp.r.last) void'(rd_out[main_rsp.r.id].pop_front());
  endfunction

  // READ RECORD MODEL
  // The record of a side-effecting read accepted in t is taken in t+4 unless a fault is seen
  // in t+1 to t+4. It lives until the first commit of a checkpoint whose snapshot came after
  // t, one in the compare wait included. A rollback while it lives makes it pending, and the
  // re-run read is answered from it. Pending ends when the re-run read is accepted, and the
  // record then lives until the first commit of a checkpoint whose snapshot came after that
  // acceptance. Interrupts are masked from the cycle after a rollback start that finds the
  // record up to the main's handshake of the answer from it. A rollback start that finds no
  // record ends the mask.
  bit m_rec_live = 1'b0;
  bit m_snap_after = 1'b0;  // snapshot since the read, or since the re-run read
  bit m_pending = 1'b0;
  bit m_mask = 1'b0;
  bit m_replay_bad = 1'b0;  // a re-run read that differs from the record was presented
  int m_rec_wait = 0;  // cycles until the accepted read leaves its compare wait
  bit [31:0] m_rec_addr;
  bit [3:0] m_rec_id;
  bit [63:0] m_rec_data;
  int m_replays = 0;
  // Device data of the side-effecting reads on the bus, by ID and address, until answered
  bit [63:0] se_device_data[bit [35:0]];

  function automatic bit ar_is_record();
    return main_req.ar.addr == m_rec_addr && main_req.ar.id == m_rec_id && main_req.ar.len == 0;
  endfunction

  function automatic void record_accept(Rd r);
    if (m_pending && r.addr == m_rec_addr && r.id == m_rec_id) begin
      r.replay = 1'b1;
      m_pending = 1'b0;
      m_snap_after = 1'b0;
    end else begin
      if (m_pending) fail("side-effecting read that differs from the pending record accepted");
      if (m_rec_live || m_rec_wait != 0)
        fail("second side-effecting read accepted while the record lives");
      if (!r.snap_committed)
        fail("side-effecting read accepted before a checkpoint of its own committed");
      m_rec_wait = 5;
      m_rec_addr = r.addr;
      m_rec_id = r.id;
      m_snap_after = 1'b0;
    end
  endfunction

  function automatic void record_answer(Rd r, bit [63:0] data);
    bit [35:0] key = {r.id, r.addr};
    if (r.replay) begin
      if (data != m_rec_data)
        fail($sformatf("re-executed read answered %h, recorded %h", data, m_rec_data));
      m_mask = 1'b0;
      m_replays++;
    end else if (!se_device_data.exists(key)) begin
      fail($sformatf("side-effecting read of %h answered without reaching the device", r.addr));
    end else begin
      if (data != se_device_data[key])
        fail($sformatf("side-effecting read answered %h, device %h", data, se_device_data[key]));
      se_device_data.delete(key);
    end
  endfunction

  // Called after the main side has taken this cycle's responses. A commit in the rollback
  // start cycle stands, so it is applied first.
  function automatic void record_model();
    if (ckpt_commit) begin
      foreach (ar_todo[i]) if (ar_todo[i].snap_seen) ar_todo[i].snap_committed = 1'b1;
      if (m_snap_after && !m_pending) begin
        m_rec_live   = 1'b0;
        m_rec_wait   = 0;
        m_snap_after = 1'b0;
      end
    end
    if (m_rec_wait != 0) begin
      if (rb_start || fatal || fatal_seen || mismatch) begin
        m_rec_wait = 0;
      end else begin
        m_rec_wait--;
        if (m_rec_wait == 0) m_rec_live = 1'b1;
      end
    end
    if (rb_start) begin
      m_mask = m_rec_live;
      if (m_rec_live) m_pending = 1'b1;
      m_snap_after = 1'b0;
      // responses of reads issued before the start never reach the main
      se_device_data.delete();
    end else if (log_snap && !m_pending && (m_rec_live || m_rec_wait != 0)) begin
      m_snap_after = 1'b1;
    end
  endfunction

  function automatic void record_reset();
    m_rec_wait = 0;
    m_rec_live = 1'b0;
    m_snap_after = 1'b0;
    m_pending = 1'b0;
    m_mask = 1'b0;
    m_replay_bad = 1'b0;
    se_device_data.delete();
  endfunction

  // OPEN WRITES
  // Writes of uncommitted intervals held in rollback mode, long bursts included
  int open_writes[$];
  int ckpt_req_bad = 0;

  function automatic void open_model();
    if (ckpt_commit) begin
      int keep[$];
      foreach (open_writes[i]) begin
        if (open_writes[i] > snapped_interval) keep.push_back(open_writes[i]);
      end
      open_writes = keep;
    end
    if (rb_done || mode != MODE_ROLLBACK) open_writes.delete();
    if (main_req.aw_valid && main_rsp.aw_ready && mode == MODE_ROLLBACK && !master_reset)
      open_writes.push_back(cur_interval);
  endfunction

  // The port is closed from the cycle after a rollback start or a fatal fault up to and
  // including the cycle after the release.
  bit port_closed = 1'b0;
  bit rb_done_d = 1'b0;

  // Half resets: from S+8 of a rollback, or with the fatal hold. Rollbacks here can be
  // released before S+8, so the release cycle stands in for the reset there.
  int rb_age = 0;
  bit b_hold_q = 1'b0;  // B shown and not taken in the cycle before
  bit r_hold_q = 1'b0;

  assign half_rst_next = fatal || rb_age >= 7 || rb_done;

  always @(posedge clk) begin
    if (!rst_n || rb_done) begin
      rb_age <= 0;
    end else if (rb_start) begin
      rb_age <= 1;
    end else if (rb_age != 0) begin
      rb_age <= rb_age + 1;
    end
    b_hold_q <= rst_n && main_rsp.b_valid && !main_req.b_ready;
    r_hold_q <= rst_n && main_rsp.r_valid && !main_req.r_ready;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      port_closed <= 1'b0;
      rb_done_d   <= 1'b0;
    end else begin
      rb_done_d <= rb_done;
      if (rb_start || fatal) begin
        port_closed <= 1'b1;
      end else if (rb_done_d) begin
        port_closed <= 1'b0;
      end
      if (rb_start && ((main_req.aw_valid && main_rsp.aw_ready)
          || (main_req.w_valid && main_rsp.w_ready) || (main_req.ar_valid && main_rsp.ar_ready)))
        stat_start_hs++;
    end
  end

  // Checks on the state of this cycle, before the edge updates any model
  int run_cycles = 0;

  function automatic void cycle_checks();
    if (irq_mask != m_mask) fail($sformatf("irq_mask %0d, expected %0d", irq_mask, m_mask));
    if (cb_se_replay && !m_replay_bad) fail("CAUSE_SE_REPLAY with no differing re-run read");
    // A checkpoint is requested only while a held write or a waiting read needs a commit.
    if (cb_ckpt_req && mode == MODE_ROLLBACK && open_writes.size() == 0 && !main_req.ar_valid) begin
      ckpt_req_bad++;
      if (ckpt_req_bad == 1) fail("checkpoint requested with no uncommitted write or held read");
    end
    if (port_closed && (main_rsp.aw_ready || main_rsp.w_ready || main_rsp.ar_ready))
      fail("ready toward the main while the port is closed");
    // A response shown before the port closed stays until its handshake or the half reset.
    if (port_closed && ((main_rsp.b_valid && !b_hold_q) || (main_rsp.r_valid && !r_hold_q)))
      fail("new response toward the main while the port is closed");
    // Bus responses are absorbed at once in the lockstep modes.
    if (mode != MODE_SPLIT && run_cycles > 0 && !bus_req.b_ready) fail("bus b_ready is 0");
  endfunction

  // BUS SLAVE
  class BusOp;
    bit [3:0] id;
    bit [31:0] addr;
    int len;
    int beat;
    longint ready_at;
    bit [63:0] data[$];
  endclass

  BusOp bus_aw_q[$];
  BusOp bus_b_q[$];
  BusOp bus_ar_q[$];
  BusOp bus_r_cur;
  bit bus_r_busy = 1'b0;
  int bus_b_pick;
  int bus_r_pick;

  function automatic void drive_bus();
    bit picked = 1'b0;
    bus_rsp.aw_ready <= !hold_aw_ready && chance(p_awready);
    bus_rsp.w_ready  <= w_ready_free || (bus_aw_q.size() != 0 && chance(p_wready));
    bus_rsp.ar_ready <= !hold_ar_ready && chance(p_arready);
    if (!bus_rsp.b_valid || bus_req.b_ready) begin
      bus_rsp.b_valid <= 1'b0;
      foreach (bus_b_q[i]) begin
        bit older_same = 1'b0;
        bit due = !hold_b_ids[bus_b_q[i].id] && bus_b_q[i].ready_at <= longint'(cycle);
        for (int j = 0; j < i; j++) if (bus_b_q[j].id == bus_b_q[i].id) older_same = 1'b1;
        if (!picked && !older_same && due && chance(50)) begin
          picked = 1'b1;
          bus_rsp.b_valid <= 1'b1;
          bus_rsp.b.id <= bus_b_q[i].id;
          bus_rsp.b.resp <= chance(p_bresp_err) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          bus_b_pick = i;
        end
      end
    end
    if (!bus_rsp.r_valid || bus_req.r_ready) begin
      bus_rsp.r_valid <= 1'b0;
      if (!bus_r_busy && !hold_r) begin
        picked = 1'b0;
        foreach (bus_ar_q[i]) begin
          bit older_same = 1'b0;
          for (int j = 0; j < i; j++) if (bus_ar_q[j].id == bus_ar_q[i].id) older_same = 1'b1;
          if (!picked && !older_same && bus_ar_q[i].ready_at <= longint'(cycle) && chance(50)) begin
            picked = 1'b1;
            bus_r_pick = i;
          end
        end
        if (picked) begin
          bus_r_cur = bus_ar_q[bus_r_pick];
          bus_ar_q.delete(bus_r_pick);
          bus_r_busy = 1'b1;
        end
      end
      if (bus_r_busy && chance(75)) begin
        bus_rsp.r_valid <= 1'b1;
        bus_rsp.r.id <= bus_r_cur.id;
        bus_rsp.r.data <= bus_r_cur.data[bus_r_cur.beat];
        bus_rsp.r.resp <= AXI_RESP_OKAY;
        bus_rsp.r.last <= bus_r_cur.beat == bus_r_cur.len;
        if (bus_r_cur.beat == bus_r_cur.len) bus_r_busy = 1'b0;
        bus_r_cur.beat++;
      end
    end
  endfunction

  // BUS AND CAN MONITOR
  Wr can_cur;
  int can_beat = 0;
  longint bus_w_cycles[$];

  function automatic void bus_monitor();
    if (can_req.valid && !can_req.write) can_rsp.rdata <= can_word(can_req.addr);
    if (bus_req.aw_valid && bus_rsp.aw_ready) bus_aw_seen();
    if (bus_req.w_valid && bus_rsp.w_ready) bus_w_seen();
    if (bus_req.ar_valid && bus_rsp.ar_ready) bus_ar_seen();
    if (can_req.valid && can_req.write) can_write_seen();
  endfunction

  // Bus responses are taken before the main side, which may see them in the same cycle.
  function automatic void bus_b_monitor();
    if (bus_req.b_ready && bus_rsp.b_valid) begin
      int idx = -1;
      bus_b_q.delete(bus_b_pick);
      foreach (bus_b_wait[i]) if (idx < 0 && bus_b_wait[i].id == bus_rsp.b.id) idx = i;
      if (idx < 0) begin
        fail("bus B with no write");
      end else begin
        bus_b_wait[idx].bus_b = 1'b1;
        bus_b_wait[idx].bus_resp = bus_rsp.b.resp;
        bus_b_wait.delete(idx);
      end
    end
    // An error response to a held write is reported within two cycles, and one forwarded
    // in split mode is not.
    if (bus_req.b_ready && bus_rsp.b_valid && bus_rsp.b.resp[1] && mode != MODE_SPLIT)
      bus_err_owed.push_back(cycle);
    if (cb_bus_err) begin
      if (bus_err_owed.size() == 0) fail("bus error reported without an error response");
      else void'(bus_err_owed.pop_front());
      stat_bus_err++;
    end
    if (bus_err_owed.size() != 0 && cycle > bus_err_owed[0] + 2) begin
      fail("bus error response not reported");
      void'(bus_err_owed.pop_front());
    end
  endfunction

  // A write that leaves passes every error burst ahead of it.
  function automatic void retire_cmds(Wr w);
    while (cmd_list.size() != 0) begin
      Wr x = cmd_list.pop_front();
      if (x == w) return;
      if (!x.long_burst) fail($sformatf("write %0d passed by the release", x.uid));
    end
    fail($sformatf("write %0d left but was never accepted", w.uid));
  endfunction

  function automatic void bus_aw_seen();
    Wr w;
    BusOp op = new();
    if (in_can(bus_req.aw.addr)) fail("CAN window write reached the bus");
    if (exp_release.size() == 0) begin
      fail("write released that was never accepted or already left");
      return;
    end
    w = exp_release.pop_front();
    retire_cmds(w);
    if (!w.committed) fail($sformatf("uncommitted write %0d released", w.uid));
    if (bus_req.aw.size != 3'd3 || bus_req.aw.burst != AXI_BURST_INCR || bus_req.aw.lock
        || bus_req.aw.cache != w.cache || bus_req.aw.prot != w.prot || bus_req.aw.qos != w.qos)
      fail($sformatf("released write %0d has other AW attributes", w.uid));
    // A flip after the take is never seen and changes nothing.
    if (mode != MODE_SPLIT && chance(p_cmd_flip))
      flip_cmd(w, pick(0, BeatWordW - 1), cycle + 1, 1'b0);
    if (w.ue_beat >= 0) fail($sformatf("write %0d with an uncorrectable beat released", w.uid));
    if (w.can) fail("expected a CAN window write next");
    if (w.addr != bus_req.aw.addr || w.id != bus_req.aw.id || w.len != int'(bus_req.aw.len))
      fail($sformatf(
           "released write %h id %0d len %0d, expected %h id %0d len %0d",
           bus_req.aw.addr,
           bus_req.aw.id,
           bus_req.aw.len,
           w.addr,
           w.id,
           w.len
           ));
    if (!w.w_ahead) bus_w_list.push_back(w);
    bus_b_wait.push_back(w);
    w.rel_cycle = longint'(cycle);
    stat_released++;
    op.id = bus_req.aw.id;
    op.addr = bus_req.aw.addr;
    op.len = int'(bus_req.aw.len);
    op.beat = 0;
    op.ready_at = 0;
    bus_aw_q.push_back(op);
  endfunction

  // The write whose beat the bus W channel carries
  function automatic Wr bus_w_owner();
    if (bus_w_list.size() != 0) return bus_w_list[0];
    if (exp_release.size() != 0) return exp_release[0];
    return null;
  endfunction

  function automatic void bus_w_seen();
    Wr w = bus_w_owner();
    if (w == null) begin
      fail("W beat with no write");
      return;
    end
    if (w.held) beats_gone++;
    if (!w.committed) fail("W beat of an uncommitted write");
    if (w.w_seen > w.len) fail("too many W beats");
    else begin
      if (bus_req.w.data != w.data[w.w_seen] || bus_req.w.strb != w.strb[w.w_seen])
        fail($sformatf("W beat %0d of write %0d differs", w.w_seen, w.uid));
      if (bus_req.w.last != (w.w_seen == w.len)) fail("W last misplaced");
    end
    mem_write(bus_mem, w.addr + 32'(w.w_seen * 8), bus_req.w.data, bus_req.w.strb);
    bus_w_cycles.push_back(longint'(cycle));
    w.w_seen++;
    if (bus_req.w.last) begin
      if (bus_w_list.size() != 0 && bus_w_list[0] == w) void'(bus_w_list.pop_front());
      else w.w_ahead = 1'b1;
      // The slave's W order equals its AW order.
      if (bus_aw_q.size() != 0) begin
        BusOp op = bus_aw_q.pop_front();
        op.ready_at = longint'(cycle) + longint'($urandom_range(1, b_delay_max));
        bus_b_q.push_back(op);
      end
    end
  endfunction

  function automatic void bus_ar_seen();
    BusOp op = new();
    op.id = bus_req.ar.id;
    op.addr = bus_req.ar.addr;
    op.len = int'(bus_req.ar.len);
    op.beat = 0;
    op.ready_at = longint'(cycle) + longint'($urandom_range(1, r_delay_max));
    if (in_can(op.addr)) fail("CAN window read reached the bus");
    bus_reads_owed--;
    if (bus_reads_owed < 0) fail("read on the bus that the main never had accepted");
    for (int b = 0; b <= op.len; b++) begin
      if (in_se(op.addr)) begin
        device_reads++;
        op.data.push_back(64'(device_reads) + 64'h5E00);
      end else begin
        op.data.push_back(mem_read(bus_mem, op.addr + 32'(b * 8)));
      end
    end
    if (in_se(op.addr) && op.len == 0) begin
      se_device_data[{op.id, op.addr}] = op.data[0];
      if (mode == MODE_ROLLBACK) m_rec_data = op.data[0];
    end
    bus_ar_q.push_back(op);
  endfunction

  function automatic void can_write_seen();
    if (can_cur == null) begin
      if (exp_release.size() == 0 || !exp_release[0].can) begin
        fail("CAN register write that is not the next released write");
        return;
      end
      can_cur  = exp_release.pop_front();
      can_beat = 0;
      retire_cmds(can_cur);
      if (!can_cur.committed) fail("uncommitted CAN window write");
      if (can_cur.ue_beat >= 0) fail("CAN window write with an uncorrectable beat released");
      if (bus_w_list.size() != 0) fail("CAN write overtook a bus write");
    end
    if (can_req.addr != 12'(can_cur.addr + 32'(can_beat * 8)) || can_req.wdata != can_cur.data[can_beat]
        || can_req.strb != can_cur.strb[can_beat])
      fail("CAN register write differs");
    if (can_cur.held) beats_gone++;
    can_writes++;
    can_beat++;
    if (can_beat > can_cur.len) begin
      can_cur.can_done = 1'b1;
      can_cur = null;
    end
  endfunction

  // HELD BEAT CHECK MONITOR
  // Writes that stay held behind an uncorrectable beat, oldest first
  Wr ue_held[$];

  // A result is owed in its E. Two uncorrectable results of one cycle show as one.
  function automatic void match_result(bit seen, ref longint owed[$], ref longint seen_at[$],
                                       ref int count, input string what);
    int hits = 0;
    for (int i = owed.size() - 1; i >= 0; i--) begin
      if (owed[i] == longint'(cycle)) begin
        owed.delete(i);
        hits++;
      end
    end
    if (seen) begin
      count++;
      seen_at.push_back(longint'(cycle));
      if (hits == 0) fail($sformatf("%s reported in a cycle that owes none", what));
    end else if (hits != 0) begin
      fail($sformatf("%s owed in this cycle not reported", what));
    end
  endfunction

  function automatic void secded_monitor();
    int idx = -1;
    Wr  stop;
    match_result(cb_cmd_ce, cmd_ce_owed, cmd_ce_cycles, cmd_ce_seen, "corrected command");
    match_result(cb_ce, ce_owed, ce_cycles, ce_seen, "corrected beat");
    match_result(cb_ue, ue_owed, ue_cycles, ue_seen, "uncorrectable result");
    if (!cb_ue || ue_since_reset) return;
    ue_since_reset = 1'b1;

    // The release stops at the oldest write with an uncorrectable command or beat.
    foreach (cmd_list[i])
    if (idx < 0 && (cmd_list[i].cmd_seen >= 2 || cmd_list[i].ue_beat >= 0)) idx = i;
    if (idx < 0) begin
      fail("uncorrectable result reported with none stored");
      return;
    end
    stop = cmd_list[idx];
    if (!stop.committed) fail("uncorrectable result of a write that may not leave");
    while (exp_release.size() != 0 && exp_release[exp_release.size()-1].seq >= stop.seq)
    ue_held.push_front(exp_release.pop_back());
    while (cmd_list.size() > idx) void'(cmd_list.pop_back());
  endfunction

  // RELEASE SCHEDULE
  // Take and beat read cycles of the held writes as the held command and beat checks give
  // them, and the result owed in the E of each. Takes are decided one cycle late, because a
  // take in t depends on whether the last beat of the write before is read in t+1.
  localparam int unsigned ReadAhead = 20;  // checked beats waiting for the bus or CAN copies
  Wr held_q[$];  // held writes in release order, error bursts included, until read in full
  Wr last_taken;
  longint last_take = -1;
  longint beat_stop = -1;  // E of the first uncorrectable beat
  bit cmd_stop = 1'b0;  // an uncorrectable command was taken
  int beats_read = 0;
  int beats_gone = 0;  // beats read that entered the W register or went to the CAN copies

  function automatic void owe(ref longint owed[$], ref int count, input longint at);
    owed.push_back(at);
    count++;
  endfunction

  function automatic void schedule_reset();
    held_q.delete();
    last_taken = null;
    last_take  = -1;
    beat_stop  = -1;
    cmd_stop   = 1'b0;
    beats_read = 0;
    beats_gone = 0;
    ce_owed.delete();
    ue_owed.delete();
    cmd_ce_owed.delete();
  endfunction

  // Writes that a rollback or a fatal fault drops were never taken.
  function automatic void schedule_drop();
    Wr keep[$];
    foreach (held_q[i]) if (held_q[i].committed) keep.push_back(held_q[i]);
    held_q = keep;
  endfunction

  function automatic void release_schedule();
    longint now = longint'(cycle);
    int waiting = beats_read - beats_gone;
    Wr owner = bus_w_owner();
    Wr next;

    // Beat read in this cycle. A beat presented on the W channel or the CAN port now left the
    // room at the end of the cycle before, and so did the first uncorrectable beat from its E
    // on, although it never leaves.
    if (bus_req.w_valid && owner != null && owner.held) waiting--;
    if (beat_stop >= 0 && now >= beat_stop) waiting--;
    owner = can_cur != null ? can_cur : exp_release.size() != 0 ? exp_release[0] : null;
    if (can_req.valid && can_req.write && owner != null && owner.held) waiting--;
    foreach (held_q[i])
    if (next == null && !held_q[i].long_burst && held_q[i].beats_read <= held_q[i].len)
      next = held_q[i];
    if (next != null && next.take >= 0 && next.cmd_seen < 2 && waiting < ReadAhead
        && (next.beats_read != 0 || next.take <= now - 2)) begin
      int b = next.beats_read;
      next.beats_read++;
      beats_read++;
      // no beat after the first uncorrectable one is checked
      if (beat_stop < 0 && next.flips[b] == 1) owe(ce_owed, ce_expected, now + 3);
      if (beat_stop < 0 && next.flips[b] >= 2) begin
        owe(ue_owed, ue_expected, now + 3);
        beat_stop = now + 3;
      end
    end

    // Command take in the cycle before
    next = null;
    foreach (held_q[i]) if (next == null && held_q[i].take < 0) next = held_q[i];
    if (next != null && !cmd_stop && (beat_stop < 0 || now - 1 < beat_stop) && next.committed
        && next.may_leave <= now - 1 && last_take < now - 1
        && (last_taken == null || last_taken.long_burst || last_taken.beats_read > last_taken.len))
    begin
      next.take  = now - 1;
      last_taken = next;
      last_take  = now - 1;
      if (next.cmd_seen == 1) owe(cmd_ce_owed, cmd_ce_expected, now + 1);
      if (next.cmd_seen >= 2) begin
        owe(ue_owed, ue_expected, now + 1);
        cmd_stop = 1'b1;
      end
    end

    while (held_q.size() != 0 && held_q[0].take >= 0
        && (held_q[0].long_burst || held_q[0].beats_read > held_q[0].len))
    void'(held_q.pop_front());
  endfunction

  // Upsets are applied between clock edges, after the beat has been written.
  int flip_word;

  always @(negedge clk) begin
    while (flip_word_q.size() != 0) begin
      flip_word = flip_word_q.pop_front();
      u_dut.u_write.u_release.u_beats.u_beat_ram.mem[flip_word] ^= flip_mask_q.pop_front();
    end
    // A flip in the acceptance cycle itself is overwritten by the word being stored.
    if (rst_n && !master_reset && main_req.aw_valid && main_rsp.aw_ready && aw_todo.size() != 0
        && aw_todo[0].load_bit >= 0) begin
      u_dut.u_write.u_cmd.cmd_word_q[entry_alloc][aw_todo[0].load_bit] ^= 1'b1;
      aw_todo[0].load_bit = -1;
    end
    for (int i = cflip_at.size() - 1; i >= 0; i--) begin
      if (cflip_at[i] == cycle) begin
        u_dut.u_write.u_cmd.cmd_word_q[cflip_entry[i]][cflip_bit[i]] ^= 1'b1;
        cflip_at.delete(i);
        cflip_bit.delete(i);
        cflip_entry.delete(i);
      end
    end
  end

  // CHECKPOINT AND COMMIT MODEL
  typedef enum int {
    CK_IDLE,
    CK_SNAP,
    CK_STREAM
  } ck_state_e;
  ck_state_e ck_state = CK_IDLE;
  int ck_count = 0;
  int timer_count = 0;
  bit ck_force = 1'b0;
  bit mc_next = 1'b0;  // the next checkpoint is a mode change and halts the pair
  bit boundary;

  // The snapshot is acknowledged only at an instruction boundary: no W beat is owed
  // once this cycle's handshakes are done.
  always_comb begin
    int owed;
    owed = beats_owed;
    if (main_req.aw_valid && main_rsp.aw_ready) owed += int'(main_req.aw.len) + 1;
    if (main_req.w_valid && main_rsp.w_ready) owed -= 1;
    boundary = owed == 0;
    log_snap = snap_req && boundary && !master_reset;
  end

  assign snap_req = rst_n && ck_state == CK_SNAP;

  longint commit_cycle = -1;
  longint snap_cycle = -1;

  function automatic void may_leave_from(Wr w, longint at);
    if (w.committed) return;
    w.committed = 1'b1;
    w.may_leave = at;
  endfunction

  function automatic void checkpoint_model();
    if (ckpt_commit) commit_cycle = longint'(cycle);
    if (log_snap) begin
      snap_cycle = longint'(cycle);
      snapped_interval = cur_interval;
      cur_interval++;
    end
    if (ckpt_commit) begin
      committed_interval = snapped_interval;
      // in fail-silent mode a write may leave from t+5 whatever commits
      foreach (cmd_list[i])
      if (mode == MODE_ROLLBACK && cmd_list[i].interval <= committed_interval)
        may_leave_from(cmd_list[i], longint'(cycle) + 1);
    end
    if (mode == MODE_SPLIT) foreach (cmd_list[i]) may_leave_from(cmd_list[i], longint'(cycle) + 1);
    ckpt_commit <= 1'b0;
    if (rb_start || master_reset) begin
      ck_state = CK_IDLE;
    end else begin
      case (ck_state)
        CK_IDLE: begin
          timer_count++;
          if (ck_force || (ckpt_auto && (cb_ckpt_req || timer_count >= ckpt_timer))) begin
            if (mc_next) halt <= 1'b1;
            mc_next = 1'b0;
            ck_state = CK_SNAP;
            ck_force = 1'b0;
            timer_count = 0;
          end
        end
        CK_SNAP: begin
          if (log_snap) begin
            ck_state = CK_STREAM;
            ck_count = $urandom_range(stream_min, stream_max);
          end
        end
        default: begin
          if (ck_count == 0) begin
            ck_state = CK_IDLE;
            ckpt_commit <= 1'b1;
            committed_seq++;
            ckpt_commit_seq <= 32'(committed_seq);
          end else begin
            ck_count--;
          end
        end
      endcase
    end
  endfunction

  // A write completed in cycle t is cleared by the comparator from t + 5, and a
  // mismatch or any other fatal fault that fault collection sees in fail-silent mode drops
  // every write not yet cleared.
  bit fs_halted = 1'b0;

  function automatic void fail_silent_model();
    Wr keep[$];
    if (mode != MODE_FAIL_SILENT) return;
    foreach (cmd_list[i]) begin
      if (!fs_halted && cmd_list[i].done_cycle >= 0
          && longint'(cycle) >= cmd_list[i].done_cycle + 5)
        may_leave_from(cmd_list[i], cmd_list[i].done_cycle + 5);
    end
    if (!mismatch && !fatal_seen) return;
    fs_halted = 1'b1;
    foreach (exp_release[i]) if (exp_release[i].committed) keep.push_back(exp_release[i]);
    exp_release = keep;
    keep.delete();
    foreach (cmd_list[i]) if (cmd_list[i].committed) keep.push_back(cmd_list[i]);
    cmd_list = keep;
    schedule_drop();
  endfunction

  function automatic void idle_main();
    main_req.aw_valid <= 1'b0;
    main_req.w_valid  <= 1'b0;
    main_req.ar_valid <= 1'b0;
    main_req.b_ready  <= 1'b0;
    main_req.r_ready  <= 1'b0;
  endfunction

  // One ordered update per clock edge, sampling the values before the edge
  always @(posedge clk) begin
    run_cycles = rst_n ? run_cycles + 1 : 0;
    if (!rst_n) begin
      ck_state = CK_IDLE;
      ckpt_commit <= 1'b0;
      bus_rsp <= '0;
      can_rsp <= '0;
      idle_main();
    end else begin
      cycle_checks();
      secded_monitor();
      open_model();
      fail_silent_model();
      bus_b_monitor();
      if (master_reset) idle_main();
      else main_monitor();
      record_model();
      checkpoint_model();
      release_schedule();
      bus_monitor();
      drive_bus();
    end
    cycle++;
  end

  // MODE CHANGE CLOSE
  // No request is accepted from the cycle after the main's snap_ack of a mode-change
  // checkpoint up to and including the cycle after halt falls.
  bit mc_win_q = 1'b0;
  bit mc_after_q = 1'b0;
  int stat_mc_wait = 0;  // cycles in which a request waited at the closed port

  always @(posedge clk) begin
    if (!rst_n) begin
      mc_win_q   = 1'b0;
      mc_after_q = 1'b0;
    end else begin
      if (mc_win_q || mc_after_q) begin
        if ((main_req.aw_valid && main_rsp.aw_ready) || (main_req.w_valid && main_rsp.w_ready)
            || (main_req.ar_valid && main_rsp.ar_ready))
          fail("request accepted while a mode change keeps the port closed");
        if (main_req.aw_valid || main_req.ar_valid) stat_mc_wait++;
      end
      mc_after_q = mc_win_q && !halt;
      mc_win_q   = halt && (mc_win_q || log_snap);
    end
  end

  // SEQUENCING HELPERS
  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #2;
  endtask

  task automatic rollback(int wait_cycles, bit expect_mask = 1'b0);
    @(posedge clk);
    #2;
    rollback_now(wait_cycles, expect_mask);
  endtask

  // Rollback start in the current cycle
  task automatic rollback_now(int wait_cycles, bit expect_mask = 1'b0);
    rb_start = 1'b1;
    clear_main();
    @(posedge clk);
    #2;
    rb_start = 1'b0;
    if (expect_mask && !irq_mask)
      fail("interrupts not masked in the cycle after the rollback start");
    rollback_finish(wait_cycles);
  endtask

  task automatic rollback_finish(int wait_cycles);
    master_reset = 1'b1;
    tick(wait_cycles);
    rb_restored_seq = 32'(committed_seq);
    rb_done = 1'b1;
    @(posedge clk);
    #2;
    rb_done = 1'b0;
    begin
      Wr keep[$];
      bit dropped = 1'b0;
      foreach (exp_release[i]) begin
        if (exp_release[i].committed) begin
          keep.push_back(exp_release[i]);
        end else if (!dropped) begin
          // the next write takes the words of the oldest dropped write with beats
          dropped = 1'b1;
          word_alloc = exp_release[i].base_word;
        end
      end
      exp_release = keep;
      keep.delete();
      dropped = 1'b0;
      foreach (cmd_list[i]) begin
        if (cmd_list[i].committed) begin
          keep.push_back(cmd_list[i]);
        end else if (!dropped) begin
          // the next write takes the entry of the oldest dropped write
          dropped = 1'b1;
          entry_alloc = cmd_list[i].entry;
        end
      end
      cmd_list = keep;
    end
    schedule_drop();
    rebuild_arch();
    master_reset = 1'b0;
  endtask

  function automatic void rebuild_arch();
    arch_mem = bus_mem;
    foreach (bus_w_list[i]) apply_arch(bus_w_list[i]);
    if (can_cur != null) apply_arch(can_cur);
    foreach (exp_release[i]) apply_arch(exp_release[i]);
  endfunction

  task automatic wait_idle(int limit = 20000);
    int n = 0;
    while ((aw_todo.size() != 0 || ar_todo.size() != 0 || w_todo.size() != 0) && n < limit) begin
      tick();
      n++;
    end
  endtask

  // Stop traffic, commit everything and let it drain.
  task automatic drain(int limit = 20000);
    int n = 0;
    gen_enable = 0;
    wait_idle();
    tick(10);
    if (mode == MODE_ROLLBACK) begin
      while (ck_state != CK_IDLE) tick();
      ck_force = 1'b1;
      tick(2);
      while (ck_state != CK_IDLE) tick();
    end
    while (n < limit && (exp_release.size() != 0 || bus_b_q.size() != 0 || exp_b.size() != 0
        || bus_ar_q.size() != 0 || bus_r_busy || outstanding_reads() != 0)) begin
      tick();
      n++;
    end
    if (n >= limit)
      fail($sformatf(
           "drain stuck: %0d writes, %0d bus B, %0d main B, %0d reads",
           exp_release.size(),
           bus_b_q.size(),
           exp_b.size(),
           outstanding_reads()
           ));
  endtask

  function automatic int outstanding_reads();
    int n = 0;
    for (int id = 0; id < 16; id++) n += rd_out[id].size();
    return n;
  endfunction

  task automatic do_reset(int n = 3);
    rst_n = 1'b0;
    master_reset = 1'b1;
    tick(n);
    aw_todo.delete();
    w_todo.delete();
    ar_todo.delete();
    w_active.delete();
    exp_b.delete();
    exp_release.delete();
    bus_w_list.delete();
    bus_b_wait.delete();
    bus_aw_q.delete();
    bus_b_q.delete();
    bus_ar_q.delete();
    bus_r_busy = 1'b0;
    can_cur = null;
    for (int id = 0; id < 16; id++) rd_out[id].delete();
    beats_owed = 0;
    fatal = 1'b0;
    fatal_seen = 1'b0;
    fs_halted = 1'b0;
    mismatch = 1'b0;
    cur_interval = 0;
    snapped_interval = -1;
    committed_interval = -1;
    bus_mem.delete();
    arch_mem.delete();
    device_reads = 0;
    bus_reads_owed = 0;
    hold_ar_ready = 1'b0;
    hold_aw_ready = 1'b0;
    hold_r = 1'b0;
    hold_b_ids = '0;
    record_reset();
    m_replays = 0;
    open_writes.delete();
    bus_err_owed.delete();
    ckpt_req_bad = 0;
    word_alloc   = 0;
    flip_word_q.delete();
    flip_mask_q.delete();
    ue_since_reset = 1'b0;
    ue_held.delete();
    ce_cycles.delete();
    ue_cycles.delete();
    cmd_list.delete();
    schedule_reset();
    entry_alloc = 0;
    cflip_entry.delete();
    cflip_bit.delete();
    cflip_at.delete();
    cmd_ce_cycles.delete();
    w_ready_free = 1'b0;
    halt = 1'b0;
    mc_next = 1'b0;
    w_pause = 1'b0;
    rst_n = 1'b1;
    master_reset = 1'b0;
  endtask

  task automatic set_defaults();
    p_aw = 30;
    p_ar = 20;
    p_bready = 80;
    p_rready = 80;
    p_awready = 80;
    p_wready = 80;
    p_arready = 80;
    p_bresp_err = 0;
    b_delay_max = 6;
    r_delay_max = 6;
    can_share = 0;
    id_max = 3;
    len_max = 3;
    long_share = 0;
    ckpt_auto = 1'b1;
    ckpt_timer = 60;
    stream_min = 4;
    stream_max = 30;
    p_flip = 0;
    p_cmd_flip = 0;
    p_ue = 0;
  endtask

  // CASE SET-UPS
  task automatic start_case(flm_mode_e m);
    do_reset();
    mode = m;
    set_defaults();
  endtask

  // Checkpoints only on request, each streaming a fixed number of words
  task automatic manual_checkpoints(int words);
    ckpt_auto  = 1'b0;
    stream_min = words;
    stream_max = words;
  endtask

  // A bus that takes every AW and W beat offered
  task automatic ready_bus();
    p_awready = 100;
    p_wready  = 100;
  endtask

  // A write offered to the port at once
  function automatic void push_at_once(Wr w);
    w.aw_delay = 0;
    push_write(w);
  endfunction

  function automatic Wr push_now(bit [31:0] addr, int len, bit [3:0] id);
    Wr w = new_write(addr, len, id);
    push_at_once(w);
    return w;
  endfunction

  task automatic finish_test(string name);
    tick(8);
    $display("  %0d writes released, %0d main B, %0d of %0d read beats checked, %0d bus errors",
             stat_released, stat_main_b, stat_read_beats, stat_read_all, stat_bus_err);
    if (ce_expected + ue_expected + cmd_ce_expected + ce_seen + ue_seen + cmd_ce_seen != 0)
      $display(
          "  held check results (seen of owed): corrected beats %0d of %0d, corrected commands %0d of %0d, uncorrectable %0d of %0d",
          ce_seen,
          ce_expected,
          cmd_ce_seen,
          cmd_ce_expected,
          ue_seen,
          ue_expected
      );
    if (ce_owed.size() + ue_owed.size() + cmd_ce_owed.size() != 0)
      fail($sformatf(
           "results still owed at the end: %0d corrected beats, %0d corrected commands, %0d uncorrectable",
           ce_owed.size(),
           cmd_ce_owed.size(),
           ue_owed.size()
           ));
    ce_seen = 0;
    ce_expected = 0;
    ue_seen = 0;
    ue_expected = 0;
    cmd_ce_seen = 0;
    cmd_ce_expected = 0;
    stat_read_all = 0;
    stat_released = 0;
    stat_main_b = 0;
    stat_read_beats = 0;
    stat_bus_err = 0;
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
    errors = 0;
  endtask

  // SCENARIOS
  task automatic t_first_cycle();
    mode = MODE_FAIL_SILENT;
    rst_n = 1'b0;
    master_reset = 1'b1;
    tick(3);
    master_reset = 1'b0;
    push_write(new_write(MemBase, 0, 4'd1));
    push_read(new_read(MemBase + 32'h40, 0, 4'd2));
    w_todo[0].aw_delay = 0;
    @(negedge clk);
    rst_n = 1'b1;
    drain();
    finish_test("access in the first cycle after reset");
  endtask

  task automatic t_random(flm_mode_e m, int cycles, int errs, int rollbacks, string name,
                          int flip = 0, int cmd_flip = 0);
    start_case(m);
    p_bresp_err = errs;
    p_flip = flip;
    p_cmd_flip = cmd_flip;
    gen_enable = 1;
    for (int i = 0; i < cycles / 100; i++) begin
      p_awready  = $urandom_range(20, 100);
      p_wready   = $urandom_range(20, 100);
      p_bready   = $urandom_range(20, 100);
      p_rready   = $urandom_range(20, 100);
      long_share = $urandom_range(0, 5);
      tick(100);
      if (rollbacks != 0 && $urandom_range(0, 99) < rollbacks) rollback($urandom_range(3, 40));
    end
    drain();
    finish_test(name);
  endtask

  // Requests of every kind at the port around the rollback start, with reads waiting on the
  // bus. A handshake in the start cycle is discarded and nothing reaches the main from the
  // next cycle until the release.
  task automatic t_start_handshakes();
    start_case(MODE_ROLLBACK);
    p_aw = 60;
    p_ar = 60;
    p_bready = 50;
    p_rready = 50;
    r_delay_max = 30;
    ckpt_timer = 25;
    stat_start_hs = 0;
    gen_enable = 1;
    for (int k = 0; k < 60; k++) begin
      tick($urandom_range(2, 25));
      rollback($urandom_range(3, 12));
    end
    drain();
    if (stat_start_hs == 0) fail("no handshake fell in a rollback start cycle");
    $display("  handshakes in a rollback start cycle: %0d", stat_start_hs);
    finish_test("requests around the rollback start, reads on the bus");
  endtask

  task automatic t_back_to_back(int count, int len, string name);
    start_case(MODE_ROLLBACK);
    seen_full  = 1'b0;
    ckpt_timer = 1000000;
    ready_bus();
    for (int i = 0; i < count; i++) begin
      void'(push_now(MemBase + 32'(i * 8), len, 4'(i % 2)));
    end
    drain();
    if (count > Writes && !seen_full) fail("a full buffer never stalled AW");
    finish_test(name);
  endtask

  task automatic t_fill_120_then_16();
    start_case(MODE_ROLLBACK);
    ckpt_timer = 1000000;
    // 31 writes that hold 120 beats, then a 16-beat burst that needs a commit first
    seen_full  = 1'b0;
    for (int i = 0; i < 31; i++) begin
      void'(push_now(MemBase + 32'(i * 32), i < 29 ? 3 : 1, 4'd0));
    end
    begin
      Wr w = new_write(MemBase + 32'h2000, 15, 4'd3);
      push_write(w);
    end
    drain();
    if (!seen_full) fail("the 16-beat burst was never stalled for room");
    finish_test("31 writes of 120 beats then a 16-beat burst");
  endtask

  task automatic t_fill_during_stream();
    start_case(MODE_ROLLBACK);
    ckpt_timer = 1000000;
    stream_min = 150;
    stream_max = 200;
    ck_force   = 1'b1;
    tick(3);
    for (int i = 0; i < 70; i++) begin
      Wr w = new_write(rand_addr(3), $urandom_range(0, 3), 4'($urandom_range(0, 3)));
      push_write(w);
    end
    drain(40000);
    finish_test("buffer fills while a checkpoint streams");
  endtask

  task automatic t_rollback_offsets();
    start_case(MODE_ROLLBACK);
    manual_checkpoints(0);
    for (int k = 0; k < 12; k++) begin
      void'(push_now(rand_addr(1), 1, 4'(k % 4)));
      tick(k % 4);
      ck_force = 1'b1;
      tick(k / 3);
      push_write(new_write(rand_addr(0), 0, 4'd1));
      tick(k % 5);
      rollback(k % 3 + 2);
      tick(k % 6);
    end
    drain();
    finish_test("commit and rollback at every offset");
  endtask

  // Rollbacks from four cycles before a commit to four after it, under traffic
  task automatic t_commit_rollback_sweep();
    start_case(MODE_ROLLBACK);
    ckpt_auto = 1'b0;
    p_aw = 60;
    gen_enable = 1;
    for (int rep = 0; rep < 3; rep++) begin
      for (int offset = -4; offset <= 4; offset++) begin
        int length = $urandom_range(6, 12);
        stream_min = length;
        stream_max = length;
        tick($urandom_range(5, 20));
        ck_force = 1'b1;
        while (ck_state != CK_STREAM) tick();
        tick(length + offset);
        gen_enable = 0;
        rollback($urandom_range(2, 10));
        gen_enable = 1;
      end
    end
    drain();
    finish_test("rollback at every cycle around a commit");
  endtask

  // A write accepted in the snapshot cycle belongs to the closing interval, so it
  // survives a rollback right after that commit.
  task automatic t_snap_cycle();
    start_case(MODE_ROLLBACK);
    ckpt_auto = 1'b0;
    stream_min = 0;
    stream_max = 2;
    stat_snap_accept = 0;
    stat_snap_wait = 0;
    for (int k = 0; k < 24; k++) begin
      Wr w = new_write(rand_addr(0), 0, 4'(k % 4));
      w.aw_delay = 0;
      ck_force   = 1'b1;
      tick(k % 3);
      push_write(w);
      while (!ckpt_commit) tick();
      tick(k % 2);
      rollback(3);
    end
    drain();
    // A write waiting at the boundary is taken after snap_ack and belongs to the next
    // interval, so the rollback drops it and the model expects it once, from the
    // re-executed program.
    if (stat_snap_accept != 0) fail("a write was accepted in a snap_ack cycle");
    if (stat_snap_wait == 0) fail("no write waited at the port in a snap_ack cycle");
    $display("  writes waiting in a snap_ack cycle: %0d", stat_snap_wait);
    finish_test("write waiting at the snapshot, then commit and rollback");
  endtask

  task automatic t_fail_silent_drop();
    start_case(MODE_FAIL_SILENT);
    // an isolated write on an idle bus shows the release latency
    ready_bus();
    begin
      Wr w = push_now(MemBase + 32'h100, 0, 4'd1);
      while (w.rel_cycle == 0) tick();
      $display("  fail-silent release: AW on the bus %0d cycles after the last W beat",
               w.rel_cycle - w.done_cycle);
      // R is t+5, the command is decoded in R+1 and the AW follows in R+AWLEN+6.
      if (w.rel_cycle < w.done_cycle + 5) fail("fail-silent write released before t+5");
      if (w.rel_cycle != w.done_cycle + 11) fail("fail-silent AW not presented in t+11");
    end
    set_defaults();
    gen_enable = 1;
    p_aw = 70;
    tick(300);
    gen_enable = 0;
    mismatch   = 1'b1;
    tick();
    mismatch = 1'b0;
    take_fatal();
    // Committed writes drain under the fatal hold; nothing else may leave.
    begin
      int n = 0;
      while (n < 5000 && exp_release.size() != 0) begin
        tick();
        n++;
      end
      if (exp_release.size() != 0) fail("committed writes did not drain under fatal");
    end
    tick(200);
    master_reset = 1'b0;
    finish_test("fail-silent release timing and mismatch drop");
  endtask

  task automatic t_se_rollback(bit outstanding);
    int first;
    Rd  r;
    start_case(MODE_ROLLBACK);
    cfg.se_en  = 4'b0001;
    ckpt_timer = 1000000;
    stream_min = 10;
    stream_max = 20;
    push_write(new_write(MemBase, 1, 4'd0));
    push_read(new_read(SeBase + 32'h10, 0, 4'd2));
    if (outstanding) begin
      hold_r = 1'b1;
      // wait until the read is on the bus
      for (int n = 0; n < 2000 && device_reads == 0; n++) tick();
      if (device_reads != 1) fail("side-effecting read never issued");
      tick(5);
    end else begin
      // held, checkpoint not yet committed
      ckpt_auto = 1'b0;
      tick(20);
      if (device_reads != 0) fail("side-effecting read issued before its checkpoint");
    end
    rollback(30);
    if (outstanding && !irq_mask) fail("interrupt mask not raised after restoring the record");
    if (!outstanding && irq_mask) fail("interrupt mask raised without a record");
    ckpt_auto = 1'b1;
    tick(10);
    hold_r = 1'b0;
    if (outstanding) begin
      // The record and the mask outlive a commit before the read is re-executed.
      ck_force = 1'b1;
      while (!ckpt_commit) tick();
      tick(3);
      if (!irq_mask) fail("interrupt mask dropped by a commit");
    end
    // re-execution after the restore
    push_read(new_read(SeBase + 32'h10, 0, 4'd2));
    first = se_answers.size();
    for (int n = 0; n < 3000 && se_answers.size() == first; n++) tick();
    if (se_answers.size() == first) fail("re-executed side-effecting read never answered");
    tick(5);
    if (irq_mask) fail("interrupt mask still set after the recorded read was answered");
    drain();
    if (device_reads != 1) fail($sformatf("device saw %0d side-effecting reads", device_reads));
    if (se_answers.size() != 0 && se_answers[$] != 32'h5E01) fail("wrong side-effecting data");
    // A side-effecting burst is refused without reaching the device.
    push_read(new_read(SeBase + 32'h20, 2, 4'd3));
    drain();
    if (device_reads != 1) fail("side-effecting burst reached the device");
    cfg.se_en = '0;
    finish_test(
        outstanding ? "rollback with a side-effecting read outstanding"
        : "rollback with a side-effecting read held");
  endtask

  task automatic wait_answer(int first, string what);
    for (int n = 0; n < 3000 && se_answers.size() == first; n++) tick();
    if (se_answers.size() == first) fail({what, " never answered"});
  endtask

  // A checkpoint snapshotted while the side-effecting read is on the bus commits after the
  // answer and ends the record, because its state already follows the read. A rollback to it
  // leaves nothing pending and no mask, and the same read presented again is an ordinary one
  // that waits for a checkpoint of its own and reaches the device again. Its own record is
  // then pending after the next rollback.
  task automatic t_se_late_commit();
    int first;
    Rd  r;
    start_case(MODE_ROLLBACK);
    cfg.se_en = 4'b0001;
    manual_checkpoints(4);
    hold_r = 1'b1;
    push_read(new_read(SeBase + 32'h18, 0, 4'd1));
    tick(5);
    if (!cb_ckpt_req) fail("held side-effecting read requested no checkpoint");
    ck_force = 1'b1;
    for (int n = 0; n < 200 && device_reads == 0; n++) tick();
    if (device_reads != 1) fail("side-effecting read not issued after its checkpoint");

    // checkpoint with its snapshot before the answer, committed after it
    stream_min = 80;
    stream_max = 80;
    ck_force   = 1'b1;
    while (ck_state != CK_STREAM) tick();
    first  = se_answers.size();
    hold_r = 1'b0;
    wait_answer(first, "side-effecting read");
    if (ck_state != CK_STREAM) fail("checkpoint committed before the answer");
    while (!ckpt_commit) tick();
    tick(3);
    rollback(20);
    if (irq_mask) fail("interrupts masked after a rollback to a state that follows the read");

    // the same read again waits for its own checkpoint and reaches the device
    stream_min = 4;
    stream_max = 4;
    tick(4);
    first = se_answers.size();
    r = new_read(SeBase + 32'h18, 0, 4'd1);
    push_read(r);
    tick(20);
    if (!read_waiting(r)) fail("read after the record ended accepted without a checkpoint");
    if (!cb_ckpt_req) fail("read after the record ended requested no checkpoint");
    if (device_reads != 1) fail("read after the record ended issued without a checkpoint");
    ck_force = 1'b1;
    wait_answer(first, "side-effecting read after the record ended");
    if (device_reads != 2)
      fail($sformatf("device saw %0d side-effecting reads, expected 2", device_reads));
    if (se_answers[$] != 32'h5E02) fail("new side-effecting read not answered by the device");
    if (m_replays != 0) fail("read after the record ended answered from the record");

    // its record is pending after the next rollback
    tick(4);
    rollback(10, 1'b1);
    tick(4);
    first = se_answers.size();
    push_read(new_read(SeBase + 32'h18, 0, 4'd1));
    wait_answer(first, "re-executed side-effecting read");
    if (m_replays != 1) fail("re-executed read was not answered from the record");
    if (device_reads != 2) fail($sformatf("device saw %0d side-effecting reads", device_reads));
    if (se_answers[$] != 32'h5E02) fail("re-executed read not answered with the recorded data");
    drain();
    cfg.se_en = '0;
    m_replays = 0;
    finish_test("a commit whose snapshot came while the read was on the bus ends the record");
  endtask

  // A side-effecting read answered and committed, then a rollback with its record pending
  task automatic se_answered_rollback(bit [31:0] addr);
    int first;
    start_case(MODE_ROLLBACK);
    cfg.se_en = 4'b0001;
    manual_checkpoints(4);
    push_read(new_read(addr, 0, 4'd2));
    tick(3);
    ck_force = 1'b1;
    first = se_answers.size();
    wait_answer(first, "side-effecting read");
    tick(2);
    rollback(15, 1'b1);
  endtask

  // A rollback with a record that was answered before the last commit. Interrupts are
  // masked from the cycle after the rollback start, checked against the model every cycle.
  task automatic t_se_mask_window();
    int first;
    se_answered_rollback(SeBase + 32'h28);
    first = se_answers.size();
    push_read(new_read(SeBase + 32'h28, 0, 4'd2));
    wait_answer(first, "re-executed side-effecting read");
    tick(2);
    if (irq_mask) fail("interrupts still masked after the recorded answer");
    if (device_reads != 1) fail($sformatf("device saw %0d side-effecting reads", device_reads));
    drain();
    cfg.se_en = '0;
    m_replays = 0;
    finish_test("interrupt mask from the cycle after the rollback start");
  endtask

  // An ordinary read answered while the record is pending leaves the record and the
  // interrupt mask in place, so the re-executed read after it still comes from the record.
  task automatic t_se_pending_other_read();
    int first;
    se_answered_rollback(SeBase + 32'h30);

    // ordinary read before the re-executed one
    push_read(new_read(MemBase + 32'h40, 0, 4'd3));
    wait_idle();
    for (int n = 0; n < 3000 && outstanding_reads() != 0; n++) tick();
    if (outstanding_reads() != 0) fail("ordinary read never answered");
    tick(2);
    if (!irq_mask) fail("interrupt mask dropped by an ordinary read");

    first = se_answers.size();
    push_read(new_read(SeBase + 32'h30, 0, 4'd2));
    wait_answer(first, "re-executed side-effecting read");
    if (m_replays != 1) fail("re-executed read was not answered from the record");
    tick(2);
    if (irq_mask) fail("interrupts still masked after the recorded answer");
    drain();
    if (device_reads != 1) fail($sformatf("device saw %0d side-effecting reads", device_reads));
    cfg.se_en = '0;
    m_replays = 0;
    finish_test("ordinary read while the record is pending");
  endtask

  // SNAPSHOTS AFTER A SIDE-EFFECTING READ
  // Read r is accepted in t, after the commit of its own checkpoint, and the next
  // snapshot comes in t+k, or for k = 5 once r is on the bus. The bus holds every answer
  // until the case lets it go.
  task automatic se_case_start();
    start_case(MODE_ROLLBACK);
    cfg.se_en = 4'b0001;
    manual_checkpoints(4);
    hold_r = 1'b1;
  endtask

  function automatic string se_snap_when(int k);
    return k < 5 ? $sformatf("in t+%0d", k) : "with the read on the bus";
  endfunction

  function automatic bit accepted_now(Rd r);
    return main_req.ar_valid && main_rsp.ar_ready && ar_todo.size() != 0 && ar_todo[0] == r;
  endfunction

  task automatic se_snapshot_after(Rd r, int k, int words);
    longint commit_at;
    push_read(r);
    tick(3);
    ck_force = 1'b1;
    for (int n = 0; n < 200 && !ckpt_commit; n++) tick();
    if (!ckpt_commit) fail("checkpoint of the side-effecting read never committed");
    commit_at  = longint'(cycle);
    stream_min = words;
    stream_max = words;
    for (int n = 0; n < 20 && !accepted_now(r); n++) tick();
    if (!accepted_now(r)) fail("side-effecting read not accepted after its checkpoint");
    if (k < 5) begin
      tick(k - 1);
    end else begin
      for (int n = 0; n < 200 && device_reads == 0; n++) tick();
      if (device_reads != 1) fail("side-effecting read not issued");
    end
    ck_force = 1'b1;
    for (int n = 0; n < 20 && ck_state != CK_STREAM; n++) tick();
    if (ck_state != CK_STREAM) fail("checkpoint after the read took no snapshot");
    if (r.acc_cycle <= commit_at) fail("side-effecting read accepted by its checkpoint's commit");
    if (k < 5 && snap_cycle != r.acc_cycle + longint'(k))
      fail($sformatf("snapshot in t+%0d, planned in t+%0d", snap_cycle - r.acc_cycle, k));
  endtask

  // That checkpoint commits and ends the record, because its state follows the read. A
  // rollback then leaves nothing pending and no mask, and the read presented again waits for
  // a checkpoint of its own and reaches the device. In variant 1 the first read is still on
  // the bus at the rollback, and its late answer must not reach the main. In variant 2 the
  // read presented again has another address, which would be fatal against a pending record.
  task automatic t_se_snap_commit(int k, int variant);
    string extra[3] = '{
        "",
        ", first answer after the rollback",
        ", then a read of another address"
    };
    bit [31:0] addr = SeBase + 32'h40;
    Rd r;
    int first;
    se_case_start();
    r = new_read(addr, 0, 4'd1);
    se_snapshot_after(r, k, 4);
    for (int n = 0; n < 50 && !ckpt_commit; n++) tick();
    if (!ckpt_commit) fail("checkpoint after the read never committed");
    tick(2);
    if (variant != 1) begin
      first  = se_answers.size();
      hold_r = 1'b0;
      wait_answer(first, "side-effecting read");
      tick(2);
    end
    rollback(10);
    if (irq_mask) fail("interrupts masked after a rollback to a state that follows the read");

    // the read again, an ordinary one
    tick(4);
    if (variant == 2) addr = SeBase + 32'h48;
    r = new_read(addr, 0, 4'd1);
    first = se_answers.size();
    push_read(r);
    tick(20);
    if (!read_waiting(r)) fail("read presented again accepted without a checkpoint of its own");
    if (!cb_ckpt_req) fail("read presented again requested no checkpoint");
    ck_force = 1'b1;
    for (int n = 0; n < 200 && device_reads < 2; n++) tick();
    hold_r = 1'b0;
    wait_answer(first, "side-effecting read presented again");
    if (device_reads != 2)
      fail($sformatf("device saw %0d side-effecting reads, expected 2", device_reads));
    if (se_answers.size() != 0 && se_answers[$] != 32'h5E02)
      fail("read presented again not answered with the device's data");
    if (m_replays != 0) fail("read presented again answered from the record");
    drain();
    cfg.se_en = '0;
    finish_test($sformatf("snapshot %s, commit, then rollback%s", se_snap_when(k), extra[variant]));
  endtask

  // A rollback before that checkpoint commits restores a state from before the read, so the
  // record is pending and the re-run read is answered from it. The main holds back its
  // handshake of that answer, and interrupts stay masked up to it. For odd k the main takes
  // the first answer before the rollback, and for even k the bus answers only after it.
  task automatic t_se_rollback_before_commit(int k);
    Rd  r;
    int first;
    se_case_start();
    r = new_read(SeBase + 32'h50, 0, 4'd3);
    se_snapshot_after(r, k, 60);
    if (k % 2 == 1) begin
      first  = se_answers.size();
      hold_r = 1'b0;
      wait_answer(first, "side-effecting read");
    end
    tick(2);
    if (ck_state != CK_STREAM) fail("checkpoint committed before the rollback");
    rollback(10, 1'b1);
    hold_r = 1'b0;

    // re-run read, its answer held at the port
    tick(4);
    p_rready = 0;
    first = se_answers.size();
    r = new_read(SeBase + 32'h50, 0, 4'd3);
    push_read(r);
    for (int n = 0; n < 200 && !(r.acc_cycle >= 0 && main_rsp.r_valid); n++) tick();
    if (r.acc_cycle < 0 || !main_rsp.r_valid) fail("re-run read not accepted and answered");
    tick(10);
    if (!irq_mask) fail("interrupts unmasked before the main took the answer from the record");
    p_rready = 100;
    wait_answer(first, "re-run side-effecting read");
    tick(2);
    if (irq_mask) fail("interrupts still masked after the answer from the record");
    if (m_replays != 1) fail("re-run read was not answered from the record");
    if (device_reads != 1) fail($sformatf("device saw %0d side-effecting reads", device_reads));
    if (se_answers.size() != 0 && se_answers[$] != 32'h5E01)
      fail("re-run read not answered with the recorded data");
    drain();
    cfg.se_en = '0;
    m_replays = 0;
    finish_test($sformatf("snapshot %s, rollback before its commit", se_snap_when(k)));
  endtask

  // After a rollback with the record pending, a snapshot between the acceptance of the re-run
  // read and the main's handshake of its answer. Its commit ends the record, and interrupts
  // stay masked up to that handshake. A later rollback finds no record and leaves the mask at
  // 0, whether it starts after the handshake or, with early set, before it.
  task automatic t_se_snap_before_handshake(bit early);
    Rd  r;
    int first;
    se_case_start();
    hold_r = 1'b0;
    push_read(new_read(SeBase + 32'h60, 0, 4'd2));
    tick(3);
    ck_force = 1'b1;
    first = se_answers.size();
    wait_answer(first, "side-effecting read");
    tick(2);
    rollback(10, 1'b1);

    // re-run read, then a checkpoint before its handshake
    tick(4);
    p_rready = 0;
    r = new_read(SeBase + 32'h60, 0, 4'd2);
    push_read(r);
    for (int n = 0; n < 200 && r.acc_cycle < 0; n++) tick();
    if (r.acc_cycle < 0) fail("re-run read never accepted");
    commit_now();
    tick(3);
    if (snap_cycle <= r.acc_cycle) fail("snapshot not after the re-run read's acceptance");
    if (!main_rsp.r_valid) fail("answer from the record not shown");
    if (!irq_mask) fail("interrupts unmasked by a commit before the main took the answer");
    if (!early) begin
      first = se_answers.size();
      p_rready = 100;
      wait_answer(first, "re-run side-effecting read");
      tick(2);
      if (irq_mask) fail("interrupts still masked after the answer from the record");
    end
    rollback(10);
    if (irq_mask) fail("interrupts masked after a rollback that finds no record");
    p_rready = 80;

    // the read again reaches the device
    tick(4);
    first = se_answers.size();
    r = new_read(SeBase + 32'h60, 0, 4'd2);
    push_read(r);
    tick(20);
    if (!read_waiting(r)) fail("read after the record ended accepted without a checkpoint");
    ck_force = 1'b1;
    wait_answer(first, "side-effecting read after the record ended");
    if (device_reads != 2)
      fail($sformatf("device saw %0d side-effecting reads, expected 2", device_reads));
    if (se_answers.size() != 0 && se_answers[$] != 32'h5E02)
      fail("read after the record ended not answered by the device");
    if (m_replays != (early ? 0 : 1))
      fail($sformatf("%0d answers from the record taken by the main", m_replays));
    drain();
    cfg.se_en = '0;
    m_replays = 0;
    finish_test(
        early ? "snapshot before the handshake of a re-run read, rollback before it"
        : "snapshot before the handshake of a re-run read, rollback after it");
  endtask

  // A checkpoint that takes its snapshot after the read's own commit and before the read is
  // accepted holds a state from before the read, so its commit after the record is taken
  // leaves the record. A rollback then finds it pending, and the re-run read is answered
  // from it with interrupts masked until then.
  task automatic t_se_snap_before_accept();
    Rd r;
    longint snap_at;
    int first;
    se_case_start();
    hold_r = 1'b0;
    r = new_read(SeBase + 32'h70, 0, 4'd1);
    push_read(r);
    tick(3);
    ck_force = 1'b1;
    for (int n = 0; n < 200 && !ckpt_commit; n++) tick();
    if (!ckpt_commit) fail("checkpoint of the side-effecting read never committed");

    // next snapshot in the cycle after that commit, with the read still waiting
    stream_min = 10;
    stream_max = 10;
    ck_force   = 1'b1;
    for (int n = 0; n < 20 && ck_state != CK_STREAM; n++) tick();
    snap_at = snap_cycle;
    first   = se_answers.size();
    for (int n = 0; n < 50 && r.acc_cycle < 0; n++) tick();
    if (r.acc_cycle < 0) fail("side-effecting read not accepted after its checkpoint");
    else if (r.acc_cycle <= snap_at) fail("side-effecting read accepted before the snapshot");
    for (int n = 0; n < 50 && !ckpt_commit; n++) tick();
    if (!ckpt_commit) fail("checkpoint snapshotted before the read never committed");
    else if (longint'(cycle) <= r.acc_cycle + 4)
      fail($sformatf("snapshot in t%0d committed in t+%0d, before the record was taken",
                     snap_at - r.acc_cycle, longint'(cycle) - r.acc_cycle));
    wait_answer(first, "side-effecting read");
    tick(2);
    rollback(10, 1'b1);

    // re-run read
    tick(4);
    first = se_answers.size();
    push_read(new_read(SeBase + 32'h70, 0, 4'd1));
    wait_answer(first, "re-run side-effecting read");
    tick(2);
    if (m_replays != 1) fail("re-run read was not answered from the record");
    if (device_reads != 1) fail($sformatf("device saw %0d side-effecting reads", device_reads));
    if (se_answers.size() != 0 && se_answers[$] != 32'h5E01)
      fail("re-run read not answered with the recorded data");
    drain();
    cfg.se_en = '0;
    m_replays = 0;
    finish_test("snapshot before the acceptance of a side-effecting read, commit, then rollback");
  endtask

  // Read B is presented while read A is on the bus, and the checkpoint that B waits for takes
  // its snapshot and commits before A is answered. That commit ends the record of A, and B is
  // accepted after it. Each read reaches the device once and returns the device's data.
  task automatic t_se_second_read();
    Rd a;
    Rd b;
    se_case_start();
    a = new_read(SeBase + 32'h10, 0, 4'd1);
    b = new_read(SeBase + 32'h20, 0, 4'd2);
    push_read(a);
    push_read(b);
    tick(3);
    ck_force = 1'b1;
    for (int n = 0; n < 200 && device_reads == 0; n++) tick();
    if (device_reads != 1) fail("first side-effecting read not issued");
    tick(5);
    if (b.acc_cycle >= 0) fail("second side-effecting read accepted without a checkpoint");
    if (!cb_ckpt_req) fail("second side-effecting read requested no checkpoint");
    commit_now();
    tick(20);
    hold_r = 1'b0;
    for (int n = 0; n < 500 && (b.acc_cycle < 0 || outstanding_reads() != 0); n++) tick();
    if (b.acc_cycle < 0) fail("second side-effecting read never accepted");
    else if (b.acc_cycle <= commit_cycle)
      fail("second side-effecting read accepted before the commit that ends the first record");
    if (outstanding_reads() != 0) fail("side-effecting reads not answered");
    drain();
    if (device_reads != 2)
      fail($sformatf("device saw %0d side-effecting reads, expected 2", device_reads));
    cfg.se_en = '0;
    finish_test("second side-effecting read accepted after the commit that ends the first record");
  endtask

  // A buffer full of committed writes that cannot leave requests no checkpoint.
  // COMPARE WAIT
  // A read in a side-effecting window accepted in t is presented on the bus in t+6. A
  // rollback start or fatal fault in t+1 to t+4 drops it with no record, one in t+5 finds
  // it issued and recorded. A re-run read that differs from the record is never accepted
  // and raises the escalation in the cycle after it is first presented.
  realtime se_acc_time;
  realtime se_bus_time;
  realtime se_show_time;
  realtime se_esc_time;
  bit [31:0] se_show_addr;

  always @(posedge clk) begin
    if (rst_n) begin
      if (main_req.ar_valid && main_rsp.ar_ready && in_se(main_req.ar.addr) && se_acc_time < 0)
        se_acc_time = $realtime;
      if (bus_req.ar_valid && in_se(bus_req.ar.addr) && se_bus_time < 0) se_bus_time = $realtime;
      if (main_req.ar_valid && main_req.ar.addr == se_show_addr && se_show_time < 0)
        se_show_time = $realtime;
      if (cb_se_replay && se_esc_time < 0) se_esc_time = $realtime;
    end
  end

  task automatic se_wait_start(flm_mode_e m, bit [31:0] addr);
    start_case(m);
    cfg.se_en = 4'b0001;
    ckpt_timer = 1000000;
    stream_min = 4;
    stream_max = 4;
    se_acc_time = -1;
    se_bus_time = -1;
    push_read(new_read(addr, 0, 4'd2));
    for (int n = 0; n < 3000 && se_acc_time < 0; n++) tick();
    if (se_acc_time < 0) fail("side-effecting read never accepted");
  endtask

  task automatic t_se_compare_wait();
    int first;
    // issue timing in both lockstep modes
    se_wait_start(MODE_ROLLBACK, SeBase + 32'h10);
    tick(10);
    if (se_bus_time - se_acc_time != 60) fail("side-effecting read not presented in t+6");
    drain();
    se_wait_start(MODE_FAIL_SILENT, SeBase + 32'h10);
    tick(10);
    if (se_bus_time - se_acc_time != 60) fail("fail-silent window read not presented in t+6");
    drain();
    if (device_reads != 1) fail("fail-silent window read not issued once");

    // a fault seen in t+k, now in t+1
    for (int k = 1; k <= 5; k++) begin
      se_wait_start(MODE_ROLLBACK, SeBase + 32'h10);
      if (k > 1) tick(k - 1);
      rollback_now(20);
      tick(10);
      if (k < 5 && (device_reads != 0 || se_bus_time >= 0))
        fail($sformatf("read issued after a rollback start in t+%0d", k));
      if (k == 5 && device_reads != 1) fail("read issued before t+5 not seen by the device");
      if (irq_mask != (k == 5)) fail($sformatf("record %0s after a rollback in t+%0d",
                                              k == 5 ? "missing" : "kept", k));
      first = se_answers.size();
      push_read(new_read(SeBase + 32'h10, 0, 4'd2));
      wait_answer(first, "re-run side-effecting read");
      drain();
      if (device_reads != 1)
        fail($sformatf("device saw %0d reads with a rollback in t+%0d", device_reads, k));
    end
    se_wait_start(MODE_FAIL_SILENT, SeBase + 32'h10);
    tick(2);
    mismatch = 1'b1;
    tick();
    mismatch = 1'b0;
    take_fatal();
    tick(20);
    if (device_reads != 0 || se_bus_time >= 0) fail("fail-silent window read issued after a mismatch");
    master_reset = 1'b0;
    record_reset();

    // re-run read with another address
    se_wait_start(MODE_ROLLBACK, SeBase + 32'h10);
    tick(20);
    rollback(20, 1'b1);
    tick(10);
    se_show_addr = SeBase + 32'h18;
    se_show_time = -1;
    se_esc_time = -1;
    push_read(new_read(SeBase + 32'h18, 0, 4'd2));
    tick(20);
    // Without fault collection here the flag stays up until the fatal hold closes the port.
    if (se_esc_time < 0 || se_esc_time - se_show_time != 10)
      fail("escalation not seen in the cycle after the re-run read was first presented");
    if (device_reads != 1) fail("re-run read with another address reached the device");
    // The mask stays under the fatal hold, and the next test starts with a reset.
    take_fatal();
    tick(2);
    if (cb_se_replay) fail("escalation flag still set under the fatal hold");
    tick(20);
    se_show_addr = '0;
    cfg.se_en = '0;
    finish_test("side-effecting read compare wait, drop and record compare");
  endtask

  task automatic t_full_committed();
    int snaps;
    start_case(MODE_ROLLBACK);
    ckpt_timer = 1000000;
    stream_min = 4;
    stream_max = 4;
    hold_aw_ready = 1'b1;
    seen_full = 1'b0;
    for (int i = 0; i < Writes + 1; i++) begin
      void'(push_now(MemBase + 32'(i * 8), 0, 4'(i % 4)));
    end
    for (
        int n = 0;
        n < 2000 && !(aw_todo.size() == 1 && open_writes.size() == 0 && ck_state == CK_IDLE);
        n++
    )
      tick();
    if (aw_todo.size() != 1 || open_writes.size() != 0)
      fail("the first 32 writes were not accepted and committed");
    if (!seen_full) fail("the full buffer never requested a checkpoint");
    snaps = 0;
    for (int n = 0; n < 200; n++) begin
      if (cb_ckpt_req) fail("checkpoint requested by a buffer of committed writes");
      if (log_snap) snaps++;
      tick();
    end
    if (snaps != 0) fail($sformatf("%0d checkpoints started while committed writes wait", snaps));
    hold_aw_ready = 1'b0;
    drain();
    finish_test("full buffer of committed writes requests no checkpoint");
  endtask

  // With no write waiting, a read is accepted in its first cycle at the port.
  task automatic t_read_at_once();
    start_case(MODE_ROLLBACK);
    p_ar = 0;
    push_read(new_read(MemBase + 32'h300, 0, 4'd0));
    while (!main_req.ar_valid) tick();
    if (!main_rsp.ar_ready) fail("read on an idle buffer not accepted at once");
    drain();
    finish_test("read accepted at once with no write waiting");
  endtask

  task automatic t_ar_held();
    start_case(MODE_ROLLBACK);
    hold_ar_ready = 1'b1;
    push_read(new_read(MemBase + 32'h18, 0, 4'd1));
    push_read(new_read(MemBase + 32'h20, 1, 4'd1));
    tick(20);
    if (!bus_req.ar_valid) fail("AR not presented");
    rollback(10);
    tick(10);
    if (!bus_req.ar_valid) fail("AR withdrawn through the rollback");
    hold_ar_ready = 1'b0;
    tick(50);
    push_read(new_read(MemBase + 32'h28, 0, 4'd1));
    drain();
    finish_test("AR held through a rollback until accepted");
  endtask

  task automatic t_can_window();
    start_case(MODE_ROLLBACK);
    cfg.can_win_en = 1'b1;
    can_writes = 0;
    can_share = 40;
    gen_enable = 1;
    tick(3000);
    drain();
    if (can_writes == 0) fail("no CAN register writes");
    $display("  CAN register beats written: %0d", can_writes);
    finish_test("CAN window writes reach the register port once each");
    cfg.can_win_en = 1'b0;
  endtask

  // HELD BEAT CHECK SCENARIOS
  // Fault collection sees an uncorrectable beat in E and reacts from E+1.
  task automatic take_fatal();
    fatal = 1'b1;
    clear_main();
  endtask

  // The main half is held in reset and its outstanding requests are forgotten.
  task automatic clear_main();
    master_reset = 1'b1;
    aw_todo.delete();
    w_todo.delete();
    ar_todo.delete();
    w_active.delete();
    exp_b.delete();
    for (int id = 0; id < 16; id++) rd_out[id].delete();
    beats_owed = 0;
  endtask

  task automatic wait_ue(int limit, bit react = 1'b1);
    int n = 0;
    while (!ue_since_reset && n < limit) begin
      tick();
      n++;
    end
    if (!ue_since_reset) fail("uncorrectable beat never reported");
    else if (react) take_fatal();
  endtask

  task automatic wait_accepted(int limit = 2000);
    for (int n = 0; n < limit && (aw_todo.size() != 0 || w_todo.size() != 0); n++) tick();
    if (aw_todo.size() != 0 || w_todo.size() != 0) fail("writes not accepted");
  endtask

  task automatic commit_now();
    longint start = longint'(cycle);
    ck_force = 1'b1;
    for (int n = 0; n < 2000 && commit_cycle < start; n++) tick();
    if (commit_cycle < start) fail("checkpoint never committed");
  endtask

  // Every write older than the uncorrectable one leaves in full.
  task automatic wait_older_left(int limit = 5000);
    int n = 0;
    while (n < limit && (exp_release.size() != 0 || bus_w_list.size() != 0 || can_cur != null)) begin
      tick();
      n++;
    end
    if (n < limit) return;
    fail($sformatf("older writes did not leave: %0d waiting", exp_release.size()));
    if (exp_release.size() != 0)
      $display(
          "  oldest waiting: write %0d seq %0d len %0d window %0d, taken in %0d, %0d beats read, %0d on the bus",
          exp_release[0].uid,
          exp_release[0].seq,
          exp_release[0].len,
          exp_release[0].can,
          exp_release[0].take,
          exp_release[0].beats_read,
          exp_release[0].w_seen
      );
    if (ue_held.size() != 0) $display("  held from seq %0d", ue_held[0].seq);
  endtask

  // One write on an idle buffer. Its command is taken in R and decoded in R+1, beat i is read
  // in R+2+i, its result is reported in R+i+5 and the AW is presented in R+AWLEN+6.
  task automatic t_held_timing(flm_mode_e m, string name);
    int lens[2] = '{0, MaxBurst - 1};
    for (int l = 0; l < 2; l++) begin
      for (int c = 0; c < 5; c++) begin
        Wr w;
        int len = lens[l];
        longint start;
        longint r;
        longint exp_ce[$];
        start_case(m);
        manual_checkpoints(2);
        p_awready = 100;
        w_ready_free = 1'b1;
        w = new_write(MemBase + 32'h200, len, 4'd1);
        w.aw_delay = 0;
        case (c)
          1: set_flip(w, 0, 1);
          2: set_flip(w, len, 1);
          3: begin
            // later beats of the write are neither checked nor counted
            set_flip(w, 0, 2);
            if (len > 0) begin
              set_flip(w, 1, 1);
              set_flip(w, len, 1);
            end
          end
          4: begin
            if (len > 0) set_flip(w, 0, 1);
            set_flip(w, len, 2);
          end
          default: ;
        endcase
        start = longint'(cycle);
        push_write(w);
        wait_accepted();
        if (m == MODE_ROLLBACK) begin
          commit_now();
          r = commit_cycle + 1;
        end else begin
          r = w.done_cycle + (m == MODE_SPLIT ? 1 : 5);
        end
        for (int b = 0; b <= len && (w.ue_beat < 0 || b < w.ue_beat); b++) begin
          if (w.flips[b] == 1) exp_ce.push_back(r + longint'(b) + 5);
        end
        if (w.ue_beat >= 0) begin
          wait_ue(200);
          tick(60);
          if (ue_cycles.size() != 1 || ue_cycles[0] != r + longint'(w.ue_beat) + 5)
            fail(
                $sformatf(
                "uncorrectable beat %0d of %0d not reported in R+%0d", w.ue_beat, len, w.ue_beat + 5
                ));
          if (w.rel_cycle != 0) fail("write with an uncorrectable beat presented");
        end else begin
          drain();
          if (w.rel_cycle != r + longint'(len) + 6)
            fail($sformatf(
                 "AW of a %0d-beat write presented in R+%0d, expected R+%0d",
                 len + 1,
                 w.rel_cycle - r,
                 len + 6
                 ));
        end
        if (ce_cycles.size() != exp_ce.size()) begin
          fail($sformatf(
               "%0d corrected beats reported, %0d expected (case %0d, %0d beats)",
               ce_cycles.size(),
               exp_ce.size(),
               c,
               len + 1
               ));
        end else begin
          foreach (exp_ce[i])
          if (ce_cycles[i] != exp_ce[i])
            fail($sformatf(
                 "correction reported in R+%0d, expected R+%0d", ce_cycles[i] - r, exp_ce[i] - r));
        end
      end
    end
    finish_test(name);
  endtask

  // Older writes hold more than 20 beats and wait for the bus, so the uncorrectable beat is
  // found only once they start to leave.
  task automatic t_ue_order(flm_mode_e m, bit ue_last, bit ue_can, string name);
    Wr  ws  [6];
    int lens[6] = '{MaxBurst - 1, 0, 3, MaxBurst - 1, 0, MaxBurst - 1};
    start_case(m);
    cfg.can_win_en = 1'b1;
    manual_checkpoints(2);
    p_awready = 50;
    p_wready = 50;
    hold_aw_ready = 1'b1;
    foreach (ws[i]) begin
      bit can = i == 1 || i == 5 || (i == 3 && ue_can);
      ws[i] =
          new_write(can ? CanBase + 32'(i * 'h100) : MemBase + 32'(i * 'h400), lens[i], 4'(i % 3));
      ws[i].aw_delay = 0;
    end
    set_flip(ws[0], 0, 1);
    set_flip(ws[0], lens[0], 1);
    set_flip(ws[1], 0, 1);
    set_flip(ws[2], 2, 1);
    if (ue_last) begin
      set_flip(ws[3], 0, 1);
      set_flip(ws[3], lens[3], 2);
    end else begin
      set_flip(ws[3], 0, 2);
      set_flip(ws[3], 1, 1);
      set_flip(ws[3], lens[3], 1);
    end
    set_flip(ws[4], 0, 1);
    set_flip(ws[5], 3, 1);
    foreach (ws[i]) push_write(ws[i]);
    wait_accepted();
    if (m == MODE_ROLLBACK) commit_now();
    tick(10);
    if (ue_since_reset) fail("uncorrectable beat checked while 21 older beats wait");
    hold_aw_ready = 1'b0;
    wait_ue(3000);
    wait_older_left();
    if (ue_held.size() != 3 || ue_held[0] != ws[3])
      fail("release did not stop at the write with the uncorrectable beat");
    tick(300);
    cfg.can_win_en = 1'b0;
    finish_test(name);
  endtask

  // Committed writes drain during a rollback, and the uncorrectable beat comes then.
  task automatic t_ue_in_rollback();
    Wr ws[4];
    longint rb_cycle;
    start_case(MODE_ROLLBACK);
    manual_checkpoints(2);
    p_awready = 60;
    p_wready = 60;
    hold_aw_ready = 1'b1;
    ws[0] = new_write(MemBase + 32'h000, MaxBurst - 1, 4'd0);
    ws[1] = new_write(MemBase + 32'h400, MaxBurst - 1, 4'd1);
    ws[2] = new_write(MemBase + 32'h800, 0, 4'd2);
    ws[3] = new_write(MemBase + 32'hC00, 1, 4'd0);
    set_flip(ws[0], 5, 1);
    set_flip(ws[1], MaxBurst - 1, 1);
    set_flip(ws[2], 0, 2);
    set_flip(ws[3], 0, 1);
    foreach (ws[i]) push_at_once(ws[i]);
    wait_accepted();
    commit_now();
    tick(10);
    @(posedge clk);
    #2;
    rb_start = 1'b1;
    clear_main();
    rb_cycle = longint'(cycle);
    tick();
    rb_start = 1'b0;
    hold_aw_ready = 1'b0;
    wait_ue(3000);
    if (ue_cycles.size() != 0 && ue_cycles[0] <= rb_cycle)
      fail("uncorrectable beat reported before the rollback started");
    wait_older_left();
    if (ue_held.size() != 2 || ue_held[0] != ws[2])
      fail("release did not stop at the write with the uncorrectable beat");
    tick(300);
    finish_test("uncorrectable held beat during a rollback");
  endtask

  // Writes still leave under an earlier fatal fault, are checked and counted, and an
  // uncorrectable beat stops them.
  task automatic t_ue_after_fatal();
    Wr ws[5];
    longint fatal_cycle;
    start_case(MODE_FAIL_SILENT);
    cfg.can_win_en = 1'b1;
    p_awready = 60;
    p_wready = 60;
    hold_aw_ready = 1'b1;
    ws[0] = new_write(MemBase + 32'h000, MaxBurst - 1, 4'd0);
    ws[1] = new_write(MemBase + 32'h400, MaxBurst - 1, 4'd1);
    ws[2] = new_write(CanBase + 32'h040, 0, 4'd2);
    ws[3] = new_write(MemBase + 32'h800, 1, 4'd0);
    ws[4] = new_write(MemBase + 32'hC00, 0, 4'd1);
    set_flip(ws[0], 0, 1);
    set_flip(ws[1], MaxBurst - 1, 1);
    set_flip(ws[2], 0, 1);
    set_flip(ws[3], 0, 1);
    set_flip(ws[3], 1, 2);
    set_flip(ws[4], 0, 1);
    foreach (ws[i]) push_at_once(ws[i]);
    wait_accepted();
    tick(10);
    take_fatal();
    fatal_cycle = longint'(cycle);
    tick(5);
    hold_aw_ready = 1'b0;
    wait_ue(3000, 1'b0);
    if (ue_cycles.size() != 0 && ue_cycles[0] <= fatal_cycle)
      fail("uncorrectable beat reported before the fatal fault");
    wait_older_left();
    if (ue_held.size() != 2 || ue_held[0] != ws[3])
      fail("release did not stop at the write with the uncorrectable beat");
    tick(300);
    cfg.can_win_en = 1'b0;
    finish_test("uncorrectable held beat after an earlier fatal fault");
  endtask

  // A write that a rollback drops is never read. The next write takes the words of the
  // oldest dropped write that took words, here behind an error burst, and a drop of an
  // error burst alone moves nothing. A flip in each later write shows where it went.
  task automatic t_dropped_upset();
    Wr ws[6];
    Wr long1;
    Wr long2;
    start_case(MODE_ROLLBACK);
    manual_checkpoints(2);
    ws[0] = new_write(MemBase + 32'h000, 1, 4'd0);
    long1 = new_write(MemBase + 32'h100, MaxBurst + 1, 4'd1);
    ws[1] = new_write(MemBase + 32'h400, 3, 4'd1);
    ws[2] = new_write(MemBase + 32'h800, 0, 4'd2);
    ws[3] = new_write(MemBase + 32'hC00, 3, 4'd3);
    long2 = new_write(MemBase + 32'h200, MaxBurst, 4'd0);
    ws[4] = new_write(MemBase + 32'h600, 2, 4'd2);
    set_flip(ws[0], 1, 1);
    set_flip(ws[1], 0, 2);
    set_flip(ws[1], 2, 1);
    set_flip(ws[2], 0, 1);
    set_flip(ws[4], 2, 1);
    long1.aw_delay = 0;
    long2.aw_delay = 0;
    for (int i = 0; i < 5; i++) ws[i].aw_delay = 0;
    push_write(ws[0]);
    wait_accepted();
    commit_now();
    push_write(long1);
    push_write(ws[1]);
    wait_accepted();
    tick(3);
    rollback(5);
    push_write(ws[2]);
    push_write(ws[3]);
    wait_accepted();
    if (ws[2].base_word != ws[1].base_word) fail("model did not reuse the dropped words");
    commit_now();
    drain();
    push_write(long2);
    wait_accepted();
    tick(3);
    rollback(5);
    push_write(ws[4]);
    wait_accepted();
    if (ws[4].base_word != (ws[3].base_word + ws[3].len + 1) % BeatWords)
      fail("model moved the words after dropping an error burst alone");
    commit_now();
    drain();
    finish_test("upsets in writes that a rollback drops, and the words after the drop");
  endtask

  task automatic wait_cycle(longint target);
    while (longint'(cycle) < target) tick();
  endtask

  // Fault collection sees a fatal fault in t+offset of a write completed in t. The write
  // leaves only when the fault comes after t+4.
  task automatic t_fs_fault_gate(int offset);
    Wr older;
    Wr w;
    start_case(MODE_FAIL_SILENT);
    older = new_write(MemBase + 32'h000, 1, 4'd0);
    w = new_write(MemBase + 32'h400, 2, 4'd1);
    set_flip(older, 1, 1);
    set_flip(w, 0, 1);
    push_at_once(older);
    wait_accepted();
    tick(3);
    push_at_once(w);
    wait_accepted();
    wait_cycle(w.done_cycle + longint'(offset));
    fatal_seen = 1'b1;
    tick();
    fatal_seen = 1'b0;
    take_fatal();
    for (int n = 0; n < 300 && (exp_release.size() != 0 || bus_w_list.size() != 0); n++) tick();
    if (exp_release.size() != 0 || bus_w_list.size() != 0) fail("cleared writes did not leave");
    if (offset <= 4 && w.rel_cycle != 0) fail("write released after a fatal fault in t+4");
    if (offset > 4 && w.w_seen != w.len + 1) fail("write cleared before the fault did not leave");
    tick(100);
    finish_test($sformatf("fail-silent release with a fatal fault seen in t+%0d", offset));
  endtask

  // Split writes take no beat space and have no burst limit, to the bus and to the CAN
  // window.
  task automatic t_split_long();
    int lens[4] = '{MaxBurst, 2 * MaxBurst - 1, 255, 0};
    start_case(MODE_SPLIT);
    cfg.can_win_en = 1'b1;
    can_writes = 0;
    for (int rep = 0; rep < 2; rep++) begin
      p_awready = rep == 0 ? 100 : 40;
      p_wready  = rep == 0 ? 100 : 40;
      foreach (lens[i]) begin
        Wr bus = new_write(MemBase + 32'(i * 'h1000), lens[i], 4'(i));
        Wr can = new_write(CanBase + 32'(i * 'h10), lens[i], 4'(i + 4));
        push_write(bus);
        push_write(can);
      end
      drain();
    end
    if (can_writes != 2 * (MaxBurst + 1 + 2 * MaxBurst + 256 + 1))
      fail($sformatf("%0d CAN register writes", can_writes));
    cfg.can_win_en = 1'b0;
    finish_test("split mode bursts of 17, 32 and 256 beats to the bus and the CAN window");
  endtask

  // Held writes still wait for the bus when the mode becomes split. They are checked and
  // leave first, and the split writes follow in order.
  task automatic t_split_after_held();
    Wr held[3];
    start_case(MODE_ROLLBACK);
    cfg.can_win_en = 1'b1;
    manual_checkpoints(2);
    hold_aw_ready = 1'b1;
    held[0] = new_write(MemBase + 32'h000, MaxBurst - 1, 4'd0);
    held[1] = new_write(CanBase + 32'h080, 1, 4'd1);
    held[2] = new_write(MemBase + 32'h400, MaxBurst - 1, 4'd2);
    set_flip(held[0], 3, 1);
    set_flip(held[1], 1, 1);
    set_flip(held[2], MaxBurst - 1, 1);
    foreach (held[i]) push_at_once(held[i]);
    wait_accepted();
    commit_now();
    for (int n = 0; n < 200 && exp_b.size() != 0; n++) tick();
    tick(2);
    mode = MODE_SPLIT;
    push_write(new_write(MemBase + 32'h800, 2 * MaxBurst, 4'd0));
    push_write(new_write(CanBase + 32'h100, 0, 4'd1));
    push_write(new_write(MemBase + 32'hC00, 1, 4'd2));
    tick(40);
    hold_aw_ready = 1'b0;
    p_awready = 50;
    p_wready = 50;
    drain();
    cfg.can_win_en = 1'b0;
    finish_test("held writes drain ahead of split writes after a mode change");
  endtask

  // An error burst leaves its entry flagged after it is passed. Split writes accepted in
  // consecutive cycles reach that entry again, and the one loaded into it must still go to
  // the bus with its beats and get its B.
  task automatic t_split_after_error_burst();
    int last = Writes - 1;
    Wr split_writes[3];
    Wr first;
    Wr second;
    start_case(MODE_FAIL_SILENT);
    ready_bus();

    // error burst in entry 0
    begin
      Wr w = push_now(MemBase + 32'h000, MaxBurst, 4'd1);
      drain();
      if (w.entry != 0) fail($sformatf("error burst loaded into entry %0d", w.entry));
    end

    // tail up to the last entry
    for (int i = 1; i < last; i++) begin
      void'(push_now(MemBase + 32'(i * 8), 0, 4'(i % 4)));
    end
    drain();

    mode = MODE_SPLIT;
    tick(2);
    foreach (split_writes[i]) begin
      split_writes[i] = new_write(MemBase + 32'h800 + 32'(i * 'h100), 3, 4'(i));
      push_at_once(split_writes[i]);
    end
    drain();
    first  = split_writes[0];
    second = split_writes[1];
    if (first.entry != last || second.entry != 0)
      fail($sformatf("split writes loaded into entries %0d and %0d", first.entry, second.entry));
    if (second.aw_cycle != first.aw_cycle + 1)
      fail($sformatf("split AWs accepted in cycles %0d and %0d", first.aw_cycle, second.aw_cycle));
    finish_test("split writes reload the entry of a passed error burst back to back");
  endtask

  // Consecutive 16-beat writes leave at one beat per cycle, corrections included.
  task automatic t_release_throughput();
    int count = 7;
    int beats = count * MaxBurst;
    start_case(MODE_ROLLBACK);
    manual_checkpoints(2);
    p_awready = 100;
    w_ready_free = 1'b1;
    for (int i = 0; i < count; i++) begin
      Wr w = new_write(MemBase + 32'(i * 'h80), MaxBurst - 1, 4'(i % 4));
      w.aw_delay = 0;
      if (i % 2 == 1) set_flip(w, (i * 5) % MaxBurst, 1);
      push_write(w);
    end
    wait_accepted();
    bus_w_cycles.delete();
    commit_now();
    drain();
    for (int n = 0; n < 100 && bus_w_list.size() != 0; n++) tick();
    if (bus_w_cycles.size() != beats) begin
      fail($sformatf("%0d W beats on the bus, expected %0d", bus_w_cycles.size(), beats));
    end else begin
      $display("  %0d beats left in %0d cycles", beats,
               bus_w_cycles[beats-1] - bus_w_cycles[0] + 1);
      if (bus_w_cycles[beats-1] - bus_w_cycles[0] != longint'(beats) - 1)
        fail("back-to-back 16-beat writes did not leave at one beat per cycle");
    end
    finish_test("back-to-back 16-beat writes leave at one beat per cycle");
  endtask

  // A held write keeps the target of its AW acceptance when CAN_WIN is rewritten, and an
  // AW or AR already on the bus stays there.
  // An AW presented in the cycle in which snap_req and halt of a split-to-lockstep change
  // rise waits until the cycle after the release, and leaves once, as a fail-silent write.
  task automatic t_mode_change_entry();
    Wr w;
    start_case(MODE_SPLIT);
    manual_checkpoints(4);
    ready_bus();
    stat_mc_wait = 0;
    tick(5);
    w = new_write(MemBase + 32'h100, 1, 4'd1);
    w.aw_delay = 0;
    ck_force = 1'b1;
    mc_next = 1'b1;
    push_write(w);
    while (!ckpt_commit) tick();
    tick(20);
    mode = MODE_FAIL_SILENT;
    tick(12);
    if (aw_todo.size() != 1) fail("the waiting AW was accepted while the pair was halted");
    halt = 1'b0;
    for (int n = 0; n < 200 && aw_todo.size() != 0; n++) tick();
    if (aw_todo.size() != 0) fail("the waiting AW was not accepted after the release");
    if (stat_mc_wait == 0) fail("no AW waited at the closed port");
    drain();
    finish_test("AW waiting at a split-to-lockstep checkpoint, accepted after the entry");
  endtask

  // The bus holds AWREADY low until the buffer is full and the next AW waits. The change from
  // fail-silent to rollback frees room while the pair is halted, and the waiting write is
  // accepted only after the release, in rollback mode. A rollback before the next commit
  // drops it, so it never reaches the bus.
  task automatic t_mode_change_full();
    start_case(MODE_FAIL_SILENT);
    manual_checkpoints(6);
    p_wready = 100;
    hold_aw_ready = 1'b1;
    stat_mc_wait = 0;
    for (int i = 0; i <= Writes; i++) begin
      void'(push_now(MemBase + 32'(i * 8), 0, 4'(i % 4)));
    end
    for (int n = 0; n < 2000 && !(aw_todo.size() == 1 && w_todo.size() == 0); n++) tick();
    tick(10);
    if (aw_todo.size() != 1) fail("the buffer did not fill with one AW waiting");
    ck_force = 1'b1;
    mc_next  = 1'b1;
    while (ck_state != CK_STREAM) tick();
    hold_aw_ready = 1'b0;
    p_awready = 100;
    while (!ckpt_commit) tick();
    tick(40);
    if (aw_todo.size() != 1) fail("the waiting AW was accepted while the pair was halted");
    mode = MODE_ROLLBACK;
    tick();
    halt = 1'b0;
    for (int n = 0; n < 200 && aw_todo.size() != 0; n++) tick();
    if (aw_todo.size() != 0) fail("the waiting AW was not accepted after the release");
    tick(3);
    rollback(4);
    drain();
    if (stat_mc_wait == 0) fail("no AW waited at the closed port");
    finish_test("full buffer at a fail-silent to rollback change, then a rollback");
  endtask

  task automatic t_can_win_change();
    Wr can_write;
    Wr bus_write;
    start_case(MODE_ROLLBACK);
    cfg.can_win_en = 1'b1;
    manual_checkpoints(2);
    can_writes = 0;
    can_write = new_write(CanBase + 32'h018, 1, 4'd0);
    bus_write = new_write(MemBase + 32'h3_0000, 2, 4'd1);
    can_write.aw_delay = 0;
    bus_write.aw_delay = 0;
    push_write(can_write);
    push_write(bus_write);
    wait_accepted();
    // the window moves onto the bus write and off the CAN write
    cfg.can_win_base = MemBase + 32'h3_0000;
    hold_aw_ready = 1'b1;
    hold_ar_ready = 1'b1;
    commit_now();
    push_read(new_read(MemBase + 32'h5_0000, 0, 4'd2));
    tick(40);
    if (!bus_req.aw_valid || !bus_req.ar_valid) fail("AW or AR not presented on the bus");
    cfg.can_win_base = MemBase + 32'h5_0000;
    tick(5);
    cfg.can_win_en = 1'b0;
    tick(5);
    hold_aw_ready = 1'b0;
    hold_ar_ready = 1'b0;
    drain();
    if (can_writes != 2) fail($sformatf("%0d CAN register writes, expected 2", can_writes));
    cfg.can_win_base = CanBase;
    finish_test("held writes keep their target when CAN_WIN changes");
  endtask

  task automatic t_reset_under_traffic();
    start_case(MODE_FAIL_SILENT);
    gen_enable = 1;
    tick(400);
    gen_enable = 0;
    do_reset(2);
    gen_enable = 1;
    tick(400);
    drain();
    finish_test("reset under traffic");
  endtask


  // HELD COMMAND CHECK
  // Take cycles of writes that may leave from R[k] on an idle, ready bus: the latest of R, the
  // cycle after the take before and the cycle before the last beat of the write before.
  function automatic void predict_takes(Wr ws[$], longint r[$], ref longint t[$]);
    t.delete();
    foreach (ws[k]) begin
      longint take = r[k];
      if (k > 0) begin
        if (t[k-1] + 1 > take) take = t[k-1] + 1;
        if (!ws[k-1].long_burst && t[k-1] + 1 + longint'(ws[k-1].len) > take)
          take = t[k-1] + 1 + longint'(ws[k-1].len);
      end
      t.push_back(take);
    end
  endfunction

  function automatic void expect_cycles(string what, longint seen[$], longint want[$], longint r);
    if (seen.size() != want.size()) begin
      fail($sformatf("%0d %s reported, %0d expected", seen.size(), what, want.size()));
    end else begin
      foreach (want[i])
      if (seen[i] != want[i])
        fail($sformatf("%s reported in R+%0d, expected R+%0d", what, seen[i] - r, want[i] - r));
    end
  endfunction

  task automatic cmd_setup(flm_mode_e m);
    start_case(m);
    cfg.can_win_en = 1'b1;
    manual_checkpoints(2);
    p_awready = 100;
    w_ready_free = 1'b1;
  endtask

  // Waits for every write to be accepted and, in rollback mode, commits them. R of each
  // write follows.
  task automatic cmd_release(Wr ws[$], ref longint r[$]);
    foreach (ws[i]) push_at_once(ws[i]);
    wait_accepted();
    if (mode == MODE_ROLLBACK) commit_now();
    r.delete();
    foreach (ws[i]) r.push_back(mode == MODE_ROLLBACK ? commit_cycle + 1 : ws[i].done_cycle + 5);
  endtask

  // Single and double flips in each field group of the command of every write in a sequence
  // of a bus write, an error burst, a window write and a bus write.
  task automatic t_cmd_matrix(flm_mode_e m, string name);
    string groups[8] = '{
        "address",
        "length",
        "other AW fields",
        "interval tag",
        "CAN target",
        "error-burst flag",
        "beat base",
        "check bits"
    };
    int low[8] = '{25, 17, 0, 61, 62, 63, 64, 72};
    int high[8] = '{56, 24, 16, 61, 62, 63, 70, 79};
    for (int g = 0; g < 8; g++) begin
      for (int pos = 0; pos < 4; pos++) begin
        for (int n = 1; n <= 2; n++) begin
          Wr ws[$];
          longint r[$];
          longint t[$];
          longint want_ce[$];
          longint want_ue[$];
          int b1;
          int b2;
          int errors_before = errors;
          cmd_setup(m);
          ws.push_back(new_write(MemBase + 32'h100, 1, 4'd1));
          ws.push_back(new_write(MemBase + 32'h2000, MaxBurst + 1, 4'd2));
          ws.push_back(new_write(CanBase + 32'h040, 0, 4'd3));
          ws.push_back(new_write(MemBase + 32'h4000, 3, 4'd0));
          b1 = pick(low[g], high[g]);
          ws[pos].plan_bits.push_back(b1);
          if (n == 2) begin
            do
            b2 = pick(low[g] == high[g] ? 0 : low[g], low[g] == high[g] ? BeatWordW - 1 : high[g]);
            while (b2 == b1);
            ws[pos].plan_bits.push_back(b2);
          end
          cmd_release(ws, r);
          predict_takes(ws, r, t);
          if (n == 1) begin
            want_ce.push_back(t[pos] + 2);
            drain();
            foreach (ws[i]) begin
              if (!ws[i].long_burst && !ws[i].can && ws[i].rel_cycle == 0)
                fail($sformatf("write %0d did not leave", i));
              if (ws[i].can && !ws[i].can_done) fail("window write did not leave");
            end
          end else begin
            int held = 0;
            want_ue.push_back(t[pos] + 2);
            for (int i = pos; i < 4; i++) if (!ws[i].long_burst) held++;
            wait_ue(200);
            wait_older_left();
            tick(60);
            if (ue_held.size() != held || (held != 0 && ue_held[0].seq < ws[pos].seq))
              fail("release did not stop at the write with the uncorrectable command");
          end
          expect_cycles("corrected commands", cmd_ce_cycles, want_ce, r[0]);
          expect_cycles("uncorrectable results", ue_cycles, want_ue, r[0]);
          if (errors != errors_before)
            $display(
                "  case: %s, write %0d, %0d flips, bits %0d %0d",
                groups[g],
                pos,
                n,
                b1,
                n == 2 ? b2 : -1
            );
          cfg.can_win_en = 1'b0;
        end
      end
    end
    finish_test(name);
  endtask

  // The check sees the stored word at the end of the take cycle T. Heads of 16 beats, one beat
  // and an error burst put T of the write behind them in C+17, C+2 and C+2.
  task automatic t_cmd_take_edge();
    int head_lens[3] = '{MaxBurst - 1, 0, MaxBurst + 1};
    for (int h = 0; h < 3; h++) begin
      for (int c = 0; c < 4; c++) begin
        Wr ws[$];
        longint r[$];
        longint t[$];
        longint want_ce[$];
        longint want_ue[$];
        bit seen_second;
        longint at;
        cmd_setup(MODE_ROLLBACK);
        ws.push_back(new_write(MemBase + 32'h000, head_lens[h], 4'd0));
        ws.push_back(new_write(MemBase + 32'h1000, 0, 4'd1));
        if (c != 2) ws[1].plan_bits.push_back(30);
        cmd_release(ws, r);
        predict_takes(ws, r, t);
        if (h == 0 && t[1] != commit_cycle + 17) fail("take cycle model differs from the example");
        // flips in T, in T+1, in T+1 alone, and well before T
        case (c)
          0: at = t[1];
          1, 2: at = t[1] + 1;
          default: at = h == 0 ? commit_cycle + 4 : t[1] - 1;
        endcase
        seen_second = at <= t[1];
        flip_cmd(ws[1], 45, longint'(at), seen_second);
        if (ws[1].cmd_seen == 2) begin
          want_ue.push_back(t[1] + 2);
          wait_ue(200);
          wait_older_left();
          tick(40);
          if (ws[1].rel_cycle != 0) fail("write with an uncorrectable command presented");
        end else begin
          if (ws[1].cmd_seen == 1) want_ce.push_back(t[1] + 2);
          drain();
          if (ws[1].rel_cycle == 0) fail("write behind the head did not leave");
        end
        expect_cycles("corrected commands", cmd_ce_cycles, want_ce, r[0]);
        expect_cycles("uncorrectable results", ue_cycles, want_ue, r[0]);
        cfg.can_win_en = 1'b0;
      end
    end
    finish_test("command flips in, before and after the take cycle");
  endtask

  // A flip in the acceptance cycle is overwritten by the stored word, and one in the next
  // cycle is in it.
  task automatic t_cmd_load_cycle(flm_mode_e m, string name);
    Wr ws[$];
    longint r[$];
    longint t[$];
    longint want_ce[$];
    cmd_setup(m);
    ws.push_back(new_write(MemBase + 32'h000, 2, 4'd0));
    ws.push_back(new_write(MemBase + 32'h1000, 0, 4'd1));
    ws.push_back(new_write(CanBase + 32'h080, 1, 4'd2));
    ws[0].load_bit = 40;
    ws[1].load_bit = 20;
    ws[1].plan_bits.push_back(70);
    ws[2].load_bit = 62;
    ws[2].plan_bits.push_back(62);
    cmd_release(ws, r);
    predict_takes(ws, r, t);
    want_ce.push_back(t[1] + 2);
    want_ce.push_back(t[2] + 2);
    drain();
    for (int n = 0; n < 20 && can_cur != null; n++) tick();
    foreach (ws[i])
      if (ws[i].rel_cycle == 0 && !ws[i].can_done) fail($sformatf("write %0d did not leave", i));
    expect_cycles("corrected commands", cmd_ce_cycles, want_ce, r[0]);
    if (ue_cycles.size() != 0) fail("uncorrectable result from a flip in the acceptance cycle");
    cfg.can_win_en = 1'b0;
    finish_test(name);
  endtask

  // An uncorrectable command and an uncorrectable beat in one write make one result, at the
  // command's E, and no beat of the write is read.
  task automatic t_cmd_beat_same_write(flm_mode_e m, string name);
    Wr ws[$];
    longint r[$];
    longint t[$];
    longint want_ue[$];
    cmd_setup(m);
    ws.push_back(new_write(MemBase + 32'h000, 1, 4'd0));
    ws.push_back(new_write(MemBase + 32'h1000, 3, 4'd1));
    set_flip(ws[0], 1, 1);
    set_flip(ws[1], 1, 1);
    set_flip(ws[1], 2, 2);
    ws[1].plan_bits.push_back(3);
    ws[1].plan_bits.push_back(66);
    cmd_release(ws, r);
    predict_takes(ws, r, t);
    want_ue.push_back(t[1] + 2);
    wait_ue(200);
    wait_older_left();
    tick(40);
    expect_cycles("uncorrectable results", ue_cycles, want_ue, r[0]);
    if (ce_cycles.size() != 1) fail("a beat of the write with the uncorrectable command was read");
    if (ws[0].rel_cycle == 0 || ws[1].rel_cycle != 0) fail("release did not stop at the command");
    finish_test(name);
  endtask

  // The command of w2 is decoded while the last beats of w1 are checked, so its result comes
  // first. With an uncorrectable last beat w1 stays held and both results are reported.
  // With a corrected one w1 leaves in full.
  task automatic t_cmd_ue_behind_check(flm_mode_e m, string name);
    for (int v = 0; v < 2; v++) begin
      Wr ws[$];
      longint r[$];
      longint t[$];
      longint want_ue[$];
      longint want_ce[$];
      cmd_setup(m);
      ws.push_back(new_write(MemBase + 32'h000, 3, 4'd0));
      ws.push_back(new_write(MemBase + 32'h1000, 0, 4'd1));
      set_flip(ws[0], 3, v == 0 ? 2 : 1);
      ws[1].plan_bits.push_back(10);
      ws[1].plan_bits.push_back(50);
      cmd_release(ws, r);
      predict_takes(ws, r, t);
      want_ue.push_back(t[1] + 2);
      if (v == 0) begin
        want_ue.push_back(t[0] + 2 + 3 + 3);
      end else begin
        want_ce.push_back(t[0] + 2 + 3 + 3);
      end
      wait_ue(200);
      wait_older_left();
      tick(40);
      expect_cycles("uncorrectable results", ue_cycles, want_ue, r[0]);
      expect_cycles("corrected beats", ce_cycles, want_ce, r[0]);
      if (v == 0 && ws[0].rel_cycle != 0) fail("write with an uncorrectable beat presented");
      if (v == 1 && ws[0].w_seen != ws[0].len + 1) fail("older write did not leave in full");
      if (ws[1].rel_cycle != 0) fail("write with an uncorrectable command presented");
    end
    finish_test(name);
  endtask

  // An uncorrectable beat d beats before the end of w0, and one or two flipped bits in the
  // command of the single-beat write w1 behind it. With E the beat's E, w1 is taken in
  // E-4+d, so its result comes before E, in E and after E for d = 1 to 3, and for d = 4 it
  // is never taken. Two uncorrectable results in one cycle show as one.
  task automatic t_cmd_after_ue_beat(flm_mode_e m, string name);
    for (int d = 0; d <= 4; d++) begin
      for (int n = 1; n <= 2; n++) begin
        Wr ws[$];
        longint r[$];
        longint t[$];
        longint want_ce[$];
        longint want_ue[$];
        longint none[$];
        longint e;
        int errors_before = errors;
        cmd_setup(m);
        ws.push_back(new_write(MemBase + 32'h000, 4, 4'd0));
        ws.push_back(new_write(MemBase + 32'h1000, 0, 4'd1));
        set_flip(ws[0], 4 - d, 2);
        ws[1].plan_bits.push_back(12);
        if (n == 2) ws[1].plan_bits.push_back(75);
        cmd_release(ws, r);
        predict_takes(ws, r, t);
        e = t[0] + 9 - longint'(d);
        if (m == MODE_ROLLBACK && t[1] != e - 4 + longint'(d))
          fail($sformatf("w1 taken in E%0d, planned in E%0d", t[1] - e, d - 4));

        want_ue.push_back(e);
        if (t[1] < e && n == 1) want_ce.push_back(t[1] + 2);
        if (t[1] < e && n == 2 && t[1] + 2 < e) want_ue.push_front(t[1] + 2);
        if (t[1] < e && n == 2 && t[1] + 2 > e) want_ue.push_back(t[1] + 2);

        wait_ue(200);
        wait_older_left();
        tick(40);
        expect_cycles("corrected commands", cmd_ce_cycles, want_ce, r[0]);
        expect_cycles("uncorrectable results", ue_cycles, want_ue, r[0]);
        expect_cycles("corrected beats", ce_cycles, none, r[0]);
        if (ws[0].rel_cycle != 0 || ws[1].rel_cycle != 0)
          fail("write with an uncorrectable beat, or one behind it, presented");
        if (errors != errors_before)
          $display("  case: bad beat %0d of 5, %0d flips in the later command", 4 - d, n);
        cfg.can_win_en = 1'b0;
      end
    end
    finish_test(name);
  endtask

  // Behind a bad single beat, the commands of an error burst, a window write and two bus
  // writes are taken in the four cycles before E, each with a corrected bit, and the next
  // one is not taken in E.
  task automatic t_cmd_run_after_ue_beat();
    Wr ws[$];
    longint r[$];
    longint t[$];
    longint want_ce[$];
    longint want_ue[$];
    longint e;
    int bits[6] = '{0, 63, 62, 30, 5, 79};
    cmd_setup(MODE_ROLLBACK);
    ws.push_back(new_write(MemBase + 32'h000, 0, 4'd0));
    ws.push_back(new_write(MemBase + 32'h2000, MaxBurst + 1, 4'd1));
    ws.push_back(new_write(CanBase + 32'h040, 0, 4'd2));
    ws.push_back(new_write(MemBase + 32'h3000, 0, 4'd3));
    ws.push_back(new_write(MemBase + 32'h4000, 0, 4'd0));
    ws.push_back(new_write(MemBase + 32'h5000, 0, 4'd1));
    set_flip(ws[0], 0, 2);
    for (int i = 1; i < 6; i++) ws[i].plan_bits.push_back(bits[i]);
    cmd_release(ws, r);
    predict_takes(ws, r, t);
    e = t[0] + 5;
    for (int i = 1; i < 6; i++) if (t[i] < e) want_ce.push_back(t[i] + 2);
    if (want_ce.size() != 4)
      fail($sformatf("%0d commands planned before E, not 4", want_ce.size()));
    want_ue.push_back(e);
    wait_ue(200);
    wait_older_left();
    tick(40);
    expect_cycles("corrected commands", cmd_ce_cycles, want_ce, r[0]);
    expect_cycles("uncorrectable results", ue_cycles, want_ue, r[0]);
    foreach (ws[i])
      if (ws[i].rel_cycle != 0 || ws[i].can_done)
        fail($sformatf("write %0d left behind an uncorrectable beat", i));
    cfg.can_win_en = 1'b0;
    finish_test("commands of a run of writes behind an uncorrectable beat, taken up to E-1");
  endtask

  // The bus holds its AW, so from the read of the bad beat 0 of w2 in c on, 20 read beats
  // wait. The bad beat frees its place at the end of c+2, beat 1 of w2 is read in E = c+3,
  // and the command of w3 is taken in E-1.
  task automatic t_cmd_after_ue_beat_full();
    Wr ws[$];
    longint r[$];
    longint t[$];
    longint want_ce[$];
    longint want_ue[$];
    longint e;
    cmd_setup(MODE_ROLLBACK);
    w_ready_free  = 1'b0;
    hold_aw_ready = 1'b1;
    ws.push_back(new_write(MemBase + 32'h000, MaxBurst - 1, 4'd0));
    ws.push_back(new_write(MemBase + 32'h1000, 3, 4'd1));
    ws.push_back(new_write(MemBase + 32'h2000, 1, 4'd2));
    ws.push_back(new_write(MemBase + 32'h3000, 0, 4'd3));
    set_flip(ws[2], 0, 2);
    ws[3].plan_bits.push_back(40);
    cmd_release(ws, r);
    predict_takes(ws, r, t);
    e = t[2] + 5;
    want_ue.push_back(e);
    want_ce.push_back(e + 1);
    wait_ue(200);
    hold_aw_ready = 1'b0;
    wait_older_left();
    tick(40);
    expect_cycles("uncorrectable results", ue_cycles, want_ue, r[0]);
    expect_cycles("corrected commands", cmd_ce_cycles, want_ce, r[0]);
    if (ws[0].w_seen != ws[0].len + 1 || ws[1].w_seen != ws[1].len + 1)
      fail("older write did not leave in full");
    if (ws[2].rel_cycle != 0 || ws[3].rel_cycle != 0) fail("write at or behind the bad beat left");
    cfg.can_win_en = 1'b0;
    finish_test("command behind an uncorrectable beat with 20 beats waiting");
  endtask

  // Random traffic with corrected beats and commands, to the bus and the CAN window, until an
  // uncorrectable beat stops the release. The older writes then leave and the next run
  // starts from reset.
  task automatic t_random_ue(flm_mode_e m, string name);
    int stops = 0;
    for (int run = 0; run < 8; run++) begin
      start_case(m);
      cfg.can_win_en = 1'b1;
      can_share = 20;
      p_flip = 10;
      p_cmd_flip = 30;
      p_ue = 4;
      p_awready = pick(20, 100);
      p_wready = pick(20, 100);
      gen_enable = 1;
      for (int n = 0; n < 4000 && !ue_since_reset; n++) tick();
      gen_enable = 0;
      if (ue_since_reset) begin
        stops++;
        take_fatal();
        wait_older_left();
      end
      tick(100);
      cfg.can_win_en = 1'b0;
    end
    $display("  runs stopped by an uncorrectable result: %0d of 8", stops);
    finish_test(name);
  endtask

  // A rollback that starts in the decode cycle of a committed write leaves the committed
  // writes and their corrections alone and drops the open one.
  task automatic t_cmd_rollback_decode();
    for (int which = 0; which < 2; which++) begin
      Wr ws[$];
      Wr open_write;
      longint r[$];
      longint t[$];
      longint want_ce[$];
      longint start;
      cmd_setup(MODE_ROLLBACK);
      stream_min = 8;
      stream_max = 8;
      ws.push_back(new_write(MemBase + 32'h000, 3, 4'd0));
      ws.push_back(new_write(MemBase + 32'h1000, 0, 4'd1));
      ws[0].plan_bits.push_back(33);
      ws[1].plan_bits.push_back(77);
      open_write = new_write(MemBase + 32'h2000, 1, 4'd2);
      open_write.plan_bits.push_back(5);
      foreach (ws[i]) push_at_once(ws[i]);
      wait_accepted();
      start = longint'(cycle);
      ck_force = 1'b1;
      while (ck_state != CK_STREAM) tick();
      push_at_once(open_write);
      while (commit_cycle < start) tick();
      r.delete();
      r.push_back(commit_cycle + 1);
      r.push_back(commit_cycle + 1);
      predict_takes(ws, r, t);
      want_ce.push_back(t[0] + 2);
      want_ce.push_back(t[1] + 2);
      // the rollback starts in the decode cycle T+1
      wait_cycle(t[which]);
      rollback(5);
      drain();
      if (ws[0].rel_cycle == 0 || ws[1].rel_cycle == 0) fail("committed write did not leave");
      if (open_write.rel_cycle != 0) fail("open write left after the rollback");
      expect_cycles("corrected commands", cmd_ce_cycles, want_ce, r[0]);
      cfg.can_win_en = 1'b0;
    end
    finish_test("rollback in the decode cycle of a committed write");
  endtask

  // MAIN
  int seed = 1;
  // PAGE RULE UNDER UPSET
  // One flipped bit in the stored page of a held write, or in its page parity bit, makes that
  // write hold every page until its bus B. Each case flips one bit of the oldest, the
  // youngest or the loading write (AW accepted, beats still owed), presents a read, and
  // checks that it waits until the write's bus B in b and is accepted in b+3 to b+5. The
  // read goes to the upset write's page for even bit numbers and to a page no write holds
  // for odd ones. Reads of a free page pass held writes before the flip and after the B.
  localparam int unsigned PageBits = 20;
  localparam logic [31:0] FreePage = MemBase + 32'h0009_0000;

  // Rollback mode with checkpoints on request and a bus that takes every request but AW
  task automatic page_case();
    start_case(MODE_ROLLBACK);
    manual_checkpoints(2);
    ready_bus();
    p_arready = 100;
    hold_aw_ready = 1'b1;
  endtask

  function automatic bit read_waiting(Rd r);
    foreach (ar_todo[i]) if (ar_todo[i] == r) return 1'b1;
    return 1'b0;
  endfunction

  // A read of a page that no write holds is accepted within a few cycles.
  task automatic expect_free_read(bit [31:0] addr, bit [3:0] id, string what);
    Rd r = new_read(addr, 0, id);
    push_read(r);
    for (int n = 0; n < 8 && read_waiting(r); n++) tick();
    if (read_waiting(r)) fail($sformatf("read of a free page held %s", what));
  endtask

  // Cycle of the write's bus B and of the read's acceptance, seen at the same edge
  task automatic wait_b_then_read(Wr w, Rd r, output longint b_at, output longint ar_at);
    b_at  = -1;
    ar_at = -1;
    for (int n = 0; n < 3000 && ar_at < 0; n++) begin
      tick();
      if (b_at < 0 && w.bus_b) b_at = longint'(cycle);
      if (ar_at < 0 && !read_waiting(r)) ar_at = longint'(cycle);
    end
  endtask

  task automatic t_page_upset(int kind, int bit_index);
    string kinds[3] = '{"oldest", "youngest", "loading"};
    string what = bit_index < PageBits ? $sformatf("page bit %0d", bit_index) : "page parity bit";
    Wr ws[3];
    Wr target;
    Rd r;
    longint b_at;
    longint ar_at;
    page_case();
    ws[0] = new_write(MemBase + 32'h0001_0000, 1, 4'd1);
    ws[1] = new_write(MemBase + 32'h0002_0000, 1, 4'd2);
    ws[2] = new_write(MemBase + 32'h0003_0000, 3, 4'd3);
    foreach (ws[i]) ws[i].aw_delay = 0;

    // the oldest is committed and waits for the bus, the youngest is uncommitted
    push_write(ws[0]);
    wait_accepted();
    commit_now();
    push_write(ws[1]);
    wait_accepted();
    if (kind == 2) begin
      w_pause = 1'b1;
      push_write(ws[2]);
      for (int n = 0; n < 50 && aw_todo.size() != 0; n++) tick();
      if (aw_todo.size() != 0) fail("loading write not accepted");
    end
    expect_free_read(FreePage, 4'd5, "before the upset");
    target = ws[kind];

    // The oldest command has been taken already, so the command check does not see the flip.
    if (bit_index < PageBits) begin
      flip_cmd(target, PageLowBit + bit_index, cycle + 1, kind != 0);
    end else begin
      u_dut.u_write.u_cmd.page_par_q[target.entry] ^= 1'b1;
    end
    tick(2);

    r = new_read(bit_index % 2 == 0 ? target.addr + 32'h100 : FreePage + 32'h40, 0, 4'd6);
    push_read(r);
    tick(30);
    if (!read_waiting(r))
      fail($sformatf("read accepted while the %s write is held, %s flipped", kinds[kind], what));

    // let the target leave
    if (kind == 2) begin
      w_pause = 1'b0;
      wait_accepted();
    end
    if (kind != 0) commit_now();
    hold_aw_ready = 1'b0;
    wait_b_then_read(target, r, b_at, ar_at);
    if (b_at < 0 || ar_at < 0) begin
      fail($sformatf("%s write, %s: bus B %0d, read %0d", kinds[kind], what, b_at, ar_at));
    end else if (ar_at < b_at + 3 || ar_at > b_at + 5) begin
      fail($sformatf(
           "%s write, %s: read %0d cycles after the bus B", kinds[kind], what, ar_at - b_at));
    end
    expect_free_read(FreePage + 32'h80, 4'd7, "after the upset write left");
    drain();
    finish_test($sformatf("%s of the %s write flipped, read waits for its B", what, kinds[kind]));
  endtask

  task automatic t_page_upset_all();
    for (int kind = 0; kind < 3; kind++) begin
      for (int b = 0; b <= PageBits; b++) t_page_upset(kind, b);
    end
  endtask

  // PAGE RULE UNDER FLAG UPSETS
  // Three writes to pages of their own wait in the buffer. One flipped error-burst flag,
  // split flag or finished flag, or a flipped copy of the last two, of the oldest, the middle
  // or the youngest makes that write hold every page until its bus B, so a read of its page
  // and a read of a free page both wait and are accepted 3 to 5 cycles after that B. The
  // write still leaves unchanged. A flipped decoded error-burst flag must not free the entry
  // of a write that waits for its B. Nothing is counted or reported.
  typedef enum int {
    FLAG_ERROR_BURST,
    FLAG_SPLIT,
    FLAG_SPLIT_N,
    FLAG_DONE,
    FLAG_DONE_N,
    FLAG_DECODED
  } flag_e;

  function automatic string flag_name(flag_e flag);
    case (flag)
      FLAG_ERROR_BURST: return "error-burst flag";
      FLAG_SPLIT: return "split flag";
      FLAG_SPLIT_N: return "split flag copy";
      FLAG_DONE: return "finished flag";
      FLAG_DONE_N: return "finished flag copy";
      default: return "decoded error-burst flag";
    endcase
  endfunction

  function automatic void flip_flag(flag_e flag, int entry);
    case (flag)
      FLAG_ERROR_BURST: u_dut.u_write.error_burst_q[entry] ^= 1'b1;
      FLAG_SPLIT: u_dut.u_write.split_q[entry] ^= 1'b1;
      FLAG_SPLIT_N: u_dut.u_write.split_n_q[entry] ^= 1'b1;
      FLAG_DONE: u_dut.u_write.u_done.done_q[entry] ^= 1'b1;
      FLAG_DONE_N: u_dut.u_write.u_done.done_n_q[entry] ^= 1'b1;
      default: u_dut.u_write.u_release.rel_bad_q[entry] ^= 1'b1;
    endcase
  endfunction

  function automatic bit all_left();
    return bus_b_wait.size() == 3 && bus_w_list.size() == 0;
  endfunction

  // The oldest write is committed. With left clear the bus takes no AW, so nothing leaves,
  // and the middle and youngest stay uncommitted. With left set all three are committed and
  // wait on the bus for their B. Every B toward the main has been given.
  task automatic three_held(output Wr ws[3], input bit left);
    page_case();
    p_bready = 100;
    hold_aw_ready = !left;
    hold_b_ids = '1;
    for (int i = 0; i < 3; i++) begin
      ws[i] = push_now(MemBase + 32'((i + 1) * 'h1_0000), i == 2 ? 3 : 1, 4'(i + 1));
      wait_accepted();
      if (i == 0 || (left && i == 2)) commit_now();
    end
    for (int n = 0; n < 200 && (exp_b.size() != 0 || (left && !all_left())); n++) tick();
    if (exp_b.size() != 0) fail("B toward the main not given");
    if (left && !all_left()) fail("held writes did not leave");
  endtask

  // The read is accepted between first and last cycles after the target's bus B.
  task automatic expect_read_after_b(Wr target, Rd r, int first, int last, string what);
    longint b_at;
    longint ar_at;
    wait_b_then_read(target, r, b_at, ar_at);
    if (b_at < 0 || ar_at < 0) begin
      fail($sformatf("%s: bus B %0d, read %0d", what, b_at, ar_at));
    end else begin
      $display("  read accepted %0d cycles after the bus B", ar_at - b_at);
      if (ar_at < b_at + first || ar_at > b_at + last)
        fail($sformatf("%s: read %0d cycles after the bus B", what, ar_at - b_at));
    end
  endtask

  task automatic t_flag_upset(flag_e flag, int position, bit left, bit own_page);
    string positions[3] = '{"oldest", "middle", "youngest"};
    string where = left ? " on the bus" : "";
    string page = own_page ? "its" : "a free";
    string what = $sformatf(
        "%s of the %s write%s flipped, read of %s page",
        flag_name(flag),
        positions[position],
        where,
        page
    );
    Wr ws[3];
    Wr target;
    Rd r;
    three_held(ws, left);
    target = ws[position];
    expect_free_read(FreePage, 4'd5, "before the upset");
    flip_flag(flag, target.entry);
    tick(2);
    r = new_read(own_page ? target.addr + 32'h100 : FreePage + 32'h40, 0, 4'd6);
    push_read(r);
    tick(30);
    if (read_waiting(r) != (own_page || flag != FLAG_DECODED))
      fail($sformatf("%s: read %s", what, read_waiting(r) ? "held" : "accepted"));

    // Every write leaves. The target's B comes first, or last where the decoded flag was
    // flipped, so that the target reaches the head while it waits.
    if (!left) commit_now();
    hold_aw_ready = 1'b0;
    hold_b_ids = '0;
    if (flag == FLAG_DECODED) begin
      hold_b_ids[target.id] = 1'b1;
      for (int n = 0; n < 300 && bus_b_wait.size() != 1; n++) tick();
      tick(10);
      if (read_waiting(r) != own_page)
        fail($sformatf("%s: read %s behind older B", what, read_waiting(r) ? "held" : "taken"));
      hold_b_ids = '0;
    end else begin
      for (int i = 0; i < 3; i++) if (i != position) hold_b_ids[ws[i].id] = 1'b1;
    end
    if (read_waiting(r)) expect_read_after_b(target, r, 3, 5, what);
    hold_b_ids = '0;
    expect_free_read(FreePage + 32'h80, 4'd7, "after the upset write left");
    drain();
    finish_test(what);
  endtask

  // A finished flag flipped after the write's B holds every page until its entry is freed,
  // which waits for the B of the older write.
  task automatic t_finished_flag_upset(flag_e flag);
    string what = $sformatf("%s of a finished middle write flipped", flag_name(flag));
    Wr ws[3];
    Rd r;
    three_held(ws, 1'b1);
    hold_b_ids[ws[1].id] = 1'b0;
    for (int n = 0; n < 100 && !ws[1].bus_b; n++) tick();
    if (!ws[1].bus_b) fail("middle write got no bus B");
    tick(4);
    expect_free_read(FreePage, 4'd5, "after the middle write finished");
    flip_flag(flag, ws[1].entry);
    tick(2);
    r = new_read(FreePage + 32'h40, 0, 4'd6);
    push_read(r);
    tick(30);
    if (!read_waiting(r)) fail($sformatf("%s: read of a free page accepted", what));
    hold_b_ids[ws[0].id] = 1'b0;
    expect_read_after_b(ws[0], r, 5, 6, what);
    hold_b_ids = '0;
    drain();
    finish_test(what);
  endtask

  // A split write whose split flag or copy is flipped while its AW waits at the bus still
  // leaves and gives its bus B to the main, and it holds every page until that B.
  task automatic t_split_flag_upset(flag_e flag);
    string what = $sformatf("%s of a split write flipped", flag_name(flag));
    Wr w;
    Rd r;
    start_case(MODE_SPLIT);
    manual_checkpoints(2);
    ready_bus();
    p_arready = 100;
    p_bready = 100;
    hold_aw_ready = 1'b1;
    hold_b_ids = '1;
    w = push_now(MemBase + 32'h0006_0000, 0, 4'd1);
    wait_accepted();
    expect_free_read(FreePage, 4'd5, "before the upset");
    flip_flag(flag, w.entry);
    tick(2);
    r = new_read(FreePage + 32'h40, 0, 4'd6);
    push_read(r);
    tick(30);
    if (!read_waiting(r)) fail($sformatf("%s: read of a free page accepted", what));
    hold_aw_ready = 1'b0;
    hold_b_ids = '0;
    expect_read_after_b(w, r, 3, 6, what);
    drain();
    finish_test(what);
  endtask

  task automatic t_flag_upset_all();
    for (int position = 0; position < 3; position++) begin
      t_flag_upset(FLAG_ERROR_BURST, position, 1'b0, position != 1);
      t_flag_upset(FLAG_SPLIT, position, 1'b0, position == 1);
      t_flag_upset(FLAG_SPLIT_N, position, 1'b0, position != 1);
      t_flag_upset(FLAG_DONE, position, 1'b0, position == 1);
      t_flag_upset(FLAG_DONE_N, position, 1'b0, position != 1);
      t_flag_upset(FLAG_ERROR_BURST, position, 1'b1, position == 1);
      t_flag_upset(FLAG_SPLIT, position, 1'b1, position != 1);
      t_flag_upset(FLAG_SPLIT, position, 1'b1, position == 1);
      t_flag_upset(FLAG_SPLIT_N, position, 1'b1, position != 1);
      t_flag_upset(FLAG_DONE, position, 1'b1, position != 1);
      t_flag_upset(FLAG_DONE_N, position, 1'b1, position == 1);
      t_flag_upset(FLAG_DECODED, position, 1'b1, 1'b1);
      t_flag_upset(FLAG_DECODED, position, 1'b1, 1'b0);
    end
    t_finished_flag_upset(FLAG_DONE);
    t_finished_flag_upset(FLAG_DONE_N);
    t_split_flag_upset(FLAG_SPLIT);
    t_split_flag_upset(FLAG_SPLIT_N);
  endtask

  // Two flipped page bits of a committed write pass the parity check, so a read of the
  // word it writes may pass it and see the data from before it.
  task automatic t_page_blind_read();
    Wr w;
    Rd r;
    start_case(MODE_ROLLBACK);
    manual_checkpoints(2);
    p_awready = 100;
    p_wready = 100;
    p_arready = 100;
    hold_aw_ready = 1'b1;
    w = push_now(MemBase + 32'h0006_0000, 0, 4'd1);
    wait_accepted();
    commit_now();
    flip_cmd(w, PageLowBit, cycle + 1, 1'b0);
    flip_cmd(w, PageLowBit + 1, cycle + 1, 1'b0);
    tick(2);
    r = new_read(w.addr, 0, 4'd6);
    push_read(r);
    tick(30);
    hold_aw_ready = 1'b0;
    drain();
    finish_test("read of the word of a write with two flipped page bits");
  endtask

  // Committed writes still queued when the mode becomes split hold their pages, and so do
  // split writes.
  task automatic t_split_page_hold();
    Wr ws[2];
    Rd r;
    longint b_at;
    longint ar_at;
    page_case();
    ws[0] = new_write(MemBase + 32'h0004_0000, 1, 4'd1);
    push_at_once(ws[0]);
    wait_accepted();
    commit_now();
    for (int n = 0; n < 50 && exp_b.size() != 0; n++) tick();
    if (exp_b.size() != 0) fail("held write not answered before the mode change");
    mode = MODE_SPLIT;
    ws[1] = new_write(MemBase + 32'h0005_0000, 0, 4'd2);
    ws[1].aw_delay = 0;
    foreach (ws[i]) begin
      if (i == 1) begin
        push_write(ws[1]);
        wait_accepted();
      end
      r = new_read(ws[i].addr + 32'h8, 0, 4'd3);
      push_read(r);
      tick(20);
      if (!read_waiting(r)) fail($sformatf("split mode read passed queued write %0d", i));
      hold_aw_ready = 1'b0;
      wait_b_then_read(ws[i], r, b_at, ar_at);
      if (b_at < 0 || ar_at < b_at + 3)
        fail($sformatf("split mode read %0d: bus B %0d, read %0d", i, b_at, ar_at));
      hold_aw_ready = 1'b1;
    end
    hold_aw_ready = 1'b0;
    drain();
    finish_test("split mode reads wait for queued and split writes to their page");
  endtask

  // A B shown to the main at the rollback start or a fatal fault stays, unchanged, until its
  // handshake or the half resets.
  bit b_kept = 1'b0;
  axi_b_t b_kept_val;
  int b_kept_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_kept <= 1'b0;
    end else if (b_kept) begin
      if (!main_rsp.b_valid || main_rsp.b != b_kept_val)
        fail("B shown at the rollback start withdrawn or changed too early");
      if (main_req.b_ready || half_rst_next) b_kept <= 1'b0;
    end else if ((rb_start || fatal_seen || fatal || (mismatch && mode == MODE_FAIL_SILENT))
        && main_rsp.b_valid && !main_req.b_ready && !half_rst_next) begin
      b_kept <= 1'b1;
      b_kept_val <= main_rsp.b;
      b_kept_seen <= b_kept_seen + 1;
    end
  end

  // A B shown at the rollback start stays, unchanged, until the half resets.
  task automatic t_b_kept_at_start();
    int kept = b_kept_seen;
    start_case(MODE_ROLLBACK);
    ckpt_auto = 1'b0;
    p_bready  = 0;
    for (int i = 0; i < 4; i++) begin
      void'(push_now(MemBase + 32'(i * 'h40), 0, 4'(i)));
    end
    for (int n = 0; n < 100 && !main_rsp.b_valid; n++) tick();
    if (!main_rsp.b_valid) fail("no B shown to the main");
    rollback(12);
    if (b_kept_seen != kept + 1) fail("no B shown in the rollback start cycle");
    drain();
    finish_test("B shown at the rollback start kept until the half resets");
  endtask

  // BEAT RAM READ AND WRITE IN ONE CYCLE
  // The macro leaves a read and a write of one word in a cycle undefined. Every such
  // cycle is checked here, and while meet_on is set it is recorded with the distance from
  // the read word forward to the write word, modulo the RAM depth.
  localparam int unsigned BeatAddrW = $clog2(BeatWords);
  bit meet_on = 1'b0;
  longint meet_cycles[$];
  int meet_ahead[$];
  logic [BeatAddrW-1:0] meet_distance;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_write.u_release.u_beats.u_beat_ram.we_i) begin
      if (mode == MODE_SPLIT) fail("beat RAM written in split mode");
      if (u_dut.u_write.u_release.u_beats.u_beat_ram.re_i) begin
        meet_distance = u_dut.u_write.u_release.u_beats.u_beat_ram.waddr_i
            - u_dut.u_write.u_release.u_beats.u_beat_ram.raddr_i;
        if (meet_distance == '0)
          fail($sformatf(
               "beat RAM word %0d read and written in one cycle",
               u_dut.u_write.u_release.u_beats.u_beat_ram.raddr_i
               ));
        if (meet_on) begin
          meet_cycles.push_back(longint'(cycle));
          meet_ahead.push_back(int'(meet_distance));
        end
      end
    end
  end

  task automatic meet_setup(bit window);
    start_case(MODE_ROLLBACK);
    manual_checkpoints(40);
    p_awready = 100;
    w_ready_free = 1'b1;
    cfg.can_win_en = window;
    meet_cycles.delete();
    meet_ahead.delete();
    meet_on = 1'b1;
  endtask

  // The writes pushed after the snap_ack belong to the next interval.
  task automatic meet_snap();
    ck_force = 1'b1;
    for (int n = 0; n < 200 && ck_state != CK_STREAM; n++) tick();
    if (ck_state != CK_STREAM) fail("checkpoint never acknowledged");
  endtask

  task automatic meet_aw_taken();
    for (int n = 0; n < 200 && aw_todo.size() != 0; n++) tick();
    if (aw_todo.size() != 0) fail("AW not accepted");
  endtask

  task automatic meet_commit(output longint at);
    longint start = longint'(cycle);
    for (int n = 0; n < 200 && commit_cycle < start; n++) tick();
    if (commit_cycle < start) fail("checkpoint never committed");
    at = commit_cycle;
  endtask

  // The next W beat is presented in this cycle, ahead of the main driver, which is paused.
  task automatic meet_beat();
    Wr w = w_todo[0];
    if (!main_rsp.w_ready) fail($sformatf("W not ready for the beat timed in cycle %0d", cycle));
    main_req.w_valid = 1'b1;
    main_req.w.data  = w.data[w.w_sent];
    main_req.w.strb  = w.strb[w.w_sent];
    main_req.w.last  = w.w_sent == w.len;
    tick();
  endtask

  task automatic meet_at(longint at);
    while (longint'(cycle) < at) tick();
    if (longint'(cycle) != at) fail($sformatf("cycle %0d passed before the timed beat", at));
    meet_beat();
    w_pause = 1'b0;
  endtask

  task automatic meet_finish(longint at, int ahead, string name);
    bit hit = 1'b0;
    int nearest = BeatWords;
    drain();
    meet_on = 1'b0;
    foreach (meet_cycles[i]) begin
      if (meet_cycles[i] == at && meet_ahead[i] == ahead) hit = 1'b1;
      if (meet_ahead[i] < nearest) nearest = meet_ahead[i];
      if (BeatWords - meet_ahead[i] < nearest) nearest = BeatWords - meet_ahead[i];
    end
    $display("  beat RAM read and write in one cycle: %0d times, nearest %0d words apart",
             meet_cycles.size(), nearest);
    if (!hit) fail($sformatf("no write %0d words ahead of the read in cycle %0d", ahead, at));
    cfg.can_win_en = 1'b0;
    finish_test(name);
  endtask

  // Beat 0 of the oldest committed write is read in commit+3. In the first case the last
  // word of a full RAM is written then, one word behind the read, into the word freed by
  // the latest read before. In the second the next stored beat lands one word ahead, past an
  // error burst that takes no words, in a window write. In the third the first beat after a
  // rollback drop is written into the word after the last one read.
  task automatic t_beat_ram_meet();
    Wr w;
    longint c;

    meet_setup(1'b0);
    w = push_now(MemBase + 32'h2000, 0, 4'd0);
    drain();
    for (int i = 0; i < BeatWords / MaxBurst - 1; i++) begin
      w = push_now(MemBase + 32'(i * 'h100), MaxBurst - 1, 4'(i % 4));
    end
    wait_accepted();
    meet_snap();
    w_pause = 1'b1;
    w = push_now(MemBase + 32'h1000, MaxBurst - 1, 4'd3);
    meet_aw_taken();
    repeat (MaxBurst - 1) meet_beat();
    meet_commit(c);
    meet_at(c + 3);
    meet_finish(c + 3, BeatWords - 1, "beat RAM write one word behind the read of a full RAM");

    meet_setup(1'b1);
    w = push_now(MemBase, 0, 4'd0);
    wait_accepted();
    meet_snap();
    w_pause = 1'b1;
    w = push_now(MemBase + 32'h200, MaxBurst, 4'd1);
    w = push_now(CanBase + 32'h40, 0, 4'd2);
    meet_aw_taken();
    repeat (MaxBurst + 1) meet_beat();
    meet_commit(c);
    meet_at(c + 3);
    meet_finish(c + 3, 1, "beat RAM window write one word ahead of the read, past an error burst");

    meet_setup(1'b0);
    w = push_now(MemBase, MaxBurst - 1, 4'd0);
    wait_accepted();
    meet_snap();
    w = push_now(MemBase + 32'h400, 1, 4'd1);
    wait_accepted();
    meet_commit(c);
    rollback_now(3);
    w_pause = 1'b1;
    w = push_now(MemBase + 32'h800, 0, 4'd2);
    meet_aw_taken();
    meet_at(c + 2 + longint'(MaxBurst));
    meet_finish(c + 2 + longint'(MaxBurst), 1,
                "beat RAM write after a rollback drop one word ahead of the last read");
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    main_req = '0;
    cfg = '0;
    cfg.se_base[0] = SeBase;
    cfg.se_mask[0] = SeMask;
    cfg.can_win_base = CanBase;
    ckpt_commit_seq = '0;
    rb_start = 1'b0;
    rb_done = 1'b0;
    rb_restored_seq = '0;
    fatal = 1'b0;
    fatal_seen = 1'b0;
    mismatch = 1'b0;
    mode = MODE_FAIL_SILENT;

    t_first_cycle();
    t_random(MODE_FAIL_SILENT, 3000, 0, 0, "random fail-silent traffic");
    t_random(MODE_FAIL_SILENT, 2000, 10, 0, "random traffic with bus errors");
    t_random(MODE_ROLLBACK, 5000, 5, 20, "random rollback traffic with rollbacks");
    t_random(MODE_SPLIT, 3000, 10, 0, "split pass-through");
    t_start_handshakes();
    t_back_to_back(33, 0, "33 back-to-back single-beat writes");
    t_fill_120_then_16();
    t_fill_during_stream();
    t_rollback_offsets();
    t_snap_cycle();
    t_commit_rollback_sweep();
    t_fail_silent_drop();
    t_se_rollback(1'b0);
    t_se_rollback(1'b1);
    t_se_late_commit();
    t_se_mask_window();
    t_se_pending_other_read();
    for (int k = 1; k <= 5; k++) t_se_snap_commit(k, 0);
    t_se_snap_commit(5, 1);
    t_se_snap_commit(5, 2);
    for (int k = 1; k <= 5; k++) t_se_rollback_before_commit(k);
    t_se_snap_before_handshake(1'b0);
    t_se_snap_before_handshake(1'b1);
    t_se_second_read();
    t_se_snap_before_accept();
    t_se_compare_wait();
    t_full_committed();
    t_read_at_once();
    t_ar_held();
    t_can_window();
    t_reset_under_traffic();
    t_held_timing(MODE_ROLLBACK, "held beat check timing, rollback mode");
    t_held_timing(MODE_FAIL_SILENT, "held beat check timing, fail-silent mode");
    t_ue_order(MODE_ROLLBACK, 1'b0, 1'b0,
               "uncorrectable first beat behind waiting writes, rollback");
    t_ue_order(MODE_ROLLBACK, 1'b1, 1'b1, "uncorrectable last beat of a CAN write, rollback");
    t_ue_order(MODE_FAIL_SILENT, 1'b1, 1'b0,
               "uncorrectable last beat behind waiting writes, fail-silent");
    t_ue_order(MODE_FAIL_SILENT, 1'b0, 1'b1,
               "uncorrectable first beat of a CAN write, fail-silent");
    t_ue_in_rollback();
    t_ue_after_fatal();
    t_dropped_upset();
    t_release_throughput();
    t_fs_fault_gate(4);
    t_fs_fault_gate(5);
    t_split_long();
    t_split_after_held();
    t_split_after_error_burst();
    t_can_win_change();
    t_mode_change_entry();
    t_mode_change_full();
    t_random(MODE_FAIL_SILENT, 2000, 0, 0, "random fail-silent traffic with corrected beats", 10);
    t_random(MODE_ROLLBACK, 3000, 5, 20, "random rollback traffic with corrected beats", 10);
    t_cmd_matrix(MODE_ROLLBACK, "command flips in every field group, rollback mode");
    t_cmd_matrix(MODE_FAIL_SILENT, "command flips in every field group, fail-silent mode");
    t_cmd_take_edge();
    t_cmd_load_cycle(MODE_ROLLBACK, "command flips in and after the acceptance cycle, rollback");
    t_cmd_load_cycle(MODE_FAIL_SILENT,
                     "command flips in and after the acceptance cycle, fail-silent");
    t_cmd_beat_same_write(MODE_ROLLBACK, "uncorrectable command and beat in one write, rollback");
    t_cmd_beat_same_write(MODE_FAIL_SILENT,
                          "uncorrectable command and beat in one write, fail-silent");
    t_cmd_ue_behind_check(MODE_ROLLBACK,
                          "uncorrectable command behind a write still checked, rollback");
    t_cmd_ue_behind_check(MODE_FAIL_SILENT,
                          "uncorrectable command behind a write still checked, fail-silent");
    t_cmd_after_ue_beat(MODE_ROLLBACK, "command behind an uncorrectable beat, rollback");
    t_cmd_after_ue_beat(MODE_FAIL_SILENT, "command behind an uncorrectable beat, fail-silent");
    t_cmd_run_after_ue_beat();
    t_cmd_after_ue_beat_full();
    t_random_ue(MODE_ROLLBACK, "random traffic up to an uncorrectable beat, rollback");
    t_random_ue(MODE_FAIL_SILENT, "random traffic up to an uncorrectable beat, fail-silent");
    t_cmd_rollback_decode();
    t_random(MODE_FAIL_SILENT, 3000, 5, 0,
             "random fail-silent traffic with corrected beats and commands", 10, 30);
    t_random(MODE_ROLLBACK, 4000, 5, 20,
             "random rollback traffic with corrected beats and commands", 10, 30);
    t_random(MODE_SPLIT, 2000, 10, 0, "random split traffic with corrected beats", 10);
    t_page_upset_all();
    t_flag_upset_all();
    t_page_blind_read();
    t_split_page_hold();
    t_b_kept_at_start();
    t_beat_ram_meet();

    $display("commit_buf: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "commit_buf unit test failed");
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $display("commit_buf: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
