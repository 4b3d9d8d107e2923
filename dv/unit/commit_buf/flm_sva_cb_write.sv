// Commit buffer write side properties of the formal proof, bound into the write side.
module flm_sva_cb_write
  import flm_pkg::*;
#(
  parameter  flm_cfg_t    Cfg       = FLM_CFG_DEFAULT,
  parameter  type         axi_req_t = flm_pkg::axi_req_t,
  parameter  type         axi_rsp_t = flm_pkg::axi_rsp_t,
  localparam int unsigned BeatW     = $clog2(Cfg.cb_beats),
  localparam int unsigned Writes    = Cfg.cb_writes,
  localparam int unsigned EntryW    = $clog2(Writes),
  localparam int unsigned EntryPtrW = EntryW + 1
) (
  input logic clk_i,
  input logic rst_ni,

  // PORTS
  // The properties read the write channels of the port structs only.
  // verilator lint_off UNUSEDSIGNAL
  input flm_mode_e mode_i,
  input logic      aw_en_i,
  input logic      w_en_i,
  input logic      open_i,
  input logic      ignore_i,
  input logic      log_snap_i,
  input logic      ckpt_commit_i,
  input logic      fatal_seen_i,
  input logic      fatal_i,
  input logic      rb_done_i,
  input axi_req_t  slv_req_i,
  input logic      aw_can_i,
  input axi_rsp_t  slv_rsp_i,
  input axi_req_t  mst_req_i,
  input axi_rsp_t  mst_rsp_i,
  input logic      writes_busy_i,
  input logic      cb_ce_i,
  input logic      cb_ue_i,
  // verilator lint_on UNUSEDSIGNAL

  // COMMAND STORE AND RELEASE
  input logic                    store_i,
  input logic    [   EntryW-1:0] store_idx_i,
  input cb_cmd_t                 store_cmd_i,
  input logic                    take_i,
  input logic    [EntryPtrW-1:0] take_ptr_i,
  input logic                    dec_valid_i,
  input logic    [   EntryW-1:0] dec_idx_i,
  input logic                    dec_ce_i,
  input logic                    dec_ue_i,
  input logic    [EntryPtrW-1:0] head_i,
  input logic    [EntryPtrW-1:0] aw_ptr_i,
  input logic    [EntryPtrW-1:0] w_ptr_i,
  input logic    [EntryPtrW-1:0] rd_ptr_i,
  input logic    [EntryPtrW-1:0] chk_ptr_i,
  input logic                    aw_fwd_i,      // the entry at the AW pointer is a split write
  input logic                    aw_skip_i,
  input logic                    w_skip_i,
  input logic                    rd_issue_i,
  input logic                    mst_aw_can_i,
  input logic                    beat_ue_now_i, // the beat in the decoder is uncorrectable

  // BEAT RAM
  input logic                 ram_re_i,
  input logic [    BeatW-1:0] ram_raddr_i,
  input logic [CB_WORD_W-1:0] ram_rdata_i,
  input logic                 ram_we_i,
  input logic [    BeatW-1:0] ram_waddr_i,
  input logic [CB_WORD_W-1:0] ram_wdata_i
);

  // Held beats and writes are numbered from reset, and a rollback takes the numbering back to
  // the committed writes, whose later numbers the re-executed writes take again.
  // verilator lint_off BLKSEQ

  // CORE SIDE
  logic aw_accept;
  logic w_accept;
  int unsigned aw_count_q;  // writes whose AW was taken
  int unsigned aw_count_d;
  int unsigned w_count_q;  // writes whose last beat was taken
  int unsigned w_count_d;
  int unsigned w_beat_q;
  int unsigned w_beat_d;
  int unsigned snap_q;
  int unsigned commit_q;
  int unsigned commit_d;
  logic snap_open_q;
  logic restart;  // window restarts without a reset

  axi_ax_t aw_log[int unsigned];
  logic [DATA_W-1:0] beat_data_log[int unsigned];
  logic [STRB_W-1:0] beat_strb_log[int unsigned];

  function automatic int unsigned beat_key(input int unsigned write, input int unsigned beat);
    return write * 256 + beat;
  endfunction

  assign aw_accept = slv_req_i.aw_valid && slv_rsp_i.aw_ready && aw_en_i;
  assign w_accept  = slv_req_i.w_valid && slv_rsp_i.w_ready && w_en_i;

  always_comb begin
    aw_count_d = aw_count_q + 32'(aw_accept);
    w_count_d  = w_count_q;
    w_beat_d   = w_beat_q;
    if (w_accept) begin
      w_beat_d = w_beat_q + 1;
      if (slv_req_i.w.last) begin
        w_count_d = w_count_q + 1;
        w_beat_d  = 0;
      end
    end
    commit_d = ckpt_commit_i ? snap_q : commit_q;
    if (rb_done_i) begin
      aw_count_d = commit_d;
      w_count_d  = commit_d;
      w_beat_d   = 0;
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      aw_count_q <= 0;
      w_count_q <= 0;
      w_beat_q <= 0;
      snap_q <= 0;
      commit_q <= 0;
      snap_open_q <= 1'b0;
      aw_log.delete();
      beat_data_log.delete();
      beat_strb_log.delete();
    end else begin
      if (aw_accept) begin
        aw_log[aw_count_q] = slv_req_i.aw;
      end
      if (w_accept) begin
        beat_data_log[beat_key(w_count_q, w_beat_q)] = slv_req_i.w.data;
        beat_strb_log[beat_key(w_count_q, w_beat_q)] = slv_req_i.w.strb;
      end
      aw_count_q <= aw_count_d;
      w_count_q  <= w_count_d;
      w_beat_q   <= w_beat_d;
      commit_q   <= commit_d;
      if (rb_done_i) begin
        snap_open_q <= 1'b0;
      end else if (log_snap_i) begin
        snap_q <= aw_count_d;
        snap_open_q <= 1'b1;
      end else if (ckpt_commit_i) begin
        snap_open_q <= 1'b0;
      end
    end
  end

  // BUS SIDE
  logic mst_aw_fire;
  logic mst_w_fire;
  logic mst_b_fire;
  int unsigned rel_aw_q;
  int unsigned rel_w_q;
  int unsigned rel_beat_q;
  int unsigned rel_b_q;
  logic aw_hold_q;
  logic w_hold_q;
  logic b_hold_q;
  axi_ax_t aw_prev_q;
  axi_w_t w_prev_q;
  logic b_allowed;

  assign mst_aw_fire = mst_req_i.aw_valid && mst_rsp_i.aw_ready;
  assign mst_w_fire  = mst_req_i.w_valid && mst_rsp_i.w_ready;
  assign mst_b_fire  = mst_rsp_i.b_valid && mst_req_i.b_ready;
  assign b_allowed   = rel_b_q != rel_aw_q && rel_b_q != rel_w_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      rel_aw_q <= 0;
      rel_w_q <= 0;
      rel_beat_q <= 0;
      rel_b_q <= 0;
      aw_hold_q <= 1'b0;
      w_hold_q <= 1'b0;
      b_hold_q <= 1'b0;
    end else begin
      rel_aw_q <= rel_aw_q + 32'(mst_aw_fire);
      if (mst_w_fire) begin
        rel_beat_q <= rel_beat_q + 1;
        if (mst_req_i.w.last) begin
          rel_w_q <= rel_w_q + 1;
          rel_beat_q <= 0;
        end
      end
      rel_b_q   <= rel_b_q + 32'(mst_b_fire);
      aw_hold_q <= mst_req_i.aw_valid && !mst_rsp_i.aw_ready;
      w_hold_q  <= mst_req_i.w_valid && !mst_rsp_i.w_ready;
      b_hold_q  <= mst_rsp_i.b_valid && !mst_req_i.b_ready;
    end
    aw_prev_q <= mst_req_i.aw;
    w_prev_q  <= mst_req_i.w;
  end

  // Expected AW and beat at the release pointers, read at the falling edge
  logic aw_known;
  logic [AXI_ADDR_W-1:0] aw_addr_expect;
  logic [7:0] aw_len_expect;
  logic beat_known;
  logic [DATA_W-1:0] beat_data_expect;
  logic [STRB_W-1:0] beat_strb_expect;
  logic [7:0] w_len_expect;

  always @(negedge clk_i) begin
    aw_known = aw_log.exists(rel_aw_q);
    aw_addr_expect = aw_known ? aw_log[rel_aw_q].addr : '0;
    aw_len_expect = aw_known ? aw_log[rel_aw_q].len : '0;
    beat_known = aw_log.exists(rel_w_q) && beat_data_log.exists(beat_key(rel_w_q, rel_beat_q));
    beat_data_expect = beat_known ? beat_data_log[beat_key(rel_w_q, rel_beat_q)] : '0;
    beat_strb_expect = beat_known ? beat_strb_log[beat_key(rel_w_q, rel_beat_q)] : '0;
    w_len_expect = beat_known ? aw_log[rel_w_q].len : '0;
  end

  // CORE REQUESTS HELD UNTIL TAKEN
  logic core_aw_hold_q;
  logic core_w_hold_q;
  logic [7:0] aw_len_prev_q;
  logic [STRB_W-1:0] w_strb_prev_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      core_aw_hold_q <= 1'b0;
      core_w_hold_q  <= 1'b0;
    end else begin
      core_aw_hold_q <= slv_req_i.aw_valid && !aw_accept && !ignore_i;
      core_w_hold_q  <= slv_req_i.w_valid && !w_accept && !ignore_i;
    end
    aw_len_prev_q <= slv_req_i.aw.len;
    w_strb_prev_q <= slv_req_i.w.strb;
  end

  // BEAT RAM
  // The proof's RAM never loses data. A beat read back other than it was written, as an
  // injected upset does, ends the window.
  logic [CB_WORD_W-1:0] ram_shadow[int unsigned];
  logic ram_check_q;
  logic [CB_WORD_W-1:0] ram_expect_q;
  logic ram_ok;

  always @(posedge clk_i) begin
    ram_check_q <= 1'b0;
    if (ram_re_i && ram_shadow.exists(int'(ram_raddr_i))) begin
      ram_check_q  <= 1'b1;
      ram_expect_q <= ram_shadow[int'(ram_raddr_i)];
    end
    if (ram_we_i) begin
      ram_shadow[int'(ram_waddr_i)] = ram_wdata_i;
    end
  end

  assign ram_ok = !ram_check_q || ram_rdata_i == ram_expect_q;

  // CODEC ROUND TRIP
  // Every beat written to the beat RAM decodes to itself without a flag.
  logic [CB_BEAT_W-1:0] round_trip_beat;
  logic round_trip_ce;
  logic round_trip_ue;

  flm_secded_dec #(
    .DataW(CB_BEAT_W)
  ) u_round_trip (
    .data_i (ram_wdata_i[CB_BEAT_W-1:0]),
    .check_i(ram_wdata_i[CB_WORD_W-1:CB_BEAT_W]),
    .data_o (round_trip_beat),
    .ce_o   (round_trip_ce),
    .ue_o   (round_trip_ue)
  );

  // ENVIRONMENT
  // The properties hold from reset while the block stays in rollback mode with no fatal fault
  // and no write to the CAN window, the core keeps its requests until they are taken and
  // bursts within the limit, snapshots fall between writes, and the bus answers a write
  // with OKAY after its address and last beat have left.
  logic env_ok;
  bit   env_held_q;  // environment held since reset
  logic window;

  assign env_ok = ram_ok && !(dec_valid_i && (dec_ce_i || dec_ue_i)) && mode_i == MODE_ROLLBACK && !fatal_i && !fatal_seen_i && !aw_can_i
      && (!slv_req_i.aw_valid || 32'(slv_req_i.aw.len) < Cfg.cb_max_burst)
      && (!core_aw_hold_q || (slv_req_i.aw_valid && slv_req_i.aw.len == aw_len_prev_q))
      && (!core_w_hold_q || (slv_req_i.w_valid && slv_req_i.w.strb == w_strb_prev_q))
      && (!slv_req_i.w_valid || w_count_q != aw_count_q || slv_req_i.aw_valid)
      && (!ignore_i || (!slv_req_i.aw_valid && !slv_req_i.w_valid))
      && (!log_snap_i || (w_count_d == aw_count_d && w_beat_d == 0 && !ignore_i))
      && (!ckpt_commit_i || (snap_open_q && !log_snap_i && !ignore_i))
      && (!rb_done_i || ignore_i)
      && (!mst_rsp_i.b_valid || (b_allowed && mst_rsp_i.b.resp == AXI_RESP_OKAY))
      && (!b_hold_q || mst_rsp_i.b_valid);

  // The testbench changes the mode after reset, with the buffer empty. After it has left the
  // environment, a cycle in rollback mode with no write held and no request or response on
  // either side restarts the window, and the reference starts there as at reset.
  assign restart = rst_ni && !env_held_q && mode_i == MODE_ROLLBACK && !fatal_i && !fatal_seen_i
      && !writes_busy_i && !ignore_i && !slv_req_i.aw_valid && !slv_req_i.w_valid
      && !mst_req_i.aw_valid && !mst_req_i.w_valid && !mst_rsp_i.b_valid && !log_snap_i
      && !ckpt_commit_i && !rb_done_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart) begin
      env_held_q <= 1'b1;
    end else if (!env_ok) begin
      env_held_q <= 1'b0;
    end
  end

  assign window = env_held_q && env_ok;

  // WINDOW STATISTICS
  longint unsigned cycles;
  longint unsigned window_cycles;
  longint unsigned window_writes;
  longint unsigned window_rollbacks;
  longint unsigned restarts;

  initial begin
    cycles = 0;
    window_cycles = 0;
    window_writes = 0;
    window_rollbacks = 0;
    restarts = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycles   <= cycles + 1;
      restarts <= restarts + longint'(restart);
      if (window) begin
        window_cycles <= window_cycles + 1;
        window_writes <= window_writes + longint'(mst_aw_fire);
        window_rollbacks <= window_rollbacks + longint'(rb_done_i);
      end
    end
  end

  final begin
    $display("commit_buf: formal properties checked in %0d of %0d cycles (%0d restarts)",
             window_cycles, cycles, restarts);
    $display("commit_buf: checked %0d released writes, %0d rollbacks", window_writes,
             window_rollbacks);
    if (window_writes == 0 || window_rollbacks == 0) begin
      $error("commit_buf: formal properties not exercised");
    end
  end

  // PROPERTIES
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !window); a_aw_order :
  assert property (mst_aw_fire |-> aw_known && mst_req_i.aw.addr == aw_addr_expect
      && mst_req_i.aw.len == aw_len_expect);

  a_aw_committed :
  assert property (mst_aw_fire |-> rel_aw_q < commit_q);

  a_w_order :
  assert property (mst_w_fire |-> beat_known && mst_req_i.w.data == beat_data_expect
      && mst_req_i.w.strb == beat_strb_expect && mst_req_i.w.last == (rel_beat_q == 32'(w_len_expect)));

  a_w_after_aw :
  assert property (mst_w_fire && rel_w_q == rel_aw_q |-> mst_req_i.aw_valid);

  a_aw_stable :
  assert property (aw_hold_q |-> mst_req_i.aw_valid && mst_req_i.aw == aw_prev_q);

  a_w_stable :
  assert property (w_hold_q |-> mst_req_i.w_valid && mst_req_i.w == w_prev_q);

  a_w_not_stalled :
  assert property ($past(open_i) && w_count_q != aw_count_q |-> slv_rsp_i.w_ready);

  a_b_taken :
  assert property (mst_rsp_i.b_valid && !b_hold_q |-> mst_req_i.b_ready);

  a_codec_round_trip :
  assert property (ram_we_i |-> round_trip_beat == ram_wdata_i[CB_BEAT_W-1:0]
      && !round_trip_ce && !round_trip_ue);

  a_no_beat_error :
  assert property (!cb_ce_i && !cb_ue_i);

  // verilator lint_on BLKSEQ

  // HELD COMMAND CHECK
  // These properties hold with upsets in the stored commands, so they check in every cycle
  // outside reset. The reference keeps the command of every entry as it was accepted, and
  // which entries have been decoded since.
  cb_cmd_t accepted_q[Writes];
  logic [Writes-1:0] decoded_q;
  logic [EntryPtrW-1:0] take_at_q;  // entry of the command in the decoder
  logic stop_valid_q;  // an uncorrectable command or beat stopped the release
  logic [EntryPtrW-1:0] stop_q;
  logic [EntryPtrW-1:0] stop_d;
  logic stop_d_valid;
  logic [EntryW-1:0] aw_idx;
  logic [EntryW-1:0] w_idx;
  logic [EntryW-1:0] rd_idx;

  assign aw_idx = aw_ptr_i[EntryW-1:0];
  assign w_idx  = w_ptr_i[EntryW-1:0];
  assign rd_idx = rd_ptr_i[EntryW-1:0];

  // The release stops at the older of an uncorrectable command and an uncorrectable beat,
  // whose write is the one at the check pointer.
  always_comb begin
    stop_d_valid = stop_valid_q;
    stop_d = stop_q;
    if (dec_ue_i && (!stop_d_valid || take_at_q - head_i < stop_d - head_i)) begin
      stop_d_valid = 1'b1;
      stop_d = take_at_q;
    end
    if (beat_ue_now_i && (!stop_d_valid || chk_ptr_i - head_i < stop_d - head_i)) begin
      stop_d_valid = 1'b1;
      stop_d = chk_ptr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q <= '0;
      take_at_q <= '0;
      stop_valid_q <= 1'b0;
      stop_q <= '0;
    end else begin
      if (dec_valid_i) begin
        decoded_q[dec_idx_i] <= 1'b1;
      end
      if (store_i) begin
        decoded_q[store_idx_i] <= 1'b0;
      end
      if (take_i) begin
        take_at_q <= take_ptr_i;
      end
      stop_valid_q <= stop_d_valid;
      stop_q <= stop_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_i) begin
      accepted_q[store_idx_i] <= store_cmd_i;
    end
  end

  // Statistics
  longint unsigned cmd_decodes;
  longint unsigned cmd_stops;

  initial begin
    cmd_decodes = 0;
    cmd_stops   = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cmd_decodes <= cmd_decodes + longint'(dec_valid_i);
      cmd_stops   <= cmd_stops + longint'(stop_d_valid && !stop_valid_q);
    end
  end

  final begin
    $display("commit_buf: command properties checked on %0d decodes, %0d release stops",
             cmd_decodes, cmd_stops);
    if (cmd_decodes == 0 || cmd_stops == 0) begin
      $error("commit_buf: command properties not exercised");
    end
  end

  // No field of an entry is used before its command has been decoded.
  a_aw_decoded :
  assert property (disable iff (!rst_ni) mst_req_i.aw_valid && !aw_fwd_i |-> decoded_q[aw_idx]);

  a_read_decoded :
  assert property (disable iff (!rst_ni) rd_issue_i |-> decoded_q[rd_idx]);

  a_skip_decoded :
  assert property (disable iff (!rst_ni)
      aw_skip_i || w_skip_i |-> decoded_q[aw_skip_i ? aw_idx : w_idx]);

  // Only the corrected fields leave, and only a real error burst is skipped.
  a_aw_corrected :
  assert property (disable iff (!rst_ni)
      mst_req_i.aw_valid && !aw_fwd_i |-> mst_req_i.aw == accepted_q[aw_idx].aw
      && mst_aw_can_i == accepted_q[aw_idx].can);

  a_skip_error_burst :
  assert property (disable iff (!rst_ni) aw_skip_i |-> accepted_q[aw_idx].error_burst);

  // The release never passes an uncorrectable command or beat.
  a_aw_before_stop :
  assert property (disable iff (!rst_ni)
      mst_req_i.aw_valid && mst_rsp_i.aw_ready && stop_valid_q
      |-> aw_ptr_i - head_i < stop_q - head_i);

  a_w_before_stop :
  assert property (disable iff (!rst_ni)
      mst_req_i.w_valid && mst_rsp_i.w_ready && stop_valid_q
      |-> w_ptr_i - head_i < stop_q - head_i);

endmodule

bind flm_cb_write flm_sva_cb_write #(
  .Cfg      (Cfg),
  .axi_req_t(axi_req_t),
  .axi_rsp_t(axi_rsp_t)
) u_sva (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .mode_i       (mode_i),
  .aw_en_i      (aw_en_i),
  .w_en_i       (w_en_i),
  .open_i       (open_i),
  .ignore_i     (ignore_i),
  .log_snap_i   (log_snap_i),
  .ckpt_commit_i(ckpt_commit_i),
  .fatal_seen_i (fatal_seen_i),
  .fatal_i      (fatal_i),
  .rb_done_i    (rb_done_i),
  .slv_req_i    (slv_req_i),
  .aw_can_i     (aw_can_i),
  .slv_rsp_i    (slv_rsp_o),
  .mst_req_i    (mst_req_o),
  .mst_rsp_i    (mst_rsp_i),
  .writes_busy_i(writes_held_o),
  .cb_ce_i      (cb_ce_o),
  .cb_ue_i      (cb_ue_o),
  .store_i      (aw_accept),
  .store_idx_i  (tail_idx),
  .store_cmd_i  (store_cmd),
  .take_i       (take),
  .take_ptr_i   (u_release.take_ptr_q),
  .dec_valid_i  (dec_valid),
  .dec_idx_i    (dec_idx),
  .dec_ce_i     (dec_ce),
  .dec_ue_i     (dec_ue),
  .head_i       (head_q),
  .aw_ptr_i     (u_release.aw_ptr_q),
  .w_ptr_i      (u_release.w_ptr_q),
  .rd_ptr_i     (u_release.rd_ptr_q),
  .chk_ptr_i    (u_release.chk_ptr_q),
  .aw_fwd_i     (u_release.aw_fwd),
  .aw_skip_i    (u_release.aw_skip),
  .w_skip_i     (u_release.w_skip),
  .rd_issue_i   (u_release.rd_issue),
  .mst_aw_can_i (mst_aw_can_o),
  .beat_ue_now_i(u_release.u_beats.ue_now),
  .ram_re_i     (u_release.u_beats.u_beat_ram.re_i),
  .ram_raddr_i  (u_release.u_beats.u_beat_ram.raddr_i),
  .ram_rdata_i  (u_release.u_beats.u_beat_ram.rdata_o),
  .ram_we_i     (u_release.u_beats.u_beat_ram.we_i),
  .ram_waddr_i  (u_release.u_beats.u_beat_ram.waddr_i),
  .ram_wdata_i  (u_release.u_beats.u_beat_ram.wdata_i)
);
