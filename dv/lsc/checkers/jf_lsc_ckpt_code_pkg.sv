package jf_lsc_ckpt_code_pkg;

  // extended Hamming (39,32): check bits at positions 1, 2, 4 to 32, overall parity last
  localparam int CODE_BITS = 39;
  localparam int DATA_BITS = 32;

  // syndrome bit b is the parity of the positions that have bit b set
  function automatic logic [5:0] syndrome_of(logic [CODE_BITS-1:0] code);
    logic [5:0] syndrome;
    for (int b = 0; b < 6; b++) begin
      logic [CODE_BITS-1:0] mask = '0;
      for (int position = 1; position < CODE_BITS; position++) begin
        mask[position-1] = ((position >> b) & 1) != 0;
      end
      syndrome[b] = ^(code & mask);
    end
    return syndrome;
  endfunction

  // one flipped bit, the overall parity bit included
  function automatic logic single_of(logic [CODE_BITS-1:0] code);
    return ^code && syndrome_of(code) < 6'(CODE_BITS);
  endfunction

  function automatic logic double_of(logic [CODE_BITS-1:0] code);
    return syndrome_of(code) != 0 && !single_of(code);
  endfunction

  function automatic logic clean_of(logic [CODE_BITS-1:0] code);
    return syndrome_of(code) == 0 && !(^code);
  endfunction

  // equal, or one bit apart
  function automatic logic near_of(logic [CODE_BITS-1:0] first, logic [CODE_BITS-1:0] second);
    logic [CODE_BITS-1:0] diff = first ^ second;
    return (diff & (diff - 1'b1)) == '0;
  endfunction

  // data bits sit at the positions that are not powers of two
  function automatic logic [DATA_BITS-1:0] value_of(logic [CODE_BITS-1:0] code);
    logic [5:0] syndrome = syndrome_of(code);
    logic [CODE_BITS-1:0] fixed = code;
    logic [DATA_BITS-1:0] value = '0;
    int taken = 0;
    if (^code && syndrome != 0) fixed = code ^ (CODE_BITS'(1) << (syndrome - 6'd1));
    for (int position = 1; position < CODE_BITS; position++) begin
      if ((position & (position - 1)) != 0) begin
        value[taken] = fixed[position-1];
        taken++;
      end
    end
    return value;
  endfunction

endpackage
