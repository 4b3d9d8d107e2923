// Hsiao SECDED checker and corrector with eight check bits.
module flm_secded_dec #(
  parameter  int unsigned DataW  = 64,
  localparam int unsigned CheckW = 8
) (
  input  logic [ DataW-1:0] data_i,
  input  logic [CheckW-1:0] check_i,
  output logic [ DataW-1:0] data_o,
  output logic              ce_o,
  output logic              ue_o
);

  // COLUMN TABLE
  // Must match flm_secded_enc column for column.
  function automatic logic [DataW-1:0][CheckW-1:0] hsiao_columns();
    logic [DataW-1:0][CheckW-1:0] columns;
    int unsigned next;
    int unsigned ones;
    columns = '0;
    next = 0;
    for (int unsigned weight = 3; weight <= 7; weight += 2) begin
      for (int unsigned code = 0; code < 2 ** CheckW; code++) begin
        ones = 0;
        for (int unsigned bit_index = 0; bit_index < CheckW; bit_index++) begin
          ones += (code >> bit_index) & 1;
        end
        if (ones == weight && next < DataW) begin
          columns[next] = CheckW'(code);
          next++;
        end
      end
    end
    return columns;
  endfunction

  localparam logic [DataW-1:0][CheckW-1:0] Columns = hsiao_columns();

  logic [CheckW-1:0] syndrome;
  logic [ DataW-1:0] flip;
  logic              check_bit_error;

  // SYNDROME
  always_comb begin
    syndrome = check_i;
    for (int unsigned i = 0; i < DataW; i++) begin
      syndrome ^= Columns[i] & {CheckW{data_i[i]}};
    end
  end

  // CORRECTION
  always_comb begin
    for (int unsigned i = 0; i < DataW; i++) begin
      flip[i] = syndrome == Columns[i];
    end
  end

  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign data_o = data_i ^ flip;
  assign ce_o = |flip | check_bit_error;
  assign ue_o = |syndrome & ~ce_o;

  // ASSERTIONS
  if (DataW > 120 || DataW < 1) begin : gen_bad_width
    $error("flm_secded_dec: DataW %0d is outside 1 to 120", DataW);
  end

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(syndrome)) begin
      a_one_flip : assert ($countones(flip) <= 1);
      a_exclusive : assert (!(ce_o && ue_o));
    end
  end
`endif

endmodule
