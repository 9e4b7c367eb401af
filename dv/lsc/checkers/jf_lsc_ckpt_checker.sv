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
    rd_en,
    rd_addr,
    rd_data,
    scrub_read,
    wr_en,
    wr_addr,
    wr_data,
    mem,
    pc_code
);

  import jf_lsc_ckpt_code_pkg::single_of;
  import jf_lsc_ckpt_code_pkg::double_of;
  import jf_lsc_ckpt_code_pkg::clean_of;
  import jf_lsc_ckpt_code_pkg::value_of;
  import jf_lsc_ckpt_code_pkg::near_of;

  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int ADDR_W = $clog2(STATE_WORDS);
  localparam int STEP_W = 8;
  localparam logic [STEP_W-1:0] STEP_WORDS = STEP_W'(STATE_WORDS);
  localparam logic [STEP_W-1:0] STEP_PC = STEP_W'(STATE_WORDS + 1);
  localparam logic [STEP_W-1:0] STEP_LAST = STEP_W'(STATE_WORDS + 2);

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
  input logic rd_en;
  input logic [ADDR_W-1:0] rd_addr;
  input logic [CODE_W-1:0] rd_data;
  input logic scrub_read;
  input logic wr_en;
  input logic [ADDR_W-1:0] wr_addr;
  input logic [CODE_W-1:0] wr_data;
  input logic [CODE_W-1:0] mem[STATE_WORDS];
  input logic [CODE_W-1:0] pc_code;

  // cycles since restore rose, held at the step after the PC beat
  logic [STEP_W-1:0] step;

  wire commit_word = commit && ret_valid && ret_wr_en && 32'(ret_idx) < STATE_WORDS;
  wire commit_pc = commit && ret_valid;
  wire start_up = restore && restore_init;
  wire start_up_write = start_up && step < STEP_WORDS;
  wire restore_read = restore && !restore_init && step < STEP_WORDS;
  wire boot_load = start_up && step == STEP_PC;

  // any other write is a scrub write-back
  wire write_back = wr_en && !commit_word && !start_up_write;

  // codes as read, written and held
  wire [WORD_W-1:0] read_value = value_of(rd_data);
  wire read_single = single_of(rd_data);
  wire read_double = double_of(rd_data);
  wire [WORD_W-1:0] written_value = value_of(wr_data);
  wire written_clean = clean_of(wr_data);
  wire read_still_held = near_of(mem[wr_addr], rd_data);
  wire [WORD_W-1:0] pc_value = value_of(pc_code);
  wire pc_double = double_of(pc_code);
  wire pc_clean = clean_of(pc_code);

  // earlier cycles; the safe state is not reset, so neither are its copies
  logic [CODE_W-1:0] mem_prev[STATE_WORDS];
  logic [CODE_W-1:0] read_code_prev;
  logic [WORD_W-1:0] read_value_prev;
  logic [CODE_W-1:0] wr_data_prev;
  logic [ADDR_W-1:0] wr_addr_prev;
  logic [WORD_W-1:0] pc_value_prev;
  logic [CODE_W-1:0] ret_pc_prev;
  logic [CODE_W-1:0] pc_code_prev;
  logic [WORD_W-1:0] boot_pc_prev;
  logic [ADDR_W-1:0] scrub_addr_prev;

  always_ff @(posedge clk) begin
    mem_prev        <= mem;
    read_code_prev  <= mem[rd_addr];
    read_value_prev <= read_value;
    wr_data_prev    <= wr_data;
    wr_addr_prev    <= wr_addr;
    pc_value_prev   <= pc_value;
    ret_pc_prev     <= ret_pc;
    pc_code_prev    <= pc_code;
    boot_pc_prev    <= boot_pc;
    scrub_addr_prev <= rd_addr;
  end

  logic [STEP_W-1:0] step_prev;
  logic              start_up_prev;
  logic              commit_pc_prev;
  logic              boot_load_prev;
  logic              write_prev;
  logic              restore_prev;
  logic              read_prev;
  logic              scrub_read_prev;
  logic              scrub_stale_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step             <= '0;
      step_prev        <= '0;
      start_up_prev    <= 1'b0;
      commit_pc_prev   <= 1'b0;
      boot_load_prev   <= 1'b0;
      write_prev       <= 1'b0;
      restore_prev     <= 1'b0;
      read_prev        <= 1'b0;
      scrub_read_prev  <= 1'b0;
      scrub_stale_prev <= 1'b0;
    end else begin
      step             <= !restore ? '0 : (step == STEP_LAST) ? step : step + 1'b1;
      step_prev        <= step;
      start_up_prev    <= restore_init;
      commit_pc_prev   <= commit_pc;
      boot_load_prev   <= boot_load;
      write_prev       <= wr_en;
      restore_prev     <= restore;
      read_prev        <= rd_en;
      scrub_read_prev  <= scrub_read;
      scrub_stale_prev <= scrub_read && commit_word && ret_idx[ADDR_W-1:0] == rd_addr;
    end
  end

  // a scrub read that must be written back on this edge
  wire write_back_due = scrub_read_prev && read_single && !scrub_stale_prev && !commit_word;

  // the PC against its code on the last edge
  wire pc_committed = near_of(pc_code, ret_pc_prev);
  wire pc_was_single = single_of(pc_code_prev);

  // disable iff samples the asynchronous reset as data
  /* verilator lint_off SYNCASYNCNET */

  // Writes. A commit writes the checked code and the start-up pass writes
  // zeros. Any other write is a scrub write-back of the word just read, as a
  // clean code of the value read, while the word still holds that code.
  a_commit_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      !commit_word || (wr_en && wr_addr == ret_idx[ADDR_W-1:0] && wr_data == ret_data))
  else $error("commit of word %0d not written as checked", ret_idx);

  a_start_up_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !start_up_write || commit_word || (wr_en && 32'(wr_addr) == 32'(step) && wr_data == '0))
  else $error("start-up pass wrote %h to word %0d on step %0d", wr_data, wr_addr, step);

  a_write_back_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_back || (scrub_read_prev && wr_addr == scrub_addr_prev && written_clean &&
                      written_value == read_value && read_still_held))
  else
    $error(
        "write-back of word %0d puts %h, the scrub read %h, code %h now %h",
        wr_addr,
        written_value,
        read_value,
        rd_data,
        mem[wr_addr]
    );

  a_scrub_corrects :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_back_due || (write_back && wr_addr == scrub_addr_prev))
  else $error("scrub of word %0d not written back", scrub_addr_prev);

  // The safe state changes only through its write port. A change with no
  // write is an injected upset of one bit.
  for (genvar k = 0; k < STATE_WORDS; k++) begin : g_word
    wire written = write_prev && 32'(wr_addr_prev) == k;
    wire expected = written ? near_of(mem[k], wr_data_prev) : near_of(mem[k], mem_prev[k]);

    a_word_change :
    assert property (@(posedge clk) disable iff (!rst_n) expected)
    else $error("word %0d changed from %h to %h", k, mem_prev[k], mem[k]);
  end

  // Safe-state PC. The code compares allow one bit flipped by an injected
  // upset, and an uncorrectable PC holds no value.
  a_pc_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      pc_value == pc_value_prev || (commit_pc_prev && pc_committed) ||
      (boot_load_prev && pc_value == boot_pc_prev) || pc_double)
  else $error("safe PC changed from %h to %h", pc_value_prev, pc_value);

  a_pc_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_pc_prev || pc_committed || pc_double)
  else $error("commit of PC %h not written as checked", value_of(ret_pc_prev));

  a_pc_boot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !boot_load_prev || commit_pc_prev || pc_value == boot_pc_prev || pc_double)
  else $error("start-up pass set the PC to %h, BOOT_PC %h", pc_value, boot_pc_prev);

  a_pc_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pc_was_single || commit_pc_prev || boot_load_prev || (pc_clean && pc_value == pc_value_prev))
  else $error("flipped bit of the PC not corrected");

  a_ecc_fatal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_fatal == ((read_prev && read_double) || pc_double))
  else $error("ECC cause is %0d", ecc_fatal);

  // Restore stream: word k is read on step k and sent on step k + 2, the PC
  // on step SW + 2. A read returns the code the word held.
  wire word_beat_due = restore_prev && step_prev >= 1 && step_prev <= STEP_WORDS;
  wire pc_beat_due = restore_prev && step_prev == STEP_PC;

  a_restore_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !restore_read || (rd_en && 32'(rd_addr) == 32'(step)))
  else $error("restore step %0d reads word %0d, read enable %0d", step, rd_addr, rd_en);

  a_read_code :
  assert property (@(posedge clk) disable iff (!rst_n) !read_prev || rd_data == read_code_prev)
  else $error("read returned %h, the word held %h", rd_data, read_code_prev);

  a_beat_timing :
  assert property (@(posedge clk) disable iff (!rst_n) restore_valid == (word_beat_due || pc_beat_due))
  else $error("restore_valid_o is %0d on step %0d", restore_valid, step_prev + 1);

  a_word_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      !word_beat_due || (!restore_pc && 32'(restore_idx) == 32'(step_prev) - 1))
  else $error("word beat on step %0d carries index %0d", step_prev + 1, restore_idx);

  a_word_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      !word_beat_due || restore_data == (start_up_prev ? '0 : read_value_prev))
  else $error("word %0d restored as %h, read %h", restore_idx, restore_data, read_value_prev);

  a_pc_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pc_beat_due || (restore_pc && restore_idx == '0 &&
                       restore_data == (start_up_prev ? boot_pc_prev : pc_value_prev)))
  else $error("PC restored as %h, holds %h", restore_data, pc_value_prev);

  a_done_timing :
  assert property (@(posedge clk) disable iff (!rst_n) restore_done == pc_beat_due)
  else $error("restore_done_o is %0d on step %0d", restore_done, step_prev + 1);

  a_idle_beats_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_valid || (!restore_pc && restore_idx == '0 && restore_data == '0))
  else $error("restore outputs not zero between beats");

endmodule
