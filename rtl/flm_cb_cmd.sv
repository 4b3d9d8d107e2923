// Held write commands of the commit buffer: SECDED command words, take and decode stages.
module flm_cb_cmd
  import flm_pkg::*;
#(
  parameter  flm_cfg_t    Cfg    = FLM_CFG_DEFAULT,
  localparam int unsigned Writes = Cfg.cb_writes,
  localparam int unsigned EntryW = $clog2(Writes),
  localparam int unsigned PageW  = AXI_ADDR_W - 12
) (
  input logic clk_i,
  input logic rst_ni,
  input logic store_i,
  input logic [EntryW-1:0] store_idx_i,
  input cb_cmd_t store_cmd_i,
  input logic store_split_i,
  input logic [EntryW-1:0] raw_idx_i,  // entry of a split write at the AW pointer
  output axi_ax_t raw_aw_o,
  output logic raw_can_o,
  output logic [Writes-1:0][PageW-1:0] page_o,  // stored pages, not decoded
  output logic [Writes-1:0] page_par_o,  // stored page parity bits
  input logic take_i,
  input logic [EntryW-1:0] take_idx_i,
  output logic dec_valid_o,  // the command taken last cycle
  output logic [EntryW-1:0] dec_idx_o,
  output cb_cmd_t dec_cmd_o,
  output logic dec_ce_o,
  output logic dec_ue_o
);

  // COMMAND WORDS
  // The words are data flops without a reset. Every read of an entry follows its store.
  logic [CB_CHECK_W-1:0] store_check;
  logic [ CB_WORD_W-1:0] cmd_word_q  [Writes];

  flm_secded_enc #(
    .DataW(CB_BEAT_W)
  ) u_cmd_enc (
    .data_i (store_cmd_i),
    .check_o(store_check)
  );

  always_ff @(posedge clk_i) begin
    if (store_i) begin
      cmd_word_q[store_idx_i] <= {store_check, store_cmd_i};
    end
  end

  // PAGE PARITY
  // Kept apart from the word and outside its code. The page rule reads the stored pages and
  // the fill side's error-burst and split flags without a decode and checks them against it.
  logic page_par_q[Writes];

  always_ff @(posedge clk_i) begin
    if (store_i) begin
      page_par_q[store_idx_i] <= ^{
        store_cmd_i.aw.addr[AXI_ADDR_W-1-:PageW], store_cmd_i.error_burst, store_split_i
      };
    end
  end

  // RAW FIELDS
  // Split writes pass without a check and use only their AW and target. The page rule
  // compares the stored pages.
  localparam int unsigned AddrLsb = $bits(axi_ax_t) - AXI_ID_W - AXI_ADDR_W;

  // verilator lint_off UNUSEDSIGNAL
  cb_cmd_t raw_cmd;
  // verilator lint_on UNUSEDSIGNAL

  assign raw_cmd   = cb_cmd_t'(cmd_word_q[raw_idx_i][CB_BEAT_W-1:0]);
  assign raw_aw_o  = raw_cmd.aw;
  assign raw_can_o = raw_cmd.can;

  always_comb begin
    for (int unsigned i = 0; i < Writes; i++) begin
      page_o[i] = cmd_word_q[i][AddrLsb+AXI_ADDR_W-1-:PageW];
      page_par_o[i] = page_par_q[i];
    end
  end

  // TAKE
  logic                 take_valid_q;
  logic [   EntryW-1:0] take_idx_q;
  logic [CB_WORD_W-1:0] take_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_q <= 1'b0;
      take_idx_q   <= '0;
    end else begin
      take_valid_q <= take_i;
      if (take_i) begin
        take_idx_q <= take_idx_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      take_word_q <= cmd_word_q[take_idx_i];
    end
  end

  // DECODE
  logic [CB_BEAT_W-1:0] fixed;
  logic                 word_ce;
  logic                 word_ue;

  flm_secded_dec #(
    .DataW(CB_BEAT_W)
  ) u_cmd_dec (
    .data_i (take_word_q[CB_BEAT_W-1:0]),
    .check_i(take_word_q[CB_WORD_W-1:CB_BEAT_W]),
    .data_o (fixed),
    .ce_o   (word_ce),
    .ue_o   (word_ue)
  );

  assign dec_valid_o = take_valid_q;
  assign dec_idx_o   = take_idx_q;
  assign dec_cmd_o   = cb_cmd_t'(fixed);
  assign dec_ce_o    = take_valid_q && word_ce;
  assign dec_ue_o    = take_valid_q && word_ue;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb_clk @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_ce_ue_apart :
  assert property (!(dec_ce_o && dec_ue_o));
  a_decoded_known :
  assert property (dec_valid_o |-> !$isunknown({dec_cmd_o, dec_ce_o, dec_ue_o}));
  a_one_take :
  assert property (take_i |-> !(take_valid_q && take_idx_q == take_idx_i));
`endif

endmodule
