// Syndrome frame parser

module amb_ingest_frame
  import amb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_s_tvalid,
    input  logic                    i_s_tready,
    input  logic   [    WORD_W-1:0] i_s_tdata,
    input  logic                    i_s_tlast,
    input  logic   [    DIST_W-1:0] i_distance,
    output logic                    o_frame_end,
    output logic                    o_frame_good,
    output logic                    o_length_bad,
    output logic                    o_crc_bad,
    output logic                    o_header_bad,
    output logic   [   ROUND_W-1:0] o_round,
    output logic                    o_final,
    output basis_e                  o_basis,
    output logic   [   MAX_ANC-1:0] o_synd_x,
    output logic   [   MAX_ANC-1:0] o_synd_z,
    output logic   [  MAX_DATA-1:0] o_data_bits,
    output logic   [MAX_QUBITS-1:0] o_leak,
    output logic   [MAX_QUBITS-1:0] o_erase
);

  // Frame layout by distance
  localparam int unsigned DISTANCES = (MAX_DISTANCE - MIN_DISTANCE) / 2 + 1;
  localparam int unsigned INDEX_W = $clog2(FLAG_WORDS_MAX);
  localparam int unsigned SYND_INDEX_W = $clog2(SYND_WORDS_MAX);
  localparam int unsigned SYND_FIELD_W = SYND_WORDS_MAX * WORD_W;
  localparam int unsigned FLAG_FIELD_W = FLAG_WORDS_MAX * WORD_W;

  // Header bits that may be set
  localparam int unsigned MAGIC_W = $bits(FRAME_MAGIC);
  localparam logic [WORD_W-1:0] HEADER_USED = WORD_W'({HDR_TYPE_W{1'b1}}) << HDR_TYPE_LSB
      | WORD_W'({DIST_W{1'b1}}) << HDR_DIST_LSB | WORD_W'(1'b1) << HDR_BASIS_BIT
      | WORD_W'({MAGIC_W{1'b1}}) << HDR_MAGIC_LSB;

  function automatic int unsigned distance_of(int unsigned k);
    return MIN_DISTANCE + 2 * k;
  endfunction

  function automatic int unsigned words_of(int unsigned bits);
    return (bits + WORD_W - 1) / WORD_W;
  endfunction

  typedef enum logic [2:0] {
    FIELD_HEADER,
    FIELD_ROUND,
    FIELD_SYND,
    FIELD_LEAK,
    FIELD_ERASE,
    FIELD_CRC,
    FIELD_DRAIN
  } field_e;

  // Port register
  logic                                    word_valid_r;
  logic   [        WORD_W-1:0]             word_r;
  logic                                    word_last_r;

  // Parser
  field_e                                  field_r;
  field_e                                  field_nxt;
  logic   [       INDEX_W-1:0]             index_r;
  logic   [       INDEX_W-1:0]             index_nxt;
  logic   [       INDEX_W-1:0]             synd_last;
  logic   [       INDEX_W-1:0]             flag_last;
  logic                                    frame_end;
  logic                                    header_good;
  logic                                    header_good_r;
  logic                                    header_final_r;
  basis_e                                  header_basis_r;
  logic                                    frame_final_r;
  basis_e                                  frame_basis_r;
  logic   [       ROUND_W-1:0]             round_r;
  logic   [SYND_WORDS_MAX-1:0][WORD_W-1:0] synd_field_r;
  logic   [FLAG_WORDS_MAX-1:0][WORD_W-1:0] leak_field_r;
  logic   [FLAG_WORDS_MAX-1:0][WORD_W-1:0] erase_field_r;

  // Checks
  logic                                    crc_clear;
  logic                                    crc_valid;
  logic   [        WORD_W-1:0]             crc;
  logic                                    crc_good;
  logic                                    at_crc;
  logic                                    frame_good;

  // Register the stream word ahead of the CRC.
  // Every word is taken one cycle after its transfer, so the input delay of the port does not add
  // to the CRC's XOR tree. The data is loaded in every cycle and read only behind its valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else begin
      word_valid_r <= i_s_tvalid && i_s_tready;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r      <= i_s_tdata;
    word_last_r <= i_s_tlast;
  end

  assign frame_end = word_valid_r && word_last_r;

  // Look up the field lengths of the configured distance
  always_comb begin
    synd_last = INDEX_W'(words_of(MAX_DATA) - 1);
    flag_last = INDEX_W'(words_of(MAX_QUBITS) - 1);
    for (int k = 0; k < DISTANCES; k++) begin
      if (i_distance == DIST_W'(distance_of(k))) begin
        synd_last = INDEX_W'(words_of(distance_of(k) * distance_of(k)) - 1);
        flag_last = INDEX_W'(words_of(2 * distance_of(k) * distance_of(k) - 1) - 1);
      end
    end
  end

  // Check the header word
  always_comb begin
    logic [HDR_TYPE_W-1:0] kind;
    kind = word_r[HDR_TYPE_LSB+:HDR_TYPE_W];
    header_good = (word_r[HDR_MAGIC_LSB+:MAGIC_W] == FRAME_MAGIC)
        && (kind == FRAME_ROUND || kind == FRAME_FINAL)
        && (word_r[HDR_DIST_LSB+:DIST_W] == i_distance)
        && ((word_r & ~HEADER_USED) == '0)
        && !(kind == FRAME_ROUND && word_r[HDR_BASIS_BIT]);
  end

  // Step through the fields
  always_comb begin
    field_nxt = field_r;
    index_nxt = index_r;
    if (word_valid_r) begin
      index_nxt = index_r + 1'b1;
      case (field_r)
        FIELD_HEADER: field_nxt = FIELD_ROUND;
        FIELD_ROUND: begin
          field_nxt = FIELD_SYND;
          index_nxt = '0;
        end
        FIELD_SYND: begin
          if (index_r == synd_last) begin
            field_nxt = FIELD_LEAK;
            index_nxt = '0;
          end
        end
        FIELD_LEAK: begin
          if (index_r == flag_last) begin
            field_nxt = FIELD_ERASE;
            index_nxt = '0;
          end
        end
        FIELD_ERASE: begin
          if (index_r == flag_last) begin
            field_nxt = FIELD_CRC;
          end
        end
        FIELD_CRC:    field_nxt = FIELD_DRAIN;
        FIELD_DRAIN:  field_nxt = FIELD_DRAIN;
        default:      field_nxt = FIELD_HEADER;
      endcase
      if (word_last_r) begin
        field_nxt = FIELD_HEADER;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      field_r <= FIELD_HEADER;
      index_r <= '0;
    end else begin
      field_r <= field_nxt;
      index_r <= index_nxt;
    end
  end

  // Fold every word before the CRC word.
  // The CRC is held at its start value while the parser waits for a header, so that the word's
  // valid only enables the register and stays off the XOR tree.
  assign crc_clear = (field_r == FIELD_HEADER);
  assign crc_valid = word_valid_r && field_r != FIELD_CRC && field_r != FIELD_DRAIN;

  amb_crc32 u_crc32 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(crc_clear),
      .i_valid(crc_valid),
      .i_data (word_r),
      .o_crc  (crc)
  );

  // Judge the frame on its last word, length first, then CRC, then header
  assign crc_good     = (word_r == crc);
  assign at_crc       = (field_r == FIELD_CRC);
  assign frame_good   = frame_end && at_crc && crc_good && header_good_r;
  assign o_length_bad = frame_end && !at_crc;
  assign o_crc_bad    = frame_end && at_crc && !crc_good;
  assign o_header_bad = frame_end && at_crc && crc_good && !header_good_r;

  // Capture the fields
  always_ff @(posedge i_clk) begin
    if (word_valid_r) begin
      case (field_r)
        FIELD_HEADER: begin
          header_good_r  <= header_good;
          header_final_r <= (word_r[HDR_TYPE_LSB+:HDR_TYPE_W] == FRAME_FINAL);
          header_basis_r <= basis_e'(word_r[HDR_BASIS_BIT]);
        end
        FIELD_ROUND: round_r <= word_r;
        FIELD_SYND:  synd_field_r[index_r[SYND_INDEX_W-1:0]] <= word_r;
        FIELD_LEAK:  leak_field_r[index_r] <= word_r;
        FIELD_ERASE: erase_field_r[index_r] <= word_r;
        default:     ;
      endcase
    end
  end

  // Keep the type of the last good frame.
  // The stream is still ready in the cycle that judges a frame, so the next header can follow
  // while the frame waits for sequencing. No later field is taken before the frame has left.
  always_ff @(posedge i_clk) begin
    if (frame_good) begin
      frame_final_r <= header_final_r;
      frame_basis_r <= header_basis_r;
    end
  end

  // Cut the fields to the configured distance
  always_comb begin
    logic [SYND_FIELD_W-1:0] synd_field;
    logic [FLAG_FIELD_W-1:0] leak_field;
    logic [FLAG_FIELD_W-1:0] erase_field;
    synd_field  = synd_field_r;
    leak_field  = leak_field_r;
    erase_field = erase_field_r;
    o_synd_x    = '0;
    o_synd_z    = '0;
    o_data_bits = '0;
    o_leak      = '0;
    o_erase     = '0;
    for (int k = 0; k < DISTANCES; k++) begin
      if (i_distance == DIST_W'(distance_of(k))) begin
        for (int a = 0; a < (distance_of(k) * distance_of(k) - 1) / 2; a++) begin
          o_synd_x[a] = synd_field[a];
          o_synd_z[a] = synd_field[(distance_of(k)*distance_of(k)-1)/2+a];
        end
        for (int q = 0; q < distance_of(k) * distance_of(k); q++) begin
          o_data_bits[q] = synd_field[q];
        end
        for (int q = 0; q < 2 * distance_of(k) * distance_of(k) - 1; q++) begin
          o_leak[q]  = leak_field[q];
          o_erase[q] = erase_field[q];
        end
      end
    end
  end

  assign o_frame_end  = frame_end;
  assign o_frame_good = frame_good;
  assign o_round      = round_r;
  assign o_final      = frame_final_r;
  assign o_basis      = frame_basis_r;

  // Assertions
`ifndef SYNTHESIS
  a_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      word_valid_r
  ) && (!word_valid_r || !$isunknown(
      word_last_r
  )))
  else $error("registered stream word is unknown");

`endif

endmodule
