// Checkpoint controller of the lockstep pair.
module flm_ckpt_ctrl
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg = FLM_CFG_DEFAULT,
  localparam int unsigned NumSlots = 2
) (
  input logic        clk_i,
  input logic        rst_ni,
  input flm_mode_e   mode_i,
  // Only the timer and the software request are read from the register configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  input flm_regcfg_t cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // TRIGGERS
  input logic log_high_water_i,
  input logic cb_ckpt_req_i,
  input logic mode_ckpt_req_i,
  input logic mode_ckpt_main_only_i,
  input logic mode_ckpt_hold_i,

  // MAIN HALF
  // The halt and restore acknowledges belong to other units.
  /* verilator lint_off UNUSEDSIGNAL */
  input  core_stat_t main_stat_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic       snap_req_o,
  output logic       ckpt_ready_o,
  output logic       ckpt_hold_o,      // a mode-change checkpoint holds the halves
  output logic       ckpt_hold_next_o, // ckpt_hold_o of the next cycle

  // LOG, SELF-TEST AND ROLLBACK
  input  logic [SEQ_W-1:0] log_mark_i,
  output logic             st_start_o,
  input  logic             st_done_i,
  input  logic             st_pass_i,
  output logic             st_commit_o,
  input  logic             rb_start_i,
  input  logic             rb_active_i,
  input  logic             fatal_i,

  // CHECKPOINT EVENTS
  output logic                  ckpt_busy_o,
  output logic                  ckpt_commit_o,
  output logic [CKPT_SEQ_W-1:0] ckpt_commit_seq_o,
  output logic                  ckpt_abort_o,

  // COMMITTED STATE
  output logic [  NumSlots-1:0]                 slot_valid_o,
  output logic                                  newest_slot_o,
  output logic                                  committed_o,       // a commit since reset
  output logic [CKPT_SEQ_W-1:0]                 committed_seq_o,
  output logic [     SEQ_W-1:0]                 committed_mark_o,
  output logic [  NumSlots-1:0][CKPT_SEQ_W-1:0] slot_seq_o,
  output logic                                  slot_torn_o,

  // SLOT STORE
  output logic                        wr_en_o,
  output logic                        wr_slot_o,
  output logic         [ SLOT_AW-1:0] wr_addr_o,
  output logic         [  DATA_W-1:0] wr_data_o,
  input  logic                        init_done_i,
  input  slot_status_t [NumSlots-1:0] status_i
);

  localparam int unsigned CountW = 16;
  localparam int unsigned TimerW = 32;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;
  localparam int unsigned SettleCycles = 2;

  // The checker's last word is compared STAGGER cycles after the main's, its stage-2
  // flag is seen two cycles later, and fault collection may take one more cycle to
  // raise rb_start. The commit waits one cycle beyond that.
  localparam int unsigned ClearDelay = Cfg.stagger + 4;
  localparam int unsigned ClearW = $clog2(ClearDelay + 1);

  typedef enum logic [2:0] {
    CkptInit,
    CkptIdle,
    CkptSnap,
    CkptStream,
    CkptHeader,
    CkptWait,
    CkptCommit,
    CkptSettle
  } ckpt_state_e;

  ckpt_state_e state_q, state_d;

  // TRIGGERS
  logic lockstep;
  logic [TimerW-1:0] timer_q;
  logic timer_fired_q;  // one fire per count
  logic timer_clear;
  logic timer_fire;
  flm_mode_e mode_q;
  logic pending_q;
  logic start;
  logic mode_start;
  logic snap_done;
  logic abort;

  assign lockstep = mode_i != MODE_SPLIT;
  assign timer_fire = lockstep && cfg_i.ckpt_timer != '0 && !timer_fired_q &&
      timer_q >= cfg_i.ckpt_timer - 1'b1;
  assign snap_done = state_q == CkptSnap && main_stat_i.snap_ack;
  assign mode_start = mode_ckpt_req_i && (lockstep || mode_ckpt_main_only_i);
  // While the mode controller holds the halves after its own commit (waiting for bus idle or
  // for the main's reads before a restore), no other checkpoint starts, because it would
  // release them. Its triggers stay pending until the release.
  assign start = state_q == CkptIdle && !rb_active_i && !rb_start_i && !fatal_i &&
      !(mode_ckpt_hold_i && !mode_ckpt_req_i) &&
      (mode_start || lockstep && (pending_q || log_high_water_i || cb_ckpt_req_i));

  // The timer counts from the last commit, rollback release or mode change.
  assign timer_clear = !lockstep || cfg_i.ckpt_timer == '0 || state_q == CkptCommit ||
      rb_active_i || mode_i != mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
      timer_fired_q <= 1'b0;
      mode_q <= MODE_FAIL_SILENT;
      pending_q <= 1'b0;
    end else begin
      mode_q <= mode_i;
      if (timer_clear) begin
        timer_q <= '0;
        timer_fired_q <= 1'b0;
      end else if (timer_fire) begin
        timer_fired_q <= 1'b1;
      end else if (!timer_fired_q) begin
        timer_q <= timer_q + 1'b1;
      end
      // Requests up to the snapshot are served by it, later ones by the next checkpoint. A
      // checkpoint abandoned before its snapshot drops the requests it was serving.
      if (lockstep && (timer_fire || cfg_i.ckpt_sw_req)) begin
        pending_q <= 1'b1;
      end else if (snap_done || abort || !lockstep) begin
        pending_q <= 1'b0;
      end
    end
  end

  // CHECKPOINT STATE
  logic selftest_q;
  logic hold_q;
  logic hold_d;
  logic snap_req_q;
  logic ckpt_ready_q;
  logic slot_q;
  logic [CKPT_SEQ_W-1:0] seq_q;
  logic [CKPT_SEQ_W-1:0] next_seq_q;
  logic started_q;
  logic [CountW-1:0] count_q;
  logic [ClearW-1:0] clear_q;
  logic st_passed_q;
  logic st_start_q;
  logic [31:0] crc_q;
  logic [31:0] crc_next;
  logic [DATA_W-1:0] word_q;
  logic word_valid_q;
  logic [SLOT_AW-1:0] word_addr_q;
  logic accept;
  logic last_word;
  logic commit_ready;
  slot_hdr0_t hdr0;
  slot_hdr1_t hdr1;

  assign accept = state_q == CkptStream && main_stat_i.ckpt_valid;
  assign last_word = main_stat_i.ckpt_last || count_q == CountW'(Cfg.ckpt_words - 1);
  assign commit_ready = clear_q == ClearW'(ClearDelay) && (!selftest_q || st_passed_q);
  assign abort = state_q inside {CkptSnap, CkptStream, CkptHeader, CkptWait} &&
      (rb_start_i || fatal_i || selftest_q && st_done_i && !st_pass_i);

  assign hdr0 = '{seq: seq_q, mark: log_mark_i, count: count_q};
  assign hdr1 = '{crc: ~crc_q, seq: seq_q};

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CkptInit: begin
        if (init_done_i) begin
          state_d = CkptIdle;
        end
      end
      CkptIdle: begin
        if (start) begin
          state_d = CkptSnap;
        end
      end
      CkptSnap: begin
        if (main_stat_i.snap_ack) begin
          state_d = CkptStream;
        end
      end
      CkptStream: begin
        if (accept && last_word) begin
          state_d = CkptHeader;
        end
      end
      CkptHeader: begin
        if (!word_valid_q) begin
          state_d = CkptWait;
        end
      end
      CkptWait: begin
        if (commit_ready) begin
          state_d = CkptCommit;
        end
      end
      CkptCommit: state_d = CkptSettle;
      CkptSettle: begin
        if (clear_q == ClearW'(SettleCycles)) begin
          state_d = CkptIdle;
        end
      end
      default: state_d = CkptIdle;
    endcase
    if (abort) begin
      state_d = CkptSettle;
    end
  end

  always_comb begin
    hold_d = hold_q;
    if (start) begin
      hold_d = mode_start && mode_ckpt_hold_i;
    end else if (!mode_ckpt_hold_i && state_q inside {CkptIdle, CkptSettle, CkptInit}) begin
      hold_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CkptInit;
      selftest_q <= 1'b0;
      hold_q <= 1'b0;
      snap_req_q <= 1'b0;
      ckpt_ready_q <= 1'b0;
      slot_q <= 1'b0;
      seq_q <= '0;
      count_q <= '0;
      clear_q <= '0;
      st_passed_q <= 1'b0;
      st_start_q <= 1'b0;
      word_valid_q <= 1'b0;
      word_addr_q <= '0;
    end else begin
      state_q <= state_d;
      snap_req_q <= state_d == CkptSnap;
      ckpt_ready_q <= state_d == CkptStream;
      hold_q <= hold_d;
      st_start_q <= snap_done && selftest_q && !abort;

      // Start
      if (start) begin
        selftest_q <= lockstep && !(mode_start && mode_ckpt_main_only_i);
        slot_q <= !newest_slot_o;
        seq_q <= next_seq_q;
        st_passed_q <= 1'b0;
      end

      if (st_done_i && st_pass_i) begin
        st_passed_q <= 1'b1;
      end

      // State words
      word_valid_q <= accept;
      if (snap_done) begin
        count_q <= '0;
      end else if (accept) begin
        word_addr_q <= SLOT_AW'(count_q);
        count_q <= count_q + 1'b1;
      end

      // Compare clearance after the last word, reused as the settle count
      if ((accept && last_word) || state_d == CkptSettle && state_q != CkptSettle) begin
        clear_q <= '0;
      end else if (clear_q != ClearW'(ClearDelay)) begin
        clear_q <= clear_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      word_q <= main_stat_i.ckpt_data;
    end
  end

  // CRC OVER WORDS AND HEADER WORD 0
  flm_crc32_64 u_crc (
    .crc_i (crc_q),
    .data_i(word_valid_q ? word_q : hdr0),
    .crc_o (crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CrcInit;
    end else if (snap_done) begin
      crc_q <= CrcInit;
    end else if (word_valid_q || state_q == CkptHeader) begin
      crc_q <= crc_next;
    end
  end

  // SLOT WRITES
  always_comb begin
    wr_en_o   = 1'b0;
    wr_addr_o = word_addr_q;
    wr_data_o = word_q;
    if (word_valid_q) begin
      wr_en_o = 1'b1;
    end else if (state_q == CkptHeader) begin
      wr_en_o   = 1'b1;
      wr_addr_o = SLOT_AW'(SLOT_HDR0_ADDR);
      wr_data_o = hdr0;
    end else if (state_q == CkptCommit) begin
      wr_en_o   = 1'b1;
      wr_addr_o = SLOT_AW'(SLOT_HDR1_ADDR);
      wr_data_o = hdr1;
    end
  end

  assign wr_slot_o = slot_q;

  // COMMITTED STATE
  logic [NumSlots-1:0] slot_valid_q;
  logic newest_q;
  logic committed_q;
  logic [CKPT_SEQ_W-1:0] committed_seq_q;
  logic [SEQ_W-1:0] committed_mark_q;
  logic [NumSlots-1:0][CKPT_SEQ_W-1:0] slot_seq_q;
  logic [NumSlots-1:0] torn_q;
  logic [NumSlots-1:0] init_valid;
  logic init_newest;
  logic abort_torn;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      init_valid[s] = status_i[s].hdr_agree && status_i[s].crc_ok && !status_i[s].ue;
    end
    unique case (init_valid)
      2'b11:   init_newest = $signed(status_i[1].seq - status_i[0].seq) > 0;
      2'b10:   init_newest = 1'b1;
      2'b01:   init_newest = 1'b0;
      default: init_newest = 1'b1;  // the first checkpoint after an empty check goes to slot 0
    endcase
  end

  // A rollback after the snapshot leaves the target torn, whatever it holds. A snap_ack in
  // the rollback start cycle is discarded and leaves the target as it was.
  assign abort_torn = abort && rb_start_i && state_q != CkptSnap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      newest_q <= 1'b1;
      committed_q <= 1'b0;
      committed_seq_q <= '0;
      committed_mark_q <= '0;
      next_seq_q <= 32'd1;
      started_q <= 1'b0;
      slot_seq_q <= '0;
      torn_q <= '0;
    end else begin
      // Power-up check
      if (state_q == CkptInit && init_done_i) begin
        slot_valid_q <= init_valid;
        newest_q <= init_newest;
        torn_q <= ~init_valid;
        for (int s = 0; s < NumSlots; s++) begin
          slot_seq_q[s] <= status_i[s].seq;
        end
        if (init_valid != '0) begin
          next_seq_q <= status_i[init_newest].seq + 1'b1;
        end
      end else if (abort_torn) begin
        torn_q[slot_q] <= 1'b1;
      end else begin
        torn_q <= torn_q & (torn_q - 1'b1);
      end

      // Overwrite and commit
      // The number is advanced a cycle after the start, from the registered copy, to keep
      // the start decision out of the carry chain. No start can follow within two cycles.
      started_q <= start;
      if (started_q) begin
        next_seq_q <= seq_q + 1'b1;
      end
      if (snap_done && !abort) begin
        slot_valid_q[slot_q] <= 1'b0;
      end
      if (state_q == CkptCommit) begin
        slot_valid_q[slot_q] <= 1'b1;
        newest_q <= slot_q;
        committed_q <= 1'b1;
        committed_seq_q <= seq_q;
        committed_mark_q <= log_mark_i;
        slot_seq_q[slot_q] <= seq_q;
      end
    end
  end

  // OUTPUTS
  assign snap_req_o = snap_req_q;
  assign ckpt_ready_o = ckpt_ready_q;
  assign ckpt_hold_o = hold_q;
  assign ckpt_hold_next_o = hold_d;
  assign st_start_o = st_start_q;
  assign st_commit_o = state_q == CkptCommit && selftest_q;
  assign ckpt_busy_o = state_q != CkptIdle;
  assign ckpt_commit_o = state_q == CkptCommit;
  assign ckpt_commit_seq_o = seq_q;
  assign ckpt_abort_o = abort;
  assign slot_valid_o = slot_valid_q;
  assign newest_slot_o = newest_q;
  assign committed_o = committed_q;
  assign committed_seq_o = committed_seq_q;
  assign committed_mark_o = committed_mark_q;
  assign slot_seq_o = slot_seq_q;
  assign slot_torn_o = |torn_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_commit_one_cycle :
  assert property (ckpt_commit_o |=> !ckpt_commit_o);
  a_request_registers :
  assert property (snap_req_o == (state_q == CkptSnap) && ckpt_ready_o == (state_q == CkptStream));
  a_commit_writes_header1 :
  assert property (ckpt_commit_o |-> wr_en_o && wr_addr_o == SLOT_AW'(SLOT_HDR1_ADDR));
  a_header1_only_at_commit :
  assert property (wr_en_o && wr_addr_o == SLOT_AW'(SLOT_HDR1_ADDR) |-> ckpt_commit_o);
  a_header0_after_words :
  assert property (wr_en_o && wr_addr_o == SLOT_AW'(SLOT_HDR0_ADDR) |-> !word_valid_q && !accept);
  a_never_write_newest :
  assert property (wr_en_o |-> wr_slot_o != newest_q);
  a_stream_data_known :
  assert property (main_stat_i.ckpt_valid && ckpt_ready_o |-> !$isunknown(main_stat_i.ckpt_data));
  a_snap_req_held :
  assert property (snap_req_o && !main_stat_i.snap_ack && !abort |=> snap_req_o);
  a_no_commit_without_selftest :
  assert property (ckpt_commit_o && selftest_q |-> st_passed_q);
  a_selftested_commit :
  assert property (st_commit_o |-> ckpt_commit_o);
  a_no_start_after_start :
  assert property (started_q |-> !start);
  a_no_commit_in_rollback :
  assert property (ckpt_commit_o |-> !rb_active_i);
  a_no_checkpoint_in_split :
  assert property (start && !lockstep |-> mode_ckpt_main_only_i && mode_ckpt_req_i);
  a_held_only_for_mode_request :
  assert property (start |=> hold_q == $past(mode_start && mode_ckpt_hold_i));
  a_held_through_commit :
  assert property (ckpt_commit_o && hold_q |-> mode_ckpt_hold_i);
  a_no_start_while_held :
  assert property (mode_ckpt_hold_i && !mode_ckpt_req_i |-> !start);

  // COVER POINTS
  // Trigger before the snap_ack
  c_trigger_before_snap_ack :
  cover property (lockstep && (timer_fire || cfg_i.ckpt_sw_req) && state_q == CkptSnap);

  // Trigger after the snap_ack
  c_trigger_after_snap_ack :
  cover property (lockstep && (timer_fire || cfg_i.ckpt_sw_req)
                  && state_q inside {CkptStream, CkptHeader, CkptWait, CkptCommit});

  // Slot check after reset, one slot torn
  c_reset_torn_slot :
  cover property (state_q == CkptInit && init_done_i && $onehot(init_valid));

  // Snap_ack in the rollback start cycle
  c_snap_ack_at_rollback_start :
  cover property (snap_done && rb_start_i);

  // Held checkpoint requested during another one, started after its commit
  c_held_after_running :
  cover property (start && mode_start && mode_ckpt_hold_i && $past(state_q == CkptSettle));
`endif

endmodule
