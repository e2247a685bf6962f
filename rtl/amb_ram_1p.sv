// Single-port RAM

module amb_ram_1p #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    output logic [ WIDTH-1:0] o_rdata
);

  // Map to the kit's macros in synthesis, and in simulation where the testbench defines
  // AMB_RAM_MACROS and compiles the macros' own models
`ifdef SYNTHESIS
  `define AMB_RAM_1P_MACROS
`elsif AMB_RAM_MACROS
  `define AMB_RAM_1P_MACROS
`endif

`ifdef AMB_RAM_1P_MACROS
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit MACRO_BUILD = (WORDS * WIDTH > FLOP_BITS_MAX);
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif

  logic read;
  logic write;

  assign read  = i_en && !i_we;
  assign write = i_en && i_we;

  if (MACRO_BUILD) begin : g_macro
`ifdef AMB_RAM_1P_MACROS
    localparam int unsigned MACRO_WORDS = (WORDS <= 256) ? 256 : (WORDS <= 512) ? 512 : 1024;
    localparam int unsigned MACRO_WIDTH = (WIDTH <= 16) ? 16 : (WIDTH <= 32) ? 32 : 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SLOTS = 1 << ROW_W;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [PADDED_W-1:0] wdata;
    logic [PADDED_W-1:0] wmask;
    logic [   ROW_W-1:0] row;
    logic [   ROW_W-1:0] read_row_r;
    logic [PADDED_W-1:0] row_rdata  [ROW_SLOTS];

    assign wdata = PADDED_W'(i_wdata);
    assign wmask = PADDED_W'(i_wmask);

    if (ROWS > 1) begin : g_row_select
      assign row = ROW_W'(i_addr >> MACRO_ADDR_W);
    end else begin : g_single_row
      assign row = '0;
    end

    // Track the row of the last read, so that read data holds as the macro output does
    always_ff @(posedge i_clk) begin
      if (read) begin
        read_row_r <= row;
      end
    end

    assign o_rdata = row_rdata[read_row_r][WIDTH-1:0];

    // Tie off the read data of row numbers past the last row
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_unused_row
      assign row_rdata[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic                    port_en;
        logic                    port_write;
        logic                    port_read;
        logic [MACRO_ADDR_W-1:0] port_addr;
        logic [ MACRO_WIDTH-1:0] port_din;
        logic [ MACRO_WIDTH-1:0] port_mask;
        logic [ MACRO_WIDTH-1:0] port_dout;

        assign port_en                                  = i_en && (row == ROW_W'(r));
        assign port_write                               = port_en && i_we;
        assign port_read                                = port_en && !i_we;
        assign port_addr                                = MACRO_ADDR_W'(i_addr);
        assign port_din                                 = wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign port_mask                                = wmask[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = port_dout;

        if (MACRO_WORDS == 256 && MACRO_WIDTH == 16) begin : g_256x16
          RM_IHPSG13_1P_256x16_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (port_en),
              .A_WEN      (port_write),
              .A_REN      (port_read),
              .A_ADDR     (port_addr),
              .A_DIN      (port_din),
              .A_DLY      (1'b1),
              .A_DOUT     (port_dout),
              .A_BM       (port_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 256 && MACRO_WIDTH == 32) begin : g_256x32
          RM_IHPSG13_1P_256x32_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (port_en),
              .A_WEN      (port_write),
              .A_REN      (port_read),
              .A_ADDR     (port_addr),
              .A_DIN      (port_din),
              .A_DLY      (1'b1),
              .A_DOUT     (port_dout),
              .A_BM       (port_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 256 && MACRO_WIDTH == 64) begin : g_256x64
          RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (port_en),
              .A_WEN      (port_write),
              .A_REN      (port_read),
              .A_ADDR     (port_addr),
              .A_DIN      (port_din),
              .A_DLY      (1'b1),
              .A_DOUT     (port_dout),
              .A_BM       (port_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 512 && MACRO_WIDTH == 16) begin : g_512x16
          RM_IHPSG13_1P_512x16_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (port_en),
              .A_WEN      (port_write),
              .A_REN      (port_read),
              .A_ADDR     (port_addr),
              .A_DIN      (port_din),
              .A_DLY      (1'b1),
              .A_DOUT     (port_dout),
              .A_BM       (port_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 512 && MACRO_WIDTH == 32) begin : g_512x32
          RM_IHPSG13_1P_512x32_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (port_en),
              .A_WEN      (port_write),
              .A_REN      (port_read),
              .A_ADDR     (port_addr),
              .A_DIN      (port_din),
              .A_DLY      (1'b1),
              .A_DOUT     (port_dout),
              .A_BM       (port_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 512 && MACRO_WIDTH == 64) begin : g_512x64
          RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (port_en),
              .A_WEN      (port_write),
              .A_REN      (port_read),
              .A_ADDR     (port_addr),
              .A_DIN      (port_din),
              .A_DLY      (1'b1),
              .A_DOUT     (port_dout),
              .A_BM       (port_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 1024 && MACRO_WIDTH == 16) begin : g_1024x16
          RM_IHPSG13_1P_1024x16_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (port_en),
              .A_WEN      (port_write),
              .A_REN      (port_read),
              .A_ADDR     (port_addr),
              .A_DIN      (port_din),
              .A_DLY      (1'b1),
              .A_DOUT     (port_dout),
              .A_BM       (port_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 1024 && MACRO_WIDTH == 32) begin : g_1024x32
          RM_IHPSG13_1P_1024x32_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (port_en),
              .A_WEN      (port_write),
              .A_REN      (port_read),
              .A_ADDR     (port_addr),
              .A_DIN      (port_din),
              .A_DLY      (1'b1),
              .A_DOUT     (port_dout),
              .A_BM       (port_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else begin : g_1024x64
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (port_en),
              .A_WEN      (port_write),
              .A_REN      (port_read),
              .A_ADDR     (port_addr),
              .A_DIN      (port_din),
              .A_DLY      (1'b1),
              .A_DOUT     (port_dout),
              .A_BM       (port_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
      end
    end
`endif
  end else begin : g_array
    logic [WIDTH-1:0] memory_r[WORDS];
    logic [WIDTH-1:0] rdata_r;

    // Write in a plain always block, because the power-up fill also writes the array
    always @(posedge i_clk) begin
      if (write) begin
        memory_r[i_addr] <= (memory_r[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
      end
    end

    always_ff @(posedge i_clk) begin
      if (read) begin
        rdata_r <= memory_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

`ifndef SYNTHESIS
    // Fill with random contents, so that a missing clear pass shows in simulation
    initial begin
      for (int word = 0; word < WORDS; word++) begin
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          memory_r[word][bit_index] = 1'($urandom);
        end
      end
    end
`endif
  end

  // Assertions
`ifndef SYNTHESIS
  // Start checking at the second edge, because the callers' synchronous reset has not
  // yet taken effect at the first one
  a_control_known :
  assert property (@(posedge i_clk) 1'b1 |=> (i_en |-> !$isunknown({i_we, i_addr})))
  else $error("RAM access with unknown control");

  if (WORDS < (1 << ADDR_W)) begin : g_address_range
    a_address_range :
    assert property (@(posedge i_clk) 1'b1 |=> (i_en |-> i_addr <= ADDR_W'(WORDS - 1)))
    else $error("RAM address %0d beyond %0d words", i_addr, WORDS);
  end
`endif

endmodule

`undef AMB_RAM_1P_MACROS
