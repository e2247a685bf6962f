// Root table touched roots

module amb_root_touched #(
    parameter  int unsigned LANES        = amb_pkg::LANES,
    parameter  int unsigned ADDR_W       = amb_pkg::NODE_W,
    parameter  int unsigned TOUCHED_ROWS = 12,
    parameter  int unsigned STAMP_W      = 8,
    parameter  int unsigned WALKS        = 4 * 2 * amb_pkg::LANES,
    localparam int unsigned ENDS         = 2 * LANES,
    localparam int unsigned TROW_W       = $clog2(TOUCHED_ROWS),
    localparam int unsigned BUFFER_ROWS  = 2
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_flush,
    // Row for the next record, captured at the fire
    input  logic                                i_fire,
    output logic [     TROW_W-1:0]              o_alloc_row,
    // Record of the last fired request, not yet applied
    input  logic                                i_record_valid,
    input  logic [      LANES-1:0]              i_record_link,
    input  logic [      LANES-1:0][ ADDR_W-1:0] i_record_loser,
    input  logic [      LANES-1:0][ ADDR_W-1:0] i_record_winner,
    input  logic [      LANES-1:0][ ADDR_W-1:0] i_record_root_addr,
    input  logic [      LANES-1:0][ ADDR_W-1:0] i_record_root_size,
    input  logic [      LANES-1:0]              i_record_root_parity,
    input  logic [      LANES-1:0]              i_record_root_capped,
    // Landings from the write buffer
    input  logic                                i_land,
    input  logic [BUFFER_ROWS-1:0]              i_land_valid,
    input  logic [BUFFER_ROWS-1:0]              i_done_valid,
    input  logic [BUFFER_ROWS-1:0][ TROW_W-1:0] i_land_row,
    output logic [    STAMP_W-1:0]              o_stamp,
    // Walks of the find stage
    input  logic [      WALKS-1:0]              i_walk_valid,
    input  logic [      WALKS-1:0][STAMP_W-1:0] i_walk_stamp,
    // Lookup of the correct stage, its keys compared in the cycle before
    input  logic [       ENDS-1:0][ ADDR_W-1:0] i_found_addr,
    input  logic [       ENDS-1:0][ ADDR_W-1:0] i_found_size,
    input  logic [       ENDS-1:0]              i_found_parity,
    input  logic [       ENDS-1:0]              i_found_capped,
    output logic [       ENDS-1:0][ ADDR_W-1:0] o_root_addr,
    output logic [       ENDS-1:0][ ADDR_W-1:0] o_root_size,
    output logic [       ENDS-1:0]              o_root_parity,
    output logic [       ENDS-1:0]              o_root_capped
);

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] size;
    logic              parity;
    logic              capped;
  } root_t;

  // Move a root through the record, the lowest lane that it meets first
  function automatic root_t follow_record(
      root_t root, logic [LANES-1:0] link, logic [LANES-1:0][ADDR_W-1:0] loser,
      logic [LANES-1:0][ADDR_W-1:0] winner, root_t [LANES-1:0] closed);
    root_t result;
    result = root;
    for (int k = LANES - 1; k >= 0; k--) begin
      if (link[k] && (root.addr == loser[k] || root.addr == winner[k])) begin
        result = closed[k];
      end
    end
    return result;
  endfunction

  logic  [TOUCHED_ROWS-1:0]                               row_valid_r;
  logic  [TOUCHED_ROWS-1:0][       LANES-1:0]             row_link_r;
  logic  [TOUCHED_ROWS-1:0][       LANES-1:0][ADDR_W-1:0] row_loser_r;
  logic  [TOUCHED_ROWS-1:0][       LANES-1:0][ADDR_W-1:0] row_winner_r;
  logic  [TOUCHED_ROWS-1:0][       LANES-1:0][ADDR_W-1:0] row_root_addr_r;
  logic  [TOUCHED_ROWS-1:0][       LANES-1:0][ADDR_W-1:0] row_root_size_r;
  logic  [TOUCHED_ROWS-1:0][       LANES-1:0]             row_root_parity_r;
  logic  [TOUCHED_ROWS-1:0][       LANES-1:0]             row_root_capped_r;
  logic  [TOUCHED_ROWS-1:0]                               row_landed_r;
  logic  [TOUCHED_ROWS-1:0][     STAMP_W-1:0]             row_stamp_r;
  logic  [     STAMP_W-1:0]                               stamp_r;
  logic  [      TROW_W-1:0]                               alloc_row_r;

  root_t [       LANES-1:0]                               record_root;
  logic                                                   record_union;
  logic  [TOUCHED_ROWS-1:0]                               row_held;
  logic                                                   alloc_free;
  logic  [        ENDS-1:0][TOUCHED_ROWS-1:0][ LANES-1:0] hit_r;
  logic  [        ENDS-1:0][TOUCHED_ROWS-1:0][ LANES-1:0] hit_nxt;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      record_root[k] = '{
          addr: i_record_root_addr[k],
          size: i_record_root_size[k],
          parity: i_record_root_parity[k],
          capped: i_record_root_capped[k]
      };
    end
  end
  assign record_union = i_record_valid && i_record_link != '0;

  // Pick the first free row
  always_comb begin
    o_alloc_row = '0;
    alloc_free  = 1'b0;
    for (int r = TOUCHED_ROWS - 1; r >= 0; r--) begin
      if (!row_valid_r[r]) begin
        o_alloc_row = TROW_W'(r);
        alloc_free  = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fire) begin
      alloc_row_r <= o_alloc_row;
    end
  end

  // Hold a row while a walk in the find stage started at or before its last landing
  always_comb begin
    for (int r = 0; r < TOUCHED_ROWS; r++) begin
      row_held[r] = !row_landed_r[r];
      for (int w = 0; w < WALKS; w++) begin
        logic [STAMP_W-1:0] ahead;
        ahead = row_stamp_r[r] - i_walk_stamp[w];
        if (i_walk_valid[w] && !ahead[STAMP_W-1]) begin
          row_held[r] = 1'b1;
        end
      end
    end
  end

  // Count the cycles with a landing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stamp_r <= '0;
    end else if (i_land) begin
      stamp_r <= stamp_r + 1'b1;
    end
  end
  assign o_stamp = stamp_r;

  // Apply the record, land writes and let rows leave
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_valid_r <= '0;
    end else begin
      for (int r = 0; r < TOUCHED_ROWS; r++) begin
        if (row_valid_r[r] && !row_held[r]) begin
          row_valid_r[r] <= 1'b0;
        end
      end
      if (record_union) begin
        row_valid_r[alloc_row_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < TOUCHED_ROWS; r++) begin
      for (int j = 0; j < LANES; j++) begin
        root_t current;
        current = '{
            addr: row_root_addr_r[r][j],
            size: row_root_size_r[r][j],
            parity: row_root_parity_r[r][j],
            capped: row_root_capped_r[r][j]
        };
        if (i_record_valid) begin
          current =
              follow_record(current, i_record_link, i_record_loser, i_record_winner, record_root);
        end
        row_root_addr_r[r][j]   <= current.addr;
        row_root_size_r[r][j]   <= current.size;
        row_root_parity_r[r][j] <= current.parity;
        row_root_capped_r[r][j] <= current.capped;
      end
      for (int b = 0; b < BUFFER_ROWS; b++) begin
        if (i_land_valid[b] && i_land_row[b] == TROW_W'(r)) begin
          row_stamp_r[r] <= stamp_r;
        end
        if (i_done_valid[b] && i_land_row[b] == TROW_W'(r)) begin
          row_landed_r[r] <= 1'b1;
        end
      end
    end
    if (record_union) begin
      row_link_r[alloc_row_r]        <= i_record_link;
      row_loser_r[alloc_row_r]       <= i_record_loser;
      row_winner_r[alloc_row_r]      <= i_record_winner;
      row_root_addr_r[alloc_row_r]   <= i_record_root_addr;
      row_root_size_r[alloc_row_r]   <= i_record_root_size;
      row_root_parity_r[alloc_row_r] <= i_record_root_parity;
      row_root_capped_r[alloc_row_r] <= i_record_root_capped;
      row_landed_r[alloc_row_r]      <= 1'b0;
      row_stamp_r[alloc_row_r]       <= stamp_r;
    end
  end

  // Compare the found roots with the keys a cycle ahead, the record's keys at the row it takes
  // The found roots are those of the oldest request, which holds them until it leaves, and its
  // walks hold every row that they need.
  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      for (int r = 0; r < TOUCHED_ROWS; r++) begin
        for (int j = 0; j < LANES; j++) begin
          hit_nxt[e][r][j] = row_valid_r[r] && row_link_r[r][j]
              && (i_found_addr[e] == row_loser_r[r][j] || i_found_addr[e] == row_winner_r[r][j]);
          if (record_union && TROW_W'(r) == alloc_row_r && i_record_link[j]
              && (i_found_addr[e] == i_record_loser[j] || i_found_addr[e] == i_record_winner[j]))
          begin
            hit_nxt[e][r][j] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hit_r <= hit_nxt;
  end

  // Look the found roots up, then move them through the record not yet applied
  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      root_t found;
      root_t table_root;
      logic  hit;
      found = '{
          addr: i_found_addr[e],
          size: i_found_size[e],
          parity: i_found_parity[e],
          capped: i_found_capped[e]
      };
      hit = 1'b0;
      table_root = '0;
      for (int r = 0; r < TOUCHED_ROWS; r++) begin
        for (int j = 0; j < LANES; j++) begin
          logic key_hit;
          key_hit = row_valid_r[r] && hit_r[e][r][j];
          hit = hit | key_hit;
          table_root = table_root |
              ({$bits(root_t) {key_hit}} & {row_root_addr_r[r][j], row_root_size_r[r][j],
                                            row_root_parity_r[r][j], row_root_capped_r[r][j]});
        end
      end
      if (hit) begin
        found = table_root;
      end
      if (i_record_valid) begin
        found = follow_record(found, i_record_link, i_record_loser, i_record_winner, record_root);
      end
      o_root_addr[e]   = found.addr;
      o_root_size[e]   = found.size;
      o_root_parity[e] = found.parity;
      o_root_capped[e] = found.capped;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_touched_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_fire |-> alloc_free)
  else $error("root table touched roots overflow");

  a_record_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      record_union |-> !row_valid_r[alloc_row_r])
  else $error("root table record written over a row in use");

  logic stamps_in_window;
  logic lookups_agree;

  // Every live stamp lies within half the stamp range behind the counter
  always_comb begin
    stamps_in_window = 1'b1;
    for (int r = 0; r < TOUCHED_ROWS; r++) begin
      logic [STAMP_W-1:0] age;
      age = stamp_r - row_stamp_r[r];
      if (row_valid_r[r] && age[STAMP_W-1]) begin
        stamps_in_window = 1'b0;
      end
    end
    for (int w = 0; w < WALKS; w++) begin
      logic [STAMP_W-1:0] age;
      age = stamp_r - i_walk_stamp[w];
      if (i_walk_valid[w] && age[STAMP_W-1]) begin
        stamps_in_window = 1'b0;
      end
    end
  end

  // Rows that hold one key agree on its current root
  always_comb begin
    lookups_agree = 1'b1;
    for (int e = 0; e < ENDS; e++) begin
      logic  seen;
      root_t first;
      seen  = 1'b0;
      first = '0;
      for (int r = 0; r < TOUCHED_ROWS; r++) begin
        for (int j = 0; j < LANES; j++) begin
          if (row_valid_r[r] && row_link_r[r][j] && (i_found_addr[e] == row_loser_r[r][j]
              || i_found_addr[e] == row_winner_r[r][j])) begin
            if (seen && first != {row_root_addr_r[r][j], row_root_size_r[r][j],
                                  row_root_parity_r[r][j], row_root_capped_r[r][j]}) begin
              lookups_agree = 1'b0;
            end
            seen = 1'b1;
            first = {
              row_root_addr_r[r][j],
              row_root_size_r[r][j],
              row_root_parity_r[r][j],
              row_root_capped_r[r][j]
            };
          end
        end
      end
    end
  end

  a_stamp_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) stamps_in_window)
  else $error("root table stamp left the stamp window");

  a_lookup_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) lookups_agree)
  else $error("root table rows disagree on the current root of a key");
`endif

endmodule
