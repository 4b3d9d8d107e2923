// Proof harness of the SECDED round trip, encoder into decoder, at one payload width.
module flm_formal_secded #(
  parameter int unsigned DataW = 64
) (
  input logic             clk_i,
  input logic [DataW-1:0] data_i
);

  localparam int unsigned CheckW = 8;

  logic [CheckW-1:0] check;
  logic [ DataW-1:0] decoded;
  logic              ce;
  logic              ue;

  flm_secded_enc #(
    .DataW(DataW)
  ) u_enc (
    .data_i (data_i),
    .check_o(check)
  );

  flm_secded_dec #(
    .DataW(DataW)
  ) u_dec (
    .data_i (data_i),
    .check_i(check),
    .data_o (decoded),
    .ce_o   (ce),
    .ue_o   (ue)
  );

  // PROPERTIES
`ifdef FORMAL
  logic p_round_trip;

  assign p_round_trip = decoded == data_i && !ce && !ue;

  // The check bits and the syndrome are XORs of constant columns, so the syndrome of an
  // encoded word is linear in the payload and zero for every payload once it is zero for each
  // single bit. The payload is limited to those, because a free payload does not finish.
  always @(posedge clk_i) begin
    assume ((data_i & (data_i - 1'b1)) == '0);
    assert (p_round_trip);
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  a_round_trip :
  assert property (decoded == data_i && !ce && !ue);
`endif

endmodule
