module jf_log_slots #(
    parameter integer NUM_FAULTS = 256
) (
    code_i,
    internal_i,
    slot_code_o,
    slot_occ_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GROUP_W = 32;
  localparam integer NUM_SLOTS = NUM_FAULTS + NUM_INT;
  localparam integer NUM_GROUPS = (NUM_SLOTS + GROUP_W - 1) / GROUP_W;
  localparam integer PAD_SLOTS = NUM_GROUPS * GROUP_W;
  localparam [CODE_W-1:0] INTERNAL_CODE = {1'b0, SEV_FATAL};

  input wire [NUM_FAULTS*CODE_W-1:0] code_i;
  input wire [NUM_INT-1:0] internal_i;
  output reg [PAD_SLOTS*CODE_W-1:0] slot_code_o;
  output reg [PAD_SLOTS-1:0] slot_occ_o;

  integer slot;

  // faults, internal sources above them, then zero padding
  always @* begin
    slot_code_o = {(PAD_SLOTS * CODE_W) {1'b0}};
    slot_code_o[NUM_FAULTS*CODE_W-1:0] = code_i;
    for (slot = 0; slot < NUM_INT; slot = slot + 1) begin
      slot_code_o[(NUM_FAULTS+slot)*CODE_W+:CODE_W] = INTERNAL_CODE & {CODE_W{internal_i[slot]}};
    end
    for (slot = 0; slot < PAD_SLOTS; slot = slot + 1) begin
      slot_occ_o[slot] = |slot_code_o[slot*CODE_W+:CODE_W];
    end
  end

endmodule
