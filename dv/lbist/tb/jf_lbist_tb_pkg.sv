package jf_lbist_tb_pkg;

  // constants below are shared with the models and tests, so some stay unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lbist_defs.vh"
  `include "jf_lbist_regmap.vh"
  `include "jf_lbist_phase.vh"

  // largest chain a build allows
  localparam int MAX_LEN = 4095;

  // error bookkeeping
  int unsigned error_count = 0;
  int unsigned error_print_limit = 100;

  // clk edges since time 0, counted at every rising edge
  longint cycle = 0;
  longint unsigned cycle_limit = 2_000_000;

  function automatic void tb_error(string msg);
    error_count++;
    if (error_count <= error_print_limit) $display("%0t ERROR cycle %0d: %s", $time, cycle, msg);
    else if (error_count == error_print_limit + 1)
      $display("%0t further errors are not printed", $time);
  endfunction

  function automatic void tb_note(string msg);
    $display("%0t cycle %0d: %s", $time, cycle, msg);
  endfunction

  function automatic void check_eq(string what, longint unsigned expected, longint unsigned seen);
    if (expected != seen) tb_error($sformatf("%s expected 0x%0h seen 0x%0h", what, expected, seen));
  endfunction

  // integer hash for the fixed tables of the testbench CUT
  function automatic int unsigned mix32(int unsigned x);
    x = x ^ (x >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic int unsigned table_hash(int chain, int index, int salt);
    return mix32(32'(chain) * 32'h9E37_79B9 ^ 32'(index) * 32'h85EB_CA6B ^ 32'(salt) * 32'hC2B2_AE35
                 ^ 32'h4C42_5354);
  endfunction

  // next-state network of the CUT: flop (chain, index) takes a gate of three flops
  localparam int GATE_XOR = 0;
  localparam int GATE_AND_OR = 1;
  localparam int GATE_MUX = 2;
  localparam int GATE_OR_XOR = 3;
  localparam int GATE_NAND = 4;
  localparam int GATE_COUNT = 5;

  function automatic int net_gate(int chain, int index);
    return int'(table_hash(chain, index, 7) % GATE_COUNT);
  endfunction

  // source pin of a gate, taken from the flops that exist at the chain length in use
  function automatic int net_src_chain(int chain, int index, int pin, int chains);
    return int'(table_hash(chain, index, 11 + pin) % chains);
  endfunction

  function automatic int net_src_index(int chain, int index, int pin, int len);
    return int'(table_hash(chain, index, 23 + pin) % len);
  endfunction

  function automatic bit gate_eval(int gate, bit a, bit b, bit c);
    case (gate)
      GATE_XOR: return a ^ b ^ c;
      GATE_AND_OR: return (a & b) | c;
      GATE_MUX: return a ? b : c;
      GATE_OR_XOR: return (a | b) ^ c;
      default: return !(a & b & c);
    endcase
  endfunction

  // X sources: flops whose captured value is unknown, on two chains of every build
  function automatic bit is_x_chain(int chain, int chains);
    return chain == 1 || chain == chains - 2;
  endfunction

  function automatic bit is_x_flop(int chain, int index, int chains);
    return is_x_chain(chain, chains) && index % 3 == 1;
  endfunction

  // flops with a synchronous reset, the others are reset asynchronously
  function automatic bit is_sync_reset(int chain, int index);
    return (chain + index) % 4 == 3;
  endfunction

  // stuck-at faults in the CUT
  typedef enum int {
    SITE_NONE,
    SITE_Q,         // flop output, seen by the network, the next link and scan-out
    SITE_D,         // gate output into a flop, seen only in capture
    SITE_PIN,       // one input pin of a gate
    SITE_SCAN_IN,   // scan-in of a chain into its first flop
    SITE_SCAN_OUT,  // last flop of a chain to jf_lbist
    SITE_LINK       // scan path from flop index-1 into flop index
  } site_t;

  typedef struct {
    site_t site;
    int chain;
    int index;
    int pin;
    bit value;
  } fault_t;

  function automatic fault_t no_fault();
    fault_t f;
    f.site = SITE_NONE;
    f.chain = 0;
    f.index = 0;
    f.pin = 0;
    f.value = 0;
    return f;
  endfunction

  function automatic string fault_text(fault_t f);
    if (f.site == SITE_NONE) return "no fault";
    return $sformatf("%s chain %0d index %0d pin %0d stuck-at-%0d", f.site.name(), f.chain,
                     f.index, f.pin, f.value);
  endfunction

  // testbench CUT knobs, read by the CUT module and set by the tests
  fault_t cut_fault;
  bit cut_x_enable = 0;
  int cut_len = 1;

  // upsets that the top deposits into jf_lbist
  event upset_config_parity;
  event upset_state_parity;
  event upset_state_code;
  event upset_ack_chain;
  event upset_ack_copy;
  event upset_reset_chain;
  event upset_clock_enable;

  // flops of the acknowledge synchronizer, in the order of the top's deposit
  typedef enum int {
    SYNC_A1,
    SYNC_A2,
    SYNC_B1,
    SYNC_B2,
    SYNC_DIFFER,
    SYNC_LAST_A,
    SYNC_HELD_A,
    SYNC_HELD_B,
    SYNC_LEVEL,
    SYNC_FLOPS
  } sync_flop_t;

  // one of them written with ack_sync_value until the next edge
  event deposit_ack_sync;
  sync_flop_t ack_sync_flop = SYNC_B1;
  bit ack_sync_value = 0;

  // the flop that upset_config_parity inverts
  localparam int PARITY_SEED = 0;
  localparam int PARITY_IRQ_ENABLE = 1;
  localparam int PARITY_LOCK = 2;
  localparam int PARITY_WRITE_DATA = 3;
  localparam int PARITY_START = 4;
  localparam int PARITY_ABORT = 5;
  localparam int PARITY_WRITE_WORD = 6;
  localparam int PARITY_WRITE_PARITY = 7;
  localparam int PARITY_COMMAND_PARITY = 8;
  int parity_source = PARITY_SEED;
  int parity_bit = 0;

  // One copy of a voted CUT control group, named by group and copy (0 to 2 for u_copy_a to
  // u_copy_c). An upset inverts the bits of upset_mask, a stuck copy is forced to all zeros or
  // all ones until it is released.
  localparam int VOTED_GROUPS = 8;
  int upset_group = 0;
  int upset_copy = 0;
  logic [7:0] upset_mask = 8'h1;
  bit stuck_value = 0;
  event upset_voted;
  event stick_voted;
  event unstick_voted;

  function automatic string voted_group_name(int group);
    case (group)
      0: return "u_ctrl.u_gate";
      1: return "u_ctrl.u_test_mode";
      2: return "u_ctrl.u_iso";
      3: return "u_ctrl.u_cut_rst_n";
      4: return "u_ctrl.u_hb";
      5: return "u_ctrl.u_hb_count";
      6: return "u_seq.u_phase";
      default: return "u_seq.u_scan_en";
    endcase
  endfunction

  function automatic int voted_group_width(int group);
    case (group)
      4: return 2;
      5: return 5;
      6: return 3;
      default: return 1;
    endcase
  endfunction

  // CUT state as the top samples it at falling edges
  longint unsigned cut_func_count = 0;
  longint unsigned cut_shift_count = 0;
  longint unsigned cut_capture_count = 0;
  logic [31:0] cut_sys_out = 0;
  logic [31:0] cut_func_out = 0;

  // CUT interface checker: the configuration of the session in progress, and what it saw
  bit chk_counts = 1;
  int chk_shift_div = 2;
  int chk_settle = 1;
  int chk_capture = 2;
  int chk_len = 1;
  longint unsigned chk_pulses = 0;
  longint unsigned chk_stable_checks = 0;
  longint unsigned chk_shift_runs = 0;
  longint unsigned chk_capture_runs = 0;
  longint unsigned chk_functional_cycles = 0;

  // one functional edge that a test expects without a CUT pulse, and how often it was missed
  longint chk_skip_edge = -1;
  int unsigned chk_skipped = 0;

  // pulses that an upset of the sequencer's clock enable may have added, removed or moved out
  // of their spacing, judged by the test instead
  longint chk_odd_from = -1;
  longint chk_odd_to = -1;

  // PRPG, phase shifter and MISR
  function automatic logic [31:0] prpg_step(logic [31:0] s);
    return {s[30:0], 1'b0} ^ (s[31] ? LB_PRPG_POLY : 32'h0);
  endfunction

  function automatic bit phase_bit(logic [31:0] s, int chain);
    logic [LB_PHASE_ROW_W-1:0] row;
    row = LB_PHASE_TAPS[chain*LB_PHASE_ROW_W+:LB_PHASE_ROW_W];
    return s[row[4:0]] ^ s[row[9:5]] ^ s[row[14:10]];
  endfunction

  function automatic logic [63:0] misr_step(logic [63:0] m, logic [63:0] word, int width);
    if (width == 64) return {m[62:0], 1'b0} ^ (m[63] ? LB_MISR64_POLY : 64'h0) ^ word;
    return {32'h0, m[30:0], 1'b0} ^ {32'h0, m[31] ? LB_MISR32_POLY : 32'h0} ^ {32'h0, word[31:0]};
  endfunction

  `include "jf_lbist_apb_host.svh"
  `include "jf_lbist_system.svh"

endpackage
