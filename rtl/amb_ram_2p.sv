// Dual-port RAM

module amb_ram_2p #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 32,
    // Build from macros whatever the size
    parameter  bit          MACRO  = 1'b0,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              i_clk,
    input  logic              i_a_en,
    input  logic              i_a_we,
    input  logic [ADDR_W-1:0] i_a_addr,
    input  logic [ WIDTH-1:0] i_a_wdata,
    input  logic [ WIDTH-1:0] i_a_wmask,
    output logic [ WIDTH-1:0] o_a_rdata,
    input  logic              i_b_en,
    input  logic              i_b_we,
    input  logic [ADDR_W-1:0] i_b_addr,
    input  logic [ WIDTH-1:0] i_b_wdata,
    input  logic [ WIDTH-1:0] i_b_wmask,
    output logic [ WIDTH-1:0] o_b_rdata
);

  // Map to the kit's macros in synthesis, and in simulation where the testbench defines
  // AMB_RAM_MACROS and compiles the macros' own models
`ifdef SYNTHESIS
  `define AMB_RAM_2P_MACROS
`elsif AMB_RAM_MACROS
  `define AMB_RAM_2P_MACROS
`endif

`ifdef AMB_RAM_2P_MACROS
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit MACRO_BUILD = MACRO || (WORDS * WIDTH > FLOP_BITS_MAX);
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif

  logic a_read;
  logic a_write;
  logic b_read;
  logic b_write;

  assign a_read  = i_a_en && !i_a_we;
  assign a_write = i_a_en && i_a_we;
  assign b_read  = i_b_en && !i_b_we;
  assign b_write = i_b_en && i_b_we;

  if (MACRO_BUILD) begin : g_macro
