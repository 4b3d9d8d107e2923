// Checkpoint slot RAM with its read and check pipeline.
module flm_slot_store
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg = FLM_CFG_DEFAULT,
  localparam int unsigned NumSlots = 2
) (
  input logic clk_i,
  input logic rst_ni,

  // WRITE PORT
  input logic               wr_en_i,
  input logic               wr_slot_i,
  input logic [SLOT_AW-1:0] wr_addr_i,
  input logic [ DATA_W-1:0] wr_data_i,

  // RESTORE READ
  input  logic scan_req_i,
  input  logic scan_slot_i,
  output logic busy_o,

  // RESULTS
  output logic                        init_done_o,
  output logic                        scan_done_o,
  output slot_status_t [NumSlots-1:0] status_o,
  output logic                        slot_ce_o,

  // WORD STREAM
  output logic              stream_valid_o,
  output logic [DATA_W-1:0] stream_data_o,
  output logic              stream_last_o,
  input  logic              stream_ready_i
);

  localparam int unsigned RamDepth = NumSlots * SLOT_DEPTH;
  localparam int unsigned RamAw = $clog2(RamDepth);
  localparam int unsigned FifoDepth = 8;  // covers the five-cycle read latency
  localparam int unsigned FifoAw = $clog2(FifoDepth);
  localparam int unsigned CountW = 16;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;

  typedef enum logic [2:0] {
    IssueIdle,
    IssueHdr0,
    IssueHdr1,
    IssueHdrWait,
    IssueWords,
    IssueFinal,
    IssueEnd,
    IssueDrain
  } issue_state_e;

  typedef enum logic [2:0] {
    TagNone,
    TagHdr0,
    TagHdr1,
    TagWord,
    TagFinal,
    TagEnd
  } tag_kind_e;

  typedef struct packed {
    tag_kind_e kind;
    logic      slot;
    logic      stream;  // word goes to the stream
    logic      last;    // last streamed word, or end of the operation
  } tag_t;

  typedef struct packed {
    logic              last;
    logic [DATA_W-1:0] data;
  } fifo_entry_t;

  // OPERATION STATE
  issue_state_e state_q, state_d;
  logic init_pending_q;
  logic op_init_q;
  logic op_stream_q;
  logic op_slot_q;
  logic hdr_ready_q;
  logic [SLOT_AW-1:0] addr_q;
  logic [SLOT_AW-1:0] word_limit_q;
  logic start_op;
  logic next_pass;
  logic count_ok;

  // PIPELINE
  tag_t issue_tag;
  logic issue_read;
  logic [SLOT_AW-1:0] issue_addr;
  tag_t tag_ram_q;
  tag_t tag_rd_q;
  tag_t tag_raw_q;
  tag_t tag_dec_q;
  logic [SLOT_WORD_W-1:0] ram_rdata;
  logic [SLOT_WORD_W-1:0] raw_q;
  logic [DATA_W-1:0] dec_data;
  logic dec_ce;
  logic dec_ue;
  logic [DATA_W-1:0] dec_q;
  logic ce_q;
  logic ue_q;
  logic pipe_empty;

  // RAM PORT
  logic ram_en_d;
  logic [RamAw-1:0] ram_addr_d;
  logic [SLOT_CHECK_W-1:0] wr_check;
  logic ram_en_q;
  logic ram_we_q;
  logic [RamAw-1:0] ram_addr_q;
  logic [SLOT_WORD_W-1:0] ram_wdata_q;

  // PASS RESULTS
  slot_hdr0_t hdr0_q;
  slot_hdr1_t hdr1_q;
  logic hdr_ue_q;
  logic word_ue_q;
  logic ce_seen_q;
  logic [31:0] crc_q;
  logic [31:0] crc_next;
  logic [DATA_W-1:0] crc_data;
  slot_status_t pass_status;
  slot_status_t [NumSlots-1:0] status_q;
  logic scan_done_q;
  logic init_done_q;
  logic slot_ce_q;

  // STREAM FIFO
  fifo_entry_t fifo_q[FifoDepth];
  logic [FifoAw:0] fifo_wr_q;
  logic [FifoAw:0] fifo_rd_q;
  logic [FifoAw:0] outstanding_q;
  logic fifo_push;
  logic fifo_pop;
  logic fifo_empty;
  logic credit_ok;

  // ISSUE SEQUENCE
  // The reset check reads slot 0 and then slot 1. A restore read takes one slot and
  // streams its words. No read is issued in a cycle with a write, so a read waits for
  // the controller's write in flight.
  assign start_op  = state_q == IssueIdle && (init_pending_q || scan_req_i);
  assign next_pass = op_init_q && !op_slot_q;
  assign credit_ok = !op_stream_q || (outstanding_q < (FifoAw + 1)'(FifoDepth));

  // A count outside the slot is never used, so a torn header cannot run the read past
  // the state words.
  assign count_ok  = !hdr_ue_q && hdr0_q.count != '0 && hdr0_q.count <= CountW'(Cfg.ckpt_words);

  always_comb begin
    state_d = state_q;
    issue_tag = '0;
    issue_read = 1'b0;
    issue_addr = addr_q;
    unique case (state_q)
      IssueIdle: begin
        if (start_op) begin
          state_d = IssueHdr0;
        end
      end
      IssueHdr0: begin
        if (!wr_en_i) begin
          issue_tag.kind = TagHdr0;
          issue_addr = SLOT_AW'(SLOT_HDR0_ADDR);
          issue_read = 1'b1;
          state_d = IssueHdr1;
        end
      end
      IssueHdr1: begin
        if (!wr_en_i) begin
          issue_tag.kind = TagHdr1;
          issue_addr = SLOT_AW'(SLOT_HDR1_ADDR);
          issue_read = 1'b1;
          state_d = IssueHdrWait;
        end
      end
      IssueHdrWait: begin
        if (hdr_ready_q) begin
          state_d = count_ok ? IssueWords : IssueFinal;
        end
      end
      IssueWords: begin
        if (!wr_en_i && credit_ok) begin
          issue_tag.kind = TagWord;
          issue_tag.stream = op_stream_q;
          issue_tag.last = addr_q == word_limit_q;
          issue_read = 1'b1;
          if (addr_q == word_limit_q) begin
            state_d = IssueFinal;
          end
        end
      end
      IssueFinal: begin
        issue_tag.kind = TagFinal;
        state_d = IssueEnd;
      end
      IssueEnd: begin
        issue_tag.kind = TagEnd;
        issue_tag.last = !next_pass;
        state_d = next_pass ? IssueHdr0 : IssueDrain;
      end
      IssueDrain: begin
        if (pipe_empty && fifo_empty && outstanding_q == '0) begin
          state_d = IssueIdle;
        end
      end
      default: state_d = IssueIdle;
    endcase
    issue_tag.slot = op_slot_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IssueIdle;
      init_pending_q <= 1'b1;
      op_init_q <= 1'b0;
      op_stream_q <= 1'b0;
      op_slot_q <= 1'b0;
      addr_q <= '0;
      word_limit_q <= '0;
    end else begin
      state_q <= state_d;
      if (start_op) begin
        init_pending_q <= 1'b0;
        op_init_q <= init_pending_q;
        op_stream_q <= !init_pending_q;
        op_slot_q <= !init_pending_q && scan_slot_i;
      end else if (state_q == IssueEnd && next_pass) begin
        op_slot_q <= 1'b1;
      end
      if (state_q == IssueHdrWait && hdr_ready_q) begin
        addr_q <= '0;
        word_limit_q <= SLOT_AW'(hdr0_q.count - 1'b1);
      end else if (issue_tag.kind == TagWord) begin
        addr_q <= addr_q + 1'b1;
      end
    end
  end

  // RAM PORT REGISTERS
  // Address and write data have no reset and only the enables do, so a reset asserted
  // in mid-write can spoil at most the addressed word. A reset-cleared address could
  // otherwise move the write into the other slot inside the macro's setup window.
  assign ram_en_d   = wr_en_i || issue_read;
  assign ram_addr_d = wr_en_i ? {wr_slot_i, wr_addr_i} : {op_slot_q, issue_addr};

  flm_secded_enc #(
    .DataW(DATA_W)
  ) u_enc (
    .data_i (wr_data_i),
    .check_o(wr_check)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_en_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_en_q <= ram_en_d;
      ram_we_q <= wr_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_en_d) begin
      ram_addr_q <= ram_addr_d;
    end
    if (wr_en_i) begin
      ram_wdata_q <= {wr_check, wr_data_i};
    end
  end

  flm_ram_1p #(
    .Depth     (RamDepth),
    .Width     (SLOT_WORD_W),
    .HeldInputs(1'b1)
  ) u_ram (
    .clk_i  (clk_i),
    .en_i   (ram_en_q),
    .we_i   (ram_we_q),
    .addr_i (ram_addr_q),
    .wdata_i(ram_wdata_q),
    .rdata_o(ram_rdata)
  );

  // READ PIPELINE
  // The RAM output is registered before decode, and the decoded word is registered
  // before the CRC, because the macro's clock to output takes most of the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_ram_q <= '0;
      tag_rd_q  <= '0;
      tag_raw_q <= '0;
      tag_dec_q <= '0;
    end else begin
      tag_ram_q <= issue_tag;
      tag_rd_q  <= tag_ram_q;
      tag_raw_q <= tag_rd_q;
      tag_dec_q <= tag_raw_q;
    end
  end

  flm_secded_dec #(
    .DataW(DATA_W)
  ) u_dec (
    .data_i (raw_q[DATA_W-1:0]),
    .check_i(raw_q[SLOT_WORD_W-1:DATA_W]),
    .data_o (dec_data),
    .ce_o   (dec_ce),
    .ue_o   (dec_ue)
  );

  always_ff @(posedge clk_i) begin
    if (tag_rd_q.kind inside {TagHdr0, TagHdr1, TagWord}) begin
      raw_q <= ram_rdata;
    end
    if (tag_raw_q.kind inside {TagHdr0, TagHdr1, TagWord}) begin
      dec_q <= dec_data;
      ce_q  <= dec_ce;
      ue_q  <= dec_ue;
    end
  end

  assign pipe_empty = tag_ram_q.kind == TagNone && tag_rd_q.kind == TagNone &&
      tag_raw_q.kind == TagNone && tag_dec_q.kind == TagNone;

  // HEADERS, CRC AND STATUS
  assign crc_data = (tag_dec_q.kind == TagFinal) ? hdr0_q : dec_q;

  flm_crc32_64 u_crc (
    .crc_i (crc_q),
    .data_i(crc_data),
    .crc_o (crc_next)
  );

  always_comb begin
    pass_status.hdr_agree = !hdr_ue_q && hdr0_q.seq == hdr1_q.seq;
    pass_status.crc_ok = count_ok && ~crc_q == hdr1_q.crc;
    pass_status.ue = hdr_ue_q || word_ue_q;
    pass_status.seq = hdr0_q.seq;
    pass_status.mark = hdr0_q.mark;
    pass_status.count = hdr0_q.count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr0_q <= '0;
      hdr1_q <= '0;
      hdr_ue_q <= 1'b0;
      word_ue_q <= 1'b0;
      ce_seen_q <= 1'b0;
      crc_q <= CrcInit;
      status_q <= '0;
      hdr_ready_q <= 1'b0;
      scan_done_q <= 1'b0;
      init_done_q <= 1'b0;
      slot_ce_q <= 1'b0;
    end else begin
      scan_done_q <= 1'b0;
      init_done_q <= 1'b0;
      slot_ce_q   <= 1'b0;
      if (issue_tag.kind == TagHdr0) begin
        hdr_ready_q <= 1'b0;
      end
      unique case (tag_dec_q.kind)
        TagHdr0: begin
          hdr0_q <= dec_q;
          hdr_ue_q <= ue_q;
          word_ue_q <= 1'b0;
          ce_seen_q <= ce_q;
          crc_q <= CrcInit;
        end
        TagHdr1: begin
          hdr1_q <= dec_q;
          hdr_ue_q <= hdr_ue_q | ue_q;
          ce_seen_q <= ce_seen_q | ce_q;
          hdr_ready_q <= 1'b1;
        end
        TagWord: begin
          crc_q <= crc_next;
          word_ue_q <= word_ue_q | ue_q;
          ce_seen_q <= ce_seen_q | ce_q;
        end
        TagFinal: begin
          crc_q <= crc_next;
        end
        TagEnd: begin
          for (int slot = 0; slot < NumSlots; slot++) begin
            if (tag_dec_q.slot == 1'(slot)) begin
              status_q[slot] <= pass_status;
            end
          end
          slot_ce_q <= ce_seen_q;
          scan_done_q <= tag_dec_q.last && !op_init_q;
          init_done_q <= tag_dec_q.last && op_init_q;
        end
        default: ;
      endcase
    end
  end

  // STREAM FIFO
  assign fifo_push  = tag_dec_q.kind == TagWord && tag_dec_q.stream;
  assign fifo_empty = fifo_wr_q == fifo_rd_q;
  assign fifo_pop   = !fifo_empty && stream_ready_i;

  always_ff @(posedge clk_i) begin
    if (fifo_push) begin
      fifo_q[fifo_wr_q[FifoAw-1:0]] <= '{last: tag_dec_q.last, data: dec_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_q <= '0;
      fifo_rd_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
      outstanding_q <= outstanding_q + (FifoAw + 1)'(issue_tag.stream) - (FifoAw + 1)'(fifo_pop);
    end
  end

  // OUTPUTS
  assign busy_o = state_q != IssueIdle || init_pending_q;
  assign init_done_o = init_done_q;
  assign scan_done_o = scan_done_q;
  assign status_o = status_q;
  assign slot_ce_o = slot_ce_q;
  assign stream_valid_o = !fifo_empty;
  assign stream_data_o = fifo_q[fifo_rd_q[FifoAw-1:0]].data;
  assign stream_last_o = !fifo_empty && fifo_q[fifo_rd_q[FifoAw-1:0]].last;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Copies of the RAM inputs at the reset assertion, compared at the first clock edge in
  // reset
  logic [RamAw-1:0] addr_at_reset;
  logic [SLOT_WORD_W-1:0] wdata_at_reset;

  always_ff @(negedge rst_ni) begin
    addr_at_reset  <= ram_addr_q;
    wdata_at_reset <= ram_wdata_q;
  end

  a_no_read_write_clash :
  assert property (!(wr_en_i && issue_read));
  a_no_write_during_check :
  assert property ((init_pending_q || op_init_q && busy_o) |-> !wr_en_i);
  a_cmd_when_idle :
  assert property (scan_req_i |-> state_q == IssueIdle && !init_pending_q);
  a_fifo_no_overflow :
  assert property (fifo_push |-> (fifo_wr_q - fifo_rd_q) < (FifoAw + 1)'(FifoDepth));
  a_stream_stable :
  assert property (stream_valid_o && !stream_ready_i |=> stream_valid_o && $stable(
      stream_data_o
  ) && $stable(
      stream_last_o
  ));
  a_outstanding_bound :
  assert property (outstanding_q <= (FifoAw + 1)'(FifoDepth));
  a_ram_inputs_hold_at_reset :
  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni && $past(
      rst_ni
  ) |-> ram_addr_q == addr_at_reset && ram_wdata_q == wdata_at_reset);
  a_ram_idle_in_reset :
  assert property (@(posedge clk_i) disable iff (1'b0) !rst_ni |-> !ram_en_q && !ram_we_q);
`endif

endmodule
