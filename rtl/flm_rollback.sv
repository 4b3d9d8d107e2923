// Rollback engine of the lockstep pair.
module flm_rollback
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg = FLM_CFG_DEFAULT,
  localparam int unsigned NumSlots = 2
) (
  input logic        clk_i,
  input logic        rst_ni,
  // Only the rollback limit is read from the register configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  input flm_regcfg_t cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // REQUESTS
  input logic rb_start_i,
  input logic restore_req_i,
  input logic fatal_i,

  // HALVES AND COMPARATOR
  input  logic tap_idle_i,
  output logic half_rst_req_o,
  output logic rb_halt_o,
  output logic rb_halt_next_o,  // rb_halt_o of the next cycle
  output logic cmp_rearm_o,
  output logic rb_active_o,

  // LOG REPLAY
  output logic             replay_req_o,
  output logic [SEQ_W-1:0] replay_mark_o,
  input  logic             replay_done_i,
  input  logic             log_ue_i,

  // SLOT STORE
  output logic                        scan_req_o,
  output logic                        scan_slot_o,
  input  logic                        store_busy_i,
  input  logic                        scan_done_i,
  input  slot_status_t [NumSlots-1:0] status_i,
  input  logic                        stream_valid_i,
  input  logic         [  DATA_W-1:0] stream_data_i,
  input  logic                        stream_last_i,
  output logic                        stream_ready_o,

  // RESTORE PORT OF THE MAIN
  output logic              restore_valid_o,
  output logic [DATA_W-1:0] restore_data_o,
  output logic              restore_last_o,
  input  logic              restore_ready_i,

  // LAST COMMIT SINCE RESET
  input logic                  committed_i,
  input logic                  committed_slot_i,
  input logic [CKPT_SEQ_W-1:0] committed_seq_i,
  input logic [     SEQ_W-1:0] committed_mark_i,
  input logic                  ckpt_commit_i,

  // EVENTS
  output logic                  rb_done_o,
  output logic [CKPT_SEQ_W-1:0] rb_restored_seq_o,
  output logic                  restore_done_o,
  output logic                  rb_no_slot_o,
  output logic                  rb_repeat_o,
  output logic                  rb_slot_torn_o
);

  // Both halves stay in reset long enough for the output delay line and both compare
  // stages to hold reset values before the comparator is re-armed.
  localparam int unsigned ResetHold = Cfg.stagger + 4;
  localparam int unsigned CountMax = Cfg.rb_quiesce > ResetHold ? Cfg.rb_quiesce : ResetHold;
  localparam int unsigned CountW = $clog2(CountMax + 1);
  localparam int unsigned RepeatW = 8;

  typedef enum logic [1:0] {
    RbIdle,
    RbRun,
    RbStop
  } rb_phase_e;

  typedef enum logic [1:0] {
    ResetWait,
    ResetOn,
    ResetOff
  } reset_phase_e;

  typedef enum logic [1:0] {
    ReplayPending,
    ReplayBusy,
    ReplayDone
  } replay_state_e;

  typedef enum logic [1:0] {
    ScanPending,
    ScanBusy,
    ScanGood
  } scan_state_e;

  rb_phase_e phase_q;
  rb_phase_e phase_d;
  reset_phase_e reset_q;
  replay_state_e replay_q;
  scan_state_e scan_q;
  logic [CountW-1:0] count_q;
  logic restore_only_q;
  logic restored_q;
  logic [CKPT_SEQ_W-1:0] restored_seq_q;
  logic [RepeatW-1:0] repeat_q;
  logic rb_done_q;
  logic restore_done_q;
  logic no_slot_q;
  logic repeat_hit_q;
  logic rearm_q;
  logic restore_offer;
  logic restore_free;
  logic restore_valid_q;
  logic restore_last_q;
  logic [DATA_W-1:0] restore_data_q;

  // STEP CONDITIONS
  logic start_rb;
  logic repeat_hit;
  logic start_restore;
  logic stop;
  logic scan_check;
  logic slot_good;
  logic replay_issue;
  logic scan_issue;
  logic restore_end;
  logic release_now;
  logic reset_end;

  assign repeat_hit = cfg_i.rb_limit != '0 && repeat_q >= RepeatW'(cfg_i.rb_limit);
  assign start_rb = phase_q == RbIdle && rb_start_i;
  assign start_restore = phase_q == RbIdle && !rb_start_i && restore_req_i;
  assign stop = phase_q == RbRun && (fatal_i || log_ue_i);
  assign scan_check = phase_q == RbRun && scan_q == ScanBusy && scan_done_i;

  // The committed slot is the only target. Its headers are checked against the
  // committed sequence number and never used to choose.
  assign slot_good = committed_i && status_i[committed_slot_i].hdr_agree &&
      status_i[committed_slot_i].crc_ok && !status_i[committed_slot_i].ue &&
      status_i[committed_slot_i].seq == committed_seq_i;

  assign replay_issue = phase_q == RbRun && replay_q == ReplayPending && reset_q != ResetWait &&
      tap_idle_i;
  assign scan_issue = phase_q == RbRun && scan_q == ScanPending && !store_busy_i;
  assign restore_end = restore_valid_o && restore_ready_i && restore_last_o;
  assign reset_end = reset_q == ResetOn && count_q >= CountW'(ResetHold) && tap_idle_i;
  // A fatal fault in the cycle of the release stops the rollback instead, so no release is
  // reported for halves that stay held.
  assign release_now = phase_q == RbRun && reset_q == ResetOff && replay_q == ReplayDone &&
      scan_q == ScanGood && restored_q && !stop;

  // PHASE
  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      RbIdle: begin
        if (start_rb) begin
          phase_d = repeat_hit ? RbStop : RbRun;
        end else if (start_restore) begin
          phase_d = RbRun;
        end
      end
      RbRun: begin
        if (scan_check && !slot_good) begin
          phase_d = RbStop;
        end else if (release_now) begin
          phase_d = RbIdle;
        end
      end
      RbStop:  ;
      default: phase_d = RbIdle;
    endcase
    if (stop) begin
      phase_d = RbStop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= RbIdle;
      restore_only_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      if (start_rb) begin
        restore_only_q <= 1'b0;
      end else if (start_restore) begin
        restore_only_q <= 1'b1;
      end
    end
  end

  // RESTORE OUTPUT REGISTER
  // Slot words pass one register on their way to the core port. The register is emptied
  // when the rollback leaves RbRun, which happens with a word in it only on a fatal stop.
  // The last word waits for the slot verdict, so a slot that fails never completes a
  // restore.
  assign restore_offer = phase_q == RbRun && stream_valid_i &&
      (!stream_last_i || scan_q != ScanBusy);
  assign restore_free = !restore_valid_q || restore_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_valid_q <= 1'b0;
      restore_last_q  <= 1'b0;
      restore_data_q  <= '0;
    end else if (phase_d != RbRun) begin
      restore_valid_q <= 1'b0;
      restore_last_q  <= 1'b0;
    end else if (restore_free) begin
      restore_valid_q <= restore_offer;
      if (restore_offer) begin
        restore_last_q <= stream_last_i;
        restore_data_q <= stream_data_i;
      end
    end
  end

  // FORCED QUIESCE AND HALF RESET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_q <= ResetWait;
      count_q <= '0;
      rearm_q <= 1'b0;
    end else begin
      rearm_q <= 1'b0;
      if (start_rb || start_restore) begin
        reset_q <= start_restore ? ResetOn : ResetWait;
        count_q <= '0;
      end else if (phase_q == RbRun) begin
        unique case (reset_q)
          ResetWait: begin
            if (count_q >= CountW'(Cfg.rb_quiesce - 3)) begin
              reset_q <= ResetOn;
              count_q <= '0;
            end else begin
              count_q <= count_q + 1'b1;
            end
          end
          ResetOn: begin
            if (reset_end) begin
              reset_q <= ResetOff;
              rearm_q <= 1'b1;
            end else if (count_q != CountW'(CountMax)) begin
              count_q <= count_q + 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // REPLAY AND SLOT READ
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q <= ReplayDone;
      scan_q <= ScanGood;
      restored_q <= 1'b0;
    end else begin
      if (start_rb || start_restore) begin
        replay_q <= start_restore ? ReplayDone : ReplayPending;
        scan_q <= ScanPending;
        restored_q <= 1'b0;
      end

      if (replay_issue) begin
        replay_q <= ReplayBusy;
      end else if (replay_q == ReplayBusy && replay_done_i) begin
        replay_q <= ReplayDone;
      end

      if (scan_issue) begin
        scan_q <= ScanBusy;
      end else if (scan_check && slot_good) begin
        scan_q <= ScanGood;
      end

      if (restore_end) begin
        restored_q <= 1'b1;
      end
    end
  end

  // EVENTS AND REPEAT COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_done_q <= 1'b0;
      restore_done_q <= 1'b0;
      no_slot_q <= 1'b0;
      repeat_hit_q <= 1'b0;
      restored_seq_q <= '0;
      repeat_q <= '0;
    end else begin
      rb_done_q <= release_now && !restore_only_q;
      restore_done_q <= release_now && restore_only_q;
      no_slot_q <= scan_check && !slot_good;
      repeat_hit_q <= start_rb && repeat_hit;
      if (release_now) begin
        restored_seq_q <= committed_seq_i;
      end
      if (ckpt_commit_i) begin
        repeat_q <= '0;
      end else if (release_now && !restore_only_q) begin
        if (repeat_q != '0 && committed_seq_i == restored_seq_q) begin
          repeat_q <= repeat_q + RepeatW'(repeat_q != '1);
        end else begin
          repeat_q <= RepeatW'(1);
        end
      end
    end
  end

  // OUTPUTS
  assign rb_active_o = phase_q != RbIdle;
  assign rb_halt_o = phase_q != RbIdle;
  assign rb_halt_next_o = phase_d != RbIdle;
  assign half_rst_req_o = phase_q == RbStop || (phase_q == RbRun && reset_q == ResetOn);
  assign cmp_rearm_o = rearm_q;
  assign replay_req_o = replay_issue;
  assign replay_mark_o = committed_mark_i;
  assign scan_req_o = scan_issue;
  assign scan_slot_o = committed_slot_i;
  assign restore_valid_o = restore_valid_q;
  assign restore_data_o = restore_data_q;
  assign restore_last_o = restore_last_q;
  assign stream_ready_o = restore_offer && restore_free;
  assign rb_done_o = rb_done_q;
  assign rb_restored_seq_o = restored_seq_q;
  assign restore_done_o = restore_done_q;
  assign rb_no_slot_o = no_slot_q;
  assign rb_repeat_o = repeat_hit_q;
  assign rb_slot_torn_o = no_slot_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (Cfg.rb_quiesce < 3) begin : gen_bad_quiesce
    $error("flm_rollback: rb_quiesce %0d is below 3", Cfg.rb_quiesce);
  end

  a_no_start_while_active :
  assert property (rb_start_i |-> phase_q == RbIdle || phase_q == RbStop);
  a_restore_stable :
  assert property (restore_valid_o && !restore_ready_i && phase_d == RbRun |=>
      restore_valid_o && $stable(
      restore_data_o
  ) && $stable(
      restore_last_o
  ));
  a_release_after_reset :
  assert property (rb_done_o || restore_done_o |-> !half_rst_req_o);
  a_halt_through_reset :
  assert property (half_rst_req_o |-> rb_halt_o);
  a_replay_once_in_flight :
  assert property (replay_req_o |-> replay_q == ReplayPending);
  a_no_replay_for_restore :
  assert property (replay_req_o |-> !restore_only_q);
  a_rearm_after_reset :
  assert property (cmp_rearm_o |-> tap_idle_i || $past(tap_idle_i));
  a_stream_only_in_run :
  assert property (stream_ready_o |-> phase_q == RbRun);
  a_last_after_verdict :
  assert property (restore_valid_o && restore_last_o |-> scan_q != ScanBusy);
  a_release_after_good_slot :
  assert property (release_now |-> slot_good);
  a_restore_keeps_writes :
  assert property (restore_done_o |-> !rb_done_o && !replay_req_o);
  a_restore_not_lost :
  assert property (restore_req_i && !rb_start_i |-> phase_q == RbIdle);
  a_start_after_commit :
  assert property (start_rb || start_restore |-> committed_i);
  a_target_stable :
  assert property (phase_q == RbRun && !ckpt_commit_i |=> $stable(
      committed_slot_i
  ) && $stable(
      committed_mark_i
  ));

  // COVER POINTS
  // Restore of a mode entry or resynchronization released
  c_restore_released :
  cover property (restore_done_o);

  // Restore asked for again after a rollback took its request cycle
  c_restore_after_rollback :
  cover property (restore_req_i && $past(rb_done_o));
`endif

endmodule
