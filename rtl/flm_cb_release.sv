// Release of held writes in the commit buffer: command take, beat checks, AW and W to the bus.
module flm_cb_release
  import flm_pkg::*;
#(
  parameter  flm_cfg_t    Cfg       = FLM_CFG_DEFAULT,
  localparam int unsigned Writes    = Cfg.cb_writes,
  localparam int unsigned EntryW    = $clog2(Writes),
  localparam int unsigned EntryPtrW = EntryW + 1,
  localparam int unsigned BeatW     = $clog2(Cfg.cb_beats),
  localparam int unsigned BeatPtrW  = BeatW + 1
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic    [EntryPtrW-1:0] head_i,
  input  logic    [EntryPtrW-1:0] commit_i,
  input  logic    [EntryPtrW-1:0] fill_i,
  input  logic    [   Writes-1:0] fwd_i,           // entry holds a split write
  input  logic                    clear_i,         // an AW is accepted into the entry
  input  logic    [   EntryW-1:0] clear_idx_i,
  input  logic    [   DATA_W-1:0] w_data_i,
  input  logic    [   STRB_W-1:0] w_strb_i,
  input  logic                    w_store_i,       // held beat into the beat RAM
  input  logic    [    BeatW-1:0] w_store_addr_i,
  input  logic                    w_bypass_i,      // split beat
  input  logic                    w_done_i,        // last beat of the write at the fill pointer
  output logic                    take_o,
  output logic    [   EntryW-1:0] take_idx_o,
  input  logic                    dec_valid_i,
  input  logic    [   EntryW-1:0] dec_idx_i,
  // The interval tag is covered by the check and has no use after it.
  // verilator lint_off UNUSEDSIGNAL
  input  cb_cmd_t                 dec_cmd_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                    dec_ue_i,
  output logic    [   EntryW-1:0] raw_idx_o,       // entry at the AW pointer
  input  axi_ax_t                 raw_aw_i,
  input  logic                    raw_can_i,
  output logic                    mst_aw_valid_o,
  output axi_ax_t                 mst_aw_o,
  output logic                    mst_aw_can_o,
  output logic                    mst_aw_fwd_o,    // offered AW is a split write
  input  logic                    mst_aw_ready_i,
  output logic                    mst_w_valid_o,
  output axi_w_t                  mst_w_o,
  output logic                    mst_w_can_o,     // offered W beat goes to the CAN copies
  input  logic                    mst_w_ready_i,
  output logic                    aw_take_o,       // the AW at the pointer leaves
  output logic    [EntryPtrW-1:0] w_ptr_o,
  output logic    [EntryPtrW-1:0] rd_ptr_o,
  output logic    [   Writes-1:0] rel_bad_o,       // decoded error burst
  output logic    [ BeatPtrW-1:0] beat_rd_o,
  output logic                    rd_issue_o,
  output logic                    bypass_room_o,   // a split beat may be taken next cycle
  output logic                    ce_o,            // corrected beat
  output logic                    ue_o             // uncorrectable beat
);

  localparam int unsigned MaxBurst = Cfg.cb_max_burst;
  localparam int unsigned RemW = $clog2(MaxBurst + 1);

  typedef logic [EntryPtrW-1:0] entry_ptr_t;
  typedef logic [EntryW-1:0] entry_idx_t;
  typedef logic [BeatPtrW-1:0] beat_ptr_t;

  // Release order: head <= w_ptr <= aw_ptr <= chk_ptr <= commit,
  // w_ptr <= rd_ptr <= take_ptr <= commit and fill
  entry_ptr_t w_ptr_q, w_ptr_d;
  entry_ptr_t aw_ptr_q, aw_ptr_d;
  entry_ptr_t chk_ptr_q, chk_ptr_d;
  entry_ptr_t rd_ptr_q, rd_ptr_d;
  entry_ptr_t take_ptr_q, take_ptr_d;
  beat_ptr_t beat_rd_q, beat_rd_d;
  logic [Writes-1:0] rel_bad_q;
  logic [Writes-1:0] rel_bad_d;
  logic [Writes-1:0] w_can_q;  // released AW went to the CAN copies

  // TAKE
  // Commands of committed, filled writes are taken in release order. The next one is taken
  // in the cycle before the last beat of the one ahead is read, so the beat reads go on
  // without a bubble. That needs the room of the next cycle and the decode of this one.
  // The take does not wait for the beat in the decoder. A command taken in the cycle before
  // an uncorrectable beat stops the reads is still decoded, and its correction counted.
  entry_idx_t take_idx;
  logic ue_stop;  // an uncorrectable beat froze the release
  logic cmd_stop_q;  // an uncorrectable command froze the release
  logic take;
  logic take_avail;
  logic take_pass;
  logic dec_load;
  logic [RemW-1:0] dec_rem;
  logic [RemW-1:0] rem_after;
  logic [RemW-1:0] rem_next;
  logic room_next;
  logic read_next;

  assign take_idx = take_ptr_q[EntryW-1:0];
  assign take_avail = take_ptr_q != commit_i && take_ptr_q != fill_i;
  assign dec_load = dec_valid_i && !dec_ue_i;
  assign dec_rem = dec_cmd_i.error_burst ? '0 : RemW'(dec_cmd_i.aw.len) + 1'b1;
  assign rem_next = dec_load ? dec_rem : rem_after;
  assign read_next = rem_next != '0 && room_next;
  assign take = take_avail && !fwd_i[take_idx] && !ue_stop && !cmd_stop_q && !dec_ue_i
      && (rem_next == '0 || (rem_next == RemW'(1) && read_next));

  // CHECK READ
  // The read command holds the decoded base and the beats still to read. An error burst
  // sends a token without a beat, so the check pointer passes every entry in order.
  logic [RemW-1:0] rc_rem_q;
  logic [BeatW-1:0] rc_addr_q;
  logic rc_skip_q;
  logic rd_room;
  logic rd_issue;
  logic rd_skip;
  logic rd_last;
  logic check_end;

  assign rd_issue  = rc_rem_q != '0 && rd_room && !ue_stop;
  assign rd_skip   = rc_skip_q && !ue_stop;
  assign rd_last   = rc_rem_q == RemW'(1);
  assign rem_after = rc_rem_q - RemW'(rd_issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_rem_q   <= '0;
      rc_addr_q  <= '0;
      rc_skip_q  <= 1'b0;
      cmd_stop_q <= 1'b0;
    end else begin
      if (dec_load) begin
        rc_rem_q  <= dec_rem;
        rc_addr_q <= dec_cmd_i.base[BeatW-1:0];
        rc_skip_q <= dec_cmd_i.error_burst;
      end else begin
        rc_rem_q  <= rem_after;
        rc_addr_q <= rc_addr_q + BeatW'(rd_issue);
        rc_skip_q <= rc_skip_q && !rd_skip;
      end
      cmd_stop_q <= cmd_stop_q || dec_ue_i;
    end
  end

  // A split write passes the take pointer together with the read pointer.
  assign take_pass = w_bypass_i && w_done_i && take_ptr_q == rd_ptr_q;

  // CHECK POINTER
  // A split write has no check, so its AW may follow the older ones at once.
  entry_idx_t chk_idx;
  logic chk_pass;

  assign chk_idx  = chk_ptr_q[EntryW-1:0];
  assign chk_pass = chk_ptr_q != commit_i && fwd_i[chk_idx];

  // DECODED AW QUEUE
  logic aw_queue_push;
  logic aw_queue_pop;
  logic aw_queue_valid;
  axi_ax_t aw_queue_aw;
  logic aw_queue_can;

  assign aw_queue_push = dec_load && !dec_cmd_i.error_burst;

  flm_cb_aw_queue #(
    .Cfg(Cfg)
  ) u_aw_queue (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .push_i    (aw_queue_push),
    .push_aw_i (dec_cmd_i.aw),
    .push_can_i(dec_cmd_i.can),
    .pop_i     (aw_queue_pop),
    .valid_o   (aw_queue_valid),
    .head_aw_o (aw_queue_aw),
    .head_can_o(aw_queue_can)
  );

  // RELEASE AW
  // The AW at the pointer is offered to the bridge, which registers it for the bus. A held
  // write offers its decoded fields, a split write its stored ones.
  entry_idx_t aw_idx;
  logic aw_avail;
  logic aw_fwd;
  logic aw_offer;
  logic aw_take;
  logic aw_skip;
  axi_ax_t aw_out;
  logic aw_out_can;

  assign aw_idx = aw_ptr_q[EntryW-1:0];
  assign aw_avail = aw_ptr_q != chk_ptr_q;
  assign aw_fwd = fwd_i[aw_idx];
  assign aw_offer = aw_avail && !rel_bad_q[aw_idx];
  assign aw_take = aw_offer && mst_aw_ready_i;
  assign aw_skip = aw_avail && rel_bad_q[aw_idx];
  assign aw_queue_pop = aw_take && !aw_fwd;
  assign aw_out = aw_fwd ? raw_aw_i : aw_queue_aw;
  assign aw_out_can = aw_fwd ? raw_can_i : aw_queue_can;

  // RELEASE W
  // W beats leave only for an entry whose AW has been taken, so the bridge can
  // always route them.
  entry_idx_t w_idx;
  logic w_avail;
  logic w_skip;
  logic stage_valid;
  logic [DATA_W-1:0] stage_data;
  logic [STRB_W-1:0] stage_strb;
  logic stage_last;
  logic w_out_valid;
  logic w_out_accept;
  logic w_with_aw;

  // A window write offers its first beat together with its AW, because the bridge makes
  // the access from the beat and has no AW register to fill first.
  assign w_idx = w_ptr_q[EntryW-1:0];
  assign w_avail = w_ptr_q != aw_ptr_q;
  assign w_with_aw = !w_avail && aw_offer && aw_out_can;
  assign w_skip = w_avail && rel_bad_q[w_idx];
  assign w_out_valid = ((w_avail && !rel_bad_q[w_idx]) || w_with_aw) && stage_valid;
  assign w_out_accept = w_out_valid && mst_w_ready_i;

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      w_can_q[aw_idx] <= aw_out_can;
    end
  end

  // BEAT STORE
  flm_cb_beats #(
    .Cfg(Cfg)
  ) u_beats (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .w_data_i        (w_data_i),
    .w_strb_i        (w_strb_i),
    .store_i         (w_store_i),
    .store_addr_i    (w_store_addr_i),
    .bypass_i        (w_bypass_i),
    .bypass_last_i   (w_done_i),
    .read_i          (rd_issue),
    .read_addr_i     (rc_addr_q),
    .read_last_i     (rd_last),
    .skip_i          (rd_skip),
    .read_room_o     (rd_room),
    .read_room_next_o(room_next),
    .bypass_room_o   (bypass_room_o),
    .stop_o          (ue_stop),
    .check_end_o     (check_end),
    .ce_o            (ce_o),
    .ue_o            (ue_o),
    .stage_valid_o   (stage_valid),
    .stage_data_o    (stage_data),
    .stage_strb_o    (stage_strb),
    .stage_last_o    (stage_last),
    .stage_pop_i     (w_out_accept)
  );

  // POINTER UPDATE
  // Release pointers cover committed writes only, so a drop never moves them.
  always_comb begin
    aw_ptr_d = aw_ptr_q + entry_ptr_t'(aw_take || aw_skip);
    chk_ptr_d = chk_ptr_q + entry_ptr_t'(check_end || chk_pass);
    w_ptr_d = w_ptr_q + entry_ptr_t'(w_skip || (w_out_accept && stage_last));
    take_ptr_d = take_ptr_q + entry_ptr_t'(take || take_pass);
    rd_ptr_d = rd_ptr_q
        + entry_ptr_t'(rd_skip || (rd_issue && rd_last) || (w_bypass_i && w_done_i));
    beat_rd_d = beat_rd_q + beat_ptr_t'(rd_issue);

    rel_bad_d = rel_bad_q;
    if (dec_load) begin
      rel_bad_d[dec_idx_i] = dec_cmd_i.error_burst;
    end
    if (clear_i) begin
      rel_bad_d[clear_idx_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_ptr_q <= '0;
      aw_ptr_q <= '0;
      chk_ptr_q <= '0;
      rd_ptr_q <= '0;
      take_ptr_q <= '0;
      beat_rd_q <= '0;
      rel_bad_q <= '0;
    end else begin
      w_ptr_q <= w_ptr_d;
      aw_ptr_q <= aw_ptr_d;
      chk_ptr_q <= chk_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      take_ptr_q <= take_ptr_d;
      beat_rd_q <= beat_rd_d;
      rel_bad_q <= rel_bad_d;
    end
  end

  // OUTPUTS
  assign take_o = take;
  assign take_idx_o = take_idx;
  assign raw_idx_o = aw_idx;
  assign mst_aw_valid_o = aw_offer;
  assign mst_aw_o = aw_out;
  assign mst_aw_can_o = aw_out_can;
  assign mst_aw_fwd_o = aw_fwd;
  assign mst_w_valid_o = w_out_valid;
  assign mst_w_o = '{data: stage_data, strb: stage_strb, last: stage_last};
  assign mst_w_can_o = w_avail ? w_can_q[w_idx] : aw_out_can;
  assign aw_take_o = aw_take;
  assign w_ptr_o = w_ptr_q;
  assign rd_ptr_o = rd_ptr_q;
  assign rel_bad_o = rel_bad_q;
  assign beat_rd_o = beat_rd_q;
  assign rd_issue_o = rd_issue;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb_clk @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_aw_offer_stable :
  assert property (mst_aw_valid_o && !mst_aw_ready_i |=> mst_aw_valid_o && $stable(mst_aw_o));
  a_w_offer_stable :
  assert property (mst_w_valid_o && !mst_w_ready_i |=> mst_w_valid_o && $stable(mst_w_o));
  a_release_order :
  assert property (w_ptr_q - head_i <= aw_ptr_q - head_i && aw_ptr_q - head_i <= chk_ptr_q - head_i
      && chk_ptr_q - head_i <= commit_i - head_i);
  a_read_order :
  assert property (w_ptr_q - head_i <= rd_ptr_q - head_i && rd_ptr_q - head_i <= take_ptr_q - head_i
      && take_ptr_q - head_i <= commit_i - head_i && take_ptr_q - head_i <= fill_i - head_i);
  a_release_committed :
  assert property (aw_take |-> aw_ptr_q - head_i < commit_i - head_i);

  // Held command check
  a_take_committed :
  assert property (take |-> take_ptr_q - head_i < commit_i - head_i
      && take_ptr_q - head_i < fill_i - head_i);
  a_take_ahead :
  assert property (take_ptr_q - rd_ptr_q <= entry_ptr_t'(2));
  a_pass_split :
  assert property (take_pass |-> fwd_i[take_idx]);
  a_load_after_reads :
  assert property (dec_load |-> ue_stop || (rem_after == '0 && (!rc_skip_q || rd_skip)));
  a_aw_decoded :
  assert property (aw_offer && !aw_fwd |-> aw_queue_valid);
  a_no_take_after_ue :
  assert property (cmd_stop_q || ue_stop |-> !take);
  a_cmd_ue_once :
  assert property (cmd_stop_q |-> !dec_ue_i);

  // Held beat check
  a_check_committed :
  assert property (rd_issue |-> !fwd_i[rd_ptr_q[EntryW-1:0]]
      && rd_ptr_q - head_i < commit_i - head_i && rd_ptr_q - head_i < fill_i - head_i);
  a_read_decoded :
  assert property (rd_issue |-> rd_ptr_q - head_i < take_ptr_q - head_i);
  a_read_address :
  assert property (rd_issue |-> rc_addr_q == beat_rd_q[BeatW-1:0]);
  a_check_in_order :
  assert property (check_end |-> !fwd_i[chk_idx] && chk_ptr_q - head_i < rd_ptr_q - head_i);
  a_aw_after_check :
  assert property (aw_take && !aw_fwd |-> aw_ptr_q - head_i < rd_ptr_q - head_i);
  a_staged_before_w :
  assert property (w_avail && !rel_bad_q[w_idx] && !fwd_i[w_idx] |-> stage_valid);
  a_w_after_aw :
  assert property (mst_w_valid_o |-> w_ptr_q != aw_ptr_q || (aw_offer && aw_out_can));
  a_bypass_split :
  assert property (w_bypass_i |-> fwd_i[fill_i[EntryW-1:0]] && rd_ptr_q == fill_i);
  a_ue_holds_check :
  assert property (ue_stop |=> chk_ptr_q == $past(chk_ptr_q));
`endif

endmodule
