module jf_lsc_secded_enc (
    input  wire [31:0] data_i,
    output reg  [38:0] code_o
);

  integer position;
  integer bit_index;
  integer data_index;

  // data at the positions that are not powers of two, check bits at the others
  always @* begin
    code_o = 39'd0;
    data_index = 0;
    for (position = 1; position <= 38; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        code_o[position-1] = data_i[data_index];
        data_index = data_index + 1;
      end
    end
    for (bit_index = 0; bit_index < 6; bit_index = bit_index + 1) begin
      for (position = 1; position <= 38; position = position + 1) begin
        if (((position >> bit_index) & 1) == 1 && position != (1 << bit_index)) begin
          code_o[(1<<bit_index)-1] = code_o[(1<<bit_index)-1] ^ code_o[position-1];
        end
      end
    end
    code_o[38] = ^code_o[37:0];
  end

endmodule
