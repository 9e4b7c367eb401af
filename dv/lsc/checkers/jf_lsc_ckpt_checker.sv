module jf_lsc_ckpt_checker #(
    parameter int STATE_WORDS = 40
) (
    clk,
    rst_n,
    commit,
    ret_valid,
    ret_wr_en,
    ret_idx,
    ret_data,
    ret_pc,
    restore,
    restore_init,
    boot_pc,
    restore_valid,
    restore_pc,
    restore_idx,
    restore_data,
    restore_done,
    ecc_fatal,
    wr_en,
    wr_addr,
    wr_data,
    pc_code
);

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int ADDR_W = $clog2(STATE_WORDS);

  input logic clk;
  input logic rst_n;
  input logic commit;
  input logic ret_valid;
  input logic ret_wr_en;
  input logic [IDX_W-1:0] ret_idx;
  input logic [CODE_W-1:0] ret_data;
  input logic [CODE_W-1:0] ret_pc;
  input logic restore;
  input logic restore_init;
  input logic [WORD_W-1:0] boot_pc;
  input logic restore_valid;
  input logic restore_pc;
  input logic [IDX_W-1:0] restore_idx;
  input logic [WORD_W-1:0] restore_data;
  input logic restore_done;
  input logic ecc_fatal;
  input logic wr_en;
  input logic [ADDR_W-1:0] wr_addr;
  input logic [CODE_W-1:0] wr_data;
  input logic [CODE_W-1:0] pc_code;

  // extended Hamming (39,32): check bits at positions 1, 2, 4 to 32, overall parity last
  function automatic logic [5:0] syndrome_of(logic [CODE_W-1:0] code);
    logic [5:0] syndrome = '0;
    for (int position = 1; position < CODE_W; position++) begin
      if (code[position-1]) syndrome ^= 6'(position);
    end
    return syndrome;
  endfunction

  function automatic logic [WORD_W-1:0] value_of(logic [CODE_W-1:0] code);
    logic [5:0] syndrome = syndrome_of(code);
    logic [CODE_W-1:0] fixed = code;
    logic [WORD_W-1:0] value = '0;
    int taken = 0;
    if (^code && syndrome != 0 && syndrome < 6'(CODE_W)) fixed[syndrome-1] = ~code[syndrome-1];
    for (int position = 1; position < CODE_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        value[taken] = fixed[position-1];
        taken++;
      end
    end
    return value;
  endfunction

  function automatic logic clean_code(logic [CODE_W-1:0] code);
    return syndrome_of(code) == 0 && !(^code);
  endfunction

  // last committed or start-up value of every word and of the PC
  logic [WORD_W-1:0] shadow[STATE_WORDS];
  logic [STATE_WORDS-1:0] shadow_valid;
  logic [WORD_W-1:0] shadow_pc;
  logic shadow_pc_valid;

  logic restore_prev;
  logic init_prev;
  logic fatal_prev;
  logic [WORD_W-1:0] boot_pc_prev;
  logic [7:0] step;
  logic [7:0] step_prev;

  wire commit_word = commit && ret_valid && ret_wr_en && 32'(ret_idx) < STATE_WORDS;
  wire commit_pc = commit && ret_valid;
  wire init_pass = restore && restore_init;
  wire word_beat_due = restore_prev && step_prev >= 8'd1 && step_prev <= 8'(STATE_WORDS);
  wire pc_beat_due = restore_prev && step_prev == 8'(STATE_WORDS + 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid    <= '0;
      shadow_pc_valid <= 1'b0;
      restore_prev    <= 1'b0;
      init_prev       <= 1'b0;
      fatal_prev      <= 1'b0;
      boot_pc_prev    <= '0;
      step            <= '0;
      step_prev       <= '0;
    end else begin
      if (commit_word) begin
        shadow[ret_idx[ADDR_W-1:0]] <= value_of(ret_data);
        shadow_valid[ret_idx[ADDR_W-1:0]] <= 1'b1;
      end else if (wr_en && init_pass) begin
        shadow[wr_addr] <= '0;
        shadow_valid[wr_addr] <= 1'b1;
      end
      if (commit_pc) begin
        shadow_pc <= value_of(ret_pc);
        shadow_pc_valid <= 1'b1;
      end else if (init_pass && step == 8'(STATE_WORDS + 1)) begin
        shadow_pc <= boot_pc;
        shadow_pc_valid <= 1'b1;
      end
      restore_prev <= restore;
      init_prev    <= restore_init;
      fatal_prev   <= ecc_fatal;
      boot_pc_prev <= boot_pc;
      step         <= restore ? step + 8'd1 : 8'd0;
      step_prev    <= step;
    end
  end

  // disable iff samples the asynchronous reset as data
  /* verilator lint_off SYNCASYNCNET */

  // write port
  a_commit_written :
  assert property (@(posedge clk) disable iff (!rst_n) commit_word |->
                   wr_en && wr_addr == ret_idx[ADDR_W-1:0] && wr_data == ret_data)
  else $error("commit of word %0d not written as checked", ret_idx);

  a_start_up_zero :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && !commit_word && init_pass |-> wr_data == '0)
  else $error("start-up pass wrote %h to word %0d", wr_data, wr_addr);

  a_write_back_current :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && !commit_word && !init_pass |->
                   shadow_valid[wr_addr] && clean_code(
      wr_data
  ) && value_of(
      wr_data
  ) == shadow[wr_addr])
  else
    $error("write-back of word %0d puts %h over %h", wr_addr, value_of(wr_data), shadow[wr_addr]);

  a_no_restore_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en && !commit_word && !init_pass |-> !restore_prev)
  else $error("word %0d written back from a read in RESTORE", wr_addr);

  a_pc_current :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_pc_valid && !ecc_fatal |-> value_of(
      pc_code
  ) == shadow_pc)
  else $error("safe PC reads %h, last written %h", value_of(pc_code), shadow_pc);

  // restore stream
  a_beat_timing :
  assert property (@(posedge clk) disable iff (!rst_n) restore_valid == (word_beat_due || pc_beat_due))
  else $error("restore_valid_o is %0d on step %0d", restore_valid, step_prev + 8'd1);

  a_word_beat :
  assert property (@(posedge clk) disable iff (!rst_n) word_beat_due |->
                   !restore_pc && 32'(restore_idx) == 32'(step_prev) - 1)
  else $error("word beat on step %0d carries index %0d", step_prev + 8'd1, restore_idx);

  a_word_value :
  assert property (@(posedge clk) disable iff (!rst_n) word_beat_due && !fatal_prev |->
                   restore_data == (init_prev ? '0 : shadow[restore_idx[ADDR_W-1:0]]) &&
                   (init_prev || shadow_valid[restore_idx[ADDR_W-1:0]]))
  else $error("word %0d restored as %h", restore_idx, restore_data);

  a_pc_beat :
  assert property (@(posedge clk) disable iff (!rst_n) pc_beat_due && !fatal_prev |->
                   restore_pc && restore_idx == '0 &&
                   restore_data == (init_prev ? boot_pc_prev : shadow_pc))
  else $error("PC restored as %h", restore_data);

  a_done_timing :
  assert property (@(posedge clk) disable iff (!rst_n) restore_done == pc_beat_due)
  else $error("restore_done_o is %0d on step %0d", restore_done, step_prev + 8'd1);

  a_idle_beats_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !restore_valid |->
                   !restore_pc && restore_idx == '0 && restore_data == '0)
  else $error("restore outputs not zero between beats");

endmodule
