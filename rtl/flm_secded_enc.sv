// Hsiao SECDED check-bit generator with eight check bits.
module flm_secded_enc #(
  parameter  int unsigned DataW  = 64,
  localparam int unsigned CheckW = 8
) (
  input  logic [ DataW-1:0] data_i,
  output logic [CheckW-1:0] check_o
);

  // COLUMN TABLE
  // Data columns take every 8-bit code of weight 3, then weight 5, then weight 7, in rising
  // order. Weight-1 codes belong to the check bits themselves.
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

  // CHECK BITS
  always_comb begin
    check_o = '0;
    for (int unsigned i = 0; i < DataW; i++) begin
      check_o ^= Columns[i] & {CheckW{data_i[i]}};
    end
  end

  // ASSERTIONS
  if (DataW > 120 || DataW < 1) begin : gen_bad_width
    $error("flm_secded_enc: DataW %0d is outside 1 to 120", DataW);
  end

endmodule
