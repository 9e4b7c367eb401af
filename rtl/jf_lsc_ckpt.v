module jf_lsc_ckpt #(
    parameter integer STATE_WORDS = 40
) (
    clk,
    rst_n,
    commit_i,
    chk_ret_valid_i,
    chk_ret_wr_en_i,
    chk_ret_idx_i,
    chk_ret_data_i,
    chk_ret_pc_i,
    restore_i,
    restore_init_i,
    boot_pc_i,
    scrub_en_i,
    restore_valid_o,
    restore_pc_o,
    restore_idx_o,
    restore_data_o,
    restore_done_o,
    restore_err_o,
    ecc_corrected_o,
    ecc_fatal_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_lsc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADDR_W = $clog2(STATE_WORDS);
  localparam integer STEP_W = 7;
  localparam integer OWED_W = 4;
  localparam [STEP_W-1:0] STEP_ONE = {{(STEP_W - 1) {1'b0}}, 1'b1};
  localparam [STEP_W-1:0] STEP_WORDS = STATE_WORDS[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_PC = STEP_WORDS + STEP_ONE;
  localparam [STEP_W-1:0] STEP_LAST = STEP_WORDS + 7'd2;
  localparam [ADDR_W-1:0] ADDR_ONE = {{(ADDR_W - 1) {1'b0}}, 1'b1};
  localparam [ADDR_W-1:0] ADDR_LAST = STATE_WORDS[ADDR_W-1:0] - ADDR_ONE;
  localparam [OWED_W-1:0] OWED_MAX = {OWED_W{1'b1}};

  // step, scrub pointer, read flags and address, initialized flag, owed count
  localparam integer CONTROL_W = STEP_W + 2 * ADDR_W + 6 + OWED_W;

  input wire clk;
  input wire rst_n;
  input wire commit_i;
  input wire chk_ret_valid_i;
  input wire chk_ret_wr_en_i;
  input wire [IDX_W-1:0] chk_ret_idx_i;
  input wire [CODE_W-1:0] chk_ret_data_i;
  input wire [CODE_W-1:0] chk_ret_pc_i;
  input wire restore_i;
  input wire restore_init_i;
  input wire [WORD_W-1:0] boot_pc_i;
  input wire scrub_en_i;
  output wire restore_valid_o;
  output wire restore_pc_o;
  output wire [IDX_W-1:0] restore_idx_o;
  output wire [WORD_W-1:0] restore_data_o;
  output wire restore_done_o;
  output wire restore_err_o;
  output wire ecc_corrected_o;
  output wire ecc_fatal_o;

  reg  [   CODE_W-1:0] pc_code_q;
  reg  [   STEP_W-1:0] step_q;
  reg  [   ADDR_W-1:0] scrub_ptr_q;
  reg                  initialized_q;
  reg                  read_valid_q;
  reg                  read_scrub_q;
  reg                  read_beat_q;
  reg                  read_zero_q;
  reg  [   ADDR_W-1:0] read_addr_q;
  reg                  read_stale_q;
  reg  [   OWED_W-1:0] owed_q;
  reg                  restore_valid_q;
  reg                  restore_pc_q;
  reg  [    IDX_W-1:0] restore_idx_q;
  reg  [   WORD_W-1:0] restore_data_q;
  reg                  restore_parity_q;
  reg  [CONTROL_W-1:0] control_copy_n_q;
  reg                  control_err_q;

  reg  [   STEP_W-1:0] step_d;
  reg  [   CODE_W-1:0] pc_code_d;
  reg                  wr_en;
  reg  [   ADDR_W-1:0] wr_addr;
  reg  [   CODE_W-1:0] wr_data;
  reg                  beat_valid;
  reg                  beat_pc;
  reg  [    IDX_W-1:0] beat_idx;
  reg  [   WORD_W-1:0] beat_data;
  reg  [   OWED_W-1:0] owed_d;
  reg                  corrected;
  wire [   ADDR_W-1:0] scrub_ptr_d;
  wire                 initialized_d;
  wire                 read_stale_d;
  wire [CONTROL_W-1:0] control_q;
  wire [CONTROL_W-1:0] control_d;
  wire                 control_ok;

  wire [   CODE_W-1:0] rd_data;
  wire [   WORD_W-1:0] word_data;
  wire                 word_single;
  wire                 word_double;
  wire [   CODE_W-1:0] word_fixed;
  wire [   WORD_W-1:0] pc_data;
  wire                 pc_single;
  wire                 pc_double;
  wire [   CODE_W-1:0] pc_fixed;
  wire [   CODE_W-1:0] boot_code;

  wire                 idx_ok;
  wire                 commit_word;
  wire                 commit_pc;
  wire                 restore_read;
  wire                 init_write;
  wire                 scrub_read;
  wire                 rd_en;
  wire [   ADDR_W-1:0] rd_addr;
  wire                 word_beat;
  wire                 pc_beat;
  wire                 write_back;
  wire                 word_corrected;
  wire                 word_fatal;
  wire [          1:0] corrections;

  // cycles since RESTORE was entered, held at the last step
  always @* begin
    step_d = {STEP_W{1'b0}};
    if (restore_i) step_d = (step_q == STEP_LAST) ? step_q : step_q + STEP_ONE;
  end

  assign restore_read = restore_i && step_q < STEP_WORDS;
  assign init_write = restore_read && restore_init_i;
  assign pc_beat = restore_i && step_q == STEP_PC;
  assign word_beat = restore_i && read_beat_q;

  // scrub reads only while the port is free of restore reads
  assign scrub_read = scrub_en_i && initialized_q && !restore_i;
  assign rd_en = (restore_read && !restore_init_i) || scrub_read;
  assign rd_addr = restore_i ? step_q[ADDR_W-1:0] : scrub_ptr_q;

  // commits
  assign idx_ok = {1'b0, chk_ret_idx_i} < STATE_WORDS[IDX_W:0];
  assign commit_word = commit_i && chk_ret_valid_i && chk_ret_wr_en_i && idx_ok;
  assign commit_pc = commit_i && chk_ret_valid_i;

  jf_ram #(
      .WIDTH(CODE_W),
      .DEPTH(STATE_WORDS)
  ) u_ram (
      .clk      (clk),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // words as read, corrected and coded again for write-back
  jf_lsc_secded_dec u_word_dec (
      .code_i  (rd_data),
      .data_o  (word_data),
      .single_o(word_single),
      .double_o(word_double)
  );

  jf_lsc_secded_enc u_word_enc (
      .data_i(word_data),
      .code_o(word_fixed)
  );

  // PC, decoded every cycle
  jf_lsc_secded_dec u_pc_dec (
      .code_i  (pc_code_q),
      .data_o  (pc_data),
      .single_o(pc_single),
      .double_o(pc_double)
  );

  jf_lsc_secded_enc u_pc_enc (
      .data_i(pc_data),
      .code_o(pc_fixed)
  );

  jf_lsc_secded_enc u_boot_enc (
      .data_i(boot_pc_i),
      .code_o(boot_code)
  );

  // a scrub write-back yields to any commit of a word, and is dropped when its
  // word was committed on the read edge, because the read then saw the old value
  assign write_back = read_scrub_q && word_single && !read_stale_q && !commit_word;

  always @* begin
    wr_en   = 1'b0;
    wr_addr = chk_ret_idx_i[ADDR_W-1:0];
    wr_data = chk_ret_data_i;
    if (commit_word) begin
      wr_en = 1'b1;
    end else if (write_back) begin
      wr_en   = 1'b1;
      wr_addr = read_addr_q;
      wr_data = word_fixed;
    end else if (init_write) begin
      // zero data codes to an all-zero word
      wr_en   = 1'b1;
      wr_addr = step_q[ADDR_W-1:0];
      wr_data = {CODE_W{1'b0}};
    end
  end

  always @* begin
    pc_code_d = pc_code_q;
    if (commit_pc) begin
      pc_code_d = chk_ret_pc_i;
    end else if (pc_beat && restore_init_i) begin
      pc_code_d = boot_code;
    end else if (pc_single) begin
      pc_code_d = pc_fixed;
    end
  end

  // restore beats
  always @* begin
    beat_valid = 1'b0;
    beat_pc    = 1'b0;
    beat_idx   = {IDX_W{1'b0}};
    beat_data  = {WORD_W{1'b0}};
    if (word_beat) begin
      beat_valid = 1'b1;
      beat_idx[ADDR_W-1:0] = read_addr_q;
      if (!read_zero_q) beat_data = word_data;
    end else if (pc_beat) begin
      beat_valid = 1'b1;
      beat_pc    = 1'b1;
      beat_data  = restore_init_i ? boot_pc_i : pc_data;
    end
  end

  // Corrections, a second one on the same edge is reported on the next. A
  // word read under control flops that disagree with their copy is not
  // judged, because the read itself may be the upset.
  assign word_corrected = read_valid_q && word_single && control_ok;
  assign word_fatal = read_valid_q && word_double && control_ok;
  assign corrections = {1'b0, word_corrected} + {1'b0, pc_single};

  // control group against its copy
  assign control_ok = &(control_q ^ control_copy_n_q);

  always @* begin
    corrected = owed_q != {OWED_W{1'b0}} || corrections != 2'd0;
    if (!control_ok) corrected = corrections != 2'd0;
    owed_d = owed_q + {{(OWED_W - 2) {1'b0}}, corrections} - {{(OWED_W - 1) {1'b0}}, corrected};
    if (owed_q == OWED_MAX && corrections == 2'd2) owed_d = OWED_MAX;
  end

  // restore and scrub control
  assign scrub_ptr_d = !scrub_read ? scrub_ptr_q :
      (scrub_ptr_q == ADDR_LAST) ? {ADDR_W{1'b0}} : scrub_ptr_q + ADDR_ONE;
  assign initialized_d = initialized_q || (restore_pc_q && restore_i && restore_init_i);
  assign read_stale_d = scrub_read && commit_word && chk_ret_idx_i[ADDR_W-1:0] == scrub_ptr_q;

  assign control_q = {
    step_q,
    scrub_ptr_q,
    read_valid_q,
    read_scrub_q,
    read_beat_q,
    read_zero_q,
    read_addr_q,
    read_stale_q,
    initialized_q,
    owed_q
  };
  assign control_d = {
    step_d,
    scrub_ptr_d,
    rd_en,
    scrub_read,
    restore_read,
    init_write,
    rd_addr,
    read_stale_d,
    initialized_d,
    owed_d
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_code_q       <= {CODE_W{1'b0}};
      step_q          <= {STEP_W{1'b0}};
      scrub_ptr_q     <= {ADDR_W{1'b0}};
      initialized_q   <= 1'b0;
      read_valid_q    <= 1'b0;
      read_scrub_q    <= 1'b0;
      read_beat_q     <= 1'b0;
      read_zero_q     <= 1'b0;
      read_addr_q     <= {ADDR_W{1'b0}};
      read_stale_q    <= 1'b0;
      owed_q          <= {OWED_W{1'b0}};
      restore_valid_q <= 1'b0;
      restore_pc_q    <= 1'b0;
      restore_idx_q   <= {IDX_W{1'b0}};
      restore_data_q  <= {WORD_W{1'b0}};
    end else begin
      pc_code_q       <= pc_code_d;
      step_q          <= step_d;
      scrub_ptr_q     <= scrub_ptr_d;
      initialized_q   <= initialized_d;
      read_valid_q    <= rd_en;
      read_scrub_q    <= scrub_read;
      read_beat_q     <= restore_read;
      read_zero_q     <= init_write;
      read_addr_q     <= rd_addr;
      read_stale_q    <= read_stale_d;
      owed_q          <= owed_d;
      restore_valid_q <= beat_valid;
      restore_pc_q    <= beat_pc;
      restore_idx_q   <= beat_idx;
      restore_data_q  <= beat_data;
    end
  end

  // control copy, stored inverted so that synthesis keeps it apart
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_copy_n_q <= {CONTROL_W{1'b1}};
      control_err_q    <= 1'b0;
    end else begin
      control_copy_n_q <= ~control_d;
      control_err_q    <= ~control_ok;
    end
  end

  // restore beat parity
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_parity_q <= 1'b0;
    end else begin
      restore_parity_q <= ^{beat_valid, beat_pc, beat_idx, beat_data};
    end
  end

  assign restore_valid_o = restore_valid_q;
  assign restore_pc_o = restore_pc_q;
  assign restore_idx_o = restore_idx_q;
  assign restore_data_o = restore_data_q;
  // The PC beat is the last, so its flag ends RESTORE and the beat parity
  // covers the end as well.
  assign restore_done_o = restore_pc_q;
  assign restore_err_o = (^{restore_valid_q, restore_pc_q, restore_idx_q, restore_data_q,
      restore_parity_q}) | control_err_q;
  assign ecc_corrected_o = corrected;
  assign ecc_fatal_o = word_fatal || pc_double;

endmodule
