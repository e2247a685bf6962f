// Root table clear, defect writes and scrubber

module amb_root_maint
  import amb_pkg::EPOCH_W;
#(
    parameter  int unsigned ADDR_W      = amb_pkg::NODE_W,
    parameter  int unsigned TAG_W       = EPOCH_W,
    parameter  int unsigned BANK_WORDS  = amb_pkg::NODE_COUNT / 4,
    parameter  int unsigned ENTRY_W     = TAG_W + 2 * ADDR_W + 2,
    localparam int unsigned BANKS       = 4,
    localparam int unsigned BANK_W      = 2,
    localparam int unsigned PORTS       = 2,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS)
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic [      TAG_W-1:0]                              i_epoch,
    input  logic                                                i_clear_valid,
    input  logic [BANK_ADDR_W-1:0]                              i_clear_word,
    input  logic                                                i_scrub_valid,
    input  logic [BANK_ADDR_W-1:0]                              i_scrub_word,
    input  logic [      TAG_W-1:0]                              i_scrub_epoch,
    input  logic [      BANKS-1:0]                              i_set_valid,
    input  logic [      BANKS-1:0][ADDR_W-1:0]                  i_set_node,
    input  logic [      BANKS-1:0][ PORTS-1:0][    ENTRY_W-1:0] i_rdata,
    output logic                                                o_maintenance,
    output logic                                                o_busy,
    output logic [      BANKS-1:0][ PORTS-1:0]                  o_en,
    output logic [      BANKS-1:0][ PORTS-1:0]                  o_we,
    output logic [      BANKS-1:0][ PORTS-1:0][BANK_ADDR_W-1:0] o_word,
    output logic [      BANKS-1:0][ PORTS-1:0][    ENTRY_W-1:0] o_data
);

  typedef struct packed {
    logic [TAG_W-1:0]  epoch;
    logic [ADDR_W-1:0] parent;
    logic [ADDR_W-1:0] size;
    logic              parity;
    logic              capped;
  } entry_t;

  function automatic logic [ADDR_W-1:0] node_of(logic [BANK_ADDR_W-1:0] word,
                                                logic [BANK_W-1:0] bank);
    return (ADDR_W'(word) << BANK_W) | ADDR_W'(bank);
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] word_of(logic [ADDR_W-1:0] addr);
    return BANK_ADDR_W'(addr >> BANK_W);
  endfunction

  function automatic entry_t default_entry(logic [ADDR_W-1:0] addr, logic [TAG_W-1:0] epoch,
                                           logic parity);
    entry_t entry;
    entry.epoch  = epoch;
    entry.parent = addr;
    entry.size   = ADDR_W'(1);
    entry.parity = parity;
    entry.capped = 1'b0;
    return entry;
  endfunction

  logic                                  scrub_read_r;
  logic                                  scrub_check_r;
  logic   [BANK_ADDR_W-1:0]              scrub_word_read_r;
  logic   [BANK_ADDR_W-1:0]              scrub_word_check_r;
  logic   [      TAG_W-1:0]              scrub_epoch_read_r;
  logic   [      TAG_W-1:0]              scrub_epoch_check_r;
  logic   [      BANKS-1:0][ENTRY_W-1:0] scrub_data_r;
  entry_t [      BANKS-1:0]              scrub_entry;

  // Maintenance accesses: clear, defect set, scrub read and rewrite
  always_comb begin
    o_en   = '0;
    o_we   = '0;
    o_word = '0;
    o_data = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (i_clear_valid) begin
        o_en[b] = '1;
        o_we[b] = '1;
        o_word[b][0] = i_clear_word;
        o_word[b][1] = i_clear_word + BANK_ADDR_W'(BANK_WORDS / 2);
        o_data[b][0] = default_entry(node_of(i_clear_word, BANK_W'(b)), i_epoch, 1'b0);
        o_data[b][1] = default_entry(
            node_of(i_clear_word + BANK_ADDR_W'(BANK_WORDS / 2), BANK_W'(b)), i_epoch, 1'b0);
      end else begin
        if (i_set_valid[b]) begin
          o_en[b][0]   = 1'b1;
          o_we[b][0]   = 1'b1;
          o_word[b][0] = word_of(i_set_node[b]);
          o_data[b][0] = default_entry(i_set_node[b], i_epoch, 1'b1);
        end else if (scrub_check_r && (scrub_entry[b].epoch != i_epoch || scrub_epoch_check_r != i_epoch)) begin
          o_en[b][0]   = 1'b1;
          o_we[b][0]   = 1'b1;
          o_word[b][0] = scrub_word_check_r;
          o_data[b][0] = default_entry(node_of(scrub_word_check_r, BANK_W'(b)), i_epoch, 1'b0);
        end
        if (i_scrub_valid) begin
          o_en[b][1]   = 1'b1;
          o_word[b][1] = i_scrub_word;
        end
      end
    end
  end

  // Scrub pipeline: read, capture, rewrite if stale
  // A word scrubbed for an earlier window is rewritten whatever its tag, because a tag equal to
  // the current one can then only be left from 2^EPOCH_W windows before.
  assign scrub_entry = scrub_data_r;
  assign o_maintenance = i_clear_valid || i_scrub_valid || scrub_read_r || scrub_check_r
      || (|i_set_valid);
  assign o_busy = scrub_read_r || scrub_check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_read_r  <= 1'b0;
      scrub_check_r <= 1'b0;
    end else begin
      scrub_read_r  <= i_scrub_valid;
      scrub_check_r <= scrub_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    scrub_word_read_r   <= i_scrub_word;
    scrub_word_check_r  <= scrub_word_read_r;
    scrub_epoch_read_r  <= i_scrub_epoch;
    scrub_epoch_check_r <= scrub_epoch_read_r;
    if (scrub_read_r) begin
      for (int b = 0; b < BANKS; b++) begin
        scrub_data_r[b] <= i_rdata[b][1];
      end
    end
  end

endmodule
