// Fault collection by severity, odd-half vote, error pin pattern, FTTI timer and fatal latch.
module flm_fault
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg = FLM_CFG_DEFAULT
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  flm_mode_e                                          mode_i,
  input  logic                                               cmp_enable_i,
  // Only ftti of the register configuration are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input  flm_regcfg_t                                        cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        [       NUM_PAIRS-1:0][NUM_SLICES-1:0] cmp_pair_masked_i,
  input  logic        [Cfg.can_channels-1:0]                 gd_disagree_i,
  input  logic                                               gd_repeat_i,
  input  logic                                               log_ue_i,
  input  logic                                               log_ce_i,
  input  logic                                               rb_no_slot_i,
  input  logic                                               rb_repeat_i,
  input  logic                                               slot_ce_i,
  input  logic                                               slot_torn_i,
  input  logic                                               st_miss_i,
  input  logic                                               st_miss_repeat_i,
  input  logic                                               cb_ce_i,
  input  logic                                               cb_cmd_ce_i,
  input  logic                                               cb_ue_i,
  input  logic                                               cb_se_replay_i,
  input  logic                                               cb_bus_err_i,
  input  logic                                               reg_locked_wr_i,
  input  logic                                               cmp_rearm_i,
  input  logic                                               rb_done_i,
  input  logic                                               entry_done_i,
  input  logic                                               ckpt_commit_i,
  input  logic                                               mode_done_i,
  input  logic                                               resync_done_i,
  input  logic                                               cnt_corrected_clear_i,
  output logic                                               mismatch_o,
  // fatal fault seen this cycle
  output logic                                               fatal_seen_o,
  output logic                                               rb_start_o,
  output logic                                               fatal_o,
  // fatal_o of the next cycle
  output logic                                               fatal_next_o,
  output flm_cause_e                                         cause_o,
  output logic                                               rst_req_o,
  output logic                                               err_o,
  output logic        [         NUM_IRQ-1:0]                 irq_event_o,
  output logic                                               cnt_mismatch_o,
  output logic                                               cnt_rollback_o,
  output logic                                               cnt_torn_o,
  output logic                                               cnt_corrected_o,
  output logic                                               cnt_commit_o,
  output logic        [       NUM_PAIRS-1:0]                 pair_enable_o,
  output logic                                               outvote_o,
  output flm_odd_e                                           odd_half_o,
  output logic                                               odd_out_o,
  output logic                                               resync_req_o,
  output logic                                               cnt_voted_o
);

  localparam int unsigned RecovHalf = 8;  // recoverable pattern toggles every 8 cycles
  localparam int unsigned FatalHalf = 2;  // fatal pattern toggles every 2 cycles
  localparam int unsigned MinRun = 2 * RecovHalf;  // one recoverable period
  localparam int unsigned TickW = $clog2(RecovHalf);
  localparam int unsigned AgeW = $clog2(MinRun) + 1;

  typedef enum logic [1:0] {
    RB_IDLE  = 2'd0,  // no recovery under way
    RB_OPEN  = 2'd1,  // rollback started, differences belong to its event
    RB_ARMED = 2'd2   // comparator re-armed, any mismatch is fatal
  } rb_phase_e;

  // An outvoted half stays out of the compare until the restore of its resynchronization
  // re-arms the comparator, and the resynchronization lasts up to the release.
  typedef enum logic [1:0] {
    VOTE_NONE  = 2'd0,  // no resynchronization pending
    VOTE_OUT   = 2'd1,  // odd half out, resynchronization requested
    VOTE_ARMED = 2'd2   // restore re-armed with all three pairs, up to its release
  } vote_phase_e;

  typedef enum logic [1:0] {
    PAT_IDLE  = 2'd0,
    PAT_RECOV = 2'd1,
    PAT_FATAL = 2'd2
  } pattern_e;

  // EVENT DETECTION
  logic lockstep;
  logic voting;
  logic cmp_event;
  logic gd_event;
  logic st_recov;
  logic st_fatal;
  logic recov_event;
  logic fatal_any;
  logic fatal_event;
  logic ftti_expired;
  flm_cause_e cause_d;
  rb_phase_e rb_phase_q;
  vote_phase_e vote_phase_q;
  logic restore_armed_q;  // restore of an entry or resynchronization re-armed, up to its release
  logic fatal_q;

  // PAIR FLAGS
  // Each pair is combined over every slice but the CAN slice before the vote, so no decision
  // rests on one slice. Disabled trees already read 0 at the comparator outputs.
  logic [NUM_PAIRS-1:0] pair_flag;
  logic can_flag;
  logic odd_checker;
  logic odd_third;
  logic vote_clean;  // odd-half pattern and nothing that calls for a rollback

  always_comb begin
    pair_flag = '0;
    can_flag  = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (s == int'(SLICE_CAN)) can_flag |= cmp_pair_masked_i[p][s];
        else pair_flag[p] |= cmp_pair_masked_i[p][s];
      end
    end
  end

  assign lockstep = mode_i != MODE_SPLIT;
  assign voting = mode_i == MODE_VOTING;
  assign cmp_event = cmp_enable_i && (|pair_flag || can_flag);

  // A half is odd only when both of its pairs are set and the third pair is clear. Every other
  // pattern, one pair alone or all three included, is a mismatch of rollback mode, so a tree
  // that has failed silently never turns a fault of the main into an outvote.
  assign odd_checker = pair_flag[PAIR_MAIN_CHK] && pair_flag[PAIR_CHK_THD] &&
      !pair_flag[PAIR_MAIN_THD];
  assign odd_third = pair_flag[PAIR_MAIN_THD] && pair_flag[PAIR_CHK_THD] &&
      !pair_flag[PAIR_MAIN_CHK];

  // The guardian reports a disagreement of cycle D, and its repeat, in D+1. Both are delayed
  // by one more cycle so that the pin edge falls in D+3, together with the CAN slice.
  logic gd_disagree_q;
  logic gd_repeat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gd_disagree_q <= 1'b0;
      gd_repeat_q   <= 1'b0;
    end else begin
      gd_disagree_q <= |gd_disagree_i;
      gd_repeat_q   <= gd_repeat_i;
    end
  end

  assign gd_event = lockstep && gd_disagree_q;

  // The first self-test miss of a slice or channel is recovered in rollback and voting mode.
  // A second miss of the same bit in a row, or any miss in fail-silent mode, is fatal.
  assign st_fatal = st_miss_i && (mode_i == MODE_FAIL_SILENT || st_miss_repeat_i);
  assign st_recov = st_miss_i && (mode_i == MODE_ROLLBACK || voting) && !st_miss_repeat_i;

  assign vote_clean = voting && cmp_enable_i && (odd_checker || odd_third) && !can_flag &&
      !gd_event && !st_miss_i;

  // The compare is always on in the lockstep modes. In voting it is off while the restore of
  // a resynchronization resets the halves, and no rollback may start then or after the
  // restore's re-arm, because the rollback engine is busy with that restore.
  assign recov_event = !fatal_q && (mode_i == MODE_ROLLBACK || voting) && cmp_enable_i &&
                       rb_phase_q == RB_IDLE && !restore_armed_q &&
                       ((cmp_event && !vote_clean) || gd_event || st_recov);

  logic can_failsilent;
  logic failsilent_mismatch;
  logic entry_mismatch;
  logic armed_mismatch;
  logic resync_mismatch;

  // A rollback started in the commit cycle of a change to fail-silent runs on in the new mode,
  // and its differences still belong to its own event until the re-arm.
  assign can_failsilent = mode_i == MODE_FAIL_SILENT && gd_event;
  assign failsilent_mismatch = mode_i == MODE_FAIL_SILENT && rb_phase_q == RB_IDLE && cmp_event;
  // The restore of an entry from a lockstep mode into voting, and that of a resynchronization,
  // run in RB_IDLE, and no rollback can start while the rollback engine restores.
  assign entry_mismatch = (mode_i == MODE_SPLIT || (restore_armed_q && vote_phase_q == VOTE_NONE))
      && cmp_event;
  assign armed_mismatch = rb_phase_q == RB_ARMED && cmp_event;
  assign resync_mismatch = restore_armed_q && vote_phase_q != VOTE_NONE && cmp_event;

  always_comb begin
    cause_d = CAUSE_NONE;
    if (can_failsilent) cause_d = CAUSE_CAN_FAILSILENT;
    else if (failsilent_mismatch || entry_mismatch) cause_d = CAUSE_MISMATCH;
    else if (armed_mismatch || resync_mismatch) cause_d = CAUSE_RB_MISMATCH;
    else if (log_ue_i) cause_d = CAUSE_LOG_UE;
    else if (rb_no_slot_i) cause_d = CAUSE_NO_SLOT;
    else if (ftti_expired) cause_d = CAUSE_FTTI;
    else if (st_fatal) cause_d = CAUSE_SELFTEST;
    else if (gd_repeat_q) cause_d = CAUSE_CAN_REPEAT;
    else if (rb_repeat_i) cause_d = CAUSE_RB_REPEAT;
    else if (cb_ue_i) cause_d = CAUSE_CB_UE;
    else if (cb_se_replay_i) cause_d = CAUSE_SE_REPLAY;
  end

  assign fatal_any   = cause_d != CAUSE_NONE;
  assign fatal_event = fatal_any && !fatal_q;

  logic outvote;

  assign mismatch_o = cmp_event;
  assign fatal_seen_o = fatal_any;
  assign rb_start_o = recov_event && !fatal_any;
  assign outvote = vote_clean && !fatal_q && !fatal_any && rb_phase_q == RB_IDLE &&
      vote_phase_q == VOTE_NONE;

  // ROLLBACK PHASE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_phase_q <= RB_IDLE;
    end else begin
      unique case (rb_phase_q)
        RB_IDLE:  if (rb_start_o) rb_phase_q <= RB_OPEN;
        RB_OPEN: begin
          if (rb_done_i) rb_phase_q <= RB_IDLE;
          else if (cmp_rearm_i) rb_phase_q <= RB_ARMED;
        end
        RB_ARMED: if (rb_done_i) rb_phase_q <= RB_IDLE;
        default:  rb_phase_q <= RB_IDLE;
      endcase
    end
  end

  // RESTORE RE-ARM
  // A re-arm outside a rollback comes from the restore of an entry or a resynchronization.
  // The restore of an entry from split is covered by the split mode itself.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_armed_q <= 1'b0;
    end else if (entry_done_i || resync_done_i || fatal_q) begin
      restore_armed_q <= 1'b0;
    end else if (cmp_rearm_i && rb_phase_q == RB_IDLE && !rb_start_o && mode_i != MODE_SPLIT) begin
      restore_armed_q <= 1'b1;
    end
  end

  // VOTE PHASE
  // A rollback restores all three halves, so it ends an outvote and cancels its
  // resynchronization. Outside voting the phase stays at VOTE_NONE.
  flm_odd_e odd_q;  // half out of the compare
  flm_odd_e odd_last_q;  // last odd half since reset
  logic resync_release;

  assign resync_release = resync_done_i && vote_phase_q != VOTE_NONE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vote_phase_q <= VOTE_NONE;
      odd_q <= ODD_NONE;
      odd_last_q <= ODD_NONE;
    end else begin
      if (outvote) odd_last_q <= odd_checker ? ODD_CHECKER : ODD_THIRD;

      if (!voting || fatal_q || fatal_event || rb_start_o) begin
        vote_phase_q <= VOTE_NONE;
        odd_q <= ODD_NONE;
      end else begin
        unique case (vote_phase_q)
          VOTE_NONE: begin
            if (outvote) begin
              vote_phase_q <= VOTE_OUT;
              odd_q <= odd_checker ? ODD_CHECKER : ODD_THIRD;
            end
          end
          VOTE_OUT: begin
            if (resync_done_i) begin
              vote_phase_q <= VOTE_NONE;
              odd_q <= ODD_NONE;
            end else if (cmp_rearm_i) begin
              vote_phase_q <= VOTE_ARMED;
              odd_q <= ODD_NONE;
            end
          end
          VOTE_ARMED: if (resync_done_i) vote_phase_q <= VOTE_NONE;
          default: vote_phase_q <= VOTE_NONE;
        endcase
      end
    end
  end

  always_comb begin
    pair_enable_o = NUM_PAIRS'(1) << PAIR_MAIN_CHK;
    if (voting) begin
      unique case (odd_q)
        ODD_CHECKER: pair_enable_o = NUM_PAIRS'(1) << PAIR_MAIN_THD;
        ODD_THIRD:   pair_enable_o = NUM_PAIRS'(1) << PAIR_MAIN_CHK;
        default:     pair_enable_o = '1;
      endcase
    end
  end

  assign outvote_o = outvote;
  assign odd_half_o = odd_last_q;
  // Both status bits last from the outvote to the release, while the pairs come back at the
  // restore's re-arm.
  assign odd_out_o = vote_phase_q != VOTE_NONE;
  assign resync_req_o = vote_phase_q != VOTE_NONE;

  // FTTI TIMER
  logic ftti_run_q;
  logic [31:0] ftti_left_q;
  logic ftti_zero_q;  // ftti_left_q is zero
  logic ftti_vote_q;  // timing a resynchronization
  logic ftti_stop;

  // The zero flag is registered because the compare feeds the rollback start.
  assign ftti_stop = ftti_vote_q ? resync_release : rb_done_i;
  assign ftti_expired = ftti_run_q && !ftti_stop && ftti_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ftti_run_q  <= 1'b0;
      ftti_left_q <= '0;
      ftti_zero_q <= 1'b1;
      ftti_vote_q <= 1'b0;
    end else if (fatal_q || fatal_event) begin
      ftti_run_q <= 1'b0;
    end else if (rb_start_o || outvote) begin
      ftti_run_q  <= 1'b1;
      ftti_left_q <= (cfg_i.ftti == '0) ? '0 : cfg_i.ftti - 32'd1;
      ftti_zero_q <= cfg_i.ftti <= 32'd1;
      ftti_vote_q <= outvote;
    end else if (ftti_run_q) begin
      if (ftti_stop) begin
        ftti_run_q <= 1'b0;
      end else begin
        ftti_left_q <= ftti_left_q - 32'd1;
        ftti_zero_q <= ftti_left_q == 32'd1;
      end
    end
  end

  // FATAL LATCH
  flm_cause_e cause_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
      cause_q <= CAUSE_NONE;
    end else if (fatal_event) begin
      fatal_q <= 1'b1;
      cause_q <= cause_d;
    end
  end

  assign fatal_o      = fatal_q;
  assign fatal_next_o = fatal_q || fatal_event;
  assign rst_req_o    = fatal_q;
  assign cause_o      = cause_q;

  // ERROR PIN
  // Every event inverts the pin in the next cycle and restarts the pattern there, so the
  // path from the stage-2 flags to err_o is one OR tree and this register.
  pattern_e pattern_q;
  logic pin_q;
  logic [TickW-1:0] tick_q;
  logic [AgeW-1:0] age_q;
  logic recovered_q;
  logic aged;
  logic toggle;

  assign aged = age_q >= AgeW'(MinRun);

  always_comb begin
    toggle = 1'b0;
    unique case (pattern_q)
      PAT_RECOV: toggle = tick_q == TickW'(RecovHalf - 1);
      PAT_FATAL: toggle = tick_q[0] == 1'b1;
      default:   toggle = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_q <= PAT_IDLE;
      pin_q <= 1'b0;
      tick_q <= '0;
      age_q <= '0;
      recovered_q <= 1'b0;
    end else if (fatal_event) begin
      pattern_q <= PAT_FATAL;
      pin_q <= !pin_q;
      tick_q <= '0;
    end else if (rb_start_o || outvote) begin
      pattern_q <= PAT_RECOV;
      pin_q <= !pin_q;
      tick_q <= '0;
      age_q <= '0;
      recovered_q <= 1'b0;
    end else begin
      tick_q <= tick_q + TickW'(1);
      if (!aged) age_q <= age_q + AgeW'(1);
      if (rb_done_i) recovered_q <= 1'b1;
      if (resync_release) recovered_q <= 1'b1;
      if (toggle) pin_q <= !pin_q;

      // Stop at once on a low pin, or with the inversion that takes it low, so the last level
      // seen is always a full half period.
      if (pattern_q == PAT_RECOV && recovered_q && aged && (!pin_q || toggle)) begin
        pattern_q <= PAT_IDLE;
        pin_q <= 1'b0;
      end
    end
  end

  assign err_o = pin_q;

  // EVENTS AND COUNTERS
  logic [NUM_IRQ-1:0] irq_d;
  logic cnt_mismatch_q;
  logic cnt_rollback_q;
  logic cnt_torn_q;
  logic cnt_corrected_q;
  logic cnt_commit_q;
  logic cnt_voted_q;

  // Log, slot, beat and command corrections can arrive in one cycle, while the counter takes
  // one increment per cycle, so the others wait in a backlog. Only the replay and the release
  // correct more than once in a row, so the backlog grows by at most the 128 beats and 32
  // commands of the commit buffer. A counter clear drops the backlog, which holds only
  // corrections of earlier cycles.
  localparam int unsigned BacklogW = 8;
  localparam int unsigned TotalW = BacklogW + 1;

  logic [BacklogW-1:0] corrected_pending_q;
  logic [  TotalW-1:0] corrected_total;

  assign corrected_total = (cnt_corrected_clear_i ? '0 : TotalW'(corrected_pending_q)) +
      TotalW'(log_ce_i) + TotalW'(slot_ce_i) + TotalW'(cb_ce_i) + TotalW'(cb_cmd_ce_i);

  always_comb begin
    irq_d = '0;
    irq_d[IRQ_RECOVERABLE] = rb_start_o;
    irq_d[IRQ_FATAL] = fatal_event;
    irq_d[IRQ_RB_DONE] = rb_done_i || entry_done_i || resync_release;
    irq_d[IRQ_CORRECTED] = log_ce_i || slot_ce_i || cb_ce_i || cb_cmd_ce_i;
    irq_d[IRQ_TORN] = slot_torn_i;
    irq_d[IRQ_BUS_ERR] = cb_bus_err_i;
    irq_d[IRQ_LOCKED_WR] = reg_locked_wr_i;
    irq_d[IRQ_CAN] = gd_event;
    irq_d[IRQ_MODE_DONE] = mode_done_i;
    irq_d[IRQ_COMMIT] = ckpt_commit_i;
    irq_d[IRQ_VOTED] = outvote;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_mismatch_q <= 1'b0;
      cnt_rollback_q <= 1'b0;
      cnt_torn_q <= 1'b0;
      cnt_corrected_q <= 1'b0;
      corrected_pending_q <= '0;
      cnt_commit_q <= 1'b0;
      cnt_voted_q <= 1'b0;
    end else begin
      // A rollback started by a self-test miss alone is not a mismatch, and an outvote is one.
      cnt_mismatch_q <= outvote || (rb_start_o && (cmp_event || gd_event)) ||
                        (fatal_event && (cause_d == CAUSE_MISMATCH ||
                                         cause_d == CAUSE_RB_MISMATCH ||
                                         cause_d == CAUSE_CAN_FAILSILENT));
      cnt_rollback_q <= rb_start_o;
      cnt_torn_q <= slot_torn_i;
      cnt_corrected_q <= corrected_total != '0;
      corrected_pending_q <= (corrected_total == '0) ? '0 : BacklogW'(corrected_total - 1'b1);
      cnt_commit_q <= ckpt_commit_i;
      cnt_voted_q <= outvote;
    end
  end

  // Events go to the register file unregistered, so IRQ_STATUS and irq_o are set from E+1.
  assign irq_event_o = irq_d;
  assign cnt_mismatch_o = cnt_mismatch_q;
  assign cnt_rollback_o = cnt_rollback_q;
  assign cnt_torn_o = cnt_torn_q;
  assign cnt_corrected_o = cnt_corrected_q;
  assign cnt_commit_o = cnt_commit_q;
  assign cnt_voted_o = cnt_voted_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic fatal;  // fatal pattern on the pin
  logic steady;  // fatal pattern not restarted by a new fatal event

  assign fatal  = pattern_q == PAT_FATAL;
  assign steady = fatal && !fatal_event;

  a_event_edge :
  assert property (fatal_event || rb_start_o || outvote |=> err_o != $past(err_o));

  a_quiet_without_fault :
  assert property (pattern_q == PAT_IDLE |-> !err_o);

  a_fatal_pattern :
  assert property (fatal && $past(steady) && $past(fatal, 2) |-> err_o != $past(err_o, FatalHalf));

  a_pin_changes_on_schedule :
  assert property ($changed(err_o) |-> $past(toggle || rb_start_o || outvote || fatal_event));

  a_fatal_sticky :
  assert property (fatal_o |=> fatal_o && rst_req_o && pattern_q == PAT_FATAL);

  a_cause_set :
  assert property (fatal_o |-> cause_o != CAUSE_NONE);

  a_rb_start_rollback_mode :
  assert property (rb_start_o |-> (mode_i == MODE_ROLLBACK || voting) && !fatal_o);

  a_no_flag_in_split :
  assert property (mode_i == MODE_SPLIT && !cmp_enable_i |-> !mismatch_o && !rb_start_o);

  // The mode controller turns the compare off in a lockstep mode only while the
  // halves of a mode change are reset and restored.
  a_compare_off_quiet :
  assert property (mode_i inside {MODE_FAIL_SILENT, MODE_ROLLBACK} && !cmp_enable_i |-> !mismatch_o);

  a_phase_legal :
  assert property (rb_phase_q inside {RB_IDLE, RB_OPEN, RB_ARMED});

  a_pattern_legal :
  assert property (pattern_q inside {PAT_IDLE, PAT_RECOV, PAT_FATAL});

  a_one_reaction :
  assert property ($onehot0({rb_start_o, fatal_event, outvote}));

  a_vote_phase_legal :
  assert property (vote_phase_q inside {VOTE_NONE, VOTE_OUT, VOTE_ARMED});

  // Odd-half decision, the same property as the formal proof of the vote
  a_outvote_needs_two_pairs :
  assert property (outvote |-> voting && !can_flag && (pair_flag == 3'b101 || pair_flag == 3'b110));

  a_outvote_checker :
  assert property (outvote && pair_flag == 3'b101 |=> odd_half_o == ODD_CHECKER);

  a_outvote_third :
  assert property (outvote && pair_flag == 3'b110 |=> odd_half_o == ODD_THIRD);

  a_pairs_outside_voting :
  assert property (!voting |-> pair_enable_o == 3'b001 && !resync_req_o);

  a_pair_dropped_by_outvote :
  assert property (voting && $past(
      voting
  ) && $past(
      pair_enable_o
  ) == 3'b111 && pair_enable_o != 3'b111 |-> $past(
      outvote
  ));

  a_odd_half_out :
  assert property (vote_phase_q == VOTE_OUT && voting |->
      pair_enable_o == 3'b010 || pair_enable_o == 3'b001);

  a_resync_request_held :
  assert property (resync_req_o && voting && !resync_done_i && !rb_start_o && !fatal_event
      |=> resync_req_o || !voting);

  a_no_rollback_in_restore :
  assert property (restore_armed_q |-> !rb_start_o && !outvote);

  a_outvote_with_request :
  assert property (outvote |=> resync_req_o && odd_out_o || !voting);

  a_recoverable_miss_starts_rollback :
  assert property (st_recov && !fatal_q && rb_phase_q == RB_IDLE && !fatal_any && cmp_enable_i &&
      !restore_armed_q |-> rb_start_o);

  a_fatal_miss_is_fatal :
  assert property (st_fatal && !fatal_q |-> fatal_event);

  a_backlog_kept :
  assert property (corrected_total <= TotalW'(1 << BacklogW));

  a_clear_drops_backlog :
  assert property (cnt_corrected_clear_i |=> corrected_pending_q <= BacklogW'(3));

  // COVER POINTS
  // Mismatch before the re-arm
  c_mismatch_before_rearm :
  cover property (rb_phase_q == RB_OPEN && cmp_event);

  // Mismatch after the re-arm
  c_mismatch_after_rearm :
  cover property (armed_mismatch && !fatal_q);

  // CAN disagreement in fail-silent
  c_can_failsilent :
  cover property (can_failsilent && !fatal_q);

  // Guardian and CAN slice together
  c_guardian_with_can_slice :
  cover property (gd_event && can_flag);

  // Uncorrectable log entry
  c_log_ue :
  cover property (log_ue_i && cause_d == CAUSE_LOG_UE && !fatal_q);

  // Uncorrectable held beat or command
  c_cb_ue :
  cover property (cb_ue_i && cause_d == CAUSE_CB_UE && !fatal_q);

  // Each flag pattern of the pairs in voting
  for (genvar v = 1; v < 2 ** NUM_PAIRS; v++) begin : g_pattern_covers
    c_pair_pattern :
    cover property (voting && cmp_enable_i && pair_flag == NUM_PAIRS'(v) && !fatal_q);
  end

  // CAN slice flag in voting
  c_can_flag_voting :
  cover property (voting && cmp_enable_i && can_flag && !fatal_q);

  // Outvote of each half
  c_outvote_checker :
  cover property (outvote && odd_checker);

  c_outvote_third :
  cover property (outvote && odd_third);

  // Mismatch of the remaining two before the resynchronization commits
  c_rollback_while_out :
  cover property (vote_phase_q == VOTE_OUT && rb_start_o);

  // Resynchronization released
  c_resync_release :
  cover property (vote_phase_q == VOTE_ARMED && resync_done_i);

  // Counter clear with corrections waiting
  c_clear_with_backlog :
  cover property (cnt_corrected_clear_i && corrected_pending_q != '0);
`endif

endmodule