`ifdef AMB_RAM_2P_MACROS
    localparam int unsigned MACRO_WORDS = (WORDS <= 256) ? 256 : (WORDS <= 512) ? 512 : 1024;
    localparam int unsigned MACRO_WIDTH = (WIDTH <= 16) ? 16 : 32;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SLOTS = 1 << ROW_W;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [PADDED_W-1:0] a_wdata;
    logic [PADDED_W-1:0] a_wmask;
    logic [PADDED_W-1:0] b_wdata;
    logic [PADDED_W-1:0] b_wmask;
    logic [   ROW_W-1:0] a_row;
    logic [   ROW_W-1:0] b_row;
    logic [   ROW_W-1:0] a_read_row_r;
    logic [   ROW_W-1:0] b_read_row_r;
    logic [PADDED_W-1:0] a_row_rdata  [ROW_SLOTS];
    logic [PADDED_W-1:0] b_row_rdata  [ROW_SLOTS];

    assign a_wdata = PADDED_W'(i_a_wdata);
    assign a_wmask = PADDED_W'(i_a_wmask);
    assign b_wdata = PADDED_W'(i_b_wdata);
    assign b_wmask = PADDED_W'(i_b_wmask);

    if (ROWS > 1) begin : g_row_select
      assign a_row = ROW_W'(i_a_addr >> MACRO_ADDR_W);
      assign b_row = ROW_W'(i_b_addr >> MACRO_ADDR_W);
    end else begin : g_single_row
      assign a_row = '0;
      assign b_row = '0;
    end

    // Track the row of each port's last read, so that read data holds as the macro output does
    always_ff @(posedge i_clk) begin
      if (a_read) begin
        a_read_row_r <= a_row;
      end
      if (b_read) begin
        b_read_row_r <= b_row;
      end
    end

    assign o_a_rdata = a_row_rdata[a_read_row_r][WIDTH-1:0];
    assign o_b_rdata = b_row_rdata[b_read_row_r][WIDTH-1:0];

    // Tie off the read data of row numbers past the last row
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_unused_row
      assign a_row_rdata[r] = '0;
      assign b_row_rdata[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic                    a_en;
        logic                    a_write;
        logic                    a_read;
        logic [MACRO_ADDR_W-1:0] a_addr;
        logic [ MACRO_WIDTH-1:0] a_din;
        logic [ MACRO_WIDTH-1:0] a_mask;
        logic [ MACRO_WIDTH-1:0] a_dout;
        logic                    b_en;
        logic                    b_write;
        logic                    b_read;
        logic [MACRO_ADDR_W-1:0] b_addr;
        logic [ MACRO_WIDTH-1:0] b_din;
        logic [ MACRO_WIDTH-1:0] b_mask;
        logic [ MACRO_WIDTH-1:0] b_dout;

        assign a_en                                       = i_a_en && (a_row == ROW_W'(r));
        assign a_write                                    = a_en && i_a_we;
        assign a_read                                     = a_en && !i_a_we;
        assign a_addr                                     = MACRO_ADDR_W'(i_a_addr);
        assign a_din                                      = a_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign a_mask                                     = a_wmask[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign a_row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = a_dout;

        assign b_en                                       = i_b_en && (b_row == ROW_W'(r));
        assign b_write                                    = b_en && i_b_we;
        assign b_read                                     = b_en && !i_b_we;
        assign b_addr                                     = MACRO_ADDR_W'(i_b_addr);
        assign b_din                                      = b_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign b_mask                                     = b_wmask[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign b_row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = b_dout;

        if (MACRO_WORDS == 256 && MACRO_WIDTH == 16) begin : g_256x16
          RM_IHPSG13_2P_256x16_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (a_en),
              .A_WEN      (a_write),
              .A_REN      (a_read),
              .A_ADDR     (a_addr),
              .A_DIN      (a_din),
              .A_DLY      (1'b1),
              .A_DOUT     (a_dout),
              .A_BM       (a_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (b_en),
              .B_WEN      (b_write),
              .B_REN      (b_read),
              .B_ADDR     (b_addr),
              .B_DIN      (b_din),
              .B_DLY      (1'b1),
              .B_DOUT     (b_dout),
              .B_BM       (b_mask),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 256 && MACRO_WIDTH == 32) begin : g_256x32
          RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (a_en),
              .A_WEN      (a_write),
              .A_REN      (a_read),
              .A_ADDR     (a_addr),
              .A_DIN      (a_din),
              .A_DLY      (1'b1),
              .A_DOUT     (a_dout),
              .A_BM       (a_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (b_en),
              .B_WEN      (b_write),
              .B_REN      (b_read),
              .B_ADDR     (b_addr),
              .B_DIN      (b_din),
              .B_DLY      (1'b1),
              .B_DOUT     (b_dout),
              .B_BM       (b_mask),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 512 && MACRO_WIDTH == 16) begin : g_512x16
          RM_IHPSG13_2P_512x16_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (a_en),
              .A_WEN      (a_write),
              .A_REN      (a_read),
              .A_ADDR     (a_addr),
              .A_DIN      (a_din),
              .A_DLY      (1'b1),
              .A_DOUT     (a_dout),
              .A_BM       (a_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (b_en),
              .B_WEN      (b_write),
              .B_REN      (b_read),
              .B_ADDR     (b_addr),
              .B_DIN      (b_din),
              .B_DLY      (1'b1),
              .B_DOUT     (b_dout),
              .B_BM       (b_mask),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 512 && MACRO_WIDTH == 32) begin : g_512x32
          RM_IHPSG13_2P_512x32_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (a_en),
              .A_WEN      (a_write),
              .A_REN      (a_read),
              .A_ADDR     (a_addr),
              .A_DIN      (a_din),
              .A_DLY      (1'b1),
              .A_DOUT     (a_dout),
              .A_BM       (a_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (b_en),
              .B_WEN      (b_write),
              .B_REN      (b_read),
              .B_ADDR     (b_addr),
              .B_DIN      (b_din),
              .B_DLY      (1'b1),
              .B_DOUT     (b_dout),
              .B_BM       (b_mask),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 1024 && MACRO_WIDTH == 16) begin : g_1024x16
          RM_IHPSG13_2P_1024x16_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (a_en),
              .A_WEN      (a_write),
              .A_REN      (a_read),
              .A_ADDR     (a_addr),
              .A_DIN      (a_din),
              .A_DLY      (1'b1),
              .A_DOUT     (a_dout),
              .A_BM       (a_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (b_en),
              .B_WEN      (b_write),
              .B_REN      (b_read),
              .B_ADDR     (b_addr),
              .B_DIN      (b_din),
              .B_DLY      (1'b1),
              .B_DOUT     (b_dout),
              .B_BM       (b_mask),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else begin : g_1024x32
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_sram (
              .A_CLK      (i_clk),
              .A_MEN      (a_en),
              .A_WEN      (a_write),
              .A_REN      (a_read),
              .A_ADDR     (a_addr),
              .A_DIN      (a_din),
              .A_DLY      (1'b1),
              .A_DOUT     (a_dout),
              .A_BM       (a_mask),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (b_en),
              .B_WEN      (b_write),
              .B_REN      (b_read),
              .B_ADDR     (b_addr),
              .B_DIN      (b_din),
              .B_DLY      (1'b1),
              .B_DOUT     (b_dout),
              .B_BM       (b_mask),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
      end
    end
`endif
  end else begin : g_array
    logic [ WIDTH-1:0] memory_r   [WORDS];
    logic [ WIDTH-1:0] a_rdata_r;
    logic [ WIDTH-1:0] b_rdata_r;
    logic              a_in_range;
    logic              b_in_range;
    logic [ADDR_W-1:0] a_word;
    logic [ADDR_W-1:0] b_word;
    logic              same_word;
    logic              a_collides;
    logic              b_collides;

    // Keep every index inside the array. An address past the end writes nothing and reads
    // zero, and the assertions below flag it in simulation.
    if (WORDS < (1 << ADDR_W)) begin : g_partial
      assign a_in_range = (i_a_addr <= ADDR_W'(WORDS - 1));
      assign b_in_range = (i_b_addr <= ADDR_W'(WORDS - 1));
    end else begin : g_full
      assign a_in_range = 1'b1;
      assign b_in_range = 1'b1;
    end

    assign a_word    = a_in_range ? i_a_addr : '0;
    assign b_word    = b_in_range ? i_b_addr : '0;
    assign same_word = (i_a_addr == i_b_addr);

`ifdef SYNTHESIS
    assign a_collides = 1'b0;
    assign b_collides = 1'b0;
`else
    assign a_collides = a_read && b_write && same_word;
    assign b_collides = b_read && a_write && same_word;
`endif

    // Write in a plain always block, because the power-up fill also writes the array
    always @(posedge i_clk) begin
      if (a_write && a_in_range && !(b_write && same_word)) begin
        memory_r[a_word] <= (memory_r[a_word] & ~i_a_wmask) | (i_a_wdata & i_a_wmask);
      end
      if (b_write && b_in_range) begin
        memory_r[b_word] <= (memory_r[b_word] & ~i_b_wmask) | (i_b_wdata & i_b_wmask);
      end
`ifndef SYNTHESIS
      // Only an illegal double write reaches this line, and the assertion below flags it
      /* verilator coverage_off */
      if (a_write && b_write && same_word && a_in_range) begin
        memory_r[a_word] <= (memory_r[a_word] & ~(i_a_wmask | i_b_wmask)) | ('x & (i_a_wmask | i_b_wmask));
      end
      /* verilator coverage_on */
`endif
    end

    // Read, with unknown data where the other port writes the same word
    always_ff @(posedge i_clk) begin
      if (a_read) begin
        a_rdata_r <= a_collides ? 'x : a_in_range ? memory_r[a_word] : '0;
      end
      if (b_read) begin
        b_rdata_r <= b_collides ? 'x : b_in_range ? memory_r[b_word] : '0;
      end
    end

    assign o_a_rdata = a_rdata_r;
    assign o_b_rdata = b_rdata_r;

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
  assert property (@(posedge i_clk) 1'b1 |=> (i_a_en |-> !$isunknown({i_a_we, i_a_addr})))
  else $error("RAM port A access with unknown control");

  b_control_known :
  assert property (@(posedge i_clk) 1'b1 |=> (i_b_en |-> !$isunknown({i_b_we, i_b_addr})))
  else $error("RAM port B access with unknown control");

  if (WORDS < (1 << ADDR_W)) begin : g_address_range
    a_address_range :
    assert property (@(posedge i_clk) 1'b1 |=> (i_a_en |-> i_a_addr <= ADDR_W'(WORDS - 1)))
    else $error("RAM port A address %0d beyond %0d words", i_a_addr, WORDS);

    b_address_range :
    assert property (@(posedge i_clk) 1'b1 |=> (i_b_en |-> i_b_addr <= ADDR_W'(WORDS - 1)))
    else $error("RAM port B address %0d beyond %0d words", i_b_addr, WORDS);
  end

  a_no_write_collision :
  assert property (@(posedge i_clk) 1'b1 |=> (a_write && b_write |-> i_a_addr != i_b_addr))
  else $error("RAM ports write word %0d in the same cycle", i_a_addr);
`endif

endmodule

`undef AMB_RAM_2P_MACROS
