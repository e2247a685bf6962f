// CRC-32 over 32-bit words

module amb_crc32
  import amb_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic              i_valid,
    input  logic [WORD_W-1:0] i_data,
    output logic [WORD_W-1:0] o_crc
);

  localparam logic [WORD_W-1:0] POLYNOMIAL = 32'hEDB8_8320;
  localparam logic [WORD_W-1:0] INITIAL = 32'hFFFF_FFFF;

  logic [WORD_W-1:0] state_r;
  logic [WORD_W-1:0] state_nxt;
  logic [WORD_W-1:0] start;

  // Advance the reflected register by one word, least significant bit first
  function automatic logic [WORD_W-1:0] crc_word(logic [WORD_W-1:0] state, logic [WORD_W-1:0] data);
    logic [WORD_W-1:0] crc;
    crc = state ^ data;
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      crc = (crc >> 1) ^ (crc[0] ? POLYNOMIAL : '0);
    end
    return crc;
  endfunction

  // Restart and fold in the word of the same cycle
  assign start = i_clear ? INITIAL : state_r;

  always_comb begin
    state_nxt = start;
    if (i_valid) begin
      state_nxt = crc_word(start, i_data);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= INITIAL;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_crc = ~state_r;

  // Assertions
`ifndef SYNTHESIS
  a_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_data))
  else $error("CRC word is unknown");

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_clear, i_valid}))
  else $error("CRC control is unknown");
`endif

endmodule
