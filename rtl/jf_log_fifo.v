module jf_log_fifo #(
    parameter integer LOG_DEPTH = 32
) (
    clk,
    rst_n,
    write_i,
    write_word_i,
    pop_i,
    count_o,
    full_o,
    head_valid_o,
    head_word_o,
    parity_bad_o
);

  // shared constants, only some of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "jf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRY_W = INDEX_W + SEV_W + 1 + TS_W;
  localparam integer WORD_W = ENTRY_W + 1;
  localparam integer ADDR_W = $clog2(LOG_DEPTH);
  localparam integer COUNT_W = 7;
  localparam [COUNT_W-1:0] COUNT_FULL = LOG_DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 7'd1;
  localparam [COUNT_W-1:0] COUNT_TWO = 7'd2;
  localparam [COUNT_W-1:0] COUNT_THREE = 7'd3;
  localparam [ADDR_W-1:0] THIRD_OFFSET = 2;

  input wire clk;
  input wire rst_n;
  input wire write_i;
  input wire [WORD_W-1:0] write_word_i;
  input wire pop_i;
  output wire [COUNT_W-1:0] count_o;
  output wire full_o;
  output wire head_valid_o;
  output wire [WORD_W-1:0] head_word_o;
  output wire parity_bad_o;

  reg  [COUNT_W-1:0] count_q;
  reg  [ ADDR_W-1:0] read_ptr_q;
  reg  [ ADDR_W-1:0] write_ptr_q;
  reg                head_valid_q;
  reg  [ WORD_W-1:0] head_q;
  reg  [ WORD_W-1:0] second_q;
  reg                bypass_q;
  reg  [ WORD_W-1:0] bypass_word_q;
  reg                control_par_q;
  wire [COUNT_W-1:0] count_b;
  wire [ ADDR_W-1:0] read_ptr_b;
  wire [ ADDR_W-1:0] write_ptr_b;
  wire               head_valid_b;
  wire               bypass_b;

  wire               control_bad;
  wire               copies_differ;
  wire [COUNT_W-1:0] count;
  wire [ ADDR_W-1:0] read_ptr;
  wire [ ADDR_W-1:0] write_ptr;
  wire               head_valid;
  wire               bypass;

  wire [COUNT_W-1:0] count_d;
  wire [ ADDR_W-1:0] read_ptr_d;
  wire [ ADDR_W-1:0] write_ptr_d;
  wire               head_valid_d;
  reg  [ WORD_W-1:0] head_d;
  reg  [ WORD_W-1:0] second_d;
  wire               bypass_d;
  wire [ WORD_W-1:0] bypass_word_d;

  wire               pop;
  wire               held_one;
  wire               held_two;
  wire               held_three;
  wire [ WORD_W-1:0] ram_word;
  wire [ WORD_W-1:0] third_word;

  // The control word has a second copy without parity. The FIFO runs from the
  // second copy whenever the first fails its parity, so a single upset of
  // either copy changes nothing.
  assign control_bad = control_par_q ^ (^{count_q, read_ptr_q, write_ptr_q, head_valid_q, bypass_q});
  assign copies_differ = {count_q, read_ptr_q, write_ptr_q, head_valid_q, bypass_q} !=
      {count_b, read_ptr_b, write_ptr_b, head_valid_b, bypass_b};
  assign count = control_bad ? count_b : count_q;
  assign read_ptr = control_bad ? read_ptr_b : read_ptr_q;
  assign write_ptr = control_bad ? write_ptr_b : write_ptr_q;
  assign head_valid = control_bad ? head_valid_b : head_valid_q;
  assign bypass = control_bad ? bypass_b : bypass_q;

  assign pop = pop_i & (count != {COUNT_W{1'b0}});
  assign held_one = count >= COUNT_ONE;
  assign held_two = count >= COUNT_TWO;
  assign held_three = count >= COUNT_THREE;

  assign count_d = count + {{(COUNT_W - 1) {1'b0}}, write_i} - {{(COUNT_W - 1) {1'b0}}, pop};
  assign read_ptr_d = held_one ? read_ptr + {{(ADDR_W - 1) {1'b0}}, pop} : write_ptr;
  assign write_ptr_d = write_ptr + {{(ADDR_W - 1) {1'b0}}, write_i};
  assign head_valid_d = count_d != {COUNT_W{1'b0}};

  // every entry is written to the RAM, the first two are also held in registers
  // and the third is read a cycle ahead to cover the read latency
  jf_ram #(
      .WIDTH(WORD_W),
      .DEPTH(LOG_DEPTH)
  ) u_ram (
      .clk      (clk),
      .wr_en_i  (write_i),
      .wr_addr_i(write_ptr),
      .wr_data_i(write_word_i),
      .rd_en_i  (count_d > COUNT_TWO),
      .rd_addr_i(read_ptr_d + THIRD_OFFSET),
      .rd_data_o(ram_word)
  );

  // A third entry written on the read edge comes from the bypass. The bypass word is read only
  // on the cycle after a write, so it reloads every cycle and an upset there clears itself.
  assign bypass_d = write_i & (count_d == COUNT_THREE);
  assign bypass_word_d = write_word_i;
  assign third_word = bypass ? bypass_word_q : ram_word;

  // head and second entry after this edge
  always @* begin
    if (pop) begin
      if (held_two) begin
        head_d = second_q;
      end else begin
        head_d = write_word_i & {WORD_W{write_i}};
      end
      if (held_three) begin
        second_d = third_word;
      end else begin
        second_d = write_word_i & {WORD_W{write_i & held_two}};
      end
    end else begin
      if (held_one) begin
        head_d = head_q;
      end else begin
        head_d = write_word_i & {WORD_W{write_i}};
      end
      if (held_two) begin
        second_d = second_q;
      end else begin
        second_d = write_word_i & {WORD_W{write_i & held_one}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q       <= {COUNT_W{1'b0}};
      read_ptr_q    <= {ADDR_W{1'b0}};
      write_ptr_q   <= {ADDR_W{1'b0}};
      head_valid_q  <= 1'b0;
      head_q        <= {WORD_W{1'b0}};
      second_q      <= {WORD_W{1'b0}};
      bypass_q      <= 1'b0;
      bypass_word_q <= {WORD_W{1'b0}};
      control_par_q <= 1'b0;
    end else begin
      count_q       <= count_d;
      read_ptr_q    <= read_ptr_d;
      write_ptr_q   <= write_ptr_d;
      head_valid_q  <= head_valid_d;
      head_q        <= head_d;
      second_q      <= second_d;
      bypass_q      <= bypass_d;
      bypass_word_q <= bypass_word_d;
      control_par_q <= ^{count_d, read_ptr_d, write_ptr_d, head_valid_d, bypass_d};
    end
  end

  // The second copy sits in instances of its own, because synthesis merges
  // flops that load the same value.
  (* keep_hierarchy *)
  jf_copy_reg #(
      .WIDTH(COUNT_W)
  ) u_count_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (count_d),
      .q_o  (count_b)
  );

  (* keep_hierarchy *)
  jf_copy_reg #(
      .WIDTH(ADDR_W)
  ) u_read_ptr_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (read_ptr_d),
      .q_o  (read_ptr_b)
  );

  (* keep_hierarchy *)
  jf_copy_reg #(
      .WIDTH(ADDR_W)
  ) u_write_ptr_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (write_ptr_d),
      .q_o  (write_ptr_b)
  );

  (* keep_hierarchy *)
  jf_copy_reg #(
      .WIDTH(1)
  ) u_head_valid_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (head_valid_d),
      .q_o  (head_valid_b)
  );

  (* keep_hierarchy *)
  jf_copy_reg #(
      .WIDTH(1)
  ) u_bypass_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (bypass_d),
      .q_o  (bypass_b)
  );

  // words carry even parity
  assign parity_bad_o = (^head_q) | (^second_q) | control_bad | copies_differ |
      (count > COUNT_FULL);

  assign count_o = count;
  assign full_o = count >= COUNT_FULL;
  assign head_valid_o = head_valid;
  assign head_word_o = head_q;

endmodule
