// Undo log of old TCM doublewords, indexed by store sequence number, with SECDED replay.
module flm_undo_log
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg = FLM_CFG_DEFAULT
) (
  input logic clk_i,
  input logic rst_ni,

  // TAP
  input  logic                    log_enable_i,
  input  logic                    seq_take_i,
  output logic       [ SEQ_W-1:0] log_seq_o,
  output logic                    log_full_o,
  output logic                    log_full_next_o,
  input  logic                    append_valid_i,
  input  log_entry_t              append_entry_i,
  input  logic                    tap_idle_i,
  output logic                    replay_wr_valid_o,
  output logic       [TCM_AW-1:0] replay_wr_addr_o,
  output logic       [DATA_W-1:0] replay_wr_data_o,

  // CHECKPOINT
  input  logic             log_snap_i,
  input  logic             ckpt_commit_i,
  output logic [SEQ_W-1:0] log_mark_o,
  output logic             log_high_water_o,

  // REPLAY
  input  logic             replay_req_i,
  input  logic [SEQ_W-1:0] replay_mark_i,
  output logic             replay_done_o,
  output logic             replay_busy_o,
  output logic             log_ue_o,
  output logic             log_ce_o
);

  localparam int unsigned Depth = Cfg.log_depth;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam logic [SEQ_W-1:0] DepthCount = SEQ_W'(Depth);
  localparam logic [SEQ_W-1:0] HighWaterCount = SEQ_W'(Cfg.log_high_water);

  // MARKS
  logic       [      SEQ_W-1:0] next_seq_q;  // sequence of the next accepted store
  logic       [      SEQ_W-1:0] next_seq_d;
  logic       [      SEQ_W-1:0] base_q;  // oldest live entry
  logic       [      SEQ_W-1:0] base_d;
  logic       [      SEQ_W-1:0] mark_q;  // snapshot mark
  logic       [      SEQ_W-1:0] live;
  logic       [      SEQ_W-1:0] seq_kept;  // next sequence if no store is taken
  logic                         full_kept;
  logic                         full_taken;

  // REPLAY CONTROL
  logic                         pending_q;  // request waiting for the append pipeline to drain
  logic                         busy_q;
  logic       [      SEQ_W-1:0] target_q;  // replay stops below this sequence
  logic       [      SEQ_W-1:0] top_q;  // one above the next entry to read
  logic                         start;
  logic                         start_in_range;
  logic                         update;
  logic                         update_in_range;
  logic                         issue;
  logic                         done;
  logic                         stop;

  // REPLAY PIPELINE
  logic                         r1_valid_q;  // RAM read issued last cycle
  logic       [      SEQ_W-1:0] r1_seq_q;
  logic                         r2_valid_q;  // RAM output registered
  logic       [      SEQ_W-1:0] r2_seq_q;
  logic       [ LOG_WORD_W-1:0] r2_word_q;
  logic                         r3_valid_q;  // entry decoded
  logic       [      SEQ_W-1:0] r3_seq_q;
  log_entry_t                   r3_entry_q;
  logic                         r3_ce_q;
  logic                         r3_ue_q;
  logic                         r3_bad;
  logic                         r3_write;
  log_entry_t                   r2_entry;
  logic                         r2_ce;
  logic                         r2_ue;

  logic                         ue_d;
  logic                         ue_q;
  logic                         ce_q;

  // RAM PORT
  logic                         ram_en;
  logic                         ram_we;
  logic       [     IndexW-1:0] ram_addr;
  logic       [LOG_CHECK_W-1:0] append_check;
  logic       [ LOG_WORD_W-1:0] ram_wdata;
  logic       [ LOG_WORD_W-1:0] ram_rdata;
  logic       [      SEQ_W-1:0] read_seq;

  // LIVE COUNT
  assign live = next_seq_q - base_q;
  assign log_full_o = live >= DepthCount;
  assign log_high_water_o = live >= HighWaterCount;
  assign log_seq_o = next_seq_q;
  assign log_mark_o = mark_q;

  always_comb begin
    next_seq_d = next_seq_q;
    if (r3_write) begin
      next_seq_d = r3_seq_q;
    end else if (seq_take_i) begin
      next_seq_d = next_seq_q + 1'b1;
    end
  end

  // The tap's ready flop needs the full flag of the next cycle. The store taken in this
  // cycle arrives late from the port, so it only selects between two precomputed flags.
  assign seq_kept = r3_write ? r3_seq_q : next_seq_q;
  assign full_kept = SEQ_W'(seq_kept - base_d) >= DepthCount;
  assign full_taken = SEQ_W'(next_seq_q + 1'b1 - base_d) >= DepthCount;
  assign log_full_next_o = (seq_take_i && !r3_write) ? full_taken : full_kept;

  // Base tracks the next sequence while logging is off, so logging always starts empty.
  always_comb begin
    base_d = base_q;
    if (!log_enable_i) begin
      base_d = next_seq_d;
    end else if (ckpt_commit_i) begin
      base_d = mark_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= '0;
      base_q <= '0;
      mark_q <= '0;
    end else begin
      next_seq_q <= next_seq_d;
      base_q <= base_d;
      if (log_snap_i) begin
        mark_q <= next_seq_d;
      end
    end
  end

  // REPLAY CONTROL
  // A mark below base or above the newest entry would read entries that are not live, so it
  // stops the replay as an uncorrectable log error.
  assign start = pending_q & tap_idle_i;
  assign start_in_range = (next_seq_q - target_q) <= live;
  assign update = replay_req_i & busy_q & ~done;
  assign update_in_range = (top_q - replay_mark_i) <= (top_q - base_q);
  assign issue = busy_q & (top_q != target_q) & ~r3_bad;
  assign read_seq = top_q - 1'b1;
  assign done = busy_q & (top_q == target_q) & ~r1_valid_q & ~r2_valid_q & ~r3_valid_q;
  assign stop = r3_bad | (update & ~update_in_range);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      busy_q <= 1'b0;
      target_q <= '0;
      top_q <= '0;
    end else begin
      if (replay_req_i && !update) begin
        pending_q <= 1'b1;
        target_q  <= replay_mark_i;
      end else if (start) begin
        pending_q <= 1'b0;
        busy_q <= start_in_range;
        top_q <= next_seq_q;
      end

      if (update) begin
        target_q <= replay_mark_i;
      end
      if (issue) begin
        top_q <= read_seq;
      end
      if (done || stop) begin
        busy_q <= 1'b0;
      end
    end
  end

  // The request itself counts as busy so that the tap's ready is 0 from the next cycle.
  assign replay_busy_o = replay_req_i | pending_q | busy_q;
  assign replay_done_o = done;

  // REPLAY PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= issue & ~stop;
      r2_valid_q <= r1_valid_q & ~stop;
      r3_valid_q <= r2_valid_q & ~stop;
    end
  end

  // The RAM output is registered before the decoder because the macro's clock to output
  // leaves no room for logic in its own cycle.
  always_ff @(posedge clk_i) begin
    if (issue) begin
      r1_seq_q <= read_seq;
    end
    if (r1_valid_q) begin
      r2_seq_q  <= r1_seq_q;
      r2_word_q <= ram_rdata;
    end
    if (r2_valid_q) begin
      r3_seq_q <= r2_seq_q;
      r3_entry_q <= r2_entry;
      r3_ce_q <= r2_ce;
      r3_ue_q <= r2_ue;
    end
  end

  flm_secded_dec #(
    .DataW(LOG_PAYLOAD_W)
  ) u_dec (
    .data_i (r2_word_q[LOG_PAYLOAD_W-1:0]),
    .check_i(r2_word_q[LOG_WORD_W-1:LOG_PAYLOAD_W]),
    .data_o (r2_entry),
    .ce_o   (r2_ce),
    .ue_o   (r2_ue)
  );

  // TCM WRITE
  assign r3_bad = r3_valid_q & (r3_ue_q | (r3_entry_q.seq != r3_seq_q));
  assign r3_write = r3_valid_q & ~r3_bad;
  assign replay_wr_valid_o = r3_write;
  assign replay_wr_addr_o = r3_entry_q.addr;
  assign replay_wr_data_o = r3_entry_q.data;

  // EVENTS
  assign ue_d = r3_bad | (update & ~update_in_range) | (start & ~start_in_range);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ue_q <= 1'b0;
      ce_q <= 1'b0;
    end else begin
      ue_q <= ue_d;
      ce_q <= r3_write & r3_ce_q;
    end
  end

  assign log_ue_o = ue_q;
  assign log_ce_o = ce_q;

  // LOG RAM
  flm_secded_enc #(
    .DataW(LOG_PAYLOAD_W)
  ) u_enc (
    .data_i (append_entry_i),
    .check_o(append_check)
  );

  assign ram_en = append_valid_i | issue;
  assign ram_we = append_valid_i;
  assign ram_addr = append_valid_i ? append_entry_i.seq[IndexW-1:0] : read_seq[IndexW-1:0];
  assign ram_wdata = {append_check, append_entry_i};

  flm_ram_1p #(
    .Depth(Depth),
    .Width(LOG_WORD_W)
  ) u_ram (
    .clk_i  (clk_i),
    .en_i   (ram_en),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  // ASSERTIONS
  if (Depth != 2 ** IndexW || Depth > 2 ** (SEQ_W - 1)) begin : gen_bad_depth
    $error("flm_undo_log: log_depth %0d must be a power of two up to %0d", Depth, 2 ** (SEQ_W - 1));
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [SEQ_W-1:0] append_age;  // entries between the oldest live one and the append
  logic             replay_stepping;

  assign append_age = append_entry_i.seq - base_q;
  assign replay_stepping = busy_q && top_q != target_q && !r3_bad && !update;

  a_live_bounded :
  assert property (live <= DepthCount);

  a_no_take_when_full :
  assert property (seq_take_i |-> !log_full_o);

  a_no_take_in_replay :
  assert property (seq_take_i |-> !busy_q && !r3_valid_q);

  a_append_is_live :
  assert property (append_valid_i && log_enable_i && $past(log_enable_i) |-> append_age < live);

  a_ram_one_user :
  assert property (!(append_valid_i && issue));

  a_replay_after_drain :
  assert property (busy_q |-> tap_idle_i && !append_valid_i);

  a_one_entry_per_cycle :
  assert property (replay_stepping |=> $past(top_q) - top_q == SEQ_W'(1) || !busy_q);

  a_replay_descends :
  assert property (r3_valid_q && $past(r3_valid_q) |-> r3_seq_q == $past(r3_seq_q) - 1'b1);

  a_done_at_mark :
  assert property (done |-> next_seq_q == target_q);

  a_events_exclusive :
  assert property (!(log_ce_o && log_ue_o));

  // COVER POINTS
  // High-water mark with an append in flight
  c_high_water_append :
  cover property (log_high_water_o && append_valid_i && log_enable_i);

  // Corrected entry in replay
  c_replay_corrected :
  cover property (r3_write && r3_ce_q);
`endif

endmodule
