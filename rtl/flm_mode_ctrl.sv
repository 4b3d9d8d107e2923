// Run-time mode changes and resynchronizations at a held, committed checkpoint.
module flm_mode_ctrl
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg = FLM_CFG_DEFAULT
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // Only mode_req, mode_req_pulse and entry_timeout of the register configuration are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input  flm_regcfg_t                        cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                               fatal_i,
  input  logic                               rb_start_i,
  input  logic                               rb_active_i,
  input  logic                               rb_done_i,
  input  logic                               ckpt_commit_i,          // of a held checkpoint
  input  logic                               ckpt_held_i,            // a held checkpoint runs
  input  logic                               restore_done_i,
  input  logic                               cmp_rearm_i,
  input  logic        [Cfg.can_channels-1:0] gd_bus_idle_i,
  input  logic                               main_reads_open_i,      // a read of the main is open
  input  logic                               record_wait_i,          // record answer not yet taken
  input  logic                               resync_req_i,
  output flm_mode_e                          mode_o,
  output logic                               split_o,                // mode_o is MODE_SPLIT
  output logic                               mode_pending_o,
  output logic                               mode_done_o,
  output logic                               mode_ckpt_req_o,
  output logic                               mode_ckpt_hold_o,
  output logic                               mode_ckpt_main_only_o,
  output logic                               restore_req_o,
  output logic                               gd_clear_o,
  output logic        [Cfg.can_channels-1:0] mode_can_reset_o,
  output logic                               cmp_enable_o,
  output logic                               resync_active_o,
  output logic                               resync_done_o,
  output logic                               thd_run_o
);

  typedef enum logic [2:0] {
    MC_IDLE    = 3'd0,
    MC_WAIT_RB = 3'd1,  // a rollback is under way, or its read record still waits
    MC_CKPT    = 3'd2,  // mode-change or resynchronization checkpoint requested
    MC_QUIET   = 3'd3,  // held until the main's reads are answered and, for an entry, buses idle
    MC_RESTORE = 3'd4,  // every half reset and restored from the committed slot
    MC_RELEASE = 3'd5   // the main's halt falls, and the mode changes in the next cycle
  } mode_state_e;

  mode_state_e state_q;
  mode_state_e state_d;
  flm_mode_e mode_q;
  flm_mode_e mode_d;
  flm_mode_e target_q;
  logic [31:0] wait_q;
  logic request_valid;  // mode request written, or queued again behind a resynchronization
  flm_mode_e request_mode;
  logic start_valid;  // mode request to serve from MC_IDLE
  flm_mode_e start_mode;
  logic next_valid_q;  // request written while it cannot be served
  flm_mode_e next_mode_q;
  logic bus_ready;
  logic quiet;
  logic entering;
  logic done_d;
  logic done_q;
  logic restore_req_d;
  logic restore_req_q;
  logic clear_d;
  logic clear_q;
  logic can_reset_d;
  logic can_reset_q;  // 1 in reset, so the controller copies leave reset with the block
  logic split_q;
  logic armed_q;  // comparator re-armed by the restore under way
  logic thd_run_d;
  logic thd_run_q;
  logic start_waits;
  logic record_waits;

  // RESYNCHRONIZATION REQUEST
  logic resync_q;  // pending or under way
  logic resync_take;
  logic resync_pending;
  logic resync_go;
  logic resync_drop;
  logic resync_start;  // resynchronization checkpoint requested from MC_IDLE
  logic resync_turn;  // a mode change gives way to a resynchronization
  logic resync_done_d;
  logic resync_done_q;

  // The request is a level that fault collection drops after the release, and a rollback
  // cancels it. It is not taken again in the cycles where it may still show a served or
  // cancelled resynchronization.
  assign resync_take = resync_req_i && !resync_q && !resync_done_q && !rb_start_i &&
      !rb_active_i && !rb_done_i && !fatal_i;
  assign resync_pending = resync_q || resync_take;
  assign resync_go = state_q == MC_IDLE && resync_pending && !rb_start_i && !fatal_i;

  // The checker of split mode runs its own program and is restored from the main at the next
  // entry, so a request that arrives there has nothing to repair.
  assign resync_drop = resync_go && mode_q == MODE_SPLIT;

  // The checkpoint is asked for in the cycle of the request, so snap_req rises in the next.
  assign resync_start = resync_go && !resync_drop;

  // An outvote during a mode change turns it into a resynchronization and queues the change
  // behind it. A mode-change checkpoint already started commits as an ordinary one, with the
  // halves still halted, and the resynchronization takes the next checkpoint.
  assign resync_turn = state_q == MC_CKPT && target_q != mode_q && resync_q && !rb_start_i &&
      !rb_active_i && (!ckpt_held_i || ckpt_commit_i) && !fatal_i;

  // A MODE write waits for a change or resynchronization under way. The latest write wins, so
  // a change that gives way is queued again only when no newer write waits.
  assign request_valid = cfg_i.mode_req_pulse || resync_turn && !next_valid_q;
  assign request_mode = cfg_i.mode_req_pulse ? cfg_i.mode_req : target_q;
  assign start_valid = request_valid || next_valid_q;
  assign start_mode = request_valid ? request_mode : next_mode_q;

  // An entry resets every half and the CAN controller copies: a lockstep entry from split and
  // every entry into voting, whose third half has no state to keep.
  assign entering = target_q != mode_q && (mode_q == MODE_SPLIT || target_q == MODE_VOTING);

  // A stuck or busy bus must not hold the pair forever, so the wait is bounded. The guardian
  // places every channel that is not idle at the clear in its Held state.
  assign bus_ready = &gd_bus_idle_i || wait_q >= cfg_i.entry_timeout;

  // A restore resets the main only once every read that it has had accepted is answered, so
  // it leaves reset with no read open and no late R can reach it.
  assign quiet = !main_reads_open_i && (bus_ready || !entering);

  // READ RECORD WAIT
  // Fail-silent and split keep no read record, so a change to either waits after a rollback
  // until the main has taken the answer of its re-run read. The change's checkpoint then
  // follows that read, and its commit frees the record. A resynchronization does not wait,
  // because it keeps the mode, and the change is queued behind it.
  assign start_waits = rb_active_i ||
      record_wait_i && !(start_mode inside {MODE_ROLLBACK, MODE_VOTING});
  assign record_waits = record_wait_i && !(target_q inside {MODE_ROLLBACK, MODE_VOTING}) &&
      !resync_q;

  // SEQUENCE
  always_comb begin
    state_d = state_q;
    mode_d = mode_q;
    done_d = 1'b0;
    restore_req_d = 1'b0;
    clear_d = 1'b0;
    can_reset_d = 1'b0;
    resync_done_d = 1'b0;
    thd_run_d = thd_run_q;

    unique case (state_q)
      MC_IDLE: begin
        if (resync_drop) begin
          resync_done_d = 1'b1;
        end else if (resync_start) begin
          state_d = MC_CKPT;
        end else if (start_valid && start_mode == mode_q) begin
          done_d = 1'b1;
        end else if (start_valid) begin
          state_d = start_waits ? MC_WAIT_RB : MC_CKPT;
        end
      end

      MC_WAIT_RB: begin
        if (!rb_active_i && !record_waits) state_d = MC_CKPT;
      end

      MC_CKPT: begin
        if (rb_active_i) begin
          state_d = target_q == mode_q ? MC_IDLE : MC_WAIT_RB;
        end else if (resync_turn) begin
          state_d = MC_CKPT;
        end else if (ckpt_commit_i && entering) begin
          state_d = MC_QUIET;
        end else if (ckpt_commit_i && target_q == mode_q && rb_start_i) begin
          state_d = MC_IDLE;
        end else if (ckpt_commit_i && target_q == mode_q && !main_reads_open_i) begin
          state_d = MC_RESTORE;
          restore_req_d = 1'b1;
        end else if (ckpt_commit_i && target_q == mode_q) begin
          state_d = MC_QUIET;
        end else if (ckpt_commit_i) begin
          state_d = MC_IDLE;
          mode_d = target_q;
          done_d = 1'b1;
          thd_run_d = target_q == MODE_VOTING;
        end
      end

      MC_QUIET: begin
        if (quiet && !rb_active_i && !rb_start_i) begin
          state_d = MC_RESTORE;
          restore_req_d = 1'b1;
          can_reset_d = entering;
          thd_run_d = target_q == MODE_VOTING;
        end
      end

      MC_RESTORE: begin
        if (restore_done_i) begin
          state_d = MC_RELEASE;
          resync_done_d = resync_q;
        end else if (rb_done_i) begin
          // A rollback that started in the cycle of the restore request took the halves
          // instead, so the restore is asked for again.
          restore_req_d = 1'b1;
        end
      end

      MC_RELEASE: begin
        state_d = MC_IDLE;
        mode_d  = target_q;
        done_d  = target_q != mode_q;
        clear_d = entering;
      end

      default: state_d = MC_IDLE;
    endcase

    // A fatal fault freezes the sequence where it stands.
    if (fatal_i) begin
      state_d = state_q;
      mode_d = mode_q;
      done_d = 1'b0;
      restore_req_d = 1'b0;
      clear_d = 1'b0;
      can_reset_d = 1'b0;
      resync_done_d = 1'b0;
      thd_run_d = thd_run_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MC_IDLE;
      mode_q <= MODE_FAIL_SILENT;
      target_q <= MODE_FAIL_SILENT;
      next_valid_q <= 1'b0;
      next_mode_q <= MODE_FAIL_SILENT;
      wait_q <= '0;
      done_q <= 1'b0;
      restore_req_q <= 1'b0;
      clear_q <= 1'b0;
      can_reset_q <= 1'b1;
      split_q <= 1'b0;
      armed_q <= 1'b0;
      thd_run_q <= 1'b0;
      resync_q <= 1'b0;
      resync_done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      mode_q <= mode_d;
      done_q <= done_d;
      restore_req_q <= restore_req_d;
      clear_q <= clear_d;
      can_reset_q <= can_reset_d;
      split_q <= mode_d == MODE_SPLIT;
      armed_q <= state_d inside {MC_RESTORE, MC_RELEASE} && !restore_req_d &&
          (armed_q || cmp_rearm_i);
      thd_run_q <= thd_run_d;
      resync_done_q <= resync_done_d;

      // Target of the step, the mode itself for a resynchronization
      if (resync_start || resync_turn) begin
        target_q <= mode_q;
      end else if (state_q == MC_IDLE && start_valid && !fatal_i) begin
        target_q <= start_mode;
      end

      // Queued mode request, the newest first
      if (state_q == MC_IDLE && !resync_go && !fatal_i) begin
        next_valid_q <= 1'b0;
      end else if (request_valid && !fatal_i) begin
        next_valid_q <= 1'b1;
        next_mode_q  <= request_mode;
      end

      // Pending from the request to the cycle after the release
      if (rb_start_i || resync_done_q) begin
        resync_q <= 1'b0;
      end else if (resync_take && !resync_drop) begin
        resync_q <= 1'b1;
      end

      if (state_q != MC_QUIET) wait_q <= '0;
      else if (wait_q < cfg_i.entry_timeout) wait_q <= wait_q + 32'd1;
    end
  end

  // OUTPUTS
  assign mode_o = mode_q;
  assign split_o = split_q;
  assign mode_pending_o = (state_q != MC_IDLE && target_q != mode_q) || next_valid_q;
  assign mode_done_o = done_q;
  assign mode_ckpt_req_o = state_q == MC_CKPT || resync_start;
  // The hold ends in the cycle the restore is done, so the main's halt falls in the next.
  assign mode_ckpt_hold_o = state_q inside {MC_CKPT, MC_QUIET} || resync_start ||
      state_q == MC_RESTORE && !restore_done_i;
  assign mode_ckpt_main_only_o = mode_ckpt_hold_o && mode_q == MODE_SPLIT;
  assign restore_req_o = restore_req_q;
  assign gd_clear_o = clear_q;
  assign mode_can_reset_o = {Cfg.can_channels{can_reset_q}};
  assign resync_active_o = resync_q || resync_take && !resync_drop;
  assign resync_done_o = resync_done_q;
  assign thd_run_o = thd_run_d;

  // Every restore clears the comparator from its request, because the halves enter reset
  // together while the main side is compared Stagger cycles late. The re-arm of the restore
  // arms it again once both halves have held reset long enough, and its checks run up to and
  // through the release, as after a rollback.
  assign cmp_enable_o = state_q inside {MC_RESTORE, MC_RELEASE} ? armed_q : mode_q != MODE_SPLIT;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_state_legal :
  assert property (state_q inside {MC_IDLE, MC_WAIT_RB, MC_CKPT, MC_QUIET, MC_RESTORE, MC_RELEASE});

  a_split_flag :
  assert property (split_o == (mode_q == MODE_SPLIT));

  a_mode_changes_when_held :
  assert property ($changed(
      mode_q
  ) |-> $past(
      mode_ckpt_hold_o || state_q == MC_RELEASE
  ) && $past(
      !rb_active_i
  ));

  a_mode_changes_at_commit :
  assert property ($changed(mode_q) |-> $past(ckpt_commit_i || state_q == MC_RELEASE));

  a_frozen_by_fatal :
  assert property (fatal_i |=> $stable(state_q) && $stable(mode_q));

  a_next_served :
  assert property (state_q == MC_IDLE && next_valid_q && !resync_go && !fatal_i |=> !next_valid_q);

  a_entry_bounded :
  assert property (state_q == MC_QUIET && !fatal_i |-> wait_q <= cfg_i.entry_timeout);

  a_restore_without_reads :
  assert property (restore_req_d && !(state_q == MC_RESTORE) |-> !main_reads_open_i);

  a_lockstep_entry_clears :
  assert property (mode_q == MODE_SPLIT && mode_d != MODE_SPLIT && !fatal_i |=> gd_clear_o);

  a_armed_before_release :
  assert property (state_q == MC_RESTORE && restore_done_i |-> armed_q);

  a_restore_clears_comparator :
  assert property (state_q == MC_RESTORE && !armed_q |-> !cmp_enable_o);

  a_compare_in_lockstep :
  assert property (mode_q inside {MODE_FAIL_SILENT, MODE_ROLLBACK} &&
                   !(state_q inside {MC_RESTORE, MC_RELEASE}) |-> cmp_enable_o);

  a_third_runs_in_voting :
  assert property (thd_run_q |-> mode_q == MODE_VOTING ||
                   state_q inside {MC_RESTORE, MC_RELEASE} && target_q == MODE_VOTING);

  a_third_runs_after_entry :
  assert property (mode_q == MODE_VOTING && state_q == MC_IDLE |-> thd_run_q);

  a_third_held_from_exit :
  assert property (mode_q == MODE_VOTING && mode_d != MODE_VOTING |-> !thd_run_o);

  a_resync_done_at_release :
  assert property (resync_done_o |-> $past(state_q == MC_RESTORE && restore_done_i || resync_drop));

  a_resync_cleared_after_release :
  assert property (resync_done_o && !resync_drop |=> !resync_q);

  a_record_not_dropped :
  assert property (mode_q inside {MODE_ROLLBACK, MODE_VOTING} &&
                   !(mode_d inside {MODE_ROLLBACK, MODE_VOTING}) |-> !record_wait_i);

  a_restore_while_held :
  assert property (restore_req_o |-> mode_ckpt_hold_o);

  a_mode_write_waits_for_resync :
  assert property (resync_start |=> state_q == MC_CKPT && target_q == mode_q);

  // COVER POINTS
  // Lockstep entry waits for bus idle
  c_entry_waits_for_bus :
  cover property (state_q == MC_QUIET && entering && target_q != MODE_VOTING && !(&gd_bus_idle_i));

  // Voting entry waits for bus idle
  c_voting_entry_waits_for_bus :
  cover property (state_q == MC_QUIET && entering && target_q == MODE_VOTING && !(&gd_bus_idle_i));

  // Lockstep entry on the timeout
  c_entry_timeout :
  cover property (state_q == MC_QUIET && entering && !(&gd_bus_idle_i) && bus_ready);

  // Restore waits for a read of the main
  c_restore_waits_for_read :
  cover property (state_q == MC_QUIET && main_reads_open_i);

  // Mode request during a rollback
  c_request_in_rollback :
  cover property (state_q == MC_WAIT_RB && rb_active_i);

  // Change out of the record's modes waits for the re-run read
  c_change_waits_for_record :
  cover property (state_q == MC_WAIT_RB && !rb_active_i && record_waits);

  // Outvote while a change waits for the re-run read
  c_resync_in_record_wait :
  cover property (state_q == MC_WAIT_RB && !rb_active_i && record_wait_i && resync_q &&
                  !(target_q inside {MODE_ROLLBACK, MODE_VOTING}));

  // Mode request during a change
  c_request_in_change :
  cover property (state_q != MC_IDLE && cfg_i.mode_req_pulse);

  // Resynchronization at once
  c_resync_at_once :
  cover property (resync_start && !resync_q);

  // Resynchronization cancelled by a rollback
  c_resync_cancelled :
  cover property (resync_q && rb_start_i);

  // Mode write during a resynchronization
  c_mode_write_in_resync :
  cover property (resync_q && cfg_i.mode_req_pulse);

  // Mode-change checkpoint turned ordinary by an outvote
  c_mode_checkpoint_ordinary :
  cover property (resync_turn && ckpt_commit_i);

  // Mode change turned into a resynchronization before its checkpoint
  c_mode_change_gives_way :
  cover property (resync_turn && !ckpt_held_i);
`endif

endmodule
