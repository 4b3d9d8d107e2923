// Page lookup of the commit buffer: which held writes hold the page of the presented read.
module flm_cb_page
  import flm_pkg::*;
#(
  parameter  flm_cfg_t    Cfg    = FLM_CFG_DEFAULT,
  localparam int unsigned Writes = Cfg.cb_writes,
  localparam int unsigned PageW  = AXI_ADDR_W - 12
) (
  // Clock and reset are read by the assertions only.
  // verilator lint_off UNUSEDSIGNAL
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [ PageW-1:0]            read_page_i,    // page of the presented AR
  input  logic                         aw_hold_i,      // an AW that holds a page is accepted
  input  logic [ PageW-1:0]            aw_page_i,
  input  logic [Writes-1:0]            live_i,         // entry allocated and not yet freed
  input  logic [Writes-1:0]            open_i,         // entry of an uncommitted write
  input  logic [Writes-1:0][PageW-1:0] page_i,         // stored pages, not decoded
  input  logic [Writes-1:0]            page_par_i,
  input  logic [Writes-1:0]            error_burst_i,
  input  logic [Writes-1:0]            split_i,
  input  logic [Writes-1:0]            split_n_i,      // complement copy of split_i
  input  logic [Writes-1:0]            done_i,
  input  logic [Writes-1:0]            done_n_i,       // complement copy of done_i
  output logic                         page_hit_o,
  output logic                         page_open_o,
  output logic                         drained_o,      // no held write of a closed interval
  output logic                         writes_held_o,  // a write holds a page next cycle
  output logic [Writes-1:0]            split_o         // split flag after the copy check
);

  // HOLD CHECK
  // Every stored bit that decides whether an entry holds a page is checked, and a failed
  // check makes the entry hold every page. The parity covers the page and both flags. A
  // failed parity or split copies that differ keep the entry held until its finished flag,
  // whatever its error-burst flag says, and finished copies that differ keep it held until
  // they agree.
  logic [Writes-1:0] parity_rest;  // parity without the split flag
  logic [Writes-1:0] parity_bad;
  logic [Writes-1:0] split_bad;
  logic [Writes-1:0] finish_bad;
  logic [Writes-1:0] hold_bad;
  logic [Writes-1:0] busy;  // entry holds its page, or every page
  logic [Writes-1:0] page_match;
  logic aw_match;

  always_comb begin
    for (int unsigned i = 0; i < Writes; i++) begin
      parity_rest[i] = ^{page_i[i], error_burst_i[i], page_par_i[i]};
      parity_bad[i] = parity_rest[i] ^ split_i[i];
      split_bad[i] = split_i[i] == split_n_i[i];
      finish_bad[i] = done_i[i] == done_n_i[i];
      hold_bad[i] = parity_bad[i] || split_bad[i];
      busy[i] = live_i[i] && (finish_bad[i] || (!done_i[i] && (!error_burst_i[i] || hold_bad[i])));
      page_match[i] = page_i[i] == read_page_i || hold_bad[i] || finish_bad[i];
    end
  end

  // SPLIT FLAG
  // The fill side, the B toward the main and the release act on the split flag at once, and
  // a wrong one stalls the release. Where the two copies differ, the flag is restored from
  // the parity, which holds as long as no other bit of the entry has flipped.
  always_comb begin
    for (int unsigned i = 0; i < Writes; i++) begin
      split_o[i] = split_bad[i] ? parity_rest[i] : split_i[i];
    end
  end

  // LOOKUP
  // An AW accepted in this cycle is compared at the port, and its page is held from the next
  // cycle on.
  assign aw_match = aw_hold_i && aw_page_i == read_page_i;

  assign page_hit_o = |(busy & page_match) || aw_match;
  assign page_open_o = |(busy & page_match & open_i) || aw_match;
  assign drained_o = !(|(busy & ~open_i));
  assign writes_held_o = |busy || aw_hold_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb_clk @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_check_bad_holds :
  assert property (|(live_i & (hold_bad | finish_bad) & ~done_i) |-> page_hit_o);
  a_finish_bad_holds :
  assert property (|(live_i & finish_bad) |-> page_hit_o && writes_held_o);
  a_page_hit_accepting :
  assert property (aw_match |-> page_hit_o && writes_held_o);
  a_open_is_hit :
  assert property (page_open_o |-> page_hit_o);
`endif

endmodule
