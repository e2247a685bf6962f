// Shadow calibration table registers

module amb_regs_table
  import amb_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic       [APB_ADDR_W-1:0] i_offset,
    input  logic                        i_write,
    input  logic       [APB_DATA_W-1:0] i_wdata,
    input  logic       [APB_DATA_W-1:0] i_byte_mask,
    output logic                        o_hit,
    output logic       [APB_DATA_W-1:0] o_read_value,
    output cal_table_t                  o_shadow
);

  localparam int unsigned WORD_ADDR_LSB = 2;
  localparam int unsigned PER_WORD = APB_DATA_W / WEIGHT_W;
  localparam int unsigned WORD_INDEX_W = 4;
  localparam int unsigned BLOCK_WORDS = 1 << WORD_INDEX_W;
  localparam int unsigned TIME_WORDS = CAL_TIME_ENTRIES / PER_WORD;
  localparam int unsigned CORR_WORD = TIME_WORDS;
  localparam int unsigned BLOCK_W = 2;

  // Register blocks
  localparam logic [APB_ADDR_W-1:0] ADDR_TABLE_X = 12'h100;
  localparam logic [BLOCK_W-1:0] BLOCK_X = 2'd0;
  localparam logic [BLOCK_W-1:0] BLOCK_Z = 2'd1;
  localparam logic [BLOCK_W-1:0] BLOCK_TIME = 2'd2;
  localparam int unsigned BLOCK_LSB = WORD_ADDR_LSB + WORD_INDEX_W;
  localparam int unsigned BASE_LSB = BLOCK_LSB + BLOCK_W;

  cal_table_t                                    shadow_r;
  logic       [     BLOCK_W-1:0]                 block;
  logic       [WORD_INDEX_W-1:0]                 word;
  logic                                          in_range;
  logic       [ BLOCK_WORDS-1:0][APB_DATA_W-1:0] words_x;
  logic       [ BLOCK_WORDS-1:0][APB_DATA_W-1:0] words_z;
  logic       [ BLOCK_WORDS-1:0][APB_DATA_W-1:0] words_time;
  logic       [    PER_WORD-1:0][  WEIGHT_W-1:0] image;

  // Decode the block and the word
  assign in_range = i_offset[APB_ADDR_W-1:BASE_LSB] == ADDR_TABLE_X[APB_ADDR_W-1:BASE_LSB]
      && i_offset[WORD_ADDR_LSB-1:0] == '0;
  assign block = i_offset[BLOCK_LSB+:BLOCK_W];
  assign word = i_offset[WORD_ADDR_LSB+:WORD_INDEX_W];

  always_comb begin
    o_hit = 1'b0;
    if (in_range) begin
      case (block)
        BLOCK_X, BLOCK_Z: o_hit = 1'b1;
        BLOCK_TIME:       o_hit = int'(word) <= CORR_WORD;
        default:          o_hit = 1'b0;
      endcase
    end
  end

  // Lay the weights out eight to a word, with zeros past the last entry
  // TABLE_CORR is the word after the last TABLE_TIME word, so it is read and written as word
  // CORR_WORD of the time block.
  assign words_x    = (BLOCK_WORDS * APB_DATA_W)'(shadow_r.data_x);
  assign words_z    = (BLOCK_WORDS * APB_DATA_W)'(shadow_r.data_z);
  assign words_time = {APB_DATA_W'(shadow_r.correlated), shadow_r.time_anc};

  always_comb begin
    o_read_value = '0;
    if (o_hit) begin
      case (block)
        BLOCK_X: o_read_value = words_x[word];
        BLOCK_Z: o_read_value = words_z[word];
        default: o_read_value = words_time[word];
      endcase
    end
  end

  // Write the addressed word, one weight per nibble. The written bytes are merged into the
  // table's own word, not the register file's read value, to keep the other registers' read
  // path out of the table's write path.
  assign image = (o_read_value & ~i_byte_mask) | (i_wdata & i_byte_mask);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= CAL_TABLE_RESET;
    end else if (i_write && o_hit) begin
      for (int q = 0; q < MAX_DATA; q++) begin
        if (word == WORD_INDEX_W'(q / PER_WORD)) begin
          if (block == BLOCK_X) begin
            shadow_r.data_x[q] <= image[q%PER_WORD];
          end
          if (block == BLOCK_Z) begin
            shadow_r.data_z[q] <= image[q%PER_WORD];
          end
        end
      end
      for (int k = 0; k < CAL_TIME_ENTRIES; k++) begin
        if (block == BLOCK_TIME && word == WORD_INDEX_W'(k / PER_WORD)) begin
          shadow_r.time_anc[k] <= image[k%PER_WORD];
        end
      end
      for (int t = 0; t < STAB_TYPES; t++) begin
        if (block == BLOCK_TIME && word == WORD_INDEX_W'(CORR_WORD)) begin
          shadow_r.correlated[t] <= image[t];
        end
      end
    end
  end

  assign o_shadow = shadow_r;

  // Assertions
`ifndef SYNTHESIS
  a_shadow_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(shadow_r))
  else $error("shadow table is unknown");

  a_shadow_written_only_by_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && o_hit) |=> $stable(
      shadow_r
  ))
  else $error("shadow table changed without a table write");
`endif

endmodule
