module jf_lsc_secded_dec (
    input  wire [38:0] code_i,
    output reg  [31:0] data_o,
    output reg         single_o,
    output reg         double_o
);

  reg     [ 5:0] syndrome;
  reg     [38:0] corrected;
  reg            overall;

  integer        position;
  integer        bit_index;
  integer        data_index;

  always @* begin
    syndrome = 6'd0;
    for (bit_index = 0; bit_index < 6; bit_index = bit_index + 1) begin
      for (position = 1; position <= 38; position = position + 1) begin
        if (((position >> bit_index) & 1) == 1) begin
          syndrome[bit_index] = syndrome[bit_index] ^ code_i[position-1];
        end
      end
    end
    overall   = ^code_i;

    // one flipped bit shows as odd overall parity
    corrected = code_i;
    for (position = 1; position <= 38; position = position + 1) begin
      if (overall && syndrome == position[5:0]) begin
        corrected[position-1] = ~code_i[position-1];
      end
    end
    single_o = overall && (syndrome <= 6'd38);
    double_o = (!overall && syndrome != 6'd0) || (overall && syndrome > 6'd38);

    data_o = 32'd0;
    data_index = 0;
    for (position = 1; position <= 38; position = position + 1) begin
      if ((position & (position - 1)) != 0) begin
        data_o[data_index] = corrected[position-1];
        data_index = data_index + 1;
      end
    end
  end

endmodule
