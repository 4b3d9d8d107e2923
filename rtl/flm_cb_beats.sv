// Held write beats of the commit buffer: SECDED beat RAM, check reads and the release stage.
module flm_cb_beats
  import flm_pkg::*;
#(
  parameter  flm_cfg_t    Cfg   = FLM_CFG_DEFAULT,
  localparam int unsigned BeatW = $clog2(Cfg.cb_beats)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [DATA_W-1:0] w_data_i,
  input  logic [STRB_W-1:0] w_strb_i,
  input  logic              store_i,           // write the beat into the RAM
  input  logic [ BeatW-1:0] store_addr_i,
  input  logic              bypass_i,          // split beat, stored without a check
  input  logic              bypass_last_i,
  input  logic              read_i,
  input  logic [ BeatW-1:0] read_addr_i,
  input  logic              read_last_i,       // last beat of its write
  input  logic              skip_i,            // error burst token, no beat
  output logic              read_room_o,
  output logic              read_room_next_o,  // read_room_o of the next cycle
  output logic              bypass_room_o,     // a split beat may be taken next cycle
  output logic              stop_o,            // an uncorrectable beat froze the release
  output logic              check_end_o,       // every beat of the write checked
  output logic              ce_o,
  output logic              ue_o,
  output logic              stage_valid_o,
  output logic [DATA_W-1:0] stage_data_o,
  output logic [STRB_W-1:0] stage_strb_o,
  output logic              stage_last_o,
  input  logic              stage_pop_i
);

  localparam int unsigned Beats = Cfg.cb_beats;
  localparam int unsigned MaxBurst = Cfg.cb_max_burst;
  // Checked beats wait here for the bus. A beat lives 19 cycles from its read to its W
  // handshake when the bus is ready, so 20 places keep one read per cycle going.
  localparam int unsigned StageDepth = MaxBurst + 4;
  localparam int unsigned StageW = $clog2(StageDepth);
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);

  typedef logic [StageW-1:0] stage_idx_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } w_beat_t;

  // BEAT RAM
  logic [CB_CHECK_W-1:0] beat_check;
  logic [ CB_WORD_W-1:0] beat_rdata;

  flm_secded_enc #(
    .DataW(CB_BEAT_W)
  ) u_beat_enc (
    .data_i ({w_strb_i, w_data_i}),
    .check_o(beat_check)
  );

  flm_ram_1r1w #(
    .Depth(Beats),
    .Width(CB_WORD_W)
  ) u_beat_ram (
    .clk_i  (clk_i),
    .re_i   (read_i),
    .raddr_i(read_addr_i),
    .rdata_o(beat_rdata),
    .we_i   (store_i),
    .waddr_i(store_addr_i),
    .wdata_i({beat_check, w_strb_i, w_data_i})
  );

  // CHECK READ
  logic ue_stop_q;
  logic [StageCountW-1:0] stage_count_q;
  logic read1_q;  // beat read, macro output in this cycle
  logic last1_q;
  logic skip1_q;
  logic read2_q;  // beat in the decoder
  logic last2_q;
  logic skip2_q;
  logic bypass2_q;  // split beat beside the decoder
  logic ue_now;

  assign read_room_o = 32'(stage_count_q) + 32'(read1_q) + 32'(read2_q || bypass2_q) < StageDepth;

  // A split beat enters in the decoder's place, so the ready for the next cycle needs every
  // read out of the way and room for the beats already in flight.
  assign bypass_room_o = !ue_stop_q && !read_i && !read1_q && !read2_q
      && 32'(stage_count_q) + 4 <= StageDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_q   <= 1'b0;
      last1_q   <= 1'b0;
      skip1_q   <= 1'b0;
      read2_q   <= 1'b0;
      last2_q   <= 1'b0;
      skip2_q   <= 1'b0;
      bypass2_q <= 1'b0;
    end else begin
      read1_q   <= read_i && !ue_now;
      last1_q   <= read_i && read_last_i;
      skip1_q   <= skip_i && !ue_now;
      read2_q   <= read1_q && !ue_now;
      last2_q   <= last1_q;
      skip2_q   <= skip1_q && !ue_now;
      bypass2_q <= bypass_i;
    end
  end

  // The macro output is registered with no logic ahead of the flop.
  logic [CB_WORD_W-1:0] word2_q;
  w_beat_t bypass_beat2_q;

  always_ff @(posedge clk_i) begin
    if (read1_q) begin
      word2_q <= beat_rdata;
    end
    if (bypass_i) begin
      bypass_beat2_q <= '{data: w_data_i, strb: w_strb_i, last: bypass_last_i};
    end
  end

  // DECODE
  logic [CB_BEAT_W-1:0] beat_fixed;
  logic dec_ce;
  logic dec_ue;
  logic ce_now;
  logic stage_push;
  w_beat_t stage_in;
  logic ce_q;
  logic ue_q;

  flm_secded_dec #(
    .DataW(CB_BEAT_W)
  ) u_beat_dec (
    .data_i (word2_q[CB_BEAT_W-1:0]),
    .check_i(word2_q[CB_WORD_W-1:CB_BEAT_W]),
    .data_o (beat_fixed),
    .ce_o   (dec_ce),
    .ue_o   (dec_ue)
  );

  assign ce_now = read2_q && dec_ce;
  assign ue_now = read2_q && dec_ue;
  assign stage_push = (read2_q && !dec_ue) || bypass2_q;
  assign check_end_o = (read2_q && last2_q && !dec_ue) || skip2_q;

  always_comb begin
    if (bypass2_q) begin
      stage_in = bypass_beat2_q;
    end else begin
      stage_in = '{
          data: beat_fixed[DATA_W-1:0],
          strb: beat_fixed[CB_BEAT_W-1:DATA_W],
          last: last2_q
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ue_stop_q <= 1'b0;
      ce_q <= 1'b0;
      ue_q <= 1'b0;
    end else begin
      ue_stop_q <= ue_stop_q || ue_now;
      ce_q <= ce_now;
      ue_q <= ue_now;
    end
  end

  assign stop_o = ue_stop_q;

  // The room of the next cycle lets the write side take the next command one cycle ahead.
  logic [StageCountW-1:0] stage_count_d;

  assign stage_count_d = stage_count_q + StageCountW'(stage_push) - StageCountW'(stage_pop_i);
  assign read_room_next_o = 32'(stage_count_d) + 32'(read_i && !ue_now)
      + 32'((read1_q && !ue_now) || bypass_i) < StageDepth;
  assign ce_o = ce_q;
  assign ue_o = ue_q;

  // STAGED BEATS
  w_beat_t [StageDepth-1:0] stage_q;
  stage_idx_t stage_rd_q;
  stage_idx_t stage_wr_q;
  w_beat_t stage_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_rd_q <= '0;
      stage_wr_q <= '0;
      stage_count_q <= '0;
    end else begin
      if (stage_push) begin
        stage_wr_q <= 32'(stage_wr_q) == StageDepth - 1 ? '0 : stage_wr_q + 1'b1;
      end
      if (stage_pop_i) begin
        stage_rd_q <= 32'(stage_rd_q) == StageDepth - 1 ? '0 : stage_rd_q + 1'b1;
      end
      stage_count_q <= stage_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < StageDepth; i++) begin
      if (stage_push && stage_wr_q == stage_idx_t'(i)) begin
        stage_q[i] <= stage_in;
      end
    end
  end

  // The read mux is an AND-OR over a decoded index, which leaves no unused select value.
  always_comb begin
    stage_out = '0;
    for (int unsigned i = 0; i < StageDepth; i++) begin
      stage_out |= stage_q[i] & {$bits(w_beat_t) {stage_rd_q == stage_idx_t'(i)}};
    end
  end

  assign stage_valid_o = stage_count_q != '0;
  assign stage_data_o  = stage_out.data;
  assign stage_strb_o  = stage_out.strb;
  assign stage_last_o  = stage_out.last;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb_clk @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_read_room :
  assert property (read_i |-> read_room_o);
  a_bypass_room :
  assert property (bypass_i |-> !read1_q && !ue_stop_q && read_room_o);
  a_pop_staged :
  assert property (stage_pop_i |-> stage_valid_o);
  a_stage_bound :
  assert property (32'(stage_count_q) + 32'(read1_q) + 32'(read2_q || bypass2_q) <= StageDepth);
  a_stage_one_source :
  assert property (!(read2_q && bypass2_q));
  a_ue_stops :
  assert property (ue_stop_q |-> !read_i && !skip_i && !read1_q && !read2_q && !skip2_q
      && !bypass_i);
  a_ue_once :
  assert property (ue_stop_q |-> !ue_now);
  a_ce_ue_apart :
  assert property (!(ce_o && ue_o));
  a_no_ce_after_ue :
  assert property (ue_stop_q |-> !ce_now);
`endif

endmodule
