// Decoded AW fields of held writes, waiting in release order for the bridge.
module flm_cb_aw_queue
  import flm_pkg::*;
#(
  parameter flm_cfg_t Cfg = FLM_CFG_DEFAULT
) (
  input  logic    clk_i,
  input  logic    rst_ni,
  input  logic    push_i,
  input  axi_ax_t push_aw_i,
  input  logic    push_can_i,
  input  logic    pop_i,
  output logic    valid_o,
  output axi_ax_t head_aw_o,
  output logic    head_can_o
);

  // Each decoded command waiting behind a checked write holds at least one of the 20
  // checked beats, and one more is being read.
  localparam int unsigned Depth = Cfg.cb_writes < Cfg.cb_max_burst + 6 ?
      Cfg.cb_writes : Cfg.cb_max_burst + 6;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef struct packed {
    axi_ax_t aw;
    logic    can;
  } entry_t;

  entry_t entry_q[Depth];
  logic [PtrW-1:0] wr_q;
  logic [PtrW-1:0] rd_q;
  logic [CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        wr_q <= 32'(wr_q) == Depth - 1 ? '0 : wr_q + 1'b1;
      end
      if (pop_i) begin
        rd_q <= 32'(rd_q) == Depth - 1 ? '0 : rd_q + 1'b1;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[wr_q] <= '{aw: push_aw_i, can: push_can_i};
    end
  end

  assign valid_o = count_q != '0;
  assign head_aw_o = entry_q[rd_q].aw;
  assign head_can_o = entry_q[rd_q].can;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb_clk @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_bound :
  assert property (32'(count_q) <= Depth);
  a_room :
  assert property (push_i |-> 32'(count_q) < Depth || pop_i);
  a_pop_valid :
  assert property (pop_i |-> valid_o);
`endif

endmodule
