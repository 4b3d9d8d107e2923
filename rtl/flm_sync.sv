// Two-flop synchronizer for asynchronous inputs.
module flm_sync #(
  parameter int unsigned             Width      = 1,
  parameter logic        [Width-1:0] ResetValue = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [Width-1:0] d_i,
  output logic [Width-1:0] q_o
);

  logic [Width-1:0] meta_q;
  logic [Width-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Edges since the last reset, up to two. A reset that spans one edge, or that falls
  // between two edges, clears it as well.
  logic [1:0] reset_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_age_q <= '0;
    else if (reset_age_q != 2'd2) reset_age_q <= reset_age_q + 1'b1;
  end

  // Two-cycle latency
  a_two_stage :
  assert property (reset_age_q == 2'd2 |-> q_o == $past(d_i, 2));
`endif

endmodule
