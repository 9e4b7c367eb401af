module jf_ram #(
    parameter integer WIDTH = 78,
    parameter integer DEPTH = 32
) (
    input  wire                     clk,
    input  wire                     wr_en_i,
    input  wire [$clog2(DEPTH)-1:0] wr_addr_i,
    input  wire [        WIDTH-1:0] wr_data_i,
    input  wire                     rd_en_i,
    input  wire [$clog2(DEPTH)-1:0] rd_addr_i,
    output wire [        WIDTH-1:0] rd_data_o
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer FLOP_LIMIT = 4096;
  localparam integer MACRO_WIDTH = 64;
  localparam integer MACRO_ADDR_W = 6;
  localparam integer NUM_MACROS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer PAD_WIDTH = NUM_MACROS * MACRO_WIDTH;

  generate
    if (WIDTH * DEPTH <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // storage and read data are not reset, like the macro
      always @(posedge clk) begin
        if (wr_en_i) begin
          mem_q[wr_addr_i] <= wr_data_i;
        end
      end

      always @(posedge clk) begin
        if (rd_en_i) begin
          rd_data_q <= mem_q[rd_addr_i];
        end
      end

      assign rd_data_o = rd_data_q;
    end else begin : g_macro
      // fakeregfile_64x64 tiles over the width, so DEPTH must not exceed 64
      reg  [MACRO_ADDR_W-1:0] wr_addr;
      reg  [MACRO_ADDR_W-1:0] rd_addr;
      reg  [   PAD_WIDTH-1:0] wr_data;
      /* verilator lint_off UNUSEDSIGNAL */
      // padding bits of the last macro are written as zero and never read
      wire [   PAD_WIDTH-1:0] rd_data;
      /* verilator lint_on UNUSEDSIGNAL */

      always @* begin
        wr_addr = {MACRO_ADDR_W{1'b0}};
        rd_addr = {MACRO_ADDR_W{1'b0}};
        wr_data = {PAD_WIDTH{1'b0}};
        wr_addr[ADDR_W-1:0] = wr_addr_i;
        rd_addr[ADDR_W-1:0] = rd_addr_i;
        wr_data[WIDTH-1:0] = wr_data_i;
      end

      genvar slice;
      for (slice = 0; slice < NUM_MACROS; slice = slice + 1) begin : g_slice
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(rd_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (wr_en_i),
            .ren_in   (rd_en_i),
            .raddr_in (rd_addr),
            .waddr_in (wr_addr),
            .wdata_in (wr_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end

      assign rd_data_o = rd_data[WIDTH-1:0];
    end
  endgenerate

endmodule
