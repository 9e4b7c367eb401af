module jf_lsc_ckpt_code_formal (
    input logic [38:0] code,
    input logic [31:0] data
);

  import jf_lsc_ckpt_code_pkg::*;

  logic [31:0] decoded;
  logic        single;
  logic        double;
  logic [38:0] encoded;

  jf_lsc_secded_dec u_dec (
      .code_i  (code),
      .data_o  (decoded),
      .single_o(single),
      .double_o(double)
  );

  jf_lsc_secded_enc u_enc (
      .data_i(data),
      .code_o(encoded)
  );

  // every code word and every data word, no state
  always @* begin
    p_decode_value : assert (decoded == value_of(code));
    p_decode_single : assert (single == single_of(code));
    p_decode_double : assert (double == double_of(code));
    p_encode_clean : assert (clean_of(encoded));
    p_encode_value : assert (value_of(encoded) == data);
  end

  // a clean word, a flipped bit at each end and two flipped bits
  always @* begin
    c_clean : cover (clean_of(code) && decoded == 32'hA5C3_0F96);
    c_single_low : cover (single && code == (encoded ^ 39'd1));
    c_single_high : cover (single && code == (encoded ^ (39'd1 << 38)) && decoded == data);
    c_double : cover (double && code == (encoded ^ 39'd6));
  end

endmodule
