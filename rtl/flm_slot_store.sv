// Two checkpoint slots with their read and check pipeline.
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

  // COMMANDS
  input  logic hdr_req_i,
  input  logic scan_req_i,
  input  logic scan_slot_i,
  input  logic scan_stream_i,
  output logic busy_o,

  // RESULTS
  output logic                        init_done_o,
  output logic                        hdr_valid_o,
  output slot_hdr0_t   [NumSlots-1:0] hdr0_o,
  output slot_hdr1_t   [NumSlots-1:0] hdr1_o,
  output logic         [NumSlots-1:0] hdr_ue_o,
  output logic                        scan_done_o,
  output slot_status_t [NumSlots-1:0] status_o,
  output logic                        slot_ce_o,

  // WORD STREAM
  output logic              stream_valid_o,
  output logic [DATA_W-1:0] stream_data_o,
  output logic              stream_last_o,
  input  logic              stream_ready_i
);

  localparam int unsigned FifoDepth = 8;  // covers the four-cycle read latency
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
    tag_kind_e          kind;
    logic [SLOT_AW-1:0] addr;
    logic               stream;  // word goes to the stream
    logic               last;
  } tag_t;

  typedef struct packed {
    logic              last;
    logic [DATA_W-1:0] data;
  } fifo_entry_t;

  // OPERATION STATE
  issue_state_e state_q, state_d;
  logic init_pending_q;
  logic op_scan_q;
  logic op_init_q;
  logic op_stream_q;
  logic op_slot_q;
  logic op_count_q;  // counts corrected slots at its end
  logic hdr_seen_q;
  logic hdr_ready_q;
  logic [SLOT_AW-1:0] addr_q;
  logic [SLOT_AW-1:0] word_limit_q;
  logic [NumSlots-1:0] count_ok_q;
  logic start_scan;
  logic start_hdr;
  logic [NumSlots-1:0] count_ok;
  logic [SLOT_AW-1:0] word_limit;

  // PIPELINE
  tag_t issue_tag;
  logic issue_read;
  tag_t tag_rd_q;
  tag_t tag_raw_q;
  tag_t tag_dec_q;
  logic [NumSlots-1:0][SLOT_WORD_W-1:0] ram_rdata;
  logic [NumSlots-1:0][SLOT_WORD_W-1:0] raw_q;
  logic [NumSlots-1:0][DATA_W-1:0] dec_data;
  logic [NumSlots-1:0] dec_ce;
  logic [NumSlots-1:0] dec_ue;
  logic [NumSlots-1:0][DATA_W-1:0] dec_q;
  logic [NumSlots-1:0] ce_q;
  logic [NumSlots-1:0] ue_q;
  logic [NumSlots-1:0] word_used;
  logic pipe_empty;

  // SLOT RESULTS
  slot_hdr0_t [NumSlots-1:0] hdr0_q;
  slot_hdr1_t [NumSlots-1:0] hdr1_q;
  logic [NumSlots-1:0] hdr_ue_q;
  logic [NumSlots-1:0] word_ue_q;
  logic [NumSlots-1:0][31:0] crc_q;
  logic [NumSlots-1:0][31:0] crc_next;
  logic [NumSlots-1:0][DATA_W-1:0] crc_data;
  slot_status_t [NumSlots-1:0] status_q;
  logic hdr_valid_q;
  logic scan_done_q;
  logic init_done_q;
  logic [NumSlots-1:0] ce_seen_q;
  logic [NumSlots-1:0] ce_count_q;

  // STREAM FIFO
  fifo_entry_t fifo_q[FifoDepth];
  logic [FifoAw:0] fifo_wr_q;
  logic [FifoAw:0] fifo_rd_q;
  logic [FifoAw:0] outstanding_q;
  logic fifo_push;
  logic fifo_pop;
  logic fifo_empty;
  logic issue_stream;
  logic credit_ok;

  assign start_scan = state_q == IssueIdle && (init_pending_q || scan_req_i);
  assign start_hdr = state_q == IssueIdle && !init_pending_q && !scan_req_i && hdr_req_i;

  // ISSUE SEQUENCE
  assign issue_stream = op_stream_q && count_ok_q[op_slot_q] &&
      (CountW'(addr_q) < hdr0_q[op_slot_q].count);
  assign credit_ok = !issue_stream || (outstanding_q < (FifoAw + 1)'(FifoDepth));

  always_comb begin
    state_d = state_q;
    issue_tag = '0;
    issue_read = 1'b0;
    unique case (state_q)
      IssueIdle: begin
        if (start_scan || start_hdr) begin
          state_d = IssueHdr0;
        end
      end
      IssueHdr0: begin
        issue_tag.kind = TagHdr0;
        issue_tag.addr = SLOT_AW'(SLOT_HDR0_ADDR);
        issue_read = 1'b1;
        state_d = IssueHdr1;
      end
      IssueHdr1: begin
        issue_tag.kind = TagHdr1;
        issue_tag.addr = SLOT_AW'(SLOT_HDR1_ADDR);
        issue_read = 1'b1;
        state_d = op_scan_q ? IssueHdrWait : IssueDrain;
      end
      IssueHdrWait: begin
        if (hdr_ready_q) begin
          state_d = (count_ok == '0) ? IssueFinal : IssueWords;
        end
      end
      IssueWords: begin
        if (credit_ok) begin
          issue_tag.kind = TagWord;
          issue_tag.addr = addr_q;
          issue_tag.stream = issue_stream;
          issue_tag.last = CountW'(addr_q) == hdr0_q[op_slot_q].count - 1'b1;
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
        state_d = IssueDrain;
      end
      IssueDrain: begin
        if (pipe_empty && fifo_empty && outstanding_q == '0) begin
          state_d = IssueIdle;
        end
      end
      default: state_d = IssueIdle;
    endcase
  end

  // Valid counts are checked before the word phase so that a torn header cannot
  // run the scan past the state words.
  always_comb begin
    word_limit = '0;
    for (int s = 0; s < NumSlots; s++) begin
      count_ok[s] = !hdr_ue_q[s] && hdr0_q[s].count != '0 &&
          hdr0_q[s].count <= CountW'(Cfg.ckpt_words);
      if (count_ok[s] && SLOT_AW'(hdr0_q[s].count - 1'b1) > word_limit) begin
        word_limit = SLOT_AW'(hdr0_q[s].count - 1'b1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IssueIdle;
      init_pending_q <= 1'b1;
      op_scan_q <= 1'b0;
      op_init_q <= 1'b0;
      op_stream_q <= 1'b0;
      op_slot_q <= 1'b0;
      op_count_q <= 1'b0;
      hdr_seen_q <= 1'b0;
      addr_q <= '0;
      word_limit_q <= '0;
      count_ok_q <= '0;
    end else begin
      state_q <= state_d;
      if (start_scan) begin
        init_pending_q <= 1'b0;
        op_scan_q <= 1'b1;
        op_init_q <= init_pending_q;
        op_stream_q <= !init_pending_q && scan_stream_i;
        op_slot_q <= !init_pending_q && scan_slot_i;
        op_count_q <= init_pending_q || hdr_seen_q;
        hdr_seen_q <= 1'b0;
      end else if (start_hdr) begin
        op_scan_q   <= 1'b0;
        op_init_q   <= 1'b0;
        op_stream_q <= 1'b0;
        hdr_seen_q  <= 1'b1;
      end
      if (state_q == IssueHdrWait && hdr_ready_q) begin
        addr_q <= '0;
        word_limit_q <= word_limit;
        count_ok_q <= count_ok;
      end else if (state_q == IssueWords && credit_ok) begin
        addr_q <= addr_q + 1'b1;
      end
    end
  end

  // SLOT RAMS
  for (genvar s = 0; s < NumSlots; s++) begin : gen_slot
    logic [SLOT_CHECK_W-1:0] wr_check;
    logic ram_en;
    logic ram_we;
    logic [SLOT_AW-1:0] ram_addr;

    flm_secded_enc #(
      .DataW(DATA_W)
    ) u_enc (
      .data_i (wr_data_i),
      .check_o(wr_check)
    );

    assign ram_we   = wr_en_i && wr_slot_i == s;
    assign ram_en   = ram_we || issue_read;
    assign ram_addr = ram_we ? wr_addr_i : issue_tag.addr;

    flm_ram_1p #(
      .Depth(SLOT_DEPTH),
      .Width(SLOT_WORD_W)
    ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i({wr_check, wr_data_i}),
      .rdata_o(ram_rdata[s])
    );

    flm_secded_dec #(
      .DataW(DATA_W)
    ) u_dec (
      .data_i (raw_q[s][DATA_W-1:0]),
      .check_i(raw_q[s][SLOT_WORD_W-1:DATA_W]),
      .data_o (dec_data[s]),
      .ce_o   (dec_ce[s]),
      .ue_o   (dec_ue[s])
    );

    assign word_used[s] = count_ok_q[s] && CountW'(tag_dec_q.addr) < hdr0_q[s].count;
    assign crc_data[s]  = (tag_dec_q.kind == TagFinal) ? hdr0_q[s] : dec_q[s];

    flm_crc32_64 u_crc (
      .crc_i (crc_q[s]),
      .data_i(crc_data[s]),
      .crc_o (crc_next[s])
    );
  end

  // READ PIPELINE
  // The RAM output is registered before decode, and the decoded word is registered
  // before the CRC, because the macro's clock to output takes most of the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_rd_q  <= '0;
      tag_raw_q <= '0;
      tag_dec_q <= '0;
    end else begin
      tag_rd_q  <= issue_tag;
      tag_raw_q <= tag_rd_q;
      tag_dec_q <= tag_raw_q;
    end
  end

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

  assign pipe_empty = tag_rd_q.kind == TagNone && tag_raw_q.kind == TagNone &&
      tag_dec_q.kind == TagNone;

  // HEADERS, CRC AND STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr0_q <= '0;
      hdr1_q <= '0;
      hdr_ue_q <= '0;
      word_ue_q <= '0;
      crc_q <= '0;
      status_q <= '0;
      hdr_ready_q <= 1'b0;
      hdr_valid_q <= 1'b0;
      scan_done_q <= 1'b0;
      init_done_q <= 1'b0;
      ce_seen_q <= '0;
      ce_count_q <= '0;
    end else begin
      hdr_valid_q <= 1'b0;
      scan_done_q <= 1'b0;
      init_done_q <= 1'b0;
      ce_count_q  <= ce_count_q & (ce_count_q - 1'b1);
      if (state_q == IssueIdle) begin
        hdr_ready_q <= 1'b0;
      end
      unique case (tag_dec_q.kind)
        TagHdr0: begin
          hdr0_q <= dec_q;
          hdr_ue_q <= ue_q;
          word_ue_q <= '0;
          crc_q <= {NumSlots{CrcInit}};
          ce_seen_q <= ce_q;
        end
        TagHdr1: begin
          hdr1_q <= dec_q;
          hdr_ue_q <= hdr_ue_q | ue_q;
          hdr_ready_q <= 1'b1;
          hdr_valid_q <= 1'b1;
          ce_seen_q <= ce_seen_q | ce_q;
        end
        TagWord: begin
          for (int s = 0; s < NumSlots; s++) begin
            if (word_used[s]) begin
              crc_q[s] <= crc_next[s];
              word_ue_q[s] <= word_ue_q[s] | ue_q[s];
            end
          end
          ce_seen_q <= ce_seen_q | (ce_q & word_used);
        end
        TagFinal: begin
          crc_q <= crc_next;
        end
        TagEnd: begin
          for (int s = 0; s < NumSlots; s++) begin
            status_q[s].hdr_agree <= !hdr_ue_q[s] && hdr0_q[s].seq == hdr1_q[s].seq;
            status_q[s].crc_ok <= count_ok_q[s] && ~crc_q[s] == hdr1_q[s].crc;
            status_q[s].ue <= hdr_ue_q[s] || word_ue_q[s];
            status_q[s].seq <= hdr0_q[s].seq;
            status_q[s].mark <= hdr0_q[s].mark;
            status_q[s].count <= hdr0_q[s].count;
          end
          scan_done_q <= 1'b1;
          init_done_q <= op_init_q;
          // A slot with corrected words counts once per check, and a rescan without a
          // header read before it is the fallback of the same check.
          if (op_count_q) begin
            ce_count_q <= ce_seen_q;
          end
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
      fifo_q[fifo_wr_q[FifoAw-1:0]] <= '{last: tag_dec_q.last, data: dec_q[op_slot_q]};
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
  assign hdr_valid_o = hdr_valid_q;
  assign hdr0_o = hdr0_q;
  assign hdr1_o = hdr1_q;
  assign hdr_ue_o = hdr_ue_q;
  assign scan_done_o = scan_done_q;
  assign status_o = status_q;
  assign slot_ce_o = |ce_count_q;
  assign stream_valid_o = !fifo_empty;
  assign stream_data_o = fifo_q[fifo_rd_q[FifoAw-1:0]].data;
  assign stream_last_o = !fifo_empty && fifo_q[fifo_rd_q[FifoAw-1:0]].last;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_no_read_write_clash :
  assert property (!(wr_en_i && issue_read));
  a_no_write_while_init :
  assert property (init_pending_q || op_init_q && busy_o |-> !wr_en_i);
  a_cmd_when_idle :
  assert property ((hdr_req_i || scan_req_i) |-> state_q == IssueIdle && !init_pending_q);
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
`endif

endmodule
